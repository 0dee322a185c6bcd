// =============================================================================
// tdpd_align_fifo.sv : small flop FIFO for the alignment unit
// =============================================================================

module tdpd_align_fifo #(
    parameter  int unsigned Width      = 8,
    parameter  int unsigned Depth      = 8,
    localparam int unsigned PtrWidth   = $clog2(Depth),
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  clear,
    input  logic                  push,
    input  logic [     Width-1:0] push_data,
    input  logic                  pop,
    output logic [     Width-1:0] head,
    output logic                  empty,
    output logic                  full,
    output logic [CountWidth-1:0] count
);

  logic [Width-1:0] store[Depth];
  logic [PtrWidth-1:0] write_ptr;
  logic [PtrWidth-1:0] read_ptr;

  function automatic logic [PtrWidth-1:0] next_ptr(input logic [PtrWidth-1:0] ptr);
    return (ptr == PtrWidth'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      count     <= '0;
    end else begin
      if (push) begin
        write_ptr <= next_ptr(write_ptr);
      end
      if (pop) begin
        read_ptr <= next_ptr(read_ptr);
      end
      count <= count + CountWidth'(push) - CountWidth'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      store[write_ptr] <= push_data;
    end
  end

  assign head  = store[read_ptr];
  assign empty = (count == '0);
  assign full  = (count == CountWidth'(Depth));

endmodule
