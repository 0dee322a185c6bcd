// =============================================================================
// tdpd_pachar.sv : PA characterization by complex LMS
// =============================================================================

module tdpd_pachar
  import tdpd_pkg::*;
  import tdpd_pachar_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
          tdpd_cfg_if.unit       cfg,
          tdpd_ctl_if.mon        ctl,
          tdpd_engctl_if.eng     engctl,
          tdpd_aligned_if.pachar aligned,
          tdpd_hmodel_if.pachar  hmodel,
          tdpd_win_if.dev        win
);

  // forward reads of a group wait for the rounded write of its update
  localparam int unsigned UpdateLead = 6;
  localparam int unsigned DrainCycles = 6;
  localparam int unsigned TimerWidth = $clog2(UpdateLead + 1);
  localparam int unsigned CountWidth = 32;

  localparam int unsigned EventDone = 0;
  localparam int unsigned EventSaturated = 1;

  typedef enum logic [1:0] {
    STATE_IDLE  = 2'd0,
    STATE_FIRST = 2'd1,
    STATE_RUN   = 2'd2
  } state_e;

  // ---------------------------------------------------------------------------
  // Enabled slots and groups
  // ---------------------------------------------------------------------------
  logic [   PaSlots-1:0] slot_enabled_now;
  logic [   PaSlots-1:0] slot_enabled;
  logic [  PaGroups-1:0] group_active;
  logic [GroupWidth-1:0] top_group;

  always_comb begin
    for (int unsigned slot = 0; slot < PaSlots; slot++) begin
      slot_enabled_now[slot] = pa_slot_enabled(slot, cfg.cfg.eng.pa_order, cfg.cfg.eng.pa_memory);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_enabled <= '0;
      group_active <= '0;
      top_group    <= '0;
    end else begin
      slot_enabled <= slot_enabled_now;
      for (int unsigned group = 0; group < PaGroups; group++) begin
        group_active[group] <= (slot_enabled_now[PaLanes*group+:PaLanes] != '0);
      end
      top_group <= highest_below(active_of(slot_enabled_now), GroupWidth'(PaGroups));
    end
  end

  // ---------------------------------------------------------------------------
  // Block control
  // ---------------------------------------------------------------------------
  state_e     state;
  logic       busy;
  logic       start;
  logic       stop;
  logic       stopping;
  logic       last_taken;
  logic       occupied;
  logic       ready;
  logic       take;
  logic       no_more;
  logic       row_valid;
  logic       consume;
  logic       load;
  logic       capture;
  basis_row_t row;
  sample_t    row_z;
  sample_t    z_current;
  logic       row_observed;
  logic       observed_current;

  assign start = engctl.start && !busy;
  assign stop = engctl.stop && busy;

  assign take = aligned.valid && aligned.take_pachar && ready
      && (!aligned.take_learn || aligned.ready_learn);

  assign aligned.ready_pachar = ready;

  // no tuple is taken or waits, and none can arrive
  assign no_more = (last_taken || stopping) && !occupied && !take;

  // forward and update sequencers
  logic                  forward_issue;
  logic [GroupWidth-1:0] forward_group;
  logic                  forward_first;
  logic                  forward_last;
  logic                  forward_wait;
  logic [TimerWidth-1:0] forward_timer;
  logic                  error_valid;
  logic                  error_ready;
  logic                  update_issue;
  logic [GroupWidth-1:0] update_group;
  logic                  update_last;
  logic                  update_next;
  logic                  update_begin;
  logic                  drain;
  logic [TimerWidth-1:0] drain_timer;
  logic                  block_end;

  assign forward_last = !has_below(group_active, forward_group);
  assign update_last  = !has_below(group_active, update_group);
  assign update_begin = error_ready && !update_issue && (row_valid || no_more);
  assign load         = (state == STATE_FIRST) && row_valid;
  assign capture      = update_begin && row_valid;
  assign consume      = load || capture;
  assign block_end    = drain && (drain_timer == TimerWidth'(1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state         <= STATE_IDLE;
      busy          <= 1'b0;
      stopping      <= 1'b0;
      last_taken    <= 1'b0;
      occupied      <= 1'b0;
      ready         <= 1'b0;
      forward_issue <= 1'b0;
      forward_group <= '0;
      forward_first <= 1'b0;
      forward_wait  <= 1'b0;
      forward_timer <= '0;
      error_ready   <= 1'b0;
      update_issue  <= 1'b0;
      update_group  <= '0;
      update_next   <= 1'b0;
      drain         <= 1'b0;
      drain_timer   <= '0;
      engctl.done   <= 1'b0;
    end else begin
      engctl.done <= 1'b0;

      // tuple intake
      if (take) begin
        occupied <= 1'b1;
      end else if (consume) begin
        occupied <= 1'b0;
      end
      if (take && aligned.last) begin
        last_taken <= 1'b1;
      end
      if (stop) begin
        stopping <= 1'b1;
      end
      ready <= busy && !(last_taken || (take && aligned.last)) && !(stopping || stop)
          && !((occupied && !consume) || take) && !block_end;

      // forward pass
      if (forward_issue) begin
        forward_first <= 1'b0;
        if (forward_last) begin
          forward_issue <= 1'b0;
        end else begin
          forward_group <= highest_below(group_active, forward_group);
        end
      end
      if (load || (forward_wait && forward_timer == TimerWidth'(1))) begin
        forward_issue <= 1'b1;
        forward_group <= top_group;
        forward_first <= 1'b1;
      end
      if (forward_wait) begin
        forward_timer <= forward_timer - 1'b1;
        if (forward_timer == TimerWidth'(1)) begin
          forward_wait <= 1'b0;
        end
      end

      // update pass
      if (error_valid) begin
        error_ready <= 1'b1;
      end
      if (update_begin) begin
        error_ready   <= 1'b0;
        update_issue  <= 1'b1;
        update_group  <= top_group;
        update_next   <= row_valid;
        forward_wait  <= row_valid;
        forward_timer <= TimerWidth'(UpdateLead);
      end
      if (update_issue) begin
        if (update_last) begin
          update_issue <= 1'b0;
          if (!update_next) begin
            drain       <= 1'b1;
            drain_timer <= TimerWidth'(DrainCycles - 1);
          end
        end else begin
          update_group <= highest_below(group_active, update_group);
        end
      end
      if (drain) begin
        drain_timer <= drain_timer - 1'b1;
      end

      // block state
      case (state)
        STATE_IDLE: begin
          if (start) begin
            state      <= STATE_FIRST;
            busy       <= 1'b1;
            stopping   <= 1'b0;
            last_taken <= 1'b0;
            occupied   <= 1'b0;
            ready      <= 1'b1;
          end
        end
        STATE_FIRST: begin
          if (load) begin
            state <= STATE_RUN;
          end else if (no_more) begin
            state <= STATE_IDLE;
            busy  <= 1'b0;
            ready <= 1'b0;
          end
        end
        default: begin
          if (block_end) begin
            state       <= STATE_IDLE;
            busy        <= 1'b0;
            ready       <= 1'b0;
            drain       <= 1'b0;
            engctl.done <= !stopping && !stop;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (consume) begin
      z_current        <= row_z;
      observed_current <= row_observed;
    end
  end

  // ---------------------------------------------------------------------------
  // Input buffer and basis row
  // ---------------------------------------------------------------------------
  tdpd_pachar_input u_input (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (start),
      .take         (take),
      .take_y       (aligned.yc),
      .take_z       (aligned.z),
      .take_observed(aligned.observed),
      .consume      (consume),
      .row_valid    (row_valid),
      .row          (row),
      .row_z        (row_z),
      .row_observed (row_observed)
  );

  // ---------------------------------------------------------------------------
  // Basis history
  // ---------------------------------------------------------------------------
  basis_group_t forward_basis;
  basis_group_t update_basis;

  tdpd_pachar_hist u_hist (
      .clk          (clk),
      .load         (load),
      .capture      (capture),
      .shift        (update_issue),
      .shift_group  (update_group),
      .row          (row),
      .forward_group(forward_group),
      .forward_basis(forward_basis),
      .update_basis (update_basis)
  );

  // ---------------------------------------------------------------------------
  // Model storage
  // ---------------------------------------------------------------------------
  logic                          reset_model;
  coef_group_t                   forward_coef;
  step_group_t                   update_step;
  logic        [ GroupWidth-1:0] work_group;
  work_group_t                   work_read;
  logic                          work_write;
  logic        [ GroupWidth-1:0] work_write_group;
  logic        [    PaLanes-1:0] work_lanes;
  work_group_t                   work_data;
  logic                          round_write;
  logic        [ GroupWidth-1:0] round_group;
  logic        [    PaLanes-1:0] round_lanes;
  coef_group_t                   round_data;
  logic                          window_write_re;
  logic                          window_write_im;
  logic                          window_write_step;
  logic        [PaSlotWidth-1:0] window_slot;
  logic        [  CoefWidth-1:0] window_data;
  pa_set_t                       model_raw;
  pa_set_t                       model;
  step_t       [    PaSlots-1:0] steps;

  assign reset_model = engctl.reset_model && !busy;

  tdpd_pachar_coef u_coef (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear_all        (reset_model),
      .clear_disabled   (start),
      .enabled          (slot_enabled_now),
      .forward_group    (forward_group),
      .forward_coef     (forward_coef),
      .step_group       (update_group),
      .step_read        (update_step),
      .work_group       (work_group),
      .work_read        (work_read),
      .work_write       (work_write),
      .work_write_group (work_write_group),
      .work_lanes       (work_lanes),
      .work_data        (work_data),
      .round_write      (round_write),
      .round_group      (round_group),
      .round_lanes      (round_lanes),
      .round_data       (round_data),
      .window_write_re  (window_write_re),
      .window_write_im  (window_write_im),
      .window_write_step(window_write_step),
      .window_slot      (window_slot),
      .window_data      (window_data),
      .model            (model_raw),
      .steps            (steps)
  );

  always_comb begin
    for (int unsigned slot = 0; slot < PaSlots; slot++) begin
      model[slot] = slot_enabled[slot] ? model_raw[slot] : '0;
    end
  end

  assign hmodel.h = model;

  // ---------------------------------------------------------------------------
  // Forward pass and error
  // ---------------------------------------------------------------------------
  error_t  error;
  sample_t error_z;

  tdpd_pachar_fwd u_fwd (
      .clk        (clk),
      .rst_n      (rst_n),
      .issue      (forward_issue),
      .first      (forward_first),
      .last       (forward_last),
      .group      (forward_group),
      .enabled    (lanes_of(slot_enabled, forward_group)),
      .coef       (forward_coef),
      .basis      (forward_basis),
      .z          (z_current),
      .observed   (observed_current),
      .error_valid(error_valid),
      .error      (error),
      .error_z    (error_z)
  );

  // ---------------------------------------------------------------------------
  // Update pass
  // ---------------------------------------------------------------------------
  logic saturation;

  tdpd_pachar_upd u_upd (
      .clk             (clk),
      .rst_n           (rst_n),
      .issue           (update_issue),
      .group           (update_group),
      .enabled         (lanes_of(slot_enabled, update_group)),
      .error           (error),
      .basis           (update_basis),
      .step            (update_step),
      .work_group      (work_group),
      .work_read       (work_read),
      .work_write      (work_write),
      .work_write_group(work_write_group),
      .work_lanes      (work_lanes),
      .work_data       (work_data),
      .round_write     (round_write),
      .round_group     (round_group),
      .round_lanes     (round_lanes),
      .round_data      (round_data),
      .saturation      (saturation)
  );

  // ---------------------------------------------------------------------------
  // Block sums and counters
  // ---------------------------------------------------------------------------
  logic [EnergyWidth-1:0] err_sum;
  logic [EnergyWidth-1:0] ref_sum;
  logic [ CountWidth-1:0] tuple_count;
  logic [ CountWidth-1:0] cycle_count;
  logic [ CountWidth-1:0] tuples_last;
  logic [ CountWidth-1:0] cycles_last;
  logic                   block_done;
  logic                   saturated;
  logic [  WinEvents-1:0] events;

  tdpd_pachar_sums u_sums (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (start),
      .error_valid(error_valid),
      .error      (error),
      .z          (error_z),
      .err_sum    (err_sum),
      .ref_sum    (ref_sum)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tuple_count       <= '0;
      cycle_count       <= '0;
      tuples_last       <= '0;
      cycles_last       <= '0;
      block_done        <= 1'b0;
      saturated         <= 1'b0;
      events            <= '0;
      engctl.err_energy <= '0;
      engctl.ref_energy <= '0;
    end else begin
      events <= '0;
      if (start) begin
        tuple_count <= '0;
        cycle_count <= CountWidth'(1);
        block_done  <= 1'b0;
        saturated   <= 1'b0;
      end else begin
        if (take) begin
          tuple_count <= tuple_count + 1'b1;
        end
        if (busy) begin
          cycle_count <= cycle_count + 1'b1;
        end
        if (saturation && busy) begin
          saturated              <= 1'b1;
          events[EventSaturated] <= !saturated;
        end
      end
      if (state == STATE_RUN && block_end && !stopping && !stop) begin
        tuples_last       <= tuple_count;
        cycles_last       <= cycle_count + 1'b1;
        block_done        <= 1'b1;
        events[EventDone] <= 1'b1;
        engctl.err_energy <= err_sum;
        engctl.ref_energy <= ref_sum;
      end
    end
  end

  assign engctl.busy      = busy;
  assign engctl.saturated = saturated;

  // ---------------------------------------------------------------------------
  // Register window
  // ---------------------------------------------------------------------------
  logic locked;

  assign locked = busy || engctl.start || engctl.reset_model || ctl.running;

  tdpd_pachar_win u_win (
      .clk       (clk),
      .rst_n     (rst_n),
      .win       (win),
      .locked    (locked),
      .busy      (busy),
      .saturated (saturated),
      .block_done(block_done),
      .tuples    (tuples_last),
      .cycles    (cycles_last),
      .err_energy(engctl.err_energy),
      .ref_energy(engctl.ref_energy),
      .model     (model),
      .steps     (steps),
      .events    (events),
      .write_re  (window_write_re),
      .write_im  (window_write_im),
      .write_step(window_write_step),
      .write_slot(window_slot),
      .write_data(window_data)
  );

  // ---------------------------------------------------------------------------
  // Group helpers
  // ---------------------------------------------------------------------------
  function automatic logic [PaGroups-1:0] active_of(input logic [PaSlots-1:0] enabled);
    logic [PaGroups-1:0] active;
    for (int unsigned group = 0; group < PaGroups; group++) begin
      active[group] = (enabled[PaLanes*group+:PaLanes] != '0);
    end
    return active;
  endfunction

  function automatic logic has_below(input logic [PaGroups-1:0] active,
                                     input logic [GroupWidth-1:0] group);
    logic found;
    found = 1'b0;
    for (int unsigned index = 0; index < PaGroups; index++) begin
      if (active[index] && GroupWidth'(index) < group) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  function automatic logic [GroupWidth-1:0] highest_below(input logic [PaGroups-1:0] active,
                                                          input logic [GroupWidth-1:0] group);
    logic [GroupWidth-1:0] found;
    found = '0;
    for (int unsigned index = 0; index < PaGroups; index++) begin
      if (active[index] && GroupWidth'(index) < group) begin
        found = GroupWidth'(index);
      end
    end
    return found;
  endfunction

  // The sequencers keep every group below PaGroups, so the zero arm is never
  // taken.
  function automatic logic [PaLanes-1:0] lanes_of(input logic [PaGroups-1:0][PaLanes-1:0] enabled,
                                                  input logic [GroupWidth-1:0] group);
    return (group < GroupWidth'(PaGroups)) ? enabled[group] : '0;
  endfunction

endmodule
