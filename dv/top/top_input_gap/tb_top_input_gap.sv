// ============================================================================
// tb_top_input_gap.sv : carriers silent mid-burst and an input gap
// ============================================================================

module tb_top_input_gap;

  import rbd_pkg::*;
  import rbd_env_pkg::*;

  localparam int SLOTS = 6;
  localparam int SLOT_CLOCKS = 22_400;
  localparam int TAIL_CLOCKS = 30_000;
  localparam int READY_PERCENT = 70;
  localparam logic [15:0] CARRIERS = 16'h000F;

  // Carrier 1 stops in the preamble of its slot 1 burst, before detection,
  // and carrier 2 stops in the data of its burst, after detection
  localparam int EARLY_SILENT = 1;
  localparam int LATE_SILENT = 2;

  // Every carrier pauses for longer than the stall timeout in slot 3
  localparam int GAP_SLOT = 3;
  localparam int GAP_PHASE = 8_000;
  localparam int GAP_CLOCKS = 3_000;

  // Set when +TEST names this test
  bit chosen = test_chosen("top_input_gap");

  // Stage comparison with the fixed twin, reported only
  initial if (chosen) env.exact_stages = STAGES_NONE;

  `include "rbd_recovery_tasks.svh"

  task automatic input_gap();
    while (!(env.slot_number == GAP_SLOT && env.slot_phase == GAP_PHASE)) @(posedge env.clk);
    env.samples_enable <= 1'b0;
    repeat (GAP_CLOCKS) @(posedge env.clk);
    env.samples_enable <= 1'b1;
  endtask

  initial if (chosen) begin
    string case_dir;
    int    carrier;

    bring_up(case_dir, CARRIERS, READY_PERCENT, SLOTS * SLOT_CLOCKS + 4 * TAIL_CLOCKS);

    // Traffic with the gap
    start_case(case_dir);
    input_gap();
    collect_outcomes(SLOTS * SLOT_CLOCKS + TAIL_CLOCKS);

    // Silent carriers and the bursts under the gap stall, the rest decode
    foreach (env.sb.expected[i]) begin
      carrier = env.sb.expected[i].carrier;
      if (carrier == EARLY_SILENT || carrier == LATE_SILENT || env.sb.expected[i].slot == GAP_SLOT)
        env.sb.expect_outcome(i, OUT_LATE, int'(RSN_INPUT_STALL));
      else env.sb.expect_outcome(i, OUT_DECODED);
    end
    close_test(CARRIERS);
  end

endmodule
