// ============================================================================
// tb_preamble_detector.sv : preamble detector testbench
// ============================================================================

module tb_preamble_detector;

  import rbd_pkg::*;
  import rbd_detect_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam int NC = RBD_CFG_DEFAULT.NUM_CARRIERS;
  localparam int MAX_JOBS = 16384;
  localparam int WINDOW_SAMPLES = WINDOW_WORDS * RING_WORD_SAMPLES;
  localparam int MAX_SAMPLES = MAX_JOBS * WINDOW_SAMPLES;
  localparam int RING_LATENCY = 3;
  localparam int STALL_LIMIT = 20000;
  localparam int KILL_SETTLE = 400;
  localparam int RESET_AFTER = 1500;
  localparam logic [7:0] DETECT_FACTOR = 8'd73;  // 4.5625
  localparam int HOLD_ONE_IN = 4;
  localparam int HOLD_CLOCKS = 200;
  localparam int QUIET_CLOCKS = 8;

  localparam int CAT_EDGE = 0;
  localparam int CAT_NOISE = 1;
  localparam int CAT_STRONG = 2;
  localparam int CAT_AFTER_STRONG = 3;
  localparam int CAT_LATE_FIRST = 4;
  localparam int CAT_ON_TIME_SECOND = 5;
  localparam int CAT_SENSITIVITY = 6;
  localparam int CAT_OVERRUN = 7;
  localparam int CAT_ECC = 8;
  localparam int CAT_KILL = 9;
  localparam int CAT_NOISE_FLOOR = 10;
  localparam int CAT_LOW = 11;
  localparam int CATEGORIES = 12;
  localparam int MODEL_LOW = 230;
  localparam int MODEL_HIGH = 282;

  // Strong bursts chosen by job index get a flipped bit or two
  localparam int INJECT_EVERY = 40;
  localparam int INJ_NONE = 0;
  localparam int INJ_DESC_SINGLE = 1;
  localparam int INJ_DESC_DOUBLE = 2;
  localparam int INJ_STORE_SINGLE = 3;
  localparam int INJ_STORE_DOUBLE = 4;
  localparam int INJECT_KINDS = 5;
  localparam int INJECT_AT = 3;
  localparam int STORE_READ_CLOCKS = WINDOW_WORDS + 4;
  localparam int DESC_SEGMENT_W = ($bits(rbd_desc_t) + DESC_SEGMENTS - 1) / DESC_SEGMENTS;
  localparam int DESC_SEGMENT_CODE_W = DESC_SEGMENT_W + $clog2(
      DESC_SEGMENT_W + $clog2(DESC_SEGMENT_W) + 1
  ) + 1;
  localparam int STORE_WORD_CODE_W = RING_WORD_W + $clog2(
      RING_WORD_W + $clog2(RING_WORD_W) + 1
  ) + 1;

  // ==========================================================================
  // Device under test
  // ==========================================================================

  logic                              clk;
  logic                              rst_n;
  rbd_ctrl_t                         ctrl;
  logic                              win_req_valid;
  logic                              win_req_ready;
  rbd_win_req_t                      win_req;
  logic           [    SCOUNT_W-1:0] sample_count       [NC];
  logic           [     NOISE_W-1:0] noise_floor        [NC];
  logic                              det_ring_req_valid;
  logic                              det_ring_req_ready;
  rbd_ring_req_t                     det_ring_req;
  logic                              det_ring_rsp_valid;
  rbd_ring_rsp_t                     det_ring_rsp;
  logic                              detected_valid;
  rbd_detected_t                     detected;
  logic                              kill_valid;
  rbd_kill_t                         kill;
  logic                              claim_valid;
  logic                              claim_ready;
  rbd_claim_t                        claim;
  logic                              hit_valid;
  logic                              hit_ready;
  rbd_det_hit_t                      hit;
  logic                              store_rd_en;
  logic           [STORE_ADDR_W-1:0] store_rd_addr;
  logic           [ RING_WORD_W-1:0] store_rd_data;
  logic                              store_rd_error;
  logic                              release_valid;
  logic                              release_bank;
  logic                              sweep_done;
  logic                              mem_event_valid;
  logic                              mem_event_ready;
  rbd_mem_event_t                    mem_event;
  logic                              mem_event_lost;

  rbd_preamble_detector dut (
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
      .claim_valid       (claim_valid),
      .claim_ready       (claim_ready),
      .claim             (claim),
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
      .mem_event_valid   (mem_event_valid),
      .mem_event_ready   (mem_event_ready),
      .mem_event         (mem_event),
      .mem_event_lost    (mem_event_lost)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ==========================================================================
  // Test vectors
  // ==========================================================================

  int          job_count;
  int          job_carrier [   MAX_JOBS];
  logic [31:0] job_ns      [   MAX_JOBS];
  int          job_noise   [   MAX_JOBS];
  int          job_category[   MAX_JOBS];
  int          job_hyp_q8  [   MAX_JOBS];
  logic [31:0] job_end     [   MAX_JOBS];
  int          job_length  [   MAX_JOBS];
  logic [31:0] job_base    [   MAX_JOBS];
  int          job_ratio   [   MAX_JOBS];
  logic [23:0] samples     [MAX_SAMPLES];

  // Carrier queues in plan order
  int          queue       [         NC] [$];

  task automatic load_vectors();
    string dir;
    int    fd;
    int    code;
    if (!$value$plusargs("CASE_DIR=%s", dir)) $fatal(1, "CASE_DIR not given");
    fd = $fopen({dir, "/det_jobs.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open det_jobs.txt");
    code = $fscanf(fd, "%d", job_count);
    if (job_count > MAX_JOBS) $fatal(1, "too many jobs");
    for (int j = 0; j < job_count; j++) begin
      code = $fscanf(
          fd,
          "%d %d %d %d %d %d %d %d %d",
          job_carrier[j],
          job_ns[j],
          job_noise[j],
          job_category[j],
          job_hyp_q8[j],
          job_end[j],
          job_length[j],
          job_base[j],
          job_ratio[j]
      );
      if (code != 9) $fatal(1, "bad job line %0d", j);
      queue[job_carrier[j]].push_back(j);
    end
    $fclose(fd);
    $readmemh({dir, "/det_samples.hex"}, samples, 0, job_count * WINDOW_SAMPLES - 1);
  endtask

  // ==========================================================================
  // Results
  // ==========================================================================

  int issued           [  CATEGORIES];
  int hits             [  CATEGORIES];
  int near_hits        [  CATEGORIES];
  int exact_hits       [  CATEGORIES];
  int misses           [  CATEGORIES];
  int errors;
  int disagreements;
  int completed;
  int lost;
  int injected         [INJECT_KINDS];
  int refused;
  int after_refused;
  int after_refused_hits;
  int events_seen;
  int store_words_read;

  function automatic int abs_int(input int v);
    return v < 0 ? -v : v;
  endfunction

  function automatic logic wants_burst(input int category);
    return category == CAT_EDGE || category == CAT_STRONG || category == CAT_LATE_FIRST
        || category == CAT_ON_TIME_SECOND || sensitivity(category);
  endfunction

  function automatic logic sensitivity(input int category);
    return category == CAT_SENSITIVITY || category == CAT_LOW;
  endfunction

  function automatic logic empty_window(input int category);
    return category == CAT_NOISE || category == CAT_AFTER_STRONG
        || category == CAT_NOISE_FLOOR;
  endfunction

  task automatic fail(input string text);
    errors++;
    $display("ERROR %0t: %s", $time, text);
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  // ==========================================================================
  // Environment
  // ==========================================================================

  typedef enum int {
    CAR_IDLE,
    CAR_OFFER,
    CAR_WAIT,
    CAR_SETTLE
  } car_state_e;

  car_state_e        car_state     [      NC];
  int                car_job       [      NC];
  int                car_timer     [      NC];
  int                car_kill_at   [      NC];
  int                car_hold_left [      NC];
  logic       [31:0] car_hold_at   [      NC];
  int                ctx_job       [      64];
  logic       [ 3:0] ctx_gen       [      64];
  logic       [63:0] ctx_busy;
  int                offer_carrier;
  int                job_ctx       [MAX_JOBS];
  logic              job_done      [MAX_JOBS];
  logic              job_killed    [MAX_JOBS];
  rbd_desc_t         job_desc_sent [MAX_JOBS];

  // Expected memory events
  typedef struct {
    logic [15:0] address;
    logic        uncorrectable;
    rbd_tag_t    tag;
  } expected_event_t;

  expected_event_t expected_events  [           $];

  // Window store reads of the estimator model
  int              read_word;
  int              bad_word;
  logic            read_pending     [           4];
  int              read_pending_word[           4];

  // Ring pipeline
  logic            ring_valid       [RING_LATENCY];
  rbd_ring_rsp_t   ring_data        [RING_LATENCY];

  // Estimator model
  logic            est_busy;
  int              est_job;
  int              est_timer;
  int              est_hyp;
  logic            est_bank;

  int              ring_quiet;
  int              clock_count;
  int              idle_clocks;
  logic            reset_done;
  int              reset_clock;

  function automatic logic [23:0] sample_of(input int job, input int index);
    return samples[job*WINDOW_SAMPLES+index];
  endfunction

  // The ring holds a word once the carrier's sample count covers all its samples
  function automatic logic ring_word_missing(input rbd_ring_req_t request);
    logic [31:0] word_end;
    word_end = 32'({request.word, 2'b00}) + 32'(RING_WORD_SAMPLES);
    return signed'(word_end - sample_count[request.carrier]) > 0;
  endfunction

  function automatic int free_ctx();
    for (int c = 0; c < 64; c++) if (!ctx_busy[c]) return c;
    return -1;
  endfunction

  task automatic finish_job(input int job);
    int c;
    c                           = job_ctx[job];
    job_done[job]               = 1'b1;
    ctx_busy[c]                 = 1'b0;
    car_state[job_carrier[job]] = CAR_IDLE;
    completed++;
    idle_clocks = 0;
  endtask

  // The model's best pair power over the threshold, 1.0 = 256. Outside a
  // band of 10 percent around the threshold the decisions must agree.
  task automatic check_model(input int job, input logic detected_burst);
    if (job_category[job] == CAT_OVERRUN || job_category[job] == CAT_ECC) return;
    if (detected_burst && job_ratio[job] < MODEL_LOW) begin
      disagreements++;
      fail($sformatf("job %0d detected, model ratio %0.3f", job, real'(job_ratio[job]) / 256.0));
    end
    if (!detected_burst && job_ratio[job] > MODEL_HIGH) begin
      disagreements++;
      fail($sformatf("job %0d missed, model ratio %0.3f", job, real'(job_ratio[job]) / 256.0));
    end
  endtask

  task automatic record_hit(input int job, input int hypothesis);
    int cat;
    int distance;
    cat = job_category[job];
    check_model(job, 1'b1);
    hits[cat]++;
    if (after_refusal(job)) begin
      after_refused++;
      after_refused_hits++;
    end
    if (wants_burst(cat)) begin
      distance = abs_int(hypothesis * 256 - job_hyp_q8[job]);
      if (distance <= (sensitivity(cat) ? 512 : 384)) near_hits[cat]++;
      if (distance <= 128) exact_hits[cat]++;
      if (!sensitivity(cat) && distance > 384)
        fail($sformatf(
             "job %0d category %0d hypothesis %0d, expected %0.2f",
             job,
             cat,
             hypothesis,
             real'(job_hyp_q8[job]) / 256.0
             ));
      if ((cat == CAT_LATE_FIRST || cat == CAT_ON_TIME_SECOND) && distance > 128)
        fail($sformatf(
             "job %0d back-to-back start %0d, expected %0.2f",
             job,
             hypothesis,
             real'(job_hyp_q8[job]) / 256.0
             ));
    end else if (cat == CAT_OVERRUN || cat == CAT_ECC) begin
      fail($sformatf("job %0d with a ring error gave a hit", job));
    end
  endtask

  // An empty window whose strong burst before it had its descriptor refused
  function automatic logic after_refusal(input int job);
    return job > 0 && job_category[job] == CAT_AFTER_STRONG && inject_kind(job - 1) == INJ_DESC_DOUBLE;
  endfunction

  function automatic int inject_kind(input int job);
    if (job_category[job] != CAT_STRONG) return INJ_NONE;
    if (job % INJECT_EVERY >= INJECT_KINDS) return INJ_NONE;
    return job % INJECT_EVERY;
  endfunction

  // Flip one bit, or two bits of one segment, of a descriptor table word
  task automatic inject_desc(input int job, input int carrier);
    int          segment;
    int          first;
    int          second;
    logic [15:0] address;
    segment = $urandom_range(0, DESC_SEGMENTS - 1);
    first   = $urandom_range(0, DESC_SEGMENT_CODE_W - 1);
    dut.u_desc_table.g_flops.memory[carrier][segment*DESC_SEGMENT_CODE_W+first] ^= 1'b1;
    if (inject_kind(job) == INJ_DESC_DOUBLE) begin
      second = (first + $urandom_range(1, DESC_SEGMENT_CODE_W - 1)) % DESC_SEGMENT_CODE_W;
      dut.u_desc_table.g_flops.memory[carrier][segment*DESC_SEGMENT_CODE_W+second] ^= 1'b1;
    end
    address = DESC_EVENT_BASE + 16'(carrier * 4 + segment);
    expected_events.push_back('{address, inject_kind(job) == INJ_DESC_DOUBLE,
                              '{ctx: CTX_W'(job_ctx[job]), gen: ctx_gen[job_ctx[job]]}});
    injected[inject_kind(job)]++;
  endtask

  task automatic inject_store(input int job, input logic bank, input rbd_tag_t tag);
    int first;
    int second;
    bad_word = $urandom_range(0, WINDOW_WORDS - 1);
    first    = $urandom_range(0, STORE_WORD_CODE_W - 1);
    dut.u_store.g_flops.memory[{bank, 6'(bad_word)}][first] ^= 1'b1;
    if (inject_kind(job) == INJ_STORE_DOUBLE) begin
      second = (first + $urandom_range(1, STORE_WORD_CODE_W - 1)) % STORE_WORD_CODE_W;
      dut.u_store.g_flops.memory[{bank, 6'(bad_word)}][second] ^= 1'b1;
    end
    expected_events.push_back('{16'({bank, 6'(bad_word)}), inject_kind(job) == INJ_STORE_DOUBLE, tag
                              });
    injected[inject_kind(job)]++;
  endtask

  task automatic record_claim(input int job, input rbd_claim_t value);
    int cat;
    cat = job_category[job];
    check_model(job, 1'b0);
    if (after_refusal(job)) after_refused++;
    if (cat == CAT_OVERRUN) begin
      if (value.outcome != OUT_LATE || value.reason != RSN_RING_OVERRUN)
        fail($sformatf("job %0d overrun claim %0d/%0d", job, value.outcome, value.reason));
      misses[cat]++;
    end else if (cat == CAT_ECC) begin
      if (value.outcome != OUT_MEM_ERROR || value.reason != RSN_RING_ECC)
        fail($sformatf("job %0d ECC claim %0d/%0d", job, value.outcome, value.reason));
      misses[cat]++;
    end else begin
      if (value.outcome != OUT_NO_BURST || value.reason != RSN_DETECT)
        fail($sformatf("job %0d claim %0d/%0d", job, value.outcome, value.reason));
      misses[cat]++;
      if (wants_burst(cat) && !sensitivity(cat) && cat != CAT_KILL)
        fail($sformatf("job %0d category %0d missed", job, cat));
    end
  endtask

  task automatic check_store_word(input int word);
    logic [RING_WORD_W-1:0] expected;
    for (int n = 0; n < RING_WORD_SAMPLES; n++)
      expected[n*IQ_W+:IQ_W] = sample_of(est_job, word * RING_WORD_SAMPLES + n);
    store_words_read++;
    if (word == bad_word && inject_kind(est_job) == INJ_STORE_DOUBLE) begin
      if (!store_rd_error)
        fail($sformatf("job %0d word %0d double error not flagged", est_job, word));
    end else begin
      if (store_rd_error) fail($sformatf("job %0d word %0d flagged", est_job, word));
      if (store_rd_data != expected) fail($sformatf("job %0d word %0d data", est_job, word));
    end
  endtask

  task automatic check_event(input rbd_mem_event_t value);
    int found;
    events_seen++;
    found = -1;
    for (int k = 0; k < expected_events.size(); k++) begin
      if (expected_events[k].address == value.address
          && expected_events[k].uncorrectable == value.uncorrectable
          && expected_events[k].tag == value.tag) begin
        found = k;
        break;
      end
    end
    if (value.mem != MEM_DETECT) fail($sformatf("event memory code %0d", value.mem));
    if (value.uncorrectable ? value.syndrome[7] || value.syndrome == '0 : !value.syndrome[7])
      fail($sformatf("event syndrome %02x", value.syndrome));
    if (found < 0)
      fail($sformatf(
           "unexpected event at %04x, uncorrectable %0d, context %0d",
           value.address,
           value.uncorrectable,
           value.tag.ctx
           ));
    else expected_events.delete(found);
  endtask

  function automatic int job_of_tag(input rbd_tag_t tag);
    if (!ctx_busy[tag.ctx] || ctx_gen[tag.ctx] != tag.gen) return -1;
    return ctx_job[tag.ctx];
  endfunction

  // ==========================================================================
  // Stimulus and checks
  // ==========================================================================

  task automatic drop_in_flight();
    for (int c = 0; c < NC; c++) begin
      if (car_state[c] != CAR_IDLE) begin
        job_done[car_job[c]]          = 1'b1;
        ctx_busy[job_ctx[car_job[c]]] = 1'b0;
        issued[job_category[car_job[c]]]--;
        lost++;
        car_state[c] = CAR_IDLE;
      end
    end
    // The reset clears the detector's burst ends, so a window that depends
    // on the end of a burst seen before the reset is not checked
    for (int c = 0; c < NC; c++) begin
      if (queue[c].size() != 0 && (job_category[queue[c][0]] == CAT_AFTER_STRONG
                                   || job_category[queue[c][0]] == CAT_ON_TIME_SECOND)) begin
        job_done[queue[c].pop_front()] = 1'b1;
        lost++;
      end
    end
    est_busy = 1'b0;
    for (int s = 0; s < RING_LATENCY; s++) ring_valid[s] = 1'b0;
    for (int s = 0; s < 4; s++) read_pending[s] = 1'b0;
    expected_events.delete();
  endtask

  always @(posedge clk) begin
    int job;
    int c;
    clock_count++;
    idle_clocks++;
    if (idle_clocks > STALL_LIMIT) $fatal(1, "no progress for %0d clocks", STALL_LIMIT);

    if (!rst_n) begin
      detected_valid <= 1'b0;
      release_valid  <= 1'b0;
      hit_ready      <= 1'b0;
      claim_ready    <= 1'b0;
      store_rd_en    <= 1'b0;
    end else begin
      // Outputs seen at this edge
      if (claim_valid && claim_ready) begin
        job = job_of_tag(claim.tag);
        if (job < 0 || job_done[job]) fail("claim for no live window");
        else if (job_killed[job]) fail($sformatf("claim after kill for job %0d", job));
        else if (inject_kind(job) == INJ_DESC_DOUBLE) begin
          if (claim.outcome != OUT_MEM_ERROR || claim.reason != RSN_RING_ECC)
            fail($sformatf("job %0d refused claim %0d/%0d", job, claim.outcome, claim.reason));
          refused++;
          finish_job(job);
        end else begin
          record_claim(job, claim);
          finish_job(job);
        end
      end
      if (hit_valid && hit_ready) begin
        job = job_of_tag(hit.tag);
        if (job < 0 || job_done[job]) fail("hit for no live window");
        else if (job_killed[job]) fail($sformatf("hit after kill for job %0d", job));
        else begin
          if (hit.desc != job_desc_sent[job]) fail($sformatf("job %0d hit descriptor", job));
          if (inject_kind(job) == INJ_DESC_DOUBLE)
            fail($sformatf("job %0d hit with a bad descriptor", job));
          record_hit(job, int'(hit.hypothesis));
          est_busy  = 1'b1;
          est_job   = job;
          est_bank  = hit.bank;
          est_timer = $urandom_range(STORE_READ_CLOCKS, 120);
          est_hyp   = int'(hit.hypothesis);
          read_word = 0;
          bad_word  = -1;
          if (inject_kind(job) == INJ_STORE_SINGLE || inject_kind(job) == INJ_STORE_DOUBLE)
            inject_store(job, hit.bank, hit.tag);
        end
      end

      // Estimator model: hold the bank, then broadcast the end and release
      detected_valid <= 1'b0;
      release_valid  <= 1'b0;
      if (est_busy) begin
        if (est_timer == 0) begin
          est_busy = 1'b0;
          release_valid <= 1'b1;
          release_bank <= est_bank;
          detected_valid <= 1'b1;
          detected.tag <= '0;
          detected.carrier <= CARRIER_W'(job_carrier[est_job]);
          detected.end_sample <= job_length[est_job] != 0 ? job_end[est_job] :
              job_ns[est_job] - 32'd16 + 32'(est_hyp) + 32'd196;
          if (!job_killed[est_job]) finish_job(est_job);
        end else begin
          est_timer--;
        end
      end
      hit_ready   <= !est_busy && ($urandom_range(0, 99) < 60);
      claim_ready <= $urandom_range(0, 99) < 50;

      // Window store reads, data three clocks after the address
      if (read_pending[3]) check_store_word(read_pending_word[3]);
      read_pending[3]      = read_pending[2];
      read_pending_word[3] = read_pending_word[2];
      read_pending[2]      = read_pending[1];
      read_pending_word[2] = read_pending_word[1];
      read_pending[1]      = read_pending[0];
      read_pending_word[1] = read_pending_word[0];
      read_pending[0]      = est_busy && read_word < WINDOW_WORDS;
      read_pending_word[0] = read_word;
      store_rd_en   <= read_pending[0];
      store_rd_addr <= {est_bank, 6'(read_word)};
      if (read_pending[0]) read_word++;

      // Memory events
      if (mem_event_lost) fail("memory event lost");
      if (mem_event_valid && mem_event_ready) check_event(mem_event);
      mem_event_ready <= $urandom_range(0, 99) < 75;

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
          fail("ring request for no live window");
          job = 0;
        end
        offset = int'(det_ring_req.word - job_base[job][31:2]);
        if (offset < 0 || offset >= WINDOW_WORDS)
          fail($sformatf("ring word %0d out of window", offset));
        if (det_ring_req.carrier != CARRIER_W'(job_carrier[job])) fail("ring carrier mismatch");
        if (ring_word_missing(det_ring_req))
          fail($sformatf("ring word %0d read before its samples were counted", offset));
        ring_data[0].tag    = det_ring_req.tag;
        ring_data[0].status = RING_OK;
        for (int n = 0; n < RING_WORD_SAMPLES; n++)
        ring_data[0].data[n*IQ_W+:IQ_W] = sample_of(job, offset * RING_WORD_SAMPLES + n);
        if (job_category[job] == CAT_OVERRUN && offset == 7) ring_data[0].status = RING_OVERRUN;
        if (job_category[job] == CAT_ECC && offset == 30) ring_data[0].status = RING_ECC;
      end
      det_ring_req_ready <= $urandom_range(0, 99) < 70;
      ring_quiet = det_ring_req_valid ? 0 : ring_quiet + 1;

    end
  end

  always @(posedge clk) begin
    int job;
    int c;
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
            int short_by;
            job              = queue[c].pop_front();
            x                = spare;
            ctx_busy[x]      = 1'b1;
            ctx_gen[x]       = ctx_gen[x] + 1'b1;
            ctx_job[x]       = job;
            job_ctx[job]     = x;
            car_job[c]       = job;
            car_state[c]     = CAR_OFFER;
            car_kill_at[c]   = job_category[job] == CAT_KILL ? $urandom_range(1, 160) : -1;
            car_timer[c]     = 0;
            short_by         = $urandom_range(1, RING_WORD_SAMPLES);
            car_hold_at[c]   = job_base[job] + 32'(WINDOW_SAMPLES - short_by);
            car_hold_left[c] = $urandom_range(1, HOLD_ONE_IN) == 1 ? HOLD_CLOCKS : 0;
            sample_count[c] <= job_ns[job];
            noise_floor[c]  <= NOISE_W'(job_noise[job]);
            issued[job_category[job]]++;
            offer_carrier = c;
            win_req_valid              <= 1'b1;
            win_req                    <= '0;
            win_req.tag.ctx            <= CTX_W'(x);
            win_req.tag.gen            <= ctx_gen[x];
            win_req.desc.carrier       <= CARRIER_W'(c);
            win_req.desc.nominal_start <= job_ns[job];
            win_req.desc.burst_len     <= SYMLEN_W'(job_length[job]);
            job_desc_sent[job]               = '0;
            job_desc_sent[job].carrier       = CARRIER_W'(c);
            job_desc_sent[job].nominal_start = job_ns[job];
            job_desc_sent[job].burst_len     = SYMLEN_W'(job_length[job]);
            if (rst_n) reset_done = 1'b1;
            break;
          end
        end
      end

      // Sample counts advance while a window waits. Some windows stop one to
      // four samples short of their last word, and the hold only counts down
      // while the ring port is quiet. The loader is busy most of the time, so
      // a plain timeout would expire while the window is still queued.
      for (int k = 0; k < NC; k++) begin
        if (car_state[k] == CAR_WAIT || car_state[k] == CAR_SETTLE) begin
          logic [31:0] next_count;
          next_count = sample_count[k] + 32'($urandom_range(0, 4));
          if (car_hold_left[k] != 0 && signed'(next_count - car_hold_at[k]) >= 0) begin
            next_count = car_hold_at[k];
            if (sample_count[k] == car_hold_at[k] && ring_quiet > QUIET_CLOCKS) car_hold_left[k]--;
          end
          sample_count[k] <= next_count;
          car_timer[k] = car_timer[k] + 1;
          if (car_state[k] == CAR_WAIT && car_timer[k] == INJECT_AT && (inject_kind(
                  car_job[k]
              ) == INJ_DESC_SINGLE || inject_kind(
                  car_job[k]
              ) == INJ_DESC_DOUBLE))
            inject_desc(car_job[k], k);
          if (car_state[k] == CAR_WAIT && car_timer[k] == car_kill_at[k]
              && !job_done[car_job[k]]) begin
            kill_valid   <= 1'b1;
            kill.tag.ctx <= CTX_W'(job_ctx[car_job[k]]);
            kill.tag.gen <= ctx_gen[job_ctx[car_job[k]]];
            job_killed[car_job[k]] = 1'b1;
            car_state[k]           = CAR_SETTLE;
            car_timer[k]           = 0;
          end else if (car_state[k] == CAR_SETTLE && car_timer[k] == KILL_SETTLE) begin
            if (est_busy && est_job == car_job[k]) begin
              est_busy = 1'b0;
              release_valid <= 1'b1;
              release_bank  <= est_bank;
            end
            misses[CAT_KILL]++;
            finish_job(car_job[k]);
          end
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
    store_rd_en = 1'b0;
    store_rd_addr = '0;
    mem_event_ready = 1'b0;
    for (int s = 0; s < 4; s++) read_pending[s] = 1'b0;
    read_word = 0;
    bad_word = -1;
    refused = 0;
    after_refused = 0;
    after_refused_hits = 0;
    events_seen = 0;
    store_words_read = 0;
    for (int k = 0; k < INJECT_KINDS; k++) injected[k] = 0;
    offer_carrier = 0;
    reset_done    = 1'b1;
    est_busy      = 1'b0;
    for (int s = 0; s < RING_LATENCY; s++) ring_valid[s] = 1'b0;
    for (int k = 0; k < CATEGORIES; k++) begin
      issued[k]     = 0;
      hits[k]       = 0;
      near_hits[k]  = 0;
      exact_hits[k] = 0;
      misses[k]     = 0;
    end
    errors        = 0;
    disagreements = 0;
    completed     = 0;
    lost          = 0;
    clock_count   = 0;
    ring_quiet    = 0;
    idle_clocks   = 0;
    load_vectors();
    for (int j = 0; j < job_count; j++) begin
      job_done[j]     = 1'b0;
      job_killed[j]   = 1'b0;
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // Reset again while windows are in flight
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
    report();
    $finish;
  end

  task automatic report();
    int  empty;
    int  false_hits;
    real false_rate;
    real miss_rate;
    $display("");
    $display("category             windows   hits   near  exact  claims");
    for (int k = 0; k < CATEGORIES; k++)
      $display(
          "%-18s %9d %6d %6d %6d %7d",
          name_of(
              k
          ),
          issued[k],
          hits[k],
          near_hits[k],
          exact_hits[k],
          misses[k]
      );
    empty = issued[CAT_NOISE] + issued[CAT_AFTER_STRONG] + issued[CAT_NOISE_FLOOR];
    false_hits = hits[CAT_NOISE] + hits[CAT_AFTER_STRONG] + hits[CAT_NOISE_FLOOR];
    false_rate = 100.0 * real'(false_hits) / real'(empty);
    miss_rate  = 100.0 * real'(issued[CAT_SENSITIVITY] - near_hits[CAT_SENSITIVITY])
        / real'(issued[CAT_SENSITIVITY]);
    $display("");
    $display("false detection on empty windows : %0d of %0d, %0.3f %% (limit 0.1 %%)", false_hits,
             empty, false_rate);
    $display("  after a strong burst             : %0d of %0d", hits[CAT_AFTER_STRONG],
             issued[CAT_AFTER_STRONG]);
    $display("  floor drawn apart                : %0d of %0d", hits[CAT_NOISE_FLOOR],
             issued[CAT_NOISE_FLOOR]);
    $display("  after a refused strong burst     : %0d of %0d", after_refused_hits, after_refused);
    $display("missed, or over 2 hypotheses off, at -0.15 dB : %0d of %0d, %0.3f %% (limit 1 %%)",
             issued[CAT_SENSITIVITY] - near_hits[CAT_SENSITIVITY], issued[CAT_SENSITIVITY],
             miss_rate);
    $display("  the same at -0.5 dB, no limit  : %0d of %0d", issued[CAT_LOW] - near_hits[CAT_LOW],
             issued[CAT_LOW]);
    $display("decisions against the model       : %0d", disagreements);
    $display("windows lost to the reset         : %0d", lost);
    $display("descriptor errors injected        : %0d single, %0d double (%0d refused)",
             injected[INJ_DESC_SINGLE], injected[INJ_DESC_DOUBLE], refused);
    $display("window store errors injected      : %0d single, %0d double in %0d words read",
             injected[INJ_STORE_SINGLE], injected[INJ_STORE_DOUBLE], store_words_read);
    $display("memory events                     : %0d, %0d expected and not seen", events_seen,
             expected_events.size());
    $display("clocks                            : %0d", clock_count);
    if (false_rate >= 0.1) fail("false detection rate");
    if (miss_rate >= 1.0) fail("missed detection rate");
    if (expected_events.size() != 0) fail("memory events missing");
    for (int k = 1; k < INJECT_KINDS; k++) if (injected[k] == 0) fail("error kind not injected");
    for (int k = 0; k < CATEGORIES; k++)
      if (issued[k] == 0 && !sensitivity(k) && !empty_window(k) && k != CAT_KILL)
        fail($sformatf("category %0d not exercised", k));
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED with %0d errors", errors);
  endtask

  function automatic string name_of(input int category);
    case (category)
      CAT_EDGE:             return "window edge";
      CAT_NOISE:            return "noise only";
      CAT_STRONG:           return "strong burst";
      CAT_AFTER_STRONG:     return "after strong";
      CAT_LATE_FIRST:       return "late first";
      CAT_ON_TIME_SECOND:   return "on-time second";
      CAT_SENSITIVITY:      return "-0.15 dB";
      CAT_LOW:              return "-0.5 dB";
      CAT_OVERRUN:          return "ring overrun";
      CAT_ECC:              return "ring ECC";
      CAT_NOISE_FLOOR:      return "noise, floor apart";
      default:              return "killed";
    endcase
  endfunction

endmodule
