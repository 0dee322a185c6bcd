// =============================================================================
// tdpd_env.sv : envelope-tracking supply code path
// =============================================================================

module tdpd_env
  import tdpd_pkg::*;
  import tdpd_env_pkg::*;
  import tdpd_env_tables::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
           tdpd_cfg_if.env                       cfg,
           tdpd_envsrc_if.env                    src,
           tdpd_win_if.dev                       win,
    output logic                                 m_axis_env_tvalid,
    output logic              [EnvBeatWidth-1:0] m_axis_env_tdata,
    output logic                                 clamped
);

  // ---------------------------------------------------------------------------
  // Settings epochs
  // ---------------------------------------------------------------------------
  // The apply pulse travels beside the first group of the new epoch, which
  // enters the path at edge D + 1. Each setting is loaded at the
  // edge before that group, or the output group seven behind it, reaches the
  // stage that uses the setting. The edges after D are below.
  localparam int unsigned ShapeEdge = 7;
  localparam int unsigned FilterEdge = 6;
  localparam int unsigned DelayEdge = 15;
  localparam int unsigned WeightEdge = 16;
  localparam int unsigned ClampEdge = 19;
  localparam int unsigned ApplyDepth = ClampEdge - 2;

  localparam int unsigned NegatedWidth = EnvDelayWidth + 1;
  localparam int unsigned ShiftWidth = NegatedWidth - PhaseBits;

  logic [ApplyDepth:1] apply_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      apply_q <= '0;
    end else begin
      apply_q <= {apply_q[ApplyDepth-1:1], cfg.apply};
    end
  end

  // delay as a sample shift, floor(-d / 64), and a phase, (-d) mod 64
  logic signed [NegatedWidth-1:0] negated_delay;
  logic signed [  ShiftWidth-1:0] delay_shift;
  logic        [  StartWidth-1:0] delay_start;

  assign negated_delay = -NegatedWidth'(cfg.cfg.env.delay);
  assign delay_shift   = negated_delay[NegatedWidth-1:PhaseBits];
  assign delay_start   = StartWidth'(delay_shift + ShiftWidth'(LagSamples));

  logic                                     shape_bank_q;
  logic  [EnvFirCoefs-1:0][EnvFirWidth-1:0] fir_q;
  logic  [ StartWidth-1:0]                  start_q;
  logic  [  DelayTaps-1:0][WeightWidth-1:0] weights_q;
  logic                                     enable_q;
  code_t                                    const_code_q;
  code_t                                    floor_code_q;
  code_t                                    ceiling_code_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shape_bank_q   <= EnvCfgReset.bank;
      fir_q          <= EnvCfgReset.fir;
      start_q        <= StartWidth'(LagSamples);
      weights_q      <= fraction_weights('0);
      enable_q       <= EnvCfgReset.enable;
      const_code_q   <= EnvCfgReset.const_code;
      floor_code_q   <= EnvCfgReset.floor_code;
      ceiling_code_q <= EnvCfgReset.ceiling_code;
    end else begin
      if (apply_q[ShapeEdge-2]) begin
        shape_bank_q <= cfg.cfg.env.bank;
      end
      if (apply_q[FilterEdge-2]) begin
        fir_q <= cfg.cfg.env.fir;
      end
      if (apply_q[DelayEdge-2]) begin
        start_q <= delay_start;
      end
      if (apply_q[WeightEdge-2]) begin
        weights_q <= fraction_weights(negated_delay[PhaseBits-1:0]);
      end
      if (apply_q[ClampEdge-2]) begin
        enable_q       <= cfg.cfg.env.enable;
        const_code_q   <= cfg.cfg.env.const_code;
        floor_code_q   <= cfg.cfg.env.floor_code;
        ceiling_code_q <= cfg.cfg.env.ceiling_code;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Shaping table banks and window
  // ---------------------------------------------------------------------------
  shape_bank_t [Banks-1:0] tables;

  tdpd_env_table u_table (
      .clk        (clk),
      .rst_n      (rst_n),
      .win        (win),
      .apply      (cfg.apply),
      .active_bank(cfg.cfg.env.bank),
      .shadow_bank(cfg.env_shadow_bank),
      .tables     (tables)
  );

  // ---------------------------------------------------------------------------
  // Path
  // ---------------------------------------------------------------------------
  logic      [Lanes-1:0][MagWidth-1:0] magnitude;
  shaped_t   [Lanes-1:0]               shaped;
  filtered_t [Lanes-1:0]               filtered;
  rounded_t  [Lanes-1:0]               rounded;

  tdpd_env_mag u_mag (
      .clk        (clk),
      .v          (src.v),
      .clip_enable(src.clip_enable),
      .clip_level (src.clip_level),
      .magnitude  (magnitude)
  );

  tdpd_env_shape u_shape (
      .clk      (clk),
      .magnitude(magnitude),
      .tables   (tables),
      .bank     (shape_bank_q),
      .shaped   (shaped)
  );

  tdpd_env_fir u_fir (
      .clk     (clk),
      .shaped  (shaped),
      .coef    (fir_q),
      .filtered(filtered)
  );

  tdpd_env_delay u_delay (
      .clk     (clk),
      .filtered(filtered),
      .start   (start_q),
      .weights (weights_q),
      .rounded (rounded)
  );

  tdpd_env_out u_out (
      .clk              (clk),
      .rst_n            (rst_n),
      .rounded          (rounded),
      .enable           (enable_q),
      .const_code       (const_code_q),
      .floor_code       (floor_code_q),
      .ceiling_code     (ceiling_code_q),
      .m_axis_env_tvalid(m_axis_env_tvalid),
      .m_axis_env_tdata (m_axis_env_tdata),
      .clamped          (clamped)
  );

endmodule
