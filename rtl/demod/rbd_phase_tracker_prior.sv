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
  // Preamble power
  // ==========================================================================

  typedef struct packed {
    rbd_tag_t              tag;
    logic [ POWER_W-1:0]   power;
    logic [ENERGY_W-1:0]   energy;
  } power_t;

  logic   p1_valid;
  power_t p1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) p1_valid <= 1'b0;
    else p1_valid <= preamble_valid;
  end

  always_ff @(posedge clk) begin
    p1.tag    <= preamble_tag;
    p1.power  <= unsigned'(POWER_W'(preamble_x * preamble_x)) +
        unsigned'(POWER_W'(preamble_y * preamble_y));
    p1.energy <= preamble_energy;
  end

  // ==========================================================================
  // Es/N0 class, by a binary search over the thresholds
  // ==========================================================================

  // The class is the number of thresholds that the power reaches, and the
  // thresholds rise with the class, so four compares of one product each
  // find it. A search takes eight clocks, and at most IN_FLIGHT priors are
  // open, so they wait in a queue of that depth.
  logic                                 search_valid;
  logic                                 search_pop;
  power_t                               search;
  logic                                 search_in_ready;
  logic     [$clog2(IN_FLIGHT+1)-1:0]   unused_search_level;
  logic                                 searching;
  logic     [                  2:0]     search_step;
  class_t                               found;
  logic     [          LEVEL_W-1:0]     bound;
  logic                                 p4_valid;
  measure_item_t                        p4;

  rbd_fifo #(
      .T    (power_t),
      .DEPTH(IN_FLIGHT)
  ) u_search (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (p1_valid),
      .in_ready (search_in_ready),
      .in_data  (p1),
      .out_valid(search_valid),
      .out_ready(search_pop),
      .out_data (search),
      .level    (unused_search_level)
  );

  // Step 2k forms the product of bit 3 - k, step 2k + 1 compares it
  logic [1:0] bit_index;
  class_t     probe;
  logic       reached;

  assign bit_index  = 2'(unsigned'(3 - int'(search_step[2:1])));
  assign probe      = found | class_t'((1 << bit_index) - 1);
  assign reached    = (LEVEL_W'(search.power) << 10) >= bound;
  assign search_pop = searching && search_step == 3'd7;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      searching   <= 1'b0;
      search_step <= '0;
      p4_valid    <= 1'b0;
    end else begin
      p4_valid <= search_pop;
      if (search_pop) begin
        searching <= 1'b0;
      end else if (searching) begin
        search_step <= search_step + 1'b1;
      end else if (search_valid) begin
        searching   <= 1'b1;
        search_step <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!searching) found <= '0;
    else if (search_step[0] && reached) found <= found | class_t'(1 << bit_index);
    if (searching && !search_step[0]) bound <= LEVEL_W'(search.energy) * LEVEL_W'(CLASS_THRESHOLD[probe]);
  end

  always_comb begin
    p4            = '0;
    p4.kind       = MEASURE_PRIOR;
    p4.tag        = search.tag;
    p4.x          = signed'(DRIFT_W'(((POWER_W + 16)'(search.power) * (POWER_W + 16)'(unsigned'(W_DRIFT))) >> 16));
    p4.esn0_class = search_step[0] && reached ? found | class_t'(1 << bit_index) : found;
  end

  measure_item_t p4_held;

  always_ff @(posedge clk) if (search_pop) p4_held <= p4;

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
      .in_data  (p4_held),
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
      .in_data  (p4_held.x),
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
  assign unused_inputs = ^{unused_wait_level, unused_ask_level, unused_search_level};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_search_room :
  assert property (@(posedge clk) disable iff (!rst_n) p1_valid |-> search_in_ready);
  a_waiting_room :
  assert property (@(posedge clk) disable iff (!rst_n) p4_valid |-> wait_in_ready && ask_in_ready);
  a_angle_waited :
  assert property (@(posedge clk) disable iff (!rst_n) drift_out_valid |-> wait_valid);
`endif

endmodule
