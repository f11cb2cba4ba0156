// ============================================================================
// rbd_est_cordic.sv : iterative CORDIC, magnitude and angle
// ============================================================================

module rbd_est_cordic #(
    parameter int WIDTH                = 16,
    parameter int ANGLE_W              = 16,
    parameter int ITERATIONS           = ANGLE_W,
    parameter int ITERATIONS_PER_CLOCK = 2
) (
    input  logic                      clk,
    input  logic                      rst_n,
    output logic                      in_ready,
    input  logic                      in_valid,
    input  logic signed [  WIDTH-1:0] in_x,
    input  logic signed [  WIDTH-1:0] in_y,
    output logic                      out_valid,
    output logic        [    WIDTH:0] out_magnitude,
    output logic        [ANGLE_W-1:0] out_angle
);

  // ==========================================================================
  // Sizes and constants
  // ==========================================================================

  // The arithmetic is that of rbd_cordic_vector, one vector at a time with
  // ITERATIONS_PER_CLOCK micro-rotations a clock, so the results are equal
  localparam real PI = 3.14159265358979323846;

  localparam int GUARD = $clog2(ITERATIONS) + 2;
  localparam int WORD_W = WIDTH + 2 + GUARD;
  localparam int TURN_W = ANGLE_W + GUARD;
  localparam int STEPS = (ITERATIONS + ITERATIONS_PER_CLOCK - 1) / ITERATIONS_PER_CLOCK;
  localparam int STEP_W = $clog2(STEPS + 1);
  localparam int SHIFT_W = $clog2(ITERATIONS);

  localparam logic [TURN_W-1:0] HALF_TURN = {1'b1, {(TURN_W - 1) {1'b0}}};
  localparam logic [WORD_W-1:0] MAGNITUDE_HALF = WORD_W'(1) << (GUARD - 1);
  localparam logic [TURN_W-1:0] ANGLE_HALF = TURN_W'(1) << (GUARD - 1);
  localparam logic [STEP_W-1:0] LAST_STEP = STEP_W'(STEPS - 1);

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
  /* verilator coverage_on */

  localparam logic [ITERATIONS-1:0][TURN_W-1:0] ATAN_TABLE = atan_table();

  typedef logic signed [WORD_W-1:0] word_t;

  // ==========================================================================
  // Sequence
  // ==========================================================================

  logic               busy;
  logic               rounding;
  logic  [STEP_W-1:0] step;
  word_t              x;
  word_t              y;
  logic  [TURN_W-1:0] z;
  word_t              x_extended;
  word_t              y_extended;

  assign in_ready   = !busy;
  assign x_extended = WORD_W'(in_x) <<< GUARD;
  assign y_extended = WORD_W'(in_y) <<< GUARD;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy      <= 1'b0;
      rounding  <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      out_valid <= rounding;
      rounding  <= busy && step == LAST_STEP;
      if (in_valid && in_ready) busy <= 1'b1;
      else if (step == LAST_STEP) busy <= 1'b0;
    end
  end

  // ==========================================================================
  // Micro-rotations
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (in_valid && in_ready) begin
      // Pre-rotation into the right half plane
      step <= '0;
      if (in_x < 0) begin
        x <= -x_extended;
        y <= -y_extended;
        z <= HALF_TURN;
      end else begin
        x <= x_extended;
        y <= y_extended;
        z <= '0;
      end
    end else if (busy) begin
      word_t              x_next;
      word_t              y_next;
      logic  [TURN_W-1:0] z_next;
      x_next = x;
      y_next = y;
      z_next = z;
      for (int k = 0; k < ITERATIONS_PER_CLOCK; k++) begin
        int                  iteration;
        logic  [SHIFT_W-1:0] amount;
        word_t               x_shifted;
        word_t               y_shifted;
        iteration = int'(step) * ITERATIONS_PER_CLOCK + k;
        amount    = SHIFT_W'(unsigned'(iteration));
        if (iteration < ITERATIONS) begin
          x_shifted = x_next >>> amount;
          y_shifted = y_next >>> amount;
          if (y_next < 0) begin
            x_next = x_next - y_shifted;
            y_next = y_next + x_shifted;
            z_next = z_next - ATAN_TABLE[amount];
          end else begin
            x_next = x_next + y_shifted;
            y_next = y_next - x_shifted;
            z_next = z_next + ATAN_TABLE[amount];
          end
        end
      end
      x    <= x_next;
      y    <= y_next;
      z    <= z_next;
      step <= step + 1'b1;
    end
  end

  // ==========================================================================
  // Rounding and output
  // ==========================================================================

  // Sign and guard bits are dropped by design
  /* verilator lint_off UNUSEDSIGNAL */
  logic [WORD_W-1:0] magnitude_rounded;
  logic [TURN_W-1:0] angle_rounded;
  /* verilator lint_on UNUSEDSIGNAL */

  assign magnitude_rounded = unsigned'(x) + MAGNITUDE_HALF;
  assign angle_rounded     = z + ANGLE_HALF;

  always_ff @(posedge clk) begin
    if (rounding) begin
      out_magnitude <= magnitude_rounded[GUARD+WIDTH:GUARD];
      out_angle     <= angle_rounded[TURN_W-1:GUARD];
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(out_valid));
  assert property (@(posedge clk) disable iff (!rst_n) rounding |-> x >= 0);
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> in_ready);
`endif

endmodule
