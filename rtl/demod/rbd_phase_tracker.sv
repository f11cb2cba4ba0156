// ============================================================================
// rbd_phase_tracker.sv : NCO derotation, pilot phase smoothing and slip repair
// ============================================================================

module rbd_phase_tracker
  import rbd_pkg::*;
  import rbd_phase_tracker_pkg::*;
#(
    parameter rbd_cfg_t CFG   = RBD_CFG_DEFAULT,
    parameter type      sym_t = rbd_pkg::rbd_sym_t
) (
    input  logic            clk,
    input  logic            rst_n,
    input  logic            ctx_start_valid,
    input  rbd_ctx_start_t  ctx_start,
    input  logic            kill_valid,
    input  rbd_kill_t       kill,
    input  logic            est_valid,
    input  logic            est_ready,
    input  rbd_est_t        est,
    input  logic            region_grant_valid,
    input  rbd_region_t     region_grant,
    input  logic            sym_written_valid,
    input  rbd_sym_count_t  sym_written,
    output logic            sym_freed_valid,
    output rbd_sym_count_t  sym_freed,
    output logic            symbuf_rd_valid,
    input  logic            symbuf_rd_ready,
    output rbd_symbuf_rd_t  symbuf_rd,
    input  logic            symbuf_rsp_valid,
    input  rbd_symbuf_rsp_t symbuf_rsp,
    output logic            sym_valid,
    input  logic            sym_ready,
    output sym_t            sym,
    output logic            region_release_valid,
    input  logic            region_release_ready,
    output rbd_region_t     region_release,
    output logic            metric_valid,
    input  logic            metric_ready,
    output rbd_metric_t     metric
);

  // ==========================================================================
  // Sizes and constants
  // ==========================================================================

  localparam int CONTEXTS = int'(CFG.NUM_CONTEXTS);
  localparam int CTX_BITS = $clog2(CONTEXTS);
  localparam int OUT_DEPTH = 16;

  // ==========================================================================
  // Per-context tables kept in flops
  // ==========================================================================

  logic        [ CONTEXTS-1:0] active;
  logic        [ CONTEXTS-1:0] killed;
  logic        [ CONTEXTS-1:0] busy_emit;
  logic        [ CONTEXTS-1:0] busy_measure;
  logic        [ CONTEXTS-1:0] fresh_emit;
  logic        [ CONTEXTS-1:0] fresh_measure;
  logic        [ CONTEXTS-1:0] region_valid;
  logic        [ CONTEXTS-1:0] measure_preamble;
  logic        [ CONTEXTS-1:0] measure_done;
  block_t                      measure_block    [CONTEXTS];
  emit_e                       emit_stage       [CONTEXTS];
  block_t                      emit_block       [CONTEXTS];
  logic        [ CONTEXTS-1:0] seg_ready;
  logic        [ CONTEXTS-1:0] seg_slip;
  unwrap_t                     seg_phase        [CONTEXTS];
  logic signed [  SLOPE_W-1:0] seg_slope        [CONTEXTS];
  rbd_tag_t                    ctx_tag          [CONTEXTS];
  logic        [SREGION_W-1:0] ctx_region       [CONTEXTS];
  logic        [   DLEN_W-1:0] ctx_data_len     [CONTEXTS];
  rbd_mod_e                    ctx_mod          [CONTEXTS];
  turn_t                       ctx_phase0       [CONTEXTS];
  logic signed [   FREQ_W-1:0] ctx_freq         [CONTEXTS];
  pos_t                        ctx_written      [CONTEXTS];
  pos_t                        ctx_measure_pos  [CONTEXTS];

  // ==========================================================================
  // Context signals
  // ==========================================================================

  logic                        w_valid;
  logic        [ CTX_BITS-1:0] w_ctx;
  rbd_tag_t                    w_tag;
  track_t                      w_state;
  logic                        w_live;
  logic                        s_live;
  job_e                        w_job;
  logic                        w_last;
  logic                        w_run_last;
  pos_t                        w_measure_pos;
  logic                        issue_valid;
  logic        [ CTX_BITS-1:0] issue_ctx;
  logic                        est_fire;
  logic        [ CTX_BITS-1:0] est_ctx;

  assign est_fire = est_valid && est_ready;
  assign est_ctx  = est.tag.ctx;
  assign w_live   = w_valid && active[w_ctx] && ctx_tag[w_ctx] == w_tag;

  // ==========================================================================
  // Job issue
  // ==========================================================================

  logic       [5:0] measure_index[CONTEXTS];
  logic             out_pop;
  job_e             issue_job;
  logic             issue_continue;
  logic             issue_run_last;

  rbd_phase_tracker_issue #(
      .CONTEXTS (CONTEXTS),
      .OUT_DEPTH(OUT_DEPTH)
  ) u_issue (
      .clk             (clk),
      .rst_n           (rst_n),
      .active          (active),
      .region_valid    (region_valid),
      .busy_emit       (busy_emit),
      .busy_measure    (busy_measure),
      .measure_preamble(measure_preamble),
      .measure_done    (measure_done),
      .seg_ready       (seg_ready),
      .measure_block   (measure_block),
      .measure_index   (measure_index),
      .measure_pos     (ctx_measure_pos),
      .written         (ctx_written),
      .emit_stage      (emit_stage),
      .emit_block      (emit_block),
      .read_ready      (symbuf_rd_ready),
      .out_pop         (out_pop),
      .issue_valid     (issue_valid),
      .issue_ctx       (issue_ctx),
      .issue_job       (issue_job),
      .issue_continue  (issue_continue),
      .issue_run_last  (issue_run_last)
  );

  // ==========================================================================
  // Stage L: state read and emission cursor
  // ==========================================================================

  typedef struct packed {
    logic [CTX_BITS-1:0]   ctx;
    rbd_tag_t              tag;
    job_e                  job;
    logic                  continued;
    logic                  run_last;
    logic                  read;
    track_t                state;
    pos_t                  pos;
    rbd_sym_kind_e         kind;
    logic                  last;
    turn_t                 nco;
    turn_t                 extra;
    logic [LOOKAHEAD:0]    radius_onehot;
    logic                  low_zero;
    acc_t                  rot_x;
    acc_t                  rot_y;
  } side_t;

  logic                l_valid;
  side_t               l_side;
  logic                l_fresh_emit;
  logic                l_fresh_measure;
  logic                l_live;
  logic                l_emit_write;
  emit_word_t          l_emit_word;
  emit_word_t          l_emit_next;
  track_t              l_state;
  track_t              l_next;
  logic                l_ends_segment;
  logic   [DLEN_W-1:0] l_data_len;
  block_t              l_blocks;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) l_valid <= 1'b0;
    else l_valid <= issue_valid;
  end

  always_ff @(posedge clk) begin
    if (issue_valid) begin
      l_side           <= '0;
      l_side.ctx       <= issue_ctx;
      l_side.tag       <= ctx_tag[issue_ctx];
      l_side.job       <= issue_job;
      l_side.continued <= issue_continue;
      l_side.run_last  <= issue_run_last;
      l_fresh_emit     <= fresh_emit[issue_ctx];
      l_fresh_measure  <= fresh_measure[issue_ctx];
    end
  end

  logic                               s_valid;
  side_t                              s_side;
  logic                               s_fresh_measure;
  pos_t                               s_position;
  track_t                             s_state;
  measure_word_t                      w_measure_word;

  rbd_phase_tracker_state #(
      .CONTEXTS(CONTEXTS)
  ) u_state (
      .clk               (clk),
      .rst_n             (rst_n),
      .read_en           (issue_valid),
      .read_ctx          (issue_ctx),
      .emit_write_en     (l_emit_write),
      .emit_write_ctx    (l_side.ctx),
      .emit_write_word   (l_emit_next),
      .measure_write_en  (w_live && w_job == JOB_MEASURE),
      .measure_write_ctx (w_ctx),
      .measure_write_word(w_measure_word),
      .load_valid        (l_valid),
      .load_fresh_emit   (l_fresh_emit),
      .load_emit_word    (l_emit_word),
      .valid             (s_valid),
      .job               (s_side.job),
      .continued         (s_side.continued),
      .fresh_measure     (s_fresh_measure),
      .seg_ready         (seg_ready[s_side.ctx]),
      .seg_slip          (seg_slip[s_side.ctx]),
      .seg_phase         (seg_phase[s_side.ctx]),
      .seg_slope         (seg_slope[s_side.ctx]),
      .state             (s_state)
  );

  // Emission cursor advance
  always_comb begin
    l_state           = '0;
    l_state.e_stage   = l_emit_word.e_stage;
    l_state.e_block   = l_emit_word.e_block;
    l_state.e_index   = l_emit_word.e_index;
    l_state.s_prev    = l_emit_word.s_prev;
    l_state.seg_ready = seg_ready[l_side.ctx];
    l_state.s_cur     = seg_phase[l_side.ctx];
  end

  assign l_data_len = ctx_data_len[l_side.ctx];

  pos_t                           l_emit_pos;
  pos_t                           l_pos;
  rbd_sym_kind_e                  l_unused_kind;
  logic                           l_unused_last;
  turn_t                          l_unused_ref;
  logic          [   LOOKAHEAD:0] l_unused_radius;
  block_t                         l_unused_ring_low;
  logic          [ RING_BITS-1:0] l_unused_ring_high;
  logic                           l_unused_low_zero;
  logic          [HALF_POS_W-1:0] l_unused_anchor;
  logic          [HALF_POS_W-1:0] l_unused_target;

  rbd_phase_tracker_cursor u_advance (
      .job          (l_side.job),
      .state        (l_state),
      .data_len     (l_data_len),
      .blocks       (l_blocks),
      .position     (l_emit_pos),
      .kind         (l_unused_kind),
      .last         (l_unused_last),
      .reference    (l_unused_ref),
      .radius_onehot(l_unused_radius),
      .ring_low     (l_unused_ring_low),
      .ring_high    (l_unused_ring_high),
      .low_zero     (l_unused_low_zero),
      .anchor       (l_unused_anchor),
      .target       (l_unused_target),
      .next         (l_next),
      .ends_segment (l_ends_segment)
  );

  // Symbol position, registered for the symbol buffer read. A measure job
  // takes the position left by the last write-back, and the later symbols
  // of a run count on from the symbol ahead of them in stage S.
  always_comb begin
    if (l_side.job != JOB_MEASURE) l_pos = l_emit_pos;
    else if (l_side.continued) l_pos = s_position + 1'b1;
    else l_pos = ctx_measure_pos[l_side.ctx];
  end

  assign l_live = l_valid && active[l_side.ctx] && ctx_tag[l_side.ctx] == l_side.tag;
  assign l_emit_write = l_live && l_side.job == JOB_EMIT;
  assign l_emit_next = '{
          e_stage: l_next.e_stage,
          e_block: l_next.e_block,
          e_index: l_next.e_index,
          s_prev: l_next.s_prev
      };

  // ==========================================================================
  // Stage S: symbol choice and reads
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) s_valid <= 1'b0;
    else s_valid <= l_valid;
  end

  always_ff @(posedge clk) begin
    if (l_valid) begin
      s_side          <= l_side;
      s_fresh_measure <= l_fresh_measure;
      s_position      <= l_pos;
    end
  end

  assign s_live = s_valid && active[s_side.ctx] && ctx_tag[s_side.ctx] == s_side.tag;

  logic          [    DLEN_W-1:0] s_data_len;
  block_t                         s_blocks;
  pos_t                           s_pos;
  rbd_sym_kind_e                  s_kind;
  logic                           s_last;
  turn_t                          s_ref;
  logic          [HALF_POS_W-1:0] s_anchor;
  logic          [HALF_POS_W-1:0] s_target;
  logic          [   LOOKAHEAD:0] s_radius;
  block_t                         s_ring_low;
  logic          [ RING_BITS-1:0] s_ring_high;
  logic                           s_low_zero;
  track_t                         s_unused_next;
  logic                           s_unused_ends_segment;

  assign s_data_len = ctx_data_len[s_side.ctx];

  rbd_phase_tracker_cursor u_cursor (
      .job          (s_side.job),
      .state        (s_state),
      .data_len     (s_data_len),
      .blocks       (s_blocks),
      .position     (s_pos),
      .kind         (s_kind),
      .last         (s_last),
      .reference    (s_ref),
      .radius_onehot(s_radius),
      .ring_low     (s_ring_low),
      .ring_high    (s_ring_high),
      .low_zero     (s_low_zero),
      .anchor       (s_anchor),
      .target       (s_target),
      .next         (s_unused_next),
      .ends_segment (s_unused_ends_segment)
  );

  // Ring of block phases and prefix sums, two copies for two reads a clock
  typedef struct packed {
    prefix_t prefix;
    unwrap_t phase;
  } ring_t;

  localparam int RING_W = $bits(ring_t);

  logic                           ring_wr_en;
  logic  [CTX_BITS+RING_BITS-1:0] ring_wr_addr;
  ring_t                          ring_wr_data;
  logic  [CTX_BITS+RING_BITS-1:0] ring_low_addr;
  logic  [CTX_BITS+RING_BITS-1:0] ring_high_addr;
  logic  [            RING_W-1:0] ring_low_data;
  logic  [            RING_W-1:0] ring_high_data;
  logic  [         RING_BITS-1:0] s_ring_pilot;

  assign s_ring_pilot   = RING_BITS'(s_side.job == JOB_EMIT ? s_state.e_block : s_ring_low);
  assign ring_low_addr  = {s_side.ctx, s_ring_pilot};
  assign ring_high_addr = {s_side.ctx, s_ring_high};

  rbd_ram_2p #(
      .WIDTH(RING_W),
      .DEPTH(CONTEXTS * RING)
  ) u_ring_low (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (ring_wr_en),
      .wr_addr(ring_wr_addr),
      .wr_data(ring_wr_data),
      .rd_en  (s_valid),
      .rd_addr(ring_low_addr),
      .rd_data(ring_low_data)
  );

  rbd_ram_2p #(
      .WIDTH(RING_W),
      .DEPTH(CONTEXTS * RING)
  ) u_ring_high (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (ring_wr_en),
      .wr_addr(ring_wr_addr),
      .wr_data(ring_wr_data),
      .rd_en  (s_valid),
      .rd_addr(ring_high_addr),
      .rd_data(ring_high_data)
  );

  // Symbol read for measure and emit jobs
  // A run goes on after a kill, but its later reads are dropped
  assign symbuf_rd_valid  = s_valid && s_side.job != JOB_SETUP && (!s_side.continued || s_live);
  assign symbuf_rd.tag    = s_side.tag;
  assign symbuf_rd.region = ctx_region[s_side.ctx];
  assign symbuf_rd.index  = s_position;

  // ==========================================================================
  // Stage A: NCO and interpolation products
  // ==========================================================================

  logic                         a_valid;
  side_t                        a_side;
  logic                         a_pilot_ring;
  logic                         a_data;
  logic                         a_slip_early;
  logic        [HALF_POS_W-1:0] a_offset;
  logic        [HALF_POS_W-1:0] a_span;
  logic signed [    FREQ_W-1:0] a_freq;
  turn_t                        a_phase0;
  logic        [HALF_POS_W-1:0] s_half_pos;

  assign s_half_pos = HALF_POS_W'(s_position) << 1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) a_valid <= 1'b0;
    else a_valid <= s_valid;
  end

  always_ff @(posedge clk) begin
    a_side               <= s_side;
    a_side.state         <= s_state;
    a_side.pos           <= s_position;
    a_side.kind          <= s_kind;
    a_side.last          <= s_last;
    a_side.radius_onehot <= s_radius;
    a_side.low_zero      <= s_low_zero;
    a_side.read          <= symbuf_rd_valid;
    a_offset             <= s_half_pos - s_anchor;
    a_span               <= s_target - s_anchor;
    a_slip_early         <= (s_half_pos << 1) < (s_anchor + s_target);
    a_freq               <= ctx_freq[s_side.ctx];
    a_phase0             <= ctx_phase0[s_side.ctx];
    a_pilot_ring         <= 1'b0;
    a_data               <= 1'b0;
    if (s_side.job == JOB_MEASURE) begin
      a_side.extra <= s_ref;
    end else begin
      case (s_state.e_stage)
        EMIT_PREAMBLE: a_side.extra <= turn_t'(s_state.phase_preamble);
        EMIT_DATA: begin
          a_side.extra <= '0;
          a_data       <= 1'b1;
        end
        EMIT_FIRST_PILOTS, EMIT_PILOTS, EMIT_DONE: begin
          a_side.extra <= '0;
          a_pilot_ring <= 1'b1;
        end
        default: begin
          a_side.extra <= '0;
          a_pilot_ring <= 1'b1;
        end
      endcase
    end
  end

  logic signed [SLOPE_W+HALF_POS_W:0] a_interp;
  turn_t                              a_nco;
  turn_t                              a_data_phase;

  assign a_nco = a_phase0 + turn_t'(unsigned'(32'(a_freq) * signed'(32'(a_side.pos))));
  assign a_interp = (SLOPE_W + HALF_POS_W + 1)'(a_side.state.slope) *
      (SLOPE_W + HALF_POS_W + 1)'($signed({1'b0, a_offset}));

  always_comb begin
    if (a_side.state.seg_slip) begin
      a_data_phase = a_slip_early ? turn_t'(a_side.state.s_prev) : turn_t'(a_side.state.s_cur);
    end else begin
      a_data_phase = turn_t'(a_side.state.s_prev) + turn_t'(a_interp >>> 16);
    end
  end

  // ==========================================================================
  // Stage B: rotation angle and window sum
  // ==========================================================================

  // The ring macros are read straight into flops, because their access time
  // leaves too little of the clock for the window arithmetic
  logic                   b_valid;
  side_t                  b_side;
  logic                   b_pilot_ring;
  ring_t                  b_low;
  ring_t                  b_high;
  logic  [HALF_POS_W-1:0] b_span;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) b_valid <= 1'b0;
    else b_valid <= a_valid;
  end

  always_ff @(posedge clk) begin
    b_side       <= a_side;
    b_side.nco   <= a_nco;
    b_pilot_ring <= a_pilot_ring;
    b_span       <= a_span;
    b_low        <= ring_t'(ring_low_data);
    b_high       <= ring_t'(ring_high_data);
    if (a_data) b_side.extra <= a_data_phase;
  end

  // ==========================================================================
  // Stage R: smoothed phase and symbol rotation
  // ==========================================================================

  // The symbol buffer answers in stage B, a clock before the rotation
  logic                       r_valid;
  side_t                      r_side;
  turn_t                      r_angle;
  prefix_t                    r_window_sum;
  logic signed [   RECIP_W:0] r_inverse;
  logic signed [SAMPLE_W-1:0] r_x;
  logic signed [SAMPLE_W-1:0] r_y;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) r_valid <= 1'b0;
    else r_valid <= b_valid;
  end

  always_ff @(posedge clk) begin
    r_side       <= b_side;
    r_angle      <= -(b_side.nco + (b_pilot_ring ? turn_t'(b_low.phase) : b_side.extra));
    r_window_sum <= b_high.prefix - (b_side.low_zero ? prefix_t'(0) : b_low.prefix);
    r_inverse    <= signed'({1'b0, SPAN_INVERSE[b_span]});
    r_x          <= signed'(symbuf_rsp.data[SAMPLE_W-1:0]);
    r_y          <= signed'(symbuf_rsp.data[IQ_W-1:SAMPLE_W]);
  end

  logic        [         16:0] r_window_inverse;
  logic signed [PREFIX_W+17:0] r_window_mean;

  always_comb begin
    r_window_inverse = WINDOW_INVERSE[0];
    for (int d = 0; d <= LOOKAHEAD; d++) begin
      if (r_side.radius_onehot[d]) r_window_inverse = WINDOW_INVERSE[d];
    end
    r_window_mean = (PREFIX_W + 18)'(r_window_sum) *
        (PREFIX_W + 18)'($signed({1'b0, r_window_inverse}));
  end

  logic                       rot_out_valid;
  logic signed [SAMPLE_W-1:0] rot_x;
  logic signed [SAMPLE_W-1:0] rot_y;
  side_t                      rot_side;
  logic                       vec_out_valid;
  turn_t                      vec_angle;
  side_t                      vec_side;
  side_t                      vec_side_ahead;

  rbd_phase_tracker_cordic #(
      .side_t(side_t)
  ) u_cordic (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (r_valid),
      .in_side       (r_side),
      .in_x          (r_x),
      .in_y          (r_y),
      .in_angle      (r_angle),
      .rot_out_valid (rot_out_valid),
      .rot_side      (rot_side),
      .rot_x         (rot_x),
      .rot_y         (rot_y),
      .vec_out_valid (vec_out_valid),
      .vec_side      (vec_side),
      .vec_side_ahead(vec_side_ahead),
      .vec_angle     (vec_angle)
  );
  // ==========================================================================
  // Stage Q: segment set-up
  // ==========================================================================

  // A set-up job writes its segment here and leaves the rest of the pipeline
  // idle, so that the next segment can be emitted without waiting for the
  // CORDICs
  logic                        q_valid;
  logic        [ CTX_BITS-1:0] q_ctx;
  rbd_tag_t                    q_tag;
  unwrap_t                     q_phase;
  unwrap_t                     q_prev;
  logic signed [    RECIP_W:0] q_inverse;
  logic                        q_slip;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) q_valid <= 1'b0;
    else q_valid <= r_valid && r_side.job == JOB_SETUP;
  end

  always_ff @(posedge clk) begin
    q_ctx     <= r_side.ctx;
    q_tag     <= r_side.tag;
    q_phase   <= unwrap_t'(r_window_mean >>> 16);
    q_prev    <= r_side.state.s_prev;
    q_inverse <= r_inverse;
    q_slip    <= r_side.state.slips[RING_BITS'(r_side.state.e_block)];
  end

  logic signed [2*UNWRAP_W-1:0] q_slope_full;

  assign q_slope_full = (2 * UNWRAP_W)'(q_phase - q_prev) * (2 * UNWRAP_W)'(q_inverse);

  // The product is registered before it is saturated and written, because
  // the write fans out to every context's entry
  logic                        setup_valid;
  logic                        setup_live;
  logic        [ CTX_BITS-1:0] setup_ctx;
  rbd_tag_t                    setup_tag;
  unwrap_t                     setup_phase;
  logic signed [2*UNWRAP_W-1:0] setup_slope_full;
  logic signed [  SLOPE_W-1:0] setup_slope;
  logic                        setup_slip;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) setup_valid <= 1'b0;
    else setup_valid <= q_valid;
  end

  always_ff @(posedge clk) begin
    setup_ctx        <= q_ctx;
    setup_tag        <= q_tag;
    setup_phase      <= q_phase;
    setup_slope_full <= q_slope_full;
    setup_slip       <= q_slip;
  end

  assign setup_live = setup_valid && active[setup_ctx] && ctx_tag[setup_ctx] == setup_tag;

  // The slope saturates instead of wrapping, because a wrapped slope turns
  // the segment's phase ramp the wrong way
  localparam logic signed [2*UNWRAP_W-1:0] SLOPE_MAX = (2 * UNWRAP_W)'((1 <<< (SLOPE_W - 1)) - 1);

  always_comb begin
    if (setup_slope_full > SLOPE_MAX) setup_slope = SLOPE_W'(SLOPE_MAX);
    else if (setup_slope_full < -SLOPE_MAX) setup_slope = SLOPE_W'(-SLOPE_MAX);
    else setup_slope = SLOPE_W'(setup_slope_full);
  end

  // ==========================================================================
  // Next state
  // ==========================================================================

  track_t               next;
  logic                 block_end;
  unwrap_t              block_phase;
  logic    [DLEN_W-1:0] v_data_len;
  block_t               v_blocks;

  // The burst length and track predictions are formed a clock early, from
  // the job about to leave the vector CORDIC, to shorten the slip test
  unwrap_t v_predicted;
  unwrap_t v_slow_predicted;

  always_ff @(posedge clk) begin
    v_data_len <= ctx_data_len[vec_side_ahead.ctx];
    v_blocks   <= block_count(ctx_data_len[vec_side_ahead.ctx]);
    v_predicted <= predict(vec_side_ahead.state.track, vec_side_ahead.state.drift,
                           vec_side_ahead.state.gap);
    v_slow_predicted <= predict(vec_side_ahead.state.slow_track, vec_side_ahead.state.drift,
                                vec_side_ahead.state.gap);
  end

  rbd_phase_tracker_step u_step (
      .job           (vec_side.job),
      .state         (vec_side.state),
      .acc_x         (vec_side.rot_x),
      .acc_y         (vec_side.rot_y),
      .predicted     (v_predicted),
      .slow_predicted(v_slow_predicted),
      .angle         (vec_angle),
      .blocks        (v_blocks),
      .modulation    (ctx_mod[vec_side.ctx]),
      .next          (next),
      .block_end     (block_end),
      .block_phase   (block_phase)
  );

  // ==========================================================================
  // Stage W: write back
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) w_valid <= 1'b0;
    else w_valid <= vec_out_valid;
  end

  always_ff @(posedge clk) begin
    w_ctx <= vec_side.ctx;
    w_tag <= vec_side.tag;
    w_state <= next;
    w_job <= vec_side.job;
    w_run_last <= vec_side.run_last;
    w_last <= vec_side.last;
    w_measure_word <= '{
        m_done: next.m_done,
        m_preamble: next.m_preamble,
        m_block: next.m_block,
        m_index: next.m_index,
        acc_x: next.acc_x,
        acc_y: next.acc_y,
        phase_preamble: next.phase_preamble,
        phase_last: next.phase_last,
        drift: next.drift,
        prefix: next.prefix,
        slips: next.slips,
        slip_count: next.slip_count,
        track: next.track,
        slow_track: next.slow_track,
        gap: next.gap,
        pend: next.pend,
        pend_negative: next.pend_negative,
        pend_sum: next.pend_sum,
        spread: next.spread
    };
    w_measure_pos <= next.m_preamble ? pos_t'(next.m_index) : pilot_pos(
        next.m_block, next.m_index, v_data_len
    );
    ring_wr_en <= vec_out_valid && block_end && !vec_side.state.m_preamble;
    ring_wr_addr <= {vec_side.ctx, RING_BITS'(vec_side.state.m_block)};
    ring_wr_data <= '{prefix: next.prefix, phase: block_phase};
  end

  // Progress for the timing engine, and the end of the burst
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sym_freed_valid <= 1'b0;
    else sym_freed_valid <= l_emit_write;
  end

  always_ff @(posedge clk) begin
    sym_freed.tag <= l_side.tag;
    case (l_next.e_stage)
      EMIT_PREAMBLE: sym_freed.count <= pos_t'(l_next.e_index);
      EMIT_FIRST_PILOTS: sym_freed.count <= pos_t'(PREAMBLE_SYMBOLS);
      EMIT_DATA: sym_freed.count <= segment_start(l_next.e_block) + pos_t'(l_next.e_index);
      EMIT_PILOTS: sym_freed.count <= segment_start(l_next.e_block - block_t'(LOOKAHEAD));
      EMIT_DONE:
      sym_freed.count <= pos_t'(PREAMBLE_SYMBOLS) + pos_t'(l_data_len) +
          pos_t'(l_blocks) * pos_t'(PILOT_SYMBOLS);
      default: sym_freed.count <= '0;
    endcase
  end

  logic unused_inputs;

  // Fields the tracker does not use; a read error is claimed by the buffer
  assign unused_inputs = ^{
      est,
      symbuf_rsp,
      b_high.phase,
      vec_side,
      vec_side_ahead,
      w_state,
      rot_side,
      s_blocks,
      s_unused_next,
      l_next,
      s_unused_ends_segment,
      l_unused_kind,
      l_unused_last,
      l_unused_ref,
      l_unused_radius,
      l_unused_ring_low,
      l_unused_ring_high,
      l_unused_low_zero,
      l_unused_anchor,
      l_unused_target
  };

  // ==========================================================================
  // Outputs
  // ==========================================================================

  rbd_phase_tracker_output #(
      .CONTEXTS (CONTEXTS),
      .OUT_DEPTH(OUT_DEPTH),
      .sym_t    (sym_t)
  ) u_output (
      .clk                 (clk),
      .rst_n               (rst_n),
      .kill_valid          (kill_valid),
      .kill                (kill),
      .killed              (killed),
      .ctx_tag             (ctx_tag),
      .in_valid            (rot_out_valid && rot_side.job == JOB_EMIT),
      .in_tag              (rot_side.tag),
      .in_kind             (rot_side.kind),
      .in_last             (rot_side.last),
      .in_x                (rot_x),
      .in_y                (rot_y),
      .out_pop             (out_pop),
      .sym_valid           (sym_valid),
      .sym_ready           (sym_ready),
      .sym                 (sym),
      .done_valid          (w_live && w_job == JOB_EMIT && w_last),
      .done_tag            (w_tag),
      .done_region         (ctx_region[w_ctx]),
      .done_slips          (w_state.slip_count),
      .region_release_valid(region_release_valid),
      .region_release_ready(region_release_ready),
      .region_release      (region_release),
      .metric_valid        (metric_valid),
      .metric_ready        (metric_ready),
      .metric              (metric)
  );

  // ==========================================================================
  // Context bookkeeping
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active        <= '0;
      killed        <= '0;
      busy_emit     <= '0;
      busy_measure  <= '0;
      fresh_emit    <= '0;
      fresh_measure <= '0;
      region_valid  <= '0;
      seg_ready     <= '0;
    end else begin
      if (issue_valid && issue_job == JOB_MEASURE) busy_measure[issue_ctx] <= 1'b1;
      if (issue_valid && issue_job != JOB_MEASURE) busy_emit[issue_ctx] <= 1'b1;
      if (l_valid && l_side.job == JOB_EMIT) busy_emit[l_side.ctx] <= 1'b0;
      if (setup_valid) busy_emit[setup_ctx] <= 1'b0;
      if (w_valid && w_job == JOB_MEASURE && w_run_last) busy_measure[w_ctx] <= 1'b0;
      if (issue_valid && issue_job == JOB_MEASURE) fresh_measure[issue_ctx] <= 1'b0;
      if (issue_valid && issue_job != JOB_MEASURE) fresh_emit[issue_ctx] <= 1'b0;

      if (l_emit_write && l_ends_segment) seg_ready[l_side.ctx] <= 1'b0;
      if (setup_live) seg_ready[setup_ctx] <= 1'b1;
      if (w_live && w_job == JOB_EMIT && w_last) active[w_ctx] <= 1'b0;

      if (region_grant_valid && region_grant.pool == POOL_SYMBOL &&
          ctx_tag[region_grant.tag.ctx] == region_grant.tag) begin
        region_valid[region_grant.tag.ctx] <= 1'b1;
      end

      if (est_fire) begin
        active[est_ctx]        <= 1'b1;
        fresh_emit[est_ctx]    <= 1'b1;
        fresh_measure[est_ctx] <= 1'b1;
        seg_ready[est_ctx]     <= 1'b0;
      end

      if (ctx_start_valid) begin
        active[ctx_start.tag.ctx]       <= 1'b0;
        killed[ctx_start.tag.ctx]       <= 1'b0;
        region_valid[ctx_start.tag.ctx] <= 1'b0;
      end

      if (kill_valid && ctx_tag[kill.tag.ctx] == kill.tag) begin
        active[kill.tag.ctx] <= 1'b0;
        killed[kill.tag.ctx] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ctx_start_valid) begin
      ctx_tag[ctx_start.tag.ctx]      <= ctx_start.tag;
      ctx_data_len[ctx_start.tag.ctx] <= ctx_start.desc.data_len;
      ctx_mod[ctx_start.tag.ctx]      <= ctx_start.desc.modulation;
      ctx_written[ctx_start.tag.ctx]  <= '0;
    end

    // Phase at symbol 0 from the phase at the preamble centre (symbol 31.5)
    if (est_fire) begin
      ctx_freq[est_ctx] <= est.freq;
      ctx_phase0[est_ctx]      <= est.phase - turn_t'(unsigned'((32'(est.freq) * (PREAMBLE_SYMBOLS - 1)) >>> 1));
      ctx_measure_pos[est_ctx] <= '0;
      measure_index[est_ctx]   <= '0;
    end

    if (region_grant_valid && region_grant.pool == POOL_SYMBOL) begin
      ctx_region[region_grant.tag.ctx] <= region_grant.region;
    end

    if (sym_written_valid && ctx_tag[sym_written.tag.ctx] == sym_written.tag) begin
      ctx_written[sym_written.tag.ctx] <= sym_written.count;
    end

    if (est_fire) begin
      measure_preamble[est_ctx] <= 1'b1;
      measure_done[est_ctx]     <= 1'b0;
      measure_block[est_ctx]    <= '0;
      emit_stage[est_ctx]       <= EMIT_PREAMBLE;
      emit_block[est_ctx]       <= '0;
    end

    if (w_live && w_job == JOB_MEASURE) begin
      ctx_measure_pos[w_ctx]  <= w_measure_pos;
      measure_index[w_ctx]    <= w_state.m_index;
      measure_preamble[w_ctx] <= w_state.m_preamble;
      measure_done[w_ctx]     <= w_state.m_done;
      measure_block[w_ctx]    <= w_state.m_block;
    end

    if (setup_live) begin
      seg_phase[setup_ctx] <= setup_phase;
      seg_slope[setup_ctx] <= setup_slope;
      seg_slip[setup_ctx]  <= setup_slip;
    end

    if (l_emit_write) begin
      emit_stage[l_side.ctx] <= l_next.e_stage;
      emit_block[l_side.ctx] <= l_next.e_block;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_read_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) symbuf_rd_valid |-> symbuf_rd_ready);
  a_position :
  assert property (@(posedge clk) disable iff (!rst_n) symbuf_rd_valid |-> s_position == s_pos);
  a_response_in_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      b_valid && b_side.read |-> symbuf_rsp_valid || !active[b_side.ctx]);
`endif

endmodule
