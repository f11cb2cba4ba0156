// ============================================================================
// tb_top_ring_error.sv : double-bit errors in one carrier's ring words
// ============================================================================

module tb_top_ring_error;

  import rbd_pkg::*;
  import rbd_env_pkg::*;

  localparam int SLOTS = 4;
  localparam int SLOT_CLOCKS = 22_400;
  localparam int TAIL_CLOCKS = 30_000;
  localparam int READY_PERCENT = 70;
  localparam logic [15:0] CARRIERS = 16'h0003;

  // Ring words of the target burst's preamble are hit as they are written
  localparam int TARGET_TERMINAL = 1;
  localparam int WINDOW_FIRST = 4;
  localparam int WINDOW_LAST = 60;

  // Set when +TEST names this test
  bit chosen = test_chosen("top_ring_error");

  // Every stage must equal the fixed twin's
  initial if (chosen) env.exact_stages = STAGES_ALL;

  `include "rbd_recovery_tasks.svh"

  // ==========================================================================
  // Ring writes by carrier
  // ==========================================================================

  // The ring is not scrubbed, so its RAM writes follow the ingress writes
  // one for one and in order. Each RAM write takes the carrier at the head
  // of the queue.
  int ring_carriers[$];
  int ring_written[$];
  int target_carrier = -1;
  bit window = 1'b0;
  int flips = 0;
  int order_errors = 0;

  always @(posedge env.clk) if (chosen) begin
    int carrier;
    if (env.rst_n && env.dut.u_sample_ring.ring_wr_valid)
      ring_carriers.push_back(int'(env.dut.u_sample_ring.ring_wr.carrier));
    if (env.rst_n && env.dut.u_sample_ring.u_ram.wr_en && env.s_axis_tready) begin
      if (ring_carriers.size() == 0) begin
        order_errors++;
      end else begin
        carrier = ring_carriers.pop_front();
        if (window && carrier == target_carrier)
          ring_written.push_back(int'(env.dut.u_sample_ring.u_ram.wr_addr));
      end
    end
  end

  always @(negedge env.clk) if (chosen) begin
    int address;
    while (ring_written.size() != 0) begin
      address = ring_written.pop_front();
      env.dut.u_sample_ring.u_ram.g_flops.memory[address][1:0] ^= 2'b11;
      flips++;
    end
  end

  task automatic open_window();
    int     index = index_of(TARGET_TERMINAL);
    longint nominal = longint'(env.sb.expected[index].nominal_sample);
    target_carrier = env.sb.expected[index].carrier;
    while (env.clock < env.run_start + env.channelizer.sample_clock(target_carrier, nominal + 2 * WINDOW_FIRST))
      @(posedge env.clk);
    window = 1'b1;
    while (env.clock < env.run_start + env.channelizer.sample_clock(target_carrier, nominal + 2 * WINDOW_LAST))
      @(posedge env.clk);
    window = 1'b0;
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================

  initial if (chosen) begin
    string case_dir;

    bring_up(case_dir, CARRIERS, READY_PERCENT, SLOTS * SLOT_CLOCKS + 4 * TAIL_CLOCKS);

    // Traffic, with the target's preamble words hit
    start_case(case_dir);
    open_window();
    $display("double-bit errors in %0d ring words", flips);
    if (flips == 0) env.sb.error("the window saw no ring writes of the target carrier");
    collect_outcomes(SLOTS * SLOT_CLOCKS + TAIL_CLOCKS);
    if (order_errors != 0) env.sb.error($sformatf("%0d ring RAM writes without an ingress write", order_errors));

    // Only the burst that owns the words fails
    foreach (env.sb.expected[i]) begin
      if (env.sb.expected[i].terminal == TARGET_TERMINAL)
        env.sb.expect_outcome(i, OUT_MEM_ERROR, int'(RSN_RING_ECC));
      else env.sb.expect_outcome(i, OUT_DECODED);
    end
    close_test(CARRIERS);
  end

endmodule
