// =============================================================================
// tdpd_cap.sv : capture of u, y and observation
// =============================================================================

module tdpd_cap
  import tdpd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    output logic obs_ready,
    tdpd_cfg_if.unit cfg,
    tdpd_stream_if.mon u_tap,
    tdpd_stream_if.mon y_tap,
    tdpd_stream_if.snk obs,
    tdpd_capctl_if.cap capctl,
    tdpd_caprd_if.cap caprd,
    tdpd_win_if.dev win,
    tdpd_win_if.dev win_u,
    tdpd_win_if.dev win_y,
    tdpd_win_if.dev win_obs
);

  localparam int unsigned Buffers = 3;
  localparam int unsigned BufferCodes = 1 << $bits(cap_buf_e);
  localparam int unsigned MinWindowLog2 = 2;
  localparam int unsigned ReadLatency = 2;

  // ---------------------------------------------------------------------------
  // Reset release and cycle count
  // ---------------------------------------------------------------------------
  logic        out_of_reset_q;
  logic [31:0] cycle_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_of_reset_q <= 1'b0;
      cycle_q        <= '0;
    end else begin
      out_of_reset_q <= 1'b1;
      cycle_q        <= cycle_q + 1'b1;
    end
  end

  // gated by reset itself, so no beat is taken at an edge that resets the unit
  assign obs_ready = out_of_reset_q && rst_n;

  // ---------------------------------------------------------------------------
  // Capture window decode
  // ---------------------------------------------------------------------------
  typedef enum logic [3:0] {
    REG_CONTROL      = 4'd0,
    REG_STATUS       = 4'd1,
    REG_LENGTH       = 4'd2,
    REG_OVERRANGE    = 4'd3,
    REG_WINDOW_POWER = 4'd4,
    REG_START_CYCLE  = 4'd5,
    REG_ENERGY_LOW   = 4'd6,
    REG_ENERGY_HIGH  = 4'd7,
    REG_OBS_FIRST    = 4'd8
  } reg_e;

  localparam int unsigned ArmBit = 0;
  localparam int unsigned StopBit = 1;

  logic reg_mapped;
  reg_e reg_index;
  logic control_write;
  logic manual_arm;
  logic manual_stop;
  logic busy;
  logic start;
  logic manual_refused;

  assign reg_index = reg_e'(win.addr[5:2]);
  assign reg_mapped = (win.addr[WinAddrWidth-1:6] == '0) && (win.addr[5:2] <= 4'(REG_OBS_FIRST));
  assign control_write = win.req && win.write && reg_mapped && reg_index == REG_CONTROL &&
      win.wstrb[0];
  assign manual_stop = control_write && win.wdata[StopBit];
  assign manual_arm = control_write && win.wdata[ArmBit] && !win.wdata[StopBit];

  // The supervisor owns the unit while adaptation runs, in every mode.
  assign manual_refused = manual_arm && (busy || capctl.running || capctl.arm ||
      cfg.cfg.sup.mode != MODE_FROZEN);
  assign start = !busy && (capctl.arm || manual_arm && !manual_refused);

  // ---------------------------------------------------------------------------
  // Configuration taken at arming
  // ---------------------------------------------------------------------------
  logic [4:0] length_k_q;
  logic [3:0] window_log2_q;
  logic [31:0] power_low_q;
  logic [31:0] power_high_q;
  logic [13:0] loop_delay_q;
  logic [15:0] overrange_q;
  logic [31:0] timeout_q;
  logic [DecimWidth-1:0] decimation_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      length_k_q    <= 5'(CapMaxLengthK);
      window_log2_q <= 4'(MinWindowLog2);
      power_low_q   <= '0;
      power_high_q  <= '0;
      loop_delay_q  <= '0;
      overrange_q   <= '0;
      timeout_q     <= '0;
      decimation_q  <= '0;
    end else if (start) begin
      if (cfg.cfg.cap.length_k == '0) begin
        length_k_q <= 5'd1;
      end else if (cfg.cfg.cap.length_k > 5'(CapMaxLengthK)) begin
        length_k_q <= 5'(CapMaxLengthK);
      end else begin
        length_k_q <= cfg.cfg.cap.length_k;
      end
      if (cfg.cfg.cap.power_window_log2 < 4'(MinWindowLog2)) begin
        window_log2_q <= 4'(MinWindowLog2);
      end else begin
        window_log2_q <= cfg.cfg.cap.power_window_log2;
      end
      power_low_q  <= cfg.cfg.cap.power_low;
      power_high_q <= cfg.cfg.cap.power_high;
      loop_delay_q <= cfg.cfg.cap.loop_delay;
      overrange_q  <= cfg.cfg.cap.overrange;
      timeout_q    <= cfg.cfg.cap.timeout;
      decimation_q <= cfg.cfg.cap.obs_decimation;
    end
  end

  // ---------------------------------------------------------------------------
  // Trigger
  // ---------------------------------------------------------------------------
  logic        trigger;
  logic        expired;
  logic        cancel;
  logic [31:0] window_power;

  tdpd_cap_trigger u_trigger (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (start),
      .cancel     (cancel),
      .window_log2(window_log2_q),
      .power_low  (power_low_q),
      .power_high (power_high_q),
      .timeout    (timeout_q),
      .u_valid    (u_tap.valid),
      .u_data     (u_tap.data),
      .trigger    (trigger),
      .expired    (expired),
      .power      (window_power)
  );

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  logic                             done;
  cap_reason_e                      reason;
  logic        [    CapAddrWidth:0] length;
  logic        [              15:0] overrange_count;
  logic        [ObsEnergyWidth-1:0] energy;
  logic signed [ ObsFirstWidth-1:0] obs_first;
  logic                             triggered;
  logic                             manual_capture;
  logic        [              31:0] start_cycle;
  logic        [       Buffers-1:0] write_enable;
  logic        [  CapWordWidth-1:0] write_word      [Buffers];
  group_t                           write_data      [Buffers];

  tdpd_cap_seq u_seq (
      .clk             (clk),
      .rst_n           (rst_n),
      .start           (start),
      .manual          (!capctl.arm),
      .stop            (capctl.stop || manual_stop),
      .trigger         (trigger),
      .expired         (expired),
      .length_k        (length_k_q),
      .loop_delay      (loop_delay_q),
      .overrange       (overrange_q),
      .decimation      (decimation_q),
      .cycle           (cycle_q),
      .u_valid         (u_tap.valid),
      .u_data          (u_tap.data),
      .y_valid         (y_tap.valid),
      .y_data          (y_tap.data),
      .obs_valid       (obs.valid && obs_ready),
      .obs_data        (obs.data),
      .busy            (busy),
      .cancel          (cancel),
      .done            (done),
      .reason          (reason),
      .length          (length),
      .overrange_count (overrange_count),
      .energy          (energy),
      .obs_first_offset(obs_first),
      .triggered       (triggered),
      .manual_capture  (manual_capture),
      .start_cycle     (start_cycle),
      .write_enable    (write_enable),
      .write_word      (write_word),
      .write_data      (write_data)
  );

  assign capctl.busy            = busy;
  assign capctl.done            = done;
  assign capctl.reason          = reason;
  assign capctl.length          = length;
  assign capctl.overrange_count = overrange_count;
  assign capctl.energy          = energy;
  assign capctl.obs_first       = obs_first;
  assign capctl.decimation      = decimation_q;

  // ---------------------------------------------------------------------------
  // Engine read port
  // ---------------------------------------------------------------------------
  logic     [BufferCodes-1:0] engine_allowed;
  logic     [    Buffers-1:0] engine_take;
  group_t                     read_data      [BufferCodes];
  logic                       take;
  logic                       take_q         [ReadLatency];
  cap_buf_e                   take_buf_q     [ReadLatency];

  // Code 3 names no buffer. It is always allowed and reads zero.
  for (genvar code = Buffers; code < BufferCodes; code++) begin : g_no_buffer
    assign engine_allowed[code] = 1'b1;
    assign read_data[code]      = '0;
  end

  // gated by reset itself, as the observation ready above
  assign caprd.req_ready = out_of_reset_q && rst_n && !busy && engine_allowed[caprd.req_buf];

  assign take = caprd.req_valid && caprd.req_ready;

  for (genvar b = 0; b < Buffers; b++) begin : g_take
    assign engine_take[b] = take && caprd.req_buf == cap_buf_e'(b);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 0; stage < ReadLatency; stage++) begin
        take_q[stage] <= 1'b0;
      end
      caprd.rsp_valid <= 1'b0;
    end else begin
      take_q[0] <= take;
      for (int stage = 1; stage < ReadLatency; stage++) begin
        take_q[stage] <= take_q[stage-1];
      end
      caprd.rsp_valid <= take_q[ReadLatency-1];
    end
  end

  always_ff @(posedge clk) begin
    take_buf_q[0] <= caprd.req_buf;
    for (int stage = 1; stage < ReadLatency; stage++) begin
      take_buf_q[stage] <= take_buf_q[stage-1];
    end
    if (take_q[ReadLatency-1]) begin
      caprd.rsp_data <= read_data[take_buf_q[ReadLatency-1]];
    end
  end

  // ---------------------------------------------------------------------------
  // Buffers
  // ---------------------------------------------------------------------------
  tdpd_cap_port u_port_u (
      .clk           (clk),
      .rst_n         (rst_n),
      .busy          (busy),
      .write_enable  (write_enable[BUF_U]),
      .write_word    (write_word[BUF_U]),
      .write_data    (write_data[BUF_U]),
      .engine_take   (engine_take[BUF_U]),
      .engine_word   (caprd.req_word),
      .engine_allowed(engine_allowed[BUF_U]),
      .read_data     (read_data[BUF_U]),
      .win           (win_u)
  );

  tdpd_cap_port u_port_y (
      .clk           (clk),
      .rst_n         (rst_n),
      .busy          (busy),
      .write_enable  (write_enable[BUF_Y]),
      .write_word    (write_word[BUF_Y]),
      .write_data    (write_data[BUF_Y]),
      .engine_take   (engine_take[BUF_Y]),
      .engine_word   (caprd.req_word),
      .engine_allowed(engine_allowed[BUF_Y]),
      .read_data     (read_data[BUF_Y]),
      .win           (win_y)
  );

  tdpd_cap_port u_port_obs (
      .clk           (clk),
      .rst_n         (rst_n),
      .busy          (busy),
      .write_enable  (write_enable[BUF_OBS]),
      .write_word    (write_word[BUF_OBS]),
      .write_data    (write_data[BUF_OBS]),
      .engine_take   (engine_take[BUF_OBS]),
      .engine_word   (caprd.req_word),
      .engine_allowed(engine_allowed[BUF_OBS]),
      .read_data     (read_data[BUF_OBS]),
      .win           (win_obs)
  );

  // ---------------------------------------------------------------------------
  // Capture window response
  // ---------------------------------------------------------------------------
  logic [31:0] status;
  logic [31:0] register_value;
  logic        register_error;

  logic        ended_q;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      ended_q <= 1'b0;
    end else if (done) begin
      ended_q <= 1'b1;
    end
  end

  assign status = {
    20'd0, decimation_q, 1'b0, manual_capture, 1'b0, reason, 1'b0, ended_q, triggered, busy
  };

  always_comb begin
    case (reg_index)
      REG_STATUS:       register_value = status;
      REG_LENGTH:       register_value = 32'(length);
      REG_OVERRANGE:    register_value = 32'(overrange_count);
      REG_WINDOW_POWER: register_value = window_power;
      REG_START_CYCLE:  register_value = start_cycle;
      REG_ENERGY_LOW:   register_value = energy[31:0];
      REG_ENERGY_HIGH:  register_value = 32'(energy[ObsEnergyWidth-1:32]);
      REG_OBS_FIRST:    register_value = 32'(obs_first);
      default:          register_value = '0;
    endcase
  end

  assign register_error = !reg_mapped || (win.write && reg_index != REG_CONTROL) || manual_refused;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      win.ack   <= 1'b0;
      win.err   <= 1'b0;
      win.rdata <= '0;
    end else begin
      win.ack   <= win.req;
      win.err   <= win.req && register_error;
      win.rdata <= (win.req && !win.write && reg_mapped) ? register_value : '0;
    end
  end

  // events
  assign win.events = {
    {(WinEvents - 2) {1'b0}}, done && reason != CAP_OK, done && reason == CAP_OK
  };

endmodule
