module mrb_tblver_select
  import mrb_pkg::*;
#(
    parameter mrb_cfg_t Cfg = MrbDefaultCfg,
    localparam int unsigned NumTables = Cfg.num_tables,
    localparam int unsigned EntryWidth = $clog2(Cfg.count_entries)
) (
    input  version_t                  table_version[NumTables],
    input  version_t                  table_retired[NumTables],
    input  logic     [EntryWidth-1:0] table_current[NumTables],
    input  table_t                    snap_table,
    output version_t                  snap_version,
    output logic     [EntryWidth-1:0] snap_current,
    input  table_t                    info_table,
    output version_t                  info_version,
    output version_t                  info_retired,
    input  table_t   [  NumPorts-1:0] mark_table,
    output version_t [  NumPorts-1:0] mark_version
);

  typedef logic [NumTables-1:0] table_mask_t;
  typedef logic [2*$bits(version_t)-1:0] info_word_t;
  typedef logic [$bits(version_t)+$bits(count_idx_t)-1:0] snap_word_t;

  function automatic table_mask_t table_bit(input table_t table_id);
    table_mask_t mask;
    mask = '0;
    mask[table_id] = 1'b1;
    return mask;
  endfunction

  table_mask_t                 snap_select;
  table_mask_t                 info_select;
  table_mask_t [ NumPorts-1:0] mark_select;
  snap_word_t  [NumTables-1:0] snap_words;
  snap_word_t                  snap_word;
  info_word_t  [NumTables-1:0] info_words;
  info_word_t                  info_word;

  // The table reads are one-hot AND-OR selects rather than index muxes. Each
  // decoded select then drives one bit slice, where a binary mux tree has its
  // low table bit driving every leaf of every field. Every bit is a reduction
  // over its column, because an OR accumulated across the loop maps to a
  // chain 64 gates deep.
  assign snap_select = table_bit(snap_table);
  assign info_select = table_bit(info_table);

  for (genvar p = 0; p < NumPorts; p++) begin : g_mark
    assign mark_select[p] = table_bit(mark_table[p]);
  end

  always_comb begin
    for (int t = 0; t < NumTables; t++) begin
      snap_words[t] = {table_version[t], count_idx_t'(table_current[t])};
      info_words[t] = {table_version[t], table_retired[t]};
    end
  end

  // snapshot port
  for (genvar b = 0; b < $bits(snap_word_t); b++) begin : g_snap_bit
    table_mask_t column;

    always_comb begin
      for (int t = 0; t < NumTables; t++) column[t] = snap_words[t][b];
    end

    assign snap_word[b] = |(column & snap_select);
  end

  assign snap_version = snap_word[$bits(snap_word_t)-1-:$bits(version_t)];
  assign snap_current = EntryWidth'(snap_word[$bits(count_idx_t)-1:0]);

  // register port
  for (genvar b = 0; b < $bits(info_word_t); b++) begin : g_info_bit
    table_mask_t column;

    always_comb begin
      for (int t = 0; t < NumTables; t++) column[t] = info_words[t][b];
    end

    assign info_word[b] = |(column & info_select);
  end

  assign {info_version, info_retired} = info_word;

  // watermark ports of the cache
  for (genvar b = 0; b < $bits(version_t); b++) begin : g_mark_bit
    table_mask_t column;

    always_comb begin
      for (int t = 0; t < NumTables; t++) column[t] = table_retired[t][b];
    end

    for (genvar p = 0; p < NumPorts; p++) begin : g_port
      assign mark_version[p][b] = |(column & mark_select[p]);
    end
  end

`ifndef SYNTHESIS
  // a queue that holds a rejected job may name an absent table, so mrb_tblver checks the range
  // only where a snapshot is taken
  mrb_tblver_select_snap_onehot :
  assert final ($onehot0(snap_select));
`endif

endmodule
