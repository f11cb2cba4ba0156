// ============================================================================
// rbd_timing_gain.sv : per-burst gain and interpolant scaling
// ============================================================================

module rbd_timing_gain
  import rbd_pkg::*;
  import rbd_timing_pkg::*;
#(
    parameter int  CONTEXTS = 64,
    parameter int  CTX_BITS = $clog2(CONTEXTS),
    parameter type side_t   = rbd_timing_pkg::side_t
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   start_valid,
    output logic                   start_ready,
    input  logic    [CTX_BITS-1:0] start_ctx,
    input  logic    [   AMP_W-1:0] start_amplitude,
    output logic    [CONTEXTS-1:0] gain_ready,
    input  logic    [CTX_BITS-1:0] lookup_ctx,
    input  logic                   in_valid,
    input  side_t                  in_side,
    input  y6_t                    in_six         [CHAINS],
    output logic                   out_valid,
    output side_t                  out_side,
    output sample_t                out_value      [CHAINS]
);

  // ==========================================================================
  // Sizes and constants
  // ==========================================================================

  localparam int GAIN_DEPTH = 8;
  localparam int PRODUCT_W = Y6_W + GAIN_W + 1;

  // 2^16 / 6 for the Farrow scale of six
  localparam logic [15:0] SIXTH_Q16 = 16'd10923;

  localparam logic [GAIN_SHIFT_W-1:0] SHIFT_BIAS = 4;
  localparam logic signed [PRODUCT_W-1:0] ONE = 1;
  localparam logic signed [PRODUCT_W-1:0] TOP = PRODUCT_W'(2 ** (SAMPLE_W - 1) - 1);

  // ==========================================================================
  // Gain from the expected amplitude
  // ==========================================================================

  // The queue takes only accepted estimates, so start_valid is a handshake
  logic                            recip_valid;
  logic [                    15:0] recip_mantissa;
  logic [                     3:0] recip_shift;
  logic                            queue_valid;
  logic [            CTX_BITS-1:0] queue_ctx;
  logic [$clog2(GAIN_DEPTH+1)-1:0] unused_level;

  logic [              GAIN_W-1:0] ctx_gain       [CONTEXTS];
  logic [        GAIN_SHIFT_W-1:0] ctx_shift      [CONTEXTS];

  rbd_reciprocal #(
      .WIDTH(AMP_W)
  ) u_reciprocal (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (start_valid),
      .in_value    (start_amplitude),
      .out_valid   (recip_valid),
      .out_mantissa(recip_mantissa),
      .out_shift   (recip_shift)
  );

  rbd_fifo #(
      .T    (logic [CTX_BITS-1:0]),
      .DEPTH(GAIN_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (start_valid),
      .in_ready (start_ready),
      .in_data  (start_ctx),
      .out_valid(queue_valid),
      .out_ready(recip_valid),
      .out_data (queue_ctx),
      .level    (unused_level)
  );

  // Gain 512 * 16 / (6 * amplitude) as a mantissa and a right shift
  always_ff @(posedge clk) begin
    if (recip_valid) begin
      ctx_gain[queue_ctx]  <= GAIN_W'((32'(recip_mantissa) * 32'(SIXTH_Q16)) >> 14);
      ctx_shift[queue_ctx] <= GAIN_SHIFT_W'(recip_shift) + SHIFT_BIAS;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gain_ready <= '0;
    end else begin
      if (recip_valid) gain_ready[queue_ctx] <= 1'b1;
      if (start_valid) gain_ready[start_ctx] <= 1'b0;
    end
  end

  // The gain is read two clocks ahead of its job and travels with it, which
  // keeps the context lookup off the multiplier. A context's gain is written
  // before its first job can issue.
  logic [      GAIN_W-1:0] ahead_gain;
  logic [GAIN_SHIFT_W-1:0] ahead_shift;
  logic [      GAIN_W-1:0] gain;
  logic [GAIN_SHIFT_W-1:0] shift;

  always_ff @(posedge clk) begin
    ahead_gain  <= ctx_gain[lookup_ctx];
    ahead_shift <= ctx_shift[lookup_ctx];
    gain        <= ahead_gain;
    shift       <= ahead_shift;
  end

  // ==========================================================================
  // Stage Y: product
  // ==========================================================================

  logic                           y_valid;
  side_t                          y_side;
  logic signed [   PRODUCT_W-1:0] y_product[CHAINS];
  logic        [GAIN_SHIFT_W-1:0] y_shift;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) y_valid <= 1'b0;
    else y_valid <= in_valid;
  end

  always_ff @(posedge clk) begin
    y_side  <= in_side;
    y_shift <= shift;
    for (int k = 0; k < CHAINS; k++) begin
      y_product[k] <= PRODUCT_W'(in_six[k]) * PRODUCT_W'($signed({1'b0, gain}));
    end
  end

  // ==========================================================================
  // Stage Z: rounding shift and saturation
  // ==========================================================================

  function automatic sample_t scale(logic signed [PRODUCT_W-1:0] product,
                                    logic [GAIN_SHIFT_W-1:0] amount);
    logic signed [PRODUCT_W-1:0] rounded;
    rounded = ((product >>> (amount - 1'b1)) + ONE) >>> 1;
    if (rounded > TOP) return sample_t'(TOP);
    if (rounded < -TOP) return sample_t'(-TOP);
    return sample_t'(rounded);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_valid <= 1'b0;
    else out_valid <= y_valid;
  end

  always_ff @(posedge clk) begin
    out_side <= y_side;
    for (int k = 0; k < CHAINS; k++) out_value[k] <= scale(y_product[k], y_shift);
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_gain_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) recip_valid |-> queue_valid);
  a_shift_above_one :
  assert property (@(posedge clk) disable iff (!rst_n) y_valid |-> y_shift >= SHIFT_BIAS);
`endif

endmodule
