// ============================================================================
// rbd_job_queue_proof.sv : formal harness of the decoder job queue
// ============================================================================

module rbd_job_queue_proof
  import rbd_pkg::*;
#(
    // At most four, the harness names contexts with two bits
    parameter int CONTEXT_COUNT = 4
) (
    input logic                clk,
    input logic                rst_n,
    input rbd_ctrl_t           ctrl,
    input logic                sf_pulse,
    input logic                job_valid,
    input rbd_job_t            job,
    input logic                armed_valid,
    input rbd_tag_t            armed,
    input logic                kill_valid,
    input rbd_kill_t           kill,
    input logic                job_done_valid,
    input rbd_job_done_t       job_done,
    input logic          [3:0] group_free,
    input logic                dispatch_ready,
    input logic                claim_ready,
    input logic                alloc_valid,
    input logic          [1:0] alloc_ctx
);

  // ==========================================================================
  // Reduced configuration
  // ==========================================================================

  // Two carriers and a queue of four jobs (one per LLR region)
  localparam rbd_cfg_t CFG = '{
      NUM_CARRIERS   : 2,
      NUM_CONTEXTS   : CONTEXT_COUNT,
      SYMBUF_REGIONS : 4,
      SYMBUF_SYMBOLS : 256,
      LLR_REGIONS    : 4,
      LLR_REGION     : 8192,
      PLAN_ENTRIES   : 512,
      RING_SYMBOLS   : 256,
      Z_MAX          : 160,
      LANE_GROUPS    : 4,
      LLR_W          : 6,
      Q_W            : 8,
      R_W            : 6,
      STATUS_DEPTH   : 64
  };

  localparam int CONTEXTS = int'(CFG.NUM_CONTEXTS);
  localparam int CARRIERS = int'(CFG.NUM_CARRIERS);
  localparam int DEPTH = int'(CFG.LLR_REGIONS);
  localparam int REF_INDEX_W = $clog2(DEPTH);
  localparam int REF_COUNT_W = $clog2(DEPTH + 1);
  localparam int CLAIM_DEPTH = 4;
  localparam int CLAIM_INDEX_W = $clog2(CLAIM_DEPTH);
  localparam int WAIT_W = 6;

  // Clocks a ready head may wait: five tree stages, the slack stage, the
  // divider input and six divider stages after the queue was empty, plus margin
  localparam logic [WAIT_W-1:0] PROGRESS_BOUND = WAIT_W'(16);

  localparam logic [ZC_W-1:0] SINGLE_ZC = ZC_W'(40);
  localparam logic [ZC_W-1:0] PAIR_ZC = ZC_W'(80);

  // ==========================================================================
  // Unit under proof
  // ==========================================================================

  logic          job_ready;
  logic          dispatch_valid;
  rbd_dispatch_t dispatch;
  logic          claim_valid;
  rbd_claim_t    claim;

  rbd_job_queue #(
      .CFG(CFG)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctrl          (ctrl),
      .sf_pulse      (sf_pulse),
      .job_valid     (job_valid),
      .job_ready     (job_ready),
      .job           (job),
      .armed_valid   (armed_valid),
      .armed         (armed),
      .kill_valid    (kill_valid),
      .kill          (kill),
      .job_done_valid(job_done_valid),
      .job_done      (job_done),
      .group_free    (group_free),
      .dispatch_valid(dispatch_valid),
      .dispatch_ready(dispatch_ready),
      .dispatch      (dispatch),
      .claim_valid   (claim_valid),
      .claim_ready   (claim_ready),
      .claim         (claim)
  );

  // ==========================================================================
  // Reset at the first clock
  // ==========================================================================

  logic first_clock = 1'b1;

  always_ff @(posedge clk) first_clock <= 1'b0;

  // ==========================================================================
  // Instance state
  // ==========================================================================

  logic     [      GEN_W-1:0] instance_gen    [CONTEXTS];
  logic     [   CONTEXTS-1:0] instance_free;
  logic     [   CONTEXTS-1:0] instance_armed;
  logic     [   CONTEXTS-1:0] instance_killed;
  logic     [   CONTEXTS-1:0] instance_job;
  logic     [   CONTEXTS-1:0] instance_over;

  // ==========================================================================
  // Reference queue
  // ==========================================================================

  rbd_job_t                   ref_job         [   DEPTH];
  logic     [      DEPTH-1:0] ref_valid;
  logic     [      DEPTH-1:0] ref_killed;
  logic     [REF_INDEX_W-1:0] ref_head;
  logic     [REF_INDEX_W-1:0] ref_tail;
  logic     [REF_COUNT_W-1:0] ref_count;
  logic                       push;
  logic                       leave;
  rbd_job_t                   leave_job;
  logic                       leave_killed;
  logic                       push_killed;
  logic     [   CONTEXTS-1:0] ref_holds;

  assign push         = job_valid && job_ready;
  assign leave        = u_dut.pop;
  assign leave_job    = ref_job[ref_head];
  assign leave_killed = ref_killed[ref_head];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_valid  <= '0;
      ref_killed <= '0;
      ref_head   <= '0;
      ref_tail   <= '0;
      ref_count  <= '0;
    end else begin
      for (int index = 0; index < DEPTH; index++) begin
        if (kill_valid && ref_valid[index] && ref_job[index].tag == kill.tag) begin
          ref_killed[index] <= 1'b1;
        end
      end
      if (leave) begin
        ref_valid[ref_head] <= 1'b0;
        ref_head            <= ref_head + 1'b1;
      end
      if (push) begin
        ref_valid[ref_tail]  <= 1'b1;
        ref_killed[ref_tail] <= push_killed;
        ref_tail             <= ref_tail + 1'b1;
      end
      ref_count <= ref_count + REF_COUNT_W'(push) - REF_COUNT_W'(leave);
    end
  end

  always_ff @(posedge clk) begin
    if (push) ref_job[ref_tail] <= job;
  end

  always_comb begin
    for (int context_index = 0; context_index < CONTEXTS; context_index++) begin
      ref_holds[context_index] = 1'b0;
      for (int index = 0; index < DEPTH; index++) begin
        if (ref_valid[index] && ref_job[index].tag.ctx == CTX_W'(unsigned'(context_index)) &&
            ref_job[index].tag.gen == instance_gen[context_index]) begin
          ref_holds[context_index] = 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Context instances seen by the queue
  // ==========================================================================

  // An instance queues at most one job, before or after its arm, is never
  // armed after its kill, and is replaced only once it was killed or its job
  // has left the queue. Port 0 commits carry no kill, and they come only after
  // the decoder has taken the job.
  assign instance_over = instance_free | instance_killed | (instance_job & ~ref_holds);
  assign push_killed   = instance_killed[job.tag.ctx[1:0]] || (kill_valid && kill.tag == job.tag);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      instance_free   <= '1;
      instance_armed  <= '0;
      instance_killed <= '0;
      instance_job    <= '0;
      for (int index = 0; index < CONTEXTS; index++) instance_gen[index] <= '0;
    end else begin
      if (armed_valid) instance_armed[armed.ctx[1:0]] <= 1'b1;
      if (kill_valid) instance_killed[kill.tag.ctx[1:0]] <= 1'b1;
      if (push) instance_job[job.tag.ctx[1:0]] <= 1'b1;
      if (alloc_valid) begin
        instance_gen[alloc_ctx]    <= instance_gen[alloc_ctx] + 1'b1;
        instance_free[alloc_ctx]   <= 1'b0;
        instance_armed[alloc_ctx]  <= 1'b0;
        instance_killed[alloc_ctx] <= 1'b0;
        instance_job[alloc_ctx]    <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Leaving the queue
  // ==========================================================================

  logic                  start_before;
  rbd_job_t              start_job;
  logic     [       3:0] free_before;
  logic     [ITER_W-1:0] max_before;
  logic                  dispatch_held;
  logic                  dispatch_new;
  logic     [       3:0] dispatch_mask;
  logic                  dispatch_aligned;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_before  <= 1'b0;
      dispatch_held <= 1'b0;
    end else begin
      start_before  <= u_dut.start;
      dispatch_held <= dispatch_valid && !dispatch_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (u_dut.start) start_job <= leave_job;
    free_before <= group_free;
    max_before  <= ctrl.max_iterations;
  end

  assign dispatch_new = dispatch_valid && !dispatch_held;

  // Lane groups named by the dispatch, by lifting size
  always_comb begin
    if (dispatch.job.code.zc <= SINGLE_ZC) begin
      dispatch_mask    = 4'b0001 << dispatch.group;
      dispatch_aligned = 1'b1;
    end else if (dispatch.job.code.zc <= PAIR_ZC) begin
      dispatch_mask    = 4'b0011 << dispatch.group;
      dispatch_aligned = !dispatch.group[0];
    end else begin
      dispatch_mask    = 4'b1111;
      dispatch_aligned = dispatch.group == 2'd0;
    end
  end

  // ==========================================================================
  // Claims
  // ==========================================================================

  rbd_tag_t                     claim_tag   [CLAIM_DEPTH];
  logic     [CLAIM_INDEX_W-1:0] claim_head;
  logic     [CLAIM_INDEX_W-1:0] claim_tail;
  logic     [  CLAIM_INDEX_W:0] claim_count;
  logic                         claim_done;
  rbd_tag_t                     claim_front;

  assign claim_done  = claim_valid && claim_ready;
  assign claim_front = claim_tag[claim_head];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      claim_head  <= '0;
      claim_tail  <= '0;
      claim_count <= '0;
    end else begin
      if (u_dut.claim_push) claim_tail <= claim_tail + 1'b1;
      if (claim_done) claim_head <= claim_head + 1'b1;
      claim_count <= claim_count + (CLAIM_INDEX_W + 1)'(u_dut.claim_push) -
          (CLAIM_INDEX_W + 1)'(claim_done);
    end
  end

  always_ff @(posedge clk) begin
    if (u_dut.claim_push) claim_tag[claim_tail] <= leave_job.tag;
  end

  // ==========================================================================
  // Progress
  // ==========================================================================

  // The wait restarts whenever the decoder, the claim port or the lane
  // groups the head needs are not ready
  logic              groups_fit;
  logic              world_ready;
  logic [WAIT_W-1:0] head_wait;

  always_comb begin
    if (u_dut.head_job.code.zc <= SINGLE_ZC) groups_fit = group_free != '0;
    else if (u_dut.head_job.code.zc <= PAIR_ZC)
      groups_fit = group_free[1:0] == 2'b11 || group_free[3:2] == 2'b11;
    else groups_fit = group_free == '1;
  end

  assign world_ready = dispatch_ready && claim_ready && groups_fit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) head_wait <= '0;
    else if (u_dut.head_valid && !leave && world_ready && head_wait != '1)
      head_wait <= head_wait + 1'b1;
    else head_wait <= '0;
  end

  // A queued job waits for at most every job ahead of it, counted in clocks
  // in which the decoder, the claim port and all four lane groups are ready
  localparam int QUEUE_WAIT_W = 8;
  localparam logic [QUEUE_WAIT_W-1:0] QUEUE_BOUND = QUEUE_WAIT_W'(DEPTH * int'(PROGRESS_BOUND));

  logic                    all_ready;
  logic [QUEUE_WAIT_W-1:0] job_wait  [DEPTH];

  assign all_ready = dispatch_ready && claim_ready && group_free == '1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int index = 0; index < DEPTH; index++) job_wait[index] <= '0;
    end else begin
      for (int index = 0; index < DEPTH; index++) begin
        if (ref_valid[index] && !(leave && ref_head == REF_INDEX_W'(index)) && all_ready &&
            job_wait[index] != '1)
          job_wait[index] <= job_wait[index] + 1'b1;
        else job_wait[index] <= '0;
      end
    end
  end

  // ==========================================================================
  // Deadlines
  // ==========================================================================

  // A job takes its instance's arm time plus the decode deadline, or its own
  // arrival time plus the decode deadline if it came before its arm
  logic [TIME_W-1:0] clock_count;
  logic [TIME_W-1:0] arm_deadline [CONTEXTS];
  logic [TIME_W-1:0] job_deadline;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) clock_count <= '0;
    else clock_count <= clock_count + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (armed_valid) arm_deadline[armed.ctx[1:0]] <= clock_count + TIME_W'(ctrl.decode_deadline);
  end

  assign job_deadline = instance_armed[job.tag.ctx[1:0]] ? arm_deadline[job.tag.ctx[1:0]] :
      clock_count + TIME_W'(ctrl.decode_deadline);

  // ==========================================================================
  // Environment
  // ==========================================================================

  always_comb begin
    if (first_clock)
      assume (!rst_n);
      else assume (rst_n);
  end

  // Reduced ranges
  assume property (@(posedge clk) !job_valid || (job.tag.ctx < CTX_W'(unsigned'(CONTEXTS)) &&
                   job.carrier < CARRIER_W'(unsigned'(CARRIERS))));
  assume property (@(posedge clk) !armed_valid || armed.ctx < CTX_W'(unsigned'(CONTEXTS)));
  assume property (@(posedge clk) !alloc_valid || int'(alloc_ctx) < CONTEXTS);
  assume property (@(posedge clk) !kill_valid || kill.tag.ctx < CTX_W'(unsigned'(CONTEXTS)));
  assume property (@(posedge clk) !job_done_valid || (job_done.tag.ctx < CTX_W'(unsigned'(CONTEXTS)) &&
                   job_done.carrier < CARRIER_W'(unsigned'(CARRIERS))));

  // Instance rules
  assume property (@(posedge clk) disable iff (!rst_n) !job_valid ||
      (job.tag.gen == instance_gen[job.tag.ctx[1:0]] && !instance_job[job.tag.ctx[1:0]] &&
       !instance_free[job.tag.ctx[1:0]]));
  assume property (@(posedge clk) disable iff (!rst_n) !armed_valid ||
      (armed.gen == instance_gen[armed.ctx[1:0]] && !instance_killed[armed.ctx[1:0]] &&
       !instance_free[armed.ctx[1:0]]));
  assume property (@(posedge clk) disable iff (!rst_n) !kill_valid ||
      (kill.tag.gen == instance_gen[kill.tag.ctx[1:0]] && !instance_free[kill.tag.ctx[1:0]]));
  assume property (@(posedge clk) disable iff (!rst_n) !alloc_valid || (instance_over[alloc_ctx] &&
      !(job_valid && job.tag.ctx[1:0] == alloc_ctx) &&
      !(armed_valid && armed.ctx[1:0] == alloc_ctx) &&
      !(kill_valid && kill.tag.ctx[1:0] == alloc_ctx)));

  // A job offer is held until it is taken
  logic     job_waiting;
  rbd_job_t job_before;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) job_waiting <= 1'b0;
    else job_waiting <= job_valid && !job_ready;
  end

  always_ff @(posedge clk) job_before <= job;

  assume property (@(posedge clk) disable iff (!rst_n) !job_waiting || (job_valid && job.tag == job_before.tag &&
                   job.carrier == job_before.carrier && job.code.zc == job_before.code.zc));

  // ==========================================================================
  // Properties
  // ==========================================================================

`ifdef FORMAL_LEMMAS
  // ==========================================================================
  // Invariants
  // ==========================================================================

  // The unit's queue, kill marks and claim FIFO against the model
  lemma_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_dut.head == ref_head && u_dut.tail == ref_tail && u_dut.count == ref_count &&
      u_dut.slot_valid == ref_valid);

  lemma_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      ref_count <= REF_COUNT_W'(DEPTH) && ref_tail == ref_head + REF_INDEX_W'(ref_count));

  for (genvar index = 0; index < DEPTH; index++) begin : g_slot
    logic     [REF_INDEX_W-1:0] offset;
    rbd_job_t                   dut_job;
    rbd_job_t                   model_job;
    logic     [REF_INDEX_W-1:0] dut_slot;
    logic     [      GEN_W-1:0] model_gen;

    assign offset    = REF_INDEX_W'(index) - ref_head;
    assign dut_job   = u_dut.slot_job[index];
    assign model_job = ref_job[index];
    assign dut_slot  = u_dut.ctx_slot[model_job.tag.ctx];
    assign model_gen = instance_gen[model_job.tag.ctx[1:0]];

    lemma_slot_valid:
    assert property (@(posedge clk) disable iff (!rst_n)
        ref_valid[index] == (REF_COUNT_W'(offset) < ref_count));
    lemma_slot_job :
    assert property (@(posedge clk) disable iff (!rst_n) !ref_valid[index] ||
        (dut_job == model_job && u_dut.slot_killed[index] == ref_killed[index] &&
         model_job.tag.ctx < CTX_W'(unsigned'(CONTEXTS))));
    // A job not killed belongs to its context's current instance, which
    // holds no other job. A killed job can outlive its instance.
    lemma_slot_owner :
    assert property (@(posedge clk) disable iff (!rst_n) !ref_valid[index] || ref_killed[index] ||
        (model_job.tag.gen == model_gen && instance_job[model_job.tag.ctx[1:0]] &&
         !instance_free[model_job.tag.ctx[1:0]] && !instance_killed[model_job.tag.ctx[1:0]] &&
         u_dut.ctx_queued[model_job.tag.ctx] && dut_slot == REF_INDEX_W'(index)));
  end

  for (genvar index = 0; index < CONTEXTS; index++) begin : g_context
    logic     [      GEN_W-1:0] dut_gen;
    logic     [      GEN_W-1:0] model_gen;
    logic     [REF_INDEX_W-1:0] queued_slot;
    rbd_job_t                   queued_job;

    assign dut_gen     = u_dut.ctx_killed_gen[index];
    assign model_gen   = instance_gen[index];
    assign queued_slot = u_dut.ctx_slot[index];
    assign queued_job  = ref_job[queued_slot];

    // A queued mark points at a job of its own context
    lemma_queued_mark :
    assert property (@(posedge clk) disable iff (!rst_n) !u_dut.ctx_queued[index] ||
        (ref_valid[queued_slot] && queued_job.tag.ctx == CTX_W'(unsigned'(index))));

    lemma_kill_mark :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(instance_killed[index] && !instance_job[index]) ||
        (u_dut.ctx_killed[index] && dut_gen == model_gen));
    // A kill mark names the current instance once it was killed, or the
    // one before while the current one has neither job nor kill
    lemma_kill_gen :
    assert property (@(posedge clk) disable iff (!rst_n) !u_dut.ctx_killed[index] ||
        (dut_gen == model_gen && instance_killed[index]) ||
        (dut_gen + 1'b1 == model_gen && !instance_killed[index] && !instance_job[index] &&
         !instance_free[index]));
  end

  lemma_dispatch :
  assert property (@(posedge clk) disable iff (!rst_n)
      !dispatch_valid || (dispatch.job.tag == start_job.tag &&
      dispatch.job.code.zc == start_job.code.zc));

  // The claim FIFO holds the claims of the model in order, its head in the
  // output register and the second in its one-entry store
  rbd_claim_t claim_stored;
  rbd_tag_t   claim_second;

  assign claim_stored = u_dut.u_claim_fifo.store[0];
  assign claim_second = claim_tag[claim_head+1'b1];

  lemma_claim_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      claim_count == (CLAIM_INDEX_W + 1)'(u_dut.claim_level) &&
      claim_tail == claim_head + CLAIM_INDEX_W'(claim_count));
  lemma_claim_head :
  assert property (@(posedge clk) disable iff (!rst_n) !claim_valid || claim.tag == claim_front);
  lemma_claim_second :
  assert property (@(posedge clk) disable iff (!rst_n)
      claim_count < 3'd2 || claim_stored.tag == claim_second);
`endif

`ifdef FORMAL_DEADLINE
  // Each job takes the deadline of its own instance
  assert property (@(posedge clk) disable iff (!rst_n)
      !push || u_dut.push_deadline == job_deadline);
`endif

`ifdef FORMAL_ORDER
  // Jobs leave in arrival order, each exactly once
  assert property (@(posedge clk) disable iff (!rst_n)
      !leave || (ref_count != '0 && u_dut.head_job.tag == leave_job.tag));
  assert property (@(posedge clk) disable iff (!rst_n) u_dut.count == ref_count);

  // Claims leave in the order they were made, each once
  assert property (@(posedge clk) disable iff (!rst_n)
      !claim_done || (claim_count != '0 && claim.tag == claim_front));
`endif

`ifdef FORMAL_KILL
  // A killed job is never dispatched, and only a killed job leaves silently
  assert property (@(posedge clk) disable iff (!rst_n) !u_dut.start || !leave_killed);
  assert property (@(posedge clk) disable iff (!rst_n)
      !leave || u_dut.start || u_dut.claim_push || leave_killed);
`endif

`ifdef FORMAL_DISPATCH
  // One dispatch per start, carrying the job that left
  assert property (@(posedge clk) disable iff (!rst_n) dispatch_new == start_before);
  assert property (@(posedge clk) disable iff (!rst_n) !dispatch_new ||
      (dispatch.job.tag == start_job.tag && dispatch.job.code.zc == start_job.code.zc));

  // Free lane groups only, as many as the lifting size needs
  assert property (@(posedge clk) disable iff (!rst_n)
      !dispatch_new || (dispatch_aligned && (dispatch_mask & ~free_before) == '0));

  // Nonzero cap within the maximum
  assert property (@(posedge clk) disable iff (!rst_n)
      !dispatch_new || (dispatch.iter_cap != '0 && dispatch.iter_cap <= max_before));
`endif

`ifdef FORMAL_HOLD
  // The claim FIFO's held-while-stalled checks, written as one expression
  logic       claim_stalled;
  rbd_claim_t claim_before;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) claim_stalled <= 1'b0;
    else claim_stalled <= claim_valid && !claim_ready;
  end

  always_ff @(posedge clk) claim_before <= claim;

  assert property (@(posedge clk) disable iff (!rst_n)
      !claim_stalled || (claim_valid && claim == claim_before));
`endif

`ifdef FORMAL_PROGRESS
  // A ready head leaves within the bound
  head_bound :
  assert property (@(posedge clk) disable iff (!rst_n) head_wait < PROGRESS_BOUND);
`endif

`ifdef FORMAL_LEAVE
  // Every queued job leaves within the bound
  for (genvar index = 0; index < DEPTH; index++) begin : g_leave
    assert property (@(posedge clk) disable iff (!rst_n) job_wait[index] < QUEUE_BOUND);
  end

  // A job has waited at most the head's wait plus one head bound for every
  // job that has left since it arrived
  for (genvar index = 0; index < DEPTH; index++) begin : g_leave_limit
    logic [ REF_INDEX_W-1:0] ahead;
    logic [QUEUE_WAIT_W-1:0] limit;

    assign ahead = REF_INDEX_W'(index) - ref_head;
    assign limit = QUEUE_WAIT_W'(head_wait) +
        QUEUE_WAIT_W'(PROGRESS_BOUND) * QUEUE_WAIT_W'(REF_INDEX_W'(DEPTH - 1) - ahead);

    assert property (@(posedge clk) disable iff (!rst_n) ref_valid[index] || job_wait[index] == '0);
    assert property (@(posedge clk) disable iff (!rst_n) !ref_valid[index] || job_wait[index] <= limit);
  end
`endif

`ifdef FORMAL_COVER
  // Reachable cases
  cover property (@(posedge clk) disable iff (!rst_n) dispatch_new);
  cover property (@(posedge clk) disable iff (!rst_n) claim_done);
  cover property (@(posedge clk) disable iff (!rst_n) leave && leave_killed);
  cover property (@(posedge clk) disable iff (!rst_n) ref_count == REF_COUNT_W'(DEPTH));
  cover property (@(posedge clk) disable iff (!rst_n) dispatch_new && dispatch.job.code.zc > PAIR_ZC);
  cover property (@(posedge clk) disable iff (!rst_n) head_wait == PROGRESS_BOUND - WAIT_W'(4));
  cover property (@(posedge clk) disable iff (!rst_n)
      armed_valid && instance_job[armed.ctx[1:0]] && ref_holds[armed.ctx[1:0]]);
  cover property (@(posedge clk) disable iff (!rst_n) push && instance_armed[job.tag.ctx[1:0]]);
`endif

`ifndef FORMAL
  // ==========================================================================
  // Simulation copies
  // ==========================================================================

  // Order
  assert property (@(posedge clk) disable iff (!rst_n)
      leave |-> ref_count != '0 && u_dut.head_job.tag == leave_job.tag);
  assert property (@(posedge clk) disable iff (!rst_n) u_dut.count == ref_count);
  assert property (@(posedge clk) disable iff (!rst_n)
      claim_done |-> claim_count != '0 && claim.tag == claim_front);

  // Kill
  assert property (@(posedge clk) disable iff (!rst_n) u_dut.start |-> !leave_killed);
  assert property (@(posedge clk) disable iff (!rst_n)
      leave && !u_dut.start && !u_dut.claim_push |-> leave_killed);

  // Dispatch
  assert property (@(posedge clk) disable iff (!rst_n)
      u_dut.start |=> dispatch_valid && dispatch.job == $past(
      leave_job
  ));
  assert property (@(posedge clk) disable iff (!rst_n) dispatch_valid && !$past(
      dispatch_valid && !dispatch_ready
  ) |-> $past(
      u_dut.start
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      u_dut.start |=> dispatch_aligned && (dispatch_mask & ~$past(
      group_free
  )) == '0);
  assert property (@(posedge clk) disable iff (!rst_n)
      u_dut.start |=> dispatch.iter_cap != '0 && dispatch.iter_cap <= $past(
      ctrl.max_iterations
  ));

  // Held while stalled
  assert property (@(posedge clk) disable iff (!rst_n)
      claim_valid && !claim_ready |=> claim_valid && $stable(
      claim
  ));

  // Deadline
  assert property (@(posedge clk) disable iff (!rst_n)
      push |-> u_dut.push_deadline == job_deadline);

  // Progress
  assert property (@(posedge clk) disable iff (!rst_n) head_wait < PROGRESS_BOUND);
  for (genvar index = 0; index < DEPTH; index++) begin : g_leave_copy
    assert property (@(posedge clk) disable iff (!rst_n) job_wait[index] < QUEUE_BOUND);
  end
`endif

endmodule
