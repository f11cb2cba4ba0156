// ============================================================================
// tb_context_mgr_proof.sv : random legal traffic for the context harness
// ============================================================================

module tb_context_mgr_proof;

  import rbd_pkg::*;

  localparam int CONTEXTS = 4;
  localparam int CLAIM_PORTS = 2;
  localparam int REGION_PORTS = 2;
  localparam int CARRIERS = 2;
  localparam int REGIONS = 2;
  localparam int CLOCKS = 200000;

  // ==========================================================================
  // Harness
  // ==========================================================================

  logic                                             clk = 1'b0;
  logic                                             rst_n;
  rbd_ctrl_t                                        ctrl;
  logic            [    CARRIERS-1:0][SCOUNT_W-1:0] sample_count;
  logic            [    CARRIERS-1:0]               stall;
  logic                                             sched_req_valid;
  rbd_sched_req_t                                   sched_req;
  logic                                             win_req_ready;
  logic                                             detected_valid;
  rbd_detected_t                                    detected;
  logic            [ CLAIM_PORTS-1:0]               claim_valid;
  rbd_claim_t      [ CLAIM_PORTS-1:0]               claim;
  logic            [REGION_PORTS-1:0]               region_req_valid;
  rbd_region_req_t [REGION_PORTS-1:0]               region_req;
  logic            [REGION_PORTS-1:0]               region_release_valid;
  rbd_region_t     [REGION_PORTS-1:0]               region_release;
  logic                                             commit_ready;

  rbd_context_mgr_proof #(
      .CONTEXT_COUNT(CONTEXTS),
      .CLAIM_PORTS  (CLAIM_PORTS),
      .REGION_PORTS (REGION_PORTS)
  ) u_proof (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctrl                (ctrl),
      .sample_count        (sample_count),
      .stall               (stall),
      .sched_req_valid     (sched_req_valid),
      .sched_req           (sched_req),
      .win_req_ready       (win_req_ready),
      .detected_valid      (detected_valid),
      .detected            (detected),
      .claim_valid         (claim_valid),
      .claim               (claim),
      .region_req_valid    (region_req_valid),
      .region_req          (region_req),
      .region_release_valid(region_release_valid),
      .region_release      (region_release),
      .commit_ready        (commit_ready)
  );

  always #5 clk = !clk;

  // The harness takes reset in its first clock only
  assign rst_n = !u_proof.first_clock;

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  int starts = 0;
  int commits = 0;
  int watchdog_commits = 0;
  int grants = 0;

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  // A random live context, or -1
  function automatic int pick_live();
    int start = $urandom_range(CONTEXTS - 1);
    for (int step = 0; step < CONTEXTS; step++) begin
      if (u_proof.u_dut.live[(start+step)%CONTEXTS]) return (start + step) % CONTEXTS;
    end
    return -1;
  endfunction

  // The tag of a context's current instance, or now and then a stale one
  function automatic rbd_tag_t tag_of(int ctx);
    rbd_tag_t tag;
    tag.ctx = CTX_W'(ctx);
    tag.gen = u_proof.current_gen[ctx];
    if (chance(5)) tag.gen = tag.gen - 1'b1;
    return tag;
  endfunction

  function automatic rbd_sched_req_t new_request();
    rbd_sched_req_t request;
    request                    = '0;
    request.start              = chance(80);
    request.outcome            = OUT_LATE;
    request.reason             = RSN_SLOT_MISSED;
    request.desc.entry         = ENTRY_W'($urandom);
    request.desc.carrier       = CARRIER_W'($urandom_range(CARRIERS - 1));
    request.desc.slot          = $urandom;
    request.desc.terminal      = TERMINAL_W'($urandom);
    request.desc.nominal_start = $urandom;
    return request;
  endfunction

  int ctx;
  int carrier;

  always @(negedge clk) begin
    if (rst_n) begin
      if (u_proof.ctx_start_valid) starts++;
      if (u_proof.commit_done) commits++;
      if (u_proof.commit_done && u_proof.commit.reason == RSN_WATCHDOG) watchdog_commits++;
      if (u_proof.region_grant_valid) grants++;
    end

    // Loads of one clock upwards, which the progress proof covers
    if (chance(1)) ctrl.watchdog = 15'($urandom_range(40, 1));

    for (int index = 0; index < CARRIERS; index++) begin
      sample_count[index] += SCOUNT_W'($urandom_range(2));
    end
    stall = chance(2) ? CARRIERS'($urandom) : '0;

    // Offers are held until taken
    if (!u_proof.sched_waiting) begin
      sched_req_valid = chance(20);
      sched_req       = new_request();
    end
    win_req_ready  = chance(70);

    detected_valid = 1'b0;
    ctx            = pick_live();
    if (ctx >= 0 && chance(15)) begin
      detected_valid = 1'b1;
      detected = '0;
      detected.tag = tag_of(ctx);
      carrier             = int'(u_proof.fresh[ctx] ? u_proof.ctx_start.desc.carrier :
                                                       u_proof.instance_carrier[ctx]);
      detected.carrier = CARRIER_W'(carrier);
      detected.end_sample = sample_count[carrier] + SCOUNT_W'($urandom_range(200));
    end

    for (int port = 0; port < CLAIM_PORTS; port++) begin
      if (!u_proof.claim_waiting[port]) begin
        claim_valid[port] = 1'b0;
        ctx               = pick_live();
        if (ctx >= 0 && chance(port == 0 ? 3 : 6)) begin
          claim_valid[port]   = 1'b1;
          claim[port].tag     = tag_of(ctx);
          claim[port].outcome = rbd_outcome_e'($urandom_range(NUM_OUTCOMES - 1));
          claim[port].reason  = rbd_reason_e'($urandom_range(20));
        end
      end
    end

    for (int port = 0; port < REGION_PORTS; port++) begin
      if (!u_proof.request_waiting[port]) begin
        region_req_valid[port] = 1'b0;
        ctx                    = pick_live();
        if (ctx >= 0 && chance(15)) begin
          region_req_valid[port] = 1'b1;
          region_req[port].tag   = tag_of(ctx);
          region_req[port].pool  = rbd_pool_e'($urandom_range(1));
        end
      end
      if (!u_proof.release_waiting[port]) begin
        int pool = $urandom_range(1);
        int region = $urandom_range(REGIONS - 1);
        region_release_valid[port] = chance(8) && u_proof.owned[pool][region];
        region_release[port].tag    = u_proof.owner[pool][region];
        region_release[port].pool   = rbd_pool_e'(pool);
        region_release[port].region = LREGION_W'(region);
      end
    end

    commit_ready = chance(90);
  end

  // ==========================================================================
  // Run
  // ==========================================================================

  initial begin
    ctrl                 = '0;
    ctrl.enable          = 1'b1;
    ctrl.carrier_enable  = '1;
    ctrl.watchdog        = 15'd20;
    sample_count         = '0;
    stall                = '0;
    sched_req_valid      = 1'b0;
    sched_req            = '0;
    win_req_ready        = 1'b0;
    detected_valid       = 1'b0;
    detected             = '0;
    claim_valid          = '0;
    claim                = '0;
    region_req_valid     = '0;
    region_req           = '0;
    region_release_valid = '0;
    region_release       = '0;
    commit_ready         = 1'b0;

    repeat (CLOCKS) @(posedge clk);
    $display("%0d starts, %0d commits, %0d by the watchdog, %0d grants", starts, commits,
             watchdog_commits, grants);
    if (starts == 0 || watchdog_commits == 0 || grants == 0) begin
      $display("TEST FAILED: a kind of traffic never happened");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
