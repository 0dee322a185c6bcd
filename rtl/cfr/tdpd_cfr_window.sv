// =============================================================================
// tdpd_cfr_window.sv : CFR register window, counters and table access
// =============================================================================

module tdpd_cfr_window
  import tdpd_pkg::*;
  import tdpd_cfr_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic           [         Lanes-1:0] clipped,
    input  logic           [        Phases-1:0] over_a,
    input  logic           [        Phases-1:0] over_b,
    input  logic           [        Phases-1:0] found_a,
    input  logic           [        Phases-1:0] found_b,
    input  logic                                cancelled_a,
    input  logic                                cancelled_b,
    input  logic           [PeakCountWidth-1:0] dropped_a,
    input  logic           [PeakCountWidth-1:0] dropped_b,
    output table_req_t                          table_req_a,
    output table_req_t                          table_req_b,
    input  table_rsp_t                          table_rsp_a,
    input  table_rsp_t                          table_rsp_b,
           tdpd_win_if.dev                      win
);

  localparam int unsigned WordLsb = 2;
  localparam int unsigned DropHits = Phases / 2;

  typedef enum logic [3:0] {
    REG_CLIP_COUNT     = 4'd0,
    REG_OVER_COUNT_A   = 4'd1,
    REG_OVER_COUNT_B   = 4'd2,
    REG_PEAK_COUNT_A   = 4'd3,
    REG_CANCEL_COUNT_A = 4'd4,
    REG_DROP_COUNT_A   = 4'd5,
    REG_PEAK_COUNT_B   = 4'd6,
    REG_CANCEL_COUNT_B = 4'd7,
    REG_DROP_COUNT_B   = 4'd8,
    REG_PULSE_A        = 4'd9,
    REG_PULSE_B        = 4'd10,
    REG_NONE           = 4'd15
  } reg_e;

  localparam int unsigned Counters = 9;

  reg_e                                      target;
  logic       [Counters-1:0]                 clear;
  logic       [Counters-1:0][CountWidth-1:0] count;
  logic       [Counters-1:0]                 grew;
  logic       [DropHits-1:0]                 drop_hits_a;
  logic       [DropHits-1:0]                 drop_hits_b;
  logic                                      local_req;
  logic       [        31:0]                 read_value;
  table_req_t                                table_req;

  // ---------------------------------------------------------------------------
  // Decode
  // ---------------------------------------------------------------------------
  always_comb begin
    case (win.addr[WinAddrWidth-1:WordLsb])
      AddrClipCount[WinAddrWidth-1:WordLsb]:    target = REG_CLIP_COUNT;
      AddrOverCountA[WinAddrWidth-1:WordLsb]:   target = REG_OVER_COUNT_A;
      AddrOverCountB[WinAddrWidth-1:WordLsb]:   target = REG_OVER_COUNT_B;
      AddrPeakCountA[WinAddrWidth-1:WordLsb]:   target = REG_PEAK_COUNT_A;
      AddrCancelCountA[WinAddrWidth-1:WordLsb]: target = REG_CANCEL_COUNT_A;
      AddrDropCountA[WinAddrWidth-1:WordLsb]:   target = REG_DROP_COUNT_A;
      AddrPeakCountB[WinAddrWidth-1:WordLsb]:   target = REG_PEAK_COUNT_B;
      AddrCancelCountB[WinAddrWidth-1:WordLsb]: target = REG_CANCEL_COUNT_B;
      AddrDropCountB[WinAddrWidth-1:WordLsb]:   target = REG_DROP_COUNT_B;
      default: begin
        if (win.addr[WinAddrWidth-1:PulseRangeLsb] == AddrPulseA[WinAddrWidth-1:PulseRangeLsb])
          target = REG_PULSE_A;
        else if (win.addr[WinAddrWidth-1:PulseRangeLsb] == AddrPulseB[WinAddrWidth-1:PulseRangeLsb])
          target = REG_PULSE_B;
        else target = REG_NONE;
      end
    endcase
  end

  always_comb begin
    for (int c = 0; c < Counters; c++) clear[c] = win.req && win.write && target == reg_e'(c);
  end

  assign read_value = (int'(target) < Counters) ? count[target] : '0;
  assign local_req = win.req && target != REG_PULSE_A && target != REG_PULSE_B;

  // ---------------------------------------------------------------------------
  // Pulse tables
  // ---------------------------------------------------------------------------
  assign table_req.req = 1'b0;
  assign table_req.write = win.write;
  assign table_req.tap = win.addr[WordLsb+:TapIndexWidth];
  assign table_req.wdata = win.wdata;
  assign table_req.wstrb = win.wstrb;

  always_comb begin
    table_req_a     = table_req;
    table_req_b     = table_req;
    table_req_a.req = win.req && target == REG_PULSE_A;
    table_req_b.req = win.req && target == REG_PULSE_B;
  end

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int h = 0; h < DropHits; h++) begin
      drop_hits_a[h] = PeakCountWidth'(h) < dropped_a;
      drop_hits_b[h] = PeakCountWidth'(h) < dropped_b;
    end
  end

  tdpd_cfr_counter #(
      .Inputs(Lanes)
  ) u_clip_count (
      .clk  (clk),
      .rst_n(rst_n),
      .hits (clipped),
      .clear(clear[REG_CLIP_COUNT]),
      .count(count[REG_CLIP_COUNT]),
      .grew (grew[REG_CLIP_COUNT])
  );

  tdpd_cfr_counter #(
      .Inputs(Phases)
  ) u_over_count_a (
      .clk  (clk),
      .rst_n(rst_n),
      .hits (over_a),
      .clear(clear[REG_OVER_COUNT_A]),
      .count(count[REG_OVER_COUNT_A]),
      .grew (grew[REG_OVER_COUNT_A])
  );

  tdpd_cfr_counter #(
      .Inputs(Phases)
  ) u_over_count_b (
      .clk  (clk),
      .rst_n(rst_n),
      .hits (over_b),
      .clear(clear[REG_OVER_COUNT_B]),
      .count(count[REG_OVER_COUNT_B]),
      .grew (grew[REG_OVER_COUNT_B])
  );

  tdpd_cfr_counter #(
      .Inputs(Phases)
  ) u_peak_count_a (
      .clk  (clk),
      .rst_n(rst_n),
      .hits (found_a),
      .clear(clear[REG_PEAK_COUNT_A]),
      .count(count[REG_PEAK_COUNT_A]),
      .grew (grew[REG_PEAK_COUNT_A])
  );

  tdpd_cfr_counter #(
      .Inputs(1)
  ) u_cancel_count_a (
      .clk  (clk),
      .rst_n(rst_n),
      .hits (cancelled_a),
      .clear(clear[REG_CANCEL_COUNT_A]),
      .count(count[REG_CANCEL_COUNT_A]),
      .grew (grew[REG_CANCEL_COUNT_A])
  );

  tdpd_cfr_counter #(
      .Inputs(DropHits)
  ) u_drop_count_a (
      .clk  (clk),
      .rst_n(rst_n),
      .hits (drop_hits_a),
      .clear(clear[REG_DROP_COUNT_A]),
      .count(count[REG_DROP_COUNT_A]),
      .grew (grew[REG_DROP_COUNT_A])
  );

  tdpd_cfr_counter #(
      .Inputs(Phases)
  ) u_peak_count_b (
      .clk  (clk),
      .rst_n(rst_n),
      .hits (found_b),
      .clear(clear[REG_PEAK_COUNT_B]),
      .count(count[REG_PEAK_COUNT_B]),
      .grew (grew[REG_PEAK_COUNT_B])
  );

  tdpd_cfr_counter #(
      .Inputs(1)
  ) u_cancel_count_b (
      .clk  (clk),
      .rst_n(rst_n),
      .hits (cancelled_b),
      .clear(clear[REG_CANCEL_COUNT_B]),
      .count(count[REG_CANCEL_COUNT_B]),
      .grew (grew[REG_CANCEL_COUNT_B])
  );

  tdpd_cfr_counter #(
      .Inputs(DropHits)
  ) u_drop_count_b (
      .clk  (clk),
      .rst_n(rst_n),
      .hits (drop_hits_b),
      .clear(clear[REG_DROP_COUNT_B]),
      .count(count[REG_DROP_COUNT_B]),
      .grew (grew[REG_DROP_COUNT_B])
  );

  // ---------------------------------------------------------------------------
  // Response
  // ---------------------------------------------------------------------------
  logic        local_ack_q;
  logic        local_err_q;
  logic [31:0] local_rdata_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      local_ack_q   <= 1'b0;
      local_err_q   <= 1'b0;
      local_rdata_q <= '0;
    end else begin
      local_ack_q   <= local_req;
      local_err_q   <= local_req && target == REG_NONE;
      local_rdata_q <= (local_req && !win.write) ? read_value : '0;
    end
  end

  assign win.ack   = local_ack_q || table_rsp_a.ack || table_rsp_b.ack;
  assign win.err   = local_err_q || table_rsp_a.err || table_rsp_b.err;
  assign win.rdata = local_rdata_q | table_rsp_a.rdata | table_rsp_b.rdata;

  always_comb begin
    win.events             = '0;
    win.events[EventClip]  = grew[REG_CLIP_COUNT];
    win.events[EventOverA] = grew[REG_OVER_COUNT_A];
    win.events[EventOverB] = grew[REG_OVER_COUNT_B];
    win.events[EventDropA] = grew[REG_DROP_COUNT_A];
    win.events[EventDropB] = grew[REG_DROP_COUNT_B];
  end

  // found and cancelled peaks raise no event
  logic unused;
  assign unused = ^{grew[REG_PEAK_COUNT_A], grew[REG_CANCEL_COUNT_A], grew[REG_PEAK_COUNT_B],
                    grew[REG_CANCEL_COUNT_B]};

endmodule
