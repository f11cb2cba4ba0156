// ============================================================================
// tb_top_rate_offset.sv : long bursts with symbol rate offsets
// ============================================================================

module tb_top_rate_offset;

  import rbd_pkg::*;
  import rbd_env_pkg::*;

  localparam int SLOTS = 3;
  localparam int SLOT_CLOCKS = 83_200;
  localparam int TAIL_CLOCKS = 30_000;
  localparam logic [15:0] CARRIERS = 16'h7FFF;
  localparam int REQUIRED_PPM = 20;
  localparam int OFFSETS = 5;
  localparam int OFFSET_PPM[OFFSETS] = '{0, 20, -20, 100, -100};
  localparam int MODEL_ALLOWANCE = 0;

  // Set when +TEST names this test
  bit chosen = test_chosen("top_rate_offset");

  // Every stage must equal the fixed twin's, whose Gardner loop follows the
  // offset as the timing engine does
  initial if (chosen) env.exact_stages = STAGES_ALL;

  int rate_ppm[int];

  function automatic void load_rates(string path);
    int fd;
    int count;
    int terminal;
    int ppm;

    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "%s missing", path);
    if ($fscanf(fd, "%d", count) != 1) $fatal(1, "%s: bad count", path);
    repeat (count) begin
      if ($fscanf(fd, "%d %d", terminal, ppm) != 2) $fatal(1, "%s: short list", path);
      rate_ppm[terminal] = ppm;
    end
    $fclose(fd);
  endfunction

  // Per-burst lines and the per-offset table
  function automatic void report_offsets();
    int      bursts  [OFFSETS] = '{default: 0};
    int      decoded [OFFSETS] = '{default: 0};
    int      ppm;
    int      outcome;
    status_t report;

    $display("terminal carrier ppm outcome iterations model_iterations esn0_db model_esn0_db");
    foreach (env.sb.expected[i]) begin
      ppm     = rate_ppm[env.sb.expected[i].terminal];
      outcome = env.sb.outcome_of(i);
      report  = env.sb.fifo_status.exists(i) ? env.sb.fifo_status[i] : env.sb.stream_status[i];
      $display("%0d %0d %0d %0d %0d %0d %.2f %.2f", env.sb.expected[i].terminal,
               env.sb.expected[i].carrier, ppm, outcome, report.iterations,
               env.sb.model_results[i].iterations, report.esn0_db,
               env.sb.model_results[i].esn0_db);
      foreach (OFFSET_PPM[n]) begin
        if (OFFSET_PPM[n] == ppm) begin
          bursts[n]++;
          if (outcome == int'(OUT_DECODED)) decoded[n]++;
        end
      end
      if (ppm <= REQUIRED_PPM && ppm >= -REQUIRED_PPM && outcome != int'(OUT_DECODED))
        env.sb.entry_error(i, $sformatf("not decoded at %0d ppm", ppm));
    end
    foreach (OFFSET_PPM[n])
      $display("rate offset %0d ppm: %0d of %0d decoded", OFFSET_PPM[n], decoded[n], bursts[n]);
  endfunction

  initial if (chosen) begin
    string case_dir;

    if (!$value$plusargs("CASE_DIR=%s", case_dir)) $fatal(1, "CASE_DIR not given");
    load_rates({case_dir, "/rate_ppm.txt"});
    env.watchdog_clocks = SLOTS * SLOT_CLOCKS + 2 * TAIL_CLOCKS;
    env.sb.model_allowance = MODEL_ALLOWANCE;

    // Bring-up and plan
    env.reset_for(10);
    env.wait_sweep();
    env.configure(CARRIERS);
    env.load_plan({case_dir, "/plan.txt"});
    env.start(case_dir);
    env.start_status_service();

    // Outcomes
    env.wait_outcomes(SLOTS * SLOT_CLOCKS + TAIL_CLOCKS);
    env.stop_status_service();
    env.sb.check_complete(1'b1);
    env.check_against_model();
    report_offsets();
    if (env.sb.outcome_count[OUT_LATE] != 0) env.sb.error("late outcomes");
    env.finish();
    $finish;
  end

endmodule
