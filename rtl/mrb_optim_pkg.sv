package mrb_optim_pkg;

  import mrb_pkg::*;

  localparam int unsigned GroupLanes = 16;
  localparam int unsigned MaxGroups = MaxDim / GroupLanes;
  localparam int unsigned GroupIdxWidth = $clog2(MaxGroups);
  localparam logic [31:0] RowHashFactor = 32'h9e37_79b9;
  localparam logic [31:0] ElemHashFactor = 32'h85eb_ca6b;
  localparam logic [31:0] LfsrTaps = 32'h8020_0003;
  localparam int unsigned LfsrSteps = 16;

  typedef logic [GroupIdxWidth-1:0] group_idx_t;
  typedef logic [GroupIdxWidth:0] group_count_t;
  typedef logic [GroupLanes-1:0] lane_mask_t;
  typedef logic [GroupLanes-1:0][31:0] group_t;

  // the gradient context of a dispatched bag, kept per pipe and slot
  typedef struct packed {
    queue_t      queue_id;
    job_id_t     job;
    bag_idx_t    bag;
    count_idx_t  count_idx;
    table_t      table_id;
    row_t        row;
    addr_t       row_addr;
    addr_t       state_addr;
    optimizer_e  optimizer;
    row_fmt_e    fmt;
    dim_t        dim;
    fp32_t       learning_rate;
    fp32_t       epsilon;
    logic [31:0] seed;
    logic        skip;
  } optim_ctx_t;

  typedef struct packed {
    table_t table_id;
    row_t   row;
  } opt_key_t;

  // what a finished row or skipped bag reports
  typedef struct packed {
    queue_t     queue_id;
    job_id_t    job;
    bag_idx_t   bag;
    count_idx_t count_idx;
  } opt_report_t;

  typedef struct packed {
    opt_report_t report;
    logic        error;
  } opt_skip_t;

  // the lookup fields of a bag are not kept
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic optim_ctx_t ctx_of_bag(input bag_ctx_t bag);
    optim_ctx_t ctx;
    ctx.queue_id = bag.queue_id;
    ctx.job = bag.job;
    ctx.bag = bag.bag;
    ctx.count_idx = bag.count_idx;
    ctx.table_id = bag.table_id;
    ctx.row = bag.grad_row;
    ctx.row_addr = bag.target_addr;
    ctx.state_addr = bag.state_addr;
    ctx.optimizer = bag.optimizer;
    ctx.fmt = row_fmt_of_grad(bag.out_fmt);
    ctx.dim = bag.dim;
    ctx.learning_rate = bag.learning_rate;
    ctx.epsilon = bag.epsilon;
    ctx.seed = bag.seed;
    ctx.skip = bag.grad_skip || bag.poisoned;
    return ctx;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic group_count_t groups_of(input dim_t dim);
    return group_count_t'((dim + dim_t'(GroupLanes - 1)) >> 4);
  endfunction

  // 1/dim rounded to nearest even, evaluated at elaboration for the constant table
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic fp32_t recip_of(input int unsigned dim);
    int unsigned power;
    logic [63:0] quotient;
    logic [63:0] remainder;
    logic        round_up;
    power = 0;
    while ((1 << (power + 1)) <= dim) power++;
    if ((1 << power) == dim) return {1'b0, 8'(127 - power), 23'h0};
    quotient = (64'd1 << (24 + power)) / 64'(dim);
    remainder = (64'd1 << (24 + power)) % 64'(dim);
    round_up = 2 * remainder > 64'(dim) || (2 * remainder == 64'(dim) && quotient[0]);
    return {1'b0, 8'(126 - power), quotient[22:0]} + 32'(round_up);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // sixteen steps of the Galois LFSR from the element hash
  function automatic logic [15:0] element_random(input logic [31:0] hash);
    logic [31:0] state;
    state = hash == '0 ? 32'd1 : hash;
    for (int step = 0; step < LfsrSteps; step++) begin
      state = (state >> 1) ^ (state[0] ? LfsrTaps : 32'h0);
    end
    return state[15:0];
  endfunction

endpackage
