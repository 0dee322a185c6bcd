// =============================================================================
// tdpd_cap_seq.sv : capture sequencing, buffer writes and result
// =============================================================================

module tdpd_cap_seq
  import tdpd_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           start,
    input  logic                           manual,
    input  logic                           stop,
    input  logic                           trigger,
    input  logic                           expired,
    input  logic        [             4:0] length_k,
    input  logic        [            13:0] loop_delay,
    input  logic        [            15:0] overrange,
    input  logic        [            31:0] cycle,
    input  logic                           u_valid,
    input  group_t                         u_data,
    input  logic                           y_valid,
    input  group_t                         y_data,
    input  logic                           obs_valid,
    input  group_t                         obs_data,
    output logic                           busy,
    output logic                           cancel,
    output logic                           done,
    output cap_reason_e                    reason,
    output logic        [  CapAddrWidth:0] length,
    output logic        [            15:0] overrange_count,
    output logic                           triggered,
    output logic                           manual_capture,
    output logic        [            31:0] start_cycle,
    output logic        [             2:0] write_enable,
    output logic        [CapWordWidth-1:0] write_word     [3],
    output group_t                         write_data     [3]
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
  logic   [ LaneWidth-1:0] obs_lane;

  assign words = PhaseWidth'(length_k) * PhaseWidth'(WordsPerK);
  assign obs_lane = loop_delay[LaneWidth-1:0];
  assign obs_first = PhaseWidth'(ObsStart) + PhaseWidth'(loop_delay[13:LaneWidth]);
  assign last_phase = ((obs_first > PhaseWidth'(YStart)) ? obs_first : PhaseWidth'(YStart)) + words;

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

  assign running               = state_q == RUN;
  assign u_offset              = phase_q - PhaseWidth'(UStart);
  assign y_offset              = phase_q - PhaseWidth'(YStart);
  assign obs_offset            = phase_q - obs_first;
  assign u_write               = running && (phase_q >= PhaseWidth'(UStart)) && (u_offset < words);
  assign y_write               = running && (phase_q >= PhaseWidth'(YStart)) && (y_offset < words);
  assign obs_write             = running && (phase_q >= obs_first) && (obs_offset < words);

  assign write_enable[BUF_U]   = u_write;
  assign write_enable[BUF_Y]   = y_write;
  assign write_enable[BUF_OBS] = obs_write;
  assign write_word[BUF_U]     = CapWordWidth'(u_offset);
  assign write_word[BUF_Y]     = CapWordWidth'(y_offset);
  assign write_word[BUF_OBS]   = CapWordWidth'(obs_offset);
  assign write_data[BUF_U]     = u_data;
  assign write_data[BUF_Y]     = y_data;
  assign write_data[BUF_OBS]   = obs_word;

  // ---------------------------------------------------------------------------
  // Abort conditions
  // ---------------------------------------------------------------------------
  logic        gap;
  logic        obs_miss;
  logic        abort;
  cap_reason_e abort_reason;

  assign gap      = (u_write && !u_valid) || (y_write && !y_valid);
  assign obs_miss = obs_write && !obs_word_valid;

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
        overrange_q[lane] <= obs_write &&
            ((magnitude(obs_word[lane].i) >= MagnitudeWidth'(overrange)) ||
             (magnitude(obs_word[lane].q) >= MagnitudeWidth'(overrange)));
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
  // State
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q         <= IDLE;
      phase_q         <= '0;
      done            <= 1'b0;
      reason          <= CAP_OK;
      length          <= '0;
      overrange_count <= '0;
      triggered       <= 1'b0;
      manual_capture  <= 1'b0;
      start_cycle     <= '0;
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
              state_q         <= WAIT;
              reason          <= CAP_OK;
              length          <= '0;
              overrange_count <= '0;
              triggered       <= 1'b0;
              manual_capture  <= manual;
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
