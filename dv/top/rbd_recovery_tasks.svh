// ============================================================================
// rbd_recovery_tasks.svh : shared checks of the recovery tests
// ============================================================================

// Included inside a test module that holds `rbd_tb_top_env env ();`.

// ============================================================================
// Reset edge at time zero
// ============================================================================

// Give rst_n a falling edge before the first clock, so that no flop or RAM
// check sees its random initial state.
initial if (chosen) begin
  env.rst_n = 1'b1;
  #1;
  env.rst_n = 1'b0;
end

// ============================================================================
// Status beats and latency
// ============================================================================

longint status_clock[int];
int     status_iterations[int];
int     report_slips[int];
int     report_entry[int];

always @(posedge env.clk) if (chosen) begin
  int index;
  if (env.rst_n && env.m_axis_tvalid && env.m_axis_tready && env.m_axis_tuser) begin
    index = env.sb.find(int'(env.m_axis_tdata[SW_TERMINAL_LSB+:TERMINAL_W]));
    if (index >= 0 && !status_clock.exists(index)) begin
      status_clock[index]      = env.clock;
      status_iterations[index] = int'(env.m_axis_tdata[SW_ITER_LSB+:ITER_W]);
    end
  end
end

// Largest clocks from a burst's end to its status beat
function automatic longint largest_latency();
  longint largest = 0;
  foreach (status_clock[i]) begin
    if (env.sb.expected[i].end_clock >= 0 && status_clock[i] - env.sb.expected[i].end_clock > largest)
      largest = status_clock[i] - env.sb.expected[i].end_clock;
  end
  return largest;
endfunction

function automatic void report_latency();
  longint largest = largest_latency();
  $display("largest outcome latency %0d clocks from the burst end (bound %0d)", largest,
           OUTCOME_BOUND_CLOCKS);
  if (largest > OUTCOME_BOUND_CLOCKS) env.sb.error("outcome latency past the bound");
endfunction

// ============================================================================
// Scenario helpers
// ============================================================================

// The generator writes the plan's own slot index, which may lie past the
// superframe length, so the scoreboard takes it as it is
function automatic void use_plan_slots();
  foreach (env.sb.expected[i]) env.sb.expected[i].slot_index = env.sb.expected[i].slot;
endfunction

function automatic int index_of(int terminal);
  int index = env.sb.find(terminal);
  if (index < 0) $fatal(1, "terminal %0d is not in the scenario", terminal);
  return index;
endfunction

task automatic wait_slot(int slot);
  while (env.slot_number < slot) @(posedge env.clk);
  @(posedge env.clk);
endtask

task automatic expect_register(logic [15:0] address, logic [31:0] value, string name);
  logic [31:0] data;
  env.read_register(address, data);
  if (data != value) env.sb.error($sformatf("%s is %0d, expected %0d", name, data, value));
endtask

// ============================================================================
// Bring-up and run
// ============================================================================

// Reset, memory sweep and carrier enables, with the case folder from the
// command line. The plan is loaded by the caller.
task automatic bring_up(output string case_dir, input logic [15:0] carriers,
                        input int ready_percent, input longint limit_clocks);
  if (!$value$plusargs("CASE_DIR=%s", case_dir)) $fatal(1, "CASE_DIR not given");
  env.watchdog_clocks = limit_clocks;
  env.ready_percent   = ready_percent;
  env.reset_for(10);
  env.wait_sweep();
  env.configure(carriers);
endtask

task automatic start_case(string case_dir);
  env.load_plan({case_dir, "/plan.txt"});
  env.start(case_dir);
  use_plan_slots();
endtask

task automatic collect_outcomes(longint limit_clocks);
  env.wait_outcomes(limit_clocks);
  drain_reports();
  print_outcomes();
endtask

// Statistics, latency and one outcome per entry on both paths, then the end
// of the run
task automatic close_test(logic [15:0] carriers);
  check_statistics(carriers);
  report_latency();
  env.sb.check_complete(1'b1);
  env.finish();
  $finish;
endtask

// ============================================================================
// Status FIFO
// ============================================================================

// As env.drain_status_fifo, and keeps the slip count and entry of each report
task automatic drain_reports();
  logic [        31:0] level;
  logic [REPORT_W-1:0] report;
  int                  index;
  env.read_register(REG_STATUS_LEVEL, level);
  repeat (level) begin
    for (int word = 0; word < REPORT_WORDS; word++) begin
      env.read_register(REG_STATUS_DATA0 + 16'(word * 4), report[32*word+:32]);
    end
    env.sb.add_fifo(report);
    index = env.sb.find(int'(report[RW0_TERMINAL_LSB+:TERMINAL_W]));
    if (index >= 0) begin
      report_slips[index] = int'(report[32+RW1_SLIPS_LSB+:SLIPS_W]);
      report_entry[index] = int'(report[32+RW1_ENTRY_LSB+:ENTRY_W]);
    end
  end
endtask

// ============================================================================
// Statistics
// ============================================================================

// Every outcome of a carrier must appear in its statistics, counted from
// the stream or, where status words were dropped, from the status FIFO.
// Entries before `first` were counted before the last reset.
task automatic check_statistics(logic [15:0] carriers, bit from_fifo = 1'b0, int first = 0);
  int          expected[16][NUM_OUTCOMES];
  logic [31:0] count;

  foreach (expected[c, o]) expected[c][o] = 0;
  if (from_fifo) begin
    foreach (env.sb.fifo_outcomes[i]) begin
      if (i >= first) expected[env.sb.expected[i].carrier][env.sb.fifo_outcomes[i]]++;
    end
  end else begin
    foreach (env.sb.stream_outcomes[i]) begin
      if (i >= first) expected[env.sb.expected[i].carrier][env.sb.stream_outcomes[i]]++;
    end
  end
  for (int carrier = 0; carrier < 16; carrier++) begin
    if (!carriers[carrier]) continue;
    for (int outcome = 0; outcome < NUM_OUTCOMES; outcome++) begin
      env.read_register(REG_STATS_BASE + 16'(32 * carrier + 4 * outcome), count);
      if (count != 32'(expected[carrier][outcome]))
        env.sb.error($sformatf("carrier %0d outcome %0d counted %0d, expected %0d", carrier,
                               outcome, count, expected[carrier][outcome]));
    end
  end
endtask

// Expected outcome and reason of the entry of one terminal
function automatic void expect_terminal(int terminal, rbd_outcome_e outcome, rbd_reason_e reason);
  env.sb.expect_outcome(index_of(terminal), outcome, int'(reason));
endfunction

// Sent bursts decode and empty entries end with no burst, and the model
// agrees with the stimulus. The model takes a carrier's entries in start
// order, as it needs them.
function automatic void check_present_bursts();
  rbd_outcome_e expected;
  foreach (env.sb.expected[i]) begin
    if (env.sb.expected[i].present) begin
      env.sb.expect_outcome(i, OUT_DECODED);
      expected = OUT_DECODED;
    end else begin
      env.sb.expect_outcome(i, OUT_NO_BURST, int'(RSN_DETECT));
      expected = OUT_NO_BURST;
    end
    if (env.model_outcome(i, MODEL_FIXED) != int'(expected))
      env.sb.entry_error(i, "the model disagrees with the stimulus");
  end
endfunction

// Each listed terminal ends as a memory error with its reason, and every
// other entry decodes
function automatic void expect_memory_errors(int terminals[$], rbd_reason_e reasons[$]);
  int place[$];
  foreach (env.sb.expected[i]) begin
    place = terminals.find_first_index(t) with (t == env.sb.expected[i].terminal);
    if (place.size() != 0) env.sb.expect_outcome(i, OUT_MEM_ERROR, int'(reasons[place[0]]));
    else env.sb.expect_outcome(i, OUT_DECODED);
  end
endfunction

// One line per entry for the run log
function automatic void print_outcomes();
  foreach (env.sb.expected[i]) begin
    $display("terminal %0d carrier %0d slot %0d: outcome %0d reason %0d, %0d clocks after the end",
             env.sb.expected[i].terminal, env.sb.expected[i].carrier, env.sb.expected[i].slot,
             env.sb.outcome_of(i), env.sb.reason_of(i),
             status_clock.exists(i) ? status_clock[i] - env.sb.expected[i].end_clock : -1);
  end
endfunction

// ============================================================================
// Status FIFO behind a stalled output
// ============================================================================

// A test that stalls the output itself checks the bound at the commit to
// the status FIFO, so the scoreboard's check on the stream is turned off
// and the FIFO is emptied as reports come.
bit     polling = 1'b1;
int     fifo_reports = 0;
longint burst_end[int];
longint commit_clock[int];
int     fifo_count[NUM_OUTCOMES][32];

task automatic poll_reports();
  logic [        31:0] level;
  logic [REPORT_W-1:0] report;
  int                  index;
  while (polling) begin
    env.read_register(REG_STATUS_LEVEL, level);
    repeat (level) begin
      for (int word = 0; word < REPORT_WORDS; word++) begin
        env.read_register(REG_STATUS_DATA0 + 16'(word * 4), report[32*word+:32]);
      end
      env.sb.add_fifo(report);
      fifo_reports++;
      index = env.sb.find(int'(report[RW0_TERMINAL_LSB+:TERMINAL_W]));
      if (index >= 0 && !commit_clock.exists(index)) commit_clock[index] = env.clock;
    end
  end
endtask

task automatic start_polling();
  foreach (env.sb.expected[i]) begin
    burst_end[i] = env.sb.expected[i].end_clock;
    env.sb.expected[i].end_clock = -1;
  end
  fork
    poll_reports();
  join_none
endtask

// Every report in, or the slot after the last, then the tail
task automatic stop_polling(int slots, int tail_clocks);
  while (fifo_reports < env.sb.expected.size() && env.slot_number < slots + 1) @(posedge env.clk);
  repeat (tail_clocks) @(posedge env.clk);
  polling = 1'b0;
  repeat (200) @(posedge env.clk);
endtask

// One report per entry, decoded or late, and the same outcome on the
// stream where its status word was sent
function automatic void tally_fifo_outcomes(bit allow_iteration_deadline);
  int outcome;
  int reason;
  foreach (fifo_count[o, r]) fifo_count[o][r] = 0;
  foreach (env.sb.expected[i]) begin
    if (!env.sb.fifo_outcomes.exists(i)) begin
      env.sb.entry_error(i, "no FIFO outcome");
      continue;
    end
    outcome = env.sb.fifo_outcomes[i];
    reason  = env.sb.fifo_reasons[i];
    fifo_count[outcome][reason]++;
    if (outcome != int'(OUT_DECODED) && outcome != int'(OUT_LATE) &&
        !(allow_iteration_deadline && outcome == int'(OUT_NOT_CONVERGED) &&
          reason == int'(RSN_ITER_DEADLINE)))
      env.sb.entry_error(i, $sformatf("outcome %0d reason %0d", outcome, reason));
    if (env.sb.stream_outcomes.exists(i) && env.sb.stream_outcomes[i] != outcome)
      env.sb.entry_error(i, "FIFO and stream outcomes differ");
  end
  foreach (fifo_count[o, r]) begin
    if (fifo_count[o][r] != 0) $display("outcome %0d reason %0d: %0d entries", o, r, fifo_count[o][r]);
  end
endfunction

function automatic void check_commit_latency();
  longint largest = 0;
  foreach (commit_clock[i]) begin
    if (commit_clock[i] - burst_end[i] > largest) largest = commit_clock[i] - burst_end[i];
  end
  $display("largest commit latency %0d clocks from the burst end (bound %0d)", largest,
           OUTCOME_BOUND_CLOCKS);
  if (largest > OUTCOME_BOUND_CLOCKS) env.sb.error("commit latency past the bound");
endfunction

// Status words may be dropped from the stream, never reports from the FIFO
task automatic check_lost_reports();
  logic [31:0] stream_lost;
  logic [31:0] status_lost;
  env.read_register(REG_STREAM_LOST, stream_lost);
  env.read_register(REG_STATUS_LOST, status_lost);
  $display("stream outcomes %0d, STREAM_LOST %0d, STATUS_LOST %0d", env.sb.stream_outcomes.num(),
           stream_lost, status_lost);
  if (status_lost != 0) env.sb.error("reports lost from the status FIFO");
  if (env.sb.stream_outcomes.num() + int'(stream_lost) != env.sb.expected.size())
    env.sb.error("stream outcomes and STREAM_LOST do not add up to the entries");
endtask

// ============================================================================
// Contexts and regions
// ============================================================================

// Context instances and regions as rbd_top starts, commits, grants and
// releases them, keyed by tag, context number and pool and region
int       index_of_tag[int];
rbd_tag_t start_tag[int];
longint   start_clock[int];
int       contexts_open[int];
int       regions_held[int];
int       context_starts = 0;
int       context_commits = 0;

function automatic int index_from_tag(rbd_tag_t tag);
  return index_of_tag.exists(int'(tag)) ? index_of_tag[int'(tag)] : -1;
endfunction

always @(posedge env.clk) if (chosen) begin
  int index;
  int key;
  if (env.rst_n) begin
    if (env.dut.ctx_start_valid) begin
      index = env.sb.find(int'(env.dut.ctx_start.desc.terminal));
      index_of_tag[int'(env.dut.ctx_start.tag)] = index;
      start_tag[index] = env.dut.ctx_start.tag;
      start_clock[index] = env.clock;
      contexts_open[int'(env.dut.ctx_start.tag.ctx)] = index;
      context_starts++;
    end
    if (env.dut.commit_valid && env.dut.commit_ready && env.dut.commit.has_context) begin
      contexts_open.delete(int'(env.dut.commit.tag.ctx));
      context_commits++;
    end
    if (env.dut.region_event_valid) begin
      key = 256 * int'(env.dut.region_event.region.pool) + int'(env.dut.region_event.region.region);
      if (env.dut.region_event.grant) regions_held[key] = index_from_tag(env.dut.region_event.region.tag);
      else regions_held.delete(key);
    end
  end
end

function automatic void check_resources_returned();
  $display("contexts started %0d, committed %0d, still open %0d, regions held %0d", context_starts,
           context_commits, contexts_open.num(), regions_held.num());
  if (contexts_open.num() != 0) env.sb.error("contexts left open");
  foreach (regions_held[key]) begin
    env.sb.error($sformatf("pool %0d region %0d still held by terminal %0d", key >> 8, key & 255,
                           regions_held[key] >= 0 ? env.sb.expected[regions_held[key]].terminal : -1));
  end
endfunction

// ============================================================================
// Watchdog sweep
// ============================================================================

// The bound steps by `step` each slot up to the check slot, which runs at
// the reset bound to show that the kills left nothing behind
task automatic sweep_watchdog(int first, int step, int sweep_slots, int check_slot);
  for (int slot = 1; slot <= sweep_slots; slot++) begin
    wait_slot(slot);
    env.write_register(REG_WATCHDOG, 32'(first + step * (slot - 1)));
  end
  wait_slot(check_slot);
  env.write_register(REG_WATCHDOG, WATCHDOG_CLOCKS);
endtask

// Each burst is decoded or killed by the watchdog, never both, and the
// switch checks that no packet was cut off or merged
function automatic void check_sweep(int check_slot);
  int decoded = 0;
  int killed = 0;
  foreach (env.sb.expected[i]) begin
    if (env.sb.expected[i].slot == check_slot) begin
      env.sb.expect_outcome(i, OUT_DECODED);
      continue;
    end
    if (env.sb.outcome_of(i) == int'(OUT_DECODED)) decoded++;
    else if (env.sb.outcome_of(i) == int'(OUT_LATE) && env.sb.reason_of(i) == int'(RSN_WATCHDOG))
      killed++;
    else
      env.sb.entry_error(i, $sformatf("outcome %0d reason %0d", env.sb.outcome_of(i),
                                      env.sb.reason_of(i)));
  end
  $display("%0d decoded, %0d killed by the watchdog", decoded, killed);
  if (decoded == 0 || killed == 0) env.sb.error("the sweep did not give both outcomes");
endfunction

// ============================================================================
// Error log
// ============================================================================

typedef struct {
  int memory;
  bit uncorrectable;
  int address;
  int syndrome;
  int context_number;
  int generation;
} log_entry_t;

log_entry_t error_log[$];
int         log_missed;

// Reads every held entry into error_log and prints it
task automatic read_error_log();
  logic [31:0] count;
  logic [31:0] word0;
  logic [31:0] word1;
  log_entry_t  entry;
  error_log.delete();
  env.read_register(REG_ERRLOG_COUNT, count);
  log_missed = int'(count[ERRLOG_MISSED_LSB+:16]);
  for (int n = 0; n < int'(count[ERRLOG_HELD_LSB+:5]); n++) begin
    env.read_register(REG_ERRLOG_BASE + 16'(8 * n), word0);
    env.read_register(REG_ERRLOG_BASE + 16'(8 * n + 4), word1);
    entry.memory         = int'(word0[ELW0_MEM_LSB+:3]);
    entry.uncorrectable  = word0[ELW0_UNCORR_BIT];
    entry.address        = int'(word0[ELW0_ADDRESS_LSB+:16]);
    entry.syndrome       = int'(word0[ELW0_SYNDROME_LSB+:8]);
    entry.context_number = int'(word1[ELW1_CTX_LSB+:CTX_W]);
    entry.generation     = int'(word1[ELW1_GEN_LSB+:GEN_W]);
    error_log.push_back(entry);
    $display("error log %0d: memory %0d, uncorrectable %0d, address %0d, syndrome %h, context %0d, generation %0d",
             n, entry.memory, entry.uncorrectable, entry.address, entry.syndrome,
             entry.context_number, entry.generation);
  end
  $display("error log holds %0d entries, %0d not held", error_log.size(), log_missed);
endtask

// Held entries of one memory and kind, and of one context instance where
// it is given
function automatic int log_matches(int memory, bit uncorrectable, int context_number = -1,
                                   int generation = -1);
  int count = 0;
  foreach (error_log[n]) begin
    if (error_log[n].memory == memory && error_log[n].uncorrectable == uncorrectable &&
        (context_number < 0 || error_log[n].context_number == context_number) &&
        (generation < 0 || error_log[n].generation == generation))
      count++;
  end
  return count;
endfunction
