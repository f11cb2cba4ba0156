// ============================================================================
// tb_top_refusal_run.sv : forty refused entries with the output always ready
// ============================================================================

module tb_top_refusal_run;

  import rbd_pkg::*;
  import rbd_env_pkg::*;

  localparam int SLOTS = 2;
  localparam int SLOT_CLOCKS = 22_400;
  localparam int TAIL_CLOCKS = 30_000;
  localparam int READY_PERCENT = 100;
  localparam logic [15:0] ALL_CARRIERS = 16'hFFFF;
  localparam int ENTRIES = 40;

  // Set when +TEST names this test
  bit chosen = test_chosen("top_refusal_run");

  // Every stage must equal the fixed twin's
  initial if (chosen) env.exact_stages = STAGES_ALL;

  `include "rbd_recovery_tasks.svh"

  // Terminal of every status beat, in stream order
  int stream_terminals[$];

  always @(posedge env.clk) if (chosen) begin
    if (env.rst_n && env.m_axis_tvalid && env.m_axis_tready && env.m_axis_tuser)
      stream_terminals.push_back(int'(env.m_axis_tdata[SW_TERMINAL_LSB+:TERMINAL_W]));
  end

  initial if (chosen) begin
    string case_dir;

    bring_up(case_dir, ALL_CARRIERS, READY_PERCENT, SLOTS * SLOT_CLOCKS + 4 * TAIL_CLOCKS);
    start_case(case_dir);

    // A refused entry has no burst, so no latency is taken from it
    foreach (env.sb.expected[i]) env.sb.expected[i].end_clock = -1;
    collect_outcomes(SLOT_CLOCKS);

    // One plan range refusal per entry, from the entry's own index
    if (env.sb.expected.size() != ENTRIES)
      env.sb.error($sformatf("%0d entries in the case, expected %0d", env.sb.expected.size(),
                             ENTRIES));
    foreach (env.sb.expected[i]) begin
      env.sb.expect_outcome(i, OUT_MEM_ERROR, int'(RSN_PLAN_RANGE));
      if (!report_entry.exists(i) || report_entry[i] != i)
        env.sb.entry_error(i, $sformatf("report gives entry %0d, expected %0d",
                                        report_entry.exists(i) ? report_entry[i] : -1, i));
    end

    // Every packet arrives, in the walk's order
    $display("%0d status words on the stream", stream_terminals.size());
    if (stream_terminals.size() != ENTRIES)
      env.sb.error($sformatf("%0d status words on the stream, expected %0d",
                             stream_terminals.size(), ENTRIES));
    foreach (stream_terminals[n]) begin
      if (n < ENTRIES && stream_terminals[n] != env.sb.expected[n].terminal)
        env.sb.error($sformatf("status word %0d is terminal %0d, expected %0d", n,
                               stream_terminals[n], env.sb.expected[n].terminal));
    end
    expect_register(REG_STREAM_LOST, 32'd0, "STREAM_LOST");
    expect_register(REG_STATUS_LOST, 32'd0, "STATUS_LOST");
    close_test(ALL_CARRIERS);
  end

endmodule
