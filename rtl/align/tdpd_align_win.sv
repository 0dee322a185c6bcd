// =============================================================================
// tdpd_align_win.sv : alignment results and register window
// =============================================================================

module tdpd_align_win
  import tdpd_pkg::*;
#(
    parameter int unsigned PowerWidth  = AlignPowerWidth,
    parameter int unsigned SumWidth    = AlignSumWidth,
    parameter int unsigned LagWidth    = AlignLagWidth,
    parameter int unsigned DelayWidth  = LagWidth + FracBits,
    parameter int unsigned LengthWidth = CapAddrWidth + 1
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
           tdpd_alignctl_if.align                   alignctl,
           tdpd_win_if.dev                          win,
    // sequencer
    input  logic                                    start,
    input  logic                                    solve_finish,
    input  logic                                    stream_finish,
    input  logic                                    gain_finish,
    input  logic                                    finishing,
    input  logic                                    finish_fail,
    input  align_reason_e                           finish_reason,
    input  logic                                    manual,
    input  pass_e                                   pass,
    input  logic                                    hold,
    input  logic                                    delay_hold,
    input  logic signed           [ DelayWidth-1:0] applied,
    input  logic                                    block_valid,
    input  coef_t                                   factor,
    input  logic                  [           31:0] cycles,
    input  logic                  [ DecimWidth-1:0] decimation,
    input  logic                  [LengthWidth-1:0] window,
    input  logic                  [LengthWidth-1:0] block,
    // pass results
    input  logic signed           [   LagWidth-1:0] peak_lag,
    input  logic signed           [     FracBits:0] fraction,
    input  logic signed           [     FracBits:0] parabola,
    input  logic                  [ PowerWidth-1:0] peak_power,
    input  logic                  [ PowerWidth-1:0] side_power,
    input  logic                  [           15:0] quality,
    input  logic                  [           15:0] curvature,
    input  logic                  [           19:0] phase,
    input  logic signed           [           15:0] gain_re,
    input  logic signed           [           15:0] gain_im,
    input  logic                  [   SumWidth-1:0] err_energy,
    input  logic                  [   SumWidth-1:0] ref_energy,
    input  logic                  [   SumWidth-1:0] obs_energy,
    // register commands
    output logic                                    window_start,
    output logic                                    window_stop,
    output logic                  [LengthWidth-1:0] manual_length
);

  typedef logic [LengthWidth-1:0] length_t;

  // register offsets
  typedef enum logic [7:0] {
    REG_CONTROL   = 8'h00,
    REG_LENGTH    = 8'h04,
    REG_STATUS    = 8'h08,
    REG_LAG       = 8'h0C,
    REG_FRACTION  = 8'h10,
    REG_PEAK_LO   = 8'h14,
    REG_PEAK_HI   = 8'h18,
    REG_SIDE_LO   = 8'h1C,
    REG_SIDE_HI   = 8'h20,
    REG_QUALITY   = 8'h24,
    REG_CURVATURE = 8'h28,
    REG_GAIN      = 8'h2C,
    REG_PHASE     = 8'h30,
    REG_NORM_RE   = 8'h34,
    REG_NORM_IM   = 8'h38,
    REG_BLOCK     = 8'h3C,
    REG_WINDOW    = 8'h40,
    REG_ERR_LO    = 8'h44,
    REG_ERR_HI    = 8'h48,
    REG_REF_LO    = 8'h4C,
    REG_REF_HI    = 8'h50,
    REG_OBS_LO    = 8'h54,
    REG_OBS_HI    = 8'h58,
    REG_CYCLES    = 8'h5C,
    REG_PARABOLA  = 8'h60,
    REG_DELAY     = 8'h64
  } reg_offset_e;

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  logic signed [  LagWidth-1:0] result_lag;
  logic signed [    FracBits:0] result_fraction;
  logic signed [    FracBits:0] result_parabola;
  logic        [PowerWidth-1:0] result_peak;
  logic        [PowerWidth-1:0] result_side;
  logic        [          15:0] result_quality;
  logic        [          15:0] result_curvature;
  logic        [          19:0] result_phase;
  logic signed [          15:0] result_gain_re;
  logic signed [          15:0] result_gain_im;
  logic        [          31:0] result_cycles;
  logic        [  SumWidth-1:0] result_err;
  logic        [  SumWidth-1:0] result_ref;
  logic        [  SumWidth-1:0] result_obs;
  length_t                      result_block;
  length_t                      result_window;
  logic        [DecimWidth-1:0] result_decimation;
  logic                         done_since_start;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result_lag        <= '0;
      result_fraction   <= '0;
      result_parabola   <= '0;
      result_peak       <= '0;
      result_side       <= '0;
      result_quality    <= '0;
      result_curvature  <= '0;
      result_phase      <= '0;
      result_gain_re    <= '0;
      result_gain_im    <= '0;
      result_cycles     <= '0;
      result_err        <= '0;
      result_ref        <= '0;
      result_obs        <= '0;
      result_block      <= '0;
      result_window     <= '0;
      result_decimation <= '0;
      done_since_start  <= 1'b0;
      alignctl.done     <= 1'b0;
      alignctl.fail     <= 1'b0;
      alignctl.reason   <= ALIGN_OK;
    end else begin
      alignctl.done <= 1'b0;
      if (start) begin
        done_since_start <= 1'b0;
      end
      if (solve_finish) begin
        result_lag        <= peak_lag;
        result_fraction   <= fraction;
        result_parabola   <= parabola;
        result_peak       <= peak_power;
        result_side       <= side_power;
        result_quality    <= quality;
        result_curvature  <= curvature;
        result_phase      <= phase;
        result_cycles     <= cycles;
        result_window     <= window;
        result_decimation <= decimation;
      end
      if (stream_finish) begin
        result_err   <= err_energy;
        result_ref   <= ref_energy;
        result_obs   <= obs_energy;
        result_block <= block;
      end
      if (gain_finish) begin
        result_gain_re <= gain_re;
        result_gain_im <= gain_im;
      end
      if (finishing) begin
        done_since_start <= 1'b1;
        alignctl.done    <= !manual;
        alignctl.fail    <= finish_fail;
        alignctl.reason  <= finish_reason;
      end
    end
  end

  assign alignctl.err_energy   = result_err;
  assign alignctl.ref_energy   = result_ref;
  assign alignctl.obs_energy   = result_obs;
  assign alignctl.block_length = result_block;

  // ---------------------------------------------------------------------------
  // Register window
  // ---------------------------------------------------------------------------
  logic [ 7:0] offset;
  logic        offset_known;
  logic [31:0] read_value;
  logic        window_write;

  assign offset       = win.addr[7:0];
  assign window_write = win.req && win.write && (win.addr[WinAddrWidth-1:8] == '0);
  assign window_start = window_write && (offset == REG_CONTROL) && win.wdata[0];
  assign window_stop  = window_write && (offset == REG_CONTROL) && win.wdata[1];

  always_comb begin
    offset_known = (win.addr[WinAddrWidth-1:8] == '0) && (offset[1:0] == 2'b00)
        && (offset <= REG_DELAY);
    read_value = '0;
    case (offset)
      REG_LENGTH:    read_value = 32'(manual_length);
      REG_STATUS: begin
        read_value[0]     = alignctl.busy;
        read_value[1]     = done_since_start;
        read_value[2]     = alignctl.fail;
        read_value[6:4]   = alignctl.reason;
        read_value[8]     = hold;
        read_value[9]     = block_valid;
        read_value[10]    = delay_hold;
        read_value[13:12] = pass;
        read_value[15:14] = result_decimation;
        read_value[16]    = manual;
      end
      REG_LAG:       read_value = 32'(result_lag);
      REG_FRACTION:  read_value = 32'(result_fraction);
      REG_PEAK_LO:   read_value = result_peak[31:0];
      REG_PEAK_HI:   read_value = 32'(result_peak[PowerWidth-1:32]);
      REG_SIDE_LO:   read_value = result_side[31:0];
      REG_SIDE_HI:   read_value = 32'(result_side[PowerWidth-1:32]);
      REG_QUALITY:   read_value = 32'(result_quality);
      REG_CURVATURE: read_value = 32'(result_curvature);
      REG_GAIN:      read_value = {result_gain_im, result_gain_re};
      REG_PHASE:     read_value = 32'(result_phase);
      REG_NORM_RE:   read_value = 32'(factor.re);
      REG_NORM_IM:   read_value = 32'(factor.im);
      REG_BLOCK:     read_value = 32'(result_block);
      REG_WINDOW:    read_value = 32'(result_window);
      REG_ERR_LO:    read_value = result_err[31:0];
      REG_ERR_HI:    read_value = 32'(result_err[SumWidth-1:32]);
      REG_REF_LO:    read_value = result_ref[31:0];
      REG_REF_HI:    read_value = 32'(result_ref[SumWidth-1:32]);
      REG_OBS_LO:    read_value = result_obs[31:0];
      REG_OBS_HI:    read_value = 32'(result_obs[SumWidth-1:32]);
      REG_CYCLES:    read_value = result_cycles;
      REG_PARABOLA:  read_value = 32'(result_parabola);
      REG_DELAY:     read_value = 32'(applied);
      default:       read_value = '0;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      win.ack       <= 1'b0;
      win.rdata     <= '0;
      win.err       <= 1'b0;
      win.events    <= '0;
      manual_length <= length_t'(CapDepth);
    end else begin
      win.ack    <= win.req;
      win.events <= '0;
      if (win.req) begin
        win.err   <= !offset_known;
        win.rdata <= (win.write || !offset_known) ? '0 : read_value;
        if (window_write && (offset == REG_LENGTH)) begin
          manual_length <= length_t'(win.wdata);
        end
      end
      if (finishing) begin
        win.events[0] <= 1'b1;
        win.events[1] <= finish_fail;
      end
    end
  end

endmodule
