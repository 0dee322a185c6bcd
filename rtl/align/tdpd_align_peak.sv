// =============================================================================
// tdpd_align_peak.sv : serial |c|^2, peak, lobe and neighbour search
// =============================================================================

module tdpd_align_peak
  import tdpd_pkg::*;
#(
    localparam int unsigned Lanes32     = AlignLagLanes,
    localparam int unsigned CorrWidth   = AlignCorrWidth,
    localparam int unsigned PowerWidth  = AlignPowerWidth,
    localparam int unsigned EnergyWidth = AlignEnergyWidth,
    localparam int unsigned LagWidth    = AlignLagWidth,
    localparam int unsigned Neighbours  = AlignNeighbours
) (
    input logic clk,
    input logic rst_n,
    input logic abort,
    input logic scan_start,

    input  logic                                              load,
    input  logic                                              load_last,
    input  logic signed [   LagWidth-1:0]                     load_lag,
    input  logic        [            5:0]                     load_count,
    input  logic signed [    Lanes32-1:0][1:0][CorrWidth-1:0] load_corr,
    input  logic        [EnergyWidth-1:0]                     load_energy,
    output logic                                              ready,

    output logic                                              done,
    output logic signed [   LagWidth-1:0]                     peak_lag,
    output logic        [ PowerWidth-1:0]                     peak_power,
    output logic        [ PowerWidth-1:0]                     side_power,
    output logic        [ PowerWidth-1:0]                     minus_power,
    output logic        [ PowerWidth-1:0]                     plus_power,
    output logic        [EnergyWidth-1:0]                     peak_energy,
    output logic signed [ Neighbours-1:0][1:0][CorrWidth-1:0] neighbours
);

  localparam int unsigned SquareWidth = 2 * CorrWidth;
  localparam int unsigned HalfWidth = PowerWidth / 2;
  localparam int unsigned Lookahead = (Neighbours - 1) / 2;

  typedef logic signed [1:0][CorrWidth-1:0] corr_t;

  typedef struct packed {
    logic                       valid;
    logic                       last;
    logic signed [LagWidth-1:0] lag;
    corr_t                      corr;
    logic [EnergyWidth-1:0]     energy;
  } item_t;

  // hold and shift out
  corr_t       [    Lanes32-1:0] hold;
  logic        [            5:0] remaining;
  logic signed [   LagWidth-1:0] next_lag;
  logic                          hold_last;
  logic        [EnergyWidth-1:0] hold_energy;

  item_t                         stage_1;
  item_t                         stage_2;
  item_t                         stage_3;
  item_t                         stage_4;
  item_t                         stage_5;
  logic        [SquareWidth-1:0] square_re;
  logic        [SquareWidth-1:0] square_im;
  logic        [  HalfWidth-1:0] power_low;
  logic                          power_carry;
  logic        [  HalfWidth-1:0] high_re;
  logic        [  HalfWidth-1:0] high_im;
  logic        [ PowerWidth-1:0] power;

  assign ready = (remaining == '0);

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      hold        <= '0;
      remaining   <= '0;
      next_lag    <= '0;
      hold_last   <= 1'b0;
      hold_energy <= '0;
      stage_1     <= '0;
    end else begin
      stage_1 <= '0;
      if (load) begin
        for (int j = 0; j < Lanes32; j++) begin
          hold[j] <= load_corr[j];
        end
        remaining   <= load_count;
        next_lag    <= load_lag;
        hold_last   <= load_last;
        hold_energy <= load_energy;
      end else if (remaining != '0) begin
        for (int j = 0; j < Lanes32 - 1; j++) begin
          hold[j] <= hold[j+1];
        end
        remaining      <= remaining - 1'b1;
        next_lag       <= next_lag + 1'b1;
        stage_1.valid  <= 1'b1;
        stage_1.last   <= hold_last && (remaining == 6'd1);
        stage_1.lag    <= next_lag;
        stage_1.corr   <= hold[0];
        stage_1.energy <= hold_energy;
      end
    end
  end

  // squared magnitude, each square in two stages and the sum in two halves
  tdpd_align_square #(
      .Width(CorrWidth)
  ) u_square_re (
      .clk   (clk),
      .value (stage_1.corr[0]),
      .square(square_re)
  );

  tdpd_align_square #(
      .Width(CorrWidth)
  ) u_square_im (
      .clk   (clk),
      .value (stage_1.corr[1]),
      .square(square_im)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      stage_2     <= '0;
      stage_3     <= '0;
      stage_4     <= '0;
      stage_5     <= '0;
      power_low   <= '0;
      power_carry <= 1'b0;
      high_re     <= '0;
      high_im     <= '0;
      power       <= '0;
    end else begin
      stage_2 <= stage_1;
      stage_3 <= stage_2;
      {power_carry, power_low} <= {1'b0, square_re[HalfWidth-1:0]}
          + {1'b0, square_im[HalfWidth-1:0]};
      high_re <= square_re[SquareWidth-1:HalfWidth];
      high_im <= square_im[SquareWidth-1:HalfWidth];
      stage_4 <= stage_3;
      power <= {high_re + high_im + HalfWidth'(power_carry), power_low};
      stage_5 <= stage_4;
    end
  end

  // lobe scan
  logic                   first;
  logic                   falling;
  logic                   have_peak;
  logic                   want_plus;
  logic                   closing;
  logic  [PowerWidth-1:0] previous;
  logic  [PowerWidth-1:0] lobe_max;
  logic  [PowerWidth-1:0] best;
  logic  [           2:0] countdown;
  corr_t [Neighbours-1:0] history;
  corr_t [Neighbours-1:0] history_next;
  logic                   new_peak;
  logic                   close_lobe;

  assign new_peak   = stage_5.valid && (!have_peak || (power > peak_power));
  assign close_lobe = stage_5.valid && !first && falling && (power > previous);

  always_comb begin
    history_next = history;
    if (stage_5.valid || closing) begin
      for (int k = 0; k < Neighbours - 1; k++) begin
        history_next[k] = history[k+1];
      end
      history_next[Neighbours-1] = closing ? '0 : stage_5.corr;
    end
  end

  function automatic void rank(input logic [PowerWidth-1:0] value, inout logic [PowerWidth-1:0] top,
                               inout logic [PowerWidth-1:0] second);
    if (value > top) begin
      second = top;
      top    = value;
    end else if (value > second) begin
      second = value;
    end
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n || abort || scan_start) begin
      first       <= 1'b1;
      falling     <= 1'b0;
      have_peak   <= 1'b0;
      want_plus   <= 1'b0;
      closing     <= 1'b0;
      previous    <= '0;
      lobe_max    <= '0;
      best        <= '0;
      side_power  <= '0;
      countdown   <= '0;
      history     <= '0;
      neighbours  <= '0;
      peak_lag    <= '0;
      peak_power  <= '0;
      minus_power <= '0;
      plus_power  <= '0;
      peak_energy <= '0;
      done        <= 1'b0;
    end else begin
      logic [PowerWidth-1:0] top;
      logic [PowerWidth-1:0] second;
      top    = best;
      second = side_power;
      done <= 1'b0;

      if (stage_5.valid) begin
        first    <= 1'b0;
        previous <= power;
        history  <= history_next;
        if (close_lobe) begin
          rank(lobe_max, top, second);
          lobe_max <= power;
          falling  <= 1'b0;
        end else begin
          lobe_max <= (first || (power > lobe_max)) ? power : lobe_max;
          if (!first && (power < previous)) begin
            falling <= 1'b1;
          end
        end

        if (new_peak) begin
          have_peak   <= 1'b1;
          peak_lag    <= stage_5.lag;
          peak_power  <= power;
          peak_energy <= stage_5.energy;
          minus_power <= first ? '0 : previous;
          plus_power  <= '0;
          want_plus   <= 1'b1;
          countdown   <= 3'(Lookahead);
        end else begin
          if (want_plus) begin
            plus_power <= power;
            want_plus  <= 1'b0;
          end
          if (countdown != '0) begin
            countdown <= countdown - 1'b1;
            if (countdown == 3'd1) begin
              neighbours <= history_next;
            end
          end
        end

        // the last lobe closes after the last lag
        if (stage_5.last) begin
          if (close_lobe) begin
            rank(power, top, second);
          end else begin
            rank((first || (power > lobe_max)) ? power : lobe_max, top, second);
          end
          closing <= 1'b1;
        end
        best       <= top;
        side_power <= second;
      end else if (closing) begin
        // pad lags above +257 with zeros for the neighbour window
        if (countdown != '0) begin
          history   <= history_next;
          countdown <= countdown - 1'b1;
          if (countdown == 3'd1) begin
            neighbours <= history_next;
          end
        end else begin
          closing <= 1'b0;
          done    <= 1'b1;
        end
      end
    end
  end

endmodule
