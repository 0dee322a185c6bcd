// =============================================================================
// tdpd_pa_model.sv : behavioural power amplifier models
// =============================================================================

// The file holds a package with its class, named after the package.
/* verilator lint_off DECLFILENAME */
package tdpd_pa_model;

  typedef enum int {
    PA_NONE   = 0,
    PA_ARCTAN = 1,
    PA_WH     = 2,
    PA_WH_ET  = 3
  } pa_kind_e;

  // arctangent nonlinearity
  localparam real Gamma1Re = 8.00335;
  localparam real Gamma1Im = -4.61157;
  localparam real Gamma2Re = -3.77167;
  localparam real Gamma2Im = 12.03758;
  localparam real Zeta1 = 2.26895;
  localparam real Zeta2 = 0.8234;

  // ideal linear gains
  localparam real ArctanGain = 10.0;
  localparam real WhGain = 15.0;

  localparam real Pi = 3.14159265358979323846;

  class pa_model_c;
    pa_kind_e kind;
    real      drive;
    real      out_gain;
    real      out_phase_deg;

    // supply of the tracked PA, in volts
    real      supply;
    real      supply_nominal;
    real      supply_phase_deg;

    // filter state, Wiener-Hammerstein sections
    real      h_x1_i;
    real      h_x1_q;
    real      h_x2_i;
    real      h_x2_q;
    real      h_w1_i;
    real      h_w1_q;
    real      g_d1_i;
    real      g_d1_q;
    real      g_v1_i;
    real      g_v1_q;

    function new();
      kind             = PA_NONE;
      drive            = 1.0;
      out_gain         = 1.0;
      out_phase_deg    = 0.0;
      supply_nominal   = 30.0;
      supply           = supply_nominal;
      supply_phase_deg = 30.0;
      clear();
    endfunction

    function void clear();
      h_x1_i = 0.0;
      h_x1_q = 0.0;
      h_x2_i = 0.0;
      h_x2_q = 0.0;
      h_w1_i = 0.0;
      h_w1_q = 0.0;
      g_d1_i = 0.0;
      g_d1_q = 0.0;
      g_v1_i = 0.0;
      g_v1_q = 0.0;
    endfunction

    // memoryless arctangent nonlinearity, unscaled
    static function void arctan(input real in_i, input real in_q, output real out_i,
                                output real out_q);
      real mag;
      real a1;
      real a2;
      real re;
      real im;
      mag = $sqrt(in_i * in_i + in_q * in_q);
      if (mag == 0.0) begin
        out_i = 0.0;
        out_q = 0.0;
        return;
      end
      a1    = $atan(Zeta1 * mag);
      a2    = $atan(Zeta2 * mag);
      re    = Gamma1Re * a1 + Gamma2Re * a2;
      im    = Gamma1Im * a1 + Gamma2Im * a2;
      out_i = (re * in_i - im * in_q) / mag;
      out_q = (re * in_q + im * in_i) / mag;
    endfunction

    // Arctangent nonlinearity at the supply of the sample. Amplitudes in and
    // out scale with the supply over its nominal value, and the output
    // turns by supply_phase_deg for each unit of the supply below nominal.
    function void supply_nl(input real in_i, input real in_q, output real out_i, output real out_q);
      real s;
      real a_i;
      real a_q;
      real turn;
      real c;
      real t;
      s = supply / supply_nominal;
      arctan(in_i / s, in_q / s, a_i, a_q);
      turn  = supply_phase_deg * Pi / 180.0 * (1.0 - s);
      c     = s * $cos(turn);
      t     = s * $sin(turn);
      out_i = c * a_i - t * a_q;
      out_q = c * a_q + t * a_i;
    endfunction

    // one sample, in and out at digital full scale
    function void step(input real in_i, input real in_q, output real out_i, output real out_q);
      real x_i;
      real x_q;
      real w_i;
      real w_q;
      real d_i;
      real d_q;
      real v_i;
      real v_q;
      real c;
      real s;

      x_i = drive * in_i;
      x_q = drive * in_q;

      case (kind)
        PA_ARCTAN: begin
          arctan(x_i, x_q, d_i, d_q);
          v_i = d_i / ArctanGain;
          v_q = d_q / ArctanGain;
        end

        PA_WH, PA_WH_ET: begin
          // input section (1/1.5)(1 + 0.25 z^-2)/(1 + 0.4 z^-1)
          w_i    = (x_i + 0.25 * h_x2_i) / 1.5 - 0.4 * h_w1_i;
          w_q    = (x_q + 0.25 * h_x2_q) / 1.5 - 0.4 * h_w1_q;
          h_x2_i = h_x1_i;
          h_x2_q = h_x1_q;
          h_x1_i = x_i;
          h_x1_q = x_q;
          h_w1_i = w_i;
          h_w1_q = w_q;

          if (kind == PA_WH_ET) supply_nl(w_i, w_q, d_i, d_q);
          else arctan(w_i, w_q, d_i, d_q);

          // output section (1/0.52)(1 - 0.1 z^-1)/(1 - 0.2 z^-1)
          v_i    = (d_i - 0.1 * g_d1_i) / 0.52 + 0.2 * g_v1_i;
          v_q    = (d_q - 0.1 * g_d1_q) / 0.52 + 0.2 * g_v1_q;
          g_d1_i = d_i;
          g_d1_q = d_q;
          g_v1_i = v_i;
          g_v1_q = v_q;
          v_i    = v_i / WhGain;
          v_q    = v_q / WhGain;
        end

        default: begin
          v_i = x_i;
          v_q = x_q;
        end
      endcase

      c     = out_gain * $cos(out_phase_deg * Pi / 180.0);
      s     = out_gain * $sin(out_phase_deg * Pi / 180.0);
      out_i = c * v_i - s * v_q;
      out_q = c * v_q + s * v_i;
    endfunction
  endclass

endpackage
/* verilator lint_on DECLFILENAME */
