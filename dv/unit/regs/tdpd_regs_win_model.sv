// =============================================================================
// tdpd_regs_win_model.sv : unit window responder for the register tests
// =============================================================================

module tdpd_regs_win_model #(
    parameter logic [3:0] Window = 4'd1
) (
    input logic                 clk,
    input logic                 rst_n,
          tdpd_win_if.dev       win,
    input logic           [7:0] events
);

  // answers after one to four cycles, data names the window and address
  int          delay;
  logic        busy = 1'b0;
  logic        write;
  logic [15:0] addr;
  int          requests = 0;
  int          errors = 0;

  assign win.events = events;

  always @(posedge clk) begin
    win.ack   <= 1'b0;
    win.rdata <= '0;
    win.err   <= 1'b0;
    if (!rst_n) begin
      busy <= 1'b0;
    end else if ($isunknown(win.req)) begin
      $error("window %0d: req is %b", Window, win.req);
      errors++;
    end else if (win.req) begin
      if (busy) begin
        $error("window %0d: request while busy", Window);
        errors++;
      end
      busy     <= 1'b1;
      write    <= win.write;
      addr     <= win.addr;
      delay    <= $urandom_range(0, 3);
      requests <= requests + 1;
    end else if (busy) begin
      if (delay == 0) begin
        busy      <= 1'b0;
        win.ack   <= 1'b1;
        win.err   <= (addr == 16'hFFFC);
        win.rdata <= (write || addr == 16'hFFFC) ? 32'h0 : {Window, 12'h5A5, addr};
      end else begin
        delay <= delay - 1;
      end
    end
  end

endmodule
