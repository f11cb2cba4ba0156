// ============================================================================
// rbd_phase_tracker_run.sv : run geometry, phase rings and interpolation slope
// ============================================================================

module rbd_phase_tracker_run
  import rbd_pkg::*;
  import rbd_phase_tracker_pkg::*;
#(
    parameter int CONTEXTS = 64,
    parameter int PREPARED = 4
) (
    input  logic                                clk,
    input  logic                                rst_n,
    // Block angles
    input  logic                                theta_wr_valid,
    input  logic         [$clog2(CONTEXTS)-1:0] theta_wr_ctx,
    input  logic         [        Z_RING_W-1:0] theta_wr_index,
    input  turn_t                               theta_wr_angle,
    // Smoothed block phases
    input  logic                                segment_wr_valid,
    input  logic         [$clog2(CONTEXTS)-1:0] segment_wr_ctx,
    input  logic         [      SEG_RING_W-1:0] segment_wr_index,
    input  segment_t                            segment_wr,
    // Picked pieces
    input  logic                                request_valid,
    input  run_request_t                        request,
    // Prepared runs
    output logic                                prepared_valid,
    output run_t                                prepared,
    input  logic                                prepared_pop
);

  localparam int CTX_BITS = $clog2(CONTEXTS);
  localparam int THETA_DEPTH = CONTEXTS * Z_RING;
  localparam int SEGMENT_DEPTH = CONTEXTS * SEG_RING;
  localparam int RING_LATENCY = ram_read_latency(PHASE_W, THETA_DEPTH);

  // ==========================================================================
  // Angle and phase rings
  // ==========================================================================

  logic                             ring_rd_en;
  logic     [CTX_BITS+Z_RING_W-1:0] theta_rd_addr;
  turn_t                            theta_rd_data;
  logic   [CTX_BITS+SEG_RING_W-1:0] segment_rd_addr;
  segment_t                         segment_rd_data;

  rbd_ram_2p #(
      .WIDTH       (PHASE_W),
      .DEPTH       (THETA_DEPTH),
      .SIZE_LATENCY(1'b1)
  ) u_theta (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (theta_wr_valid),
      .wr_addr({theta_wr_ctx, theta_wr_index}),
      .wr_data(theta_wr_angle),
      .rd_en  (ring_rd_en),
      .rd_addr(theta_rd_addr),
      .rd_data(theta_rd_data)
  );

  rbd_ram_2p #(
      .WIDTH       ($bits(segment_t)),
      .DEPTH       (SEGMENT_DEPTH),
      .SIZE_LATENCY(1'b1)
  ) u_segment (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (segment_wr_valid),
      .wr_addr({segment_wr_ctx, segment_wr_index}),
      .wr_data(segment_wr),
      .rd_en  (ring_rd_en),
      .rd_addr(segment_rd_addr),
      .rd_data(segment_rd_data)
  );

  // ==========================================================================
  // Geometry
  // ==========================================================================

  logic                       r1_valid;
  geometry_t                  r1;
  turn_t                      r1_preamble_angle;
  burst_t                     r1_burst;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) r1_valid <= 1'b0;
    else r1_valid <= request_valid;
  end

  always_ff @(posedge clk) begin
    logic   [    DLEN_W-1:0] data_len;
    block_t                  blocks;
    block_t                  block;
    logic   [HALF_POS_W-1:0] target;
    logic   [HALF_POS_W-1:0] anchor;
    data_len = request.data_len;
    blocks   = block_count(data_len);
    block    = request.block;
    target   = pilot_centre(block, data_len);
    anchor   = block == '0 ? PREAMBLE_CENTRE : pilot_centre(block - 1'b1, data_len);
    r1 <= '0;
    r1.ctx <= request.tag.ctx;
    r1.tag <= request.tag;
    r1.piece <= request.piece;
    r1.block <= block;
    r1.anchor <= anchor;
    r1.span <= 8'(target - anchor);
    case (request.piece)
      PIECE_PREAMBLE: begin
        r1.start        <= '0;
        r1.length       <= 6'(PREAMBLE_SYMBOLS - 1);
        r1.freed_counts <= 1'b1;
      end
      PIECE_FIRST: begin
        r1.start  <= pilot_pos(block, data_len);
        r1.length <= 6'(PILOT_SYMBOLS - 1);
        r1.freed  <= pos_t'(PREAMBLE_SYMBOLS);
      end
      PIECE_DATA: begin
        r1.start        <= segment_start(block);
        r1.length       <= segment_len(block, data_len) - 1'b1;
        r1.burst_end    <= block == blocks - 1'b1;
        r1.freed_counts <= 1'b1;
      end
      PIECE_PILOT, PIECE_DONE: begin
        r1.start  <= pilot_pos(block, data_len);
        r1.length <= 6'(PILOT_SYMBOLS - 1);
        r1.freed  <= segment_start(block - block_t'(LOOKAHEAD));
      end
      default: begin
        r1.start  <= pilot_pos(block, data_len);
        r1.length <= 6'(PILOT_SYMBOLS - 1);
        r1.freed  <= segment_start(block - block_t'(LOOKAHEAD));
      end
    endcase
    r1_preamble_angle <= request.preamble_angle;
    r1_burst          <= request.burst;
  end

  assign ring_rd_en      = r1_valid;
  assign theta_rd_addr   = {r1.ctx, r1.block[Z_RING_W-1:0]};
  assign segment_rd_addr = {r1.ctx, r1.block[SEG_RING_W-1:0]};

  // ==========================================================================
  // Ring words, registered before they are used
  // ==========================================================================

  typedef struct packed {
    geometry_t geometry;
    turn_t     preamble_angle;
    burst_t    burst;
  } held_t;

  logic     [RING_LATENCY:0] held_valid;
  held_t    [RING_LATENCY:0] held;
  turn_t                     p_theta;
  segment_t                  p_segment;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) held_valid <= '0;
    else held_valid <= {held_valid[RING_LATENCY-1:0], r1_valid};
  end

  always_ff @(posedge clk) begin
    held[0] <= '{geometry: r1, preamble_angle: r1_preamble_angle, burst: r1_burst};
    for (int k = 1; k <= RING_LATENCY; k++) held[k] <= held[k-1];
    p_theta   <= theta_rd_data;
    p_segment <= segment_rd_data;
  end

  // ==========================================================================
  // Run
  // ==========================================================================

  logic      p_valid;
  held_t     p;
  run_t      p_run;
  turn_t     p_left;
  turn_t     p_delta;
  logic      prepared_ready;

  assign p_valid = held_valid[RING_LATENCY];
  assign p       = held[RING_LATENCY];
  assign p_left  = p.geometry.block == '0 ? p.preamble_angle : p_segment.left;
  assign p_delta = p_segment.phase - p_left;

  always_comb begin
    p_run              = '0;
    p_run.geometry     = p.geometry;
    p_run.burst        = p.burst;
    p_run.burst.slips  = p_segment.slips;
    p_run.slip         = p_segment.slip;
    p_run.right        = p_segment.phase;
    p_run.slope        = SLOPE_W'(signed'(p_delta)) *
        SLOPE_W'(signed'({1'b0, SPAN_INVERSE[p.geometry.span]}));
    case (p.geometry.piece)
      PIECE_PREAMBLE:                       p_run.left = p.preamble_angle;
      PIECE_DATA:                           p_run.left = p_left;
      PIECE_FIRST, PIECE_PILOT, PIECE_DONE: p_run.left = p_theta;
      default:                              p_run.left = p_theta;
    endcase
  end

  logic [$clog2(PREPARED+1)-1:0] unused_prepared_level;

  rbd_fifo #(
      .T    (run_t),
      .DEPTH(PREPARED)
  ) u_prepared (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (p_valid),
      .in_ready (prepared_ready),
      .in_data  (p_run),
      .out_valid(prepared_valid),
      .out_ready(prepared_pop),
      .out_data (prepared),
      .level    (unused_prepared_level)
  );

  logic unused_inputs;
  assign unused_inputs = ^{unused_prepared_level};

  // ==========================================================================
  // Assertions
  // ==========================================================================

  if (ram_read_latency($bits(segment_t), SEGMENT_DEPTH) != RING_LATENCY) begin : g_latency_error
    $error("rbd_phase_tracker_run: the rings must read in the same number of clocks");
  end

`ifndef SYNTHESIS
  a_prepared_room :
  assert property (@(posedge clk) disable iff (!rst_n) p_valid |-> prepared_ready);
`endif

endmodule
