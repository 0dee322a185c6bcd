// =============================================================================
// tdpd_sup_bank_model.sv : behavioural coefficient bank unit
// =============================================================================

// Each bank holds a set number instead of coefficients. A set number of -1
// marks a half-written shadow.
module tdpd_sup_bank_model (
    input logic clk,
    input logic rst_n,
    tdpd_bankctl_if.bank bankctl,
    input logic wb_open,
    input logic wb_close,
    input logic wb_abort,
    input int wb_set,
    output int set_of[2],
    output int refused_copies
);

  typedef enum int {
    OP_NONE,
    OP_ROLLBACK,
    OP_COMMIT,
    OP_SWAP,
    OP_COPY
  } op_e;

  logic        active;
  logic        last_good;
  logic [15:0] nmse;
  logic        known;
  op_e         held;

  assign bankctl.busy           = (held != OP_NONE);
  assign bankctl.active         = active;
  assign bankctl.last_good      = last_good;
  assign bankctl.last_good_nmse = known ? nmse : 16'h7FFF;
  assign bankctl.verified       = (active == last_good);
  assign bankctl.learned_active = 1'b0;

  function automatic op_e first_op();
    if (bankctl.rollback) return OP_ROLLBACK;
    if (bankctl.commit) return OP_COMMIT;
    if (bankctl.swap) return OP_SWAP;
    if (bankctl.copy) return OP_COPY;
    return OP_NONE;
  endfunction

  // next state in blocking copies, registered with nonblocking assignments
  logic        n_active;
  logic        n_last_good;
  logic [15:0] n_nmse;
  logic        n_known;
  op_e         n_held;
  int          n_set       [2];
  int          n_refused;

  task automatic execute(input op_e op);
    case (op)
      OP_ROLLBACK: n_active = n_last_good;
      OP_COMMIT:   n_active = !n_active;
      OP_SWAP: begin
        n_active    = !n_active;
        n_last_good = n_active;
        n_known     = 1'b0;
      end
      OP_COPY: begin
        if (n_last_good == !n_active) n_refused++;
        else n_set[!n_active] = n_set[n_active];
      end
      default:     ;
    endcase
  endtask

  always @(posedge clk) begin
    op_e op;
    if (!rst_n) begin
      active         <= 1'b0;
      last_good      <= 1'b0;
      nmse           <= 16'h7FFF;
      known          <= 1'b0;
      held           <= OP_NONE;
      set_of[0]      <= 0;
      set_of[1]      <= 0;
      refused_copies <= 0;
    end else begin
      n_active    = active;
      n_last_good = last_good;
      n_nmse      = nmse;
      n_known     = known;
      n_held      = held;
      n_set       = set_of;
      n_refused   = refused_copies;
      if (wb_close && last_good != !active) n_set[!active] = wb_set;
      if (wb_abort && last_good != !active) n_set[!active] = -1;
      if (held != OP_NONE) begin
        if (!wb_open) begin
          execute(held);
          n_held = OP_NONE;
        end
      end else begin
        op = first_op();
        if (op != OP_NONE) begin
          if (wb_open) n_held = op;
          else execute(op);
        end else if (bankctl.confirm) begin
          n_last_good = active;
          n_nmse      = bankctl.nmse;
          n_known     = 1'b1;
        end else if (bankctl.baseline) begin
          n_nmse  = bankctl.nmse;
          n_known = 1'b1;
        end
      end
      active         <= n_active;
      last_good      <= n_last_good;
      nmse           <= n_nmse;
      known          <= n_known;
      held           <= n_held;
      set_of         <= n_set;
      refused_copies <= n_refused;
    end
  end

endmodule
