// ============================================================================
// rbd_det_threshold.sv : serial detection threshold from the window floor
// ============================================================================

module rbd_det_threshold
  import rbd_pkg::*;
  import rbd_detect_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic                start,
    input  logic [ NOISE_W-1:0] noise,
    input  logic [FACTOR_W-1:0] factor,
    output logic                busy,
    output logic [ POWER_W-1:0] threshold
);

  localparam int SQUARE_STEPS = NOISE_W;
  localparam int FACTOR_STEPS = FACTOR_W;
  localparam int STEP_W = $clog2(SQUARE_STEPS + FACTOR_STEPS);
  localparam logic [STEP_W-1:0] LAST_STEP = STEP_W'(unsigned'(SQUARE_STEPS + FACTOR_STEPS - 1));
  localparam logic [STEP_W-1:0] FIRST_FACTOR_STEP = STEP_W'(unsigned'(SQUARE_STEPS));

  // A shift-and-add squares the noise power and then scales it by the
  // factor, most significant bit first. It finishes long before the window
  // has loaded.
  logic [   STEP_W-1:0] step;
  logic [2*NOISE_W-1:0] square;
  logic [  POWER_W-1:0] product;
  logic [  NOISE_W-1:0] multiplier;
  logic [ FACTOR_W-1:0] scale;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= 1'b0;
      step <= '0;
    end else if (start) begin
      busy <= 1'b1;
      step <= '0;
    end else if (busy) begin
      step <= step + 1'b1;
      if (step == LAST_STEP) busy <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      square     <= '0;
      product    <= '0;
      multiplier <= noise;
      scale      <= factor;
    end else if (busy) begin
      if (step < FIRST_FACTOR_STEP) begin
        if (multiplier[SQUARE_STEPS-1-int'(step)])
          square <= (square << 1) + (2 * NOISE_W)'(multiplier);
        else square <= square << 1;
      end else begin
        if (scale[FACTOR_STEPS-1-(int'(step)-SQUARE_STEPS)])
          product <= (product << 1) + POWER_W'(square);
        else product <= product << 1;
      end
    end
  end

  assign threshold = product << THRESHOLD_SHIFT;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy);
`endif

endmodule
