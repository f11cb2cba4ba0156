// ============================================================================
// tb_demapper.sv : demapper LLRs and estimates against the reference model
// ============================================================================

module tb_demapper;
  import rbd_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam int WATCHDOG = 200_000;
  localparam int SEED = 11;
  localparam int LLR_MAX = 31;
  localparam real LLR_TOLERANCE = 1.01;
  localparam real LLR_RELATIVE = 0.06;
  localparam real DB_TOLERANCE = 0.15;
  localparam real TRUTH_SIGMAS = 4.0;
  localparam real NOISE_RELATIVE = 0.05;
  localparam int RESET_LINES = 400;
  localparam int QUIET_CLOCKS = 60;
  localparam int MODEL_SYMBOLS = 4096;
  localparam int MODEL_DATA = 3794;
  localparam int PHASES = 8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // ==========================================================================
  // Device under test
  // ==========================================================================

  logic           ctx_start_valid;
  rbd_ctx_start_t ctx_start;
  logic           kill_valid;
  rbd_kill_t      kill;
  logic           sym_valid;
  logic           sym_ready;
  rbd_sym_t       sym;
  logic           llr_valid;
  logic           llr_ready;
  rbd_llr_beat_t  llr;
  logic           metric_valid;
  logic           metric_ready;
  rbd_metric_t    metric;
  logic           claim_valid;
  logic           claim_ready;
  rbd_claim_t     claim;
  logic           mem_event_valid;
  logic           mem_event_ready;
  rbd_mem_event_t mem_event;
  logic           mem_event_lost;

  rbd_demapper dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctx_start_valid(ctx_start_valid),
      .ctx_start      (ctx_start),
      .kill_valid     (kill_valid),
      .kill           (kill),
      .sym_valid      (sym_valid),
      .sym_ready      (sym_ready),
      .sym            (sym),
      .llr_valid      (llr_valid),
      .llr_ready      (llr_ready),
      .llr            (llr),
      .metric_valid   (metric_valid),
      .metric_ready   (metric_ready),
      .metric         (metric),
      .claim_valid    (claim_valid),
      .claim_ready    (claim_ready),
      .claim          (claim),
      .mem_event_valid(mem_event_valid),
      .mem_event_ready(mem_event_ready),
      .mem_event      (mem_event),
      .mem_event_lost (mem_event_lost)
  );

  // ==========================================================================
  // Fixed-point model
  // ==========================================================================

  import "DPI-C" function int rbd_model_demap(
    input int modulation,
    input int ring_ratio,
    input int amplitude,
    input int data_symbols,
    input int kind[MODEL_SYMBOLS],
    input int word[MODEL_SYMBOLS],
    input int count,
    output int llr[MODEL_DATA],
    output int metrics[3]
  );

  // Expected beats and metrics of each burst, by context and generation
  int exact_llr   [int][$];
  int exact_metric[int][3];

  function automatic int burst_key(rbd_tag_t tag);
    return int'(tag.ctx) * (1 << GEN_W) + int'(tag.gen);
  endfunction

  task automatic load_model();
    int       file;
    int       ctx;
    int       gen;
    int       modulation;
    int       ratio;
    int       amplitude;
    int       data;
    int       count;
    int       kind       [MODEL_SYMBOLS];
    int       word       [MODEL_SYMBOLS];
    int       llr        [   MODEL_DATA];
    int       metrics    [            3];
    int       beats;
    rbd_tag_t tag;
    file = $fopen({case_dir, "/model_in.txt"}, "r");
    if (file == 0) $fatal(1, "no model_in.txt");
    while ($fscanf(
        file, "%d %d %d %d %d %d %d", ctx, gen, modulation, ratio, amplitude, data, count
    ) == 7) begin
      for (int n = 0; n < count; n++) void'($fscanf(file, "%d %d", kind[n], word[n]));
      beats = rbd_model_demap(modulation, ratio, amplitude, data, kind, word, count, llr, metrics);
      if (beats != data) $fatal(1, "model returned %0d beats for %0d data symbols", beats, data);
      tag.ctx = CTX_W'(ctx);
      tag.gen = GEN_W'(gen);
      exact_llr[burst_key(tag)] = {};
      for (int n = 0; n < beats; n++) exact_llr[burst_key(tag)].push_back(llr[n]);
      exact_metric[burst_key(tag)] = metrics;
    end
    $fclose(file);
  endtask

  // ==========================================================================
  // Expected values
  // ==========================================================================

  typedef struct {
    int  ctx;
    int  gen;
    int  qm;
    real value[QM_MAX];
    int  last;
  } llr_row_t;

  typedef struct {
    int  ctx;
    int  gen;
    real esn0;
    real power;
    real noise;
    real truth;
    int  known;
  } metric_row_t;

  // Per burst: the reference rows, whether a kill or an uncorrectable word
  // cut it, and what it produced
  llr_row_t    llr_rows             [int] [$];
  metric_row_t metric_rows          [int];
  rbd_metric_t metric_beats         [int] [$];
  bit          killed_burst         [int];
  bit          broken_burst         [int];
  int          data_sent            [int];
  int          beats_seen           [int];
  int          beats_allowed        [int];
  int          claims_seen          [int];
  int          events_seen          [int];
  int          corrected_seen       [int];
  string       case_dir;
  int          errors = 0;
  int          cycles = 0;
  int          llr_seen = 0;
  int          metric_seen = 0;
  int          checked_clocks = 0;
  int          events_lost = 0;
  int          flips_reported = 0;
  int          flips_unreported = 0;
  bit          checking = 1'b0;
  bit          stall_check = 1'b0;
  int          ready_mode = 1;
  bit          gaps = 1'b1;
  rbd_tag_t    last_llr_tag;
  rbd_tag_t    kill_requests        [$];

  task automatic check(input bit condition, input string message);
    if (!condition) begin
      errors++;
      if (errors < 20) $display("ERROR %0t: %s", $time, message);
    end
  endtask

  function automatic real absolute(real value);
    return value < 0.0 ? -value : value;
  endfunction

  function automatic real clamp_llr(real value);
    if (value > LLR_MAX) return LLR_MAX;
    if (value < -LLR_MAX) return -LLR_MAX;
    return value;
  endfunction

  function automatic int key_of(int ctx, int gen);
    rbd_tag_t tag;
    tag.ctx = CTX_W'(ctx);
    tag.gen = GEN_W'(gen);
    return burst_key(tag);
  endfunction

  task automatic load_expected();
    int          file;
    llr_row_t    row;
    metric_row_t entry;
    file = $fopen({case_dir, "/expected_llr.txt"}, "r");
    if (file == 0) $fatal(1, "no expected_llr.txt");
    while ($fscanf(
        file,
        "%d %d %d %f %f %f %f %d",
        row.ctx,
        row.gen,
        row.qm,
        row.value[0],
        row.value[1],
        row.value[2],
        row.value[3],
        row.last
    ) == 8) begin
      llr_rows[key_of(row.ctx, row.gen)].push_back(row);
    end
    $fclose(file);
    file = $fopen({case_dir, "/expected_metric.txt"}, "r");
    if (file == 0) $fatal(1, "no expected_metric.txt");
    while ($fscanf(
        file,
        "%d %d %f %f %f %f %d",
        entry.ctx,
        entry.gen,
        entry.esn0,
        entry.power,
        entry.noise,
        entry.truth,
        entry.known
    ) == 7) begin
      metric_rows[key_of(entry.ctx, entry.gen)] = entry;
    end
    $fclose(file);
  endtask

  // ==========================================================================
  // Output checking
  // ==========================================================================

  function automatic bit cut(int key);
    return (killed_burst.exists(key) && killed_burst[key]) ||
        (broken_burst.exists(key) && broken_burst[key]);
  endfunction

  task automatic check_llr();
    int key;
    int exact;
    key = burst_key(llr.tag);
    check(!(killed_burst.exists(key) && killed_burst[key]), $sformatf(
          "LLR of killed burst ctx %0d", llr.tag.ctx));
    if (!beats_seen.exists(key)) beats_seen[key] = 0;
    beats_seen[key]++;
    if (broken_burst.exists(key) && broken_burst[key]) begin
      check(beats_seen[key] <= beats_allowed[key], $sformatf(
            "LLR of ctx %0d after its uncorrectable word", llr.tag.ctx));
    end
    if (exact_llr.exists(key) && exact_llr[key].size() > 0) begin
      exact = exact_llr[key].pop_front();
      for (int b = 0; b < QM_MAX; b++) begin
        logic signed [CH_LLR_W-1:0] got;
        logic signed [CH_LLR_W-1:0] want;
        got  = llr.llr[b];
        want = CH_LLR_W'(exact >> (CH_LLR_W * b));
        check(got == want, $sformatf(
              "ctx %0d beat %0d LLR %0d got %0d, model %0d",
              llr.tag.ctx,
              beats_seen[key],
              b,
              int'(got),
              int'(want)
              ));
      end
    end else begin
      check(1'b0, $sformatf("ctx %0d LLR beat beyond the model's", llr.tag.ctx));
    end
    if (llr_rows.exists(key) && llr_rows[key].size() > 0) begin
      llr_row_t row;
      row = llr_rows[key].pop_front();
      check(int'(llr.last) == row.last, "LLR last");
      for (int b = 0; b < QM_MAX; b++) begin
        int  got;
        real want;
        got  = int'($signed(llr.llr[b]));
        want = clamp_llr(row.value[b]);
        if (b >= row.qm) begin
          check(got == 0, "LLR above qm not zero");
        end else begin
          check(absolute(real'(got) - want) <= LLR_TOLERANCE + LLR_RELATIVE * absolute(want),
                $sformatf("ctx %0d LLR %0d got %0d want %.2f", row.ctx, b, got, want));
        end
      end
    end else if (llr_rows.exists(key) && !cut(key)) begin
      check(1'b0, $sformatf("ctx %0d unexpected LLR beat", llr.tag.ctx));
    end
    llr_seen++;
    last_llr_tag = llr.tag;
  endtask

  always @(posedge clk) begin
    cycles++;
    if (cycles > WATCHDOG) $fatal(1, "watchdog expired");
    if (rst_n && checking && llr_valid && llr_ready) check_llr();
    if (rst_n && checking && metric_valid && metric_ready) begin
      int key;
      key = burst_key(metric.tag);
      check(!(killed_burst.exists(key) && killed_burst[key]), $sformatf(
            "metric of killed burst ctx %0d", metric.tag.ctx));
      metric_beats[key].push_back(metric);
      metric_seen++;
    end
    if (rst_n && checking && claim_valid && claim_ready) begin
      int key;
      key = burst_key(claim.tag);
      check(claim.outcome == OUT_MEM_ERROR && claim.reason == RSN_STATE_ECC, "claim outcome");
      check(broken_burst.exists(key) && broken_burst[key], $sformatf(
            "claim for ctx %0d without an uncorrectable word", claim.tag.ctx));
      if (!claims_seen.exists(key)) claims_seen[key] = 0;
      claims_seen[key]++;
    end
    if (rst_n && checking && mem_event_valid) begin
      int key;
      key = burst_key(mem_event.tag);
      check(mem_event.mem == MEM_STATE, "event memory");
      check(mem_event.address == (16'(mem_event.tag.ctx) | (16'(STATE_DEMAPPER) << STATE_UNIT_LSB)),
            $sformatf("event address 0x%04h", mem_event.address));
      check(mem_event.syndrome != '0, "event syndrome");
      check(mem_event_lost == !mem_event_ready, "event lost flag");
      if (!mem_event_ready) begin
        events_lost++;
      end else if (mem_event.uncorrectable) begin
        check(broken_burst.exists(key) && broken_burst[key], $sformatf(
              "uncorrectable event for ctx %0d", mem_event.tag.ctx));
        if (!events_seen.exists(key)) events_seen[key] = 0;
        events_seen[key]++;
      end else begin
        if (!corrected_seen.exists(key)) corrected_seen[key] = 0;
        corrected_seen[key]++;
      end
    end
    if (rst_n && !mem_event_valid) check(!mem_event_lost, "event lost without an event");
    if (rst_n && stall_check && sym_valid) checked_clocks++;
    if (rst_n && stall_check && sym_valid && !sym_ready) begin
      check(1'b0, $sformatf("input stalled with ctx %0d symbols in turn", sym.tag.ctx));
    end
  end

  // Every burst that was not cut produced exactly the model's output
  task automatic check_bursts();
    foreach (exact_llr[key]) begin
      if (!cut(key) && data_sent.exists(key)) begin
        check(exact_llr[key].size() == 0, $sformatf(
              "burst %0d: %0d LLR beats missing", key, exact_llr[key].size()));
        if (llr_rows.exists(key)) check(llr_rows[key].size() == 0, "LLR rows left");
        check(!claims_seen.exists(key), $sformatf("burst %0d claimed", key));
      end
    end
    foreach (broken_burst[key]) begin
      check(claims_seen.exists(key) && claims_seen[key] == 1, $sformatf(
            "burst %0d: %0d claims", key, claims_seen.exists(key) ? claims_seen[key] : 0));
      check(
          events_seen.exists(key) && events_seen[key] == 1, $sformatf(
          "burst %0d: %0d uncorrectable events", key, events_seen.exists(key) ? events_seen[key] : 0
          ));
      check((beats_seen.exists(key) ? beats_seen[key] : 0) == beats_allowed[key], $sformatf(
            "burst %0d: %0d LLR beats, %0d before its error",
            key,
            beats_seen.exists(
                key
            ) ? beats_seen[key] : 0,
            beats_allowed[key]
            ));
    end
  endtask

  task automatic check_metrics();
    foreach (exact_metric[key]) begin
      metric_row_t row;
      real         esn0;
      real         power;
      real         noise;
      real         spread;
      if (!data_sent.exists(key)) continue;
      if (!metric_beats.exists(key)) metric_beats[key] = {};
      if (cut(key)) begin
        check(metric_beats[key].size() == 0 || metric_beats[key].size() == 3, $sformatf(
              "burst %0d: %0d metric beats", key, metric_beats[key].size()));
      end else begin
        check(metric_beats[key].size() == 3, $sformatf(
              "burst %0d: %0d metric beats", key, metric_beats[key].size()));
      end
      if (metric_beats[key].size() != 3) continue;
      check(
          metric_beats[key][0].kind == MET_ESN0 && metric_beats[key][1].kind == MET_POWER &&
            metric_beats[key][2].kind == MET_NOISE,
          "metric kinds");
      for (int m = 0; m < 3; m++) begin
        logic [METRIC_W-1:0] want;
        want = METRIC_W'(exact_metric[key][m]);
        check(metric_beats[key][m].value == want, $sformatf(
              "burst %0d metric %0d got 0x%04h, model 0x%04h",
              key,
              m,
              metric_beats[key][m].value,
              want
              ));
      end
      if (!metric_rows.exists(key)) continue;
      row   = metric_rows[key];
      esn0  = real'($signed(metric_beats[key][0].value)) / 256.0;
      power = real'($signed(metric_beats[key][1].value)) / 256.0;
      noise = real'(metric_beats[key][2].value);
      check(absolute(esn0 - row.esn0) <= DB_TOLERANCE, $sformatf(
            "Es/N0 %.3f model %.3f", esn0, row.esn0));
      // Standard deviation of the data-aided estimate in dB over the known symbols
      spread = 4.343 * $sqrt((1.0 + 2.0 / (10.0 ** (row.truth / 10.0))) / real'(row.known));
      check(absolute(esn0 - row.truth) <= TRUTH_SIGMAS * spread, $sformatf(
            "Es/N0 %.3f true %.3f", esn0, row.truth));
      check(absolute(power - row.power) <= DB_TOLERANCE, $sformatf(
            "power %.3f model %.3f", power, row.power));
      check(absolute(noise - row.noise) <= 1.0 + NOISE_RELATIVE * row.noise, $sformatf(
            "noise %.1f model %.1f", noise, row.noise));
      $display("burst ctx %0d: Es/N0 %.2f dB (model %.2f, true %.2f), power %.2f dB, noise %.1f",
               row.ctx, esn0, row.esn0, row.truth, power, noise);
    end
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  always @(negedge clk) begin
    case (ready_mode)
      0: llr_ready <= 1'b1;
      1: llr_ready <= ($urandom % 5) != 0;
      default: llr_ready <= 1'b0;
    endcase
    metric_ready <= ($urandom % 3) != 0;
    claim_ready  <= ($urandom % 2) != 0;
  end

  // A kill is driven for one clock beside the symbol stream, and the burst
  // counts as killed from the clock after it
  always @(negedge clk) begin
    if (kill_valid) begin
      killed_burst[burst_key(kill.tag)] = 1'b1;
      kill_valid = 1'b0;
    end
    if (kill_requests.size() > 0) begin
      kill       = '0;
      kill.tag   = kill_requests.pop_front();
      kill_valid = 1'b1;
    end
  end

  task automatic start_context(input int ctx, input int gen, input int modulation, input int ratio,
                               input int amplitude);
    ctx_start                 = '0;
    ctx_start.tag.ctx         = CTX_W'(ctx);
    ctx_start.tag.gen         = GEN_W'(gen);
    ctx_start.desc.modulation = rbd_mod_e'(modulation);
    ctx_start.desc.ring_ratio = RATIO_W'(ratio);
    ctx_start.desc.amplitude  = AMP_W'(amplitude);
    ctx_start_valid           = 1'b1;
    @(negedge clk);
    ctx_start_valid = 1'b0;
  endtask

  task automatic send_starts(input bit first_clock);
    int file;
    int ctx;
    int gen;
    int modulation;
    int ratio;
    int amplitude;
    file = $fopen({case_dir, "/bursts.txt"}, "r");
    if (file == 0) $fatal(1, "no bursts.txt");
    if (!first_clock) @(negedge clk);
    while ($fscanf(
        file, "%d %d %d %d %d", ctx, gen, modulation, ratio, amplitude
    ) == 5) begin
      start_context(ctx, gen, modulation, ratio, amplitude);
    end
    $fclose(file);
  endtask

  task automatic send_symbol(input int ctx, input int gen, input int sym_kind, input int i,
                             input int q, input int last);
    if (gaps) while (($urandom % 4) == 0) @(negedge clk);
    sym_valid   = 1'b1;
    sym.tag.ctx = CTX_W'(ctx);
    sym.tag.gen = GEN_W'(gen);
    sym.kind    = rbd_sym_kind_e'(sym_kind);
    sym.i       = SAMPLE_W'(i);
    sym.q       = SAMPLE_W'(q);
    sym.last    = last[0];
    do @(posedge clk); while (!sym_ready);
    @(negedge clk);
    sym_valid = 1'b0;
    if (sym_kind == int'(SYM_DATA)) begin
      if (!data_sent.exists(key_of(ctx, gen))) data_sent[key_of(ctx, gen)] = 0;
      data_sent[key_of(ctx, gen)]++;
    end
  endtask

  // Flips stored bits of a context's word in the state RAM's array
  task automatic flip(input int ctx, input int bits[$]);
    foreach (bits[n]) dut.u_state.u_ram.g_flops.memory[ctx][bits[n]] ^= 1'b1;
  endtask

  // Sends the lines of an open stream file up to its next end line; stops
  // after line_limit lines when that is not zero. Returns 0 at the end of
  // the file.
  function automatic int open_stream(input string name);
    int file;
    file = $fopen({case_dir, "/", name}, "r");
    if (file == 0) $fatal(1, "no %s", name);
    return file;
  endfunction

  task automatic send_stream(input int file, input int line_limit, output bit more);
    int       lines;
    string    kind;
    int       ctx;
    int       gen;
    int       sym_kind;
    int       i;
    int       q;
    int       last;
    int       value;
    int       modulation;
    int       ratio;
    int       amplitude;
    int       bits       [$];
    rbd_tag_t tag;
    lines = 0;
    more  = 1'b0;
    while ($fscanf(
        file, "%s", kind
    ) == 1) begin
      if (kind == "E") begin
        more = 1'b1;
        break;
      end
      if (line_limit != 0 && lines >= line_limit) break;
      lines++;
      case (kind)
        "K": begin
          void'($fscanf(file, "%d %d", ctx, gen));
          tag.ctx = CTX_W'(ctx);
          tag.gen = GEN_W'(gen);
          kill_requests.push_back(tag);
        end
        "A": begin
          void'($fscanf(file, "%d %d %d %d %d", ctx, gen, modulation, ratio, amplitude));
          start_context(ctx, gen, modulation, ratio, amplitude);
        end
        "M": begin
          void'($fscanf(file, "%d", value));
          gaps = value != 0;
        end
        "R": void'($fscanf(file, "%d", ready_mode));
        "W": begin
          void'($fscanf(file, "%d", value));
          repeat (value) @(negedge clk);
        end
        "T": begin
          void'($fscanf(file, "%d", value));
          stall_check = value != 0;
        end
        "L": begin
          void'($fscanf(file, "%d", value));
          mem_event_ready = value != 0;
        end
        "F": begin
          void'($fscanf(file, "%d %d", ctx, value));
          bits = {};
          repeat (value) begin
            void'($fscanf(file, "%d", i));
            bits.push_back(i);
          end
          flip(ctx, bits);
          if (value == 1 && mem_event_ready) flips_reported++;
          if (value == 1 && !mem_event_ready) flips_unreported++;
        end
        "C": begin
          void'($fscanf(file, "%d %d", ctx, gen));
          broken_burst[key_of(ctx, gen)] = 1'b1;
          beats_allowed[key_of(ctx, gen)] = data_sent.exists(key_of(ctx, gen)) ?
              data_sent[key_of(ctx, gen)] : 0;
        end
        default: begin
          void'($fscanf(file, "%d %d %d %d %d %d", ctx, gen, sym_kind, i, q, last));
          send_symbol(ctx, gen, sym_kind, i, q, last);
        end
      endcase
    end
    stall_check = 1'b0;
  endtask

  initial begin
    int stream;
    bit more;
    int phases;
    phases = 0;
    void'($urandom(SEED));
    if (!$value$plusargs("CASE_DIR=%s", case_dir)) $fatal(1, "no CASE_DIR");
    load_expected();
    load_model();
    ctx_start_valid = 1'b0;
    kill_valid      = 1'b0;
    sym_valid       = 1'b0;
    ctx_start       = '0;
    kill            = '0;
    sym             = '0;
    mem_event_ready = 1'b1;

    // First pass cut short by a reset under traffic
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    send_starts(1'b0);
    stream = open_stream("stream.txt");
    fork
      send_stream(stream, RESET_LINES, more);
      begin
        repeat (RESET_LINES) @(negedge clk);
        rst_n = 1'b0;
      end
    join_any
    disable fork;
    $fclose(stream);
    wait (!rst_n);
    sym_valid       = 1'b0;
    ctx_start_valid = 1'b0;
    kill_requests   = {};
    killed_burst.delete();
    data_sent.delete();
    repeat (2) @(negedge clk);
    kill_valid = 1'b0;

    // Full pass, starting in the first clock after reset
    rst_n    = 1'b1;
    checking = 1'b1;
    send_starts(1'b1);
    stream = open_stream("stream.txt");
    send_stream(stream, 0, more);
    $fclose(stream);
    repeat (200) @(negedge clk);

    // One context back to back, then two and three in turn, kills and
    // state RAM errors, each phase drained before the next
    stream = open_stream("phases.txt");
    forever begin
      send_stream(stream, 0, more);
      if (!more) break;
      repeat (200) @(negedge clk);
      phases++;
    end
    $fclose(stream);
    check(phases == PHASES, $sformatf("%0d phases", phases));

    check_bursts();
    check_metrics();
    check(events_lost == flips_unreported, $sformatf(
          "%0d events lost, %0d expected", events_lost, flips_unreported));
    begin
      int corrected;
      corrected = 0;
      foreach (corrected_seen[key]) corrected += corrected_seen[key];
      check(corrected == flips_reported, $sformatf(
            "%0d corrected events, %0d expected", corrected, flips_reported));
    end

    // Reset with a data symbol of a context whose estimate is ready held in
    // the input stage. Nothing may come out after the reset.
    ready_mode = 1;
    sym        = '0;
    sym.tag    = last_llr_tag;
    sym.kind   = SYM_DATA;
    repeat (4) @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    repeat (QUIET_CLOCKS) begin
      @(negedge clk);
      check(!llr_valid && !metric_valid, "output after reset without input");
    end
    $display("%0d LLR beats, %0d metrics, %0d claims and %0d memory events checked", llr_seen,
             metric_seen, claims_seen.size(), events_seen.size() + corrected_seen.size());
    $display("%0d clocks of symbols in turn without a stall, %0d events lost", checked_clocks,
             events_lost);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
