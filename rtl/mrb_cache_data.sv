module mrb_cache_data
  import mrb_pkg::*;
  import mrb_cache_pkg::*;
#(
    parameter mrb_cfg_t Cfg = MrbDefaultCfg,
    localparam int unsigned SetWidth = $clog2(Cfg.cache_sets),
    localparam int unsigned WayWidth = $clog2(Cfg.cache_ways)
) (
    input logic clk,
    input logic rst_n,
    input logic [NumPorts-1:0] write_valid,
    input logic [NumPorts-1:0][SetWidth-1:0] write_set,
    input logic [NumPorts-1:0][WayWidth-1:0] write_way,
    input logic [NumPorts-1:0] write_half,
    input data_t [NumPorts-1:0] write_data,
    input logic [NumPorts-1:0] read_valid,
    input logic [NumPorts-1:0][SetWidth-1:0] read_set,
    input logic [NumPorts-1:0][WayWidth-1:0] read_way,
    input logic [NumPorts-1:0] read_half,
    output logic [NumPorts-1:0] read_grant,
    output data_t [NumPorts-1:0] read_data
);

  // Victim choice keeps the two ports' fills off one RAM, so a fill beat
  // never waits and reads wait for the writes of their RAM.
  localparam int unsigned Banks = Cfg.cache_banks;
  localparam int unsigned BankWidth = $clog2(Banks);
  localparam int unsigned Groups = DataGroups;
  localparam int unsigned GroupWidth = $clog2(Groups);
  localparam int unsigned GroupWays = Cfg.cache_ways / Groups;
  localparam int unsigned GroupWayWidth = $clog2(GroupWays);
  localparam int unsigned BankSetWidth = SetWidth - BankWidth;
  localparam int unsigned RamDepth = (Cfg.cache_sets / Banks) * GroupWays * BeatsPerLine;
  localparam int unsigned RamAddrWidth = $clog2(RamDepth);

  typedef logic [RamAddrWidth-1:0] ram_addr_t;

  logic [NumPorts-1:0][BankWidth-1:0] read_bank;
  logic [NumPorts-1:0][GroupWidth-1:0] read_group;
  logic [NumPorts-1:0][GroupWidth-1:0] write_group;
  logic [NumPorts-1:0] read_blocked;
  logic read_conflict;
  logic priority_q;
  logic [NumPorts-1:0][BankWidth-1:0] s1_bank_q;
  logic [NumPorts-1:0][GroupWidth-1:0] s1_group_q;
  logic [Banks-1:0][Groups-1:0] ram_source;
  data_t [Banks-1:0][Groups-1:0] ram_wdata;
  logic [Banks-1:0][Groups-1:0] ram_enable;
  logic [Banks-1:0][Groups-1:0] ram_write;
  ram_addr_t [Banks-1:0][Groups-1:0] ram_addr;
  data_t [Banks-1:0][Groups-1:0] ram_rdata;

  function automatic ram_addr_t addr_of(input logic [BankSetWidth-1:0] bank_set,
                                        input logic [GroupWayWidth-1:0] group_way,
                                        input logic half);
    return {bank_set, group_way, half};
  endfunction

  function automatic logic [GroupWidth-1:0] group_of(input logic [WayWidth-1:0] way);
    return GroupWidth'(way >> (WayWidth - GroupWidth));
  endfunction

  // readers wait for fills and alternate on a clash
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      read_bank[p] = read_set[p][BankWidth-1:0];
      read_group[p] = group_of(read_way[p]);
      write_group[p] = group_of(write_way[p]);
    end
    for (int p = 0; p < NumPorts; p++) begin
      read_blocked[p] = 1'b0;
      for (int q = 0; q < NumPorts; q++) begin
        if (write_valid[q] && write_set[q][BankWidth-1:0] == read_bank[p] &&
            write_group[q] == read_group[p]) begin
          read_blocked[p] = 1'b1;
        end
      end
      read_grant[p] = read_valid[p] && !read_blocked[p];
    end
    read_conflict = read_grant[0] && read_grant[1] && read_bank[0] == read_bank[1] &&
        read_group[0] == read_group[1];
    if (read_conflict) begin
      if (priority_q) read_grant[0] = 1'b0;
      else read_grant[1] = 1'b0;
    end
  end

  always_comb begin
    ram_enable = '0;
    ram_write  = '0;
    ram_addr   = '0;
    ram_source = '0;
    for (int p = 0; p < NumPorts; p++) begin
      if (read_grant[p]) begin
        ram_enable[read_bank[p]][read_group[p]] = 1'b1;
        ram_addr[read_bank[p]][read_group[p]] = addr_of(
            read_set[p][SetWidth-1:BankWidth], read_way[p][GroupWayWidth-1:0], read_half[p]);
      end
    end
    for (int q = 0; q < NumPorts; q++) begin
      if (write_valid[q]) begin
        ram_enable[write_set[q][BankWidth-1:0]][write_group[q]] = 1'b1;
        ram_write[write_set[q][BankWidth-1:0]][write_group[q]] = 1'b1;
        ram_source[write_set[q][BankWidth-1:0]][write_group[q]] = 1'(q);
        ram_addr[write_set[q][BankWidth-1:0]][write_group[q]] = addr_of(
            write_set[q][SetWidth-1:BankWidth], write_way[q][GroupWayWidth-1:0], write_half[q]);
      end
    end
    for (int b = 0; b < Banks; b++) begin
      for (int g = 0; g < Groups; g++) ram_wdata[b][g] = write_data[ram_source[b][g]];
    end
  end

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    for (genvar g = 0; g < Groups; g++) begin : g_group
      mrb_ram_sp #(
          .Width(DataWidth),
          .Depth(RamDepth)
      ) u_ram (
          .clk   (clk),
          .enable(ram_enable[b][g]),
          .write (ram_write[b][g]),
          .addr  (ram_addr[b][g]),
          .wdata (ram_wdata[b][g]),
          .rdata (ram_rdata[b][g])
      );
    end
  end

  always_comb begin
    for (int p = 0; p < NumPorts; p++) read_data[p] = ram_rdata[s1_bank_q[p]][s1_group_q[p]];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      priority_q <= 1'b0;
      s1_bank_q  <= '0;
      s1_group_q <= '0;
    end else begin
      if (read_conflict) priority_q <= !priority_q;
      s1_bank_q  <= read_bank;
      s1_group_q <= read_group;
    end
  end

`ifndef SYNTHESIS
  mrb_cache_data_geometry :
  assert property (@(posedge clk) NumPorts == 2 && GroupWays * Groups == Cfg.cache_ways);
  mrb_cache_data_one_writer :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_valid[0] && write_valid[1] |->
      write_set[0][BankWidth-1:0] != write_set[1][BankWidth-1:0] || write_group[0] != write_group[1]);
`endif

endmodule
