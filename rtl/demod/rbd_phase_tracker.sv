// ============================================================================
// rbd_phase_tracker.sv : NCO derotation, pilot phase smoothing and slip tests
// ============================================================================

module rbd_phase_tracker
  import rbd_pkg::*;
  import rbd_phase_tracker_pkg::*;
#(
    parameter rbd_cfg_t CFG   = RBD_CFG_DEFAULT,
    parameter type      sym_t = rbd_pkg::rbd_sym_t
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  ctx_start_valid,
    input  rbd_ctx_start_t        ctx_start,
    input  logic                  kill_valid,
    input  rbd_kill_t             kill,
    input  logic                  est_valid,
    input  logic                  est_ready,
    input  rbd_est_t              est,
    input  logic                  region_grant_valid,
    input  rbd_region_t           region_grant,
    input  logic                  symbuf_wr_valid,
    input  logic                  symbuf_wr_ready,
    input  rbd_symbuf_wr_t        symbuf_wr,
    input  logic                  sym_written_valid,
    input  rbd_sym_count_t        sym_written,
    output logic                  sym_freed_valid,
    output rbd_sym_count_t        sym_freed,
    output logic                  symbuf_rd_valid,
    input  logic                  symbuf_rd_ready,
    output rbd_symbuf_rd_t        symbuf_rd,
    input  logic                  symbuf_rsp_valid,
    input  rbd_symbuf_rsp_t       symbuf_rsp,
    output logic                  sym_valid,
    input  logic                  sym_ready,
    output sym_t                  sym,
    output logic                  region_req_valid,
    input  logic                  region_req_ready,
    output rbd_region_req_t       region_req,
    output logic                  region_release_valid,
    input  logic                  region_release_ready,
    output rbd_region_t           region_release,
    output logic                  metric_valid,
    input  logic                  metric_ready,
    output rbd_metric_t           metric,
    output logic                  claim_valid,
    input  logic                  claim_ready,
    output rbd_claim_t            claim,
    output logic                  mem_event_valid,
    input  logic                  mem_event_ready,
    output rbd_mem_event_t        mem_event,
    output logic            [1:0] mem_event_lost
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int CONTEXTS = int'(CFG.NUM_CONTEXTS);
  localparam int CTX_BITS = $clog2(CONTEXTS);
  localparam int OUT_DEPTH = 24;

  typedef logic [CTX_BITS-1:0] ctx_t;

  // ==========================================================================
  // Per-context flags and burst values
  // ==========================================================================

  // The measurement reads the data length, frequency and phase of its
  // context at every write, so they stay in flops. A context whose state word
  // failed is no longer served.
  logic        [CONTEXTS-1:0] active;
  logic        [CONTEXTS-1:0] killed;
  logic        [CONTEXTS-1:0] failed;
  logic        [CONTEXTS-1:0] serving;
  rbd_tag_t                   ctx_tag     [CONTEXTS];
  logic        [  DLEN_W-1:0] ctx_data_len[CONTEXTS];
  rbd_mod_e                   ctx_mod     [CONTEXTS];
  turn_t                      ctx_phase0  [CONTEXTS];
  logic signed [  FREQ_W-1:0] ctx_freq    [CONTEXTS];
  logic                       est_fire;
  ctx_t                       est_ctx;
  turn_t                      est_phase0;
  logic                       done_valid;
  rbd_tag_t                   done_tag;
  logic        [SREGION_W-1:0] done_region;
  logic        [  SLIP_W-1:0] done_slips;
  logic                       fail_valid;
  ctx_t                       fail_ctx;

  assign est_fire = est_valid && est_ready;
  assign est_ctx  = est.tag.ctx;
  assign serving  = active & ~failed;

  // Phase at symbol 0 from the phase at the preamble centre (symbol 31.5)
  assign est_phase0 = est.phase -
      turn_t'(unsigned'((32'(est.freq) * (PREAMBLE_SYMBOLS - 1)) >>> 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= '0;
      killed <= '0;
      failed <= '0;
    end else begin
      if (done_valid) active[done_tag.ctx] <= 1'b0;
      if (est_fire) active[est_ctx] <= 1'b1;
      if (fail_valid) failed[fail_ctx] <= 1'b1;
      if (ctx_start_valid) begin
        active[ctx_start.tag.ctx] <= 1'b0;
        killed[ctx_start.tag.ctx] <= 1'b0;
        failed[ctx_start.tag.ctx] <= 1'b0;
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
    end
    if (est_fire) begin
      ctx_freq[est_ctx]   <= est.freq;
      ctx_phase0[est_ctx] <= est_phase0;
    end
  end

  // ==========================================================================
  // Measurement from the write stream
  // ==========================================================================

  logic                                sym_rd_valid;
  rbd_tag_t                            sym_rd_tag;
  logic                                sym_word_valid;
  logic                                sym_word_ok;
  measure_word_t                       sym_word;
  measure_word_t                       sym_wr_word;
  logic                                z_valid;
  rbd_tag_t                            z_tag;
  block_t                              z_block;
  z_t                                  z_x;
  z_t                                  z_y;
  logic                                angle_valid;
  rbd_tag_t                            angle_tag;
  logic                                angle_preamble;
  block_t                              angle_block;
  turn_t                               angle;
  logic                                preamble_valid;
  rbd_tag_t                            preamble_tag;

  rbd_phase_tracker_measure #(
      .CONTEXTS(CONTEXTS)
  ) u_measure (
      .clk            (clk),
      .rst_n          (rst_n),
      .wr_valid       (symbuf_wr_valid && symbuf_wr_ready),
      .wr             (symbuf_wr),
      .live           (serving),
      .ctx_tag        (ctx_tag),
      .ctx_data_len   (ctx_data_len),
      .ctx_freq       (ctx_freq),
      .ctx_phase0     (ctx_phase0),
      .start_valid    (est_fire),
      .start_ctx      (est_ctx),
      .sym_rd_valid   (sym_rd_valid),
      .sym_rd_tag     (sym_rd_tag),
      .sym_word_valid (sym_word_valid),
      .sym_word_ok    (sym_word_ok),
      .sym_word       (sym_word),
      .sym_wr_word    (sym_wr_word),
      .z_valid        (z_valid),
      .z_tag          (z_tag),
      .z_block        (z_block),
      .z_x            (z_x),
      .z_y            (z_y),
      .angle_valid    (angle_valid),
      .angle_tag      (angle_tag),
      .angle_preamble (angle_preamble),
      .angle_block    (angle_block),
      .angle          (angle),
      .preamble_valid (preamble_valid),
      .preamble_tag   (preamble_tag)
  );

  logic          prior_read_valid;
  rbd_tag_t      prior_read_tag;
  measure_word_t prior_read_word;
  logic          prior_valid;
  measure_item_t prior;

  logic       prior_drift_valid;
  logic       prior_drift_ready;
  drift_sum_t prior_drift_x;
  logic       prior_drift_out_valid;
  turn_t      drift_out_angle;

  rbd_phase_tracker_prior u_prior (
      .clk            (clk),
      .rst_n          (rst_n),
      .preamble_valid (prior_read_valid),
      .preamble_tag   (prior_read_tag),
      .preamble_x     (prior_read_word.preamble_x),
      .preamble_y     (prior_read_word.preamble_y),
      .preamble_energy(prior_read_word.energy),
      .drift_valid    (prior_drift_valid),
      .drift_ready    (prior_drift_ready),
      .drift_x        (prior_drift_x),
      .drift_out_valid(prior_drift_out_valid),
      .drift_out_angle(drift_out_angle),
      .prior_valid    (prior_valid),
      .prior          (prior)
  );

  // ==========================================================================
  // Measurement and set-up state
  // ==========================================================================

  logic                         end_valid;
  measure_item_t                end_item;
  logic                         job_request;
  rbd_tag_t                     job_tag;
  slot_t                        job_slot;
  logic                         job_grant;
  logic                         job_word_valid;
  logic                         job_word_ok;
  slot_t                        job_word_slot;
  measure_word_t                job_word;
  logic          [CONTEXTS-1:0] drift_ready;
  logic                         measure_error_valid;
  state_error_t                 measure_error;

  rbd_phase_tracker_state #(
      .CONTEXTS(CONTEXTS)
  ) u_state (
      .clk           (clk),
      .rst_n         (rst_n),
      .live          (serving),
      .ctx_tag       (ctx_tag),
      .est_valid     (est_fire),
      .est_ctx       (est_ctx),
      .sym_rd_valid  (sym_rd_valid),
      .sym_rd_tag    (sym_rd_tag),
      .sym_word_valid(sym_word_valid),
      .sym_word_ok   (sym_word_ok),
      .sym_word      (sym_word),
      .sym_wr_word   (sym_wr_word),
      .preamble_valid  (preamble_valid),
      .preamble_tag    (preamble_tag),
      .prior_read_valid(prior_read_valid),
      .prior_read_tag  (prior_read_tag),
      .prior_read_word (prior_read_word),
      .prior_valid     (prior_valid),
      .prior           (prior),
      .end_valid     (end_valid),
      .end_item      (end_item),
      .job_request   (job_request),
      .job_tag       (job_tag),
      .job_slot      (job_slot),
      .job_grant     (job_grant),
      .job_word_valid(job_word_valid),
      .job_word_ok   (job_word_ok),
      .job_word_slot (job_word_slot),
      .job_word      (job_word),
      .drift_ready   (drift_ready),
      .error_valid   (measure_error_valid),
      .error         (measure_error)
  );

  // ==========================================================================
  // Block set-up
  // ==========================================================================

  logic                   seg_valid;
  rbd_tag_t               seg_tag;
  block_t                 seg_block;
  turn_t                  seg_phase;
  logic                   seg_slip;
  logic      [SLIP_W-1:0] seg_slips;
  logic                   window_valid;
  slot_t                  window_slot;
  logic                   decide;
  slot_t                  decide_slot;
  logic      [ TESTS-1:0] found_now;
  desc_t                  slot_desc     [ SLOTS];
  sum_t                   bank_x        [ BANKS] [WINDOW];
  sum_t                   bank_y        [ BANKS] [WINDOW];
  turn_t                  test_drift    [ BANKS] [ TESTS];
  product_t               product_x     [ BANKS] [ TESTS];
  product_t               product_y     [ BANKS] [ TESTS];
  drift_sum_t             slot_total_x  [ BANKS];
  drift_sum_t             slot_total_y  [ BANKS];
  turn_t                  commit_drift  [ BANKS];
  logic                   bank_free_valid;
  logic      [BANK_W-1:0] bank_free;
  logic                   done_job;
  slot_t                  done_slot;
  logic                   test_drift_valid;
  drift_sum_t             test_drift_x;
  drift_sum_t             test_drift_y;
  slot_t                  test_drift_slot;
  logic      [       2:0] test_drift_index;
  logic                   test_drift_out_valid;
  slot_t                  test_drift_out_slot;
  logic      [       2:0] test_drift_out_index;
  logic                   smooth_drift_valid;
  logic                   smooth_drift_ready;
  drift_sum_t             smooth_drift_x;
  drift_sum_t             smooth_drift_y;
  slot_t                  smooth_drift_slot;
  logic                   smooth_drift_out_valid;
  slot_t                  smooth_drift_out_slot;

  rbd_phase_tracker_drift u_drift (
      .clk             (clk),
      .rst_n           (rst_n),
      .test_valid      (test_drift_valid),
      .test_x          (test_drift_x),
      .test_y          (test_drift_y),
      .test_slot       (test_drift_slot),
      .test_index      (test_drift_index),
      .smooth_valid    (smooth_drift_valid),
      .smooth_ready    (smooth_drift_ready),
      .smooth_x        (smooth_drift_x),
      .smooth_y        (smooth_drift_y),
      .smooth_slot     (smooth_drift_slot),
      .prior_valid     (prior_drift_valid),
      .prior_ready     (prior_drift_ready),
      .prior_x         (prior_drift_x),
      .test_out_valid  (test_drift_out_valid),
      .test_out_slot   (test_drift_out_slot),
      .test_out_index  (test_drift_out_index),
      .smooth_out_valid(smooth_drift_out_valid),
      .smooth_out_slot (smooth_drift_out_slot),
      .prior_out_valid (prior_drift_out_valid),
      .out_angle       (drift_out_angle)
  );

  rbd_phase_tracker_setup #(
      .CONTEXTS(CONTEXTS)
  ) u_setup (
      .clk           (clk),
      .rst_n         (rst_n),
      .live          (serving),
      .ctx_tag       (ctx_tag),
      .ctx_data_len  (ctx_data_len),
      .ctx_mod       (ctx_mod),
      .z_valid       (z_valid),
      .z_tag         (z_tag),
      .z_block       (z_block),
      .z_x           (z_x),
      .z_y           (z_y),
      .drift_ready   (drift_ready),
      .job_request   (job_request),
      .job_tag       (job_tag),
      .job_slot      (job_slot),
      .job_grant     (job_grant),
      .job_word_valid(job_word_valid),
      .job_word_ok   (job_word_ok),
      .job_word_slot (job_word_slot),
      .job_word      (job_word),
      .window_valid  (window_valid),
      .window_slot   (window_slot),
      .slot_desc     (slot_desc),
      .bank_x        (bank_x),
      .bank_y        (bank_y),
      .product_x     (product_x),
      .product_y     (product_y),
      .slot_total_x  (slot_total_x),
      .slot_total_y  (slot_total_y),
      .commit_drift  (commit_drift),
      .test_drift    (test_drift),
      .drift_valid    (test_drift_valid),
      .drift_x        (test_drift_x),
      .drift_y        (test_drift_y),
      .drift_slot     (test_drift_slot),
      .drift_index    (test_drift_index),
      .drift_out_valid(test_drift_out_valid),
      .drift_out_slot (test_drift_out_slot),
      .drift_out_index(test_drift_out_index),
      .drift_out_angle(drift_out_angle),
      .bank_free_valid(bank_free_valid),
      .bank_free      (bank_free),
      .done_valid    (done_job),
      .done_slot     (done_slot)
  );

  logic           test_vector_valid;
  sum_t           test_vector_x;
  sum_t           test_vector_y;
  slot_t          test_vector_slot;
  logic     [2:0] test_vector_index;
  logic           smooth_vector_valid;
  logic           smooth_vector_ready;
  sum_t           smooth_vector_x;
  sum_t           smooth_vector_y;
  slot_t          smooth_vector_slot;
  logic     [2:0] smooth_vector_index;
  logic           test_angle_valid;
  logic           smooth_angle_valid;
  slot_t          window_angle_slot;
  logic     [2:0] window_angle_index;
  turn_t          window_angle;

  rbd_phase_tracker_test u_test (
      .clk         (clk),
      .rst_n       (rst_n),
      .window_valid(window_valid),
      .window_slot (window_slot),
      .slot_desc   (slot_desc),
      .bank_x      (bank_x),
      .bank_y      (bank_y),
      .test_drift  (test_drift),
      .vector_valid(test_vector_valid),
      .vector_x    (test_vector_x),
      .vector_y    (test_vector_y),
      .vector_slot (test_vector_slot),
      .vector_index(test_vector_index),
      .angle_valid (test_angle_valid),
      .angle_slot  (window_angle_slot),
      .angle_index (window_angle_index),
      .angle       (window_angle),
      .decide      (decide),
      .decide_slot (decide_slot),
      .found_now   (found_now)
  );

  rbd_phase_tracker_angles u_angles (
      .clk             (clk),
      .rst_n           (rst_n),
      .test_valid      (test_vector_valid),
      .test_x          (test_vector_x),
      .test_y          (test_vector_y),
      .test_slot       (test_vector_slot),
      .test_index      (test_vector_index),
      .smooth_valid    (smooth_vector_valid),
      .smooth_ready    (smooth_vector_ready),
      .smooth_x        (smooth_vector_x),
      .smooth_y        (smooth_vector_y),
      .smooth_slot     (smooth_vector_slot),
      .smooth_index    (smooth_vector_index),
      .test_out_valid  (test_angle_valid),
      .smooth_out_valid(smooth_angle_valid),
      .out_slot        (window_angle_slot),
      .out_index       (window_angle_index),
      .out_angle       (window_angle)
  );

  rbd_phase_tracker_smooth #(
      .CONTEXTS(CONTEXTS)
  ) u_smooth (
      .clk          (clk),
      .rst_n        (rst_n),
      .live         (serving),
      .ctx_tag      (ctx_tag),
      .decide       (decide),
      .decide_slot  (decide_slot),
      .found_now    (found_now),
      .slot_desc    (slot_desc),
      .bank_x       (bank_x),
      .bank_y       (bank_y),
      .product_x    (product_x),
      .product_y    (product_y),
      .slot_total_x (slot_total_x),
      .slot_total_y (slot_total_y),
      .commit_drift (commit_drift),
      .bank_free_valid(bank_free_valid),
      .bank_free      (bank_free),
      .done_valid   (done_job),
      .done_slot    (done_slot),
      .end_valid    (end_valid),
      .end_item     (end_item),
      .drift_valid    (smooth_drift_valid),
      .drift_ready    (smooth_drift_ready),
      .drift_x        (smooth_drift_x),
      .drift_y        (smooth_drift_y),
      .drift_slot     (smooth_drift_slot),
      .drift_out_valid(smooth_drift_out_valid),
      .drift_out_slot (smooth_drift_out_slot),
      .drift_out_angle(drift_out_angle),
      .vector_valid   (smooth_vector_valid),
      .vector_ready   (smooth_vector_ready),
      .vector_x       (smooth_vector_x),
      .vector_y       (smooth_vector_y),
      .vector_slot    (smooth_vector_slot),
      .vector_index   (smooth_vector_index),
      .angle_valid    (smooth_angle_valid),
      .angle_slot     (window_angle_slot),
      .angle_index    (window_angle_index),
      .angle          (window_angle),
      .seg_valid    (seg_valid),
      .seg_tag      (seg_tag),
      .seg_block    (seg_block),
      .seg_phase    (seg_phase),
      .seg_slip     (seg_slip),
      .seg_slips    (seg_slips)
  );

  // ==========================================================================
  // Emission
  // ==========================================================================

  logic                         out_valid;
  rbd_tag_t                     out_tag;
  rbd_sym_kind_e                out_kind;
  logic                         out_last;
  logic signed   [SAMPLE_W-1:0] out_x;
  logic signed   [SAMPLE_W-1:0] out_y;
  logic                         out_pop;
  logic                         emit_error_valid;
  state_error_t                 emit_error;

  rbd_phase_tracker_emit #(
      .CONTEXTS (CONTEXTS),
      .OUT_DEPTH(OUT_DEPTH)
  ) u_emit (
      .clk               (clk),
      .rst_n             (rst_n),
      .live              (serving),
      .ctx_tag           (ctx_tag),
      .start_valid       (ctx_start_valid),
      .start_tag         (ctx_start.tag),
      .start_data_len    (ctx_start.desc.data_len),
      .est_valid         (est_fire),
      .est_tag           (est.tag),
      .est_freq          (est.freq),
      .est_phase0        (est_phase0),
      .region_grant_valid(region_grant_valid),
      .region_grant      (region_grant),
      .angle_valid       (angle_valid),
      .angle_tag         (angle_tag),
      .angle_preamble    (angle_preamble),
      .angle_block       (angle_block),
      .angle             (angle),
      .seg_valid         (seg_valid),
      .seg_tag           (seg_tag),
      .seg_block         (seg_block),
      .seg_phase         (seg_phase),
      .seg_slip          (seg_slip),
      .seg_slips         (seg_slips),
      .region_req_valid  (region_req_valid),
      .region_req_ready  (region_req_ready),
      .region_req        (region_req),
      .symbuf_rd_valid   (symbuf_rd_valid),
      .symbuf_rd         (symbuf_rd),
      .symbuf_rsp_valid  (symbuf_rsp_valid),
      .symbuf_rsp        (symbuf_rsp),
      .sym_freed_valid   (sym_freed_valid),
      .sym_freed         (sym_freed),
      .out_valid         (out_valid),
      .out_tag           (out_tag),
      .out_kind          (out_kind),
      .out_last          (out_last),
      .out_x             (out_x),
      .out_y             (out_y),
      .out_pop           (out_pop),
      .done_valid        (done_valid),
      .done_tag          (done_tag),
      .done_region       (done_region),
      .done_slips        (done_slips),
      .error_valid       (emit_error_valid),
      .error             (emit_error)
  );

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
      .in_valid            (out_valid),
      .in_tag              (out_tag),
      .in_kind             (out_kind),
      .in_last             (out_last),
      .in_x                (out_x),
      .in_y                (out_y),
      .out_pop             (out_pop),
      .sym_valid           (sym_valid),
      .sym_ready           (sym_ready),
      .sym                 (sym),
      .done_valid          (done_valid),
      .done_tag            (done_tag),
      .done_region         (done_region),
      .done_slips          (done_slips),
      .region_release_valid(region_release_valid),
      .region_release_ready(region_release_ready),
      .region_release      (region_release),
      .metric_valid        (metric_valid),
      .metric_ready        (metric_ready),
      .metric              (metric),
      .measure_error_valid (measure_error_valid),
      .measure_error       (measure_error),
      .emit_error_valid    (emit_error_valid),
      .emit_error          (emit_error),
      .failed              (failed),
      .fail_valid          (fail_valid),
      .fail_ctx            (fail_ctx),
      .claim_valid         (claim_valid),
      .claim_ready         (claim_ready),
      .claim               (claim),
      .mem_event_valid     (mem_event_valid),
      .mem_event_ready     (mem_event_ready),
      .mem_event           (mem_event),
      .mem_event_lost      (mem_event_lost)
  );

  // Progress of the writes is taken from the write stream itself
  logic unused_inputs;
  assign unused_inputs = ^{sym_written_valid, sym_written, est, prior_read_word};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_read_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) symbuf_rd_valid |-> symbuf_rd_ready);
  a_drift_before_decision :
  assert property (@(posedge clk) disable iff (!rst_n)
      decide |-> !test_drift_valid || test_drift_slot != decide_slot);
`endif

endmodule
