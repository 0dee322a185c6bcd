// =============================================================================
// tdpd_coef_model.sv : coefficient bank reference model
// =============================================================================

module tdpd_coef_model (
    tdpd_cfg_if     cfg,
    tdpd_ctl_if     ctl,
    tdpd_bankctl_if bankctl,
    tdpd_bankwr_if  bankwr
);
  import tdpd_pkg::*;
  import tdpd_coef_tb_pkg::*;

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  coef_t        m_bank                  [2] [Slots];
  logic         m_active;
  logic         m_last_good;
  logic  [15:0] m_nmse;
  logic         m_known;
  logic  [ 1:0] m_learned;
  op_e          m_held;
  logic  [15:0] m_held_nmse;
  logic  [ 3:0] m_flags;
  logic         m_wb_clean;
  logic  [ 7:0] exp_events;
  logic         exp_refused;

  int           count_op                [7];
  int           count_held = 0;
  int           count_dropped = 0;
  int           count_wb_beats = 0;
  int           count_wb_refused = 0;
  int           count_win_refused = 0;
  int           count_structure = 0;
  int           count_structure_held = 0;
  int           count_learned_close = 0;

  initial foreach (count_op[i]) count_op[i] = 0;

  function automatic void model_reset();
    for (int b = 0; b < 2; b++) begin
      for (int s = 0; s < Slots; s++) begin
        m_bank[b][s] = '0;
      end
      m_bank[b][0].re = 18'sd32768;
    end
    m_active    = 1'b0;
    m_last_good = 1'b0;
    m_nmse      = NmseUnknown;
    m_known     = 1'b0;
    m_learned   = '0;
    m_held      = OP_NONE;
    m_held_nmse = NmseUnknown;
    m_flags     = '0;
    m_wb_clean  = 1'b1;
    exp_events  = '0;
    exp_refused = 1'b0;
  endfunction

  function automatic op_e pulse_op();
    if (bankctl.rollback) return OP_ROLLBACK;
    if (bankctl.commit) return OP_COMMIT;
    if (bankctl.swap) return OP_SWAP;
    if (bankctl.copy) return OP_COPY;
    if (bankctl.confirm) return OP_CONFIRM;
    if (bankctl.baseline) return OP_BASELINE;
    return OP_NONE;
  endfunction

  // one clock edge of the bank unit as the specification describes it
  function automatic void model_step();
    op_e  op_new;
    op_e  exec;
    logic structure;
    logic protect;
    logic shadow;
    logic accept;
    logic refused;
    logic close_ok;
    logic old_active;
    logic [15:0] op_nmse;

    op_new     = pulse_op();
    structure  = cfg.apply && cfg.structure_change;
    shadow     = ~m_active;
    protect    = (m_last_good == shadow);
    old_active = m_active;
    exec       = OP_NONE;
    exp_events = '0;

    // an operation that meets the identity load is held over it
    op_nmse = (m_held != OP_NONE) ? m_held_nmse : bankctl.nmse;
    if (structure) begin
      if (m_held != OP_NONE) begin
        if (op_new != OP_NONE) count_dropped++;
      end else if (op_new != OP_NONE) begin
        m_held      = op_new;
        m_held_nmse = bankctl.nmse;
        count_structure_held++;
      end
    end else if (m_held != OP_NONE) begin
      if (op_new != OP_NONE) count_dropped++;
      if (!bankwr.open) begin
        exec   = m_held;
        m_held = OP_NONE;
        count_held++;
      end
    end else if (op_new == OP_CONFIRM || op_new == OP_BASELINE ||
                 (op_new != OP_NONE && !bankwr.open)) begin
      exec = op_new;
    end else begin
      m_held = op_new;
    end

    // write-back beat
    accept  = bankwr.valid && bankwr.open && !protect && !structure && bankwr.slot < Slots;
    refused = bankwr.valid && !accept;
    if (accept) begin
      m_bank[shadow][bankwr.slot] = bankwr.value;
      m_learned[shadow] = 1'b0;
      count_wb_beats++;
    end
    if (refused) begin
      m_flags[FlagWriteback] = 1'b1;
      exp_events[0] = 1'b1;
      count_wb_refused++;
    end
    exp_refused = refused;
    close_ok = bankwr.close && bankwr.open && !bankwr.abort && !protect && m_wb_clean &&
        !refused && !structure;
    if (bankwr.close || bankwr.abort || !bankwr.open) begin
      m_wb_clean = 1'b1;
    end else if (refused) begin
      m_wb_clean = 1'b0;
    end

    // operations
    if (structure) begin
      for (int s = 0; s < Slots; s++) begin
        m_bank[shadow][s] = '0;
      end
      m_bank[shadow][0].re = 18'sd32768;
      m_learned[shadow] = 1'b0;
      m_active = shadow;
      m_last_good = shadow;
      m_nmse = NmseUnknown;
      m_known = 1'b0;
      count_structure++;
    end else begin
      if (exec != OP_NONE) count_op[int'(exec)]++;
      case (exec)
        OP_SWAP: begin
          m_active = shadow;
          m_last_good = shadow;
          m_nmse = NmseUnknown;
          m_known = 1'b0;
        end
        OP_COMMIT:   m_active = shadow;
        OP_ROLLBACK: m_active = m_last_good;
        OP_COPY: begin
          if (protect) begin
            m_flags[FlagProtected] = 1'b1;
            exp_events[0] = 1'b1;
          end else begin
            m_bank[shadow] = m_bank[m_active];
            m_learned[shadow] = 1'b0;
          end
        end
        OP_CONFIRM: begin
          m_last_good = m_active;
          m_nmse = op_nmse;
          m_known = 1'b1;
          exp_events[3] = 1'b1;
        end
        OP_BASELINE: begin
          m_nmse  = op_nmse;
          m_known = 1'b1;
        end
        default: begin
        end
      endcase
    end
    if (close_ok) begin
      m_learned[shadow] = 1'b1;
      count_learned_close++;
    end
    exp_events[1] = (m_active != old_active);
    exp_events[2] = (exec == OP_ROLLBACK) && (m_active != old_active);
  endfunction

  function automatic logic [31:0] model_status();
    logic [31:0] s;
    s        = '0;
    s[0]     = m_active;
    s[1]     = m_last_good;
    s[2]     = (m_active == m_last_good);
    s[3]     = m_learned[m_active];
    s[4]     = (m_held != OP_NONE);
    s[5]     = m_known;
    s[6]     = m_learned[~m_active];
    s[31:16] = m_nmse;
    return s;
  endfunction

  // the outcome of a window access, taken from the model at completion
  function automatic void window_complete(input logic t_write, input logic [15:0] t_addr,
                                          input logic [31:0] t_wdata, output logic [31:0] rdata,
                                          output logic err);
    logic        blocked;
    logic        protect;
    logic        is_slot;
    logic        bank;
    int          slot;
    coef_t       value;
    logic  [3:0] refuse;

    blocked = ctl.running || bankwr.open || (m_held != OP_NONE);
    protect = (m_last_good == ~m_active);
    slot    = int'(t_addr[10:3]);
    bank    = t_addr[12];
    is_slot = (t_addr[15:13] == 3'b000) && !t_addr[11] && (slot < Slots);
    rdata   = '0;
    err     = 1'b0;
    refuse  = '0;
    if (is_slot) begin
      value = m_bank[bank][slot];
      if (!t_write) begin
        rdata = t_addr[2] ? 32'(value.im) : 32'(value.re);
      end else if (blocked) begin
        refuse[FlagRunning] = 1'b1;
      end else if (bank == m_active) begin
        refuse[FlagActive] = 1'b1;
      end else if (protect) begin
        refuse[FlagProtected] = 1'b1;
      end else begin
        if (t_addr[2]) m_bank[bank][slot].im = t_wdata[17:0];
        else m_bank[bank][slot].re = t_wdata[17:0];
        m_learned[bank] = 1'b0;
      end
    end else if (t_addr == AddrControl) begin
      if (t_write && t_wdata[0]) begin
        if (blocked) begin
          refuse[FlagRunning] = 1'b1;
        end else if (protect) begin
          refuse[FlagProtected] = 1'b1;
        end else begin
          m_bank[~m_active] = m_bank[m_active];
          m_learned[~m_active] = 1'b0;
        end
      end
    end else if (t_addr == AddrStatus) begin
      if (t_write) err = 1'b1;
      else rdata = model_status();
    end else if (t_addr == AddrFlags) begin
      if (t_write) m_flags = m_flags & ~t_wdata[3:0];
      else rdata = 32'(m_flags);
    end else begin
      err = 1'b1;
    end
    if (refuse != '0) begin
      err = 1'b1;
      m_flags = m_flags | refuse;
      exp_events[0] = 1'b1;
      count_win_refused++;
    end
  endfunction

endmodule
