// ============================================================================
// rbd_timing_farrow.sv : cubic Farrow interpolator, two pipeline stages
// ============================================================================

module rbd_timing_farrow
  import rbd_pkg::*;
  import rbd_timing_pkg::*;
#(
    parameter type side_t = rbd_timing_pkg::side_t
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               in_valid,
    input  side_t              in_side,
    input  sample_t            in_tap_i [  TAPS],
    input  sample_t            in_tap_q [  TAPS],
    input  logic    [MU_W-1:0] in_mu,
    input  power_t             in_square,
    output logic               out_valid,
    output side_t              out_side,
    output y6_t                out_six  [CHAINS]
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int PRODUCT_W = COEF_W + POW_FRAC + 1;
  localparam int SUM_W = PRODUCT_W + 2;

  localparam logic signed [SUM_W-1:0] HALF = SUM_W'(1) <<< (POW_FRAC - 1);

  // ==========================================================================
  // Stage F: coefficients and powers of the fraction
  // ==========================================================================

  // Cubic Lagrange in Farrow form, all coefficients times six
  typedef struct packed {
    coef_t c0;
    coef_t c1;
    coef_t c2;
    coef_t c3;
  } farrow_t;

  function automatic farrow_t farrow(sample_t early, sample_t base, sample_t next, sample_t late);
    farrow_t f;
    coef_t   b;
    coef_t   x0;
    coef_t   x1;
    coef_t   x2;
    b    = coef_t'(early);
    x0   = coef_t'(base);
    x1   = coef_t'(next);
    x2   = coef_t'(late);
    f.c0 = 6 * x0;
    f.c1 = -2 * b - 3 * x0 + 6 * x1 - x2;
    f.c2 = 3 * b - 6 * x0 + 3 * x1;
    f.c3 = -b + 3 * x0 - 3 * x1 + x2;
    return f;
  endfunction

  farrow_t coef[CHAINS];
  power_t mu_one;
  power_t mu_two;
  power_t mu_three;

  assign coef[0] = farrow(in_tap_i[1], in_tap_i[2], in_tap_i[3], in_tap_i[4]);
  assign coef[1] = farrow(in_tap_q[1], in_tap_q[2], in_tap_q[3], in_tap_q[4]);
  assign coef[2] = farrow(in_tap_i[0], in_tap_i[1], in_tap_i[2], in_tap_i[3]);
  assign coef[3] = farrow(in_tap_q[0], in_tap_q[1], in_tap_q[2], in_tap_q[3]);

  // The square comes with the loop state, so only one product is formed here
  always_comb begin
    logic [POW_FRAC+MU_W-1:0] cube;
    mu_one   = {in_mu, (POW_FRAC - MU_W)'(0)};
    mu_two   = in_square;
    cube     = (POW_FRAC + MU_W)'(in_square) * (POW_FRAC + MU_W)'(in_mu);
    mu_three = power_t'(cube >> MU_W);
  end

  logic    p_valid;
  side_t   p_side;
  farrow_t p_coef [CHAINS];
  power_t  p_power[3];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) p_valid <= 1'b0;
    else p_valid <= in_valid;
  end

  always_ff @(posedge clk) begin
    p_side     <= in_side;
    p_coef     <= coef;
    p_power[0] <= mu_one;
    p_power[1] <= mu_two;
    p_power[2] <= mu_three;
  end

  // ==========================================================================
  // Stage P: polynomial in the fraction
  // ==========================================================================

  // The three products are summed at full width and rounded once, so the
  // polynomial fits in one stage and the timing loop stays within eight clocks
  function automatic logic signed [PRODUCT_W-1:0] times(coef_t value, power_t power);
    return PRODUCT_W'(value) * PRODUCT_W'($signed({1'b0, power}));
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_valid <= 1'b0;
    else out_valid <= p_valid;
  end

  always_ff @(posedge clk) begin
    out_side <= p_side;
    for (int k = 0; k < CHAINS; k++) begin
      logic signed [SUM_W-1:0] sum;
      sum = (SUM_W'(p_coef[k].c0) <<< POW_FRAC) + SUM_W'(times(p_coef[k].c1, p_power[0])) +
          SUM_W'(times(p_coef[k].c2, p_power[1])) + SUM_W'(times(p_coef[k].c3, p_power[2])) + HALF;
      out_six[k] <= y6_t'(sum >>> POW_FRAC);
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(out_valid));
`endif

endmodule
