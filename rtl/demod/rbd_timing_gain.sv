// ============================================================================
// rbd_timing_gain.sv : per-burst gain and interpolant scaling
// ============================================================================

module rbd_timing_gain
  import rbd_pkg::*;
  import rbd_timing_pkg::*;
#(
    parameter type side_t = rbd_timing_pkg::side_t
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                start_valid,
    input  logic    [AMP_W-1:0] start_amplitude,
    input  logic                in_valid,
    input  side_t               in_side,
    input  y6_t                 in_six         [CHAINS],
    output logic                out_valid,
    output side_t               out_side,
    output sample_t             out_value      [CHAINS]
);

  // ==========================================================================
  // Sizes and constants
  // ==========================================================================

  localparam int PRODUCT_W = Y6_W + GAIN_W + 1;

  // 2^16 / 6 for the Farrow scale of six
  localparam logic [15:0] SIXTH_Q16 = 16'd10923;

  localparam logic [GAIN_SHIFT_W-1:0] SHIFT_BIAS = 4;
  localparam logic signed [PRODUCT_W-1:0] ONE = 1;
  localparam logic signed [PRODUCT_W-1:0] TOP = PRODUCT_W'(2 ** (SAMPLE_W - 1) - 1);

  // ==========================================================================
  // Gain from the expected amplitude
  // ==========================================================================

  // The gain of an estimate is ready when the context's first state word
  // reaches stage Y, which puts it in the word
  logic                    recip_valid;
  logic [            15:0] recip_mantissa;
  logic [             3:0] recip_shift;
  logic [      GAIN_W-1:0] ready_gain;
  logic [GAIN_SHIFT_W-1:0] ready_shift;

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

  // Gain 512 * 16 / (6 * amplitude) as a mantissa and a right shift
  always_ff @(posedge clk) begin
    if (recip_valid) begin
      ready_gain  <= GAIN_W'((32'(recip_mantissa) * 32'(SIXTH_Q16)) >> 14);
      ready_shift <= GAIN_SHIFT_W'(recip_shift) + SHIFT_BIAS;
    end
  end

  // ==========================================================================
  // Stage Y: product
  // ==========================================================================

  logic                        y_valid;
  side_t                       y_side;
  logic signed [PRODUCT_W-1:0] y_product[CHAINS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) y_valid <= 1'b0;
    else y_valid <= in_valid;
  end

  always_ff @(posedge clk) begin
    y_side <= in_side;
    if (in_side.first) begin
      y_side.burst.gain  <= ready_gain;
      y_side.burst.shift <= ready_shift;
    end
    for (int k = 0; k < CHAINS; k++) begin
      y_product[k] <= PRODUCT_W'(in_six[k]) * PRODUCT_W'($signed({1'b0, in_side.burst.gain}));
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
    for (int k = 0; k < CHAINS; k++) out_value[k] <= scale(y_product[k], y_side.burst.shift);
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_gain_with_first_word :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && in_side.first |-> $past(
      recip_valid
  ));
  a_shift_above_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      y_valid && !y_side.first |-> y_side.burst.shift >= SHIFT_BIAS);
`endif

endmodule
