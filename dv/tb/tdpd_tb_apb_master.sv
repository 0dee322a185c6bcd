// =============================================================================
// tdpd_tb_apb_master.sv : APB4 master of the top-level testbench
// =============================================================================

package tdpd_tb_apb_pkg;
  import tdpd_pkg::ApbAddrWidth;
  import tdpd_tb_pkg::*;

  typedef logic [ApbAddrWidth-1:0] addr_t;

  class tdpd_tb_apb_master;
    virtual tdpd_tb_apb_if        vif;
    tdpd_tb_rng                   rng;
    tdpd_tb_rng                   noise_rng;
    int unsigned                  idle_max;
    int unsigned                  timeout;
    bit                           noise;

    // outcome of the last transfer
    logic                  [31:0] rdata;
    logic                         slverr;
    int unsigned                  waits;
    bit                           aborted;
    bit                           timed_out;

    function new(input virtual tdpd_tb_apb_if bus, input int unsigned seed, input int unsigned idle,
                 input int unsigned limit);
      vif       = bus;
      rng       = new(seed);
      noise_rng = new(~seed);
      noise     = 1'b0;
      idle_max  = idle;
      timeout   = limit;
      rdata     = '0;
      slverr    = 1'b0;
      waits     = 0;
      aborted   = 1'b0;
      timed_out = 1'b0;
    endfunction

    static function string kind(input bit write);
      if (write) return "write";
      return "read";
    endfunction

    // A read leaves pwdata free, and with noise set it changes in every cycle.
    function logic [31:0] read_wdata();
      if (noise) return noise_rng.next();
      return 32'h0;
    endfunction

    function void release_bus();
      vif.psel    <= 1'b0;
      vif.penable <= 1'b0;
    endfunction

    // Called after a wake on the clock. The setup phase is sampled on the next
    // rising edge, and the task returns on the edge that completes the access.
    task transfer(input bit write, input addr_t addr, input logic [31:0] data,
                  input logic [3:0] strb);
      int unsigned idle;
      aborted = 1'b0;
      waits = 0;
      rdata = 'x;
      slverr = 'x;

      idle = rng.below(idle_max + 1);
      repeat (idle) @(posedge vif.clk);

      // setup
      vif.psel    <= 1'b1;
      vif.penable <= 1'b0;
      vif.pwrite  <= write;
      vif.paddr   <= addr;
      vif.pwdata  <= write ? data : read_wdata();
      vif.pstrb   <= write ? strb : 4'h0;
      vif.pprot   <= 3'b000;
      @(posedge vif.clk);
      if (vif.rst_n !== 1'b1) begin
        drop_for_reset();
        return;
      end

      // access
      vif.penable <= 1'b1;
      forever begin
        if (!write) vif.pwdata <= read_wdata();
        @(posedge vif.clk);
        if (vif.rst_n !== 1'b1) begin
          drop_for_reset();
          return;
        end
        if (vif.pready === 1'b1) break;
        if (vif.pready !== 1'b0)
          fail($sformatf("APB pready is %b in an access phase at 0x%05h", vif.pready, addr));
        waits++;
        if (waits >= timeout) begin
          timed_out = 1'b1;
          fail_loud($sformatf(
                    "APB %s at 0x%05h got no pready in %0d cycles", kind(write), addr, waits));
          release_bus();
          return;
        end
      end
      rdata  = vif.prdata;
      slverr = vif.pslverr;
      release_bus();
    endtask

    // A reset cut the transfer. The bus is released and the task returns on
    // the first edge that samples rst_n high again.
    task drop_for_reset();
      aborted = 1'b1;
      release_bus();
      while (vif.rst_n !== 1'b1) @(posedge vif.clk);
    endtask
  endclass

endpackage
