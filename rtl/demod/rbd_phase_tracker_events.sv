// ============================================================================
// rbd_phase_tracker_events.sv : emission state updates from outside emission
// ============================================================================

module rbd_phase_tracker_events
  import rbd_pkg::*;
  import rbd_phase_tracker_pkg::*;
#(
    parameter int CONTEXTS = 64
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic               [CONTEXTS-1:0]   live,
    input  rbd_tag_t                            ctx_tag           [CONTEXTS],
    // Allocation
    input  rbd_tag_t                            start_tag,
    input  logic               [  DLEN_W-1:0]   start_data_len,
    input  logic                                est_valid,
    input  rbd_tag_t                            est_tag,
    input  logic signed        [  FREQ_W-1:0]   est_freq,
    input  turn_t                               est_phase0,
    input  logic                                region_grant_valid,
    input  rbd_region_t                         region_grant,
    // Measured angles and smoothed phases
    input  logic                                angle_valid,
    input  rbd_tag_t                            angle_tag,
    input  logic                                angle_preamble,
    input  block_t                              angle_block,
    input  turn_t                               angle,
    input  logic                                seg_valid,
    input  rbd_tag_t                            seg_tag,
    input  block_t                              seg_block,
    input  turn_t                               seg_phase,
    input  logic                                seg_slip,
    input  logic               [  SLIP_W-1:0]   seg_slips,
    // Updates for the emission state
    output emit_item_t                          start_item,
    output logic               [         3:0]   queue_valid,
    input  logic               [         3:0]   queue_pop,
    output emit_item_t                          queue_head        [4],
    output logic                                theta_wr_valid,
    output logic                                grant_llr_live
);

  localparam int QUEUE_DEPTH = 4;
  localparam int EVENT_DEPTH = 8;

  // A start is issued in its own clock. The others wait in order of
  // priority, so that an estimate and a grant are written before the
  // preamble angle that lets the context be picked.
  emit_item_t                           est_in;
  emit_item_t                           grant_in;
  emit_item_t                           angle_in;
  emit_item_t                           segment_in;
  logic                                 grant_symbol;
  logic       [                    3:0] queue_in_valid;
  logic       [                    3:0] queue_in_ready;

  assign grant_symbol   = region_grant_valid && region_grant.pool == POOL_SYMBOL;
  assign grant_llr_live = region_grant_valid && region_grant.pool == POOL_LLR &&
      ctx_tag[region_grant.tag.ctx] == region_grant.tag;

  always_comb begin
    start_item       = '0;
    start_item.kind  = ITEM_START;
    start_item.tag   = start_tag;
    start_item.value = 16'(start_data_len);
    est_in           = '0;
    est_in.kind      = ITEM_EST;
    est_in.tag       = est_tag;
    est_in.angle     = est_phase0;
    est_in.value     = unsigned'(est_freq);
    grant_in         = '0;
    grant_in.kind    = ITEM_GRANT;
    grant_in.tag     = region_grant.tag;
    grant_in.value   = 16'(region_grant.region);
    angle_in         = '0;
    angle_in.kind    = ITEM_ANGLE;
    angle_in.tag     = angle_tag;
    angle_in.flag    = angle_preamble;
    angle_in.block   = angle_block;
    angle_in.angle   = angle;
    segment_in       = '0;
    segment_in.kind  = ITEM_SEGMENT;
    segment_in.tag   = seg_tag;
    segment_in.flag  = seg_slip;
    segment_in.block = seg_block;
    segment_in.angle = seg_phase;
    segment_in.value = 16'(seg_slips);
  end

  assign queue_in_valid = {
    seg_valid && live[seg_tag.ctx] && ctx_tag[seg_tag.ctx] == seg_tag,
    angle_valid && live[angle_tag.ctx] && ctx_tag[angle_tag.ctx] == angle_tag,
    grant_symbol,
    est_valid
  };

  for (genvar q = 0; q < 4; q++) begin : g_queue
    localparam int DEPTH = q < 2 ? QUEUE_DEPTH : EVENT_DEPTH;

    emit_item_t                 queue_in;
    logic [$clog2(DEPTH+1)-1:0] unused_level;

    assign queue_in = q == 0 ? est_in : q == 1 ? grant_in : q == 2 ? angle_in : segment_in;

    rbd_fifo #(
        .T    (emit_item_t),
        .DEPTH(DEPTH)
    ) u_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (queue_in_valid[q]),
        .in_ready (queue_in_ready[q]),
        .in_data  (queue_in),
        .out_valid(queue_valid[q]),
        .out_ready(queue_pop[q]),
        .out_data (queue_head[q]),
        .level    (unused_level)
    );
  end

  assign theta_wr_valid = queue_in_valid[2] && !angle_preamble;

  logic unused_inputs;
  assign unused_inputs = ^{g_queue[0].unused_level, g_queue[1].unused_level,
                           g_queue[2].unused_level, g_queue[3].unused_level};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      (queue_in_valid & ~queue_in_ready) == '0);
`endif

endmodule
