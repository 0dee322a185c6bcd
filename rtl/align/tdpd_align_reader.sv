// =============================================================================
// tdpd_align_reader.sv : capture read scheduler for u, y and observation
// =============================================================================

module tdpd_align_reader
  import tdpd_pkg::*;
#(
    parameter  int unsigned QueueDepth = 8,
    localparam int unsigned Buffers    = 3,
    localparam int unsigned CountWidth = $clog2(QueueDepth + 1)
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  logic                                                flush,
    input  logic                                                load,
    input  logic                [Buffers-1:0]                   load_enable,
    input  logic                [Buffers-1:0][CapWordWidth-1:0] load_first,
    input  logic                [Buffers-1:0][CapWordWidth-1:0] load_last,
    output logic                [Buffers-1:0]                   word_valid,
    output group_t              [Buffers-1:0]                   word_data,
    input  logic                [Buffers-1:0]                   word_pop,
    output logic                                                idle,
           tdpd_caprd_if.reader                                 caprd
);

  localparam int unsigned TagDepth = 32;
  localparam int unsigned BufferSlots = 4;
  localparam int unsigned OutstandingWidth = $clog2(TagDepth + 1);

  typedef logic [1:0] tag_t;

  logic [         Buffers-1:0]                   active;
  logic [         Buffers-1:0][CapWordWidth-1:0] next_word;
  logic [         Buffers-1:0][CapWordWidth-1:0] last_word;
  logic [         Buffers-1:0][  CountWidth-1:0] reserved;
  logic [         Buffers-1:0][  CountWidth-1:0] queue_count;
  logic [         Buffers-1:0]                   eligible;
  logic [     BufferSlots-1:0]                   eligible_slots;
  logic [     BufferSlots-1:0][CapWordWidth-1:0] next_word_slots;
  logic [                 1:0]                   turn;
  logic [                 1:0]                   pick;
  logic                                          pick_valid;
  logic                                          issue;
  logic                                          handshake;
  logic [OutstandingWidth-1:0]                   outstanding_unused;
  logic                                          tag_full_unused;
  logic [         Buffers-1:0]                   queue_empty_unused;
  logic [         Buffers-1:0]                   queue_full_unused;
  tag_t                                          tag_head;
  logic                                          tag_empty;
  logic [         Buffers-1:0]                   push;

  // eligibility and round-robin pick
  for (genvar b = 0; b < Buffers; b++) begin : g_eligible
    assign eligible[b] = active[b] && (reserved[b] < CountWidth'(QueueDepth));
  end

  // Buffer indices are two bits wide, so the reads below see four slots and
  // the one past the last buffer is never eligible.
  assign eligible_slots  = {{(BufferSlots - Buffers) {1'b0}}, eligible};
  assign next_word_slots = {{((BufferSlots - Buffers) * CapWordWidth) {1'b0}}, next_word};

  always_comb begin
    pick_valid = 1'b0;
    pick       = turn;
    for (int step = 0; step < Buffers; step++) begin
      logic [2:0] wrapped;
      logic [1:0] candidate;
      wrapped = 3'(int'(turn) + step);
      if (wrapped >= 3'(Buffers)) begin
        wrapped = wrapped - 3'(Buffers);
      end
      candidate = wrapped[1:0];
      if (!pick_valid && eligible_slots[candidate]) begin
        pick_valid = 1'b1;
        pick       = candidate;
      end
    end
  end

  assign handshake = caprd.req_valid && caprd.req_ready;
  assign issue     = pick_valid && !flush && (!caprd.req_valid || caprd.req_ready);

  // request register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      caprd.req_valid <= 1'b0;
      caprd.req_buf   <= BUF_U;
      caprd.req_word  <= '0;
      turn            <= '0;
    end else if (issue) begin
      caprd.req_valid <= 1'b1;
      caprd.req_buf   <= cap_buf_e'(pick);
      caprd.req_word  <= next_word_slots[pick];
      turn            <= (pick == 2'(Buffers - 1)) ? 2'd0 : pick + 2'd1;
    end else if (handshake || flush) begin
      caprd.req_valid <= 1'b0;
    end
  end

  // word ranges and space reserved in each queue
  for (genvar b = 0; b < Buffers; b++) begin : g_range
    assign push[b] = caprd.rsp_valid && !tag_empty && (tag_head == tag_t'(b)) && !flush;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        active[b]    <= 1'b0;
        next_word[b] <= '0;
        last_word[b] <= '0;
        reserved[b]  <= '0;
      end else if (flush) begin
        active[b]   <= 1'b0;
        reserved[b] <= '0;
      end else begin
        if (load) begin
          active[b]    <= load_enable[b];
          next_word[b] <= load_first[b];
          last_word[b] <= load_last[b];
        end else if (issue && (pick == 2'(b))) begin
          next_word[b] <= next_word[b] + 1'b1;
          if (next_word[b] == last_word[b]) begin
            active[b] <= 1'b0;
          end
        end
        reserved[b] <= reserved[b] + CountWidth'(issue && (pick == 2'(b)))
            - CountWidth'(word_pop[b]);
      end
    end

    tdpd_align_fifo #(
        .Width($bits(group_t)),
        .Depth(QueueDepth)
    ) u_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .clear    (flush),
        .push     (push[b]),
        .push_data(caprd.rsp_data),
        .pop      (word_pop[b]),
        .head     (word_data[b]),
        .empty    (queue_empty_unused[b]),
        .full     (queue_full_unused[b]),
        .count    (queue_count[b])
    );

    assign word_valid[b] = (queue_count[b] != '0);
  end

  // response tags, kept through a flush so late responses are dropped
  tdpd_align_fifo #(
      .Width($bits(tag_t)),
      .Depth(TagDepth)
  ) u_tags (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .push     (handshake),
      .push_data(tag_t'(caprd.req_buf)),
      .pop      (caprd.rsp_valid && !tag_empty),
      .head     (tag_head),
      .empty    (tag_empty),
      .full     (tag_full_unused),
      .count    (outstanding_unused)
  );

  assign idle = !caprd.req_valid && tag_empty && (active == '0);

endmodule
