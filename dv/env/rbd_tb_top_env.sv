// ============================================================================
// rbd_tb_top_env.sv : rbd_top with its stimulus, sinks and checks
// ============================================================================

module rbd_tb_top_env
  import rbd_pkg::*;
  import rbd_env_pkg::*;
();

  localparam int CLOCK_HALF_NS = 5;
  localparam int SWEEP_TIMEOUT = 20_000;

  // ==========================================================================
  // Clock, reset and watchdog
  // ==========================================================================

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint clock = 0;
  longint watchdog_clocks = 2_000_000;
  longint run_start = -1;

  always #(CLOCK_HALF_NS) clk = ~clk;

  always @(posedge clk) begin
    clock <= clock + 1;
    if (clock > watchdog_clocks) $fatal(1, "watchdog expired at clock %0d", clock);
  end

  // ==========================================================================
  // Time base and channelizer
  // ==========================================================================

  logic        time_run = 1'b0;
  int          slot_clocks = 1;
  int          superframe_slots = 1;
  logic [31:0] first_slot = 32'd1000;
  logic [31:0] slot_count;
  logic        sf_pulse;
  logic        slot_start;
  int          slot_number;
  int          slot_phase;
  logic        samples_enable = 1'b0;

  logic        s_axis_tvalid;
  logic        s_axis_tready;
  logic [23:0] s_axis_tdata;
  logic [ 3:0] s_axis_tuser;

  rbd_tb_timebase timebase (
      .clk             (clk),
      .run             (time_run),
      .slot_clocks     (slot_clocks),
      .superframe_slots(superframe_slots),
      .first_slot      (first_slot),
      .slot_count      (slot_count),
      .sf_pulse        (sf_pulse),
      .slot_start      (slot_start),
      .slot_number     (slot_number),
      .slot_phase      (slot_phase)
  );

  rbd_tb_channelizer channelizer (
      .clk          (clk),
      .enable       (samples_enable),
      .slot_number  (slot_number),
      .slot_phase   (slot_phase),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tuser (s_axis_tuser)
  );

  // ==========================================================================
  // APB and packet switch
  // ==========================================================================

  rbd_tb_apb_if apb (.clk(clk));

  int          ready_percent = 100;
  logic        m_axis_tvalid;
  logic        m_axis_tready;
  logic [63:0] m_axis_tdata;
  logic [ 7:0] m_axis_tkeep;
  logic        m_axis_tlast;
  logic        m_axis_tuser;
  logic        irq;

  rbd_tb_switch switch_sink (
      .clk          (clk),
      .rst_n        (rst_n),
      .ready_percent(ready_percent),
      .clock        (clock),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tuser (m_axis_tuser)
  );

  // ==========================================================================
  // Design under test
  // ==========================================================================

  rbd_top #(
      .CFG(RBD_CFG_DEFAULT)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tuser (s_axis_tuser),
      .sf_pulse     (sf_pulse),
      .slot_count   (slot_count),
      .paddr        (apb.paddr),
      .psel         (apb.psel),
      .penable      (apb.penable),
      .pwrite       (apb.pwrite),
      .pwdata       (apb.pwdata),
      .pstrb        (apb.pstrb),
      .pprot        (apb.pprot),
      .pready       (apb.pready),
      .prdata       (apb.prdata),
      .pslverr      (apb.pslverr),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tuser (m_axis_tuser),
      .irq          (irq)
  );

  // ==========================================================================
  // Scoreboard feed
  // ==========================================================================

  scoreboard sb = new("scoreboard");

  always @(posedge clk) begin
    while (switch_sink.packets.size() != 0) sb.add_packet(switch_sink.packets.pop_front());
  end

  // ==========================================================================
  // Tasks
  // ==========================================================================

  task automatic reset_for(int clocks);
    rst_n <= 1'b0;
    repeat (clocks) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic wait_sweep();
    int waited = 0;
    while (!s_axis_tready) begin
      @(posedge clk);
      waited++;
      if (waited > SWEEP_TIMEOUT) $fatal(1, "s_axis_tready stayed low after reset");
    end
  endtask

  task automatic write_register(logic [15:0] address, logic [31:0] data);
    logic error;
    apb.write(address, data, error);
    if (error) sb.error($sformatf("pslverr on write to %h", address));
  endtask

  task automatic read_register(logic [15:0] address, output logic [31:0] data);
    logic error;
    apb.read(address, data, error);
    if (error) sb.error($sformatf("pslverr on read of %h", address));
  endtask

  task automatic configure(logic [15:0] carriers);
    write_register(REG_CARRIER_EN, {16'h0, carriers});
    write_register(REG_DETECT, DETECT_FACTOR_UQ44);
    write_register(REG_WATCHDOG, WATCHDOG_CLOCKS);
    write_register(REG_ITER_MAX, ITERATION_MAX);
    write_register(REG_NORM, NORM_EIGHTHS);
    write_register(REG_CTRL, CTRL_ENABLE | CTRL_SCRUB);
  endtask

  // Writes a plan file into the shadow bank and requests the swap
  task automatic load_plan(string path);
    int          fd;
    int          count;
    logic [31:0] word;

    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "%s missing", path);
    if ($fscanf(fd, "%d", count) != 1) $fatal(1, "%s: bad count", path);
    for (int entry = 0; entry < count; entry++) begin
      for (int index = 0; index < PLAN_WORDS; index++) begin
        if ($fscanf(fd, "%h", word) != 1) $fatal(1, "%s: short entry %0d", path, entry);
        write_register(PLAN_SHADOW_BASE + 16'(entry * 16 + index * 4), word);
      end
    end
    $fclose(fd);
    write_register(REG_PLAN_COUNT, count);
    write_register(REG_PLAN_CTRL, PLAN_SWAP_REQUEST);
  endtask

  // Loads the scenario and starts the time base in the next clock
  task automatic start(string dir);
    channelizer.load(dir);
    sb.load({dir, "/expect.txt"}, channelizer.superframe_slots);
    if (rbd_model_ldpc_load_table({dir, "/bg2.csv"}) != 0) $fatal(1, "shift table not loaded");
    slot_clocks      = channelizer.slot_clocks;
    superframe_slots = channelizer.superframe_slots;
    @(posedge clk);
    time_run       <= 1'b1;
    samples_enable <= 1'b1;
    run_start = clock + 1;
    foreach (sb.expected[i]) begin
      sb.expected[i].end_clock = run_start +
          channelizer.sample_clock(sb.expected[i].carrier, longint'(sb.expected[i].end_sample));
    end
  endtask

  // Pops every status FIFO entry, word 3 last because its read pops
  task automatic drain_status_fifo();
    logic [        31:0] level;
    logic [REPORT_W-1:0] report;
    read_register(REG_STATUS_LEVEL, level);
    repeat (level) begin
      for (int index = 0; index < REPORT_WORDS; index++) begin
        read_register(REG_STATUS_DATA0 + 16'(index * 4), report[32*index+:32]);
      end
      sb.add_fifo(report);
    end
  endtask

  // Waits until every expected entry has its stream outcome
  task automatic wait_outcomes(longint limit_clocks);
    longint deadline = clock + limit_clocks;
    while (sb.stream_outcomes.num() < sb.expected.size() && clock < deadline) begin
      @(posedge clk);
    end
  endtask

  // Outcome of the reference model for expected entry `index`, from the
  // same samples the design receives. Entries of a carrier must be run in
  // start order, because each detected end bounds the next search.
  int last_end[16] = '{default: -1};

  function automatic int model_outcome(int index, int twin);
    expect_t entry = sb.expected[index];
    int window[MODEL_WINDOW];
    byte unsigned payload[MAX_PAYLOAD_BYTES];
    real metrics[MODEL_METRICS];
    int start = entry.nominal_sample - 2 * WINDOW_EARLY_SYMBOLS - MODEL_MARGIN;
    int count = 2 * (entry.burst_length + 2 * WINDOW_EARLY_SYMBOLS) + 2 * MODEL_MARGIN;
    int outcome;
    int iterations;
    real noise = 0.0;
    int idle = channelizer.slot_samples[entry.carrier];
    logic [23:0] sample;

    // Idle floor from the first slot, which carries no burst
    for (int n = 0; n < idle; n++) begin
      sample = channelizer.stream[entry.carrier][n];
      noise += real'($signed(sample[11:0])) ** 2 + real'($signed(sample[23:12])) ** 2;
    end
    noise = noise / idle;

    if (count > MODEL_WINDOW) count = MODEL_WINDOW;
    for (int n = 0; n < count; n++) begin
      window[n] = (start + n >= 0 && start + n < channelizer.stream_length[entry.carrier]) ?
          int'(channelizer.stream[entry.carrier][start+n]) : 0;
    end
    if (rbd_model_rx_burst(
            twin,
            window,
            count,
            entry.nominal_sample - start,
            last_end[entry.carrier] < 0 ? -1 : last_end[entry.carrier] - start,
            entry.data_symbols,
            entry.modulation,
            entry.rate_index,
            entry.payload_bytes,
            noise < 1.0 ? 1 : int'(noise),
            int'(DETECT_FACTOR_UQ44),
            int'(NORM_EIGHTHS),
            int'(ITERATION_MAX),
            payload,
            outcome,
            iterations,
            metrics
        ) != 0)
      $fatal(1, "model rejected terminal %0d", entry.terminal);
    if (outcome != MODEL_NO_BURST)
      last_end[entry.carrier] = entry.nominal_sample + int'(metrics[MODEL_TIMING]) +
          2 * entry.burst_length;
    return outcome;
  endfunction

  // Input stalls are legal only in reset and during the sweep
  bit allow_input_stall = 1'b0;

  function automatic void finish();
    if (switch_sink.errors != 0)
      sb.error($sformatf("%0d stream format errors", switch_sink.errors));
    if (!allow_input_stall && channelizer.stall_clocks != 0)
      sb.error($sformatf("input stalled for %0d clocks", channelizer.stall_clocks));
    $display("samples sent %0d, output packets %0d", channelizer.sent_samples,
             sb.stream_outcomes.num());
    sb.summary();
    if (sb.errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED with %0d errors", sb.errors);
  endfunction

endmodule
