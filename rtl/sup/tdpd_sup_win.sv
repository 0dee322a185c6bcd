// =============================================================================
// tdpd_sup_win.sv : supervisor status, counters and events
// =============================================================================

module tdpd_sup_win
  import tdpd_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
           tdpd_win_if.dev        win,
    input  logic           [ 4:0] state,
    input  logic                  running,
    input  logic                  safe,
    input  logic                  frozen,
    input  logic                  tripped,
    input  logic                  pa_ready,
    input  logic                  baseline,
    input  logic                  verify_pending,
    input  logic                  best_known,
    input  freeze_e               reason,
    input  logic           [ 2:0] timeout_unit,
    input  logic signed    [15:0] system_nmse,
    input  logic signed    [15:0] pa_nmse,
    input  logic signed    [15:0] best_nmse,
    input  logic           [ 7:0] consecutive,
    input  logic                  recheck,
    input  logic                  start_refused,
    input  logic                  swap_refused,
    input  logic                  cycle_started,
    input  logic                  committed,
    input  logic                  rolled_back,
    input  logic                  froze,
    input  logic                  accepted,
    input  logic                  held,
    input  logic                  learning_stopped,
    input  logic                  trip_event,
    input  logic                  timed_out,
    input  logic                  saturated,
    output logic           [31:0] pass_timeout
);

  // ---------------------------------------------------------------------------
  // Window map
  // ---------------------------------------------------------------------------
  localparam logic [WinAddrWidth-1:0] AddrStatus = 16'h0000;
  localparam logic [WinAddrWidth-1:0] AddrPassTimeout = 16'h0004;
  localparam logic [WinAddrWidth-1:0] AddrCycles = 16'h0008;
  localparam logic [WinAddrWidth-1:0] AddrAccepted = 16'h000C;
  localparam logic [WinAddrWidth-1:0] AddrCommits = 16'h0010;
  localparam logic [WinAddrWidth-1:0] AddrRollbacks = 16'h0014;
  localparam logic [WinAddrWidth-1:0] AddrFreezes = 16'h0018;
  localparam logic [WinAddrWidth-1:0] AddrTimeouts = 16'h001C;
  localparam logic [WinAddrWidth-1:0] AddrSystemNmse = 16'h0020;
  localparam logic [WinAddrWidth-1:0] AddrPaNmse = 16'h0024;
  localparam logic [WinAddrWidth-1:0] AddrBestNmse = 16'h0028;
  localparam logic [WinAddrWidth-1:0] AddrConsecutive = 16'h002C;
  localparam logic [WinAddrWidth-1:0] AddrRechecks = 16'h0030;

  localparam logic [31:0] PassTimeoutReset = 32'h0010_0000;

  // events
  localparam int unsigned EvRefused = 0;
  localparam int unsigned EvFrozen = 1;
  localparam int unsigned EvRollback = 2;
  localparam int unsigned EvAccepted = 3;
  localparam int unsigned EvStopped = 4;
  localparam int unsigned EvTrip = 5;
  localparam int unsigned EvTimeout = 6;
  localparam int unsigned EvSaturate = 7;

  localparam int unsigned Counters = 7;

  typedef enum logic [2:0] {
    COUNT_CYCLES    = 3'd0,
    COUNT_ACCEPTED  = 3'd1,
    COUNT_COMMITS   = 3'd2,
    COUNT_ROLLBACKS = 3'd3,
    COUNT_FREEZES   = 3'd4,
    COUNT_TIMEOUTS  = 3'd5,
    COUNT_RECHECKS  = 3'd6
  } counter_e;

  typedef struct packed {
    logic       reserved31;
    logic [2:0] timeout_unit;
    logic       reserved27;
    freeze_e    reason;
    logic [1:0] reserved22;
    logic       recheck;
    logic [4:0] state;
    logic       best_known;
    logic       verify_pending;
    logic       baseline;
    logic       pa_ready;
    logic       tripped;
    logic       frozen;
    logic       safe;
    logic       running;
    logic [4:0] reserved7;
    logic       saturated;
    logic       swap_refused;
    logic       start_refused;
  } status_t;

  // ---------------------------------------------------------------------------
  // Sticky flags
  // ---------------------------------------------------------------------------
  logic [2:0] sticky_q;
  logic [2:0] sticky_set;
  logic [2:0] sticky_clear;
  logic       write_status;
  logic       write_timeout;

  assign write_status  = win.req && win.write && (win.addr == AddrStatus);
  assign write_timeout = win.req && win.write && (win.addr == AddrPassTimeout);
  assign sticky_set    = {saturated, swap_refused, start_refused};
  assign sticky_clear  = (write_status && win.wstrb[0]) ? win.wdata[2:0] : 3'b000;

  // a flag set in the clearing cycle stays set
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sticky_q <= '0;
    end else begin
      sticky_q <= sticky_set | (sticky_q & ~sticky_clear);
    end
  end

  // ---------------------------------------------------------------------------
  // Engine pass bound
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_timeout <= PassTimeoutReset;
    end else if (write_timeout) begin
      for (int b = 0; b < 4; b++) begin
        if (win.wstrb[b]) begin
          pass_timeout[8*b+:8] <= win.wdata[8*b+:8];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  logic [Counters-1:0]       count_up;
  logic [Counters-1:0][31:0] count_q;

  always_comb begin
    count_up                  = '0;
    count_up[COUNT_CYCLES]    = cycle_started;
    count_up[COUNT_ACCEPTED]  = accepted;
    count_up[COUNT_COMMITS]   = committed;
    count_up[COUNT_ROLLBACKS] = rolled_back;
    count_up[COUNT_FREEZES]   = froze;
    count_up[COUNT_TIMEOUTS]  = timed_out;
    count_up[COUNT_RECHECKS]  = held;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q <= '0;
    end else begin
      for (int c = 0; c < Counters; c++) begin
        if (count_up[c]) begin
          count_q[c] <= count_q[c] + 32'd1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read mux
  // ---------------------------------------------------------------------------
  status_t        status;
  logic    [31:0] read_data;
  logic           read_hit;
  logic           write_hit;

  always_comb begin
    status                = '0;
    status.start_refused  = sticky_q[0];
    status.swap_refused   = sticky_q[1];
    status.saturated      = sticky_q[2];
    status.running        = running;
    status.safe           = safe;
    status.frozen         = frozen;
    status.tripped        = tripped;
    status.pa_ready       = pa_ready;
    status.baseline       = baseline;
    status.verify_pending = verify_pending;
    status.best_known     = best_known;
    status.state          = state;
    status.recheck        = recheck;
    status.reason         = reason;
    status.timeout_unit   = timeout_unit;
  end

  always_comb begin
    read_hit  = 1'b1;
    read_data = '0;
    case (win.addr)
      AddrStatus:      read_data = 32'(status);
      AddrPassTimeout: read_data = pass_timeout;
      AddrCycles:      read_data = count_q[COUNT_CYCLES];
      AddrAccepted:    read_data = count_q[COUNT_ACCEPTED];
      AddrCommits:     read_data = count_q[COUNT_COMMITS];
      AddrRollbacks:   read_data = count_q[COUNT_ROLLBACKS];
      AddrFreezes:     read_data = count_q[COUNT_FREEZES];
      AddrTimeouts:    read_data = count_q[COUNT_TIMEOUTS];
      AddrSystemNmse:  read_data = 32'(system_nmse);
      AddrPaNmse:      read_data = 32'(pa_nmse);
      AddrBestNmse:    read_data = 32'(best_nmse);
      AddrConsecutive: read_data = 32'(consecutive);
      AddrRechecks:    read_data = count_q[COUNT_RECHECKS];
      default:         read_hit = 1'b0;
    endcase
  end

  assign write_hit = (win.addr == AddrStatus) || (win.addr == AddrPassTimeout);

  // ---------------------------------------------------------------------------
  // Answer and events
  // ---------------------------------------------------------------------------
  logic [WinEvents-1:0] events_d;

  always_comb begin
    events_d             = '0;
    events_d[EvRefused]  = start_refused || swap_refused;
    events_d[EvFrozen]   = froze;
    events_d[EvRollback] = rolled_back;
    events_d[EvAccepted] = accepted;
    events_d[EvStopped]  = learning_stopped;
    events_d[EvTrip]     = trip_event;
    events_d[EvTimeout]  = timed_out;
    events_d[EvSaturate] = saturated;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      win.ack    <= 1'b0;
      win.rdata  <= '0;
      win.err    <= 1'b0;
      win.events <= '0;
    end else begin
      win.ack    <= win.req;
      win.rdata  <= (win.req && !win.write && read_hit) ? read_data : '0;
      win.err    <= win.req && (win.write ? !write_hit : !read_hit);
      win.events <= events_d;
    end
  end

endmodule
