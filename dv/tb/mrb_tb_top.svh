  import "DPI-C" function void mrb_tb_exit(int code);
  import "DPI-C" function void mrb_tb_coverage_write();
  import "DPI-C" function void mrb_tb_coverage_at_exit();

  logic clk = 0;
  logic rst_n = 1;
  apb_req_t apb_req;
  apb_rsp_t apb_rsp;
  logic irq_done;
  logic irq_error;
  logic irq_event;

  string test_name = "smoke";
  int unsigned seed = 1;
  longint unsigned max_cycles = 2_000_000;
  longint unsigned stall_limit = 200_000;
  longint unsigned last_progress;
  bit running;

  mrb_mem_store store;
  mrb_axi_mem mem[NumPorts];
  mrb_ref_model model;
  longint unsigned table_heap = 64'h0040_0000_0000;
  int dump_fd;

  always #1.25 clk = ~clk;

  mrb_host u_host (
      .clk      (clk),
      .rst_n    (rst_n),
      .apb_req  (apb_req),
      .apb_rsp  (apb_rsp),
      .irq_done (irq_done),
      .irq_error(irq_error),
      .irq_event(irq_event)
  );

  initial mem_rsp = '0;

  always @(negedge rst_n) mem_rsp <= '0;

  function automatic void read_plusargs();
    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("MAX_CYCLES=%d", max_cycles));
    verbose = $test$plusargs("VERBOSE");
    mrb_tb_coverage_at_exit();
    void'($urandom(seed));
    store = mrb_mem_store::get();
    for (int p = 0; p < NumPorts; p++) mem[p] = new(p);
    model = new();
  endfunction

  // checks of every cycle once a test runs
  function automatic void check_cycle(int unsigned pending, string progress, string detail, string counts);
    if (rst_n && !$isunknown(rst_n) && cycle > 3) begin
      if ($isunknown({irq_done, irq_error, irq_event})) tb_error("interrupt output unknown");
    end
    if (u_host.last_apb_cycle > last_progress) last_progress = u_host.last_apb_cycle;
    if (pending != 0 && cycle - last_progress > stall_limit) begin
      for (int p = 0; p < NumPorts; p++) tb_note(mem[p].describe());
      tb_note(detail);
      finish($sformatf("watchdog: no %s or register progress for %0d cycles, %0d jobs pending (%s)", progress,
                       stall_limit, pending, counts));
    end
    if (abort_run) finish();
    if (cycle > max_cycles) finish($sformatf("watchdog: test still running after %0d cycles", max_cycles));
  endfunction

  function automatic void finish(string reason = "");
    if (reason != "") tb_error(reason);
    if (error_count == 0) $display("PASS %s seed=%0d", test_name, seed);
    else
      $display("FAIL %s seed=%0d: %s%s", test_name, seed, first_error,
               error_count > 1 ? $sformatf(" (%0d errors)", error_count) : "");
    if (dump_fd != 0) $fclose(dump_fd);
    mrb_tb_coverage_write();
    mrb_tb_exit(error_count == 0 ? 0 : 1);
  endfunction
