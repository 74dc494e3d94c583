module mrb_ram_1r1w #(
    parameter int unsigned Width = 64,
    parameter int unsigned Depth = 64,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic                 clk,
    input  logic                 read_enable,
    input  logic [AddrWidth-1:0] read_addr,
    output logic [    Width-1:0] rdata,
    input  logic                 write_enable,
    input  logic [AddrWidth-1:0] write_addr,
    input  logic [    Width-1:0] wdata
);

`ifdef SYNTHESIS
  localparam bit MacroBuild = 1'b1;
`elsif MRB_RAM_MACROS
  localparam bit MacroBuild = 1'b1;
`else
  localparam bit MacroBuild = 1'b0;
`endif
  localparam int unsigned FlopLimitBits = 4096;
  localparam bit UseMacro = MacroBuild && Width * Depth > FlopLimitBits;

  if (!UseMacro) begin : g_flops
    // one read and one write port, one cycle read latency, as the fakeregfile macros
    logic [Width-1:0] memory_q[Depth];

    always_ff @(posedge clk) begin
      if (write_enable) memory_q[write_addr] <= wdata;
      if (read_enable) rdata <= memory_q[read_addr];
    end
  end

  if (UseMacro) begin : g_macro
    // tile the array over fakeregfile macros, the smallest that holds a column
    localparam int unsigned TileDepth = Depth <= 32 ? 32 : Depth <= 64 ? 64 : 128;
    localparam int unsigned TileWidth = TileDepth == 32 ? 46 : 64;
    localparam int unsigned TileAddrWidth = $clog2(TileDepth);
    localparam int unsigned Rows = (Depth + TileDepth - 1) / TileDepth;
    localparam int unsigned Columns = (Width + TileWidth - 1) / TileWidth;
    localparam int unsigned PaddedWidth = Columns * TileWidth;
    localparam int unsigned RowWidth = Rows > 1 ? $clog2(Rows) : 1;

    typedef logic [TileAddrWidth-1:0] tile_addr_t;
    typedef logic [RowWidth-1:0] row_t;

    tile_addr_t read_tile_addr;
    tile_addr_t write_tile_addr;
    row_t read_row;
    row_t write_row;
    row_t read_row_q;
    logic [PaddedWidth-1:0] padded_wdata;
    logic [Rows-1:0][PaddedWidth-1:0] row_rdata;

    assign read_tile_addr  = tile_addr_t'(read_addr);
    assign write_tile_addr = tile_addr_t'(write_addr);
    assign padded_wdata    = PaddedWidth'(wdata);

    if (Rows > 1) begin : g_rows
      assign read_row  = row_t'(read_addr >> TileAddrWidth);
      assign write_row = row_t'(write_addr >> TileAddrWidth);
    end else begin : g_one_row
      assign read_row  = '0;
      assign write_row = '0;
    end

    // the row select follows the read that fills the macro outputs
    always_ff @(posedge clk) begin
      if (read_enable) read_row_q <= read_row;
    end

    assign rdata = Width'(row_rdata[read_row_q]);

    for (genvar row = 0; row < Rows; row++) begin : g_row
      logic read_here;
      logic write_here;

      assign read_here  = read_enable && read_row == row_t'(row);
      assign write_here = write_enable && write_row == row_t'(row);

      for (genvar column = 0; column < Columns; column++) begin : g_column
        logic [TileWidth-1:0] tile_rdata;
        logic [TileWidth-1:0] tile_wdata;

        assign tile_wdata = padded_wdata[column*TileWidth+:TileWidth];
        assign row_rdata[row][column*TileWidth+:TileWidth] = tile_rdata;

        if (TileDepth == 32) begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .ren_in   (read_here),
              .raddr_in (read_tile_addr),
              .rdata_out(tile_rdata),
              .wclk     (clk),
              .wen_in   (write_here),
              .waddr_in (write_tile_addr),
              .wdata_in (tile_wdata),
              .wmask_in ('1)
          );
        end else if (TileDepth == 64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .ren_in   (read_here),
              .raddr_in (read_tile_addr),
              .rdata_out(tile_rdata),
              .wclk     (clk),
              .wen_in   (write_here),
              .waddr_in (write_tile_addr),
              .wdata_in (tile_wdata),
              .wmask_in ('1)
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .ren_in   (read_here),
              .raddr_in (read_tile_addr),
              .rdata_out(tile_rdata),
              .wclk     (clk),
              .wen_in   (write_here),
              .waddr_in (write_tile_addr),
              .wdata_in (tile_wdata),
              .wmask_in ('1)
          );
        end
      end
    end
  end

`ifndef SYNTHESIS
  mrb_ram_1r1w_addr_known :
  assert property (@(posedge clk) read_enable |-> !$isunknown(read_addr));
  mrb_ram_1r1w_write_known :
  assert property (@(posedge clk) write_enable |-> !$isunknown(write_addr));
`endif

endmodule
