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
  localparam int ROTATE_LATENCY = (SAMPLE_W + 1) / 2 + 3;
  localparam int PREPARED = 4;
  localparam int CREDIT_W = $clog2(OUT_DEPTH + 1);
  localparam int LANES = 4;

  typedef logic [CTX_BITS-1:0] ctx_t;
  typedef logic [$clog2(LANES)-1:0] lane_t;

  typedef enum logic [2:0] {
    PIECE_PREAMBLE,
    PIECE_FIRST,
    PIECE_DATA,
    PIECE_PILOT,
    PIECE_DONE
  } piece_e;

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
  logic [CONTEXTS-1:0] unused_grant;
  ctx_t                pick_ctx;
  logic                pick;
  logic [         2:0] outstanding;
  logic                prepared_ready;

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      logic ready;
      case (piece[c])
        PIECE_PREAMBLE: ready = preamble_ready[c];
        PIECE_FIRST, PIECE_PILOT: ready = measured[c] > piece_block[c];
        PIECE_DATA: ready = set_up[c] > piece_block[c] && llr_granted[c];
        PIECE_DONE: ready = 1'b0;
        default: ready = 1'b0;
      endcase
      eligible[c] = live[c] && ready;
    end
  end

  // The pick works on the readiness of the clock before, so that the
  // arbiter starts from flops. A context picked in that clock is already
  // marked busy and drops out here.
  logic [CONTEXTS-1:0] eligible_held;
  logic [CONTEXTS-1:0] request;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) eligible_held <= '0;
    else eligible_held <= eligible;
  end

  assign request = eligible_held & ~busy & live;
  assign pick    = request != '0 && outstanding < 3'(unsigned'(PREPARED));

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

  typedef struct packed {
    ctx_t                  ctx;
    rbd_tag_t              tag;
    piece_e                piece;
    block_t                block;
    pos_t                  start;
    logic [5:0]            length;
    logic                  burst_end;
    pos_t                  freed;
    logic                  freed_counts;
    logic [HALF_POS_W-1:0] anchor;
    logic [7:0]            span;
  } geometry_t;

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

  // Interpolation slope of a data segment
  typedef struct packed {
    geometry_t                 geometry;
    turn_t                     left;
    turn_t                     right;
    logic                      slip;
    logic signed [SLOPE_W-1:0] slope;
  } run_t;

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
  // Run lanes
  // ==========================================================================

  // Runs of different contexts take turns, one symbol a clock, because the
  // dematcher accepts a second beat of one context only three clocks after
  // the first. One run at a time would pass a third of a symbol a clock.
  logic  [   LANES-1:0] lane_busy;
  run_t                 lane_run    [LANES];
  logic  [         5:0] lane_index  [LANES];
  logic  [   LANES-1:0] lane_grant;
  lane_t                issue_lane;
  run_t                 run;
  logic  [         5:0] run_index;
  logic  [CREDIT_W-1:0] credit_used;
  logic                 issue;
  logic                 run_end;
  logic  [   LANES-1:0] lane_open;
  logic  [   LANES-1:0] lane_clash;
  lane_t                fill_lane;

  assign issue     = lane_busy != '0 && credit_used < CREDIT_W'(unsigned'(OUT_DEPTH));
  assign run       = lane_run[issue_lane];
  assign run_index = lane_index[issue_lane];
  assign run_end   = issue && run_index == run.geometry.length;

  rbd_rr_arbiter #(
      .N(LANES)
  ) u_lane_turn (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (lane_busy),
      .advance    (issue),
      .grant      (lane_grant),
      .grant_index(issue_lane)
  );

  // A run enters a free lane, or the lane that ends in this clock, and waits
  // while another lane still holds its context, which keeps each context's
  // symbols in order
  always_comb begin
    lane_open = ~lane_busy | (run_end ? lane_grant : '0);
    for (int l = 0; l < LANES; l++) begin
      lane_clash[l] = lane_busy[l] && !(run_end && lane_grant[l]) &&
          lane_run[l].geometry.ctx == prepared.geometry.ctx;
    end
    fill_lane = '0;
    for (int l = LANES - 1; l >= 0; l--) if (lane_open[l]) fill_lane = lane_t'(l);
  end

  assign prepared_pop = prepared_valid && lane_open != '0 && lane_clash == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_busy   <= '0;
      credit_used <= '0;
    end else begin
      credit_used <= credit_used + CREDIT_W'(issue) - CREDIT_W'(out_pop);
      if (run_end) lane_busy[issue_lane] <= 1'b0;
      if (prepared_pop) lane_busy[fill_lane] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) lane_index[issue_lane] <= run_index + 1'b1;
    if (prepared_pop) begin
      lane_run[fill_lane]   <= prepared;
      lane_index[fill_lane] <= '0;
    end
  end

  // ==========================================================================
  // Symbol pipeline
  // ==========================================================================

  typedef struct packed {
    ctx_t          ctx;
    rbd_tag_t      tag;
    rbd_sym_kind_e kind;
    logic          last;
    logic          live;
  } sym_side_t;

  logic            e1_valid;
  sym_side_t       e1_side;
  run_t            e1_run;
  pos_t            e1_pos;
  logic      [5:0] e1_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) e1_valid <= 1'b0;
    else e1_valid <= issue;
  end

  always_ff @(posedge clk) begin
    e1_run <= run;
    e1_pos <= run.geometry.start + pos_t'(run_index);
    e1_index <= run_index;
    e1_side.ctx <= run.geometry.ctx;
    e1_side.tag <= run.geometry.tag;
    e1_side.last <= run.geometry.burst_end && run_index == run.geometry.length;
    e1_side.live <= 1'b0;
    case (run.geometry.piece)
      PIECE_PREAMBLE:                       e1_side.kind <= SYM_PREAMBLE;
      PIECE_DATA:                           e1_side.kind <= SYM_DATA;
      PIECE_FIRST, PIECE_PILOT, PIECE_DONE: e1_side.kind <= SYM_PILOT;
      default:                              e1_side.kind <= SYM_PILOT;
    endcase
  end

  // A killed context's symbols still take their credit but read nothing
  logic e1_live;
  assign e1_live = live[e1_side.ctx] && ctx_tag[e1_side.ctx] == e1_side.tag;

  assign symbuf_rd_valid  = e1_valid && e1_live;
  assign symbuf_rd.tag    = e1_side.tag;
  assign symbuf_rd.region = ctx_region[e1_side.ctx];
  assign symbuf_rd.index  = e1_pos;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sym_freed_valid <= 1'b0;
    else sym_freed_valid <= e1_valid && e1_live;
  end

  always_ff @(posedge clk) begin
    sym_freed.tag   <= e1_side.tag;
    sym_freed.count <= e1_run.geometry.freed_counts ? e1_pos + 1'b1 : e1_run.geometry.freed;
  end

  // NCO and interpolation products
  logic                               e2_valid;
  sym_side_t                          e2_side;
  run_t                               e2_run;
  turn_t                              e2_nco;
  logic signed [SLOPE_W+HALF_POS_W:0] e2_product;
  logic        [      HALF_POS_W-1:0] e2_offset;
  logic        [      HALF_POS_W-1:0] e1_offset;

  assign e1_offset = (HALF_POS_W'(e1_pos) << 1) - e1_run.geometry.anchor;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) e2_valid <= 1'b0;
    else e2_valid <= e1_valid;
  end

  always_ff @(posedge clk) begin
    e2_side <= e1_side;
    e2_side.live <= e1_live;
    e2_run <= e1_run;
    e2_offset <= e1_offset;
    e2_nco       <= ctx_phase0[e1_side.ctx] +
        turn_t'(unsigned'(32'(ctx_freq[e1_side.ctx]) * signed'(32'(e1_pos))));
    e2_product   <= (SLOPE_W + HALF_POS_W + 1)'(signed'(e1_run.slope)) *
        (SLOPE_W + HALF_POS_W + 1)'(signed'({1'b0, e1_offset}));
  end

  // Symbol phase and rotation angle
  logic      e3_valid;
  sym_side_t e3_side;
  turn_t     e3_angle;
  turn_t     e2_phase;

  always_comb begin
    if (e2_side.kind != SYM_DATA) begin
      e2_phase = e2_run.left;
    end else if (e2_run.slip) begin
      e2_phase = (9'(e2_offset) << 1) < 9'(e2_run.geometry.span) ? e2_run.left : e2_run.right;
    end else begin
      e2_phase = e2_run.left + turn_t'(e2_product >>> 16);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) e3_valid <= 1'b0;
    else e3_valid <= e2_valid;
  end

  always_ff @(posedge clk) begin
    e3_side  <= e2_side;
    e3_angle <= -(e2_nco + e2_phase);
  end

  // The buffer answers in E3, and its word is registered before the CORDIC
  logic                       e4_valid;
  sym_side_t                  e4_side;
  turn_t                      e4_angle;
  logic signed [SAMPLE_W-1:0] e4_x;
  logic signed [SAMPLE_W-1:0] e4_y;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) e4_valid <= 1'b0;
    else e4_valid <= e3_valid;
  end

  always_ff @(posedge clk) begin
    e4_side  <= e3_side;
    e4_angle <= e3_angle;
    e4_x     <= signed'(symbuf_rsp.data[SAMPLE_W-1:0]);
    e4_y     <= signed'(symbuf_rsp.data[IQ_W-1:SAMPLE_W]);
  end

  sym_side_t [ROTATE_LATENCY-1:0] rot_delay;

  rbd_cordic_rotate #(
      .WIDTH               (SAMPLE_W),
      .ANGLE_W             (PHASE_W),
      .ITERATIONS          (SAMPLE_W),
      .ITERATIONS_PER_STAGE(2)
  ) u_rotate (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (e4_valid),
      .in_x     (e4_x),
      .in_y     (e4_y),
      .in_angle (e4_angle),
      .out_valid(out_valid),
      .out_x    (out_x),
      .out_y    (out_y)
  );

  always_ff @(posedge clk) begin
    rot_delay[0] <= e4_side;
    for (int k = 1; k < ROTATE_LATENCY; k++) rot_delay[k] <= rot_delay[k-1];
  end

  assign out_tag  = rot_delay[ROTATE_LATENCY-1].tag;
  assign out_kind = rot_delay[ROTATE_LATENCY-1].kind;
  assign out_last = rot_delay[ROTATE_LATENCY-1].last;

  // The region goes back once the last symbol has been read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) done_valid <= 1'b0;
    else
      done_valid <= e4_valid && e4_side.last && e4_side.live &&
        live[e4_side.ctx] && ctx_tag[e4_side.ctx] == e4_side.tag;
  end

  always_ff @(posedge clk) begin
    done_tag    <= e4_side.tag;
    done_region <= ctx_region[e4_side.ctx];
    done_slips  <= slip_count[e4_side.ctx];
  end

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
  assign unused_inputs = ^{unused_grant, prepared_level, symbuf_rsp.tag, symbuf_rsp.error,
                           e1_index, e2_run, e2_offset, region_grant.region};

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
  logic lanes_distinct;

  always_comb begin
    lanes_distinct = 1'b1;
    for (int l = 0; l < LANES; l++) begin
      for (int m = l + 1; m < LANES; m++) begin
        if (lane_busy[l] && lane_busy[m] && lane_run[l].geometry.ctx == lane_run[m].geometry.ctx)
          lanes_distinct = 1'b0;
      end
    end
  end

  a_lane_contexts :
  assert property (@(posedge clk) disable iff (!rst_n) lanes_distinct);
  a_credit :
  assert property (@(posedge clk) disable iff (!rst_n) credit_used <= CREDIT_W'(unsigned'(OUT_DEPTH)));
  a_segment_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) seg_live |-> seg_block == set_up[seg_tag.ctx]);
`endif

endmodule
