// =============================================================================
// tdpd_cfr_window.sv : CFR register window and counters
// =============================================================================

module tdpd_cfr_window
  import tdpd_pkg::*;
  import tdpd_cfr_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic           [ Lanes-1:0] clipped,
    input logic           [Phases-1:0] over_a,
    input logic           [Phases-1:0] over_b,
          tdpd_win_if.dev              win
);

  localparam int unsigned WordLsb = 2;

  typedef enum logic [1:0] {
    REG_CLIP_COUNT   = 2'd0,
    REG_OVER_COUNT_A = 2'd1,
    REG_OVER_COUNT_B = 2'd2,
    REG_NONE         = 2'd3
  } reg_e;

  reg_e                  target;
  logic                  clear_clip;
  logic                  clear_over_a;
  logic                  clear_over_b;
  logic [CountWidth-1:0] clip_count;
  logic [CountWidth-1:0] over_count_a;
  logic [CountWidth-1:0] over_count_b;
  logic                  clip_grew;
  logic                  over_a_grew;
  logic                  over_b_grew;
  logic [          31:0] read_value;

  // ---------------------------------------------------------------------------
  // Decode
  // ---------------------------------------------------------------------------
  always_comb begin
    case (win.addr[WinAddrWidth-1:WordLsb])
      AddrClipCount[WinAddrWidth-1:WordLsb]:  target = REG_CLIP_COUNT;
      AddrOverCountA[WinAddrWidth-1:WordLsb]: target = REG_OVER_COUNT_A;
      AddrOverCountB[WinAddrWidth-1:WordLsb]: target = REG_OVER_COUNT_B;
      default:                                target = REG_NONE;
    endcase
  end

  assign clear_clip   = win.req && win.write && target == REG_CLIP_COUNT;
  assign clear_over_a = win.req && win.write && target == REG_OVER_COUNT_A;
  assign clear_over_b = win.req && win.write && target == REG_OVER_COUNT_B;

  always_comb begin
    case (target)
      REG_CLIP_COUNT:   read_value = clip_count;
      REG_OVER_COUNT_A: read_value = over_count_a;
      REG_OVER_COUNT_B: read_value = over_count_b;
      default:          read_value = '0;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  tdpd_cfr_counter #(
      .Inputs(Lanes)
  ) u_clip_count (
      .clk  (clk),
      .rst_n(rst_n),
      .hits (clipped),
      .clear(clear_clip),
      .count(clip_count),
      .grew (clip_grew)
  );

  tdpd_cfr_counter #(
      .Inputs(Phases)
  ) u_over_count_a (
      .clk  (clk),
      .rst_n(rst_n),
      .hits (over_a),
      .clear(clear_over_a),
      .count(over_count_a),
      .grew (over_a_grew)
  );

  tdpd_cfr_counter #(
      .Inputs(Phases)
  ) u_over_count_b (
      .clk  (clk),
      .rst_n(rst_n),
      .hits (over_b),
      .clear(clear_over_b),
      .count(over_count_b),
      .grew (over_b_grew)
  );

  // ---------------------------------------------------------------------------
  // Response
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      win.ack   <= 1'b0;
      win.err   <= 1'b0;
      win.rdata <= '0;
    end else begin
      win.ack   <= win.req;
      win.err   <= win.req && target == REG_NONE;
      win.rdata <= (win.req && !win.write) ? read_value : '0;
    end
  end

  always_comb begin
    win.events             = '0;
    win.events[EventClip]  = clip_grew;
    win.events[EventOverA] = over_a_grew;
    win.events[EventOverB] = over_b_grew;
  end

endmodule
