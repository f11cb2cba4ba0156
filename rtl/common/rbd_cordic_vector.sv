// ============================================================================
// rbd_cordic_vector.sv : pipelined CORDIC, magnitude and angle
// ============================================================================

module rbd_cordic_vector #(
    parameter int WIDTH                = 16,
    parameter int ANGLE_W              = 16,
    parameter int ITERATIONS           = ANGLE_W,
    parameter int ITERATIONS_PER_STAGE = 2
) (
    input  logic                      clk,
    input  logic                      rst_n,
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

  localparam real PI = 3.14159265358979323846;

  localparam int GUARD = $clog2(ITERATIONS) + 2;
  localparam int WORD_W = WIDTH + 2 + GUARD;
  localparam int TURN_W = ANGLE_W + GUARD;
  localparam int STAGES = (ITERATIONS + ITERATIONS_PER_STAGE - 1) / ITERATIONS_PER_STAGE;

  localparam logic [TURN_W-1:0] HALF_TURN = {1'b1, {(TURN_W - 1) {1'b0}}};
  localparam logic [WORD_W-1:0] MAGNITUDE_HALF = WORD_W'(1) << (GUARD - 1);
  localparam logic [TURN_W-1:0] ANGLE_HALF = TURN_W'(1) << (GUARD - 1);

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

  // ==========================================================================
  // Pipeline registers
  // ==========================================================================

  typedef logic signed [WORD_W-1:0] word_t;

  // The last stage needs no y
  word_t       [  STAGES:0]             x_pipe;
  word_t       [STAGES-1:0]             y_pipe;
  logic        [  STAGES:0][TURN_W-1:0] z_pipe;
  logic        [  STAGES:0]             valid_pipe;

  // ==========================================================================
  // Pre-rotation into the right half plane
  // ==========================================================================

  logic signed [WORD_W-1:0]             x_extended;
  logic signed [WORD_W-1:0]             y_extended;

  assign x_extended = WORD_W'(in_x) <<< GUARD;
  assign y_extended = WORD_W'(in_y) <<< GUARD;

  always_ff @(posedge clk) begin
    if (in_x < 0) begin
      x_pipe[0] <= -x_extended;
      y_pipe[0] <= -y_extended;
      z_pipe[0] <= HALF_TURN;
    end else begin
      x_pipe[0] <= x_extended;
      y_pipe[0] <= y_extended;
      z_pipe[0] <= '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_pipe[0] <= 1'b0;
    else valid_pipe[0] <= in_valid;
  end

  // ==========================================================================
  // Micro-rotations
  // ==========================================================================

  for (genvar s = 0; s < STAGES; s++) begin : g_stage
    logic signed [WORD_W-1:0] x_next;
    logic signed [WORD_W-1:0] y_next;
    logic        [TURN_W-1:0] z_next;

    always_comb begin
      logic signed [WORD_W-1:0] x_shifted;
      logic signed [WORD_W-1:0] y_shifted;
      x_next = x_pipe[s];
      y_next = y_pipe[s];
      z_next = z_pipe[s];
      for (int k = 0; k < ITERATIONS_PER_STAGE; k++) begin
        if (s * ITERATIONS_PER_STAGE + k < ITERATIONS) begin
          x_shifted = x_next >>> (s * ITERATIONS_PER_STAGE + k);
          y_shifted = y_next >>> (s * ITERATIONS_PER_STAGE + k);
          if (y_next < 0) begin
            x_next = x_next - y_shifted;
            y_next = y_next + x_shifted;
            z_next = z_next - ATAN_TABLE[s*ITERATIONS_PER_STAGE+k];
          end else begin
            x_next = x_next + y_shifted;
            y_next = y_next - x_shifted;
            z_next = z_next + ATAN_TABLE[s*ITERATIONS_PER_STAGE+k];
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      x_pipe[s+1] <= x_next;
      z_pipe[s+1] <= z_next;
    end

    if (s < STAGES - 1) begin : g_y
      always_ff @(posedge clk) y_pipe[s+1] <= y_next;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) valid_pipe[s+1] <= 1'b0;
      else valid_pipe[s+1] <= valid_pipe[s];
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

  assign magnitude_rounded = unsigned'(x_pipe[STAGES]) + MAGNITUDE_HALF;
  assign angle_rounded     = z_pipe[STAGES] + ANGLE_HALF;

  always_ff @(posedge clk) begin
    out_magnitude <= magnitude_rounded[GUARD+WIDTH:GUARD];
    out_angle     <= angle_rounded[TURN_W-1:GUARD];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_valid <= 1'b0;
    else out_valid <= valid_pipe[STAGES];
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(out_valid));
  assert property (@(posedge clk) disable iff (!rst_n) valid_pipe[STAGES] |-> x_pipe[STAGES] >= 0);
`endif

endmodule
