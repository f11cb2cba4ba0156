// ============================================================================
// tb_top_log_order.sv : errors of two memories in one clock in the log
// ============================================================================

module tb_top_log_order;

  import rbd_pkg::*;
  import rbd_env_pkg::*;

  localparam logic [15:0] CARRIERS = 16'h0001;
  localparam int LLR_BANKS = LOAD_LLRS / rbd_decode_pkg::CHUNK_LLRS;
  localparam int EVENT_WAIT_CLOCKS = 200_000;
  localparam int LIMIT_CLOCKS = 3 * EVENT_WAIT_CLOCKS;

  // With no traffic, every word of the symbol buffer and of the LLR pool
  // gets a bad bit or two, so that both scrubbers raise an event at each
  // word they read. The first round has correctable symbol and
  // uncorrectable LLR errors, the second, after a reset, the reverse.
  // Set when +TEST names this test
  bit chosen = test_chosen("top_log_order");

  // Every stage must equal the fixed twin's
  initial if (chosen) env.exact_stages = STAGES_ALL;

  `include "rbd_recovery_tasks.svh"

  // ==========================================================================
  // Events taken by the log
  // ==========================================================================

  typedef struct {
    longint clock;
    int     memory;
    bit     uncorrectable;
    int     address;
  } event_t;

  event_t events[$];
  bit     recording = 1'b0;

  always @(posedge env.clk) if (chosen) begin
    event_t taken;
    if (env.rst_n && recording) begin
      for (int port = 0; port < $size(env.dut.mem_event_valid); port++) begin
        if (env.dut.mem_event_valid[port] && env.dut.mem_event_ready[port]) begin
          taken.clock         = env.clock;
          taken.memory        = int'(env.dut.mem_event[port].mem);
          taken.uncorrectable = env.dut.mem_event[port].uncorrectable;
          taken.address       = int'(env.dut.mem_event[port].address);
          events.push_back(taken);
        end
      end
    end
  end

  // ==========================================================================
  // Bad words
  // ==========================================================================

  task automatic spoil_memories(bit symbol_double, bit llr_double);
    @(negedge env.clk);
    foreach (env.dut.u_symbuf.u_ram.g_flops.memory[a]) begin
      if (symbol_double) env.dut.u_symbuf.u_ram.g_flops.memory[a][1:0] ^= 2'b11;
      else env.dut.u_symbuf.u_ram.g_flops.memory[a][3] ^= 1'b1;
    end
    foreach (env.dut.u_llr_pool.g_bank[0].u_ram.g_flops.memory[a]) begin
      if (llr_double) begin
        env.dut.u_llr_pool.g_bank[0].u_ram.g_flops.memory[a][1:0] ^= 2'b11;
        env.dut.u_llr_pool.g_bank[1].u_ram.g_flops.memory[a][1:0] ^= 2'b11;
        env.dut.u_llr_pool.g_bank[2].u_ram.g_flops.memory[a][1:0] ^= 2'b11;
        env.dut.u_llr_pool.g_bank[3].u_ram.g_flops.memory[a][1:0] ^= 2'b11;
      end else begin
        env.dut.u_llr_pool.g_bank[0].u_ram.g_flops.memory[a][3] ^= 1'b1;
        env.dut.u_llr_pool.g_bank[1].u_ram.g_flops.memory[a][3] ^= 1'b1;
        env.dut.u_llr_pool.g_bank[2].u_ram.g_flops.memory[a][3] ^= 1'b1;
        env.dut.u_llr_pool.g_bank[3].u_ram.g_flops.memory[a][3] ^= 1'b1;
      end
    end
  endtask

  // ==========================================================================
  // Log against the events
  // ==========================================================================

  // The log must hold the first events taken, a clock's events in memory
  // code order. Events of one memory in one clock may come in any order.
  function automatic void check_round(string name, int symbol_kind, int llr_kind);
    event_t ordered[$];
    int     held = error_log.size();
    int     pairs = 0;
    int     place[$];
    event_t swap;

    ordered = events;
    for (int n = 1; n < ordered.size(); n++) begin
      for (int m = n; m > 0 && (ordered[m-1].clock > ordered[m].clock ||
                                (ordered[m-1].clock == ordered[m].clock &&
                                 ordered[m-1].memory > ordered[m].memory)); m--) begin
        swap         = ordered[m];
        ordered[m]   = ordered[m-1];
        ordered[m-1] = swap;
      end
    end
    $display("%s: %0d events taken, %0d held in the log", name, ordered.size(), held);
    if (held != ERRLOG_ENTRIES) env.sb.error($sformatf("%s: log holds %0d entries", name, held));

    for (int n = 0; n < held && n < ordered.size(); n++) begin
      place = {};
      for (int m = 0; m < held && m < ordered.size(); m++) begin
        if (ordered[m].clock == ordered[n].clock && ordered[m].memory == error_log[n].memory &&
            ordered[m].uncorrectable == error_log[n].uncorrectable &&
            ordered[m].address == error_log[n].address)
          place.push_back(m);
      end
      if (place.size() == 0 || ordered[n].memory != error_log[n].memory)
        env.sb.error($sformatf("%s: log entry %0d is memory %0d address %0d, expected memory %0d address %0d",
                               name, n, error_log[n].memory, error_log[n].address,
                               ordered[n].memory, ordered[n].address));
      if (n > 0 && ordered[n].clock == ordered[n-1].clock && ordered[n].memory != ordered[n-1].memory &&
          ordered[n].uncorrectable != ordered[n-1].uncorrectable)
        pairs++;
    end
    $display("%s: %0d held entries follow an entry of another memory and kind from the same clock",
             name, pairs);
    if (pairs == 0)
      env.sb.error($sformatf("%s: no correctable and uncorrectable errors of two memories met in one clock",
                             name));
    if (log_matches(MEM_SYMBUF, symbol_kind[0]) == 0 || log_matches(MEM_LLR, llr_kind[0]) == 0)
      env.sb.error($sformatf("%s: the log misses one of the two memories", name));
  endfunction

  task automatic run_round(string name, bit symbol_double, bit llr_double);
    longint deadline;
    events.delete();
    recording = 1'b1;
    spoil_memories(symbol_double, llr_double);
    deadline = env.clock + EVENT_WAIT_CLOCKS;
    while (events.size() < 4 * ERRLOG_ENTRIES && env.clock < deadline) @(posedge env.clk);
    recording = 1'b0;
    read_error_log();
    check_round(name, symbol_double, llr_double);
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================

  initial if (chosen) begin
    string case_dir;

    bring_up(case_dir, CARRIERS, 100, LIMIT_CLOCKS);
    run_round("correctable symbol, uncorrectable LLR", 1'b0, 1'b1);

    env.reset_for(10);
    env.wait_sweep();
    env.configure(CARRIERS);
    run_round("uncorrectable symbol, correctable LLR", 1'b1, 1'b0);
    env.finish();
    $finish;
  end

endmodule
