// ============================================================================
// tb_job_queue_proof.sv : random legal traffic for the job queue harness
// ============================================================================

module tb_job_queue_proof;

  import rbd_pkg::*;

  localparam int CONTEXTS = 4;
  localparam int CLOCKS = 200000;

  // ==========================================================================
  // Harness
  // ==========================================================================

  logic                clk = 1'b0;
  logic                rst_n;
  rbd_ctrl_t           ctrl;
  logic                sf_pulse;
  logic                job_valid;
  rbd_job_t            job;
  logic                armed_valid;
  rbd_tag_t            armed;
  logic                kill_valid;
  rbd_kill_t           kill;
  logic                job_done_valid;
  rbd_job_done_t       job_done;
  logic          [3:0] group_free;
  logic                dispatch_ready;
  logic                claim_ready;
  logic                alloc_valid;
  logic          [1:0] alloc_ctx;

  rbd_job_queue_proof #(
      .CONTEXT_COUNT(CONTEXTS)
  ) u_proof (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctrl          (ctrl),
      .sf_pulse      (sf_pulse),
      .job_valid     (job_valid),
      .job           (job),
      .armed_valid   (armed_valid),
      .armed         (armed),
      .kill_valid    (kill_valid),
      .kill          (kill),
      .job_done_valid(job_done_valid),
      .job_done      (job_done),
      .group_free    (group_free),
      .dispatch_ready(dispatch_ready),
      .claim_ready   (claim_ready),
      .alloc_valid   (alloc_valid),
      .alloc_ctx     (alloc_ctx)
  );

  always #5 clk = !clk;

  // The harness takes reset in its first clock only
  assign rst_n = !u_proof.first_clock;

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  localparam int ZC_CHOICES = 9;
  localparam int ZC_SET[ZC_CHOICES] = '{20, 36, 40, 41, 60, 80, 81, 120, 160};

  int pushed = 0;
  int dispatched = 0;
  int claimed = 0;
  int killed = 0;

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic rbd_job_t new_job(int ctx);
    rbd_job_t value;
    value           = '0;
    value.tag.ctx   = CTX_W'(ctx);
    value.tag.gen   = u_proof.instance_gen[ctx];
    value.carrier   = CARRIER_W'($urandom_range(1));
    value.region    = LREGION_W'($urandom_range(3));
    value.code.zc   = ZC_W'(ZC_SET[$urandom_range(ZC_CHOICES-1)]);
    value.code.rows = ROWS_W'($urandom_range(41, 4));
    value.code.kb   = KB_W'($urandom_range(10, 6));
    return value;
  endfunction

  // A random context that meets the rule, or -1
  function automatic int pick(input logic [CONTEXTS-1:0] allowed);
    int start = $urandom_range(CONTEXTS - 1);
    for (int step = 0; step < CONTEXTS; step++) begin
      if (allowed[(start+step)%CONTEXTS]) return (start + step) % CONTEXTS;
    end
    return -1;
  endfunction

  logic [CONTEXTS-1:0] used;
  logic                job_held;
  int                  choice;

  always @(negedge clk) begin
    if (rst_n) begin
      if (u_proof.push) pushed++;
      if (u_proof.dispatch_new) dispatched++;
      if (u_proof.claim_done) claimed++;
    end

    // Control registers change rarely
    if (chance(1)) begin
      ctrl.max_iterations   = ITER_W'($urandom_range(20));
      ctrl.iteration_budget = 20'($urandom_range(400));
      ctrl.carrier_share    = 16'($urandom_range(60));
      ctrl.decode_deadline  = 16'($urandom_range(3000, 200));
    end
    sf_pulse = chance(1);

    // A job offer is held until taken
    job_held = u_proof.job_waiting;
    used     = '0;
    if (job_held) begin
      used[job.tag.ctx[1:0]] = 1'b1;
    end else begin
      job_valid = 1'b0;
      choice    = pick(~u_proof.instance_free & ~u_proof.instance_job);
      if (choice >= 0 && chance(30)) begin
        job_valid    = 1'b1;
        job          = new_job(choice);
        used[choice] = 1'b1;
      end
    end

    armed_valid = 1'b0;
    choice      = pick(~u_proof.instance_free & ~u_proof.instance_killed);
    if (choice >= 0 && chance(15)) begin
      armed_valid  = 1'b1;
      armed.ctx    = CTX_W'(choice);
      armed.gen    = u_proof.instance_gen[choice];
      used[choice] = 1'b1;
    end

    kill_valid = 1'b0;
    choice     = pick(~u_proof.instance_free);
    if (choice >= 0 && chance(8)) begin
      kill_valid   = 1'b1;
      kill.tag.ctx = CTX_W'(choice);
      kill.tag.gen = u_proof.instance_gen[choice];
      used[choice] = 1'b1;
      killed++;
    end

    alloc_valid = 1'b0;
    choice      = pick(u_proof.instance_over & ~used);
    if (choice >= 0 && chance(20)) begin
      alloc_valid = 1'b1;
      alloc_ctx   = 2'(choice);
    end

    job_done_valid      = chance(10);
    job_done            = '0;
    job_done.tag.ctx    = CTX_W'($urandom_range(CONTEXTS - 1));
    job_done.tag.gen    = GEN_W'($urandom);
    job_done.carrier    = CARRIER_W'($urandom_range(1));
    job_done.iterations = ITER_W'($urandom_range(20));
    group_free          = 4'($urandom);
    dispatch_ready      = chance(85);
    claim_ready         = chance(80);
  end

  // ==========================================================================
  // Run
  // ==========================================================================

  initial begin
    ctrl                  = '0;
    ctrl.enable           = 1'b1;
    ctrl.max_iterations   = 10;
    ctrl.iteration_budget = 200;
    ctrl.carrier_share    = 30;
    ctrl.decode_deadline  = 1200;
    sf_pulse              = 1'b0;
    job_valid             = 1'b0;
    job                   = '0;
    armed_valid           = 1'b0;
    armed                 = '0;
    kill_valid            = 1'b0;
    kill                  = '0;
    job_done_valid        = 1'b0;
    job_done              = '0;
    group_free            = '0;
    dispatch_ready        = 1'b0;
    claim_ready           = 1'b0;
    alloc_valid           = 1'b0;
    alloc_ctx             = '0;

    repeat (CLOCKS) @(posedge clk);
    $display("%0d jobs, %0d dispatched, %0d claims, %0d kills", pushed, dispatched, claimed,
             killed);
    if (dispatched == 0 || claimed == 0 || killed == 0) begin
      $display("TEST FAILED: a kind of traffic never happened");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
