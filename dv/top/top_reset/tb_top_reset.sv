// ============================================================================
// tb_top_reset.sv : reset in mid-traffic and the first clock after it
// ============================================================================

module tb_top_reset;

  import rbd_pkg::*;
  import rbd_env_pkg::*;

  localparam int SUPERFRAME_SLOTS = 4;
  localparam int SLOTS = 2 * SUPERFRAME_SLOTS;
  localparam int SLOT_CLOCKS = 22_400;
  localparam int TAIL_CLOCKS = 30_000;
  localparam int RESET_CLOCKS = 20;
  localparam int RESET_SLOT_PHASE = 9_000;  // inside the slot 1 burst
  localparam int SWEEP_CLOCKS = 8_192;
  localparam int SWEEP_SLACK = 64;
  localparam int POST_RESET_TERMINAL = 3;
  localparam logic [23:0] PROBE_SAMPLE = 24'h00F_00A;

  // Set when +TEST names this test
  bit chosen = test_chosen("top_reset");

  // Stage comparison with the fixed twin, reported only
  initial if (chosen) env.exact_stages = STAGES_NONE;

  // Clocks from the release of rst_n until s_axis_tready rises
  longint release_clock = -1;
  longint ready_clock = -1;

  always @(posedge env.clk) if (chosen) begin
    if (release_clock >= 0 && ready_clock < 0 && env.s_axis_tready) ready_clock = env.clock;
  end

  task automatic wait_slot(int slot, int phase);
    while (env.slot_number < slot || (env.slot_number == slot && env.slot_phase < phase))
      @(posedge env.clk);
  endtask

  initial if (chosen) begin
    string         case_dir;
    logic   [31:0] value;
    logic          error;
    longint        apb_done;
    longint        apb_wait;
    longint        ready_wait;
    int            packets_before;

    if (!$value$plusargs("CASE_DIR=%s", case_dir)) $fatal(1, "CASE_DIR not given");
    env.watchdog_clocks   = SLOTS * SLOT_CLOCKS + 4 * TAIL_CLOCKS;
    env.allow_input_stall = 1'b1;

    // Bring-up and the first plan
    env.reset_for(10);
    env.wait_sweep();
    env.configure(16'h0001);
    env.load_plan({case_dir, "/plan.txt"});
    env.start(case_dir);

    // Reset while the slot 1 burst arrives
    wait_slot(1, RESET_SLOT_PHASE);
    packets_before = env.sb.stream_outcomes.num();
    env.rst_n          <= 1'b0;
    env.samples_enable <= 1'b0;
    repeat (RESET_CLOCKS - 1) @(posedge env.clk);

    // The probe sample is queued one clock early, so it is offered in the
    // first clock after the release whatever order this edge runs in.
    env.channelizer.flush();
    env.channelizer.inject(0, PROBE_SAMPLE);
    @(posedge env.clk);

    // Release, with the APB setup phase in the first clock after it
    env.rst_n <= 1'b1;
    release_clock = env.clock;
    env.apb.read(REG_ID, value, error);
    apb_done = env.clock;
    if (error || value != RBD_ID) env.sb.error($sformatf("ID read %h, pslverr %0d", value, error));
    apb_wait   = apb_done - release_clock;
    ready_wait = ready_clock - release_clock;
    if (apb_wait < SWEEP_CLOCKS)
      env.sb.error($sformatf("APB read done after %0d clocks", apb_wait));
    if (ready_clock < 0 || ready_wait < SWEEP_CLOCKS || ready_wait > SWEEP_CLOCKS + SWEEP_SLACK)
      env.sb.error($sformatf("s_axis_tready rose after %0d clocks", ready_wait));
    repeat (4) @(posedge env.clk);
    if (env.channelizer.pending.size() != 0) env.sb.error("probe sample not accepted");

    // Reset values
    env.read_register(REG_PLAN_ACTIVE_COUNT, value);
    if (value != 0) env.sb.error($sformatf("active plan count %0d after reset", value));
    env.read_register(REG_PLAN_COUNT, value);
    if (value != 0) env.sb.error($sformatf("shadow plan count %0d after reset", value));
    env.read_register(REG_STATUS_LEVEL, value);
    if (value != 0) env.sb.error($sformatf("status level %0d after reset", value));

    // Second plan, swapped in at the next superframe
    env.samples_enable <= 1'b1;
    env.configure(16'h0001);
    env.load_plan({case_dir, "/plan_1.txt"});

    // An empty plan from the third superframe on, because the plan repeats
    wait_slot(SUPERFRAME_SLOTS + 2, 0);
    env.write_register(REG_PLAN_COUNT, 0);
    env.write_register(REG_PLAN_CTRL, PLAN_SWAP_REQUEST);
    wait_slot(SLOTS, 0);
    repeat (TAIL_CLOCKS) @(posedge env.clk);
    env.drain_status_fifo();

    // Entries of the first plan were dropped by the reset; the second decodes
    foreach (env.sb.expected[i]) begin
      if (env.sb.expected[i].terminal == POST_RESET_TERMINAL) begin
        env.sb.expect_outcome(i, OUT_DECODED);
        if (!env.sb.fifo_outcomes.exists(i)) env.sb.entry_error(i, "no FIFO outcome");
      end else if (env.sb.outcome_of(i) >= 0 || env.sb.fifo_outcomes.exists(i)) begin
        env.sb.entry_error(i, "outcome for an entry cleared by the reset");
      end
    end
    if (packets_before != 0) env.sb.error("outcome before the reset, while its burst arrived");
    env.finish();
    $finish;
  end

endmodule
