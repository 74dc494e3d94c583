module mrb_tblver_entries
  import mrb_pkg::*;
#(
    parameter mrb_cfg_t Cfg = MrbDefaultCfg,
    parameter int unsigned ReleaseLanes = 2,
    parameter int unsigned CountWidth = 12,
    localparam int unsigned NumEntries = Cfg.count_entries,
    localparam int unsigned EntryWidth = $clog2(NumEntries)
) (
    input  logic [  CountWidth-1:0]                 count           [NumEntries],
    input  logic [  NumEntries-1:0]                 superseded,
    input  logic [  NumEntries-1:0]                 free,
    input  logic [  NumEntries-1:0]                 dead,
    input  logic                                    take_valid,
    input  logic [  EntryWidth-1:0]                 take_idx,
    input  logic [ReleaseLanes-1:0]                 release_valid,
    input  logic [ReleaseLanes-1:0][EntryWidth-1:0] release_idx,
    input  logic [  EntryWidth-1:0]                 alloc_idx,
    input  logic                                    unlink_valid,
    input  logic [  EntryWidth-1:0]                 unlink_idx,
    output logic [  CountWidth-1:0]                 count_next      [NumEntries],
    output logic [  NumEntries-1:0]                 dies,
    output logic [  EntryWidth-1:0]                 alloc_keep_idx,
    output logic [  EntryWidth-1:0]                 alloc_next_idx,
    output logic                                    alloc_next_found,
    output logic [  EntryWidth-1:0]                 unlink_pick,
    output logic                                    unlink_any
);

  typedef logic [CountWidth-1:0] bag_total_t;
  typedef logic [EntryWidth-1:0] entry_t;
  typedef logic [NumEntries-1:0] entry_mask_t;

  function automatic entry_mask_t entry_bit(input entry_t entry);
    entry_mask_t mask;
    mask = '0;
    mask[entry] = 1'b1;
    return mask;
  endfunction

  entry_mask_t                    take_hits;
  entry_mask_t [ReleaseLanes-1:0] release_hits;
  entry_mask_t                    alloc_rest;
  entry_mask_t                    unlink_candidates;

  // count updates, decoded once per port
  assign take_hits = take_valid ? entry_bit(take_idx) : '0;

  for (genvar lane = 0; lane < ReleaseLanes; lane++) begin : g_release
    assign release_hits[lane] = release_valid[lane] ? entry_bit(release_idx[lane]) : '0;
  end

  always_comb begin
    for (int e = 0; e < NumEntries; e++) begin
      count_next[e] = count[e] + bag_total_t'(take_hits[e]);
      for (int lane = 0; lane < ReleaseLanes; lane++) begin
        count_next[e] = count_next[e] - bag_total_t'(release_hits[lane][e]);
      end
    end
  end

  // A superseded entry dies when its count reaches zero. The test is local
  // to the entry, so no release index is decoded twice.
  always_comb begin
    for (int e = 0; e < NumEntries; e++) begin
      dies[e] = superseded[e] && count[e] != '0 && count_next[e] == '0;
    end
  end

  // Both searches run on registered state and the allocation picks one at the
  // end, so the commit decision never feeds the 192-entry search.
  assign alloc_rest = free & ~entry_bit(alloc_idx);
  assign alloc_next_found = alloc_rest != '0;

  mrb_prio_enc #(
      .Width(NumEntries)
  ) u_keep_enc (
      .request    (free),
      .grant      (),
      .grant_index(alloc_keep_idx),
      .grant_valid(),
      .above      ()
  );

  mrb_prio_enc #(
      .Width(NumEntries)
  ) u_next_enc (
      .request    (alloc_rest),
      .grant      (),
      .grant_index(alloc_next_idx),
      .grant_valid(),
      .above      ()
  );

  // unlink the lowest dead entry, leaving out the one unlinked in this cycle
  assign unlink_candidates = dead & ~(unlink_valid ? entry_bit(unlink_idx) : '0);

  mrb_prio_enc #(
      .Width(NumEntries)
  ) u_unlink_enc (
      .request    (unlink_candidates),
      .grant      (),
      .grant_index(unlink_pick),
      .grant_valid(unlink_any),
      .above      ()
  );

`ifndef SYNTHESIS
  mrb_tblver_entries_next_other :
  assert final (!alloc_next_found || alloc_next_idx != alloc_idx);
  mrb_tblver_entries_unlink_dead :
  assert final (!unlink_any || dead[unlink_pick]);
`endif

endmodule
