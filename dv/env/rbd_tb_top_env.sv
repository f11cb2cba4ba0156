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

  // Stack limit, and the coverage file of a run that a check ends
  import "DPI-C" function void rbd_tb_process_setup();

  initial rbd_tb_process_setup();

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

  // The channelizer offers the sample of slot phase p one clock after the
  // time base shows p, so the slot count reaches the DUT through the same
  // delay. Without it the last sample of a slot, carrier 15 at 3 Msym/s,
  // arrives with the next slot's count and is taken as that slot's first.
  logic [31:0] dut_slot_count = 32'd0;
  logic        dut_sf_pulse = 1'b0;

  always @(posedge clk) begin
    dut_slot_count <= slot_count;
    dut_sf_pulse   <= sf_pulse;
  end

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
      .sf_pulse     (dut_sf_pulse),
      .slot_count   (dut_slot_count),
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
  // Stage probe
  // ==========================================================================

  // The probe reads rbd_top's internal streams by name, so a rename there
  // breaks every top-level build until it is followed here.
  rbd_tb_probe probe (
      .clk            (clk),
      .rst_n          (rst_n),
      .clock          (clock),
      .ctx_start_valid(dut.ctx_start_valid),
      .ctx_start      (dut.ctx_start),
      .hit_valid      (dut.hit_valid),
      .hit_ready      (dut.hit_ready),
      .hit            (dut.hit),
      .est_valid      (dut.est_valid),
      .est_ready      (dut.est_ready),
      .est            (dut.est),
      .symbuf_wr_valid(dut.symbuf_wr_valid),
      .symbuf_wr_ready(dut.symbuf_wr_ready),
      .symbuf_wr      (dut.symbuf_wr),
      .sym_valid      (dut.sym_valid),
      .sym_ready      (dut.sym_ready),
      .sym            (dut.sym),
      .llr_valid      (dut.llr_valid),
      .llr_ready      (dut.llr_ready),
      .llr            (dut.llr)
  );

  // ==========================================================================
  // Stage records
  // ==========================================================================

  // Each burst's records at the probe points, compared with the fixed twin
  // whenever model_run runs it. A differing stage in exact_stages fails the
  // test and every other difference is only reported. +EXACT_STAGES=<hex>
  // overrides the test's mask, and +STAGE_DUMP=<file> writes the design's
  // records of every compared burst.
  stage_log stages = new();
  int       exact_stages = STAGES_NONE;
  bit       stage_exempt[int];
  int       stage_override = -1;
  int       stage_dump = 0;
  int       terminal_of_tag[int];
  bit       stages_compared[int];

  initial begin
    int    mask;
    string path;
    if ($value$plusargs("EXACT_STAGES=%h", mask)) stage_override = mask;
    if ($value$plusargs("STAGE_DUMP=%s", path)) begin
      stage_dump = $fopen(path, "w");
      if (stage_dump == 0) $fatal(1, "stage dump %s not opened", path);
    end
  end

  function automatic int stage_mask();
    return stage_override >= 0 ? stage_override : exact_stages;
  endfunction

  // A burst that the test ends on purpose in a way the model does not
  // follow (an input gap, an injected error, a ring overrun) is compared and
  // reported, and its differences fail nothing.
  function automatic void exempt_stages(int terminal);
    stage_exempt[terminal] = 1'b1;
  endfunction

  function automatic int tag_terminal(rbd_tag_t tag);
    return terminal_of_tag.exists(int'(tag)) ? terminal_of_tag[int'(tag)] : -1;
  endfunction

  always @(posedge clk) begin
    stage_record_t record;
    if (rst_n) begin
      if (dut.ctx_start_valid) begin
        terminal_of_tag[int'(dut.ctx_start.tag)] = int'(dut.ctx_start.desc.terminal);
        stages.open(int'(dut.ctx_start.desc.terminal));
      end

      // Detector hit
      if (dut.hit_valid && dut.hit_ready) begin
        record    = '0;
        record[0] = 32'(dut.hit.hypothesis);
        record[1] = 32'(dut.hit.phasor_re);
        record[2] = 32'(dut.hit.phasor_im);
        record[3] = 32'(dut.hit.power);
        record[4] = 32'(dut.hit.noise);
        stages.add(int'(dut.hit.desc.terminal), STAGE_DETECT, record);
      end

      // Estimate, positions from the nominal start
      if (dut.est_valid && dut.est_ready) begin
        record    = '0;
        record[0] = dut.est.start_sample - dut.est.desc.nominal_start;
        record[1] = 32'(dut.est.start_frac);
        record[2] = 32'(dut.est.freq);
        record[3] = 32'(dut.est.phase);
        record[4] = dut.est.end_sample - dut.est.desc.nominal_start;
        stages.add(int'(dut.est.desc.terminal), STAGE_ESTIMATE, record);
      end

      // Timing engine writes
      if (dut.symbuf_wr_valid && dut.symbuf_wr_ready) begin
        record    = '0;
        record[0] = 32'(dut.symbuf_wr.index);
        record[1] = 32'(dut.symbuf_wr.data);
        stages.add(tag_terminal(dut.symbuf_wr.tag), STAGE_WRITTEN, record);
      end

      // Tracker output
      if (dut.sym_valid && dut.sym_ready) begin
        record    = '0;
        record[0] = 32'(dut.sym.kind);
        record[1] = 32'({dut.sym.q, dut.sym.i});
        record[2] = 32'(dut.sym.last);
        stages.add(tag_terminal(dut.sym.tag), STAGE_EMITTED, record);
      end

      // Demapper output
      if (dut.llr_valid && dut.llr_ready) begin
        record    = '0;
        record[0] = 32'(dut.llr.llr);
        record[1] = 32'(dut.llr.last);
        stages.add(tag_terminal(dut.llr.tag), STAGE_LLR, record);
      end

      // Slip count, from whichever unit reports it
      for (int port = 0; port < $size(dut.metric_valid); port++) begin
        if (dut.metric_valid[port] && dut.metric_ready[port] && dut.metric[port].kind == MET_SLIPS)
        begin
          record    = '0;
          record[0] = 32'(dut.metric[port].value);
          stages.add(tag_terminal(dut.metric[port].tag), STAGE_SLIPS, record);
        end
      end
    end
  end

  function automatic int qm_of(int modulation);
    return modulation == 0 ? 2 : modulation == 1 ? 3 : 4;
  endfunction

  // Stages of one entry against the model run just made
  function automatic void compare_stages(int index, int window_start);
    expect_t entry = sb.expected[index];
    int      differing;
    int      enforced;
    int      mask = stage_exempt.exists(entry.terminal) ? STAGES_NONE : stage_mask();
    differing = stages.compare(entry.terminal, window_start - entry.nominal_sample,
                               qm_of(entry.modulation), "stages", mask);
    stages_compared[index] = 1'b1;
    if (stage_dump != 0)
      stages.dump(stage_dump, entry.terminal, window_start - entry.nominal_sample);
    enforced = differing & mask;
    if (differing != 0 && mask == STAGES_NONE && stage_exempt.exists(entry.terminal))
      $display("stages: terminal %0d exempt, differences %h not enforced", entry.terminal,
               differing);
    if (enforced != 0)
      sb.entry_error(index, $sformatf("stages %h differ from the fixed twin", enforced));
  endfunction

  // ==========================================================================
  // Scoreboard feed
  // ==========================================================================

  scoreboard sb = new("scoreboard");

  // A test that must match some status words by other means than their
  // terminal sets own_packets and takes every packet from test_packets
  bit      own_packets = 1'b0;
  packet_t test_packets[$];

  always @(posedge clk) begin
    while (switch_sink.packets.size() != 0) begin
      if (own_packets) test_packets.push_back(switch_sink.packets.pop_front());
      else sb.add_packet(switch_sink.packets.pop_front());
    end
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

  // The status FIFO service runs beside the test's own accesses, so every
  // register task holds the bus for one transfer.
  semaphore apb_lock = new(1);

  task automatic write_register(logic [15:0] address, logic [31:0] data);
    logic error;
    apb_lock.get();
    apb.write(address, data, error);
    apb_lock.put();
    if (error) sb.error($sformatf("pslverr on write to %h", address));
  endtask

  task automatic read_register(logic [15:0] address, output logic [31:0] data);
    logic error;
    apb_lock.get();
    apb.read(address, data, error);
    apb_lock.put();
    if (error) sb.error($sformatf("pslverr on read of %h", address));
  endtask

  // Every other register keeps its reset value. A test that needs another
  // detection factor or normalization sets detect_factor or norm_eighths
  // before this call, and the model follows it.
  logic [31:0] detect_factor = DETECT_FACTOR_UQ44;
  logic [31:0] norm_eighths = NORM_EIGHTHS;

  task automatic configure(logic [15:0] carriers);
    write_register(REG_CARRIER_EN, {16'h0, carriers});
    if (detect_factor != DETECT_FACTOR_UQ44) write_register(REG_DETECT, detect_factor);
    if (norm_eighths != NORM_EIGHTHS) write_register(REG_NORM, norm_eighths);
    write_register(REG_CTRL, CTRL_ENABLE | CTRL_SCRUB);
  endtask

  // Amplitude of each terminal's plan entry, for the power report
  real plan_amplitude[int];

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
        if (index == PLAN_AMPLITUDE_WORD)
          plan_amplitude[int'(word[15:0])] = real'(word[31:16]) / PLAN_AMPLITUDE_SCALE;
      end
    end
    $fclose(fd);
    write_register(REG_PLAN_COUNT, count);
    write_register(REG_PLAN_CTRL, PLAN_SWAP_REQUEST);
  endtask

  // Loads the scenario and starts the time base in the next clock
  task automatic start(string dir);
    run_first_entry = sb.expected.size();
    window_floor.delete();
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

  // Drains the status FIFO every STATUS_POLL_CLOCKS until stopped, for runs
  // with more outcomes than the FIFO holds
  localparam int STATUS_POLL_CLOCKS = 256;
  bit status_service = 1'b0;
  bit status_service_busy = 1'b0;

  task automatic start_status_service();
    status_service      = 1'b1;
    status_service_busy = 1'b1;
    fork
      begin
        while (status_service) begin
          drain_status_fifo();
          repeat (STATUS_POLL_CLOCKS) @(posedge clk);
        end
        status_service_busy = 1'b0;
      end
    join_none
  endtask

  task automatic stop_status_service();
    status_service = 1'b0;
    while (status_service_busy) @(posedge clk);
    drain_status_fifo();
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
  // start order, because each detected end bounds the next search and each
  // decoded burst's noise estimate can raise the next noise reference.
  int last_end[16] = '{default: -1};
  int last_noise[16] = '{default: 0};
  bit model_reject_fatal = 1'b1;

  // Detection floor of every window, from the fixed twin's floor model over
  // the carrier's whole stream and the windows that got a context in this
  // run, computed once a carrier
  int run_first_entry = 0;
  int window_floor[int];
  int floor_stream[FLOOR_SAMPLES];
  int floor_nominal[FLOOR_WINDOWS];
  int floor_length[FLOOR_WINDOWS];
  int floor_result[FLOOR_WINDOWS];

  function automatic void compute_floors(int carrier);
    int order[$];
    int windows = 0;
    int count = channelizer.stream_length[carrier];
    if (count > FLOOR_SAMPLES) begin
      $display("stages: carrier %0d stream longer than the floor model takes, floor not modelled",
               carrier);
      count = FLOOR_SAMPLES;
    end
    for (int n = 0; n < count; n++) floor_stream[n] = int'(channelizer.stream[carrier][n]);
    carrier_order(carrier, order, run_first_entry);
    foreach (order[n]) begin
      if (!stages.bursts.exists(sb.expected[order[n]].terminal) || windows == FLOOR_WINDOWS) continue;
      floor_nominal[windows] = sb.expected[order[n]].nominal_sample;
      floor_length[windows]  = sb.expected[order[n]].burst_length;
      windows++;
    end
    if (windows > FLOOR_WINDOWS ||
        rbd_fe_noise_floor(floor_stream, count, floor_nominal, floor_length, windows, NOISE_SHIFT,
                           floor_result) != 0) begin
      $display("stages: floor model rejected carrier %0d, floor not modelled", carrier);
      foreach (order[n]) window_floor[order[n]] = -1;
      return;
    end
    windows = 0;
    foreach (order[n]) begin
      if (!stages.bursts.exists(sb.expected[order[n]].terminal)) window_floor[order[n]] = -1;
      else window_floor[order[n]] = floor_result[windows++];
    end
  endfunction

  function automatic int floor_of(int index);
    if (!window_floor.exists(index)) compute_floors(sb.expected[index].carrier);
    return window_floor.exists(index) ? window_floor[index] : -1;
  endfunction

  function automatic model_t model_run(int index, int twin);
    expect_t entry = sb.expected[index];
    int window[MODEL_WINDOW];
    byte unsigned payload[MAX_PAYLOAD_BYTES];
    real metrics[MODEL_METRICS];
    int start = entry.nominal_sample - 2 * WINDOW_EARLY_SYMBOLS - MODEL_MARGIN;
    int count = 2 * (entry.burst_length + 2 * WINDOW_EARLY_SYMBOLS) + 2 * MODEL_MARGIN;
    model_t result;
    real noise = 0.0;
    int idle = channelizer.slot_samples[entry.carrier];
    logic [23:0] sample;

    // Idle floor from the first slot, which carries no burst
    for (int n = 0; n < idle; n++) begin
      sample = channelizer.stream[entry.carrier][n];
      noise += real'($signed(sample[11:0])) ** 2 + real'($signed(sample[23:12])) ** 2;
    end
    noise = noise / idle;
    if (last_noise[entry.carrier] > noise) noise = last_noise[entry.carrier];

    if (count > MODEL_WINDOW) count = MODEL_WINDOW;
    rbd_model_set_burst_config(
        plan_amplitude.exists(entry.terminal) ? int'(plan_amplitude[entry.terminal] * PLAN_AMPLITUDE_SCALE) :
        4096, LOOP_KP_SHIFT, LOOP_KI_SHIFT, floor_of(index));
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
            int'(detect_factor),
            int'(norm_eighths),
            int'(ITERATION_MAX),
            payload,
            result.outcome,
            result.iterations,
            metrics
        ) != 0) begin
      if (model_reject_fatal) $fatal(1, "model rejected terminal %0d", entry.terminal);
      stages.rejected++;
      result.outcome = -1;
      return result;
    end
    if (twin == MODEL_FIXED) compare_stages(index, start);
    if (result.outcome != MODEL_NO_BURST)
      last_end[entry.carrier] = entry.nominal_sample + int'(metrics[MODEL_TIMING]) +
          2 * entry.burst_length;
    if (result.outcome == MODEL_DECODED) last_noise[entry.carrier] = int'(metrics[MODEL_NOISE]);
    result.freq        = metrics[MODEL_FREQ];
    result.timing      = metrics[MODEL_TIMING];
    result.esn0_db     = metrics[MODEL_ESN0];
    result.power_known = plan_amplitude.exists(entry.terminal) && metrics[MODEL_AMPLITUDE] > 0.0 &&
        plan_amplitude[entry.terminal] > 0.0;
    result.power_db    = result.power_known ?
        20.0 * $log10(metrics[MODEL_AMPLITUDE] / plan_amplitude[entry.terminal]) : 0.0;
    return result;
  endfunction

  function automatic int model_outcome(int index, int twin);
    model_t result = model_run(index, twin);
    return result.outcome;
  endfunction

  // Runs the model over every entry, each carrier in start order, and checks
  // outcome, reason and report fields against it
  function automatic void carrier_order(int carrier, ref int order[$], input int first = 0);
    order.delete();
    foreach (sb.expected[i]) begin
      if (sb.expected[i].carrier == carrier && i >= first) order.push_back(i);
    end
    for (int n = 1; n < order.size(); n++) begin
      for (int m = n; m > 0 && sb.expected[order[m-1]].nominal_sample >
                               sb.expected[order[m]].nominal_sample; m--) begin
        int swap = order[m];
        order[m]   = order[m-1];
        order[m-1] = swap;
      end
    end
  endfunction

  // Entries from `first` on only, for a test that runs a second scenario
  // after a reset
  function automatic void check_against_model(int twin = MODEL_FIXED, int first = 0);
    int order[$];
    foreach (last_end[c]) last_end[c] = -1;
    foreach (last_noise[c]) last_noise[c] = 0;
    for (int carrier = 0; carrier < 16; carrier++) begin
      carrier_order(carrier, order, first);
      foreach (order[n]) sb.check_model(order[n], model_run(order[n], twin));
    end
    sb.check_model_allowance();
  endfunction

  // Stage comparison of a test that never ran the model, over the bursts
  // whose descriptors reached the estimator. Entries the design refused
  // can hold fields the model does not take, so they are left out.
  function automatic void compare_unchecked_stages();
    int     order[$];
    model_t result;
    if (stages_compared.num() != 0) return;
    foreach (last_end[c]) last_end[c] = -1;
    foreach (last_noise[c]) last_noise[c] = 0;
    model_reject_fatal = 1'b0;
    for (int carrier = 0; carrier < 16; carrier++) begin
      carrier_order(carrier, order);
      foreach (order[n]) begin
        if (stages.reached_estimate(sb.expected[order[n]].terminal))
          result = model_run(order[n], MODEL_FIXED);
      end
    end
    model_reject_fatal = 1'b1;
  endfunction

  // ==========================================================================
  // Job queue depth
  // ==========================================================================

  // Jobs held between acceptance and dispatch, seen at the queue's ports. A
  // kill or a queue claim removes a held job, which the queue then skips.
  bit          queued_jobs[int];
  int          deepest_job_queue = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      queued_jobs.delete();
    end else begin
      if (dut.u_job_queue.job_valid && dut.u_job_queue.job_ready)
        queued_jobs[int'(dut.u_job_queue.job.tag)] = 1'b1;
      if (dut.u_job_queue.dispatch_valid && dut.u_job_queue.dispatch_ready)
        queued_jobs.delete(int'(dut.u_job_queue.dispatch.job.tag));
      if (dut.u_job_queue.claim_valid && dut.u_job_queue.claim_ready)
        queued_jobs.delete(int'(dut.u_job_queue.claim.tag));
      if (dut.u_job_queue.kill_valid) queued_jobs.delete(int'(dut.u_job_queue.kill.tag));
      if (queued_jobs.num() > deepest_job_queue) deepest_job_queue = queued_jobs.num();
    end
  end

  // ==========================================================================
  // Beats of contexts in flight
  // ==========================================================================

  // A context is in flight from its start broadcast to its commit. Beats
  // that were already inside a unit's pipeline at the kill may still reach
  // the next unit, so a beat of the context that ended last on that number
  // is let through for DRAIN_CLOCKS after the commit, and every other beat is
  // stray.
  localparam int DRAIN_CLOCKS = 64;
  localparam int CONTEXTS = 2 ** CTX_W;

  bit               context_live        [CONTEXTS];
  logic [GEN_W-1:0] context_gen         [CONTEXTS];
  bit               context_ended       [CONTEXTS];
  logic [GEN_W-1:0] context_ended_gen   [CONTEXTS];
  longint           context_ended_clock [CONTEXTS];
  int               stray_beats = 0;
  int               drained_beats = 0;
  longint           longest_drain = 0;

  function automatic void check_beat(string stream, rbd_tag_t tag);
    int ctx = int'(tag.ctx);
    if (context_live[ctx] && context_gen[ctx] == tag.gen) return;
    if (context_ended[ctx] && context_ended_gen[ctx] == tag.gen &&
        clock - context_ended_clock[ctx] <= DRAIN_CLOCKS) begin
      drained_beats++;
      if (clock - context_ended_clock[ctx] > longest_drain)
        longest_drain = clock - context_ended_clock[ctx];
      return;
    end
    stray_beats++;
    sb.error($sformatf("%s beat of context %0d generation %0d, which is not in flight", stream,
                       tag.ctx, tag.gen));
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (context_live[c]) begin
        context_live[c]  = 1'b0;
        context_ended[c] = 1'b0;
      end
    end else begin
      // Beats into the dematcher and the decoder
      if (dut.llr_valid && dut.llr_ready) check_beat("LLR", dut.llr.tag);
      if (dut.dispatch_valid && dut.dispatch_ready) check_beat("dispatch", dut.dispatch.job.tag);
      if (dut.load_rsp_valid) check_beat("LLR load", dut.load_rsp.tag);

      // Commits end a context, starts open one
      if (dut.commit_valid && dut.commit_ready && dut.commit.has_context) begin
        context_live[dut.commit.tag.ctx]        = 1'b0;
        context_ended[dut.commit.tag.ctx]       = 1'b1;
        context_ended_gen[dut.commit.tag.ctx]   = dut.commit.tag.gen;
        context_ended_clock[dut.commit.tag.ctx] = clock;
      end
      if (dut.ctx_start_valid) begin
        context_live[dut.ctx_start.tag.ctx] = 1'b1;
        context_gen[dut.ctx_start.tag.ctx]  = dut.ctx_start.tag.gen;
      end
    end
  end

  // Input stalls are legal only in reset and during the sweep
  bit allow_input_stall = 1'b0;

  function automatic void finish();
    if (switch_sink.errors != 0)
      sb.error($sformatf("%0d stream format errors", switch_sink.errors));
    if (!allow_input_stall && channelizer.stall_clocks != 0)
      sb.error($sformatf("input stalled for %0d clocks", channelizer.stall_clocks));
    $display("samples sent %0d, output packets %0d", channelizer.sent_samples,
             sb.stream_outcomes.num());
    $display("deepest job queue %0d jobs, deepest input queue %0d samples", deepest_job_queue,
             channelizer.deepest_queue);
    $display("stray beats %0d, beats drained after their commit %0d, the last %0d clocks after it",
             stray_beats, drained_beats, longest_drain);
    compare_unchecked_stages();
    stages.summary("stages", stage_mask());
    sb.summary();
    if (sb.errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED with %0d errors", sb.errors);
  endfunction

endmodule
