// ============================================================================
// rbd_det_correlator.sv : differential correlation over 33 timing hypotheses
// ============================================================================

module rbd_det_correlator
  import rbd_pkg::*;
  import rbd_detect_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          in_valid,
    input  logic        [RING_WORD_W-1:0] in_word,
    input  logic                          in_first,
    input  logic                          in_last,
    input  logic        [            1:0] in_align,
    output logic                          out_valid,
    output logic signed [     CORR_W-1:0] out_re   [HYPOTHESES],
    output logic signed [     CORR_W-1:0] out_im   [HYPOTHESES]
);

  localparam int PAIRS = 2;
  localparam int BASES = (HYPOTHESES + 1) / 2;
  localparam int R_W = SAMPLE_INDEX_W + 1;
  localparam int K_MAX = PREAMBLE_SYMBOLS - 1;
  localparam logic [SAMPLE_INDEX_W-1:0] PAIR_STEP = SAMPLE_INDEX_W'(unsigned'(PAIRS));

  typedef logic signed [SAMPLE_W-1:0] sample_t;
  typedef logic signed [2*SAMPLE_W-1:0] product_t;
  typedef logic signed [Z_W-1:0] z_t;
  typedef logic signed [CORR_W-1:0] corr_t;
  typedef logic signed [R_W-1:0] r_t;

  // Rotation code with its valid bit, one per hypothesis pair base
  typedef struct packed {
    logic       valid;
    logic [1:0] code;
  } weight_t;

  // ==========================================================================
  // Sample pairs
  // ==========================================================================

  // A word carries four samples, handled as two pairs in consecutive clocks.
  // Words arrive at most every other clock, so the second pair never collides.
  logic    [   RING_WORD_W-1:0] held_word;
  logic                         held_pending;
  logic                         held_last;
  logic    [               1:0] align;
  logic    [SAMPLE_INDEX_W-1:0] pair_index;

  logic                         pair_valid;
  logic                         pair_first;
  logic                         pair_last;
  sample_t                      pair_i       [PAIRS];
  sample_t                      pair_q       [PAIRS];
  r_t                           pair_r;
  sample_t                      prev_i       [PAIRS];
  sample_t                      prev_q       [PAIRS];

  function automatic sample_t word_i(input logic [RING_WORD_W-1:0] word, input int n);
    return signed'(word[n*IQ_W+:SAMPLE_W]);
  endfunction

  function automatic sample_t word_q(input logic [RING_WORD_W-1:0] word, input int n);
    return signed'(word[n*IQ_W+SAMPLE_W+:SAMPLE_W]);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_pending <= 1'b0;
      pair_valid   <= 1'b0;
    end else begin
      held_pending <= in_valid;
      pair_valid   <= in_valid || held_pending;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      held_word <= in_word;
      held_last <= in_last;
      if (in_first) begin
        align      <= in_align;
        pair_index <= PAIR_STEP;
        pair_r     <= -r_t'({1'b0, in_align}) - r_t'(1);
      end else begin
        pair_index <= pair_index + PAIR_STEP;
        pair_r     <= r_t'(pair_index) - r_t'({1'b0, align}) - r_t'(1);
      end
      pair_first <= in_first;
      pair_last  <= 1'b0;
      for (int n = 0; n < PAIRS; n++) begin
        pair_i[n] <= word_i(in_word, n);
        pair_q[n] <= word_q(in_word, n);
      end
    end else if (held_pending) begin
      pair_index <= pair_index + PAIR_STEP;
      pair_r     <= r_t'(pair_index) - r_t'({1'b0, align}) - r_t'(1);
      pair_first <= 1'b0;
      pair_last  <= held_last;
      for (int n = 0; n < PAIRS; n++) begin
        pair_i[n] <= word_i(held_word, n + PAIRS);
        pair_q[n] <= word_q(held_word, n + PAIRS);
      end
    end
    if (pair_valid) begin
      prev_i <= pair_i;
      prev_q <= pair_q;
    end
  end

  // ==========================================================================
  // Differential products
  // ==========================================================================

  // The pair before holds x(n-2) for z(n) = x(n) * conj(x(n-2))
  logic     mult_valid;
  logic     mult_first;
  logic     mult_last;
  r_t       mult_r;
  product_t mult_ac    [PAIRS];
  product_t mult_bd    [PAIRS];
  product_t mult_bc    [PAIRS];
  product_t mult_ad    [PAIRS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) mult_valid <= 1'b0;
    else mult_valid <= pair_valid;
  end

  always_ff @(posedge clk) begin
    mult_first <= pair_first;
    mult_last  <= pair_last;
    mult_r     <= pair_r;
    for (int n = 0; n < PAIRS; n++) begin
      mult_ac[n] <= pair_i[n] * prev_i[n];
      mult_bd[n] <= pair_q[n] * prev_q[n];
      mult_bc[n] <= pair_q[n] * prev_i[n];
      mult_ad[n] <= pair_i[n] * prev_q[n];
    end
  end

  // ==========================================================================
  // Scaling and weights
  // ==========================================================================

  function automatic z_t scale(input product_t a, input product_t b, input logic subtract);
    logic signed [PRODUCT_W-1:0] sum;
    sum = subtract ? PRODUCT_W'(a) - PRODUCT_W'(b) : PRODUCT_W'(a) + PRODUCT_W'(b);
    sum = sum + PRODUCT_W'(1 << (Z_SHIFT - 1));
    return z_t'(sum >>> Z_SHIFT);
  endfunction

  function automatic weight_t weight_of(input r_t half_index, input int base);
    int      symbol;
    weight_t weight;
    symbol       = int'(half_index) - base;
    weight.valid = (symbol >= 1) && (symbol <= K_MAX);
    weight.code  = weight.valid ? diff_code(symbol) : 2'd0;
    return weight;
  endfunction

  // Index 0 holds the sample at even r, index 1 the sample at odd r
  logic    scaled_valid;
  logic    scaled_first;
  logic    scaled_last;
  z_t      z_re         [PAIRS];
  z_t      z_im         [PAIRS];
  weight_t weights      [PAIRS] [BASES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) scaled_valid <= 1'b0;
    else scaled_valid <= mult_valid;
  end

  always_ff @(posedge clk) begin
    scaled_first <= mult_first;
    scaled_last  <= mult_last;
    for (int n = 0; n < PAIRS; n++) begin
      logic source;
      r_t   r;
      source = (n == 1) == align[0];
      r      = mult_r + r_t'(source);
      z_re[n] <= scale(mult_ac[source], mult_bd[source], 1'b0);
      z_im[n] <= scale(mult_bc[source], mult_ad[source], 1'b1);
      for (int base = 0; base < BASES; base++) begin
        weights[n][base] <= weight_of(r >>> 1, base);
      end
    end
  end

  // ==========================================================================
  // Rotation candidates
  // ==========================================================================

  // The negated products are registered here so that the accumulators see
  // only a select and one adder after the wide first-word fan-out
  typedef logic signed [Z_W:0] z_wide_t;

  logic    rotated_valid;
  logic    rotated_first;
  logic    rotated_last;
  z_wide_t plus_re       [PAIRS];
  z_wide_t plus_im       [PAIRS];
  z_wide_t minus_re      [PAIRS];
  z_wide_t minus_im      [PAIRS];
  weight_t rotated_code  [PAIRS] [BASES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rotated_valid <= 1'b0;
    else rotated_valid <= scaled_valid;
  end

  always_ff @(posedge clk) begin
    rotated_first <= scaled_first;
    rotated_last  <= scaled_last;
    rotated_code  <= weights;
    for (int n = 0; n < PAIRS; n++) begin
      plus_re[n]  <= z_wide_t'(z_re[n]);
      plus_im[n]  <= z_wide_t'(z_im[n]);
      minus_re[n] <= -z_wide_t'(z_re[n]);
      minus_im[n] <= -z_wide_t'(z_im[n]);
    end
  end

  // ==========================================================================
  // Accumulators
  // ==========================================================================

  corr_t acc_re [HYPOTHESES];
  corr_t acc_im [HYPOTHESES];
  corr_t next_re[HYPOTHESES];
  corr_t next_im[HYPOTHESES];

  always_comb begin
    for (int h = 0; h < HYPOTHESES; h++) begin
      weight_t weight;
      corr_t   term_re;
      corr_t   term_im;
      weight = rotated_code[h%2][h/2];
      unique case (weight.code)
        2'd0: begin
          term_re = corr_t'(plus_re[h%2]);
          term_im = corr_t'(plus_im[h%2]);
        end
        2'd1: begin
          term_re = corr_t'(minus_im[h%2]);
          term_im = corr_t'(plus_re[h%2]);
        end
        2'd2: begin
          term_re = corr_t'(minus_re[h%2]);
          term_im = corr_t'(minus_im[h%2]);
        end
        2'd3: begin
          term_re = corr_t'(plus_im[h%2]);
          term_im = corr_t'(minus_re[h%2]);
        end
      endcase
      if (!weight.valid) begin
        term_re = '0;
        term_im = '0;
      end
      next_re[h] = (rotated_first ? corr_t'(0) : acc_re[h]) + term_re;
      next_im[h] = (rotated_first ? corr_t'(0) : acc_im[h]) + term_im;
    end
  end

  always_ff @(posedge clk) begin
    if (rotated_valid) begin
      acc_re <= next_re;
      acc_im <= next_im;
    end
    if (rotated_valid && rotated_last) begin
      out_re <= next_re;
      out_im <= next_im;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_valid <= 1'b0;
    else out_valid <= rotated_valid && rotated_last;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) !(in_valid && held_pending));
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> !$isunknown(
      {in_first, in_last}
  ));
`endif

endmodule
