// ============================================================================
// rbd_context_mgr.sv : burst contexts, regions, watchdog and outcome commit
// ============================================================================

module rbd_context_mgr
  import rbd_pkg::*;
#(
    parameter rbd_cfg_t CFG              = RBD_CFG_DEFAULT,
    parameter int       NUM_CLAIM_PORTS  = 8,
    parameter int       NUM_REGION_PORTS = 2,
    parameter type      sched_req_t      = rbd_sched_req_t,
    parameter type      win_req_t        = rbd_win_req_t,
    parameter type      claim_t          = rbd_claim_t,
    parameter type      commit_t         = rbd_commit_t
) (
    input logic      clk,
    input logic      rst_n,
    input rbd_ctrl_t ctrl,

    // Carrier state from the ingress
    input  logic [        SCOUNT_W-1:0] sample_count[CFG.NUM_CARRIERS],
    input  logic [CFG.NUM_CARRIERS-1:0] stall,
    output logic [CFG.NUM_CARRIERS-1:0] window_open,

    // Scheduler requests
    input  logic       sched_req_valid,
    output logic       sched_req_ready,
    input  sched_req_t sched_req,

    // Allocation
    output logic           ctx_start_valid,
    output rbd_ctx_start_t ctx_start,
    output logic           win_req_valid,
    input  logic           win_req_ready,
    output win_req_t       win_req,

    // Detected burst end and watchdog arming
    input  logic          detected_valid,
    input  rbd_detected_t detected,
    output logic          armed_valid,
    output rbd_tag_t      armed,

    // Outcome claims
    input  logic   [NUM_CLAIM_PORTS-1:0] claim_valid,
    output logic   [NUM_CLAIM_PORTS-1:0] claim_ready,
    input  claim_t                       claim          [NUM_CLAIM_PORTS],
    output logic   [NUM_CLAIM_PORTS-1:0] claim_committed,

    // Region pools
    input  logic              [NUM_REGION_PORTS-1:0] region_req_valid,
    output logic              [NUM_REGION_PORTS-1:0] region_req_ready,
    input  rbd_region_req_t                          region_req          [NUM_REGION_PORTS],
    output logic                                     region_grant_valid,
    output rbd_region_t                              region_grant,
    input  logic              [NUM_REGION_PORTS-1:0] region_release_valid,
    output logic              [NUM_REGION_PORTS-1:0] region_release_ready,
    input  rbd_region_t                              region_release      [NUM_REGION_PORTS],
    output logic                                     region_event_valid,
    output rbd_region_event_t                        region_event,

    // Commit and kill
    output logic      commit_valid,
    input  logic      commit_ready,
    output commit_t   commit,
    output logic      kill_valid,
    output rbd_kill_t kill
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int CONTEXTS = int'(CFG.NUM_CONTEXTS);
  localparam int CARRIERS = int'(CFG.NUM_CARRIERS);
  localparam int CLAIM_INDEX_W = NUM_CLAIM_PORTS > 1 ? $clog2(NUM_CLAIM_PORTS) : 1;
  localparam int WATCHDOG_W = $bits(ctrl.watchdog);
  localparam int DESC_W = $bits(rbd_desc_t);
  localparam int COMMIT_DEPTH = 4;
  localparam int COMMIT_COUNT_W = $clog2(COMMIT_DEPTH + 1);
  localparam int WIN_DEPTH = 4;
  localparam logic [WATCHDOG_W-1:0] WATCHDOG_LIMIT = WATCHDOG_W'(unsigned'(WATCHDOG_MAX));

  // Context bound of 1,740,800 clocks, which holds the longest burst at
  // 0.25 Msym/s with its detection window and the decode and report time
  localparam int CONTEXT_BOUND_TICKS = 1700;
  localparam int CONTEXT_BOUND_SLACK = 6 * CONTEXTS + 16;

  typedef logic [CTX_W-1:0] ctx_index_t;

  // ==========================================================================
  // Context state
  // ==========================================================================

  logic [  CONTEXTS-1:0] busy;
  logic [  CONTEXTS-1:0] live;
  logic [  CONTEXTS-1:0] dropping;
  logic [  CONTEXTS-1:0] end_known;
  logic [  CONTEXTS-1:0] armed_flag;
  logic [     GEN_W-1:0] ctx_gen       [CONTEXTS];
  logic [ CARRIER_W-1:0] ctx_carrier   [CONTEXTS];
  logic [  SCOUNT_W-1:0] ctx_end       [CONTEXTS];
  logic [WATCHDOG_W-1:0] watchdog_count[CONTEXTS];


  function automatic logic tag_live(rbd_tag_t tag, logic [CONTEXTS-1:0] live_mask,
                                    logic [GEN_W-1:0] generation);
    return live_mask[tag.ctx] && generation == tag.gen;
  endfunction

  // ==========================================================================
  // Free context
  // ==========================================================================

  logic       free_any;
  ctx_index_t free_ctx;

  always_comb begin
    free_any = 1'b0;
    free_ctx = '0;
    for (int c = CONTEXTS - 1; c >= 0; c--) begin
      if (!busy[c]) begin
        free_any = 1'b1;
        free_ctx = ctx_index_t'(c);
      end
    end
  end

  // ==========================================================================
  // Ports closed in reset
  // ==========================================================================

  // No request is taken while in reset nor in the first clock after it
  logic running;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end

  // ==========================================================================
  // Commit sources
  // ==========================================================================

  logic [COMMIT_COUNT_W-1:0] commit_count;
  logic                      commit_room;

  assign commit_room = commit_count < COMMIT_COUNT_W'(unsigned'(COMMIT_DEPTH));

  // A claim that won over a waiting watchdog, stall or scheduler commit makes
  // the claims wait for the next clock, so that a stream of claims cannot hold
  // the other sources back. A claim for the expired context it passed still
  // goes ahead, because a claim beats the watchdog of its own burst.
  logic       claim_yield;
  logic       yield_expiry;
  ctx_index_t yield_ctx;

  // Claims, lowest port first
  logic [NUM_CLAIM_PORTS-1:0] claim_hit;
  logic [NUM_CLAIM_PORTS-1:0] claim_take;
  logic                       claim_win;
  logic [  CLAIM_INDEX_W-1:0] claim_index;

  always_comb begin
    for (int p = 0; p < NUM_CLAIM_PORTS; p++) begin
      claim_hit[p] = running && claim_valid[p] &&
          tag_live(claim[p].tag, live, ctx_gen[claim[p].tag.ctx]);
      claim_take[p] = claim_hit[p]
          && (!claim_yield || (yield_expiry && claim[p].tag.ctx == yield_ctx));
    end
    claim_win   = 1'b0;
    claim_index = '0;
    for (int p = NUM_CLAIM_PORTS - 1; p >= 0; p--) begin
      if (claim_take[p]) begin
        claim_win   = commit_room;
        claim_index = CLAIM_INDEX_W'(unsigned'(p));
      end
    end
  end

  // A claim for the same instance as the winner loses and is dropped, and so
  // is a claim for an instance that is no longer live. Only the winner is
  // marked committed in the clock of its handshake. The ports' tags are
  // compared pairwise from the inputs and the winner picks its row, which
  // keeps the winner's tag multiplexer off claim_ready.
  logic [NUM_CLAIM_PORTS-1:0] claim_first;
  logic [NUM_CLAIM_PORTS-1:0] claim_same  [NUM_CLAIM_PORTS];

  assign claim_first = claim_take & ~(claim_take - 1'b1);

  always_comb begin
    for (int p = 0; p < NUM_CLAIM_PORTS; p++) begin
      for (int q = 0; q < NUM_CLAIM_PORTS; q++) begin
        claim_same[p][q] = claim[p].tag == claim[q].tag;
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_CLAIM_PORTS; p++) begin
      claim_ready[p] = running
          && (!claim_hit[p] || (commit_room && (claim_first & claim_same[p]) != '0));
      claim_committed[p] = claim_win && claim_index == CLAIM_INDEX_W'(unsigned'(p));
    end
  end

  // Watchdog expiry, taken in turn so that a context expiring again and again
  // cannot hold a higher one back
  logic       [CONTEXTS-1:0] expired;
  logic       [CONTEXTS-1:0] expired_grant;
  logic                      expired_any;
  ctx_index_t                expired_ctx;
  logic                      expiry_commit;

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      expired[c] = live[c] && armed_flag[c] && watchdog_count[c] == '0;
    end
  end

  // In the held clock only the expiry that was in turn is offered. An expiry
  // arriving ahead of it would otherwise take the turn while the claim for
  // the passed context still goes ahead, and the turn would never move.
  logic [CONTEXTS-1:0] expiry_request;

  assign expiry_request = claim_yield && yield_expiry
      ? expired & (CONTEXTS'(unsigned'(1)) << yield_ctx) : expired;

  rbd_rr_arbiter #(
      .N(CONTEXTS)
  ) u_expiry_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (expiry_request),
      .advance    (expiry_commit),
      .grant      (expired_grant),
      .grant_index(expired_ctx)
  );

  assign expired_any = expiry_request != '0;

  // Input stall or context bound found by the scan
  logic     stall_pending;
  logic     stall_overdue;
  rbd_tag_t stall_tag;
  logic     stall_live;

  assign stall_live = stall_pending && tag_live(
      stall_tag, live, ctx_gen[stall_tag.ctx]
  ) && !armed_flag[stall_tag.ctx];

  // Scheduler
  logic sched_valid;
  logic sched_start;
  logic sched_alloc;
  logic sched_commit;
  logic win_in_ready;

  assign sched_valid = sched_req_valid && running;
  assign sched_start = sched_valid && sched_req.start;

  // ==========================================================================
  // Commit decision
  // ==========================================================================

  typedef enum logic [2:0] {
    SRC_NONE,
    SRC_CLAIM,
    SRC_WATCHDOG,
    SRC_STALL,
    SRC_SCHED
  } commit_source_e;

  commit_source_e source;
  logic           decide;
  logic           decide_has_context;
  rbd_tag_t       decide_tag;
  rbd_outcome_e   decide_outcome;
  rbd_reason_e    decide_reason;
  logic           decide_kill;

  always_comb begin
    source = SRC_NONE;
    if (claim_win) begin
      source = SRC_CLAIM;
    end else if (commit_room && expired_any) begin
      source = SRC_WATCHDOG;
    end else if (commit_room && stall_live) begin
      source = SRC_STALL;
    end else if (commit_room && sched_valid && !(sched_req.start && free_any)) begin
      source = SRC_SCHED;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      claim_yield  <= 1'b0;
      yield_expiry <= 1'b0;
      yield_ctx    <= '0;
    end else begin
      claim_yield <= !claim_yield && source == SRC_CLAIM
          && (expired_any || stall_live || (sched_valid && !(sched_req.start && free_any)));
      yield_expiry <= expired_any;
      yield_ctx    <= expired_ctx;
    end
  end

  always_comb begin
    decide             = source != SRC_NONE;
    decide_has_context = 1'b1;
    decide_tag         = '0;
    decide_outcome     = OUT_LATE;
    decide_reason      = RSN_NONE;
    decide_kill        = 1'b1;
    unique case (source)
      SRC_CLAIM: begin
        decide_tag     = claim[claim_index].tag;
        decide_outcome = claim[claim_index].outcome;
        decide_reason  = claim[claim_index].reason;
        decide_kill    = claim_index != '0;
      end
      SRC_WATCHDOG: begin
        decide_tag.ctx = expired_ctx;
        decide_tag.gen = ctx_gen[expired_ctx];
        decide_reason  = RSN_WATCHDOG;
      end
      SRC_STALL: begin
        decide_tag    = stall_tag;
        decide_reason = stall_overdue ? RSN_WATCHDOG : RSN_INPUT_STALL;
      end
      SRC_SCHED: begin
        decide_has_context = 1'b0;
        decide_kill        = 1'b0;
        decide_outcome     = sched_start ? OUT_LATE : sched_req.outcome;
        decide_reason      = sched_start ? RSN_NO_CONTEXT : sched_req.reason;
      end
      SRC_NONE: begin
        decide_kill = 1'b0;
      end
    endcase
  end

  assign sched_alloc     = sched_start && free_any && win_in_ready;
  assign expiry_commit   = source == SRC_WATCHDOG
      || (source == SRC_CLAIM && expired_any && decide_tag.ctx == expired_ctx);
  assign sched_commit    = source == SRC_SCHED;
  assign sched_req_ready = sched_alloc || sched_commit;

  // ==========================================================================
  // Descriptor store
  // ==========================================================================

  logic [DESC_W-1:0] desc_read;

  rbd_ram_2p #(
      .WIDTH(DESC_W),
      .DEPTH(CONTEXTS)
  ) u_desc_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (sched_alloc),
      .wr_addr(free_ctx),
      .wr_data(sched_req.desc),
      .rd_en  (decide && decide_has_context),
      .rd_addr(decide_tag.ctx),
      .rd_data(desc_read)
  );

  // ==========================================================================
  // Commit output
  // ==========================================================================

  logic                               pending_valid;
  logic                               pending_has_context;
  rbd_tag_t                           pending_tag;
  rbd_outcome_e                       pending_outcome;
  rbd_reason_e                        pending_reason;
  rbd_desc_t                          pending_desc;
  rbd_plan_ecc_t                      pending_plan_ecc;
  commit_t                            commit_in;
  logic                               commit_in_ready;
  logic          [COMMIT_COUNT_W-1:0] commit_level;
  logic                               commit_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_valid <= 1'b0;
      kill_valid    <= 1'b0;
    end else begin
      pending_valid <= decide;
      kill_valid    <= decide && decide_kill;
    end
  end

  always_ff @(posedge clk) begin
    pending_has_context <= decide_has_context;
    pending_tag         <= decide_tag;
    pending_outcome     <= decide_outcome;
    pending_reason      <= decide_reason;
    pending_desc        <= sched_req.desc;
    pending_plan_ecc    <= sched_req.plan_ecc;
    kill.tag            <= decide_tag;
  end

  always_comb begin
    commit_in             = '0;
    commit_in.has_context = pending_has_context;
    commit_in.tag         = pending_tag;
    commit_in.outcome     = pending_outcome;
    commit_in.reason      = pending_reason;
    commit_in.desc        = pending_has_context ? rbd_desc_t'(desc_read) : pending_desc;
    commit_in.plan_ecc    = pending_has_context ? '0 : pending_plan_ecc;
  end

  rbd_fifo #(
      .T    (commit_t),
      .DEPTH(COMMIT_DEPTH)
  ) u_commit_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pending_valid),
      .in_ready (commit_in_ready),
      .in_data  (commit_in),
      .out_valid(commit_valid),
      .out_ready(commit_ready),
      .out_data (commit),
      .level    (commit_level)
  );

  assign commit_done = commit_valid && commit_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_count <= '0;
    end else begin
      commit_count <= commit_count + COMMIT_COUNT_W'(decide) - COMMIT_COUNT_W'(commit_done);
    end
  end

  // ==========================================================================
  // Window request queue
  // ==========================================================================

  win_req_t                           win_in;
  logic     [$clog2(WIN_DEPTH+1)-1:0] win_level;

  always_comb begin
    win_in      = '0;
    win_in.tag  = '{ctx: free_ctx, gen: ctx_gen[free_ctx] + 1'b1};
    win_in.desc = sched_req.desc;
  end

  rbd_fifo #(
      .T    (win_req_t),
      .DEPTH(WIN_DEPTH)
  ) u_win_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sched_alloc),
      .in_ready (win_in_ready),
      .in_data  (win_in),
      .out_valid(win_req_valid),
      .out_ready(win_req_ready),
      .out_data (win_req),
      .level    (win_level)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_start_valid <= 1'b0;
    end else begin
      ctx_start_valid <= sched_alloc;
    end
  end

  always_ff @(posedge clk) begin
    ctx_start <= win_in;
  end

  // ==========================================================================
  // Arming and stall check
  // ==========================================================================

  // One carrier's count per clock is compared with the ends of all contexts
  // on that carrier, so a watchdog is armed at most NUM_CARRIERS clocks after
  // its end is reached. The comparison takes the difference on REACH_W bits,
  // which is wrap-safe because an end lies less than 2^15 samples ahead of
  // the count when it becomes known and is marked within a few clocks of
  // being passed.
  localparam int REACH_W = 16;
  localparam logic [CARRIER_W-1:0] LAST_CARRIER = CARRIER_W'(unsigned'(CARRIERS - 1));

  logic       [CARRIER_W-1:0] check_carrier;
  logic       [CARRIER_W-1:0] check_carrier_q;
  logic       [  REACH_W-1:0] check_count;
  logic       [ CONTEXTS-1:0] reached;
  logic       [ CONTEXTS-1:0] reach_hit;
  logic       [ CONTEXTS-1:0] silent;
  logic       [ CONTEXTS-1:0] overdue;
  logic                       arm;
  ctx_index_t                 arm_ctx;
  logic                       stall_found;
  ctx_index_t                 stall_ctx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_carrier <= '0;
    end else begin
      check_carrier <= check_carrier == LAST_CARRIER ? '0 : check_carrier + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    check_carrier_q <= check_carrier;
    check_count     <= sample_count[check_carrier][REACH_W-1:0];
  end

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      logic [REACH_W-1:0] ahead;
      ahead = check_count - ctx_end[c][REACH_W-1:0];
      reach_hit[c] = live[c] && end_known[c] && ctx_carrier[c] == check_carrier_q
          && !ahead[REACH_W-1];
      silent[c]    = live[c] && !armed_flag[c] && !reached[c]
          && (stall[ctx_carrier[c]] || !ctrl.carrier_enable[ctx_carrier[c]] || overdue[c]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reached <= '0;
    end else begin
      reached <= reached | reach_hit;
      if (sched_alloc) reached[free_ctx] <= 1'b0;
    end
  end

  // Lowest context first for both
  always_comb begin
    arm         = 1'b0;
    arm_ctx     = '0;
    stall_found = 1'b0;
    stall_ctx   = '0;
    for (int c = CONTEXTS - 1; c >= 0; c--) begin
      if (live[c] && reached[c] && !armed_flag[c]) begin
        arm     = 1'b1;
        arm_ctx = ctx_index_t'(c);
      end
      if (silent[c]) begin
        stall_found = 1'b1;
        stall_ctx   = ctx_index_t'(c);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall_pending <= 1'b0;
      stall_overdue <= 1'b0;
      stall_tag     <= '0;
      armed_valid   <= 1'b0;
      armed         <= '0;
    end else begin
      if (!stall_pending && stall_found) begin
        stall_pending <= 1'b1;
        stall_overdue <= overdue[stall_ctx];
        stall_tag     <= '{ctx: stall_ctx, gen: ctx_gen[stall_ctx]};
      end else if (stall_pending && (source == SRC_STALL || !stall_live)) begin
        stall_pending <= 1'b0;
      end
      armed_valid <= arm;
      armed       <= '{ctx: arm_ctx, gen: ctx_gen[arm_ctx]};
    end
  end

  // ==========================================================================
  // Context bound
  // ==========================================================================

  // A context whose burst end is not reached within CONTEXT_BOUND ticks of
  // its allocation is ended by the stall scan with reason watchdog, so that
  // no context waits on samples that never come, whatever STALL holds.
  // Deadlines are kept in ticks of 1,024 clocks and compared one context per
  // clock, and the bound is under half the tick range, so the sign of the
  // difference is exact across a wrap of the tick count.
  localparam int TICK_W = 10;
  localparam int STAMP_W = 12;
  localparam logic [STAMP_W-1:0] CONTEXT_BOUND = STAMP_W'(unsigned'(CONTEXT_BOUND_TICKS));
  localparam ctx_index_t LAST_CONTEXT = ctx_index_t'(unsigned'(CONTEXTS - 1));

  logic       [ TICK_W-1:0] tick_count;
  logic       [STAMP_W-1:0] now_ticks;
  logic       [STAMP_W-1:0] ctx_deadline [CONTEXTS];
  ctx_index_t               scan_ctx;
  ctx_index_t               scan_ctx_q;
  logic                     scan_fresh;
  logic       [STAMP_W-1:0] scan_deadline;
  logic       [STAMP_W-1:0] scan_past;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_count <= '0;
      now_ticks  <= '0;
      scan_ctx   <= '0;
    end else begin
      tick_count <= tick_count + 1'b1;
      if (tick_count == '1) now_ticks <= now_ticks + 1'b1;
      scan_ctx <= scan_ctx == LAST_CONTEXT ? '0 : scan_ctx + 1'b1;
    end
  end

  // A context allocated in the clock of its read has its new deadline
  // written only behind it, so its first compare is skipped
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_ctx_q    <= '0;
      scan_fresh    <= 1'b0;
      scan_deadline <= '0;
    end else begin
      scan_ctx_q    <= scan_ctx;
      scan_fresh    <= sched_alloc && free_ctx == scan_ctx;
      scan_deadline <= ctx_deadline[scan_ctx];
    end
  end

  assign scan_past = now_ticks - scan_deadline;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overdue <= '0;
      for (int c = 0; c < CONTEXTS; c++) ctx_deadline[c] <= '0;
    end else begin
      if (!scan_fresh && live[scan_ctx_q] && !armed_flag[scan_ctx_q] && !scan_past[STAMP_W-1]) begin
        overdue[scan_ctx_q] <= 1'b1;
      end
      if (sched_alloc) begin
        overdue[free_ctx]      <= 1'b0;
        ctx_deadline[free_ctx] <= now_ticks + CONTEXT_BOUND;
      end
    end
  end

  // ==========================================================================
  // Region pools
  // ==========================================================================

  logic       drop_finish;
  ctx_index_t drop_ctx;

  rbd_region_pool #(
      .CFG             (CFG),
      .NUM_REGION_PORTS(NUM_REGION_PORTS)
  ) u_region_pool (
      .clk                 (clk),
      .rst_n               (rst_n),
      .enable              (running),
      .live                (live),
      .busy                (busy),
      .dropping            (dropping),
      .ctx_gen             (ctx_gen),
      .region_req_valid    (region_req_valid),
      .region_req_ready    (region_req_ready),
      .region_req          (region_req),
      .region_grant_valid  (region_grant_valid),
      .region_grant        (region_grant),
      .region_release_valid(region_release_valid),
      .region_release_ready(region_release_ready),
      .region_release      (region_release),
      .region_event_valid  (region_event_valid),
      .region_event        (region_event),
      .drop_done           (drop_finish),
      .drop_ctx            (drop_ctx)
  );

  // ==========================================================================
  // State update
  // ==========================================================================

  logic [WATCHDOG_W-1:0] watchdog_load;

  assign watchdog_load = ctrl.watchdog > WATCHDOG_LIMIT ? WATCHDOG_LIMIT : ctrl.watchdog;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy       <= '0;
      live       <= '0;
      dropping   <= '0;
      end_known  <= '0;
      armed_flag <= '0;
      for (int c = 0; c < CONTEXTS; c++) begin
        ctx_gen[c]        <= '0;
        ctx_carrier[c]    <= '0;
        ctx_end[c]        <= '0;
        watchdog_count[c] <= '0;
      end
    end else begin
      // Watchdog count down
      for (int c = 0; c < CONTEXTS; c++) begin
        if (armed_flag[c] && watchdog_count[c] != '0) begin
          watchdog_count[c] <= watchdog_count[c] - 1'b1;
        end
      end

      // Allocation
      if (sched_alloc) begin
        busy[free_ctx]        <= 1'b1;
        live[free_ctx]        <= 1'b1;
        end_known[free_ctx]   <= 1'b0;
        armed_flag[free_ctx]  <= 1'b0;
        ctx_gen[free_ctx]     <= ctx_gen[free_ctx] + 1'b1;
        ctx_carrier[free_ctx] <= sched_req.desc.carrier;
      end

      // Detected burst end
      if (detected_valid && tag_live(detected.tag, live, ctx_gen[detected.tag.ctx])) begin
        ctx_end[detected.tag.ctx]   <= detected.end_sample;
        end_known[detected.tag.ctx] <= 1'b1;
      end

      // Arming
      if (arm) begin
        armed_flag[arm_ctx]     <= 1'b1;
        watchdog_count[arm_ctx] <= watchdog_load;
      end

      // Commit
      if (decide && decide_has_context) begin
        live[decide_tag.ctx] <= 1'b0;
      end

      if (commit_done && commit.has_context) begin
        dropping[commit.tag.ctx] <= 1'b1;
      end

      // Context free once its regions are released
      if (drop_finish) begin
        dropping[drop_ctx]   <= 1'b0;
        busy[drop_ctx]       <= 1'b0;
        armed_flag[drop_ctx] <= 1'b0;
        end_known[drop_ctx]  <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Open windows per carrier
  // ==========================================================================

  logic [CARRIERS-1:0] window_any;

  always_comb begin
    window_any = '0;
    for (int c = 0; c < CONTEXTS; c++) begin
      if (live[c] && !armed_flag[c]) window_any[ctx_carrier[c]] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_open <= '0;
    end else begin
      window_open <= window_any;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic [15:0] armed_age[CONTEXTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < CONTEXTS; c++) armed_age[c] <= '0;
    end else begin
      for (int c = 0; c < CONTEXTS; c++) begin
        armed_age[c] <= live[c] && armed_flag[c] ? armed_age[c] + 16'd1 : '0;
      end
    end
  end

  // One commit per context instance
  assert property (@(posedge clk) disable iff (!rst_n)
      !(decide && decide_has_context && !live[decide_tag.ctx]));
  assert property (@(posedge clk) disable iff (!rst_n)
      !(decide && decide_has_context && ctx_gen[decide_tag.ctx] != decide_tag.gen));

  // Released within the bound once armed. Each expiry ahead of a firing
  // watchdog can be preceded by one claim.
  for (genvar c = 0; c < CONTEXTS; c++) begin : g_bound
    assert property (@(posedge clk) disable iff (!rst_n)
        armed_age[c] <= 16'(unsigned'(WATCHDOG_MAX + 2 * CONTEXTS + 1)));
  end

  // A context not armed is ended within its bound. The scan, a stall
  // commit of every other context and the waits of the armed ones come on
  // top of the bound.
  logic [21:0] unarmed_age[CONTEXTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < CONTEXTS; c++) unarmed_age[c] <= '0;
    end else begin
      for (int c = 0; c < CONTEXTS; c++) begin
        unarmed_age[c] <= live[c] && !armed_flag[c] ? unarmed_age[c] + 22'd1 : '0;
      end
    end
  end

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_context_bound
    assert property (@(posedge clk) disable iff (!rst_n)
        unarmed_age[c] <= 22'(unsigned'(CONTEXT_BOUND_TICKS * 1024 + CONTEXT_BOUND_SLACK)));
  end

  // The expiry taken is one that has fired
  assert property (@(posedge clk) disable iff (!rst_n)
      expiry_commit |-> (expired_grant & expired) != '0 && expired[expired_ctx]);

  // A held claim waits one clock at most
  assert property (@(posedge clk) disable iff (!rst_n) claim_yield |=> !claim_yield);

  // A committed claim is one that is taken
  assert property (@(posedge clk) disable iff (!rst_n)
      (claim_committed & ~(claim_valid & claim_ready)) == '0);
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(claim_committed));
  assert property (@(posedge clk) disable iff (!rst_n)
      claim_take != '0 |-> claim_first == NUM_CLAIM_PORTS'(unsigned'(1)) << claim_index);

  // Nothing taken before the ports open
  assert property (@(posedge clk) disable iff (!rst_n)
      running || !(sched_req_ready || claim_ready != '0 || region_req_ready != '0));

  // No lost scheduler request
  assert property (@(posedge clk) disable iff (!rst_n)
      !(sched_req_valid && sched_req_ready && !sched_alloc && !sched_commit));
  assert property (@(posedge clk) disable iff (!rst_n) !(sched_alloc && sched_commit));

  // Detected ends arrive on the context's own carrier
  assert property (@(posedge clk) disable iff (!rst_n) !(detected_valid && tag_live(
      detected.tag, live, ctx_gen[detected.tag.ctx]
  ) && detected.carrier != ctx_carrier[detected.tag.ctx]));

  // Queues never overflow
  assert property (@(posedge clk) disable iff (!rst_n) !(pending_valid && !commit_in_ready));
  assert property (@(posedge clk) disable iff (!rst_n) commit_level <= commit_count);
  assert property (@(posedge clk) disable iff (!rst_n) win_level <= ($clog2(
      WIN_DEPTH + 1
  ))'(unsigned'(WIN_DEPTH)));

  // Stream stability
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid && !commit_ready |=> commit_valid && $stable(
      commit
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      win_req_valid && !win_req_ready |=> win_req_valid && $stable(
      win_req
  ));
`endif

endmodule
