module mrb_ram_sp #(
    parameter int unsigned Width = 64,
    parameter int unsigned Depth = 256,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic                 clk,
    input  logic                 enable,
    input  logic                 write,
    input  logic [AddrWidth-1:0] addr,
    input  logic [    Width-1:0] wdata,
    output logic [    Width-1:0] rdata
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
    // single port, no write mask, one cycle read latency, as the fakeram macros
    logic [Width-1:0] memory_q[Depth];

    always_ff @(posedge clk) begin
      if (enable) begin
        if (write) begin
          memory_q[addr] <= wdata;
        end else begin
          rdata <= memory_q[addr];
        end
      end
    end
  end

  if (UseMacro) begin : g_macro
    // tile the array over fakeram7 macros, 128x64 for shallow arrays and 256x256 otherwise
    localparam int unsigned TileDepth = Depth <= 128 ? 128 : 256;
    localparam int unsigned TileWidth = TileDepth == 128 ? 64 : 256;
    localparam int unsigned TileAddrWidth = $clog2(TileDepth);
    localparam int unsigned Rows = (Depth + TileDepth - 1) / TileDepth;
    localparam int unsigned Columns = (Width + TileWidth - 1) / TileWidth;
    localparam int unsigned PaddedWidth = Columns * TileWidth;
    localparam int unsigned RowWidth = Rows > 1 ? $clog2(Rows) : 1;

    typedef logic [TileAddrWidth-1:0] tile_addr_t;
    typedef logic [RowWidth-1:0] row_t;

    tile_addr_t tile_addr;
    row_t row_select;
    row_t read_row_q;
    logic [PaddedWidth-1:0] padded_wdata;
    logic [Rows-1:0][PaddedWidth-1:0] row_rdata;

    assign tile_addr    = tile_addr_t'(addr);
    assign padded_wdata = PaddedWidth'(wdata);

    if (Rows > 1) begin : g_rows
      assign row_select = row_t'(addr >> TileAddrWidth);
    end else begin : g_one_row
      assign row_select = '0;
    end

    // the row select follows the read that fills the macro outputs
    always_ff @(posedge clk) begin
      if (enable && !write) read_row_q <= row_select;
    end

    assign rdata = Width'(row_rdata[read_row_q]);

    for (genvar row = 0; row < Rows; row++) begin : g_row
      logic here;

      assign here = enable && row_select == row_t'(row);

      for (genvar column = 0; column < Columns; column++) begin : g_column
        logic [TileWidth-1:0] tile_rdata;
        logic [TileWidth-1:0] tile_wdata;

        assign tile_wdata = padded_wdata[column*TileWidth+:TileWidth];
        assign row_rdata[row][column*TileWidth+:TileWidth] = tile_rdata;

        if (TileDepth == 128) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk),
              .ce_in  (here),
              .we_in  (write),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (here),
              .we_in  (write),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end
      end
    end
  end

`ifndef SYNTHESIS
  mrb_ram_sp_addr_known :
  assert property (@(posedge clk) enable |-> !$isunknown({write, addr}));
  mrb_ram_sp_addr_range :
  assert property (@(posedge clk) enable |-> 32'(addr) < Depth);
`endif

endmodule
