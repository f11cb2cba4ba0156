// ============================================================================
// tb_top_llr_regions.sv : LLR regions exhausted behind a stalled output
// ============================================================================

module tb_top_llr_regions;

  import rbd_pkg::*;
  import rbd_env_pkg::*;

  localparam int SLOTS = 3;
  localparam int SLOT_CLOCKS = 57_600;
  localparam int TAIL_CLOCKS = 40_000;
  localparam logic [15:0] CARRIERS = 16'hFFFF;

  // Carriers 0 to 3 carry 1,658-symbol QPSK bursts from symbol 60 of slot
  // 1. Carriers 4 to 15 carry four short 16APSK bursts each, 180 symbols
  // apart, whose jobs wait behind the stalled output and keep their LLR
  // regions until the decode deadline, 16,000 clocks after their ends. The
  // third and fourth bursts of each carrier find no free region while the
  // QPSK bursts still run. The output is released in slot 2.
  localparam int RELEASE_SLOT = 2;
  localparam int RELEASE_CLOCKS = 10_000;
  localparam int LLR_REGIONS = RBD_CFG_DEFAULT.LLR_REGIONS;

  // A free region must reach a waiting request within GRANT_SLACK clocks.
  // While a context that holds its LLR region has symbols ready for the
  // tracker, the tracker must pass a symbol at least every FLOW_GAP clocks.
  // A context has symbols ready once more than FLOW_BACKLOG of them are
  // written and not passed, or once its whole burst is written; the
  // backlog covers the preamble and the four blocks the tracker waits for.
  localparam int GRANT_SLACK = 16;
  localparam int FLOW_GAP = 2_048;
  localparam int FLOW_BACKLOG = 64 + 5 * 34;

  // Set when +TEST names this test
  bit chosen = test_chosen("top_llr_regions");

  // Every stage must equal the fixed twin's
  initial if (chosen) env.exact_stages = STAGES_ALL;

  `include "rbd_recovery_tasks.svh"

  // ==========================================================================
  // LLR region waits
  // ==========================================================================

  int     llr_held = 0;
  bit     holds_llr[int];
  longint wait_start[int];
  int     free_run = 0;
  int     served_late[int];
  longint longest_wait = 0;
  int     waits = 0;

  always @(posedge env.clk) if (chosen) begin
    int key;
    if (!env.rst_n) begin
      llr_held = 0;
    end else begin
      for (int port = 0; port < $size(env.dut.region_req_valid); port++) begin
        if (env.dut.region_req_valid[port] && env.dut.region_req[port].pool == POOL_LLR) begin
          key = int'(env.dut.region_req[port].tag);
          if (!holds_llr.exists(key) && !wait_start.exists(key)) wait_start[key] = env.clock;
        end
      end
      if (env.dut.region_event_valid && env.dut.region_event.region.pool == POOL_LLR) begin
        key = int'(env.dut.region_event.region.tag);
        if (env.dut.region_event.grant) begin
          llr_held++;
          holds_llr[key] = 1'b1;
          if (wait_start.exists(key)) begin
            if (env.clock - wait_start[key] > longest_wait) longest_wait = env.clock - wait_start[key];
            waits++;
            wait_start.delete(key);
          end
        end else begin
          llr_held--;
          holds_llr.delete(key);
        end
      end

      // Requests left waiting while a region is free
      free_run = (llr_held < LLR_REGIONS && wait_start.num() != 0) ? free_run + 1 : 0;
      if (free_run > GRANT_SLACK) begin
        foreach (wait_start[tag]) served_late[tag]++;
      end
    end
  end

  // ==========================================================================
  // Tracker flow
  // ==========================================================================

  int     written[int];
  int     passed[int];
  int     length[int];
  int     flow_gap = 0;
  int     longest_flow_gap = 0;
  longint longest_gap_clock = 0;

  always @(posedge env.clk) if (chosen) begin
    int  key;
    bit  ready;
    if (env.rst_n) begin
      if (env.dut.ctx_start_valid) begin
        key = int'(env.dut.ctx_start.tag);
        written[key] = 0;
        passed[key]  = 0;
        length[key]  = int'(env.dut.ctx_start.desc.burst_len);
      end
      if (env.dut.sym_written_valid) written[int'(env.dut.sym_written.tag)] = int'(env.dut.sym_written.count);
      if (env.dut.sym_valid && env.dut.sym_ready) passed[int'(env.dut.sym.tag)]++;
      if (env.dut.commit_valid && env.dut.commit_ready && env.dut.commit.has_context) begin
        key = int'(env.dut.commit.tag);
        written.delete(key);
        passed.delete(key);
        length.delete(key);
      end

      ready = 1'b0;
      foreach (holds_llr[tag]) begin
        if (written.exists(tag) && (written[tag] - passed[tag] > FLOW_BACKLOG ||
                                    (written[tag] == length[tag] && passed[tag] < length[tag])))
          ready = 1'b1;
      end
      flow_gap = (ready && !(env.dut.sym_valid && env.dut.sym_ready)) ? flow_gap + 1 : 0;
      if (flow_gap > longest_flow_gap) begin
        longest_flow_gap  = flow_gap;
        longest_gap_clock = env.clock;
      end
    end
  end

  // ==========================================================================
  // Test
  // ==========================================================================

  initial if (chosen) begin
    string case_dir;
    int    killed = 0;
    int    killed_after_free = 0;

    bring_up(case_dir, CARRIERS, 0, SLOTS * SLOT_CLOCKS + 6 * TAIL_CLOCKS);
    start_case(case_dir);

    // Output stalled into slot 2
    start_polling();
    wait_slot(RELEASE_SLOT);
    repeat (RELEASE_CLOCKS) @(posedge env.clk);
    env.ready_percent = 100;
    stop_polling(SLOTS, TAIL_CLOCKS);

    // Region waits
    $display("%0d LLR region waits, the longest %0d clocks, %0d still waiting", waits, longest_wait,
             wait_start.num());
    foreach (served_late[tag]) begin
      env.sb.error($sformatf("context %0d generation %0d waited for an LLR region %0d clocks past a free one",
                             tag >> GEN_W, tag % (1 << GEN_W), served_late[tag]));
    end
    if (waits == 0) env.sb.error("no request waited for an LLR region");

    // Flow of the contexts that hold their regions
    $display("longest tracker gap with symbols ready %0d clocks, at clock %0d (limit %0d)",
             longest_flow_gap, longest_gap_clock, FLOW_GAP);
    if (longest_flow_gap > FLOW_GAP) env.sb.error("the tracker stopped for contexts that hold regions");

    // Watchdog kills
    foreach (env.sb.expected[i]) begin
      if (!env.sb.fifo_outcomes.exists(i)) continue;
      if (env.sb.fifo_outcomes[i] == int'(OUT_LATE) && env.sb.fifo_reasons[i] == int'(RSN_WATCHDOG)) begin
        killed++;
        if (start_tag.exists(i) && served_late.exists(int'(start_tag[i]))) killed_after_free++;
        $display("terminal %0d carrier %0d killed by the watchdog, %0d clocks after its start",
                 env.sb.expected[i].terminal, env.sb.expected[i].carrier,
                 commit_clock.exists(i) && start_clock.exists(i) ? commit_clock[i] - start_clock[i] : -1);
      end
    end
    $display("%0d bursts killed by the watchdog, %0d of them after waiting past a free region",
             killed, killed_after_free);

    tally_fifo_outcomes(1'b1);
    check_commit_latency();
    check_lost_reports();
    check_resources_returned();
    check_statistics(CARRIERS, 1'b1);
    env.finish();
    $finish;
  end

endmodule
