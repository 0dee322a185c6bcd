// =============================================================================
// tdpd_stat_spec.sv : power spectrum sums, bin results and carrier powers
// =============================================================================

module tdpd_stat_spec
  import tdpd_pkg::*;
  import tdpd_stat_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 pair_valid,
    input  fft_t                                 pair_low,
    input  fft_t                                 pair_high,
    input  logic [    FftBits-2:0]               pair_address,
    input  logic                                 pair_first,
    input  logic                                 result_go,
    input  logic                                 publish,
    input  logic [            3:0]               averages,
    input  logic [            2:0]               carriers,
    input  logic [   Carriers-1:0][        15:0] carrier_bins,
    input  logic                                 read_req,
    input  logic [    FftBits-1:0]               read_bin,
    output logic                                 read_ack,
    output logic [ResultWidth-1:0]               read_data,
    output logic [   Carriers-1:0][SumWidth-1:0] carrier_power,
    output logic [   SumWidth-1:0]               oob_power,
    output logic [           31:0]               count,
    output logic                                 valid,
    output logic                                 busy
);

  localparam int unsigned BankAddrWidth = FftBits - 1;
  localparam int unsigned BinSquareWidth = 2 * FftWidth - 1;

  // ---------------------------------------------------------------------------
  // Bin powers of a butterfly pair
  // ---------------------------------------------------------------------------
  logic                                                            square_valid_q;
  logic [              1:0][              1:0][BinSquareWidth-1:0] square_q;
  logic [              1:0][BinPowerWidth-1:0]                     power_q;
  logic [BankAddrWidth-1:0]                                        address_q      [3];
  logic [              2:0]                                        first_q;
  logic                                                            acc_read;
  logic                                                            acc_write_q;
  logic                                                            acc_read_q;

  function automatic logic [BinSquareWidth-1:0] square(input logic signed [FftWidth-1:0] value);
    return BinSquareWidth'(value * value);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      square_valid_q <= '0;
      acc_read_q     <= 1'b0;
      acc_write_q    <= 1'b0;
    end else begin
      square_valid_q <= pair_valid;
      acc_read_q     <= square_valid_q;
      acc_write_q    <= acc_read_q;
    end
  end

  // powers hold for the three cycles of a pair
  always_ff @(posedge clk) begin
    if (pair_valid) begin
      square_q[0][0] <= square(pair_low.re);
      square_q[0][1] <= square(pair_low.im);
      square_q[1][0] <= square(pair_high.re);
      square_q[1][1] <= square(pair_high.im);
    end
    if (square_valid_q) begin
      power_q[0] <= BinPowerWidth'(square_q[0][0]) + BinPowerWidth'(square_q[0][1]);
      power_q[1] <= BinPowerWidth'(square_q[1][0]) + BinPowerWidth'(square_q[1][1]);
    end
    address_q[0] <= pair_address;
    address_q[1] <= address_q[0];
    address_q[2] <= address_q[1];
    first_q      <= {first_q[1:0], pair_first};
  end

  assign acc_read = square_valid_q;

  // ---------------------------------------------------------------------------
  // Result pass
  // ---------------------------------------------------------------------------
  logic                     pass_q;
  logic [  BankAddrWidth:0] pass_step_q;
  logic                     pass_read;
  logic [              2:0] pass_valid_q;
  logic [BankAddrWidth-1:0] pass_address_q[3];

  assign pass_read = pass_q && !pass_step_q[BankAddrWidth];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_q       <= 1'b0;
      pass_step_q  <= '0;
      pass_valid_q <= '0;
    end else begin
      if (result_go) begin
        pass_q      <= 1'b1;
        pass_step_q <= '0;
      end else if (pass_read) begin
        pass_step_q <= pass_step_q + 1'b1;
      end else begin
        pass_q <= 1'b0;
      end
      pass_valid_q <= {pass_valid_q[1:0], pass_read};
    end
  end

  always_ff @(posedge clk) begin
    pass_address_q[0] <= pass_step_q[BankAddrWidth-1:0];
    pass_address_q[1] <= pass_address_q[0];
    pass_address_q[2] <= pass_address_q[1];
  end

  // ---------------------------------------------------------------------------
  // Accumulator banks: bins 0 to 127 and 128 to 255
  // ---------------------------------------------------------------------------
  logic [1:0][AccWidth-1:0] acc_rdata;
  logic [1:0][AccWidth-1:0] acc_rdata_q;

  for (genvar half = 0; half < 2; half++) begin : g_acc
    logic                     ce;
    logic                     we;
    logic [BankAddrWidth-1:0] addr;
    logic [     AccWidth-1:0] wdata;

    always_comb begin
      ce = acc_read || acc_write_q || pass_read;
      we = acc_write_q;
      addr  = acc_write_q ? address_q[2] :
          (acc_read ? address_q[0] : pass_step_q[BankAddrWidth-1:0]);
      wdata = first_q[2] ? AccWidth'(power_q[half]) : acc_rdata_q[half] + AccWidth'(power_q[half]);
    end

    tdpd_ram_sp #(
        .Depth(FftHalf),
        .Width(AccWidth)
    ) u_acc (
        .clk  (clk),
        .ce   (ce),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(acc_rdata[half])
    );
  end

  always_ff @(posedge clk) begin
    acc_rdata_q <= acc_rdata;
  end

  // ---------------------------------------------------------------------------
  // Bin results and carrier membership
  // ---------------------------------------------------------------------------
  logic [1:0][ResultWidth-1:0] result_q;
  logic [1:0][   Carriers-1:0] member_q;
  logic [1:0]                  outside_q;

  function automatic logic [ResultWidth-1:0] bin_result(input logic [AccWidth-1:0] sum,
                                                        input logic [3:0] shift);
    logic [AccWidth-1:0] scaled;
    scaled = sum >> shift;
    return (scaled > AccWidth'({ResultWidth{1'b1}})) ? '1 : ResultWidth'(scaled);
  endfunction

  function automatic logic in_range(input logic [FftBits-1:0] bin, input logic [15:0] range);
    logic [FftBits-1:0] from_first;
    logic [FftBits-1:0] width;
    from_first = bin - range[7:0];
    width      = range[15:8] - range[7:0];
    return from_first <= width;
  endfunction

  always_ff @(posedge clk) begin
    for (int half = 0; half < 2; half++) begin
      logic [ FftBits-1:0] bin;
      logic [Carriers-1:0] member;
      bin = {1'(half), pass_address_q[1]};
      result_q[half] <= bin_result(acc_rdata_q[half], averages);
      for (int c = 0; c < Carriers; c++) begin
        member[c] = (3'(c) < carriers) && in_range(bin, carrier_bins[c]);
      end
      member_q[half]  <= member;
      outside_q[half] <= ~|member;
    end
  end

  // ---------------------------------------------------------------------------
  // Published bins
  // ---------------------------------------------------------------------------
  logic [        1:0][ResultWidth-1:0] bin_rdata;
  logic                                read_wait_q;
  logic                                read_issue;
  logic                                read_issue_q;
  logic                                read_half_q;
  logic [FftBits-1:0]                  read_bin_q;

  logic [FftBits-1:0]                  read_address;

  // a read waits from the result pass start until the publish
  assign read_issue   = (read_req || read_wait_q) && !busy && !result_go;
  assign read_address = read_req ? read_bin : read_bin_q;

  // word r holds bins r and r + 128, written together by the result pass
  logic                     bins_ce;
  logic                     bins_we;
  logic [BankAddrWidth-1:0] bins_addr;

  assign bins_we   = pass_valid_q[2];
  assign bins_ce   = bins_we || read_issue;
  assign bins_addr = bins_we ? pass_address_q[2] : read_address[BankAddrWidth-1:0];

  tdpd_ram_sp #(
      .Depth(FftHalf),
      .Width(2 * ResultWidth)
  ) u_bins (
      .clk  (clk),
      .ce   (bins_ce),
      .we   (bins_we),
      .addr (bins_addr),
      .wdata(result_q),
      .rdata(bin_rdata)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_wait_q  <= 1'b0;
      read_issue_q <= 1'b0;
      read_ack     <= 1'b0;
      read_data    <= '0;
      read_bin_q   <= '0;
      read_half_q  <= 1'b0;
    end else begin
      read_ack     <= read_issue_q;
      read_data    <= (read_issue_q && valid) ? bin_rdata[read_half_q] : '0;
      read_wait_q  <= (read_req || read_wait_q) && !read_issue;
      read_issue_q <= read_issue;
      if (read_req) begin
        read_bin_q <= read_bin;
      end
      if (read_issue) begin
        read_half_q <= read_address[FftBits-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Carrier and out-of-band sums, published together
  // ---------------------------------------------------------------------------
  logic [ Carriers-1:0][ResultWidth:0] carrier_pair_q;
  logic [ResultWidth:0]                oob_pair_q;
  logic [ Carriers-1:0][ SumWidth-1:0] sum_q;
  logic [ SumWidth-1:0]                oob_q;

  function automatic logic [ResultWidth:0] pick(input logic keep,
                                                input logic [ResultWidth-1:0] value);
    return keep ? (ResultWidth + 1)'(value) : '0;
  endfunction

  // The two bins of a word are added a cycle ahead of the running sums, and a
  // word outside the pass adds zero, so the sums carry no enable on the adder.
  logic       in_pass;
  logic [1:0] oob_keep;

  assign in_pass  = pass_valid_q[2];
  assign oob_keep = {2{in_pass}} & outside_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      carrier_pair_q <= '0;
      oob_pair_q     <= '0;
    end else begin
      for (int c = 0; c < Carriers; c++) begin
        carrier_pair_q[c] <= pick(in_pass && member_q[0][c], result_q[0]) +
            pick(in_pass && member_q[1][c], result_q[1]);
      end
      oob_pair_q <= pick(oob_keep[0], result_q[0]) + pick(oob_keep[1], result_q[1]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sum_q         <= '0;
      oob_q         <= '0;
      carrier_power <= '0;
      oob_power     <= '0;
      count         <= '0;
      valid         <= 1'b0;
      busy          <= 1'b0;
    end else begin
      if (result_go) begin
        sum_q <= '0;
        oob_q <= '0;
        busy  <= 1'b1;
      end else begin
        for (int c = 0; c < Carriers; c++) begin
          sum_q[c] <= sum_q[c] + SumWidth'(carrier_pair_q[c]);
        end
        oob_q <= oob_q + SumWidth'(oob_pair_q);
      end

      if (publish) begin
        carrier_power <= sum_q;
        oob_power     <= oob_q;
        count         <= count + 32'd1;
        valid         <= 1'b1;
        busy          <= 1'b0;
      end
    end
  end

endmodule
