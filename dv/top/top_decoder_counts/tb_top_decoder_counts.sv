// ============================================================================
// tb_top_decoder_counts.sv : several bad words in one decoder read
// ============================================================================

module tb_top_decoder_counts;

  import rbd_pkg::*;
  import rbd_env_pkg::*;

  localparam int SLOTS = 11;
  localparam int SLOT_CLOCKS = 22_400;
  localparam int TAIL_CLOCKS = 30_000;
  localparam logic [15:0] CARRIERS = 16'h000F;
  localparam int GROUPS = RBD_CFG_DEFAULT.LANE_GROUPS;
  localparam int APP_BANKS = 2;

  // An APP row holds ten SECDED(39,32) words side by side
  localparam int CODE_BITS = 39;

  // Read code in bits 1:0 of a decoder log address, lane group in 3:2
  localparam int APP_READ = 1;

  // ==========================================================================
  // Fault sets
  // ==========================================================================

  // Each set is a slot of the case file whose jobs all get bad words in the
  // first APP read of every lane group they use. Sets 0 and 1 hold four
  // single-group jobs two symbols apart, which the queue hands to the first
  // free group one after another. Sets 2 and 3 hold one job ganged over all
  // four groups, so every group sees two and four bad words in one read.
  localparam int SETS = 4;
  localparam int SET_SLOT[SETS] = '{2, 4, 6, 8};
  localparam int SET_WORDS[SETS] = '{2, 4, 2, 4};
  localparam int SET_FIRST_TERMINAL[SETS] = '{3, 9, 14, 17};
  localparam int SET_LAST_TERMINAL[SETS] = '{6, 12, 14, 17};
  localparam int SET_SPAN[SETS] = '{1, 1, 4, 4};
  localparam int SETTLE_CLOCKS = 2_000;

  // Codewords hit in a row, spread over the lanes
  localparam int WORD_PLACE[4] = '{0, 9, 4, 6};

  // Set when +TEST names this test
  bit chosen = test_chosen("top_decoder_counts");

  // Every stage must equal the fixed twin's
  initial if (chosen) env.exact_stages = STAGES_ALL;

  `include "rbd_recovery_tasks.svh"

  // ==========================================================================
  // Arming at dispatch
  // ==========================================================================

  int     active_set = -1;
  int     armed_words[GROUPS] = '{default: 0};
  int     armed_index[GROUPS] = '{default: -1};
  int     job_group[int];

  // Faulted reads of each set, by lane group and entry index
  int     read_group[SETS][$];
  int     read_index[SETS][$];

  function automatic bit in_set(int set, int index);
    int terminal = env.sb.expected[index].terminal;
    return terminal >= SET_FIRST_TERMINAL[set] && terminal <= SET_LAST_TERMINAL[set];
  endfunction

  always @(posedge env.clk) if (chosen) begin
    int index;
    int first;
    if (env.rst_n && env.dut.dispatch_valid && env.dut.dispatch_ready) begin
      index = index_from_tag(env.dut.dispatch.job.tag);
      if (index >= 0) job_group[index] = int'(env.dut.dispatch.group);
      if (index >= 0 && active_set >= 0 && in_set(active_set, index)) begin
        first = int'(env.dut.dispatch.group);
        for (int g = first; g < first + SET_SPAN[active_set] && g < GROUPS; g++) begin
          if (armed_words[g] != 0)
            env.sb.error($sformatf("group %0d armed twice in set %0d", g, active_set));
          armed_words[g] = SET_WORDS[active_set];
          armed_index[g] = index;
        end
      end
    end
  end

  // ==========================================================================
  // Bad words on the first read
  // ==========================================================================

  // The words are changed on the falling edge, after the read address has
  // settled and before the RAM samples it, so the read that follows the
  // dispatch sees every one of them.
  for (genvar g = 0; g < GROUPS; g++) begin : g_fault_group
    for (genvar b = 0; b < APP_BANKS; b++) begin : g_fault_bank
      always @(negedge env.clk) if (chosen) begin
        int address;
        int lsb;
        if (armed_words[g] != 0 &&
            env.dut.u_ldpc_decoder.g_group[g].u_group.g_app[b].u_ram.rd_en) begin
          address = int'(env.dut.u_ldpc_decoder.g_group[g].u_group.g_app[b].u_ram.rd_addr);
          for (int word = 0; word < armed_words[g]; word++) begin
            lsb = WORD_PLACE[word] * CODE_BITS;
            env.dut.u_ldpc_decoder.g_group[g].u_group.g_app[b].u_ram.g_flops.memory[address][lsb+:2]
                ^= 2'b11;
          end
          $display("clock %0d: %0d bad words in group %0d bank %0d row %0d, terminal %0d",
                   env.clock, armed_words[g], g, b, address,
                   env.sb.expected[armed_index[g]].terminal);
          read_group[active_set].push_back(g);
          read_index[active_set].push_back(armed_index[g]);
          armed_words[g] = 0;
          armed_index[g] = -1;
        end
      end
    end
  end

  // ==========================================================================
  // Decoder events at the unit port
  // ==========================================================================

  localparam int DECODER_MEMORY_PORT = 4;

  int port_events = 0;
  int port_lost = 0;

  always @(posedge env.clk) if (chosen) begin
    if (env.rst_n) begin
      if (env.dut.mem_event_valid[DECODER_MEMORY_PORT] &&
          env.dut.mem_event_ready[DECODER_MEMORY_PORT]) begin
        port_events++;
        $display("clock %0d: decoder event, uncorrectable %0d, address %0d, context %0d, generation %0d",
                 env.clock, env.dut.mem_event[DECODER_MEMORY_PORT].uncorrectable,
                 env.dut.mem_event[DECODER_MEMORY_PORT].address,
                 env.dut.mem_event[DECODER_MEMORY_PORT].tag.ctx,
                 env.dut.mem_event[DECODER_MEMORY_PORT].tag.gen);
      end
      if (env.dut.mem_event_lost[DECODER_MEMORY_PORT] != '0) begin
        port_lost += int'(env.dut.mem_event_lost[DECODER_MEMORY_PORT]);
        $display("clock %0d: decoder reports %0d events lost", env.clock,
                 env.dut.mem_event_lost[DECODER_MEMORY_PORT]);
      end
    end
  end

  // ==========================================================================
  // One set
  // ==========================================================================

  function automatic bit set_finished(int set);
    foreach (env.sb.expected[i]) begin
      if (in_set(set, i) && !env.sb.stream_outcomes.exists(i)) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Jobs of a set, each using SET_SPAN groups
  function automatic int set_reads(int set);
    return (SET_LAST_TERMINAL[set] - SET_FIRST_TERMINAL[set] + 1) * SET_SPAN[set];
  endfunction

  // The log is emptied before the set, so afterwards it must hold exactly
  // one uncorrectable APP read entry per faulted read, naming its group and
  // job, and MEM_LOST the other bad words of those reads
  task automatic run_set(int set);
    logic [31:0] uncorrected_before;
    logic [31:0] uncorrected_after;
    logic [31:0] lost;
    int          reads;
    int          expected_lost;
    int          matched;
    int          index;
    rbd_tag_t    tag;

    wait_slot(SET_SLOT[set] - 1);
    env.write_register(REG_ERRLOG_CLEAR, 32'(1 << ERRLOG_CLEAR_BIT));
    env.read_register(REG_UNCORRECTED, uncorrected_before);
    active_set = set;
    while (!set_finished(set) && env.slot_number < SET_SLOT[set] + 2) @(posedge env.clk);
    repeat (SETTLE_CLOCKS) @(posedge env.clk);
    active_set = -1;
    foreach (armed_words[g]) begin
      if (armed_words[g] != 0) begin
        env.sb.error($sformatf("set %0d: group %0d armed and never read", set, g));
        armed_words[g] = 0;
      end
    end

    env.read_register(REG_UNCORRECTED, uncorrected_after);
    env.read_register(REG_MEM_LOST, lost);
    read_error_log();
    reads         = read_group[set].size();
    expected_lost = reads * (SET_WORDS[set] - 1);
    $display("set %0d: %0d words a read, %0d reads faulted, UNCORRECTED +%0d, MEM_LOST %0d (expected %0d)",
             set, SET_WORDS[set], reads, uncorrected_after - uncorrected_before, lost,
             expected_lost);

    // Counts
    if (reads != set_reads(set))
      env.sb.error($sformatf("set %0d: %0d lane group reads faulted, expected %0d", set, reads,
                             set_reads(set)));
    if (error_log.size() != reads || log_missed != 0)
      env.sb.error($sformatf("set %0d: log holds %0d entries and missed %0d, expected %0d and 0",
                             set, error_log.size(), log_missed, reads));
    if (uncorrected_after - uncorrected_before != 32'(reads))
      env.sb.error($sformatf("set %0d: UNCORRECTED rose by %0d, expected %0d", set,
                             uncorrected_after - uncorrected_before, reads));
    if (lost != 32'(expected_lost))
      env.sb.error($sformatf("set %0d: MEM_LOST %0d, expected %0d", set, lost, expected_lost));

    // One entry for each read, with its group and job
    foreach (read_group[set][r]) begin
      index = read_index[set][r];
      tag   = start_tag[index];
      matched = 0;
      foreach (error_log[n]) begin
        if (error_log[n].memory == MEM_DECODER && error_log[n].uncorrectable &&
            error_log[n].address == (read_group[set][r] << 2 | APP_READ) &&
            error_log[n].context_number == int'(tag.ctx) && error_log[n].generation == int'(tag.gen))
          matched++;
      end
      if (matched != 1)
        env.sb.entry_error(index, $sformatf("%0d log entries for its read of lane group %0d, expected 1",
                                            matched, read_group[set][r]));
    end
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================

  initial if (chosen) begin
    string case_dir;
    int    terminal;
    bit    faulted;

    bring_up(case_dir, CARRIERS, 100, SLOTS * SLOT_CLOCKS + 4 * TAIL_CLOCKS);
    start_case(case_dir);
    for (int set = 0; set < SETS; set++) run_set(set);

    env.wait_outcomes(SLOTS * SLOT_CLOCKS + TAIL_CLOCKS);
    repeat (1_000) @(posedge env.clk);
    drain_reports();
    print_outcomes();
    $display("decoder port: %0d events taken, %0d reported lost", port_events, port_lost);

    // Only the faulted jobs end by the decoder's error
    foreach (env.sb.expected[i]) begin
      terminal = env.sb.expected[i].terminal;
      faulted  = 1'b0;
      for (int set = 0; set < SETS; set++) faulted |= in_set(set, i);
      if (faulted) env.sb.expect_outcome(i, OUT_MEM_ERROR, int'(RSN_DECODER_ECC));
      else env.sb.expect_outcome(i, OUT_DECODED);
      if (job_group.exists(i))
        $display("terminal %0d: first lane group %0d", terminal, job_group[i]);
    end

    check_resources_returned();
    close_test(CARRIERS);
  end

endmodule
