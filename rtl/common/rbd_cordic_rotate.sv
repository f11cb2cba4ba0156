// ============================================================================
// rbd_cordic_rotate.sv : pipelined CORDIC rotation, gain compensated
// ============================================================================

module rbd_cordic_rotate #(
    parameter int WIDTH                = 16,
    parameter int ANGLE_W              = 16,
    parameter int ITERATIONS           = WIDTH + 2,
    parameter int ITERATIONS_PER_STAGE = 2
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      in_valid,
    input  logic signed [  WIDTH-1:0] in_x,
    input  logic signed [  WIDTH-1:0] in_y,
    input  logic        [ANGLE_W-1:0] in_angle,
    output logic                      out_valid,
    output logic signed [  WIDTH-1:0] out_x,
    output logic signed [  WIDTH-1:0] out_y
);

  // ==========================================================================
  // Sizes and constants
  // ==========================================================================

  localparam real PI = 3.14159265358979323846;

  localparam int GUARD = $clog2(ITERATIONS) + 2;
  localparam int WORD_W = WIDTH + 2 + GUARD;
  // The residual angle must resolve a step of one output LSB at full scale,
  // which a coarse input angle alone would not.
  localparam int TURN_W = ((ANGLE_W > WIDTH) ? ANGLE_W : WIDTH) + GUARD;
  localparam int STAGES = (ITERATIONS + ITERATIONS_PER_STAGE - 1) / ITERATIONS_PER_STAGE;

  // Gain compensation constant, split in two halves for a two-clock multiply
  localparam int GAIN_W = WIDTH + 2;
  localparam int GAIN_LOW_W = GAIN_W / 2;
  localparam int GAIN_HIGH_W = GAIN_W - GAIN_LOW_W;
  localparam int PRODUCT_W = WORD_W + GAIN_W + 1;

  // atan(2^-i) in turns, scaled by 2^TURN_W
  /* verilator coverage_off */  // Kept out of coverage because it runs only during elaboration
  function automatic logic [ITERATIONS-1:0][TURN_W-1:0] atan_table();
    logic [ITERATIONS-1:0][TURN_W-1:0] table_value;
    real                               ratio = 1.0;
    real                               full_turn = real'(longint'(1) << TURN_W);
    for (int i = 0; i < ITERATIONS; i++) begin
      table_value[i] = TURN_W'(unsigned'($rtoi($atan(ratio) / (2.0 * PI) * full_turn + 0.5)));
      ratio          = ratio / 2.0;
    end
    return table_value;
  endfunction

  // 1 / prod(sqrt(1 + 2^-2i)), scaled by 2^GAIN_W
  function automatic logic [GAIN_W-1:0] inverse_gain();
    real gain = 1.0;
    real ratio = 1.0;
    for (int i = 0; i < ITERATIONS; i++) begin
      gain  = gain * $sqrt(1.0 + ratio * ratio);
      ratio = ratio / 2.0;
    end
    return GAIN_W'(unsigned'($rtoi(real'(longint'(1) << GAIN_W) / gain + 0.5)));
  endfunction
  /* verilator coverage_on */

  localparam logic [ITERATIONS-1:0][TURN_W-1:0] ATAN_TABLE = atan_table();
  localparam logic [GAIN_W-1:0] INVERSE_GAIN = inverse_gain();
  localparam logic signed [GAIN_HIGH_W:0] GAIN_HIGH = {1'b0, INVERSE_GAIN[GAIN_W-1:GAIN_LOW_W]};
  localparam logic signed [GAIN_LOW_W:0] GAIN_LOW = {1'b0, INVERSE_GAIN[GAIN_LOW_W-1:0]};
  localparam int ROUND_SHIFT = GAIN_W + GUARD;
  localparam logic signed [PRODUCT_W-1:0] PRODUCT_HALF = PRODUCT_W'(1) <<< (ROUND_SHIFT - 1);
  localparam logic signed [WIDTH-1:0] OUT_MAX = signed'({1'b0, {(WIDTH - 1) {1'b1}}});
  localparam logic signed [WIDTH-1:0] OUT_MIN = signed'({1'b1, {(WIDTH - 1) {1'b0}}});

  // ==========================================================================
  // Pipeline registers
  // ==========================================================================

  typedef logic signed [WORD_W-1:0] word_t;
  typedef logic signed [TURN_W-1:0] angle_t;

  // The last stage needs no angle
  word_t  [  STAGES:0] x_pipe;
  word_t  [  STAGES:0] y_pipe;
  angle_t [STAGES-1:0] z_pipe;
  logic   [  STAGES:0] valid_pipe;

  // ==========================================================================
  // Quadrant folding
  // ==========================================================================

  // Angles in the left half plane are rotated by half a turn first, so the
  // remaining angle stays within a quarter turn of zero.
  logic                flip;
  word_t               x_extended;
  word_t               y_extended;

  assign flip       = in_angle[ANGLE_W-1] ^ in_angle[ANGLE_W-2];
  assign x_extended = WORD_W'(in_x) <<< GUARD;
  assign y_extended = WORD_W'(in_y) <<< GUARD;

  always_ff @(posedge clk) begin
    x_pipe[0] <= flip ? -x_extended : x_extended;
    y_pipe[0] <= flip ? -y_extended : y_extended;
    z_pipe[0] <= signed'({
      in_angle[ANGLE_W-1] ^ flip, in_angle[ANGLE_W-2:0], {(TURN_W - ANGLE_W) {1'b0}}
    });
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_pipe[0] <= 1'b0;
    else valid_pipe[0] <= in_valid;
  end

  // ==========================================================================
  // Micro-rotations
  // ==========================================================================

  for (genvar s = 0; s < STAGES; s++) begin : g_stage
    word_t  x_next;
    word_t  y_next;
    angle_t z_next;

    always_comb begin
      word_t x_shifted;
      word_t y_shifted;
      x_next = x_pipe[s];
      y_next = y_pipe[s];
      z_next = z_pipe[s];
      for (int k = 0; k < ITERATIONS_PER_STAGE; k++) begin
        if (s * ITERATIONS_PER_STAGE + k < ITERATIONS) begin
          x_shifted = x_next >>> (s * ITERATIONS_PER_STAGE + k);
          y_shifted = y_next >>> (s * ITERATIONS_PER_STAGE + k);
          if (z_next < 0) begin
            x_next = x_next + y_shifted;
            y_next = y_next - x_shifted;
            z_next = z_next + signed'(ATAN_TABLE[s*ITERATIONS_PER_STAGE+k]);
          end else begin
            x_next = x_next - y_shifted;
            y_next = y_next + x_shifted;
            z_next = z_next - signed'(ATAN_TABLE[s*ITERATIONS_PER_STAGE+k]);
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      x_pipe[s+1] <= x_next;
      y_pipe[s+1] <= y_next;
    end

    if (s < STAGES - 1) begin : g_z
      always_ff @(posedge clk) z_pipe[s+1] <= z_next;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) valid_pipe[s+1] <= 1'b0;
      else valid_pipe[s+1] <= valid_pipe[s];
    end
  end

  // ==========================================================================
  // Gain compensation, first clock
  // ==========================================================================

  logic signed [WORD_W+GAIN_HIGH_W:0] x_high;
  logic signed [WORD_W+GAIN_HIGH_W:0] y_high;
  logic signed [ WORD_W+GAIN_LOW_W:0] x_low;
  logic signed [ WORD_W+GAIN_LOW_W:0] y_low;
  logic                               product_valid;

  always_ff @(posedge clk) begin
    x_high <= x_pipe[STAGES] * GAIN_HIGH;
    y_high <= y_pipe[STAGES] * GAIN_HIGH;
    x_low  <= x_pipe[STAGES] * GAIN_LOW;
    y_low  <= y_pipe[STAGES] * GAIN_LOW;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) product_valid <= 1'b0;
    else product_valid <= valid_pipe[STAGES];
  end

  // ==========================================================================
  // Gain compensation, second clock with rounding and saturation
  // ==========================================================================

  function automatic logic signed [WIDTH-1:0] saturate(logic signed [PRODUCT_W-1:0] value);
    logic signed [PRODUCT_W-1:0] shifted;
    shifted = value >>> ROUND_SHIFT;
    if (shifted > PRODUCT_W'(OUT_MAX)) return OUT_MAX;
    if (shifted < PRODUCT_W'(OUT_MIN)) return OUT_MIN;
    return WIDTH'(shifted);
  endfunction

  logic signed [PRODUCT_W-1:0] x_product;
  logic signed [PRODUCT_W-1:0] y_product;

  assign x_product = (PRODUCT_W'(x_high) <<< GAIN_LOW_W) + PRODUCT_W'(x_low) + PRODUCT_HALF;
  assign y_product = (PRODUCT_W'(y_high) <<< GAIN_LOW_W) + PRODUCT_W'(y_low) + PRODUCT_HALF;

  always_ff @(posedge clk) begin
    out_x <= saturate(x_product);
    out_y <= saturate(y_product);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_valid <= 1'b0;
    else out_valid <= product_valid;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(out_valid));
  assert property (@(posedge clk) disable iff (!rst_n)
                   valid_pipe[0] |-> z_pipe[0][TURN_W-1] == z_pipe[0][TURN_W-2]);
`endif

endmodule
