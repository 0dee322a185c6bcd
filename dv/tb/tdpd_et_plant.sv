// =============================================================================
// tdpd_et_plant.sv : envelope-tracking supply modulator model
// =============================================================================

// The file holds a package with its class, named after the package.
/* verilator lint_off DECLFILENAME */
package tdpd_et_plant;

  localparam real SampleRate = 1474.56e6;
  localparam real CodeMax = 65535.0;
  localparam int HistBits = 6;
  localparam int HistDepth = 1 << HistBits;
  localparam real Pi = 3.14159265358979323846;

  // ---------------------------------------------------------------------------
  // Modulator: code to volts, one pole, linearly interpolated delay
  // ---------------------------------------------------------------------------
  class et_modulator_c;
    real vmin;
    real vmax;
    real bandwidth;
    real delay;

    real pole;
    int  whole;
    real fraction;

    real state;
    real hist      [HistDepth];
    int  position;

    function new();
      vmin      = 5.0;
      vmax      = 30.0;
      bandwidth = 150.0e6;
      delay     = 3.375;
      update();
      clear();
    endfunction

    function void update();
      pole     = $exp(-2.0 * Pi * bandwidth / SampleRate);
      whole    = int'($floor(delay));
      fraction = delay - $floor(delay);
    endfunction

    // filter and delay line at the highest supply
    function void clear();
      state    = vmax;
      position = 0;
      foreach (hist[n]) hist[n] = vmax;
    endfunction

    function bit settings_ok();
      return vmin > 0.0 && vmax > vmin && bandwidth > 0.0 && delay >= 0.0 && whole + 2 < HistDepth;
    endfunction

    // the ring is indexed by the low bits of a position
    /* verilator lint_off UNUSEDSIGNAL */
    static function logic [HistBits-1:0] slot(input int n);
      return HistBits'(n);
    endfunction
    /* verilator lint_on UNUSEDSIGNAL */

    // One code in, the supply of the same sample out. Without a valid code
    // the modulator goes to its highest supply.
    function real step(input logic valid, input logic [15:0] code);
      real volts;
      real out;
      if (valid === 1'b1 && !$isunknown(code)) volts = vmin + (vmax - vmin) * real'(code) / CodeMax;
      else volts = vmax;

      state = pole * state + (1.0 - pole) * volts;
      hist[slot(position)] = state;
      out = (1.0 - fraction) * hist[slot(position-whole)] + fraction * hist[slot(position-whole-1)];
      position = int'(slot(position + 1));
      return out;
    endfunction
  endclass

endpackage
/* verilator lint_on DECLFILENAME */
