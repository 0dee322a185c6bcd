// =============================================================================
// tdpd_stat_fft.sv : snapshot capture, FFT stages and run sequence
// =============================================================================

module tdpd_stat_fft
  import tdpd_pkg::*;
  import tdpd_stat_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic   [SnapPeriodLog2-1:0]       offset,
    input  logic                              running,
    input  logic                              stop,
    input  group_t                            group,
    input  logic                              group_valid,
    input  logic   [    DecimWidth-1:0]       decimation,
    input  logic   [               3:0]       averages,
    input  logic   [               2:0]       carriers,
    input  logic   [      Carriers-1:0][15:0] carrier_bins,
    output logic                              active,
    output logic                              pair_valid,
    output fft_t                              pair_low,
    output fft_t                              pair_high,
    output logic   [       FftBits-2:0]       pair_address,
    output logic                              pair_first,
    output logic                              result_go,
    output logic                              publish,
    output logic   [               3:0]       run_averages,
    output logic   [               2:0]       run_carriers,
    output logic   [      Carriers-1:0][15:0] run_bins
);

  localparam int unsigned BankDepth = FftHalf;
  localparam int unsigned BankAddrWidth = FftBits - 1;
  localparam int unsigned SnapAddrWidth = $clog2(SnapWords);
  localparam int unsigned StageWidth = $clog2(FftStages);
  localparam int unsigned StepWidth = 9;
  localparam int unsigned TagWidth = StageWidth + FftBits;
  localparam int unsigned Stage0Steps = 138;
  localparam int unsigned StageSteps = 136;
  localparam int unsigned LastDrain = 11;
  localparam int unsigned FeedDelay = 3;
  localparam int unsigned BeatCountWidth = SnapAddrWidth + 1;
  localparam int unsigned PublishWait = PublishEdge - ResultStart - 1;
  localparam int unsigned PublishWaitWidth = $clog2(PublishWait + 1);

  typedef enum logic [2:0] {
    FFT_IDLE    = 3'd0,
    FFT_CAPTURE = 3'd1,
    FFT_STAGE0  = 3'd2,
    FFT_STAGES  = 3'd3,
    FFT_LAST    = 3'd4,
    FFT_DRAIN   = 3'd5
  } fft_state_e;

  // ---------------------------------------------------------------------------
  // Run sequence
  // ---------------------------------------------------------------------------
  logic                            snap_start;
  logic                            in_progress;
  logic                            abort;
  logic [               7:0]       index_q;
  logic                            first_q;
  logic                            result_pending_q;
  logic [               3:0]       run_averages_q;
  logic [               3:0]       averages_now;
  logic                            last_now;
  logic                            result_due;
  logic [               2:0]       run_carriers_q;
  logic [      Carriers-1:0][15:0] run_bins_q;

  // Span and schedule shift of the snapshot that starts at this edge
  logic [SnapPeriodLog2-1:0]       span_now;
  logic [SnapPeriodLog2-1:0]       delta_now;
  logic                            decimated_q;
  logic [SnapPeriodLog2-1:0]       span_q;
  logic [SnapPeriodLog2-1:0]       result_edge_q;

  assign span_now     = SnapPeriodLog2'(SnapWords) << decimation;
  assign delta_now    = span_now - SnapPeriodLog2'(SnapWords);

  assign snap_start   = running && !stop && (offset == '0);
  assign in_progress  = active;
  assign abort        = stop && in_progress;
  assign averages_now = (index_q == '0) ? averages : run_averages_q;
  assign last_now     = (9'(index_q) == (9'(1) << averages_now) - 9'd1);

  // a stop at the last edge in progress discards the run's last snapshot
  assign result_due   = result_pending_q && (offset == result_edge_q) && !abort;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      index_q          <= '0;
      first_q          <= 1'b0;
      result_pending_q <= 1'b0;
      run_averages_q   <= AveragesReset;
      run_carriers_q   <= '0;
      run_bins_q       <= '0;
      active           <= 1'b0;
      result_go        <= 1'b0;
      decimated_q      <= 1'b0;
      span_q           <= SnapPeriodLog2'(SnapWords);
      result_edge_q    <= SnapPeriodLog2'(ResultStart - 1);
    end else begin
      result_go <= 1'b0;

      if (snap_start) begin
        active           <= 1'b1;
        decimated_q      <= (decimation != '0);
        span_q           <= span_now;
        result_edge_q    <= SnapPeriodLog2'(ResultStart - 1) + delta_now;
        first_q          <= (index_q == '0);
        run_averages_q   <= averages_now;
        result_pending_q <= last_now;
        index_q          <= last_now ? '0 : index_q + 8'd1;
        if (last_now) begin
          run_carriers_q <= carriers;
          run_bins_q     <= carrier_bins;
        end
      end else if (abort) begin
        active           <= 1'b0;
        result_pending_q <= 1'b0;
      end

      if (stop) begin
        index_q <= '0;
      end

      if (active && offset == result_edge_q) begin
        active <= 1'b0;
      end

      if (result_due) begin
        result_go        <= 1'b1;
        result_pending_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Result pass timer and settings
  // ---------------------------------------------------------------------------
  // At R = 8 the result pass runs into the next snapshot period, whose start
  // reloads the run settings, so the pass keeps its own copy. The publish is
  // timed from the pass start for the same reason.
  logic                        publish_wait_q;
  logic [PublishWaitWidth-1:0] publish_timer_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      publish_wait_q  <= 1'b0;
      publish_timer_q <= '0;
      publish         <= 1'b0;
      run_averages    <= AveragesReset;
      run_carriers    <= '0;
      run_bins        <= '0;
    end else begin
      publish <= 1'b0;
      if (result_due) begin
        publish_wait_q  <= 1'b1;
        publish_timer_q <= PublishWaitWidth'(PublishWait);
        run_averages    <= run_averages_q;
        run_carriers    <= run_carriers_q;
        run_bins        <= run_bins_q;
      end else if (publish_wait_q) begin
        publish_timer_q <= publish_timer_q - 1'b1;
        if (publish_timer_q == '0) begin
          publish        <= 1'b1;
          publish_wait_q <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage sequence
  // ---------------------------------------------------------------------------
  fft_state_e                  state_q;
  logic       [StageWidth-1:0] stage_q;
  logic       [ StepWidth-1:0] step_q;
  logic       [           1:0] phase_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= FFT_IDLE;
      stage_q <= '0;
      step_q  <= '0;
      phase_q <= '0;
    end else if (abort) begin
      state_q <= FFT_IDLE;
    end else begin
      case (state_q)
        FFT_IDLE: begin
          if (snap_start) begin
            state_q <= FFT_CAPTURE;
          end
        end
        FFT_CAPTURE: begin
          if (offset == span_q) begin
            state_q <= FFT_STAGE0;
            step_q  <= '0;
          end
        end
        FFT_STAGE0: begin
          step_q <= step_q + 9'd1;
          if (step_q == StepWidth'(Stage0Steps - 1)) begin
            state_q <= FFT_STAGES;
            stage_q <= StageWidth'(1);
            step_q  <= '0;
          end
        end
        FFT_STAGES: begin
          step_q <= step_q + 9'd1;
          if (step_q == StepWidth'(StageSteps - 1)) begin
            step_q  <= '0;
            stage_q <= stage_q + 1'b1;
            phase_q <= '0;
            if (stage_q == StageWidth'(FftStages - 2)) begin
              state_q <= FFT_LAST;
            end
          end
        end
        FFT_LAST: begin
          phase_q <= (phase_q == 2'(LastStagePeriod - 1)) ? '0 : phase_q + 2'd1;
          if (phase_q == 2'(LastStagePeriod - 1)) begin
            step_q <= step_q + 9'd1;
            if (step_q == StepWidth'(FftHalf - 1)) begin
              state_q <= FFT_DRAIN;
              step_q  <= '0;
            end
          end
        end
        FFT_DRAIN: begin
          step_q <= step_q + 9'd1;
          if (step_q == StepWidth'(LastDrain - 1)) begin
            state_q <= FFT_IDLE;
          end
        end
        default: state_q <= FFT_IDLE;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Snapshot buffer
  // ---------------------------------------------------------------------------
  logic                        snap_ce;
  logic                        snap_we;
  logic   [ SnapAddrWidth-1:0] snap_addr;
  group_t                      snap_rdata;
  logic   [               6:0] step0;
  logic                        snap_take;
  logic   [BeatCountWidth-1:0] beats_q;
  logic   [     SnapWords-1:0] filled_q;
  logic                        filled_read_q;

  assign step0 = step_q[6:0];

  // A decimated snapshot takes only valid beats, the first SnapWords of its span
  assign snap_take = (state_q == FFT_CAPTURE) && !beats_q[SnapAddrWidth] &&
      (!decimated_q || group_valid);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beats_q  <= '0;
      filled_q <= '0;
    end else if (snap_start) begin
      beats_q  <= '0;
      filled_q <= '0;
    end else if (snap_take) begin
      beats_q                              <= beats_q + 1'b1;
      filled_q[beats_q[SnapAddrWidth-1:0]] <= 1'b1;
    end
  end

  always_comb begin
    snap_ce   = 1'b0;
    snap_we   = 1'b0;
    snap_addr = '0;
    if (snap_take) begin
      snap_ce   = 1'b1;
      snap_we   = 1'b1;
      snap_addr = beats_q[SnapAddrWidth-1:0];
    end else if (state_q == FFT_STAGE0 && step_q < StepWidth'(FftHalf) && !step0[1]) begin
      snap_ce   = 1'b1;
      snap_addr = {step0[0], step0[6:2]};
    end
  end

  tdpd_ram_sp #(
      .Depth(SnapWords),
      .Width(BeatWidth)
  ) u_snap (
      .clk  (clk),
      .ce   (snap_ce),
      .we   (snap_we),
      .addr (snap_addr),
      .wdata(BeatWidth'(group)),
      .rdata(snap_rdata)
  );

  // ---------------------------------------------------------------------------
  // First stage feed
  // ---------------------------------------------------------------------------
  // Words of beats that did not arrive in a decimated span read as zero.
  group_t low_q;
  group_t group_low_q;
  group_t group_high_q;
  group_t snap_word;

  always_ff @(posedge clk) begin
    filled_read_q <= filled_q[snap_addr];
  end

  assign snap_word = filled_read_q ? snap_rdata : '0;

  always_ff @(posedge clk) begin
    if (state_q == FFT_STAGE0 && step0[1:0] == 2'd1) begin
      low_q <= snap_word;
    end
    if (state_q == FFT_STAGE0 && step0[1:0] == 2'd2) begin
      group_low_q  <= low_q;
      group_high_q <= snap_word;
    end
  end

  // ---------------------------------------------------------------------------
  // Buffer read addresses
  // ---------------------------------------------------------------------------
  logic [FftBits-1:0] span;
  logic [FftBits-1:0] read_index;
  logic [FftBits-2:0] read_twiddle;
  logic               read_issue;
  logic [FftBits-2:0] issue_n;

  assign span    = FftBits'(FftHalf) >> stage_q;
  assign issue_n = step_q[FftBits-2:0];

  always_comb begin
    logic [FftBits-1:0] low_mask;
    low_mask = span - 1'b1;
    read_index = ((FftBits'(issue_n) & ~low_mask) << 1) | (FftBits'(issue_n) & low_mask);
    read_twiddle = (FftBits - 1)'((FftBits'(issue_n) & low_mask) << stage_q);
    read_issue   = (state_q == FFT_STAGES && step_q < StepWidth'(FftHalf)) ||
        (state_q == FFT_LAST && phase_q == '0);
  end

  function automatic logic parity(input logic [FftBits-1:0] index);
    return ^index;
  endfunction

  // ---------------------------------------------------------------------------
  // Butterfly input
  // ---------------------------------------------------------------------------
  logic                     read_valid_q;
  logic    [   FftBits-1:0] read_index_q;
  logic    [   FftBits-2:0] read_twiddle_q;
  logic    [StageWidth-1:0] read_stage_q;
  logic                     read_source_q;

  logic                     bf_valid_q;
  logic                     bf_window_q;
  fft_t                     bf_a_q;
  fft_t                     bf_b_q;
  logic    [          15:0] bf_window_a_q;
  logic    [          15:0] bf_window_b_q;
  logic    [   FftBits-2:0] bf_twiddle_q;
  logic    [  TagWidth-1:0] bf_tag_q;

  fft_t                     bank_rdata     [2][2];
  logic                     stage0_feed;
  logic    [   FftBits-1:0] stage0_index;
  sample_t                  feed_low;
  sample_t                  feed_high;

  assign stage0_feed  = (state_q == FFT_STAGE0) && (step_q >= StepWidth'(FeedDelay)) &&
      (step_q < StepWidth'(FftHalf + FeedDelay));
  assign stage0_index = FftBits'(step_q - StepWidth'(FeedDelay));
  assign feed_low = group_low_q[stage0_index[1:0]];
  assign feed_high = group_high_q[stage0_index[1:0]];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
      bf_valid_q   <= 1'b0;
    end else begin
      read_valid_q <= read_issue && !abort;
      bf_valid_q   <= (stage0_feed || read_valid_q) && !abort;
    end
  end

  always_ff @(posedge clk) begin
    read_index_q   <= read_index;
    read_twiddle_q <= read_twiddle;
    read_stage_q   <= stage_q;
    read_source_q  <= !stage_q[0];

    if (stage0_feed) begin
      bf_window_q   <= 1'b1;
      bf_a_q.re     <= FftWidth'(feed_low.i);
      bf_a_q.im     <= FftWidth'(feed_low.q);
      bf_b_q.re     <= FftWidth'(feed_high.i);
      bf_b_q.im     <= FftWidth'(feed_high.q);
      bf_window_a_q <= tdpd_stat_tables::fft_window(stage0_index);
      bf_window_b_q <= tdpd_stat_tables::fft_window(8'(FftHalf) - stage0_index);
      bf_twiddle_q  <= stage0_index[FftBits-2:0];
      bf_tag_q      <= {StageWidth'(0), stage0_index};
    end else begin
      bf_window_q <= 1'b0;
      bf_a_q <= parity(read_index_q) ? bank_rdata[read_source_q][1] : bank_rdata[read_source_q][0];
      bf_b_q <= parity(read_index_q) ? bank_rdata[read_source_q][0] : bank_rdata[read_source_q][1];
      bf_window_a_q <= '0;
      bf_window_b_q <= '0;
      bf_twiddle_q <= read_twiddle_q;
      bf_tag_q <= {read_stage_q, read_index_q};
    end
  end

  // ---------------------------------------------------------------------------
  // Butterfly
  // ---------------------------------------------------------------------------
  logic                  out_valid;
  fft_t                  out_a;
  fft_t                  out_b;
  logic [  TagWidth-1:0] out_tag;
  logic [StageWidth-1:0] out_stage;
  logic [   FftBits-1:0] out_index;
  logic [   FftBits-2:0] out_partner;

  tdpd_stat_bfly #(
      .TagWidth(TagWidth)
  ) u_bfly (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (bf_valid_q),
      .in_window  (bf_window_q),
      .in_a       (bf_a_q),
      .in_b       (bf_b_q),
      .in_window_a(bf_window_a_q),
      .in_window_b(bf_window_b_q),
      .in_twiddle (bf_twiddle_q),
      .in_tag     (bf_tag_q),
      .out_valid  (out_valid),
      .out_a      (out_a),
      .out_b      (out_b),
      .out_tag    (out_tag)
  );

  assign out_stage   = out_tag[TagWidth-1-:StageWidth];
  assign out_index   = out_tag[FftBits-1:0];
  assign out_partner = (FftBits - 1)'((out_index + (FftBits'(FftHalf) >> out_stage)) >> 1);

  // ---------------------------------------------------------------------------
  // Ping-pong buffers, two banks each by index parity
  // ---------------------------------------------------------------------------
  logic       write_back;
  logic [3:0] bank_write;
  logic [3:0] bank_read;

  assign write_back = out_valid && (out_stage != 3'(FftStages - 1));

  for (genvar buffer = 0; buffer < 2; buffer++) begin : g_buffer
    for (genvar bank = 0; bank < 2; bank++) begin : g_bank
      logic                     ce;
      logic                     we;
      logic [BankAddrWidth-1:0] addr;
      fft_t                     wdata;
      logic                     write_here;
      logic                     read_here;
      logic                     low_here;

      assign bank_write[2*buffer+bank] = write_here;
      assign bank_read[2*buffer+bank] = read_here;
      assign write_here = write_back && (out_stage[0] == 1'(buffer));
      assign read_here = read_issue && (stage_q[0] != 1'(buffer));
      assign low_here = write_here ? (parity(
          out_index
      ) == 1'(bank)) : (parity(
          read_index
      ) == 1'(bank));

      always_comb begin
        ce    = write_here || read_here;
        we    = write_here;
        wdata = low_here ? out_a : out_b;
        if (write_here) begin
          addr = low_here ? out_index[FftBits-1:1] : out_partner;
        end else begin
          addr = low_here ? read_index[FftBits-1:1] : (FftBits - 1)'((read_index + span) >> 1);
        end
      end

      tdpd_ram_sp #(
          .Depth(BankDepth),
          .Width(2 * FftWidth)
      ) u_bank (
          .clk  (clk),
          .ce   (ce),
          .we   (we),
          .addr (addr),
          .wdata(wdata),
          .rdata(bank_rdata[buffer][bank])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Last stage output
  // ---------------------------------------------------------------------------
  assign pair_valid   = out_valid && (out_stage == 3'(FftStages - 1));
  assign pair_low     = out_a;
  assign pair_high    = out_b;
  assign pair_address = {<<{out_index[FftBits-1:1]}};
  assign pair_first   = first_q;

endmodule
