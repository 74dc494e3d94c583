module mrb_layout_rams #(
    localparam int unsigned ShallowDepth = 128,
    localparam int unsigned ShallowWidth = 64,
    localparam int unsigned DeepDepth = 256,
    localparam int unsigned DeepWidth = 32,
    localparam int unsigned File32Width = 138,
    localparam int unsigned File64Width = 72,
    localparam int unsigned File128Width = 40
) (
    input  logic                            clk,
    input  logic                            shallow_enable,
    input  logic                            shallow_write,
    input  logic [$clog2(ShallowDepth)-1:0] shallow_addr,
    input  logic [        ShallowWidth-1:0] shallow_wdata,
    output logic [        ShallowWidth-1:0] shallow_rdata,
    input  logic                            deep_enable,
    input  logic                            deep_write,
    input  logic [   $clog2(DeepDepth)-1:0] deep_addr,
    input  logic [           DeepWidth-1:0] deep_wdata,
    output logic [           DeepWidth-1:0] deep_rdata,
    input  logic                            file32_read,
    input  logic [                     4:0] file32_read_addr,
    output logic [         File32Width-1:0] file32_rdata,
    input  logic                            file32_write,
    input  logic [                     4:0] file32_write_addr,
    input  logic [         File32Width-1:0] file32_wdata,
    input  logic                            file64_read,
    input  logic [                     5:0] file64_read_addr,
    output logic [         File64Width-1:0] file64_rdata,
    input  logic                            file64_write,
    input  logic [                     5:0] file64_write_addr,
    input  logic [         File64Width-1:0] file64_wdata,
    input  logic                            file128_read,
    input  logic [                     6:0] file128_read_addr,
    output logic [        File128Width-1:0] file128_rdata,
    input  logic                            file128_write,
    input  logic [                     6:0] file128_write_addr,
    input  logic [        File128Width-1:0] file128_wdata
);

  // single port arrays, one on fakeram7_128x64 and one on fakeram7_256x256
  mrb_ram_sp #(
      .Width(ShallowWidth),
      .Depth(ShallowDepth)
  ) u_shallow (
      .clk   (clk),
      .enable(shallow_enable),
      .write (shallow_write),
      .addr  (shallow_addr),
      .wdata (shallow_wdata),
      .rdata (shallow_rdata)
  );

  mrb_ram_sp #(
      .Width(DeepWidth),
      .Depth(DeepDepth)
  ) u_deep (
      .clk   (clk),
      .enable(deep_enable),
      .write (deep_write),
      .addr  (deep_addr),
      .wdata (deep_wdata),
      .rdata (deep_rdata)
  );

  // one read and one write port, on each fakeregfile depth
  mrb_ram_1r1w #(
      .Width(File32Width),
      .Depth(32)
  ) u_file32 (
      .clk         (clk),
      .read_enable (file32_read),
      .read_addr   (file32_read_addr),
      .rdata       (file32_rdata),
      .write_enable(file32_write),
      .write_addr  (file32_write_addr),
      .wdata       (file32_wdata)
  );

  mrb_ram_1r1w #(
      .Width(File64Width),
      .Depth(64)
  ) u_file64 (
      .clk         (clk),
      .read_enable (file64_read),
      .read_addr   (file64_read_addr),
      .rdata       (file64_rdata),
      .write_enable(file64_write),
      .write_addr  (file64_write_addr),
      .wdata       (file64_wdata)
  );

  mrb_ram_1r1w #(
      .Width(File128Width),
      .Depth(128)
  ) u_file128 (
      .clk         (clk),
      .read_enable (file128_read),
      .read_addr   (file128_read_addr),
      .rdata       (file128_rdata),
      .write_enable(file128_write),
      .write_addr  (file128_write_addr),
      .wdata       (file128_wdata)
  );

endmodule
