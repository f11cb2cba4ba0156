// ============================================================================
// tb_control_plane.sv : one outcome per plan entry across swaps
// ============================================================================

module tb_control_plane;
  import rbd_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam int CARRIERS = 16;
  localparam int CLAIM_PORTS = 8;
  localparam int REGION_PORTS = 2;
  localparam int SLOT_CLOCKS = 8000;
  localparam int SF_SLOTS = 4;
  localparam int FIRST_SLOT = 100;
  localparam int SILENT_CARRIER = 15;
  localparam int DATA_SYMBOLS = 90;
  localparam int PAYLOAD_BYTES = 32;
  localparam int WATCHDOG = 2000;
  localparam int STALL_TIMEOUT = 300;
  localparam int DRAIN_CLOCKS = 20000;
  localparam int WATCHDOG_CLOCKS = 400000;

  localparam int CLAIM_DECODE = 0;
  localparam int CLAIM_DETECT = 1;

  // ==========================================================================
  // Clock, reset and units
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = ~clk;
  initial #1 rst_n = 1'b0;

  rbd_ctrl_t                                             ctrl;
  logic                                                  s_axis_tvalid;
  logic                                                  s_axis_tready;
  logic              [        IQ_W-1:0]                  s_axis_tdata;
  logic              [   CARRIER_W-1:0]                  s_axis_tuser;
  logic              [      SLOT_W-1:0]                  slot_count;
  logic                                                  sf_pulse;
  logic              [SLOT_INDEX_W-1:0]                  slot_index;
  logic              [    CARRIERS-1:0]                  window_open;
  logic                                                  ring_wr_valid;
  rbd_ring_wr_t                                          ring_wr;
  logic              [    SCOUNT_W-1:0]                  sample_count         [    CARRIERS];
  logic              [    SCOUNT_W-1:0]                  input_count          [    CARRIERS];
  logic              [    SCOUNT_W-1:0]                  slot_base            [    CARRIERS];
  logic              [      SLOT_W-1:0]                  slot_base_slot       [    CARRIERS];
  logic              [    CARRIERS-1:0]                  slot_base_valid;
  logic              [    CARRIERS-1:0]                  stall;
  logic              [    METRIC_W-1:0]                  noise_floor          [    CARRIERS];
  logic              [            31:0]                  dropped_count;
  logic                                                  input_error;
  logic                                                  ring_sweep_done;
  logic                                                  plan_sweep_done;
  logic                                                  sweep_done;
  logic                                                  ring_event_valid;
  rbd_mem_event_t                                        ring_event;
  logic                                                  plan_event_valid;
  rbd_mem_event_t                                        plan_event;
  logic                                                  plan_req_valid;
  logic                                                  plan_req_ready;
  rbd_plan_req_t                                         plan_req;
  logic                                                  plan_rsp_valid;
  rbd_plan_rsp_t                                         plan_rsp;
  logic                                                  count_wr_valid;
  logic              [     COUNT_W-1:0]                  count_wr;
  logic                                                  count_wr_refused;
  logic                                                  swap_req;
  logic                                                  walk_req_valid;
  logic                                                  walk_req_ready;
  logic              [     ENTRY_W-1:0]                  walk_req;
  logic                                                  walk_rsp_valid;
  logic              [  PLAN_WORDS-1:0][PLAN_CODE_W-1:0] walk_rsp;
  logic                                                  flush_done;
  logic                                                  active_bank;
  logic              [     COUNT_W-1:0]                  active_count;
  logic              [     COUNT_W-1:0]                  shadow_count;
  logic                                                  swap_pending;
  logic                                                  flushing;
  logic                                                  swap_done;
  logic                                                  sched_req_valid;
  logic                                                  sched_req_ready;
  rbd_sched_req_t                                        sched_req;
  logic                                                  ctx_start_valid;
  rbd_ctx_start_t                                        ctx_start;
  logic                                                  win_req_valid;
  logic                                                  win_req_ready;
  rbd_win_req_t                                          win_req;
  logic                                                  detected_valid;
  rbd_detected_t                                         detected;
  logic                                                  armed_valid;
  rbd_tag_t                                              armed;
  logic              [ CLAIM_PORTS-1:0]                  claim_valid;
  logic              [ CLAIM_PORTS-1:0]                  claim_ready;
  rbd_claim_t                                            claim                [ CLAIM_PORTS];
  logic              [REGION_PORTS-1:0]                  region_req_ready;
  rbd_region_req_t                                       region_req           [REGION_PORTS];
  logic                                                  region_grant_valid;
  rbd_region_t                                           region_grant;
  logic              [REGION_PORTS-1:0]                  region_release_ready;
  rbd_region_t                                           region_release       [REGION_PORTS];
  logic                                                  region_event_valid;
  rbd_region_event_t                                     region_event;
  logic                                                  commit_valid;
  logic                                                  commit_ready;
  rbd_commit_t                                           commit;
  logic                                                  kill_valid;
  rbd_kill_t                                             kill;

  assign sweep_done = ring_sweep_done && plan_sweep_done;

  rbd_ingress u_ingress (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctrl           (ctrl),
      .sweep_done     (sweep_done),
      .s_axis_tvalid  (s_axis_tvalid),
      .s_axis_tready  (s_axis_tready),
      .s_axis_tdata   (s_axis_tdata),
      .s_axis_tuser   (s_axis_tuser),
      .slot_count     (slot_count),
      .window_valid   (win_req_valid && win_req_ready),
      .window         (win_req),
      .ring_wr_valid  (ring_wr_valid),
      .ring_wr        (ring_wr),
      .sample_count   (sample_count),
      .input_count    (input_count),
      .slot_base      (slot_base),
      .slot_base_slot (slot_base_slot),
      .slot_base_valid(slot_base_valid),
      .stall          (stall),
      .noise_floor    (noise_floor),
      .dropped_count  (dropped_count),
      .input_error    (input_error)
  );

  rbd_sample_ring u_sample_ring (
      .clk               (clk),
      .rst_n             (rst_n),
      .ring_wr_valid     (ring_wr_valid),
      .ring_wr           (ring_wr),
      .det_ring_req_valid(1'b0),
      .det_ring_req_ready(),
      .det_ring_req      ('0),
      .det_ring_rsp_valid(),
      .det_ring_rsp      (),
      .tim_ring_req_valid(1'b0),
      .tim_ring_req_ready(),
      .tim_ring_req      ('0),
      .tim_ring_rsp_valid(),
      .tim_ring_rsp      (),
      .mem_event_valid   (ring_event_valid),
      .mem_event_ready   (1'b1),
      .mem_event         (ring_event),
      .sweep_done        (ring_sweep_done)
  );

  rbd_plan_table u_plan_table (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctrl            (ctrl),
      .sf_pulse        (sf_pulse),
      .plan_req_valid  (plan_req_valid),
      .plan_req_ready  (plan_req_ready),
      .plan_req        (plan_req),
      .plan_rsp_valid  (plan_rsp_valid),
      .plan_rsp        (plan_rsp),
      .count_wr_valid  (count_wr_valid),
      .count_wr        (count_wr),
      .count_wr_refused(count_wr_refused),
      .swap_req        (swap_req),
      .walk_req_valid  (walk_req_valid),
      .walk_req_ready  (walk_req_ready),
      .walk_req        (walk_req),
      .walk_rsp_valid  (walk_rsp_valid),
      .walk_rsp        (walk_rsp),
      .flush_done      (flush_done),
      .active_bank     (active_bank),
      .active_count    (active_count),
      .shadow_count    (shadow_count),
      .swap_pending    (swap_pending),
      .flushing        (flushing),
      .swap_done       (swap_done),
      .mem_event_valid (plan_event_valid),
      .mem_event_ready (1'b1),
      .mem_event       (plan_event),
      .sweep_done      (plan_sweep_done)
  );

  rbd_scheduler u_scheduler (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctrl           (ctrl),
      .slot_count     (slot_count),
      .sf_pulse       (sf_pulse),
      .slot_index     (slot_index),
      .sample_count   (sample_count),
      .slot_base      (slot_base),
      .slot_base_slot (slot_base_slot),
      .slot_base_valid(slot_base_valid),
      .stall          (stall),
      .walk_req_valid (walk_req_valid),
      .walk_req_ready (walk_req_ready),
      .walk_req       (walk_req),
      .walk_rsp_valid (walk_rsp_valid),
      .walk_rsp       (walk_rsp),
      .active_count   (active_count),
      .flush_done     (flush_done),
      .sched_req_valid(sched_req_valid),
      .sched_req_ready(sched_req_ready),
      .sched_req      (sched_req)
  );

  rbd_context_mgr u_context_mgr (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctrl                (ctrl),
      .sample_count        (input_count),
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
      .claim_committed     (),
      .claim               (claim),
      .region_req_valid    ('0),
      .region_req_ready    (region_req_ready),
      .region_req          (region_req),
      .region_grant_valid  (region_grant_valid),
      .region_grant        (region_grant),
      .region_release_valid('0),
      .region_release_ready(region_release_ready),
      .region_release      (region_release),
      .region_event_valid  (region_event_valid),
      .region_event        (region_event),
      .commit_valid        (commit_valid),
      .commit_ready        (commit_ready),
      .commit              (commit),
      .kill_valid          (kill_valid),
      .kill                (kill)
  );

  // ==========================================================================
  // Samples and time base
  // ==========================================================================

  logic   silent;
  longint now;

  always @(posedge clk) begin
    now <= now + 1;
    if (!s_axis_tvalid || s_axis_tready) begin
      s_axis_tuser  <= CARRIER_W'(now % CARRIERS);
      s_axis_tvalid <= !(silent && now % CARRIERS == SILENT_CARRIER);
      s_axis_tdata  <= IQ_W'($urandom_range(0, 255));
    end
  end

  task automatic next_slot();
    repeat (SLOT_CLOCKS - 1) @(posedge clk);
    slot_count <= slot_count + 32'd1;
    sf_pulse   <= (int'(slot_count) + 1) % SF_SLOTS == 0;
    @(posedge clk);
    sf_pulse <= 1'b0;
  endtask

  // ==========================================================================
  // Plans and expected outcomes
  // ==========================================================================

  typedef struct {
    int carrier;
    int slot_index;
    int offset;
    int modulation;
  } entry_t;

  entry_t plan_a  [$];
  entry_t plan_b  [$];
  int     expected[string];
  int     seen    [string];
  int     errors;

  function automatic string key(int slot, int carrier, int entry);
    return $sformatf("%0d/%0d/%0d", slot, carrier, entry);
  endfunction

  task automatic expect_plan(input entry_t plan[$], input int base);
    foreach (plan[n]) expected[key(base+plan[n].slot_index, plan[n].carrier, n)] = 1;
  endtask

  // Register file side, driven at the falling edge
  task automatic plan_write(input int entry, input int word, input logic [31:0] data);
    @(negedge clk);
    plan_req_valid  = 1'b1;
    plan_req.write  = 1'b1;
    plan_req.active = 1'b0;
    plan_req.entry  = ENTRY_W'(entry);
    plan_req.word   = 2'(word);
    plan_req.wdata  = data;
    #1;
    while (!plan_req_ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    plan_req_valid = 1'b0;
    @(negedge clk);
    if (plan_rsp.error) begin
      $display("ERROR: plan write refused");
      errors++;
    end
  endtask

  task automatic load_plan(input entry_t plan[$]);
    foreach (plan[n]) begin
      plan_write(n, 0, {CARRIER_W'(plan[n].carrier), 12'(plan[n].offset), 16'(plan[n].slot_index)});
      plan_write(n, 1, {6'd0, 8'(PAYLOAD_BYTES), 4'd4, 2'(plan[n].modulation), 12'(DATA_SYMBOLS)});
      plan_write(n, 2, {16'd0, 16'(n)});
      plan_write(n, 3, '0);
    end
    @(negedge clk);
    count_wr_valid = 1'b1;
    count_wr       = COUNT_W'(plan.size());
    @(negedge clk);
    count_wr_valid = 1'b0;
    swap_req       = 1'b1;
    @(negedge clk);
    swap_req = 1'b0;
  endtask

  task automatic empty_plan();
    @(negedge clk);
    count_wr_valid = 1'b1;
    count_wr       = '0;
    @(negedge clk);
    count_wr_valid = 1'b0;
    swap_req       = 1'b1;
    @(negedge clk);
    swap_req = 1'b0;
  endtask

  // ==========================================================================
  // Detector model
  // ==========================================================================

  // Each window ends in one of three ways, picked at random: a missed
  // detection, a decode claimed after the burst end, or no claim so that the
  // watchdog ends it
  typedef struct {
    longint   due;
    rbd_tag_t tag;
    int       port;
    logic     decoded;
    logic     detect;
    int       carrier;
    int       end_sample;
  } action_t;

  action_t actions    [          $];
  action_t port_work  [CLAIM_PORTS] [$];
  logic    claim_drive[CLAIM_PORTS];

  always_comb begin
    for (int p = 0; p < CLAIM_PORTS; p++) claim_valid[p] = claim_drive[p];
  end

  always @(posedge clk) begin
    win_req_ready  <= ($urandom_range(0, 99) < 50);
    commit_ready   <= ($urandom_range(0, 99) < 80);
    detected_valid <= 1'b0;
    if (rst_n && win_req_valid && win_req_ready) begin
      action_t item;
      int      length;
      int      choice;
      length          = int'(win_req.desc.burst_len);
      item.tag        = win_req.tag;
      item.carrier    = int'(win_req.desc.carrier);
      item.end_sample = int'(win_req.desc.nominal_start) + 2 * length;
      item.due        = now + 100;
      choice          = $urandom_range(0, 2);
      item.detect     = choice != 0;
      item.decoded    = choice == 1;
      item.port       = item.decoded ? CLAIM_DECODE : CLAIM_DETECT;
      actions.push_back(item);
    end

    // Detection results and claims once due
    if (actions.size() != 0 && actions[0].due <= now) begin
      action_t item;
      item = actions.pop_front();
      if (item.detect) begin
        detected_valid      <= 1'b1;
        detected.tag        <= item.tag;
        detected.carrier    <= CARRIER_W'(item.carrier);
        detected.end_sample <= SCOUNT_W'(item.end_sample);
      end
      if (!item.detect || item.decoded) port_work[item.port].push_back(item);
    end

    // Claim ports hold a claim until it is taken; a decode waits for the
    // burst end plus a little
    for (int p = 0; p < CLAIM_PORTS; p++) begin
      if (claim_drive[p] && claim_ready[p]) begin
        claim_drive[p] <= 1'b0;
        void'(port_work[p].pop_front());
      end else if (!claim_drive[p] && port_work[p].size() != 0) begin
        action_t item;
        item = port_work[p][0];
        if (!item.decoded || int'(sample_count[item.carrier]) > item.end_sample + 64) begin
          claim_drive[p]   <= 1'b1;
          claim[p].tag     <= item.tag;
          claim[p].outcome <= item.decoded ? OUT_DECODED : OUT_NO_BURST;
          claim[p].reason  <= item.decoded ? RSN_NONE : RSN_DETECT;
        end
      end
    end
  end

  // ==========================================================================
  // Commits
  // ==========================================================================

  int commits;
  int with_context;
  int reasons      [32];

  always @(posedge clk) begin
    if (rst_n && commit_valid && commit_ready) begin
      string k;
      k = key(int'(commit.desc.slot), int'(commit.desc.carrier), int'(commit.desc.entry));
      commits++;
      if (commit.has_context) with_context++;
      reasons[int'(commit.reason)]++;
      if (!expected.exists(k)) begin
        $display("ERROR: commit for %s, not in any plan (reason %0d)", k, commit.reason);
        errors++;
      end else if (seen.exists(k)) begin
        $display("ERROR: second commit for %s (reason %0d)", k, commit.reason);
        errors++;
      end
      seen[k] = 1;
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    int base;
    errors              = 0;
    commits             = 0;
    with_context        = 0;
    now                 = 0;
    silent              = 1'b0;
    ctrl                = '0;
    ctrl.carrier_enable = '1;
    ctrl.scrub_enable   = 1'b1;
    ctrl.watchdog       = 15'(WATCHDOG);
    ctrl.stall_timeout  = 16'(STALL_TIMEOUT);
    slot_count          = 32'(FIRST_SLOT - 2);
    sf_pulse            = 1'b0;
    plan_req_valid      = 1'b0;
    plan_req            = '0;
    count_wr_valid      = 1'b0;
    count_wr            = '0;
    swap_req            = 1'b0;
    s_axis_tvalid       = 1'b0;
    for (int p = 0; p < CLAIM_PORTS; p++) begin
      claim_drive[p] = 1'b0;
      claim[p]       = '0;
    end
    for (int p = 0; p < REGION_PORTS; p++) begin
      region_req[p]     = '0;
      region_release[p] = '0;
    end

    // Plan A: every carrier in every slot, plus two invalid entries
    for (int slot = 0; slot < SF_SLOTS; slot++) begin
      for (int c = 0; c < CARRIERS; c++) plan_a.push_back('{c, slot, 10 + 3 * c, MOD_16APSK});
    end
    plan_a.push_back('{3, 1, 400, 3});
    plan_a.push_back('{4, 2, 400, 3});

    // Entries past the end of the superframe end with it
    plan_a.push_back('{5, SF_SLOTS + 3, 0, MOD_16APSK});

    // Plan B: half the carriers
    for (int slot = 0; slot < SF_SLOTS; slot++) begin
      for (int c = 0; c < CARRIERS / 2; c++) plan_b.push_back('{c, slot, 30, MOD_16APSK});
    end
    plan_b.push_back('{2, SF_SLOTS + 2, 0, MOD_16APSK});

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    wait (sweep_done);
    load_plan(plan_a);
    next_slot();
    next_slot();

    // Two superframes of plan A, the silent carrier stops in the second
    base = FIRST_SLOT;
    expect_plan(plan_a, base);
    expect_plan(plan_a, base + SF_SLOTS);
    for (int n = 0; n < 2 * SF_SLOTS; n++) begin
      if (n == SF_SLOTS + 1) silent = 1'b1;
      if (n == SF_SLOTS + 2) load_plan(plan_b);
      next_slot();
    end

    // One superframe of plan B, then an empty plan
    expect_plan(plan_b, base + 2 * SF_SLOTS);
    for (int n = 0; n < SF_SLOTS; n++) begin
      if (n == 2) empty_plan();
      next_slot();
    end
    repeat (DRAIN_CLOCKS) @(posedge clk);

    foreach (expected[k]) begin
      if (!seen.exists(k)) begin
        $display("ERROR: no commit for %s", k);
        errors++;
      end
    end
    $display("%0d commits, %0d with a context; decoded %0d, no burst %0d, watchdog %0d", commits,
             with_context, reasons[RSN_NONE], reasons[RSN_DETECT], reasons[RSN_WATCHDOG]);
    $display("stall %0d, missed %0d, superframe ended %0d, range %0d, no context %0d",
             reasons[RSN_INPUT_STALL], reasons[RSN_SLOT_MISSED], reasons[RSN_SF_ENDED],
             reasons[RSN_PLAN_RANGE], reasons[RSN_NO_CONTEXT]);
    if (errors != 0) $fatal(1, "TEST FAILED with %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CLOCKS) @(posedge clk);
    $fatal(1, "TEST FAILED: watchdog");
  end

endmodule
