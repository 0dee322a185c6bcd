// =============================================================================
// tdpd_learn_input.sv : tuple intake, power rows and look-ahead buffer
// =============================================================================

module tdpd_learn_input
  import tdpd_pkg::*;
  import tdpd_learn_pkg::*;
(
    input  logic    clk,
    input  logic    rst_n,
    input  logic    flush,
    input  logic    take,
    input  sample_t take_u,
    input  sample_t take_yc,
    input  sample_t take_z,
    input  logic    take_observed,
    input  logic    pop,
    output logic    room,
    output logic    available,
    output logic    empty,
    output entry_t  head_u,
    output entry_t  head_yc,
    output sample_t head_z,
    output logic    head_observed
);

  localparam int unsigned Depth = 4;
  localparam int unsigned RowLatency = 8;
  localparam int unsigned CountWidth = $clog2(Depth + RowLatency + 2);
  localparam int unsigned IndexWidth = $clog2(Depth);

  // ---------------------------------------------------------------------------
  // Hold register and power rows
  // ---------------------------------------------------------------------------
  sample_t hold_u;
  sample_t hold_yc;
  sample_t hold_z;
  logic hold_observed;
  logic [RowLatency:0] valid_pipe;
  sample_t [RowLatency:1] u_pipe;
  sample_t [RowLatency:1] yc_pipe;
  sample_t [RowLatency:1] z_pipe;
  logic [RowLatency:1] observed_pipe;
  logic [PowOrders:1][PowWidth-1:0] pow_u;
  logic [PowOrders:1][PowWidth-1:0] pow_yc;

  always_ff @(posedge clk) begin
    if (take) begin
      hold_u <= take_u;
      hold_yc <= take_yc;
      hold_z <= take_z;
      hold_observed <= take_observed;
    end
    u_pipe <= {u_pipe[RowLatency-1:1], hold_u};
    yc_pipe <= {yc_pipe[RowLatency-1:1], hold_yc};
    z_pipe <= {z_pipe[RowLatency-1:1], hold_z};
    observed_pipe <= {observed_pipe[RowLatency-1:1], hold_observed};
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[RowLatency-1:0], take};
    end
  end

  tdpd_pow #(
      .Orders(PowOrders)
  ) u_pow_u (
      .clk   (clk),
      .enable(1'b1),
      .sample(hold_u),
      .pow   (pow_u)
  );

  tdpd_pow #(
      .Orders(PowOrders)
  ) u_pow_yc (
      .clk   (clk),
      .enable(1'b1),
      .sample(hold_yc),
      .pow   (pow_yc)
  );

  // ---------------------------------------------------------------------------
  // Buffer
  // ---------------------------------------------------------------------------
  entry_t [Depth-1:0] buffer_u;
  entry_t [Depth-1:0] buffer_yc;
  sample_t [Depth-1:0] buffer_z;
  logic [Depth-1:0] buffer_observed;
  logic [IndexWidth-1:0] write_index;
  logic [IndexWidth-1:0] read_index;
  logic [CountWidth-1:0] stored;
  logic [CountWidth-1:0] pending;
  logic push;

  assign push = valid_pipe[RowLatency];

  always_ff @(posedge clk) begin
    if (push) begin
      buffer_u[write_index].value  <= u_pipe[RowLatency];
      buffer_yc[write_index].value <= yc_pipe[RowLatency];
      buffer_z[write_index]        <= z_pipe[RowLatency];
      buffer_observed[write_index] <= observed_pipe[RowLatency];
      buffer_u[write_index].rows   <= {pow_u, RowWidth'(1 << (RowWidth - 1))};
      buffer_yc[write_index].rows  <= {pow_yc, RowWidth'(1 << (RowWidth - 1))};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      write_index <= '0;
      read_index  <= '0;
      stored      <= '0;
      pending     <= '0;
    end else begin
      if (push) write_index <= write_index + 1'b1;
      if (pop && stored != '0) read_index <= read_index + 1'b1;
      stored  <= stored + CountWidth'(push) - CountWidth'(pop && stored != '0);
      pending <= pending + CountWidth'(take) - CountWidth'(pop && stored != '0);
    end
  end

  assign room          = (pending < CountWidth'(Depth));
  assign available     = (stored != '0);
  assign empty         = (pending == '0);
  assign head_u        = buffer_u[read_index];
  assign head_yc       = buffer_yc[read_index];
  assign head_z        = buffer_z[read_index];
  assign head_observed = buffer_observed[read_index];

endmodule
