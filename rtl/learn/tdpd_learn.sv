// =============================================================================
// tdpd_learn.sv : predistorter gradient engine
// =============================================================================

module tdpd_learn
  import tdpd_pkg::*;
  import tdpd_learn_pkg::*;
(
    input logic clk,
    input logic rst_n,
    tdpd_cfg_if.unit cfg,
    tdpd_ctl_if.mon ctl,
    tdpd_engctl_if.eng engctl,
    tdpd_aligned_if.learn aligned,
    tdpd_hmodel_if.learn hmodel,
    tdpd_coef_if.learn coef,
    tdpd_bankwr_if.learn bankwr,
    tdpd_win_if.dev win
);

  localparam int unsigned IndexWidth = CapAddrWidth + 3;
  localparam int unsigned HistDepth = 16;
  localparam int unsigned HistWidth = $clog2(HistDepth);

  typedef logic signed [IndexWidth-1:0] index_t;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_WAIT,
    ST_PREP0,
    ST_PREP1,
    ST_PREP2,
    ST_FWD,
    ST_DIFF,
    ST_GRAD,
    ST_DRAIN,
    ST_SETTLE,
    ST_WRITE,
    ST_CLOSE,
    ST_ABORT,
    ST_FINISH,
    ST_STOP_ABORT
  } state_e;

  state_e state;

  // ---------------------------------------------------------------------------
  // Configuration and enables
  // ---------------------------------------------------------------------------
  logic [Slots-1:0] weight_enable;
  logic [WeightGroups-1:0] weight_groups;
  logic [PaGroups-1:0] model_groups;
  logic [2:0] memory;
  pa_set_t model;
  step_t [Slots-1:0] steps;
  shape_t shape;

  always_comb begin
    shape.order       = cfg.cfg.act.order;
    shape.memory      = cfg.cfg.act.memory;
    shape.lag         = cfg.cfg.act.lag;
    shape.lead        = cfg.cfg.act.lead;
    shape.cross_order = cfg.cfg.act.cross_order;
    for (int s = 0; s < Slots; s++) begin
      weight_enable[s] = weight_enabled(s, shape);
    end
    for (int g = 0; g < WeightGroups; g++) begin
      weight_groups[g] = 1'b0;
      for (int l = 0; l < LearnLanes; l++) begin
        if (g * LearnLanes + l < Slots) weight_groups[g] |= weight_enable[(g*LearnLanes+l)%Slots];
      end
    end
    for (int g = 0; g < PaGroups; g++) begin
      model_groups[g] = 1'b0;
      for (int l = 0; l < LearnLanes; l++) begin
        model_groups[g] |= model_enabled(g * LearnLanes + l, cfg.cfg.eng);
      end
    end
  end

  assign memory = cfg.cfg.eng.pa_memory;

  // ---------------------------------------------------------------------------
  // Block control
  // ---------------------------------------------------------------------------
  logic start_accept;
  logic stop_accept;
  logic running;
  logic flush;
  logic keep;
  logic kept;
  logic saturated;
  logic refused_seen;
  logic last_seen;
  index_t count;
  index_t period;
  logic take;
  logic in_room;
  logic in_available;
  logic in_empty;
  logic pop;
  logic array_idle;
  logic array_saturate;
  coef_set_t weights;

  assign running = (state == ST_WAIT) || (state == ST_PREP0) || (state == ST_PREP1) ||
      (state == ST_PREP2) || (state == ST_FWD) || (state == ST_DIFF) || (state == ST_GRAD);
  assign engctl.busy = (state != ST_IDLE) && (state != ST_FINISH);
  assign start_accept = engctl.start && !engctl.busy;
  assign stop_accept = engctl.stop && engctl.busy;
  assign flush = start_accept || stop_accept;
  assign keep = kept && !engctl.reset_model && coef.learned && (weights == coef.coef);

  assign aligned.ready_learn = running && !last_seen && in_room;
  assign take = aligned.valid && aligned.take_learn && aligned.ready_learn &&
      (!aligned.take_pachar || aligned.ready_pachar);

  // period flags
  index_t update_sample;
  index_t diff_sample;
  index_t eps_needed;
  logic   forward_on;
  logic   update_on;
  logic   diff_on;
  logic   finished;

  assign update_sample = period - index_t'(memory) - index_t'(UpdateDelay);
  assign diff_sample = period - index_t'(DiffLag);
  assign forward_on = (period >= 0) && (!last_seen || period < count);
  assign update_on = (update_sample >= 0) && (!last_seen || update_sample < count);
  assign diff_on = (diff_sample >= 0) && (!last_seen || diff_sample < count);
  assign finished = last_seen && (update_sample >= count);
  assign eps_needed = (last_seen && (update_sample + index_t'(memory) > count - 1)) ?
      count - 1 : update_sample + index_t'(memory);

  // ---------------------------------------------------------------------------
  // Post tracking
  // ---------------------------------------------------------------------------
  logic fwd_pending;
  logic diff_pending;
  logic grad_pending;
  logic bins_done;
  lane_pass_e bins_pass;
  logic fwd_latch;
  logic diff_latch;
  logic grad_latch;
  logic beta_done;
  index_t beta_count;
  index_t output_count;
  logic ready_to_run;
  logic input_ready;

  assign fwd_latch = bins_done && (bins_pass == PASS_FWD) && fwd_pending;
  assign diff_latch = bins_done && (bins_pass == PASS_DIFF) && diff_pending;
  assign grad_latch = bins_done && (bins_pass == PASS_GRAD) && grad_pending;

  assign input_ready = in_available || (last_seen && in_empty);
  assign ready_to_run = input_ready && !fwd_pending && !diff_pending && !grad_pending &&
      (!update_on || beta_count > eps_needed) && (!diff_on || output_count > diff_sample);
  assign pop = (state == ST_WAIT) && ready_to_run && !finished;

  // ---------------------------------------------------------------------------
  // Group sequencing
  // ---------------------------------------------------------------------------
  logic [GroupWidth-1:0] group;
  logic [GroupWidth-1:0] group_next;
  logic group_more;
  logic [WeightGroups-1:0] active_groups;
  logic issue;
  lane_pass_e issue_pass;

  always_comb begin
    active_groups = '0;
    issue_pass = PASS_FWD;
    case (state)
      ST_FWD:  active_groups = weight_groups;
      ST_DIFF: begin
        active_groups = WeightGroups'(model_groups);
        issue_pass = PASS_DIFF;
      end
      ST_GRAD: begin
        active_groups = WeightGroups'(model_groups);
        issue_pass = PASS_GRAD;
      end
      default: active_groups = '0;
    endcase
    group_next = group;
    group_more = 1'b0;
    for (int g = WeightGroups - 1; g >= 0; g--) begin
      if (active_groups[g] && GroupWidth'(g) > group) begin
        group_next = GroupWidth'(g);
        group_more = 1'b1;
      end
    end
  end

  function automatic logic [GroupWidth-1:0] first_group(input logic [WeightGroups-1:0] mask);
    for (int g = 0; g < WeightGroups; g++) begin
      if (mask[g]) return GroupWidth'(g);
    end
    return '0;
  endfunction

  logic pass_active;
  assign pass_active = (state == ST_FWD) ? (forward_on || update_on) :
      ((state == ST_DIFF) || (state == ST_GRAD)) ? diff_on : 1'b0;
  assign issue = pass_active;

  // ---------------------------------------------------------------------------
  // Chains and windows
  // ---------------------------------------------------------------------------
  entry_t [ChainDepth-1:0] u_chain;
  entry_t [YcDepth-1:0] yc_chain;
  sample_t [YcDepth-1:0] z_chain;
  logic [YcDepth-1:0] observed_chain;
  entry_t head_u;
  entry_t head_yc;
  sample_t head_z;
  logic head_observed;
  entry_t [WindowDepth-1:0] update_window;
  entry_t zero_entry;
  terms_t update_terms;

  always_comb begin
    zero_entry = '0;
    zero_entry.rows[0] = RowWidth'(1 << (RowWidth - 1));
  end

  always_ff @(posedge clk) begin
    if (start_accept) begin
      for (int i = 0; i < ChainDepth; i++) u_chain[i] <= zero_entry;
      for (int i = 0; i < YcDepth; i++) begin
        yc_chain[i] <= zero_entry;
        z_chain[i]  <= '0;
      end
      observed_chain <= '0;
    end else if (pop) begin
      u_chain <= {u_chain[ChainDepth-2:0], in_available ? head_u : zero_entry};
      yc_chain <= {yc_chain[YcDepth-2:0], in_available ? head_yc : zero_entry};
      z_chain <= {z_chain[YcDepth-2:0], in_available ? head_z : sample_t'('0)};
      observed_chain <= {observed_chain[YcDepth-2:0], in_available && head_observed};
    end
  end

  // output history of y_w
  entry_t output_hist[HistDepth];
  narrow_t square_hist[HistDepth];
  narrow_t product_hist[HistDepth];
  logic [HistWidth-1:0] output_slot;

  assign output_slot = output_count[HistWidth-1:0];
  logic output_valid;
  entry_t output_entry;
  narrow_t output_square;
  narrow_t output_product;

  always_ff @(posedge clk) begin
    if (output_valid) begin
      output_hist[output_slot]  <= output_entry;
      square_hist[output_slot]  <= output_square;
      product_hist[output_slot] <= output_product;
    end
  end

  // difference and gradient windows, loaded at the start of a period
  rows_t [Taps-1:0] output_rows;
  rows_t [Taps-1:0] captured_rows;
  sample_t [Taps-1:0] output_samples;
  sample_t [Taps-1:0] captured_samples;
  narrow_t [Taps-1:0] squares;
  narrow_t [Taps-1:0] products;
  coef_t [Taps-1:0] linear;
  logic [CapAddrWidth:0] window_sample;

  always_ff @(posedge clk) begin
    if (state == ST_PREP0) begin
      for (int i = 0; i < WindowDepth; i++) begin
        update_window[i] <= u_chain[int'(memory)+UpdateDelay+i];
      end
      window_sample <= (CapAddrWidth + 1)'(diff_sample);
      for (int m = 0; m < Taps; m++) begin
        logic [HistWidth-1:0] slot;
        slot = HistWidth'(diff_sample - index_t'(m));
        if (diff_sample >= index_t'(m)) begin
          output_rows[m]    <= output_hist[slot].rows;
          output_samples[m] <= output_hist[slot].value;
          squares[m]        <= square_hist[slot];
          products[m]       <= product_hist[slot];
        end else begin
          output_rows[m]    <= '0;
          output_samples[m] <= '0;
          squares[m]        <= '0;
          products[m]       <= '0;
        end
        captured_rows[m]    <= yc_chain[Lookahead+DiffLag+m].rows;
        captured_samples[m] <= yc_chain[Lookahead+DiffLag+m].value;
      end
    end
  end

  always_comb begin
    for (int r = 0; r < Taps; r++) begin
      linear[r] = model[(r*MaxOrder+1)%PaSlots];
    end
  end

  sample_t [Taps-1:0] forward_samples;
  sample_t [Taps-1:0] term_samples;

  always_comb begin
    for (int q = 0; q < Taps; q++) begin
      forward_samples[q] = u_chain[Lookahead+q].value;
      term_samples[q]    = u_chain[int'(memory)+UpdateDelay+Lookahead+q].value;
    end
  end

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  logic [SlotWidth-1:0] write_slot;
  logic [31:0] cycle_count;
  logic [31:0] period_count;
  logic [31:0] period_max;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state        <= ST_IDLE;
      group        <= '0;
      period       <= '0;
      count        <= '0;
      last_seen    <= 1'b0;
      fwd_pending  <= 1'b0;
      diff_pending <= 1'b0;
      grad_pending <= 1'b0;
      write_slot   <= '0;
    end else if (start_accept) begin
      state        <= ST_WAIT;
      period       <= -index_t'(Lookahead);
      count        <= '0;
      last_seen    <= 1'b0;
      fwd_pending  <= 1'b0;
      diff_pending <= 1'b0;
      grad_pending <= 1'b0;
      write_slot   <= '0;
    end else if (stop_accept) begin
      fwd_pending <= 1'b0;
      diff_pending <= 1'b0;
      grad_pending <= 1'b0;
      // a write-back that closes in the cycle of the stop stays closed
      state <= (state == ST_WRITE) ? ST_STOP_ABORT : ST_IDLE;
    end else begin
      if (take) begin
        count <= count + 1'b1;
        if (aligned.last) last_seen <= 1'b1;
      end
      if (fwd_latch) fwd_pending <= 1'b0;
      if (diff_latch) diff_pending <= 1'b0;
      if (grad_latch) grad_pending <= 1'b0;
      case (state)
        ST_WAIT: begin
          if (finished) begin
            state <= ST_DRAIN;
          end else if (ready_to_run) begin
            state <= ST_PREP0;
          end
        end
        ST_PREP0: state <= ST_PREP1;
        ST_PREP1: state <= ST_PREP2;
        ST_PREP2: begin
          state <= ST_FWD;
          group <= first_group(weight_groups);
        end
        ST_FWD: begin
          if (forward_on && group == first_group(weight_groups)) fwd_pending <= 1'b1;
          if (group_more && pass_active) begin
            group <= group_next;
          end else begin
            state <= ST_DIFF;
            group <= first_group(WeightGroups'(model_groups));
          end
        end
        ST_DIFF: begin
          if (diff_on && group == first_group(WeightGroups'(model_groups))) diff_pending <= 1'b1;
          if (group_more && pass_active) begin
            group <= group_next;
          end else begin
            state <= ST_GRAD;
            group <= first_group(WeightGroups'(model_groups));
          end
        end
        ST_GRAD: begin
          if (diff_on && group == first_group(WeightGroups'(model_groups))) grad_pending <= 1'b1;
          if (group_more && pass_active) begin
            group <= group_next;
          end else begin
            state  <= ST_WAIT;
            period <= period + 1'b1;
          end
        end
        ST_DRAIN: begin
          if (array_idle && !fwd_pending && !diff_pending && !grad_pending) state <= ST_SETTLE;
        end
        ST_SETTLE: state <= (saturated || array_saturate) ? ST_ABORT : ST_WRITE;
        ST_WRITE: begin
          write_slot <= write_slot + 1'b1;
          if (write_slot == SlotWidth'(Slots - 1)) state <= ST_CLOSE;
        end
        ST_CLOSE: state <= ST_FINISH;
        ST_ABORT: state <= ST_FINISH;
        ST_FINISH: state <= ST_IDLE;
        ST_STOP_ABORT: state <= ST_IDLE;
        default: state <= ST_IDLE;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Flags, counters and results
  // ---------------------------------------------------------------------------
  logic [EnergyWidth-1:0] err_sum;
  logic [EnergyWidth-1:0] ref_sum;
  logic block_done;
  logic [31:0] tuples;
  logic [31:0] cycles;
  logic [31:0] period_result;
  logic period_mark;

  assign period_mark = (state == ST_FWD) && forward_on && (group == first_group(weight_groups));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kept              <= 1'b0;
      saturated         <= 1'b0;
      refused_seen      <= 1'b0;
      block_done        <= 1'b0;
      tuples            <= '0;
      cycles            <= '0;
      period_result     <= '0;
      cycle_count       <= '0;
      period_count      <= '0;
      period_max        <= '0;
      engctl.err_energy <= '0;
      engctl.ref_energy <= '0;
    end else begin
      if (engctl.reset_model && !engctl.busy) kept <= 1'b0;
      if (start_accept) begin
        kept         <= 1'b0;
        saturated    <= 1'b0;
        refused_seen <= 1'b0;
        block_done   <= 1'b0;
        cycle_count  <= 32'd1;
        period_count <= '0;
        period_max   <= '0;
      end else begin
        if (stop_accept) kept <= 1'b0;
        if (array_saturate && engctl.busy) saturated <= 1'b1;
        if (bankwr.refused) refused_seen <= 1'b1;
        cycle_count  <= cycle_count + 1'b1;
        period_count <= period_count + 1'b1;
        if (period_mark) begin
          period_count <= 32'd1;
          if ((period >= 1) && (period_count > period_max)) period_max <= period_count;
        end
      end
      if (state == ST_FINISH) begin
        block_done <= 1'b1;
        tuples <= 32'(count);
        cycles <= cycle_count;
        period_result <= period_max;
        engctl.err_energy <= err_sum;
        engctl.ref_energy <= ref_sum;
        // a start or reset_model in the cycle of done clears the new set at once
        kept              <= !saturated && !refused_seen && !bankwr.refused &&
            !engctl.start && !engctl.reset_model;
      end
    end
  end

  assign engctl.done      = (state == ST_FINISH);
  assign engctl.saturated = saturated;

  // ---------------------------------------------------------------------------
  // Write-back
  // ---------------------------------------------------------------------------
  always_comb begin
    bankwr.open  = (state == ST_WRITE) || (state == ST_CLOSE) || (state == ST_ABORT) ||
        (state == ST_STOP_ABORT);
    bankwr.valid = (state == ST_WRITE);
    bankwr.slot = write_slot;
    bankwr.value = (write_slot < SlotWidth'(Slots)) ? weights[write_slot] : '0;
    bankwr.close = (state == ST_CLOSE);
    bankwr.abort = (state == ST_ABORT) || (state == ST_STOP_ABORT);
  end

  // ---------------------------------------------------------------------------
  // Model snapshot
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (start_accept) begin
      for (int s = 0; s < PaSlots; s++) begin
        model[s] <= model_enabled(s, cfg.cfg.eng) ? hmodel.h[s] : '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Units
  // ---------------------------------------------------------------------------
  tdpd_learn_input u_input (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .take         (take),
      .take_u       (aligned.u),
      .take_yc      (aligned.yc),
      .take_z       (aligned.z),
      .take_observed(aligned.observed),
      .pop          (pop),
      .room         (in_room),
      .available    (in_available),
      .empty        (in_empty),
      .head_u       (head_u),
      .head_yc      (head_yc),
      .head_z       (head_z),
      .head_observed(head_observed)
  );

  bins_t bins0;
  bins_t bins1;
  logic  issue_last;
  logic  issue_start;

  assign issue_start = (group == first_group(active_groups));
  assign issue_last  = !group_more;

  tdpd_learn_array u_array (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (flush),
      .load          (start_accept),
      .keep          (keep),
      .load_coef     (coef.coef),
      .issue         (issue),
      .issue_pass    (issue_pass),
      .issue_group   (group),
      .issue_first   (issue_start),
      .issue_last    (issue_last),
      .forward_on    (forward_on),
      .update_on     (update_on),
      .forward_window(u_chain[WindowDepth-1:0]),
      .update_window (update_window),
      .update_terms  (update_terms),
      .output_rows   (output_rows),
      .captured_rows (captured_rows),
      .model         (model),
      .weight_enable (weight_enable),
      .steps         (steps),
      .weights       (weights),
      .saturate      (array_saturate),
      .idle          (array_idle),
      .bins0         (bins0),
      .bins1         (bins1),
      .bins_done     (bins_done),
      .bins_pass     (bins_pass)
  );

  tdpd_learn_output u_output (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .latch      (fwd_latch),
      .gains      (bins0),
      .samples    (forward_samples),
      .out_valid  (output_valid),
      .out_entry  (output_entry),
      .out_square (output_square),
      .out_product(output_product)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      output_count <= '0;
      beta_count   <= '0;
    end else begin
      if (output_valid) output_count <= output_count + 1'b1;
      if (beta_done) beta_count <= beta_count + 1'b1;
    end
  end

  tdpd_learn_grad u_grad (
      .clk              (clk),
      .rst_n            (rst_n),
      .flush            (flush),
      .clear_sums       (start_accept),
      .memory           (memory),
      .diff_latch       (diff_latch),
      .diff_output      (bins0),
      .diff_captured    (bins1),
      .output_samples   (output_samples),
      .captured_samples (captured_samples),
      .reference        (u_chain[Lookahead+DiffLag].value),
      .observed         (z_chain[Lookahead+DiffLag]),
      .observation_valid(observed_chain[Lookahead+DiffLag]),
      .grad_latch       (grad_latch),
      .grad_s           (bins0),
      .grad_b           (bins1),
      .squares          (squares),
      .products         (products),
      .linear           (linear),
      .sample_index     (window_sample),
      .beta_done        (beta_done),
      .term_start       (state == ST_PREP0),
      .term_index       (EpsIndexWidth'(update_sample)),
      .term_samples     (term_samples),
      .terms            (update_terms),
      .err_sum          (err_sum),
      .ref_sum          (ref_sum)
  );

  // ---------------------------------------------------------------------------
  // Window
  // ---------------------------------------------------------------------------
  logic [WinEvents-1:0] events;
  logic locked;

  assign locked = engctl.busy || engctl.start || engctl.reset_model || ctl.running;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      events <= '0;
    end else begin
      events    <= '0;
      events[0] <= (state == ST_CLOSE) || (state == ST_ABORT);
      events[1] <= (state == ST_ABORT);
      events[2] <= bankwr.refused;
    end
  end

  tdpd_learn_win u_win (
      .clk       (clk),
      .rst_n     (rst_n),
      .win       (win),
      .locked    (locked),
      .status    ({refused_seen, kept, block_done, saturated, engctl.busy}),
      .tuples    (tuples),
      .cycles    (cycles),
      .period    (period_result),
      .err_energy(engctl.err_energy),
      .ref_energy(engctl.ref_energy),
      .events    (events),
      .steps     (steps)
  );

endmodule
