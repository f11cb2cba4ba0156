// ============================================================================
// tb_phase_tracker.sv : phase tracker with the symbol buffer, slip repair
// ============================================================================

module tb_phase_tracker
  import rbd_pkg::*;
#(
    parameter int BURSTS      = 9,
    parameter int MAX_SYMBOLS = 1400,
    parameter int WATCHDOG    = 400_000,
    // Clocks added to the symbol buffer's read response
    parameter int RESPONSE_DELAY = 0
);

  // Fixed-point model of the tracker
  import "DPI-C" function int rbd_model_track(
    input int modulation,
    input int data_symbols,
    input int freq,
    input int phase,
    input int word[4096],
    output int kind[4096],
    output int emitted[4096],
    output int position[4096],
    output int slips
  );

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam int SEED = 3;
  localparam int TAIL_LIMIT = 290;  // tracker share of the 300-clock tail
  localparam int TAIL_BUDGET = 300;  // last write to the demapper's last beat
  localparam int LLR_HOLD = 3000;
  localparam int REGION_SYMBOLS = 256;
  localparam real TOLERANCE = 24.0;  // LSB, about 2.7 degrees at SYMBOL_RMS
  localparam int KILL_AFTER = 120;
  localparam int RESET_CYCLES = 1500;
  localparam int WRITE_SPACING = 8;  // clocks between symbols of one burst at full rate

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // ==========================================================================
  // Device under test and symbol buffer
  // ==========================================================================

  rbd_ctrl_t         ctrl;
  logic              ctx_start_valid;
  rbd_ctx_start_t    ctx_start;
  logic              kill_valid;
  rbd_kill_t         kill;
  logic              write_kill_valid;
  rbd_kill_t         write_kill;
  logic              probe_kill_valid = 1'b0;
  rbd_kill_t         probe_kill;
  logic              est_valid;
  logic              est_ready;
  rbd_est_t          est;
  logic              region_grant_valid;
  rbd_region_t       region_grant;
  rbd_region_event_t region_event;
  logic              sym_written_valid;
  rbd_sym_count_t    sym_written;
  logic              sym_freed_valid;
  rbd_sym_count_t    sym_freed;
  logic              symbuf_wr_valid;
  logic              symbuf_wr_ready;
  rbd_symbuf_wr_t    symbuf_wr;
  logic              symbuf_rd_valid;
  logic              symbuf_rd_ready;
  rbd_symbuf_rd_t    symbuf_rd;
  logic              symbuf_rsp_valid;
  rbd_symbuf_rsp_t   symbuf_rsp;
  logic              buffer_rsp_valid;
  rbd_symbuf_rsp_t   buffer_rsp;
  logic              sym_valid;
  logic              sym_ready;
  rbd_sym_t          sym;
  logic              region_release_valid;
  logic              region_release_ready;
  rbd_region_t       region_release;
  logic              metric_valid;
  logic              metric_ready;
  rbd_metric_t       metric;
  logic              claim_valid;
  rbd_claim_t        claim;
  logic              mem_event_valid;
  rbd_mem_event_t    mem_event;
  logic              sweep_done;
  logic              track_claim_valid;
  rbd_claim_t        track_claim;
  logic              track_event_valid;
  rbd_mem_event_t    track_event;
  logic        [1:0] track_event_lost;

  // Kills come from the writer and from the probes of the state RAM passes,
  // which stand in for the context manager
  assign kill_valid = write_kill_valid || probe_kill_valid;
  assign kill       = probe_kill_valid ? probe_kill : write_kill;

  assign region_event.grant  = 1'b1;
  assign region_event.region = region_grant;

  rbd_symbuf u_symbuf (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctrl              (ctrl),
      .symbuf_wr_valid   (symbuf_wr_valid),
      .symbuf_wr_ready   (symbuf_wr_ready),
      .symbuf_wr         (symbuf_wr),
      .symbuf_rd_valid   (symbuf_rd_valid),
      .symbuf_rd_ready   (symbuf_rd_ready),
      .symbuf_rd         (symbuf_rd),
      .symbuf_rsp_valid  (buffer_rsp_valid),
      .symbuf_rsp        (buffer_rsp),
      .region_event_valid(region_grant_valid),
      .region_event      (region_event),
      .kill_valid        (kill_valid),
      .kill              (kill),
      .claim_valid       (claim_valid),
      .claim_ready       (1'b1),
      .claim             (claim),
      .mem_event_valid   (mem_event_valid),
      .mem_event_ready   (1'b1),
      .mem_event         (mem_event),
      .sweep_done        (sweep_done)
  );

  // Response delay line
  logic            delay_valid[RESPONSE_DELAY+1];
  rbd_symbuf_rsp_t delay_rsp  [RESPONSE_DELAY+1];

  assign delay_valid[0]   = buffer_rsp_valid;
  assign delay_rsp[0]     = buffer_rsp;
  assign symbuf_rsp_valid = delay_valid[RESPONSE_DELAY];
  assign symbuf_rsp       = delay_rsp[RESPONSE_DELAY];

  for (genvar d = 1; d <= RESPONSE_DELAY; d++) begin : g_delay
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) delay_valid[d] <= 1'b0;
      else delay_valid[d] <= delay_valid[d-1];
    end
    always_ff @(posedge clk) delay_rsp[d] <= delay_rsp[d-1];
  end

  // LLR regions are granted a clock after the request is taken, as the
  // region pool does, unless the test holds them back
  logic              region_req_valid;
  logic              region_req_ready;
  rbd_region_req_t   region_req;
  logic              llr_grant_valid = 1'b0;
  rbd_region_t       llr_grant;
  logic              llr_hold = 1'b0;
  logic              any_grant_valid;
  rbd_region_t       any_grant;
  int                llr_requests = 0;

  assign region_req_ready = !llr_hold && !region_grant_valid;
  assign any_grant_valid  = region_grant_valid || llr_grant_valid;
  assign any_grant        = region_grant_valid ? region_grant : llr_grant;

  always @(posedge clk) begin
    llr_grant_valid <= rst_n && region_req_valid && region_req_ready;
    llr_grant.tag    <= region_req.tag;
    llr_grant.pool   <= POOL_LLR;
    llr_grant.region <= '0;
    if (rst_n && region_req_valid && region_req_ready) begin
      llr_requests++;
      for (int b = 0; b < BURSTS; b++) begin
        if (int'(region_req.tag.ctx) == burst_ctx[b] && int'(region_req.tag.gen) == burst_gen[b])
        begin
          if (checking) begin
            check(!granted[b], $sformatf("second LLR region request for ctx %0d", burst_ctx[b]));
            check(written[b] >= PREAMBLE_SYMBOLS, $sformatf(
                  "LLR region request for ctx %0d after %0d symbols, before its first data symbol",
                  burst_ctx[b], written[b]));
          end
          granted[b] = 1'b1;
        end
      end
      if (region_req.pool != POOL_LLR) begin
        $display("ERROR: region request for the symbol pool");
        $fatal(1, "bad region request");
      end
    end
  end

  rbd_phase_tracker dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctx_start_valid     (ctx_start_valid),
      .ctx_start           (ctx_start),
      .kill_valid          (kill_valid),
      .kill                (kill),
      .est_valid           (est_valid),
      .est_ready           (est_ready),
      .est                 (est),
      .region_grant_valid  (any_grant_valid),
      .region_grant        (any_grant),
      .symbuf_wr_valid     (symbuf_wr_valid),
      .symbuf_wr_ready     (symbuf_wr_ready),
      .symbuf_wr           (symbuf_wr),
      .sym_written_valid   (sym_written_valid),
      .sym_written         (sym_written),
      .sym_freed_valid     (sym_freed_valid),
      .sym_freed           (sym_freed),
      .symbuf_rd_valid     (symbuf_rd_valid),
      .symbuf_rd_ready     (symbuf_rd_ready),
      .symbuf_rd           (symbuf_rd),
      .symbuf_rsp_valid    (symbuf_rsp_valid),
      .symbuf_rsp          (symbuf_rsp),
      .sym_valid           (sym_valid),
      .sym_ready           (sym_ready),
      .sym                 (sym),
      .region_req_valid    (region_req_valid),
      .region_req_ready    (region_req_ready),
      .region_req          (region_req),
      .region_release_valid(region_release_valid),
      .region_release_ready(region_release_ready),
      .region_release      (region_release),
      .metric_valid        (metric_valid),
      .metric_ready        (metric_ready),
      .metric              (metric),
      .claim_valid         (track_claim_valid),
      .claim_ready         (1'b1),
      .claim               (track_claim),
      .mem_event_valid     (track_event_valid),
      .mem_event_ready     (1'b1),
      .mem_event           (track_event),
      .mem_event_lost      (track_event_lost)
  );

  // The demapper takes the tracker's symbols only while the burst alone is
  // measured, so that its pace does not change the other passes
  logic          demap_feed = 1'b0;
  logic          tb_sym_ready;
  logic          demap_sym_ready;
  logic          llr_valid;
  rbd_llr_beat_t llr;
  logic          demap_metric_valid;
  rbd_metric_t   demap_metric;

  assign sym_ready = demap_feed ? demap_sym_ready : tb_sym_ready;

  rbd_demapper u_demapper (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctx_start_valid(ctx_start_valid),
      .ctx_start      (ctx_start),
      .kill_valid     (kill_valid),
      .kill           (kill),
      .sym_valid      (sym_valid && demap_feed),
      .sym_ready      (demap_sym_ready),
      .sym            (sym),
      .llr_valid      (llr_valid),
      .llr_ready      (1'b1),
      .llr            (llr),
      .metric_valid   (demap_metric_valid),
      .metric_ready   (1'b1),
      .metric         (demap_metric)
  );

  // ==========================================================================
  // Burst data
  // ==========================================================================

  typedef struct {
    int  kind;
    real i;
    real q;
    int  last;
  } expect_t;

  int      burst_ctx       [BURSTS];
  int      burst_gen       [BURSTS];
  int      burst_mod       [BURSTS];
  int      burst_data      [BURSTS];
  int      burst_len       [BURSTS];
  int      burst_freq      [BURSTS];
  int      burst_phase     [BURSTS];
  int      burst_slips     [BURSTS];
  int      burst_killed    [BURSTS];
  int      rx_i            [BURSTS] [MAX_SYMBOLS];
  int      rx_q            [BURSTS] [MAX_SYMBOLS];
  expect_t expected        [BURSTS] [          $];
  string   case_dir;

  int      errors = 0;
  int      cycles = 0;
  int      written         [BURSTS];
  int      freed           [BURSTS];
  int      emitted         [BURSTS];
  int      slips_seen      [BURSTS];
  int      releases        [BURSTS];
  bit      killed_now      [BURSTS];
  bit      checking = 1'b0;
  bit      full_rate = 1'b0;
  int      spacing = WRITE_SPACING;
  int      throttle = 0;
  bit      cut_now         [BURSTS];
  int      track_claims = 0;
  int      track_events = 0;
  rbd_claim_t claims_seen[$];
  rbd_mem_event_t events_seen[$];
  real     worst = 0.0;
  int      first_write = -1;
  int      last_write = 0;
  int      last_out = 0;
  int      symbols_out = 0;
  int      symbols_in = 0;
  int      room_stalls = 0;
  int      written_at      [BURSTS];
  bit      enabled         [BURSTS];
  bit      granted         [BURSTS];
  bit      recording = 1'b0;
  int      words           [BURSTS] [$];
  int      compared        [BURSTS];
  int      write_from      [BURSTS];
  int      ended_at        [BURSTS];
  int      out_cycles[$];
  int      model_words     [BURSTS] [$];
  int      model_kinds     [BURSTS] [$];
  int      model_slips     [BURSTS];
  int      model_matches = 0;
  int      llr_beats       [BURSTS];
  int      data_seen       [BURSTS];
  int      set_up_at[int];
  int      segment_out[int][2];
  int      llr_end_at      [BURSTS];

  task automatic check(input bit condition, input string message);
    if (!condition) begin
      errors++;
      if (errors < 20) $display("ERROR %0t: %s", $time, message);
    end
  endtask

  function automatic int burst_of(rbd_tag_t tag);
    for (int b = 0; b < BURSTS; b++) begin
      if (int'(tag.ctx) == burst_ctx[b] && int'(tag.gen) == burst_gen[b]) return b;
    end
    return -1;
  endfunction

  task automatic load();
    int      file;
    expect_t row;
    file = $fopen({case_dir, "/bursts.txt"}, "r");
    if (file == 0) $fatal(1, "no bursts.txt");
    for (int b = 0; b < BURSTS; b++) begin
      if ($fscanf(
              file,
              "%d %d %d %d %d %d %d %d %d",
              burst_ctx[b],
              burst_gen[b],
              burst_mod[b],
              burst_data[b],
              burst_len[b],
              burst_freq[b],
              burst_phase[b],
              burst_slips[b],
              burst_killed[b]
          ) != 9)
        $fatal(1, "bad bursts.txt");
    end
    $fclose(file);
    for (int b = 0; b < BURSTS; b++) begin
      int words_in[4096];
      int kinds_out[4096];
      int words_out[4096];
      int positions[4096];
      int count;
      file = $fopen($sformatf("%s/rx_%0d.txt", case_dir, burst_ctx[b]), "r");
      for (int n = 0; n < burst_len[b]; n++) void'($fscanf(file, "%d %d", rx_i[b][n], rx_q[b][n]));
      $fclose(file);
      for (int n = 0; n < 4096; n++) words_in[n] = 0;
      for (int n = 0; n < burst_len[b]; n++) begin
        words_in[n] = int'({SAMPLE_W'(rx_q[b][n]), SAMPLE_W'(rx_i[b][n])});
      end
      count = rbd_model_track(burst_mod[b], burst_data[b], burst_freq[b], burst_phase[b], words_in,
                              kinds_out, words_out, positions, model_slips[b]);
      if (count != burst_len[b]) $fatal(1, "model gave %0d symbols for ctx %0d", count, burst_ctx[b]);
      for (int n = 0; n < count; n++) begin
        model_kinds[b].push_back(kinds_out[n]);
        model_words[b].push_back(words_out[n] & 32'hFF_FFFF);
      end
    end
  endtask

  task automatic load_expected();
    int      file;
    expect_t row;
    for (int b = 0; b < BURSTS; b++) begin
      expected[b].delete();
      file = $fopen($sformatf("%s/expected_%0d.txt", case_dir, burst_ctx[b]), "r");
      while ($fscanf(
          file, "%d %f %f %d", row.kind, row.i, row.q, row.last
      ) == 4) begin
        expected[b].push_back(row);
      end
      $fclose(file);
    end
  endtask

  // ==========================================================================
  // Output checking
  // ==========================================================================

  always @(negedge clk) begin
    tb_sym_ready         <= throttle > 0 ? cycles % throttle == 0 : full_rate || ($urandom % 4) != 0;
    metric_ready         <= ($urandom % 2) != 0;
    region_release_ready <= ($urandom % 3) != 0;
  end

  always @(posedge clk) begin
    cycles++;
    if (cycles > WATCHDOG) $fatal(1, "watchdog expired");
    if (rst_n && sym_freed_valid) begin
      int b;
      b = burst_of(sym_freed.tag);
      if (b >= 0) freed[b] = int'(sym_freed.count);
    end
    if (rst_n && checking && sym_valid && sym_ready) begin
      int b;
      b = burst_of(sym.tag);
      check(b >= 0, "symbol for an unknown burst");
      if (b >= 0) begin
        check(!killed_now[b], "symbol of a killed burst");
        check(sym.kind != SYM_DATA || granted[b], "data symbol before the LLR region");
        if (!burst_killed[b] && emitted[b] < model_words[b].size()) begin
          check(int'({sym.q, sym.i}) == model_words[b][emitted[b]] &&
                int'(sym.kind) == model_kinds[b][emitted[b]], $sformatf(
                "ctx %0d symbol %0d: %06h kind %0d, model %06h kind %0d", burst_ctx[b], emitted[b],
                {sym.q, sym.i}, sym.kind, model_words[b][emitted[b]], model_kinds[b][emitted[b]]));
          if (int'({sym.q, sym.i}) == model_words[b][emitted[b]]) model_matches++;
        end
        if (!burst_killed[b]) begin
          if (recording) words[b].push_back({sym.i, sym.q});
          else if (compared[b] < words[b].size()) begin
            check(words[b][compared[b]] == int'({sym.i, sym.q}), $sformatf(
                  "ctx %0d symbol %0d differs from the first full pass", burst_ctx[b], emitted[b]));
            compared[b]++;
          end
        end
        if (!burst_killed[b]) begin
          check(expected[b].size() > 0, $sformatf("extra symbol for ctx %0d", burst_ctx[b]));
          if (expected[b].size() > 0) begin
            expect_t row;
            real     error;
            row   = expected[b].pop_front();
            error = $sqrt((real'(sym.i) - row.i) ** 2 + (real'(sym.q) - row.q) ** 2);
            if (error > worst) worst = error;
            check(
                int'(sym.kind) == row.kind && int'(sym.last) == row.last, $sformatf(
                "ctx %0d symbol %0d kind %0d last %0d", burst_ctx[b], emitted[b], sym.kind, sym.last
                ));
            check(error <= TOLERANCE, $sformatf(
                  "ctx %0d symbol %0d (%0d,%0d) want (%.0f,%.0f)",
                  burst_ctx[b],
                  emitted[b],
                  sym.i,
                  sym.q,
                  row.i,
                  row.q
                  ));
          end
        end
        if (throttle > 0 && sym.kind == SYM_DATA) begin
          int k;
          k = data_seen[b] / SEGMENT_SYMBOLS;
          if (!segment_out.exists(k)) segment_out[k][0] = cycles;
          segment_out[k][1] = cycles;
        end
        if (sym.kind == SYM_DATA) data_seen[b]++;
        emitted[b]++;
        if (sym.last) ended_at[b] = cycles;
        out_cycles.push_back(cycles);
        last_out = cycles;
        symbols_out++;
      end
    end
    if (rst_n && checking && demap_feed && llr_valid) begin
      int b;
      b = burst_of(llr.tag);
      check(b >= 0, "LLR beat for an unknown burst");
      if (b >= 0) begin
        llr_beats[b]++;
        if (llr.last) llr_end_at[b] = cycles;
      end
    end
    if (rst_n && checking && metric_valid && metric_ready) begin
      int b;
      b = burst_of(metric.tag);
      check(b >= 0 && metric.kind == MET_SLIPS, "slip report");
      if (b >= 0) slips_seen[b] = int'(metric.value);
    end
    if (rst_n && throttle > 0 && dut.seg_valid) set_up_at[int'(dut.seg_block)] = cycles;
    if (rst_n && track_claim_valid) begin
      track_claims++;
      claims_seen.push_back(track_claim);
    end
    if (rst_n && track_event_valid) begin
      track_events++;
      events_seen.push_back(track_event);
    end
    if (rst_n) check(track_event_lost == '0, "state RAM event lost");
    if (rst_n && checking && region_release_valid && region_release_ready) begin
      int b;
      b = burst_of(region_release.tag);
      check(b >= 0 && int'(region_release.region) == b && region_release.pool == POOL_SYMBOL,
            "region release");
      if (b >= 0) releases[b]++;
    end
  end

  // ==========================================================================
  // Stimulus: context start, estimate, region and symbol writes
  // ==========================================================================

  task automatic idle_inputs();
    ctx_start_valid    = 1'b0;
    write_kill_valid   = 1'b0;
    est_valid          = 1'b0;
    est_ready          = 1'b1;
    region_grant_valid = 1'b0;
    sym_written_valid  = 1'b0;
    symbuf_wr_valid    = 1'b0;
    ctx_start          = '0;
    write_kill         = '0;
    est                = '0;
    region_grant       = '0;
    sym_written        = '0;
    symbuf_wr          = '0;
  endtask

  task automatic start_burst(input int b);
    rbd_tag_t tag;
    written[b]                = 0;
    tag.ctx                   = CTX_W'(burst_ctx[b]);
    tag.gen                   = GEN_W'(burst_gen[b]);
    ctx_start_valid           = 1'b1;
    ctx_start                 = '0;
    ctx_start.tag             = tag;
    ctx_start.desc.data_len   = DLEN_W'(burst_data[b]);
    ctx_start.desc.modulation = rbd_mod_e'(burst_mod[b]);
    @(negedge clk);
    ctx_start_valid = 1'b0;
    est_valid       = 1'b1;
    est             = '0;
    est.tag         = tag;
    est.freq        = FREQ_W'(burst_freq[b]);
    est.phase       = PHASE_W'(burst_phase[b]);
    @(negedge clk);
    est_valid           = 1'b0;
    region_grant_valid  = 1'b1;
    region_grant.tag    = tag;
    region_grant.pool   = POOL_SYMBOL;
    region_grant.region = LREGION_W'(b);
    @(negedge clk);
    region_grant_valid = 1'b0;
    clear_counts(b);
  endtask

  function automatic void clear_counts(input int b);
    written[b]    = 0;
    freed[b]      = 0;
    emitted[b]    = 0;
    slips_seen[b] = -1;
    releases[b]   = 0;
    killed_now[b] = 1'b0;
    written_at[b] = -spacing;
    write_from[b] = 0;
    ended_at[b]   = 0;
    llr_beats[b]  = 0;
    llr_end_at[b] = 0;
    cut_now[b]    = 1'b0;
    data_seen[b]  = 0;
    compared[b]   = 0;
    granted[b]    = 1'b0;
  endfunction

  task automatic start_bursts();
    for (int b = 0; b < BURSTS; b++) begin
      compared[b] = 0;
      granted[b]  = 1'b0;
      if (enabled[b]) start_burst(b);
    end
  endtask

  // Writes the next symbol of burst b in this clock, with the estimate of
  // burst starter taken in the same clock when starter is not negative
  task automatic write_with_start(input int b, input int starter);
    symbuf_wr_valid   = 1'b1;
    symbuf_wr.tag.ctx = CTX_W'(burst_ctx[b]);
    symbuf_wr.tag.gen = GEN_W'(burst_gen[b]);
    symbuf_wr.region  = SREGION_W'(b);
    symbuf_wr.index   = SYMLEN_W'(written[b]);
    symbuf_wr.data    = {SAMPLE_W'(rx_q[b][written[b]]), SAMPLE_W'(rx_i[b][written[b]])};
    if (starter >= 0) begin
      est_valid = 1'b1;
      est       = '0;
      est.tag   = '{ctx: CTX_W'(burst_ctx[starter]), gen: GEN_W'(burst_gen[starter])};
      est.freq  = FREQ_W'(burst_freq[starter]);
      est.phase = PHASE_W'(burst_phase[starter]);
    end
    @(posedge clk);
    check(symbuf_wr_ready, "write held back in the start clock");
    written_at[b] = cycles;
    last_write    = cycles;
    @(negedge clk);
    symbuf_wr_valid = 1'b0;
    est_valid       = 1'b0;
    written[b]++;
  endtask

  // Writes symbols in turn over the bursts, within the region room. At full
  // rate a symbol goes in every clock and bursts that cannot take one are
  // passed over in the same clock.
  task automatic write_symbols();
    int b;
    int passed;
    bit pending;
    bit wrote;
    b      = 0;
    passed = 0;
    do begin
      pending = 1'b0;
      for (int n = 0; n < BURSTS; n++) begin
        if (enabled[n] && written[n] < burst_len[n] && !killed_now[n]) pending = 1'b1;
      end
      wrote = 1'b0;
      if (full_rate && enabled[b] && written[b] < burst_len[b] && !killed_now[b] &&
          cycles >= written_at[b] + spacing && cycles >= write_from[b] &&
          written[b] >= freed[b] + REGION_SYMBOLS)
        room_stalls++;
      if (enabled[b] && written[b] < burst_len[b] && !killed_now[b] &&
          written[b] < freed[b] + REGION_SYMBOLS &&
          (full_rate ? cycles >= written_at[b] + spacing && cycles >= write_from[b] :
          ($urandom % 3) != 0)) begin
        if (first_write < 0) first_write = cycles;
        written_at[b] = cycles;
        last_write    = cycles;
        symbols_in++;
        symbuf_wr_valid   = 1'b1;
        symbuf_wr.tag.ctx = CTX_W'(burst_ctx[b]);
        symbuf_wr.tag.gen = GEN_W'(burst_gen[b]);
        symbuf_wr.region  = SREGION_W'(b);
        symbuf_wr.index   = SYMLEN_W'(written[b]);
        symbuf_wr.data    = {SAMPLE_W'(rx_q[b][written[b]]), SAMPLE_W'(rx_i[b][written[b]])};
        do @(posedge clk); while (!symbuf_wr_ready);
        @(negedge clk);
        symbuf_wr_valid = 1'b0;
        written[b]++;
        sym_written_valid = 1'b1;
        sym_written.tag   = symbuf_wr.tag;
        sym_written.count = SYMLEN_W'(written[b]);
        wrote             = 1'b1;
      end

      // Kill one burst part way through its output
      if (burst_killed[b] && !killed_now[b] && emitted[b] >= KILL_AFTER) begin
        @(negedge clk);
        sym_written_valid = 1'b0;
        write_kill_valid  = 1'b1;
        write_kill.tag.ctx = CTX_W'(burst_ctx[b]);
        write_kill.tag.gen = GEN_W'(burst_gen[b]);
        killed_now[b]     = 1'b1;
      end
      passed = wrote ? 0 : passed + 1;
      if (!full_rate || write_kill_valid || passed >= BURSTS) begin
        @(negedge clk);
        sym_written_valid = 1'b0;
        write_kill_valid  = 1'b0;
        passed            = 0;
      end
      b = (b + 1) % BURSTS;
    end while (pending);
    @(negedge clk);
    sym_written_valid = 1'b0;
  endtask

  // Waits until every burst that was not killed has sent its last symbol
  task automatic wait_drained();
    bit open;
    do begin
      repeat (100) @(negedge clk);
      open = 1'b0;
      for (int b = 0; b < BURSTS; b++)
        if (enabled[b] && !burst_killed[b] && !cut_now[b] && expected[b].size() > 0) open = 1'b1;
    end while (open);
    repeat (200) @(negedge clk);
  endtask

  initial begin
    void'($urandom(SEED));
    for (int b = 0; b < BURSTS; b++) enabled[b] = 1'b1;
    if (!$value$plusargs("CASE_DIR=%s", case_dir)) $fatal(1, "no CASE_DIR");
    load();
    ctrl = '0;
    idle_inputs();

    // First pass cut short by a reset under traffic
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    wait (sweep_done);
    @(negedge clk);
    start_bursts();
    fork
      write_symbols();
      begin
        repeat (RESET_CYCLES) @(negedge clk);
        rst_n = 1'b0;
      end
    join_any
    disable fork;
    wait (!rst_n);
    idle_inputs();
    repeat (2) @(negedge clk);

    // Full pass; the context start goes in the first clock after reset
    rst_n = 1'b1;
    load_expected();
    checking  = 1'b1;
    recording = 1'b1;
    start_bursts();
    wait (sweep_done);
    @(negedge clk);

    // LLR regions are held back at first, so every context waits for one
    // after its pilots while the writes go on
    llr_hold = 1'b1;
    fork
      begin
        repeat (LLR_HOLD) @(negedge clk);
        llr_hold = 1'b0;
      end
    join_none
    write_symbols();
    wait_drained();
    recording = 1'b0;

    check_ends();

    // Again at the timing engine's full rate, up to one symbol a clock over
    // the bursts and one every WRITE_SPACING clocks for each, with no
    // backpressure. A burst that is due but finds its region full counts as
    // a stall caused by the tracker.
    for (int b = 0; b < BURSTS; b++) burst_gen[b] = (burst_gen[b] + 1) % (1 << GEN_W);
    load_expected();
    full_rate   = 1'b1;
    first_write = -1;
    symbols_out = 0;
    symbols_in  = 0;
    room_stalls = 0;
    start_bursts();
    write_symbols();
    wait_drained();
    check_ends();
    $display("full rate: %0d symbols in over %0d clocks, %0d out over %0d clocks, %0d region stalls",
             symbols_in, last_write - first_write, symbols_out, last_out - first_write, room_stalls);
    $display("full rate: last symbol out %0d clocks after the last write", last_out - last_write);
    check(room_stalls == 0, "writes stalled by a full region");

    out_cycles.delete();

    // Bursts that end in the same clock, the oldest taking the tracker first.
    // The killed burst starts at once so that its kill lands while the others
    // are still written.
    for (int b = 0; b < BURSTS; b++) burst_gen[b] = (burst_gen[b] + 1) % (1 << GEN_W);
    load_expected();
    start_bursts();
    begin
      int longest;
      int first_end;
      int last_end;
      longest = 0;
      for (int b = 0; b < BURSTS; b++) if (burst_len[b] > longest) longest = burst_len[b];
      for (int b = 0; b < BURSTS; b++)
        write_from[b] = burst_killed[b] ? cycles : cycles + (longest - burst_len[b]) * WRITE_SPACING;
      write_symbols();
      wait_drained();
      check_ends();
      first_end = 0;
      last_end  = 0;
      for (int b = 0; b < BURSTS; b++) begin
        if (!burst_killed[b] && (first_end == 0 || ended_at[b] < first_end)) first_end = ended_at[b];
        if (!burst_killed[b] && ended_at[b] > last_end) last_end = ended_at[b];
      end
      $display("ending together: first burst done %0d clocks and last %0d clocks after the last write",
               first_end - last_write, last_end - last_write);
      begin
        int drained;
        drained = 0;
        foreach (out_cycles[i]) if (out_cycles[i] > last_write) drained++;
        $display("ending together: %0d symbols out in the %0d clocks after the last write",
                 drained, last_end - last_write);
        check(drained == last_end - last_write, "less than one symbol a clock while bursts drained");
      end
    end

    // A context starts in the clock in which another writes the second pilot
    // symbol of block 0, and a third in that of block 2
    begin
      int writer;
      int starters[2];
      int blocks[2];
      writer      = 0;
      starters[0] = 2;
      starters[1] = 3;
      blocks[0]   = 0;
      blocks[1]   = 2;
      for (int b = 0; b < BURSTS; b++) begin
        enabled[b]   = b == writer || b == starters[0] || b == starters[1];
        burst_gen[b] = (burst_gen[b] + 1) % (1 << GEN_W);
        compared[b]  = 0;
        granted[b]   = 1'b0;
      end
      load_expected();
      start_burst(writer);
      for (int n = 0; n < 2; n++) begin
        int target;
        int starter;
        rbd_tag_t tag;
        starter = starters[n];
        target  = second_pilot(blocks[n], burst_data[writer]);
        while (written[writer] < target) begin
          write_with_start(writer, -1);
          repeat (WRITE_SPACING - 1) @(negedge clk);
        end
        written[starter]          = 0;
        tag.ctx                   = CTX_W'(burst_ctx[starter]);
        tag.gen                   = GEN_W'(burst_gen[starter]);
        ctx_start_valid           = 1'b1;
        ctx_start                 = '0;
        ctx_start.tag             = tag;
        ctx_start.desc.data_len   = DLEN_W'(burst_data[starter]);
        ctx_start.desc.modulation = rbd_mod_e'(burst_mod[starter]);
        @(negedge clk);
        ctx_start_valid = 1'b0;
        write_with_start(writer, starter);
        region_grant_valid  = 1'b1;
        region_grant.tag    = tag;
        region_grant.pool   = POOL_SYMBOL;
        region_grant.region = LREGION_W'(starter);
        @(negedge clk);
        region_grant_valid = 1'b0;
        clear_counts(starter);
      end
      write_symbols();
      wait_drained();
      check_ends();
      $display("start beside a second pilot: ctx %0d and %0d started with ctx %0d symbols %0d and %0d",
               burst_ctx[starters[0]], burst_ctx[starters[1]], burst_ctx[writer],
               second_pilot(blocks[0], burst_data[writer]),
               second_pilot(blocks[1], burst_data[writer]));
    end

    // The longest burst alone at full rate, for the tail, with the demapper
    // taking its symbols
    begin
      int longest;
      longest = 0;
      for (int b = 0; b < BURSTS; b++) begin
        enabled[b] = 1'b0;
        if (!burst_killed[b] && burst_len[b] > burst_len[longest]) longest = b;
      end
      enabled[longest] = 1'b1;
      for (int b = 0; b < BURSTS; b++) burst_gen[b] = (burst_gen[b] + 1) % (1 << GEN_W);
      load_expected();
      demap_feed = 1'b1;
      start_bursts();
      write_from[longest] = cycles;
      write_symbols();
      wait_drained();
      check_ends();
      $display("alone: ctx %0d, %0d symbols, last symbol out %0d clocks after the last write",
               burst_ctx[longest], burst_len[longest], ended_at[longest] - last_write);
      $display("alone: last LLR beat out of the demapper %0d clocks after the last write",
               llr_end_at[longest] - last_write);
      check(ended_at[longest] - last_write <= TAIL_LIMIT, "tail of a burst alone too long");
      check(llr_beats[longest] == burst_data[longest], $sformatf(
            "ctx %0d: %0d LLR beats for %0d data symbols", burst_ctx[longest], llr_beats[longest],
            burst_data[longest]));
      check(llr_end_at[longest] > last_write && llr_end_at[longest] - last_write <= TAIL_BUDGET,
            "last LLR beat of a burst alone too late");
    end
    demap_feed = 1'b0;
    check(track_claims == 0 && track_events == 0, "state RAM claim or event without an error");

    // State RAM passes: one context served back to back, then two and three
    // in turn, a symbol a clock
    serve_in_turn('{1, -1, -1});
    serve_in_turn('{1, 3, -1});
    serve_in_turn('{0, 1, 3});
    emit_behind(6);
    kill_in_update(1, 3, 0);
    check(track_claims == 0 && track_events == 0, "state RAM claim or event without an error");
    inject_errors();

    for (int b = 0; b < BURSTS; b++) begin
      if (!burst_killed[b]) check(words[b].size() > 0, "no recorded output");
    end

    $display("largest symbol error %.1f LSB, %0d symbols equal to the model", worst, model_matches);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED with %0d errors", errors);
    $finish;
  end


  // ==========================================================================
  // State RAM passes
  // ==========================================================================

  function automatic void enable_only(input int picked[3]);
    for (int b = 0; b < BURSTS; b++) begin
      enabled[b]   = b == picked[0] || b == picked[1] || b == picked[2];
      burst_gen[b] = (burst_gen[b] + 1) % (1 << GEN_W);
    end
  endfunction

  // Symbols of the picked bursts in turn, one a clock, so that each context
  // is read again before or just after its last update is written
  task automatic serve_in_turn(input int picked[3]);
    int count;
    count = 0;
    for (int n = 0; n < 3; n++) if (picked[n] >= 0) count++;
    enable_only(picked);
    load_expected();
    full_rate = 1'b1;
    spacing   = count;
    start_bursts();
    write_symbols();
    wait_drained();
    check_ends();
    spacing = WRITE_SPACING;
    $display("in turn: %0d context(s), a symbol a clock, %0d symbols equal to the model so far",
             count, model_matches);
  endtask

  // One long burst written at the timing engine's rate with the output taken
  // at the same rate, so that each segment is still leaving while the next
  // block is set up
  task automatic emit_behind(input int b);
    int overlaps;
    int blocks;
    enable_only('{b, -1, -1});
    load_expected();
    full_rate = 1'b1;
    throttle  = WRITE_SPACING;
    set_up_at.delete();
    segment_out.delete();
    start_bursts();
    write_symbols();
    wait_drained();
    check_ends();
    throttle = 0;
    blocks   = (burst_data[b] + SEGMENT_SYMBOLS - 1) / SEGMENT_SYMBOLS;
    overlaps = 0;
    for (int k = 0; k + 1 < blocks; k++) begin
      if (set_up_at.exists(k + 1) && segment_out.exists(k) &&
          set_up_at[k+1] > segment_out[k][0] && set_up_at[k+1] < segment_out[k][1])
        overlaps++;
    end
    $display("emission behind: ctx %0d, block k+1 set up while segment k left for %0d of %0d blocks",
             burst_ctx[b], overlaps, blocks - 1);
    check(overlaps * 2 >= blocks - 1, "emission was not one segment behind the set-up");
  endtask

  // Clocks in which a state RAM read of ctx is between its read and write
  function automatic bit measure_busy(input int ctx);
    for (int k = 0; k < $size(dut.u_state.item_valid); k++) begin
      if (dut.u_state.item_valid[k] && int'(dut.u_state.item[k].tag.ctx) == ctx) return 1'b1;
    end
    return dut.u_state.issue && int'(dut.u_state.issue_item.tag.ctx) == ctx;
  endfunction

  function automatic bit emit_busy(input int ctx);
    for (int k = 0; k < $size(dut.u_emit.item_valid); k++) begin
      if (dut.u_emit.item_valid[k] && int'(dut.u_emit.item[k].tag.ctx) == ctx) return 1'b1;
    end
    return dut.u_emit.issue && int'(dut.u_emit.issue_item.tag.ctx) == ctx;
  endfunction

  task automatic probe_kill_burst(input int b);
    @(negedge clk);
    probe_kill_valid   = 1'b1;
    probe_kill.tag.ctx = CTX_W'(burst_ctx[b]);
    probe_kill.tag.gen = GEN_W'(burst_gen[b]);
    killed_now[b]      = 1'b1;
    @(negedge clk);
    probe_kill_valid = 1'b0;
  endtask

  // A burst started again on its context after a kill, as a new instance
  task automatic restart_burst(input int b);
    int      file;
    expect_t row;
    burst_gen[b] = (burst_gen[b] + 1) % (1 << GEN_W);
    expected[b].delete();
    file = $fopen($sformatf("%s/expected_%0d.txt", case_dir, burst_ctx[b]), "r");
    while ($fscanf(file, "%d %f %f %d", row.kind, row.i, row.q, row.last) == 4) begin
      expected[b].push_back(row);
    end
    $fclose(file);
    start_burst(b);
  endtask

  // One burst killed while a measurement update of its context is between
  // read and write, another while its emission update is, and both started
  // again; a third burst runs through
  task automatic kill_in_update(input int measured, input int emitted_one, input int other);
    bit measure_hit;
    bit emit_hit;
    enable_only('{measured, emitted_one, other});
    load_expected();
    full_rate   = 1'b0;
    measure_hit = 1'b0;
    emit_hit    = 1'b0;
    start_bursts();
    fork
      write_symbols();
      begin
        wait (written[measured] >= PREAMBLE_SYMBOLS / 2);
        do @(negedge clk); while (!(dut.u_state.issue &&
                                    int'(dut.u_state.issue_item.tag.ctx) == burst_ctx[measured]));
        probe_kill_burst(measured);
        measure_hit = measure_busy(burst_ctx[measured]);
        repeat (20) @(negedge clk);
        restart_burst(measured);
      end
      begin
        wait (emitted[emitted_one] >= 100);
        do @(negedge clk); while (!(dut.u_emit.pick &&
                                    int'(dut.u_emit.pick_ctx) == burst_ctx[emitted_one]));
        probe_kill_burst(emitted_one);
        emit_hit = emit_busy(burst_ctx[emitted_one]);
        repeat (20) @(negedge clk);
        restart_burst(emitted_one);
      end
    join
    // The restarts can come after the writer has finished
    write_symbols();
    wait_drained();
    check_ends();
    check(measure_hit && emit_hit, "kill did not land between a state read and its write");
    $display("kill in an update: ctx %0d and %0d killed between state read and write and started again",
             burst_ctx[measured], burst_ctx[emitted_one]);
  endtask

  // Flips stored bits of a context's word at a clock with no update of that
  // context in flight, so that its next read finds them
  task automatic flip_state(input int b, input bit emission, input int bits);
    int ctx;
    ctx = burst_ctx[b];
    if (emission) wait (emitted[b] >= 120);
    else wait (written[b] >= 150);
    do @(negedge clk); while (emission ? emit_busy(ctx) : measure_busy(ctx));
    for (int n = 0; n < bits; n++) begin
      if (emission) dut.u_emit.u_state.u_ram.g_flops.memory[ctx][3+n] ^= 1'b1;
      else dut.u_state.u_state.u_ram.g_flops.memory[ctx][5+n] ^= 1'b1;
    end
  endtask

  // A single error in each state RAM leaves every symbol as the model's. A
  // double error ends only its own context with a memory error, one claim
  // and one event, and the kill that the context manager would send.
  task automatic inject_errors();
    int picked[6];
    int first_claim;
    int first_event;
    picked = '{6, 1, 3, 5, 0, 8};
    for (int b = 0; b < BURSTS; b++) begin
      enabled[b]   = 1'b0;
      burst_gen[b] = (burst_gen[b] + 1) % (1 << GEN_W);
      foreach (picked[n]) if (picked[n] == b) enabled[b] = 1'b1;
    end
    load_expected();
    full_rate   = 1'b0;
    first_claim = claims_seen.size();
    first_event = events_seen.size();
    start_bursts();
    fork
      write_symbols();
      flip_state(picked[0], 1'b0, 1);
      flip_state(picked[1], 1'b1, 1);
      flip_state(picked[2], 1'b0, 2);
      flip_state(picked[3], 1'b1, 2);
      forever begin
        @(negedge clk);
        if (track_claim_valid) begin
          int b;
          b = burst_of(track_claim.tag);
          check(b == picked[2] || b == picked[3], "claim for a context without a double error");
          if (b >= 0) begin
            cut_now[b] = 1'b1;
            @(negedge clk);
            probe_kill_burst(b);
          end
        end
      end
    join_any
    wait_drained();
    disable fork;
    check_ends();
    check(claims_seen.size() - first_claim == 2, $sformatf(
          "%0d claims for two double errors", claims_seen.size() - first_claim));
    for (int n = first_claim; n < claims_seen.size(); n++) begin
      check(claims_seen[n].outcome == OUT_MEM_ERROR && claims_seen[n].reason == RSN_STATE_ECC,
            "claim outcome or reason");
    end
    check(events_seen.size() - first_event == 4, $sformatf(
          "%0d state RAM events for four errors", events_seen.size() - first_event));
    for (int e = 0; e < 4; e++) begin
      int              b;
      bit              found;
      rbd_state_unit_e unit;
      b     = picked[e];
      unit  = e % 2 == 0 ? STATE_TRACK_MEASURE : STATE_TRACK_EMIT;
      found = 1'b0;
      for (int n = first_event; n < events_seen.size(); n++) begin
        if (events_seen[n].mem == MEM_STATE && int'(events_seen[n].tag.ctx) == burst_ctx[b] &&
            events_seen[n].uncorrectable == (e >= 2) &&
            events_seen[n].address == 16'({unit, 7'd0, 6'(burst_ctx[b])}))
          found = 1'b1;
      end
      check(found, $sformatf("no state RAM event for ctx %0d", burst_ctx[b]));
      check(cut_now[b] == (e >= 2), $sformatf("ctx %0d ended by a single error", burst_ctx[b]));
    end
    $display("state RAM errors: %0d claims and %0d events for two single and two double errors",
             claims_seen.size() - first_claim, events_seen.size() - first_event);
  endtask

  // Index of the second pilot symbol of block k
  function automatic int second_pilot(input int k, input int data);
    int length;
    length = data - SEGMENT_SYMBOLS * k;
    if (length > SEGMENT_SYMBOLS) length = SEGMENT_SYMBOLS;
    return PREAMBLE_SYMBOLS + (SEGMENT_SYMBOLS + PILOT_SYMBOLS) * k + length + 1;
  endfunction

  task automatic check_ends();
    for (int b = 0; b < BURSTS; b++) begin
      if (!enabled[b]) continue;
      if (burst_killed[b] || cut_now[b]) begin
        check(releases[b] == 0 && slips_seen[b] < 0, "end of a killed burst reported");
      end else begin
        check(expected[b].size() == 0, $sformatf(
              "ctx %0d: %0d symbols missing", burst_ctx[b], expected[b].size()));
        check(slips_seen[b] == model_slips[b], $sformatf(
              "ctx %0d: %0d slips reported, model %0d", burst_ctx[b], slips_seen[b], model_slips[b]));
        check(slips_seen[b] == burst_slips[b], $sformatf(
              "ctx %0d: %0d slips reported, %0d made", burst_ctx[b], slips_seen[b], burst_slips[b]
              ));
        check(releases[b] == 1, $sformatf("ctx %0d: %0d releases", burst_ctx[b], releases[b]));
      end
    end
  endtask

endmodule
