// ============================================================================
// rbd_recovery_tasks.svh : shared checks of the recovery tests
// ============================================================================

// Included inside a test module that holds `rbd_tb_top_env env ();`.

// ============================================================================
// Reset edge at time zero
// ============================================================================

// Give rst_n a falling edge before the first clock, so that no flop or RAM
// check sees its random initial state.
initial begin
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

always @(posedge env.clk) begin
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
// the stream or, where status words were dropped, from the status FIFO
task automatic check_statistics(logic [15:0] carriers, bit from_fifo = 1'b0);
  int          expected[16][NUM_OUTCOMES];
  logic [31:0] count;

  foreach (expected[c, o]) expected[c][o] = 0;
  if (from_fifo) begin
    foreach (env.sb.fifo_outcomes[i]) expected[env.sb.expected[i].carrier][env.sb.fifo_outcomes[i]]++;
  end else begin
    foreach (env.sb.stream_outcomes[i]) begin
      expected[env.sb.expected[i].carrier][env.sb.stream_outcomes[i]]++;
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

// One line per entry for the run log
function automatic void print_outcomes();
  foreach (env.sb.expected[i]) begin
    $display("terminal %0d carrier %0d slot %0d: outcome %0d reason %0d, %0d clocks after the end",
             env.sb.expected[i].terminal, env.sb.expected[i].carrier, env.sb.expected[i].slot,
             env.sb.outcome_of(i), env.sb.reason_of(i),
             status_clock.exists(i) ? status_clock[i] - env.sb.expected[i].end_clock : -1);
  end
endfunction
