// ============================================================================
// tb_top_lost_events.sv : memory errors close together, logged or counted
// ============================================================================

module tb_top_lost_events;

  import rbd_pkg::*;
  import rbd_env_pkg::*;

  localparam int SLOTS = 5;
  localparam int SLOT_CLOCKS = 22_400;
  localparam int TAIL_CLOCKS = 30_000;
  localparam int READY_PERCENT = 70;
  localparam logic [15:0] CARRIERS = 16'h000F;
  localparam int LLR_BANKS = LOAD_LLRS / rbd_decode_pkg::CHUNK_LLRS;
  localparam int GROUPS = RBD_CFG_DEFAULT.LANE_GROUPS;
  localparam int APP_BANKS = 2;

  // Pair 0 hits the first two reads of one LLR bank in its burst's load,
  // pair 1 the first read of each of two LLR banks, pair 2 the first two
  // reads of one APP bank of the lane group that takes its burst's job, and
  // pair 3 two words of one plan entry, which one read reports as one error.
  // Pair 3 is placed before the traffic starts and checked first, and as
  // its entry takes no context, its log entry names none.
  localparam int NUM_PAIRS = 4;
  localparam int PAIR_SAME_BANK = 0;
  localparam int PAIR_TWO_BANKS = 1;
  localparam int PAIR_DECODER = 2;
  localparam int PAIR_PLAN = 3;
  localparam int PAIR_TERMINAL[NUM_PAIRS] = '{1, 5, 8, 4};
  localparam rbd_mem_e PAIR_MEMORY[NUM_PAIRS] = '{MEM_LLR, MEM_LLR, MEM_DECODER, MEM_PLAN};
  // Words 0 and 2 carry the slot, carrier and terminal of the report, so
  // the plan entry's faults go into words 1 and 3
  localparam int PLAN_FAULT_WORDS[2] = '{1, 3};
  localparam int SAME_BANK = 1;
  localparam int FIRST_BANK = 0;
  localparam int SECOND_BANK = 2;
  localparam int APP_BANK = 0;
  localparam int SETTLE_CLOCKS = 2_000;

  // Set when +TEST names this test
  bit chosen = test_chosen("top_lost_events");

  // Every stage must equal the fixed twin's
  initial if (chosen) env.exact_stages = STAGES_ALL;

  `include "rbd_recovery_tasks.svh"

  // ==========================================================================
  // Arming
  // ==========================================================================

  // The LLR pairs are armed when their burst's first load request is taken,
  // the decoder pair at its job's dispatch
  int pair_index[NUM_PAIRS] = '{-1, -1, -1, -1};
  bit pair_armed[NUM_PAIRS] = '{1'b0, 1'b0, 1'b0, 1'b0};
  int pair_flips[NUM_PAIRS] = '{0, 0, 0, 0};
  bit pair_bank_hit[NUM_PAIRS][2];
  longint pair_clock[NUM_PAIRS][$];
  int decoder_group = -1;

  always @(posedge env.clk) if (chosen) begin
    int index;
    if (env.rst_n && env.dut.load_req_valid && env.dut.load_req_ready) begin
      index = index_from_tag(env.dut.load_req.tag);
      for (int pair = 0; pair < PAIR_DECODER; pair++) begin
        if (index >= 0 && index == pair_index[pair] && pair_flips[pair] == 0) pair_armed[pair] = 1'b1;
      end
    end
    if (env.rst_n && env.dut.dispatch_valid && env.dut.dispatch_ready) begin
      index = index_from_tag(env.dut.dispatch.job.tag);
      if (index >= 0 && index == pair_index[PAIR_DECODER] && pair_flips[PAIR_DECODER] == 0) begin
        pair_armed[PAIR_DECODER] = 1'b1;
        decoder_group            = int'(env.dut.dispatch.group);
      end
    end
  end

  function automatic void note_fault(int pair, int slot);
    pair_clock[pair].push_back(env.clock);
    pair_flips[pair]++;
    pair_bank_hit[pair][slot] = 1'b1;
    if (pair_flips[pair] == 2) pair_armed[pair] = 1'b0;
  endfunction

  // ==========================================================================
  // Double-bit errors on reads
  // ==========================================================================

  // Each fault goes into the word that the RAM is about to read, on the
  // falling edge before the RAM samples the address. Every later read of a
  // bad word before it is written again is counted, since each one is an
  // error that must reach the log or the lost count.
  int bad_reads = 0;

  for (genvar b = 0; b < LLR_BANKS; b++) begin : g_llr_bank
    bit bad_word[int];

    always @(negedge env.clk) if (chosen) begin
      int address;
      if (env.dut.u_llr_pool.g_bank[b].u_ram.en && !env.dut.u_llr_pool.g_bank[b].u_ram.we) begin
        address = int'(env.dut.u_llr_pool.g_bank[b].u_ram.addr);
        if (pair_armed[PAIR_SAME_BANK] && b == SAME_BANK) begin
          note_fault(PAIR_SAME_BANK, pair_flips[PAIR_SAME_BANK]);
          env.dut.u_llr_pool.g_bank[b].u_ram.g_flops.memory[address][1:0] ^= 2'b11;
          bad_word[address] = 1'b1;
          $display("LLR bank %0d word %0d hit at clock %0d", b, address, env.clock);
        end
        if (pair_armed[PAIR_TWO_BANKS] && (b == FIRST_BANK || b == SECOND_BANK) &&
            !pair_bank_hit[PAIR_TWO_BANKS][b == SECOND_BANK]) begin
          note_fault(PAIR_TWO_BANKS, b == SECOND_BANK);
          env.dut.u_llr_pool.g_bank[b].u_ram.g_flops.memory[address][1:0] ^= 2'b11;
          bad_word[address] = 1'b1;
          $display("LLR bank %0d word %0d hit at clock %0d", b, address, env.clock);
        end
      end
    end

    always @(posedge env.clk) if (chosen) begin
      int address;
      if (env.rst_n && env.dut.u_llr_pool.g_bank[b].u_ram.en) begin
        address = int'(env.dut.u_llr_pool.g_bank[b].u_ram.addr);
        if (bad_word.exists(address)) begin
          if (env.dut.u_llr_pool.g_bank[b].u_ram.we) bad_word.delete(address);
          else bad_reads++;
        end
      end
    end
  end

  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    for (genvar b = 0; b < APP_BANKS; b++) begin : g_app_bank
      bit bad_word[int];

      always @(negedge env.clk) if (chosen) begin
        int address;
        if (pair_armed[PAIR_DECODER] && decoder_group == g && b == APP_BANK &&
            env.dut.u_ldpc_decoder.g_group[g].u_group.g_app[b].u_ram.rd_en) begin
          address = int'(env.dut.u_ldpc_decoder.g_group[g].u_group.g_app[b].u_ram.rd_addr);
          note_fault(PAIR_DECODER, pair_flips[PAIR_DECODER]);
          env.dut.u_ldpc_decoder.g_group[g].u_group.g_app[b].u_ram.g_flops.memory[address][1:0] ^= 2'b11;
          bad_word[address] = 1'b1;
          $display("lane group %0d APP bank %0d word %0d hit at clock %0d", g, b, address, env.clock);
        end
      end

      always @(posedge env.clk) if (chosen) begin
        if (env.rst_n && env.dut.u_ldpc_decoder.g_group[g].u_group.g_app[b].u_ram.wr_en)
          bad_word.delete(int'(env.dut.u_ldpc_decoder.g_group[g].u_group.g_app[b].u_ram.wr_addr));
        if (env.rst_n && env.dut.u_ldpc_decoder.g_group[g].u_group.g_app[b].u_ram.rd_en &&
            bad_word.exists(int'(env.dut.u_ldpc_decoder.g_group[g].u_group.g_app[b].u_ram.rd_addr)))
          bad_reads++;
      end
    end
  end

  // The plan entry's words are hit by backdoor at the RAM addresses of its
  // load, before the swap that makes the bank active
  bit plan_loading = 1'b0;
  int plan_address[PLAN_WORDS][$];

  for (genvar w = 0; w < PLAN_WORDS; w++) begin : g_plan_word
    bit bad_word[int];

    always @(posedge env.clk) if (chosen) begin
      if (plan_loading && env.dut.u_plan_table.g_ram[w].u_ram.wr_en)
        plan_address[w].push_back(int'(env.dut.u_plan_table.g_ram[w].u_ram.wr_addr));
      if (env.rst_n && env.dut.u_plan_table.g_ram[w].u_ram.rd_en &&
          bad_word.exists(int'(env.dut.u_plan_table.g_ram[w].u_ram.rd_addr)))
        bad_reads++;
      if (env.rst_n && env.dut.u_plan_table.g_ram[w].u_ram.wr_en)
        bad_word.delete(int'(env.dut.u_plan_table.g_ram[w].u_ram.wr_addr));
    end

    function automatic void flip_entry(int entry);
      int address = plan_address[w][entry];
      env.dut.u_plan_table.g_ram[w].u_ram.g_flops.memory[address][4:3] ^= 2'b11;
      bad_word[address] = 1'b1;
      $display("plan word %0d of entry %0d hit at clock %0d", w, entry, env.clock);
    endfunction
  end

  task automatic hit_plan_entry(int entry);
    @(negedge env.clk);
    g_plan_word[PLAN_FAULT_WORDS[0]].flip_entry(entry);
    g_plan_word[PLAN_FAULT_WORDS[1]].flip_entry(entry);
    pair_clock[PAIR_PLAN].push_back(env.clock);
    pair_clock[PAIR_PLAN].push_back(env.clock);
    pair_flips[PAIR_PLAN] = 2;
  endtask

  // ==========================================================================
  // Check of one pair
  // ==========================================================================

  logic [31:0] uncorrected_before;

  // Every read of a bad word must be held in the log or counted in
  // MEM_LOST, which takes both the errors that find the log full and those
  // dropped before it. The log is cleared after each pair, which also
  // clears MEM_LOST.
  task automatic check_pair(int pair);
    int          index = pair_index[pair];
    logic [31:0] uncorrected;
    logic [31:0] lost;
    int          reached;
    int          held;
    int          named;

    while (!env.sb.stream_outcomes.exists(index) && env.slot_number < SLOTS) @(posedge env.clk);
    repeat (SETTLE_CLOCKS) @(posedge env.clk);
    read_error_log();
    env.read_register(REG_UNCORRECTED, uncorrected);
    env.read_register(REG_MEM_LOST, lost);
    reached            = int'(uncorrected - uncorrected_before);
    uncorrected_before = uncorrected;
    held               = log_matches(PAIR_MEMORY[pair], 1'b1);
    named = start_tag.exists(index) ? log_matches(
        PAIR_MEMORY[pair], 1'b1, int'(start_tag[index].ctx), int'(start_tag[index].gen)) : 0;
    $display("pair %0d: %0d faults, %0d reads of bad words, %0d reached the log, %0d held (%0d naming the burst), MEM_LOST %0d",
             pair, pair_flips[pair], bad_reads, reached, held, named, lost);
    if (pair_clock[pair].size() == 2)
      $display("pair %0d: second fault %0d clocks after the first", pair,
               pair_clock[pair][1] - pair_clock[pair][0]);

    if (pair_flips[pair] != 2) env.sb.error($sformatf("pair %0d placed %0d faults", pair, pair_flips[pair]));
    if (bad_reads < 2) env.sb.error($sformatf("pair %0d: %0d reads of bad words", pair, bad_reads));
    if (held + int'(lost) != bad_reads)
      env.sb.error($sformatf("pair %0d: %0d bad reads, but %0d held and %0d counted lost", pair,
                             bad_reads, held, lost));
    if (held + log_missed != reached)
      env.sb.error($sformatf("pair %0d: %0d held and %0d not held, against %0d in UNCORRECTED",
                             pair, held, log_missed, reached));
    if (int'(lost) < log_missed)
      env.sb.error($sformatf("pair %0d: MEM_LOST %0d below the %0d errors not held", pair, lost,
                             log_missed));
    if (error_log.size() != held)
      env.sb.error($sformatf("pair %0d: %0d other errors in the log", pair, error_log.size() - held));
    if (pair != PAIR_PLAN && named == 0)
      env.sb.error($sformatf("pair %0d: no log entry names the burst", pair));

    env.write_register(REG_ERRLOG_CLEAR, 32'h1 << ERRLOG_CLEAR_BIT);
    expect_register(REG_MEM_LOST, 32'd0, "MEM_LOST after the log clear");
    bad_reads = 0;
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================

  initial if (chosen) begin
    string case_dir;

    // The scrubber is turned off, so that only the loads and the decoder
    // read the bad words
    bring_up(case_dir, CARRIERS, READY_PERCENT, SLOTS * SLOT_CLOCKS + 4 * TAIL_CLOCKS);
    env.write_register(REG_CTRL, CTRL_ENABLE);
    env.read_register(REG_UNCORRECTED, uncorrected_before);
    plan_loading = 1'b1;
    env.load_plan({case_dir, "/plan.txt"});
    plan_loading = 1'b0;
    hit_plan_entry(PAIR_TERMINAL[PAIR_PLAN] - 1);
    env.start(case_dir);
    use_plan_slots();
    foreach (PAIR_TERMINAL[pair]) pair_index[pair] = index_of(PAIR_TERMINAL[pair]);

    check_pair(PAIR_PLAN);
    for (int pair = 0; pair < PAIR_PLAN; pair++) check_pair(pair);
    collect_outcomes(SLOTS * SLOT_CLOCKS + TAIL_CLOCKS);

    // Only the bursts with bad words fail
    expect_memory_errors('{PAIR_TERMINAL[0], PAIR_TERMINAL[1], PAIR_TERMINAL[2], PAIR_TERMINAL[3]},
                         '{RSN_LLR_ECC, RSN_LLR_ECC, RSN_DECODER_ECC, RSN_PLAN_ECC});

    check_resources_returned();
    close_test(CARRIERS);
  end

endmodule
