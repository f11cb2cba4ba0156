// ============================================================================
// tb_top_decoder_faults.sv : decoder memory errors and timed watchdog kills
// ============================================================================

module tb_top_decoder_faults;

  import rbd_pkg::*;
  import rbd_env_pkg::*;

  localparam int SLOTS = 14;
  localparam int SLOT_CLOCKS = 22_400;
  localparam int TAIL_CLOCKS = 30_000;
  localparam logic [15:0] CARRIERS = 16'h0007;
  localparam int GROUPS = RBD_CFG_DEFAULT.LANE_GROUPS;
  localparam int APP_BANKS = 2;

  // Terminals of the case file. Each fault's job is alone in the decoder.
  localparam int CALIBRATION_TERMINAL = 1;
  localparam int APP_TERMINAL = 2;
  localparam int CHECK_TERMINAL = 5;
  localparam int PAIR_TERMINAL = 4;
  localparam int LOAD_KILL_FIRST = 8;
  localparam int LOAD_KILL_LAST = 11;
  localparam int OUTPUT_KILL_FIRST = 12;
  localparam int OUTPUT_KILL_LAST = 15;
  localparam int FINAL_SLOT = 12;

  // Where each kill is aimed, in eighths of the load or output span of the
  // calibration burst. The arm of a burst moves by up to about 40 clocks
  // against its decoder load, so four kills are aimed at each span.
  localparam int LOAD_AIM_EIGHTHS[4] = '{2, 3, 5, 6};
  localparam int OUTPUT_AIM_EIGHTHS[4] = '{2, 3, 5, 6};

  // Set when +TEST names this test
  bit chosen = test_chosen("top_decoder_faults");

  // Every stage must equal the fixed twin's
  initial if (chosen) env.exact_stages = STAGES_ALL;

  `include "rbd_recovery_tasks.svh"

  // ==========================================================================
  // Burst events at the unit ports of rbd_top
  // ==========================================================================

  longint arm_clock[int];
  longint dispatch_clock[int];
  int     dispatch_group[int];
  longint load_first[int];
  longint load_last[int];
  longint output_first[int];
  longint output_last[int];
  longint kill_clock[int];

  always @(posedge env.clk) if (chosen) begin
    int index;
    if (env.rst_n) begin
      if (env.dut.armed_valid) begin
        index = index_from_tag(env.dut.armed);
        if (index >= 0 && !arm_clock.exists(index)) arm_clock[index] = env.clock;
      end
      if (env.dut.dispatch_valid && env.dut.dispatch_ready) begin
        index = index_from_tag(env.dut.dispatch.job.tag);
        if (index >= 0) begin
          dispatch_clock[index] = env.clock;
          dispatch_group[index] = int'(env.dut.dispatch.group);
        end
      end
      if (env.dut.load_req_valid && env.dut.load_req_ready) begin
        index = index_from_tag(env.dut.load_req.tag);
        if (index >= 0) begin
          if (!load_first.exists(index)) load_first[index] = env.clock;
          load_last[index] = env.clock;
        end
      end
      if (env.dut.dec_valid && env.dut.dec_ready) begin
        index = index_from_tag(env.dut.dec.tag);
        if (index >= 0) begin
          if (!output_first.exists(index)) output_first[index] = env.clock;
          if (env.dut.dec.last) output_last[index] = env.clock;
        end
      end
      if (env.dut.kill_valid) begin
        index = index_from_tag(env.dut.kill.tag);
        if (index >= 0 && !kill_clock.exists(index)) kill_clock[index] = env.clock;
      end
    end
  end

  // ==========================================================================
  // Double-bit errors on the first decoder read of a job
  // ==========================================================================

  // A fault is armed at its job's dispatch and placed in the word that the
  // job's first APP or check message read of its lane group will fetch. The
  // word is changed on the falling edge, after the read address has settled
  // and before the RAM samples it. The third fault hits the second lane
  // group of a job that takes a pair.
  localparam int NUM_FAULTS = 3;
  localparam int FAULT_APP = 0;
  localparam int FAULT_CHECK = 1;
  localparam int FAULT_PAIR = 2;
  localparam bit FAULT_IN_APP[NUM_FAULTS] = '{1'b1, 1'b0, 1'b1};
  localparam int FAULT_GROUP_STEP[NUM_FAULTS] = '{0, 0, 1};

  string  fault_name   [NUM_FAULTS] = '{"APP", "check message", "second group APP"};
  int     fault_index  [NUM_FAULTS] = '{-1, -1, -1};
  bit     fault_armed  [NUM_FAULTS] = '{1'b0, 1'b0, 1'b0};
  bit     fault_placed [NUM_FAULTS] = '{1'b0, 1'b0, 1'b0};
  int     fault_group  [NUM_FAULTS];
  int     fault_address[NUM_FAULTS];
  longint fault_clock  [NUM_FAULTS];

  always @(posedge env.clk) if (chosen) begin
    int index;
    if (env.rst_n && env.dut.dispatch_valid && env.dut.dispatch_ready) begin
      index = index_from_tag(env.dut.dispatch.job.tag);
      for (int fault = 0; fault < NUM_FAULTS; fault++) begin
        if (index >= 0 && index == fault_index[fault] && !fault_placed[fault]) begin
          fault_armed[fault] = 1'b1;
          fault_group[fault] = int'(env.dut.dispatch.group) + FAULT_GROUP_STEP[fault];
        end
      end
    end
  end

  for (genvar g = 0; g < GROUPS; g++) begin : g_fault_group
    for (genvar b = 0; b < APP_BANKS; b++) begin : g_fault_bank
      always @(negedge env.clk) if (chosen) begin
        int address;
        for (int fault = 0; fault < NUM_FAULTS; fault++) begin
          if (FAULT_IN_APP[fault] && fault_armed[fault] && fault_group[fault] == g &&
              env.dut.u_ldpc_decoder.g_group[g].u_group.g_app[b].u_ram.rd_en) begin
            address = int'(env.dut.u_ldpc_decoder.g_group[g].u_group.g_app[b].u_ram.rd_addr);
            env.dut.u_ldpc_decoder.g_group[g].u_group.g_app[b].u_ram.g_flops.memory[address][1:0] ^= 2'b11;
            fault_address[fault] = address;
            fault_armed[fault]   = 1'b0;
            fault_placed[fault]  = 1'b1;
            fault_clock[fault]   = env.clock;
          end
        end
      end
    end

    always @(negedge env.clk) if (chosen) begin
      int address;
      for (int fault = 0; fault < NUM_FAULTS; fault++) begin
        if (!FAULT_IN_APP[fault] && fault_armed[fault] && fault_group[fault] == g &&
            env.dut.u_ldpc_decoder.g_group[g].u_group.u_check_ram.rd_en) begin
          address = int'(env.dut.u_ldpc_decoder.g_group[g].u_group.u_check_ram.rd_addr);
          env.dut.u_ldpc_decoder.g_group[g].u_group.u_check_ram.g_flops.memory[address][1:0] ^= 2'b11;
          fault_address[fault] = address;
          fault_armed[fault]   = 1'b0;
          fault_placed[fault]  = 1'b1;
          fault_clock[fault]   = env.clock;
        end
      end
    end
  end

  // ==========================================================================
  // Error log
  // ==========================================================================

  // Decoder events as they leave the decoder, to tell its tag from the log's
  localparam int DECODER_MEMORY_PORT = 4;

  always @(posedge env.clk) if (chosen) begin
    if (env.rst_n && env.dut.mem_event_valid[DECODER_MEMORY_PORT] &&
        env.dut.mem_event_ready[DECODER_MEMORY_PORT])
      $display("decoder memory event: uncorrectable %0d, address %0d, context %0d, generation %0d",
               env.dut.mem_event[DECODER_MEMORY_PORT].uncorrectable,
               env.dut.mem_event[DECODER_MEMORY_PORT].address,
               env.dut.mem_event[DECODER_MEMORY_PORT].tag.ctx,
               env.dut.mem_event[DECODER_MEMORY_PORT].tag.gen);
  end

  // ==========================================================================
  // Timed kills
  // ==========================================================================

  // Offsets from the arm of the calibration burst, and the clocks from the
  // arm to the kill beyond the programmed bound, learned from each kill
  longint span_load_first;
  longint span_load_last;
  longint span_output_first;
  longint span_output_last;
  longint kill_delay = 0;

  // The short bound is written this far into the slot, after the bursts of
  // the slot before have left the decoder and before the target arms
  localparam int WATCHDOG_WRITE_CLOCKS = 8_000;

  task automatic aim_kill(int terminal, longint target);
    int     index = index_of(terminal);
    longint bound = target - kill_delay;
    wait_slot(env.sb.expected[index].slot);
    repeat (WATCHDOG_WRITE_CLOCKS) @(posedge env.clk);
    env.write_register(REG_WATCHDOG, 32'(bound));
    while (!arm_clock.exists(index) && env.slot_number <= env.sb.expected[index].slot + 1)
      @(posedge env.clk);
    repeat (int'(bound) + 400) @(posedge env.clk);
    if (kill_clock.exists(index) && arm_clock.exists(index))
      kill_delay = kill_clock[index] - arm_clock[index] - bound;
    $display("terminal %0d: watchdog %0d clocks, kill %0d clocks after the arm", terminal, bound,
             kill_clock.exists(index) ? kill_clock[index] - arm_clock[index] : -1);
  endtask

  // A kill inside the span of its own burst's load or output
  function automatic bit killed_in_load(int index);
    return kill_clock.exists(index) && load_first.exists(index) &&
        kill_clock[index] > load_first[index] &&
        kill_clock[index] <= load_first[index] + span_load_last - span_load_first;
  endfunction

  function automatic bit killed_in_output(int index);
    return kill_clock.exists(index) && output_first.exists(index) &&
        kill_clock[index] > output_first[index] && !output_last.exists(index);
  endfunction

  // ==========================================================================
  // Test
  // ==========================================================================

  initial if (chosen) begin
    string       case_dir;
    int          terminal;
    int          index;
    int          load_hits = 0;
    int          output_hits = 0;
    logic [31:0] uncorrected;
    rbd_tag_t    tag;

    bring_up(case_dir, CARRIERS, 100, SLOTS * SLOT_CLOCKS + 4 * TAIL_CLOCKS);
    start_case(case_dir);
    fault_index[FAULT_APP]   = index_of(APP_TERMINAL);
    fault_index[FAULT_CHECK] = index_of(CHECK_TERMINAL);
    fault_index[FAULT_PAIR]  = index_of(PAIR_TERMINAL);

    // Calibration burst at the reset bound
    index = index_of(CALIBRATION_TERMINAL);
    wait_slot(env.sb.expected[index].slot + 1);
    if (!arm_clock.exists(index) || !load_first.exists(index) || !output_last.exists(index))
      $fatal(1, "calibration burst did not reach the decoder output");
    span_load_first   = load_first[index] - arm_clock[index];
    span_load_last    = load_last[index] - arm_clock[index];
    span_output_first = output_first[index] - arm_clock[index];
    span_output_last  = output_last[index] - arm_clock[index];
    $display("calibration: load %0d to %0d, output %0d to %0d clocks after the arm",
             span_load_first, span_load_last, span_output_first, span_output_last);

    // Kills aimed into the load, then into the output
    for (terminal = LOAD_KILL_FIRST; terminal <= LOAD_KILL_LAST; terminal++) begin
      aim_kill(terminal, span_load_first + (span_load_last - span_load_first) *
               LOAD_AIM_EIGHTHS[terminal-LOAD_KILL_FIRST] / 8);
    end
    for (terminal = OUTPUT_KILL_FIRST; terminal <= OUTPUT_KILL_LAST; terminal++) begin
      aim_kill(terminal, span_output_first + (span_output_last - span_output_first) *
               OUTPUT_AIM_EIGHTHS[terminal-OUTPUT_KILL_FIRST] / 8);
    end
    wait_slot(FINAL_SLOT);
    repeat (WATCHDOG_WRITE_CLOCKS) @(posedge env.clk);
    env.write_register(REG_WATCHDOG, WATCHDOG_CLOCKS);

    env.wait_outcomes(SLOTS * SLOT_CLOCKS + TAIL_CLOCKS);
    repeat (1_000) @(posedge env.clk);
    drain_reports();
    print_outcomes();

    // Faults placed and read
    for (int fault = 0; fault < NUM_FAULTS; fault++) begin
      if (!fault_placed[fault]) begin
        env.sb.error($sformatf("%s fault never met a read", fault_name[fault]));
      end else begin
        $display("%s fault: group %0d word %0d, %0d clocks after the dispatch", fault_name[fault],
                 fault_group[fault],
                 fault_address[fault], fault_clock[fault] - dispatch_clock[fault_index[fault]]);
      end
    end

    // Outcomes
    foreach (env.sb.expected[i]) begin
      terminal = env.sb.expected[i].terminal;
      if (terminal == APP_TERMINAL || terminal == CHECK_TERMINAL || terminal == PAIR_TERMINAL) begin
        env.sb.expect_outcome(i, OUT_MEM_ERROR, int'(RSN_DECODER_ECC));
      end else if (terminal >= LOAD_KILL_FIRST && terminal <= OUTPUT_KILL_LAST) begin
        if (killed_in_load(i) || killed_in_output(i)) begin
          env.sb.expect_outcome(i, OUT_LATE, int'(RSN_WATCHDOG));
        end else if (!(env.sb.outcome_of(i) == int'(OUT_DECODED) ||
                       (env.sb.outcome_of(i) == int'(OUT_LATE) &&
                        env.sb.reason_of(i) == int'(RSN_WATCHDOG)))) begin
          env.sb.entry_error(i, $sformatf("outcome %0d reason %0d", env.sb.outcome_of(i),
                                          env.sb.reason_of(i)));
        end
        if (terminal <= LOAD_KILL_LAST && killed_in_load(i)) load_hits++;
        if (terminal >= OUTPUT_KILL_FIRST && killed_in_output(i)) output_hits++;
        $display("terminal %0d: kill %0d, load %0d to %0d, output %0d to %0d", terminal,
                 kill_clock.exists(i) ? kill_clock[i] : -1, load_first.exists(i) ? load_first[i] : -1,
                 load_last.exists(i) ? load_last[i] : -1,
                 output_first.exists(i) ? output_first[i] : -1,
                 output_last.exists(i) ? output_last[i] : -1);
      end else begin
        env.sb.expect_outcome(i, OUT_DECODED);
      end
    end
    $display("kills inside a decoder load %0d, inside a decoder output %0d", load_hits,
             output_hits);
    if (load_hits == 0) env.sb.error("no kill landed inside a decoder load");
    if (output_hits == 0) env.sb.error("no kill landed inside a decoder output");

    // Error log and counters
    env.read_register(REG_UNCORRECTED, uncorrected);
    $display("UNCORRECTED %0d", uncorrected);
    if (uncorrected < 32'(NUM_FAULTS)) env.sb.error("fewer uncorrectable errors than faults placed");
    read_error_log();
    for (int fault = 0; fault < NUM_FAULTS; fault++) begin
      tag = start_tag[fault_index[fault]];
      $display("%s fault: terminal %0d, context %0d, generation %0d", fault_name[fault],
               env.sb.expected[fault_index[fault]].terminal, tag.ctx, tag.gen);
      if (log_matches(MEM_DECODER, 1'b1, int'(tag.ctx), int'(tag.gen)) == 0)
        env.sb.error($sformatf("no decoder error of the %s fault's context in the log", fault_name[fault]));
    end

    check_resources_returned();
    close_test(CARRIERS);
  end

endmodule
