module mrb_cache_tags
  import mrb_pkg::*;
  import mrb_cache_pkg::*;
#(
    parameter mrb_cfg_t Cfg = MrbDefaultCfg,
    localparam int unsigned SetWidth = $clog2(Cfg.cache_sets),
    localparam int unsigned WayWidth = $clog2(Cfg.cache_ways),
    localparam int unsigned BankSetWidth = $clog2(Cfg.cache_sets / Cfg.cache_banks)
) (
    input logic clk,
    input logic rst_n,
    input logic [TagClients-1:0] rd_valid,
    input logic [TagClients-1:0][SetWidth-1:0] rd_set,
    output logic [TagClients-1:0] rd_grant,
    output line_tag_t [TagClients-1:0][Cfg.cache_ways-1:0] rd_tag,
    output logic [TagClients-1:0][Cfg.cache_ways-1:0] rd_line_valid,
    input logic [Cfg.cache_banks-1:0] inval_valid,
    input logic [Cfg.cache_banks-1:0][BankSetWidth-1:0] inval_addr,
    output logic [Cfg.cache_banks-1:0] inval_grant,
    output line_tag_t [Cfg.cache_banks-1:0][Cfg.cache_ways-1:0] inval_tag,
    output logic [Cfg.cache_banks-1:0][Cfg.cache_ways-1:0] inval_line_valid,
    input logic [Cfg.cache_banks-1:0] block,
    output logic [Cfg.cache_banks-1:0] bank_free,
    input logic [DrainPorts-1:0] wr_valid,
    input logic [DrainPorts-1:0][SetWidth-1:0] wr_set,
    input logic [DrainPorts-1:0][WayWidth-1:0] wr_way,
    input line_tag_t [DrainPorts-1:0] wr_tag,
    input logic [DrainPorts-1:0] wr_line_valid,
    input logic [Cfg.cache_banks-1:0] clr_valid,
    input logic [Cfg.cache_banks-1:0][BankSetWidth-1:0] clr_addr,
    input logic [Cfg.cache_banks-1:0][Cfg.cache_ways-1:0] clr_ways
);

  localparam int unsigned Ways = Cfg.cache_ways;
  localparam int unsigned Banks = Cfg.cache_banks;
  localparam int unsigned BankWidth = $clog2(Banks);
  localparam int unsigned BankSets = Cfg.cache_sets / Banks;

  logic [Cfg.cache_sets-1:0][Ways-1:0] line_valid_q;
  logic [Banks-1:0] read_now;
  logic [Banks-1:0] read_last_q;
  logic [Banks-1:0][BankSetWidth-1:0] read_addr;
  logic [Banks-1:0][Ways-1:0][$bits(line_tag_t)-1:0] ram_rdata;
  logic [Banks-1:0][Ways-1:0] ram_write;
  logic [Banks-1:0][Ways-1:0][BankSetWidth-1:0] ram_write_addr;
  logic [Banks-1:0][Ways-1:0][$bits(line_tag_t)-1:0] ram_wdata;
  logic pipe_priority_q;
  logic pipe_conflict;

  // RAM pins
  logic [Banks-1:0][Ways-1:0] pin_enable_q;
  logic [Banks-1:0][Ways-1:0] pin_write_q;
  logic [Banks-1:0][Ways-1:0][BankSetWidth-1:0] pin_addr_q;
  logic [Banks-1:0][Ways-1:0][$bits(line_tag_t)-1:0] pin_wdata_q;

  // reads and writes in the pin cycle
  logic [TagClients-1:0][BankWidth-1:0] s0_bank_q;
  logic [Banks-1:0] s0_read_q;
  logic [Banks-1:0][BankSetWidth-1:0] s0_read_addr_q;
  logic [DrainPorts-1:0] s0_write_q;
  logic [DrainPorts-1:0][SetWidth-1:0] s0_write_set_q;
  logic [DrainPorts-1:0][WayWidth-1:0] s0_write_way_q;
  logic [DrainPorts-1:0] s0_write_valid_q;

  // read results
  logic [TagClients-1:0][BankWidth-1:0] s1_bank_q;
  logic [Banks-1:0][Ways-1:0] s1_valid_q;

  // bank arbitration, invalidation lanes first, pipes alternate on a clash
  assign pipe_conflict = rd_valid[0] && rd_valid[1] && rd_set[0][BankWidth-1:0] == rd_set[1][BankWidth-1:0];
  assign inval_grant = inval_valid & ~block;

  always_comb begin
    rd_grant = '0;
    for (int p = 0; p < NumPorts; p++) begin
      rd_grant[p] = rd_valid[p] && !block[rd_set[p][BankWidth-1:0]] &&
          !inval_grant[rd_set[p][BankWidth-1:0]];
    end
    if (pipe_conflict) begin
      if (pipe_priority_q) rd_grant[0] = 1'b0;
      else rd_grant[1] = 1'b0;
    end
  end

  always_comb begin
    read_now  = inval_grant;
    read_addr = inval_addr;
    for (int c = 0; c < TagClients; c++) begin
      if (rd_grant[c]) begin
        read_now[rd_set[c][BankWidth-1:0]]  = 1'b1;
        read_addr[rd_set[c][BankWidth-1:0]] = rd_set[c][SetWidth-1:BankWidth];
      end
    end
  end

  // Reads and writes reach the RAMs a cycle after their grant, from the pin
  // registers. A bank with a tag write pending grants no read, so it is free
  // for the write once its last read grant is a cycle old. The free mask is
  // taken from that register alone to keep the grants off the drain pick.
  assign bank_free = ~read_last_q;

  always_comb begin
    ram_write = '0;
    ram_write_addr = '0;
    ram_wdata = '0;
    for (int d = 0; d < DrainPorts; d++) begin
      if (wr_valid[d]) begin
        ram_write[wr_set[d][BankWidth-1:0]][wr_way[d]] = 1'b1;
        ram_write_addr[wr_set[d][BankWidth-1:0]][wr_way[d]] = wr_set[d][SetWidth-1:BankWidth];
        ram_wdata[wr_set[d][BankWidth-1:0]][wr_way[d]] = wr_tag[d];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pin_enable_q <= '0;
      pin_write_q  <= '0;
      pin_addr_q   <= '0;
    end else begin
      for (int b = 0; b < Banks; b++) begin
        for (int w = 0; w < Ways; w++) begin
          pin_enable_q[b][w] <= read_now[b] || ram_write[b][w];
          pin_write_q[b][w]  <= ram_write[b][w];
          pin_addr_q[b][w]   <= ram_write[b][w] ? ram_write_addr[b][w] : read_addr[b];
        end
      end
    end
  end

  // tag data are not reset
  always_ff @(posedge clk) begin
    for (int b = 0; b < Banks; b++) begin
      for (int w = 0; w < Ways; w++) begin
        if (ram_write[b][w]) pin_wdata_q[b][w] <= ram_wdata[b][w];
      end
    end
  end

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    for (genvar w = 0; w < Ways; w++) begin : g_way
      mrb_ram_sp #(
          .Width($bits(line_tag_t)),
          .Depth(BankSets)
      ) u_ram (
          .clk   (clk),
          .enable(pin_enable_q[b][w]),
          .write (pin_write_q[b][w]),
          .addr  (pin_addr_q[b][w]),
          .wdata (pin_wdata_q[b][w]),
          .rdata (ram_rdata[b][w])
      );
    end
  end

  // read results, two cycles after the grant
  always_comb begin
    for (int c = 0; c < TagClients; c++) begin
      rd_line_valid[c] = s1_valid_q[s1_bank_q[c]];
      for (int w = 0; w < Ways; w++) begin
        rd_tag[c][w] = line_tag_t'(ram_rdata[s1_bank_q[c]][w]);
      end
    end
    for (int b = 0; b < Banks; b++) begin
      inval_line_valid[b] = s1_valid_q[b];
      for (int w = 0; w < Ways; w++) inval_tag[b][w] = line_tag_t'(ram_rdata[b][w]);
    end
  end

  // The valid bits are taken in the pin cycle of the read, beside the RAM
  // read, and tag writes update them in their own pin cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s0_bank_q <= '0;
      s0_read_q <= '0;
      s0_read_addr_q <= '0;
      s0_write_q <= '0;
      s0_write_set_q <= '0;
      s0_write_way_q <= '0;
      s0_write_valid_q <= '0;
      s1_bank_q <= '0;
      s1_valid_q <= '0;
      read_last_q <= '0;
      pipe_priority_q <= 1'b0;
    end else begin
      read_last_q <= read_now;
      if (pipe_conflict) pipe_priority_q <= !pipe_priority_q;
      for (int c = 0; c < TagClients; c++) begin
        s0_bank_q[c] <= rd_set[c][BankWidth-1:0];
      end
      s0_read_q <= read_now;
      s0_read_addr_q <= read_addr;
      s0_write_q <= wr_valid;
      s0_write_set_q <= wr_set;
      s0_write_way_q <= wr_way;
      s0_write_valid_q <= wr_line_valid;
      s1_bank_q <= s0_bank_q;
      for (int b = 0; b < Banks; b++) begin
        s1_valid_q[b] <= line_valid_q[{s0_read_addr_q[b], BankWidth'(b)}];
      end
    end
  end

  // Valid bits live in flops so that reset clears them. A clear lands in the
  // cycle after its read, in which the bank takes no write, so a clear and a
  // write never meet on one line.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_valid_q <= '0;
    end else begin
      for (int b = 0; b < Banks; b++) begin
        for (int w = 0; w < Ways; w++) begin
          if (clr_valid[b] && clr_ways[b][w]) line_valid_q[{clr_addr[b], BankWidth'(b)}][w] <= 1'b0;
        end
      end
      for (int d = 0; d < DrainPorts; d++) begin
        if (s0_write_q[d]) line_valid_q[s0_write_set_q[d]][s0_write_way_q[d]] <= s0_write_valid_q[d];
      end
    end
  end

`ifndef SYNTHESIS
  for (genvar b = 0; b < Banks; b++) begin : g_check
    mrb_cache_tags_write_idle_bank :
    assert property (@(posedge clk) disable iff (!rst_n) (|ram_write[b]) |-> bank_free[b] && !read_now[b]);
    mrb_cache_tags_pending_blocks :
    assert property (@(posedge clk) disable iff (!rst_n) block[b] |-> !read_now[b]);
    mrb_cache_tags_pins_one_use :
    assert property (@(posedge clk) disable iff (!rst_n) (|pin_write_q[b]) |-> !s0_read_q[b]);
  end
  mrb_cache_tags_one_reader :
  assert property (@(posedge clk) disable iff (!rst_n) !(rd_grant[0] && rd_grant[1] && 
      rd_set[0]
  [BankWidth-1:0] == 
      rd_set[1]
  [BankWidth-1:0]));
  mrb_cache_tags_drain_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid[0] && wr_valid[1] |-> 
      wr_set[0]
  [BankWidth-1:0] != 
      wr_set[1]
  [BankWidth-1:0] || wr_way[0] != wr_way[1]);
  mrb_cache_tags_geometry :
  assert property (@(posedge clk) Cfg.cache_sets >= MaxRowLines && Cfg.cache_sets % Cfg.cache_banks == 0);
`endif

endmodule
