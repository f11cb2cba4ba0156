// ============================================================================
// rbd_ingress.sv : sample input, carrier counters and ring word grouping
// ============================================================================

module rbd_ingress
  import rbd_pkg::*;
#(
    parameter rbd_cfg_t CFG       = RBD_CFG_DEFAULT,
    parameter type      ring_wr_t = rbd_ring_wr_t,
    parameter type      win_t     = rbd_win_req_t
) (
    input logic      clk,
    input logic      rst_n,
    input rbd_ctrl_t ctrl,
    input logic      sweep_done,

    // Sample stream
    input  logic                 s_axis_tvalid,
    output logic                 s_axis_tready,
    input  logic [     IQ_W-1:0] s_axis_tdata,
    input  logic [CARRIER_W-1:0] s_axis_tuser,

    // Time base
    input logic [SLOT_W-1:0] slot_count,

    // Window requests taken by the detector
    input logic window_valid,
    input win_t window,

    // Ring writes
    output logic     ring_wr_valid,
    output ring_wr_t ring_wr,

    // Carrier state
    output logic [        SCOUNT_W-1:0] sample_count   [CFG.NUM_CARRIERS],
    output logic [        SCOUNT_W-1:0] input_count    [CFG.NUM_CARRIERS],
    output logic [        SCOUNT_W-1:0] slot_base      [CFG.NUM_CARRIERS],
    output logic [          SLOT_W-1:0] slot_base_slot [CFG.NUM_CARRIERS],
    output logic [CFG.NUM_CARRIERS-1:0] slot_base_valid,
    output logic [CFG.NUM_CARRIERS-1:0] stall,
    output logic [        METRIC_W-1:0] noise_floor    [CFG.NUM_CARRIERS],
    output logic [                31:0] dropped_count,
    output logic                        input_error
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int CARRIERS = int'(CFG.NUM_CARRIERS);
  localparam int POWER_W = 2 * SAMPLE_W;
  localparam int POWER_SHIFT = 8;
  localparam logic [POWER_W:0] POWER_HALF = 128;
  localparam int NOISE_SHIFT_MAX = 12;
  localparam int NOISE_SHIFT_W = $clog2(NOISE_SHIFT_MAX + 1);
  localparam int NOISE_ACC_W = METRIC_W + NOISE_SHIFT_MAX;
  localparam int STALL_W = $bits(ctrl.stall_timeout);
  localparam int FILL_W = $clog2(RING_WORD_SAMPLES + 1);

  // Floor hold around a window: from the checkpoint at or before 32 samples
  // ahead of the nominal start to 32 samples past the nominal end, which
  // covers an 8-symbol timing offset and the 8-symbol RRC tail
  localparam int CHECKPOINT_BIT = 6;
  localparam logic [SCOUNT_W-1:0] CHECKPOINT_MASK = 32'hffff_ffc0;
  localparam logic [SCOUNT_W-1:0] CHECKPOINT_REACH = 128;
  localparam logic [SCOUNT_W-1:0] HOLD_BEFORE = 32;
  localparam logic [SCOUNT_W-1:0] HOLD_AFTER = 32;

  // A partial group is flushed after this many clocks without a sample, which
  // is longer than the sample spacing of the slowest carrier (192 clocks)
  localparam int FLUSH_DELAY = 256;

  // A stall timeout below this acts as this, so that the context manager's
  // carrier scan (20 clocks) sees a finished burst's end before its carrier
  // can be flagged as stalled
  localparam int STALL_FLOOR = 32;

  localparam logic [FILL_W-1:0] FULL_FILL = FILL_W'(RING_WORD_SAMPLES);

  // ==========================================================================
  // Input stage
  // ==========================================================================

  logic                 ready;
  logic                 accept;
  logic                 in_valid;
  logic [CARRIER_W-1:0] in_carrier;
  logic [     IQ_W-1:0] in_data;
  logic                 in_first;
  logic [   SLOT_W-1:0] in_slot;
  logic [   SLOT_W-1:0] slot_previous;
  logic                 slot_change;
  logic [ CARRIERS-1:0] boundary_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready <= 1'b0;
    end else begin
      ready <= sweep_done;
    end
  end

  assign s_axis_tready = ready;
  assign accept        = s_axis_tvalid && ready;
  assign slot_change   = slot_count != slot_previous;

  // Every carrier waits for its first sample after a slot boundary, and the
  // first sample after reset counts as one.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_previous    <= '0;
      boundary_pending <= '1;
      in_valid         <= 1'b0;
      dropped_count    <= '0;
      input_error      <= 1'b0;
    end else begin
      slot_previous <= slot_count;
      if (slot_change) boundary_pending <= '1;
      in_valid    <= 1'b0;
      input_error <= 1'b0;
      if (accept) begin
        if (ctrl.carrier_enable[s_axis_tuser]) begin
          in_valid                       <= 1'b1;
          boundary_pending[s_axis_tuser] <= 1'b0;
        end else begin
          if (dropped_count != '1) dropped_count <= dropped_count + 32'd1;
          input_error <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    in_carrier <= s_axis_tuser;
    in_data    <= s_axis_tdata;
    in_first   <= boundary_pending[s_axis_tuser] || slot_change;
    in_slot    <= slot_count;
  end

  // ==========================================================================
  // Grouping and counters
  // ==========================================================================

  logic [ SCOUNT_W-1:0] raw_count     [CARRIERS];
  logic [     IQ_W-1:0] held          [CARRIERS] [RING_WORD_SAMPLES-1];
  logic [ SCOUNT_W-1:0] in_count;
  logic                 word_write;
  logic                 flush_write;
  logic [CARRIER_W-1:0] flush_carrier;
  logic [   FILL_W-1:0] ring_fill;

  assign in_count   = raw_count[in_carrier];
  assign word_write = in_valid && in_count[1:0] == 2'(unsigned'(RING_WORD_SAMPLES - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_base_valid <= '0;
      ring_wr_valid   <= 1'b0;
      for (int c = 0; c < CARRIERS; c++) begin
        raw_count[c]      <= '0;
        slot_base[c]      <= '0;
        slot_base_slot[c] <= '0;
      end
    end else begin
      ring_wr_valid <= word_write || flush_write;
      if (in_valid) begin
        raw_count[in_carrier] <= in_count + 1'b1;
        if (in_first) begin
          slot_base[in_carrier]       <= in_count;
          slot_base_slot[in_carrier]  <= in_slot;
          slot_base_valid[in_carrier] <= 1'b1;
        end
      end
    end
  end

  // A flushed word is padded with zeros and written again in full once the
  // carrier's next samples complete it
  always_ff @(posedge clk) begin
    logic [SCOUNT_W-1:0] flush_count;
    flush_count = raw_count[flush_carrier];
    if (in_valid && !word_write) held[in_carrier][in_count[1:0]] <= in_data;
    if (flush_write) begin
      ring_wr.carrier <= flush_carrier;
      ring_wr.word    <= flush_count[SCOUNT_W-1:2];
      ring_wr.data    <= '0;
      for (int n = 0; n < RING_WORD_SAMPLES - 1; n++) begin
        if (2'(unsigned'(n)) < flush_count[1:0])
          ring_wr.data[IQ_W*n+:IQ_W] <= held[flush_carrier][n];
      end
      ring_fill <= FILL_W'(flush_count[1:0]);
    end else begin
      ring_wr.carrier <= in_carrier;
      ring_wr.word    <= in_count[SCOUNT_W-1:2];
      ring_wr.data    <= {in_data, held[in_carrier][2], held[in_carrier][1], held[in_carrier][0]};
      ring_fill       <= FULL_FILL;
    end
  end

  // The count moves in the clock after the ring write, when the word can be
  // read back.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < CARRIERS; c++) sample_count[c] <= '0;
    end else if (ring_wr_valid) begin
      sample_count[ring_wr.carrier] <= {ring_wr.word, 2'b00} + SCOUNT_W'(ring_fill);
    end
  end

  // The input count leads the ring count by the samples held for the next
  // word, up to three sample spacings of the slowest carrier (576 clocks)
  always_comb begin
    for (int c = 0; c < CARRIERS; c++) input_count[c] = raw_count[c];
  end

  // ==========================================================================
  // Stall timers
  // ==========================================================================

  logic [STALL_W-1:0] silence     [CARRIERS];
  logic [STALL_W-1:0] stall_limit;

  assign stall_limit = ctrl.stall_timeout < STALL_W'(unsigned'(STALL_FLOOR)) ?
      STALL_W'(unsigned'(STALL_FLOOR)) : ctrl.stall_timeout;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall <= '0;
      for (int c = 0; c < CARRIERS; c++) silence[c] <= '0;
    end else begin
      for (int c = 0; c < CARRIERS; c++) begin
        if (in_valid && in_carrier == CARRIER_W'(unsigned'(c))) begin
          silence[c] <= '0;
        end else if (silence[c] != '1) begin
          silence[c] <= silence[c] + 1'b1;
        end
        // A zero timeout turns stall detection off
        stall[c] <= ctrl.stall_timeout != '0 && silence[c] >= stall_limit;
      end
    end
  end

  // ==========================================================================
  // Partial group flush
  // ==========================================================================

  // A carrier that stops in the middle of a group, at the end of its last
  // burst, would otherwise leave up to three samples out of the ring.
  logic [CARRIERS-1:0] flush_pending;
  logic [CARRIERS-1:0] flush_request;
  logic [CARRIERS-1:0] flush_grant;
  logic [CARRIERS-1:0] in_onehot;

  assign in_onehot     = in_valid ? CARRIERS'(1) << in_carrier : '0;
  assign flush_request = flush_pending & ~in_onehot;
  assign flush_grant   = flush_request & (~flush_request + 1'b1);
  assign flush_write   = flush_request != '0 && !word_write;

  always_comb begin
    flush_carrier = '0;
    for (int c = 0; c < CARRIERS; c++) begin
      if (flush_grant[c]) flush_carrier = flush_carrier | CARRIER_W'(unsigned'(c));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_pending <= '0;
    end else begin
      for (int c = 0; c < CARRIERS; c++) begin
        if (in_onehot[c] || (flush_write && flush_grant[c])) begin
          flush_pending[c] <= 1'b0;
        end else if (silence[c] == STALL_W'(unsigned'(FLUSH_DELAY)) && raw_count[c][1:0] != '0) begin
          flush_pending[c] <= 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Idle noise floor
  // ==========================================================================

  typedef logic [NOISE_ACC_W-1:0] noise_acc_t;
  typedef logic [NOISE_SHIFT_W-1:0] noise_depth_t;
  typedef logic [NOISE_SHIFT_MAX+1:0] noise_count_t;

  typedef struct packed {
    noise_acc_t   acc;
    noise_depth_t depth;
    noise_count_t count;
  } noise_state_t;

  logic                                power_valid;
  logic        [        CARRIER_W-1:0] power_carrier;
  logic        [         SCOUNT_W-1:0] power_index;
  logic        [          POWER_W-1:0] power_i;
  logic        [          POWER_W-1:0] power_q;
  logic        [POWER_W-POWER_SHIFT:0] power_scaled;
  logic signed [         SAMPLE_W-1:0] in_i;
  logic signed [         SAMPLE_W-1:0] in_q;

  assign in_i = $signed(in_data[SAMPLE_W-1:0]);
  assign in_q = $signed(in_data[IQ_W-1:SAMPLE_W]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      power_valid <= 1'b0;
    end else begin
      power_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    power_carrier <= in_carrier;
    power_index   <= in_count;
    power_i       <= $unsigned(POWER_W'(in_i) * POWER_W'(in_i));
    power_q       <= $unsigned(POWER_W'(in_q) * POWER_W'(in_q));
  end

  // The power is rounded, so that the floor does not read half an LSB low
  assign power_scaled = (POWER_W - POWER_SHIFT + 1)'(({1'b0, power_i} + {1'b0, power_q}
      + POWER_HALF) >> POWER_SHIFT);

  // Window requests, registered with their checkpoint and hold end
  logic                 request_valid;
  logic [CARRIER_W-1:0] request_carrier;
  logic [ SCOUNT_W-1:0] request_checkpoint;
  logic [ SCOUNT_W-1:0] request_hold_end;
  logic                 restore;
  logic                 restore_in_time;
  logic [ SCOUNT_W-1:0] restore_age;
  noise_state_t         restore_state;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) request_valid <= 1'b0;
    else request_valid <= window_valid;
  end

  always_ff @(posedge clk) begin
    request_carrier    <= window.desc.carrier;
    request_checkpoint <= (window.desc.nominal_start - HOLD_BEFORE) & CHECKPOINT_MASK;
    request_hold_end   <= window.desc.nominal_start + SCOUNT_W'({window.desc.burst_len, 1'b0})
        + HOLD_AFTER;
  end

  // Leaky average of the idle power, held as the mean times 2^depth. The
  // depth starts at zero and grows by one each time the carrier's idle count
  // reaches the next power of two, up to the NOISE shift, so until the
  // average has filled the floor is the mean of the samples seen. A depth
  // change rescales the sum, so a new NOISE value keeps the floor and only
  // changes the weight of later samples.
  logic         [NOISE_SHIFT_W-1:0] noise_shift;
  noise_state_t                     noise_state     [CARRIERS];
  noise_state_t                     checkpoint      [       2] [CARRIERS];
  logic         [     CARRIERS-1:0] hold_active;
  logic         [     SCOUNT_W-1:0] hold_end        [CARRIERS];
  logic         [     SCOUNT_W-1:0] hold_distance;
  noise_state_t                     state_current;
  noise_acc_t                       acc_base;
  noise_count_t                     count_next;
  logic                             deepen;
  logic                             shallow;
  logic                             in_hold;
  logic                             take_sample;
  logic                             checkpoint_sample;
  logic                             restore_same;

  // A floor of zero, on a carrier with no idle samples yet, would let every
  // window pass the power test, so the window floor is at least one
  function automatic logic [METRIC_W-1:0] floor_of(input noise_acc_t acc,
                                                    input noise_depth_t depth);
    logic [METRIC_W-1:0] value;
    value = METRIC_W'(acc >> depth);
    return value == '0 ? METRIC_W'(1) : value;
  endfunction

  assign noise_shift = ctrl.noise_shift > 8'(unsigned'(NOISE_SHIFT_MAX)) ?
      NOISE_SHIFT_W'(NOISE_SHIFT_MAX) : NOISE_SHIFT_W'(ctrl.noise_shift);

  assign restore_age     = raw_count[request_carrier] - request_checkpoint;
  assign restore_in_time = restore_age < CHECKPOINT_REACH;
  assign restore         = request_valid && restore_in_time;
  assign restore_state   = checkpoint[request_checkpoint[CHECKPOINT_BIT]][request_carrier];
  assign restore_same    = request_valid && request_carrier == power_carrier;

  assign state_current = noise_state[power_carrier];
  assign count_next = state_current.count == '1 ? state_current.count : state_current.count + 1'b1;
  assign deepen = state_current.depth < noise_shift && count_next[state_current.depth+1'b1];
  assign shallow = state_current.depth > noise_shift;
  assign hold_distance = power_index - hold_end[power_carrier];
  assign in_hold = hold_active[power_carrier] && hold_distance[SCOUNT_W-1];
  assign take_sample = power_valid && !in_hold && !restore_same;
  assign checkpoint_sample = power_valid && power_index[CHECKPOINT_BIT-1:0] == '0 && !restore_same;

  always_comb begin
    if (deepen) acc_base = state_current.acc << 1;
    else if (shallow) acc_base = state_current.acc >> 1;
    else acc_base = state_current.acc;
  end

  // A request overrides the sample of its own carrier in the same clock,
  // because that sample lies after the checkpoint and is excluded anyway
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_active <= '0;
      for (int c = 0; c < CARRIERS; c++) begin
        noise_state[c]   <= '0;
        checkpoint[0][c] <= '0;
        checkpoint[1][c] <= '0;
        hold_end[c]      <= '0;
        noise_floor[c]   <= '0;
      end
    end else begin
      if (checkpoint_sample) begin
        checkpoint[power_index[CHECKPOINT_BIT]][power_carrier] <= state_current;
      end
      if (power_valid && hold_active[power_carrier] && !in_hold && !restore_same) begin
        hold_active[power_carrier] <= 1'b0;
      end
      if (take_sample) begin
        noise_state[power_carrier].acc <= acc_base + NOISE_ACC_W'(power_scaled)
            - (state_current.acc >> state_current.depth);
        noise_state[power_carrier].count <= count_next;
        if (deepen) noise_state[power_carrier].depth <= state_current.depth + 1'b1;
        else if (shallow) noise_state[power_carrier].depth <= state_current.depth - 1'b1;
      end

      if (request_valid) begin
        hold_active[request_carrier] <= 1'b1;
        hold_end[request_carrier]    <= request_hold_end;
        noise_floor[request_carrier] <= restore ?
            floor_of(restore_state.acc, restore_state.depth) :
            floor_of(noise_state[request_carrier].acc, noise_state[request_carrier].depth);
        if (restore) begin
          noise_state[request_carrier]   <= restore_state;
          checkpoint[0][request_carrier] <= restore_state;
          checkpoint[1][request_carrier] <= restore_state;
        end
      end
    end
  end

  // Fields of the window request that the floor does not need
  logic unused_window;

  assign unused_window = ^{window.tag, window.desc};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) s_axis_tready |-> $past(sweep_done));
  assert property (@(posedge clk) disable iff (!rst_n) ring_wr_valid |=> sample_count[$past(
      ring_wr.carrier
  )] == {$past(
      ring_wr.word
  ), 2'b00} + SCOUNT_W'($past(
      ring_fill
  )));
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(flush_grant));
  assert property (@(posedge clk) disable iff (!rst_n) ring_wr_valid |-> ring_fill != '0);
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(window_valid));
  assert property (@(posedge clk) disable iff (!rst_n)
      take_sample |-> !(hold_active[power_carrier] && hold_distance[SCOUNT_W-1]));
  // The ring count never leads the input count, taken modulo the count range
  for (genvar c = 0; c < CARRIERS; c++) begin : g_count
    logic [SCOUNT_W-1:0] count_lead;
    assign count_lead = raw_count[c] - sample_count[c];
    assert property (@(posedge clk) disable iff (!rst_n) !count_lead[SCOUNT_W-1]);
  end
`endif

endmodule
