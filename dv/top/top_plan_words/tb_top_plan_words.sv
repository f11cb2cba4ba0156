// ============================================================================
// tb_top_plan_words.sv : uncorrectable words in plan entries
// ============================================================================

module tb_top_plan_words;

  import rbd_pkg::*;
  import rbd_env_pkg::*;
  import rbd_regs_dpi_pkg::*;

  localparam int SLOTS = 9;
  localparam int SLOT_CLOCKS = 22_400;
  localparam int TAIL_CLOCKS = 30_000;
  localparam logic [15:0] CARRIERS = 16'h0007;

  // Terminals whose entries get double-bit errors, and the words hit. The
  // last entry has two bad words, read in one clock.
  localparam int FAULTS = 5;
  localparam int FAULT_TERMINAL[FAULTS] = '{4, 7, 10, 13, 16};
  localparam logic [PLAN_WORDS-1:0] FAULT_WORDS[FAULTS] = '{4'b0001, 4'b0010, 4'b0100, 4'b1000,
                                                            4'b0101};

  // Set when +TEST names this test
  bit chosen = test_chosen("top_plan_words");

  // Every stage must equal the fixed twin's
  initial if (chosen) env.exact_stages = STAGES_ALL;

  `include "rbd_recovery_tasks.svh"

  // ==========================================================================
  // Plan words and their RAM addresses
  // ==========================================================================

  // Write addresses of each word RAM in order, so entry n of a load is the
  // n-th write
  bit          plan_loading = 1'b0;
  int          plan_address[PLAN_WORDS][$];
  logic [31:0] plan_word[int][PLAN_WORDS];

  for (genvar w = 0; w < PLAN_WORDS; w++) begin : g_plan_word
    always @(posedge env.clk) if (chosen) begin
      if (plan_loading && env.dut.u_plan_table.g_ram[w].u_ram.wr_en)
        plan_address[w].push_back(int'(env.dut.u_plan_table.g_ram[w].u_ram.wr_addr));
    end
  end

  task automatic read_plan(string path);
    int fd;
    int count;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "%s missing", path);
    if ($fscanf(fd, "%d", count) != 1) $fatal(1, "%s: bad count", path);
    for (int entry = 0; entry < count; entry++) begin
      for (int word = 0; word < PLAN_WORDS; word++) begin
        if ($fscanf(fd, "%h", plan_word[entry][word]) != 1) $fatal(1, "%s: short entry %0d", path, entry);
      end
    end
    $fclose(fd);
  endtask

  function automatic int entry_of_terminal(int terminal);
    foreach (plan_word[entry]) begin
      if (field(plan_word[entry][2], "RBD_PE2_TERMINAL") == terminal) return entry;
    end
    $fatal(1, "terminal %0d is not in the plan", terminal);
    return -1;
  endfunction

  // Two stored bits of one word inverted, a double-bit error wherever the
  // check bits sit
  task automatic break_word(int entry, int word);
    int address = plan_address[word][entry];
    case (word)
      0: env.dut.u_plan_table.g_ram[0].u_ram.g_flops.memory[address][1:0] ^= 2'b11;
      1: env.dut.u_plan_table.g_ram[1].u_ram.g_flops.memory[address][1:0] ^= 2'b11;
      2: env.dut.u_plan_table.g_ram[2].u_ram.g_flops.memory[address][1:0] ^= 2'b11;
      default: env.dut.u_plan_table.g_ram[3].u_ram.g_flops.memory[address][1:0] ^= 2'b11;
    endcase
  endtask

  // ==========================================================================
  // Faulted entries
  // ==========================================================================

  int          fault_index[FAULTS];
  int          fault_entry[FAULTS];
  int          next_stream_fault = 0;
  bit          fifo_seen[FAULTS];
  logic        active_bank = 1'b0;

  function automatic int fault_of_entry(int entry);
    for (int fault = 0; fault < FAULTS; fault++) begin
      if (fault_entry[fault] == entry) return fault;
    end
    return -1;
  endfunction

  // A field of a faulted entry as its report must give it
  function automatic int unsigned plan_field(int fault, int word, string name);
    if (FAULT_WORDS[fault][word]) return 0;
    return field(plan_word[fault_entry[fault]][word], name);
  endfunction

  // ==========================================================================
  // Status words
  // ==========================================================================

  // Status words of plan ECC entries are taken in walk order, because a bad
  // word 2 leaves them without a terminal to match. Every other word goes
  // to the scoreboard.
  task automatic take_plan_status(packet_t packet);
    logic    [63:0] word = packet.status_word;
    status_t        status = decode_status(word);
    int             fault;
    int             index;
    string          seen;

    if (next_stream_fault >= FAULTS) begin
      env.sb.error($sformatf("plan ECC status word %h for no faulted entry", word));
      return;
    end
    fault = next_stream_fault++;
    index = fault_index[fault];
    seen  = $sformatf("status word %h", word);

    if (status.slot != plan_field(fault, 0, "RBD_PE0_SLOT"))
      env.sb.entry_error(index, $sformatf("slot %0d in %s", status.slot, seen));
    if (status.carrier != plan_field(fault, 0, "RBD_PE0_CARRIER"))
      env.sb.entry_error(index, $sformatf("carrier %0d in %s", status.carrier, seen));
    if (status.terminal != plan_field(fault, 2, "RBD_PE2_TERMINAL"))
      env.sb.entry_error(index, $sformatf("terminal %0d in %s", status.terminal, seen));
    if (status.iterations != 0 || status.payload_bytes != 0 || packet.payload.size() != 0)
      env.sb.entry_error(index, $sformatf("iterations or payload in %s", seen));
    if (field(word, "RBD_SW_UNKNOWN") != int'(FAULT_WORDS[fault]))
      env.sb.entry_error(index, $sformatf("unknown words %b in %s, expected %b",
                                          field(word, "RBD_SW_UNKNOWN"), seen, FAULT_WORDS[fault]));
    if (word[63:62] != 2'b00) env.sb.entry_error(index, $sformatf("reserved bits set in %s", seen));

    env.sb.stream_outcomes[index] = int'(status.outcome);
    env.sb.stream_reasons[index]  = int'(status.reason);
    env.sb.stream_status[index]   = status;
    env.sb.outcome_count[status.outcome]++;
  endtask

  always @(posedge env.clk) if (chosen) begin
    packet_t packet;
    status_t status;
    while (env.test_packets.size() != 0) begin
      packet = env.test_packets.pop_front();
      status = decode_status(packet.status_word);
      if (status.outcome == OUT_MEM_ERROR && status.reason == RSN_PLAN_ECC) take_plan_status(packet);
      else env.sb.add_packet(packet);
    end
  end

  // ==========================================================================
  // Status FIFO
  // ==========================================================================

  // Plan ECC reports are matched by entry index, every other by terminal
  task automatic check_plan_report(logic [REPORT_W-1:0] report);
    logic    [31:0] word0 = report[31:0];
    logic    [31:0] word1 = report[63:32];
    logic    [31:0] word2 = report[95:64];
    logic    [31:0] word3 = report[127:96];
    status_t        status = decode_report(report);
    int             entry = int'(word1[RW1_ENTRY_LSB+:ENTRY_W]);
    int             fault = fault_of_entry(entry);
    int             index;
    logic    [31:0] known_bits;
    string          seen = $sformatf("report %h %h %h %h", word0, word1, word2, word3);

    if (fault < 0) begin
      env.sb.error($sformatf("plan ECC report of entry %0d, which has no bad word: %s", entry, seen));
      return;
    end
    index = fault_index[fault];
    if (fifo_seen[fault]) begin
      env.sb.entry_error(index, $sformatf("second report %s", seen));
      return;
    end
    fifo_seen[fault] = 1'b1;

    if (status.slot != plan_field(fault, 0, "RBD_PE0_SLOT"))
      env.sb.entry_error(index, $sformatf("slot %0d in %s", status.slot, seen));
    if (status.carrier != plan_field(fault, 0, "RBD_PE0_CARRIER"))
      env.sb.entry_error(index, $sformatf("carrier %0d in %s", status.carrier, seen));
    if (status.terminal != plan_field(fault, 2, "RBD_PE2_TERMINAL"))
      env.sb.entry_error(index, $sformatf("terminal %0d in %s", status.terminal, seen));
    if (status.iterations != 0 || status.slips != 0)
      env.sb.entry_error(index, $sformatf("iterations or slips in %s", seen));

    // Word 2 holds the unknown words and the bank, word 3 nothing
    if (field(word2, "RBD_RW2_UNKNOWN") != int'(FAULT_WORDS[fault]))
      env.sb.entry_error(index, $sformatf("unknown words %b in %s, expected %b",
                                          field(word2, "RBD_RW2_UNKNOWN"), seen, FAULT_WORDS[fault]));
    if (((word2 & 32'(constant("RBD_RW2_BANK"))) != 0) != active_bank)
      env.sb.entry_error(index, $sformatf("bank in %s, expected bank %0d", seen, active_bank));
    known_bits = 32'(constant("RBD_RW2_UNKNOWN_MASK")) | 32'(constant("RBD_RW2_BANK"));
    if ((word2 & ~known_bits) != 0 || word3 != 0)
      env.sb.entry_error(index, $sformatf("reserved or measurement bits set in %s", seen));

    env.sb.fifo_outcomes[index] = int'(status.outcome);
    env.sb.fifo_reasons[index]  = int'(status.reason);
    env.sb.fifo_status[index]   = status;
  endtask

  task automatic drain_fifo();
    logic [        31:0] level;
    logic [REPORT_W-1:0] report;
    env.read_register(REG_STATUS_LEVEL, level);
    repeat (level) begin
      for (int word = 0; word < REPORT_WORDS; word++) begin
        env.read_register(REG_STATUS_DATA0 + 16'(word * 4), report[32*word+:32]);
      end
      if (report[32+RW1_REASON_LSB+:5] == 5'(RSN_PLAN_ECC)) check_plan_report(report);
      else env.sb.add_fifo(report);
    end
  endtask

  // ==========================================================================
  // Statistics
  // ==========================================================================

  // An entry whose word 0 is unknown has no carrier and is not counted
  task automatic check_plan_statistics();
    int          expected[16][NUM_OUTCOMES];
    int          fault;
    logic [31:0] count;

    foreach (expected[c, o]) expected[c][o] = 0;
    foreach (env.sb.stream_outcomes[i]) begin
      fault = -1;
      for (int f = 0; f < FAULTS; f++) begin
        if (fault_index[f] == i) fault = f;
      end
      if (fault >= 0 && FAULT_WORDS[fault][0]) continue;
      expected[env.sb.expected[i].carrier][env.sb.stream_outcomes[i]]++;
    end
    for (int carrier = 0; carrier < 16; carrier++) begin
      if (!CARRIERS[carrier]) continue;
      for (int outcome = 0; outcome < NUM_OUTCOMES; outcome++) begin
        env.read_register(REG_STATS_BASE + 16'(32 * carrier + 4 * outcome), count);
        if (count != 32'(expected[carrier][outcome]))
          env.sb.error($sformatf("carrier %0d outcome %0d counted %0d, expected %0d", carrier,
                                 outcome, count, expected[carrier][outcome]));
      end
    end
  endtask

  // ==========================================================================
  // Error log
  // ==========================================================================

  // With the scrubber off only the walk reads the plan, once per entry, so
  // the log holds one uncorrectable plan entry per faulted entry and the
  // second bad word of the last one is counted in MEM_LOST
  task automatic check_plan_log();
    logic [31:0] uncorrected;
    logic [31:0] lost;
    int          found;
    int          address;

    env.read_register(REG_UNCORRECTED, uncorrected);
    env.read_register(REG_MEM_LOST, lost);
    read_error_log();
    $display("UNCORRECTED %0d, MEM_LOST %0d", uncorrected, lost);
    if (uncorrected != 32'(FAULTS))
      env.sb.error($sformatf("UNCORRECTED %0d, expected %0d", uncorrected, FAULTS));
    if (lost != 32'd1) env.sb.error($sformatf("MEM_LOST %0d, expected 1", lost));
    if (error_log.size() != FAULTS || log_missed != 0)
      env.sb.error($sformatf("log holds %0d entries and missed %0d, expected %0d and 0",
                             error_log.size(), log_missed, FAULTS));
    if (log_matches(MEM_PLAN, 1'b1) != error_log.size())
      env.sb.error("log holds entries other than uncorrectable plan errors");

    for (int fault = 0; fault < FAULTS; fault++) begin
      found = 0;
      for (int word = 0; word < PLAN_WORDS; word++) begin
        if (!FAULT_WORDS[fault][word]) continue;
        address = PLAN_WORDS * plan_address[word][fault_entry[fault]] + word;
        foreach (error_log[n]) begin
          if (error_log[n].memory == MEM_PLAN && error_log[n].address == address) found++;
        end
      end
      if (found != 1)
        env.sb.entry_error(fault_index[fault], $sformatf("%0d log entries at its bad words, expected 1",
                                                         found));
    end
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================

  initial if (chosen) begin
    string       case_dir;
    logic [31:0] control;
    int          terminal;
    int          fault;

    bring_up(case_dir, CARRIERS, 100, SLOTS * SLOT_CLOCKS + 4 * TAIL_CLOCKS);
    env.write_register(REG_CTRL, CTRL_ENABLE);
    env.own_packets = 1'b1;

    // Plan, then the double-bit errors into an empty log
    read_plan({case_dir, "/plan.txt"});
    plan_loading = 1'b1;
    env.load_plan({case_dir, "/plan.txt"});
    plan_loading = 1'b0;
    env.write_register(REG_ERRLOG_CLEAR, 32'(1 << ERRLOG_CLEAR_BIT));
    @(negedge env.clk);
    for (fault = 0; fault < FAULTS; fault++) begin
      fault_entry[fault] = entry_of_terminal(FAULT_TERMINAL[fault]);
      fifo_seen[fault]   = 1'b0;
      for (int word = 0; word < PLAN_WORDS; word++) begin
        if (FAULT_WORDS[fault][word]) break_word(fault_entry[fault], word);
      end
    end

    env.start(case_dir);
    use_plan_slots();
    for (fault = 0; fault < FAULTS; fault++) fault_index[fault] = index_of(FAULT_TERMINAL[fault]);
    wait_slot(1);
    env.read_register(REG_PLAN_CTRL, control);
    active_bank = control[PLAN_BANK_BIT];
    $display("active plan bank %0d", active_bank);

    env.wait_outcomes(SLOTS * SLOT_CLOCKS + TAIL_CLOCKS);
    repeat (1_000) @(posedge env.clk);
    drain_fifo();
    print_outcomes();

    // The faulted entries end by plan ECC, every other entry decodes
    foreach (env.sb.expected[i]) begin
      terminal = env.sb.expected[i].terminal;
      fault    = -1;
      for (int f = 0; f < FAULTS; f++) begin
        if (FAULT_TERMINAL[f] == terminal) fault = f;
      end
      if (fault >= 0) env.sb.expect_outcome(i, OUT_MEM_ERROR, int'(RSN_PLAN_ECC));
      else env.sb.expect_outcome(i, OUT_DECODED);
    end
    for (fault = 0; fault < FAULTS; fault++) begin
      if (!fifo_seen[fault]) env.sb.entry_error(fault_index[fault], "no plan ECC report");
    end
    if (next_stream_fault != FAULTS)
      env.sb.error($sformatf("%0d plan ECC status words, expected %0d", next_stream_fault, FAULTS));

    check_plan_log();
    check_plan_statistics();
    if (rbd_regs_misses() != 0) env.sb.error("header constants missing from the DPI table");
    check_resources_returned();
    report_latency();
    env.sb.check_complete(1'b1);
    env.finish();
    $finish;
  end

endmodule
