// ============================================================================
// rbd_phase_tracker_drift.sv : drift angles of tests, smoothing and priors
// ============================================================================

module rbd_phase_tracker_drift
  import rbd_pkg::*;
  import rbd_phase_tracker_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    // Drift of each slip test and after the commit
    input  logic             test_valid,
    input  drift_sum_t       test_x,
    input  drift_sum_t       test_y,
    input  slot_t            test_slot,
    input  logic       [2:0] test_index,
    // Drift of the smoothing
    input  logic             smooth_valid,
    output logic             smooth_ready,
    input  drift_sum_t       smooth_x,
    input  drift_sum_t       smooth_y,
    input  slot_t            smooth_slot,
    // Drift of a preamble prior
    input  logic             prior_valid,
    output logic             prior_ready,
    input  drift_sum_t       prior_x,
    // Angles, in the order taken
    output logic             test_out_valid,
    output slot_t            test_out_slot,
    output logic       [2:0] test_out_index,
    output logic             smooth_out_valid,
    output slot_t            smooth_out_slot,
    output logic             prior_out_valid,
    output turn_t            out_angle
);

  localparam int LATENCY = PHASE_W + 2;

  // ==========================================================================
  // Request choice
  // ==========================================================================

  // The tests come first, so that their drifts are known before the slip
  // decision. A job's tests take five clocks, and the next job's come at
  // least ten clocks later, so the others wait at most five clocks.
  typedef enum logic [1:0] {
    FROM_TEST,
    FROM_SMOOTH,
    FROM_PRIOR
  } source_e;

  typedef struct packed {
    source_e    source;
    slot_t      slot;
    logic [2:0] index;
  } side_t;

  logic       in_valid;
  drift_sum_t in_x;
  drift_sum_t in_y;
  side_t      in_side;

  assign smooth_ready = !test_valid;
  assign prior_ready  = !test_valid && !smooth_valid;
  assign in_valid     = test_valid || smooth_valid || prior_valid;

  always_comb begin
    in_x    = prior_x;
    in_y    = '0;
    in_side = '{source: FROM_PRIOR, slot: '0, index: '0};
    if (test_valid) begin
      in_x    = test_x;
      in_y    = test_y;
      in_side = '{source: FROM_TEST, slot: test_slot, index: test_index};
    end else if (smooth_valid) begin
      in_x    = smooth_x;
      in_y    = smooth_y;
      in_side = '{source: FROM_SMOOTH, slot: smooth_slot, index: '0};
    end
  end

  // ==========================================================================
  // Vector
  // ==========================================================================

  logic                  out_valid;
  side_t [LATENCY-1:0]   delay;
  side_t                 out_side;
  logic  [  DRIFT_W:0]   unused_magnitude;

  rbd_cordic_vector #(
      .WIDTH               (DRIFT_W),
      .ANGLE_W             (PHASE_W),
      .ITERATIONS          (PHASE_W),
      .ITERATIONS_PER_STAGE(1)
  ) u_vector (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (in_valid),
      .in_x         (in_x),
      .in_y         (in_y),
      .out_valid    (out_valid),
      .out_magnitude(unused_magnitude),
      .out_angle    (out_angle)
  );

  always_ff @(posedge clk) begin
    delay[0] <= in_side;
    for (int k = 1; k < LATENCY; k++) delay[k] <= delay[k-1];
  end

  assign out_side         = delay[LATENCY-1];
  assign test_out_valid   = out_valid && out_side.source == FROM_TEST;
  assign test_out_slot    = out_side.slot;
  assign test_out_index   = out_side.index;
  assign smooth_out_valid = out_valid && out_side.source == FROM_SMOOTH;
  assign smooth_out_slot  = out_side.slot;
  assign prior_out_valid  = out_valid && out_side.source == FROM_PRIOR;

  logic unused_inputs;
  assign unused_inputs = ^{unused_magnitude};

endmodule
