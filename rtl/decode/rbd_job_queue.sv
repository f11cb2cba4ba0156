// ============================================================================
// rbd_job_queue.sv : decoder job queue, iteration caps and dispatch
// ============================================================================

module rbd_job_queue
  import rbd_pkg::*;
#(
    parameter rbd_cfg_t CFG        = RBD_CFG_DEFAULT,
    parameter type      job_t      = rbd_pkg::rbd_job_t,
    parameter type      dispatch_t = rbd_pkg::rbd_dispatch_t,
    parameter type      job_done_t = rbd_pkg::rbd_job_done_t
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  rbd_ctrl_t                              ctrl,
    input  logic                                   sf_pulse,
    input  logic                                   job_valid,
    output logic                                   job_ready,
    input  job_t                                   job,
    input  logic                                   armed_valid,
    input  rbd_tag_t                               armed,
    input  logic                                   kill_valid,
    input  rbd_kill_t                              kill,
    input  logic                                   job_done_valid,
    input  job_done_t                              job_done,
    input  logic       [int'(CFG.LANE_GROUPS)-1:0] group_free,
    output logic                                   dispatch_valid,
    input  logic                                   dispatch_ready,
    output dispatch_t                              dispatch,
    output logic                                   claim_valid,
    input  logic                                   claim_ready,
    output rbd_claim_t                             claim
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int CONTEXTS = int'(CFG.NUM_CONTEXTS);
  localparam int CARRIERS = int'(CFG.NUM_CARRIERS);
  localparam int GROUPS = int'(CFG.LANE_GROUPS);
  localparam int GROUP_LANES = int'(CFG.Z_MAX) / GROUPS;
  localparam int DEPTH = int'(CFG.LLR_REGIONS);  // a queued job holds an LLR region
  localparam int QUEUE_INDEX_W = $clog2(DEPTH);
  localparam int QUEUE_COUNT_W = $clog2(DEPTH + 1);
  localparam int BG2_ROWS = 42;
  localparam int CPI_W = 10;
  localparam int RESERVE_W = CPI_W + QUEUE_INDEX_W + 1;
  localparam int SLACK_W = 20;
  localparam int SHARE_W = 16;
  localparam int POOL_W = 21;
  localparam int CLAIM_FIFO_DEPTH = 2;
  localparam int TREE_LEAVES = 32;
  localparam int DIVIDE_STAGES = ITER_W;

  // Clocks from the slack stage to the decision, added to the current time
  // so that the cap is valid at the clock it is used
  localparam int PIPE_CLOCKS = DIVIDE_STAGES + 2;

  localparam logic [ITER_W-1:0] ITER_LIMIT = '1;
  localparam logic [QUEUE_COUNT_W-1:0] FULL_COUNT = QUEUE_COUNT_W'(DEPTH);
  localparam logic [POOL_W-1:0] CARRIER_COUNT = POOL_W'(unsigned'(CARRIERS));
  localparam logic [ZC_W-1:0] SINGLE_ZC = ZC_W'(unsigned'(GROUP_LANES));
  localparam logic [ZC_W-1:0] PAIR_ZC = ZC_W'(unsigned'(2 * GROUP_LANES));

  typedef logic [TIME_W-1:0] time_t;
  typedef logic [CPI_W-1:0] cpi_t;
  typedef logic [SLACK_W-1:0] slack_t;

  // ==========================================================================
  // Clocks per iteration
  // ==========================================================================

  // Base graph 2 row weights, 3GPP TS 38.212, Table 5.3.2-3
  localparam int ROW_WEIGHT[BG2_ROWS] = '{
      8,
      10,
      8,
      10,
      4,
      6,
      6,
      6,
      4,
      5,
      5,
      5,
      4,
      5,
      5,
      4,
      5,
      5,
      4,
      4,
      4,
      4,
      3,
      4,
      4,
      3,
      5,
      3,
      4,
      3,
      5,
      3,
      4,
      4,
      4,
      4,
      4,
      3,
      4,
      4,
      4,
      4
  };

  // 1.25 times the circulants of rows 0 to rows-1, rounded up, plus 10
  function automatic cpi_t clocks_per_iteration(int rows);
    int circulants = 0;
    for (int row = 0; row < BG2_ROWS; row++) begin
      if (row < rows) circulants += ROW_WEIGHT[row];
    end
    return CPI_W'(unsigned'(circulants + (circulants + 3) / 4 + 10));
  endfunction

  cpi_t cpi_table[2**ROWS_W];

  for (genvar rows = 0; rows < 2 ** ROWS_W; rows++) begin : g_cpi
    assign cpi_table[rows] = clocks_per_iteration(rows);
  end

  // ==========================================================================
  // Time
  // ==========================================================================

  time_t now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) now <= '0;
    else now <= now + 1'b1;
  end

  function automatic logic earlier(input time_t first, input time_t second);
    time_t difference;
    difference = first - second;
    return difference[TIME_W-1];
  endfunction

  // ==========================================================================
  // Per-context state
  // ==========================================================================

  time_t                     ctx_deadline  [CONTEXTS];
  logic  [        GEN_W-1:0] ctx_armed_gen [CONTEXTS];
  logic  [     CONTEXTS-1:0] ctx_armed;
  logic  [     CONTEXTS-1:0] ctx_killed;
  logic  [        GEN_W-1:0] ctx_killed_gen[CONTEXTS];
  logic  [     CONTEXTS-1:0] ctx_queued;
  logic  [QUEUE_INDEX_W-1:0] ctx_slot      [CONTEXTS];
  logic  [       ITER_W-1:0] charge_cap    [CONTEXTS];
  logic  [       ITER_W-1:0] charge_shared [CONTEXTS];
  logic  [     CONTEXTS-1:0] charge_epoch;

  // ==========================================================================
  // Queue
  // ==========================================================================

  job_t                      slot_job      [   DEPTH];
  time_t                     slot_deadline [   DEPTH];
  cpi_t                      slot_cpi      [   DEPTH];
  logic  [        DEPTH-1:0] slot_valid;
  logic  [        DEPTH-1:0] slot_killed;
  logic  [QUEUE_INDEX_W-1:0] head;
  logic  [QUEUE_INDEX_W-1:0] tail;
  logic  [QUEUE_COUNT_W-1:0] count;
  logic  [    RESERVE_W-1:0] reserve;
  logic  [       ITER_W-1:0] head_seq;

  logic                      push;
  logic                      pop;
  job_t                      head_job;
  time_t                     head_deadline;
  cpi_t                      head_cpi;
  cpi_t                      push_cpi;
  time_t                     push_deadline;
  logic                      head_valid;
  logic                      head_killed;
  logic                      head_late;

  assign job_ready = count != FULL_COUNT;
  assign push = job_valid && job_ready;
  assign push_cpi = cpi_table[job.code.rows];
  assign push_deadline = (ctx_armed[job.tag.ctx] && ctx_armed_gen[job.tag.ctx] == job.tag.gen) ?
      ctx_deadline[job.tag.ctx] :
      now + time_t'(ctrl.decode_deadline);

  assign head_valid = count != '0;
  assign head_job = slot_job[head];
  assign head_deadline = slot_deadline[head];
  assign head_cpi = slot_cpi[head];
  assign head_killed = slot_killed[head];
  assign head_late = earlier(head_deadline, now);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head       <= '0;
      tail       <= '0;
      count      <= '0;
      reserve    <= '0;
      head_seq   <= '0;
      slot_valid <= '0;
    end else begin
      if (push) begin
        tail             <= tail + 1'b1;
        slot_valid[tail] <= 1'b1;
      end
      if (pop) begin
        head             <= head + 1'b1;
        head_seq         <= head_seq + 1'b1;
        slot_valid[head] <= 1'b0;
      end
      count   <= count + QUEUE_COUNT_W'(push) - QUEUE_COUNT_W'(pop);
      reserve <= reserve + (push ? RESERVE_W'(push_cpi) : '0) - (pop ? RESERVE_W'(head_cpi) : '0);
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      slot_job[tail]      <= job;
      slot_deadline[tail] <= push_deadline;
      slot_cpi[tail]      <= push_cpi;
    end
  end

  // Kill marks: a queued job is found through its context, a job that
  // arrives after its kill is marked on the way in
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_armed   <= '0;
      ctx_killed  <= '0;
      ctx_queued  <= '0;
      slot_killed <= '0;
    end else begin
      if (pop && ctx_slot[head_job.tag.ctx] == head) ctx_queued[head_job.tag.ctx] <= 1'b0;
      // An instance queues one job, so any job of the context ends the mark.
      // A mark left in place could drop a job sixteen allocations later,
      // once the generation has come back, if that job came before its arm.
      if (push) begin
        ctx_queued[job.tag.ctx] <= 1'b1;
        ctx_armed[job.tag.ctx]  <= 1'b0;
        ctx_killed[job.tag.ctx] <= 1'b0;
        slot_killed[tail] <= ctx_killed[job.tag.ctx] && ctx_killed_gen[job.tag.ctx] == job.tag.gen;
      end
      // The arm mark ends with the instance's job or with a kill of a later
      // instance, because an instance killed before its job may never send
      // one. An arm in the clock of its own job sets no mark, since that job
      // has already taken the same deadline.
      if (kill_valid && kill.tag.gen != ctx_armed_gen[kill.tag.ctx]) begin
        ctx_armed[kill.tag.ctx] <= 1'b0;
      end
      if (armed_valid) begin
        if (!(push && job.tag == armed)) ctx_armed[armed.ctx] <= 1'b1;
        ctx_killed[armed.ctx] <= 1'b0;
      end
      if (kill_valid) begin
        ctx_killed[kill.tag.ctx] <= 1'b1;
        if (ctx_queued[kill.tag.ctx] &&
            slot_job[ctx_slot[kill.tag.ctx]].tag.gen == kill.tag.gen) begin
          slot_killed[ctx_slot[kill.tag.ctx]] <= 1'b1;
        end
        if (push && job.tag == kill.tag) slot_killed[tail] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (armed_valid) ctx_deadline[armed.ctx] <= now + time_t'(ctrl.decode_deadline);
    if (armed_valid) ctx_armed_gen[armed.ctx] <= armed.gen;
    if (kill_valid) ctx_killed_gen[kill.tag.ctx] <= kill.tag.gen;
    if (push) ctx_slot[job.tag.ctx] <= tail;
  end

  // ==========================================================================
  // Earliest queued deadline
  // ==========================================================================

  typedef struct packed {
    logic  valid;
    time_t value;
  } candidate_t;

  function automatic candidate_t pick_earlier(input candidate_t first, input candidate_t second);
    if (!first.valid) return second;
    if (!second.valid) return first;
    return earlier(second.value, first.value) ? second : first;
  endfunction

  // One comparison per stage
  candidate_t leaf     [TREE_LEAVES];
  candidate_t tree16   [         16];
  candidate_t tree8    [          8];
  candidate_t tree4    [          4];
  candidate_t tree2    [          2];
  candidate_t earliest;

  for (genvar index = 0; index < TREE_LEAVES; index++) begin : g_leaf
    if (index < DEPTH) begin : g_slot
      assign leaf[index].valid = slot_valid[index];
      assign leaf[index].value = slot_deadline[index];
    end else begin : g_empty
      assign leaf[index] = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int index = 0; index < 16; index++) tree16[index] <= '0;
      for (int index = 0; index < 8; index++) tree8[index] <= '0;
      for (int index = 0; index < 4; index++) tree4[index] <= '0;
      for (int index = 0; index < 2; index++) tree2[index] <= '0;
      earliest <= '0;
    end else begin
      for (int index = 0; index < 16; index++) begin
        tree16[index] <= pick_earlier(leaf[2*index], leaf[2*index+1]);
      end
      for (int index = 0; index < 8; index++) begin
        tree8[index] <= pick_earlier(tree16[2*index], tree16[2*index+1]);
      end
      for (int index = 0; index < 4; index++) begin
        tree4[index] <= pick_earlier(tree8[2*index], tree8[2*index+1]);
      end
      for (int index = 0; index < 2; index++) begin
        tree2[index] <= pick_earlier(tree4[2*index], tree4[2*index+1]);
      end
      earliest <= pick_earlier(tree2[0], tree2[1]);
    end
  end

  // ==========================================================================
  // Deadline cap
  // ==========================================================================

  // Slack before the earliest deadline once one iteration of every other
  // queued job is reserved, then the iterations of the head job that fit in
  // it, one quotient bit per stage
  logic signed [     TIME_W:0] slack_relative;
  logic        [RESERVE_W-1:0] slack_reserve;
  cpi_t                        slack_cpi;
  logic        [   ITER_W-1:0] slack_seq;
  logic                        slack_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slack_valid <= 1'b0;
    end else begin
      slack_valid <= head_valid && earliest.valid;
    end
  end

  // A queued job already past its deadline ends late on its own and does
  // not limit the jobs ahead of it. Both differences are taken from the
  // time at which the cap will be used.
  time_t now_ahead;
  time_t to_earliest;
  time_t to_head;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) now_ahead <= time_t'(PIPE_CLOCKS);
    else now_ahead <= now_ahead + 1'b1;
  end

  assign to_earliest = earliest.value - now_ahead;
  assign to_head     = head_deadline - now_ahead;

  always_ff @(posedge clk) begin
    slack_relative <= to_earliest[TIME_W-1] ? $signed(
        {to_head[TIME_W-1], to_head}
    ) : $signed(
        {1'b0, to_earliest}
    );
    slack_reserve <= reserve - RESERVE_W'(head_cpi);
    slack_cpi <= head_cpi;
    slack_seq <= head_seq;
  end

  logic                     divide_valid[DIVIDE_STAGES+1];
  logic        [ITER_W-1:0] divide_seq  [DIVIDE_STAGES+1];
  cpi_t                     divide_cpi  [DIVIDE_STAGES+1];
  slack_t                   divide_slack[DIVIDE_STAGES+1];
  slack_t                   divide_used [DIVIDE_STAGES+1];
  logic        [ITER_W-1:0] divide_count[DIVIDE_STAGES+1];

  logic signed [TIME_W+1:0] slack_total;

  assign slack_total = $signed(
      {slack_relative[TIME_W], slack_relative}
  ) - $signed(
      {1'b0, (TIME_W + 1)'(slack_reserve)}
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      divide_valid[0] <= 1'b0;
    end else begin
      divide_valid[0] <= slack_valid;
    end
  end

  always_ff @(posedge clk) begin
    divide_seq[0]   <= slack_seq;
    divide_cpi[0]   <= slack_cpi;
    divide_used[0]  <= '0;
    divide_count[0] <= '0;
    if (slack_total < 0) divide_slack[0] <= '0;
    else if (slack_total > $signed((TIME_W + 2)'({SLACK_W{1'b1}}))) divide_slack[0] <= '1;
    else divide_slack[0] <= slack_total[SLACK_W-1:0];
  end

  for (genvar stage = 0; stage < DIVIDE_STAGES; stage++) begin : g_divide
    localparam int BIT = DIVIDE_STAGES - 1 - stage;

    slack_t trial;

    assign trial = divide_used[stage] + (slack_t'(divide_cpi[stage]) << BIT);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) divide_valid[stage+1] <= 1'b0;
      else divide_valid[stage+1] <= divide_valid[stage];
    end

    always_ff @(posedge clk) begin
      divide_seq[stage+1]   <= divide_seq[stage];
      divide_cpi[stage+1]   <= divide_cpi[stage];
      divide_slack[stage+1] <= divide_slack[stage];
      divide_used[stage+1]  <= divide_used[stage];
      divide_count[stage+1] <= divide_count[stage];
      if (trial <= divide_slack[stage]) begin
        divide_used[stage+1]       <= trial;
        divide_count[stage+1][BIT] <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Iteration budget
  // ==========================================================================

  logic [SHARE_W-1:0] share           [CARRIERS];
  logic [ POOL_W-1:0] shared_pool;
  logic [ POOL_W-1:0] shares_total;
  logic               epoch;
  logic               refresh_pending;
  logic [ ITER_W-1:0] budget_cap;

  assign shares_total = POOL_W'(ctrl.carrier_share) * CARRIER_COUNT;

  // Budget left for the head job's carrier, one clock behind the counters
  always_ff @(posedge clk) begin
    logic [POOL_W:0] available;
    available = (POOL_W + 1)'(share[head_job.carrier]) + (POOL_W + 1)'(shared_pool);
    budget_cap <= (available > (POOL_W + 1)'(ITER_LIMIT)) ? ITER_LIMIT : available[ITER_W-1:0];
  end

  // ==========================================================================
  // Decision
  // ==========================================================================

  logic                                         result_valid;
  logic        [                    ITER_W-1:0] deadline_cap;
  logic        [                    ITER_W-1:0] cap;
  rbd_reason_e                                  cap_reason;
  logic        [                    GROUPS-1:0] free;
  logic        [                    GROUPS-1:0] take_mask;
  logic        [                           1:0] take_group;
  logic                                         take_ok;
  logic                                         claim_fifo_ready;
  logic                                         claim_push;
  rbd_claim_t                                   claim_in;
  logic                                         start;
  logic                                         decide;
  logic        [                    ITER_W-1:0] take_share;
  logic        [                    ITER_W-1:0] take_shared;
  logic        [$clog2(CLAIM_FIFO_DEPTH+1)-1:0] claim_level;

  assign result_valid = divide_valid[DIVIDE_STAGES] && divide_seq[DIVIDE_STAGES] == head_seq &&
      head_valid;
  assign deadline_cap = divide_count[DIVIDE_STAGES];

  // Ties go to the maximum, then to the budget
  always_comb begin
    cap        = ctrl.max_iterations;
    cap_reason = RSN_ITER_MAX;
    if (budget_cap < cap && budget_cap <= deadline_cap) begin
      cap        = budget_cap;
      cap_reason = RSN_ITER_BUDGET;
    end else if (deadline_cap < cap && deadline_cap < budget_cap) begin
      cap        = deadline_cap;
      cap_reason = RSN_ITER_DEADLINE;
    end
  end

  // Lane groups by lifting size. A group shows free while one of its two
  // APP buffers is free, and the decoder takes a dispatch only when every
  // group it names is still free.
  assign free = group_free;

  always_comb begin
    take_mask  = '0;
    take_group = '0;
    take_ok    = 1'b0;
    if (head_job.code.zc <= SINGLE_ZC) begin
      for (int group = GROUPS - 1; group >= 0; group--) begin
        if (free[group]) begin
          take_mask        = '0;
          take_mask[group] = 1'b1;
          take_group       = group[1:0];
          take_ok          = 1'b1;
        end
      end
    end else if (head_job.code.zc <= PAIR_ZC) begin
      if (free[3:2] == 2'b11) begin
        take_mask  = 4'b1100;
        take_group = 2'd2;
        take_ok    = 1'b1;
      end
      if (free[1:0] == 2'b11) begin
        take_mask  = 4'b0011;
        take_group = 2'd0;
        take_ok    = 1'b1;
      end
    end else if (free == '1) begin
      take_mask  = '1;
      take_group = 2'd0;
      take_ok    = 1'b1;
    end
  end

  // A killed head leaves at once, a late head or a zero cap leaves with a
  // claim, and a head with a cap leaves when its lane groups are free
  always_comb begin
    pop          = 1'b0;
    start        = 1'b0;
    claim_push   = 1'b0;
    claim_in     = '0;
    claim_in.tag = head_job.tag;
    decide       = head_valid && !dispatch_valid;
    if (decide && head_killed) begin
      pop = 1'b1;
    end else if (decide && head_late) begin
      claim_in.outcome = OUT_LATE;
      claim_in.reason  = RSN_QUEUE_DEADLINE;
      claim_push       = claim_fifo_ready;
      pop              = claim_fifo_ready;
    end else if (decide && result_valid && cap == '0) begin
      if (cap_reason == RSN_ITER_DEADLINE) begin
        claim_in.outcome = OUT_LATE;
        claim_in.reason  = RSN_QUEUE_DEADLINE;
      end else begin
        claim_in.outcome = OUT_NOT_CONVERGED;
        claim_in.reason  = cap_reason;
      end
      claim_push = claim_fifo_ready;
      pop        = claim_fifo_ready;
    end else if (decide && result_valid && take_ok) begin
      start = 1'b1;
      pop   = 1'b1;
    end
  end

  rbd_fifo #(
      .T    (rbd_claim_t),
      .DEPTH(CLAIM_FIFO_DEPTH)
  ) u_claim_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (claim_push),
      .in_ready (claim_fifo_ready),
      .in_data  (claim_in),
      .out_valid(claim_valid),
      .out_ready(claim_ready),
      .out_data (claim),
      .level    (claim_level)
  );

  // ==========================================================================
  // Dispatch
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) dispatch_valid <= 1'b0;
    else if (start) dispatch_valid <= 1'b1;
    else if (dispatch_ready) dispatch_valid <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (start) begin
      dispatch            <= '0;
      dispatch.job        <= head_job;
      dispatch.iter_cap   <= cap;
      dispatch.cap_reason <= cap_reason;
      dispatch.group      <= take_group;
    end
  end

  // ==========================================================================
  // Budget counters
  // ==========================================================================

  // The carrier's share pays first and the shared remainder the rest. Unused
  // iterations return the same way, the remainder's part first, and only
  // within the superframe that paid for them.
  logic [SHARE_W-1:0] head_share;
  logic [ ITER_W-1:0] unused;
  logic [ ITER_W-1:0] refund_shared;
  logic [ ITER_W-1:0] refund_share;
  logic               refund;

  assign head_share = share[head_job.carrier];
  assign take_share = (SHARE_W'(cap) <= head_share) ? cap : head_share[ITER_W-1:0];
  assign take_shared = cap - take_share;

  assign refund = job_done_valid && charge_epoch[job_done.tag.ctx] == epoch &&
      job_done.iterations < charge_cap[job_done.tag.ctx];
  assign unused = charge_cap[job_done.tag.ctx] - job_done.iterations;
  assign refund_shared = (unused <= charge_shared[job_done.tag.ctx]) ? unused :
      charge_shared[job_done.tag.ctx];
  assign refund_share = unused - refund_shared;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int carrier = 0; carrier < CARRIERS; carrier++) share[carrier] <= '0;
      shared_pool     <= '0;
      epoch           <= 1'b0;
      refresh_pending <= 1'b1;
    end else if (sf_pulse || refresh_pending) begin
      for (int carrier = 0; carrier < CARRIERS; carrier++) share[carrier] <= ctrl.carrier_share;
      shared_pool     <= (POOL_W'(ctrl.iteration_budget) > shares_total) ?
          POOL_W'(ctrl.iteration_budget) - shares_total : '0;
      epoch <= !epoch;
      refresh_pending <= 1'b0;
    end else begin
      for (int carrier = 0; carrier < CARRIERS; carrier++) begin
        logic [SHARE_W:0] next_share;
        next_share = {1'b0, share[carrier]};
        if (start && head_job.carrier == carrier[CARRIER_W-1:0])
          next_share -= (SHARE_W + 1)'(take_share);
        if (refund && job_done.carrier == carrier[CARRIER_W-1:0])
          next_share += (SHARE_W + 1)'(refund_share);
        share[carrier] <= next_share[SHARE_W] ? '1 : next_share[SHARE_W-1:0];
      end
      if (start && POOL_W'(take_shared) > shared_pool) begin
        shared_pool <= refund ? POOL_W'(refund_shared) : '0;
      end else begin
        shared_pool <= shared_pool - (start ? POOL_W'(take_shared) : '0) +
            (refund ? POOL_W'(refund_shared) : '0);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      charge_epoch <= '0;
    end else if (start) begin
      charge_epoch[head_job.tag.ctx] <= epoch;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      charge_cap[head_job.tag.ctx]    <= cap;
      charge_shared[head_job.tag.ctx] <= take_shared;
    end
  end

  // ==========================================================================
  // Elaboration checks
  // ==========================================================================

  if (GROUPS != 4) begin : g_groups_error
    $error("rbd_job_queue: lane group selection is written for four groups");
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic      dispatch_stalled;
  dispatch_t dispatch_before;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) dispatch_stalled <= 1'b0;
    else dispatch_stalled <= dispatch_valid && !dispatch_ready;
  end

  always_ff @(posedge clk) dispatch_before <= dispatch;

  localparam int CLAIM_LEVEL_W = $clog2(CLAIM_FIFO_DEPTH + 1);
  localparam logic [CLAIM_LEVEL_W-1:0] CLAIM_LEVEL_MAX = CLAIM_LEVEL_W'(CLAIM_FIFO_DEPTH);

  assert property (@(posedge clk) disable iff (!rst_n) count <= FULL_COUNT);
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_valid);
  assert property (@(posedge clk) disable iff (!rst_n) start |-> cap != '0);
  assert property (@(posedge clk) disable iff (!rst_n) start |-> (take_mask & ~free) == '0);
  assert property (@(posedge clk) disable iff (!rst_n)
      dispatch_stalled |-> dispatch_valid && dispatch == dispatch_before);
  assert property (@(posedge clk) disable iff (!rst_n) claim_push |-> claim_fifo_ready);
  assert property (@(posedge clk) disable iff (!rst_n) claim_level <= CLAIM_LEVEL_MAX);
  assert property (@(posedge clk) disable iff (!rst_n) (count == '0) == (slot_valid == '0));
`endif

endmodule
