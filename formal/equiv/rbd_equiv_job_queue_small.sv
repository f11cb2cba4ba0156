// ============================================================================
// rbd_equiv_job_queue_small.sv : job queue at four contexts for eqy
// ============================================================================

module rbd_equiv_job_queue_small
  import rbd_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  rbd_ctrl_t           ctrl,
    input  logic                sf_pulse,
    input  logic                job_valid,
    output logic                job_ready,
    input  rbd_job_t            job,
    input  logic                armed_valid,
    input  rbd_tag_t            armed,
    input  logic                kill_valid,
    input  rbd_kill_t           kill,
    input  logic                job_done_valid,
    input  rbd_job_done_t       job_done,
    input  logic          [3:0] group_free,
    output logic                dispatch_valid,
    input  logic                dispatch_ready,
    output rbd_dispatch_t       dispatch,
    output logic                claim_valid,
    input  logic                claim_ready,
    output rbd_claim_t          claim
);

  localparam rbd_cfg_t CFG = '{
      NUM_CARRIERS   : 2,
      NUM_CONTEXTS   : 4,
      SYMBUF_REGIONS : 4,
      SYMBUF_SYMBOLS : 256,
      LLR_REGIONS    : 4,
      LLR_REGION     : 8192,
      PLAN_ENTRIES   : 512,
      RING_SYMBOLS   : 256,
      Z_MAX          : 160,
      LANE_GROUPS    : 4,
      LLR_W          : 6,
      Q_W            : 8,
      R_W            : 6,
      STATUS_DEPTH   : 64
  };

  rbd_job_queue #(
      .CFG(CFG)
  ) u_queue (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctrl          (ctrl),
      .sf_pulse      (sf_pulse),
      .job_valid     (job_valid),
      .job_ready     (job_ready),
      .job           (job),
      .armed_valid   (armed_valid),
      .armed         (armed),
      .kill_valid    (kill_valid),
      .kill          (kill),
      .job_done_valid(job_done_valid),
      .job_done      (job_done),
      .group_free    (group_free),
      .dispatch_valid(dispatch_valid),
      .dispatch_ready(dispatch_ready),
      .dispatch      (dispatch),
      .claim_valid   (claim_valid),
      .claim_ready   (claim_ready),
      .claim         (claim)
  );

endmodule
