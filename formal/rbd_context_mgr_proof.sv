// ============================================================================
// rbd_context_mgr_proof.sv : formal harness of contexts, regions and commit
// ============================================================================

module rbd_context_mgr_proof
  import rbd_pkg::*;
#(
    // A power of two, the harness names contexts by their low tag bits
    parameter int CONTEXT_COUNT = 4,
    parameter int CLAIM_PORTS   = 2,
    parameter int REGION_PORTS  = 2
) (
    input logic                                             clk,
    input logic                                             rst_n,
    input rbd_ctrl_t                                        ctrl,
    input logic            [             1:0][SCOUNT_W-1:0] sample_count,
    input logic            [             1:0]               stall,
    input logic                                             sched_req_valid,
    input rbd_sched_req_t                                   sched_req,
    input logic                                             win_req_ready,
    input logic                                             detected_valid,
    input rbd_detected_t                                    detected,
    input logic            [ CLAIM_PORTS-1:0]               claim_valid,
    input rbd_claim_t      [ CLAIM_PORTS-1:0]               claim,
    input logic            [REGION_PORTS-1:0]               region_req_valid,
    input rbd_region_req_t [REGION_PORTS-1:0]               region_req,
    input logic            [REGION_PORTS-1:0]               region_release_valid,
    input rbd_region_t     [REGION_PORTS-1:0]               region_release,
    input logic                                             commit_ready
);

  // ==========================================================================
  // Reduced configuration
  // ==========================================================================

  // Two carriers and two regions in each pool
  localparam rbd_cfg_t CFG = '{
      NUM_CARRIERS   : 2,
      NUM_CONTEXTS   : CONTEXT_COUNT,
      SYMBUF_REGIONS : 2,
      SYMBUF_SYMBOLS : 256,
      LLR_REGIONS    : 2,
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
  localparam int INDEX_W = $clog2(CONTEXTS);
  localparam int REGIONS = 2;
  localparam int POOLS = 2;
  localparam int AGE_W = 6;

  // Watchdog loads of at most 7 clocks keep the counters small
  localparam logic [14:0] WATCHDOG_REDUCED = 15'd7;

  // Clocks an armed context may stay live while the commit port is ready:
  // the watchdog, then an expiry and a claim for every context and one more
  // claim, the rule of the interface specification
  localparam logic [AGE_W-1:0] PROGRESS_BOUND =
      AGE_W'(int'(WATCHDOG_REDUCED) + 2 * CONTEXT_COUNT + 1);

  // Clocks from commit to free while the commit port is ready. The commit
  // waits behind at most four others, and each context dropping ahead of it
  // takes up to three clocks. The bound is not tight.
  localparam logic [AGE_W-1:0] FREE_BOUND = AGE_W'(8 + 4 * CONTEXT_COUNT);

  // ==========================================================================
  // Unit under proof
  // ==========================================================================

  logic              [    SCOUNT_W-1:0] sample_count_array   [    CARRIERS];
  rbd_claim_t                           claim_array          [ CLAIM_PORTS];
  rbd_region_req_t                      region_req_array     [REGION_PORTS];
  rbd_region_t                          region_release_array [REGION_PORTS];
  logic              [    CARRIERS-1:0] window_open;
  logic                                 sched_req_ready;
  logic                                 ctx_start_valid;
  rbd_ctx_start_t                       ctx_start;
  logic                                 win_req_valid;
  rbd_win_req_t                         win_req;
  logic                                 armed_valid;
  rbd_tag_t                             armed;
  logic              [ CLAIM_PORTS-1:0] claim_ready;
  logic              [REGION_PORTS-1:0] region_req_ready;
  logic                                 region_grant_valid;
  rbd_region_t                          region_grant;
  logic              [REGION_PORTS-1:0] region_release_ready;
  logic                                 region_event_valid;
  rbd_region_event_t                    region_event;
  logic                                 commit_valid;
  rbd_commit_t                          commit;
  logic                                 kill_valid;
  rbd_kill_t                            kill;

  always_comb begin
    for (int index = 0; index < CARRIERS; index++) sample_count_array[index] = sample_count[index];
    for (int index = 0; index < CLAIM_PORTS; index++) claim_array[index] = claim[index];
    for (int index = 0; index < REGION_PORTS; index++) begin
      region_req_array[index]     = region_req[index];
      region_release_array[index] = region_release[index];
    end
  end

  rbd_context_mgr #(
      .CFG             (CFG),
      .NUM_CLAIM_PORTS (CLAIM_PORTS),
      .NUM_REGION_PORTS(REGION_PORTS)
  ) u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctrl                (ctrl),
      .sample_count        (sample_count_array),
      .stall               (stall),
      .window_open         (window_open),
      .sched_req_valid     (sched_req_valid),
      .sched_req_ready     (sched_req_ready),
      .sched_req           (sched_req),
      .ctx_start_valid     (ctx_start_valid),
      .ctx_start           (ctx_start),
      .win_req_valid       (win_req_valid),
      .win_req_ready       (win_req_ready),
      .win_req             (win_req),
      .detected_valid      (detected_valid),
      .detected            (detected),
      .armed_valid         (armed_valid),
      .armed               (armed),
      .claim_valid         (claim_valid),
      .claim_ready         (claim_ready),
      .claim               (claim_array),
      .region_req_valid    (region_req_valid),
      .region_req_ready    (region_req_ready),
      .region_req          (region_req_array),
      .region_grant_valid  (region_grant_valid),
      .region_grant        (region_grant),
      .region_release_valid(region_release_valid),
      .region_release_ready(region_release_ready),
      .region_release      (region_release_array),
      .region_event_valid  (region_event_valid),
      .region_event        (region_event),
      .commit_valid        (commit_valid),
      .commit_ready        (commit_ready),
      .commit              (commit),
      .kill_valid          (kill_valid),
      .kill                (kill)
  );

  // ==========================================================================
  // Reset at the first clock
  // ==========================================================================

  logic first_clock = 1'b1;

  always_ff @(posedge clk) first_clock <= 1'b0;

  // ==========================================================================
  // Context instances
  // ==========================================================================

  // Instances as announced by the allocation broadcast, and the outcome the
  // first accepted claim of each one asks for
  logic         [   GEN_W-1:0] instance_gen            [CONTEXTS];
  logic         [CONTEXTS-1:0] instance_used;
  logic         [CONTEXTS-1:0] commit_seen;
  logic         [CONTEXTS-1:0] kill_seen;
  logic         [CONTEXTS-1:0] expect_valid;
  logic         [CONTEXTS-1:0] expect_port0;
  rbd_outcome_e                expect_outcome          [CONTEXTS];
  rbd_reason_e                 expect_reason           [CONTEXTS];
  logic         [CONTEXTS-1:0] claim_first;
  logic         [CONTEXTS-1:0] claim_first_port0;
  rbd_claim_t                  claim_first_data        [CONTEXTS];
  logic                        commit_done;
  logic         [   CTX_W-1:0] commit_ctx;
  logic         [   CTX_W-1:0] kill_ctx;
  logic         [   CTX_W-1:0] start_ctx;
  logic         [CONTEXTS-1:0] fresh;
  logic         [   GEN_W-1:0] current_gen             [CONTEXTS];
  logic         [CONTEXTS-1:0] busy_before;
  logic         [CARRIER_W-1:0] instance_carrier       [CONTEXTS];

  rbd_outcome_e                commit_outcome_expected;
  rbd_reason_e                 commit_reason_expected;

  assign commit_done             = commit_valid && commit_ready;
  assign commit_outcome_expected = expect_outcome[commit_ctx[INDEX_W-1:0]];
  assign commit_reason_expected  = expect_reason[commit_ctx[INDEX_W-1:0]];
  assign commit_ctx              = commit.tag.ctx;
  assign kill_ctx                = kill.tag.ctx;
  assign start_ctx               = ctx_start.tag.ctx;

  // The broadcast clock already belongs to the new instance
  always_comb begin
    for (int index = 0; index < CONTEXTS; index++) begin
      fresh[index]       = ctx_start_valid && start_ctx == CTX_W'(unsigned'(index));
      current_gen[index] = fresh[index] ? ctx_start.tag.gen : instance_gen[index];
    end
  end

  // Lowest port whose claim for the live instance is taken in this clock
  always_comb begin
    for (int context_index = 0; context_index < CONTEXTS; context_index++) begin
      claim_first[context_index]       = 1'b0;
      claim_first_port0[context_index] = 1'b0;
      claim_first_data[context_index]  = '0;
      for (int port = CLAIM_PORTS - 1; port >= 0; port--) begin
        if (claim_valid[port] && claim_ready[port] &&
            claim[port].tag.ctx == CTX_W'(unsigned'(context_index)) &&
            claim[port].tag.gen == current_gen[context_index] &&
            u_dut.live[context_index]) begin
          claim_first[context_index]       = 1'b1;
          claim_first_port0[context_index] = port == 0;
          claim_first_data[context_index]  = claim[port];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      instance_used <= '0;
      commit_seen   <= '0;
      kill_seen     <= '0;
      expect_valid  <= '0;
      expect_port0  <= '0;
      for (int index = 0; index < CONTEXTS; index++) begin
        instance_gen[index]     <= '0;
        instance_carrier[index] <= '0;
      end
    end else begin
      if (kill_valid) kill_seen[kill_ctx[INDEX_W-1:0]] <= 1'b1;
      if (commit_done && commit.has_context) commit_seen[commit_ctx[INDEX_W-1:0]] <= 1'b1;
      if (ctx_start_valid) begin
        instance_carrier[start_ctx[INDEX_W-1:0]] <= ctx_start.desc.carrier;
        instance_gen[start_ctx[INDEX_W-1:0]]  <= ctx_start.tag.gen;
        instance_used[start_ctx[INDEX_W-1:0]] <= 1'b1;
        commit_seen[start_ctx[INDEX_W-1:0]]   <= 1'b0;
        kill_seen[start_ctx[INDEX_W-1:0]]     <= 1'b0;
        expect_valid[start_ctx[INDEX_W-1:0]]  <= 1'b0;
      end
      for (int index = 0; index < CONTEXTS; index++) begin
        if (claim_first[index] && !(expect_valid[index] && !fresh[index])) begin
          expect_valid[index]   <= 1'b1;
          expect_port0[index]   <= claim_first_port0[index];
          expect_outcome[index] <= claim_first_data[index].outcome;
          expect_reason[index]  <= claim_first_data[index].reason;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) busy_before <= '0;
    else busy_before <= u_dut.busy;
  end

  // ==========================================================================
  // Region owners from the event broadcast
  // ==========================================================================

  logic     [ REGIONS-1:0] owned        [POOLS];
  rbd_tag_t                owner        [POOLS] [REGIONS];
  logic                    event_pool;
  logic                    event_region;
  logic                    event_owned;
  rbd_tag_t                event_owner;
  logic                    grant_owned;
  rbd_tag_t                grant_owner;
  logic     [CONTEXTS-1:0] holds_any;

  assign event_pool   = region_event.region.pool;
  assign event_region = region_event.region.region[0];
  assign event_owned  = owned[event_pool][event_region];
  assign event_owner  = owner[event_pool][event_region];
  assign grant_owned  = owned[region_grant.pool][region_grant.region[0]];
  assign grant_owner  = owner[region_grant.pool][region_grant.region[0]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int pool = 0; pool < POOLS; pool++) owned[pool] <= '0;
    end else if (region_event_valid) begin
      owned[event_pool][event_region] <= region_event.grant;
    end
  end

  always_ff @(posedge clk) begin
    if (region_event_valid && region_event.grant) begin
      owner[event_pool][event_region] <= region_event.region.tag;
    end
  end

  always_comb begin
    for (int context_index = 0; context_index < CONTEXTS; context_index++) begin
      holds_any[context_index] = 1'b0;
      for (int pool = 0; pool < POOLS; pool++) begin
        for (int region = 0; region < REGIONS; region++) begin
          if (owned[pool][region] && owner[pool][region].ctx == CTX_W'(unsigned'(context_index))) begin
            holds_any[context_index] = 1'b1;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Progress
  // ==========================================================================

  logic [AGE_W-1:0] armed_age  [CONTEXTS];
  logic [AGE_W-1:0] oldest_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int index = 0; index < CONTEXTS; index++) armed_age[index] <= '0;
    end else begin
      for (int index = 0; index < CONTEXTS; index++) begin
        if (u_dut.live[index] && u_dut.armed_flag[index] && commit_ready &&
            armed_age[index] != '1) begin
          armed_age[index] <= armed_age[index] + 1'b1;
        end else begin
          armed_age[index] <= '0;
        end
      end
    end
  end

  always_comb begin
    oldest_age = '0;
    for (int index = 0; index < CONTEXTS; index++) begin
      if (armed_age[index] > oldest_age) oldest_age = armed_age[index];
    end
  end

  // Committed but not yet free
  logic [AGE_W-1:0] free_age       [CONTEXTS];
  logic [AGE_W-1:0] oldest_free_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int index = 0; index < CONTEXTS; index++) free_age[index] <= '0;
    end else begin
      for (int index = 0; index < CONTEXTS; index++) begin
        if (u_dut.busy[index] && !u_dut.live[index] && commit_ready && free_age[index] != '1) begin
          free_age[index] <= free_age[index] + 1'b1;
        end else begin
          free_age[index] <= '0;
        end
      end
    end
  end

  always_comb begin
    oldest_free_age = '0;
    for (int index = 0; index < CONTEXTS; index++) begin
      if (free_age[index] > oldest_free_age) oldest_free_age = free_age[index];
    end
  end

  // ==========================================================================
  // Environment
  // ==========================================================================

  always_comb begin
    if (first_clock)
      assume (!rst_n);
      else assume (rst_n);
  end

  // Reduced ranges
  assume property (@(posedge clk) ctrl.watchdog <= WATCHDOG_REDUCED);
  assume property (@(posedge clk) !sched_req_valid || sched_req.desc.carrier < CARRIER_W'(unsigned'(CARRIERS)));
  assume property (@(posedge clk) !detected_valid || (detected.tag.ctx < CTX_W'(unsigned'(CONTEXTS)) &&
                   detected.carrier < CARRIER_W'(unsigned'(CARRIERS))));

  // A detected end names its instance's own carrier, from the broadcast
  // clock on
  logic [CARRIER_W-1:0] detected_carrier;

  assign detected_carrier = fresh[detected.tag.ctx[INDEX_W-1:0]] ? ctx_start.desc.carrier :
      instance_carrier[detected.tag.ctx[INDEX_W-1:0]];

  assume property (@(posedge clk) !detected_valid ||
                   current_gen[detected.tag.ctx[INDEX_W-1:0]] != detected.tag.gen ||
                   detected.carrier == detected_carrier);

  for (genvar port = 0; port < CLAIM_PORTS; port++) begin : g_claim_range
    assume property (@(posedge clk) !claim_valid[port] || claim[port].tag.ctx < CTX_W'(unsigned'(CONTEXTS)));
  end

  for (genvar port = 0; port < REGION_PORTS; port++) begin : g_region_range
    assume property (@(posedge clk)
        !region_req_valid[port] || region_req[port].tag.ctx < CTX_W'(unsigned'(CONTEXTS)));
    assume property (@(posedge clk) !region_release_valid[port] ||
        (region_release[port].tag.ctx < CTX_W'(unsigned'(CONTEXTS)) &&
         region_release[port].region < LREGION_W'(unsigned'(REGIONS))));
  end

  // Offers are held until taken
  logic                               sched_waiting;
  rbd_sched_req_t                     sched_before;
  logic            [ CLAIM_PORTS-1:0] claim_waiting;
  rbd_claim_t      [ CLAIM_PORTS-1:0] claim_before;
  logic            [REGION_PORTS-1:0] request_waiting;
  rbd_region_req_t [REGION_PORTS-1:0] request_before;
  logic            [REGION_PORTS-1:0] release_waiting;
  rbd_region_t     [REGION_PORTS-1:0] release_before;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_waiting   <= 1'b0;
      claim_waiting   <= '0;
      request_waiting <= '0;
      release_waiting <= '0;
    end else begin
      sched_waiting   <= sched_req_valid && !sched_req_ready;
      claim_waiting   <= claim_valid & ~claim_ready;
      request_waiting <= region_req_valid & ~region_req_ready;
      release_waiting <= region_release_valid & ~region_release_ready;
    end
  end

  always_ff @(posedge clk) begin
    sched_before   <= sched_req;
    claim_before   <= claim;
    request_before <= region_req;
    release_before <= region_release;
  end

  assume property (@(posedge clk) !sched_waiting || (sched_req_valid &&
                   sched_req.start == sched_before.start &&
                   sched_req.outcome == sched_before.outcome &&
                   sched_req.reason == sched_before.reason &&
                   sched_req.desc.carrier == sched_before.desc.carrier));

  for (genvar port = 0; port < CLAIM_PORTS; port++) begin : g_claim_hold
    assume property (@(posedge clk)
        !claim_waiting[port] || (claim_valid[port] && claim[port] == claim_before[port]));
  end

  for (genvar port = 0; port < REGION_PORTS; port++) begin : g_region_hold
    assume property (@(posedge clk) !request_waiting[port] ||
        (region_req_valid[port] && region_req[port] == request_before[port]));
    assume property (@(posedge clk) !release_waiting[port] ||
        (region_release_valid[port] && region_release[port] == release_before[port]));
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

`ifdef FORMAL_COMMIT
  // Exactly one commit per instance, and only for an allocated one
  assert property (@(posedge clk) disable iff (!rst_n)
      !(commit_done && commit.has_context) || (instance_used[commit_ctx[INDEX_W-1:0]] &&
      instance_gen[commit_ctx[INDEX_W-1:0]] == commit.tag.gen && !commit_seen[commit_ctx[INDEX_W-1:0]]));

  // A context is allocated again only after its commit was taken
  assert property (@(posedge clk) disable iff (!rst_n)
      !ctx_start_valid || !instance_used[start_ctx[INDEX_W-1:0]] || commit_seen[start_ctx[INDEX_W-1:0]]);
  for (genvar index = 0; index < CONTEXTS; index++) begin : g_release
    assert property (@(posedge clk) disable iff (!rst_n)
        !(busy_before[index] && !u_dut.busy[index]) || commit_seen[index]);
  end

`endif

`ifdef FORMAL_OUTCOME
  // The first accepted claim sets the outcome, also against a watchdog
  assert property (@(posedge clk) disable iff (!rst_n)
      !(commit_done && commit.has_context && expect_valid[commit_ctx[INDEX_W-1:0]]) ||
      (commit.outcome == commit_outcome_expected &&
       commit.reason == commit_reason_expected));

  // Every commit with a context is killed first, unless claimed on port 0
  assert property (@(posedge clk) disable iff (!rst_n)
      !(commit_done && commit.has_context) ||
      (expect_valid[commit_ctx[INDEX_W-1:0]] && expect_port0[commit_ctx[INDEX_W-1:0]]) ||
      kill_seen[commit_ctx[INDEX_W-1:0]]);

  // An arm names the current instance, never one already killed, as the job
  // queue proof assumes
  assert property (@(posedge clk) disable iff (!rst_n)
      !armed_valid || (instance_used[armed.ctx[INDEX_W-1:0]] &&
      instance_gen[armed.ctx[INDEX_W-1:0]] == armed.gen && !kill_seen[armed.ctx[INDEX_W-1:0]]));

  // A kill names the current instance once, never after a port 0 claim
  assert property (@(posedge clk) disable iff (!rst_n)
      !kill_valid || (instance_used[kill_ctx[INDEX_W-1:0]] && instance_gen[kill_ctx[INDEX_W-1:0]] == kill.tag.gen &&
      !kill_seen[kill_ctx[INDEX_W-1:0]] && !commit_seen[kill_ctx[INDEX_W-1:0]] &&
      !(expect_valid[kill_ctx[INDEX_W-1:0]] && expect_port0[kill_ctx[INDEX_W-1:0]])));

`endif

`ifdef FORMAL_REGION
  // A region has one owner, and a grant never takes an owned region
  assert property (@(posedge clk) disable iff (!rst_n)
      !(region_event_valid && region_event.grant) || !event_owned);
  assert property (@(posedge clk) disable iff (!rst_n)
      !(region_event_valid && !region_event.grant) ||
      (event_owned && event_owner == region_event.region.tag));
  assert property (@(posedge clk) disable iff (!rst_n)
      !region_event_valid || region_event.region.region < LREGION_W'(unsigned'(REGIONS)));
  assert property (@(posedge clk) disable iff (!rst_n)
      !region_grant_valid || (region_event_valid && region_event.grant &&
      region_event.region == region_grant) || (grant_owned && grant_owner == region_grant.tag));

  // Grants go to the live current instance, and a new instance holds nothing
  assert property (@(posedge clk) disable iff (!rst_n)
      !(region_event_valid && region_event.grant) ||
      (instance_gen[region_event.region.tag.ctx[INDEX_W-1:0]] == region_event.region.tag.gen &&
       !commit_seen[region_event.region.tag.ctx[INDEX_W-1:0]]));
  assert property (@(posedge clk) disable iff (!rst_n)
      !ctx_start_valid || !holds_any[start_ctx[INDEX_W-1:0]]);

`endif

`ifdef FORMAL_HOLD
  // The unit's held-while-stalled checks, written as one expression each
  logic         commit_stalled;
  logic         window_stalled;
  rbd_commit_t  commit_before;
  rbd_win_req_t window_before;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_stalled <= 1'b0;
      window_stalled <= 1'b0;
    end else begin
      commit_stalled <= commit_valid && !commit_ready;
      window_stalled <= win_req_valid && !win_req_ready;
    end
  end

  always_ff @(posedge clk) begin
    commit_before <= commit;
    window_before <= win_req;
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      !commit_stalled || (commit_valid && commit == commit_before));
  assert property (@(posedge clk) disable iff (!rst_n)
      !window_stalled || (win_req_valid && win_req == window_before));

  // A held claim waits one clock at most
  logic yield_before;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) yield_before <= 1'b0;
    else yield_before <= u_dut.claim_yield;
  end

  assert property (@(posedge clk) disable iff (!rst_n) !(yield_before && u_dut.claim_yield));
`endif

`ifdef FORMAL_PROGRESS
  // An armed context commits within the bound while the commit port is ready
  assert property (@(posedge clk) disable iff (!rst_n) oldest_age < PROGRESS_BOUND);
`endif

`ifdef FORMAL_FREE
  // A committed context is freed within the bound while the port is ready
  assert property (@(posedge clk) disable iff (!rst_n) oldest_free_age < FREE_BOUND);
`endif

`ifdef FORMAL_RELEASE
  // The unit's own release bound counts stalled clocks too, so it is proved
  // with the commit port held ready
  assume property (@(posedge clk) commit_ready);

  // Helper invariants, proved here too. With the port held ready the unit's
  // age counter is the harness's own, which stays below the progress bound.
  assert property (@(posedge clk) disable iff (!rst_n) oldest_age < PROGRESS_BOUND);

  for (genvar index = 0; index < CONTEXTS; index++) begin : g_release_lemma
    assert property (@(posedge clk) disable iff (!rst_n)
        u_dut.armed_age[index] == 16'(armed_age[index]));
  end
`endif

`ifdef FORMAL_COVER
  // Reachable cases
  logic claim_meets_watchdog;

  always_comb begin
    claim_meets_watchdog = 1'b0;
    for (int index = 0; index < CONTEXTS; index++) begin
      if (claim_first[index] && u_dut.expired[index]) claim_meets_watchdog = 1'b1;
    end
  end

  cover property (@(posedge clk) disable iff (!rst_n) claim_meets_watchdog);
  cover property (@(posedge clk) disable iff (!rst_n)
      commit_done && commit.has_context && expect_port0[commit_ctx[INDEX_W-1:0]]);
  cover property (@(posedge clk) disable iff (!rst_n)
      ctx_start_valid && instance_used[start_ctx[INDEX_W-1:0]]);
  cover property (@(posedge clk) disable iff (!rst_n)
      region_event_valid && !region_event.grant && !ctx_start_valid);
  cover property (@(posedge clk) disable iff (!rst_n) commit_done && commit.reason == RSN_WATCHDOG);
  cover property (@(posedge clk) disable iff (!rst_n) oldest_age == AGE_W'(WATCHDOG_REDUCED) + 1'b1);
`endif

`ifndef FORMAL
  // ==========================================================================
  // Simulation copies
  // ==========================================================================

  assert property (@(posedge clk) disable iff (!rst_n)
      commit_done && commit.has_context |-> instance_used[commit_ctx[INDEX_W-1:0]] &&
      instance_gen[commit_ctx[INDEX_W-1:0]] == commit.tag.gen && !commit_seen[commit_ctx[INDEX_W-1:0]]);
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_start_valid && instance_used[start_ctx[INDEX_W-1:0]] |-> commit_seen[start_ctx[INDEX_W-1:0]]);
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_done && commit.has_context && expect_valid[commit_ctx[INDEX_W-1:0]] |->
      commit.outcome == commit_outcome_expected &&
      commit.reason == commit_reason_expected);
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_done && commit.has_context && !(expect_valid[commit_ctx[INDEX_W-1:0]] &&
      expect_port0[commit_ctx[INDEX_W-1:0]]) |-> kill_seen[commit_ctx[INDEX_W-1:0]]);
  assert property (@(posedge clk) disable iff (!rst_n)
      kill_valid |-> instance_gen[kill_ctx[INDEX_W-1:0]] == kill.tag.gen && !kill_seen[kill_ctx[INDEX_W-1:0]]);
  assert property (@(posedge clk) disable iff (!rst_n)
      region_event_valid && region_event.grant |-> !event_owned);
  assert property (@(posedge clk) disable iff (!rst_n)
      region_event_valid && !region_event.grant |->
      event_owned && event_owner == region_event.region.tag);
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_start_valid |-> !holds_any[start_ctx[INDEX_W-1:0]]);
  assert property (@(posedge clk) disable iff (!rst_n) oldest_age < PROGRESS_BOUND);
`endif

endmodule
