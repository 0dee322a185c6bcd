// =============================================================================
// tdpd_act_win.sv : actuator register window and saturation counter
// =============================================================================

module tdpd_act_win
  import tdpd_pkg::*;
#(
    localparam int unsigned GainWidth = 17
) (
    input logic                           clk,
    input logic                           rst_n,
          tdpd_win_if.dev                 win,
    input logic           [    Lanes-1:0] saturated,
    input logic           [GainWidth-1:0] gain,
    input logic                           falling,
    input logic                           at_unity,
    input logic                           at_floor,
    input logic                           out_tag
);

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------
  localparam int unsigned WordWidth = WinAddrWidth - 2;

  typedef enum logic [WordWidth-1:0] {
    WORD_STATUS    = WordWidth'(0),
    WORD_GAIN      = WordWidth'(1),
    WORD_SAT_COUNT = WordWidth'(2),
    WORD_CONTROL   = WordWidth'(3)
  } word_e;

  localparam int unsigned StatusAtUnity = 0;
  localparam int unsigned StatusAtFloor = 1;
  localparam int unsigned StatusFalling = 2;
  localparam int unsigned StatusOutBank = 3;
  localparam int unsigned ControlClear = 0;

  localparam int unsigned EventSaturate = 0;
  localparam int unsigned EventAtFloor = 1;
  localparam int unsigned EventAtUnity = 2;

  localparam int unsigned CountWidth = 32;
  localparam int unsigned AddWidth = $clog2(Lanes + 1);

  // ---------------------------------------------------------------------------
  // Decode
  // ---------------------------------------------------------------------------
  logic [ WordWidth-1:0] word;
  logic                  mapped;
  logic [          31:0] read_value;
  logic                  clear;
  logic [CountWidth-1:0] sat_count;

  assign word = win.addr[WinAddrWidth-1:2];

  always_comb begin
    mapped     = 1'b1;
    read_value = '0;
    case (word)
      WORD_STATUS: begin
        read_value[StatusAtUnity] = at_unity;
        read_value[StatusAtFloor] = at_floor;
        read_value[StatusFalling] = falling;
        read_value[StatusOutBank] = out_tag;
      end
      WORD_GAIN: begin
        read_value[GainWidth-1:0] = gain;
      end
      WORD_SAT_COUNT: begin
        read_value = sat_count;
      end
      WORD_CONTROL: begin
        read_value = '0;
      end
      default: begin
        mapped = 1'b0;
      end
    endcase
  end

  assign clear = win.req && win.write && (word == WORD_CONTROL) && win.wstrb[0]
      && win.wdata[ControlClear];

  // ---------------------------------------------------------------------------
  // Response, one cycle after the request
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      win.ack   <= 1'b0;
      win.err   <= 1'b0;
      win.rdata <= '0;
    end else begin
      win.ack   <= win.req;
      win.err   <= win.req && !mapped;
      win.rdata <= (win.req && !win.write) ? read_value : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Saturation counter
  // ---------------------------------------------------------------------------
  // A clear keeps the samples saturated in its own cycle.
  logic [AddWidth-1:0] increment;
  logic [CountWidth:0] sum;

  always_comb begin
    increment = '0;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      increment = increment + AddWidth'(saturated[lane]);
    end
    sum = (CountWidth + 1)'(sat_count) + (CountWidth + 1)'(increment);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sat_count <= '0;
    end else if (clear) begin
      sat_count <= CountWidth'(increment);
    end else begin
      sat_count <= sum[CountWidth] ? '1 : sum[CountWidth-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  logic                 at_unity_last;
  logic                 at_floor_last;
  logic [WinEvents-1:0] events_next;

  always_comb begin
    events_next                = '0;
    events_next[EventSaturate] = (increment != '0);
    events_next[EventAtFloor]  = at_floor && !at_floor_last && falling;
    events_next[EventAtUnity]  = at_unity && !at_unity_last;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      at_unity_last <= 1'b1;
      at_floor_last <= 1'b0;
      win.events    <= '0;
    end else begin
      at_unity_last <= at_unity;
      at_floor_last <= at_floor;
      win.events    <= events_next;
    end
  end

endmodule
