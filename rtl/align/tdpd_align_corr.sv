// =============================================================================
// tdpd_align_corr.sv : 32-lane complex lag correlator
// =============================================================================

module tdpd_align_corr
  import tdpd_pkg::*;
#(
    localparam int unsigned Lanes32      = AlignLagLanes,
    localparam int unsigned ProductWidth = 2 * SampleWidth,
    localparam int unsigned TermWidth    = ProductWidth + 1,
    localparam int unsigned AccWidth     = 45,
    localparam int unsigned CorrWidth    = AlignCorrWidth,
    localparam int unsigned CorrShift    = 18,
    localparam int unsigned EnergyWidth  = AlignEnergyWidth,
    localparam int unsigned StepWidth    = 13,
    localparam int unsigned ResidueWidth = (1 << DecimWidth) - 1,
    localparam int unsigned Residues     = 1 << ResidueWidth
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  abort,
    input logic                  start,
    input logic                  start_energy_u,
    input logic [ StepWidth-1:0] start_window,
    input logic [ StepWidth-1:0] start_obs_count,
    input logic [DecimWidth-1:0] decimation,

    input  logic    u_valid,
    input  sample_t u_sample,
    output logic    u_take,
    input  logic    obs_valid,
    input  sample_t obs_sample,
    output logic    obs_take,

    output logic                                                          done,
    output logic signed [    Lanes32-1:0][            1:0][CorrWidth-1:0] corr,
    output logic        [   Residues-1:0][EnergyWidth-1:0]                energy_u,
    output logic        [EnergyWidth-1:0]                                 energy_obs
);

  localparam int unsigned Preload = Lanes32 - 1;
  localparam int unsigned Drain = 4;

  typedef enum logic [1:0] {
    CORR_IDLE,
    CORR_RUN,
    CORR_DRAIN
  } corr_state_e;

  corr_state_e                 state;
  logic        [StepWidth-1:0] step;
  logic        [StepWidth-1:0] last_step;
  logic        [StepWidth-1:0] obs_count;
  logic                        with_energy_u;
  logic        [          2:0] drain_count;
  logic                        need_obs;
  logic                        need_u;
  logic                        fire;
  logic                        mac;

  sample_t     [  Lanes32-1:0] window;
  sample_t                     u_reg;
  logic                        mac_0;
  logic                        mac_1;
  logic                        mac_2;

  // step control
  assign need_obs = (step < obs_count);
  assign need_u   = (step >= StepWidth'(Preload));
  assign fire     = (state == CORR_RUN) && (!need_obs || obs_valid) && (!need_u || u_valid);
  assign mac      = fire && need_u;
  assign obs_take = fire && need_obs;
  assign u_take   = mac;

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      state         <= CORR_IDLE;
      step          <= '0;
      last_step     <= '0;
      obs_count     <= '0;
      with_energy_u <= 1'b0;
      drain_count   <= '0;
      done          <= 1'b0;
    end else begin
      done <= 1'b0;
      case (state)
        CORR_IDLE: begin
          if (start) begin
            state         <= CORR_RUN;
            step          <= '0;
            last_step     <= start_window + StepWidth'(Preload - 1);
            obs_count     <= start_obs_count;
            with_energy_u <= start_energy_u;
          end
        end
        CORR_RUN: begin
          if (fire) begin
            step <= step + 1'b1;
            if (step == last_step) begin
              state       <= CORR_DRAIN;
              drain_count <= 3'(Drain);
            end
          end
        end
        CORR_DRAIN: begin
          drain_count <= drain_count - 1'b1;
          if (drain_count == 3'd1) begin
            state <= CORR_IDLE;
            done  <= 1'b1;
          end
        end
        default: state <= CORR_IDLE;
      endcase
    end
  end

  // observation window, newest sample in the top lane
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      window <= '0;
      u_reg  <= '0;
    end else if (fire) begin
      window[Lanes32-1] <= need_obs ? obs_sample : '0;
      for (int j = 0; j < Lanes32 - 1; j++) begin
        window[j] <= window[j+1];
      end
      u_reg <= u_sample;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mac_0 <= 1'b0;
      mac_1 <= 1'b0;
      mac_2 <= 1'b0;
    end else begin
      mac_0 <= mac && !abort;
      mac_1 <= mac_0;
      mac_2 <= mac_1;
    end
  end

  // lag lanes
  for (genvar j = 0; j < Lanes32; j++) begin : g_lane
    logic signed [      ProductWidth-1:0] prod_ii;
    logic signed [      ProductWidth-1:0] prod_qq;
    logic signed [      ProductWidth-1:0] prod_qi;
    logic signed [      ProductWidth-1:0] prod_iq;
    logic signed [         TermWidth-1:0] term_re;
    logic signed [         TermWidth-1:0] term_im;
    logic        [          AccWidth-1:0] acc_re;
    logic        [          AccWidth-1:0] acc_im;
    logic signed [AccWidth-CorrShift-1:0] scaled_re;
    logic signed [AccWidth-CorrShift-1:0] scaled_im;

    // o(n + lag) times conj u(n)
    always_ff @(posedge clk) begin
      if (mac_0) begin
        prod_ii <= window[j].i * u_reg.i;
        prod_qq <= window[j].q * u_reg.q;
        prod_qi <= window[j].q * u_reg.i;
        prod_iq <= window[j].i * u_reg.q;
      end
      if (mac_1) begin
        term_re <= TermWidth'(prod_ii) + TermWidth'(prod_qq);
        term_im <= TermWidth'(prod_qi) - TermWidth'(prod_iq);
      end
    end

    // the drain covers the carry of the last term
    tdpd_align_accumulator #(
        .Width(AccWidth)
    ) u_acc_re (
        .clk   (clk),
        .rst_n (rst_n),
        .clear (start),
        .enable(mac_2),
        .addend(AccWidth'(term_re)),
        .sum   (acc_re)
    );

    tdpd_align_accumulator #(
        .Width(AccWidth)
    ) u_acc_im (
        .clk   (clk),
        .rst_n (rst_n),
        .clear (start),
        .enable(mac_2),
        .addend(AccWidth'(term_im)),
        .sum   (acc_im)
    );

    // the bits below the correlation scale only feed the sums
    logic [CorrShift-1:0] fraction_unused;

    assign fraction_unused = acc_re[CorrShift-1:0] ^ acc_im[CorrShift-1:0];
    assign scaled_re = signed'(acc_re[AccWidth-1:CorrShift]);
    assign scaled_im = signed'(acc_im[AccWidth-1:CorrShift]);
    assign corr[j][0] = saturate(scaled_re);
    assign corr[j][1] = saturate(scaled_im);
  end

  function automatic logic signed [CorrWidth-1:0] saturate(
      input logic signed [AccWidth-CorrShift-1:0] value);
    localparam logic signed [AccWidth-CorrShift-1:0] Max = (1 <<< (CorrWidth - 1)) - 1;
    localparam logic signed [AccWidth-CorrShift-1:0] Min = -(1 <<< (CorrWidth - 1));
    if (value > Max) return Max[CorrWidth-1:0];
    if (value < Min) return Min[CorrWidth-1:0];
    return value[CorrWidth-1:0];
  endfunction

  // window energies
  logic signed [ProductWidth-1:0] u_sq_i;
  logic signed [ProductWidth-1:0] u_sq_q;
  logic signed [ProductWidth-1:0] o_sq_i;
  logic signed [ProductWidth-1:0] o_sq_q;
  logic signed [  ProductWidth:0] u_mag;
  logic signed [  ProductWidth:0] o_mag;
  logic        [ResidueWidth-1:0] u_index;
  logic        [ResidueWidth-1:0] u_residue_0;
  logic        [ResidueWidth-1:0] u_residue_1;
  logic        [ResidueWidth-1:0] u_residue_2;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      u_index <= '0;
    end else if (mac) begin
      u_index <= u_index + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (mac) begin
      u_residue_0 <= u_index & ResidueWidth'((1 << decimation) - 1);
    end
    if (mac_0) begin
      u_sq_i      <= u_reg.i * u_reg.i;
      u_sq_q      <= u_reg.q * u_reg.q;
      o_sq_i      <= window[0].i * window[0].i;
      o_sq_q      <= window[0].q * window[0].q;
      u_residue_1 <= u_residue_0;
    end
    if (mac_1) begin
      u_mag       <= u_sq_i + u_sq_q;
      o_mag       <= o_sq_i + o_sq_q;
      u_residue_2 <= u_residue_1;
    end
  end

  // At R > 1 the u energy is kept per residue of n mod R, and the peak lag
  // picks the residue whose samples meet observed positions. At R = 1 every
  // sample goes to residue 0.
  for (genvar k = 0; k < Residues; k++) begin : g_energy_u
    tdpd_align_accumulator #(
        .Width(EnergyWidth)
    ) u_energy_u (
        .clk   (clk),
        .rst_n (rst_n),
        .clear (start && start_energy_u),
        .enable(mac_2 && with_energy_u && !start && (u_residue_2 == ResidueWidth'(k))),
        .addend(EnergyWidth'(unsigned'(u_mag))),
        .sum   (energy_u[k])
    );
  end

  tdpd_align_accumulator #(
      .Width(EnergyWidth)
  ) u_energy_obs (
      .clk   (clk),
      .rst_n (rst_n),
      .clear (start),
      .enable(mac_2),
      .addend(EnergyWidth'(unsigned'(o_mag))),
      .sum   (energy_obs)
  );

endmodule
