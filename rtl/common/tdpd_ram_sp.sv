// =============================================================================
// tdpd_ram_sp.sv : single-port RAM wrapper
// =============================================================================

// Inputs are sampled on the rising edge. rdata holds the word of a read in the
// cycle after it and is undefined after a write or an idle cycle.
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

  localparam int unsigned MacroBits = 4096;

`ifdef TDPD_ASAP7_MACROS
  localparam bit MacroLibrary = 1'b1;
`else
  localparam bit MacroLibrary = 1'b0;
`endif

  // arrays of 4,096 bits or fewer stay in flops
  localparam bit UseMacro = MacroLibrary && (Depth * Width > MacroBits);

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

  end else if (Depth <= 64 && Width <= 128) begin : g_regfile_64x64
    // shallow narrow arrays on 64 x 64 register files, used as one port
    localparam int unsigned TileWidth = 64;
    localparam int unsigned Columns = (Width + TileWidth - 1) / TileWidth;
    localparam int unsigned BusWidth = Columns * TileWidth;

    logic [BusWidth-1:0] wide_wdata;
    logic [BusWidth-1:0] wide_rdata;
    logic [         5:0] tile_addr;

    assign wide_wdata = BusWidth'(wdata);
    assign tile_addr  = 6'(addr);
    assign rdata      = wide_rdata[Width-1:0];

    for (genvar column = 0; column < Columns; column++) begin : g_column
      fakeregfile_64x64 u_macro (
          .rclk     (clk),
          .wclk     (clk),
          .ren_in   (ce && !we),
          .wen_in   (ce && we),
          .raddr_in (tile_addr),
          .waddr_in (tile_addr),
          .wdata_in (wide_wdata[column*TileWidth+:TileWidth]),
          .wmask_in ('1),
          .rdata_out(wide_rdata[column*TileWidth+:TileWidth])
      );
    end

  end else if (Depth <= 64) begin : g_macro_64x256
    // shallow arrays on 64 x 256 macros
    localparam int unsigned TileWidth = 256;
    localparam int unsigned Columns = (Width + TileWidth - 1) / TileWidth;
    localparam int unsigned BusWidth = Columns * TileWidth;

    logic [BusWidth-1:0] wide_wdata;
    logic [BusWidth-1:0] wide_rdata;
    logic [         5:0] tile_addr;

    assign wide_wdata = BusWidth'(wdata);
    assign tile_addr  = 6'(addr);
    assign rdata      = wide_rdata[Width-1:0];

    if (BusWidth > Width) begin : g_spare
      logic unused;
      assign unused = ^wide_rdata[BusWidth-1:Width];
    end

    for (genvar column = 0; column < Columns; column++) begin : g_column
      fakeram7_64x256 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(tile_addr),
          .wd_in  (wide_wdata[column*TileWidth+:TileWidth]),
          .rd_out (wide_rdata[column*TileWidth+:TileWidth])
      );
    end

  end else if (Depth <= 128) begin : g_macro_128x64
    // arrays of up to 128 words on 128 x 64 macros
    localparam int unsigned TileWidth = 64;
    localparam int unsigned Columns = (Width + TileWidth - 1) / TileWidth;
    localparam int unsigned BusWidth = Columns * TileWidth;

    logic [BusWidth-1:0] wide_wdata;
    logic [BusWidth-1:0] wide_rdata;
    logic [         6:0] tile_addr;

    assign wide_wdata = BusWidth'(wdata);
    assign tile_addr  = 7'(addr);
    assign rdata      = wide_rdata[Width-1:0];

    if (BusWidth > Width) begin : g_spare
      logic unused;
      assign unused = ^wide_rdata[BusWidth-1:Width];
    end

    for (genvar column = 0; column < Columns; column++) begin : g_column
      fakeram7_128x64 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(tile_addr),
          .wd_in  (wide_wdata[column*TileWidth+:TileWidth]),
          .rd_out (wide_rdata[column*TileWidth+:TileWidth])
      );
    end

  end else if (Depth <= 256 && Width <= 32) begin : g_macro_256x32
    // narrow arrays of up to 256 words on 256 x 32 macros
    logic [31:0] wide_rdata;

    assign rdata = wide_rdata[Width-1:0];

    if (Width < 32) begin : g_spare
      logic unused;
      assign unused = ^wide_rdata[31:Width];
    end

    fakeram7_256x32 u_macro (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(8'(addr)),
        .wd_in  (32'(wdata)),
        .rd_out (wide_rdata)
    );

  end else begin : g_macro_256x128
    // deep arrays on 256 x 128 macros
    localparam int unsigned TileWidth = 128;
    localparam int unsigned TileDepth = 256;
    localparam int unsigned TileAddrWidth = 8;
    localparam int unsigned Columns = (Width + TileWidth - 1) / TileWidth;
    localparam int unsigned Rows = (Depth + TileDepth - 1) / TileDepth;
    localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned BusWidth = Columns * TileWidth;

    logic [     BusWidth-1:0] wide_wdata;
    logic [     BusWidth-1:0] row_rdata  [Rows];
    logic [     RowWidth-1:0] row;
    logic [     RowWidth-1:0] read_row_q;
    logic [TileAddrWidth-1:0] tile_addr;

    assign wide_wdata = BusWidth'(wdata);
    assign tile_addr  = addr[TileAddrWidth-1:0];

    if (Rows > 1) begin : g_row
      assign row = RowWidth'(addr >> TileAddrWidth);
    end else begin : g_one_row
      assign row = '0;
    end

    // row of the last read selects the output
    always_ff @(posedge clk) begin
      if (ce && !we) begin
        read_row_q <= row;
      end
    end

    assign rdata = row_rdata[read_row_q][Width-1:0];

    for (genvar r = 0; r < Rows; r++) begin : g_tile_row
      logic row_ce;

      assign row_ce = ce && (row == RowWidth'(r));

      for (genvar column = 0; column < Columns; column++) begin : g_column
        fakeram_256x128 u_macro (
            .clk    (clk),
            .ce_in  (row_ce),
            .we_in  (we),
            .addr_in(tile_addr),
            .wd_in  (wide_wdata[column*TileWidth+:TileWidth]),
            .rd_out (row_rdata[r][column*TileWidth+:TileWidth])
        );
      end
    end
  end

endmodule
