// ============================================================================
// rbd_phase_tracker_cordic.sv : derotation, accumulation and block angle
// ============================================================================

module rbd_phase_tracker_cordic
  import rbd_pkg::*;
  import rbd_phase_tracker_pkg::*;
#(
    parameter type side_t = logic
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       in_valid,
    input  side_t                      in_side,
    input  logic signed [SAMPLE_W-1:0] in_x,
    input  logic signed [SAMPLE_W-1:0] in_y,
    input  turn_t                      in_angle,
    output logic                       rot_out_valid,
    output side_t                      rot_side,
    output logic signed [SAMPLE_W-1:0] rot_x,
    output logic signed [SAMPLE_W-1:0] rot_y,
    output logic                       vec_out_valid,
    output side_t                      vec_side,
    output side_t                      vec_side_ahead,
    output turn_t                      vec_angle
);

  // ==========================================================================
  // Latencies
  // ==========================================================================

  localparam int ROTATE_ITERATIONS = SAMPLE_W;
  localparam int VECTOR_ITERATIONS = PHASE_W;
  localparam int ROTATE_PER_STAGE = 2;
  // The vector CORDIC works on the wide block sums, where two carry chains
  // in a row do not fit the clock, so it takes one iteration a stage
  localparam int VECTOR_PER_STAGE = 1;

  // Clocks through the two CORDICs; the side information of a job travels in
  // a shift register of the same length, checked against out_valid below. The
  // shift registers are packed so that synthesis keeps them as flops and does
  // not infer a memory with a read multiplexer
  localparam int ROTATE_LATENCY =
      (ROTATE_ITERATIONS + ROTATE_PER_STAGE - 1) / ROTATE_PER_STAGE + 3;
  localparam int VECTOR_LATENCY =
      (VECTOR_ITERATIONS + VECTOR_PER_STAGE - 1) / VECTOR_PER_STAGE + 2;

  // ==========================================================================
  // Rotation
  // ==========================================================================

  side_t [ROTATE_LATENCY-1:0] rot_delay;
  logic  [ROTATE_LATENCY-1:0] rot_delay_valid;

  rbd_cordic_rotate #(
      .WIDTH               (SAMPLE_W),
      .ANGLE_W             (PHASE_W),
      .ITERATIONS          (ROTATE_ITERATIONS),
      .ITERATIONS_PER_STAGE(ROTATE_PER_STAGE)
  ) u_rotate (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_x     (in_x),
      .in_y     (in_y),
      .in_angle (in_angle),
      .out_valid(rot_out_valid),
      .out_x    (rot_x),
      .out_y    (rot_y)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rot_delay_valid <= '0;
    else rot_delay_valid <= {rot_delay_valid[ROTATE_LATENCY-2:0], in_valid};
  end

  always_ff @(posedge clk) begin
    rot_delay[0] <= in_side;
    for (int k = 1; k < ROTATE_LATENCY; k++) rot_delay[k] <= rot_delay[k-1];
  end

  assign rot_side = rot_delay[ROTATE_LATENCY-1];

  // ==========================================================================
  // Stage P: accumulate or emit
  // ==========================================================================

  // A symbol that continues a measurement run adds to the sum of the symbol
  // before it, which has just left this stage
  logic  p_valid;
  side_t p_side;
  acc_t  p_acc_x;
  acc_t  p_acc_y;
  acc_t  run_acc_x;
  acc_t  run_acc_y;

  assign p_acc_x = (rot_side.continued ? run_acc_x : rot_side.state.acc_x) + acc_t'(rot_x);
  assign p_acc_y = (rot_side.continued ? run_acc_y : rot_side.state.acc_y) + acc_t'(rot_y);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) p_valid <= 1'b0;
    else p_valid <= rot_out_valid;
  end

  always_ff @(posedge clk) begin
    p_side       <= rot_side;
    p_side.rot_x <= p_acc_x;
    p_side.rot_y <= p_acc_y;
    if (rot_out_valid) begin
      run_acc_x <= p_acc_x;
      run_acc_y <= p_acc_y;
    end
  end

  // ==========================================================================
  // Stage V: block phase
  // ==========================================================================

  logic  [           ACC_W:0] unused_magnitude;
  side_t [VECTOR_LATENCY-1:0] vec_delay;
  logic  [VECTOR_LATENCY-1:0] vec_delay_valid;

  rbd_cordic_vector #(
      .WIDTH               (ACC_W),
      .ANGLE_W             (PHASE_W),
      .ITERATIONS          (VECTOR_ITERATIONS),
      .ITERATIONS_PER_STAGE(VECTOR_PER_STAGE)
  ) u_vector (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (p_valid),
      .in_x         (p_side.rot_x),
      .in_y         (p_side.rot_y),
      .out_valid    (vec_out_valid),
      .out_magnitude(unused_magnitude),
      .out_angle    (vec_angle)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) vec_delay_valid <= '0;
    else vec_delay_valid <= {vec_delay_valid[VECTOR_LATENCY-2:0], p_valid};
  end

  always_ff @(posedge clk) begin
    vec_delay[0] <= p_side;
    for (int k = 1; k < VECTOR_LATENCY; k++) vec_delay[k] <= vec_delay[k-1];
  end

  assign vec_side = vec_delay[VECTOR_LATENCY-1];
  assign vec_side_ahead = vec_delay[VECTOR_LATENCY-2];

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_rotate_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      rot_out_valid == rot_delay_valid[ROTATE_LATENCY-1]);
  a_vector_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      vec_out_valid == vec_delay_valid[VECTOR_LATENCY-1]);
`endif

endmodule
