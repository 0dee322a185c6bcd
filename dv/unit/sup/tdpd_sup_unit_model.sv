// =============================================================================
// tdpd_sup_unit_model.sv : behavioural capture, alignment and engines
// =============================================================================

// One model serves every unit that the supervisor starts and stops: the
// capture, the alignment and both engines. A pass ends delay cycles after its
// start, or 3 cycles after a stop, or never when hang is set.
module tdpd_sup_unit_model (
    input  logic clk,
    input  logic rst_n,
    input  logic start,
    input  logic stop,
    input  int   delay,
    input  logic hang,
    output logic busy,
    output logic done,
    output logic stopped,
    output int   starts,
    output int   stops
);

  int count;
  int stop_count;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy       <= 1'b0;
      done       <= 1'b0;
      stopped    <= 1'b0;
      starts     <= 0;
      stops      <= 0;
      count      <= 0;
      stop_count <= 0;
    end else begin
      done <= 1'b0;
      if (start && busy) $error("start while busy");
      if (start && !busy) begin
        busy       <= 1'b1;
        stopped    <= 1'b0;
        starts     <= starts + 1;
        count      <= delay;
        stop_count <= 0;
      end else if (busy) begin
        if (stop) begin
          stops      <= stops + 1;
          stop_count <= 3;
        end
        if (stop_count == 1 || (stop_count == 0 && !stop && !hang && count <= 1)) begin
          busy    <= 1'b0;
          done    <= 1'b1;
          stopped <= (stop_count == 1);
        end
        if (stop_count > 1) stop_count <= stop_count - 1;
        count <= count - 1;
      end
    end
  end

endmodule
