// ============================================================================
// tb_report.sv : report unit against a transaction model
// ============================================================================

module tb_report;
  import rbd_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam int PORTS = NUM_METRIC_PORTS;
  localparam int CONTEXTS = 64;
  localparam int CARRIERS = 16;
  localparam int DEPTH = 64;
  localparam int STREAM_DEPTH = 16;
  localparam int METRIC_KINDS = 7;
  localparam int WATCHDOG_CLOCKS = 200000;
  localparam int SEED = 7;

  // A commit reaches its statistics counter within this many clocks
  localparam int STATS_LATENCY = 3;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic                                  commit_valid;
  logic                                  commit_ready;
  rbd_commit_t                           commit;
  logic                                  ctx_start_valid;
  rbd_ctx_start_t                        ctx_start;
  logic             [   PORTS-1:0]       metric_valid;
  logic             [   PORTS-1:0]       metric_ready;
  rbd_metric_t                           metric              [PORTS];
  logic                                  status_valid;
  logic                                  status_ready;
  rbd_status_beat_t                      status;
  logic                                  stream_full;
  logic             [CARRIERS-1:0][15:0] noise_ref;
  logic             [CARRIERS-1:0]       noise_ref_valid;
  logic                                  report_rd_valid;
  logic                                  report_rd_status;
  logic             [         6:0]       report_rd_index;
  logic                                  report_rd_rsp_valid;
  logic             [        31:0]       report_rd_rsp_data;
  logic             [         6:0]       status_level;
  logic                                  status_overflow;
  logic             [        31:0]       status_lost_count;
  logic             [        31:0]       stream_lost_count;

  rbd_report #(
      .STREAM_DEPTH(STREAM_DEPTH)
  ) u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .commit_valid       (commit_valid),
      .commit_ready       (commit_ready),
      .commit             (commit),
      .ctx_start_valid    (ctx_start_valid),
      .ctx_start          (ctx_start),
      .metric_valid       (metric_valid),
      .metric_ready       (metric_ready),
      .metric             (metric),
      .status_valid       (status_valid),
      .status_ready       (status_ready),
      .status             (status),
      .stream_full        (stream_full),
      .noise_ref          (noise_ref),
      .noise_ref_valid    (noise_ref_valid),
      .report_rd_valid    (report_rd_valid),
      .report_rd_status   (report_rd_status),
      .report_rd_index    (report_rd_index),
      .report_rd_rsp_valid(report_rd_rsp_valid),
      .report_rd_rsp_data (report_rd_rsp_data),
      .status_level       (status_level),
      .status_overflow    (status_overflow),
      .status_lost_count  (status_lost_count),
      .stream_lost_count  (stream_lost_count)
  );

  // ==========================================================================
  // Model state
  // ==========================================================================

  bit           model_active      [CONTEXTS];
  bit           model_noise_seen  [CONTEXTS];
  logic [  3:0] model_gen         [CONTEXTS];
  logic [ 15:0] model_metric      [CONTEXTS] [METRIC_KINDS];
  logic [  3:0] next_gen          [CONTEXTS];
  bit           committing        [CONTEXTS];

  logic [127:0] fifo_model        [       $];
  logic [ 73:0] stream_model      [       $];
  int           stats_model       [CARRIERS] [NUM_OUTCOMES];
  logic [ 15:0] noise_model       [CARRIERS];
  bit           noise_model_valid [CARRIERS];
  int           status_lost_model;
  int           stream_lost_model;
  int           overflow_pulses;
  int           decoded_in_stream;
  int           uncounted = 0;

  bit           pending_valid;
  logic [127:0] pending_record;
  logic [ 73:0] pending_status;
  bit           pending_decoded;

  bit           read_pending;
  bit           read_kind;
  bit           read_recent;
  int           read_carrier;
  int           read_outcome;
  int           stats_time        [CARRIERS] [           8];
  int           read_index_now;
  logic [ 31:0] read_expect;
  int           reads_checked;
  int           stream_checked;
  int           errors = 0;
  int           cycles = 0;

  // Phase controls
  bit           reset_traffic;
  int           stats_index = -1;
  bit           traffic_on;
  bit           reads_on;
  bit           stream_stalled;
  int           commit_percent;

  task automatic fail(string message);
    errors++;
    $display("ERROR %0t: %s", $time, message);
    if (errors > 10) $fatal(1, "too many errors");
  endtask

  int clocks_out_of_reset;

  function automatic void model_reset();
    clocks_out_of_reset = 0;
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      model_active[ctx]     = 1'b0;
      model_noise_seen[ctx] = 1'b0;
      committing[ctx]       = 1'b0;
    end
    for (int carrier = 0; carrier < CARRIERS; carrier++) begin
      noise_model[carrier]       = '0;
      noise_model_valid[carrier] = 1'b0;
      for (int outcome = 0; outcome < NUM_OUTCOMES; outcome++) stats_model[carrier][outcome] = 0;
    end
    fifo_model.delete();
    stream_model.delete();
    status_lost_model = 0;
    stream_lost_model = 0;
    overflow_pulses   = 0;
    decoded_in_stream = 0;
    pending_valid     = 1'b0;
    read_pending      = 1'b0;
  endfunction

  // Expected record and status word
  function automatic logic [127:0] make_record(rbd_commit_t value);
    logic [127:0] record = '0;
    logic [ 15:0] slips;
    logic [ 15:0] iterations;
    logic [ 15:0] metrics     [METRIC_KINDS];
    for (int kind = 0; kind < METRIC_KINDS; kind++) begin
      metrics[kind] = value.has_context ? model_metric[value.tag.ctx][kind] : '0;
    end
    slips = (metrics[MET_SLIPS] > 31) ? 16'd31 : metrics[MET_SLIPS];
    iterations = (metrics[MET_ITERATIONS] > 63) ? 16'd63 : metrics[MET_ITERATIONS];
    record[RW0_SLOT_LSB+:16] = value.desc.slot_index;
    record[RW0_TERMINAL_LSB+:16] = value.desc.terminal;
    record[32+RW1_CARRIER_LSB+:4] = value.desc.carrier;
    record[32+RW1_ENTRY_LSB+:9] = value.desc.entry;
    record[32+RW1_OUTCOME_LSB+:3] = value.outcome;
    record[32+RW1_REASON_LSB+:5] = value.reason;
    record[32+RW1_ITER_LSB+:6] = iterations[5:0];
    record[32+RW1_SLIPS_LSB+:5] = slips[4:0];
    if (value.reason == RSN_PLAN_ECC) begin
      record[64+RW2_UNKNOWN_LSB+:4] = value.plan_ecc.unknown;
      record[64+RW2_BANK_BIT]       = value.plan_ecc.bank;
    end else begin
      record[64+RW2_ESN0_LSB+:16]   = metrics[MET_ESN0];
      record[64+RW2_FREQ_LSB+:16]   = metrics[MET_FREQ];
      record[96+RW3_TIMING_LSB+:16] = metrics[MET_TIMING];
      record[96+RW3_POWER_LSB+:16]  = metrics[MET_POWER];
    end
    return record;
  endfunction

  function automatic logic [73:0] make_status(rbd_commit_t value, logic [127:0] record);
    logic [63:0] word = '0;
    word[SW_SLOT_LSB+:16]     = value.desc.slot_index;
    word[SW_TERMINAL_LSB+:16] = value.desc.terminal;
    word[SW_CARRIER_LSB+:4]   = value.desc.carrier;
    word[SW_OUTCOME_LSB+:3]   = value.outcome;
    word[SW_REASON_LSB+:5]    = value.reason;
    word[SW_ITER_LSB+:6]      = record[32+RW1_ITER_LSB+:6];
    word[SW_BYTES_LSB+:8]     = (value.outcome == OUT_DECODED) ? value.desc.payload_bytes : '0;
    if (value.reason == RSN_PLAN_ECC) word[SW_UNKNOWN_LSB+:4] = value.plan_ecc.unknown;
    return {value.tag, word};
  endfunction

  // ==========================================================================
  // Model, updated at each clock edge in the order the RTL sees events
  // ==========================================================================

  bit          pop_now;
  logic [73:0] popped;

  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
    end else begin
      // Read response due this clock
      if (read_pending) begin
        if (!report_rd_rsp_valid) fail("no read response");
        else if (report_rd_rsp_data !== read_expect &&
                 !(read_recent && report_rd_rsp_data === read_expect - 1)) begin
          fail($sformatf(
               "read %0d/%0d data %08x, expected %08x",
               read_kind,
               read_index_now,
               report_rd_rsp_data,
               read_expect
               ));
        end
        reads_checked++;
        read_pending = 1'b0;
      end

      // Read issued this clock, against the state before this clock's write
      pop_now = 1'b0;
      if (report_rd_valid) begin
        read_pending   = 1'b1;
        read_kind      = report_rd_status;
        read_index_now = report_rd_index;
        if (report_rd_status) begin
          read_expect = (fifo_model.size() == 0) ? '0 : fifo_model[0][32*report_rd_index[1:0]+:32];
          pop_now     = report_rd_index[1:0] == 2'd3 && fifo_model.size() != 0;
        end else begin
          read_carrier = int'(report_rd_index[6:3]);
          read_outcome = int'(report_rd_index[2:0]);
          read_expect = (read_outcome < NUM_OUTCOMES) ? stats_model[read_carrier][read_outcome] : 0;
          read_recent = cycles - stats_time[read_carrier][read_outcome] < STATS_LATENCY;
        end
      end

      // Record written this clock
      if (pending_valid) begin
        if (fifo_model.size() != DEPTH || pop_now) begin
          fifo_model.push_back(pending_record);
        end else begin
          status_lost_model++;
        end
        if (pending_decoded ? stream_model.size() < STREAM_DEPTH :
                              stream_model.size() < STREAM_DEPTH - 1) begin
          stream_model.push_back(pending_status);
          if (pending_decoded) decoded_in_stream++;
        end else begin
          stream_lost_model++;
          if (pending_decoded) fail("decoded status word dropped");
        end
        pending_valid = 1'b0;
      end
      if (pop_now) void'(fifo_model.pop_front());

      // Stream pop
      if (status_valid && status_ready) begin
        if (stream_model.size() == 0) begin
          fail("status word with none expected");
        end else begin
          popped = stream_model.pop_front();
          if (status !== popped) begin
            fail($sformatf("status %019x, expected %019x", status, popped));
          end
          if (popped[SW_OUTCOME_LSB+:3] == OUT_DECODED) decoded_in_stream--;
          stream_checked++;
        end
      end

      // Metrics, before a commit of the same clock
      for (int port = 0; port < PORTS; port++) begin
        if (metric_valid[port] && metric_ready[port] && int'(metric[port].kind) < METRIC_KINDS &&
            model_active[metric[port].tag.ctx] &&
            model_gen[metric[port].tag.ctx] == metric[port].tag.gen) begin
          model_metric[metric[port].tag.ctx][metric[port].kind] = metric[port].value;
          if (metric[port].kind == MET_NOISE) model_noise_seen[metric[port].tag.ctx] = 1'b1;
        end
      end

      // Commit, never held back after the first clock out of reset
      clocks_out_of_reset++;
      if (commit_valid && !commit_ready && clocks_out_of_reset > 1) fail("commit not accepted");
      if (commit_valid && commit_ready) begin
        pending_valid   = 1'b1;
        pending_record  = make_record(commit);
        pending_status  = make_status(commit, pending_record);
        pending_decoded = commit.outcome == OUT_DECODED;
        // An entry whose carrier word is unknown has no counter
        if (commit.reason == RSN_PLAN_ECC && commit.plan_ecc.unknown[0]) begin
          uncounted++;
        end else begin
          if (stats_model[commit.desc.carrier][commit.outcome] != -1) begin
            stats_model[commit.desc.carrier][commit.outcome]++;
          end
          stats_time[commit.desc.carrier][commit.outcome] = cycles;
        end
        if (commit.has_context) begin
          if (pending_decoded && model_noise_seen[commit.tag.ctx]) begin
            noise_model[commit.desc.carrier]       = model_metric[commit.tag.ctx][MET_NOISE];
            noise_model_valid[commit.desc.carrier] = 1'b1;
          end
          model_active[commit.tag.ctx] = 1'b0;
          committing[commit.tag.ctx]   = 1'b0;
        end
      end

      // Allocation
      if (ctx_start_valid) begin
        model_active[ctx_start.tag.ctx]     = 1'b1;
        model_noise_seen[ctx_start.tag.ctx] = 1'b0;
        model_gen[ctx_start.tag.ctx]        = ctx_start.tag.gen;
        for (int kind = 0; kind < METRIC_KINDS; kind++) model_metric[ctx_start.tag.ctx][kind] = '0;
      end

      if (status_overflow) overflow_pulses++;
    end
  end

  // ==========================================================================
  // Stimulus, driven on the falling edge
  // ==========================================================================

  int          read_word;
  int          ctx_pick;
  rbd_commit_t next_commit;

  function automatic int pick_context(bit want_active);
    int start = $urandom_range(0, CONTEXTS - 1);
    for (int step = 0; step < CONTEXTS; step++) begin
      int ctx = (start + step) % CONTEXTS;
      if (model_active[ctx] == want_active && !committing[ctx]) return ctx;
    end
    return -1;
  endfunction

  always @(negedge clk) begin
    if (!rst_n) begin
      commit_valid     <= 1'b0;
      commit           <= '0;
      ctx_start_valid  <= 1'b0;
      ctx_start        <= '0;
      metric_valid     <= '0;
      report_rd_valid  <= 1'b0;
      report_rd_status <= 1'b0;
      report_rd_index  <= '0;
      status_ready     <= 1'b0;
      read_word = 0;

      // A commit and a pop read are offered in the first clock after reset
      if (reset_traffic) begin
        next_commit              = '0;
        next_commit.outcome      = OUT_LATE;
        next_commit.reason       = RSN_SF_ENDED;
        next_commit.desc.carrier = 4'd5;
        commit_valid     <= 1'b1;
        commit           <= next_commit;
        report_rd_valid  <= 1'b1;
        report_rd_status <= 1'b1;
        report_rd_index  <= 7'd3;
      end
    end else begin
      // Allocation
      ctx_start_valid <= 1'b0;
      if (traffic_on && $urandom_range(0, 3) == 0) begin
        ctx_pick = pick_context(1'b0);
        if (ctx_pick >= 0) begin
          next_gen[ctx_pick]++;
          ctx_start_valid   <= 1'b1;
          ctx_start.tag.ctx <= 6'(ctx_pick);
          ctx_start.tag.gen <= next_gen[ctx_pick];
          ctx_start.desc    <= '0;
        end
      end

      // Metrics, some stale or for free contexts
      for (int port = 0; port < PORTS; port++) begin
        if (!metric_valid[port] || metric_ready[port]) begin
          metric_valid[port] <= 1'b0;
          if (traffic_on && $urandom_range(0, 2) == 0) begin
            ctx_pick = pick_context($urandom_range(0, 9) != 0);
            if (ctx_pick >= 0) begin
              metric_valid[port] <= 1'b1;
              metric[port].tag.ctx <= 6'(ctx_pick);
              metric[port].tag.gen <= ($urandom_range(
                  0, 9
              ) == 0) ? 4'(next_gen[ctx_pick] + 1) : next_gen[ctx_pick];
              metric[port].kind <= rbd_metric_e'($urandom_range(0, 7));
              metric[port].value <= ($urandom_range(
                  0, 3
              ) == 0) ? 16'($urandom_range(
                  0, 70
              )) : 16'($urandom);
            end
          end
        end
      end

      // Commits with and without a context. As with the framer, only one
      // decoded word is in flight at a time.
      if (!commit_valid || commit_ready) begin
        commit_valid <= 1'b0;
        if (traffic_on && $urandom_range(0, 99) < commit_percent) begin
          next_commit                    = '0;
          next_commit.outcome            = rbd_outcome_e'($urandom_range(0, 5));
          next_commit.reason             = rbd_reason_e'($urandom_range(0, 21));
          next_commit.desc.carrier       = 4'($urandom);
          next_commit.desc.entry         = 9'($urandom);
          next_commit.desc.slot_index    = 16'($urandom);
          next_commit.desc.terminal      = 16'($urandom);
          next_commit.desc.payload_bytes = 8'($urandom_range(32, 192));
          next_commit.plan_ecc           = 5'($urandom);
          ctx_pick                       = pick_context(1'b1);
          if (next_commit.outcome == OUT_DECODED &&
              (decoded_in_stream != 0 || pending_valid || ctx_pick < 0)) begin
            next_commit.outcome = OUT_CRC_FAIL;
          end
          if (ctx_pick >= 0 && $urandom_range(0, 4) != 0) begin
            next_commit.has_context = 1'b1;
            next_commit.tag.ctx     = 6'(ctx_pick);
            next_commit.tag.gen     = next_gen[ctx_pick];
            committing[ctx_pick]    = 1'b1;
          end else if (next_commit.outcome == OUT_DECODED) begin
            next_commit.outcome = OUT_LATE;
          end
          commit_valid <= 1'b1;
          commit       <= next_commit;
        end
      end

      // Software reads words 0 to 3 in turn, with some statistics reads
      report_rd_valid <= 1'b0;
      if (stats_index >= 0 && !report_rd_valid && !read_pending) begin
        if (stats_index < CARRIERS * 8) begin
          report_rd_valid  <= 1'b1;
          report_rd_status <= 1'b0;
          report_rd_index  <= 7'(stats_index);
        end
        stats_index++;
      end else if (reads_on && !report_rd_valid && !read_pending && $urandom_range(0, 3) == 0) begin
        report_rd_valid <= 1'b1;
        if ($urandom_range(0, 7) == 0) begin
          report_rd_status <= 1'b0;
          report_rd_index  <= 7'($urandom);
        end else begin
          report_rd_status <= 1'b1;
          report_rd_index  <= 7'(read_word);
          read_word = (read_word + 1) % 4;
        end
      end

      status_ready <= !stream_stalled && $urandom_range(0, 3) != 0;
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================

  always @(posedge clk) begin
    cycles++;
    if (cycles > WATCHDOG_CLOCKS) $fatal(1, "watchdog");
  end

  task automatic drain();
    traffic_on     = 1'b0;
    reads_on       = 1'b1;
    stream_stalled = 1'b0;
    repeat (20) @(posedge clk);
    while (fifo_model.size() != 0 || stream_model.size() != 0 || read_pending) @(posedge clk);
    repeat (5) @(posedge clk);
  endtask

  task automatic check_counters();
    if (status_lost_count != 32'(status_lost_model)) begin
      fail($sformatf("status lost %0d, expected %0d", status_lost_count, status_lost_model));
    end
    if (stream_lost_count != 32'(stream_lost_model)) begin
      fail($sformatf("stream lost %0d, expected %0d", stream_lost_count, stream_lost_model));
    end
    if (overflow_pulses != status_lost_model) fail("overflow pulses do not match the losses");
    for (int carrier = 0; carrier < CARRIERS; carrier++) begin
      if (noise_ref_valid[carrier] != noise_model_valid[carrier] ||
          (noise_model_valid[carrier] && noise_ref[carrier] != noise_model[carrier])) begin
        fail($sformatf(
             "carrier %0d noise reference %04x/%0d, expected %04x/%0d",
             carrier,
             noise_ref[carrier],
             noise_ref_valid[carrier],
             noise_model[carrier],
             noise_model_valid[carrier]
             ));
      end
    end
  endtask

  // Every statistics counter through the read port
  // Traffic pauses so that no count is in flight while the counters are set
  task automatic preload_stats(logic [31:0] value);
    traffic_on = 1'b0;
    repeat (10) @(posedge clk);
    @(negedge clk);
    for (int carrier = 0; carrier < CARRIERS; carrier++) begin
      for (int outcome = 0; outcome < NUM_OUTCOMES; outcome++) begin
        u_dut.stats[carrier][outcome] = value;
        stats_model[carrier][outcome] = int'(value);
      end
    end
    traffic_on = 1'b1;
  endtask

  function automatic int saturated_counters();
    int total = 0;
    for (int carrier = 0; carrier < CARRIERS; carrier++) begin
      for (int outcome = 0; outcome < NUM_OUTCOMES; outcome++) begin
        if (stats_model[carrier][outcome] == -1) total++;
      end
    end
    return total;
  endfunction

  task automatic check_stats();
    reads_on = 1'b0;
    repeat (3) @(posedge clk);
    stats_index = 0;
    while (stats_index <= CARRIERS * 8 || read_pending) @(posedge clk);
    stats_index = -1;
  endtask

  initial begin
    process::self().srandom(SEED);
    traffic_on     = 1'b1;
    reads_on       = 1'b1;
    stream_stalled = 1'b0;
    commit_percent = 4;
    model_reset();
    for (int ctx = 0; ctx < CONTEXTS; ctx++) next_gen[ctx] = '0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Reset in the middle of traffic
    repeat (700) @(posedge clk);
    @(negedge clk);
    rst_n         = 1'b0;
    reset_traffic = 1'b1;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    reset_traffic = 1'b0;

    // Counters start a few counts short of saturation
    preload_stats(32'hFFFF_FFF9);

    // Normal traffic
    repeat (3000) @(posedge clk);

    // Software stops reading until the status FIFO overflows
    reads_on       = 1'b0;
    commit_percent = 60;
    repeat (800) @(posedge clk);
    reads_on       = 1'b1;
    commit_percent = 4;
    repeat (3000) @(posedge clk);

    // Output stalls until the stream queue fills
    stream_stalled = 1'b1;
    commit_percent = 30;
    repeat (300) @(posedge clk);
    if (!stream_full) fail("stream_full not raised with the output stalled");
    stream_stalled = 1'b0;
    commit_percent = 4;
    repeat (1000) @(posedge clk);

    drain();
    check_stats();
    repeat (5) @(posedge clk);
    check_counters();

    $display("reads %0d, status words %0d, status lost %0d, stream lost %0d", reads_checked,
             stream_checked, status_lost_model, stream_lost_model);
    if (status_lost_model == 0 || stream_lost_model == 0) fail("overflow was not exercised");
    $display("%0d plan ECC reports with an unknown carrier", uncounted);
    if (uncounted == 0) fail("no plan ECC report with an unknown carrier");
    if (saturated_counters() == 0) fail("no statistics counter saturated");
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
