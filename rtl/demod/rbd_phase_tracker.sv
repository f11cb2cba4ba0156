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

  localparam logic [$clog2(OUT_DEPTH+1)-1:0] OUT_LIMIT = ($clog2(OUT_DEPTH + 1))'(OUT_DEPTH);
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
  logic                        s_emit_write;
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

  logic [           CONTEXTS-1:0] request;
  logic [           CONTEXTS-1:0] unused_grant;
  logic [           CTX_BITS-1:0] grant_index;
  logic [           CONTEXTS-1:0] emit_ok;
  logic [           CONTEXTS-1:0] setup_ok;
  logic [           CONTEXTS-1:0] measure_ok;
  logic [$clog2(OUT_DEPTH+1)-1:0] out_reserved;
  logic                           credit_ok;
  logic                           out_pop;
  job_e                           issue_job;

  assign credit_ok = out_reserved < OUT_LIMIT;

  // Job choices from the per-context progress flags
  for (genvar c = 0; c < CONTEXTS; c++) begin : g_request
    logic             measured;
    logic             can_emit;
    logic [BLOCK_W:0] needed;
    logic [BLOCK_W:0] blocks;

    assign measured = measure_done[c] || measure_block[c] > emit_block[c];
    assign blocks = {1'b0, block_count(ctx_data_len[c])};
    assign needed   = {1'b0, emit_block[c]} + LOOKAHEAD_WIDE >= blocks ? blocks - 1'b1 :
        {1'b0, emit_block[c]} + LOOKAHEAD_WIDE;

    always_comb begin
      case (emit_stage[c])
        EMIT_PREAMBLE:     can_emit = !measure_preamble[c];
        EMIT_FIRST_PILOTS: can_emit = !measure_preamble[c] && measured;
        EMIT_PILOTS:       can_emit = measured;
        EMIT_DATA:         can_emit = seg_ready[c];
        EMIT_DONE:         can_emit = 1'b0;
        default:           can_emit = 1'b0;
      endcase
    end

    assign emit_ok[c] = !busy_emit[c] && can_emit && credit_ok;
    assign setup_ok[c]   = !busy_emit[c] && emit_stage[c] == EMIT_DATA && !seg_ready[c] &&
        !measure_preamble[c] && (measure_done[c] || {1'b0, measure_block[c]} > needed);
    assign measure_ok[c] = !busy_measure[c] && !measure_done[c] &&
        ctx_written[c] > ctx_measure_pos[c];
    assign request[c]    = active[c] && region_valid[c] && (emit_ok[c] || setup_ok[c] || measure_ok[c]);
  end

  rbd_rr_arbiter #(
      .N(CONTEXTS)
  ) u_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (request),
      .advance    (issue_valid),
      .grant      (unused_grant),
      .grant_index(grant_index)
  );

  // The symbol buffer read port is taken two clocks later, so a job is only
  // issued while it is free of other traffic
  assign issue_valid = |request && symbuf_rd_ready;
  assign issue_ctx = grant_index;
  assign issue_job   = emit_ok[grant_index] ? JOB_EMIT :
      setup_ok[grant_index] ? JOB_SETUP : JOB_MEASURE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_reserved <= '0;
    end else begin
      out_reserved <= out_reserved + ($clog2(OUT_DEPTH + 1))
          '(issue_valid && issue_job == JOB_EMIT) - ($clog2(OUT_DEPTH + 1))'(out_pop);
    end
  end


  // ==========================================================================
  // Stage S: job set-up
  // ==========================================================================

  typedef struct packed {
    logic [CTX_BITS-1:0]   ctx;
    rbd_tag_t              tag;
    job_e                  job;
    track_t                state;
    pos_t                  pos;
    rbd_sym_kind_e         kind;
    logic                  last;
    turn_t                 nco;
    turn_t                 extra;
    logic [LOOKAHEAD:0]    radius_onehot;
    logic                  low_zero;
    unwrap_t               s_new;
    logic [HALF_POS_W-1:0] span;
    acc_t                  rot_x;
    acc_t                  rot_y;
  } side_t;

  logic                               s_valid;
  side_t                              s_side;
  logic                               s_fresh_emit;
  logic                               s_fresh_measure;
  track_t                             s_state;
  track_t                             s_next;
  logic                               s_next_ends_segment;

  logic          [   EMIT_WORD_W-1:0] emit_rd_data;
  logic          [MEASURE_WORD_W-1:0] measure_rd_data;
  emit_word_t                         s_emit_word;
  measure_word_t                      w_measure_word;

  rbd_ram_2p #(
      .WIDTH(EMIT_WORD_W),
      .DEPTH(CONTEXTS)
  ) u_emit_state (
      .clk    (clk),
      .wr_en  (s_emit_write),
      .wr_addr(s_side.ctx),
      .wr_data(s_emit_word),
      .rd_en  (issue_valid),
      .rd_addr(issue_ctx),
      .rd_data(emit_rd_data)
  );

  rbd_ram_2p #(
      .WIDTH(MEASURE_WORD_W),
      .DEPTH(CONTEXTS)
  ) u_measure_state (
      .clk    (clk),
      .wr_en  (w_live && w_job == JOB_MEASURE),
      .wr_addr(w_ctx),
      .wr_data(w_measure_word),
      .rd_en  (issue_valid),
      .rd_addr(issue_ctx),
      .rd_data(measure_rd_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) s_valid <= 1'b0;
    else s_valid <= issue_valid;
  end

  always_ff @(posedge clk) begin
    if (issue_valid) begin
      s_side          <= '0;
      s_side.ctx      <= issue_ctx;
      s_side.tag      <= ctx_tag[issue_ctx];
      s_side.job      <= issue_job;
      s_fresh_emit    <= fresh_emit[issue_ctx];
      s_fresh_measure <= fresh_measure[issue_ctx];
    end
  end

  // A fresh context starts from the all-zero words with the preamble pending
  always_comb begin
    emit_word_t    emit_word;
    measure_word_t measure_word;
    emit_word    = s_fresh_emit ? '0 : emit_word_t'(emit_rd_data);
    measure_word = measure_word_t'(measure_rd_data);
    if (s_fresh_measure) begin
      measure_word            = '0;
      measure_word.m_preamble = 1'b1;
    end
    s_state                = '0;
    s_state.m_done         = measure_word.m_done;
    s_state.m_preamble     = measure_word.m_preamble;
    s_state.m_block        = measure_word.m_block;
    s_state.m_index        = measure_word.m_index;
    s_state.acc_x          = measure_word.acc_x;
    s_state.acc_y          = measure_word.acc_y;
    s_state.phase_preamble = measure_word.phase_preamble;
    s_state.phase_last     = measure_word.phase_last;
    s_state.drift          = measure_word.drift;
    s_state.prefix         = measure_word.prefix;
    s_state.slips          = measure_word.slips;
    s_state.slip_count     = measure_word.slip_count;
    s_state.e_stage        = emit_word.e_stage;
    s_state.e_block        = emit_word.e_block;
    s_state.e_index        = emit_word.e_index;
    s_state.s_prev         = emit_word.s_prev;
    s_state.seg_ready      = seg_ready[s_side.ctx];
    s_state.seg_slip       = seg_slip[s_side.ctx];
    s_state.s_cur          = seg_phase[s_side.ctx];
    s_state.slope          = seg_slope[s_side.ctx];
  end

  assign s_live = s_valid && active[s_side.ctx] && ctx_tag[s_side.ctx] == s_side.tag;
  assign s_emit_write = s_live && s_side.job == JOB_EMIT;
  assign s_emit_word = '{
          e_stage: s_next.e_stage,
          e_block: s_next.e_block,
          e_index: s_next.e_index,
          s_prev: s_next.s_prev
      };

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
      .next         (s_next),
      .ends_segment (s_next_ends_segment)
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
      .wr_en  (ring_wr_en),
      .wr_addr(ring_wr_addr),
      .wr_data(ring_wr_data),
      .rd_en  (s_valid),
      .rd_addr(ring_high_addr),
      .rd_data(ring_high_data)
  );

  // Symbol read for measure and emit jobs
  assign symbuf_rd_valid  = s_valid && s_side.job != JOB_SETUP;
  assign symbuf_rd.tag    = s_side.tag;
  assign symbuf_rd.region = ctx_region[s_side.ctx];
  assign symbuf_rd.index  = s_pos;

  // NCO phase and the data phase interpolation products
  logic signed [SLOPE_W+HALF_POS_W:0] s_interp;
  logic        [      HALF_POS_W-1:0] s_offset;
  logic        [      HALF_POS_W-1:0] s_half_pos;
  turn_t                              s_nco;
  turn_t                              s_data_phase;

  assign s_half_pos = HALF_POS_W'(s_pos) << 1;
  assign s_offset = s_half_pos - s_anchor;
  assign s_interp   = (SLOPE_W + HALF_POS_W + 1)'(s_state.slope) *
      (SLOPE_W + HALF_POS_W + 1)'($signed(
      {1'b0, s_offset}
  ));
  assign s_nco      = ctx_phase0[s_side.ctx] +
      turn_t'(unsigned'(32'(ctx_freq[s_side.ctx]) * signed'(32'(s_pos))));

  always_comb begin
    if (s_state.seg_slip) begin
      s_data_phase = (s_half_pos << 1) < (s_anchor + s_target) ? turn_t'(s_state.s_prev) :
          turn_t'(s_state.s_cur);
    end else begin
      s_data_phase = turn_t'(s_state.s_prev) + turn_t'(s_interp >>> 16);
    end
  end

  // ==========================================================================
  // Stage A: rotation angle and smoothed phase
  // ==========================================================================

  logic  a_valid;
  side_t a_side;
  logic  a_pilot_ring;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) a_valid <= 1'b0;
    else a_valid <= s_valid;
  end

  always_ff @(posedge clk) begin
    a_side               <= s_side;
    a_side.state         <= s_state;
    a_side.pos           <= s_pos;
    a_side.kind          <= s_kind;
    a_side.last          <= s_last;
    a_side.nco           <= s_nco;
    a_side.radius_onehot <= s_radius;
    a_side.low_zero      <= s_low_zero;
    a_side.span          <= s_target - s_anchor;
    a_pilot_ring         <= 1'b0;
    if (s_side.job == JOB_MEASURE) begin
      a_side.extra <= s_ref;
    end else begin
      case (s_state.e_stage)
        EMIT_PREAMBLE: a_side.extra <= turn_t'(s_state.phase_preamble);
        EMIT_DATA:     a_side.extra <= s_data_phase;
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

  ring_t                       a_low;
  ring_t                       a_high;
  prefix_t                     a_window_sum;
  logic        [         16:0] a_window_inverse;
  logic signed [PREFIX_W+17:0] a_window_mean;

  assign a_low  = ring_t'(ring_low_data);
  assign a_high = ring_t'(ring_high_data);

  always_comb begin
    a_window_inverse = WINDOW_INVERSE[0];
    for (int d = 0; d <= LOOKAHEAD; d++) begin
      if (a_side.radius_onehot[d]) a_window_inverse = WINDOW_INVERSE[d];
    end
    a_window_sum = a_high.prefix - (a_side.low_zero ? prefix_t'(0) : a_low.prefix);
    a_window_mean = (PREFIX_W + 18)'(a_window_sum) *
        (PREFIX_W + 18)'($signed({1'b0, a_window_inverse}));
  end

  // ==========================================================================
  // Stage R: symbol rotation
  // ==========================================================================

  logic  r_valid;
  side_t r_side;
  turn_t r_angle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) r_valid <= 1'b0;
    else r_valid <= a_valid;
  end

  always_ff @(posedge clk) begin
    r_side  <= a_side;
    r_angle <= -(a_side.nco + (a_pilot_ring ? turn_t'(a_low.phase) : a_side.extra));
    if (a_side.job == JOB_SETUP) r_side.s_new <= unwrap_t'(a_window_mean >>> 16);
  end

  logic                       rot_out_valid;
  logic signed [SAMPLE_W-1:0] rot_x;
  logic signed [SAMPLE_W-1:0] rot_y;
  side_t                      rot_side;
  logic                       vec_out_valid;
  turn_t                      vec_angle;
  side_t                      vec_side;

  rbd_phase_tracker_cordic #(
      .side_t(side_t)
  ) u_cordic (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (r_valid),
      .in_side      (r_side),
      .in_x         (signed'(symbuf_rsp.data[SAMPLE_W-1:0])),
      .in_y         (signed'(symbuf_rsp.data[IQ_W-1:SAMPLE_W])),
      .in_angle     (r_angle),
      .rot_out_valid(rot_out_valid),
      .rot_side     (rot_side),
      .rot_x        (rot_x),
      .rot_y        (rot_y),
      .vec_out_valid(vec_out_valid),
      .vec_side     (vec_side),
      .vec_angle    (vec_angle)
  );

  // Derotated symbols to the demapper
  logic                           out_in_ready;
  sym_t                           out_in;
  logic                           out_valid_raw;
  sym_t                           out_data;
  logic                           out_live;
  logic [$clog2(OUT_DEPTH+1)-1:0] unused_out_level;

  always_comb begin
    out_in      = '0;
    out_in.tag  = rot_side.tag;
    out_in.kind = rot_side.kind;
    out_in.i    = rot_x;
    out_in.q    = rot_y;
    out_in.last = rot_side.last;
  end

  rbd_fifo #(
      .T    (sym_t),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rot_out_valid && rot_side.job == JOB_EMIT),
      .in_ready (out_in_ready),
      .in_data  (out_in),
      .out_valid(out_valid_raw),
      .out_ready(out_pop),
      .out_data (out_data),
      .level    (unused_out_level)
  );

  // Symbols of a killed burst are dropped at the head. The last symbols of a
  // finished burst can still be queued after its context went inactive, so
  // the test is on the kill, not on the active flag.
  assign out_live = !killed[out_data.tag.ctx] && ctx_tag[out_data.tag.ctx] == out_data.tag &&
      !(kill_valid && kill.tag == out_data.tag);
  assign sym_valid = out_valid_raw && out_live;
  assign sym = out_data;
  assign out_pop = out_valid_raw && (sym_ready || !out_live);

  // ==========================================================================
  // Next state
  // ==========================================================================

  track_t               next;
  logic                 block_end;
  unwrap_t              block_phase;
  logic    [DLEN_W-1:0] v_data_len;

  assign v_data_len = ctx_data_len[vec_side.ctx];

  rbd_phase_tracker_step u_step (
      .job        (vec_side.job),
      .state      (vec_side.state),
      .acc_x      (vec_side.rot_x),
      .acc_y      (vec_side.rot_y),
      .smoothed   (vec_side.s_new),
      .angle      (vec_angle),
      .data_len   (v_data_len),
      .modulation (ctx_mod[vec_side.ctx]),
      .next       (next),
      .block_end  (block_end),
      .block_phase(block_phase)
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
        slip_count: next.slip_count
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
    else sym_freed_valid <= s_emit_write;
  end

  always_ff @(posedge clk) begin
    sym_freed.tag <= s_side.tag;
    case (s_next.e_stage)
      EMIT_PREAMBLE: sym_freed.count <= pos_t'(s_next.e_index);
      EMIT_FIRST_PILOTS: sym_freed.count <= pos_t'(PREAMBLE_SYMBOLS);
      EMIT_DATA: sym_freed.count <= segment_start(s_next.e_block) + pos_t'(s_next.e_index);
      EMIT_PILOTS: sym_freed.count <= segment_start(s_next.e_block - block_t'(LOOKAHEAD));
      EMIT_DONE:
      sym_freed.count <= pos_t'(PREAMBLE_SYMBOLS) + pos_t'(s_data_len) +
          pos_t'(s_blocks) * pos_t'(PILOT_SYMBOLS);
      default: sym_freed.count <= '0;
    endcase
  end

  logic              done_event;
  logic              release_ready;
  logic              report_ready;
  rbd_region_t       release_in;
  rbd_metric_t       report_in;
  logic        [2:0] unused_release_level;
  logic        [2:0] unused_report_level;
  logic              unused_inputs;

  // Fields the tracker does not use; a read error is claimed by the buffer
  assign unused_inputs = ^{est, symbuf_rsp, a_high.phase, vec_side, w_state, s_next, rot_side};

  assign done_event    = w_live && w_job == JOB_EMIT && w_last;

  always_comb begin
    release_in        = '0;
    release_in.tag    = w_tag;
    release_in.pool   = POOL_SYMBOL;
    release_in.region = ctx_region[w_ctx];
    report_in         = '0;
    report_in.tag     = w_tag;
    report_in.kind    = MET_SLIPS;
    report_in.value   = METRIC_W'(w_state.slip_count);
  end

  rbd_fifo #(
      .T    (rbd_region_t),
      .DEPTH(4)
  ) u_release (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (done_event),
      .in_ready (release_ready),
      .in_data  (release_in),
      .out_valid(region_release_valid),
      .out_ready(region_release_ready),
      .out_data (region_release),
      .level    (unused_release_level)
  );

  rbd_fifo #(
      .T    (rbd_metric_t),
      .DEPTH(4)
  ) u_report (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (done_event),
      .in_ready (report_ready),
      .in_data  (report_in),
      .out_valid(metric_valid),
      .out_ready(metric_ready),
      .out_data (metric),
      .level    (unused_report_level)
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
      if (s_valid && s_side.job == JOB_EMIT) busy_emit[s_side.ctx] <= 1'b0;
      if (w_valid && w_job == JOB_SETUP) busy_emit[w_ctx] <= 1'b0;
      if (w_valid && w_job == JOB_MEASURE) busy_measure[w_ctx] <= 1'b0;
      if (issue_valid && issue_job == JOB_MEASURE) fresh_measure[issue_ctx] <= 1'b0;
      if (issue_valid && issue_job != JOB_MEASURE) fresh_emit[issue_ctx] <= 1'b0;

      if (s_emit_write && s_next_ends_segment) seg_ready[s_side.ctx] <= 1'b0;
      if (w_live && w_job == JOB_SETUP) seg_ready[w_ctx] <= 1'b1;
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
      measure_preamble[w_ctx] <= w_state.m_preamble;
      measure_done[w_ctx]     <= w_state.m_done;
      measure_block[w_ctx]    <= w_state.m_block;
    end

    if (w_live && w_job == JOB_SETUP) begin
      seg_phase[w_ctx] <= w_state.s_cur;
      seg_slope[w_ctx] <= w_state.slope;
      seg_slip[w_ctx]  <= w_state.seg_slip;
    end

    if (s_emit_write) begin
      emit_stage[s_side.ctx] <= s_next.e_stage;
      emit_block[s_side.ctx] <= s_next.e_block;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_output_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      rot_out_valid && rot_side.job == JOB_EMIT |-> out_in_ready);
  a_read_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) symbuf_rd_valid |-> symbuf_rd_ready);
  a_response_in_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_valid && r_side.job != JOB_SETUP |-> symbuf_rsp_valid || !active[r_side.ctx]);
  a_end_queues :
  assert property (@(posedge clk) disable iff (!rst_n) done_event |-> release_ready && report_ready);
`endif

endmodule
