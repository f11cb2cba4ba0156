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
  localparam int AGE_W = 16;
  localparam int LOAD_W = $bits(ctrl.watchdog);
  localparam logic [LOAD_W-1:0] LOAD_LIMIT = LOAD_W'(unsigned'(WATCHDOG_MAX));

  // Ready clocks of the commit port that an armed context may stay live
  // beyond its watchdog load: an expiry and a claim for every context and
  // one more claim, the rule of the interface specification
  localparam int WAIT_BOUND = 2 * CONTEXT_COUNT + 1;

  // Ready clocks from commit to free. The commit waits behind at most four
  // others, and each context dropping ahead of it takes up to three clocks.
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
  logic         [    GEN_W-1:0] instance_gen            [CONTEXTS];
  logic         [ CONTEXTS-1:0] instance_used;
  logic         [ CONTEXTS-1:0] commit_seen;
  logic         [ CONTEXTS-1:0] kill_seen;
  logic         [ CONTEXTS-1:0] expect_valid;
  logic         [ CONTEXTS-1:0] expect_port0;
  rbd_outcome_e                 expect_outcome          [CONTEXTS];
  rbd_reason_e                  expect_reason           [CONTEXTS];
  logic         [ CONTEXTS-1:0] claim_first;
  logic         [ CONTEXTS-1:0] claim_first_port0;
  rbd_claim_t                   claim_first_data        [CONTEXTS];
  logic                         commit_done;
  logic         [    CTX_W-1:0] commit_ctx;
  logic         [    CTX_W-1:0] kill_ctx;
  logic         [    CTX_W-1:0] start_ctx;
  logic         [ CONTEXTS-1:0] fresh;
  logic         [    GEN_W-1:0] current_gen             [CONTEXTS];
  logic         [ CONTEXTS-1:0] busy_before;
  logic         [CARRIER_W-1:0] instance_carrier        [CONTEXTS];

  rbd_outcome_e                 commit_outcome_expected;
  rbd_reason_e                  commit_reason_expected;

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
        instance_gen[start_ctx[INDEX_W-1:0]]     <= ctx_start.tag.gen;
        instance_used[start_ctx[INDEX_W-1:0]]    <= 1'b1;
        commit_seen[start_ctx[INDEX_W-1:0]]      <= 1'b0;
        kill_seen[start_ctx[INDEX_W-1:0]]        <= 1'b0;
        expect_valid[start_ctx[INDEX_W-1:0]]     <= 1'b0;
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

  // Ready clocks of the commit port since an armed context was armed, and the
  // load its watchdog took. The arm is broadcast one clock after the load,
  // so the load is the control register of the clock before.
  logic [ AGE_W-1:0] armed_age   [CONTEXTS];
  logic [LOAD_W-1:0] armed_load  [CONTEXTS];
  logic [LOAD_W-1:0] load_before;
  logic [LOAD_W-1:0] load        [CONTEXTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) load_before <= '0;
    else load_before <= ctrl.watchdog > LOAD_LIMIT ? LOAD_LIMIT : ctrl.watchdog;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int index = 0; index < CONTEXTS; index++) armed_load[index] <= '0;
    end else if (armed_valid) begin
      armed_load[armed.ctx[INDEX_W-1:0]] <= load_before;
    end
  end

  always_comb begin
    for (int index = 0; index < CONTEXTS; index++) begin
      load[index] = armed_valid && armed.ctx == CTX_W'(unsigned'(index)) ? load_before :
          armed_load[index];
    end
  end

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

  // Committed but not yet free
  logic [AGE_W-1:0] free_age[CONTEXTS];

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

  // ==========================================================================
  // Environment
  // ==========================================================================

  always_comb begin
    if (first_clock)
      assume (!rst_n);
      else assume (rst_n);
  end

  // Reduced ranges
  assume property (@(posedge clk) !sched_req_valid || sched_req.desc.carrier < CARRIER_W'(unsigned'(CARRIERS)));
  assume property (@(posedge clk) !detected_valid || (detected.tag.ctx < CTX_W'(unsigned'(CONTEXTS)) &&
                   detected.carrier < CARRIER_W'(unsigned'(CARRIERS))));

  // A detected end names its instance's own carrier, from the broadcast
  // clock on
  logic [CARRIER_W-1:0] detected_carrier;

  assign detected_carrier = fresh[detected.tag.ctx[INDEX_W-1:0]] ? ctx_start.desc.carrier :
      instance_carrier[detected.tag.ctx[INDEX_W-1:0]];

  assume property (@(posedge clk) disable iff (!rst_n) !detected_valid ||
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

  assume property (@(posedge clk) disable iff (!rst_n) !sched_waiting || (sched_req_valid &&
                   sched_req.start == sched_before.start &&
                   sched_req.outcome == sched_before.outcome &&
                   sched_req.reason == sched_before.reason &&
                   sched_req.desc.carrier == sched_before.desc.carrier));

  for (genvar port = 0; port < CLAIM_PORTS; port++) begin : g_claim_hold
    assume property (@(posedge clk) disable iff (!rst_n)
        !claim_waiting[port] || (claim_valid[port] && claim[port] == claim_before[port]));
  end

  for (genvar port = 0; port < REGION_PORTS; port++) begin : g_region_hold
    assume property (@(posedge clk) disable iff (!rst_n) !request_waiting[port] ||
        (region_req_valid[port] && region_req[port] == request_before[port]));
    assume property (@(posedge clk) disable iff (!rst_n) !release_waiting[port] ||
        (region_release_valid[port] && region_release[port] == release_before[port]));
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

`ifdef FORMAL_LEMMAS
  // ==========================================================================
  // Invariants
  // ==========================================================================

  // Commits in flight, the commit FIFO from its head and then the pending
  // register
  localparam int FLIGHT = 5;
  localparam int STORE = 3;
  localparam int PENDING = FLIGHT - 1;

  logic         [          2:0] fifo_level;
  logic         [          1:0] fifo_read;
  logic         [          1:0] fifo_write;
  rbd_commit_t                  fifo_store    [   STORE];
  logic         [   FLIGHT-1:0] flight_valid;
  rbd_tag_t                     flight_tag    [  FLIGHT];
  rbd_outcome_e                 flight_outcome[  FLIGHT];
  rbd_reason_e                  flight_reason [  FLIGHT];
  logic         [ CONTEXTS-1:0] flight_mine   [  FLIGHT];
  logic         [          2:0] flight_count  [CONTEXTS];
  logic         [    GEN_W-1:0] dut_gen       [CONTEXTS];
  logic         [CARRIER_W-1:0] dut_carrier   [CONTEXTS];

  assign fifo_level = u_dut.u_commit_fifo.level;
  assign fifo_read  = u_dut.u_commit_fifo.read_index;
  assign fifo_write = u_dut.u_commit_fifo.write_index;

  always_comb begin
    for (int slot = 0; slot < STORE; slot++) fifo_store[slot] = u_dut.u_commit_fifo.store[slot];
    for (int index = 0; index < CONTEXTS; index++) begin
      dut_gen[index]     = u_dut.ctx_gen[index];
      dut_carrier[index] = u_dut.ctx_carrier[index];
    end
    flight_valid[0]   = commit_valid && commit.has_context;
    flight_tag[0]     = commit.tag;
    flight_outcome[0] = commit.outcome;
    flight_reason[0]  = commit.reason;
    for (int entry = 1; entry < PENDING; entry++) begin
      logic [2:0] slot;
      slot                  = (3'(fifo_read) + 3'(entry - 1)) % 3'(STORE);
      flight_valid[entry]   = fifo_level > 3'(entry) && fifo_store[slot].has_context;
      flight_tag[entry]     = fifo_store[slot].tag;
      flight_outcome[entry] = fifo_store[slot].outcome;
      flight_reason[entry]  = fifo_store[slot].reason;
    end
    flight_valid[PENDING]   = u_dut.pending_valid && u_dut.pending_has_context;
    flight_tag[PENDING]     = u_dut.pending_tag;
    flight_outcome[PENDING] = u_dut.pending_outcome;
    flight_reason[PENDING]  = u_dut.pending_reason;
    for (int entry = 0; entry < FLIGHT; entry++) begin
      for (int index = 0; index < CONTEXTS; index++) begin
        flight_mine[entry][index] = flight_valid[entry] &&
            flight_tag[entry].ctx == CTX_W'(unsigned'(index));
      end
    end
    for (int index = 0; index < CONTEXTS; index++) begin
      flight_count[index] = '0;
      for (int entry = 0; entry < FLIGHT; entry++) begin
        flight_count[index] += 3'(flight_mine[entry][index]);
      end
    end
  end

  // Commit FIFO shape
  lemma_fifo_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      fifo_level <= 3'd4 && fifo_read < 2'd3 && fifo_write < 2'd3 &&
      3'(fifo_write) == (3'(fifo_read) + (fifo_level == '0 ? 3'd0 : fifo_level - 3'd1)) % 3'd3);
  lemma_commit_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      3'(u_dut.commit_count) == fifo_level + 3'(u_dut.pending_valid));

  // A commit in flight belongs to the current instance of a busy context
  // that is neither live nor dropping
  for (genvar entry = 0; entry < FLIGHT; entry++) begin : g_flight
    logic         [INDEX_W-1:0] owner_index;
    rbd_outcome_e               owner_outcome;
    rbd_reason_e                owner_reason;

    assign owner_index   = flight_tag[entry].ctx[INDEX_W-1:0];
    assign owner_outcome = expect_outcome[owner_index];
    assign owner_reason  = expect_reason[owner_index];

    lemma_flight_owner :
    assert property (@(posedge clk) disable iff (!rst_n) !flight_valid[entry] ||
        (flight_tag[entry].ctx < CTX_W'(unsigned'(CONTEXTS)) &&
         flight_tag[entry].gen == dut_gen[owner_index] && u_dut.busy[owner_index] &&
         !u_dut.live[owner_index] && !u_dut.dropping[owner_index]));
    lemma_flight_outcome :
    assert property (@(posedge clk) disable iff (!rst_n) !flight_valid[entry] ||
        !expect_valid[owner_index] || (flight_outcome[entry] == owner_outcome &&
        flight_reason[entry] == owner_reason));
    if (entry < PENDING) begin : g_queued
      lemma_flight_killed :
      assert property (@(posedge clk) disable iff (!rst_n) !flight_valid[entry] ||
          (kill_seen[owner_index] != (expect_valid[owner_index] && expect_port0[owner_index])));
    end else begin : g_pending
      lemma_pending_kill :
      assert property (@(posedge clk) disable iff (!rst_n) !flight_valid[entry] ||
          ((kill_valid && kill.tag == flight_tag[entry]) !=
           (expect_valid[owner_index] && expect_port0[owner_index])));
    end
  end

  lemma_kill_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      !kill_valid || (u_dut.pending_valid && u_dut.pending_has_context &&
      kill.tag == u_dut.pending_tag));

  // Context states against the instances of the model
  for (genvar index = 0; index < CONTEXTS; index++) begin : g_context
    logic busy;
    logic live;
    logic dropping;
    logic pending;

    assign busy     = u_dut.busy[index];
    assign live     = u_dut.live[index];
    assign dropping = u_dut.dropping[index];
    assign pending  = flight_mine[PENDING][index];

    lemma_context_state :
    assert property (@(posedge clk) disable iff (!rst_n)
        flight_count[index] <= 3'd1 && (!live || (busy && !dropping)) && (!dropping || busy) &&
        (!(busy && !live && !dropping) || flight_count[index] == 3'd1));
    lemma_context_gen :
    assert property (@(posedge clk) disable iff (!rst_n)
        fresh[index] ? (instance_gen[index] + 1'b1 == dut_gen[index] && live &&
                        (!instance_used[index] || commit_seen[index])) :
                       (instance_gen[index] == dut_gen[index] && (!busy || instance_used[index])));
    lemma_context_model :
    assert property (@(posedge clk) disable iff (!rst_n) fresh[index] ||
        ((!live || (!commit_seen[index] && !kill_seen[index] && !expect_valid[index])) &&
         (!(dropping || (!busy && instance_used[index])) || commit_seen[index]) &&
         (!commit_seen[index] || (instance_used[index] && !live && flight_count[index] == '0 &&
                                  (dropping || !busy))) &&
         (!kill_seen[index] || (instance_used[index] && !live && !pending)) &&
         (!expect_valid[index] || (instance_used[index] && !live)) &&
         (!busy || dut_carrier[index] == instance_carrier[index])));
  end

  lemma_start :
  assert property (@(posedge clk) disable iff (!rst_n) !ctx_start_valid ||
      (start_ctx < CTX_W'(unsigned'(CONTEXTS)) && ctx_start.tag.gen == dut_gen[start_ctx[INDEX_W-1:0]] &&
       ctx_start.desc.carrier == dut_carrier[start_ctx[INDEX_W-1:0]]));

  lemma_armed :
  assert property (@(posedge clk) disable iff (!rst_n) !armed_valid ||
      (armed.ctx < CTX_W'(unsigned'(CONTEXTS)) && armed.gen == dut_gen[armed.ctx[INDEX_W-1:0]] &&
       !fresh[armed.ctx[INDEX_W-1:0]] &&
       (u_dut.live[armed.ctx[INDEX_W-1:0]] || flight_mine[PENDING][armed.ctx[INDEX_W-1:0]])));

  // Region pools against the owners of the model, which lag the pools by
  // the event register
  logic     [ CONTEXTS-1:0] pool_held  [POOLS];
  logic     [LREGION_W-1:0] pool_region[POOLS] [CONTEXTS];
  logic     [  REGIONS-1:0] pool_free  [POOLS];
  logic     [  REGIONS-1:0] owned_next [POOLS];
  rbd_tag_t                 owner_next [POOLS] [ REGIONS];

  always_comb begin
    pool_held[POOL_SYMBOL] = u_dut.u_region_pool.sym_held;
    pool_held[POOL_LLR]    = u_dut.u_region_pool.llr_held;
    pool_free[POOL_SYMBOL] = u_dut.u_region_pool.sym_free;
    pool_free[POOL_LLR]    = u_dut.u_region_pool.llr_free;
    for (int index = 0; index < CONTEXTS; index++) begin
      pool_region[POOL_SYMBOL][index] = u_dut.u_region_pool.sym_region[index];
      pool_region[POOL_LLR][index]    = u_dut.u_region_pool.llr_region[index];
    end
    for (int pool = 0; pool < POOLS; pool++) begin
      owned_next[pool] = owned[pool];
      for (int region = 0; region < REGIONS; region++) begin
        owner_next[pool][region] = owner[pool][region];
      end
    end
    if (region_event_valid) begin
      owned_next[event_pool][event_region] = region_event.grant;
      if (region_event.grant) owner_next[event_pool][event_region] = region_event.region.tag;
    end
  end

  for (genvar pool = 0; pool < POOLS; pool++) begin : g_pool
    for (genvar region = 0; region < REGIONS; region++) begin : g_region
      rbd_tag_t                holder;
      logic     [ INDEX_W-1:0] holder_index;
      logic     [CONTEXTS-1:0] holds;

      assign holder       = owner_next[pool][region];
      assign holder_index = holder.ctx[INDEX_W-1:0];

      always_comb begin
        for (int index = 0; index < CONTEXTS; index++) begin
          holds[index] = pool_held[pool][index] &&
              pool_region[pool][index] == LREGION_W'(unsigned'(region));
        end
      end

      lemma_region_free :
      assert property (@(posedge clk) disable iff (!rst_n)
          pool_free[pool][region] == (holds == '0) && (holds & (holds - 1'b1)) == '0 &&
          owned_next[pool][region] == (holds != '0));
      lemma_region_owner :
      assert property (@(posedge clk) disable iff (!rst_n) !owned_next[pool][region] ||
          (holder.ctx < CTX_W'(unsigned'(CONTEXTS)) && holds[holder_index] &&
           holder.gen == dut_gen[holder_index]));
    end
    for (genvar index = 0; index < CONTEXTS; index++) begin : g_held
      lemma_held_region :
      assert property (@(posedge clk) disable iff (!rst_n) !pool_held[pool][index] ||
          pool_region[pool][index] < LREGION_W'(unsigned'(REGIONS)));
    end
  end

  lemma_event_grant :
  assert property (@(posedge clk) disable iff (!rst_n) !(region_event_valid && region_event.grant) ||
      (region_event.region.tag.ctx < CTX_W'(unsigned'(CONTEXTS)) &&
       region_event.region.tag.gen == dut_gen[region_event.region.tag.ctx[INDEX_W-1:0]] &&
       !fresh[region_event.region.tag.ctx[INDEX_W-1:0]] &&
       (u_dut.live[region_event.region.tag.ctx[INDEX_W-1:0]] ||
        flight_mine[PENDING][region_event.region.tag.ctx[INDEX_W-1:0]])));
  lemma_grant :
  assert property (@(posedge clk) disable iff (!rst_n) !region_grant_valid ||
      (region_grant.tag.ctx < CTX_W'(unsigned'(CONTEXTS)) &&
       region_grant.tag.gen == dut_gen[region_grant.tag.ctx[INDEX_W-1:0]] &&
       ((region_event_valid && region_event.grant && region_event.region == region_grant) ||
        (!region_event_valid && pool_held[region_grant.pool][region_grant.tag.ctx[INDEX_W-1:0]] &&
         pool_region[region_grant.pool][region_grant.tag.ctx[INDEX_W-1:0]] == region_grant.region))));
`endif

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

  // Invariants of the commit bound. An expired context moves up one turn of
  // the expiry arbiter for every two clocks at most, so its age plus twice the
  // number of contexts ahead of it in turn stays within its load and
  // 2 x (contexts - 1). A held clock whose claim passed the expiry in turn
  // borrows a clock, and one whose claim took that expiry lends one.
  localparam int TURN_LIMIT = 2 * (CONTEXT_COUNT - 1);

  // A load of zero arms and fires in the same clock, and the invariants
  // below do not cover it
  assume property (@(posedge clk) ctrl.watchdog != '0);
  localparam int WEIGHT_W = AGE_W + 2;

  logic [CONTEXTS-1:0] turn_mask;
  logic [ INDEX_W-1:0] turn;
  logic [ INDEX_W-1:0] yield_index;
  logic                held_dead;
  logic                held_live;
  logic                any_age;

  assign turn_mask   = u_dut.u_expiry_arbiter.priority_mask;
  assign yield_index = u_dut.yield_ctx[INDEX_W-1:0];
  assign held_dead   = u_dut.claim_yield && u_dut.yield_expiry && !u_dut.expired[yield_index];
  assign held_live   = u_dut.claim_yield && u_dut.yield_expiry && u_dut.expired[yield_index];

  always_comb begin
    turn = '0;
    for (int index = CONTEXTS - 1; index >= 0; index--) begin
      if (turn_mask[index]) turn = INDEX_W'(unsigned'(index));
    end
    any_age = 1'b0;
    for (int index = 0; index < CONTEXTS; index++) begin
      if (armed_age[index] != '0) any_age = 1'b1;
    end
  end

  turn_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      (turn_mask == '0 || turn_mask == ('1 << turn)) &&
      u_dut.yield_ctx < CTX_W'(unsigned'(CONTEXTS)) &&
      (!held_dead || turn == yield_index + 1'b1) &&
      (!any_age || u_dut.commit_count <= 3'd3));

  for (genvar index = 0; index < CONTEXTS; index++) begin : g_turn
    logic [  LOAD_W-1:0] count;
    logic                live_armed;
    logic [ INDEX_W-1:0] position;
    logic [ INDEX_W-1:0] yield_position;
    logic [WEIGHT_W-1:0] weight;
    logic [WEIGHT_W-1:0] limit;

    assign count = u_dut.watchdog_count[index];
    assign live_armed = u_dut.live[index] && u_dut.armed_flag[index];
    assign position = INDEX_W'(unsigned'(index)) - turn;
    assign yield_position = yield_index - turn;
    assign weight = WEIGHT_W'(armed_age[index]) + WEIGHT_W'(position) + WEIGHT_W'(position) +
        WEIGHT_W'(held_dead);
    assign limit = WEIGHT_W'(load[index]) + WEIGHT_W'(TURN_LIMIT) +
        WEIGHT_W'(held_live && yield_position <= position);

    turn_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        count <= LOAD_LIMIT && armed_load[index] <= LOAD_LIMIT && load_before <= LOAD_LIMIT &&
        (!u_dut.running || load_before != '0) && (!live_armed || load[index] != '0) &&
        (!(armed_valid && armed.ctx == CTX_W'(unsigned'(index))) || count == load_before) &&
        (!(live_armed && count != '0) ||
         WEIGHT_W'(count) + WEIGHT_W'(armed_age[index]) <= WEIGHT_W'(load[index])) &&
        (armed_age[index] == '0 || live_armed || flight_mine[PENDING][index]) &&
        (!flight_mine[PENDING][index] ||
         armed_age[index] <= AGE_W'(load[index]) + AGE_W'(WAIT_BOUND - 1)));
    turn_weight :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(live_armed && count == '0) || weight <= limit);
    turn_behind :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(live_armed && count == '0 && held_live && yield_position > position) ||
        armed_age[index] <= AGE_W'(load[index]));

    // An armed context commits within its load and the wait bound while the
    // commit port is ready
    turn_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        armed_age[index] < AGE_W'(load[index]) + AGE_W'(WAIT_BOUND));
  end
`endif

`ifdef FORMAL_FREE
  // A committed context is freed within the bound while the port is ready
  for (genvar index = 0; index < CONTEXTS; index++) begin : g_free
    assert property (@(posedge clk) disable iff (!rst_n) free_age[index] < FREE_BOUND);
  end
`endif

`ifdef FORMAL_RELEASE
  // The unit's own release bound counts stalled clocks too, so it is proved
  // with the commit port held ready, where its age is the harness's own
  assume property (@(posedge clk) commit_ready);

  for (genvar index = 0; index < CONTEXTS; index++) begin : g_release_age
    assert property (@(posedge clk) disable iff (!rst_n)
        u_dut.armed_age[index] == armed_age[index]);
  end
`endif

`ifdef FORMAL_COVER
  // Reachable cases. An expiry that waits behind every other context comes
  // within two clocks of the wait bound.
  localparam int TIGHT_WAIT = 2 * (CONTEXT_COUNT - 1);

  logic claim_meets_watchdog;
  logic expiry_waits;

  always_comb begin
    claim_meets_watchdog = 1'b0;
    expiry_waits         = 1'b0;
    for (int index = 0; index < CONTEXTS; index++) begin
      if (claim_first[index] && u_dut.expired[index]) claim_meets_watchdog = 1'b1;
      if (u_dut.expired[index] && armed_age[index] == AGE_W'(load[index]) + AGE_W'(TIGHT_WAIT)) begin
        expiry_waits = 1'b1;
      end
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
  cover property (@(posedge clk) disable iff (!rst_n) expiry_waits);
`endif

`ifndef FORMAL
  // ==========================================================================
  // Simulation copies
  // ==========================================================================

  // Commit
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_done && commit.has_context |-> instance_used[commit_ctx[INDEX_W-1:0]] &&
      instance_gen[commit_ctx[INDEX_W-1:0]] == commit.tag.gen &&
      !commit_seen[commit_ctx[INDEX_W-1:0]]);
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_start_valid && instance_used[start_ctx[INDEX_W-1:0]] |->
      commit_seen[start_ctx[INDEX_W-1:0]]);
  for (genvar index = 0; index < CONTEXTS; index++) begin : g_release_copy
    assert property (@(posedge clk) disable iff (!rst_n)
        busy_before[index] && !u_dut.busy[index] |-> commit_seen[index]);
  end

  // Outcome
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_done && commit.has_context && expect_valid[commit_ctx[INDEX_W-1:0]] |->
      commit.outcome == commit_outcome_expected && commit.reason == commit_reason_expected);
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_done && commit.has_context && !(expect_valid[commit_ctx[INDEX_W-1:0]] &&
      expect_port0[commit_ctx[INDEX_W-1:0]]) |-> kill_seen[commit_ctx[INDEX_W-1:0]]);
  assert property (@(posedge clk) disable iff (!rst_n)
      armed_valid |-> instance_used[armed.ctx[INDEX_W-1:0]] &&
      instance_gen[armed.ctx[INDEX_W-1:0]] == armed.gen && !kill_seen[armed.ctx[INDEX_W-1:0]]);
  assert property (@(posedge clk) disable iff (!rst_n)
      kill_valid |-> instance_used[kill_ctx[INDEX_W-1:0]] &&
      instance_gen[kill_ctx[INDEX_W-1:0]] == kill.tag.gen && !kill_seen[kill_ctx[INDEX_W-1:0]] &&
      !commit_seen[kill_ctx[INDEX_W-1:0]] &&
      !(expect_valid[kill_ctx[INDEX_W-1:0]] && expect_port0[kill_ctx[INDEX_W-1:0]]));

  // Regions
  assert property (@(posedge clk) disable iff (!rst_n)
      region_event_valid && region_event.grant |-> !event_owned);
  assert property (@(posedge clk) disable iff (!rst_n)
      region_event_valid && !region_event.grant |->
      event_owned && event_owner == region_event.region.tag);
  assert property (@(posedge clk) disable iff (!rst_n)
      region_event_valid |-> region_event.region.region < LREGION_W'(unsigned'(REGIONS)));
  assert property (@(posedge clk) disable iff (!rst_n)
      region_grant_valid && !(region_event_valid && region_event.grant &&
      region_event.region == region_grant) |-> grant_owned && grant_owner == region_grant.tag);
  assert property (@(posedge clk) disable iff (!rst_n)
      region_event_valid && region_event.grant |->
      instance_gen[region_event.region.tag.ctx[INDEX_W-1:0]] == region_event.region.tag.gen &&
      !commit_seen[region_event.region.tag.ctx[INDEX_W-1:0]]);
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_start_valid |-> !holds_any[start_ctx[INDEX_W-1:0]]);

  // Held while stalled
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid && !commit_ready |=> commit_valid && $stable(
      commit
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      win_req_valid && !win_req_ready |=> win_req_valid && $stable(
      win_req
  ));
  assert property (@(posedge clk) disable iff (!rst_n) u_dut.claim_yield |=> !u_dut.claim_yield);

  // Progress
  for (genvar index = 0; index < CONTEXTS; index++) begin : g_progress_copy
    assert property (@(posedge clk) disable iff (!rst_n)
        armed_age[index] < AGE_W'(load[index]) + AGE_W'(WAIT_BOUND));
    assert property (@(posedge clk) disable iff (!rst_n) free_age[index] < FREE_BOUND);
  end
`endif

endmodule
