// ============================================================================
// tb_top_ring_overrun.sv : ring overrun under a held timing read port
// ============================================================================

module tb_top_ring_overrun;

  import rbd_pkg::*;
  import rbd_env_pkg::*;

  localparam int SLOTS = 4;
  localparam int SLOT_CLOCKS = 57_600;
  localparam int TAIL_CLOCKS = 30_000;
  localparam logic [15:0] CARRIERS = 16'h000F;

  // No operating point within the specification was found that keeps the
  // timing engine off a carrier for the 256 symbols of its ring. Sixteen
  // carriers at 3 Msym/s with the output stalled until the LLR regions ran
  // out left two long bursts at most 83 symbols behind. The test therefore
  // forces the handshake between the timing engine and the ring's timing
  // read port idle for 12,000 clocks (375 symbols at 3 Msym/s) while two
  // long bursts are in timing and no other burst is.
  localparam int OVERRUN_TERMINALS[2] = '{1, 2};
  localparam int HOLD_SLOT = 1;
  localparam int HOLD_START_CLOCKS = 22_400;
  localparam int HOLD_CLOCKS = 12_000;

  rbd_tb_top_env env ();

  `include "rbd_recovery_tasks.svh"

  // ==========================================================================
  // Contexts, regions and ring reads
  // ==========================================================================

  int     index_of_tag[int];
  int     contexts_open[int];
  int     regions_held[int];
  longint overrun_clock[int];
  longint kill_clock[int];
  int     symbols_written[int];

  function automatic int index_from_tag(rbd_tag_t tag);
    return index_of_tag.exists(int'(tag)) ? index_of_tag[int'(tag)] : -1;
  endfunction

  always @(posedge env.clk) begin
    int index;
    int key;
    if (env.rst_n) begin
      if (env.dut.ctx_start_valid) begin
        index = env.sb.find(int'(env.dut.ctx_start.desc.terminal));
        index_of_tag[int'(env.dut.ctx_start.tag)] = index;
        contexts_open[int'(env.dut.ctx_start.tag.ctx)] = index;
      end
      if (env.dut.commit_valid && env.dut.commit_ready && env.dut.commit.has_context)
        contexts_open.delete(int'(env.dut.commit.tag.ctx));

      if (env.dut.region_event_valid) begin
        key = 256 * int'(env.dut.region_event.region.pool) + int'(env.dut.region_event.region.region);
        if (env.dut.region_event.grant) regions_held[key] = index_from_tag(env.dut.region_event.region.tag);
        else regions_held.delete(key);
      end

      if (env.dut.tim_ring_rsp_valid && env.dut.tim_ring_rsp.status == RING_OVERRUN) begin
        index = index_from_tag(env.dut.tim_ring_rsp.tag);
        if (index >= 0 && !overrun_clock.exists(index)) overrun_clock[index] = env.clock;
      end
      if (env.dut.kill_valid) begin
        index = index_from_tag(env.dut.kill.tag);
        if (index >= 0 && !kill_clock.exists(index)) kill_clock[index] = env.clock;
      end
      if (env.dut.sym_written_valid) begin
        index = index_from_tag(env.dut.sym_written.tag);
        if (index >= 0) symbols_written[index] = int'(env.dut.sym_written.count);
      end
    end
  end

  // ==========================================================================
  // Held timing read port
  // ==========================================================================

  // Both sides are forced, so the ring takes no request and the timing
  // engine sees none taken
  longint hold_end;

  task automatic hold_ring_reads();
    wait_slot(HOLD_SLOT);
    repeat (HOLD_START_CLOCKS) @(posedge env.clk);
    @(negedge env.clk);
    force env.dut.tim_ring_req_valid = 1'b0;
    force env.dut.tim_ring_req_ready = 1'b0;
    repeat (HOLD_CLOCKS) @(negedge env.clk);
    release env.dut.tim_ring_req_valid;
    release env.dut.tim_ring_req_ready;
    hold_end = env.clock;
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================

  initial begin
    string  case_dir;
    int     index;
    bit     overrun_burst;

    if (!$value$plusargs("CASE_DIR=%s", case_dir)) $fatal(1, "CASE_DIR not given");
    env.watchdog_clocks = SLOTS * SLOT_CLOCKS + 4 * TAIL_CLOCKS;

    // Bring-up and plan
    env.reset_for(10);
    env.wait_sweep();
    env.configure(CARRIERS);
    env.load_plan({case_dir, "/plan.txt"});

    env.start(case_dir);
    use_plan_slots();
    hold_ring_reads();
    env.wait_outcomes(SLOTS * SLOT_CLOCKS + TAIL_CLOCKS);
    drain_reports();
    print_outcomes();

    // The held bursts end late with ring overrun once reads resume, and
    // every other burst decodes
    foreach (env.sb.expected[i]) begin
      overrun_burst = 1'b0;
      foreach (OVERRUN_TERMINALS[n]) begin
        if (env.sb.expected[i].terminal == OVERRUN_TERMINALS[n]) overrun_burst = 1'b1;
      end
      if (overrun_burst) begin
        env.sb.expect_outcome(i, OUT_LATE, int'(RSN_RING_OVERRUN));
        $display("terminal %0d: %0d symbols written, overrun read %0d clocks after the hold, kill %0d clocks after it",
                 env.sb.expected[i].terminal, symbols_written[i],
                 overrun_clock.exists(i) ? overrun_clock[i] - hold_end : -1,
                 kill_clock.exists(i) ? kill_clock[i] - hold_end : -1);
        if (!overrun_clock.exists(i)) env.sb.entry_error(i, "no overrun status on the timing read port");
      end else begin
        env.sb.expect_outcome(i, OUT_DECODED);
      end
    end

    // Contexts and regions all returned
    $display("contexts still open %0d, regions still held %0d", contexts_open.num(),
             regions_held.num());
    if (contexts_open.num() != 0) env.sb.error("contexts left open");
    if (regions_held.num() != 0) env.sb.error("regions left held");

    check_statistics(CARRIERS);
    report_latency();
    env.sb.check_complete(1'b1);
    env.finish();
    $finish;
  end

endmodule
