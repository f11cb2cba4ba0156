// ============================================================================
// tb_top_counters.sv : counter saturation, error log clear and FIFO meets
// ============================================================================

module tb_top_counters;

  import rbd_pkg::*;
  import rbd_env_pkg::*;
  import rbd_regs_dpi_pkg::*;

  localparam int          SLOT_CLOCKS       = 4_000;
  localparam int          ENABLED_CARRIER   = 0;
  localparam int          DISABLED_CARRIER  = 2;
  localparam int          FILL_ENTRIES      = 100;
  localparam int          FILL_TERMINAL     = 1000;
  localparam int          LATE_TERMINAL     = 9000;
  localparam int          LATE_SLOT         = 5;
  localparam int          LATE_DATA_SYMBOLS = 408;
  localparam int          EMPTY_SHOTS       = 5;
  localparam int          FIFO_DEPTH        = 64;
  localparam int          LOG_ENTRIES       = 16;
  localparam int          SCRUB_TIMEOUT     = 200_000;
  localparam int          TARGET_RAM        = 1;
  localparam int          TARGET_WORD       = 700;
  localparam int          TARGET_BIT        = 11;
  localparam int          SECOND_RAM        = 2;
  localparam int          SECOND_BIT        = 23;
  localparam int          FILLER_WORD       = 300;
  localparam int          FILLERS           = 17;
  localparam int          MEET_OFFSETS      = 3;
  localparam int          DROPPED_SAMPLES   = 4;
  localparam logic [31:0] COUNT_MAX         = 32'hFFFF_FFFF;
  localparam logic [31:0] MISSED_MAX        = 32'h0000_FFFF;

  // Set when +TEST names this test
  bit chosen = test_chosen("top_counters");

  // Every stage must equal the fixed twin's
  initial if (chosen) env.exact_stages = STAGES_ALL;

  `include "rbd_regs_tasks.svh"

  string preloaded[$];

  // ==========================================================================
  // Port monitors
  // ==========================================================================

  // Every monitor samples at the rising edge and numbers it env.clock + 1,
  // so events, APB phases and levels share one clock count.
  typedef struct {
    longint clock;
    int     port;
    int     address;
    bit     uncorrectable;
  } mem_seen_t;

  typedef struct {
    longint clock;
    int     port;
    int     count;
  } lost_seen_t;

  typedef struct {
    longint clock;
    int     terminal;
  } push_seen_t;

  typedef struct {
    longint clock;
    int     index;
  } read_seen_t;

  mem_seen_t  mem_seen[$];
  lost_seen_t lost_seen[$];
  push_seen_t pushes[$];
  read_seen_t status_reads[$];
  int         level_trace[$];
  longint     trace_start = -1;
  bit         fifo_watch = 1'b0;
  bit         in_access = 1'b0;
  longint     access_phase_clock = -1;
  int         commits[16][NUM_OUTCOMES];
  int         status_beats = 0;

  always @(posedge env.clk) if (chosen) begin
    if (env.rst_n !== 1'b1) begin
      foreach (commits[c, o]) commits[c][o] = 0;
      status_beats = 0;
    end else begin
      for (int port = 0; port < $size(env.dut.mem_event_valid); port++) begin
        if (env.dut.mem_event_valid[port] === 1'b1 && env.dut.mem_event_ready[port] === 1'b1)
          mem_seen.push_back('{env.clock + 1, port, int'(env.dut.mem_event[port].address),
                               env.dut.mem_event[port].uncorrectable});
        if (env.dut.u_apb_regs.mem_event_lost[port] != 0)
          lost_seen.push_back('{env.clock + 1, port,
                                int'(env.dut.u_apb_regs.mem_event_lost[port])});
      end

      if (env.dut.u_report.commit_valid === 1'b1 && env.dut.u_report.commit_ready === 1'b1) begin
        commits[env.dut.u_report.commit.desc.carrier][env.dut.u_report.commit.outcome]++;
        if (fifo_watch)
          pushes.push_back('{env.clock + 1, int'(env.dut.u_report.commit.desc.terminal)});
      end
      if (fifo_watch && env.dut.u_report.report_rd_valid === 1'b1 &&
          env.dut.u_report.report_rd_status === 1'b1)
        status_reads.push_back('{env.clock + 1, int'(env.dut.u_report.report_rd_index)});
      if (fifo_watch) begin
        if (trace_start < 0) trace_start = env.clock + 1;
        level_trace.push_back(int'(env.dut.u_report.status_level));
      end

      if (env.m_axis_tvalid === 1'b1 && env.m_axis_tready === 1'b1 && env.m_axis_tuser === 1'b1)
        status_beats++;
    end

    if (env.apb.psel === 1'b1 && env.apb.penable === 1'b1) begin
      if (!in_access) access_phase_clock = env.clock + 1;
      in_access = 1'b1;
    end else begin
      in_access = 1'b0;
    end
  end

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic logic [31:0] irq_bit(string name);
    return 32'(constant({"RBD_IRQ_", name}));
  endfunction

  function automatic logic [31:0] errlog_count(int held, int missed);
    return 32'(place(held, "RBD_ERRLOG_HELD") | place(missed, "RBD_ERRLOG_MISSED"));
  endfunction

  function automatic logic [31:0] saturated(longint value, longint limit);
    return value > limit ? 32'(limit) : 32'(value);
  endfunction

  // Counter registers written directly, at a falling edge so that no
  // update of the same clock is overwritten
  task automatic preload(string name, logic [31:0] value);
    @(negedge env.clk);
    case (name)
      "CORRECTED":       env.dut.u_apb_regs.corrected_count = value;
      "UNCORRECTED":     env.dut.u_apb_regs.uncorrected_count = value;
      "ERRLOG_MISSED":   env.dut.u_apb_regs.log_missed = 16'(value);
      "MEM_LOST":        env.dut.u_apb_regs.mem_lost_count = value;
      "STATUS_LOST":     env.dut.u_report.status_lost_count = value;
      "STREAM_LOST":     env.dut.u_report.stream_lost_count = value;
      "SAMPLES_DROPPED": env.dut.u_ingress.dropped_count = value;
      default:           $fatal(1, "no backdoor for %s", name);
    endcase
    preloaded.push_back($sformatf("%s to %h", name, value));
  endtask

  task automatic preload_stats(int carrier, int outcome, logic [31:0] value);
    @(negedge env.clk);
    env.dut.u_report.stats[carrier][outcome] = value;
    preloaded.push_back($sformatf("STATS carrier %0d outcome %0d to %h", carrier, outcome, value));
  endtask

  // ==========================================================================
  // Plan RAM errors
  // ==========================================================================

  function automatic logic [38:0] plan_word(int ram, int word);
    case (ram)
      0: return env.dut.u_plan_table.g_ram[0].u_ram.g_flops.memory[word];
      1: return env.dut.u_plan_table.g_ram[1].u_ram.g_flops.memory[word];
      2: return env.dut.u_plan_table.g_ram[2].u_ram.g_flops.memory[word];
      default: return env.dut.u_plan_table.g_ram[3].u_ram.g_flops.memory[word];
    endcase
  endfunction

  task automatic flip(int ram, int word, int position);
    case (ram)
      0: env.dut.u_plan_table.g_ram[0].u_ram.g_flops.memory[word][position] ^= 1'b1;
      1: env.dut.u_plan_table.g_ram[1].u_ram.g_flops.memory[word][position] ^= 1'b1;
      2: env.dut.u_plan_table.g_ram[2].u_ram.g_flops.memory[word][position] ^= 1'b1;
      default: env.dut.u_plan_table.g_ram[3].u_ram.g_flops.memory[word][position] ^= 1'b1;
    endcase
  endtask

  function automatic int log_address(int ram, int word);
    return word * 4 + ram;
  endfunction

  // Waits for `count` plan events after `first`, returns the clock of the last
  task automatic wait_plan_events(int first, int count, string what, output longint clock);
    longint deadline = env.clock + SCRUB_TIMEOUT;
    int     seen = 0;
    int     next = first;
    clock = -1;
    while (seen < count && env.clock < deadline) begin
      @(negedge env.clk);
      while (next < mem_seen.size()) begin
        if (mem_seen[next].port == int'(MEM_PLAN)) begin
          seen++;
          clock = mem_seen[next].clock;
        end
        next++;
      end
    end
    if (seen < count) $fatal(1, "%s: %0d of %0d plan RAM events seen", what, seen, count);
  endtask

  // The scrubber writes the corrected word back after its read, so a new
  // error is placed only once the word holds its original value again
  task automatic wait_restored(int ram, int word, logic [38:0] original, string what);
    int waited = 0;
    while (plan_word(ram, word) !== original) begin
      @(negedge env.clk);
      if (++waited > 2_000) $fatal(1, "%s: plan word %0d/%0d never written back", what, ram, word);
    end
  endtask

  task automatic flip_fillers(int count);
    for (int n = 0; n < count; n++) flip(n % 4, FILLER_WORD + n, (7 * n) % 39);
  endtask

  // With `both` set a second word of the target entry is bad as well, and
  // the entry read logs one event and loses the other
  logic [38:0] target_original;
  logic [38:0] second_original;

  task automatic flip_target(bit both);
    flip(TARGET_RAM, TARGET_WORD, TARGET_BIT);
    if (both) flip(SECOND_RAM, TARGET_WORD, SECOND_BIT);
  endtask

  task automatic wait_target_restored(string what);
    wait_restored(TARGET_RAM, TARGET_WORD, target_original, what);
    wait_restored(SECOND_RAM, TARGET_WORD, second_original, what);
  endtask

  // Log counts from the events and losses seen at the log's ports since the
  // first access clock of the last clear, and error counts since reset,
  // which leave out the errors lost before the log
  longint clear_clock = 0;

  task automatic expect_log_counts(string what);
    int events = 0;
    int lost = 0;
    int uncorrectable = 0;
    int held;
    foreach (mem_seen[i]) begin
      if (mem_seen[i].clock >= clear_clock) events++;
      if (mem_seen[i].uncorrectable) uncorrectable++;
    end
    foreach (lost_seen[i]) if (lost_seen[i].clock >= clear_clock) lost += lost_seen[i].count;
    held = events > LOG_ENTRIES ? LOG_ENTRIES : events;
    expect_value(address_of("ERRLOG_COUNT"), errlog_count(held, events - held),
                 {"ERRLOG_COUNT ", what});
    expect_value(address_of("MEM_LOST"), events - held + lost, {"MEM_LOST ", what});
    expect_value(address_of("CORRECTED"), mem_seen.size() - uncorrectable, {"CORRECTED ", what});
    expect_value(address_of("UNCORRECTED"), uncorrectable, {"UNCORRECTED ", what});
  endtask

  // ==========================================================================
  // Error log clear against a new error
  // ==========================================================================

  // The scrubber passes the target entry at a fixed period while the plan is
  // idle, and each corrected word it writes back delays it, so the period
  // is timed both bare and with the fillers that fill the log. The rule is
  // then checked at the offsets measured at the error log's ports.
  longint scrub_period;
  longint fill_period;
  longint target_clock;

  task automatic calibrate_scrub();
    longint clocks[4];
    int     first;

    target_original = plan_word(TARGET_RAM, TARGET_WORD);
    second_original = plan_word(SECOND_RAM, TARGET_WORD);
    for (int n = 0; n < 4; n++) begin
      first = mem_seen.size();
      flip_target(1'b1);
      if (n == 3) flip_fillers(FILLERS);
      wait_plan_events(first, n == 3 ? FILLERS + 1 : 1, "scrub calibration", clocks[n]);
      if (mem_seen[$].address != log_address(TARGET_RAM, TARGET_WORD))
        env.sb.error($sformatf("calibration event at address %0d", mem_seen[$].address));
      wait_target_restored("scrub calibration");
    end
    scrub_period = clocks[1] - clocks[0];
    fill_period  = clocks[3] - clocks[2];
    target_clock = clocks[3];
    $display("scrub period %0d clocks, %0d with %0d corrected words", scrub_period, fill_period,
             FILLERS);
    if (clocks[2] - clocks[1] != scrub_period)
      env.sb.error($sformatf("scrub period %0d then %0d clocks", scrub_period,
                             clocks[2] - clocks[1]));
  endtask

  task automatic check_clear_meets_error();
    logic [31:0] word0;
    logic [31:0] unused;
    logic        error;
    longint      aim;
    longint      clock;
    int          event_offset;
    int          lost_offset;
    int          first;
    int          first_lost;
    bit          event_offsets[int];
    bit          lost_offsets[int];

    write_name("IRQ_STATUS", 32'(constant("RBD_IRQ_ALL")));
    calibrate_scrub();

    for (int offset = -MEET_OFFSETS; offset <= MEET_OFFSETS; offset++) begin

      // Log full with misses, target armed for the next pass
      first = mem_seen.size();
      flip_target(1'b1);
      flip_fillers(FILLERS);
      wait_plan_events(first, FILLERS, "log fill", clock);
      expect_log_counts("before the clear");

      // Clear whose access phase starts `offset` clocks before the error
      aim = target_clock + fill_period - offset;
      if (env.clock > aim - 8) $fatal(1, "log fill ran into the aimed clear");
      first      = mem_seen.size();
      first_lost = lost_seen.size();
      wait_clock(aim - 3);
      access(1'b1, address_of("ERRLOG_CLEAR"), 32'(constant("RBD_ERRLOG_CLEAR")), 4'hF, 3'h0,
             unused, error);
      if (error !== 1'b0) env.sb.error("ERRLOG_CLEAR refused");
      clear_clock = access_phase_clock;
      wait_plan_events(first, 1, "aimed error", target_clock);
      wait_target_restored("aimed error");
      repeat (40) @(negedge env.clk);

      // Both are counted after the clear when they met its first access clock
      event_offset = int'(target_clock - clear_clock);
      lost_offset  = lost_seen.size() > first_lost ? int'(lost_seen[$].clock - clear_clock) : -99;
      if (lost_seen.size() != first_lost + 1)
        env.sb.error($sformatf("%0d losses seen for one entry read",
                               lost_seen.size() - first_lost));
      $display("error %0d and loss %0d clocks after the first access clock of the clear",
               event_offset, lost_offset);
      event_offsets[event_offset] = 1'b1;
      lost_offsets[lost_offset]   = 1'b1;
      expect_log_counts($sformatf("after an error %0d clocks from the clear", event_offset));
      if (event_offset >= 0) begin
        read_checked(16'(rbd_regs_errlog(0, 0)), word0, "error log");
        if (field(word0, "RBD_ELW0_ADDRESS") != log_address(TARGET_RAM, TARGET_WORD) ||
            field(word0, "RBD_ELW0_MEM") != int'(MEM_PLAN) ||
            (word0 & 32'(constant("RBD_ELW0_UNCORRECTABLE"))) != 0)
          env.sb.error($sformatf("entry 0 after an error %0d clocks into the clear: %h",
                                 event_offset, word0));
      end
    end

    if (!event_offsets.exists(0) || !event_offsets.exists(-1))
      env.sb.error("the clear never met the error in its first access clock and the one before");
    if (!lost_offsets.exists(0) || !lost_offsets.exists(-1))
      env.sb.error("the clear never met the loss in its first access clock and the one before");
    write_name("IRQ_STATUS", 32'(constant("RBD_IRQ_ALL")));
  endtask

  // ==========================================================================
  // Error counters at saturation
  // ==========================================================================

  task automatic expect_error_counts(logic [31:0] corrected, logic [31:0] uncorrected, int held,
                                     int missed, logic [31:0] lost, string what);
    expect_value(address_of("CORRECTED"), corrected, {"CORRECTED ", what});
    expect_value(address_of("UNCORRECTED"), uncorrected, {"UNCORRECTED ", what});
    expect_value(address_of("ERRLOG_COUNT"), errlog_count(held, missed), {"ERRLOG_COUNT ", what});
    expect_value(address_of("MEM_LOST"), lost, {"MEM_LOST ", what});
  endtask

  task automatic single_errors(int count, string what);
    longint clock;
    int     first = mem_seen.size();
    flip_target(1'b0);
    if (count > 1) flip_fillers(count - 1);
    wait_plan_events(first, count, what, clock);
    wait_target_restored(what);
    repeat (40) @(negedge env.clk);
  endtask

  task automatic check_error_saturation();
    logic [38:0] filler_original = plan_word(1, FILLER_WORD + 1);
    logic [31:0] status;
    longint      clock;
    int          first;

    // Full log, then the counters a few counts below their limits
    single_errors(LOG_ENTRIES, "log fill");
    preload("CORRECTED", COUNT_MAX - 2);
    preload("UNCORRECTED", COUNT_MAX - 1);
    preload("ERRLOG_MISSED", MISSED_MAX - 2);
    preload("MEM_LOST", COUNT_MAX - 2);
    expect_error_counts(COUNT_MAX - 2, COUNT_MAX - 1, LOG_ENTRIES, MISSED_MAX - 2, COUNT_MAX - 2,
                        "preloaded");

    // Corrected errors up to and past the limit
    single_errors(1, "first corrected");
    expect_error_counts(COUNT_MAX - 1, COUNT_MAX - 1, LOG_ENTRIES, MISSED_MAX - 1, COUNT_MAX - 1,
                        "one below the limit");
    single_errors(1, "second corrected");
    expect_error_counts(COUNT_MAX, COUNT_MAX - 1, LOG_ENTRIES, MISSED_MAX, COUNT_MAX,
                        "at the limit");
    single_errors(3, "corrected past the limit");
    expect_error_counts(COUNT_MAX, COUNT_MAX - 1, LOG_ENTRIES, MISSED_MAX, COUNT_MAX,
                        "past the limit");

    // Two uncorrectable words in one pass
    write_name("IRQ_STATUS", 32'(constant("RBD_IRQ_ALL")));
    first = mem_seen.size();
    flip(TARGET_RAM, TARGET_WORD, 3);
    flip(TARGET_RAM, TARGET_WORD, 20);
    flip(1, FILLER_WORD + 1, 5);
    flip(1, FILLER_WORD + 1, 30);
    wait_plan_events(first, 2, "uncorrectable errors", clock);
    flip(TARGET_RAM, TARGET_WORD, 3);
    flip(TARGET_RAM, TARGET_WORD, 20);
    flip(1, FILLER_WORD + 1, 5);
    flip(1, FILLER_WORD + 1, 30);
    for (int n = first; n < mem_seen.size(); n++)
      if (!mem_seen[n].uncorrectable) env.sb.error("double-bit error logged as corrected");
    if (plan_word(TARGET_RAM, TARGET_WORD) !== target_original ||
        plan_word(1, FILLER_WORD + 1) !== filler_original)
      env.sb.error("uncorrectable words changed while they were bad");
    repeat (40) @(negedge env.clk);
    expect_error_counts(COUNT_MAX, COUNT_MAX, LOG_ENTRIES, MISSED_MAX, COUNT_MAX,
                        "after uncorrectable errors");
    read_name("IRQ_STATUS", status);
    if ((status & irq_bit("UNCORRECTABLE")) == 0)
      env.sb.error($sformatf("IRQ_STATUS %h after uncorrectable errors with the log full", status));

    // The clear zeroes the log and loss counts and leaves both error counts
    write_name("ERRLOG_CLEAR", 32'(constant("RBD_ERRLOG_CLEAR")));
    expect_error_counts(COUNT_MAX, COUNT_MAX, 0, 0, 0, "after the log clear");
    single_errors(1, "first error after the clear");
    expect_error_counts(COUNT_MAX, COUNT_MAX, 1, 0, 0, "after the first error past the clear");

    // Two bad words of one entry log one error and lose the other
    first = mem_seen.size();
    flip_target(1'b1);
    wait_plan_events(first, 1, "two bad words", clock);
    wait_target_restored("two bad words");
    repeat (40) @(negedge env.clk);
    expect_error_counts(COUNT_MAX, COUNT_MAX, 2, 0, 1, "after two bad words of one entry");
    write_name("IRQ_STATUS", 32'(constant("RBD_IRQ_ALL")));
  endtask

  // ==========================================================================
  // Plan of entries that end without a context
  // ==========================================================================

  // Even entries carry modulation 3 on the enabled carrier, odd entries a
  // valid burst on the disabled carrier, and the last one a slot index past
  // the superframe, so that it ends late. Each walk has its own terminals.
  function automatic int terminal_of(int walk, int plan_entry);
    return plan_entry == FILL_ENTRIES ? LATE_TERMINAL + walk :
        FILL_TERMINAL * (walk + 1) + plan_entry;
  endfunction

  function automatic logic [31:0] entry_word(int walk, int plan_entry, int word);
    bit invalid = plan_entry % 2 == 0;
    bit late = plan_entry == FILL_ENTRIES;
    int carrier = invalid || late ? ENABLED_CARRIER : DISABLED_CARRIER;
    case (word)
      0: return 32'(place(late ? LATE_SLOT : 0, "RBD_PE0_SLOT") |
                    place(late ? 10 : plan_entry, "RBD_PE0_OFFSET") |
                    place(carrier, "RBD_PE0_CARRIER"));
      1: return 32'(place(late ? LATE_DATA_SYMBOLS : 100, "RBD_PE1_DLEN") |
                    place(invalid && !late ? 3 : 0, "RBD_PE1_MOD") | place(2, "RBD_PE1_RATE") |
                    place(32, "RBD_PE1_BYTES"));
      2: return 32'(place(terminal_of(walk, plan_entry), "RBD_PE2_TERMINAL") |
                    place(4096, "RBD_PE2_AMP"));
      default: return 32'h0;
    endcase
  endfunction

  task automatic add_expected(int walk, int plan_entry);
    expect_t entry;
    entry.entry          = plan_entry;
    entry.terminal       = terminal_of(walk, plan_entry);
    entry.carrier        = field(entry_word(walk, plan_entry, 0), "RBD_PE0_CARRIER");
    entry.slot           = field(entry_word(walk, plan_entry, 0), "RBD_PE0_SLOT");
    entry.slot_index     = entry.slot;
    entry.present        = 1'b0;
    entry.payload_bytes  = 32;
    entry.burst_length   = 0;
    entry.end_sample     = 0;
    entry.nominal_sample = 0;
    entry.data_symbols   = field(entry_word(walk, plan_entry, 1), "RBD_PE1_DLEN");
    entry.modulation     = field(entry_word(walk, plan_entry, 1), "RBD_PE1_MOD");
    entry.rate_index     = 2;
    entry.end_clock      = -1;
    env.sb.expected.push_back(entry);
  endtask

  // The whole plan, or its first entry alone
  task automatic load_plan(int walk, bit first_only = 1'b0);
    int last = first_only ? 0 : FILL_ENTRIES;
    for (int plan_entry = 0; plan_entry <= last; plan_entry++) begin
      for (int word = 0; word < 4; word++)
        write_checked(16'(rbd_regs_plan(0, plan_entry, word)), entry_word(walk, plan_entry, word),
                      1'b0, "plan entry");
      add_expected(walk, plan_entry);
    end
    write_name("PLAN_COUNT", last + 1);
    write_name("PLAN_CTRL", 32'(constant("RBD_PLAN_SWAP")));
  endtask

  // Outcomes of the entries whose status word was sent
  task automatic check_outcomes(output int missing);
    missing = 0;
    foreach (env.sb.expected[i]) begin
      if (!env.sb.stream_outcomes.exists(i)) missing++;
      else if (env.sb.expected[i].slot == LATE_SLOT)
        env.sb.expect_outcome(i, OUT_LATE, int'(RSN_SF_ENDED));
      else if (env.sb.expected[i].carrier == DISABLED_CARRIER)
        env.sb.expect_outcome(i, OUT_MEM_ERROR, int'(RSN_PLAN_CARRIER));
      else env.sb.expect_outcome(i, OUT_MEM_ERROR, int'(RSN_PLAN_RANGE));
    end
  endtask

  // ==========================================================================
  // Status FIFO pops against pushes
  // ==========================================================================

  int     apb_pops[$];  // terminal read from word 0 before each pop, -1 when not read
  int     pop_index = -1;
  longint calibration_pop = -1;
  longint first_push_after_pulse;
  longint read_lag;
  int     push_delay;
  int     pop_delay;

  task automatic pop(bit with_terminal);
    logic [31:0] word0;
    logic [31:0] word3;
    int          terminal = -1;
    if (with_terminal) begin
      read_name("STATUS_DATA0", word0);
      terminal = word0 == 0 ? 0 : field(word0, "RBD_RW0_TERMINAL");
    end
    read_name("STATUS_DATA3", word3);
    if (word3 != 0) env.sb.error($sformatf("word 3 %h of a report without measurements", word3));
    apb_pops.push_back(terminal);
  endtask

  task automatic wait_pushes(int count);
    longint deadline = env.clock + 4 * SLOT_CLOCKS;
    while (pushes.size() < count && env.clock < deadline) @(negedge env.clk);
    if (pushes.size() < count) $fatal(1, "%0d of %0d reports pushed", pushes.size(), count);
  endtask

  // First change of the level after `clock` in direction `step`
  function automatic int level_delay(longint clock, int step);
    int start = int'(clock - trace_start);
    for (int n = start; n < level_trace.size() - 1; n++) begin
      if (level_trace[n+1] - level_trace[start] == step) return n + 1 - start;
    end
    return -1;
  endfunction

  task automatic run_fifo_walks();
    longint pulse;
    int     gap = 0;
    int     kind = 0;
    int     status_index[4];
    logic [31:0] level;

    // Word index of each status read, seen at the report's read port
    for (int word = 0; word < 4; word++) begin
      int earlier = status_reads.size();
      expect_value(address_of($sformatf("STATUS_DATA%0d", word)), 32'h0, "empty FIFO read");
      if (status_reads.size() != earlier + 1)
        $fatal(1, "%0d status reads seen for one APB read", status_reads.size() - earlier);
      status_index[word] = status_reads[$].index;
    end
    pop_index = status_index[3];
    status_reads.delete();

    // First walk fills the FIFO with the stream stalled
    env.ready_percent = 0;
    load_plan(0);
    env.slot_clocks      = SLOT_CLOCKS;
    env.superframe_slots = 1;
    env.time_run <= 1'b1;
    wait_pushes(FILL_ENTRIES);
    repeat (200) @(negedge env.clk);
    expect_value(address_of("STATUS_LEVEL"), FIFO_DEPTH, "level after the first walk");

    // One pop with no report on its way times the level's fall
    calibration_pop = status_reads.size();
    pop(1'b1);
    repeat (5) @(negedge env.clk);
    first_push_after_pulse = pushes[0].clock - pulse_clock;
    read_lag   = status_reads[$].clock - access_phase_clock;
    push_delay = level_delay(pushes[0].clock, 1);
    pop_delay  = level_delay(status_reads[$].clock, -1);
    $display("status FIFO level follows a push after %0d clocks and a pop after %0d", push_delay,
             pop_delay);
    if (push_delay < 0 || pop_delay < 0) $fatal(1, "level delays not found");
    env.ready_percent = 100;
    load_plan(1);

    // Pops of varying spacing through the second walk, with and without a
    // read of the terminal first
    pulse = pulse_clock + SLOT_CLOCKS;
    wait_clock(pulse - 200);
    while (pushes.size() < 2 * FILL_ENTRIES + 1 || env.clock < pulse) begin
      pop(kind % 3 == 0);
      repeat (gap) @(negedge env.clk);
      gap  = (gap + 1) % 4;
      kind = kind + 1;
    end
    repeat (100) @(negedge env.clk);

    // Empty plan for the third superframe, then drain
    write_name("PLAN_COUNT", 0);
    write_name("PLAN_CTRL", 32'(constant("RBD_PLAN_SWAP")));
    wait_clock(pulse + SLOT_CLOCKS + 500);
    read_name("STATUS_LEVEL", level);
    repeat (level) pop(1'b1);

    // One entry a superframe, and a pop aimed around its push into the
    // empty FIFO
    for (int shot = 0; shot < EMPTY_SHOTS; shot++) begin
      longint push_clock;
      longint request;
      load_plan(2 + shot, 1'b1);
      pulse      = pulse + SLOT_CLOCKS;
      push_clock = pulse + SLOT_CLOCKS + first_push_after_pulse;
      request    = push_clock + push_delay - pop_delay + shot - EMPTY_SHOTS / 2;
      wait_clock(request - read_lag - 3);
      pop(1'b0);
      repeat (100) @(negedge env.clk);
      read_name("STATUS_LEVEL", level);
      repeat (level) pop(1'b1);
      first_push_after_pulse = pushes[$].clock - (pulse + SLOT_CLOCKS);
    end

    // Empty plan, then drain
    write_name("PLAN_COUNT", 0);
    write_name("PLAN_CTRL", 32'(constant("RBD_PLAN_SWAP")));
    wait_clock(pulse + 2 * SLOT_CLOCKS + 500);
    read_name("STATUS_LEVEL", level);
    repeat (level) pop(1'b1);
    expect_value(address_of("STATUS_LEVEL"), 0, "level after the drain");
    repeat (10) @(negedge env.clk);
    fifo_watch = 1'b0;
  endtask

  // Replays the pushes and pops seen at the report's ports through a FIFO
  // that follows the specified rule, and compares level, losses and order.
  // A pop of the empty FIFO removes nothing, also when it meets a push,
  // because a read of an empty FIFO removes nothing.
  task automatic check_fifo_model(logic [31:0] lost_preload);
    int          push_at[longint];
    int          pop_at[longint];
    int          held[$];
    int          popped[$];
    int          level = level_trace[0];
    int          lost = 0;
    int          meets = 0;
    int          meets_full = 0;
    int          meets_empty = 0;
    int          mismatches = 0;
    int          pop_count = 0;

    foreach (status_reads[i]) begin
      if (status_reads[i].index == pop_index) pop_at[status_reads[i].clock] = pop_count++;
    end
    if (pop_count != apb_pops.size())
      env.sb.error($sformatf("%0d pops at the report port for %0d word 3 reads", pop_count,
                             apb_pops.size()));
    foreach (pushes[i]) push_at[pushes[i].clock] = pushes[i].terminal;

    for (int n = 1; n < level_trace.size(); n++) begin
      longint clock = trace_start + n;
      bit push = push_at.exists(clock - push_delay);
      bit take = pop_at.exists(clock - pop_delay);
      bit take_real = take && level > 0;
      bit push_real = push && (level < FIFO_DEPTH || take_real);

      if (take_real) popped.push_back(held.pop_front());
      if (take && !take_real) popped.push_back(0);
      if (push && !push_real) lost++;
      if (push_real) held.push_back(push_at[clock - push_delay]);
      if (push && take_real) begin
        meets++;
        if (level == FIFO_DEPTH) meets_full++;
      end
      if (push && take && level == 0) meets_empty++;
      level = level + int'(push_real) - int'(take_real);
      if (level != level_trace[n] && mismatches++ < 10)
        env.sb.error($sformatf("clock %0d: status level %0d, expected %0d", clock, level_trace[n],
                               level));
    end
    level = level_trace[$];

    foreach (apb_pops[i]) begin
      if (i >= popped.size()) break;
      if (apb_pops[i] >= 0 && apb_pops[i] != popped[i])
        env.sb.error($sformatf("pop %0d read terminal %0d, expected %0d", i, apb_pops[i],
                               popped[i]));
    end
    $display("%0d reports pushed, %0d popped, %0d lost, %0d pops met a push, %0d of them full",
             pushes.size(), popped.size(), lost, meets, meets_full);
    $display("%0d pops met a push into the empty FIFO", meets_empty);
    if (meets_full == 0 || meets == meets_full)
      env.sb.error("no pop met a push both with the FIFO full and below it");
    if (meets_empty == 0) env.sb.error("no pop met a push into the empty FIFO");
    expect_value(address_of("STATUS_LOST"), saturated(longint'(lost_preload) + lost, COUNT_MAX),
                 "STATUS_LOST against the replay");
  endtask

  // ==========================================================================
  // Outcome and loss counters at saturation
  // ==========================================================================

  typedef struct {
    int          carrier;
    int          outcome;
    logic [31:0] value;
  } stats_preload_t;

  stats_preload_t stats_preloads[$] = '{
      '{ENABLED_CARRIER, int'(OUT_MEM_ERROR), COUNT_MAX - 3},
      '{DISABLED_CARRIER, int'(OUT_MEM_ERROR), COUNT_MAX - 60},
      '{ENABLED_CARRIER, int'(OUT_LATE), COUNT_MAX - 1},
      '{7, int'(OUT_DECODED), COUNT_MAX}
  };

  task automatic check_stats(logic [31:0] stream_preload);
    longint expected[16][NUM_OUTCOMES];
    int     total = 0;
    int     missing;

    foreach (expected[c, o]) expected[c][o] = commits[c][o];
    foreach (stats_preloads[i])
      expected[stats_preloads[i].carrier][stats_preloads[i].outcome] += stats_preloads[i].value;
    for (int carrier = 0; carrier < 16; carrier++) begin
      for (int outcome = 0; outcome < NUM_OUTCOMES; outcome++) begin
        total += commits[carrier][outcome];
        expect_value(16'(rbd_regs_stats(carrier, outcome)),
                     saturated(expected[carrier][outcome], COUNT_MAX),
                     $sformatf("statistics of carrier %0d outcome %0d", carrier, outcome));
      end
    end

    check_outcomes(missing);
    $display("%0d outcomes committed for %0d entries, %0d status words sent, %0d dropped", total,
             env.sb.expected.size(), status_beats, missing);
    if (total != env.sb.expected.size() || status_beats + missing != total)
      env.sb.error("committed outcomes, status words and plan entries disagree");
    expect_value(address_of("STREAM_LOST"),
                 saturated(longint'(stream_preload) + missing, COUNT_MAX),
                 "STREAM_LOST against the words missing from the stream");
  endtask

  task automatic check_samples_dropped();
    preload("SAMPLES_DROPPED", COUNT_MAX - 2);
    for (int n = 0; n < DROPPED_SAMPLES; n++) begin
      env.channelizer.inject(DISABLED_CARRIER, 24'h010_020);
      repeat (20) @(negedge env.clk);
      expect_value(address_of("SAMPLES_DROPPED"), saturated(longint'(COUNT_MAX) - 1 + n, COUNT_MAX),
                   $sformatf("SAMPLES_DROPPED after %0d samples", n + 1));
    end
  endtask

  // ==========================================================================
  // Reset
  // ==========================================================================

  task automatic check_reset_clears();
    string names[$] = '{"CORRECTED", "UNCORRECTED", "ERRLOG_COUNT", "MEM_LOST", "STATUS_LOST",
                        "STREAM_LOST", "SAMPLES_DROPPED"};
    env.time_run <= 1'b0;
    repeat (10) @(negedge env.clk);
    env.reset_for(10);
    env.wait_sweep();
    foreach (names[i]) expect_value(address_of(names[i]), 32'h0, {names[i], " after reset"});
    for (int carrier = 0; carrier < 16; carrier++)
      for (int outcome = 0; outcome < NUM_OUTCOMES; outcome++)
        expect_value(16'(rbd_regs_stats(carrier, outcome)), 32'h0, "statistics after reset");
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================

  initial if (chosen) begin
    logic [31:0] status_lost_preload = COUNT_MAX - 10;
    logic [31:0] stream_lost_preload = COUNT_MAX - 5;

    env.watchdog_clocks = 2_000_000;
    env.reset_for(10);
    env.wait_sweep();
    env.configure(16'(1 << ENABLED_CARRIER));

    check_clear_meets_error();
    check_error_saturation();

    // The loss counters and four statistics are preloaded here, the error
    // counts and SAMPLES_DROPPED in their own checks, and the run log lists all
    fifo_watch = 1'b1;
    @(negedge env.clk);
    preload("STATUS_LOST", status_lost_preload);
    preload("STREAM_LOST", stream_lost_preload);
    foreach (stats_preloads[i])
      preload_stats(stats_preloads[i].carrier, stats_preloads[i].outcome, stats_preloads[i].value);
    run_fifo_walks();
    check_fifo_model(status_lost_preload);
    check_stats(stream_lost_preload);
    check_samples_dropped();

    $display("preloaded by backdoor:");
    foreach (preloaded[i]) $display("  %s", preloaded[i]);
    check_reset_clears();

    if (rbd_regs_misses() != 0) env.sb.error("header constants missing from the DPI table");
    $display("largest outcome latency: no bursts in this test");
    env.finish();
    $finish;
  end

endmodule
