// ============================================================================
// rbd_phase_tracker_angles.sv : window angles of the slip tests and smoothing
// ============================================================================

module rbd_phase_tracker_angles
  import rbd_pkg::*;
  import rbd_phase_tracker_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    // Test windows, never held
    input  logic             test_valid,
    input  sum_t             test_x,
    input  sum_t             test_y,
    input  slot_t            test_slot,
    input  logic       [2:0] test_index,
    // Smoothing windows, held while the tests take the vector
    input  logic             smooth_valid,
    output logic             smooth_ready,
    input  sum_t             smooth_x,
    input  sum_t             smooth_y,
    input  slot_t            smooth_slot,
    input  logic       [2:0] smooth_index,
    // Angles, in the order taken
    output logic             test_out_valid,
    output logic             smooth_out_valid,
    output slot_t            out_slot,
    output logic       [2:0] out_index,
    output turn_t            out_angle
);

  localparam int LATENCY = 10;

  typedef struct packed {
    logic       test;
    slot_t      slot;
    logic [2:0] index;
  } side_t;

  logic  in_valid;
  sum_t  in_x;
  sum_t  in_y;
  side_t in_side;

  assign smooth_ready = !test_valid;
  assign in_valid     = test_valid || smooth_valid;
  assign in_x         = test_valid ? test_x : smooth_x;
  assign in_y         = test_valid ? test_y : smooth_y;
  assign in_side      = test_valid ? '{test: 1'b1, slot: test_slot, index: test_index} :
      '{test: 1'b0, slot: smooth_slot, index: smooth_index};

  logic                out_valid;
  side_t [LATENCY-1:0] delay;
  side_t               out_side;
  logic  [  SUM_W:0]   unused_magnitude;

  rbd_cordic_vector #(
      .WIDTH               (SUM_W),
      .ANGLE_W             (PHASE_W),
      .ITERATIONS          (PHASE_W),
      .ITERATIONS_PER_STAGE(2)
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
  assign test_out_valid   = out_valid && out_side.test;
  assign smooth_out_valid = out_valid && !out_side.test;
  assign out_slot         = out_side.slot;
  assign out_index        = out_side.index;

  logic unused_inputs;
  assign unused_inputs = ^{unused_magnitude};

endmodule
