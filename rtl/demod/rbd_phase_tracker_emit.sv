// ============================================================================
// rbd_phase_tracker_emit.sv : emission order, interpolation and derotation
// ============================================================================

module rbd_phase_tracker_emit
  import rbd_pkg::*;
  import rbd_phase_tracker_pkg::*;
#(
    parameter int CONTEXTS  = 64,
    parameter int OUT_DEPTH = 24
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic            [        CONTEXTS-1:0] live,
    input  rbd_tag_t                               ctx_tag           [CONTEXTS],
    input  logic            [          DLEN_W-1:0] ctx_data_len      [CONTEXTS],
    input  block_t                                 ctx_blocks        [CONTEXTS],
    input  logic signed     [          FREQ_W-1:0] ctx_freq          [CONTEXTS],
    input  turn_t                                  ctx_phase0        [CONTEXTS],
    input  logic            [       SREGION_W-1:0] ctx_region        [CONTEXTS],
    input  logic                                   start_valid,
    input  logic            [$clog2(CONTEXTS)-1:0] start_ctx,
    // Measured angles and smoothed phases
    input  logic                                   angle_valid,
    input  rbd_tag_t                               angle_tag,
    input  logic                                   angle_preamble,
    input  block_t                                 angle_block,
    input  turn_t                                  angle,
    input  logic                                   seg_valid,
    input  rbd_tag_t                               seg_tag,
    input  block_t                                 seg_block,
    input  turn_t                                  seg_phase,
    input  logic                                   seg_slip,
    input  logic            [          SLIP_W-1:0] slip_count        [CONTEXTS],
    // LLR region
    input  logic                                   region_grant_valid,
    input  rbd_region_t                            region_grant,
    output logic                                   region_req_valid,
    input  logic                                   region_req_ready,
    output rbd_region_req_t                        region_req,
    // Symbol buffer
    output logic                                   symbuf_rd_valid,
    output rbd_symbuf_rd_t                         symbuf_rd,
    input  rbd_symbuf_rsp_t                        symbuf_rsp,
    output logic                                   sym_freed_valid,
    output rbd_sym_count_t                         sym_freed,
    // Derotated symbols
    output logic                                   out_valid,
    output rbd_tag_t                               out_tag,
    output rbd_sym_kind_e                          out_kind,
    output logic                                   out_last,
    output logic signed     [        SAMPLE_W-1:0] out_x,
    output logic signed     [        SAMPLE_W-1:0] out_y,
    input  logic                                   out_pop,
    // Burst end
    output logic                                   done_valid,
    output rbd_tag_t                               done_tag,
    output logic            [       SREGION_W-1:0] done_region,
    output logic            [          SLIP_W-1:0] done_slips
);

  localparam int CTX_BITS = $clog2(CONTEXTS);
  localparam int PREPARED = 4;
  localparam int URGENT_BLOCKS = 6;

  typedef logic [CTX_BITS-1:0] ctx_t;

  // ==========================================================================
  // Per-context emission state
  // ==========================================================================

  piece_e                           piece          [CONTEXTS];
  block_t                           piece_block    [CONTEXTS];
  turn_t                            phase_prev     [CONTEXTS];
  turn_t                            preamble_angle [CONTEXTS];
  block_t                           measured       [CONTEXTS];
  block_t                           set_up         [CONTEXTS];
  logic   [           CONTEXTS-1:0] preamble_ready;
  logic   [           CONTEXTS-1:0] busy;
  logic   [           CONTEXTS-1:0] llr_wanted;
  logic   [           CONTEXTS-1:0] llr_asked;
  logic   [           CONTEXTS-1:0] llr_granted;

  // ==========================================================================
  // Angle and phase rings
  // ==========================================================================

  logic                             theta_rd_en;
  logic   [  CTX_BITS+Z_RING_W-1:0] theta_rd_addr;
  turn_t                            theta_rd_data;
  logic                             seg_rd_en;
  logic   [CTX_BITS+SEG_RING_W-1:0] seg_rd_addr;
  logic   [              PHASE_W:0] seg_rd_data;
  logic                             angle_live;
  logic                             seg_live;

  assign angle_live = angle_valid && live[angle_tag.ctx] && ctx_tag[angle_tag.ctx] == angle_tag;
  assign seg_live   = seg_valid && live[seg_tag.ctx] && ctx_tag[seg_tag.ctx] == seg_tag;

  rbd_ram_2p #(
      .WIDTH(PHASE_W),
      .DEPTH(CONTEXTS * Z_RING)
  ) u_theta (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (angle_live && !angle_preamble),
      .wr_addr({angle_tag.ctx, angle_block[Z_RING_W-1:0]}),
      .wr_data(angle),
      .rd_en  (theta_rd_en),
      .rd_addr(theta_rd_addr),
      .rd_data(theta_rd_data)
  );

  rbd_ram_2p #(
      .WIDTH(PHASE_W + 1),
      .DEPTH(CONTEXTS * SEG_RING)
  ) u_segment (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (seg_live),
      .wr_addr({seg_tag.ctx, seg_block[SEG_RING_W-1:0]}),
      .wr_data({seg_slip, seg_phase}),
      .rd_en  (seg_rd_en),
      .rd_addr(seg_rd_addr),
      .rd_data(seg_rd_data)
  );

  // ==========================================================================
  // Piece choice
  // ==========================================================================

  logic [CONTEXTS-1:0] eligible;
  logic [CONTEXTS-1:0] urgent;
  logic [CONTEXTS-1:0] unused_grant;
  ctx_t                pick_ctx;
  logic                pick;
  logic [         2:0] outstanding;
  logic                prepared_ready;

  // A context is urgent once its region holds about six blocks behind the
  // piece it waits to send, which leaves it about 50 writes of room
  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      logic [BLOCK_W:0] seen;
      logic [BLOCK_W:0] base;
      logic             ready;
      seen = {1'b0, measured[c]};
      base = {1'b0, piece_block[c]};
      case (piece[c])
        PIECE_PREAMBLE: begin
          ready     = preamble_ready[c];
          urgent[c] = seen >= (BLOCK_W + 1)'(unsigned'(URGENT_BLOCKS - 2));
        end
        PIECE_FIRST: begin
          ready     = measured[c] > piece_block[c];
          urgent[c] = seen >= (BLOCK_W + 1)'(unsigned'(URGENT_BLOCKS));
        end
        PIECE_DATA: begin
          ready     = set_up[c] > piece_block[c] && llr_granted[c];
          urgent[c] = seen >= base + (BLOCK_W + 1)'(unsigned'(URGENT_BLOCKS));
        end
        PIECE_PILOT: begin
          ready     = measured[c] > piece_block[c];
          urgent[c] = seen >= base + (BLOCK_W + 1)'(unsigned'(URGENT_BLOCKS - LOOKAHEAD));
        end
        PIECE_DONE: begin
          ready     = 1'b0;
          urgent[c] = 1'b0;
        end
        default: begin
          ready     = 1'b0;
          urgent[c] = 1'b0;
        end
      endcase
      eligible[c] = live[c] && ready;
    end
  end

  // The pick works on the readiness of the clock before, so that the
  // arbiter starts from flops. A context picked in that clock is already
  // marked busy and drops out here. Urgent contexts are served first.
  logic [CONTEXTS-1:0] eligible_held;
  logic [CONTEXTS-1:0] urgent_held;
  logic [CONTEXTS-1:0] request_urgent;
  logic [CONTEXTS-1:0] request;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eligible_held <= '0;
      urgent_held   <= '0;
    end else begin
      eligible_held <= eligible;
      urgent_held   <= eligible & urgent;
    end
  end

  assign request_urgent = urgent_held & ~busy & live;
  assign request = request_urgent != '0 ? request_urgent : eligible_held & ~busy & live;
  assign pick = request != '0 && outstanding < 3'(unsigned'(PREPARED));

  rbd_rr_arbiter #(
      .N(CONTEXTS)
  ) u_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (request),
      .advance    (pick),
      .grant      (unused_grant),
      .grant_index(pick_ctx)
  );

  // Next piece of the picked context
  piece_e pick_next;
  block_t pick_next_block;

  always_comb begin
    block_t blocks;
    block_t block;
    blocks          = ctx_blocks[pick_ctx];
    block           = piece_block[pick_ctx];
    pick_next       = piece[pick_ctx];
    pick_next_block = block;
    case (piece[pick_ctx])
      PIECE_PREAMBLE: begin
        pick_next       = PIECE_FIRST;
        pick_next_block = '0;
      end
      PIECE_FIRST: begin
        if (block == blocks - 1'b1 || block == block_t'(LOOKAHEAD)) begin
          pick_next       = PIECE_DATA;
          pick_next_block = '0;
        end else begin
          pick_next_block = block + 1'b1;
        end
      end
      PIECE_DATA: begin
        if (block == blocks - 1'b1) begin
          pick_next = PIECE_DONE;
        end else if (block + block_t'(LOOKAHEAD + 1) <= blocks - 1'b1) begin
          pick_next       = PIECE_PILOT;
          pick_next_block = block + block_t'(LOOKAHEAD + 1);
        end else begin
          pick_next_block = block + 1'b1;
        end
      end
      PIECE_PILOT: begin
        pick_next       = PIECE_DATA;
        pick_next_block = block - block_t'(LOOKAHEAD);
      end
      PIECE_DONE: ;
      default: ;
    endcase
  end

  // ==========================================================================
  // Run preparation
  // ==========================================================================

  logic                   p0_valid;
  ctx_t                   p0_ctx;
  rbd_tag_t               p0_tag;
  piece_e                 p0_piece;
  block_t                 p0_block;
  logic      [DLEN_W-1:0] p0_data_len;
  block_t                 p0_blocks;
  logic                   p1_valid;
  geometry_t              p1;
  logic                   p2_valid;
  geometry_t              p2;
  logic                   p3_valid;
  geometry_t              p3;
  turn_t                  p3_theta;
  logic      [ PHASE_W:0] p3_segment;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p0_valid <= 1'b0;
      p1_valid <= 1'b0;
      p2_valid <= 1'b0;
      p3_valid <= 1'b0;
    end else begin
      p0_valid <= pick;
      p1_valid <= p0_valid;
      p2_valid <= p1_valid;
      p3_valid <= p2_valid;
    end
  end

  always_ff @(posedge clk) begin
    p0_ctx      <= pick_ctx;
    p0_tag      <= ctx_tag[pick_ctx];
    p0_piece    <= piece[pick_ctx];
    p0_block    <= piece_block[pick_ctx];
    p0_data_len <= ctx_data_len[pick_ctx];
    p0_blocks   <= ctx_blocks[pick_ctx];
  end

  always_ff @(posedge clk) begin
    logic   [    DLEN_W-1:0] data_len;
    block_t                  blocks;
    block_t                  block;
    logic   [HALF_POS_W-1:0] target;
    data_len = p0_data_len;
    blocks   = p0_blocks;
    block    = p0_block;
    target   = pilot_centre(block, data_len);
    p1 <= '0;
    p1.ctx <= p0_ctx;
    p1.tag <= p0_tag;
    p1.piece <= p0_piece;
    p1.block <= block;
    p1.anchor <= block == '0 ? PREAMBLE_CENTRE : pilot_centre(block - 1'b1, data_len);
    p1.span <= 8'(target - (block == '0 ? PREAMBLE_CENTRE : pilot_centre(block - 1'b1, data_len)));
    case (p0_piece)
      PIECE_PREAMBLE: begin
        p1.start        <= '0;
        p1.length       <= 6'(PREAMBLE_SYMBOLS - 1);
        p1.freed_counts <= 1'b1;
      end
      PIECE_FIRST: begin
        p1.start  <= pilot_pos(block, data_len);
        p1.length <= 6'(PILOT_SYMBOLS - 1);
        p1.freed  <= pos_t'(PREAMBLE_SYMBOLS);
      end
      PIECE_DATA: begin
        p1.start        <= segment_start(block);
        p1.length       <= segment_len(block, data_len) - 1'b1;
        p1.burst_end    <= block == blocks - 1'b1;
        p1.freed_counts <= 1'b1;
      end
      PIECE_PILOT, PIECE_DONE: begin
        p1.start  <= pilot_pos(block, data_len);
        p1.length <= 6'(PILOT_SYMBOLS - 1);
        p1.freed  <= segment_start(block - block_t'(LOOKAHEAD));
      end
      default: begin
        p1.start  <= pilot_pos(block, data_len);
        p1.length <= 6'(PILOT_SYMBOLS - 1);
        p1.freed  <= segment_start(block - block_t'(LOOKAHEAD));
      end
    endcase
  end

  assign theta_rd_en   = p1_valid;
  assign theta_rd_addr = {p1.ctx, p1.block[Z_RING_W-1:0]};
  assign seg_rd_en     = p1_valid;
  assign seg_rd_addr   = {p1.ctx, p1.block[SEG_RING_W-1:0]};

  // The ring words are taken into flops before they are used
  always_ff @(posedge clk) begin
    p2         <= p1;
    p3         <= p2;
    p3_theta   <= theta_rd_data;
    p3_segment <= seg_rd_data;
  end

  run_t  p3_run;
  turn_t p3_left;
  turn_t p3_right;
  turn_t p3_delta;

  assign p3_left  = p3.block == '0 ? preamble_angle[p3.ctx] : phase_prev[p3.ctx];
  assign p3_right = p3_segment[PHASE_W-1:0];
  assign p3_delta = p3_right - p3_left;

  always_comb begin
    p3_run = '0;
    p3_run.geometry = p3;
    p3_run.slip = p3_segment[PHASE_W];
    p3_run.right = p3_right;
    p3_run.slope = SLOPE_W'(signed'(p3_delta)) * SLOPE_W'(signed'({1'b0, SPAN_INVERSE[p3.span]}));
    case (p3.piece)
      PIECE_PREAMBLE:                       p3_run.left = preamble_angle[p3.ctx];
      PIECE_DATA:                           p3_run.left = p3_left;
      PIECE_FIRST, PIECE_PILOT, PIECE_DONE: p3_run.left = p3_theta;
      default:                              p3_run.left = p3_theta;
    endcase
  end

  logic                          prepared_valid;
  run_t                          prepared;
  logic                          prepared_pop;
  logic [$clog2(PREPARED+1)-1:0] prepared_level;

  rbd_fifo #(
      .T    (run_t),
      .DEPTH(PREPARED)
  ) u_prepared (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (p3_valid),
      .in_ready (prepared_ready),
      .in_data  (p3_run),
      .out_valid(prepared_valid),
      .out_ready(prepared_pop),
      .out_data (prepared),
      .level    (prepared_level)
  );

  // Runs picked and not yet taken by the engine
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) outstanding <= '0;
    else outstanding <= outstanding + 3'(pick) - 3'(prepared_pop);
  end

  // ==========================================================================
  // Run lanes and symbol pipeline
  // ==========================================================================

  rbd_phase_tracker_lanes #(
      .CONTEXTS (CONTEXTS),
      .OUT_DEPTH(OUT_DEPTH)
  ) u_lanes (
      .clk            (clk),
      .rst_n          (rst_n),
      .live           (live),
      .ctx_tag        (ctx_tag),
      .ctx_freq       (ctx_freq),
      .ctx_phase0     (ctx_phase0),
      .ctx_region     (ctx_region),
      .slip_count     (slip_count),
      .prepared_valid (prepared_valid),
      .prepared       (prepared),
      .prepared_pop   (prepared_pop),
      .symbuf_rd_valid(symbuf_rd_valid),
      .symbuf_rd      (symbuf_rd),
      .symbuf_rsp     (symbuf_rsp),
      .sym_freed_valid(sym_freed_valid),
      .sym_freed      (sym_freed),
      .out_valid      (out_valid),
      .out_tag        (out_tag),
      .out_kind       (out_kind),
      .out_last       (out_last),
      .out_x          (out_x),
      .out_y          (out_y),
      .out_pop        (out_pop),
      .done_valid     (done_valid),
      .done_tag       (done_tag),
      .done_region    (done_region),
      .done_slips     (done_slips)
  );

  // ==========================================================================
  // LLR region request
  // ==========================================================================

  logic [CONTEXTS-1:0] asking;
  ctx_t                ask_ctx;
  logic                ask_any;

  always_comb begin
    asking  = llr_wanted & ~llr_asked & ~llr_granted & live;
    ask_any = asking != '0;
    ask_ctx = '0;
    for (int c = CONTEXTS - 1; c >= 0; c--) if (asking[c]) ask_ctx = ctx_t'(c);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) region_req_valid <= 1'b0;
    else if (region_req_valid && region_req_ready) region_req_valid <= 1'b0;
    else if (!region_req_valid && ask_any) region_req_valid <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!region_req_valid) begin
      region_req.tag  <= ctx_tag[ask_ctx];
      region_req.pool <= POOL_LLR;
    end
  end

  // ==========================================================================
  // State updates
  // ==========================================================================

  logic grant_live;
  assign grant_live = region_grant_valid && region_grant.pool == POOL_LLR &&
      ctx_tag[region_grant.tag.ctx] == region_grant.tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      preamble_ready <= '0;
      busy           <= '0;
      llr_wanted     <= '0;
      llr_asked      <= '0;
      llr_granted    <= '0;
    end else begin
      if (pick) busy[pick_ctx] <= 1'b1;
      if (p3_valid) busy[p3.ctx] <= 1'b0;
      if (pick && pick_next == PIECE_DATA && piece[pick_ctx] == PIECE_FIRST)
        llr_wanted[pick_ctx] <= 1'b1;
      if (region_req_valid && region_req_ready) llr_asked[region_req.tag.ctx] <= 1'b1;
      if (grant_live) llr_granted[region_grant.tag.ctx] <= 1'b1;
      if (angle_live && angle_preamble) preamble_ready[angle_tag.ctx] <= 1'b1;
      if (start_valid) begin
        preamble_ready[start_ctx] <= 1'b0;
        busy[start_ctx]           <= 1'b0;
        llr_wanted[start_ctx]     <= 1'b0;
        llr_asked[start_ctx]      <= 1'b0;
        llr_granted[start_ctx]    <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pick) begin
      piece[pick_ctx]       <= pick_next;
      piece_block[pick_ctx] <= pick_next_block;
    end
    if (p3_valid && p3.piece == PIECE_DATA) phase_prev[p3.ctx] <= p3_right;
    if (angle_live && angle_preamble) preamble_angle[angle_tag.ctx] <= angle;
    if (angle_live && !angle_preamble) measured[angle_tag.ctx] <= angle_block + 1'b1;
    if (seg_live) set_up[seg_tag.ctx] <= seg_block + 1'b1;
    if (start_valid) begin
      piece[start_ctx]       <= PIECE_PREAMBLE;
      piece_block[start_ctx] <= '0;
      measured[start_ctx]    <= '0;
      set_up[start_ctx]      <= '0;
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^{unused_grant, prepared_level, region_grant.region};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_prepared_room :
  assert property (@(posedge clk) disable iff (!rst_n) p3_valid |-> prepared_ready);
  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      region_req_valid && !region_req_ready |=> region_req_valid && $stable(
      region_req
  ));
  a_segment_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) seg_live |-> seg_block == set_up[seg_tag.ctx]);
`endif

endmodule
