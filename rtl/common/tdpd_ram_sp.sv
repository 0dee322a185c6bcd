// =============================================================================
// tdpd_ram_sp.sv : single-port RAM wrapper
// =============================================================================

module tdpd_ram_sp #(
    parameter int unsigned Depth     = 256,
    parameter int unsigned Width     = 32,
    parameter int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk,
    input  logic                 ce,
    input  logic                 we,
    input  logic [AddrWidth-1:0] addr,
    input  logic [    Width-1:0] wdata,
    output logic [    Width-1:0] rdata
);

  // rdata holds the word of a read in the cycle after it and is undefined after
  // a write or an idle cycle.
  localparam int unsigned MacroBits = 4096;

`ifdef TDPD_ASAP7_MACROS
  localparam bit MacroLibrary = 1'b1;
`else
  localparam bit MacroLibrary = 1'b0;
`endif

  // arrays of 4,096 bits or fewer stay in flops
  localparam bit UseMacro = MacroLibrary && (Depth * Width > MacroBits);

  // macro tile by array shape
  localparam bit RegisterFile = (Depth <= 64) && (Width <= 128);
  localparam int unsigned TileDepth = (Depth <= 64) ? 64 : (Depth <= 128) ? 128 : 256;
  localparam int unsigned TileWidth =
      RegisterFile ? 64 :
      (Depth <= 64) ? 256 :
      (Depth <= 128) ? 64 :
      (Depth <= 256 && Width <= 32) ? 32 : 128;

  if (!UseMacro) begin : g_array
    // behavioural array
    logic [Width-1:0] mem[Depth];

    always_ff @(posedge clk) begin
      if (ce) begin
        if (we) begin
          mem[addr] <= wdata;
        end else begin
          rdata <= mem[addr];
        end
      end
    end

  end else begin : g_macro
    localparam int unsigned TileAddrWidth = $clog2(TileDepth);
    localparam int unsigned Columns = (Width + TileWidth - 1) / TileWidth;
    localparam int unsigned Rows = (Depth + TileDepth - 1) / TileDepth;
    localparam int unsigned BusWidth = Columns * TileWidth;

    logic [     BusWidth-1:0] wide_wdata;
    logic [     BusWidth-1:0] wide_rdata;
    logic [     BusWidth-1:0] row_rdata  [Rows];
    logic [         Rows-1:0] row_ce;
    logic [TileAddrWidth-1:0] tile_addr;

    assign wide_wdata = BusWidth'(wdata);
    assign tile_addr  = TileAddrWidth'(addr);
    assign rdata      = wide_rdata[Width-1:0];

    if (BusWidth > Width) begin : g_spare
      logic unused;
      assign unused = ^wide_rdata[BusWidth-1:Width];
    end

    // row decode
    if (Rows > 1) begin : g_rows
      localparam int unsigned RowWidth = $clog2(Rows);

      logic [RowWidth-1:0] row;
      logic [RowWidth-1:0] read_row_q;

      assign row = RowWidth'(addr >> TileAddrWidth);

      for (genvar r = 0; r < Rows; r++) begin : g_enable
        assign row_ce[r] = ce && (row == RowWidth'(r));
      end

      // row of the last read selects the output
      always_ff @(posedge clk) begin
        if (ce && !we) begin
          read_row_q <= row;
        end
      end

      assign wide_rdata = row_rdata[read_row_q];
    end else begin : g_one_row
      assign row_ce     = ce;
      assign wide_rdata = row_rdata[0];
    end

    // tiles
    for (genvar r = 0; r < Rows; r++) begin : g_tile_row
      for (genvar column = 0; column < Columns; column++) begin : g_column
        if (RegisterFile) begin : g_regfile_64x64
          // one read and one write port, used as one port
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (row_ce[r] && !we),
              .wen_in   (row_ce[r] && we),
              .raddr_in (tile_addr),
              .waddr_in (tile_addr),
              .wdata_in (wide_wdata[column*TileWidth+:TileWidth]),
              .wmask_in ('1),
              .rdata_out(row_rdata[r][column*TileWidth+:TileWidth])
          );
        end else if (TileWidth == 256) begin : g_macro_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (row_ce[r]),
              .we_in  (we),
              .addr_in(tile_addr),
              .wd_in  (wide_wdata[column*TileWidth+:TileWidth]),
              .rd_out (row_rdata[r][column*TileWidth+:TileWidth])
          );
        end else if (TileDepth == 128) begin : g_macro_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk),
              .ce_in  (row_ce[r]),
              .we_in  (we),
              .addr_in(tile_addr),
              .wd_in  (wide_wdata[column*TileWidth+:TileWidth]),
              .rd_out (row_rdata[r][column*TileWidth+:TileWidth])
          );
        end else if (TileWidth == 32) begin : g_macro_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (row_ce[r]),
              .we_in  (we),
              .addr_in(tile_addr),
              .wd_in  (wide_wdata[column*TileWidth+:TileWidth]),
              .rd_out (row_rdata[r][column*TileWidth+:TileWidth])
          );
        end else begin : g_macro_256x128
          fakeram_256x128 u_macro (
              .clk    (clk),
              .ce_in  (row_ce[r]),
              .we_in  (we),
              .addr_in(tile_addr),
              .wd_in  (wide_wdata[column*TileWidth+:TileWidth]),
              .rd_out (row_rdata[r][column*TileWidth+:TileWidth])
          );
        end
      end
    end
  end

endmodule
