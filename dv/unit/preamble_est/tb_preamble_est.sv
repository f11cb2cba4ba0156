// ============================================================================
// tb_preamble_est.sv : preamble estimator testbench with the detector
// ============================================================================

module tb_preamble_est;

  import rbd_pkg::*;
  import rbd_detect_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam int NC = RBD_CFG_DEFAULT.NUM_CARRIERS;
  localparam int MAX_JOBS = 2048;
  localparam int WINDOW_SAMPLES = WINDOW_WORDS * RING_WORD_SAMPLES;
  localparam int MAX_SAMPLES = MAX_JOBS * WINDOW_SAMPLES;
  localparam int RING_LATENCY = 2;
  localparam int STALL_LIMIT = 20000;
  localparam int KILL_SETTLE = 600;
  localparam int RESET_AFTER = 700;
  localparam logic [7:0] DETECT_FACTOR = 8'd73;
  localparam real TWO_PI = 6.283185307179586;

  localparam int CAT_LOW = 0;
  localparam int CAT_HIGH = 1;
  localparam int CAT_KILL = 2;
  localparam int CAT_ECC = 3;
  localparam int CATEGORIES = 4;

  // Limits per burst at 20 dB, about twice the worst error of the floating
  // point model, where pulse overlap at the timing offset dominates
  localparam real HIGH_TIMING = 0.05;  // samples
  localparam real HIGH_PHASE = 0.15;  // radians
  localparam real HIGH_FREQ = 0.002;  // turns per symbol

  // ==========================================================================
  // Devices under test
  // ==========================================================================

  logic                             clk;
  logic                             rst_n;
  rbd_ctrl_t                        ctrl;
  logic                             win_req_valid;
  logic                             win_req_ready;
  rbd_win_req_t                     win_req;
  logic          [    SCOUNT_W-1:0] sample_count       [NC];
  logic          [     NOISE_W-1:0] noise_floor        [NC];
  logic                             det_ring_req_valid;
  logic                             det_ring_req_ready;
  rbd_ring_req_t                    det_ring_req;
  logic                             det_ring_rsp_valid;
  rbd_ring_rsp_t                    det_ring_rsp;
  logic                             detected_valid;
  rbd_detected_t                    detected;
  logic                             kill_valid;
  rbd_kill_t                        kill;
  logic                             det_claim_valid;
  logic                             det_claim_ready;
  rbd_claim_t                       det_claim;
  logic                             est_claim_valid;
  logic                             est_claim_ready;
  rbd_claim_t                       est_claim;
  logic                             hit_valid;
  logic                             hit_ready;
  rbd_det_hit_t                     hit;
  logic                             store_rd_en;
  logic          [STORE_ADDR_W-1:0] store_rd_addr;
  logic          [ RING_WORD_W-1:0] store_rd_data;
  logic                             store_rd_error;
  logic                             release_valid;
  logic                             release_bank;
  logic                             sweep_done;
  logic                             est_valid;
  logic                             est_ready;
  rbd_est_t                         est;
  logic                             inject_error;
  logic                             inject_wait;
  logic                             det_event_valid;
  rbd_mem_event_t                   det_event;
  logic                             det_event_lost;
  int                               fetch_job;
  logic                             metric_valid;
  logic                             metric_ready;
  rbd_metric_t                      metric;

  rbd_preamble_detector u_detector (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctrl              (ctrl),
      .win_req_valid     (win_req_valid),
      .win_req_ready     (win_req_ready),
      .win_req           (win_req),
      .sample_count      (sample_count),
      .noise_floor       (noise_floor),
      .det_ring_req_valid(det_ring_req_valid),
      .det_ring_req_ready(det_ring_req_ready),
      .det_ring_req      (det_ring_req),
      .det_ring_rsp_valid(det_ring_rsp_valid),
      .det_ring_rsp      (det_ring_rsp),
      .detected_valid    (detected_valid),
      .detected          (detected),
      .kill_valid        (kill_valid),
      .kill              (kill),
      .claim_valid       (det_claim_valid),
      .claim_ready       (det_claim_ready),
      .claim             (det_claim),
      .hit_valid         (hit_valid),
      .hit_ready         (hit_ready),
      .hit               (hit),
      .store_rd_en       (store_rd_en),
      .store_rd_addr     (store_rd_addr),
      .store_rd_data     (store_rd_data),
      .store_rd_error    (store_rd_error),
      .release_valid     (release_valid),
      .release_bank      (release_bank),
      .sweep_done        (sweep_done),
      .mem_event_valid   (det_event_valid),
      .mem_event_ready   (1'b1),
      .mem_event         (det_event),
      .mem_event_lost    (det_event_lost)
  );

  rbd_preamble_est dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .hit_valid     (hit_valid),
      .hit_ready     (hit_ready),
      .hit           (hit),
      .store_rd_en   (store_rd_en),
      .store_rd_addr (store_rd_addr),
      .store_rd_data (store_rd_data),
      .store_rd_error(store_rd_error || inject_error),
      .release_valid (release_valid),
      .release_bank  (release_bank),
      .kill_valid    (kill_valid),
      .kill          (kill),
      .est_valid     (est_valid),
      .est_ready     (est_ready),
      .est           (est),
      .detected_valid(detected_valid),
      .detected      (detected),
      .metric_valid  (metric_valid),
      .metric_ready  (metric_ready),
      .metric        (metric),
      .claim_valid   (est_claim_valid),
      .claim_ready   (est_claim_ready),
      .claim         (est_claim)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ==========================================================================
  // Test vectors
  // ==========================================================================

  int          job_count;
  real         timing_bound;
  real         phase_bound;
  int          job_carrier  [   MAX_JOBS];
  logic [31:0] job_ns       [   MAX_JOBS];
  int          job_noise    [   MAX_JOBS];
  int          job_category [   MAX_JOBS];
  int          job_offset   [   MAX_JOBS];
  int          job_freq     [   MAX_JOBS];
  int          job_phase    [   MAX_JOBS];
  int          job_length   [   MAX_JOBS];
  logic [31:0] job_base     [   MAX_JOBS];
  logic [23:0] samples      [MAX_SAMPLES];
  int          queue        [         NC] [$];

  task automatic load_vectors();
    string dir;
    int    fd;
    int    code;
    if (!$value$plusargs("CASE_DIR=%s", dir)) $fatal(1, "CASE_DIR not given");
    fd = $fopen({dir, "/est_jobs.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open est_jobs.txt");
    code = $fscanf(fd, "%d %f %f", job_count, timing_bound, phase_bound);
    if (code != 3 || job_count > MAX_JOBS) $fatal(1, "bad header");
    for (int j = 0; j < job_count; j++) begin
      code = $fscanf(
          fd,
          "%d %d %d %d %d %d %d %d %d",
          job_carrier[j],
          job_ns[j],
          job_noise[j],
          job_category[j],
          job_offset[j],
          job_freq[j],
          job_phase[j],
          job_length[j],
          job_base[j]
      );
      if (code != 9) $fatal(1, "bad job line %0d", j);
      queue[job_carrier[j]].push_back(j);
    end
    $fclose(fd);
    $readmemh({dir, "/est_samples.hex"}, samples, 0, job_count * WINDOW_SAMPLES - 1);
  endtask

  // ==========================================================================
  // Results
  // ==========================================================================

  int  errors;
  int  completed;
  int  lost;
  int  estimates     [CATEGORIES];
  int  missed        [CATEGORIES];
  int  outliers;
  int  held_kills;
  real timing_sum;
  real timing_square;
  real phase_sum;
  real phase_square;
  real freq_square;
  real high_freq_square;
  int  low_count;

  task automatic fail(input string text);
    errors++;
    $display("ERROR %0t: %s", $time, text);
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  function automatic real wrap(input real turns);
    real t;
    t = turns - $floor(turns + 0.5);
    return t;
  endfunction

  // ==========================================================================
  // Environment
  // ==========================================================================

  typedef enum int {
    CAR_IDLE,
    CAR_OFFER,
    CAR_WAIT,
    CAR_SETTLE
  } car_state_e;

  car_state_e           car_state     [          NC];
  int                   car_job       [          NC];
  int                   car_timer     [          NC];
  int                   car_kill_at   [          NC];
  int                   ctx_job       [          64];
  logic          [ 3:0] ctx_gen       [          64];
  logic          [63:0] ctx_busy;
  int                   offer_carrier;
  int                   job_ctx       [    MAX_JOBS];
  logic                 job_done      [    MAX_JOBS];
  logic                 job_killed    [    MAX_JOBS];
  logic                 job_has_est   [    MAX_JOBS];
  logic          [31:0] job_end       [    MAX_JOBS];
  int                   job_metrics   [    MAX_JOBS];
  logic          [15:0] job_metric    [    MAX_JOBS] [2];
  logic          [15:0] job_expect    [    MAX_JOBS] [2];
  longint               busy_clocks;
  logic                 ring_valid    [RING_LATENCY];
  rbd_ring_rsp_t        ring_data     [RING_LATENCY];
  int                   clock_count;
  // The context manager kills every context whose outcome a unit claims
  rbd_tag_t             claim_kills   [$];
  int                   idle_clocks;
  logic                 reset_done;

  function automatic int free_ctx();
    for (int c = 0; c < 64; c++) if (!ctx_busy[c]) return c;
    return -1;
  endfunction

  function automatic int job_of_tag(input rbd_tag_t tag);
    if (!ctx_busy[tag.ctx] || ctx_gen[tag.ctx] != tag.gen) return -1;
    return ctx_job[tag.ctx];
  endfunction

  // Metrics are checked against the estimate they belong to
  task automatic check_metrics(input int job);
    for (int m = 0; m < 2; m++)
      if (job_metric[job][m] != job_expect[job][m])
        fail($sformatf(
             "job %0d metric %0d is %0d, estimate gives %0d",
             job,
             m,
             signed'(job_metric[job][m]),
             signed'(job_expect[job][m])
             ));
  endtask

  task automatic finish_job(input int job);
    job_done[job]               = 1'b1;
    ctx_busy[job_ctx[job]]      = 1'b0;
    car_state[job_carrier[job]] = CAR_IDLE;
    completed++;
    idle_clocks = 0;
  endtask

  // Exact detection and estimate from the fixed-point model
  import "DPI-C" function int rbd_fe_detect_estimate(
    input int samples[WINDOW_SAMPLES],
    input int count,
    input int nominal,
    input int previous_end,
    input int data_symbols,
    input int detect_factor,
    input int noise,
    output int fields[8]
  );

  int exact_checked = 0;

  task automatic check_exact(input int job, input rbd_est_t value);
    int window[WINDOW_SAMPLES];
    int fields[8];
    int data = 1;
    logic [31:0] base = job_base[job];
    while (64 + data + 2 * ((data + 31) / 32) < job_length[job]) data++;
    for (int n = 0; n < WINDOW_SAMPLES; n++) window[n] = int'(samples[job*WINDOW_SAMPLES+n]);
    void'(rbd_fe_detect_estimate(window, WINDOW_SAMPLES, int'(32'(job_ns[job]) - base), -1, data,
                                 int'(DETECT_FACTOR), job_noise[job], fields));
    exact_checked++;
    if (fields[0] == 0 || value.start_sample - base != 32'(fields[2])
        || int'(value.start_frac) != fields[3] || value.freq != 16'(fields[4])
        || int'(value.phase) != fields[5] || value.end_sample - base != 32'(fields[6]))
      fail($sformatf(
           "job %0d estimate %0d.%0d freq %04h phase %04h end %0d, model %0d %0d.%0d %04h %04h %0d",
           job, value.start_sample - base, value.start_frac, 16'(value.freq), 16'(value.phase),
           value.end_sample - base, fields[0], fields[2], fields[3], 16'(fields[4]), fields[5],
           fields[6]));
  endtask

  task automatic check_estimate(input int job, input rbd_est_t value);
    real start_error;
    real phase_error;
    real freq_error;
    int  cat;
    check_exact(job, value);
    cat = job_category[job];
    start_error = real'(signed'(value.start_sample - job_ns[job])) + real'(value.start_frac) / 256.0
        - real'(job_offset[job]) / 65536.0;
    phase_error = TWO_PI * wrap(real'(value.phase) / 65536.0 - real'(job_phase[job]) / 65536.0);
    freq_error = real'(value.freq) / 65536.0 - real'(job_freq[job]) / 16777216.0;
    if (value.end_sample != value.start_sample + 32'(2 * job_length[job]))
      fail($sformatf("job %0d end sample", job));
    if (value.desc.nominal_start != job_ns[job]) fail($sformatf("job %0d descriptor", job));
    job_end[job]       = value.end_sample;
    job_expect[job][0] = value.freq;
    job_expect[job][1] = 16'({value.start_sample - job_ns[job], value.start_frac});
    estimates[cat]++;
    if (cat == CAT_HIGH) begin
      high_freq_square += freq_error * freq_error;
      if (start_error > HIGH_TIMING || start_error < -HIGH_TIMING
          || phase_error > HIGH_PHASE || phase_error < -HIGH_PHASE
          || freq_error > HIGH_FREQ || freq_error < -HIGH_FREQ)
        fail($sformatf(
             "job %0d at 20 dB: timing %0.4f phase %0.4f freq %0.5f",
             job,
             start_error,
             phase_error,
             freq_error
             ));
    end else if (cat == CAT_LOW) begin
      if (start_error > 1.0 || start_error < -1.0) begin
        outliers++;
        $display("outlier job %0d: timing error %0.3f samples", job, start_error);
      end else begin
        if (phase_error > 0.8 || phase_error < -0.8)
          $display(
              "phase outlier job %0d: phase %0.3f freq %0.5f timing %0.3f",
              job,
              phase_error,
              freq_error,
              start_error
          );
        low_count++;
        timing_sum += start_error;
        timing_square += start_error * start_error;
        phase_sum += phase_error;
        phase_square += phase_error * phase_error;
        freq_square += freq_error * freq_error;
      end
    end
  endtask

  task automatic drop_in_flight();
    claim_kills.delete();
    for (int c = 0; c < NC; c++) begin
      if (car_state[c] != CAR_IDLE) begin
        job_done[car_job[c]]          = 1'b1;
        ctx_busy[job_ctx[car_job[c]]] = 1'b0;
        lost++;
        car_state[c] = CAR_IDLE;
      end
    end
    for (int s = 0; s < RING_LATENCY; s++) ring_valid[s] = 1'b0;
  endtask

  always @(posedge clk) begin
    int job;
    int c;
    clock_count++;
    if (!hit_ready) busy_clocks++;
    idle_clocks++;
    if (idle_clocks > STALL_LIMIT) $fatal(1, "no progress for %0d clocks", STALL_LIMIT);

    if (!rst_n) begin
      est_ready       <= 1'b0;
      metric_ready    <= 1'b0;
      det_claim_ready <= 1'b0;
      est_claim_ready <= 1'b0;
    end else begin
      // Detector misses and estimator claims
      if (det_claim_valid && det_claim_ready) begin
        job = job_of_tag(det_claim.tag);
        if (job < 0 || job_done[job]) fail("detector claim for no live burst");
        else begin
          if (det_claim.outcome != OUT_NO_BURST) fail("unexpected detector claim");
          if (job_category[job] != CAT_KILL) missed[job_category[job]]++;
          finish_job(job);
        end
      end
      if (est_claim_valid && est_claim_ready) begin
        job = job_of_tag(est_claim.tag);
        if (job < 0 || job_done[job] || job_category[job] != CAT_ECC)
          fail("unexpected estimator claim");
        else begin
          if (est_claim.outcome != OUT_MEM_ERROR || est_claim.reason != RSN_RING_ECC)
            fail("estimator claim outcome");
          estimates[CAT_ECC]++;
          claim_kills.push_back(est_claim.tag);
          finish_job(job);
        end
      end

      // One uncorrectable window word for each ECC burst
      if (hit_valid && hit_ready) begin
        fetch_job = job_of_tag(hit.tag);
        if (fetch_job >= 0) begin
          saved_hit[fetch_job] = hit;
          hit_saved[fetch_job] = 1'b1;
        end
      end
      inject_wait  <= store_rd_en && fetch_job >= 0 && job_category[fetch_job] == CAT_ECC;
      inject_error <= inject_wait && !inject_error;

      // Estimates, with their detected broadcast and metrics
      if (kill_valid && est_valid && !est_ready && kill.tag != est.tag) held_kills++;
      if (detected_valid) begin
        job = job_of_tag(detected.tag);
        if (job < 0 || job_killed[job] || job_category[job] == CAT_ECC)
          fail("detected broadcast for no live burst");
        else job_has_est[job] = 1'b1;
      end
      if (est_valid && est_ready) begin
        job = job_of_tag(est.tag);
        if (job < 0 || job_done[job]) fail("estimate for no live burst");
        else if (job_killed[job]) fail($sformatf("estimate after kill for job %0d", job));
        else if (!job_has_est[job]) fail("estimate without its detected broadcast");
        else begin
          check_estimate(job, est);
          main_est[job] = est;
          if (job_metrics[job] == 2) begin
            check_metrics(job);
            finish_job(job);
          end
        end
      end
      if (metric_valid && metric_ready) begin
        job = job_of_tag(metric.tag);
        if (job >= 0 && !job_done[job] && !job_killed[job]) begin
          job_metrics[job]++;
          if (metric.kind != (job_metrics[job] == 1 ? MET_FREQ : MET_TIMING)) fail("metric order");
          if (job_metrics[job] <= 2) job_metric[job][job_metrics[job]-1] = metric.value;
          if (job_metrics[job] == 2 && job_end[job] != 0) begin
            check_metrics(job);
            finish_job(job);
          end
        end
      end
      est_ready       <= $urandom_range(0, 99) < 60;
      metric_ready    <= $urandom_range(0, 99) < 70;
      det_claim_ready <= $urandom_range(0, 99) < 50;
      est_claim_ready <= $urandom_range(0, 99) < 50;

    end
  end

  always @(posedge clk) begin
    int job;
    int c;
    if (!rst_n) begin
      det_ring_rsp_valid <= 1'b0;
      det_ring_req_ready <= 1'b0;
    end else begin
      // Ring model, fixed latency
      det_ring_rsp_valid <= ring_valid[RING_LATENCY-1];
      det_ring_rsp       <= ring_data[RING_LATENCY-1];
      for (int s = RING_LATENCY - 1; s > 0; s--) begin
        ring_valid[s] = ring_valid[s-1];
        ring_data[s]  = ring_data[s-1];
      end
      ring_valid[0] = det_ring_req_valid && det_ring_req_ready;
      if (ring_valid[0]) begin
        int offset;
        job = job_of_tag(det_ring_req.tag);
        if (job < 0) begin
          fail("ring request for no live burst");
          job = 0;
        end
        offset = int'(det_ring_req.word - job_base[job][31:2]);
        if (offset < 0 || offset >= WINDOW_WORDS) fail("ring word out of window");
        ring_data[0].tag    = det_ring_req.tag;
        ring_data[0].status = RING_OK;
        for (int n = 0; n < RING_WORD_SAMPLES; n++)
        ring_data[0].data[n*IQ_W+:IQ_W] = samples[job*WINDOW_SAMPLES+offset*RING_WORD_SAMPLES+n];
      end
      det_ring_req_ready <= $urandom_range(0, 99) < 70;

    end
  end

  always @(posedge clk) begin
    int   job;
    int   c;
    logic killed_now;
    // After the second reset a window is offered in its last clock, so the
    // first clock out of reset carries a request
    if (!rst_n && reset_done) begin
      win_req_valid <= 1'b0;
      kill_valid    <= 1'b0;
    end else begin
      // Window requests
      kill_valid <= 1'b0;
      if (rst_n && win_req_valid && win_req_ready) begin
        car_state[offer_carrier] = CAR_WAIT;
        win_req_valid <= 1'b0;
      end else if (!win_req_valid) begin
        int spare;
        spare = free_ctx();
        for (int k = 0; k < NC; k++) begin
          c = (offer_carrier + 1 + k) % NC;
          if (car_state[c] == CAR_IDLE && queue[c].size() != 0 && spare >= 0
              && (!reset_done || $urandom_range(
                  0, 3
              ) == 0)) begin
            int x;
            job            = queue[c].pop_front();
            x              = spare;
            ctx_busy[x]    = 1'b1;
            ctx_gen[x]     = ctx_gen[x] + 1'b1;
            ctx_job[x]     = job;
            job_ctx[job]   = x;
            car_job[c]     = job;
            car_state[c]   = CAR_OFFER;
            car_kill_at[c] = job_category[job] == CAT_KILL ? $urandom_range(100, 400) : -1;
            car_timer[c]   = 0;
            sample_count[c] <= job_ns[job];
            noise_floor[c]  <= NOISE_W'(job_noise[job]);
            offer_carrier = c;
            win_req_valid              <= 1'b1;
            win_req                    <= '0;
            win_req.tag.ctx            <= CTX_W'(x);
            win_req.tag.gen            <= ctx_gen[x];
            win_req.desc.carrier       <= CARRIER_W'(c);
            win_req.desc.nominal_start <= job_ns[job];
            win_req.desc.burst_len     <= SYMLEN_W'(job_length[job]);
            if (rst_n) reset_done = 1'b1;
            break;
          end
        end
      end

      // Sample counts advance while a window waits, and kills land mid-estimate
      killed_now = 1'b0;
      for (int k = 0; k < NC; k++) begin
        if (car_state[k] == CAR_WAIT || car_state[k] == CAR_SETTLE) begin
          sample_count[k] <= sample_count[k] + 32'($urandom_range(0, 4));
          car_timer[k] = car_timer[k] + 1;
          if (car_state[k] == CAR_WAIT && car_timer[k] == car_kill_at[k]
              && !job_done[car_job[k]]) begin
            kill_valid   <= 1'b1;
            kill.tag.ctx <= CTX_W'(job_ctx[car_job[k]]);
            kill.tag.gen <= ctx_gen[job_ctx[car_job[k]]];
            job_killed[car_job[k]] = 1'b1;
            car_state[k]           = CAR_SETTLE;
            car_timer[k]           = 0;
            killed_now             = 1'b1;
          end else if (car_state[k] == CAR_SETTLE && car_timer[k] == KILL_SETTLE) begin
            finish_job(car_job[k]);
          end
        end
      end
      if (!killed_now && claim_kills.size() != 0) begin
        kill_valid <= 1'b1;
        kill.tag   <= claim_kills.pop_front();
      end else if (!killed_now && est_valid && !est_ready) begin
        // Another unit's claim kills a context this unit has finished with,
        // while an estimate waits. The estimate must stay.
        int x;
        x = $urandom_range(0, 63);
        if (!ctx_busy[x]) begin
          kill_valid   <= 1'b1;
          kill.tag.ctx <= CTX_W'(x);
          kill.tag.gen <= ctx_gen[x];
        end
      end
    end
  end

  // The clock after the second reset ends must carry a window request
  logic in_reset;
  int   releases;

  initial releases = 0;

  always @(posedge clk) begin
    in_reset <= !rst_n;
    if (in_reset && rst_n) begin
      releases++;
      if (releases == 2 && !win_req_valid) fail("no request in the first clock after reset");
    end
  end

  // ==========================================================================
  // Back-to-back bursts
  // ==========================================================================

  // A second estimator takes 16 recorded hits at once, as when every
  // carrier's window completes in the same clock, and must match the
  // estimates of the main run bit for bit
  localparam int BURST_JOBS = 16;
  localparam int BURST_BUDGET = 90;

  rbd_det_hit_t                    saved_hit        [MAX_JOBS];
  logic                            hit_saved        [MAX_JOBS];
  rbd_est_t                        main_est         [MAX_JOBS];
  int                              burst_job        [BURST_JOBS];
  logic                            burst_run;
  int                              burst_sent;
  int                              burst_received;
  int                              burst_fetch;
  int                              burst_first_take;
  int                              burst_done_at    [BURST_JOBS];
  logic                            burst_hit_valid;
  logic                            burst_hit_ready;
  rbd_det_hit_t                    burst_hit;
  logic                            burst_rd_en;
  logic         [STORE_ADDR_W-1:0] burst_rd_addr;
  logic         [ RING_WORD_W-1:0] burst_rd_data;
  logic         [ RING_WORD_W-1:0] burst_rd_wait;
  logic         [ RING_WORD_W-1:0] burst_rd_hold;
  logic                            burst_release_valid;
  logic                            burst_release_bank;
  logic                            burst_est_valid;
  rbd_est_t                        burst_est;
  logic                            burst_detected_valid;
  rbd_detected_t                   burst_detected;
  logic                            burst_metric_valid;
  rbd_metric_t                     burst_metric;
  logic                            burst_claim_valid;
  rbd_claim_t                      burst_claim;

  rbd_preamble_est dut_burst (
      .clk           (clk),
      .rst_n         (rst_n),
      .hit_valid     (burst_hit_valid),
      .hit_ready     (burst_hit_ready),
      .hit           (burst_hit),
      .store_rd_en   (burst_rd_en),
      .store_rd_addr (burst_rd_addr),
      .store_rd_data (burst_rd_data),
      .store_rd_error(1'b0),
      .release_valid (burst_release_valid),
      .release_bank  (burst_release_bank),
      .kill_valid    (1'b0),
      .kill          ('0),
      .est_valid     (burst_est_valid),
      .est_ready     (1'b1),
      .est           (burst_est),
      .detected_valid(burst_detected_valid),
      .detected      (burst_detected),
      .metric_valid  (burst_metric_valid),
      .metric_ready  (1'b1),
      .metric        (burst_metric),
      .claim_valid   (burst_claim_valid),
      .claim_ready   (1'b1),
      .claim         (burst_claim)
  );

  always @(posedge clk) begin
    if (!rst_n || !burst_run) begin
      burst_hit_valid <= 1'b0;
    end else begin
      // Window store model, data three clocks after the read
      burst_rd_data <= burst_rd_hold;
      burst_rd_hold <= burst_rd_wait;
      if (burst_rd_en)
        for (int n = 0; n < RING_WORD_SAMPLES; n++)
        burst_rd_wait[n*IQ_W+:IQ_W] <= samples[burst_job[burst_fetch]*WINDOW_SAMPLES
            + int'(burst_rd_addr[WORD_INDEX_W-1:0])*RING_WORD_SAMPLES+n];

      if (burst_hit_valid && burst_hit_ready) begin
        if (burst_sent == 0) burst_first_take = clock_count;
        burst_fetch = burst_sent;
        burst_sent++;
        burst_hit_valid <= 1'b0;
      end else if (!burst_hit_valid && burst_sent < BURST_JOBS) begin
        burst_hit_valid <= 1'b1;
        burst_hit       <= saved_hit[burst_job[burst_sent]];
      end

      if (burst_est_valid) begin
        if (burst_received >= BURST_JOBS) fail("extra estimate in the burst");
        else begin
          if (burst_est != main_est[burst_job[burst_received]])
            fail($sformatf("burst estimate %0d differs from the main run", burst_received));
          burst_done_at[burst_received] = clock_count;
          burst_received++;
        end
      end
      if (burst_claim_valid) fail("claim in the burst");
    end
  end

  task automatic run_burst();
    int  count;
    real interval;
    count = 0;
    for (int j = 0; j < job_count && count < BURST_JOBS; j++) begin
      if (hit_saved[j] && job_has_est[j] && !job_killed[j]
          && (job_category[j] == CAT_LOW || job_category[j] == CAT_HIGH)) begin
        burst_job[count] = j;
        count++;
      end
    end
    if (count < BURST_JOBS) begin
      fail("too few estimates for the burst");
      return;
    end
    burst_sent     = 0;
    burst_received = 0;
    burst_fetch    = 0;
    @(posedge clk);
    burst_run <= 1'b1;
    while (burst_received < BURST_JOBS && idle_clocks < STALL_LIMIT) begin
      @(posedge clk);
      idle_clocks = 0;
    end
    burst_run <= 1'b0;
    interval = real'(burst_done_at[BURST_JOBS-1] - burst_done_at[0]) / real'(BURST_JOBS - 1);
    $display("");
    $display("16 windows at once: first estimate after %0d clocks, last after %0d clocks",
             burst_done_at[0] - burst_first_take, burst_done_at[BURST_JOBS-1] - burst_first_take);
    $display("sustained %0.1f clocks per burst, budget %0d", interval, BURST_BUDGET);
    if (interval > real'(BURST_BUDGET)) fail("estimator slower than its budget");
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    ctrl               = '0;
    ctrl.detect_factor = DETECT_FACTOR;
    rst_n              = 1'b0;
    for (int c = 0; c < NC; c++) begin
      noise_floor[c]  = '0;
      sample_count[c] = '0;
      car_state[c]    = CAR_IDLE;
    end
    ctx_busy        = '0;
    for (int x = 0; x < 64; x++) ctx_gen[x] = '0;
    for (int s = 0; s < RING_LATENCY; s++) ring_valid[s] = 1'b0;
    inject_error = 1'b0;
    inject_wait  = 1'b0;
    fetch_job    = -1;
    for (int k = 0; k < CATEGORIES; k++) begin
      estimates[k] = 0;
      missed[k]    = 0;
    end
    offer_carrier = 0;
    reset_done    = 1'b1;
    errors        = 0;
    completed     = 0;
    lost          = 0;
    outliers      = 0;
    held_kills    = 0;
    low_count     = 0;
    timing_sum    = 0.0;
    timing_square = 0.0;
    phase_sum     = 0.0;
    phase_square  = 0.0;
    freq_square   = 0.0;
    high_freq_square = 0.0;
    clock_count   = 0;
    busy_clocks   = 0;
    idle_clocks   = 0;
    load_vectors();
    for (int j = 0; j < job_count; j++) begin
      job_done[j]    = 1'b0;
      job_killed[j]  = 1'b0;
      job_has_est[j] = 1'b0;
      job_end[j]     = '0;
      job_metrics[j] = 0;
      hit_saved[j]   = 1'b0;
    end
    burst_run = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // Reset again while bursts are in flight
    wait (completed >= RESET_AFTER);
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    drop_in_flight();
    reset_done = 1'b0;
    @(posedge clk);
    rst_n <= 1'b1;
    repeat (STORE_DEPTH + 8) @(posedge clk);
    if (!sweep_done) fail("window store sweep not done after reset");
    if (releases != 2) fail("reset sequence not seen");

    wait (completed + lost == job_count);
    repeat (20) @(posedge clk);
    run_burst();
    report();
    $finish;
  end

  task automatic report();
    real timing_mean;
    real timing_var;
    real phase_mean;
    real phase_var;
    timing_mean = timing_sum / real'(low_count);
    timing_var  = timing_square / real'(low_count) - timing_mean * timing_mean;
    phase_mean  = phase_sum / real'(low_count);
    phase_var   = phase_square / real'(low_count) - phase_mean * phase_mean;
    $display("");
    $display("%0d estimates compared with the fixed-point model", exact_checked);
    $display("Es/N0 -0.5 dB, %0d estimates, %0d missed, %0d timing outliers over 1 sample",
             low_count, missed[CAT_LOW], outliers);
    $display("");
    $display("quantity          mean        variance    MCRB        2 x MCRB    ratio");
    $display("timing (samp^2)   %9.5f   %9.6f   %9.6f   %9.6f   %5.2f", timing_mean, timing_var,
             timing_bound, 2.0 * timing_bound, timing_var / timing_bound);
    $display("phase (rad^2)     %9.5f   %9.6f   %9.6f   %9.6f   %5.2f", phase_mean, phase_var,
             phase_bound, 2.0 * phase_bound, phase_var / phase_bound);
    $display("frequency rms error %0.6f turns per symbol", $sqrt(freq_square / real'(low_count)));
    $display("frequency rms error at 20 dB %0.6f turns per symbol",
             $sqrt(high_freq_square / real'(estimates[CAT_HIGH])));
    $display("");
    $display("20 dB estimates %0d, missed %0d, bursts lost to the reset %0d, clocks %0d",
             estimates[CAT_HIGH], missed[CAT_HIGH], lost, clock_count);
    $display("window fetch holds the detector %0.1f clocks per estimate",
             real'(busy_clocks) / real'(estimates[CAT_LOW] + estimates[CAT_HIGH]));
    if (timing_var > 2.0 * timing_bound) fail("timing variance over twice the bound");
    if (phase_var > 2.0 * phase_bound) fail("phase variance over twice the bound");
    if (missed[CAT_HIGH] != 0) fail("burst missed at 20 dB");
    if (estimates[CAT_ECC] == 0) fail("no window store error was reported");
    $display("window store errors claimed %0d", estimates[CAT_ECC]);
    $display("estimates held through a kill of another context %0d", held_kills);
    if (held_kills == 0) fail("no kill landed while an estimate waited");
    if (low_count < 1000) fail("too few estimates at -0.5 dB");
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED with %0d errors", errors);
  endtask

endmodule
