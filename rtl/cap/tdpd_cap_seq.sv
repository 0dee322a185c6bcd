// =============================================================================
// tdpd_cap_seq.sv : capture sequencing, buffer writes and result
// =============================================================================

module tdpd_cap_seq
  import tdpd_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             start,
    input  logic                             manual,
    input  logic                             stop,
    input  logic                             trigger,
    input  logic                             expired,
    input  logic        [               4:0] length_k,
    input  logic        [              13:0] loop_delay,
    input  logic        [              15:0] overrange,
    input  logic        [    DecimWidth-1:0] decimation,
    input  logic        [              31:0] cycle,
    input  logic                             u_valid,
    input  group_t                           u_data,
    input  logic                             y_valid,
    input  group_t                           y_data,
    input  logic                             obs_valid,
    input  group_t                           obs_data,
    output logic                             busy,
    output logic                             cancel,
    output logic                             done,
    output cap_reason_e                      reason,
    output logic        [    CapAddrWidth:0] length,
    output logic        [              15:0] overrange_count,
    output logic        [ObsEnergyWidth-1:0] energy,
    output logic signed [ ObsFirstWidth-1:0] obs_first_offset,
    output logic                             triggered,
    output logic                             manual_capture,
    output logic        [              31:0] start_cycle,
    output logic        [               2:0] write_enable,
    output logic        [  CapWordWidth-1:0] write_word      [3],
    output group_t                           write_data      [3]
);

  // ---------------------------------------------------------------------------
  // Schedule in groups after the last group of the trigger window
  // ---------------------------------------------------------------------------
  localparam int unsigned PhaseWidth = 14;
  localparam int unsigned FirstPhase = 9;
  localparam int unsigned UStart = 72;
  localparam int unsigned YStart = UStart + LatAct + LatOutput;
  localparam int unsigned ObsStart = FirstPhase;
  localparam int unsigned LaneWidth = $clog2(Lanes);
  localparam int unsigned WordsPerK = 1024 / Lanes;

  typedef enum logic [1:0] {
    IDLE,
    WAIT,
    RUN,
    FINISH
  } state_e;

  state_e                  state_q;
  logic   [PhaseWidth-1:0] phase_q;
  logic   [PhaseWidth-1:0] words;
  logic   [PhaseWidth-1:0] obs_first;
  logic   [PhaseWidth-1:0] last_phase;
  logic   [PhaseWidth-1:0] obs_tail;
  logic   [ LaneWidth-1:0] obs_lane;

  assign words     = PhaseWidth'(length_k) * PhaseWidth'(WordsPerK);
  assign obs_lane  = loop_delay[LaneWidth-1:0];
  assign obs_first = PhaseWidth'(ObsStart) + PhaseWidth'(loop_delay[13:LaneWidth]);

  // ---------------------------------------------------------------------------
  // Observation register and lane alignment
  // ---------------------------------------------------------------------------
  logic   obs_valid_q;
  logic   obs_valid_q2;
  group_t obs_q;
  group_t obs_q2;
  group_t obs_word;
  logic   obs_word_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      obs_valid_q  <= 1'b0;
      obs_valid_q2 <= 1'b0;
    end else begin
      obs_valid_q  <= obs_valid;
      obs_valid_q2 <= obs_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    obs_q  <= obs_data;
    obs_q2 <= obs_q;
  end

  // Word lanes come from the older beat first, then from the newer one. The
  // source lane wraps at Lanes, which is the right lane of the newer beat.
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      logic [LaneWidth-1:0] source;
      source = LaneWidth'(lane + int'(obs_lane));
      obs_word[lane] = (lane + int'(obs_lane) < Lanes) ? obs_q2[source] : obs_q[source];
    end
  end

  assign obs_word_valid = obs_valid_q2 && (obs_lane == '0 || obs_valid_q);

  // ---------------------------------------------------------------------------
  // Write schedule
  // ---------------------------------------------------------------------------
  logic                  running;
  logic                  u_write;
  logic                  y_write;
  logic                  obs_write;
  logic [PhaseWidth-1:0] u_offset;
  logic [PhaseWidth-1:0] y_offset;
  logic [PhaseWidth-1:0] obs_offset;

  assign running    = state_q == RUN;
  assign u_offset   = phase_q - PhaseWidth'(UStart);
  assign y_offset   = phase_q - PhaseWidth'(YStart);
  assign obs_offset = phase_q - obs_first;
  assign u_write    = running && (phase_q >= PhaseWidth'(UStart)) && (u_offset < words);
  assign y_write    = running && (phase_q >= PhaseWidth'(YStart)) && (y_offset < words);
  assign obs_write  = running && (phase_q >= obs_first) && (obs_offset < words);

  // ---------------------------------------------------------------------------
  // Early beats
  // ---------------------------------------------------------------------------
  // Beats up to edge e + 6 reach the stream stage before the trigger is
  // known, so their valid flags and the latest valid beat are kept here.
  localparam int unsigned EarlyBeats = (1 << ((1 << DecimWidth) - 1)) - 1;
  localparam int unsigned EarlyLast = FirstPhase - 1;
  localparam int unsigned EarlyWidth = $clog2(EarlyBeats);
  localparam int unsigned LeadWidth = (1 << DecimWidth) - 1;

  logic   [EarlyBeats-2:0] early_valid_q;
  group_t                  early_beat_q;
  logic   [EarlyBeats-1:0] early_next;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      early_valid_q <= '0;
    end else begin
      early_valid_q <= early_next[EarlyBeats-2:0];
    end
  end

  always_ff @(posedge clk) begin
    if (obs_valid_q2) begin
      early_beat_q <= obs_q2;
    end
  end

  // ---------------------------------------------------------------------------
  // Decimated beat rules
  // ---------------------------------------------------------------------------
  logic                    decimated;
  logic [  PhaseWidth-1:0] rate;
  logic [  EarlyBeats-1:0] early_hits_next;
  logic [  PhaseWidth-1:0] last_beat;
  logic                    decimated_run;
  logic                    early_found;
  logic                    early_extra;
  logic [  EarlyWidth-1:0] early_index;
  logic                    found;
  logic                    stream_first;
  logic                    no_first;
  logic                    due;
  logic                    due_take;
  logic                    due_miss;
  logic                    extra;
  logic                    decimated_miss;
  logic                    decimated_write;
  logic                    first_take;
  logic [  PhaseWidth-1:0] first_phase;

  logic [  PhaseWidth-1:0] window_first_q;
  logic [  EarlyBeats-1:0] early_hits_q;
  logic                    early_found_q;
  logic                    found_q;
  logic                    complete_q;
  logic [CapWordWidth-1:0] beat_index_q;
  logic [  PhaseWidth-1:0] due_phase_q;
  logic [  PhaseWidth-1:0] obs_tail_q;
  logic [   LeadWidth-1:0] lead_q;

  assign decimated     = decimation != '0;
  assign rate          = PhaseWidth'(1) << decimation;
  assign last_beat     = words >> decimation;
  assign decimated_run = running && decimated;
  assign early_next    = {early_valid_q, obs_valid_q2};

  // The window start and the early hits are decoded in the cycle of the
  // trigger, so only a select stands before the squares of the energy.
  for (genvar j = 0; j < EarlyBeats; j++) begin : g_early
    assign early_hits_next[j] = early_next[j] && (PhaseWidth'(EarlyLast - j) >= window_first_q);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_first_q <= '0;
      early_hits_q   <= '0;
      early_found_q  <= 1'b0;
    end else begin
      window_first_q <= obs_first + 1'b1 - rate;
      if (state_q == WAIT && trigger && decimated) begin
        early_hits_q  <= early_hits_next;
        early_found_q <= early_hits_next != '0;
      end else begin
        early_hits_q  <= '0;
        early_found_q <= 1'b0;
      end
    end
  end

  always_comb begin
    early_index = '0;
    for (int j = 0; j < EarlyBeats; j++) begin
      if (early_hits_q[j]) begin
        early_index = EarlyWidth'(j);
      end
    end
  end

  assign early_found = running && early_found_q;
  assign early_extra = running && (early_hits_q & (early_hits_q - 1'b1)) != '0;

  assign stream_first = decimated_run && !found && obs_valid_q2 &&
      phase_q >= window_first_q && phase_q <= obs_first;

  assign found = found_q || early_found;
  assign no_first = decimated_run && !found && !obs_valid_q2 && phase_q == obs_first;
  assign due = decimated_run && found_q && !complete_q && phase_q == due_phase_q;
  assign due_take = due && obs_valid_q2;
  assign due_miss = due && !obs_valid_q2;
  assign extra = decimated_run && found && !complete_q && !due && obs_valid_q2;
  assign decimated_miss = no_first || due_miss || extra || early_extra;

  assign first_take = early_found || stream_first;
  assign first_phase = early_found ? PhaseWidth'(EarlyLast) - PhaseWidth'(early_index) : phase_q;
  assign decimated_write = first_take || due_take;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      found_q      <= 1'b0;
      complete_q   <= 1'b0;
      beat_index_q <= '0;
      due_phase_q  <= '0;
      obs_tail_q   <= '0;
      lead_q       <= '0;
    end else if (state_q == WAIT) begin
      found_q      <= 1'b0;
      complete_q   <= 1'b0;
      beat_index_q <= '0;
      obs_tail_q   <= obs_first + 1'b1;
      lead_q       <= '0;
    end else if (first_take) begin
      found_q      <= 1'b1;
      beat_index_q <= CapWordWidth'(1);
      due_phase_q  <= first_phase + rate;
      obs_tail_q   <= first_phase + 1'b1;
      lead_q       <= LeadWidth'(obs_first - first_phase);
    end else if (due_take) begin
      beat_index_q <= beat_index_q + 1'b1;
      due_phase_q  <= due_phase_q + rate;
      if (PhaseWidth'(beat_index_q) == last_beat) begin
        complete_q <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Buffer write ports
  // ---------------------------------------------------------------------------
  assign obs_tail = decimated ? obs_tail_q : obs_first;
  assign last_phase = ((obs_tail > PhaseWidth'(YStart)) ? obs_tail : PhaseWidth'(YStart)) + words;

  assign write_enable[BUF_U] = u_write;
  assign write_enable[BUF_Y] = y_write;
  assign write_enable[BUF_OBS] = decimated ? decimated_write : obs_write;
  assign write_word[BUF_U] = CapWordWidth'(u_offset);
  assign write_word[BUF_Y] = CapWordWidth'(y_offset);
  assign write_word[BUF_OBS] = decimated ? beat_index_q : CapWordWidth'(obs_offset);
  assign write_data[BUF_U] = u_data;
  assign write_data[BUF_Y] = y_data;
  assign write_data[BUF_OBS] = !decimated ? obs_word : early_found ? early_beat_q : obs_q2;

  // ---------------------------------------------------------------------------
  // Abort conditions
  // ---------------------------------------------------------------------------
  logic        gap;
  logic        obs_miss;
  logic        abort;
  cap_reason_e abort_reason;

  assign gap      = (u_write && !u_valid) || (y_write && !y_valid);
  assign obs_miss = decimated ? decimated_miss : obs_write && !obs_word_valid;

  always_comb begin
    abort        = 1'b0;
    abort_reason = CAP_OK;
    if (running && gap) begin
      abort        = 1'b1;
      abort_reason = CAP_GAP;
    end else if (running && obs_miss) begin
      abort        = 1'b1;
      abort_reason = CAP_OBS_MISS;
    end else if (state_q == WAIT && expired) begin
      abort        = 1'b1;
      abort_reason = CAP_TIMEOUT;
    end else if (state_q != IDLE && stop) begin
      abort        = 1'b1;
      abort_reason = CAP_STOPPED;
    end
  end

  assign cancel = abort;

  // ---------------------------------------------------------------------------
  // Overrange count
  // ---------------------------------------------------------------------------
  localparam int unsigned MagnitudeWidth = SampleWidth + 1;

  logic [Lanes-1:0] overrange_q;
  logic [     15:0] overrange_acc_q;
  logic [      2:0] overrange_sum;

  function automatic logic [MagnitudeWidth-1:0] magnitude(input logic signed [SampleWidth-1:0] x);
    logic signed [MagnitudeWidth-1:0] wide;
    wide = MagnitudeWidth'(x);
    return (wide < 0) ? MagnitudeWidth'(-wide) : MagnitudeWidth'(wide);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      overrange_q <= '0;
    end else begin
      for (int lane = 0; lane < Lanes; lane++) begin
        overrange_q[lane] <= write_enable[BUF_OBS] &&
            ((magnitude(write_data[BUF_OBS][lane].i) >= MagnitudeWidth'(overrange)) ||
             (magnitude(write_data[BUF_OBS][lane].q) >= MagnitudeWidth'(overrange)));
      end
    end
  end

  always_comb begin
    overrange_sum = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      overrange_sum = overrange_sum + 3'(overrange_q[lane]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      overrange_acc_q <= '0;
    end else begin
      overrange_acc_q <= overrange_acc_q + 16'(overrange_sum);
    end
  end

  // ---------------------------------------------------------------------------
  // Observation energy
  // ---------------------------------------------------------------------------
  localparam int unsigned SquareWidth = 2 * SampleWidth;

  logic                        energy_word_valid_q;
  group_t                      energy_word_q;
  logic                        energy_take_q;
  logic   [   SquareWidth-1:0] i_square_q          [Lanes];
  logic   [   SquareWidth-1:0] q_square_q          [Lanes];
  logic   [ObsEnergyWidth-1:0] energy_acc_q;
  logic   [ObsEnergyWidth-1:0] energy_sum;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      energy_word_valid_q <= 1'b0;
      energy_take_q       <= 1'b0;
    end else begin
      energy_word_valid_q <= write_enable[BUF_OBS];
      energy_take_q       <= energy_word_valid_q;
    end
  end

  // The written word is registered once more, so that the squares start
  // from a flop and not behind the lane and source selects.
  always_ff @(posedge clk) begin
    energy_word_q <= write_data[BUF_OBS];
  end

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_square
    always_ff @(posedge clk) begin
      i_square_q[lane] <= SquareWidth'(energy_word_q[lane].i * energy_word_q[lane].i);
      q_square_q[lane] <= SquareWidth'(energy_word_q[lane].q * energy_word_q[lane].q);
    end
  end

  // one carry-save sum of the eight squares and the running total
  always_comb begin
    energy_sum = energy_acc_q;
    for (int lane = 0; lane < Lanes; lane++) begin
      energy_sum = energy_sum + ObsEnergyWidth'(i_square_q[lane]) +
          ObsEnergyWidth'(q_square_q[lane]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      energy_acc_q <= '0;
    end else if (energy_take_q) begin
      energy_acc_q <= energy_sum;
    end
  end

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q          <= IDLE;
      phase_q          <= '0;
      done             <= 1'b0;
      reason           <= CAP_OK;
      length           <= '0;
      overrange_count  <= '0;
      energy           <= '0;
      obs_first_offset <= '0;
      triggered        <= 1'b0;
      manual_capture   <= 1'b0;
      start_cycle      <= '0;
    end else begin
      done <= 1'b0;

      if (abort) begin
        state_q <= IDLE;
        done    <= 1'b1;
        reason  <= abort_reason;
      end else begin
        case (state_q)
          IDLE: begin
            if (start) begin
              state_q          <= WAIT;
              reason           <= CAP_OK;
              length           <= '0;
              overrange_count  <= '0;
              energy           <= '0;
              obs_first_offset <= '0;
              triggered        <= 1'b0;
              manual_capture   <= manual;
            end
          end
          WAIT: begin
            // The trigger is taken at edge e + FirstPhase - 1. The start
            // cycle is set here, so a capture that ends before u(0) shows it.
            if (trigger) begin
              state_q     <= RUN;
              phase_q     <= PhaseWidth'(FirstPhase);
              triggered   <= 1'b1;
              start_cycle <= cycle + 32'(UStart - FirstPhase + 1);
            end
          end
          RUN: begin
            phase_q <= phase_q + 1'b1;
            if (phase_q == last_phase) begin
              state_q <= FINISH;
            end
          end
          FINISH: begin
            state_q         <= IDLE;
            done            <= 1'b1;
            length          <= (CapAddrWidth + 1)'(words) << LaneWidth;
            overrange_count <= overrange_acc_q;
            // the squares of the last word can still be in flight here
            energy          <= energy_take_q ? energy_sum : energy_acc_q;
            if (decimated) begin
              obs_first_offset <= -$signed(ObsFirstWidth'({lead_q, obs_lane}));
            end
          end
          default: begin
            state_q <= IDLE;
          end
        endcase
      end
    end
  end

  assign busy = state_q != IDLE;

endmodule
