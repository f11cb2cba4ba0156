// ============================================================================
// tb_accuracy_top.sv : packet error and detection counts through rbd_top
// ============================================================================

module tb_accuracy_top;

  import rbd_pkg::*;
  import rbd_env_pkg::*;

  localparam int          TAIL_CLOCKS       = 60_000;
  localparam int          DRAIN_CLOCKS      = 4_096;
  localparam int          READY_PERCENT     = 90;
  localparam logic [31:0] DETECT_RESET_UQ44 = 32'h49;

  // Set when +TEST names this test
  bit chosen = test_chosen("accuracy_top");

  // Stage comparison with the fixed twin, reported only
  initial if (chosen) env.exact_stages = STAGES_NONE;

  // ==========================================================================
  // Outcome latency
  // ==========================================================================

  longint largest_latency = 0;
  longint latency;
  int     index;

  always @(posedge env.clk) if (chosen) begin
    if (env.m_axis_tvalid && env.m_axis_tready && env.m_axis_tuser) begin
      index = env.sb.find(int'(env.m_axis_tdata[SW_TERMINAL_LSB+:TERMINAL_W]));
      if (index >= 0 && env.sb.expected[index].end_clock >= 0) begin
        latency = env.clock - env.sb.expected[index].end_clock;
        if (latency > largest_latency) largest_latency = latency;
      end
    end
  end

  // ==========================================================================
  // Test sequence
  // ==========================================================================

  initial if (chosen) begin
    string       case_dir;
    longint      run_clocks;
    logic [31:0] detect;
    int          fd;
    int          outcome;
    int          reason;
    int          model_fixed;
    int          model_double;
    int          saved_end;
    status_t     report;
    real         fields       [5];
    int          carrier;
    int          sent = 0;
    int          missed = 0;
    int          empty = 0;
    int          false_hits = 0;
    bit          running = 1'b1;

    if (!$value$plusargs("CASE_DIR=%s", case_dir)) $fatal(1, "CASE_DIR not given");
    env.ready_percent = READY_PERCENT;

    // Bring-up with the register reset values
    env.reset_for(10);
    env.wait_sweep();
    env.read_register(REG_DETECT, detect);
    if (detect != DETECT_RESET_UQ44) env.sb.error($sformatf("DETECT reads %h after reset", detect));
    env.write_register(REG_CARRIER_EN, 32'h0000_FFFF);
    env.write_register(REG_CTRL, CTRL_ENABLE | CTRL_SCRUB);
    env.load_plan({case_dir, "/plan.txt"});

    // Traffic, with the status FIFO drained as it fills
    env.start(case_dir);
    run_clocks = longint'(env.channelizer.slots) * env.channelizer.slot_clocks;
    env.watchdog_clocks = env.clock + run_clocks + 4 * TAIL_CLOCKS;
    fork
      begin
        env.wait_outcomes(run_clocks + TAIL_CLOCKS);
        running = 1'b0;
      end
      while (running) begin
        repeat (DRAIN_CLOCKS) @(posedge env.clk);
        if (running) env.drain_status_fifo();
      end
    join
    env.drain_status_fifo();

    // One line per entry with the outcomes of both model twins
    fd = $fopen({case_dir, "/results.txt"}, "w");
    if (fd == 0) $fatal(1, "results.txt not writable");
    foreach (env.sb.expected[i]) begin
      carrier = env.sb.expected[i].carrier;
      outcome = env.sb.outcome_of(i);
      reason  = env.sb.reason_of(i);

      saved_end = env.last_end[carrier];
      model_double = env.model_outcome(i, MODEL_DOUBLE);
      env.last_end[carrier] = saved_end;
      model_fixed = env.model_outcome(i, MODEL_FIXED);

      // Report fields of the status FIFO, zero when it gave none
      fields = '{0.0, 0.0, 0.0, 0.0, 0.0};
      if (env.sb.fifo_status.exists(i)) begin
        report = env.sb.fifo_status[i];
        fields = '{real'(report.iterations), real'(report.slips), report.esn0_db, report.freq,
                   report.timing};
      end
      $fdisplay(fd, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %.3f %.5f %.3f", env.sb.expected[i].terminal,
                carrier, env.sb.expected[i].present, outcome, reason, model_fixed, model_double,
                int'(fields[0]), int'(fields[1]), fields[2], fields[3], fields[4]);

      // A sent burst may fail to decode but never ends late or in error
      if (env.sb.expected[i].present) begin
        sent++;
        if (outcome == int'(OUT_NO_BURST)) missed++;
        if (outcome == int'(OUT_LATE) || outcome == int'(OUT_MEM_ERROR))
          env.sb.entry_error(i, $sformatf("outcome %0d reason %0d", outcome, reason));
      end else begin
        empty++;
        if (outcome != int'(OUT_NO_BURST)) false_hits++;
        if (outcome == int'(OUT_DECODED)) env.sb.entry_error(i, "decoded in an empty slot");
      end
    end
    $fclose(fd);

    $display("sent bursts %0d, missed %0d, empty windows %0d, false detections %0d", sent, missed,
             empty, false_hits);
    $display("largest outcome latency %0d clocks", largest_latency);
    $display("run clocks %0d", env.clock - env.run_start);
    env.sb.check_complete(1'b1);
    env.finish();
    $finish;
  end

endmodule
