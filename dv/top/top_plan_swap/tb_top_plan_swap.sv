// ============================================================================
// tb_top_plan_swap.sv : plans swapped at superframe pulses
// ============================================================================

module tb_top_plan_swap;

  import rbd_pkg::*;
  import rbd_env_pkg::*;

  localparam int SUPERFRAME_SLOTS = 3;
  localparam int SLOTS = 3 * SUPERFRAME_SLOTS;
  localparam int SLOT_CLOCKS = 22_400;
  localparam int TAIL_CLOCKS = 30_000;
  localparam int READY_PERCENT = 50;

  rbd_tb_top_env env ();

  task automatic wait_slot(int slot);
    while (env.slot_number < slot) @(posedge env.clk);
    @(posedge env.clk);
  endtask

  task automatic expect_active_count(int count);
    logic [31:0] value;
    env.read_register(REG_PLAN_ACTIVE_COUNT, value);
    if (value != 32'(count))
      env.sb.error($sformatf("active count %0d, expected %0d", value, count));
  endtask

  initial begin
    string case_dir;

    if (!$value$plusargs("CASE_DIR=%s", case_dir)) $fatal(1, "CASE_DIR not given");
    env.watchdog_clocks = SLOTS * SLOT_CLOCKS + 4 * TAIL_CLOCKS;
    env.ready_percent   = READY_PERCENT;

    // Bring-up, longer plan swapped in at the first pulse
    env.reset_for(10);
    env.wait_sweep();
    env.configure(16'h0001);
    env.load_plan({case_dir, "/plan.txt"});
    env.start(case_dir);
    wait_slot(1);
    expect_active_count(2);

    // Shorter plan for superframe 1
    env.load_plan({case_dir, "/plan_1.txt"});
    wait_slot(SUPERFRAME_SLOTS + 1);
    expect_active_count(1);

    // Empty plan for superframe 2, whose bank still holds the longer plan
    env.write_register(REG_PLAN_COUNT, 32'd0);
    env.write_register(REG_PLAN_CTRL, PLAN_SWAP_REQUEST);
    wait_slot(2 * SUPERFRAME_SLOTS + 1);
    expect_active_count(0);

    // Run out the last superframe and the decode tail
    wait_slot(SLOTS);
    repeat (TAIL_CLOCKS) @(posedge env.clk);
    env.drain_status_fifo();

    // One decoded outcome per entry; a repeat would be a second outcome
    foreach (env.sb.expected[i]) env.sb.expect_outcome(i, OUT_DECODED);
    env.sb.check_complete(1'b1);
    env.finish();
    $finish;
  end

endmodule
