  logic clk;
  logic rst_n;

  logic [NumPorts-1:0] req_valid;
  row_req_t [NumPorts-1:0] req;
  logic [NumPorts-1:0] req_ready;
  logic [NumPorts-1:0] lookup_valid;
  row_req_t [NumPorts-1:0] lookup;
  logic [NumPorts-1:0] lookup_replay;
  logic [NumPorts-1:0] lookup_ready;
  logic [NumPorts-1:0] alloc_valid;
  dedup_alloc_t [NumPorts-1:0] alloc;
  logic [NumPorts-1:0] fill_done_valid;
  fill_done_t [NumPorts-1:0] fill_done;
  logic [NumPorts-1:0] merge_event;
  logic [NumPorts-1:0] miss_valid;
  mem_req_t [NumPorts-1:0] miss;
  logic [NumPorts-1:0] miss_ready;
  logic [NumPorts-1:0] fill_valid;
  fill_beat_t [NumPorts-1:0] fill;
  logic [NumPorts-1:0] hit_valid;
  pipe_beat_t [NumPorts-1:0] hit;
  logic [NumPorts-1:0] hit_ready;
  logic inval_valid;
  row_inval_t inval;
  logic inval_ready;
  logic inval_done;
  table_t [NumPorts-1:0] mark_table;
  version_t [NumPorts-1:0] mark_version;
  logic [NumPorts-1:0] hit_event;
  logic [NumPorts-1:0] miss_event;

  mrb_dedup #(
      .Cfg(Cfg)
  ) u_dedup (
      .clk            (clk),
      .rst_n          (rst_n),
      .req_valid      (req_valid),
      .req            (req),
      .req_ready      (req_ready),
      .lookup_valid   (lookup_valid),
      .lookup         (lookup),
      .lookup_replay  (lookup_replay),
      .lookup_ready   (lookup_ready),
      .alloc_valid    (alloc_valid),
      .alloc          (alloc),
      .fill_done_valid(fill_done_valid),
      .fill_done      (fill_done),
      .merge_event    (merge_event)
  );

  mrb_cache #(
      .Cfg(Cfg)
  ) u_cache (
      .clk            (clk),
      .rst_n          (rst_n),
      .lookup_valid   (lookup_valid),
      .lookup         (lookup),
      .lookup_replay  (lookup_replay),
      .lookup_ready   (lookup_ready),
      .alloc_valid    (alloc_valid),
      .alloc          (alloc),
      .fill_done_valid(fill_done_valid),
      .fill_done      (fill_done),
      .miss_valid     (miss_valid),
      .miss           (miss),
      .miss_ready     (miss_ready),
      .fill_valid     (fill_valid),
      .fill           (fill),
      .hit_valid      (hit_valid),
      .hit            (hit),
      .hit_ready      (hit_ready),
      .inval_valid    (inval_valid),
      .inval          (inval),
      .inval_ready    (inval_ready),
      .inval_done     (inval_done),
      .mark_table     (mark_table),
      .mark_version   (mark_version),
      .hit_event      (hit_event),
      .miss_event     (miss_event)
  );
