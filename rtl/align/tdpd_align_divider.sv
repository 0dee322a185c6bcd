// =============================================================================
// tdpd_align_divider.sv : sequential restoring divider, saturating quotient
// =============================================================================

module tdpd_align_divider #(
    parameter  int unsigned NumWidth   = 68,
    parameter  int unsigned DenWidth   = 52,
    parameter  int unsigned QuotWidth  = 16,
    localparam int unsigned ShiftWidth = DenWidth + QuotWidth + 1,
    localparam int unsigned BitsWidth  = $clog2(QuotWidth + 1),
    localparam int unsigned IndexWidth = $clog2(QuotWidth)
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 start,
    input  logic [ NumWidth-1:0] numerator,
    input  logic [ DenWidth-1:0] denominator,
    input  logic [BitsWidth-1:0] bits,
    output logic                 busy,
    output logic                 done,
    output logic [QuotWidth-1:0] quotient
);

  localparam int unsigned RemWidth = (NumWidth > ShiftWidth) ? NumWidth : ShiftWidth;
  localparam int unsigned LowWidth = (RemWidth + 1) / 2;
  localparam int unsigned HighWidth = RemWidth - LowWidth;

  typedef enum logic [2:0] {
    DIV_IDLE,
    DIV_RANGE_LOW,
    DIV_RANGE_HIGH,
    DIV_LOW,
    DIV_HIGH
  } div_state_e;

  div_state_e                 state;
  logic       [ RemWidth-1:0] remainder;
  logic       [ RemWidth-1:0] divisor;
  logic       [BitsWidth-1:0] index;
  logic       [BitsWidth-1:0] width;
  logic                       zero_den;
  logic       [ LowWidth-1:0] low_difference;
  logic                       low_borrow;
  logic       [   LowWidth:0] low_next;
  logic       [  HighWidth:0] high_next;
  logic                       below;

  assign busy = (state != DIV_IDLE);

  // Each compare of remainder and divisor takes two cycles. The low half is
  // subtracted first and its borrow registered, so no 69-bit subtract has to
  // fit in one clock period.
  assign low_next = {1'b0, remainder[LowWidth-1:0]} - {1'b0, divisor[LowWidth-1:0]};
  assign high_next = {1'b0, remainder[RemWidth-1:LowWidth]} - {1'b0, divisor[RemWidth-1:LowWidth]}
      - (HighWidth + 1)'(low_borrow);
  assign below = high_next[HighWidth];

  // Quotient bits come out MSB first, one per two cycles. The range check saves
  // the iterations above the requested width and gives the saturated value.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state          <= DIV_IDLE;
      remainder      <= '0;
      divisor        <= '0;
      index          <= '0;
      width          <= '0;
      zero_den       <= 1'b0;
      quotient       <= '0;
      low_difference <= '0;
      low_borrow     <= 1'b0;
      done           <= 1'b0;
    end else begin
      done <= 1'b0;
      case (state)
        DIV_IDLE: begin
          if (start) begin
            state     <= DIV_RANGE_LOW;
            remainder <= RemWidth'(numerator);
            divisor   <= RemWidth'(denominator) << bits;
            width     <= bits;
            zero_den  <= (denominator == '0);
            quotient  <= '0;
          end
        end
        DIV_RANGE_LOW: begin
          if (zero_den) begin
            state <= DIV_IDLE;
            done  <= 1'b1;
          end else begin
            low_difference <= low_next[LowWidth-1:0];
            low_borrow     <= low_next[LowWidth];
            state          <= DIV_RANGE_HIGH;
          end
        end
        DIV_RANGE_HIGH: begin
          if (!below) begin
            quotient <= QuotWidth'((1 << width) - 1);
            state    <= DIV_IDLE;
            done     <= 1'b1;
          end else if (width == '0) begin
            state <= DIV_IDLE;
            done  <= 1'b1;
          end else begin
            divisor <= divisor >> 1;
            index   <= width - 1'b1;
            state   <= DIV_LOW;
          end
        end
        DIV_LOW: begin
          low_difference <= low_next[LowWidth-1:0];
          low_borrow     <= low_next[LowWidth];
          state          <= DIV_HIGH;
        end
        DIV_HIGH: begin
          if (!below) begin
            remainder                    <= {high_next[HighWidth-1:0], low_difference};
            quotient[IndexWidth'(index)] <= 1'b1;
          end
          divisor <= divisor >> 1;
          if (index == '0) begin
            state <= DIV_IDLE;
            done  <= 1'b1;
          end else begin
            index <= index - 1'b1;
            state <= DIV_LOW;
          end
        end
        default: state <= DIV_IDLE;
      endcase
    end
  end

endmodule
