module mrb_pool_in_fifo #(
    parameter type T = logic,
    parameter int unsigned Depth = 16,
    parameter bit PushNeverWaits = 1'b0,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  T                      push_data,
    input  logic                  push_valid,
    output logic                  push_ready,
    output T                      pop_data,
    output logic                  pop_valid,
    input  logic                  pop_ready,
    output logic [CountWidth-1:0] count
);

  localparam int unsigned Width = $bits(T);
  localparam int unsigned PtrWidth = $clog2(Depth);
  localparam int unsigned HeadDepth = 4;
  localparam int unsigned HeadCountWidth = $clog2(HeadDepth + 1);

  logic [      PtrWidth-1:0] read_ptr_q;
  logic [      PtrWidth-1:0] write_ptr_q;
  logic [    CountWidth-1:0] stored_q;
  logic [    CountWidth-1:0] count_q;
  logic                      reading_q;
  logic                      push;
  logic                      pop;
  logic                      read;
  logic [         Width-1:0] read_data;
  logic [HeadCountWidth-1:0] head_count;

  assign push_ready = count_q != CountWidth'(Depth);
  assign push = push_valid && push_ready;
  assign pop = pop_valid && pop_ready;
  assign count = count_q;

  // Keep the head buffer topped up, counting the read in flight. The read
  // leaves the pop out and the head holds more entries instead, so the RAM
  // enable does not wait on the consumer's ready.
  assign read = stored_q != '0 &&
      HeadCountWidth'(head_count) + HeadCountWidth'(reading_q) < HeadCountWidth'(HeadDepth);

  function automatic logic [PtrWidth-1:0] next_ptr(input logic [PtrWidth-1:0] ptr);
    return ptr == PtrWidth'(Depth - 1) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ptr_q  <= '0;
      write_ptr_q <= '0;
      stored_q    <= '0;
      count_q     <= '0;
      reading_q   <= 1'b0;
    end else begin
      if (push) write_ptr_q <= next_ptr(write_ptr_q);
      if (read) read_ptr_q <= next_ptr(read_ptr_q);
      stored_q  <= stored_q + CountWidth'(push) - CountWidth'(read);
      count_q   <= count_q + CountWidth'(push) - CountWidth'(pop);
      reading_q <= read;
    end
  end

  mrb_ram_1r1w #(
      .Width(Width),
      .Depth(Depth)
  ) u_ram (
      .clk         (clk),
      .read_enable (read),
      .read_addr   (read_ptr_q),
      .rdata       (read_data),
      .write_enable(push),
      .write_addr  (write_ptr_q),
      .wdata       (push_data)
  );

  mrb_fifo #(
      .T             (T),
      .Depth         (HeadDepth),
      .PushNeverWaits(1'b1)
  ) u_head (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_data (T'(read_data)),
      .push_valid(reading_q),
      .push_ready(),
      .pop_data  (pop_data),
      .pop_valid (pop_valid),
      .pop_ready (pop_ready),
      .count     (head_count)
  );

`ifndef SYNTHESIS
  mrb_pool_in_fifo_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_q == stored_q + CountWidth'(head_count) + CountWidth'(reading_q));
  mrb_pool_in_fifo_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) !PushNeverWaits || !push_valid || push_ready);
`endif

endmodule
