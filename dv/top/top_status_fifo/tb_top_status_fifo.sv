// ============================================================================
// tb_top_status_fifo.sv : status FIFO, interrupts, error log and statistics
// ============================================================================

module tb_top_status_fifo;

  import rbd_pkg::*;
  import rbd_env_pkg::*;
  import rbd_regs_dpi_pkg::*;

  localparam int SUPERFRAME_SLOTS   = 4;
  localparam int SLOT_CLOCKS        = 22_400;
  localparam int SUPERFRAME_CLOCKS  = SUPERFRAME_SLOTS * SLOT_CLOCKS;
  localparam int TAIL_CLOCKS        = 30_000;
  localparam int FIFO_DEPTH         = 64;
  localparam int THRESHOLD          = 8;
  localparam int FILL_READY_PERCENT = 5;
  localparam int WALK_CLOCKS        = 4_000;
  localparam int SINGLE_FLIPS       = 17;
  localparam int FLIP_BASE          = 400;
  localparam int SCRUB_TIMEOUT      = 400_000;
  localparam int SYNTHETIC_TERMINAL = 1000;
  localparam int LATE_TERMINAL      = 3000;
  localparam int LATE_SLOT          = 5;
  localparam int CAPPED_SLOT        = 2;
  localparam int BURST_CARRIER      = 0;
  localparam int DESCRIPTOR_BITS    = 3 * 98;
  localparam int DESCRIPTOR_BIT     = 17;

  // Set when +TEST names this test
  bit chosen = test_chosen("top_status_fifo");

  // Every stage must equal the fixed twin's
  initial if (chosen) env.exact_stages = STAGES_ALL;

  `include "rbd_regs_tasks.svh"

  // Entries that take no context, by terminal: plan entry index, carrier,
  // outcome and reason
  int     fill_entry[int];
  int     fill_carrier[int];
  int     fill_outcome[int];
  int     fill_reason[int];
  int     fill_total;
  int     meet_terminal;
  int     meet_count;
  int     reports_seen = 0;
  longint pops_in_walk = 0;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic logic [31:0] irq_bit(string name);
    return 32'(constant({"RBD_IRQ_", name}));
  endfunction

  function automatic int read_fill(string path);
    int fd = $fopen(path, "r");
    int count;
    int terminal;
    int plan_entry;
    int carrier;
    int outcome;
    int reason;
    if (fd == 0) $fatal(1, "%s missing", path);
    if ($fscanf(fd, "%d", count) != 1) $fatal(1, "%s: bad count", path);
    for (int n = 0; n < count; n++) begin
      if ($fscanf(fd, "%d %d %d %d %d", terminal, plan_entry, carrier, outcome, reason) != 5)
        $fatal(1, "%s: bad line %0d", path, n);
      fill_entry[terminal]   = plan_entry;
      fill_carrier[terminal] = carrier;
      fill_outcome[terminal] = outcome;
      fill_reason[terminal]  = reason;
    end
    $fclose(fd);
    return count;
  endfunction

  // Pops the head report, checks the fields fixed by its entry and hands
  // it to the scoreboard
  task automatic pop_and_check(output int terminal);
    logic [127:0] report;
    logic [ 31:0] word1;
    status_t      status;
    pop_report(report);
    word1    = report[63:32];
    terminal = field(report[31:0], "RBD_RW0_TERMINAL");
    reports_seen++;
    if (report == '0) begin
      env.sb.error("empty report popped while the level was not zero");
      return;
    end
    status = decode_report(report);
    if (field(report[31:0], "RBD_RW0_SLOT") != status.slot || terminal != status.terminal ||
        field(word1, "RBD_RW1_CARRIER") != status.carrier ||
        field(word1, "RBD_RW1_OUTCOME") != int'(status.outcome) ||
        field(word1, "RBD_RW1_REASON") != int'(status.reason) ||
        field(word1, "RBD_RW1_ITER") != status.iterations)
      env.sb.error($sformatf("header fields of report %h disagree", report));
    if (fill_entry.exists(terminal)) begin
      if (field(word1, "RBD_RW1_ENTRY") != fill_entry[terminal] ||
          field(word1, "RBD_RW1_CARRIER") != fill_carrier[terminal] ||
          field(word1, "RBD_RW1_OUTCOME") != fill_outcome[terminal] ||
          field(word1, "RBD_RW1_REASON") != fill_reason[terminal] ||
          field(word1, "RBD_RW1_ITER") != 0 || field(word1, "RBD_RW1_SLIPS") != 0 ||
          report[127:64] != '0)
        env.sb.error($sformatf("terminal %0d report %h", terminal, report));
    end
    env.sb.add_fifo(report);
  endtask

  task automatic wait_slot(int slot, int phase);
    while (env.slot_number < slot || (env.slot_number == slot && env.slot_phase < phase))
      @(negedge env.clk);
  endtask

  task automatic expect_irq_status(logic [31:0] mask, logic [31:0] expected, string what);
    logic [31:0] value;
    read_name("IRQ_STATUS", value);
    if ((value & mask) !== expected)
      env.sb.error($sformatf("%s: IRQ_STATUS %h", what, value));
  endtask

  // ==========================================================================
  // Overflow, interrupt and drain
  // ==========================================================================

  task automatic check_overflow(int fill_count);
    logic [31:0] overflow = irq_bit("STATUS_OVERFLOW");
    logic [31:0] threshold = irq_bit("STATUS_THRESH");
    logic [31:0] value;
    logic [31:0] words[4];
    int          terminal;

    expect_value(address_of("STATUS_LEVEL"), FIFO_DEPTH, "level after the fill");
    expect_value(address_of("STATUS_LOST"), fill_count - FIFO_DEPTH, "reports lost to the fill");
    expect_irq_status(overflow | threshold, overflow | threshold, "after the fill");
    if (env.irq !== 1'b1) env.sb.error("irq low with the overflow enabled and set");

    // Mask, enable and clear
    write_name("IRQ_ENABLE", 32'h0);
    wait_irq(1'b0, "every enable clear");
    write_name("IRQ_ENABLE", threshold);
    wait_irq(1'b1, "threshold enabled");
    write_name("IRQ_ENABLE", overflow);
    write_name("IRQ_STATUS", overflow);
    wait_irq(1'b0, "overflow cleared");
    expect_irq_status(overflow, 32'h0, "overflow cleared");

    // The threshold bit cannot be cleared while the level stays at or above it
    write_name("IRQ_STATUS", threshold);
    expect_irq_status(threshold, threshold, "threshold cleared with the FIFO full");

    // Word reads other than word 3 leave the entry in place
    for (int word = 0; word < 3; word++)
      read_name($sformatf("STATUS_DATA%0d", 2 - word), words[word]);
    read_name("STATUS_DATA1", value);
    if (value !== words[1]) env.sb.error("second read of word 1 differs");
    expect_value(address_of("STATUS_LEVEL"), FIFO_DEPTH, "level after reads of words 0 to 2");

    // Drain in order
    for (int n = 0; n < FIFO_DEPTH; n++) begin
      pop_and_check(terminal);
      if (terminal != SYNTHETIC_TERMINAL + n)
        env.sb.error($sformatf("report %0d holds terminal %0d", n, terminal));
    end
    expect_value(address_of("STATUS_LEVEL"), 0, "level after the drain");

    // Reads of an empty FIFO
    for (int word = 0; word < 4; word++)
      expect_value(address_of($sformatf("STATUS_DATA%0d", word)), 32'h0, "empty FIFO read");
    expect_value(address_of("STATUS_LEVEL"), 0, "level after reading an empty FIFO");
    expect_value(address_of("STATUS_LOST"), fill_count - FIFO_DEPTH, "lost after empty reads");
    write_name("IRQ_STATUS", threshold);
    expect_irq_status(threshold, 32'h0, "threshold after the drain");
  endtask

  // ==========================================================================
  // Pops against pushes
  // ==========================================================================

  task automatic pop_through_walk(longint pulse);
    logic [31:0] level;
    int          terminal;
    int          next = meet_terminal;
    longint      deadline = pulse + 20_000;

    // A threshold of zero keeps its bit clear however full the FIFO gets
    write_name("STATUS_THRESH", 0);
    write_name("IRQ_STATUS", irq_bit("STATUS_THRESH"));

    wait_clock(pulse - 300);
    while (next < meet_terminal + meet_count && env.clock < deadline) begin
      read_name("STATUS_LEVEL", level);
      if (level > FIFO_DEPTH) env.sb.error($sformatf("status level %0d", level));
      if (level == 0) continue;
      pop_and_check(terminal);
      if (apb_done_clock >= pulse && apb_done_clock < pulse + meet_count * 4) pops_in_walk++;
      if (terminal >= meet_terminal && terminal < LATE_TERMINAL) begin
        if (terminal != next)
          env.sb.error($sformatf("terminal %0d popped for %0d", terminal, next));
        next = terminal + 1;
      end
    end
    if (next != meet_terminal + meet_count)
      env.sb.error($sformatf("%0d of %0d meet reports popped", next - meet_terminal, meet_count));
    expect_irq_status(irq_bit("STATUS_THRESH"), 32'h0, "threshold bit with STATUS_THRESH 0");
    write_name("STATUS_THRESH", THRESHOLD);
  endtask

  // ==========================================================================
  // Statistics and lost counts against the scoreboard
  // ==========================================================================

  task automatic check_statistics();
    int          expected[16][NUM_OUTCOMES];
    int          stream_missing = 0;
    int          fifo_missing = 0;
    int          outcome;
    logic [31:0] value;

    foreach (expected[c, o]) expected[c][o] = 0;
    foreach (env.sb.expected[i]) begin
      if (!env.sb.stream_outcomes.exists(i)) stream_missing++;
      if (!env.sb.fifo_outcomes.exists(i)) fifo_missing++;
      if (env.sb.stream_outcomes.exists(i)) outcome = env.sb.stream_outcomes[i];
      else if (env.sb.fifo_outcomes.exists(i)) outcome = env.sb.fifo_outcomes[i];
      else if (fill_entry.exists(env.sb.expected[i].terminal))
        outcome = fill_outcome[env.sb.expected[i].terminal];
      else begin
        env.sb.entry_error(i, "no outcome on the stream or in the FIFO");
        continue;
      end
      expected[env.sb.expected[i].carrier][outcome]++;
    end

    for (int carrier = 0; carrier < 16; carrier++)
      for (int code = 0; code < NUM_OUTCOMES; code++)
        expect_value(16'(rbd_regs_stats(carrier, code)), expected[carrier][code],
                     $sformatf("statistics of carrier %0d outcome %0d", carrier, code));
    expect_value(address_of("STREAM_LOST"), stream_missing, "STREAM_LOST");
    expect_value(address_of("STATUS_LOST"), fifo_missing, "STATUS_LOST");
    $display("statistics: %0d entries, %0d dropped from the stream, %0d lost to the FIFO",
             env.sb.expected.size(), stream_missing, fifo_missing);
  endtask

  // ==========================================================================
  // Detector descriptor error
  // ==========================================================================

  // One data bit of the first descriptor written for the burst carrier is
  // inverted while the descriptor waits for its window, so that the
  // detector's read corrects it and logs a detector event
  bit detector_flipped = 1'b0;

  task automatic flip_first_descriptor();
    logic [DESCRIPTOR_BITS-1:0] swept;
    longint deadline = env.clock + SUPERFRAME_CLOCKS;
    swept = env.dut.u_preamble_detector.u_desc_table.g_flops.memory[BURST_CARRIER];
    while (env.dut.u_preamble_detector.u_desc_table.g_flops.memory[BURST_CARRIER] === swept &&
           env.clock < deadline)
      @(negedge env.clk);
    if (env.clock >= deadline) return;
    env.dut.u_preamble_detector.u_desc_table.g_flops.memory[BURST_CARRIER][DESCRIPTOR_BIT] ^= 1'b1;
    detector_flipped = 1'b1;
  endtask

  task automatic check_detector_error();
    logic [31:0] word0;
    int          address = 'h80 + 4 * BURST_CARRIER;

    if (!detector_flipped) env.sb.error("no descriptor written for the burst carrier");
    expect_value(address_of("CORRECTED"), 1, "CORRECTED after the descriptor error");
    expect_value(address_of("ERRLOG_COUNT"), 32'(place(1, "RBD_ERRLOG_HELD")),
                 "ERRLOG_COUNT after the descriptor error");
    expect_value(address_of("MEM_LOST"), 0, "MEM_LOST after the descriptor error");
    read_checked(16'(rbd_regs_errlog(0, 0)), word0, "error log");
    if (field(word0, "RBD_ELW0_ADDRESS") != address ||
        field(word0, "RBD_ELW0_MEM") != int'(constant("RBD_MEM_DETECT")) ||
        (word0 & 32'(constant("RBD_ELW0_UNCORRECTABLE"))) != 0 ||
        field(word0, "RBD_ELW0_SYNDROME") == 0 || field(word0, "RBD_ELW0_SYNDROME") == 8'hFF)
      env.sb.error($sformatf("descriptor error logged as %h", word0));
    write_name("ERRLOG_CLEAR", 32'(constant("RBD_ERRLOG_CLEAR")));
    expect_value(address_of("ERRLOG_COUNT"), 32'h0, "ERRLOG_COUNT after the clear");
    expect_value(address_of("CORRECTED"), 1, "CORRECTED after the clear");
  endtask

  // ==========================================================================
  // Error log
  // ==========================================================================

  // Plan RAM word `word` at `address`, bit `position` inverted
  task automatic flip(int word, int address, int position);
    case (word)
      0: env.dut.u_plan_table.g_ram[0].u_ram.g_flops.memory[address][position] ^= 1'b1;
      1: env.dut.u_plan_table.g_ram[1].u_ram.g_flops.memory[address][position] ^= 1'b1;
      2: env.dut.u_plan_table.g_ram[2].u_ram.g_flops.memory[address][position] ^= 1'b1;
      default: env.dut.u_plan_table.g_ram[3].u_ram.g_flops.memory[address][position] ^= 1'b1;
    endcase
  endtask

  task automatic wait_count(string name, int target);
    logic [31:0] value = 0;
    longint      deadline = env.clock + SCRUB_TIMEOUT;
    while (value < target && env.clock < deadline) read_name(name, value);
    if (value < target) env.sb.error($sformatf("%s reached %0d of %0d", name, value, target));
  endtask

  task automatic check_error_log();
    int          depth = $size(env.dut.u_plan_table.g_ram[0].u_ram.g_flops.memory);
    int          flipped[int];
    logic [31:0] word0;
    logic [31:0] word1;
    logic [31:0] value;
    int          address;

    // Single-bit errors, one more than the log holds
    write_name("IRQ_STATUS", 32'(constant("RBD_IRQ_ALL")));
    write_name("IRQ_ENABLE", irq_bit("ERRLOG"));
    for (int n = 0; n < SINGLE_FLIPS; n++) begin
      flip(n % 4, FLIP_BASE + n, n % 39);
      flipped[(FLIP_BASE + n) * 4 + n % 4] = n;
    end
    wait_count("CORRECTED", SINGLE_FLIPS + 1);
    repeat (2_000) @(negedge env.clk);
    $display("plan RAM depth %0d, %0d single-bit errors corrected", depth, SINGLE_FLIPS);
    expect_value(address_of("CORRECTED"), SINGLE_FLIPS + 1, "CORRECTED");
    expect_value(address_of("UNCORRECTED"), 0, "UNCORRECTED after single-bit errors");
    expect_value(address_of("ERRLOG_COUNT"),
                 32'(place(16, "RBD_ERRLOG_HELD") | place(SINGLE_FLIPS - 16, "RBD_ERRLOG_MISSED")),
                 "ERRLOG_COUNT with the log full");
    expect_value(address_of("MEM_LOST"), SINGLE_FLIPS - 16, "MEM_LOST with the log full");
    expect_irq_status(irq_bit("ERRLOG") | irq_bit("UNCORRECTABLE"), irq_bit("ERRLOG"),
                      "after corrected errors");
    if (env.irq !== 1'b1) env.sb.error("irq low with the error log enabled and set");

    for (int slot = 0; slot < 16; slot++) begin
      read_checked(16'(rbd_regs_errlog(slot, 0)), word0, "error log");
      read_checked(16'(rbd_regs_errlog(slot, 1)), word1, "error log");
      address = field(word0, "RBD_ELW0_ADDRESS");
      if (!flipped.exists(address) || field(word0, "RBD_ELW0_MEM") != int'(MEM_PLAN) ||
          (word0 & 32'(constant("RBD_ELW0_UNCORRECTABLE"))) != 0 ||
          field(word0, "RBD_ELW0_SYNDROME") == 0 || field(word0, "RBD_ELW0_SYNDROME") == 8'hFF)
        env.sb.error($sformatf("error log entry %0d: %h %h", slot, word0, word1));
      else flipped.delete(address);
    end

    // Clear of the error log bit, then an uncorrectable error
    write_name("IRQ_STATUS", irq_bit("ERRLOG"));
    wait_irq(1'b0, "error log cleared");
    write_name("IRQ_ENABLE", irq_bit("UNCORRECTABLE"));
    flip(1, FLIP_BASE + 40, 3);
    flip(1, FLIP_BASE + 40, 20);
    wait_count("UNCORRECTED", 1);
    flip(1, FLIP_BASE + 40, 3);
    flip(1, FLIP_BASE + 40, 20);
    wait_irq(1'b1, "uncorrectable enabled");
    read_name("UNCORRECTED", value);
    if (value != 1) env.sb.error($sformatf("UNCORRECTED %0d for one word", value));
    read_name("ERRLOG_COUNT", value);
    if (field(value, "RBD_ERRLOG_HELD") != 16 ||
        field(value, "RBD_ERRLOG_MISSED") != SINGLE_FLIPS - 16 + 1)
      env.sb.error($sformatf("ERRLOG_COUNT %h after the uncorrectable error", value));
    expect_value(address_of("MEM_LOST"), SINGLE_FLIPS - 16 + 1,
                 "MEM_LOST after the uncorrectable error");

    // Software clear, then the first error after it lands in entry 0
    if (rbd_regs_find("ERRLOG_CLEAR") < 0) begin
      env.sb.error("header has no ERRLOG_CLEAR");
    end else begin
      write_name("ERRLOG_CLEAR", 32'(constant("RBD_ERRLOG_CLEAR")));
      expect_value(address_of("ERRLOG_COUNT"), 32'h0, "ERRLOG_COUNT after the clear");
      expect_value(address_of("MEM_LOST"), 32'h0, "MEM_LOST after the clear");
      expect_value(address_of("CORRECTED"), SINGLE_FLIPS + 1, "CORRECTED after the log clear");
      expect_value(address_of("UNCORRECTED"), 1, "UNCORRECTED after the log clear");
      write_name("IRQ_STATUS", 32'(constant("RBD_IRQ_ALL")));
      flip(2, FLIP_BASE + 60, 7);
      wait_count("CORRECTED", SINGLE_FLIPS + 2);
      repeat (200) @(negedge env.clk);
      expect_value(address_of("ERRLOG_COUNT"), 32'(place(1, "RBD_ERRLOG_HELD")),
                   "ERRLOG_COUNT after the first error past the clear");
      read_checked(16'(rbd_regs_errlog(0, 0)), word0, "error log");
      if (field(word0, "RBD_ELW0_ADDRESS") != (FLIP_BASE + 60) * 4 + 2 ||
          field(word0, "RBD_ELW0_MEM") != int'(MEM_PLAN) ||
          (word0 & 32'(constant("RBD_ELW0_UNCORRECTABLE"))) != 0)
        env.sb.error($sformatf("first entry after the clear: %h", word0));
      expect_irq_status(irq_bit("ERRLOG"), irq_bit("ERRLOG"),
                        "after the first error past the clear");
    end

    write_name("IRQ_STATUS", 32'(constant("RBD_IRQ_ALL")));
    write_name("IRQ_ENABLE", 32'h0);
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================

  initial if (chosen) begin
    string  case_dir;
    longint pulse;

    if (!$value$plusargs("CASE_DIR=%s", case_dir)) $fatal(1, "CASE_DIR not given");
    env.watchdog_clocks = 3 * SUPERFRAME_CLOCKS + 2 * SCRUB_TIMEOUT;
    fill_total    = read_fill({case_dir, "/fill.txt"});
    meet_terminal = 2000;
    meet_count    = 0;
    foreach (fill_entry[terminal])
      if (terminal >= meet_terminal && terminal < LATE_TERMINAL) meet_count++;

    // Bring-up and the filling plan
    env.reset_for(10);
    env.wait_sweep();
    env.configure(16'h0001);
    write_name("STATUS_THRESH", THRESHOLD);
    write_name("IRQ_ENABLE", irq_bit("STATUS_OVERFLOW"));
    env.ready_percent = FILL_READY_PERCENT;
    env.load_plan({case_dir, "/plan.txt"});
    env.start(case_dir);
    fork
      flip_first_descriptor();
    join_none
    foreach (env.sb.expected[i]) begin
      if (fill_entry.exists(env.sb.expected[i].terminal)) env.sb.expected[i].end_clock = -1;
      if (env.sb.expected[i].terminal == LATE_TERMINAL) env.sb.expected[i].slot_index = LATE_SLOT;
    end

    // Overflow at the first walk
    repeat (WALK_CLOCKS) @(negedge env.clk);
    check_overflow(fill_total - meet_count - 1);
    env.ready_percent = 100;

    // Second plan, then no decoder iterations for the burst of one slot
    env.load_plan({case_dir, "/plan_1.txt"});
    wait_slot(CAPPED_SLOT, 8_000);
    write_name("ITER_MAX", 0);
    wait_slot(CAPPED_SLOT + 1, 8_000);
    write_name("ITER_MAX", ITERATION_MAX);

    // Pops while the second plan is walked
    pulse = env.run_start + SUPERFRAME_CLOCKS;
    pop_through_walk(pulse);
    write_name("PLAN_COUNT", 0);
    write_name("PLAN_CTRL", 32'(constant("RBD_PLAN_SWAP")));
    $display("%0d pops completed while the second plan was walked", pops_in_walk);

    // Bursts finish, then the rest of the FIFO
    env.wait_outcomes(SUPERFRAME_CLOCKS + TAIL_CLOCKS);
    repeat (2_000) @(negedge env.clk);
    begin
      logic [31:0] level;
      int          terminal;
      read_name("STATUS_LEVEL", level);
      repeat (level) pop_and_check(terminal);
    end

    // Outcomes, one of each but CRC fail
    foreach (env.sb.expected[i]) begin
      int terminal;
      terminal = env.sb.expected[i].terminal;
      if (fill_entry.exists(terminal) && env.sb.stream_outcomes.exists(i))
        env.sb.expect_outcome(i, rbd_outcome_e'(fill_outcome[terminal]), fill_reason[terminal]);
      else if (fill_entry.exists(terminal)) continue;
      else if (!env.sb.expected[i].present)
        env.sb.expect_outcome(i, OUT_NO_BURST, int'(RSN_DETECT));
      else if (env.sb.expected[i].slot == CAPPED_SLOT)
        env.sb.expect_outcome(i, OUT_NOT_CONVERGED, int'(RSN_ITER_MAX));
      else env.sb.expect_outcome(i, OUT_DECODED);
    end
    check_statistics();
    check_detector_error();
    check_error_log();

    report_latency();
    if (rbd_regs_misses() != 0) env.sb.error("header constants missing from the DPI table");
    $display("%0d reports popped", reports_seen);
    env.finish();
    $finish;
  end

endmodule
