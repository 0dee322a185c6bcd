// =============================================================================
// tdpd_cap_port.sv : one capture buffer with its shared port
// =============================================================================

module tdpd_cap_port
  import tdpd_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              busy,
    input  logic                              write_enable,
    input  logic           [CapWordWidth-1:0] write_word,
    input  group_t                            write_data,
    input  logic                              engine_take,
    input  logic           [CapWordWidth-1:0] engine_word,
    output logic                              engine_allowed,
    output group_t                            read_data,
           tdpd_win_if.dev                    win
);

  localparam int unsigned LaneWidth = $clog2(Lanes);

  // ---------------------------------------------------------------------------
  // Window request
  // ---------------------------------------------------------------------------
  logic                    pending_q;
  logic [CapWordWidth-1:0] pending_word_q;
  logic [   LaneWidth-1:0] pending_lane_q;
  logic                    refuse;
  logic                    last_engine_q;
  logic                    window_grant;

  // a write or a read in a busy cycle is answered at once
  assign refuse = win.req && (win.write || busy);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
    end else if (win.req && !refuse) begin
      pending_q <= 1'b1;
    end else if (window_grant) begin
      pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (win.req) begin
      pending_word_q <= win.addr[WinAddrWidth-1-:CapWordWidth];
      pending_lane_q <= win.addr[2+:LaneWidth];
    end
  end

  // ---------------------------------------------------------------------------
  // Round-robin arbiter
  // ---------------------------------------------------------------------------
  assign engine_allowed = !(pending_q && last_engine_q);
  assign window_grant   = pending_q && !engine_take;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_engine_q <= 1'b0;
    end else if (window_grant) begin
      last_engine_q <= 1'b0;
    end else if (engine_take) begin
      last_engine_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // RAM command
  // ---------------------------------------------------------------------------
  logic                      ram_ce_q;
  logic                      ram_we_q;
  logic   [CapWordWidth-1:0] ram_addr_q;
  group_t                    ram_wdata_q;
  group_t                    ram_rdata;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ram_ce_q <= 1'b0;
      ram_we_q <= 1'b0;
    end else begin
      ram_ce_q <= write_enable || window_grant || engine_take;
      ram_we_q <= write_enable;
    end
  end

  always_ff @(posedge clk) begin
    if (write_enable) begin
      ram_addr_q  <= write_word;
      ram_wdata_q <= write_data;
    end else if (window_grant) begin
      ram_addr_q <= pending_word_q;
    end else if (engine_take) begin
      ram_addr_q <= engine_word;
    end
  end

  tdpd_ram_sp #(
      .Depth(CapWords),
      .Width(BeatWidth)
  ) u_ram (
      .clk  (clk),
      .ce   (ram_ce_q),
      .we   (ram_we_q),
      .addr (ram_addr_q),
      .wdata(ram_wdata_q),
      .rdata(ram_rdata)
  );

  assign read_data = ram_rdata;

  // ---------------------------------------------------------------------------
  // Window response
  // ---------------------------------------------------------------------------
  logic                 window_read_q;
  logic                 window_read_q2;
  logic [LaneWidth-1:0] window_lane_q;
  logic [LaneWidth-1:0] window_lane_q2;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_read_q  <= 1'b0;
      window_read_q2 <= 1'b0;
      win.ack        <= 1'b0;
      win.err        <= 1'b0;
      win.rdata      <= '0;
    end else begin
      window_read_q  <= window_grant;
      window_read_q2 <= window_read_q;
      win.ack        <= refuse || window_read_q2;
      win.err        <= refuse;
      win.rdata      <= window_read_q2 ? ram_rdata[window_lane_q2] : '0;
    end
  end

  always_ff @(posedge clk) begin
    window_lane_q  <= pending_lane_q;
    window_lane_q2 <= window_lane_q;
  end

  assign win.events = '0;

endmodule
