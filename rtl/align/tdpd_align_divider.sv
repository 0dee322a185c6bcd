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

  typedef enum logic [1:0] {
    DIV_IDLE,
    DIV_RANGE,
    DIV_ITERATE
  } div_state_e;

  div_state_e                 state;
  logic       [ RemWidth-1:0] remainder;
  logic       [ RemWidth-1:0] divisor;
  logic       [BitsWidth-1:0] index;
  logic       [BitsWidth-1:0] width;
  logic                       zero_den;

  assign busy = (state != DIV_IDLE);

  // Quotient bits come out MSB first, one per cycle. The range check saves
  // the iterations above the requested width and gives the saturated value.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state     <= DIV_IDLE;
      remainder <= '0;
      divisor   <= '0;
      index     <= '0;
      width     <= '0;
      zero_den  <= 1'b0;
      quotient  <= '0;
      done      <= 1'b0;
    end else begin
      done <= 1'b0;
      case (state)
        DIV_IDLE: begin
          if (start) begin
            state     <= DIV_RANGE;
            remainder <= RemWidth'(numerator);
            divisor   <= RemWidth'(denominator) << bits;
            width     <= bits;
            zero_den  <= (denominator == '0);
            quotient  <= '0;
          end
        end
        DIV_RANGE: begin
          if (zero_den) begin
            state <= DIV_IDLE;
            done  <= 1'b1;
          end else if (remainder >= divisor) begin
            quotient <= QuotWidth'((1 << width) - 1);
            state    <= DIV_IDLE;
            done     <= 1'b1;
          end else if (width == '0) begin
            state <= DIV_IDLE;
            done  <= 1'b1;
          end else begin
            divisor <= divisor >> 1;
            index   <= width - 1'b1;
            state   <= DIV_ITERATE;
          end
        end
        DIV_ITERATE: begin
          if (remainder >= divisor) begin
            remainder                    <= remainder - divisor;
            quotient[IndexWidth'(index)] <= 1'b1;
          end
          divisor <= divisor >> 1;
          if (index == '0) begin
            state <= DIV_IDLE;
            done  <= 1'b1;
          end else begin
            index <= index - 1'b1;
          end
        end
        default: state <= DIV_IDLE;
      endcase
    end
  end

endmodule
