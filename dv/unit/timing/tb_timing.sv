// ============================================================================
// tb_timing.sv : model compare, state RAM service, errors and issue rate
// ============================================================================

module tb_timing;
  import rbd_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam int WATCHDOG = 300_000;
  localparam int SEED = 5;
  localparam int MAX_SAMPLES = 1024;
  localparam int MAX_SYMBOLS = 512;
  localparam int REGION_SYMBOLS = 256;
  localparam int SAMPLE_CLOCKS = 3;  // one ring sample every three clocks
  localparam real FARROW_TOLERANCE = 3.0;  // LSB
  localparam real TRACK_TOLERANCE = 0.12 * 512.0;
  localparam int SETTLE = 150;  // symbols the loop may take to lock
  localparam int CARRIERS = RBD_CFG_DEFAULT.NUM_CARRIERS;
  localparam int CONTEXTS = RBD_CFG_DEFAULT.NUM_CONTEXTS;
  localparam real CONTEXT_INTERVAL = 8.0;  // clocks per symbol for one context
  localparam int RATE_SYMBOLS = 250;
  localparam int RATE_SKIP = 16;  // symbols left out while the window fills
  localparam int PARALLEL = 8;
  localparam real BUSY_RATE = 0.95;  // symbols per clock with the detector busy
  localparam int STATE_KILL_DELAY = 4;  // clocks from a job's state read to its kill
  localparam int END_WAIT = 4000;  // clocks a burst may take after its last sample

  // Returned for samples the ring does not hold yet
  localparam logic [SAMPLE_W-1:0] JUNK = 12'h7A5;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // ==========================================================================
  // Device under test
  // ==========================================================================

  rbd_ctrl_t                                    ctrl;
  logic                                         kill_valid;
  rbd_kill_t                                    kill;
  logic                                         est_valid;
  logic                                         est_ready;
  rbd_est_t                                     est;
  logic            [CARRIERS-1:0][SCOUNT_W-1:0] sample_count;
  logic                                         tim_ring_req_valid;
  logic                                         tim_ring_req_ready;
  rbd_ring_req_t                                tim_ring_req;
  logic                                         tim_ring_rsp_valid;
  rbd_ring_rsp_t                                tim_ring_rsp;
  logic                                         region_req_valid;
  logic                                         region_req_ready;
  rbd_region_req_t                              region_req;
  logic                                         region_grant_valid;
  rbd_region_t                                  region_grant;
  logic                                         sym_freed_valid;
  rbd_sym_count_t                               sym_freed;
  logic                                         symbuf_wr_valid;
  logic                                         symbuf_wr_ready;
  rbd_symbuf_wr_t                               symbuf_wr;
  logic                                         sym_written_valid;
  rbd_sym_count_t                               sym_written;
  logic                                         claim_valid;
  logic                                         claim_ready;
  rbd_claim_t                                   claim;
  logic                                         mem_event_valid;
  logic                                         mem_event_ready;
  rbd_mem_event_t                               mem_event;
  logic            [         1:0]               mem_event_lost;

  rbd_timing dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctrl              (ctrl),
      .kill_valid        (kill_valid),
      .kill              (kill),
      .est_valid         (est_valid),
      .est_ready         (est_ready),
      .est               (est),
      .sample_count      (sample_count),
      .tim_ring_req_valid(tim_ring_req_valid),
      .tim_ring_req_ready(tim_ring_req_ready),
      .tim_ring_req      (tim_ring_req),
      .tim_ring_rsp_valid(tim_ring_rsp_valid),
      .tim_ring_rsp      (tim_ring_rsp),
      .region_req_valid  (region_req_valid),
      .region_req_ready  (region_req_ready),
      .region_req        (region_req),
      .region_grant_valid(region_grant_valid),
      .region_grant      (region_grant),
      .sym_freed_valid   (sym_freed_valid),
      .sym_freed         (sym_freed),
      .symbuf_wr_valid   (symbuf_wr_valid),
      .symbuf_wr_ready   (symbuf_wr_ready),
      .symbuf_wr         (symbuf_wr),
      .sym_written_valid (sym_written_valid),
      .sym_written       (sym_written),
      .claim_valid       (claim_valid),
      .claim_ready       (claim_ready),
      .claim             (claim),
      .mem_event_valid   (mem_event_valid),
      .mem_event_ready   (mem_event_ready),
      .mem_event         (mem_event),
      .mem_event_lost    (mem_event_lost)
  );

  // ==========================================================================
  // Case data
  // ==========================================================================

  string          case_dir;
  string          case_name;
  int             symbols;
  int             samples;
  int             start_sample;
  int             start_frac;
  int             amplitude;
  int             kp_shift;
  int             ki_shift;
  int             ring_i                 [MAX_SAMPLES];
  int             ring_q                 [MAX_SAMPLES];
  real            want_i                 [MAX_SYMBOLS];
  real            want_q                 [MAX_SYMBOLS];
  int             errors = 0;
  int             cycles = 0;
  int             received = 0;
  int             freed_count = 0;
  bit             hold_freed = 1'b1;
  bit             checking = 1'b0;
  bit             farrow_case = 1'b0;
  real            worst = 0.0;
  rbd_tag_t       case_tag;
  rbd_tag_t       stopped_tag;
  bit             stop_armed = 1'b0;
  bit             overrun_mode = 1'b0;
  int             other_writes = 0;
  rbd_claim_t     claims                 [          $];
  bit             full_speed = 1'b0;
  bit             granting = 1'b0;
  int             tag_written            [   CONTEXTS];
  int             tag_skip_clock         [   CONTEXTS];
  int             tag_last_clock         [   CONTEXTS];
  bit             filled                 [   CARRIERS];
  bit             stop_at_end = 1'b0;
  bit             detector_busy = 1'b0;
  bit             ring_turn = 1'b0;
  int             tail_samples;

  // Contexts outside the single-burst cases, each compared with the model
  int             gen_offset = 0;
  bit             model_all = 1'b0;
  bit             claims_expected = 1'b0;
  bit             tracked                [   CONTEXTS];
  rbd_tag_t       tracked_tag            [   CONTEXTS];
  bit             hold_ctx               [   CONTEXTS];
  int             tag_freed              [   CONTEXTS];
  int             tracked_word           [   CONTEXTS] [MAX_SYMBOLS];
  bit             ended                  [   CONTEXTS];
  rbd_mem_event_t events                 [          $];
  int             events_lost = 0;

  task automatic check(input bit condition, input string message);
    if (!condition) begin
      errors++;
      if (errors < 20) $display("ERROR %0t: %s", $time, message);
    end
  endtask

  // Exact symbols from the fixed-point model
  import "DPI-C" function int rbd_fe_timing(
    input int samples[MAX_SAMPLES],
    input int count,
    input int start_sample,
    input int start_frac,
    input int length,
    input int amplitude,
    input int kp_shift,
    input int ki_shift,
    output int word[MAX_SYMBOLS]
  );

  int packed_samples[MAX_SAMPLES];
  int exact_word[MAX_SYMBOLS];
  int exact_checked = 0;
  int exact_errors = 0;

  task automatic load_case(input int file);
    int data;
    void'($fscanf(
        file,
        "%s %d %d %d %d %d %d %d",
        case_name,
        symbols,
        samples,
        start_sample,
        start_frac,
        amplitude,
        kp_shift,
        ki_shift
    ));
    data = $fopen({case_dir, "/", case_name, "_samples.txt"}, "r");
    for (int n = 0; n < samples; n++) void'($fscanf(data, "%d %d", ring_i[n], ring_q[n]));
    $fclose(data);
    data = $fopen({case_dir, "/", case_name, "_expected.txt"}, "r");
    for (int k = 0; k < symbols; k++) void'($fscanf(data, "%f %f", want_i[k], want_q[k]));
    $fclose(data);
    farrow_case = case_name == "farrow";
    foreach (packed_samples[n]) packed_samples[n] = 0;
    for (int n = 0; n < samples; n++)
      packed_samples[n] = int'({8'h00, SAMPLE_W'(ring_q[n]), SAMPLE_W'(ring_i[n])});
    void'(rbd_fe_timing(
        packed_samples,
        samples,
        start_sample,
        start_frac,
        symbols,
        amplitude,
        kp_shift,
        ki_shift,
        exact_word
    ));
  endtask

  // ==========================================================================
  // Ring model: two clocks or more, samples arriving over time
  // ==========================================================================

  localparam int MAX_RING_LATENCY = 8;

  int            carrier;
  int            ring_latency = 2;
  logic          rsp_valid_pipe   [MAX_RING_LATENCY];
  rbd_ring_rsp_t rsp_pipe         [MAX_RING_LATENCY];

  always @(posedge clk) begin
    rbd_ring_rsp_t response;
    response = '0;
    if (tim_ring_req_valid && tim_ring_req_ready) begin
      response.tag = tim_ring_req.tag;
      check(4 * int'(tim_ring_req.word) < int'(sample_count[tim_ring_req.carrier]),
            "read of a word with no sample held");
      for (int n = 0; n < RING_WORD_SAMPLES; n++) begin
        int index;
        index = 4 * int'(tim_ring_req.word) + n;
        if (index >= int'(sample_count[tim_ring_req.carrier])) begin
          response.data[IQ_W*n+:IQ_W] = {JUNK, JUNK};
        end else if (index < samples) begin
          response.data[IQ_W*n+:IQ_W] = {SAMPLE_W'(ring_q[index]), SAMPLE_W'(ring_i[index])};
        end
      end
      response.status = overrun_mode && other_writes >= 30 ? RING_OVERRUN : RING_OK;
    end
    rsp_valid_pipe[0] <= rst_n && tim_ring_req_valid && tim_ring_req_ready;
    rsp_pipe[0]       <= response;
    for (int k = 1; k < MAX_RING_LATENCY; k++) begin
      rsp_valid_pipe[k] <= rst_n && rsp_valid_pipe[k-1];
      rsp_pipe[k]       <= rsp_pipe[k-1];
    end
  end

  assign tim_ring_rsp_valid = rsp_valid_pipe[ring_latency-1];
  assign tim_ring_rsp       = rsp_pipe[ring_latency-1];

  // ==========================================================================
  // Symbol buffer and tracker stand-in
  // ==========================================================================

  // A busy detector asks for the ring in every clock, and the ring's turn
  // passes to the engine only after each detector read
  always @(posedge clk) begin
    ring_turn <= !(tim_ring_req_valid && tim_ring_req_ready);
  end

  always @(negedge clk) begin
    symbuf_wr_ready    <= full_speed || ($urandom % 4) != 0;
    tim_ring_req_ready <= detector_busy ? ring_turn : full_speed || ($urandom % 5) != 0;
    claim_ready        <= 1'b1;
    mem_event_ready    <= 1'b1;
    region_req_ready   <= !granting && ($urandom % 2) != 0;
  end

  always @(posedge clk) begin
    cycles++;
    if (cycles > WATCHDOG) $fatal(1, "watchdog expired");
    if (rst_n && symbuf_wr_valid && symbuf_wr_ready && checking) begin
      int  k;
      real error;
      k = int'(symbuf_wr.index);
      check(symbuf_wr.tag == case_tag && int'(symbuf_wr.region) == 7, "write tag or region");
      check(k == received, $sformatf("symbol %0d written, %0d expected", k, received));
      check(k < freed_count + REGION_SYMBOLS, "write beyond the free part of the region");
      if (k < symbols) exact_checked++;
      if (k < symbols && symbuf_wr.data != IQ_W'(exact_word[k])) begin
        exact_errors++;
        check(1'b0, $sformatf(
              "%s symbol %0d written %06h, model %06h",
              case_name,
              k,
              symbuf_wr.data,
              IQ_W'(exact_word[k])
              ));
      end
      if (k < symbols) begin
        error = $sqrt(
            (real'($signed(
                symbuf_wr.data[SAMPLE_W-1:0]
            )) - want_i[k]) ** 2 + (real'($signed(
                symbuf_wr.data[IQ_W-1:SAMPLE_W]
            )) - want_q[k]) ** 2
        );
        // The last symbol's late taps can fall past the burst end, where they
        // read zero, so only the model compare covers it in a tracking case
        if (farrow_case || (k >= SETTLE && k < symbols - 1)) begin
          if (error > worst) worst = error;
          check(error <= (farrow_case ? FARROW_TOLERANCE : TRACK_TOLERANCE), $sformatf(
                "%s symbol %0d error %.1f", case_name, k, error));
        end
      end
      received++;
    end
    if (rst_n && claim_valid && claim_ready) begin
      check(overrun_mode || claims_expected, "unexpected claim");
      claims.push_back(claim);
    end
    if (rst_n && mem_event_valid && mem_event_ready) events.push_back(mem_event);
    if (rst_n) events_lost += int'(mem_event_lost);
    if (rst_n && symbuf_wr_valid && symbuf_wr_ready && !checking) begin
      int ctx;
      ctx = int'(symbuf_wr.tag.ctx);
      check(!(stop_armed && symbuf_wr.tag == stopped_tag), "write after the burst was ended");
      check(!(ended[ctx] && symbuf_wr.tag == tracked_tag[ctx]), $sformatf(
            "context %0d written after its burst ended", ctx));
      if (model_all && tracked[ctx] && symbuf_wr.tag == tracked_tag[ctx]) begin
        int k;
        k = int'(symbuf_wr.index);
        check(k == tag_written[ctx], $sformatf(
              "context %0d symbol %0d written, %0d expected", ctx, k, tag_written[ctx]));
        check(k < tag_freed[ctx] + REGION_SYMBOLS, "write beyond the free part of the region");
        exact_checked++;
        if (symbuf_wr.data != IQ_W'(tracked_word[ctx][k])) begin
          exact_errors++;
          check(1'b0, $sformatf(
                "context %0d symbol %0d written %06h, model %06h",
                ctx,
                k,
                symbuf_wr.data,
                IQ_W'(tracked_word[ctx][k])
                ));
        end
      end
      other_writes++;
      if (int'(symbuf_wr.index) == RATE_SKIP) tag_skip_clock[ctx] = cycles;
      tag_last_clock[ctx] = cycles;
      tag_written[ctx]++;
    end
  end

  // The tracker stand-in frees nothing until the region is full, then keeps
  // up. A tracked context is freed as it is written unless it is held.
  always @(posedge clk) begin
    sym_freed_valid <= 1'b0;
    if (rst_n && !hold_freed && received > freed_count) begin
      freed_count = received;
      sym_freed_valid <= 1'b1;
      sym_freed.tag   <= case_tag;
      sym_freed.count <= SYMLEN_W'(received);
    end else if (rst_n && !checking) begin
      for (int c = 0; c < CONTEXTS; c++) begin
        if (tracked[c] && !hold_ctx[c] && tag_written[c] > tag_freed[c]) begin
          tag_freed[c] = tag_written[c];
          sym_freed_valid <= 1'b1;
          sym_freed.tag   <= tracked_tag[c];
          sym_freed.count <= SYMLEN_W'(tag_written[c]);
          break;
        end
      end
    end
  end

  // Grant the region a few clocks after the request
  always @(posedge clk) begin
    region_grant_valid <= 1'b0;
    if (rst_n && region_req_valid && region_req_ready) begin
      rbd_tag_t requested;
      requested = region_req.tag;
      granting  = 1'b1;
      repeat (4) @(posedge clk);
      granting = 1'b0;
      region_grant_valid  <= 1'b1;
      region_grant.tag    <= requested;
      region_grant.pool   <= POOL_SYMBOL;
      region_grant.region <= LREGION_W'(7);
    end
  end

  // Samples arrive one every few clocks
  always @(posedge clk) begin
    for (int c = 0; c < CARRIERS; c++) begin
      if (!rst_n) begin
        sample_count[c] <= SCOUNT_W'(40);
      end else if (filled[c]) begin
        sample_count[c] <= SCOUNT_W'(samples);
      end else if (c == carrier && (cycles % SAMPLE_CLOCKS) == 0 &&
                   int'(sample_count[c]) < (stop_at_end ? tail_samples : samples)) begin
        sample_count[c] <= sample_count[c] + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================

  task automatic send_estimate(input int number);
    case_tag.ctx       = CTX_W'(9 + number);
    case_tag.gen       = GEN_W'(number + 1 + gen_offset);
    est                = '0;
    est.tag            = case_tag;
    est.desc.carrier   = CARRIER_W'(carrier);
    est.desc.burst_len = SYMLEN_W'(symbols);
    est.desc.amplitude = AMP_W'(amplitude);
    est.start_sample   = SCOUNT_W'(start_sample);
    est.start_frac     = FRAC_W'(start_frac);
    est.end_sample     = SCOUNT_W'(start_sample + 2 * symbols);
    est_valid          = 1'b1;
    do @(posedge clk); while (!est_ready);
    @(negedge clk);
    est_valid = 1'b0;
  endtask

  task automatic run_case(input int file, input int number);
    load_case(file);
    run_loaded(number);
  endtask

  // Waits for a symbol count, at most until every sample has arrived and the
  // engine had time to finish
  task automatic wait_received(input int count);
    int waited;
    waited = 0;
    while (received < count && waited < SAMPLE_CLOCKS * samples + END_WAIT) begin
      @(negedge clk);
      waited++;
    end
  endtask

  task automatic run_loaded(input int number);
    ctrl               = '0;
    ctrl.loop_kp_shift = 4'(kp_shift);
    ctrl.loop_ki_shift = 4'(ki_shift);
    carrier            = 3 * number;
    received           = 0;
    freed_count        = 0;
    hold_freed         = 1'b1;
    worst              = 0.0;
    send_estimate(number);

    // The loop shifts are latched with the estimate, so a write to LOOP
    // during the burst must not change a symbol
    ctrl.loop_kp_shift = 4'(kp_shift) ^ 4'd5;
    ctrl.loop_ki_shift = 4'(ki_shift) ^ 4'd9;
    wait_received(symbols < REGION_SYMBOLS ? symbols : REGION_SYMBOLS);
    repeat (200) @(negedge clk);
    check(received == REGION_SYMBOLS || symbols < REGION_SYMBOLS, "full region did not stall");
    hold_freed = 1'b0;
    wait_received(symbols);
    repeat (100) @(negedge clk);
    check(received == symbols, $sformatf("%0d symbols written, %0d expected", received, symbols));
    $display("%s: %0d symbols, largest error %.2f LSB", case_name, received, worst);
  endtask

  // A ring overrun ends one burst with a claim, and a kill ends another
  task automatic run_stop_cases();
    checking     = 1'b0;
    hold_freed   = 1'b0;
    carrier      = 5;
    other_writes = 0;
    overrun_mode = 1'b1;
    send_estimate(2);
    wait (claims.size() > 0);
    stopped_tag = case_tag;
    stop_armed  = 1'b1;
    check(
        claims[0].tag == case_tag && claims[0].outcome == OUT_LATE &&
          claims[0].reason == RSN_RING_OVERRUN,
        "ring overrun claim");
    repeat (300) @(negedge clk);
    overrun_mode = 1'b0;
    stop_armed   = 1'b0;
    other_writes = 0;
    carrier      = 6;
    send_estimate(3);
    wait (other_writes >= 20);
    @(negedge clk);
    kill_valid  = 1'b1;
    kill.tag    = case_tag;
    stopped_tag = case_tag;
    stop_armed  = 1'b1;
    @(negedge clk);
    kill_valid = 1'b0;
    repeat (300) @(negedge clk);
    check(claims.size() == 1, "claims after the kill");
    $display("ring overrun claimed, kill stopped the writes after %0d symbols", other_writes);
  endtask

  // The carrier stops one sample after the burst's last sample, in the
  // middle of a ring word, and that sample reads zero like the rest
  task automatic run_tail_case();
    int file;
    file = $fopen({case_dir, "/cases.txt"}, "r");
    void'($fscanf(file, "%s %d %d %d", case_name, symbols, samples, start_sample));
    $fclose(file);
    tail_samples = start_sample + 2 * symbols + 1;
    check(tail_samples % RING_WORD_SAMPLES != 0, "tail case ends on a whole word");
    stop_at_end = 1'b1;
    file = $fopen({case_dir, "/cases.txt"}, "r");
    run_case(file, 4);
    $fclose(file);
    stop_at_end = 1'b0;
    $display("tail: carrier stopped after %0d samples", tail_samples);
  endtask

  // The carrier stops for good at the burst's last sample, once on a word
  // boundary and once in the middle of a word. Taps past the end read zero,
  // so the burst ends with every symbol equal to the model.
  task automatic run_end_stop(input string name, input int number);
    int file;
    file = $fopen({case_dir, "/cases.txt"}, "r");
    do load_case(file); while (case_name != name);
    $fclose(file);
    tail_samples = start_sample + 2 * symbols;
    stop_at_end  = 1'b1;
    run_loaded(number);
    stop_at_end = 1'b0;
    check(int'(sample_count[carrier]) == tail_samples, $sformatf(
          "%s: carrier holds %0d samples, %0d expected", name, int'(sample_count[carrier]),
          tail_samples));
    $display("end stop: %s carrier stopped after %0d samples, word offset %0d", name,
             tail_samples, tail_samples % RING_WORD_SAMPLES);
  endtask

  task automatic run_end_stops();
    run_end_stop("farrow", 5);
    gen_offset = 20;
    run_end_stop("stop", 3);
    gen_offset = 0;
  endtask

  // Eight bursts on their own carriers with every sample held, from the
  // first estimate to the last write
  task automatic run_parallel(input int number, output real aggregate);
    int first_clock;
    int last_clock;
    int total;
    int first_ctx;
    first_ctx = 9 + number;
    for (int n = 0; n < PARALLEL; n++) begin
      tag_written[first_ctx+n] = 0;
      filled[8+n] = 1'b1;
    end
    repeat (2) @(negedge clk);
    first_clock = cycles;
    for (int n = 0; n < PARALLEL; n++) begin
      carrier = 8 + n;
      send_estimate(number + n);
    end
    total = 0;
    while (total < PARALLEL * RATE_SYMBOLS) begin
      @(negedge clk);
      total = 0;
      for (int n = 0; n < PARALLEL; n++) total += tag_written[first_ctx+n];
    end
    last_clock = 0;
    for (int n = 0; n < PARALLEL; n++) begin
      if (tag_last_clock[first_ctx+n] > last_clock) last_clock = tag_last_clock[first_ctx+n];
    end
    aggregate = real'(total) / real'(last_clock - first_clock);
    repeat (20) @(negedge clk);
  endtask

  // With every sample held and no back-pressure, one context shows the
  // engine's own interval and eight contexts its aggregate rate
  task automatic run_rate_cases();
    int  first_ctx;
    real interval;
    real aggregate;

    stop_armed = 1'b0;
    full_speed = 1'b1;
    symbols    = RATE_SYMBOLS;
    for (int n = 0; n < CONTEXTS; n++) tag_written[n] = 0;

    carrier = 7;
    filled[carrier] = 1'b1;
    repeat (2) @(negedge clk);
    send_estimate(10);
    first_ctx = int'(case_tag.ctx);
    wait (tag_written[first_ctx] >= RATE_SYMBOLS);
    repeat (20) @(negedge clk);
    check(tag_written[first_ctx] == RATE_SYMBOLS, "rate case symbol count");
    interval = real'(tag_last_clock[first_ctx] - tag_skip_clock[first_ctx]) /
        real'(RATE_SYMBOLS - 1 - RATE_SKIP);
    $display("rate: %.2f clocks per symbol for one context", interval);
    check(interval <= CONTEXT_INTERVAL, $sformatf(
          "one context takes %.2f clocks per symbol", interval));

    run_parallel(20, aggregate);
    $display("rate: %.3f symbols per clock over %0d contexts", aggregate, PARALLEL);

    detector_busy = 1'b1;
    run_parallel(30, aggregate);
    detector_busy = 1'b0;
    $display("rate: %.3f symbols per clock over %0d contexts with the detector busy", aggregate,
             PARALLEL);
    check(aggregate >= BUSY_RATE, $sformatf(
          "%.3f symbols per clock with the detector busy", aggregate));

    // The ring may answer later, after its own registers
    for (int latency = 3; latency <= MAX_RING_LATENCY - 2; latency++) begin
      ring_latency  = latency;
      gen_offset    = latency;
      detector_busy = 1'b1;
      run_parallel(30, aggregate);
      detector_busy = 1'b0;
      $display("rate: %.3f symbols per clock with the detector busy, ring latency %0d", aggregate,
               latency);
      check(aggregate >= BUSY_RATE, $sformatf(
            "%.3f symbols per clock with the detector busy, ring latency %0d", aggregate, latency));
    end
    ring_latency = 2;
    gen_offset   = 0;
    full_speed   = 1'b0;
  endtask

  // ==========================================================================
  // State RAM service, kills, allocation and state errors
  // ==========================================================================

  localparam int TRACK_SYMBOLS = 200;
  localparam int SHORT_SYMBOLS = 120;
  localparam int HELD_SYMBOLS = 300;
  localparam int FIRST_TRACKED = 48;
  localparam int MAX_TURNS = 8;
  localparam int LOOP_CORRECTABLE_BIT = 5;
  localparam int LOOP_SECOND_BIT = 9;
  localparam int FETCH_CORRECTABLE_BIT = 3;
  localparam int FETCH_SECOND_BIT = 11;
  localparam int ERROR_WAIT = 3000;

  int       write_clocks    [$];
  int       kill_clock;
  rbd_tag_t kill_tag;
  int       late_writes = 0;

  // A burst ends for the testbench when the engine marks it killed, so that
  // no write of it may follow from that clock on
  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < CONTEXTS; c++) begin
        if (tracked[c] && dut.killed[c] && dut.ctx_gen[c] == tracked_tag[c].gen) ended[c] = 1'b1;
      end
      if (model_all && symbuf_wr_valid && symbuf_wr_ready && tracked[int'(symbuf_wr.tag.ctx)]) begin
        write_clocks.push_back(cycles);
      end
    end
  end

  // No state write-back of a killed burst may land after its kill
  always @(posedge clk) begin
    if (rst_n && kill_clock > 0 && cycles > kill_clock && dut.g_write &&
        dut.g_side.tag == kill_tag) begin
      late_writes++;
    end
  end

  // The drift case moves the strobe and the integrator at every symbol, so
  // that a lost or stale write-back changes every symbol after it
  task automatic load_model_case(input string name);
    int file;
    file = $fopen({case_dir, "/cases.txt"}, "r");
    do load_case(file); while (case_name != name);
    $fclose(file);
    ctrl               = '0;
    ctrl.loop_kp_shift = 4'(kp_shift);
    ctrl.loop_ki_shift = 4'(ki_shift);
  endtask

  // The last symbols depend on the burst end, so each tracked burst has the
  // model run for its own length
  task automatic prepare_tracked(input int ctx, input int gen, input int on_carrier,
                                 input int length);
    rbd_tag_t tag;
    int       word[MAX_SYMBOLS];
    void'(rbd_fe_timing(
        packed_samples,
        samples,
        start_sample,
        start_frac,
        length,
        amplitude,
        kp_shift,
        ki_shift,
        word
    ));
    tracked_word[ctx] = word;
    tag.ctx            = CTX_W'(ctx);
    tag.gen            = GEN_W'(gen);
    tracked[ctx]       = 1'b1;
    tracked_tag[ctx]   = tag;
    ended[ctx]         = 1'b0;
    hold_ctx[ctx]      = 1'b0;
    tag_written[ctx]   = 0;
    tag_freed[ctx]     = 0;
    filled[on_carrier] = 1'b1;
    est                = '0;
    est.tag            = tag;
    est.desc.carrier   = CARRIER_W'(on_carrier);
    est.desc.burst_len = SYMLEN_W'(length);
    est.desc.amplitude = AMP_W'(amplitude);
    est.start_sample   = SCOUNT_W'(start_sample);
    est.start_frac     = FRAC_W'(start_frac);
    est.end_sample     = SCOUNT_W'(start_sample + 2 * length);
  endtask

  // A tracked context on its own carrier, every sample held
  task automatic start_tracked(input int ctx, input int gen, input int on_carrier,
                               input int length);
    prepare_tracked(ctx, gen, on_carrier, length);
    est_valid = 1'b1;
    do @(posedge clk); while (!est_ready);
    @(negedge clk);
    est_valid = 1'b0;
  endtask

  task automatic wait_written(input int ctx, input int count);
    int waited;
    waited = 0;
    while (tag_written[ctx] < count && waited < 20 * count * 8) begin
      @(negedge clk);
      waited++;
    end
    check(tag_written[ctx] == count, $sformatf(
          "context %0d wrote %0d symbols, %0d expected", ctx, tag_written[ctx], count));
  endtask

  // One, two, three and eight contexts served in turn, every symbol equal to
  // the model. Each context takes its eight clocks a symbol, and the engine
  // one symbol a clock with eight of them.
  task automatic run_turns();
    int turns[4] = '{1, 2, 3, MAX_TURNS};
    full_speed = 1'b1;
    model_all  = 1'b1;
    foreach (turns[t]) begin
      int  n;
      int  window_start;
      int  window_end;
      int  in_window;
      real overall;
      n = turns[t];
      write_clocks.delete();
      for (int k = 0; k < n; k++) start_tracked(FIRST_TRACKED + k, t + 1, 8 + k, TRACK_SYMBOLS);
      for (int k = 0; k < n; k++) wait_written(FIRST_TRACKED + k, TRACK_SYMBOLS);
      repeat (20) @(negedge clk);
      window_start = 0;
      window_end   = WATCHDOG;
      for (int k = 0; k < n; k++) begin
        int  ctx;
        real interval;
        ctx = FIRST_TRACKED + k;
        interval = real'(tag_last_clock[ctx] - tag_skip_clock[ctx]) /
            real'(TRACK_SYMBOLS - 1 - RATE_SKIP);
        check(interval <= CONTEXT_INTERVAL, $sformatf(
              "%0d in turn: context %0d takes %.2f clocks per symbol", n, ctx, interval));
        if (tag_skip_clock[ctx] > window_start) window_start = tag_skip_clock[ctx];
        if (tag_last_clock[ctx] < window_end) window_end = tag_last_clock[ctx];
        tracked[ctx] = 1'b0;
      end
      in_window = 0;
      foreach (write_clocks[w]) begin
        if (write_clocks[w] > window_start && write_clocks[w] <= window_end) in_window++;
      end
      overall = real'(in_window) / real'(window_end - window_start);
      $display("turns: %0d contexts, %.3f symbols per clock while all run", n, overall);
      check(overall >= BUSY_RATE * real'(n) / CONTEXT_INTERVAL, $sformatf(
            "%0d contexts in turn give %.3f symbols per clock", n, overall));
    end
    model_all  = 1'b0;
    full_speed = 1'b0;
  endtask

  // A kill lands between a job's state read and its write-back, once in the
  // loop's and once in the fetch's, and the context is allocated again at once
  task automatic run_kills();
    full_speed = 1'b1;
    model_all  = 1'b1;
    for (int round = 0; round < 2; round++) begin
      int victim;
      int other;
      victim = FIRST_TRACKED;
      other  = FIRST_TRACKED + 1;
      start_tracked(victim, 2 * round + 1, 8, TRACK_SYMBOLS);
      start_tracked(other, 2 * round + 1, 9, TRACK_SYMBOLS);
      while (tag_written[victim] < 40) @(negedge clk);
      if (round == 0) begin
        do @(negedge clk); while (!(dut.issue_valid && int'(dut.issue_ctx) == victim));
        repeat (STATE_KILL_DELAY) @(negedge clk);
        check(dut.busy[victim], "kill after the loop's read-modify-write ended");
      end else begin
        do @(negedge clk); while (!(dut.u_fetch.op_read && int'(dut.u_fetch.op_ctx) == victim));
        @(negedge clk);
        check(dut.u_fetch.stage_valid != '0, "kill after the fetch's read-modify-write ended");
      end
      kill_valid = 1'b1;
      kill.tag   = tracked_tag[victim];
      kill_tag   = tracked_tag[victim];
      kill_clock = cycles;
      @(negedge clk);
      kill_valid = 1'b0;
      check(tag_written[victim] < TRACK_SYMBOLS, "kill came after the burst");
      tracked[victim] = 1'b0;
      start_tracked(victim, 2 * round + 2, 10, TRACK_SYMBOLS);
      wait_written(victim, TRACK_SYMBOLS);
      wait_written(other, TRACK_SYMBOLS);
      repeat (20) @(negedge clk);
      tracked[victim] = 1'b0;
      tracked[other]  = 1'b0;
      $display("kill %0d: burst cut in the middle of a read-modify-write, next burst exact", round);
    end
    check(late_writes == 0, $sformatf("%0d state writes of killed bursts", late_writes));
    kill_clock = 0;
    model_all  = 1'b0;
    full_speed = 1'b0;
  endtask

  // An estimate accepted in the clock of another context's write-back, and one
  // in the clock of its own context's last write-back
  task automatic run_allocations();
    int first;
    int second;
    int third;
    int aligned;
    first      = FIRST_TRACKED;
    second     = FIRST_TRACKED + 1;
    third      = FIRST_TRACKED + 2;
    full_speed = 1'b1;
    model_all  = 1'b1;
    start_tracked(first, 5, 8, SHORT_SYMBOLS);
    start_tracked(second, 5, 9, TRACK_SYMBOLS);
    while (tag_written[first] < 20) @(negedge clk);

    prepare_tracked(third, 5, 10, TRACK_SYMBOLS);
    do @(negedge clk); while (!(dut.g_write && est_ready));
    aligned   = int'(dut.g_write && dut.g_ctx != CTX_W'(third));
    est_valid = 1'b1;
    @(negedge clk);
    est_valid = 1'b0;
    check(aligned == 1, "estimate not taken in a write-back clock");

    // The first context, the shortest, ends, and a new burst takes it in the
    // clock in which its last state goes back. No other context is near its
    // end then, so no reach update holds the estimate back.
    est.tag.gen      = GEN_W'(6);
    est.tag.ctx      = CTX_W'(first);
    est.desc.carrier = CARRIER_W'(11);
    filled[11]       = 1'b1;
    do
      @(negedge clk);
    while (
        !(dut.g_write && int'(dut.g_ctx) == first && int'(dut.g_side.loop.count) == SHORT_SYMBOLS));
    check(est_ready, "estimate not ready in the last write-back clock");
    est_valid = 1'b1;
    do @(posedge clk); while (!est_ready);
    @(negedge clk);
    est_valid = 1'b0;
    check(tag_written[first] == SHORT_SYMBOLS, "first burst incomplete at its last write-back");
    tracked_tag[first]  = '{ctx: CTX_W'(first), gen: GEN_W'(6)};
    tracked_word[first] = tracked_word[third];
    tag_written[first]  = 0;
    tag_freed[first]    = 0;

    wait_written(first, TRACK_SYMBOLS);
    wait_written(second, TRACK_SYMBOLS);
    wait_written(third, TRACK_SYMBOLS);
    repeat (20) @(negedge clk);
    tracked[first]  = 1'b0;
    tracked[second] = 1'b0;
    tracked[third]  = 1'b0;
    $display("allocation: estimates taken in write-back clocks, every burst exact");
    model_all  = 1'b0;
    full_speed = 1'b0;
  endtask

  // A state word of a context stalled on a full region is corrupted before
  // its next read. One bit is corrected with every symbol unchanged. Two end
  // only that context, with memory error and one event.
  task automatic run_state_error(input bit fetch_ram, input bit double);
    int             victim;
    int             other;
    int             waited;
    string          name;
    rbd_mem_event_t expected;
    victim = FIRST_TRACKED + 4;
    other = FIRST_TRACKED + 5;
    name = $sformatf("%s %s", fetch_ram ? "fetch" : "loop", double ? "double" : "single");
    model_all = 1'b1;
    events.delete();
    claims.delete();
    prepare_tracked(victim, fetch_ram ? 7 : 8, 12, HELD_SYMBOLS);
    hold_ctx[victim] = 1'b1;
    est_valid = 1'b1;
    do @(posedge clk); while (!est_ready);
    @(negedge clk);
    est_valid = 1'b0;
    start_tracked(other, fetch_ram ? 7 : 8, 13, TRACK_SYMBOLS);
    while (tag_written[victim] < REGION_SYMBOLS) @(negedge clk);
    repeat (300) @(negedge clk);
    check(tag_written[victim] == REGION_SYMBOLS, $sformatf("%s: region did not stall", name));
    check(!dut.u_fetch.want[victim], $sformatf("%s: fetch still busy in the stall", name));

    if (fetch_ram) begin
      dut.u_fetch.u_state.u_ram.g_flops.memory[victim][FETCH_CORRECTABLE_BIT] ^= 1'b1;
      if (double) dut.u_fetch.u_state.u_ram.g_flops.memory[victim][FETCH_SECOND_BIT] ^= 1'b1;
    end else begin
      dut.u_loop_state.u_ram.g_flops.memory[victim][LOOP_CORRECTABLE_BIT] ^= 1'b1;
      if (double) dut.u_loop_state.u_ram.g_flops.memory[victim][LOOP_SECOND_BIT] ^= 1'b1;
    end
    claims_expected = double;
    hold_ctx[victim] = 1'b0;

    waited = 0;
    while (waited < ERROR_WAIT && !(double ? ended[victim] : tag_written[victim] == HELD_SYMBOLS))
    begin
      @(negedge clk);
      waited++;
    end
    wait_written(other, TRACK_SYMBOLS);
    repeat (100) @(negedge clk);

    expected               = '0;
    expected.mem           = MEM_STATE;
    expected.uncorrectable = double;
    expected.address       = (16'(STATE_TIMING) << STATE_UNIT_LSB) | 16'(victim);
    expected.tag           = tracked_tag[victim];
    check(events.size() == 1, $sformatf("%s: %0d state events", name, events.size()));
    if (events.size() > 0) begin
      check(
          {events[0].mem, events[0].uncorrectable, events[0].address, events[0].tag} ==
                {expected.mem, expected.uncorrectable, expected.address, expected.tag},
          $sformatf("%s: event %p", name, events[0]));
      check(events[0].syndrome != '0, $sformatf("%s: event without a syndrome", name));
    end
    if (double) begin
      check(ended[victim], $sformatf("%s: context not ended", name));
      check(tag_written[victim] < HELD_SYMBOLS, $sformatf("%s: burst finished", name));
      check(claims.size() == 1, $sformatf("%s: %0d claims", name, claims.size()));
      if (claims.size() > 0) begin
        check(
            claims[0].tag == tracked_tag[victim] && claims[0].outcome == OUT_MEM_ERROR &&
                  claims[0].reason == RSN_STATE_ECC,
            $sformatf("%s: claim %p", name, claims[0]));
      end
    end else begin
      check(!ended[victim], $sformatf("%s: context ended", name));
      check(tag_written[victim] == HELD_SYMBOLS, $sformatf(
            "%s: %0d symbols written", name, tag_written[victim]));
      check(claims.size() == 0, $sformatf("%s: %0d claims", name, claims.size()));
    end
    $display("state error %s: %0d events, %0d claims, %0d of %0d symbols", name, events.size(),
             claims.size(), tag_written[victim], HELD_SYMBOLS);
    tracked[victim] = 1'b0;
    tracked[other]  = 1'b0;
    claims_expected = 1'b0;
    model_all       = 1'b0;
    claims.delete();
  endtask

  task automatic run_state_cases();
    checking   = 1'b0;
    stop_armed = 1'b0;
    load_model_case("drift");
    run_turns();
    run_kills();
    run_allocations();
    run_state_error(1'b0, 1'b0);
    run_state_error(1'b0, 1'b1);
    run_state_error(1'b1, 1'b0);
    run_state_error(1'b1, 1'b1);
    check(events_lost == 0, $sformatf("%0d state events lost", events_lost));
  endtask

  initial begin
    int file;
    void'($urandom(SEED));
    if (!$value$plusargs("CASE_DIR=%s", case_dir)) $fatal(1, "no CASE_DIR");
    kill_valid = 1'b0;
    kill       = '0;
    est_valid  = 1'b0;
    est        = '0;
    carrier    = 0;
    file       = $fopen({case_dir, "/cases.txt"}, "r");
    if (file == 0) $fatal(1, "no cases.txt");

    // First burst cut by a reset under traffic
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    load_case(file);
    ctrl = '0;
    send_estimate(5);
    repeat (700) @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    $fclose(file);

    // The estimate goes in the first clock after reset
    file     = $fopen({case_dir, "/cases.txt"}, "r");
    rst_n    = 1'b1;
    checking = 1'b1;
    run_case(file, 0);
    run_case(file, 1);
    $fclose(file);
    run_end_stops();
    run_tail_case();
    run_stop_cases();
    run_rate_cases();
    run_state_cases();

    $display("model: %0d writes compared, %0d differ", exact_checked, exact_errors);
    check(exact_checked > 0, "no write compared with the model");
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
