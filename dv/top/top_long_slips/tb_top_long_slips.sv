// ============================================================================
// tb_top_long_slips.sv : longest QPSK bursts with slips at 12 dB
// ============================================================================

module tb_top_long_slips;

  import rbd_pkg::*;
  import rbd_env_pkg::*;

  localparam int SLOTS = 2;
  localparam int SLOT_CLOCKS = 134_400;
  localparam int TAIL_CLOCKS = 30_000;
  localparam logic [15:0] CARRIERS = 16'hFFFF;
  localparam int MODEL_ALLOWANCE = 0;
  localparam int SLIPS_PER_BURST = 1;

  // Carriers 0 to 11 carry 4,096-symbol bursts with a 90 degree slip at
  // boundary 1, 59 or 116 of 118. Carriers 12 to 15 carry six 498-symbol
  // bursts each, with a slip at boundary 1, 6 or 11 of 12.
  // Set when +TEST names this test
  bit chosen = test_chosen("top_long_slips");

  // Every stage must equal the fixed twin's
  initial if (chosen) env.exact_stages = STAGES_ALL;

  `include "rbd_recovery_tasks.svh"

  // Ring reads past the ring's reach, by either reader
  int ring_overruns = 0;

  always @(posedge env.clk) if (chosen) begin
    if (env.rst_n) begin
      if (env.dut.tim_ring_rsp_valid && env.dut.tim_ring_rsp.status == RING_OVERRUN) ring_overruns++;
      if (env.dut.det_ring_rsp_valid && env.dut.det_ring_rsp.status == RING_OVERRUN) ring_overruns++;
    end
  end

  initial if (chosen) begin
    string case_dir;

    bring_up(case_dir, CARRIERS, 100, SLOTS * SLOT_CLOCKS + 2 * TAIL_CLOCKS);
    env.sb.model_allowance = MODEL_ALLOWANCE;
    start_case(case_dir);
    collect_outcomes(SLOTS * SLOT_CLOCKS + TAIL_CLOCKS);

    // Every burst decodes with its slip counted, and nothing is late
    foreach (env.sb.expected[i]) begin
      env.sb.slips_sent[i] = SLIPS_PER_BURST;
      env.sb.expect_outcome(i, OUT_DECODED);
    end
    env.check_against_model();
    $display("ring overrun reads %0d", ring_overruns);
    if (ring_overruns != 0) env.sb.error("ring overrun");
    if (env.sb.outcome_count[OUT_LATE] != 0) env.sb.error("late outcomes");
    close_test(CARRIERS);
  end

endmodule
