// ============================================================================
// tb_top_sample_wrap.sv : carrier sample counts across 2^32
// ============================================================================

module tb_top_sample_wrap;

  import rbd_pkg::*;
  import rbd_env_pkg::*;

  localparam int SLOTS = 4;
  localparam int SLOT_CLOCKS = 38_400;
  localparam int TAIL_CLOCKS = 40_000;
  localparam int READY_PERCENT = 70;
  localparam logic [15:0] CARRIERS = 16'h00FF;
  localparam int RING_WORD_SHIFT = 2;
  localparam int FETCH_COUNT_W = 12;

  // Set when +TEST names this test
  bit chosen = test_chosen("top_sample_wrap");

  // Every stage must equal the fixed twin's
  initial if (chosen) env.exact_stages = STAGES_ALL;

  `include "rbd_recovery_tasks.svh"

  logic [31:0] first_count[16];

  // ==========================================================================
  // Count deposit
  // ==========================================================================

  // Every register that holds a position on a carrier's sample count and is
  // reset to zero is moved to the carrier's first count, as if reset had
  // happened that many samples earlier, and the copies that the scheduler
  // and the timing engine keep of the counts with them. The timing engine
  // asserts that a count never jumps, so the design's assertions are off in
  // the clock that sees the deposit.
  task automatic deposit_counts(string case_dir);
    int          fd;
    int          count;
    int          carrier;
    logic [31:0] value;

    foreach (first_count[c]) first_count[c] = '0;
    fd = $fopen({case_dir, "/counts.txt"}, "r");
    if (fd == 0) $fatal(1, "counts.txt missing");
    if ($fscanf(fd, "%d", count) != 1) $fatal(1, "counts.txt: bad count");
    for (int n = 0; n < count; n++) begin
      if ($fscanf(fd, "%d %h", carrier, value) != 2) $fatal(1, "counts.txt: bad line %0d", n);
      first_count[carrier] = value;
    end
    $fclose(fd);

    @(negedge env.clk);
    $assertoff(0, env.dut);
    for (int c = 0; c < 16; c++) begin
      if (!CARRIERS[c]) continue;
      env.dut.u_ingress.raw_count[c]         = first_count[c];
      env.dut.u_ingress.sample_count[c]      = first_count[c];
      env.dut.u_ingress.hold_end[c]          = first_count[c];
      env.dut.u_sample_ring.write_next[c]    = first_count[c][31:RING_WORD_SHIFT];
      env.dut.u_scheduler.last_end[c]        = first_count[c];
      env.dut.u_scheduler.samples_seen[c]    = first_count[c];
      env.dut.u_timing.u_fetch.last_count[c] = first_count[c][FETCH_COUNT_W-1:0];
      $display("carrier %0d: first sample count %h, count 0 at sample %0d", c, first_count[c],
               -int'(first_count[c]));
    end
    @(negedge env.clk);
    $asserton(0, env.dut);
  endtask

  // Clock of each carrier's wrap, for the run log
  logic [31:0] previous_count[16];

  always @(posedge env.clk) if (chosen && env.rst_n) begin
    for (int c = 0; c < 16; c++) begin
      if (previous_count[c] == '1 && env.dut.u_ingress.raw_count[c] == '0)
        $display("carrier %0d: input count wrapped at clock %0d of the run", c,
                 env.clock - env.run_start);
      previous_count[c] = env.dut.u_ingress.raw_count[c];
    end
  end

  // Each carrier's input count after its last sample, which shows that it
  // crossed the wrap
  function automatic void check_final_counts();
    logic [31:0] expected;
    for (int c = 0; c < 16; c++) begin
      if (!CARRIERS[c]) continue;
      expected = first_count[c] + 32'(env.channelizer.stream_length[c]);
      if (env.dut.u_ingress.raw_count[c] != expected)
        env.sb.error($sformatf("carrier %0d input count %h, expected %h", c,
                               env.dut.u_ingress.raw_count[c], expected));
      if (expected >= first_count[c])
        env.sb.error($sformatf("carrier %0d count never wrapped", c));
    end
  endfunction

  // ==========================================================================
  // Test
  // ==========================================================================

  initial if (chosen) begin
    string case_dir;

    bring_up(case_dir, CARRIERS, READY_PERCENT, SLOTS * SLOT_CLOCKS + 4 * TAIL_CLOCKS);
    deposit_counts(case_dir);
    start_case(case_dir);
    collect_outcomes(SLOTS * SLOT_CLOCKS + TAIL_CLOCKS);

    // Bursts decode and empty slots find nothing, on both sides of the wrap
    wait_slot(SLOTS);
    check_final_counts();
    check_present_bursts();
    close_test(CARRIERS);
  end

endmodule
