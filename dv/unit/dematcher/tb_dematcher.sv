// ============================================================================
// tb_dematcher.sv : dematcher and LLR pool against the rate matching model
// ============================================================================

module tb_dematcher;

  import rbd_pkg::*;
  import rbd_decode_pkg::*;

  localparam int WATCHDOG_CLOCKS = 400000;
  localparam int CHECK_W = 7;
  localparam int ROWS_PER_REGION = 256;

  // Merge read windows: a double-bit error placed in chunk 0 after its first
  // write, or a kill at the first merge read from beat kill_at on
  localparam int WINDOW_NONE = 0;
  localparam int WINDOW_CORRUPT = 1;
  localparam int WINDOW_KILL = 2;
  localparam int CORRUPT_DELAY = 8;

  // ==========================================================================
  // Clock, reset and design
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  rbd_ctrl_t         ctrl;
  logic              ctx_start_valid;
  rbd_ctx_start_t    ctx_start;
  logic              kill_valid;
  rbd_kill_t         kill;
  logic              llr_valid;
  logic              llr_ready;
  rbd_llr_beat_t     llr;
  logic              region_grant_valid;
  rbd_region_t       region_grant;
  logic              region_event_valid;
  rbd_region_event_t region_event;
  logic              chunk_req_valid;
  logic              chunk_req_ready;
  rbd_chunk_req_t    chunk_req;
  logic              chunk_rsp_valid;
  rbd_chunk_rsp_t    chunk_rsp;
  logic              job_valid;
  logic              job_ready;
  rbd_job_t          job;
  logic              claim_valid;
  logic              claim_ready;
  rbd_claim_t        claim;
  logic              load_req_valid;
  logic              load_req_ready;
  rbd_llr_load_req_t load_req;
  logic              load_rsp_valid;
  rbd_llr_load_rsp_t load_rsp;
  logic              mem_event_valid;
  rbd_mem_event_t    mem_event;
  logic              sweep_done;

  rbd_dematcher u_dematcher (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctx_start_valid   (ctx_start_valid),
      .ctx_start         (ctx_start),
      .kill_valid        (kill_valid),
      .kill              (kill),
      .llr_valid         (llr_valid),
      .llr_ready         (llr_ready),
      .llr               (llr),
      .region_grant_valid(region_grant_valid),
      .region_grant      (region_grant),
      .chunk_req_valid   (chunk_req_valid),
      .chunk_req_ready   (chunk_req_ready),
      .chunk_req         (chunk_req),
      .chunk_rsp_valid   (chunk_rsp_valid),
      .chunk_rsp         (chunk_rsp),
      .job_valid         (job_valid),
      .job_ready         (job_ready),
      .job               (job),
      .claim_valid       (claim_valid),
      .claim_ready       (claim_ready),
      .claim             (claim)
  );

  rbd_llr_pool u_pool (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctrl              (ctrl),
      .region_event_valid(region_event_valid),
      .region_event      (region_event),
      .chunk_req_valid   (chunk_req_valid),
      .chunk_req_ready   (chunk_req_ready),
      .chunk_req         (chunk_req),
      .chunk_rsp_valid   (chunk_rsp_valid),
      .chunk_rsp         (chunk_rsp),
      .load_req_valid    (load_req_valid),
      .load_req_ready    (load_req_ready),
      .load_req          (load_req),
      .load_rsp_valid    (load_rsp_valid),
      .load_rsp          (load_rsp),
      .mem_event_valid   (mem_event_valid),
      .mem_event_ready   (1'b1),
      .mem_event         (mem_event),
      .mem_event_lost    (),
      .sweep_done        (sweep_done)
  );

  // ==========================================================================
  // Cases
  // ==========================================================================

  class burst_c;
    int ctx;
    int gen;
    int qm;
    int data_len;
    int zc;
    int k_prime;
    int region;
    int kill_at;
    int rows;
    int blocked;
    int waits;
    int window;
    int phase;
    int inject[$];
    int llr_values[$];
    int expected[$];
    int sent;
    bit granted;
    bit finished;
    bit killed;
    bit corrupted;
    bit window_hit;
  endclass

  burst_c bursts           [$];
  int     phase_reset      [$];
  int     phase_first      [$];
  int     phase_count      [$];
  int     errors = 0;
  int     cycle = 0;
  int     jobs_checked = 0;
  int     jobs_expected = 0;
  int     claims_expected = 0;

  task automatic read_cases();
    string case_dir;
    int    handle;
    int    phases;
    int    count;
    int    reset;
    int    value;
    int    injects;
    if (!$value$plusargs("CASE_DIR=%s", case_dir)) $fatal(1, "CASE_DIR not given");
    handle = $fopen({case_dir, "/cases.txt"}, "r");
    if (handle == 0) $fatal(1, "cannot open cases.txt");
    void'($fscanf(handle, "%d", phases));
    for (int phase = 0; phase < phases; phase++) begin
      void'($fscanf(handle, "%d %d", count, reset));
      phase_reset.push_back(reset);
      phase_first.push_back(bursts.size());
      phase_count.push_back(count);
      for (int index = 0; index < count; index++) begin
        burst_c burst = new();
        void'($fscanf(
            handle,
            "%d %d %d %d %d %d %d %d %d %d %d %d %d",
            burst.ctx,
            burst.gen,
            burst.qm,
            burst.data_len,
            burst.zc,
            burst.k_prime,
            burst.region,
            burst.kill_at,
            injects,
            burst.rows,
            burst.blocked,
            burst.waits,
            burst.window
        ));
        burst.phase = phase;
        if (burst.blocked != 0 || burst.window == WINDOW_CORRUPT) claims_expected++;
        if (!(reset != 0 && index == 0) && burst.kill_at < 0 && burst.blocked == 0 &&
            burst.window == WINDOW_NONE) begin
          jobs_expected++;
        end
        if (injects == 0) void'($fscanf(handle, "%d", value));
        for (int n = 0; n < injects; n++) begin
          void'($fscanf(handle, "%d", value));
          burst.inject.push_back(value);
        end
        for (int n = 0; n < burst.qm * burst.data_len; n++) begin
          void'($fscanf(handle, "%d", value));
          burst.llr_values.push_back(value);
        end
        for (int n = 0; n < burst.rows * LOAD_LLRS; n++) begin
          void'($fscanf(handle, "%d", value));
          burst.expected.push_back(value);
        end
        bursts.push_back(burst);
      end
    end
    $fclose(handle);
  endtask

  function automatic rbd_desc_t descriptor(burst_c burst);
    rbd_desc_t desc = '0;
    desc.carrier      = CARRIER_W'(burst.ctx % 16);
    desc.qm           = 3'(burst.qm);
    desc.data_len     = DLEN_W'(burst.data_len);
    desc.code.zc      = ZC_W'(burst.zc);
    desc.code.k_prime = KBITS_W'(burst.k_prime);
    desc.code.k       = KBITS_W'(10 * burst.zc);
    desc.code.filler  = KBITS_W'(10 * burst.zc - burst.k_prime);
    desc.code.ncb     = NCB_W'(50 * burst.zc);
    desc.code.e       = E_W'(burst.qm * burst.data_len);
    desc.code.kb      = KB_W'(burst.k_prime > 640 ? 10 : 8);
    desc.code.rows    = ROWS_W'(burst.rows);
    return desc;
  endfunction

  function automatic int find_burst(rbd_tag_t tag);
    for (int index = 0; index < bursts.size(); index++) begin
      if (bursts[index].ctx == int'(tag.ctx) && bursts[index].gen == int'(tag.gen) &&
          !bursts[index].finished) begin
        return index;
      end
    end
    return -1;
  endfunction

  // ==========================================================================
  // Region pool model: grants to the tracker's requests and release events
  // ==========================================================================

  rbd_tag_t    grant_queue  [$];
  int          grant_delay;
  rbd_region_t release_queue[$];
  bit          in_reset;

  task automatic release_region(rbd_tag_t tag, int region);
    rbd_region_t item;
    item.tag    = tag;
    item.pool   = POOL_LLR;
    item.region = LREGION_W'(region);
    release_queue.push_back(item);
  endtask

  // A waiting burst is granted only once every other burst of its phase has
  // been checked, so none of them may wait for it
  function automatic bit others_finished(int index);
    foreach (bursts[other]) begin
      if (other != index && bursts[other].phase == bursts[index].phase &&
          !bursts[other].finished) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  always @(posedge clk) begin
    region_grant_valid <= 1'b0;
    region_event_valid <= 1'b0;
    if (!rst_n) begin
      grant_queue.delete();
      release_queue.delete();
      grant_delay = 0;
    end else if (release_queue.size() != 0) begin
      region_event_valid  <= 1'b1;
      region_event.grant  <= 1'b0;
      region_event.region <= release_queue.pop_front();
    end else begin
      if (grant_queue.size() != 0) begin
        if (grant_delay == 0) begin
          rbd_tag_t tag;
          int       index;
          tag   = grant_queue.pop_front();
          index = find_burst(tag);
          if (index >= 0 && bursts[index].waits != 0 && !others_finished(index)) begin
            grant_queue.push_back(tag);
          end else if (index < 0) begin
            $display("ERROR region request for unknown context %0d gen %0d", tag.ctx, tag.gen);
            errors++;
          end else begin
            region_grant_valid         <= 1'b1;
            region_grant.tag           <= tag;
            region_grant.pool          <= POOL_LLR;
            region_grant.region        <= LREGION_W'(bursts[index].region);
            region_event_valid         <= bursts[index].blocked == 0;
            region_event.grant         <= 1'b1;
            region_event.region.tag    <= tag;
            region_event.region.pool   <= POOL_LLR;
            region_event.region.region <= LREGION_W'(bursts[index].region);
            bursts[index].granted = 1'b1;
            if (bursts[index].waits != 0) begin
              $display("waiting context %0d granted at clock %0d after %0d of %0d beats",
                       bursts[index].ctx, cycle, bursts[index].sent, bursts[index].data_len);
              if (bursts[index].sent != 0) begin
                $display("ERROR waiting context %0d sent a beat before its grant", bursts[index].ctx);
                errors++;
              end
            end
          end
          grant_delay = $urandom_range(12);
        end else begin
          grant_delay--;
        end
      end
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  task automatic inject_double(int region, int chunk);
    int                         bank = chunk % 4;
    logic [               12:0] address = 13'(region * ROWS_PER_REGION + chunk / 4);
    logic [CHUNK_W+CHECK_W-1:0] flip = (CHUNK_W + CHECK_W)'(3) << (chunk % 40);
    case (bank)
      0: u_pool.g_bank[0].u_ram.g_flops.memory[address] ^= flip;
      1: u_pool.g_bank[1].u_ram.g_flops.memory[address] ^= flip;
      2: u_pool.g_bank[2].u_ram.g_flops.memory[address] ^= flip;
      default: u_pool.g_bank[3].u_ram.g_flops.memory[address] ^= flip;
    endcase
  endtask

  // Inputs change at the falling edge and handshakes are sampled just
  // after it, so the testbench never races the design's clock edge.
  task automatic start_context(burst_c burst, bit now = 1'b0);
    if (!now) @(negedge clk);
    ctx_start_valid   = 1'b1;
    ctx_start.tag.ctx = CTX_W'(burst.ctx);
    ctx_start.tag.gen = GEN_W'(burst.gen);
    ctx_start.desc    = descriptor(burst);
    @(negedge clk);
    ctx_start_valid = 1'b0;
    grant_queue.push_back(ctx_start.tag);
  endtask

  task automatic kill_context(burst_c burst);
    kill_valid   = 1'b1;
    kill.tag.ctx = CTX_W'(burst.ctx);
    kill.tag.gen = GEN_W'(burst.gen);
    burst.killed = 1'b1;
    @(negedge clk);
    kill_valid = 1'b0;
    if (burst.granted) release_region(kill.tag, burst.region);
    burst.finished = 1'b1;
  endtask

  // Beats of the phase's bursts, interleaved at random
  task automatic drive_phase(int first, int count, int reset_at);
    int     active[$];
    int     beats;
    int     pick;
    burst_c burst;
    beats = 0;
    for (int index = first; index < first + count; index++) active.push_back(index);
    @(negedge clk);
    while (active.size() != 0) begin
      pick  = $urandom_range(active.size() - 1);
      burst = bursts[active[pick]];
      if (reset_at > 0 && beats == reset_at) return;
      if (burst.killed) begin
        active.delete(pick);
        continue;
      end
      if (!burst.granted) begin
        llr_valid = 1'b0;
        @(negedge clk);
        continue;
      end
      if (burst.window == WINDOW_NONE && burst.kill_at >= 0 && burst.sent == burst.kill_at) begin
        kill_context(burst);
        active.delete(pick);
        continue;
      end
      if ($urandom_range(4) == 0) begin
        llr_valid = 1'b0;
        @(negedge clk);
        continue;
      end
      llr_valid   = 1'b1;
      llr.tag.ctx = CTX_W'(burst.ctx);
      llr.tag.gen = GEN_W'(burst.gen);
      llr.last    = burst.sent == burst.data_len - 1;
      for (int bit_index = 0; bit_index < QM_MAX; bit_index++) begin
        llr.llr[bit_index] = (bit_index < burst.qm) ?
            CH_LLR_W'(burst.llr_values[burst.sent * burst.qm + bit_index]) :
            CH_LLR_W'($urandom);
      end
      #1;
      while (!llr_ready) begin
        @(negedge clk);
        #1;
      end
      @(negedge clk);
      llr_valid = 1'b0;
      burst.sent++;
      beats++;
      if (burst.sent == burst.data_len) active.delete(pick);
    end
    llr_valid = 1'b0;
  endtask

  // ==========================================================================
  // Job checker: loader reads of every row the decoder would load
  // ==========================================================================

  task automatic check_job();
    int     index;
    burst_c burst;
    int     row_data [$];
    int     issued;
    int     received;
    index = find_burst(job.tag);
    if (index < 0 || bursts[index].killed) begin
      $display("ERROR job for context %0d gen %0d not expected", job.tag.ctx, job.tag.gen);
      errors++;
      return;
    end
    burst = bursts[index];
    if (int'(job.region) != burst.region || job.code != descriptor(
            burst
        ).code || job.carrier != descriptor(
            burst
        ).carrier) begin
      $display("ERROR job fields of context %0d", burst.ctx);
      errors++;
    end
    if (burst.sent != burst.data_len) begin
      $display("ERROR job of context %0d before its last beat", burst.ctx);
      errors++;
    end

    issued   = 0;
    received = 0;
    while (received < burst.rows) begin
      @(negedge clk);
      if (load_rsp_valid) begin
        if (load_rsp.error) begin
          $display("ERROR load of context %0d row %0d flagged", burst.ctx, received);
          errors++;
        end
        for (int n = 0; n < LOAD_LLRS; n++) begin
          int got;
          int want;
          got  = int'($signed(load_rsp.llr[n]));
          want = burst.expected[received*LOAD_LLRS+n];
          if (got != want) begin
            if (errors < 20) begin
              $display("ERROR context %0d position %0d: got %0d, expected %0d", burst.ctx,
                       received * LOAD_LLRS + n, got, want);
            end
            errors++;
          end
        end
        received++;
      end
      load_req_valid  = issued < burst.rows;
      load_req.tag    = job.tag;
      load_req.region = job.region;
      load_req.row    = LLR_ROW_W'(issued);
      #1;
      if (load_req_valid && load_req_ready) issued++;
    end
    load_req_valid = 1'b0;

    release_region(job.tag, burst.region);
    burst.finished = 1'b1;
    jobs_checked++;
  endtask

  initial begin
    job_ready = 1'b0;
    forever begin
      @(negedge clk);
      job_ready = rst_n && !in_reset && ($urandom_range(2) == 0);
      #1;
      if (job_valid && job_ready) begin
        @(negedge clk);
        job_ready = 1'b0;
        check_job();
      end
    end
  end

  // Only a burst whose region the pool does not know, or whose chunk was
  // corrupted before its merge read, may claim, once
  int claims = 0;

  always @(posedge clk) begin
    claim_ready <= 1'b1;
    if (rst_n && claim_valid && claim_ready) begin
      int index;
      index = find_burst(claim.tag);
      if (index < 0 || (bursts[index].blocked == 0 && bursts[index].window != WINDOW_CORRUPT) ||
          claim.outcome != OUT_MEM_ERROR ||
          claim.reason != RSN_LLR_ECC) begin
        $display("ERROR unexpected claim for context %0d reason %0d", claim.tag.ctx, claim.reason);
        errors++;
      end else begin
        claims++;
        release_queue.push_back('{tag: claim.tag, pool: POOL_LLR,
                                region: LREGION_W'(bursts[index].region)});
        bursts[index].finished = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Chunk port monitor: no write after a dropped merge read
  // ==========================================================================

  typedef struct {
    rbd_tag_t tag;
    int       chunk;
    bit       write;
  } access_t;

  access_t accesses     [$];
  bit      tag_dead     [int];
  bit      tag_dropped  [int];
  int      kill_index = -1;
  int      corrupt_index = -1;
  int      corrupt_chunk;
  int      corrupt_clock;

  function automatic int tag_key(rbd_tag_t tag);
    return int'({tag.ctx, tag.gen});
  endfunction

  function automatic int any_burst(rbd_tag_t tag);
    for (int index = bursts.size() - 1; index >= 0; index--) begin
      if (bursts[index].ctx == int'(tag.ctx) && bursts[index].gen == int'(tag.gen)) return index;
    end
    return -1;
  endfunction

  // Requests are checked against the drops of earlier clocks, then answers,
  // then kills, so a kill counts only for answers of later clocks
  always @(posedge clk) begin
    if (!rst_n) begin
      accesses.delete();
    end else begin
      if (chunk_req_valid && chunk_req_ready) begin
        int index;
        index = any_burst(chunk_req.tag);
        if (chunk_req.write && tag_dropped.exists(tag_key(chunk_req.tag))) begin
          $display("ERROR chunk %0d of context %0d written after its merge read was dropped",
                   chunk_req.chunk, chunk_req.tag.ctx);
          errors++;
        end
        accesses.push_back('{tag: chunk_req.tag, chunk: int'(chunk_req.chunk),
                             write: chunk_req.write});
        if (index >= 0 && bursts[index].window == WINDOW_CORRUPT && chunk_req.write &&
            !bursts[index].corrupted && chunk_req.chunk == '0) begin
          bursts[index].corrupted = 1'b1;
          corrupt_index = index;
          corrupt_chunk = int'(chunk_req.chunk);
          corrupt_clock = cycle + CORRUPT_DELAY;
        end
        if (index >= 0 && bursts[index].window == WINDOW_KILL && !chunk_req.write &&
            !bursts[index].killed && bursts[index].sent >= bursts[index].kill_at) begin
          kill_index = index;
        end
      end

      if (chunk_rsp_valid) begin
        access_t access;
        int      index;
        if (accesses.size() == 0) begin
          $display("ERROR chunk answer with no request");
          errors++;
        end else begin
          access = accesses.pop_front();
          index  = any_burst(access.tag);
          if (!access.write && (chunk_rsp.error || tag_dead.exists(tag_key(access.tag)))) begin
            tag_dropped[tag_key(access.tag)] = 1'b1;
            if (index >= 0 && bursts[index].window == WINDOW_CORRUPT && chunk_rsp.error &&
                !tag_dead.exists(tag_key(access.tag))) begin
              bursts[index].window_hit = 1'b1;
            end
            if (index >= 0 && bursts[index].window == WINDOW_KILL &&
                tag_dead.exists(tag_key(access.tag))) begin
              bursts[index].window_hit = 1'b1;
            end
          end
        end
      end

      if (kill_valid) tag_dead[tag_key(kill.tag)] = 1'b1;
    end
  end

  // The kill goes out in the clock after the merge read is taken, one clock
  // before the pool answers it
  always @(negedge clk) begin
    if (kill_index >= 0) begin
      burst_c burst;
      burst      = bursts[kill_index];
      kill_index = -1;
      $display("context %0d killed at clock %0d with a merge read outstanding", burst.ctx, cycle);
      kill_context(burst);
    end
  end

  always @(negedge clk) begin
    if (corrupt_index >= 0 && cycle == corrupt_clock) begin
      $display("chunk %0d of context %0d corrupted at clock %0d", corrupt_chunk,
               bursts[corrupt_index].ctx, cycle);
      inject_double(bursts[corrupt_index].region, corrupt_chunk);
      corrupt_index = -1;
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================

  task automatic wait_phase_done(int first, int count);
    bit done;
    do begin
      @(negedge clk);
      done = 1'b1;
      for (int index = first; index < first + count; index++) begin
        if (!bursts[index].finished) done = 1'b0;
      end
    end while (!done);
  endtask

  task automatic apply_reset();
    in_reset = 1'b1;
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n    = 1'b1;
    in_reset = 1'b0;
  endtask

  initial begin
    ctrl              = '0;
    ctrl.scrub_enable = 1'b1;
    ctx_start_valid   = 1'b0;
    kill_valid        = 1'b0;
    llr_valid         = 1'b0;
    load_req_valid    = 1'b0;
    in_reset          = 1'b0;
    llr               = '0;
    read_cases();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    for (int phase = 0; phase < phase_first.size(); phase++) begin
      int first;
      int count;
      first = phase_first[phase];
      count = phase_count[phase];
      if (phase_reset[phase] != 0) begin
        // First burst runs partly, then reset; the second starts in the
        // first clock after reset ends
        start_context(bursts[first]);
        wait (sweep_done);
        drive_phase(first, 1, bursts[first].data_len / 2);
        apply_reset();
        bursts[first].finished = 1'b1;
        start_context(bursts[first+1], 1'b1);
        drive_phase(first + 1, 1, 0);
        wait_phase_done(first + 1, 1);
      end else begin
        for (int index = first; index < first + count; index++) begin
          foreach (bursts[index].inject[n])
          inject_double(bursts[index].region, bursts[index].inject[n]);
          start_context(bursts[index]);
        end
        drive_phase(first, count, 0);
        wait_phase_done(first, count);
      end
      $display("phase %0d done at clock %0d", phase, cycle);
    end

    repeat (50) @(posedge clk);
    if (job_valid) begin
      $display("ERROR job left over");
      errors++;
    end
    if (claims != claims_expected) begin
      $display("ERROR %0d claims, expected %0d", claims, claims_expected);
      errors++;
    end
    foreach (bursts[index]) begin
      if (bursts[index].window == WINDOW_CORRUPT && !bursts[index].window_hit) begin
        $display("ERROR context %0d: no uncorrectable merge read while live", bursts[index].ctx);
        errors++;
      end
      if (bursts[index].window == WINDOW_KILL && !bursts[index].window_hit) begin
        $display("ERROR context %0d: kill never landed before a merge read answer",
                 bursts[index].ctx);
        errors++;
      end
    end
    if (errors == 0 && jobs_checked == jobs_expected) begin
      $display("%0d jobs checked", jobs_checked);
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors, %0d jobs checked", errors, jobs_checked);
    end
    $finish;
  end

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CLOCKS) $fatal(1, "watchdog: no progress after %0d clocks", cycle);
  end

endmodule
