// =============================================================================
// tdpd_align.sv : observation alignment and aligned stream
// =============================================================================

module tdpd_align
  import tdpd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    tdpd_cfg_if.unit cfg,
    tdpd_alignctl_if.align alignctl,
    tdpd_capctl_if.align capctl,
    tdpd_caprd_if.reader caprd,
    tdpd_aligned_if.src aligned,
    tdpd_win_if.dev win
);

  localparam int unsigned Passes = 17;
  localparam int unsigned CorrWidth = AlignCorrWidth;
  localparam int unsigned PowerWidth = AlignPowerWidth;
  localparam int unsigned EnergyWidth = AlignEnergyWidth;
  localparam int unsigned SumWidth = AlignSumWidth;
  localparam int unsigned LagWidth = AlignLagWidth;
  localparam int unsigned DelayWidth = LagWidth + FracBits;
  localparam int unsigned Neighbours = AlignNeighbours;
  localparam int unsigned Taps = AlignTaps;
  localparam int unsigned TapWidth = AlignTapWidth;
  localparam int unsigned StepWidth = 13;
  localparam int unsigned LengthWidth = CapAddrWidth + 1;
  localparam int unsigned BlockTrim = 2 * CapLeadIn + 8;
  localparam int unsigned MinLength = 1024;
  localparam int unsigned MinWindow = 64;
  localparam int unsigned MaxWindow = 4096;
  localparam int unsigned ResidueWidth = (1 << DecimWidth) - 1;
  localparam int unsigned Residues = 1 << ResidueWidth;

  typedef logic [LengthWidth-1:0] length_t;
  typedef logic signed [DelayWidth-1:0] delay_t;
  typedef logic [ResidueWidth-1:0] residue_t;

  typedef enum logic [3:0] {
    ALIGN_IDLE,
    ALIGN_CORR_LOAD,
    ALIGN_CORR_RUN,
    ALIGN_CORR_HANDOFF,
    ALIGN_SCAN,
    ALIGN_SOLVE,
    ALIGN_STREAM_LOAD,
    ALIGN_STREAM_RUN,
    ALIGN_GAIN,
    ALIGN_FLUSH,
    ALIGN_FINISH
  } align_state_e;

  align_state_e                      state;
  pass_e                             pass;
  logic                              manual;
  length_t                           length;
  length_t                           block;
  length_t                           window;
  logic          [              4:0] pass_index;
  logic                              hold;
  logic                              delay_hold;
  logic                              apply_seen;
  logic                              keep_holds;
  delay_t                            applied;
  logic                              block_valid;
  align_reason_e                     block_reason;
  logic                              finish_fail;
  align_reason_e                     finish_reason;
  logic                              start_sup;
  logic                              start_manual;
  logic                              stop_request;
  logic                              window_start;
  logic                              window_stop;
  length_t                           manual_length;
  logic          [             31:0] cycles;
  logic                              counting;
  coef_t                             factor;
  logic                              factor_ready;
  logic          [   DecimWidth-1:0] decimation;
  logic signed   [ObsFirstWidth-1:0] obs_first;
  logic                              decimated;

  assign decimated = (decimation != '0);

  // ---------------------------------------------------------------------------
  // Capture reads
  // ---------------------------------------------------------------------------
  logic                            reader_flush;
  logic                            reader_load;
  logic    [2:0]                   reader_enable;
  logic    [2:0][CapWordWidth-1:0] reader_first;
  logic    [2:0][CapWordWidth-1:0] reader_last;
  logic    [2:0]                   word_valid;
  group_t  [2:0]                   word_data;
  logic    [2:0]                   word_pop;
  logic                            reader_idle;
  logic    [2:0]                   unpack_load;
  logic    [2:0][             1:0] unpack_lane;
  logic    [2:0][ LengthWidth-1:0] unpack_count;
  logic    [2:0]                   sample_valid;
  sample_t [2:0]                   sample;
  logic    [2:0]                   sample_take;

  tdpd_align_reader u_reader (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (reader_flush),
      .load       (reader_load),
      .load_enable(reader_enable),
      .load_first (reader_first),
      .load_last  (reader_last),
      .word_valid (word_valid),
      .word_data  (word_data),
      .word_pop   (word_pop),
      .idle       (reader_idle),
      .caprd      (caprd)
  );

  for (genvar b = 0; b < 3; b++) begin : g_unpack
    tdpd_align_unpack u_unpack (
        .clk         (clk),
        .rst_n       (rst_n),
        .flush       (reader_flush),
        .load        (unpack_load[b]),
        .load_lane   (unpack_lane[b]),
        .load_count  (unpack_count[b]),
        .word_valid  (word_valid[b]),
        .word_data   (word_data[b]),
        .word_pop    (word_pop[b]),
        .sample_valid(sample_valid[b]),
        .sample      (sample[b]),
        .sample_take (sample_take[b])
    );
  end

  // observation at full rate, zero between observed positions
  logic     expand_load;
  residue_t expand_phase;
  logic     obs_valid;
  sample_t  obs_sample;
  logic     obs_observed;
  logic     obs_take;

  tdpd_align_expand u_expand (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (reader_flush),
      .load           (expand_load),
      .load_decimation(decimation),
      .load_phase     (expand_phase),
      .in_valid       (sample_valid[BUF_OBS]),
      .in_sample      (sample[BUF_OBS]),
      .in_take        (sample_take[BUF_OBS]),
      .out_valid      (obs_valid),
      .out_sample     (obs_sample),
      .out_observed   (obs_observed),
      .out_take       (obs_take)
  );

  // ---------------------------------------------------------------------------
  // Correlation and peak search
  // ---------------------------------------------------------------------------
  logic                                                            corr_start;
  logic                                                            corr_done;
  logic                                                            corr_u_take;
  logic                                                            corr_obs_take;
  logic signed [AlignLagLanes-1:0][            1:0][CorrWidth-1:0] corr;
  logic        [     Residues-1:0][EnergyWidth-1:0]                energy_parts;
  logic        [  EnergyWidth-1:0]                                 energy_u;
  residue_t                                                        peak_residue;
  logic        [  EnergyWidth-1:0]                                 energy_obs;
  logic        [    StepWidth-1:0]                                 pass_obs_count;
  logic                                                            abort_corr;

  tdpd_align_corr u_corr (
      .clk            (clk),
      .rst_n          (rst_n),
      .abort          (abort_corr),
      .start          (corr_start),
      .start_energy_u (pass_index == '0),
      .start_window   (StepWidth'(window)),
      .start_obs_count(pass_obs_count),
      .decimation     (decimation),
      .u_valid        (sample_valid[BUF_U]),
      .u_sample       (sample[BUF_U]),
      .u_take         (corr_u_take),
      .obs_valid      (obs_valid),
      .obs_sample     (obs_sample),
      .obs_take       (corr_obs_take),
      .done           (corr_done),
      .corr           (corr),
      .energy_u       (energy_parts),
      .energy_obs     (energy_obs)
  );

  logic                                              peak_scan_start;
  logic                                              peak_load;
  logic                                              peak_ready;
  logic                                              peak_done;
  logic signed [   LagWidth-1:0]                     peak_lag;
  logic        [ PowerWidth-1:0]                     peak_power;
  logic        [ PowerWidth-1:0]                     side_power;
  logic        [ PowerWidth-1:0]                     minus_power;
  logic        [ PowerWidth-1:0]                     plus_power;
  logic        [EnergyWidth-1:0]                     peak_energy;
  logic signed [ Neighbours-1:0][1:0][CorrWidth-1:0] neighbours;

  tdpd_align_peak u_peak (
      .clk        (clk),
      .rst_n      (rst_n),
      .abort      (abort_corr),
      .scan_start (peak_scan_start),
      .load       (peak_load),
      .load_last  (pass_index == 5'(Passes - 1)),
      .load_lag   (LagWidth'(32 * int'(pass_index) - int'(AlignMaxLag) - 1)),
      .load_count ((pass_index == 5'(Passes - 1)) ? 6'd3 : 6'd32),
      .load_corr  (corr),
      .load_energy(energy_obs),
      .ready      (peak_ready),
      .done       (peak_done),
      .peak_lag   (peak_lag),
      .peak_power (peak_power),
      .side_power (side_power),
      .minus_power(minus_power),
      .plus_power (plus_power),
      .peak_energy(peak_energy),
      .neighbours (neighbours)
  );

  // E_u over the u samples that meet observed positions at the peak lag
  assign peak_residue = (residue_t'(obs_first) - residue_t'(CapLeadIn) - residue_t'(peak_lag))
      & residue_t'((1 << decimation) - 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      energy_u <= '0;
    end else if (peak_done) begin
      energy_u <= energy_parts[peak_residue];
    end
  end

  // ---------------------------------------------------------------------------
  // Checks, fraction, taps, phase and gain
  // ---------------------------------------------------------------------------
  logic                                       solve_start;
  logic                                       gain_start;
  logic                                       solve_busy_unused;
  logic                                       solve_done;
  logic                                       solve_fail;
  align_reason_e                              solve_reason;
  logic          [        15:0]               solve_quality;
  logic          [        15:0]               solve_curvature;
  logic signed   [  FracBits:0]               solve_fraction;
  logic signed   [  FracBits:0]               solve_refined;
  delay_t                                     solve_delay;
  logic signed   [LagWidth-1:0]               tap_lag;
  logic signed   [    Taps-1:0][TapWidth-1:0] taps;
  logic          [        19:0]               solve_phase;
  logic                                       norm_update;
  coef_t                                      solve_norm;
  logic signed   [        15:0]               gain_re;
  logic signed   [        15:0]               gain_im;
  logic                                       abort_solve;
  logic          [SumWidth-1:0]               err_energy;
  logic          [SumWidth-1:0]               ref_energy;
  logic          [SumWidth-1:0]               obs_energy;
  logic signed   [  SumWidth:0]               cross_re;
  logic signed   [  SumWidth:0]               cross_im;

  // the quality figure uses the energies scaled by 2^-18
  logic          [        17:0]               energy_fraction_unused;

  assign energy_fraction_unused = energy_u[17:0] ^ peak_energy[17:0];

  tdpd_align_solve u_solve (
      .clk            (clk),
      .rst_n          (rst_n),
      .abort          (abort_solve),
      .solve_start    (solve_start),
      .energy_u       (energy_u[EnergyWidth-1:18]),
      .energy_obs     (peak_energy[EnergyWidth-1:18]),
      .peak_lag       (peak_lag),
      .peak_power     (peak_power),
      .side_power     (side_power),
      .minus_power    (minus_power),
      .plus_power     (plus_power),
      .neighbours     (neighbours),
      .quality_limit  (cfg.cfg.align.quality),
      .unique_ratio   (cfg.cfg.align.unique_ratio),
      .curvature_limit(cfg.cfg.align.min_curvature),
      .programmed     (cfg.cfg.align.norm),
      .hold           (hold),
      .delay_hold     (delay_hold),
      .applied        (applied),
      .delay_shift    (cfg.cfg.align.delay_shift),
      .decimated      (decimated),
      .gain_start     (gain_start),
      .cross_re       (cross_re),
      .cross_im       (cross_im),
      .ref_energy     (ref_energy),
      .busy           (solve_busy_unused),
      .done           (solve_done),
      .fail           (solve_fail),
      .reason         (solve_reason),
      .quality        (solve_quality),
      .curvature      (solve_curvature),
      .fraction       (solve_fraction),
      .refined        (solve_refined),
      .delay          (solve_delay),
      .tap_lag        (tap_lag),
      .taps           (taps),
      .phase          (solve_phase),
      .norm_update    (norm_update),
      .norm           (solve_norm),
      .gain_re        (gain_re),
      .gain_im        (gain_im)
  );

  // ---------------------------------------------------------------------------
  // Aligned stream
  // ---------------------------------------------------------------------------
  logic stream_start;
  logic stream_done;
  logic stream_u_take;
  logic stream_y_take;
  logic stream_obs_take;
  logic abort_stream;

  tdpd_align_stream u_stream (
      .clk         (clk),
      .rst_n       (rst_n),
      .abort       (abort_stream),
      .start       (stream_start),
      .start_pass  (pass),
      .start_length(block),
      .taps        (taps),
      .factor      (factor),
      .decimated   (decimated),
      .u_valid     (sample_valid[BUF_U]),
      .u_sample    (sample[BUF_U]),
      .u_take      (stream_u_take),
      .y_valid     (sample_valid[BUF_Y]),
      .y_sample    (sample[BUF_Y]),
      .y_take      (stream_y_take),
      .obs_valid   (obs_valid),
      .obs_sample  (obs_sample),
      .obs_observed(obs_observed),
      .obs_take    (stream_obs_take),
      .done        (stream_done),
      .err_energy  (err_energy),
      .ref_energy  (ref_energy),
      .obs_energy  (obs_energy),
      .cross_re    (cross_re),
      .cross_im    (cross_im),
      .aligned     (aligned)
  );

  assign sample_take[BUF_U] = corr_u_take || stream_u_take;
  assign sample_take[BUF_Y] = stream_y_take;
  assign obs_take           = corr_obs_take || stream_obs_take;

  // ---------------------------------------------------------------------------
  // Read plans
  // ---------------------------------------------------------------------------
  tdpd_align_plan u_plan (
      .corr_load     (state == ALIGN_CORR_LOAD),
      .stream_load   (state == ALIGN_STREAM_LOAD),
      .pass_index    (pass_index),
      .window        (window),
      .block         (block),
      .tap_lag       (tap_lag),
      .fraction      (solve_delay[FracBits-1:0]),
      .decimation    (decimation),
      .obs_first     (obs_first),
      .pass_obs_count(pass_obs_count),
      .reader_load   (reader_load),
      .reader_enable (reader_enable),
      .reader_first  (reader_first),
      .reader_last   (reader_last),
      .unpack_load   (unpack_load),
      .unpack_lane   (unpack_lane),
      .unpack_count  (unpack_count),
      .expand_load   (expand_load),
      .expand_phase  (expand_phase)
  );

  // ---------------------------------------------------------------------------
  // Pass sequencing
  // ---------------------------------------------------------------------------
  logic    length_ok;
  length_t start_length;
  length_t start_block;
  length_t window_rounded;

  assign start_sup = alignctl.start && (state == ALIGN_IDLE);
  assign start_manual = window_start && !alignctl.start && (state == ALIGN_IDLE);
  assign stop_request = (alignctl.stop || window_stop) && (state != ALIGN_IDLE)
      && (state != ALIGN_FLUSH) && (state != ALIGN_FINISH);
  assign start_length = start_sup ? alignctl.cap_length : manual_length;
  assign length_ok    = (start_length >= length_t'(MinLength))
      && (start_length <= length_t'(CapDepth)) && (start_length[1:0] == 2'b00);
  assign start_block = start_length - length_t'(BlockTrim);

  always_comb begin
    length_t candidate;
    candidate = length_t'({cfg.cfg.align.window[12:2], 2'b00});
    if (candidate < length_t'(MinWindow)) candidate = length_t'(MinWindow);
    if (candidate > length_t'(MaxWindow)) candidate = length_t'(MaxWindow);
    if (candidate > start_block) candidate = start_block;
    window_rounded = candidate;
  end

  assign corr_start      = (state == ALIGN_CORR_LOAD);
  assign peak_load       = (state == ALIGN_CORR_HANDOFF) && peak_ready;
  assign peak_scan_start = (start_sup || start_manual);
  assign stream_start    = (state == ALIGN_STREAM_LOAD);
  assign reader_flush    = (state == ALIGN_FLUSH);
  assign abort_corr      = (state == ALIGN_FLUSH);
  assign abort_stream    = (state == ALIGN_FLUSH);
  assign abort_solve     = (state == ALIGN_FLUSH) && (pass == PASS_EVALUATE);

  // An apply at any cycle of a correlation leaves both holds released at its end,
  // while the update still uses each hold as it was read. An apply in the cycle of
  // the start counts as one before the correlation.
  assign keep_holds      = !cfg.apply && !apply_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state         <= ALIGN_IDLE;
      pass          <= PASS_EVALUATE;
      manual        <= 1'b0;
      length        <= '0;
      block         <= '0;
      window        <= '0;
      pass_index    <= '0;
      hold          <= 1'b0;
      delay_hold    <= 1'b0;
      apply_seen    <= 1'b0;
      applied       <= '0;
      block_valid   <= 1'b0;
      block_reason  <= ALIGN_QUALITY;
      finish_fail   <= 1'b0;
      finish_reason <= ALIGN_OK;
      factor        <= '0;
      factor_ready  <= 1'b0;
      decimation    <= '0;
      obs_first     <= '0;
      solve_start   <= 1'b0;
      gain_start    <= 1'b0;
      cycles        <= '0;
      counting      <= 1'b0;
    end else begin
      solve_start <= 1'b0;
      gain_start  <= 1'b0;
      if (counting) begin
        cycles <= cycles + 1'b1;
      end
      if (cfg.apply) begin
        hold       <= 1'b0;
        delay_hold <= 1'b0;
      end
      if (state == ALIGN_IDLE) begin
        apply_seen <= 1'b0;
      end else if (cfg.apply) begin
        apply_seen <= 1'b1;
      end

      if (stop_request) begin
        state <= ALIGN_FLUSH;
      end else begin
        case (state)
          ALIGN_IDLE: begin
            if (start_sup || start_manual) begin
              manual     <= start_manual;
              pass       <= start_sup ? alignctl.pass : PASS_EVALUATE;
              length     <= start_length;
              pass_index <= '0;
              cycles     <= '0;
              if (start_sup && (alignctl.pass != PASS_EVALUATE)) begin
                if (block_valid) begin
                  state <= ALIGN_STREAM_LOAD;
                end else begin
                  finish_fail   <= 1'b1;
                  finish_reason <= block_reason;
                  state         <= ALIGN_FINISH;
                end
              end else if (!length_ok) begin
                block_valid   <= 1'b0;
                block_reason  <= ALIGN_QUALITY;
                hold          <= 1'b0;
                delay_hold    <= 1'b0;
                finish_fail   <= 1'b1;
                finish_reason <= ALIGN_QUALITY;
                state         <= ALIGN_FINISH;
              end else begin
                block        <= start_block;
                window       <= window_rounded;
                decimation   <= capctl.decimation;
                obs_first    <= capctl.obs_first;
                block_valid  <= 1'b0;
                factor_ready <= 1'b0;
                counting     <= 1'b1;
                state        <= ALIGN_CORR_LOAD;
              end
            end
          end
          ALIGN_CORR_LOAD: begin
            state <= ALIGN_CORR_RUN;
          end
          ALIGN_CORR_RUN: begin
            if (corr_done) begin
              state <= ALIGN_CORR_HANDOFF;
            end
          end
          ALIGN_CORR_HANDOFF: begin
            if (peak_ready) begin
              if (pass_index == 5'(Passes - 1)) begin
                state <= ALIGN_SCAN;
              end else begin
                pass_index <= pass_index + 1'b1;
                state      <= ALIGN_CORR_LOAD;
              end
            end
          end
          ALIGN_SCAN: begin
            if (peak_done) begin
              solve_start <= 1'b1;
              state       <= ALIGN_SOLVE;
            end
          end
          ALIGN_SOLVE: begin
            if (solve_done) begin
              counting <= 1'b0;
              if (solve_fail) begin
                hold          <= 1'b0;
                delay_hold    <= 1'b0;
                block_reason  <= solve_reason;
                finish_fail   <= 1'b1;
                finish_reason <= solve_reason;
                state         <= ALIGN_FINISH;
              end else begin
                applied     <= solve_delay;
                delay_hold  <= keep_holds;
                block_valid <= 1'b1;
                state       <= ALIGN_STREAM_LOAD;
                if (factor_ready) begin
                  factor <= solve_norm;
                  hold   <= keep_holds;
                end
              end
            end

            // The new factor arrives a cycle ahead of the end of the checks. It is
            // applied with them, so a stop in that cycle leaves the old factor.
            if (norm_update) begin
              factor_ready <= 1'b1;
            end
          end
          ALIGN_STREAM_LOAD: begin
            state <= ALIGN_STREAM_RUN;
          end
          ALIGN_STREAM_RUN: begin
            if (stream_done) begin
              if (pass == PASS_EVALUATE) begin
                gain_start <= 1'b1;
                state      <= ALIGN_GAIN;
              end else begin
                finish_fail   <= 1'b0;
                finish_reason <= ALIGN_OK;
                state         <= ALIGN_FINISH;
              end
            end
          end
          ALIGN_GAIN: begin
            if (solve_done) begin
              finish_fail   <= 1'b0;
              finish_reason <= ALIGN_OK;
              state         <= ALIGN_FINISH;
            end
          end
          ALIGN_FLUSH: begin
            counting <= 1'b0;
            if (reader_idle) begin
              if (pass == PASS_EVALUATE) begin
                hold         <= 1'b0;
                delay_hold   <= 1'b0;
                block_valid  <= 1'b0;
                block_reason <= ALIGN_STOPPED;
              end
              finish_fail   <= 1'b1;
              finish_reason <= ALIGN_STOPPED;
              state         <= ALIGN_FINISH;
            end
          end
          ALIGN_FINISH: begin
            state <= ALIGN_IDLE;
          end
          default: state <= ALIGN_IDLE;
        endcase
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Results and register window
  // ---------------------------------------------------------------------------
  logic finishing;

  assign finishing = (state == ALIGN_FINISH);

  tdpd_align_win #(
      .PowerWidth (PowerWidth),
      .SumWidth   (SumWidth),
      .LagWidth   (LagWidth),
      .LengthWidth(LengthWidth)
  ) u_win (
      .clk          (clk),
      .rst_n        (rst_n),
      .alignctl     (alignctl),
      .win          (win),
      .start        (start_sup || start_manual),
      .solve_finish ((state == ALIGN_SOLVE) && solve_done && !stop_request),
      .stream_finish((state == ALIGN_STREAM_RUN) && stream_done && (pass == PASS_EVALUATE)),
      .gain_finish  ((state == ALIGN_GAIN) && solve_done),
      .finishing    (finishing),
      .finish_fail  (finish_fail),
      .finish_reason(finish_reason),
      .manual       (manual),
      .pass         (pass),
      .hold         (hold),
      .delay_hold   (delay_hold),
      .applied      (applied),
      .block_valid  (block_valid),
      .factor       (factor),
      .cycles       (cycles),
      .decimation   (decimation),
      .window       (window),
      .block        (block),
      .peak_lag     (peak_lag),
      .fraction     (solve_refined),
      .parabola     (solve_fraction),
      .peak_power   (peak_power),
      .side_power   (side_power),
      .quality      (solve_quality),
      .curvature    (solve_curvature),
      .phase        (solve_phase),
      .gain_re      (gain_re),
      .gain_im      (gain_im),
      .err_energy   (err_energy),
      .ref_energy   (ref_energy),
      .obs_energy   (obs_energy),
      .window_start (window_start),
      .window_stop  (window_stop),
      .manual_length(manual_length)
  );

  assign alignctl.busy = (state != ALIGN_IDLE);

endmodule
