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
  logic                       grant_symbol;
  logic       [SREGION_W-1:0] grant_region;
  logic       [          3:0] queue_in_valid;
  logic       [          3:0] queue_in_ready;

  assign grant_symbol   = region_grant_valid && region_grant.pool == POOL_SYMBOL;
  assign grant_region   = region_grant.region;
  assign grant_llr_live = region_grant_valid && region_grant.pool == POOL_LLR &&
      ctx_tag[region_grant.tag.ctx] == region_grant.tag;

  always_comb begin
    start_item       = '0;
    start_item.kind  = ITEM_START;
    start_item.tag   = start_tag;
    start_item.value = 16'(start_data_len);
  end

  assign queue_in_valid = {
    seg_valid && live[seg_tag.ctx] && ctx_tag[seg_tag.ctx] == seg_tag,
    angle_valid && live[angle_tag.ctx] && ctx_tag[angle_tag.ctx] == angle_tag,
    grant_symbol,
    est_valid
  };

  // Each queue keeps only the fields of its own kind
  localparam int TAG_W = $bits(rbd_tag_t);
  localparam int WIDTH_OF[4] = '{
      TAG_W + 2 * PHASE_W,
      TAG_W + SREGION_W,
      TAG_W + 1 + BLOCK_W + PHASE_W,
      TAG_W + 1 + BLOCK_W + PHASE_W + SLIP_W
  };

  for (genvar q = 0; q < 4; q++) begin : g_queue
    localparam int DEPTH = q < 2 ? QUEUE_DEPTH : EVENT_DEPTH;
    localparam int WIDTH = WIDTH_OF[q];

    logic [      WIDTH-1:0] queue_in;
    logic [      WIDTH-1:0] queue_out;
    logic [$clog2(DEPTH+1)-1:0] unused_level;

    if (q == 0) begin : g_est
      assign queue_in = {est_tag, est_phase0, unsigned'(est_freq)};
      always_comb begin
        queue_head[q]       = '0;
        queue_head[q].kind  = ITEM_EST;
        {queue_head[q].tag, queue_head[q].angle, queue_head[q].value} = queue_out;
      end
    end else if (q == 1) begin : g_grant
      assign queue_in = {region_grant.tag, grant_region};
      always_comb begin
        queue_head[q]      = '0;
        queue_head[q].kind = ITEM_GRANT;
        {queue_head[q].tag, queue_head[q].value[SREGION_W-1:0]} = queue_out;
      end
    end else if (q == 2) begin : g_angle
      assign queue_in = {angle_tag, angle_preamble, angle_block, angle};
      always_comb begin
        queue_head[q]      = '0;
        queue_head[q].kind = ITEM_ANGLE;
        {queue_head[q].tag, queue_head[q].flag, queue_head[q].block, queue_head[q].angle} = queue_out;
      end
    end else begin : g_segment
      assign queue_in = {seg_tag, seg_slip, seg_block, seg_phase, seg_slips};
      always_comb begin
        queue_head[q]      = '0;
        queue_head[q].kind = ITEM_SEGMENT;
        {queue_head[q].tag, queue_head[q].flag, queue_head[q].block, queue_head[q].angle,
         queue_head[q].value[SLIP_W-1:0]} = queue_out;
      end
    end

    rbd_fifo #(
        .T    (logic [WIDTH-1:0]),
        .DEPTH(DEPTH)
    ) u_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (queue_in_valid[q]),
        .in_ready (queue_in_ready[q]),
        .in_data  (queue_in),
        .out_valid(queue_valid[q]),
        .out_ready(queue_pop[q]),
        .out_data (queue_out),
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
