// ============================================================================
// rbd_ingress.sv : sample input, carrier counters and ring word grouping
// ============================================================================

module rbd_ingress
  import rbd_pkg::*;
#(
    parameter rbd_cfg_t CFG       = RBD_CFG_DEFAULT,
    parameter type      ring_wr_t = rbd_ring_wr_t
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

    // Open detection windows from the context manager
    input logic [CFG.NUM_CARRIERS-1:0] window_open,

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
  localparam int NOISE_SHIFT_MAX = 12;
  localparam int NOISE_SHIFT_W = $clog2(NOISE_SHIFT_MAX + 1);
  localparam int NOISE_ACC_W = METRIC_W + NOISE_SHIFT_MAX;
  localparam int STALL_W = $bits(ctrl.stall_timeout);
  localparam int FILL_W = $clog2(RING_WORD_SAMPLES + 1);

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

  logic                                power_valid;
  logic        [        CARRIER_W-1:0] power_carrier;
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
      power_valid <= in_valid && !window_open[in_carrier];
    end
  end

  always_ff @(posedge clk) begin
    power_carrier <= in_carrier;
    power_i       <= $unsigned(POWER_W'(in_i) * POWER_W'(in_i));
    power_q       <= $unsigned(POWER_W'(in_q) * POWER_W'(in_q));
  end

  assign power_scaled = (POWER_W - POWER_SHIFT + 1)'(({1'b0, power_i} + {1'b0, power_q}) >> POWER_SHIFT);

  // Leaky average of the idle power, held as the mean times 2^depth. The
  // depth starts at zero and grows by one each time the carrier's idle count
  // reaches the next power of two, up to the NOISE shift, so until the
  // average has filled the floor is the mean of the samples seen. A depth
  // change rescales the sum, so a new NOISE value keeps the floor and only
  // changes the weight of later samples.
  logic [  NOISE_SHIFT_W-1:0] noise_shift;
  logic [    NOISE_ACC_W-1:0] noise_acc     [CARRIERS];
  logic [  NOISE_SHIFT_W-1:0] noise_depth   [CARRIERS];
  logic [NOISE_SHIFT_MAX+1:0] noise_count   [CARRIERS];
  logic [    NOISE_ACC_W-1:0] acc_current;
  logic [    NOISE_ACC_W-1:0] acc_base;
  logic [  NOISE_SHIFT_W-1:0] depth_current;
  logic [NOISE_SHIFT_MAX+1:0] count_current;
  logic [NOISE_SHIFT_MAX+1:0] count_next;
  logic                       deepen;
  logic                       shallow;

  assign noise_shift = ctrl.noise_shift > 8'(unsigned'(NOISE_SHIFT_MAX)) ?
      NOISE_SHIFT_W'(NOISE_SHIFT_MAX) : NOISE_SHIFT_W'(ctrl.noise_shift);

  assign acc_current = noise_acc[power_carrier];
  assign depth_current = noise_depth[power_carrier];
  assign count_current = noise_count[power_carrier];
  assign count_next = count_current == '1 ? count_current : count_current + 1'b1;
  assign deepen = depth_current < noise_shift && count_next[depth_current+1'b1];
  assign shallow = depth_current > noise_shift;

  always_comb begin
    if (deepen) acc_base = acc_current << 1;
    else if (shallow) acc_base = acc_current >> 1;
    else acc_base = acc_current;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < CARRIERS; c++) begin
        noise_acc[c]   <= '0;
        noise_depth[c] <= '0;
        noise_count[c] <= '0;
      end
    end else if (power_valid) begin
      noise_acc[power_carrier] <= acc_base + NOISE_ACC_W'(power_scaled)
          - (acc_current >> depth_current);
      noise_count[power_carrier] <= count_next;
      if (deepen) noise_depth[power_carrier] <= depth_current + 1'b1;
      else if (shallow) noise_depth[power_carrier] <= depth_current - 1'b1;
    end
  end

  for (genvar c = 0; c < CARRIERS; c++) begin : g_noise
    assign noise_floor[c] = METRIC_W'(noise_acc[c] >> noise_depth[c]);
  end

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
  for (genvar c = 0; c < CARRIERS; c++) begin : g_count
    assert property (@(posedge clk) disable iff (!rst_n) sample_count[c] <= raw_count[c]);
  end
`endif

endmodule
