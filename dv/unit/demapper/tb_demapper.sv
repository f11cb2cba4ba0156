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
    int       kind     [MODEL_SYMBOLS];
    int       word     [MODEL_SYMBOLS];
    int       llr      [MODEL_DATA];
    int       metrics  [3];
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

  llr_row_t    llr_rows         [$];
  metric_row_t metric_rows      [$];
  string       case_dir;
  int          errors = 0;
  int          cycles = 0;
  int          llr_seen = 0;
  int          metric_seen = 0;
  bit          checking = 1'b0;
  bit          kill_sent = 1'b0;
  rbd_tag_t    killed_tag;
  rbd_tag_t    last_llr_tag;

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
      llr_rows.push_back(row);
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
      metric_rows.push_back(entry);
    end
    $fclose(file);
    file = $fopen({case_dir, "/killed.txt"}, "r");
    if (file == 0 || $fscanf(file, "%d %d", entry.ctx, entry.gen) != 2) $fatal(1, "no killed.txt");
    killed_tag.ctx = CTX_W'(entry.ctx);
    killed_tag.gen = GEN_W'(entry.gen);
    $fclose(file);
  endtask

  // ==========================================================================
  // Output checking
  // ==========================================================================

  rbd_metric_t metric_beats[$];

  always @(posedge clk) begin
    cycles++;
    if (cycles > WATCHDOG) $fatal(1, "watchdog expired");
    if (rst_n && checking && llr_valid && llr_ready) begin
      if (kill_sent && llr.tag == killed_tag) begin
        check(1'b0, "LLR of a killed burst");
      end else if (llr.tag != killed_tag) begin
        llr_row_t row;
        check(llr_rows.size() > 0, "unexpected LLR beat");
        if (llr_rows.size() > 0) begin
          row = llr_rows.pop_front();
          check(int'(llr.tag.ctx) == row.ctx && int'(llr.tag.gen) == row.gen, "LLR tag");
          check(int'(llr.last) == row.last, "LLR last");
          if (exact_llr.exists(burst_key(llr.tag)) && exact_llr[burst_key(llr.tag)].size() > 0) begin
            int exact;
            exact = exact_llr[burst_key(llr.tag)].pop_front();
            for (int b = 0; b < QM_MAX; b++) begin
              logic signed [CH_LLR_W-1:0] got;
              logic signed [CH_LLR_W-1:0] want;
              got  = llr.llr[b];
              want = b < row.qm ? CH_LLR_W'(exact >> (CH_LLR_W * b)) : '0;
              check(got == want, $sformatf("ctx %0d beat %0d LLR %0d got %0d, model %0d", row.ctx,
                                           llr_seen, b, int'(got), int'(want)));
            end
          end else begin
            check(1'b0, "LLR beat beyond the model's");
          end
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
          llr_seen++;
          last_llr_tag = llr.tag;
        end
      end
    end
    if (rst_n && checking && metric_valid && metric_ready) begin
      check(!(kill_sent && metric.tag == killed_tag), "metric of a killed burst");
      if (metric.tag != killed_tag) metric_beats.push_back(metric);
    end
  end

  task automatic check_metrics();
    check(metric_beats.size() == 3 * metric_rows.size(), $sformatf(
          "metric beats %0d", metric_beats.size()));
    foreach (metric_rows[n]) begin
      metric_row_t row;
      real         esn0;
      real         power;
      real         noise;
      real         spread;
      row = metric_rows[n];
      if (metric_beats.size() < 3 * n + 3) break;
      check(
          metric_beats[3*n].kind == MET_ESN0 && metric_beats[3*n+1].kind == MET_POWER &&
            metric_beats[3*n+2].kind == MET_NOISE,
          "metric kinds");
      check(int'(metric_beats[3*n].tag.ctx) == row.ctx, "metric tag");
      for (int m = 0; m < 3; m++) begin
        logic [METRIC_W-1:0] want;
        want = METRIC_W'(exact_metric[burst_key(metric_beats[3*n].tag)][m]);
        check(metric_beats[3*n+m].value == want, $sformatf(
              "ctx %0d metric %0d got 0x%04h, model 0x%04h", row.ctx, m,
              metric_beats[3*n+m].value, want));
      end
      esn0  = real'($signed(metric_beats[3*n].value)) / 256.0;
      power = real'($signed(metric_beats[3*n+1].value)) / 256.0;
      noise = real'(metric_beats[3*n+2].value);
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
    llr_ready    <= ($urandom % 5) != 0;
    metric_ready <= ($urandom % 3) != 0;
    claim_ready  <= ($urandom % 2) != 0;
  end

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
      ctx_start                 = '0;
      ctx_start.tag.ctx         = CTX_W'(ctx);
      ctx_start.tag.gen         = GEN_W'(gen);
      ctx_start.desc.modulation = rbd_mod_e'(modulation);
      ctx_start.desc.ring_ratio = RATIO_W'(ratio);
      ctx_start.desc.amplitude  = AMP_W'(amplitude);
      ctx_start_valid           = 1'b1;
      @(negedge clk);
    end
    ctx_start_valid = 1'b0;
    $fclose(file);
  endtask

  // Sends the stream; stops after line_limit lines when it is not zero
  task automatic send_stream(input int line_limit);
    int    file;
    int    lines;
    string kind;
    int    ctx;
    int    gen;
    int    sym_kind;
    int    i;
    int    q;
    int    last;
    file  = $fopen({case_dir, "/stream.txt"}, "r");
    lines = 0;
    while ($fscanf(
        file, "%s", kind
    ) == 1 && kind != "E") begin
      if (line_limit != 0 && lines >= line_limit) break;
      lines++;
      if (kind == "K") begin
        void'($fscanf(file, "%d %d", ctx, gen));
        kill_valid   = 1'b1;
        kill.tag.ctx = CTX_W'(ctx);
        kill.tag.gen = GEN_W'(gen);
        @(negedge clk);
        kill_sent  = 1'b1;
        kill_valid = 1'b0;
        continue;
      end
      void'($fscanf(file, "%d %d %d %d %d %d", ctx, gen, sym_kind, i, q, last));
      while (($urandom % 4) == 0) @(negedge clk);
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
    end
    $fclose(file);
  endtask

  initial begin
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

    // First pass cut short by a reset under traffic
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    send_starts(1'b0);
    fork
      send_stream(RESET_LINES);
      begin
        repeat (RESET_LINES) @(negedge clk);
        rst_n = 1'b0;
      end
    join_any
    disable fork;
    wait (!rst_n);
    sym_valid       = 1'b0;
    kill_valid      = 1'b0;
    ctx_start_valid = 1'b0;
    kill_sent       = 1'b0;
    repeat (2) @(negedge clk);

    // Full pass, starting in the first clock after reset
    rst_n    = 1'b1;
    checking = 1'b1;
    send_starts(1'b1);
    send_stream(0);
    repeat (200) @(negedge clk);

    check(llr_rows.size() == 0, $sformatf("%0d LLR beats missing", llr_rows.size()));
    check_metrics();

    // Reset with a data symbol of a context whose estimate is ready held in
    // the input stage. Nothing may come out after the reset.
    sym      = '0;
    sym.tag  = last_llr_tag;
    sym.kind = SYM_DATA;
    repeat (4) @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    repeat (QUIET_CLOCKS) begin
      @(negedge clk);
      check(!llr_valid && !metric_valid, "output after reset without input");
    end
    $display("%0d LLR beats and %0d metrics checked", llr_seen, metric_beats.size());
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
