// ============================================================================
// tb_top_mem_errors.sv : plan, symbol and LLR memory errors by backdoor
// ============================================================================

module tb_top_mem_errors;

  import rbd_pkg::*;
  import rbd_env_pkg::*;

  localparam int SLOTS = 5;
  localparam int SLOT_CLOCKS = 22_400;
  localparam int TAIL_CLOCKS = 30_000;
  localparam int READY_PERCENT = 70;
  localparam logic [15:0] CARRIERS = 16'h0007;
  localparam int LLR_BANKS = LOAD_LLRS / rbd_decode_pkg::CHUNK_LLRS;

  // Terminals hit by each fault
  localparam int SYMBOL_TERMINAL = 1;
  localparam int LLR_TERMINAL = 4;
  localparam int PLAN_DOUBLE_TERMINAL = 7;
  localparam int PLAN_SINGLE_TERMINAL = 8;

  // Windows, in symbols from the nominal start of the target burst, in
  // which only that burst writes the memory. Other bursts start at least
  // 200 symbols later.
  localparam int SYMBOL_WINDOW_FIRST = 100;
  localparam int SYMBOL_WINDOW_LAST = 180;
  localparam int LLR_WINDOW_FIRST = 260;
  localparam int LLR_WINDOW_LAST = 380;

  localparam int SCRUB_WORDS = 4;
  localparam int LLR_BANK_STEP = 97;
  localparam int SCRUB_WAIT_CLOCKS = 80_000;
  localparam int SCRUB_POLL_CLOCKS = 1_000;
  localparam int PLAN_SCRUB_CLOCKS = 5_000;

  // Set when +TEST names this test
  bit chosen = test_chosen("top_mem_errors");

  // Stage comparison with the fixed twin, reported only
  initial if (chosen) env.exact_stages = STAGES_NONE;

  `include "rbd_recovery_tasks.svh"

  // ==========================================================================
  // Plan RAM addresses
  // ==========================================================================

  // Write addresses of each word RAM in order, so entry n of a load is
  // the n-th write
  bit plan_loading = 1'b0;
  int plan_address[PLAN_WORDS][$];

  for (genvar w = 0; w < PLAN_WORDS; w++) begin : g_plan_word
    always @(posedge env.clk) if (chosen) begin
      if (plan_loading && env.dut.u_plan_table.g_ram[w].u_ram.wr_en)
        plan_address[w].push_back(int'(env.dut.u_plan_table.g_ram[w].u_ram.wr_addr));
    end
  end

  task automatic flip_plan(int entry, int word, int bits);
    int address = plan_address[word][entry];
    for (int b = 0; b < bits; b++) begin
      case (word)
        0: env.dut.u_plan_table.g_ram[0].u_ram.g_flops.memory[address][3+b] ^= 1'b1;
        1: env.dut.u_plan_table.g_ram[1].u_ram.g_flops.memory[address][3+b] ^= 1'b1;
        2: env.dut.u_plan_table.g_ram[2].u_ram.g_flops.memory[address][3+b] ^= 1'b1;
        default: env.dut.u_plan_table.g_ram[3].u_ram.g_flops.memory[address][3+b] ^= 1'b1;
      endcase
    end
  endtask

  // ==========================================================================
  // Double-bit errors on words as they are written
  // ==========================================================================

  bit symbol_window = 1'b0;
  bit llr_window = 1'b0;
  int symbol_flips = 0;
  int llr_flips = 0;
  int symbol_written[$];

  always @(posedge env.clk) if (chosen) begin
    if (symbol_window && env.dut.u_symbuf.u_ram.wr_en)
      symbol_written.push_back(int'(env.dut.u_symbuf.u_ram.wr_addr));
  end

  always @(negedge env.clk) if (chosen) begin
    int address;
    while (symbol_written.size() != 0) begin
      address = symbol_written.pop_front();
      env.dut.u_symbuf.u_ram.g_flops.memory[address][1:0] ^= 2'b11;
      symbol_flips++;
    end
  end

  for (genvar b = 0; b < LLR_BANKS; b++) begin : g_llr_bank
    int written[$];

    always @(posedge env.clk) if (chosen) begin
      if (llr_window && env.dut.u_llr_pool.g_bank[b].u_ram.en && env.dut.u_llr_pool.g_bank[b].u_ram.we)
        written.push_back(int'(env.dut.u_llr_pool.g_bank[b].u_ram.addr));
    end

    always @(negedge env.clk) if (chosen) begin
      int address;
      while (written.size() != 0) begin
        address = written.pop_front();
        env.dut.u_llr_pool.g_bank[b].u_ram.g_flops.memory[address][1:0] ^= 2'b11;
        llr_flips++;
      end
    end
  end

  // Holds a window open over the given symbols of a terminal's burst
  task automatic open_window(int terminal, int first, int last, bit llr);
    int     index = index_of(terminal);
    int     carrier = env.sb.expected[index].carrier;
    longint nominal = longint'(env.sb.expected[index].nominal_sample);
    longint open_clock = env.run_start + env.channelizer.sample_clock(carrier, nominal + 2 * first);
    longint close_clock = env.run_start + env.channelizer.sample_clock(carrier, nominal + 2 * last);
    while (env.clock < open_clock) @(posedge env.clk);
    if (llr) llr_window = 1'b1;
    else symbol_window = 1'b1;
    while (env.clock < close_clock) @(posedge env.clk);
    llr_window    = 1'b0;
    symbol_window = 1'b0;
  endtask

  // ==========================================================================
  // Scrubbing of free regions
  // ==========================================================================

  // One bit flipped in words of every symbol and LLR bank before the
  // traffic starts, so that no region is held, then each word must be back
  // to its value. The LLR banks get
  // different addresses so that their scrub events come in different
  // clocks.
  task automatic scrub_free_regions();
    int           symbol_depth = $size(env.dut.u_symbuf.u_ram.g_flops.memory);
    int           llr_depth = $size(env.dut.u_llr_pool.g_bank[0].u_ram.g_flops.memory);
    int           symbol_address[SCRUB_WORDS];
    int           llr_address[SCRUB_WORDS];
    logic [127:0] symbol_word[SCRUB_WORDS];
    logic [127:0] llr_word[LLR_BANKS][SCRUB_WORDS];
    int           address;
    logic [ 31:0] corrected_before;
    logic [ 31:0] corrected_after;
    bit           repaired;

    env.read_register(REG_CORRECTED, corrected_before);
    @(negedge env.clk);
    for (int n = 0; n < SCRUB_WORDS; n++) begin
      symbol_address[n] = (n * symbol_depth) / SCRUB_WORDS + 5 + 13 * n;
      llr_address[n]    = (n * llr_depth) / SCRUB_WORDS + 7 + 11 * n;
      symbol_word[n]    = env.dut.u_symbuf.u_ram.g_flops.memory[symbol_address[n]];
      env.dut.u_symbuf.u_ram.g_flops.memory[symbol_address[n]][n+2] ^= 1'b1;
      address        = llr_address[n];
      llr_word[0][n] = env.dut.u_llr_pool.g_bank[0].u_ram.g_flops.memory[address];
      env.dut.u_llr_pool.g_bank[0].u_ram.g_flops.memory[address][n+2] ^= 1'b1;
      address        = llr_address[n] + LLR_BANK_STEP;
      llr_word[1][n] = env.dut.u_llr_pool.g_bank[1].u_ram.g_flops.memory[address];
      env.dut.u_llr_pool.g_bank[1].u_ram.g_flops.memory[address][n+3] ^= 1'b1;
      address        = llr_address[n] + 2 * LLR_BANK_STEP;
      llr_word[2][n] = env.dut.u_llr_pool.g_bank[2].u_ram.g_flops.memory[address];
      env.dut.u_llr_pool.g_bank[2].u_ram.g_flops.memory[address][n+4] ^= 1'b1;
      address        = llr_address[n] + 3 * LLR_BANK_STEP;
      llr_word[3][n] = env.dut.u_llr_pool.g_bank[3].u_ram.g_flops.memory[address];
      env.dut.u_llr_pool.g_bank[3].u_ram.g_flops.memory[address][n+5] ^= 1'b1;
    end

    // Wait for every word to come back, or for the limit
    for (int waited = 0; waited < SCRUB_WAIT_CLOCKS; waited += SCRUB_POLL_CLOCKS) begin
      repeat (SCRUB_POLL_CLOCKS) @(posedge env.clk);
      repaired = 1'b1;
      for (int n = 0; n < SCRUB_WORDS; n++) begin
        if (env.dut.u_symbuf.u_ram.g_flops.memory[symbol_address[n]] != symbol_word[n] ||
            env.dut.u_llr_pool.g_bank[0].u_ram.g_flops.memory[llr_address[n]] != llr_word[0][n] ||
            env.dut.u_llr_pool.g_bank[1].u_ram.g_flops.memory[llr_address[n] + LLR_BANK_STEP] !=
                llr_word[1][n] ||
            env.dut.u_llr_pool.g_bank[2].u_ram.g_flops.memory[llr_address[n] + 2 * LLR_BANK_STEP] !=
                llr_word[2][n] ||
            env.dut.u_llr_pool.g_bank[3].u_ram.g_flops.memory[llr_address[n] + 3 * LLR_BANK_STEP] !=
                llr_word[3][n])
          repaired = 1'b0;
      end
      if (repaired) begin
        $display("every scrubbed word repaired within %0d clocks", waited + SCRUB_POLL_CLOCKS);
        break;
      end
    end
    for (int n = 0; n < SCRUB_WORDS; n++) begin
      if (env.dut.u_symbuf.u_ram.g_flops.memory[symbol_address[n]] != symbol_word[n])
        env.sb.error($sformatf("symbol word %0d not repaired by the scrubber", symbol_address[n]));
      address = llr_address[n];
      if (env.dut.u_llr_pool.g_bank[0].u_ram.g_flops.memory[address] != llr_word[0][n])
        env.sb.error($sformatf("LLR bank 0 word %0d not repaired by the scrubber", address));
      address = llr_address[n] + LLR_BANK_STEP;
      if (env.dut.u_llr_pool.g_bank[1].u_ram.g_flops.memory[address] != llr_word[1][n])
        env.sb.error($sformatf("LLR bank 1 word %0d not repaired by the scrubber", address));
      address = llr_address[n] + 2 * LLR_BANK_STEP;
      if (env.dut.u_llr_pool.g_bank[2].u_ram.g_flops.memory[address] != llr_word[2][n])
        env.sb.error($sformatf("LLR bank 2 word %0d not repaired by the scrubber", address));
      address = llr_address[n] + 3 * LLR_BANK_STEP;
      if (env.dut.u_llr_pool.g_bank[3].u_ram.g_flops.memory[address] != llr_word[3][n])
        env.sb.error($sformatf("LLR bank 3 word %0d not repaired by the scrubber", address));
    end
    env.read_register(REG_CORRECTED, corrected_after);
    $display("scrubber corrected %0d of %0d words", corrected_after - corrected_before,
             SCRUB_WORDS * (1 + LLR_BANKS));
    if (corrected_after - corrected_before != 32'(SCRUB_WORDS * (1 + LLR_BANKS)))
      env.sb.error("scrub corrections not counted");
  endtask

  // ==========================================================================
  // Error log
  // ==========================================================================

  // Uncorrectable symbol and LLR events as they leave their memories, by
  // the context instance they name. The scrubber's own events name none.
  localparam int SYMBOL_MEMORY_PORT = 2;
  localparam int LLR_MEMORY_PORT = 3;

  int symbol_event_tags[int];
  int llr_event_tags[int];

  always @(posedge env.clk) if (chosen) begin
    if (env.rst_n) begin
      if (env.dut.mem_event_valid[SYMBOL_MEMORY_PORT] && env.dut.mem_event_ready[SYMBOL_MEMORY_PORT] &&
          env.dut.mem_event[SYMBOL_MEMORY_PORT].uncorrectable)
        symbol_event_tags[int'(env.dut.mem_event[SYMBOL_MEMORY_PORT].tag)]++;
      if (env.dut.mem_event_valid[LLR_MEMORY_PORT] && env.dut.mem_event_ready[LLR_MEMORY_PORT] &&
          env.dut.mem_event[LLR_MEMORY_PORT].uncorrectable)
        llr_event_tags[int'(env.dut.mem_event[LLR_MEMORY_PORT].tag)]++;
    end
  end

  // At least one uncorrectable event must name the burst that owns the bad
  // words
  function automatic void check_event_tags(string memory, int terminal, int tags[int]);
    int index = index_of(terminal);
    foreach (tags[tag]) begin
      $display("%s events naming context %0d generation %0d: %0d", memory, tag >> GEN_W,
               tag % (1 << GEN_W), tags[tag]);
    end
    if (!start_tag.exists(index) || !tags.exists(int'(start_tag[index])))
      env.sb.error($sformatf("no uncorrectable %s event names terminal %0d", memory, terminal));
  endfunction

  // ==========================================================================
  // Test
  // ==========================================================================

  initial if (chosen) begin
    string       case_dir;
    logic [31:0] corrected;
    logic [31:0] uncorrected;
    int          waited;
    int          terminal;

    // Bring-up and plan, with the RAM address of every entry word
    bring_up(case_dir, CARRIERS, READY_PERCENT,
             SLOTS * SLOT_CLOCKS + 4 * TAIL_CLOCKS + SCRUB_WAIT_CLOCKS);
    plan_loading = 1'b1;
    env.load_plan({case_dir, "/plan.txt"});
    plan_loading = 1'b0;

    // Single-bit plan error, repaired and logged before the double-bit one
    // goes in, so that the log holds the single one first
    flip_plan(PLAN_SINGLE_TERMINAL - 1, 0, 1);
    waited = 0;
    do begin
      env.read_register(REG_CORRECTED, corrected);
      waited += 100;
      repeat (100) @(posedge env.clk);
    end while (corrected == 0 && waited < PLAN_SCRUB_CLOCKS);
    flip_plan(PLAN_DOUBLE_TERMINAL - 1, 1, 2);

    // Scrubbing while every region is free, then the two burst faults
    scrub_free_regions();
    env.start(case_dir);
    use_plan_slots();
    open_window(SYMBOL_TERMINAL, SYMBOL_WINDOW_FIRST, SYMBOL_WINDOW_LAST, 1'b0);
    open_window(LLR_TERMINAL, LLR_WINDOW_FIRST, LLR_WINDOW_LAST, 1'b1);
    $display("double-bit errors: %0d symbol words, %0d LLR words", symbol_flips, llr_flips);
    if (symbol_flips == 0 || llr_flips == 0) env.sb.error("a window saw no writes");

    collect_outcomes(SLOTS * SLOT_CLOCKS + TAIL_CLOCKS);

    // Only the burst that owns the bad word fails
    foreach (env.sb.expected[i]) begin
      terminal = env.sb.expected[i].terminal;
      if (terminal == SYMBOL_TERMINAL) env.sb.expect_outcome(i, OUT_MEM_ERROR, int'(RSN_SYMBUF_ECC));
      else if (terminal == LLR_TERMINAL) env.sb.expect_outcome(i, OUT_MEM_ERROR, int'(RSN_LLR_ECC));
      else if (terminal == PLAN_DOUBLE_TERMINAL)
        env.sb.expect_outcome(i, OUT_MEM_ERROR, int'(RSN_PLAN_ECC));
      else env.sb.expect_outcome(i, OUT_DECODED);
    end

    // Counters and log
    env.read_register(REG_CORRECTED, corrected);
    env.read_register(REG_UNCORRECTED, uncorrected);
    $display("CORRECTED %0d, UNCORRECTED %0d", corrected, uncorrected);
    if (corrected < 32'(1 + SCRUB_WORDS * (1 + LLR_BANKS)))
      env.sb.error("fewer corrected errors than single-bit errors placed");
    if (uncorrected < 32'd3) env.sb.error("fewer uncorrectable errors than faults placed");
    read_error_log();
    if (log_matches(MEM_PLAN, 1'b0) == 0) env.sb.error("no corrected plan error in the log");
    if (log_matches(MEM_PLAN, 1'b1) == 0) env.sb.error("no uncorrectable plan error in the log");
    check_event_tags("symbol buffer", SYMBOL_TERMINAL, symbol_event_tags);
    check_event_tags("LLR pool", LLR_TERMINAL, llr_event_tags);
    close_test(CARRIERS);
  end

endmodule
