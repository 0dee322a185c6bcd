// =============================================================================
// tdpd_align_plan.sv : capture word ranges of the passes and streams
// =============================================================================

module tdpd_align_plan
  import tdpd_pkg::*;
#(
    localparam int unsigned Buffers      = 3,
    localparam int unsigned LengthWidth  = CapAddrWidth + 1,
    localparam int unsigned StepWidth    = 13,
    localparam int unsigned ResidueWidth = (1 << DecimWidth) - 1
) (
    input logic                            corr_load,
    input logic                            stream_load,
    input logic        [              4:0] pass_index,
    input logic        [  LengthWidth-1:0] window,
    input logic        [  LengthWidth-1:0] block,
    input logic signed [AlignLagWidth-1:0] tap_lag,
    input logic        [     FracBits-1:0] fraction,
    input logic        [   DecimWidth-1:0] decimation,
    input logic signed [ObsFirstWidth-1:0] obs_first,

    output logic [   StepWidth-1:0]                   pass_obs_count,
    output logic                                      reader_load,
    output logic [     Buffers-1:0]                   reader_enable,
    output logic [     Buffers-1:0][CapWordWidth-1:0] reader_first,
    output logic [     Buffers-1:0][CapWordWidth-1:0] reader_last,
    output logic [     Buffers-1:0]                   unpack_load,
    output logic [     Buffers-1:0][             1:0] unpack_lane,
    output logic [     Buffers-1:0][ LengthWidth-1:0] unpack_count,
    output logic                                      expand_load,
    output logic [ResidueWidth-1:0]                   expand_phase
);

  localparam int unsigned Taps = AlignTaps;
  localparam int unsigned FirstLagIndex = CapLeadIn - AlignMaxLag - 1;
  localparam int unsigned LastLagIndex = CapLeadIn + AlignMaxLag + 1;
  localparam int unsigned StreamFirstIndex = CapLeadIn - 3;
  localparam int unsigned DecimatedFirstIndex = CapLeadIn + 4;
  localparam int unsigned StreamLastIndex = CapLeadIn + 3;

  typedef logic [LengthWidth-1:0] length_t;

  logic                       decimated;
  length_t                    pass_obs_first;
  length_t                    pass_obs_last;
  length_t                    pass_obs_cap;
  length_t                    stream_obs_first;
  length_t                    stream_obs_last;
  length_t                    span_first;
  length_t                    span_last;
  length_t                    span_rounded;
  length_t                    span_first_sample;
  length_t                    span_last_sample;
  length_t                    span_count;
  length_t                    obs_lead;
  logic    [             1:0] ref_lane;
  length_t                    ref_count;
  logic    [CapWordWidth-1:0] ref_last_word;

  assign decimated = (decimation != '0);

  // correlation pass
  assign pass_obs_first = length_t'(FirstLagIndex + 32 * int'(pass_index));
  assign pass_obs_cap = window + length_t'(LastLagIndex - 1);
  assign pass_obs_last  = ((pass_obs_first + length_t'(AlignLagLanes - 1) + window - 1'b1) < pass_obs_cap)
      ? (pass_obs_first + length_t'(AlignLagLanes - 1) + window - 1'b1) : pass_obs_cap;
  assign pass_obs_count = StepWidth'(pass_obs_last - pass_obs_first + 1'b1);

  // R = 1 starts the stream observation at the first Farrow tap, R > 1 at the
  // observation instant of the first tuple
  assign stream_obs_first = length_t'(signed'(LengthWidth'(decimated ? DecimatedFirstIndex
      : StreamFirstIndex)) + LengthWidth'(tap_lag));
  assign stream_obs_last = block + length_t'(signed'(LengthWidth'(StreamLastIndex))
      + LengthWidth'(tap_lag));

  // ADC samples j_a to j_b of a full-rate span, with n_0 at most 0
  assign span_first = stream_load ? stream_obs_first : pass_obs_first;
  assign span_last = stream_load ? stream_obs_last : pass_obs_last;
  assign obs_lead = length_t'(unsigned'(-obs_first));
  assign span_rounded = span_first + obs_lead + length_t'((1 << decimation) - 1);
  assign span_first_sample = span_rounded >> decimation;
  assign span_last_sample = (span_last + obs_lead) >> decimation;
  assign span_count = span_last_sample - span_first_sample + 1'b1;
  assign expand_phase = ResidueWidth'(span_first + obs_lead);
  assign expand_load = corr_load || stream_load;

  // at R > 1 u and y start three taps ahead of index 4 + l_r
  assign ref_lane = (fraction == '0) ? 2'd1 : 2'd0;
  assign ref_count = decimated ? block + length_t'(Taps - 1) : block;
  assign ref_last_word = decimated ? CapWordWidth'((block >> 2) + 1'b1)
      : CapWordWidth'((block >> 2) - 1'b1);

  always_comb begin
    reader_load   = 1'b0;
    reader_enable = '0;
    reader_first  = '0;
    reader_last   = '0;
    unpack_load   = '0;
    unpack_lane   = '0;
    unpack_count  = '0;
    if (corr_load) begin
      reader_load            = 1'b1;
      reader_enable[BUF_U]   = 1'b1;
      reader_enable[BUF_OBS] = 1'b1;
      reader_first[BUF_U]    = '0;
      reader_last[BUF_U]     = CapWordWidth'((window >> 2) - 1'b1);
      reader_first[BUF_OBS]  = CapWordWidth'(span_first_sample >> 2);
      reader_last[BUF_OBS]   = CapWordWidth'(span_last_sample >> 2);
      unpack_load[BUF_U]     = 1'b1;
      unpack_load[BUF_OBS]   = 1'b1;
      unpack_count[BUF_U]    = window;
      unpack_lane[BUF_OBS]   = span_first_sample[1:0];
      unpack_count[BUF_OBS]  = span_count;
    end else if (stream_load) begin
      reader_load           = 1'b1;
      reader_enable         = '1;
      reader_last[BUF_U]    = ref_last_word;
      reader_last[BUF_Y]    = ref_last_word;
      reader_first[BUF_OBS] = CapWordWidth'(span_first_sample >> 2);
      reader_last[BUF_OBS]  = CapWordWidth'(span_last_sample >> 2);
      unpack_load           = '1;
      unpack_lane[BUF_U]    = decimated ? ref_lane : 2'd0;
      unpack_lane[BUF_Y]    = decimated ? ref_lane : 2'd0;
      unpack_count[BUF_U]   = ref_count;
      unpack_count[BUF_Y]   = ref_count;
      unpack_lane[BUF_OBS]  = span_first_sample[1:0];
      unpack_count[BUF_OBS] = span_count;
    end
  end

endmodule
