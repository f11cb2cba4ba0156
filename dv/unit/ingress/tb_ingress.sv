// ============================================================================
// tb_ingress.sv : ingress grouping, counters, stall and noise floor
// ============================================================================

module tb_ingress;
  import rbd_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam int CARRIERS = 16;
  localparam int DISABLED_CARRIER = 9;
  localparam int NOISE_CARRIER = 3;
  localparam int WINDOW_CARRIER = 4;
  localparam int STALL_TIMEOUT = 100;
  localparam int SEGMENTS = 40;
  localparam int SEGMENT_SAMPLES = 300;
  localparam int SWEEP_CLOCKS = 50;
  localparam int WATCHDOG_CLOCKS = 200000;
  localparam int FLUSH_DELAY = 256;
  localparam int FLOOR_REQUESTS = 300;
  localparam int SHIFT_MAX = 12;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  // Reset is asserted with an edge so that the asynchronous reset acts at once
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = ~clk;
  initial #1 rst_n = 1'b0;

  rbd_ctrl_t                    ctrl;
  logic                         sweep_done;
  logic                         s_axis_tvalid;
  logic                         s_axis_tready;
  logic         [     IQ_W-1:0] s_axis_tdata;
  logic         [CARRIER_W-1:0] s_axis_tuser;
  logic         [   SLOT_W-1:0] slot_count;
  logic                         window_valid;
  rbd_win_req_t                 window;
  logic                         ring_wr_valid;
  rbd_ring_wr_t                 ring_wr;
  logic         [ SCOUNT_W-1:0] sample_count    [CARRIERS];
  logic         [ SCOUNT_W-1:0] input_count     [CARRIERS];
  logic         [ SCOUNT_W-1:0] slot_base       [CARRIERS];
  logic         [   SLOT_W-1:0] slot_base_slot  [CARRIERS];
  logic         [ CARRIERS-1:0] slot_base_valid;
  logic         [ CARRIERS-1:0] stall;
  logic         [ METRIC_W-1:0] noise_floor     [CARRIERS];
  logic         [         31:0] dropped_count;
  logic                         input_error;

  rbd_ingress u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctrl           (ctrl),
      .sweep_done     (sweep_done),
      .s_axis_tvalid  (s_axis_tvalid),
      .s_axis_tready  (s_axis_tready),
      .s_axis_tdata   (s_axis_tdata),
      .s_axis_tuser   (s_axis_tuser),
      .slot_count     (slot_count),
      .window_valid   (window_valid),
      .window         (window),
      .ring_wr_valid  (ring_wr_valid),
      .ring_wr        (ring_wr),
      .sample_count   (sample_count),
      .input_count    (input_count),
      .slot_base      (slot_base),
      .slot_base_slot (slot_base_slot),
      .slot_base_valid(slot_base_valid),
      .stall          (stall),
      .noise_floor    (noise_floor),
      .dropped_count  (dropped_count),
      .input_error    (input_error)
  );

  // ==========================================================================
  // Model
  // ==========================================================================

  logic         [  IQ_W-1:0] history      [CARRIERS] [$];
  int                        accepted     [CARRIERS];
  int                        words        [CARRIERS];
  int                        published    [CARRIERS];
  int                        last_accept  [CARRIERS];
  int                        prior_accept [CARRIERS];
  int                        write_quiet;
  int                        flushes;
  int                        clock_count;
  logic                      write_seen;
  rbd_ring_wr_t              write_last;
  int                        base         [CARRIERS];
  int                        base_slot    [CARRIERS];
  logic                      base_seen    [CARRIERS];
  logic                      boundary     [CARRIERS];
  int                        dropped;
  int                        error_pulses;
  int                        errors;
  logic         [SLOT_W-1:0] slot_last;

  // Floor model, one state and two checkpoints per carrier
  typedef struct {
    longint acc;
    int     depth;
    int     count;
  } floor_state_t;

  floor_state_t floor_state   [CARRIERS];
  floor_state_t floor_slot    [CARRIERS] [2];
  logic         floor_held    [CARRIERS];
  logic [31:0]  floor_hold_end[CARRIERS];
  int           floor_expected[CARRIERS];
  int           floor_checked;
  int           floor_restores;
  int           floor_late;

  task automatic floor_clear();
    for (int c = 0; c < CARRIERS; c++) begin
      floor_state[c]    = '{0, 0, 0};
      floor_slot[c][0]  = '{0, 0, 0};
      floor_slot[c][1]  = '{0, 0, 0};
      floor_held[c]     = 1'b0;
      floor_hold_end[c] = '0;
      floor_expected[c] = 0;
    end
  endtask

  function automatic int floor_of(input floor_state_t state);
    int value;
    value = int'((state.acc >> state.depth) & 64'hffff);
    return value == 0 ? 1 : value;
  endfunction

  task automatic floor_sample(input int c, input logic [IQ_W-1:0] data, input int index);
    int           shift;
    int           power;
    int           next_count;
    logic         held;
    floor_state_t state;
    longint       base;
    shift = ctrl.noise_shift > SHIFT_MAX ? SHIFT_MAX : int'(ctrl.noise_shift);
    power = (int'($signed(data[SAMPLE_W-1:0])) ** 2 + int'($signed(data[IQ_W-1:SAMPLE_W])) ** 2
        + 128) >> 8;
    state = floor_state[c];
    if (index % 64 == 0) floor_slot[c][(index/64)%2] = state;
    held = floor_held[c] && signed'(32'(index) - floor_hold_end[c]) < 0;
    if (floor_held[c] && !held) floor_held[c] = 1'b0;
    if (held) return;
    next_count = state.count == 16383 ? state.count : state.count + 1;
    base       = state.acc;
    if (state.depth < shift && next_count[state.depth+1]) begin
      base = state.acc << 1;
      floor_state[c].depth = state.depth + 1;
    end else if (state.depth > shift) begin
      base = state.acc >> 1;
      floor_state[c].depth = state.depth - 1;
    end
    floor_state[c].acc   = (base + power - (state.acc >> state.depth)) & ((64'd1 << 28) - 1);
    floor_state[c].count = next_count;
  endtask

  task automatic floor_request(input int c, input logic [31:0] nominal, input int length);
    logic [31:0] checkpoint;
    checkpoint = (nominal - 32'd32) & ~32'd63;
    if (32'(accepted[c]) - checkpoint < 32'd128) begin
      floor_state[c]   = floor_slot[c][checkpoint[6]];
      floor_slot[c][0] = floor_state[c];
      floor_slot[c][1] = floor_state[c];
      floor_restores++;
    end else begin
      floor_late++;
    end
    floor_expected[c] = floor_of(floor_state[c]);
    floor_held[c]     = 1'b1;
    floor_hold_end[c] = nominal + 32'(2 * length) + 32'd32;
  endtask

  // A request while the stream is quiet, checked against the model
  task automatic request_window(input int c, input logic [31:0] nominal, input int length);
    @(negedge clk);
    window_valid              = 1'b1;
    window                    = '0;
    window.desc.carrier       = CARRIER_W'(c);
    window.desc.nominal_start = nominal;
    window.desc.burst_len     = SYMLEN_W'(length);
    floor_request(c, nominal, length);
    @(negedge clk);
    window_valid = 1'b0;
    repeat (3) @(posedge clk);
    check_floor(c);
  endtask

  task automatic check_floor(input int c);
    floor_checked++;
    if (int'(noise_floor[c]) != floor_expected[c]) begin
      fail($sformatf("carrier %0d window floor %0d, model %0d", c, noise_floor[c],
                     floor_expected[c]));
    end
  endtask

  task automatic fail(input string message);
    $display("ERROR: %s", message);
    errors++;
  endtask

  task automatic clear_model();
    for (int c = 0; c < CARRIERS; c++) begin
      history[c].delete();
      accepted[c]     = 0;
      words[c]        = 0;
      published[c]    = 0;
      last_accept[c]  = clock_count;
      prior_accept[c] = clock_count;
      base[c]         = 0;
      base_slot[c]    = 0;
      base_seen[c]    = 1'b0;
      boundary[c]     = 1'b1;
    end
    dropped      = 0;
    error_pulses = 0;
    write_seen   = 1'b0;
    floor_clear();
  endtask

  // A write of word w moves the count to 4w plus the samples it holds. A
  // partial word comes only after FLUSH_DELAY clocks without a sample and is
  // written again in full later.
  task automatic check_write(input rbd_ring_wr_t write, input int quiet);
    int c;
    int fill;
    c    = int'(write.carrier);
    fill = int'(sample_count[c]) - RING_WORD_SAMPLES * int'(write.word);
    if (fill < 1 || fill > RING_WORD_SAMPLES) begin
      fail($sformatf("carrier %0d count %0d after word %0d", c, sample_count[c], write.word));
      return;
    end
    if (int'(write.word) != words[c]) begin
      fail($sformatf("ring word index %0d, expected %0d", write.word, words[c]));
    end
    if (RING_WORD_SAMPLES * int'(write.word) + fill > accepted[c]) begin
      fail($sformatf("ring word for carrier %0d before its samples", c));
      return;
    end
    for (int n = 0; n < RING_WORD_SAMPLES; n++) begin
      logic [IQ_W-1:0] expected;
      int              index;
      index    = RING_WORD_SAMPLES * int'(write.word) + n;
      expected = '0;
      if (n < fill) expected = history[c][index];
      if (write.data[n*IQ_W+:IQ_W] != expected) begin
        fail($sformatf("ring word data, carrier %0d sample %0d", c, n));
      end
    end
    if (fill < RING_WORD_SAMPLES) begin
      flushes++;
      if (quiet < FLUSH_DELAY) begin
        fail($sformatf("carrier %0d flushed %0d clocks after its last sample", c, quiet));
      end
    end else begin
      words[c]++;
    end
    published[c] = int'(sample_count[c]);
  endtask

  always @(posedge clk) clock_count++;

  always @(posedge clk) begin
    if (rst_n) begin
      // Slot boundaries seen by every carrier
      if (slot_count != slot_last) begin
        for (int c = 0; c < CARRIERS; c++) boundary[c] = 1'b1;
      end
      slot_last <= slot_count;

      // Accepted samples
      if (s_axis_tvalid && s_axis_tready) begin
        int c;
        c = int'(s_axis_tuser);
        if (!ctrl.carrier_enable[c]) begin
          dropped++;
        end else begin
          if (boundary[c]) begin
            base[c]      = accepted[c];
            base_slot[c] = int'(slot_count);
            base_seen[c] = 1'b1;
            boundary[c]  = 1'b0;
          end
          history[c].push_back(s_axis_tdata);
          floor_sample(c, s_axis_tdata, accepted[c]);
          accepted[c]++;
          prior_accept[c] = last_accept[c];
          last_accept[c]  = clock_count;
        end
      end

      // Ring words, checked once the count has moved
      // A sample accepted while the flush is on its way is not counted
      if (write_seen) check_write(write_last, write_quiet);
      write_seen = ring_wr_valid;
      write_last = ring_wr;
      if (ring_wr_valid) begin
        int c;
        c = int'(ring_wr.carrier);
        write_quiet = clock_count - last_accept[c];
        if (write_quiet <= 2) write_quiet = clock_count - prior_accept[c];
      end
      if (input_error) error_pulses++;
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  int              valid_percent;
  logic            noise_only;
  logic            drop_only = 1'b0;
  logic [IQ_W-1:0] noise_sample;

  // AXI4-Stream source: data held until accepted
  always @(posedge clk) begin
    if (!s_axis_tvalid || s_axis_tready) begin
      s_axis_tvalid <= ($urandom_range(0, 99) < valid_percent);
      s_axis_tuser  <= drop_only ? CARRIER_W'(DISABLED_CARRIER) :
          noise_only ? CARRIER_W'(NOISE_CARRIER) : CARRIER_W'($urandom_range(
          0, 15
      ));
      s_axis_tdata <= noise_only ? noise_sample : IQ_W'($urandom);
    end
  end

  task automatic check_state(input string label);
    for (int c = 0; c < CARRIERS; c++) begin
      if (int'(sample_count[c]) != published[c] || words[c] != accepted[c] / RING_WORD_SAMPLES)
      begin
        fail($sformatf(
             "%s: carrier %0d count %0d, words %0d of %0d samples",
             label,
             c,
             sample_count[c],
             words[c],
             accepted[c]
             ));
      end
      if (int'(input_count[c]) != accepted[c]) begin
        fail($sformatf(
             "%s: carrier %0d input count %0d of %0d samples", label, c, input_count[c], accepted[c]
             ));
      end
      if (base_seen[c] && (!slot_base_valid[c] || int'(slot_base[c]) != base[c]
          || int'(slot_base_slot[c]) != base_slot[c])) begin
        fail($sformatf(
             "%s: carrier %0d base %0d slot %0d, expected %0d %0d",
             label,
             c,
             slot_base[c],
             slot_base_slot[c],
             base[c],
             base_slot[c]
             ));
      end
    end
    if (int'(dropped_count) != dropped || error_pulses != dropped) begin
      fail($sformatf(
           "%s: dropped %0d pulses %0d, expected %0d", label, dropped_count, error_pulses, dropped
           ));
    end
  endtask

  task automatic quiet(input int clocks);
    valid_percent = 0;
    while (s_axis_tvalid) @(posedge clk);
    repeat (clocks) @(posedge clk);
  endtask

  // About the given number of samples on the noise carrier, one or two more
  task automatic send_noise(input logic [IQ_W-1:0] sample, input int samples);
    int target;
    target        = accepted[NOISE_CARRIER] + samples;
    noise_sample  = sample;
    noise_only    = 1'b1;
    valid_percent = 100;
    while (accepted[NOISE_CARRIER] < target - 1) @(posedge clk);
    quiet(4);
  endtask

  initial begin
    int          expected_floor;
    int          step_floor;
    logic [31:0] nominal;
    errors              = 0;
    flushes             = 0;
    clock_count         = 0;
    ctrl                = '0;
    ctrl.carrier_enable = ~(16'd1 << DISABLED_CARRIER);
    ctrl.stall_timeout  = 16'(STALL_TIMEOUT);
    ctrl.noise_shift    = 8'd8;
    noise_sample        = {12'sd300, -12'sd400};
    sweep_done          = 1'b0;
    slot_count          = 32'd7;
    slot_last           = 32'd7;
    window_valid        = 1'b0;
    window              = '0;
    floor_checked       = 0;
    floor_restores      = 0;
    floor_late          = 0;
    valid_percent       = 90;
    noise_only          = 1'b0;
    s_axis_tvalid       = 1'b0;
    clear_model();

    // Ready stays low in reset and until the sweep is done
    repeat (5) begin
      @(posedge clk);
      if (s_axis_tready) fail("tready in reset");
    end
    rst_n <= 1'b1;
    repeat (SWEEP_CLOCKS) begin
      @(posedge clk);
      if (s_axis_tready) fail("tready before the sweep is done");
    end
    sweep_done <= 1'b1;
    repeat (2) @(posedge clk);
    if (!s_axis_tready) fail("tready low after the sweep");

    // Traffic, then reset under traffic with an access in the first clock
    repeat (500) @(posedge clk);
    rst_n      <= 1'b0;
    sweep_done <= 1'b0;
    repeat (3) @(posedge clk);
    clear_model();
    slot_last <= slot_count;
    rst_n     <= 1'b1;
    repeat (SWEEP_CLOCKS) begin
      @(posedge clk);
      if (s_axis_tready) fail("tready before the second sweep is done");
    end
    sweep_done <= 1'b1;

    // Segments of random traffic between slot boundaries
    for (int segment = 0; segment < SEGMENTS; segment++) begin
      valid_percent = 20 + (segment * 37) % 80;
      repeat (SEGMENT_SAMPLES) @(posedge clk);
      if (segment % 5 == 4) begin
        quiet(6);
        check_state($sformatf("segment %0d", segment));
        valid_percent = 90;
      end
      slot_count <= slot_count + 32'd1 + ((segment % 7 == 3) ? 32'd1 : 32'd0);
    end
    quiet(6);
    check_state("end of traffic");

    // Silence flushes every partial group, and new samples complete it
    quiet(FLUSH_DELAY + 40);
    check_state("flush");
    for (int c = 0; c < CARRIERS; c++) begin
      if (int'(sample_count[c]) != accepted[c]) begin
        fail($sformatf(
             "carrier %0d holds %0d of %0d samples after the flush", c, sample_count[c], accepted[c]
             ));
      end
    end
    valid_percent = 30;
    repeat (200) @(posedge clk);
    quiet(6);
    check_state("after the flush");

    // Silence sets every stall flag, one sample clears its own
    repeat (STALL_TIMEOUT + 4) @(posedge clk);
    if (stall != '1) fail($sformatf("stall flags %h after silence", stall));
    noise_only    = 1'b1;
    valid_percent = 100;
    repeat (3) @(posedge clk);
    quiet(2);
    if (stall[NOISE_CARRIER] || !stall[NOISE_CARRIER+1]) fail("stall flag after a sample");

    // A timeout below 32 clocks acts as 32
    ctrl.stall_timeout = 16'd4;
    valid_percent      = 100;
    repeat (3) @(posedge clk);
    quiet(24);
    if (stall[NOISE_CARRIER]) fail("stall flag within 32 clocks at a timeout of 4");
    repeat (12) @(posedge clk);
    if (!stall[NOISE_CARRIER]) fail("no stall flag 36 clocks after the last sample");
    ctrl.stall_timeout = 16'(STALL_TIMEOUT);

    // Idle noise floor of a constant sample, mean |x|^2 >> 8, read through a
    // late request, which restores nothing
    expected_floor     = (300 * 300 + 400 * 400 + 128) >> 8;
    noise_only         = 1'b1;
    valid_percent      = 100;
    repeat (4000) @(posedge clk);
    quiet(4);
    request_window(NOISE_CARRIER, 32'(accepted[NOISE_CARRIER] - 400), 0);
    if (int'(noise_floor[NOISE_CARRIER]) < expected_floor * 98 / 100
        || int'(noise_floor[NOISE_CARRIER]) > expected_floor) begin
      fail($sformatf("noise floor %0d, expected %0d", noise_floor[NOISE_CARRIER], expected_floor));
    end

    // Loud samples after the checkpoint and through the hold leave the floor
    // alone, and the floor takes samples again from the hold end
    expected_floor = int'(noise_floor[NOISE_CARRIER]);
    nominal        = 32'(accepted[NOISE_CARRIER] + 32);
    send_noise({12'sd1500, -12'sd1500}, 60);
    request_window(NOISE_CARRIER, nominal, 100);
    if (int'(noise_floor[NOISE_CARRIER]) != expected_floor) fail("restore kept loud samples");
    send_noise({12'sd1500, -12'sd1500}, 150);
    request_window(NOISE_CARRIER, 32'(accepted[NOISE_CARRIER] - 400), 0);
    if (int'(noise_floor[NOISE_CARRIER]) != expected_floor) fail("noise floor moved in a hold");
    send_noise({12'sd1500, -12'sd1500}, 100);
    request_window(NOISE_CARRIER, 32'(accepted[NOISE_CARRIER] - 400), 0);
    if (int'(noise_floor[NOISE_CARRIER]) <= expected_floor) fail("noise floor held past its end");

    // A step of the idle power moves the floor by 1 - (1 - 2^-8)^256 of the
    // step in 256 samples at a NOISE shift of 8
    send_noise({12'sd300, -12'sd400}, 4000);
    request_window(NOISE_CARRIER, 32'(accepted[NOISE_CARRIER] - 400), 0);
    expected_floor = int'(noise_floor[NOISE_CARRIER]);
    step_floor     = ((600 * 600 + 800 * 800 + 128) >> 8) - expected_floor;
    expected_floor = expected_floor + step_floor * 633 / 1000;
    send_noise({12'sd800, -12'sd600}, 256);
    request_window(NOISE_CARRIER, 32'(accepted[NOISE_CARRIER] - 400), 0);
    if (int'(noise_floor[NOISE_CARRIER]) < expected_floor - 40
        || int'(noise_floor[NOISE_CARRIER]) > expected_floor + 40) begin
      fail($sformatf(
           "noise floor %0d after a step, expected %0d", noise_floor[NOISE_CARRIER], expected_floor
           ));
    end

    // A shift of 2 settles within 40 samples
    ctrl.noise_shift = 8'd2;
    expected_floor   = (300 * 300 + 400 * 400 + 128) >> 8;
    send_noise({12'sd300, -12'sd400}, 40);
    request_window(NOISE_CARRIER, 32'(accepted[NOISE_CARRIER] - 400), 0);
    if (int'(noise_floor[NOISE_CARRIER]) < expected_floor * 99 / 100
        || int'(noise_floor[NOISE_CARRIER]) > expected_floor) begin
      fail($sformatf(
           "noise floor %0d at shift 2, expected %0d", noise_floor[NOISE_CARRIER], expected_floor));
    end
    ctrl.noise_shift = 8'd8;

    // Requests in time on every carrier under random traffic, each floor
    // equal to the model's
    noise_only    = 1'b0;
    valid_percent = 90;
    repeat (3000) @(posedge clk);
    for (int r = 0; r < FLOOR_REQUESTS; r++) begin
      int c;
      c = $urandom_range(0, CARRIERS - 1);
      repeat ($urandom_range(1, 60)) @(posedge clk);
      if (c == DISABLED_CARRIER || accepted[c] < 200) continue;
      @(negedge clk);
      window_valid              = 1'b1;
      window                    = '0;
      window.desc.carrier       = CARRIER_W'(c);
      window.desc.nominal_start = 32'(accepted[c] - $urandom_range(0, 20));
      window.desc.burst_len     = SYMLEN_W'($urandom_range(0, 200));
      floor_request(c, window.desc.nominal_start, int'(window.desc.burst_len));
      @(negedge clk);
      window_valid = 1'b0;
      repeat (3) @(posedge clk);
      check_floor(c);
    end
    quiet(6);
    if (floor_restores < FLOOR_REQUESTS / 2) fail($sformatf("only %0d restores", floor_restores));
    ctrl.noise_shift = 8'd8;
    check_state("final");

    // The drop counter holds at its top value
    @(negedge clk);
    u_dut.dropped_count = 32'hffff_fffd;
    drop_only           = 1'b1;
    valid_percent       = 100;
    repeat (10) @(posedge clk);
    quiet(4);
    drop_only = 1'b0;
    if (dropped_count != 32'hffff_ffff) fail($sformatf("drop count %h after wrap", dropped_count));

    if (errors != 0) $fatal(1, "TEST FAILED with %0d errors", errors);
    $display("%0d samples dropped, words per carrier 0: %0d, partial words flushed: %0d", dropped,
             words[0], flushes);
    $display("window floors checked: %0d, %0d restored from a checkpoint, %0d late", floor_checked,
             floor_restores, floor_late);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CLOCKS) @(posedge clk);
    $fatal(1, "TEST FAILED: watchdog");
  end

endmodule
