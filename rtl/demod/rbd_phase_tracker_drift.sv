// ============================================================================
// rbd_phase_tracker_drift.sv : per-context drift sum and its angle
// ============================================================================

module rbd_phase_tracker_drift
  import rbd_pkg::*;
  import rbd_phase_tracker_pkg::*;
#(
    parameter int CONTEXTS = 64
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  rbd_tag_t                           ctx_tag     [CONTEXTS],
    // Preamble prior
    input  logic                               prior_valid,
    input  rbd_tag_t                           prior_tag,
    input  drift_sum_t                         prior_sum,
    // Final test of a set-up job
    input  logic                               commit_valid,
    input  logic        [$clog2(CONTEXTS)-1:0] commit_ctx,
    input  logic                               commit_add,
    input  logic signed [       PRODUCT_W-1:0] commit_x,
    input  logic signed [       PRODUCT_W-1:0] commit_y,
    // State seen by the jobs
    output drift_sum_t                         sum_x       [CONTEXTS],
    output drift_sum_t                         sum_y       [CONTEXTS],
    output logic        [                 3:0] products    [CONTEXTS],
    output turn_t                              drift       [CONTEXTS],
    output logic        [        CONTEXTS-1:0] drift_ready
);

  localparam int CTX_BITS = $clog2(CONTEXTS);
  localparam int DRIFT_LATENCY = PHASE_W + 2;

  typedef logic [CTX_BITS-1:0] ctx_t;

  logic       [CONTEXTS-1:0] dirty;
  logic       [CONTEXTS-1:0] settled;

  // ==========================================================================
  // Angle of a changed sum
  // ==========================================================================

  logic                      pick_any;
  ctx_t                      pick;
  logic                      issue;
  ctx_t                      issue_ctx;
  rbd_tag_t                  issue_tag;
  drift_sum_t                issue_x;
  drift_sum_t                issue_y;

  always_comb begin
    pick_any = 1'b0;
    pick     = '0;
    for (int c = CONTEXTS - 1; c >= 0; c--) begin
      if (dirty[c]) begin
        pick_any = 1'b1;
        pick     = ctx_t'(c);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) issue <= 1'b0;
    else issue <= pick_any;
  end

  always_ff @(posedge clk) begin
    issue_ctx <= pick;
    issue_tag <= ctx_tag[pick];
    issue_x   <= sum_x[pick];
    issue_y   <= sum_y[pick];
  end

  typedef struct packed {
    ctx_t     ctx;
    rbd_tag_t tag;
  } side_t;

  logic                      out_valid;
  turn_t                     out_angle;
  side_t [DRIFT_LATENCY-1:0] delay;
  side_t                     out_side;
  logic  [        DRIFT_W:0] unused_magnitude;

  rbd_cordic_vector #(
      .WIDTH               (DRIFT_W),
      .ANGLE_W             (PHASE_W),
      .ITERATIONS          (PHASE_W),
      .ITERATIONS_PER_STAGE(1)
  ) u_vector (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (issue),
      .in_x         (issue_x),
      .in_y         (issue_y),
      .out_valid    (out_valid),
      .out_magnitude(unused_magnitude),
      .out_angle    (out_angle)
  );

  always_ff @(posedge clk) begin
    delay[0] <= '{ctx: issue_ctx, tag: issue_tag};
    for (int k = 1; k < DRIFT_LATENCY; k++) delay[k] <= delay[k-1];
  end

  assign out_side = delay[DRIFT_LATENCY-1];

  // ==========================================================================
  // State
  // ==========================================================================

  logic prior_live;
  assign prior_live = prior_valid && ctx_tag[prior_tag.ctx] == prior_tag;

  // A sum that changes again while its angle is formed stays dirty, and
  // the stale angle is dropped
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dirty   <= '0;
      settled <= '0;
    end else begin
      if (pick_any) dirty[pick] <= 1'b0;
      if (out_valid && ctx_tag[out_side.ctx] == out_side.tag && !dirty[out_side.ctx])
        settled[out_side.ctx] <= 1'b1;
      if (commit_valid) begin
        dirty[commit_ctx]   <= 1'b1;
        settled[commit_ctx] <= 1'b0;
      end
      if (prior_live) begin
        dirty[prior_tag.ctx]   <= 1'b1;
        settled[prior_tag.ctx] <= 1'b0;
      end
    end
  end

  assign drift_ready = settled & ~dirty;

  always_ff @(posedge clk) begin
    if (out_valid) drift[out_side.ctx] <= out_angle;
    if (commit_valid && commit_add) begin
      sum_x[commit_ctx]    <= sum_x[commit_ctx] + DRIFT_W'(commit_x);
      sum_y[commit_ctx]    <= sum_y[commit_ctx] + DRIFT_W'(commit_y);
      products[commit_ctx] <= products[commit_ctx] == 4'hF ? 4'hF : products[commit_ctx] + 1'b1;
    end
    if (prior_live) begin
      sum_x[prior_tag.ctx]    <= prior_sum;
      sum_y[prior_tag.ctx]    <= '0;
      products[prior_tag.ctx] <= '0;
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^{unused_magnitude};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_commit_not_with_prior :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(commit_valid && prior_live && prior_tag.ctx == commit_ctx));
  a_commit_clears_ready :
  assert property (@(posedge clk) disable iff (!rst_n) commit_valid |=> !drift_ready[$past(
      commit_ctx
  )]);
`endif

endmodule
