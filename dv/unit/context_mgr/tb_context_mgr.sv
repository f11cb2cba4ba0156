// ============================================================================
// tb_context_mgr.sv : contexts, claims, watchdog, kills and regions
// ============================================================================

module tb_context_mgr;
  import rbd_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam int CARRIERS = 16;
  localparam int CONTEXTS = 64;
  localparam int CLAIM_PORTS = 8;
  localparam int REGION_PORTS = 2;
  localparam int SYM_REGIONS = 32;
  localparam int WATCHDOG = 200;
  localparam int SCAN_BOUND = CARRIERS + 4;  // one carrier checked per clock
  localparam int WAIT_LIMIT = 2000;
  localparam int WATCHDOG_CLOCKS = 2200000;

  // Context bound and the latest commit of a context it ends, from the
  // allocation, and the first clock at which the bound can end it
  localparam longint CONTEXT_BOUND = 1740800;
  localparam longint CONTEXT_BOUND_EARLIEST = 1739776;
  localparam longint CONTEXT_COMMIT_LIMIT = 1741200;

  // Arming of the longest burst at 0.25 Msym/s (4,104 symbols with the late
  // half of the window, 384 clocks each, and the last group), and its claim
  // just inside the watchdog
  localparam longint LONGEST_ARM = 1597000;
  localparam int HEALTHY_CLAIM = 19000;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  rbd_ctrl_t                            ctrl;
  logic              [    SCOUNT_W-1:0] sample_count         [    CARRIERS];
  logic              [    CARRIERS-1:0] stall;
  logic              [    CARRIERS-1:0] window_open;
  logic                                 sched_req_valid;
  logic                                 sched_req_ready;
  rbd_sched_req_t                       sched_req;
  logic                                 ctx_start_valid;
  rbd_ctx_start_t                       ctx_start;
  logic                                 win_req_valid;
  logic                                 win_req_ready;
  rbd_win_req_t                         win_req;
  logic                                 detected_valid;
  rbd_detected_t                        detected;
  logic                                 armed_valid;
  rbd_tag_t                             armed;
  logic              [ CLAIM_PORTS-1:0] claim_valid;
  logic              [ CLAIM_PORTS-1:0] claim_ready;
  logic              [ CLAIM_PORTS-1:0] claim_committed;
  rbd_claim_t                           claim                [ CLAIM_PORTS];
  logic              [REGION_PORTS-1:0] region_req_valid;
  logic              [REGION_PORTS-1:0] region_req_ready;
  rbd_region_req_t                      region_req           [REGION_PORTS];
  logic                                 region_grant_valid;
  rbd_region_t                          region_grant;
  logic              [REGION_PORTS-1:0] region_release_valid;
  logic              [REGION_PORTS-1:0] region_release_ready;
  rbd_region_t                          region_release       [REGION_PORTS];
  logic                                 region_event_valid;
  rbd_region_event_t                    region_event;
  logic                                 commit_valid;
  logic                                 commit_ready;
  rbd_commit_t                          commit;
  logic                                 kill_valid;
  rbd_kill_t                            kill;

  rbd_context_mgr u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctrl                (ctrl),
      .sample_count        (sample_count),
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
      .claim_committed     (claim_committed),
      .claim               (claim),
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
      .commit_valid        (commit_valid),
      .commit_ready        (commit_ready),
      .commit              (commit),
      .kill_valid          (kill_valid),
      .kill                (kill)
  );

  // Each port's valid has its own driver process
  logic claim_drive     [ CLAIM_PORTS];
  logic claim_taken     [ CLAIM_PORTS];
  logic region_req_drive[REGION_PORTS];
  logic release_drive   [REGION_PORTS];

  always_comb begin
    for (int p = 0; p < CLAIM_PORTS; p++) claim_valid[p] = claim_drive[p];
    for (int p = 0; p < REGION_PORTS; p++) begin
      region_req_valid[p]     = region_req_drive[p];
      region_release_valid[p] = release_drive[p];
    end
  end

  // ==========================================================================
  // Model state
  // ==========================================================================

  typedef struct {
    logic      live;
    logic      committed;
    rbd_tag_t  tag;
    rbd_desc_t desc;
  } instance_t;

  instance_t   contexts    [   CONTEXTS];
  rbd_tag_t    sym_owner   [SYM_REGIONS];
  logic        sym_owned   [SYM_REGIONS];
  rbd_tag_t    llr_owner   [SYM_REGIONS];
  logic        llr_owned   [SYM_REGIONS];
  rbd_commit_t commits     [          $];
  rbd_kill_t   kills       [          $];
  rbd_tag_t    starts      [          $];
  rbd_tag_t    arms        [          $];
  longint      arm_time    [          $];
  longint      kill_time   [          $];
  rbd_region_t grants      [          $];
  int          win_count;
  int          errors;
  longint      now;
  logic        commit_hold;

  task automatic fail(input string message);
    $display("ERROR at %0d: %s", now, message);
    errors++;
  endtask

  task automatic clear_model();
    for (int c = 0; c < CONTEXTS; c++) begin
      contexts[c].live      = 1'b0;
      contexts[c].committed = 1'b0;
    end
    for (int r = 0; r < SYM_REGIONS; r++) begin
      sym_owned[r] = 1'b0;
      llr_owned[r] = 1'b0;
    end
    commits.delete();
    kills.delete();
    starts.delete();
    arms.delete();
    arm_time.delete();
    kill_time.delete();
    grants.delete();
    win_count = 0;
  endtask

  // ==========================================================================
  // Monitors
  // ==========================================================================

  always @(posedge clk) begin
    now           <= now + 1;
    commit_ready  <= !commit_hold && ($urandom_range(0, 99) < 70);
    win_req_ready <= ($urandom_range(0, 99) < 60);
    if (!rst_n && (sched_req_ready || claim_ready != '0 || region_req_ready != '0
        || region_release_ready != '0)) begin
      fail("a port is ready in reset");
    end
    if (rst_n) begin
      // Allocation
      if (ctx_start_valid) begin
        int c;
        c = int'(ctx_start.tag.ctx);
        if (contexts[c].live) fail($sformatf("context %0d allocated while live", c));
        if (contexts[c].committed && contexts[c].tag.gen + 1'b1 != ctx_start.tag.gen) begin
          fail($sformatf(
               "context %0d generation %0d after %0d", c, ctx_start.tag.gen, contexts[c].tag.gen));
        end
        contexts[c].live      = 1'b1;
        contexts[c].committed = 1'b0;
        contexts[c].tag       = ctx_start.tag;
        contexts[c].desc      = ctx_start.desc;
        starts.push_back(ctx_start.tag);
      end
      if (win_req_valid && win_req_ready) begin
        if (win_count >= starts.size() || win_req.tag != starts[win_count]) begin
          fail("window request out of allocation order");
        end
        win_count++;
      end

      // Commits: one per live instance, descriptor of its allocation
      if (commit_valid && commit_ready) begin
        commits.push_back(commit);
        if (commit.has_context) begin
          int c;
          c = int'(commit.tag.ctx);
          if (!contexts[c].live || contexts[c].tag != commit.tag) begin
            fail($sformatf("commit for context %0d gen %0d not live", c, commit.tag.gen));
          end
          if (commit.desc != contexts[c].desc) fail("commit descriptor differs");
          if (commit.plan_ecc != '0) fail("plan ECC fields on a commit with a context");
          contexts[c].live      = 1'b0;
          contexts[c].committed = 1'b1;
        end
      end
      if (kill_valid) begin
        kills.push_back(kill);
        kill_time.push_back(now);
      end
      if (armed_valid) begin
        arms.push_back(armed);
        arm_time.push_back(now);
      end

      // Region ownership
      if (region_grant_valid) grants.push_back(region_grant);
      if (region_event_valid) begin
        int r;
        r = int'(region_event.region.region);
        if (region_event.grant) begin
          if (region_event.region.pool == POOL_SYMBOL ? sym_owned[r] : llr_owned[r]) begin
            fail($sformatf("region %0d granted while owned", r));
          end
          if (region_event.region.pool == POOL_SYMBOL) begin
            sym_owned[r] = 1'b1;
            sym_owner[r] = region_event.region.tag;
          end else begin
            llr_owned[r] = 1'b1;
            llr_owner[r] = region_event.region.tag;
          end
        end else begin
          if (region_event.region.pool == POOL_SYMBOL
              ? !sym_owned[r] || sym_owner[r] != region_event.region.tag
              : !llr_owned[r] || llr_owner[r] != region_event.region.tag) begin
            fail($sformatf("region %0d released by a non-owner", r));
          end
          if (region_event.region.pool == POOL_SYMBOL) sym_owned[r] = 1'b0;
          else llr_owned[r] = 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Drivers
  // ==========================================================================

  function automatic rbd_desc_t random_desc(int carrier);
    rbd_desc_t desc;
    desc               = '0;
    desc.entry         = ENTRY_W'($urandom);
    desc.carrier       = CARRIER_W'(carrier);
    desc.slot_index    = SLOT_INDEX_W'($urandom);
    desc.slot          = $urandom;
    desc.data_len      = DLEN_W'($urandom_range(1, 3000));
    desc.terminal      = TERMINAL_W'($urandom);
    desc.nominal_start = $urandom;
    return desc;
  endfunction

  // Drivers change their outputs at the falling edge and see ready there,
  // so a handshake is decided on values that are stable at the rising edge
  // Every request carries random plan ECC fields, which only a commit
  // without a context may pass on
  rbd_plan_ecc_t sent_plan_ecc;

  task automatic send_sched(input logic start, input rbd_desc_t desc, input rbd_outcome_e outcome,
                            input rbd_reason_e reason);
    int waited;
    @(negedge clk);
    sent_plan_ecc      = rbd_plan_ecc_t'($urandom);
    sched_req_valid    = 1'b1;
    sched_req.start    = start;
    sched_req.desc     = desc;
    sched_req.outcome  = outcome;
    sched_req.reason   = reason;
    sched_req.plan_ecc = sent_plan_ecc;
    #1;
    waited = 0;
    while (!sched_req_ready) begin
      @(negedge clk);
      #1;
      if (++waited > WAIT_LIMIT) $fatal(1, "TEST FAILED: scheduler request never taken");
    end
    @(negedge clk);
    sched_req_valid = 1'b0;
  endtask

  // Start a burst and return its tag
  task automatic allocate(input int carrier, output rbd_tag_t tag);
    int previous;
    int waited;
    previous = starts.size();
    send_sched(1'b1, random_desc(carrier), OUT_DECODED, RSN_NONE);
    waited = 0;
    while (starts.size() == previous) begin
      @(posedge clk);
      if (++waited > 10) $fatal(1, "TEST FAILED: no allocation broadcast");
    end
    tag = starts[previous];
  endtask

  task automatic send_claim(input int port, input rbd_tag_t tag, input rbd_outcome_e outcome,
                            input rbd_reason_e reason);
    int waited;
    @(negedge clk);
    claim_drive[port]   = 1'b1;
    claim[port].tag     = tag;
    claim[port].outcome = outcome;
    claim[port].reason  = reason;
    #1;
    waited = 0;
    while (!claim_ready[port]) begin
      @(negedge clk);
      #1;
      if (++waited > WAIT_LIMIT) $fatal(1, "TEST FAILED: claim never taken");
    end
    claim_taken[port] = claim_committed[port];
    @(negedge clk);
    claim_drive[port] = 1'b0;
  endtask

  task automatic request_region(input int port, input rbd_tag_t tag, input rbd_pool_e pool);
    int waited;
    @(negedge clk);
    region_req_drive[port] = 1'b1;
    region_req[port].tag   = tag;
    region_req[port].pool  = pool;
    #1;
    waited = 0;
    while (!region_req_ready[port]) begin
      @(negedge clk);
      #1;
      if (++waited > WAIT_LIMIT) $fatal(1, "TEST FAILED: region request never taken");
    end
    @(negedge clk);
    region_req_drive[port] = 1'b0;
  endtask

  task automatic release_region(input int port, input rbd_region_t region);
    int waited;
    @(negedge clk);
    release_drive[port]  = 1'b1;
    region_release[port] = region;
    #1;
    waited = 0;
    while (!region_release_ready[port]) begin
      @(negedge clk);
      #1;
      if (++waited > WAIT_LIMIT) $fatal(1, "TEST FAILED: release never taken");
    end
    @(negedge clk);
    release_drive[port] = 1'b0;
  endtask

  task automatic send_detected(input rbd_tag_t tag, input int carrier, input int end_sample);
    @(negedge clk);
    detected_valid      = 1'b1;
    detected.tag        = tag;
    detected.carrier    = CARRIER_W'(carrier);
    detected.end_sample = SCOUNT_W'(end_sample);
    @(negedge clk);
    detected_valid = 1'b0;
  endtask

  task automatic settle(input int clocks);
    repeat (clocks) @(posedge clk);
  endtask

  // Index of the commit for a tag, or -1
  function automatic int find_commit(rbd_tag_t tag);
    for (int n = 0; n < commits.size(); n++) begin
      if (commits[n].has_context && commits[n].tag == tag) return n;
    end
    return -1;
  endfunction

  function automatic int count_kills(rbd_tag_t tag);
    int count;
    count = 0;
    foreach (kills[n]) if (kills[n].tag == tag) count++;
    return count;
  endfunction

  task automatic expect_commit(input rbd_tag_t tag, input rbd_outcome_e outcome,
                               input rbd_reason_e reason, input int kills_expected,
                               input string label);
    int n;
    n = find_commit(tag);
    if (n < 0) begin
      fail({label, ": no commit"});
    end else if (commits[n].outcome != outcome || commits[n].reason != reason) begin
      fail($sformatf("%s: outcome %0d reason %0d", label, commits[n].outcome, commits[n].reason));
    end
    if (count_kills(tag) != kills_expected) begin
      fail($sformatf("%s: %0d kills", label, count_kills(tag)));
    end
  endtask

  function automatic int count_commits(rbd_tag_t tag);
    int count;
    count = 0;
    foreach (commits[n]) if (commits[n].has_context && commits[n].tag == tag) count++;
    return count;
  endfunction

  // ==========================================================================
  // Random phase
  // ==========================================================================

  localparam int RANDOM_CLOCKS = 20000;
  localparam int DRAIN_CLOCKS = 3000;

  logic random_run;

  function automatic rbd_tag_t pick_instance();
    int c;
    c = $urandom_range(0, CONTEXTS - 1);
    return contexts[c].tag;
  endfunction

  task automatic claim_driver(input int port);
    while (random_run) begin
      if ($urandom_range(0, 99) < 3) begin
        send_claim(port, pick_instance(), rbd_outcome_e'($urandom_range(0, 3)), RSN_NONE);
      end else begin
        @(posedge clk);
      end
    end
  endtask

  task automatic region_driver(input int port);
    while (random_run) begin
      int draw;
      draw = $urandom_range(0, 99);
      if (draw < 4) begin
        request_region(port, pick_instance(), rbd_pool_e'($urandom_range(0, 1)));
      end else if (draw < 7 && grants.size() != 0) begin
        release_region(port, grants[$urandom_range(0, grants.size()-1)]);
      end else begin
        @(posedge clk);
      end
    end
  endtask

  task automatic sched_driver();
    while (random_run) begin
      int draw;
      draw = $urandom_range(0, 99);
      if (draw < 4) begin
        send_sched(1'b1, random_desc($urandom_range(0, CARRIERS - 1)), OUT_DECODED, RSN_NONE);
      end else if (draw < 5) begin
        send_sched(1'b0, random_desc($urandom_range(0, CARRIERS - 1)), OUT_LATE, RSN_SLOT_MISSED);
      end else begin
        @(posedge clk);
      end
    end
  endtask

  task automatic carrier_driver();
    while (random_run) begin
      int c;
      c               = $urandom_range(0, CARRIERS - 1);
      sample_count[c] = sample_count[c] + SCOUNT_W'($urandom_range(0, 40));
      if ($urandom_range(0, 999) < 3) stall[c] = !stall[c];
      if ($urandom_range(0, 99) < 5) begin
        rbd_tag_t tag;
        tag = pick_instance();
        if (contexts[tag.ctx].live) begin
          send_detected(tag, int'(contexts[tag.ctx].desc.carrier),
                        int'(sample_count[contexts[tag.ctx].desc.carrier]) + $urandom_range(0, 400
                        ));
        end
      end
      @(posedge clk);
    end
  endtask

  task automatic random_phase();
    int allocations;
    int context_commits;
    int previous_commits;
    int previous_starts;
    ctrl.watchdog    = 15'(300);
    previous_commits = commits.size();
    previous_starts  = starts.size();
    random_run       = 1'b1;
    fork
      claim_driver(0);
      claim_driver(1);
      claim_driver(2);
      claim_driver(3);
      claim_driver(4);
      claim_driver(5);
      claim_driver(6);
      claim_driver(7);
      region_driver(0);
      region_driver(1);
      sched_driver();
      carrier_driver();
      begin
        settle(RANDOM_CLOCKS);
        random_run = 1'b0;
      end
    join

    // Every context still open ends by stall or watchdog
    stall = '1;
    settle(DRAIN_CLOCKS);
    for (int c = 0; c < CONTEXTS; c++) begin
      if (contexts[c].live) fail($sformatf("context %0d never ended", c));
    end
    for (int r = 0; r < SYM_REGIONS; r++) begin
      if (sym_owned[r] || llr_owned[r]) fail($sformatf("region %0d still owned", r));
    end
    allocations     = starts.size();
    context_commits = 0;
    foreach (commits[n]) if (commits[n].has_context) context_commits++;
    if (context_commits != allocations) begin
      fail($sformatf("%0d allocations, %0d commits with a context", allocations, context_commits));
    end
    foreach (kills[n]) begin
      if (find_commit(kills[n].tag) < 0) fail("kill of an instance never committed");
    end
    $display("random phase: %0d allocations, %0d commits", starts.size() - previous_starts,
             commits.size() - previous_commits);
  endtask

  // ==========================================================================
  // Context bound phase
  // ==========================================================================

  function automatic longint kill_time_of(rbd_tag_t tag);
    foreach (kills[n]) if (kills[n].tag == tag) return kill_time[n];
    return -1;
  endfunction

  // With stall detection off, a context whose samples stop before its end
  // and one whose end never comes both end late with reason watchdog within
  // the bound, and free their contexts. The longest healthy burst on another
  // carrier still decodes.
  task automatic bound_phase();
    rbd_tag_t stopped;
    rbd_tag_t no_end;
    rbd_tag_t healthy;
    longint   stopped_start;
    longint   no_end_start;
    longint   healthy_start;
    longint   ended;
    int       arms_before;
    logic [SCOUNT_W-1:0] healthy_end;

    stall         = '0;
    ctrl.watchdog = 15'(WATCHDOG_MAX);
    settle(20);
    clear_model();

    allocate(2, stopped);
    stopped_start = now;
    request_region(0, stopped, POOL_SYMBOL);
    send_detected(stopped, 2, int'(sample_count[2]) + 8000);
    sample_count[2] = sample_count[2] + SCOUNT_W'(300);
    allocate(3, no_end);
    no_end_start = now;
    allocate(4, healthy);
    healthy_start = now;
    healthy_end   = sample_count[4] + SCOUNT_W'(8200);
    send_detected(healthy, 4, int'(healthy_end));

    // The healthy burst's end arrives late and its claim just inside the
    // watchdog
    arms_before = arms.size();
    while (now < healthy_start + LONGEST_ARM) @(posedge clk);
    sample_count[4] = healthy_end;
    mark            = now;
    while (arms.size() == arms_before) begin
      @(posedge clk);
      if (now - mark > SCAN_BOUND) $fatal(1, "TEST FAILED: longest burst never armed");
    end
    if (arms[arms.size()-1] != healthy) fail("longest burst armed tag");
    settle(HEALTHY_CLAIM);
    send_claim(1, healthy, OUT_DECODED, RSN_NONE);
    settle(20);
    expect_commit(healthy, OUT_DECODED, RSN_NONE, 1, "longest burst");

    // Both stuck contexts end by the bound
    while ((find_commit(stopped) < 0 || find_commit(no_end) < 0)
           && now < stopped_start + CONTEXT_COMMIT_LIMIT + 1000) begin
      @(posedge clk);
    end
    settle(100);
    expect_commit(stopped, OUT_LATE, RSN_WATCHDOG, 1, "samples stopped, STALL 0");
    expect_commit(no_end, OUT_LATE, RSN_WATCHDOG, 1, "end never given, STALL 0");
    ended = kill_time_of(stopped);
    if (ended >= 0 && (ended - stopped_start < CONTEXT_BOUND_EARLIEST
        || ended - stopped_start > CONTEXT_COMMIT_LIMIT)) begin
      fail($sformatf("stopped context ended %0d clocks after allocation", ended - stopped_start));
    end
    ended = kill_time_of(no_end);
    if (ended >= 0 && (ended - no_end_start < CONTEXT_BOUND_EARLIEST
        || ended - no_end_start > CONTEXT_COMMIT_LIMIT)) begin
      fail($sformatf("context without end ended %0d clocks after allocation",
                     ended - no_end_start));
    end
    if (kill_time_of(stopped) >= 0 && kill_time_of(no_end) >= 0) begin
      $display("context bound: ended %0d and %0d clocks after allocation, bound %0d",
               kill_time_of(stopped) - stopped_start, kill_time_of(no_end) - no_end_start,
               CONTEXT_BOUND);
    end

    // Both contexts and the region are free again
    if (u_dut.busy[stopped.ctx] || u_dut.busy[no_end.ctx]) fail("context bound: context not freed");
    for (int r = 0; r < SYM_REGIONS; r++) begin
      if (sym_owned[r]) fail($sformatf("context bound: region %0d still owned", r));
    end
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  rbd_tag_t    tag_a;
  rbd_tag_t    tag_b;
  rbd_tag_t    tag_c;
  rbd_tag_t    tag_d;
  rbd_tag_t    tag_e;
  rbd_tag_t    tag_f;
  rbd_tag_t    tag_g;
  rbd_tag_t    old_a;
  rbd_tag_t    pool_tags[SYM_REGIONS + 1];
  rbd_desc_t   desc;
  longint      mark;
  int          delay;
  rbd_region_t held;

  initial begin
    errors              = 0;
    now                 = 0;
    commit_hold         = 1'b0;
    ctrl                = '0;
    ctrl.carrier_enable = '1;
    ctrl.watchdog       = 15'(WATCHDOG);
    stall               = '0;
    sched_req_valid     = 1'b0;
    sched_req           = '0;
    detected_valid      = 1'b0;
    detected            = '0;
    for (int p = 0; p < CLAIM_PORTS; p++) claim_drive[p] = 1'b0;
    for (int p = 0; p < REGION_PORTS; p++) begin
      region_req_drive[p] = 1'b0;
      release_drive[p]    = 1'b0;
    end
    for (int p = 0; p < CLAIM_PORTS; p++) claim[p] = '0;
    for (int p = 0; p < REGION_PORTS; p++) begin
      region_req[p]     = '0;
      region_release[p] = '0;
    end
    for (int c = 0; c < CARRIERS; c++) sample_count[c] = '0;
    clear_model();

    // Reset under traffic, with a request in the first clock after reset
    settle(4);
    rst_n <= 1'b1;
    settle(2);
    allocate(0, tag_a);
    sched_req_valid   <= 1'b1;
    sched_req.start   <= 1'b1;
    sched_req.desc    <= random_desc(1);
    sched_req.outcome <= OUT_DECODED;
    sched_req.reason  <= RSN_NONE;
    settle(1);
    rst_n <= 1'b0;
    settle(3);
    clear_model();
    sched_req_valid   <= 1'b1;
    sched_req.start   <= 1'b1;
    sched_req.desc    <= random_desc(2);
    sched_req.outcome <= OUT_DECODED;
    sched_req.reason  <= RSN_NONE;
    rst_n             <= 1'b1;
    @(negedge clk);
    #1;
    while (!sched_req_ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    sched_req_valid = 1'b0;
    settle(2);
    if (starts.size() != 1 || starts[0].ctx != '0 || starts[0].gen != 4'd1) begin
      fail("first allocation after reset");
    end
    tag_a = starts[0];

    // Allocation on several carriers
    allocate(3, tag_b);
    allocate(4, tag_c);
    allocate(5, tag_d);
    if (tag_a.ctx == tag_b.ctx || tag_b.ctx == tag_c.ctx || tag_c.ctx == tag_d.ctx) begin
      fail("contexts shared");
    end

    // Entry without a context passes through, with its plan ECC fields
    desc = random_desc(9);
    send_sched(1'b0, desc, OUT_MEM_ERROR, RSN_PLAN_ECC);
    settle(20);
    if (commits.size() != 1 || commits[0].has_context || commits[0].desc != desc
        || commits[0].outcome != OUT_MEM_ERROR || commits[0].reason != RSN_PLAN_ECC
        || commits[0].plan_ecc != sent_plan_ecc) begin
      fail("commit without context");
    end

    // Two claims for one instance in one clock: the lower port wins, both
    // are taken, one commit and one kill
    fork
      send_claim(2, tag_a, OUT_CRC_FAIL, RSN_NONE);
      send_claim(5, tag_a, OUT_NO_BURST, RSN_DETECT);
    join
    // Claims for two instances in one clock: both commit, port 0 sends no kill
    fork
      send_claim(0, tag_b, OUT_DECODED, RSN_NONE);
      send_claim(3, tag_c, OUT_NOT_CONVERGED, RSN_ITER_MAX);
    join
    settle(30);
    if (!claim_taken[2] || claim_taken[5] || !claim_taken[0] || !claim_taken[3]) begin
      fail("committed flags of claims in one clock");
    end
    expect_commit(tag_a, OUT_CRC_FAIL, RSN_NONE, 1, "same-instance claims");
    if (count_commits(tag_a) != 1) fail("two commits for one instance");
    expect_commit(tag_b, OUT_DECODED, RSN_NONE, 0, "claim on port 0");
    expect_commit(tag_c, OUT_NOT_CONVERGED, RSN_ITER_MAX, 1, "claim on port 3");

    // Stale claims are taken and dropped
    send_claim(4, tag_a, OUT_DECODED, RSN_NONE);
    settle(10);
    if (count_commits(tag_a) != 1 || claim_taken[4]) fail("claim after commit committed again");

    // The freed context comes back with the next generation
    old_a = tag_a;
    allocate(6, tag_a);
    allocate(6, tag_e);
    if (tag_a.ctx != old_a.ctx && tag_e.ctx != old_a.ctx) fail("lowest free context not reused");
    if (tag_a.ctx == old_a.ctx && tag_a.gen != old_a.gen + 1'b1) fail("generation not advanced");
    send_claim(1, old_a, OUT_DECODED, RSN_NONE);
    settle(10);
    if (count_commits(tag_a) != 0 || count_commits(tag_e) != 0) begin
      fail("claim of an old generation committed");
    end

    // Watchdog: armed at the detected end, fires after the programmed bound
    send_detected(tag_d, 5, 1000);
    sample_count[5] = SCOUNT_W'(1000);
    mark            = now;
    while (arms.size() == 0) begin
      @(posedge clk);
      if (now - mark > SCAN_BOUND) $fatal(1, "TEST FAILED: watchdog never armed");
    end
    if (arms[0] != tag_d) fail("armed broadcast tag");
    while (count_kills(
        tag_d
    ) == 0) begin
      @(posedge clk);
      if (now - arm_time[0] > WATCHDOG + 20) $fatal(1, "TEST FAILED: watchdog never fired");
    end
    delay = int'(kill_time[kill_time.size()-1] - arm_time[0]);
    settle(20);
    expect_commit(tag_d, OUT_LATE, RSN_WATCHDOG, 1, "watchdog");
    if (delay != WATCHDOG + 1) fail($sformatf("watchdog fired %0d clocks after arming", delay));

    // A claim in the clock the watchdog fires wins
    send_detected(tag_a, 6, 500);
    send_detected(tag_e, 6, 400000);
    sample_count[6] = SCOUNT_W'(600);
    mark            = now;
    while (arms.size() < 2) begin
      @(posedge clk);
      if (now - mark > SCAN_BOUND) $fatal(1, "TEST FAILED: second watchdog never armed");
    end
    if (arms[1] != tag_a) fail("second armed broadcast tag");
    while (now < arm_time[1] + delay - 2) @(posedge clk);
    send_claim(6, tag_a, OUT_DECODED, RSN_NONE);
    settle(20);
    expect_commit(tag_a, OUT_DECODED, RSN_NONE, 1, "claim against watchdog");
    if (kill_time[kill_time.size()-1] != arm_time[1] + delay) begin
      fail($sformatf(
           "claim committed %0d clocks after arming, the watchdog fires at %0d",
           kill_time[kill_time.size()-1] - arm_time[1],
           delay
           ));
    end

    // A carrier that goes silent in mid-burst ends its context late
    stall[6] = 1'b1;
    mark     = now;
    while (find_commit(
        tag_e
    ) < 0) begin
      @(posedge clk);
      if (now - mark > SCAN_BOUND + 20) $fatal(1, "TEST FAILED: stalled context never ended");
    end
    expect_commit(tag_e, OUT_LATE, RSN_INPUT_STALL, 1, "silent carrier");
    stall[6] = 1'b0;

    // A carrier disabled in mid-burst, previous its end is known
    allocate(7, tag_f);
    settle(5);
    ctrl.carrier_enable[7] = 1'b0;
    mark                   = now;
    while (find_commit(
        tag_f
    ) < 0) begin
      @(posedge clk);
      if (now - mark > SCAN_BOUND + 20) $fatal(1, "TEST FAILED: disabled carrier never ended");
    end
    expect_commit(tag_f, OUT_LATE, RSN_INPUT_STALL, 1, "disabled carrier");
    ctrl.carrier_enable[7] = 1'b1;

    // Region pools: fill the symbol pool, a request waits for a release
    for (int n = 0; n <= SYM_REGIONS; n++) allocate(8 + n % 8, pool_tags[n]);
    for (int n = 0; n < SYM_REGIONS; n++) begin
      request_region(n % 2, pool_tags[n], POOL_SYMBOL);
    end
    request_region(0, pool_tags[0], POOL_LLR);
    settle(5);
    if (grants.size() != SYM_REGIONS + 1) fail("pool grants");
    fork
      request_region(1, pool_tags[SYM_REGIONS], POOL_SYMBOL);
      begin
        settle(50);
        if (grants.size() != SYM_REGIONS + 1) fail("grant from an empty pool");
        held = grants[3];
        release_region(0, held);
      end
    join
    settle(5);
    if (grants.size() != SYM_REGIONS + 2 || grants[SYM_REGIONS+1].region != held.region) begin
      fail("waiting request not granted the released region");
    end

    // A commit releases every region of its context after the handshake
    commit_hold = 1'b1;
    send_claim(3, pool_tags[0], OUT_DECODED, RSN_NONE);
    settle(20);
    if (!sym_owned[grants[0].region] || !llr_owned[grants[SYM_REGIONS].region]) begin
      fail("regions released before the commit handshake");
    end
    commit_hold = 1'b0;
    settle(20);
    if (sym_owned[grants[0].region] || llr_owned[grants[SYM_REGIONS].region]) begin
      fail("regions of a committed context still owned");
    end

    // Every context taken: a start commits late without a context
    for (int n = 0; n < CONTEXTS; n++) begin
      int live;
      live = 0;
      for (int c = 0; c < CONTEXTS; c++) if (contexts[c].live) live++;
      if (live == CONTEXTS) break;
      allocate(n % CARRIERS, tag_g);
    end
    desc = random_desc(11);
    send_sched(1'b1, desc, OUT_DECODED, RSN_NONE);
    settle(20);
    if (!(commits[commits.size()-1].has_context == 1'b0
          && commits[commits.size()-1].reason == RSN_NO_CONTEXT
          && commits[commits.size()-1].outcome == OUT_LATE
          && commits[commits.size()-1].desc == desc)) begin
      fail("no free context");
    end

    // Open windows follow the live contexts that are not armed
    if (!window_open[8]) fail("window_open");

    // Random traffic on every port; at the end every instance has ended once
    // and every region is free again
    random_phase();

    // A bound for every context, whatever the stall timeout
    bound_phase();

    if (errors != 0) $fatal(1, "TEST FAILED with %0d errors", errors);
    $display("%0d commits, %0d kills checked", commits.size(), kills.size());
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CLOCKS) @(posedge clk);
    $fatal(1, "TEST FAILED: watchdog");
  end

endmodule
