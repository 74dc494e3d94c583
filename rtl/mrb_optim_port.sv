module mrb_optim_port
  import mrb_pkg::*;
  import mrb_optim_pkg::*;
#(
    parameter mrb_cfg_t Cfg = MrbTrainCfg,
    localparam int unsigned RowBlocks = opt_row_ring_blocks(Cfg.optim_beats),
    localparam int unsigned RowCountWidth = $clog2(RowBlocks + 1),
    localparam int unsigned OutDepth = 2 * MaxRowBeats,
    localparam int unsigned OutCountWidth = $clog2(OutDepth + 1)
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            alloc_valid,
    input  opt_ticket_t                     alloc_ticket,
    input  addr_t                           alloc_row_addr,
    input  addr_t                           alloc_state_addr,
    input  beat_count_t                     alloc_row_beats,
    input  logic                            alloc_adagrad,
    input  logic                            read_push,
    input  opt_ticket_t                     read_ticket,
    output logic                            read_valid,
    output opt_read_t                       read,
    input  logic                            read_ready,
    input  logic                            beat_valid,
    input  opt_beat_t                       beat,
    output logic                            row_in_valid,
    output opt_ticket_t                     row_in_ticket,
    output logic                            row_in_error,
    output logic                            state_in_valid,
    output opt_ticket_t                     state_in_ticket,
    output fp32_t                           state_in_word,
    output logic                            state_in_error,
    output logic                            block_take,
    output logic                            block_free,
    output logic        [RowCountWidth-1:0] free_blocks,
    input  logic                            row_read_enable,
    input  opt_ticket_t                     row_read_ticket,
    input  beat_idx_t                       row_read_beat,
    input  logic                            row_read_free,
    output data_t                           row_rdata,
    output logic        [OutCountWidth-1:0] out_room,
    input  logic                            out_reserve_valid,
    input  beat_count_t                     out_reserve_beats,
    input  logic                            out_push_valid,
    input  write_beat_t                     out_push,
    input  logic                            job_push_valid,
    input  opt_ticket_t                     job_ticket,
    input  fp32_t                           job_state,
    output logic                            row_run_valid,
    output write_run_t                      row_run,
    input  logic                            row_run_ready,
    output logic                            row_beat_valid,
    output write_beat_t                     row_beat,
    input  logic                            row_beat_ready,
    output logic                            state_run_valid,
    output write_run_t                      state_run,
    input  logic                            state_run_ready,
    output logic                            state_beat_valid,
    output write_beat_t                     state_beat,
    input  logic                            state_beat_ready
);

  localparam int unsigned NumTickets = Cfg.optim_rows;
  localparam int unsigned OutPtrWidth = $clog2(OutDepth);
  localparam int unsigned StateJobs = 8;

  localparam int unsigned BlockWidth = $clog2(RowBlocks);
  localparam int unsigned TableSlotWidth = $clog2(OptMaxRowBlocks);
  localparam int unsigned OffsetWidth = $clog2(OptBlockBeats);

  typedef logic [BlockWidth-1:0] block_t;
  typedef logic [TableSlotWidth-1:0] slot_idx_t;
  typedef logic [OutPtrWidth-1:0] out_ptr_t;
  typedef logic [OutCountWidth-1:0] out_count_t;

  typedef struct packed {
    addr_t row_addr;
    addr_t state_addr;
  } addrs_t;

  typedef struct packed {
    opt_ticket_t ticket;
    fp32_t       state;
  } job_t;

  typedef struct packed {
    addr_t       addr;
    logic [3:0]  word;
    opt_ticket_t ticket;
    fp32_t       state;
  } state_job_t;

  typedef enum logic [1:0] {
    ReadIdle,
    ReadTake,
    ReadRow,
    ReadState
  } read_state_e;

  typedef enum logic [1:0] {
    WriteIdle,
    WriteFetch,
    WriteRun
  } write_state_e;

  // per ticket of this port
  beat_count_t row_beats_q[NumTickets];
  logic [NumTickets-1:0] adagrad_q;
  logic [NumTickets-1:0] row_error_q;
  logic [3:0] state_word_q[NumTickets];

  // reads, in lock order: the row, then the state word
  opt_ticket_t read_queue_head;
  logic read_queue_valid;
  logic read_queue_pop;
  read_state_e read_state_q;
  opt_ticket_t read_ticket_q;

  // addresses, one copy for reads and one for writes
  addrs_t alloc_addrs;
  addrs_t read_addrs;
  addrs_t write_addrs;
  logic read_addr_enable;
  logic write_addr_enable;
  opt_ticket_t write_addr_ticket;

  assign alloc_addrs = '{row_addr: alloc_row_addr, state_addr: alloc_state_addr};

  mrb_ram_1r1w #(
      .Width($bits(addrs_t)),
      .Depth(NumTickets)
  ) u_read_addrs (
      .clk         (clk),
      .read_enable (read_addr_enable),
      .read_addr   (read_queue_head),
      .rdata       (read_addrs),
      .write_enable(alloc_valid),
      .write_addr  (alloc_ticket),
      .wdata       (alloc_addrs)
  );

  mrb_ram_1r1w #(
      .Width($bits(addrs_t)),
      .Depth(NumTickets)
  ) u_write_addrs (
      .clk         (clk),
      .read_enable (write_addr_enable),
      .read_addr   (write_addr_ticket),
      .rdata       (write_addrs),
      .write_enable(alloc_valid),
      .write_addr  (alloc_ticket),
      .wdata       (alloc_addrs)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adagrad_q   <= '0;
      row_error_q <= '0;
      for (int t = 0; t < NumTickets; t++) begin
        row_beats_q[t]  <= '0;
        state_word_q[t] <= '0;
      end
    end else begin
      if (beat_valid && !beat.tag[OptTagWidth-1] && beat.error) begin
        row_error_q[opt_ticket_t'(beat.tag)] <= 1'b1;
      end
      if (alloc_valid) begin
        row_beats_q[alloc_ticket]  <= alloc_row_beats;
        adagrad_q[alloc_ticket]    <= alloc_adagrad;
        state_word_q[alloc_ticket] <= alloc_state_addr[5:2];
        row_error_q[alloc_ticket]  <= 1'b0;
      end
    end
  end

  mrb_fifo #(
      .T             (opt_ticket_t),
      .Depth         (NumTickets),
      .PushNeverWaits(1'b1)
  ) u_read_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_data (read_ticket),
      .push_valid(read_push),
      .push_ready(),
      .pop_data  (read_queue_head),
      .pop_valid (read_queue_valid),
      .pop_ready (read_queue_pop),
      .count     ()
  );

  assign read_addr_enable = read_state_q == ReadIdle && read_queue_valid;
  assign read_queue_pop = read_addr_enable;

  always_comb begin
    read_valid = read_state_q == ReadRow || read_state_q == ReadState;
    read = '0;
    if (read_state_q == ReadRow) begin
      read.addr  = read_addrs.row_addr;
      read.beats = row_beats_q[read_ticket_q];
      read.tag   = {1'b0, read_ticket_q};
    end else begin
      read.addr  = {read_addrs.state_addr[AddrWidth-1:6], 6'h0};
      read.beats = beat_count_t'(1);
      read.tag   = {1'b1, read_ticket_q};
    end
  end

  // the row's blocks are taken one a cycle before its read is sent
  slot_idx_t take_slot_q;
  slot_idx_t take_last;
  block_t take_block;

  assign take_last = slot_idx_t'((row_beats_q[read_ticket_q] - 1'b1) >> OffsetWidth);
  assign block_take = read_state_q == ReadTake;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_state_q  <= ReadIdle;
      read_ticket_q <= '0;
      take_slot_q   <= '0;
    end else begin
      case (read_state_q)
        ReadIdle: begin
          if (read_queue_valid) begin
            read_state_q  <= ReadTake;
            read_ticket_q <= read_queue_head;
            take_slot_q   <= '0;
          end
        end
        ReadTake: begin
          take_slot_q <= take_slot_q + 1'b1;
          if (take_slot_q == take_last) read_state_q <= ReadRow;
        end
        ReadRow: begin
          if (read_ready) read_state_q <= adagrad_q[read_ticket_q] ? ReadState : ReadIdle;
        end
        default: begin
          if (read_ready) read_state_q <= ReadIdle;
        end
      endcase
    end
  end

  // row ring: a free list, and the block table of each ticket in one copy per reader
  opt_ticket_t beat_ticket;
  logic beat_row;
  logic issue_valid_q;
  logic [OffsetWidth-1:0] issue_offset_q;
  logic issue_free_q;
  block_t read_block;
  block_t write_block;

  assign block_free = issue_valid_q && issue_free_q;
  assign beat_ticket = opt_ticket_t'(beat.tag);
  assign beat_row = beat_valid && !beat.tag[OptTagWidth-1];

  mrb_optim_free #(
      .Count(RowBlocks)
  ) u_free (
      .clk       (clk),
      .rst_n     (rst_n),
      .take      (block_take),
      .take_index(take_block),
      .give      (block_free),
      .give_index(read_block),
      .free      (free_blocks)
  );

  mrb_ram_1r1w #(
      .Width(BlockWidth),
      .Depth(NumTickets * OptMaxRowBlocks)
  ) u_write_table (
      .clk         (clk),
      .read_enable (beat_row),
      .read_addr   ({beat_ticket, beat.beat[OffsetWidth+:TableSlotWidth]}),
      .rdata       (write_block),
      .write_enable(block_take),
      .write_addr  ({read_ticket_q, take_slot_q}),
      .wdata       (take_block)
  );

  mrb_ram_1r1w #(
      .Width(BlockWidth),
      .Depth(NumTickets * OptMaxRowBlocks)
  ) u_read_table (
      .clk         (clk),
      .read_enable (row_read_enable),
      .read_addr   ({row_read_ticket, row_read_beat[OffsetWidth+:TableSlotWidth]}),
      .rdata       (read_block),
      .write_enable(block_take),
      .write_addr  ({read_ticket_q, take_slot_q}),
      .wdata       (take_block)
  );

  // returned beats are written a cycle later, once their block is read
  logic write_valid_q;
  logic [OffsetWidth-1:0] write_offset_q;
  data_t write_data_q;
  logic row_last_q;
  opt_ticket_t row_ticket_q;
  logic row_error_seen_q;

  mrb_ram_1r1w #(
      .Width(DataWidth),
      .Depth(RowBlocks * OptBlockBeats)
  ) u_rows (
      .clk         (clk),
      .read_enable (issue_valid_q),
      .read_addr   ({read_block, issue_offset_q}),
      .rdata       (row_rdata),
      .write_enable(write_valid_q),
      .write_addr  ({write_block, write_offset_q}),
      .wdata       (write_data_q)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_valid_q    <= 1'b0;
      issue_free_q     <= 1'b0;
      write_valid_q    <= 1'b0;
      row_last_q       <= 1'b0;
      row_ticket_q     <= '0;
      row_error_seen_q <= 1'b0;
    end else begin
      issue_valid_q    <= row_read_enable;
      issue_free_q     <= row_read_enable && row_read_free;
      write_valid_q    <= beat_row;
      row_last_q       <= beat_row && beat.last;
      row_ticket_q     <= beat_ticket;
      row_error_seen_q <= row_error_q[beat_ticket] || beat.error;
    end
  end

  always_ff @(posedge clk) begin
    if (row_read_enable) issue_offset_q <= row_read_beat[OffsetWidth-1:0];
    if (beat_row) begin
      write_offset_q <= beat.beat[OffsetWidth-1:0];
      write_data_q   <= beat.data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_in_valid    <= 1'b0;
      row_in_ticket   <= '0;
      row_in_error    <= 1'b0;
      state_in_valid  <= 1'b0;
      state_in_ticket <= '0;
      state_in_word   <= '0;
      state_in_error  <= 1'b0;
    end else begin
      row_in_valid    <= row_last_q;
      row_in_ticket   <= row_ticket_q;
      row_in_error    <= row_error_seen_q;
      state_in_valid  <= beat_valid && beat.tag[OptTagWidth-1];
      state_in_ticket <= beat_ticket;
      state_in_word   <= beat.data[32*state_word_q[beat_ticket]+:32];
      state_in_error  <= beat.error;
    end
  end

  // output beats, reserved whole rows at a time before they are computed
  out_ptr_t out_write_q;
  out_ptr_t out_read_q;
  out_count_t out_stored_q;
  out_count_t out_reserved_q;
  logic out_read;
  logic out_inflight_q;
  write_beat_t out_rdata;
  write_beat_t out_buffer_q[2];
  logic out_buffer_head_q;
  logic [1:0] out_buffer_count_q;
  logic out_pop;

  assign out_room = out_count_t'(OutDepth) - out_reserved_q;
  assign out_read = out_stored_q != '0 &&
      2'(out_buffer_count_q) + 2'(out_inflight_q) - 2'(out_pop) < 2'd2;

  mrb_ram_1r1w #(
      .Width($bits(write_beat_t)),
      .Depth(OutDepth)
  ) u_out (
      .clk         (clk),
      .read_enable (out_read),
      .read_addr   (out_read_q),
      .rdata       (out_rdata),
      .write_enable(out_push_valid),
      .write_addr  (out_write_q),
      .wdata       (out_push)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_write_q        <= '0;
      out_read_q         <= '0;
      out_stored_q       <= '0;
      out_reserved_q     <= '0;
      out_inflight_q     <= 1'b0;
      out_buffer_head_q  <= 1'b0;
      out_buffer_count_q <= '0;
    end else begin
      if (out_push_valid) out_write_q <= out_write_q + 1'b1;
      if (out_read) out_read_q <= out_read_q + 1'b1;
      out_stored_q <= out_stored_q + out_count_t'(out_push_valid) - out_count_t'(out_read);
      out_reserved_q <= out_reserved_q +
          (out_reserve_valid ? out_count_t'(out_reserve_beats) : '0) - out_count_t'(out_pop);
      out_inflight_q <= out_read;
      if (out_pop) out_buffer_head_q <= !out_buffer_head_q;
      out_buffer_count_q <= out_buffer_count_q + 2'(out_inflight_q) - 2'(out_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (out_inflight_q) begin
      out_buffer_q[out_buffer_head_q^out_buffer_count_q[0]] <= out_rdata;
    end
  end

  // row writes: the run, then its beats from the output buffer
  job_t job_in;
  job_t job_head;
  logic job_valid;
  logic job_pop;
  write_state_e write_state_q;
  job_t write_job_q;
  logic [$clog2(OutDepth+1)-1:0] runs_open_q;
  logic state_push;
  state_job_t state_in;
  state_job_t state_head;
  logic state_valid;
  logic state_pop;
  logic state_room;
  logic state_beat_pending_q;

  assign job_in = '{ticket: job_ticket, state: job_state};

  mrb_fifo #(
      .T             (job_t),
      .Depth         (OutDepth),
      .PushNeverWaits(1'b1)
  ) u_jobs (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_data (job_in),
      .push_valid(job_push_valid),
      .push_ready(),
      .pop_data  (job_head),
      .pop_valid (job_valid),
      .pop_ready (job_pop),
      .count     ()
  );

  assign job_pop = write_state_q == WriteIdle && job_valid;
  assign write_addr_enable = job_pop;
  assign write_addr_ticket = job_head.ticket;

  assign row_run_valid = write_state_q == WriteRun && (!adagrad_q[write_job_q.ticket] || state_room);
  assign row_run = '{
          addr: write_addrs.row_addr,
          beats: row_beats_q[write_job_q.ticket],
          tag: write_tag_t'(write_job_q.ticket)
      };
  assign state_push = row_run_valid && row_run_ready && adagrad_q[write_job_q.ticket];

  assign out_pop = row_beat_valid && row_beat_ready;
  assign row_beat_valid = runs_open_q != '0 && out_buffer_count_q != '0;
  assign row_beat = out_buffer_q[out_buffer_head_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_state_q <= WriteIdle;
      write_job_q   <= '0;
      runs_open_q   <= '0;
    end else begin
      case (write_state_q)
        WriteIdle: begin
          if (job_valid) begin
            write_state_q <= WriteFetch;
            write_job_q   <= job_head;
          end
        end
        WriteFetch: write_state_q <= WriteRun;
        default: begin
          if (row_run_valid && row_run_ready) write_state_q <= WriteIdle;
        end
      endcase
      runs_open_q <= runs_open_q + $bits(runs_open_q)'(row_run_valid && row_run_ready) -
          $bits(runs_open_q)'(out_pop && row_beat.last);
    end
  end

  // state writes: one beat carrying the new word
  assign state_in = '{
          addr: {write_addrs.state_addr[AddrWidth-1:6], 6'h0},
          word: write_addrs.state_addr[5:2],
          ticket: write_job_q.ticket,
          state: write_job_q.state
      };

  mrb_fifo #(
      .T    (state_job_t),
      .Depth(StateJobs)
  ) u_state_jobs (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_data (state_in),
      .push_valid(state_push),
      .push_ready(state_room),
      .pop_data  (state_head),
      .pop_valid (state_valid),
      .pop_ready (state_pop),
      .count     ()
  );

  assign state_run_valid = state_valid && !state_beat_pending_q;
  assign state_run = '{addr: state_head.addr, beats: beat_count_t'(1), tag: write_tag_t'(state_head.ticket)};
  assign state_beat_valid = state_beat_pending_q;
  assign state_pop = state_beat_valid && state_beat_ready;

  always_comb begin
    state_beat.data = '0;
    state_beat.data[32*state_head.word+:32] = state_head.state;
    state_beat.strb = '0;
    state_beat.strb[4*state_head.word+:4] = 4'hf;
    state_beat.last = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_beat_pending_q <= 1'b0;
    end else begin
      if (state_run_valid && state_run_ready) state_beat_pending_q <= 1'b1;
      if (state_pop) state_beat_pending_q <= 1'b0;
    end
  end

`ifndef SYNTHESIS
  mrb_optim_port_out_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_reserved_q <= out_count_t'(OutDepth) && out_stored_q <= out_reserved_q);
  mrb_optim_port_push_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_push_valid |-> out_stored_q < out_count_t'(OutDepth));
  mrb_optim_port_run_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_run_valid && !row_run_ready |=> row_run_valid && $stable(
      row_run
  ));
  mrb_optim_port_read_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_valid && !read_ready |=> read_valid && $stable(
      read
  ));
`endif

endmodule
