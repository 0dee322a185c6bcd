// =============================================================================
// tdpd_cap_tb_pkg.sv : capture testbench types, offsets and stimulus
// =============================================================================

package tdpd_cap_tb_pkg;
  import tdpd_pkg::*;

  // ---------------------------------------------------------------------------
  // Stream leads and register offsets
  // ---------------------------------------------------------------------------
  localparam int unsigned ULead = 72;
  localparam int unsigned YLead = 94;
  localparam int unsigned ObsLead = 7;
  localparam int unsigned YDelay = LatAct + LatOutput;

  localparam logic [15:0] RegControl = 16'h0000;
  localparam logic [15:0] RegStatus = 16'h0004;
  localparam logic [15:0] RegLength = 16'h0008;
  localparam logic [15:0] RegOverrange = 16'h000C;
  localparam logic [15:0] RegWindowPower = 16'h0010;
  localparam logic [15:0] RegStartCycle = 16'h0014;
  localparam logic [15:0] RegEnergyLow = 16'h0018;
  localparam logic [15:0] RegEnergyHigh = 16'h001C;
  localparam logic [15:0] RegObsFirst = 16'h0020;

  // ---------------------------------------------------------------------------
  // Decimated observation outcomes
  // ---------------------------------------------------------------------------
  typedef enum int {
    ObsComplete,
    ObsNoFirst,
    ObsMissing,
    ObsExtra,
    ObsExtraEarly,
    ObsNotReached
  } obs_case_e;

  // ---------------------------------------------------------------------------
  // Capture settings and results
  // ---------------------------------------------------------------------------
  typedef struct {
    int     arm_edge;
    int     length_k;
    int     window_log2;
    longint power_low;
    longint power_high;
    int     loop_delay;
    int     overrange;
    longint timeout;
    int     decimation;
    int     obs_lead;
    int     drop_beat;
    int     extra_offset;
  } capture_t;

  typedef struct {
    cap_reason_e reason;
    int          trigger_edge;
    int          done_edge;
    int          length;
    int          overrange_count;
    longint      window_power;
    bit          evaluated;
    longint      energy;
    int          obs_first;
    int          obs_lead;
    int          obs_words;
    obs_case_e   obs_case;
  } result_t;

  typedef struct {
    int     due;
    group_t data;
    bit     known;
  } expect_t;

  function automatic capture_t default_capture();
    capture_t c;
    c.arm_edge     = 0;
    c.length_k     = 1;
    c.window_log2  = 6;
    c.power_low    = 0;
    c.power_high   = 64'hFFFF_FFFF;
    c.loop_delay   = 260;
    c.overrange    = 32767;
    c.timeout      = 0;
    c.decimation   = 0;
    c.obs_lead     = -1;
    c.drop_beat    = -1;
    c.extra_offset = 0;
    return c;
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  function automatic logic signed [15:0] random_component(input int amplitude);
    int value;
    value = int'($urandom_range(2 * amplitude)) - amplitude;
    if (value > 32767) value = 32767;
    if (value < -32768) value = -32768;
    return 16'(value);
  endfunction

  function automatic group_t random_group(input int amplitude);
    group_t group;
    for (int lane = 0; lane < Lanes; lane++) begin
      group[lane].i = random_component(amplitude);
      group[lane].q = random_component(amplitude);
    end
    return group;
  endfunction

  // y is a fixed remap of u, delayed as the actuator would
  function automatic group_t y_of(input group_t u);
    group_t y;
    for (int lane = 0; lane < Lanes; lane++) begin
      y[lane].i = u[lane].q;
      y[lane].q = ~u[lane].i;
    end
    return y;
  endfunction

endpackage
