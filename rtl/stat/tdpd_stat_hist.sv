// =============================================================================
// tdpd_stat_hist.sv : CCDF histogram of sample power against a reference
// =============================================================================

module tdpd_stat_hist
  import tdpd_pkg::*;
  import tdpd_stat_pkg::*;
(
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic                                           tap_valid,
    input  logic                                           parity,
    input  logic        [    2*Lanes-1:0][SquareWidth-1:0] squares,
    input  logic                                           close,
    input  logic        [           31:0]                  mean_next,
    input  logic                                           mean_load,
    input  logic                                           start,
    input  logic                                           stop,
    input  logic                                           clear,
    input  logic                                           host_req,
    input  logic                                           host_write,
    input  logic                                           host_total,
    input  logic        [HistBinBits-1:0]                  host_bin,
    input  logic        [ CountWidth-1:0]                  host_wdata,
    output logic                                           host_ack,
    output logic                                           host_err,
    output logic        [ CountWidth-1:0]                  host_rdata,
    output hist_state_e                                    state,
    output logic        [           31:0]                  reference,
    output logic                                           counting_event
);

  localparam int unsigned FlagStages = HistDelay;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  hist_state_e                   state_q;
  logic                          held_q;
  logic        [HistBinBits-1:0] clear_address_q;
  logic        [            2:0] reference_due_q;
  logic                          clear_last;

  assign clear_last = (state_q == HIST_CLEARING) && (clear_address_q == '1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q         <= HIST_CLEARING;
      held_q          <= 1'b0;
      clear_address_q <= '0;
      reference_due_q <= '0;
    end else begin
      reference_due_q <= {reference_due_q[1:0], 1'b0};

      if (clear) begin
        state_q         <= HIST_CLEARING;
        clear_address_q <= '0;
        held_q          <= start;
      end else begin
        case (state_q)
          HIST_CLEARING: begin
            clear_address_q <= clear_address_q + 1'b1;
            if (clear_last) begin
              state_q <= (held_q || start) ? HIST_WAITING : HIST_STOPPED;
              held_q  <= 1'b0;
            end else begin
              held_q <= held_q || start;
            end
          end
          HIST_STOPPED: begin
            if (start) begin
              state_q <= HIST_WAITING;
            end
          end
          HIST_WAITING: begin
            if (stop) begin
              state_q <= start ? HIST_WAITING : HIST_STOPPED;
            end else if (close) begin
              state_q            <= HIST_COUNTING;
              reference_due_q[0] <= 1'b1;
            end
          end
          default: begin
            if (stop) begin
              state_q <= start ? HIST_WAITING : HIST_STOPPED;
            end
          end
        endcase
      end
    end
  end

  assign state = state_q;

  // ---------------------------------------------------------------------------
  // Reference
  // ---------------------------------------------------------------------------
  logic                  reference_zero;
  logic [LevelWidth-1:0] reference_level;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reference      <= '0;
      counting_event <= 1'b0;
    end else begin
      counting_event <= reference_due_q[2] && mean_load;
      if (reference_due_q[2] && mean_load) begin
        reference <= (mean_next == '0) ? 32'd1 : mean_next;
      end
    end
  end

  tdpd_stat_level u_reference_level (
      .clk  (clk),
      .value(reference),
      .zero (reference_zero),
      .level(reference_level)
  );

  // ---------------------------------------------------------------------------
  // Count pipeline: group sampled at edge g, bins written at edge g + 8
  // ---------------------------------------------------------------------------
  logic [FlagStages-1:0] flag_q;
  logic [FlagStages-1:0] parity_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flag_q <= '0;
    end else if (clear) begin
      flag_q <= '0;
    end else begin
      flag_q <= {flag_q[FlagStages-2:0], (state_q == HIST_COUNTING) && tap_valid};
    end
  end

  always_ff @(posedge clk) begin
    parity_q <= {parity_q[FlagStages-2:0], parity};
  end

  logic [Lanes-1:0][   PowerWidth:0] power_q;
  logic [Lanes-1:0]                  level_zero;
  logic [Lanes-1:0][ LevelWidth-1:0] level;
  logic [Lanes-1:0][ LevelWidth-1:0] level_q;
  logic [Lanes-1:0]                  level_zero_q;
  logic [Lanes-1:0][HistBinBits-1:0] bin_q;
  logic [Lanes-1:0][HistBinBits-1:0] bin_write_q;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      power_q[lane] <= (PowerWidth + 1)'(squares[2*lane]) + (PowerWidth + 1)'(squares[2*lane+1]);
    end
  end

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_level
    tdpd_stat_level u_level (
        .clk  (clk),
        .value(32'(power_q[lane])),
        .zero (level_zero[lane]),
        .level(level[lane])
    );
  end

  function automatic logic [HistBinBits-1:0] bin_of(input logic zero,
                                                    input logic [LevelWidth-1:0] sample,
                                                    input logic [LevelWidth-1:0] ref_level);
    logic signed [LevelWidth+1:0] difference;
    difference = $signed({2'b00, sample}) - $signed({2'b00, ref_level});
    if (zero || difference < 0) begin
      return '0;
    end else if (difference >= (LevelWidth + 2)'(HistBins - 2)) begin
      return '1;
    end
    return HistBinBits'(difference + 1);
  endfunction

  always_ff @(posedge clk) begin
    level_q      <= level;
    level_zero_q <= level_zero;
    for (int lane = 0; lane < Lanes; lane++) begin
      bin_q[lane] <= bin_of(level_zero_q[lane], level_q[lane], reference_level);
    end
    bin_write_q <= bin_q;
  end

  // ---------------------------------------------------------------------------
  // Bin copies, one per lane and edge parity
  // ---------------------------------------------------------------------------
  logic                   count_read;
  logic                   count_write;
  logic                   host_go;
  logic                   host_bin_access;
  logic                   host_write_q;
  logic                   host_total_q;
  logic [HistBinBits-1:0] host_bin_q;
  logic [ CountWidth-1:0] host_wdata_q;
  logic [ CountWidth-1:0] copy_rdata      [HistCopies];
  logic [ CountWidth-1:0] copy_rdata_q    [HistCopies];

  assign count_read  = flag_q[FlagStages-2] && !clear;
  assign count_write = flag_q[FlagStages-1] && !clear;

  for (genvar copy = 0; copy < HistCopies; copy++) begin : g_copy
    localparam int unsigned Lane = copy % Lanes;
    localparam logic Parity = 1'(copy / Lanes);

    logic                   ce;
    logic                   we;
    logic [HistBinBits-1:0] addr;
    logic [ CountWidth-1:0] wdata;
    logic                   mine_read;
    logic                   mine_write;

    assign mine_read  = count_read && (parity_q[FlagStages-2] == Parity);
    assign mine_write = count_write && (parity_q[FlagStages-1] == Parity);

    always_comb begin
      ce    = 1'b0;
      we    = 1'b0;
      addr  = host_bin_q;
      wdata = '0;
      if (state_q == HIST_CLEARING) begin
        ce   = 1'b1;
        we   = 1'b1;
        addr = clear_address_q;
      end else if (mine_write) begin
        ce    = 1'b1;
        we    = 1'b1;
        addr  = bin_write_q[Lane];
        wdata = (copy_rdata[copy] == '1) ? copy_rdata[copy] : copy_rdata[copy] + 1'b1;
      end else if (mine_read) begin
        ce   = 1'b1;
        addr = bin_q[Lane];
      end else if (host_bin_access) begin
        ce    = 1'b1;
        we    = host_write_q;
        wdata = (copy == 0) ? host_wdata_q : '0;
      end
    end

    tdpd_ram_sp #(
        .Depth(HistBins),
        .Width(CountWidth)
    ) u_copy (
        .clk  (clk),
        .ce   (ce),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(copy_rdata[copy])
    );
  end

  // ---------------------------------------------------------------------------
  // Total
  // ---------------------------------------------------------------------------
  logic [CountWidth-1:0] total;
  logic [  CountWidth:0] total_sum;

  assign total_sum = (CountWidth + 1)'(total) + (CountWidth + 1)'(Lanes);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      total <= '0;
    end else if (clear) begin
      total <= '0;
    end else if (host_go && host_total_q && host_write_q) begin
      total <= host_wdata_q;
    end else if (count_write) begin
      total <= total_sum[CountWidth] ? '1 : total_sum[CountWidth-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Host access: bins and the total, read or preset while stopped
  // ---------------------------------------------------------------------------
  logic                  host_wait_q;
  logic [           1:0] host_step_q;
  logic                  drained;
  logic [CountWidth+2:0] copy_sum;
  logic                  host_stopped;

  // a stopped histogram answers once every counted group has been added
  assign drained         = ~|flag_q;
  assign host_stopped    = (state_q == HIST_STOPPED) && !clear;
  assign host_go         = host_wait_q && drained && host_stopped;
  assign host_bin_access = host_go && !host_total_q;

  always_comb begin
    copy_sum = '0;
    for (int copy = 0; copy < HistCopies; copy++) begin
      copy_sum = copy_sum + (CountWidth + 3)'(copy_rdata_q[copy]);
    end
  end

  always_ff @(posedge clk) begin
    copy_rdata_q <= copy_rdata;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_wait_q  <= 1'b0;
      host_step_q  <= '0;
      host_write_q <= 1'b0;
      host_total_q <= 1'b0;
      host_bin_q   <= '0;
      host_wdata_q <= '0;
      host_ack     <= 1'b0;
      host_err     <= 1'b0;
      host_rdata   <= '0;
    end else begin
      host_ack   <= 1'b0;
      host_err   <= 1'b0;
      host_rdata <= '0;

      if (host_req) begin
        host_write_q <= host_write;
        host_total_q <= host_total;
        host_bin_q   <= host_bin;
        host_wdata_q <= host_wdata;
        if (state_q == HIST_STOPPED) begin
          host_wait_q <= 1'b1;
        end else if (host_total && !host_write) begin
          host_ack   <= 1'b1;
          host_rdata <= total;
        end else begin
          host_ack <= 1'b1;
          host_err <= 1'b1;
        end
      end

      if (host_go) begin
        host_wait_q <= 1'b0;
        if (host_total_q || host_write_q) begin
          host_ack   <= 1'b1;
          host_rdata <= (host_total_q && !host_write_q) ? total : '0;
        end else begin
          host_step_q <= 2'd1;
        end
      end else if (host_step_q == 2'd1) begin
        host_step_q <= 2'd2;
      end else if (host_step_q == 2'd2) begin
        host_step_q <= '0;
        host_ack <= 1'b1;
        host_rdata  <= (copy_sum > (CountWidth + 3)'({CountWidth{1'b1}})) ? '1 :
            CountWidth'(copy_sum);
      end
    end
  end

  logic unused;
  assign unused = reference_zero;

endmodule
