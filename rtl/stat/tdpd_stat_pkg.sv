// =============================================================================
// tdpd_stat_pkg.sv : statistics sizes, schedule and register map
// =============================================================================

package tdpd_stat_pkg;

  import tdpd_pkg::*;

  // ---------------------------------------------------------------------------
  // Taps and meters
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    TAP_INPUT  = 2'd0,
    TAP_CFR    = 2'd1,
    TAP_OUTPUT = 2'd2,
    TAP_OBS    = 2'd3
  } tap_e;

  localparam int unsigned Taps = 4;
  localparam int unsigned PowerWidth = 2 * SampleWidth - 1;
  localparam int unsigned SquareWidth = 2 * SampleWidth - 1;
  localparam int unsigned MeterWidth = PowerWidth + 16;
  localparam int unsigned CycleWidth = 13;
  localparam int unsigned MinWindowLog2 = 2;

  // ---------------------------------------------------------------------------
  // Spectrum
  // ---------------------------------------------------------------------------
  localparam int unsigned FftPoints = 256;
  localparam int unsigned FftBits = 8;
  localparam int unsigned FftStages = 8;
  localparam int unsigned FftHalf = FftPoints / 2;
  localparam int unsigned FftWidth = 19;
  localparam int unsigned TwiddleWidth = 18;
  localparam int unsigned SnapWords = FftPoints / Lanes;
  localparam int unsigned BinPowerWidth = 2 * FftWidth;
  localparam int unsigned AccWidth = 48;
  localparam int unsigned ResultWidth = 32;
  localparam int unsigned SumWidth = 40;
  localparam int unsigned MaxAveragesLog2 = 8;
  localparam int unsigned Carriers = 4;

  // cycle offsets from the start edge of a snapshot
  localparam int unsigned SnapPeriodLog2 = 11;
  localparam int unsigned SnapshotDone = 1411;
  localparam int unsigned ResultStart = 1500;
  localparam int unsigned PublishEdge = 1700;
  localparam int unsigned LastStagePeriod = 3;

  typedef struct packed {
    logic signed [FftWidth-1:0] im;
    logic signed [FftWidth-1:0] re;
  } fft_t;

  // ---------------------------------------------------------------------------
  // Histogram
  // ---------------------------------------------------------------------------
  localparam int unsigned HistBins = 256;
  localparam int unsigned HistBinBits = 8;
  localparam int unsigned LevelWidth = 10;
  localparam int unsigned LevelSteps = 32;
  localparam int unsigned HistCopies = 2 * Lanes;
  localparam int unsigned HistDelay = 8;
  localparam int unsigned CountWidth = 32;

  typedef enum logic [1:0] {
    HIST_STOPPED  = 2'd0,
    HIST_WAITING  = 2'd1,
    HIST_COUNTING = 2'd2,
    HIST_CLEARING = 2'd3
  } hist_state_e;

  // ---------------------------------------------------------------------------
  // Counters and events
  // ---------------------------------------------------------------------------
  localparam int unsigned Counters = 9;
  localparam int unsigned CounterIndexWidth = $clog2(Counters);

  typedef enum logic [CounterIndexWidth-1:0] {
    CNT_ACT_SATURATED = 4'd0,
    CNT_CFR_CLIPPED   = 4'd1,
    CNT_CFR_DROPPED   = 4'd2,
    CNT_ENG_SATURATED = 4'd3,
    CNT_COMMITS       = 4'd4,
    CNT_ROLLBACKS     = 4'd5,
    CNT_FREEZES       = 4'd6,
    CNT_TRIPS         = 4'd7,
    CNT_ENV_CLAMPED   = 4'd8
  } counter_e;

  // STAT_COUNTER_CLEAR bits 7:0 sit in byte 0 and bit 8 in byte 1
  localparam int unsigned ClearByteBits = 8;

  localparam int unsigned EvTrip = 0;
  localparam int unsigned EvSpectrum = 1;
  localparam int unsigned EvHistCounting = 2;
  localparam int unsigned EvCounterFull = 3;

  // event lines of other windows that the counters take
  localparam int unsigned ActEvSaturated = 0;
  localparam int unsigned CfrEvClipped = 0;
  localparam int unsigned CfrEvDroppedA = 3;
  localparam int unsigned CfrEvDroppedB = 4;
  localparam int unsigned SupEvFrozen = 1;
  localparam int unsigned SupEvSaturated = 7;

  // ---------------------------------------------------------------------------
  // Register map, word offsets in the window
  // ---------------------------------------------------------------------------
  localparam int unsigned WordWidth = WinAddrWidth - 2;

  typedef enum logic [WordWidth-1:0] {
    WORD_STATUS         = WordWidth'('h000 >> 2),
    WORD_CONTROL        = WordWidth'('h004 >> 2),
    WORD_COUNTER_CLEAR  = WordWidth'('h008 >> 2),
    WORD_FFT_AVERAGES   = WordWidth'('h00C >> 2),
    WORD_POWER          = WordWidth'('h010 >> 2),
    WORD_HIST_REFERENCE = WordWidth'('h014 >> 2),
    WORD_HIST_TOTAL     = WordWidth'('h018 >> 2),
    WORD_SPECTRUM_COUNT = WordWidth'('h01C >> 2),
    WORD_RESULT_HIGH    = WordWidth'('h020 >> 2),
    WORD_OOB_POWER      = WordWidth'('h050 >> 2)
  } word_e;

  localparam logic [WordWidth-1:0] WordCarrierBase = WordWidth'('h040 >> 2);
  localparam logic [WordWidth-1:0] WordCountBase = WordWidth'('h080 >> 2);
  localparam logic [WordWidth-1:0] WordSpectrumBase = WordWidth'('h400 >> 2);
  localparam logic [WordWidth-1:0] WordHistBase = WordWidth'('h800 >> 2);

  localparam int unsigned CtlSpecStart = 0;
  localparam int unsigned CtlSpecStop = 1;
  localparam int unsigned CtlHistStart = 2;
  localparam int unsigned CtlHistStop = 3;
  localparam int unsigned CtlHistClear = 4;

  localparam logic [3:0] AveragesReset = 4'd4;

endpackage
