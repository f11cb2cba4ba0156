// ============================================================================
// rbd_equiv_ingress_small.sv : ingress at two carriers
// ============================================================================

module rbd_equiv_ingress_small
  import rbd_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  rbd_ctrl_t                ctrl,
    input  logic                     sweep_done,
    input  logic                     s_axis_tvalid,
    output logic                     s_axis_tready,
    input  logic      [    IQ_W-1:0] s_axis_tdata,
    input  logic      [CARRIER_W-1:0] s_axis_tuser,
    input  logic      [  SLOT_W-1:0] slot_count,
    input  logic                     window_valid,
    input  rbd_win_req_t             window,
    output logic                     ring_wr_valid,
    output rbd_ring_wr_t             ring_wr,
    output logic      [SCOUNT_W-1:0] sample_count   [2],
    output logic      [SCOUNT_W-1:0] input_count    [2],
    output logic      [SCOUNT_W-1:0] slot_base      [2],
    output logic      [  SLOT_W-1:0] slot_base_slot [2],
    output logic      [         1:0] slot_base_valid,
    output logic      [         1:0] stall,
    output logic      [METRIC_W-1:0] noise_floor    [2],
    output logic      [        31:0] dropped_count,
    output logic                     input_error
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

  rbd_ingress #(
      .CFG(CFG)
  ) u_ingress (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctrl           (ctrl),
      .sweep_done     (sweep_done),
      .s_axis_tvalid  (s_axis_tvalid),
      .s_axis_tready  (s_axis_tready),
      .s_axis_tdata   (s_axis_tdata),
      .s_axis_tuser   (s_axis_tuser),
      .slot_count     (slot_count),
      .window_valid   (window_valid),
      .window         (window),
      .ring_wr_valid  (ring_wr_valid),
      .ring_wr        (ring_wr),
      .sample_count   (sample_count),
      .input_count    (input_count),
      .slot_base      (slot_base),
      .slot_base_slot (slot_base_slot),
      .slot_base_valid(slot_base_valid),
      .stall          (stall),
      .noise_floor    (noise_floor),
      .dropped_count  (dropped_count),
      .input_error    (input_error)
  );

endmodule
