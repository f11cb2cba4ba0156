// ============================================================================
// tb_ldpc_decoder.sv : decoder testbench against the C reference model
// ============================================================================

module tb_ldpc_decoder;

  import rbd_pkg::*;

  localparam int MAX_JOBS = 112;
  localparam int NCB_MAX = 8000;
  localparam int K_MAX = 1552;
  localparam int POOL_LATENCY = 3;
  localparam int WATCHDOG = 150000;
  localparam int PHASES = 17;
  localparam int ERASED_PHASE = 14;
  localparam int APP_WORDS = 10;
  localparam int APP_CODE_W = 39;
  localparam int RESET_PHASE = 6;

  import "DPI-C" function int rbd_model_ldpc_load_table(input string path);
  import "DPI-C" function int rbd_model_ldpc_decode(
    input  int           zc,
    input  int           k_prime,
    input  int           e,
    input  int           rows,
    input  int           norm_factor,
    input  int           iter_cap,
    input  byte          cb_llr     [NCB_MAX],
    output byte unsigned bits       [  K_MAX],
    output int           iterations,
    output int           converged
  );
  import "DPI-C" function int rbd_model_ldpc_zero_apps();

  // ==========================================================================
  // Clock, reset, watchdog
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  int   cycle = 0;
  int   errors = 0;

  always #5 clk = !clk;

  // Reset takes effect at once, before the first clock edge
  initial #1 rst_n = 1'b0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("watchdog expired at cycle %0d", cycle);
      $display("dispatch valid %0b ready %0b group_free %b loader idle %0b output idle %0b",
               dispatch_valid, dispatch_ready, group_free, dut.loader_idle, dut.output_idle);
      for (int index = 0; index < 8; index++) begin
        $display("record %0d phase %0d members %b slots %b claim %0b", index,
                 dut.records[index].phase, dut.records[index].members, dut.records[index].slots,
                 dut.records[index].claim_pending);
      end
      $fatal(1, "TEST FAILED");
    end
  end

  task automatic fail(input string message);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, message);
    if (errors > 20) $fatal(1, "TEST FAILED");
  endtask

  // ==========================================================================
  // Device under test
  // ==========================================================================

  rbd_ctrl_t               ctrl;
  logic                    dispatch_valid;
  logic                    dispatch_ready;
  rbd_dispatch_t           dispatch;
  logic              [3:0] group_free;
  logic                    job_done_valid;
  rbd_job_done_t           job_done;
  logic                    load_req_valid;
  logic                    load_req_ready;
  rbd_llr_load_req_t       load_req;
  logic                    load_rsp_valid;
  rbd_llr_load_rsp_t       load_rsp;
  logic                    region_release_valid;
  logic                    region_release_ready;
  rbd_region_t             region_release;
  logic                    dec_valid;
  logic                    dec_ready;
  rbd_dec_beat_t           dec;
  logic                    metric_valid;
  logic                    metric_ready;
  rbd_metric_t             metric;
  logic                    claim_valid;
  logic                    claim_ready;
  rbd_claim_t              claim;
  logic                    mem_event_valid;
  logic                    mem_event_ready;
  rbd_mem_event_t          mem_event;
  logic [MEM_LOST_W-1:0]   mem_event_lost;
  logic                    kill_valid;
  rbd_kill_t               kill;
  logic                    sweep_done;

  rbd_ldpc_decoder dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctrl                (ctrl),
      .dispatch_valid      (dispatch_valid),
      .dispatch_ready      (dispatch_ready),
      .dispatch            (dispatch),
      .group_free          (group_free),
      .job_done_valid      (job_done_valid),
      .job_done            (job_done),
      .load_req_valid      (load_req_valid),
      .load_req_ready      (load_req_ready),
      .load_req            (load_req),
      .load_rsp_valid      (load_rsp_valid),
      .load_rsp            (load_rsp),
      .region_release_valid(region_release_valid),
      .region_release_ready(region_release_ready),
      .region_release      (region_release),
      .dec_valid           (dec_valid),
      .dec_ready           (dec_ready),
      .dec                 (dec),
      .metric_valid        (metric_valid),
      .metric_ready        (metric_ready),
      .metric              (metric),
      .claim_valid         (claim_valid),
      .claim_ready         (claim_ready),
      .claim               (claim),
      .mem_event_valid     (mem_event_valid),
      .mem_event_ready     (mem_event_ready),
      .mem_event           (mem_event),
      .mem_event_lost      (mem_event_lost),
      .kill_valid          (kill_valid),
      .kill                (kill),
      .sweep_done          (sweep_done)
  );

  // ==========================================================================
  // Jobs
  // ==========================================================================

  int           jobs;
  int           job_phase        [MAX_JOBS];
  int           job_zc           [MAX_JOBS];
  int           job_zc_index     [MAX_JOBS];
  int           job_k_prime      [MAX_JOBS];
  int           job_k            [MAX_JOBS];
  int           job_filler       [MAX_JOBS];
  int           job_ncb          [MAX_JOBS];
  int           job_e            [MAX_JOBS];
  int           job_rows         [MAX_JOBS];
  int           job_iter_cap     [MAX_JOBS];
  int           job_norm         [MAX_JOBS];
  int           job_cap_reason   [MAX_JOBS];
  int           job_group        [MAX_JOBS];
  int           job_noisy        [MAX_JOBS];
  int           job_error_row    [MAX_JOBS];
  int           job_kill_delay   [MAX_JOBS];
  string        job_label        [MAX_JOBS];
  byte          job_llr          [MAX_JOBS] [NCB_MAX];
  byte unsigned job_bits         [MAX_JOBS] [  K_MAX];

  // Expected results and progress
  byte unsigned expect_bits      [MAX_JOBS] [  K_MAX];
  int           expect_iterations[MAX_JOBS];
  int           expect_converged [MAX_JOBS];
  bit           dispatched       [MAX_JOBS];
  bit           finished         [MAX_JOBS];
  bit           abandoned        [MAX_JOBS];
  bit           killed           [MAX_JOBS];
  bit           released         [MAX_JOBS];
  bit           claimed          [MAX_JOBS];
  bit           decoder_ecc      [MAX_JOBS];
  bit           output_ecc       [MAX_JOBS];
  bit           ecc_injected;
  bit           single_injected;
  bit           hold_events;
  int           events_raised;
  int           events_logged;
  int           events_lost;
  int           corrected_logged;
  bit           ecc_job          [MAX_JOBS];
  bit           pair_injected;
  logic   [3:0] pair_event_groups;
  bit           metric_seen      [MAX_JOBS];
  int           beats_seen       [MAX_JOBS];
  int           dispatch_cycle   [MAX_JOBS];
  int           done_cycle       [MAX_JOBS];
  int           decode_start     [MAX_JOBS];
  int           decode_cycles    [MAX_JOBS];
  int           decode_iterations[MAX_JOBS];
  byte unsigned got_bits         [MAX_JOBS] [  K_MAX];

  task automatic read_jobs(input string dir);
    int    handle;
    int    count;
    int    value;
    string name;
    handle = $fopen({dir, "/jobs.txt"}, "r");
    if (handle == 0) $fatal(1, "cannot open jobs.txt in %s", dir);
    jobs = 0;
    while (!$feof(
        handle
    ) && jobs < MAX_JOBS) begin
      count = $fscanf(
          handle,
          "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %s\n",
          job_phase[jobs],
          job_zc[jobs],
          job_zc_index[jobs],
          job_k_prime[jobs],
          job_k[jobs],
          job_filler[jobs],
          job_ncb[jobs],
          job_e[jobs],
          job_rows[jobs],
          job_iter_cap[jobs],
          job_norm[jobs],
          job_cap_reason[jobs],
          job_group[jobs],
          job_noisy[jobs],
          job_error_row[jobs],
          job_kill_delay[jobs],
          name
      );
      if (count != 17) break;
      job_label[jobs]   = name;
      decoder_ecc[jobs] = name == "decoder-ecc" || name == "check-ecc" || name == "pair-ecc";
      output_ecc[jobs]  = name == "output-ecc";
      jobs++;
    end
    $fclose(handle);
    for (int job = 0; job < jobs; job++) begin
      handle = $fopen($sformatf("%s/job%0d.llr", dir, job), "r");
      for (int position = 0; position < job_ncb[job]; position++) begin
        void'($fscanf(handle, "%d\n", value));
        job_llr[job][position] = byte'(value);
      end
      $fclose(handle);
      handle = $fopen($sformatf("%s/job%0d.bits", dir, job), "r");
      for (int index = 0; index < job_k_prime[job]; index++) begin
        void'($fscanf(handle, "%d\n", value));
        job_bits[job][index] = byte'(value);
      end
      $fclose(handle);
    end
  endtask

  function automatic rbd_tag_t tag_of(input int job);
    return '{ctx: CTX_W'(job % 64), gen: GEN_W'(job / 64)};
  endfunction

  function automatic int job_of(input rbd_tag_t tag);
    return int'(tag.gen) * 64 + int'(tag.ctx);
  endfunction

  function automatic logic [3:0] members_of(input int job);
    if (job_zc[job] > 80) return 4'b1111;
    if (job_zc[job] > 40) return (job_group[job] >= 2) ? 4'b1100 : 4'b0011;
    return 4'b0001 << job_group[job];
  endfunction

  function automatic int region_of(input int job);
    return job % 32;
  endfunction

  // ==========================================================================
  // Ready backpressure
  // ==========================================================================

  always @(posedge clk) begin
    load_req_ready       <= ($urandom_range(0, 99) < 80);
    region_release_ready <= ($urandom_range(0, 99) < 50);
    dec_ready            <= ($urandom_range(0, 99) < 70);
    metric_ready         <= ($urandom_range(0, 99) < 60);
    claim_ready          <= ($urandom_range(0, 99) < 50);
    mem_event_ready      <= !hold_events && ($urandom_range(0, 99) < 50);
  end

  // ==========================================================================
  // LLR pool model
  // ==========================================================================

  int                region_job[          32];
  logic              pool_valid[POOL_LATENCY];
  rbd_llr_load_req_t pool_req  [POOL_LATENCY];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < POOL_LATENCY; stage++) pool_valid[stage] <= 1'b0;
    end else begin
      pool_valid[0] <= load_req_valid && load_req_ready;
      pool_req[0]   <= load_req;
      for (int stage = 1; stage < POOL_LATENCY; stage++) begin
        pool_valid[stage] <= pool_valid[stage-1];
        pool_req[stage]   <= pool_req[stage-1];
      end
    end
  end

  always_comb begin
    int job;
    int position;
    job            = region_job[pool_req[POOL_LATENCY-1].region];
    load_rsp_valid = pool_valid[POOL_LATENCY-1];
    load_rsp.tag   = pool_req[POOL_LATENCY-1].tag;
    load_rsp.error = job_error_row[job] == int'(pool_req[POOL_LATENCY-1].row);
    for (int index = 0; index < LOAD_LLRS; index++) begin
      position = int'(pool_req[POOL_LATENCY-1].row) * LOAD_LLRS + index;
      load_rsp.llr[index] = (position < job_ncb[job]) ? CH_LLR_W'(job_llr[job][position]) :
          CH_LLR_W'(position * 7);
    end
  end

  always @(posedge clk) begin
    if (rst_n && load_req_valid && load_req_ready) begin
      if (job_of(load_req.tag) != region_job[load_req.region]) begin
        fail($sformatf("load request for region %0d with a foreign tag", load_req.region));
      end
    end
  end

  // ==========================================================================
  // Result monitors
  // ==========================================================================

  always @(posedge clk) begin
    int job;
    if (rst_n && dec_valid && dec_ready) begin
      job = job_of(dec.tag);
      if (!dispatched[job] || finished[job]) fail($sformatf("beat for idle job %0d", job));
      if (dec.first != (beats_seen[job] == 0)) fail($sformatf("job %0d first flag", job));
      if (int'(dec.k_prime) != job_k_prime[job]) fail($sformatf("job %0d k_prime", job));
      if (int'(dec.iterations) != expect_iterations[job]) begin
        fail($sformatf(
             "job %0d %s: %0d iterations, model %0d",
             job,
             job_label[job],
             dec.iterations,
             expect_iterations[job]
             ));
      end
      if (int'(dec.converged) != expect_converged[job]) begin
        fail($sformatf("job %0d converged %0d, model %0d", job, dec.converged, expect_converged[job]
             ));
      end
      if (dec.reason != (expect_converged[job] != 0 ? RSN_NONE :
                         rbd_reason_e'(job_cap_reason[job]))) begin
        fail($sformatf("job %0d reason %0d", job, dec.reason));
      end
      for (int bit_index = 0; bit_index < OUT_W; bit_index++) begin
        int index;
        index = beats_seen[job] * OUT_W + bit_index;
        if (index < job_k_prime[job]) got_bits[job][index] = dec.data[OUT_W-1-bit_index];
        else if (dec.data[OUT_W-1-bit_index]) fail($sformatf("job %0d pad bit set", job));
      end
      beats_seen[job]++;
      if (dec.last != (beats_seen[job] * OUT_W >= job_k_prime[job])) begin
        fail($sformatf("job %0d last flag on beat %0d", job, beats_seen[job]));
      end
      if (dec.last) check_bits(job);
    end
  end

  task automatic check_bits(input int job);
    int model_errors;
    int encoder_errors;
    model_errors   = 0;
    encoder_errors = 0;
    for (int index = 0; index < job_k_prime[job]; index++) begin
      if (got_bits[job][index] != expect_bits[job][index]) model_errors++;
      if (got_bits[job][index] != job_bits[job][index]) encoder_errors++;
    end
    if (model_errors != 0) begin
      fail($sformatf(
           "job %0d %s: %0d hard decisions differ from the model", job, job_label[job], model_errors
           ));
    end
    if (!job_noisy[job] && encoder_errors != 0) begin
      fail($sformatf("job %0d clean block: %0d bits differ from the encoder", job, encoder_errors));
    end
    if (job_label[job] == "zero-app" && encoder_errors != 0) begin
      fail($sformatf("job %0d zero-app: %0d bits differ from the encoder", job, encoder_errors));
    end
  endtask

  always @(posedge clk) begin
    int job;
    if (rst_n && metric_valid && metric_ready) begin
      job = job_of(metric.tag);
      if (metric.kind != MET_ITERATIONS || int'(metric.value) != expect_iterations[job]) begin
        fail($sformatf("job %0d metric %0d value %0d", job, metric.kind, metric.value));
      end
      if (metric_seen[job]) fail($sformatf("job %0d second metric", job));
      metric_seen[job] = 1'b1;
    end
    if (rst_n && region_release_valid && region_release_ready) begin
      job = job_of(region_release.tag);
      if (region_release.pool != POOL_LLR || int'(region_release.region) != region_of(job)) begin
        fail($sformatf("job %0d released the wrong region", job));
      end
      if (released[job]) fail($sformatf("job %0d released twice", job));
      released[job] = 1'b1;
    end
    if (rst_n && claim_valid && claim_ready) begin
      job = job_of(claim.tag);
      if (claim.outcome != OUT_MEM_ERROR ||
          !(claim.reason == RSN_LLR_ECC && job_error_row[job] >= 0 ||
            claim.reason == RSN_DECODER_ECC && (decoder_ecc[job] || output_ecc[job]))) begin
        fail($sformatf("unexpected claim for job %0d reason %0d", job, claim.reason));
      end
      claimed[job] = 1'b1;
    end
    if (rst_n && mem_event_valid && mem_event_ready) begin
      if (mem_event.mem != MEM_DECODER ||
          !(ecc_injected && mem_event.uncorrectable ||
            single_injected && !mem_event.uncorrectable)) begin
        fail("memory event without an injected error");
      end
      if (!mem_event.uncorrectable) corrected_logged++;
      // The event names the job whose memory read found the error
      if (job_of(mem_event.tag) >= jobs || !ecc_job[job_of(mem_event.tag)]) begin
        fail($sformatf("memory event with tag %0d:%0d, no error injected in that job",
                       mem_event.tag.ctx, mem_event.tag.gen));
      end
      if (pair_injected) pair_event_groups[mem_event.address[3:2]] = 1'b1;
      bad_word_groups_seen[mem_event.address[3:2]] = 1'b1;
    end
    if (rst_n && job_done_valid) begin
      job = job_of(job_done.tag);
      if (!dispatched[job] || finished[job]) fail($sformatf("job_done for idle job %0d", job));
      finished[job]   = 1'b1;
      done_cycle[job] = cycle;
      $display("%8d done job %0d iterations %0d model %0d converged %0d", cycle, job,
               job_done.iterations, expect_iterations[job], expect_converged[job]);
      check_done(job);
    end
  end

  // Every event a group raises, merged ones included, is logged or counted
  // as lost. Reset discards what is in flight.
  always @(posedge clk) begin
    if (!rst_n) begin
      events_raised = 0;
      events_logged = 0;
      events_lost   = 0;
    end else begin
      for (int group = 0; group < 4; group++) begin
        if (dut.event_valid[group]) events_raised += 1 + int'(dut.event_merged[group]);
      end
      if (mem_event_valid && mem_event_ready) events_logged++;
      events_lost += int'(mem_event_lost);
    end
  end

  // A check message row is read once in each iteration after the one that
  // wrote it, so its reads never outnumber its writes. A read at any other
  // column returns data that is never used and costs SRAM read power.
  longint check_reads [4];
  longint check_writes[4];

  for (genvar group = 0; group < 4; group++) begin : g_check_count
    initial begin
      check_reads[group]  = 0;
      check_writes[group] = 0;
    end

    always @(posedge clk) begin
      if (dut.g_group[group].u_group.u_check_ram.rd_en) check_reads[group]++;
      if (dut.g_group[group].u_group.u_check_ram.wr_en) check_writes[group]++;
    end
  end

  task automatic check_message_reads();
    for (int group = 0; group < 4; group++) begin
      $display("lane group %0d check messages: %0d reads, %0d writes", group, check_reads[group],
               check_writes[group]);
      if (check_reads[group] == 0 || check_reads[group] > check_writes[group]) begin
        fail($sformatf("lane group %0d read its check messages %0d times for %0d writes", group,
                       check_reads[group], check_writes[group]));
      end
    end
  endtask

  task automatic check_event_count();
    if (events_raised != events_logged + events_lost) begin
      fail($sformatf("%0d events raised since reset, %0d logged and %0d lost", events_raised,
                     events_logged, events_lost));
    end
    $display("%0d memory events raised since reset, %0d logged, %0d lost", events_raised,
             events_logged, events_lost);
  endtask

  task automatic check_done(input int job);
    bit emits;
    emits = !killed[job] && job_error_row[job] < 0 && !decoder_ecc[job];
    if (emits) begin
      if (beats_seen[job] * OUT_W < job_k_prime[job]) begin
        fail($sformatf("job %0d ended after %0d beats", job, beats_seen[job]));
      end
      if (!metric_seen[job]) fail($sformatf("job %0d ended without a metric", job));
      if (int'(job_done.iterations) != expect_iterations[job]) begin
        fail($sformatf("job %0d job_done iterations %0d", job, job_done.iterations));
      end
    end else if (!killed[job] && beats_seen[job] != 0) begin
      fail($sformatf("job %0d with a memory error sent beats", job));
    end
    if ((job_label[job] == "kill-output" || job_label[job] == "kill-start") &&
        beats_seen[job] != 0) begin
      fail($sformatf("job %0d killed at its output start sent %0d beats", job, beats_seen[job]));
    end
    if (int'(job_done.carrier) != job % 16) fail($sformatf("job %0d carrier", job));
  endtask

  // Decode time per job, taken from the layer controllers
  always @(posedge clk) begin
    if (rst_n) begin
      for (int leader = 0; leader < 4; leader++) begin
        if (dut.ctrl_start[leader]) begin
          decode_start[job_of(dut.launch_job.dispatch.job.tag)] = cycle;
        end
        if (dut.ctrl_done[leader]) begin
          int job;
          job                    = job_of(dut.records[dut.run_record[leader]].dispatch.job.tag);
          decode_cycles[job]     = cycle - decode_start[job];
          decode_iterations[job] = int'(dut.ctrl_iterations[leader]);
        end
      end
    end
  end

  // ==========================================================================
  // Dispatch
  // ==========================================================================

  task automatic dispatch_job(input int job, input bit wait_free);
    int model_status;
    int iterations;
    int converged;
    int zero_apps;
    while (wait_free && !(&(group_free | ~members_of(job)))) @(posedge clk);
    region_job[region_of(job)] = job;
    model_status = rbd_model_ldpc_decode(
        job_zc[job],
        job_k_prime[job],
        job_e[job],
        job_rows[job],
        job_norm[job],
        job_iter_cap[job],
        job_llr[job],
        expect_bits[job],
        iterations,
        converged
    );
    if (model_status != 0) fail($sformatf("model refused job %0d", job));

    // Targets of their own, so that the model cannot agree with a wrong design
    if (!job_noisy[job] && converged == 0) begin
      fail($sformatf("job %0d %s: clean block not converged in the model", job, job_label[job]));
    end
    if ((job_label[job] == "erased" || job_label[job] == "sparse" ||
         job_label[job] == "two-zero") &&
        (converged != 0 || iterations != job_iter_cap[job])) begin
      fail($sformatf("job %0d %s: block converged in the model after %0d iterations", job,
                     job_label[job], iterations));
    end
    if (job_label[job] == "zero-app") begin
      zero_apps = rbd_model_ldpc_zero_apps();
      if (converged == 0 || zero_apps < 1) begin
        fail($sformatf("job %0d zero-app: model converged %0d in %0d iterations, %0d zero APPs",
                       job, converged, iterations, zero_apps));
      end
    end
    expect_iterations[job] = iterations;
    expect_converged[job]  = converged;
    ctrl.norm_factor <= 3'(job_norm[job] % 8);
    dispatch_valid <= 1'b1;
    dispatch.job.tag <= tag_of(job);
    dispatch.job.carrier <= CARRIER_W'(job % 16);
    dispatch.job.region <= LREGION_W'(region_of(job));
    dispatch.job.code <= '{
        zc_index: ZC_INDEX_W'(job_zc_index[job]),
        zc: ZC_W'(job_zc[job]),
        kb: KB_W'(0),
        k_prime: KBITS_W'(job_k_prime[job]),
        k: KBITS_W'(job_k[job]),
        filler: KBITS_W'(job_filler[job]),
        ncb: NCB_W'(job_ncb[job]),
        e: E_W'(job_e[job]),
        rows: ROWS_W'(job_rows[job])
    };
    dispatch.iter_cap <= ITER_W'(job_iter_cap[job]);
    dispatch.cap_reason <= rbd_reason_e'(job_cap_reason[job]);
    dispatch.group <= 2'(job_group[job]);
    @(posedge clk);
    while (!(dispatch_valid && dispatch_ready)) @(posedge clk);
    dispatched[job]     = 1'b1;
    dispatch_cycle[job] = cycle;
    $display("%8d dispatch job %0d %s Zc %0d rows %0d group %0d", cycle, job, job_label[job],
             job_zc[job], job_rows[job], job_group[job]);
    dispatch_valid <= 1'b0;
    @(posedge clk);
  endtask

  // Two bits of an APP word are flipped in the job's own buffer in a clock
  // that reads the word from the RAM, so the read finds an uncorrectable error
  function automatic bit reading_from_ram();
    int column;
    column = int'(dut.g_group[1].u_group.bundle.read.column);
    return dut.g_group[1].u_group.bundle.read.valid &&
        !(dut.g_group[1].u_group.w0.valid && int'(dut.g_group[1].u_group.w0.column) == column) &&
        !(dut.g_group[1].u_group.w1.valid && int'(dut.g_group[1].u_group.w1.column) == column) &&
        !(dut.g_group[1].u_group.w2.valid && int'(dut.g_group[1].u_group.w2.column) == column) &&
        !(dut.g_group[1].u_group.w3.valid && int'(dut.g_group[1].u_group.w3.column) == column);
  endfunction

  task automatic corrupt_later(input int job);
    fork
      begin
        int column;
        while (!(dut.assigned[1] && job_of(
            dut.records[dut.run_record[1]].dispatch.job.tag
        ) == job && dut.records[dut.run_record[1]].phase == 3'd3)) begin
          @(posedge clk);
        end
        // Columns shared by neighbouring layers are mostly read through the
        // write-back forwarding, so the flip waits for a read from the RAM
        repeat (20) @(posedge clk);
        do @(negedge clk);
        while (!reading_from_ram() ||
               job_of(dut.records[dut.run_record[1]].dispatch.job.tag) != job);
        column       = int'(dut.g_group[1].u_group.bundle.read.column);
        ecc_injected = 1'b1;
        ecc_job[job] = 1'b1;
        if (dut.place[1].slot == 1'b0) begin
          dut.g_group[1].u_group.g_app[0].u_ram.g_flops.memory[column][1:0] ^= 2'b11;
        end else begin
          dut.g_group[1].u_group.g_app[1].u_ram.g_flops.memory[column][1:0] ^= 2'b11;
        end
      end
    join_none
  endtask

  // One bit of an APP word of group 0 is flipped in a clock that reads it from
  // the RAM, optionally with the check message row that the read opens
  task automatic flip_group0(input int job, input bit with_check);
    int column;
    do @(negedge clk);
    while (!(dut.g_group[0].u_group.bundle.read.valid &&
             (!with_check || dut.g_group[0].u_group.bundle.read.first &&
              !dut.g_group[0].u_group.bundle.read.fresh)) ||
           dut.g_group[0].u_group.w0.valid &&
               dut.g_group[0].u_group.w0.column == dut.g_group[0].u_group.bundle.read.column ||
           dut.g_group[0].u_group.w1.valid &&
               dut.g_group[0].u_group.w1.column == dut.g_group[0].u_group.bundle.read.column ||
           dut.g_group[0].u_group.w2.valid &&
               dut.g_group[0].u_group.w2.column == dut.g_group[0].u_group.bundle.read.column ||
           dut.g_group[0].u_group.w3.valid &&
               dut.g_group[0].u_group.w3.column == dut.g_group[0].u_group.bundle.read.column ||
           job_of(dut.records[dut.run_record[0]].dispatch.job.tag) != job);
    column = int'(dut.g_group[0].u_group.bundle.read.column);
    if (dut.place[0].slot == 1'b0) begin
      dut.g_group[0].u_group.g_app[0].u_ram.g_flops.memory[column][0] ^= 1'b1;
    end else begin
      dut.g_group[0].u_group.g_app[1].u_ram.g_flops.memory[column][0] ^= 1'b1;
    end
    if (with_check) begin
      dut.g_group[0].u_group.u_check_ram.g_flops.memory[dut.g_group[0].u_group.bundle.read.row][0]
          ^= 1'b1;
    end
    repeat (8) @(posedge clk);
  endtask

  // With the event queue stalled, the output register and the group's own
  // register take two corrected events. A read that finds errors in both
  // its APP word and its check row then loses two, and one more read one.
  task automatic lost_events_later(input int job);
    fork
      begin
        int lost;
        int logged;
        int corrected;
        while (!(dut.assigned[0] && job_of(
            dut.records[dut.run_record[0]].dispatch.job.tag
        ) == job && dut.records[dut.run_record[0]].phase == 3'd3)) begin
          @(posedge clk);
        end
        hold_events     = 1'b1;
        single_injected = 1'b1;
        ecc_job[job]    = 1'b1;
        repeat (4) @(posedge clk);
        lost      = events_lost;
        logged    = events_logged;
        corrected = corrected_logged;
        flip_group0(job, 1'b0);
        flip_group0(job, 1'b0);
        flip_group0(job, 1'b1);
        flip_group0(job, 1'b0);
        if (events_lost - lost != 3) begin
          fail($sformatf("%0d events counted as lost, expected 3", events_lost - lost));
        end
        if (events_logged != logged) fail("event taken while the queue was stalled");
        hold_events = 1'b0;
        repeat (40) @(posedge clk);
        if (corrected_logged - corrected != 2) begin
          fail($sformatf("%0d corrected events logged, expected 2", corrected_logged - corrected));
        end
      end
    join_none
  endtask

  // A check message row is corrupted in the clock that reads it
  task automatic corrupt_check_later(input int job);
    fork
      begin
        int row;
        while (!(dut.assigned[3] && job_of(
            dut.records[dut.run_record[3]].dispatch.job.tag
        ) == job && dut.records[dut.run_record[3]].phase == 3'd3)) begin
          @(posedge clk);
        end
        do @(negedge clk);
        while (!(dut.g_group[3].u_group.bundle.read.valid &&
                 dut.g_group[3].u_group.bundle.read.first &&
                 !dut.g_group[3].u_group.bundle.read.fresh) ||
               job_of(dut.records[dut.run_record[3]].dispatch.job.tag) != job);
        row          = int'(dut.g_group[3].u_group.bundle.read.row);
        ecc_injected = 1'b1;
        ecc_job[job] = 1'b1;
        dut.g_group[3].u_group.u_check_ram.g_flops.memory[row][1:0] ^= 2'b11;
      end
    join_none
  endtask

  // Column 0 is corrupted once the decode has ended, so only the hard
  // decision read of the output finds it. The beats still go out.
  task automatic corrupt_output_later(input int job);
    fork
      begin
        do @(negedge clk);
        while (!(dut.ctrl_done[2] &&
                 job_of(dut.records[dut.run_record[2]].dispatch.job.tag) == job));
        ecc_injected = 1'b1;
        ecc_job[job] = 1'b1;
        if (dut.place[2].slot == 1'b0) begin
          dut.g_group[2].u_group.g_app[0].u_ram.g_flops.memory[0][1:0] ^= 2'b11;
        end else begin
          dut.g_group[2].u_group.g_app[1].u_ram.g_flops.memory[0][1:0] ^= 2'b11;
        end
      end
    join_none
  endtask

  // The same word is corrupted in both groups of a pair, so both report an
  // uncorrectable error in the same clock and both events must reach the log
  function automatic bit pair_reading_from_ram();
    int column;
    column = int'(dut.g_group[2].u_group.bundle.read.column);
    return dut.g_group[2].u_group.bundle.read.valid &&
        !(dut.g_group[2].u_group.w0.valid && int'(dut.g_group[2].u_group.w0.column) == column) &&
        !(dut.g_group[2].u_group.w1.valid && int'(dut.g_group[2].u_group.w1.column) == column) &&
        !(dut.g_group[2].u_group.w2.valid && int'(dut.g_group[2].u_group.w2.column) == column) &&
        !(dut.g_group[2].u_group.w3.valid && int'(dut.g_group[2].u_group.w3.column) == column);
  endfunction

  task automatic corrupt_pair_later(input int job);
    fork
      begin
        int column;
        while (!(dut.assigned[2] && job_of(
            dut.records[dut.run_record[2]].dispatch.job.tag
        ) == job && dut.records[dut.run_record[2]].phase == 3'd3)) begin
          @(posedge clk);
        end
        repeat (20) @(posedge clk);
        do @(negedge clk);
        while (!pair_reading_from_ram() ||
               job_of(dut.records[dut.run_record[2]].dispatch.job.tag) != job);
        column            = int'(dut.g_group[2].u_group.bundle.read.column);
        ecc_injected      = 1'b1;
        ecc_job[job]      = 1'b1;
        pair_injected     = 1'b1;
        pair_event_groups = '0;
        if (dut.place[2].slot == 1'b0) begin
          dut.g_group[2].u_group.g_app[0].u_ram.g_flops.memory[column][1:0] ^= 2'b11;
        end else begin
          dut.g_group[2].u_group.g_app[1].u_ram.g_flops.memory[column][1:0] ^= 2'b11;
        end
        if (dut.place[3].slot == 1'b0) begin
          dut.g_group[3].u_group.g_app[0].u_ram.g_flops.memory[column][1:0] ^= 2'b11;
        end else begin
          dut.g_group[3].u_group.g_app[1].u_ram.g_flops.memory[column][1:0] ^= 2'b11;
        end
        repeat (50) @(posedge clk);
        if (pair_event_groups[3:2] != 2'b11) begin
          fail($sformatf("pair error logged for groups %b, expected both", pair_event_groups));
        end
        pair_injected = 1'b0;
      end
    join_none
  endtask

  // Several APP words of one column read are given a corrected error each,
  // in every group of a mask in the same clock. Each group must log one event
  // for its read and count the others of that read as lost.
  int                  bad_word_count;
  logic [APP_WORDS-1:0] bad_word_mask;
  int                  bad_word_job;
  logic [3:0]          bad_word_armed;
  int                  bad_word_cycle       [4];
  logic [3:0]          bad_word_groups_seen;
  int                  bad_word_checks      [MAX_JOBS];

  function automatic logic [APP_WORDS-1:0] spread_words(input int count);
    case (count)
      2:       return 10'b00_0100_0010;
      4:       return 10'b10_0010_1001;
      default: return 10'b00_0000_0001;
    endcase
  endfunction

  for (genvar g = 0; g < 4; g++) begin : g_inject
    function automatic bit reading_app();
      int column;
      column = int'(dut.g_group[g].u_group.bundle.read.column);
      return dut.g_group[g].u_group.bundle.read.valid &&
          !(dut.g_group[g].u_group.w0.valid && int'(dut.g_group[g].u_group.w0.column) == column) &&
          !(dut.g_group[g].u_group.w1.valid && int'(dut.g_group[g].u_group.w1.column) == column) &&
          !(dut.g_group[g].u_group.w2.valid && int'(dut.g_group[g].u_group.w2.column) == column) &&
          !(dut.g_group[g].u_group.w3.valid && int'(dut.g_group[g].u_group.w3.column) == column);
    endfunction

    always @(negedge clk) begin
      if (rst_n && bad_word_armed[g] && reading_app() &&
          job_of(dut.records[dut.run_record[dut.place[g].leader]].dispatch.job.tag) ==
          bad_word_job) begin
        int column;
        column = int'(dut.g_group[g].u_group.bundle.read.column);
        for (int word = 0; word < APP_WORDS; word++) begin
          if (bad_word_mask[word]) begin
            if (dut.place[g].slot == 1'b0) begin
              dut.g_group[g].u_group.g_app[0].u_ram.g_flops.memory[column][word*APP_CODE_W+3] ^=
                  1'b1;
            end else begin
              dut.g_group[g].u_group.g_app[1].u_ram.g_flops.memory[column][word*APP_CODE_W+3] ^=
                  1'b1;
            end
          end
        end
        bad_word_cycle[g] = cycle;
        bad_word_armed[g] = 1'b0;
      end
    end
  end

  task automatic bad_words_once(input int job, input logic [3:0] groups, input int count);
    int lost;
    int logged;
    int waited;
    int expect_logged;
    int leader;
    leader = 0;
    while (!groups[leader]) leader++;
    lost                 = events_lost;
    logged               = events_logged;
    bad_word_mask        = spread_words(count);
    bad_word_job         = job;
    bad_word_groups_seen = '0;
    @(posedge clk);
    bad_word_armed = groups;
    waited         = 0;
    while (bad_word_armed != '0 && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    if (bad_word_armed != '0) begin
      fail($sformatf("job %0d: no read from the RAM to corrupt in groups %b", job,
                     bad_word_armed));
      bad_word_armed = '0;
      return;
    end
    for (int g = 0; g < 4; g++) begin
      if (groups[g] && bad_word_cycle[g] != bad_word_cycle[leader]) begin
        fail($sformatf("job %0d: groups read the corrupted column in different clocks", job));
      end
    end
    repeat (60) @(posedge clk);
    expect_logged = $countones(groups);
    if (events_logged - logged != expect_logged ||
        events_lost - lost != expect_logged * (count - 1) ||
        bad_word_groups_seen != groups) begin
      fail($sformatf("job %0d: %0d bad words in each of groups %b, %0d logged from groups %b and %0d lost",
                     job, count, groups, events_logged - logged, bad_word_groups_seen,
                     events_lost - lost));
    end else begin
      bad_word_checks[job]++;
    end
    $display("%8d job %0d: %0d bad words in each of groups %b, %0d logged, %0d lost", cycle, job,
             count, groups, events_logged - logged, events_lost - lost);
  endtask

  task automatic bad_words_later(input int job, input logic [3:0] groups);
    fork
      begin
        int leader;
        leader = 0;
        while (!groups[leader]) leader++;
        while (!(dut.assigned[leader] && job_of(
            dut.records[dut.run_record[leader]].dispatch.job.tag
        ) == job && dut.records[dut.run_record[leader]].phase == 3'd3)) begin
          @(posedge clk);
        end
        single_injected = 1'b1;
        ecc_job[job]    = 1'b1;
        repeat (20) @(posedge clk);
        bad_words_once(job, groups, 2);
        bad_words_once(job, groups, 4);
      end
    join_none
  endtask

  // Kill in the clock the job's output starts, or in the clock after it.
  // Either way no beat of the job may reach the framer.
  task automatic kill_in_output(input int job, input bit same_clock);
    fork
      begin
        do @(negedge clk);
        while (!(dut.output_start && job_of(dut.records[dut.pick_index].dispatch.job.tag) == job));
        if (!same_clock) @(posedge clk);
        killed[job] = 1'b1;
        kill_valid <= 1'b1;
        kill.tag   <= tag_of(job);
        @(posedge clk);
        kill_valid <= 1'b0;
      end
    join_none
  endtask

  task automatic kill_later(input int job);
    fork
      begin
        repeat (job_kill_delay[job]) @(posedge clk);
        killed[job] = 1'b1;
        kill_valid <= 1'b1;
        kill.tag   <= tag_of(job);
        @(posedge clk);
        kill_valid <= 1'b0;
      end
    join_none
  endtask

  task automatic wait_phase(input int phase);
    bit busy;
    do begin
      @(posedge clk);
      busy = 1'b0;
      for (int job = 0; job < jobs; job++) begin
        if (job_phase[job] == phase && dispatched[job] && !finished[job] && !abandoned[job]) begin
          busy = 1'b1;
        end
      end
    end while (busy);
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  string case_dir;
  int    phases;
  bit    after_reset;

  initial begin
    if (!$value$plusargs("CASE_DIR=%s", case_dir)) $fatal(1, "no +CASE_DIR");
    read_jobs(case_dir);
    if (rbd_model_ldpc_load_table({case_dir, "/bg2.csv"}) != 0) $fatal(1, "no shift table");
    $display("%0d jobs read", jobs);
    ctrl           = '0;
    dispatch       = '0;
    dispatch_valid = 1'b0;
    kill_valid     = 1'b0;
    kill           = '0;
    hold_events    = 1'b0;
    single_injected = 1'b0;
    bad_word_armed = '0;
    for (int job = 0; job < MAX_JOBS; job++) bad_word_checks[job] = 0;
    for (int region = 0; region < 32; region++) region_job[region] = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    if (!sweep_done) fail("sweep_done low after reset");

    if (!$value$plusargs("PHASES=%d", phases)) phases = PHASES;
    for (int phase = 0; phase < phases; phase++) begin
      for (int job = 0; job < jobs; job++) begin
        if (job_phase[job] != phase) continue;
        if (phase == 0 || phase == 1 || phase >= ERASED_PHASE) wait_phase(phase);
        // The first job after reset is presented in the first clock out of reset
        if (phase == RESET_PHASE + 1 && !after_reset) begin
          after_reset = 1'b1;
          dispatch_job(job, 1'b0);
        end else begin
          repeat ($urandom_range(0, 3)) @(posedge clk);
          dispatch_job(job, 1'b1);
        end
        if (job_kill_delay[job] >= 0) kill_later(job);
        if (job_label[job] == "decoder-ecc") corrupt_later(job);
        if (job_label[job] == "check-ecc") corrupt_check_later(job);
        if (output_ecc[job]) corrupt_output_later(job);
        if (job_label[job] == "kill-output") kill_in_output(job, 1'b0);
        if (job_label[job] == "kill-start") kill_in_output(job, 1'b1);
        if (job_label[job] == "pair-ecc") corrupt_pair_later(job);
        if (job_label[job] == "lost-events") lost_events_later(job);
        if (job_label[job] == "bad-words") bad_words_later(job, 4'b0001 << job_group[job]);
        if (job_label[job] == "bad-words-gang") bad_words_later(job, 4'b1111);
      end
      if (phase == RESET_PHASE) begin
        // Reset with jobs loading and decoding, then dispatch in the first
        // clock after reset ends
        repeat (300) @(posedge clk);
        rst_n <= 1'b0;
        for (int job = 0; job < jobs; job++) begin
          if (job_phase[job] == phase && !finished[job]) abandoned[job] = 1'b1;
        end
        repeat (3) @(posedge clk);
        rst_n <= 1'b1;
      end else begin
        wait_phase(phase);
        repeat (50) @(posedge clk);
        check_event_count();
      end
    end

    repeat (50) @(posedge clk);
    check_event_count();
    for (int job = 0; job < jobs; job++) begin
      if (!finished[job] && !abandoned[job]) fail($sformatf("job %0d never finished", job));
      if (finished[job] && !killed[job] && job_error_row[job] < 0 && !released[job]) begin
        fail($sformatf("job %0d never released its region", job));
      end
      if (finished[job] && (job_error_row[job] >= 0 || decoder_ecc[job] || output_ecc[job]) &&
          !claimed[job]) begin
        fail($sformatf("job %0d never claimed its memory error", job));
      end
      if ((job_label[job] == "bad-words" || job_label[job] == "bad-words-gang") &&
          bad_word_checks[job] != 2) begin
        fail($sformatf("job %0d: %0d of 2 bad word reads checked", job, bad_word_checks[job]));
      end
    end
    report();
    check_bound();
    check_message_reads();
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED");
    $finish;
  end

  // ==========================================================================
  // Throughput table
  // ==========================================================================

  function automatic int circulants(input int rows);
    int weight[42] = '{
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
    int total = 0;
    for (int row = 0; row < rows; row++) total += weight[row];
    return total;
  endfunction

  function automatic string right(input string text, input int width);
    string padded;
    padded = text;
    while (padded.len() < width) padded = {" ", padded};
    return padded;
  endfunction

  function automatic string left(input string text, input int width);
    string padded;
    padded = text;
    while (padded.len() < width) padded = {padded, " "};
    return padded;
  endfunction

  function automatic int iteration_bound(input int rows);
    return (circulants(rows) * 5 + 3) / 4 + 10;
  endfunction

  // Every decode that ran to its end, alone or beside others, must average
  // no more clocks per iteration than the bound
  task automatic check_bound();
    int checked;
    checked = 0;
    for (int job = 0; job < jobs; job++) begin
      if (!finished[job] || killed[job] || job_error_row[job] >= 0 || decoder_ecc[job]) continue;
      if (decode_iterations[job] == 0) continue;
      checked++;
      if (decode_cycles[job] > iteration_bound(job_rows[job]) * decode_iterations[job]) begin
        fail($sformatf(
             "job %0d %s: %0d clocks for %0d iterations, bound %0d per iteration",
             job,
             job_label[job],
             decode_cycles[job],
             decode_iterations[job],
             iteration_bound(job_rows[job])
             ));
      end
    end
    $display("iteration bound checked on %0d decodes", checked);
  endtask

  // Clocks per iteration against 1.25 times the circulants plus 10, and clocks
  // per job from dispatch to job done
  task automatic report();
    string line;
    $display("");
    $display("%s", {left("configuration", 18), left("noise", 7), right("Zc", 5), right("rows", 6),
                    right("circ", 6), right("iter", 6), right("clk/iter", 10), right("bound", 7),
                    right("decode", 8), right("job", 7)});
    for (int job = 0; job < jobs; job++) begin
      int bound;
      if (job_phase[job] != 0) continue;
      bound = iteration_bound(job_rows[job]);
      line = {left(job_label[job], 18), left(job_noisy[job] != 0 ? "awgn" : "clean", 7)};
      line = {line, right($sformatf("%0d", job_zc[job]), 5)};
      line = {line, right($sformatf("%0d", job_rows[job]), 6)};
      line = {line, right($sformatf("%0d", circulants(job_rows[job])), 6)};
      line = {line, right($sformatf("%0d", decode_iterations[job]), 6)};
      line = {
        line,
        right($sformatf("%0.1f", real'(decode_cycles[job]) / real'(decode_iterations[job])), 10)
      };
      line = {line, right($sformatf("%0d", bound), 7)};
      line = {line, right($sformatf("%0d", decode_cycles[job]), 8)};
      line = {line, right($sformatf("%0d", done_cycle[job] - dispatch_cycle[job]), 7)};
      $display("%s", line);
    end
    $display("");
  endtask

endmodule
