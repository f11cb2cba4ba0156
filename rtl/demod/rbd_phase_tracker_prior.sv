// ============================================================================
// rbd_phase_tracker_prior.sv : Es/N0 class and drift prior of the preamble
// ============================================================================

module rbd_phase_tracker_prior
  import rbd_pkg::*;
  import rbd_phase_tracker_pkg::*;
#(
    parameter int IN_FLIGHT = 4
) (
    input  logic                          clk,
    input  logic                          rst_n,
    // Preamble phasor and energy from the state word
    input  logic                          preamble_valid,
    input  rbd_tag_t                      preamble_tag,
    input  logic signed    [  ZP_W-1:0]   preamble_x,
    input  logic signed    [  ZP_W-1:0]   preamble_y,
    input  logic           [ENERGY_W-1:0] preamble_energy,
    // Drift of the prior through the shared vector
    output logic                          drift_valid,
    input  logic                          drift_ready,
    output drift_sum_t                    drift_x,
    input  logic                          drift_out_valid,
    input  turn_t                         drift_out_angle,
    // Es/N0 class, drift prior and its angle
    output logic                          prior_valid,
    output measure_item_t                 prior
);

  localparam int LEVEL_W = POWER_W + 10;

  // ==========================================================================
  // Es/N0 class and drift prior
  // ==========================================================================

  logic                                 p1_valid;
  rbd_tag_t                             p1_tag;
  logic     [ POWER_W-1:0]              p1_power;
  logic     [ENERGY_W-1:0]              p1_energy;
  logic                                 p2_valid;
  rbd_tag_t                             p2_tag;
  logic     [ LEVEL_W-1:0]              p2_level;
  logic     [ CLASSES-2:0][LEVEL_W-1:0] p2_bound;
  logic     [POWER_W+15:0]              p2_prior;
  logic                                 p3_valid;
  rbd_tag_t                             p3_tag;
  logic     [ CLASSES-2:0]              p3_pass;
  logic     [POWER_W+15:0]              p3_prior;
  logic                                 p4_valid;
  measure_item_t                        p4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid <= 1'b0;
      p2_valid <= 1'b0;
      p3_valid <= 1'b0;
      p4_valid <= 1'b0;
    end else begin
      p1_valid <= preamble_valid;
      p2_valid <= p1_valid;
      p3_valid <= p2_valid;
      p4_valid <= p3_valid;
    end
  end

  // The class thresholds are scaled by the energy a clock before the compare
  // to keep the products out of the compare path
  always_ff @(posedge clk) begin
    p1_tag    <= preamble_tag;
    p1_power  <= unsigned'(POWER_W'(preamble_x * preamble_x)) +
        unsigned'(POWER_W'(preamble_y * preamble_y));
    p1_energy <= preamble_energy;
    p2_tag    <= p1_tag;
    p2_level  <= LEVEL_W'(p1_power) << 10;
    p2_prior  <= (POWER_W + 16)'(p1_power) * (POWER_W + 16)'(unsigned'(W_DRIFT));
    for (int j = 0; j < CLASSES - 1; j++) begin
      p2_bound[j] <= LEVEL_W'(p1_energy) * LEVEL_W'(CLASS_THRESHOLD[j]);
    end
    p3_tag   <= p2_tag;
    p3_prior <= p2_prior;
    for (int j = 0; j < CLASSES - 1; j++) p3_pass[j] <= p2_level >= p2_bound[j];
  end

  always_ff @(posedge clk) begin
    p4            <= '0;
    p4.kind       <= MEASURE_PRIOR;
    p4.tag        <= p3_tag;
    p4.x          <= signed'(DRIFT_W'(p3_prior >> 16));
    p4.esn0_class <= class_t'($countones(p3_pass));
  end

  // ==========================================================================
  // Drift of the prior
  // ==========================================================================

  // The prior waits for its angle in order, and the state RAM keeps at most
  // IN_FLIGHT priors open, so neither queue fills
  logic                                     wait_valid;
  logic                                     wait_in_ready;
  measure_item_t                            wait_head;
  logic                                     ask_in_ready;
  logic          [$clog2(IN_FLIGHT+1)-1:0] unused_wait_level;
  logic          [$clog2(IN_FLIGHT+1)-1:0] unused_ask_level;

  rbd_fifo #(
      .T    (measure_item_t),
      .DEPTH(IN_FLIGHT)
  ) u_waiting (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (p4_valid),
      .in_ready (wait_in_ready),
      .in_data  (p4),
      .out_valid(wait_valid),
      .out_ready(drift_out_valid),
      .out_data (wait_head),
      .level    (unused_wait_level)
  );

  rbd_fifo #(
      .T    (drift_sum_t),
      .DEPTH(IN_FLIGHT)
  ) u_asking (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (p4_valid),
      .in_ready (ask_in_ready),
      .in_data  (p4.x),
      .out_valid(drift_valid),
      .out_ready(drift_ready),
      .out_data (drift_x),
      .level    (unused_ask_level)
  );

  always_comb begin
    prior       = wait_head;
    prior.angle = drift_out_angle;
  end

  assign prior_valid = drift_out_valid;

  logic unused_inputs;
  assign unused_inputs = ^{unused_wait_level, unused_ask_level};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_waiting_room :
  assert property (@(posedge clk) disable iff (!rst_n) p4_valid |-> wait_in_ready && ask_in_ready);
  a_angle_waited :
  assert property (@(posedge clk) disable iff (!rst_n) drift_out_valid |-> wait_valid);
`endif

endmodule
