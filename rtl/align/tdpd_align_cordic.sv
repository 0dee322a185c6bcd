// =============================================================================
// tdpd_align_cordic.sv : sequential CORDIC, vectoring and rotating
// =============================================================================

module tdpd_align_cordic #(
    parameter  int unsigned Width      = 48,
    localparam int unsigned LowWidth   = Width / 2,
    localparam int unsigned AngleWidth = 20,
    localparam int unsigned Iterations = 18
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         start,
    input  logic                         rotate,
    input  logic signed [     Width-1:0] x_in,
    input  logic signed [     Width-1:0] y_in,
    input  logic        [AngleWidth-1:0] angle_in,
    output logic                         busy,
    output logic                         done,
    output logic signed [     Width-1:0] x_out,
    output logic signed [     Width-1:0] y_out,
    output logic        [AngleWidth-1:0] angle_out
);

  localparam logic signed [AngleWidth-1:0] Quarter = AngleWidth'(1 << (AngleWidth - 2));
  localparam logic signed [AngleWidth-1:0] Half = AngleWidth'(1 << (AngleWidth - 1));

  typedef enum logic [2:0] {
    CORDIC_IDLE,
    CORDIC_PRE,
    CORDIC_SHIFT,
    CORDIC_LOW,
    CORDIC_HIGH
  } cordic_state_e;

  // atan(2^-i) in 2^-20 turn
  localparam logic [Iterations-1:0][AngleWidth-1:0] Atan = {
    20'd1,
    20'd3,
    20'd5,
    20'd10,
    20'd20,
    20'd41,
    20'd81,
    20'd163,
    20'd326,
    20'd652,
    20'd1304,
    20'd2607,
    20'd5213,
    20'd10417,
    20'd20753,
    20'd40884,
    20'd77376,
    20'd131072
  };

  // index is five bits wide, so the steps read a table of 32 with zero past the last
  localparam int unsigned TableDepth = 32;
  localparam logic [TableDepth-1:0][AngleWidth-1:0] AtanTable = {
    {((TableDepth - Iterations) * AngleWidth) {1'b0}}, Atan
  };

  cordic_state_e                      state;
  logic                               mode_rotate;
  logic signed   [         Width-1:0] x;
  logic signed   [         Width-1:0] y;
  logic signed   [    AngleWidth-1:0] angle;
  logic          [               4:0] index;
  logic                               go_positive;
  logic                               positive;
  logic                               x_adds;
  logic signed   [         Width-1:0] x_step;
  logic signed   [         Width-1:0] y_step;
  logic          [      LowWidth-1:0] x_operand;
  logic          [      LowWidth-1:0] y_operand;
  logic          [Width-LowWidth-1:0] x_operand_high;
  logic          [Width-LowWidth-1:0] y_operand_high;
  logic                               x_carry;
  logic                               y_carry;

  assign busy           = (state != CORDIC_IDLE);
  assign x_out          = x;
  assign y_out          = y;
  assign angle_out      = angle;

  // rotating drives the residual angle to zero, vectoring drives y to zero
  assign go_positive    = mode_rotate ? !angle[AngleWidth-1] : !y[Width-1];

  // each step adds or subtracts the shifted other coordinate, one half per cycle
  assign x_adds         = mode_rotate ^ positive;
  assign x_operand      = x_adds ? y_step[LowWidth-1:0] : ~y_step[LowWidth-1:0];
  assign y_operand      = x_adds ? ~x_step[LowWidth-1:0] : x_step[LowWidth-1:0];
  assign x_operand_high = x_adds ? y_step[Width-1:LowWidth] : ~y_step[Width-1:LowWidth];
  assign y_operand_high = x_adds ? ~x_step[Width-1:LowWidth] : x_step[Width-1:LowWidth];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state       <= CORDIC_IDLE;
      mode_rotate <= 1'b0;
      x           <= '0;
      y           <= '0;
      angle       <= '0;
      index       <= '0;
      positive    <= 1'b0;
      x_step      <= '0;
      y_step      <= '0;
      x_carry     <= 1'b0;
      y_carry     <= 1'b0;
      done        <= 1'b0;
    end else begin
      done <= 1'b0;
      case (state)
        CORDIC_IDLE: begin
          if (start) begin
            state       <= CORDIC_PRE;
            mode_rotate <= rotate;
            x           <= x_in;
            y           <= y_in;
            angle       <= rotate ? angle_in : '0;
          end
        end
        CORDIC_PRE: begin
          if (mode_rotate) begin
            if (angle > Quarter) begin
              x     <= -x;
              y     <= -y;
              angle <= angle - Half;
            end else if (angle < -Quarter) begin
              x     <= -x;
              y     <= -y;
              angle <= angle + Half;
            end
          end else if (x < 0) begin
            x     <= -x;
            y     <= -y;
            angle <= Half;
          end
          index <= '0;
          state <= CORDIC_SHIFT;
        end
        CORDIC_SHIFT: begin
          x_step   <= x >>> index;
          y_step   <= y >>> index;
          positive <= go_positive;
          state    <= CORDIC_LOW;
        end
        CORDIC_LOW: begin
          {x_carry, x[LowWidth-1:0]} <= {1'b0, x[LowWidth-1:0]} + {1'b0, x_operand}
              + (LowWidth + 1)'(!x_adds);
          {y_carry, y[LowWidth-1:0]} <= {1'b0, y[LowWidth-1:0]} + {1'b0, y_operand}
              + (LowWidth + 1)'(x_adds);
          if (positive) begin
            angle <= mode_rotate ? angle - AtanTable[index] : angle + AtanTable[index];
          end else begin
            angle <= mode_rotate ? angle + AtanTable[index] : angle - AtanTable[index];
          end
          state <= CORDIC_HIGH;
        end
        CORDIC_HIGH: begin
          x[Width-1:LowWidth] <= x[Width-1:LowWidth] + x_operand_high
              + (Width - LowWidth)'(x_carry);
          y[Width-1:LowWidth] <= y[Width-1:LowWidth] + y_operand_high
              + (Width - LowWidth)'(y_carry);
          if (index == 5'(Iterations - 1)) begin
            state <= CORDIC_IDLE;
            done  <= 1'b1;
          end else begin
            index <= index + 1'b1;
            state <= CORDIC_SHIFT;
          end
        end
        default: state <= CORDIC_IDLE;
      endcase
    end
  end

endmodule
