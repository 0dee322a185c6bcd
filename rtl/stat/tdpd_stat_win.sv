// =============================================================================
// tdpd_stat_win.sv : statistics register window
// =============================================================================

module tdpd_stat_win
  import tdpd_pkg::*;
  import tdpd_stat_pkg::*;
(
    input  logic                                             clk,
    input  logic                                             rst_n,
           tdpd_win_if.dev                                   win,
    // state and results
    input  logic                                             trip,
    input  logic                                             spec_running,
    input  logic                                             spec_valid,
    input  hist_state_e                                      hist_state,
    input  logic           [           31:0]                 power,
    input  logic           [           31:0]                 hist_reference,
    input  logic           [           31:0]                 spectrum_count,
    input  logic           [   Carriers-1:0][  SumWidth-1:0] carrier_power,
    input  logic           [   SumWidth-1:0]                 oob_power,
    input  logic           [   Counters-1:0][CountWidth-1:0] count,
    // spectrum bins
    output logic                                             spec_read_req,
    input  logic                                             spec_read_ack,
    input  logic           [ResultWidth-1:0]                 spec_read_data,
    // histogram bins and total
    output logic                                             hist_req,
    output logic                                             hist_write,
    output logic                                             hist_total,
    input  logic                                             hist_ack,
    input  logic                                             hist_err,
    input  logic           [ CountWidth-1:0]                 hist_rdata,
    output logic           [HistBinBits-1:0]                 bin,
    // commands
    output logic                                             spec_start,
    output logic                                             spec_stop,
    output logic                                             hist_start,
    output logic                                             hist_stop,
    output logic                                             hist_clear,
    output logic           [   Counters-1:0]                 counter_clear,
    output logic           [   Counters-1:0]                 counter_preset,
    output logic           [            3:0]                 averages,
    // events
    input  logic                                             trip_event,
    input  logic                                             spectrum_event,
    input  logic                                             hist_event,
    input  logic                                             full_event
);

  // ---------------------------------------------------------------------------
  // Decode
  // ---------------------------------------------------------------------------
  logic [        WordWidth-1:0] word;
  logic                         spec_word;
  logic                         hist_word;
  logic                         total_word;
  logic                         count_word;
  logic [CounterIndexWidth-1:0] count_index;
  logic                         mapped;
  logic                         writable;
  logic                         refuse;
  logic                         result_read;
  logic [                 31:0] read_value;
  logic [                  7:0] high_value;
  logic [                  7:0] result_high_q;
  logic [                  3:0] averages_q;
  logic                         write_byte;

  assign word        = win.addr[WinAddrWidth-1:2];
  assign spec_word   = (word[WordWidth-1:8] == WordSpectrumBase[WordWidth-1:8]);
  assign hist_word   = (word[WordWidth-1:8] == WordHistBase[WordWidth-1:8]);
  assign total_word  = (word == WORD_HIST_TOTAL);
  assign count_word  = (word >= WordCountBase) && (word < WordCountBase + WordWidth'(Counters));
  assign count_index = word[CounterIndexWidth-1:0];
  assign bin         = word[HistBinBits-1:0];
  assign write_byte  = win.write && win.wstrb[0];

  always_comb begin
    mapped      = 1'b1;
    writable    = 1'b0;
    result_read = 1'b0;
    read_value  = '0;
    high_value  = '0;
    case (word)
      WORD_STATUS: begin
        read_value[0]   = trip;
        read_value[1]   = spec_running;
        read_value[2]   = spec_valid;
        read_value[4:3] = hist_state;
      end
      WORD_CONTROL:        writable = 1'b1;
      WORD_COUNTER_CLEAR:  writable = 1'b1;
      WORD_FFT_AVERAGES: begin
        writable   = 1'b1;
        read_value = 32'(averages_q);
      end
      WORD_POWER:          read_value = power;
      WORD_HIST_REFERENCE: read_value = hist_reference;
      WORD_SPECTRUM_COUNT: read_value = spectrum_count;
      WORD_RESULT_HIGH:    read_value = 32'(result_high_q);
      WORD_OOB_POWER: begin
        result_read = 1'b1;
        read_value  = oob_power[31:0];
        high_value  = oob_power[SumWidth-1:32];
      end
      default: begin
        if (word >= WordCarrierBase && word < WordCarrierBase + WordWidth'(Carriers)) begin
          result_read = 1'b1;
          read_value  = carrier_power[word[1:0]][31:0];
          high_value  = carrier_power[word[1:0]][SumWidth-1:32];
        end else if (count_word) begin
          writable   = 1'b1;
          read_value = count[count_index];
        end else begin
          mapped = spec_word;
        end
      end
    endcase
  end

  assign refuse = !mapped || (win.write && !writable) ||
      (write_byte && word == WORD_FFT_AVERAGES && win.wdata[7:0] > 8'(MaxAveragesLog2));

  // ---------------------------------------------------------------------------
  // Commands, presets and the averages register
  // ---------------------------------------------------------------------------
  logic take_write;
  logic take_command;

  assign take_write = win.req && win.write && !refuse && !hist_req;
  assign take_command = take_write && win.wstrb[0] && (word == WORD_CONTROL);
  assign spec_start = take_command && win.wdata[CtlSpecStart];
  assign spec_stop = take_command && win.wdata[CtlSpecStop];
  assign hist_start = take_command && win.wdata[CtlHistStart];
  assign hist_stop = take_command && win.wdata[CtlHistStop];
  assign hist_clear = take_command && win.wdata[CtlHistClear];
  assign counter_preset = (take_write && count_word) ? Counters'(1) << count_index : '0;
  assign averages = averages_q;

  // each clear bit acts only when its own byte is strobed
  always_comb begin
    counter_clear = '0;
    if (take_write && word == WORD_COUNTER_CLEAR) begin
      for (int i = 0; i < Counters; i++) begin
        counter_clear[i] = win.wstrb[i/ClearByteBits] && win.wdata[i];
      end
    end
  end

  assign spec_read_req = win.req && !win.write && spec_word;
  assign hist_req = win.req && (hist_word || total_word);
  assign hist_write = win.write;
  assign hist_total = total_word;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      averages_q    <= AveragesReset;
      result_high_q <= '0;
    end else begin
      if (take_write && win.wstrb[0] && word == WORD_FFT_AVERAGES) begin
        averages_q <= win.wdata[3:0];
      end
      if (win.req && !win.write && result_read) begin
        result_high_q <= high_value;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Response: registers answer one cycle after the request, bins later
  // ---------------------------------------------------------------------------
  logic        reg_ack_q;
  logic        reg_err_q;
  logic [31:0] reg_rdata_q;
  logic        local_access;

  assign local_access = win.req && !hist_req && !spec_read_req;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reg_ack_q   <= 1'b0;
      reg_err_q   <= 1'b0;
      reg_rdata_q <= '0;
    end else begin
      reg_ack_q   <= local_access;
      reg_err_q   <= local_access && refuse;
      reg_rdata_q <= (local_access && !win.write && !refuse) ? read_value : '0;
    end
  end

  assign win.ack   = reg_ack_q || spec_read_ack || hist_ack;
  assign win.err   = reg_err_q || hist_err;
  assign win.rdata = reg_rdata_q | spec_read_data | hist_rdata;

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  always_comb begin
    win.events                 = '0;
    win.events[EvTrip]         = trip_event;
    win.events[EvSpectrum]     = spectrum_event;
    win.events[EvHistCounting] = hist_event;
    win.events[EvCounterFull]  = full_event;
  end

endmodule
