// ============================================================================
// tb_job_queue.sv : job order, kills, deadlines, budget and dispatch
// ============================================================================

module tb_job_queue;

  import rbd_pkg::*;

  localparam int WATCHDOG_CLOCKS = 200000;
  localparam int GROUPS = 4;
  localparam int BG2_ROWS = 42;
  localparam int GENERATIONS = 1 << GEN_W;
  localparam int STALE_CTX = 52;
  localparam int STALE_ARM_CTX = 53;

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

  // ==========================================================================
  // Clock, reset and design
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  rbd_ctrl_t                  ctrl;
  logic                       sf_pulse;
  logic                       job_valid;
  logic                       job_ready;
  rbd_job_t                   job;
  logic                       armed_valid;
  rbd_tag_t                   armed;
  logic                       kill_valid;
  rbd_kill_t                  kill;
  logic                       job_done_valid;
  rbd_job_done_t              job_done;
  logic          [GROUPS-1:0] group_free;
  logic                       dispatch_valid;
  logic                       dispatch_ready;
  rbd_dispatch_t              dispatch;
  logic                       claim_valid;
  logic                       claim_ready;
  rbd_claim_t                 claim;

  rbd_job_queue u_queue (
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
  // Bookkeeping
  // ==========================================================================

  int            errors = 0;
  int            cycle = 0;
  rbd_tag_t      expected_order [$];
  rbd_tag_t      killed_tags    [$];
  int            dispatched = 0;
  int            claimed = 0;

  rbd_dispatch_t dispatch_log   [$];
  int            dispatch_time  [$];
  rbd_claim_t    claim_log      [$];

  function automatic void fail(string message);
    if (errors < 20) $display("ERROR clock %0d: %s", cycle, message);
    errors++;
  endfunction

  function automatic int clocks_per_iteration(int rows);
    int circulants = 0;
    for (int row = 0; row < rows; row++) circulants += ROW_WEIGHT[row];
    return circulants + (circulants + 3) / 4 + 10;
  endfunction

  function automatic rbd_job_t make_job(int ctx, int gen, int carrier, int zc, int rows);
    rbd_job_t value = '0;
    value.tag.ctx      = CTX_W'(ctx);
    value.tag.gen      = GEN_W'(gen);
    value.carrier      = CARRIER_W'(carrier);
    value.region       = LREGION_W'(ctx % 32);
    value.code.zc      = ZC_W'(zc);
    value.code.rows    = ROWS_W'(rows);
    value.code.k_prime = KBITS_W'(8 * zc);
    return value;
  endfunction

  // ==========================================================================
  // Decoder model: lane groups and job completion
  // ==========================================================================

  int            busy_until      [GROUPS];
  bit            hold_groups;
  int            done_iterations;
  bit            done_use_cap;
  rbd_job_done_t done_queue      [     $];
  int            done_due        [     $];

  function automatic logic [GROUPS-1:0] group_mask(rbd_dispatch_t item);
    if (item.job.code.zc <= 40) return GROUPS'(1) << item.group;
    if (item.job.code.zc <= 80) return GROUPS'(3) << item.group;
    return '1;
  endfunction

  always @(negedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CLOCKS) $fatal(1, "watchdog: test did not finish in %0d clocks", cycle);
    job_done_valid = 1'b0;
    if (rst_n) begin
      for (int group = 0; group < GROUPS; group++) begin
        group_free[group] = !hold_groups && busy_until[group] <= cycle;
      end
      if (done_queue.size() != 0 && done_due[0] <= cycle) begin
        job_done_valid = 1'b1;
        job_done       = done_queue.pop_front();
        void'(done_due.pop_front());
      end

      // Like the decoder, a dispatch is taken only while its groups are free
      #1;
      dispatch_ready = ($urandom_range(3) != 0) && ((group_mask(dispatch) & ~group_free) == '0);
      #1;
      if (dispatch_valid && dispatch_ready) begin
        logic          [GROUPS-1:0] mask;
        rbd_job_done_t              report;
        int                         duration;
        mask     = group_mask(dispatch);
        duration = 20 + $urandom_range(60);
        dispatch_log.push_back(dispatch);
        dispatch_time.push_back(cycle);
        dispatched++;
        if (dispatch.group % $countones(mask) != 0) begin
          fail("lane group not aligned to the job's size");
        end
        for (int group = 0; group < GROUPS; group++) begin
          if (mask[group]) begin
            if (busy_until[group] > cycle) fail($sformatf("group %0d is busy", group));
            busy_until[group] = cycle + duration;
          end
        end
        report.tag        = dispatch.job.tag;
        report.carrier    = dispatch.job.carrier;
        report.iterations = done_use_cap ? dispatch.iter_cap : ITER_W'(done_iterations);
        done_queue.push_back(report);
        done_due.push_back(cycle + duration);
      end
    end
  end

  always @(negedge clk) begin
    claim_ready = ($urandom_range(2) != 0);
    #1;
    if (rst_n && claim_valid && claim_ready) begin
      claim_log.push_back(claim);
      claimed++;
    end
  end

  // ==========================================================================
  // Drivers
  // ==========================================================================

  task automatic arm(int ctx, int gen);
    @(negedge clk);
    armed_valid = 1'b1;
    armed.ctx   = CTX_W'(ctx);
    armed.gen   = GEN_W'(gen);
    @(negedge clk);
    armed_valid = 1'b0;
  endtask

  task automatic push_job(rbd_job_t value);
    @(negedge clk);
    job_valid = 1'b1;
    job       = value;
    #1;
    while (!job_ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    job_valid = 1'b0;
  endtask

  task automatic kill_job(int ctx, int gen);
    @(negedge clk);
    kill_valid   = 1'b1;
    kill.tag.ctx = CTX_W'(ctx);
    kill.tag.gen = GEN_W'(gen);
    @(negedge clk);
    kill_valid = 1'b0;
  endtask

  task automatic pulse();
    @(negedge clk);
    sf_pulse = 1'b1;
    @(negedge clk);
    sf_pulse = 1'b0;
  endtask

  task automatic settle(int clocks);
    repeat (clocks) @(negedge clk);
  endtask

  task automatic wait_quiet();
    int limit = cycle + 20000;
    while ((u_queue.count != 0 || dispatch_valid || done_queue.size() != 0 || claim_valid) &&
           cycle < limit) begin
      @(negedge clk);
    end
    if (cycle >= limit) fail("queue did not drain");
    settle(12);
  endtask

  // ==========================================================================
  // Phases
  // ==========================================================================

  // Arrival order, kills and lane groups
  task automatic order_phase();
    int       first_dispatch;
    rbd_job_t value;
    int       sizes          [3] = '{36, 64, 160};
    ctrl.max_iterations   = 10;
    ctrl.carrier_share    = 16'hFFFF;
    ctrl.iteration_budget = 20'hFFFFF;
    ctrl.decode_deadline  = 16'hFFFF;
    pulse();
    done_use_cap   = 1'b1;
    first_dispatch = dispatch_log.size();

    for (int n = 0; n < 48; n++) begin
      int ctx;
      int gen;
      ctx   = n;
      gen   = n % 16;
      value = make_job(ctx, gen, n % 16, sizes[$urandom_range(2)], 6);
      arm(ctx, gen);
      if (n % 7 == 3) begin
        // Killed before it arrives
        kill_job(ctx, gen);
        push_job(value);
      end else if (n % 7 == 5) begin
        // Killed while queued; the groups are held so it cannot start first,
        // once there is room for it
        while (u_queue.count > 28) @(negedge clk);
        hold_groups = 1'b1;
        push_job(value);
        kill_job(ctx, gen);
        hold_groups = 1'b0;
      end else begin
        push_job(value);
        // A kill of another generation leaves the job alone
        if (n % 7 == 6) kill_job(ctx, gen + 1);
        expected_order.push_back(value.tag);
      end
    end
    wait_quiet();

    if (dispatch_log.size() - first_dispatch != expected_order.size()) begin
      fail($sformatf(
           "%0d jobs dispatched, %0d expected",
           dispatch_log.size() - first_dispatch,
           expected_order.size()
           ));
    end
    for (int index = 0; index < expected_order.size(); index++) begin
      if (first_dispatch + index < dispatch_log.size()) begin
        rbd_dispatch_t item;
        item = dispatch_log[first_dispatch+index];
        if (item.job.tag != expected_order[index])
          fail($sformatf("dispatch %0d out of order", index));
        if (item.iter_cap != 10 || item.cap_reason != RSN_ITER_MAX) fail("cap in the order phase");
      end
    end
    if (claim_log.size() != 0) fail("claim in the order phase");
  endtask

  // A context killed before its job, then sixteen instances whose jobs come
  // before their arm, so the last one has the killed generation again
  task automatic stale_mark_phase();
    int       first_dispatch;
    rbd_job_t value;
    rbd_tag_t expected[$];
    first_dispatch = dispatch_log.size();
    arm(STALE_CTX, 0);
    kill_job(STALE_CTX, 0);
    for (int number = 1; number <= GENERATIONS; number++) begin
      value = make_job(STALE_CTX, number % GENERATIONS, STALE_CTX % 16, 36, 6);
      push_job(value);
      expected.push_back(value.tag);
    end
    wait_quiet();

    if (dispatch_log.size() - first_dispatch != expected.size()) begin
      fail($sformatf("stale mark: %0d jobs dispatched, %0d expected",
                     dispatch_log.size() - first_dispatch, expected.size()));
    end
    for (int index = 0; index < expected.size(); index++) begin
      if (first_dispatch + index < dispatch_log.size() &&
          dispatch_log[first_dispatch+index].job.tag != expected[index]) begin
        fail($sformatf("stale mark: dispatch %0d out of order", index));
      end
    end
  endtask

  // Arm marks left by instances that sent no job after their arm, first an
  // arm with no job, then an arm and a kill in the clock of the job. Fifteen
  // killed instances follow each, and the next instance of the marked
  // generation sends its job with its arm, long after the old deadline.
  task automatic stale_arm_phase();
    rbd_job_t value;
    int       first_claim;
    ctrl.max_iterations   = 10;
    ctrl.carrier_share    = 16'hFFFF;
    ctrl.iteration_budget = 20'hFFFFF;
    ctrl.decode_deadline  = 1000;
    pulse();
    done_use_cap = 1'b1;
    first_claim  = claim_log.size();

    // Arm with no job
    arm(STALE_ARM_CTX, 0);
    kill_job(STALE_ARM_CTX, 0);
    for (int gen = 1; gen < GENERATIONS; gen++) kill_job(STALE_ARM_CTX, gen);
    settle(1100);
    value = make_job(STALE_ARM_CTX, 0, 5, 36, 6);
    fork
      arm(STALE_ARM_CTX, 0);
      push_job(value);
    join
    expect_dispatch(value.tag, 10, RSN_ITER_MAX);
    wait_quiet();

    // Arm and kill in the clock of the job
    value = make_job(STALE_ARM_CTX, 1, 5, 36, 6);
    fork
      arm(STALE_ARM_CTX, 1);
      push_job(value);
      kill_job(STALE_ARM_CTX, 1);
    join
    for (int number = 2; number <= GENERATIONS; number++) begin
      kill_job(STALE_ARM_CTX, number % GENERATIONS);
    end
    settle(1100);
    value = make_job(STALE_ARM_CTX, 1, 5, 36, 6);
    fork
      arm(STALE_ARM_CTX, 1);
      push_job(value);
    join
    expect_dispatch(value.tag, 10, RSN_ITER_MAX);
    wait_quiet();

    if (claim_log.size() != first_claim) fail("claim in the stale arm phase");
  endtask

  task automatic expect_dispatch(rbd_tag_t tag, int cap, rbd_reason_e reason);
    int limit = cycle + 2000;
    int start = dispatch_log.size();
    while (dispatch_log.size() == start && cycle < limit) @(negedge clk);
    if (dispatch_log.size() == start) begin
      fail("no dispatch");
    end else if (dispatch_log[start].job.tag != tag || int'(dispatch_log[start].iter_cap) != cap ||
                 dispatch_log[start].cap_reason != reason) begin
      fail($sformatf(
           "dispatch cap %0d reason %0d, expected %0d reason %0d",
           dispatch_log[start].iter_cap,
           dispatch_log[start].cap_reason,
           cap,
           reason
           ));
    end
  endtask

  task automatic expect_claim(rbd_tag_t tag, rbd_outcome_e outcome, rbd_reason_e reason,
                              int start = -1);
    int limit = cycle + 2000;
    if (start < 0) start = claim_log.size();
    while (claim_log.size() == start && cycle < limit) @(negedge clk);
    if (claim_log.size() == start) begin
      fail("no claim");
    end else if (claim_log[start].tag != tag || claim_log[start].outcome != outcome ||
                 claim_log[start].reason != reason) begin
      fail($sformatf(
           "claim outcome %0d reason %0d, expected %0d reason %0d",
           claim_log[start].outcome,
           claim_log[start].reason,
           outcome,
           reason
           ));
    end
  endtask

  // Budget: carrier share first, then the shared remainder, refunds and
  // the refresh at the superframe pulse
  task automatic budget_phase();
    rbd_job_t value;
    ctrl.max_iterations   = 20;
    ctrl.carrier_share    = 10;
    ctrl.iteration_budget = 16 * 10 + 5;
    ctrl.decode_deadline  = 16'hFFFF;
    pulse();

    done_use_cap = 1'b1;
    value        = make_job(1, 1, 3, 36, 6);
    arm(1, 1);
    push_job(value);
    expect_dispatch(value.tag, 15, RSN_ITER_BUDGET);
    wait_quiet();

    value = make_job(2, 1, 3, 36, 6);
    arm(2, 1);
    push_job(value);
    expect_claim(value.tag, OUT_NOT_CONVERGED, RSN_ITER_BUDGET);
    wait_quiet();

    done_use_cap    = 1'b0;
    done_iterations = 4;
    value           = make_job(3, 1, 4, 36, 6);
    arm(3, 1);
    push_job(value);
    expect_dispatch(value.tag, 10, RSN_ITER_BUDGET);
    wait_quiet();

    value = make_job(4, 1, 4, 36, 6);
    arm(4, 1);
    push_job(value);
    expect_dispatch(value.tag, 6, RSN_ITER_BUDGET);
    wait_quiet();

    pulse();
    value = make_job(5, 1, 3, 36, 6);
    arm(5, 1);
    push_job(value);
    expect_dispatch(value.tag, 15, RSN_ITER_BUDGET);
    wait_quiet();

    ctrl.max_iterations = 8;
    value               = make_job(6, 1, 5, 36, 6);
    arm(6, 1);
    push_job(value);
    expect_dispatch(value.tag, 8, RSN_ITER_MAX);
    wait_quiet();

    ctrl.max_iterations = 0;
    value               = make_job(7, 1, 5, 36, 6);
    arm(7, 1);
    push_job(value);
    expect_claim(value.tag, OUT_NOT_CONVERGED, RSN_ITER_MAX);
    wait_quiet();
  endtask

  // Deadline passed while every lane group was busy
  task automatic expiry_phase();
    rbd_job_t value;
    int       first_claim;
    ctrl.max_iterations   = 20;
    ctrl.carrier_share    = 1000;
    ctrl.iteration_budget = 20'hFFFFF;
    ctrl.decode_deadline  = 300;
    pulse();
    hold_groups = 1'b1;
    first_claim = claim_log.size();
    value       = make_job(8, 2, 6, 36, 6);
    arm(8, 2);
    push_job(value);
    settle(350);
    hold_groups = 1'b0;
    expect_claim(value.tag, OUT_LATE, RSN_QUEUE_DEADLINE, first_claim);
    wait_quiet();
  endtask

  // Reservation: the head's cap leaves one iteration for every other
  // queued job before the earliest deadline
  task automatic reserve_phase();
    rbd_job_t values   [4];
    int       armed_at;
    int       cpi;
    ctrl.max_iterations   = 63;
    ctrl.carrier_share    = 1000;
    ctrl.iteration_budget = 20'hFFFFF;
    ctrl.decode_deadline  = 1200;
    pulse();
    hold_groups     = 1'b1;
    done_use_cap    = 1'b0;
    done_iterations = 1;
    cpi             = clocks_per_iteration(6);

    armed_at        = cycle + 1;
    for (int n = 0; n < 4; n++) begin
      values[n] = make_job(20 + n, 3, n, 36, 6);
      arm(20 + n, 3);
    end
    for (int n = 0; n < 4; n++) push_job(values[n]);
    settle(200);

    // One group at a time; the deadline is the first job's
    for (int n = 0; n < 4; n++) begin
      int start;
      int decided;
      int expected;
      start         = dispatch_log.size();
      busy_until[0] = 0;
      busy_until[1] = 1 << 30;
      busy_until[2] = 1 << 30;
      busy_until[3] = 1 << 30;
      hold_groups   = 1'b0;
      while (dispatch_log.size() == start && cycle < armed_at + 5000) @(negedge clk);
      hold_groups = 1'b1;
      if (dispatch_log.size() == start) begin
        fail("no dispatch in the reservation phase");
        break;
      end
      decided  = dispatch_time[start] - 1;
      expected = (armed_at + 2 * n + 1200 - decided - (3 - n) * cpi) / cpi;
      if (expected > 63) expected = 63;
      $display("reservation job %0d: cap %0d, model %0d", n, dispatch_log[start].iter_cap,
               expected);
      if (dispatch_log[start].job.tag != values[n].tag ||
          dispatch_log[start].cap_reason != RSN_ITER_DEADLINE ||
          int'(dispatch_log[start].iter_cap) < expected - 1 ||
          int'(dispatch_log[start].iter_cap) > expected + 1) begin
        fail($sformatf(
             "reservation job %0d: cap %0d reason %0d, expected about %0d",
             n,
             dispatch_log[start].iter_cap,
             dispatch_log[start].cap_reason,
             expected
             ));
      end
      settle(30);
    end
    for (int group = 0; group < GROUPS; group++) busy_until[group] = 0;
    hold_groups = 1'b0;
    wait_quiet();
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    ctrl            = '0;
    sf_pulse        = 1'b0;
    job_valid       = 1'b0;
    job             = '0;
    armed_valid     = 1'b0;
    kill_valid      = 1'b0;
    job_done_valid  = 1'b0;
    group_free      = '0;
    dispatch_ready  = 1'b0;
    claim_ready     = 1'b0;
    hold_groups     = 1'b0;
    done_use_cap    = 1'b1;
    done_iterations = 1;
    for (int group = 0; group < GROUPS; group++) busy_until[group] = 0;
    settle(4);
    rst_n = 1'b1;

    order_phase();
    $display("order phase done at clock %0d, %0d dispatched", cycle, dispatched);
    stale_mark_phase();
    $display("stale mark phase done at clock %0d", cycle);
    stale_arm_phase();
    $display("stale arm phase done at clock %0d", cycle);
    budget_phase();
    $display("budget phase done at clock %0d", cycle);
    expiry_phase();
    $display("expiry phase done at clock %0d", cycle);
    reserve_phase();
    $display("reservation phase done at clock %0d", cycle);

    // Reset with jobs queued, then a job in the first clock after it
    ctrl.max_iterations = 5;
    hold_groups         = 1'b1;
    for (int n = 0; n < 3; n++) push_job(make_job(30 + n, 4, n, 36, 6));
    @(negedge clk);
    rst_n = 1'b0;
    settle(2);
    done_queue.delete();
    done_due.delete();
    rst_n       = 1'b1;
    hold_groups = 1'b0;
    begin
      rbd_job_t value;
      int       start;
      value     = make_job(40, 5, 1, 100, 8);
      job_valid = 1'b1;
      job       = value;
      #1;
      if (!job_ready) fail("job not taken in the first clock after reset");
      @(negedge clk);
      job_valid = 1'b0;
      start     = dispatch_log.size();
      while (dispatch_log.size() == start && cycle < WATCHDOG_CLOCKS - 10) @(negedge clk);
      if (dispatch_log[start].job.tag != value.tag || dispatch_log[start].group != 0) begin
        fail("job after reset");
      end
    end
    wait_quiet();

    if (errors == 0) begin
      $display("%0d dispatched, %0d claims", dispatched, claimed);
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
