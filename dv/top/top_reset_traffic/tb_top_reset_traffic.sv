// ============================================================================
// tb_top_reset_traffic.sv : reset with every memory busy, then new traffic
// ============================================================================

module tb_top_reset_traffic;

  import rbd_pkg::*;
  import rbd_env_pkg::*;

  localparam int SUPERFRAME_SLOTS = 3;
  localparam int SLOTS = 2 * SUPERFRAME_SLOTS;
  localparam int SLOT_CLOCKS = 48_000;
  localparam int TAIL_CLOCKS = 30_000;
  localparam logic [15:0] CARRIERS = 16'hFFFF;
  localparam int RESET_CLOCKS = 20;
  localparam int SWEEP_CLOCKS = 8_192;
  localparam int SWEEP_SLACK = 64;
  localparam int MODEL_ALLOWANCE = 0;
  localparam logic [23:0] PROBE_SAMPLE = 24'h00F_00A;

  // Plan 0 puts six short 16APSK bursts a carrier in slot 1 on every
  // carrier, 11 symbols later on each carrier than on the one before, so
  // that bursts end while others are written. The reset falls once the
  // ring, symbol buffer, LLR pool and decoder have all been read and
  // written within BUSY_WINDOW clocks. Plan 1 is loaded after the reset and
  // runs in slot 4.
  localparam int BUSY_WINDOW = 64;
  localparam int BUSY_FROM_PHASE = 8_000;
  localparam int LLR_BANKS = LOAD_LLRS / rbd_decode_pkg::CHUNK_LLRS;

  // Set when +TEST names this test
  bit chosen = test_chosen("top_reset_traffic");

  // Stage comparison with the fixed twin, reported only, because the
  // design's sample counts restart at the reset while the stream runs on
  initial if (chosen) env.exact_stages = STAGES_NONE;

  `include "rbd_recovery_tasks.svh"

  // ==========================================================================
  // Accesses in flight
  // ==========================================================================

  typedef enum int {
    RING_WRITE,
    RING_READ,
    SYMBOL_WRITE,
    SYMBOL_READ,
    LLR_WRITE,
    LLR_READ,
    DECODER_LOAD,
    ACCESS_KINDS
  } access_e;

  longint last_access[ACCESS_KINDS];
  logic [LLR_BANKS-1:0] bank_write;
  logic [LLR_BANKS-1:0] bank_read;

  for (genvar b = 0; b < LLR_BANKS; b++) begin : g_bank
    assign bank_write[b] = env.dut.u_llr_pool.g_bank[b].u_ram.en && env.dut.u_llr_pool.g_bank[b].u_ram.we;
    assign bank_read[b]  = env.dut.u_llr_pool.g_bank[b].u_ram.en && !env.dut.u_llr_pool.g_bank[b].u_ram.we;
  end

  initial if (chosen) foreach (last_access[a]) last_access[a] = -1_000_000;

  always @(posedge env.clk) if (chosen) begin
    if (env.rst_n) begin
      if (env.dut.ring_wr_valid) last_access[RING_WRITE] = env.clock;
      if (env.dut.tim_ring_rsp_valid || env.dut.det_ring_rsp_valid) last_access[RING_READ] = env.clock;
      if (env.dut.symbuf_wr_valid && env.dut.symbuf_wr_ready) last_access[SYMBOL_WRITE] = env.clock;
      if (env.dut.symbuf_rsp_valid) last_access[SYMBOL_READ] = env.clock;
      if (bank_write != '0) last_access[LLR_WRITE] = env.clock;
      if (bank_read != '0) last_access[LLR_READ] = env.clock;
      if (env.dut.load_rsp_valid) last_access[DECODER_LOAD] = env.clock;
    end
  end

  function automatic bit all_busy();
    foreach (last_access[a]) begin
      if (env.clock - last_access[a] > BUSY_WINDOW) return 1'b0;
    end
    return 1'b1;
  endfunction

  // ==========================================================================
  // Memory sweeps
  // ==========================================================================

  localparam int SWEEPS = 6;
  string  sweep_names[SWEEPS] = '{"ring", "plan", "symbol", "LLR", "decoder", "detector"};
  logic   sweep_flags[SWEEPS];
  longint sweep_done_clock[SWEEPS];
  longint release_clock = -1;

  assign sweep_flags[0] = env.dut.ring_sweep_done;
  assign sweep_flags[1] = env.dut.plan_sweep_done;
  assign sweep_flags[2] = env.dut.symbuf_sweep_done;
  assign sweep_flags[3] = env.dut.llr_sweep_done;
  assign sweep_flags[4] = env.dut.decoder_sweep_done;
  assign sweep_flags[5] = env.dut.detector_sweep_done;

  always @(posedge env.clk) if (chosen) begin
    if (release_clock >= 0) begin
      foreach (sweep_flags[m]) begin
        if (sweep_flags[m] && sweep_done_clock[m] < 0) sweep_done_clock[m] = env.clock;
      end
    end
  end

  // Every word of the memories the testbench can see is the zero codeword
  function automatic void check_swept_words();
    int symbol_words = 0;
    int llr_words = 0;
    int plan_words = 0;
    foreach (env.dut.u_symbuf.u_ram.g_flops.memory[a]) begin
      if (env.dut.u_symbuf.u_ram.g_flops.memory[a] != '0) symbol_words++;
    end
    foreach (env.dut.u_llr_pool.g_bank[0].u_ram.g_flops.memory[a]) begin
      if (env.dut.u_llr_pool.g_bank[0].u_ram.g_flops.memory[a] != '0) llr_words++;
      if (env.dut.u_llr_pool.g_bank[1].u_ram.g_flops.memory[a] != '0) llr_words++;
      if (env.dut.u_llr_pool.g_bank[2].u_ram.g_flops.memory[a] != '0) llr_words++;
      if (env.dut.u_llr_pool.g_bank[3].u_ram.g_flops.memory[a] != '0) llr_words++;
    end
    foreach (env.dut.u_plan_table.g_ram[0].u_ram.g_flops.memory[a]) begin
      if (env.dut.u_plan_table.g_ram[0].u_ram.g_flops.memory[a] != '0) plan_words++;
      if (env.dut.u_plan_table.g_ram[1].u_ram.g_flops.memory[a] != '0) plan_words++;
      if (env.dut.u_plan_table.g_ram[2].u_ram.g_flops.memory[a] != '0) plan_words++;
      if (env.dut.u_plan_table.g_ram[3].u_ram.g_flops.memory[a] != '0) plan_words++;
    end
    $display("words not swept: symbol buffer %0d, LLR pool %0d, plan table %0d", symbol_words,
             llr_words, plan_words);
    if (symbol_words + llr_words + plan_words != 0) env.sb.error("words left unswept after the reset");
  endfunction

  // ==========================================================================
  // Nothing stale after the reset
  // ==========================================================================

  // From the release until the first context start of the new plan, no
  // unit may pass on work of a context from before the reset
  bit    watching_stale = 1'b0;
  int    stale_beats[string];

  always @(posedge env.clk) if (chosen) begin
    if (watching_stale && env.rst_n) begin
      if (env.dut.ctx_start_valid) begin
        watching_stale = 1'b0;
      end else begin
        if (env.dut.symbuf_wr_valid) stale_beats["symbol write"]++;
        if (env.dut.sym_valid) stale_beats["tracker symbol"]++;
        if (env.dut.llr_valid) stale_beats["LLR"]++;
        if (env.dut.dispatch_valid) stale_beats["decoder dispatch"]++;
        if (env.dut.load_rsp_valid) stale_beats["LLR load"]++;
        if (env.dut.commit_valid) stale_beats["commit"]++;
        if (env.m_axis_tvalid) stale_beats["output beat"]++;
      end
    end
  end

  // ==========================================================================
  // Test
  // ==========================================================================

  // Plan 0 entries come first in the expected list
  function automatic int plan_entries(string path);
    int fd = $fopen(path, "r");
    int count;
    if (fd == 0 || $fscanf(fd, "%d", count) != 1) $fatal(1, "%s not read", path);
    $fclose(fd);
    return count;
  endfunction

  initial if (chosen) begin
    string         case_dir;
    logic   [31:0] value;
    logic          error;
    int            first_new;
    bit            ended_before[int];
    longint        deadline;
    longint        apb_wait;

    bring_up(case_dir, CARRIERS, 100, SLOTS * SLOT_CLOCKS + 4 * TAIL_CLOCKS);
    env.allow_input_stall = 1'b1;
    env.sb.model_allowance = MODEL_ALLOWANCE;
    start_case(case_dir);
    first_new = plan_entries({case_dir, "/plan.txt"});

    // Reset once every memory is in use
    wait_slot(0);
    while (env.slot_number < 1 || env.slot_phase < BUSY_FROM_PHASE) @(posedge env.clk);
    deadline = env.clock + SLOT_CLOCKS;
    while (!all_busy() && env.clock < deadline) @(posedge env.clk);
    foreach (last_access[a])
      $display("%s last %0d clocks before the reset", access_e'(a), env.clock - last_access[a]);
    if (!all_busy()) env.sb.error("the memories were never all busy together");
    foreach (env.sb.stream_outcomes[i]) ended_before[i] = 1'b1;
    $display("reset at slot %0d phase %0d, %0d outcomes before it", env.slot_number, env.slot_phase,
             ended_before.num());
    env.rst_n          <= 1'b0;
    env.samples_enable <= 1'b0;
    repeat (RESET_CLOCKS - 1) @(posedge env.clk);

    // A sample, an APB read and a ready output in the first clock after the
    // release. The sample is queued one clock early, so that it is offered
    // in that clock whatever order this edge runs in.
    env.channelizer.flush();
    env.channelizer.inject(0, PROBE_SAMPLE);
    foreach (sweep_done_clock[m]) sweep_done_clock[m] = -1;
    @(posedge env.clk);
    env.rst_n <= 1'b1;
    release_clock  = env.clock;
    watching_stale = 1'b1;
    foreach (sweep_flags[m]) begin
      if (sweep_flags[m]) env.sb.error($sformatf("%s sweep done at the release", sweep_names[m]));
    end
    if (!env.m_axis_tready) env.sb.error("output not ready in the first clock after the release");
    env.apb.read(REG_ID, value, error);
    apb_wait = env.clock - release_clock;
    if (error || value != RBD_ID) env.sb.error($sformatf("ID read %h, pslverr %0d", value, error));
    $display("APB read done %0d clocks after the release", apb_wait);
    if (apb_wait < SWEEP_CLOCKS) env.sb.error("APB read done before the sweep ended");

    // Every memory swept again
    repeat (SWEEP_SLACK) @(posedge env.clk);
    foreach (sweep_done_clock[m]) begin
      $display("%s sweep done %0d clocks after the release", sweep_names[m],
               sweep_done_clock[m] - release_clock);
      if (sweep_done_clock[m] < 0 || sweep_done_clock[m] - release_clock > SWEEP_CLOCKS + SWEEP_SLACK)
        env.sb.error($sformatf("%s memory not swept again", sweep_names[m]));
    end
    check_swept_words();
    if (env.channelizer.pending.size() != 0) env.sb.error("sample of the first clock not accepted");

    // Registers back at reset, then the second plan
    expect_register(REG_PLAN_ACTIVE_COUNT, 0, "active plan count");
    expect_register(REG_STATUS_LEVEL, 0, "status level");
    expect_register(REG_ERRLOG_COUNT, 0, "error log count");
    env.samples_enable <= 1'b1;
    env.configure(CARRIERS);
    env.load_plan({case_dir, "/plan_1.txt"});

    // An empty plan from the third superframe on, because the plan repeats
    wait_slot(SUPERFRAME_SLOTS + 1);
    env.write_register(REG_PLAN_COUNT, 0);
    env.write_register(REG_PLAN_CTRL, PLAN_SWAP_REQUEST);
    while (env.slot_number < SLOTS - 1) @(posedge env.clk);
    repeat (TAIL_CLOCKS) @(posedge env.clk);
    drain_reports();

    // Nothing of plan 0 after the reset, and plan 1 against the model
    foreach (stale_beats[kind]) env.sb.error($sformatf("%0d %s beats before the first new context",
                                                       stale_beats[kind], kind));
    for (int i = 0; i < first_new; i++) begin
      if (env.sb.stream_outcomes.exists(i) && !ended_before.exists(i))
        env.sb.entry_error(i, "outcome after the reset for an entry of plan 0");
      if (env.sb.fifo_outcomes.exists(i)) env.sb.entry_error(i, "report of an entry cleared by the reset");
    end
    for (int i = first_new; i < env.sb.expected.size(); i++) env.sb.expect_outcome(i, OUT_DECODED);
    env.check_against_model(MODEL_FIXED, first_new);
    check_statistics(CARRIERS, 1'b0, first_new);
    env.finish();
    $finish;
  end

endmodule
