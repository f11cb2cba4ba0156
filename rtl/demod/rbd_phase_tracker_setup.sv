// ============================================================================
// rbd_phase_tracker_setup.sv : set-up jobs, window rotation and slip tests
// ============================================================================

module rbd_phase_tracker_setup
  import rbd_pkg::*;
  import rbd_phase_tracker_pkg::*;
#(
    parameter int CONTEXTS = 64
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic       [CONTEXTS-1:0] live,
    input  rbd_tag_t                  ctx_tag      [CONTEXTS],
    input  logic       [  DLEN_W-1:0] ctx_data_len [CONTEXTS],
    input  rbd_mod_e                  ctx_mod      [CONTEXTS],
    // Measured block phasors and preamble class
    input  logic                      z_valid,
    input  rbd_tag_t                  z_tag,
    input  block_t                    z_block,
    input  z_t                        z_x,
    input  z_t                        z_y,
    // Job start through the state word
    input  logic       [CONTEXTS-1:0] drift_ready,
    output logic                      job_request,
    output rbd_tag_t                  job_tag,
    output slot_t                     job_slot,
    input  logic                      job_grant,
    input  logic                      job_word_valid,
    input  logic                      job_word_ok,
    input  slot_t                     job_word_slot,
    input  measure_word_t             job_word,
    // Rotated windows, for the tests and the smoothing
    output logic                      window_valid,
    output slot_t                     window_slot,
    output desc_t                     slot_desc    [   SLOTS],
    output sum_t                      bank_x       [   BANKS][WINDOW],
    output sum_t                      bank_y       [   BANKS][WINDOW],
    output product_t                  product_x    [   BANKS][ TESTS],
    output product_t                  product_y    [   BANKS][ TESTS],
    output drift_sum_t                slot_total_x [   BANKS],
    output drift_sum_t                slot_total_y [   BANKS],
    output turn_t                     commit_drift [   BANKS],
    output turn_t                     test_drift   [   BANKS][ TESTS],
    // End of a job's use of its bank
    input  logic                      bank_free_valid,
    input  logic       [  BANK_W-1:0] bank_free,
    // Drift angles through the shared vector
    output logic                      drift_valid,
    output drift_sum_t                drift_x,
    output drift_sum_t                drift_y,
    output slot_t                     drift_slot,
    output logic       [         2:0] drift_index,
    input  logic                      drift_out_valid,
    input  slot_t                     drift_out_slot,
    input  logic       [         2:0] drift_out_index,
    input  turn_t                     drift_out_angle,
    input  logic                      done_valid,
    input  slot_t                     done_slot
);

  localparam int CTX_BITS = $clog2(CONTEXTS);
  localparam int JOB_DEPTH = 32;
  localparam int JOB_SPACING = 16;
  localparam int RING_LATENCY = ram_read_latency(2 * Z_W, CONTEXTS * Z_RING);
  localparam int ROTATE_LATENCY = (Y_W + 1) / 2 + 3;

  typedef logic [CTX_BITS-1:0] ctx_t;
  typedef logic signed [BLOCK_W+1:0] index_t;

  logic   [         CONTEXTS-1:0] busy;

  // ==========================================================================
  // Block phasor ring
  // ==========================================================================

  logic                           ring_rd_en;
  logic   [CTX_BITS+Z_RING_W-1:0] ring_rd_addr;
  logic   [            2*Z_W-1:0] ring_rd_data;

  rbd_ram_2p #(
      .WIDTH       (2 * Z_W),
      .DEPTH       (CONTEXTS * Z_RING),
      .SIZE_LATENCY(1'b1)
  ) u_ring (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (z_valid),
      .wr_addr({z_tag.ctx, z_block[Z_RING_W-1:0]}),
      .wr_data({z_y, z_x}),
      .rd_en  (ring_rd_en),
      .rd_addr(ring_rd_addr),
      .rd_data(ring_rd_data)
  );

  // ==========================================================================
  // Job queue
  // ==========================================================================

  typedef struct packed {
    rbd_tag_t tag;
    block_t   block;
  } job_t;

  logic                           job_push;
  job_t                           job_in;
  logic                           job_in_ready;
  logic                           job_valid;
  logic                           job_pop;
  job_t                           job_head;
  logic [$clog2(JOB_DEPTH+1)-1:0] unused_job_level;

  assign job_push = z_valid && live[z_tag.ctx] && ctx_tag[z_tag.ctx] == z_tag &&
      (z_block >= block_t'(LOOKAHEAD) || z_block == block_count(ctx_data_len[z_tag.ctx]) - 1'b1);
  assign job_in = '{tag: z_tag, block: z_block};

  rbd_fifo #(
      .T    (job_t),
      .DEPTH(JOB_DEPTH)
  ) u_jobs (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (job_push),
      .in_ready (job_in_ready),
      .in_data  (job_in),
      .out_valid(job_valid),
      .out_ready(job_pop),
      .out_data (job_head),
      .level    (unused_job_level)
  );

  // ==========================================================================
  // Job issue
  // ==========================================================================

  // A job reads its context's state word, and the window rotation starts
  // when the word returns. The next job waits for the rotation to end, and
  // starts at least JOB_SPACING clocks after it, which leaves the shared
  // window vector room for the smoothing between two jobs' tests.
  slot_t      next_slot;
  ctx_t       head_ctx;
  logic       head_live;
  logic       head_last;
  logic       head_ready;
  logic       starting;
  logic       rotating;
  logic [3:0] rotate_index;
  slot_t      rotate_slot;
  logic       rotate_done;
  logic       rotate_start;
  logic [4:0] since_grant;
  logic       spaced;

  // A job's bank holds its window, products and test results until its
  // smoothing windows are taken, and the next job of the bank waits for that
  logic [BANKS-1:0] bank_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_busy <= '0;
    end else begin
      if (bank_free_valid) bank_busy[bank_free] <= 1'b0;
      if (job_word_valid && !job_word_ok) bank_busy[job_word_slot[BANK_W-1:0]] <= 1'b0;
      if (job_grant) bank_busy[next_slot[BANK_W-1:0]] <= 1'b1;
    end
  end

  assign spaced = since_grant >= 5'(unsigned'(JOB_SPACING - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_grant <= 5'(JOB_SPACING - 1);
    else if (job_grant) since_grant <= '0;
    else if (!spaced) since_grant <= since_grant + 1'b1;
  end

  assign head_ctx     = job_head.tag.ctx;
  assign head_live    = live[head_ctx] && ctx_tag[head_ctx] == job_head.tag;
  assign head_last    = job_head.block == block_count(ctx_data_len[head_ctx]) - 1'b1;
  assign rotate_done  = rotating && rotate_index == 4'(unsigned'(WINDOW - 1));
  assign head_ready   = job_valid && head_live && drift_ready[head_ctx] && !busy[head_ctx];
  assign job_request  = head_ready && !starting && !rotating && spaced &&
      !bank_busy[next_slot[BANK_W-1:0]];
  assign job_tag      = job_head.tag;
  assign job_slot     = next_slot;
  assign job_pop      = job_valid && (!head_live || job_grant);
  assign rotate_start = job_word_valid && job_word_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      starting     <= 1'b0;
      rotating     <= 1'b0;
      rotate_index <= '0;
      next_slot    <= '0;
    end else begin
      if (job_grant) begin
        starting  <= 1'b1;
        next_slot <= next_slot + 1'b1;
      end else if (job_word_valid) begin
        starting <= 1'b0;
      end
      if (rotate_start) begin
        rotating     <= 1'b1;
        rotate_index <= '0;
      end else if (rotate_done) begin
        rotating <= 1'b0;
      end else if (rotating) begin
        rotate_index <= rotate_index + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (job_grant) begin
      slot_desc[next_slot].ctx        <= head_ctx;
      slot_desc[next_slot].tag        <= job_head.tag;
      slot_desc[next_slot].newest     <= job_head.block;
      slot_desc[next_slot].last       <= head_last;
      slot_desc[next_slot].first      <= job_head.block > block_t'(LOOKAHEAD) ?
          job_head.block - block_t'(LOOKAHEAD) : '0;
      slot_desc[next_slot].modulation <= ctx_mod[head_ctx];
    end
    if (job_word_valid) begin
      slot_desc[job_word_slot].drift      <= job_word.drift;
      slot_desc[job_word_slot].esn0_class <= job_word.esn0_class;
      slot_desc[job_word_slot].products   <= job_word.products;
      slot_desc[job_word_slot].last_slip  <= job_word.last_slip;
      slot_desc[job_word_slot].slips      <= job_word.slips;
    end
    if (rotate_start) rotate_slot <= job_word_slot;
  end

  // ==========================================================================
  // Window read and rotation by the drift
  // ==========================================================================

  desc_t  rotate_desc;
  index_t rotate_block;
  logic   rotate_present;

  assign rotate_desc = slot_desc[rotate_slot];
  assign rotate_block = index_t'(rotate_desc.first) + index_t'(rotate_index) - index_t'(LOOKAHEAD);
  assign rotate_present = rotate_block >= 0 && rotate_block <= index_t'(rotate_desc.newest);
  assign ring_rd_en = rotating;
  assign ring_rd_addr = {rotate_desc.ctx, rotate_block[Z_RING_W-1:0]};

  typedef struct packed {
    slot_t      slot;
    logic [3:0] index;
    logic       present;
  } rot_side_t;

  logic      [RING_LATENCY-1:0] ra_valid;
  rot_side_t                    ra_side    [RING_LATENCY];
  turn_t                        ra_angle   [RING_LATENCY];
  logic                         rb_valid;
  rot_side_t rb_side;
  turn_t     rb_angle;
  z_t        rb_x;
  z_t        rb_y;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ra_valid <= '0;
      rb_valid <= 1'b0;
    end else begin
      ra_valid <= (ra_valid << 1) | RING_LATENCY'(rotating);
      rb_valid <= ra_valid[RING_LATENCY-1];
    end
  end

  // The ring word is registered before it is used
  always_ff @(posedge clk) begin
    ra_side[0]  <= '{slot: rotate_slot, index: rotate_index, present: rotate_present};
    ra_angle[0] <= turn_t'(unsigned'(int'(rotate_desc.drift) * (LOOKAHEAD - int'(rotate_index))));
    for (int k = 1; k < RING_LATENCY; k++) begin
      ra_side[k]  <= ra_side[k-1];
      ra_angle[k] <= ra_angle[k-1];
    end
    rb_side  <= ra_side[RING_LATENCY-1];
    rb_angle <= ra_angle[RING_LATENCY-1];
    rb_x     <= z_t'(ring_rd_data[Z_W-1:0]);
    rb_y     <= z_t'(ring_rd_data[2*Z_W-1:Z_W]);
  end

  // Blocks outside the burst count as zero
  z_t rb_masked_x;
  z_t rb_masked_y;
  z_t rb_before_x;
  z_t rb_before_y;

  assign rb_masked_x = rb_side.present ? rb_x : z_t'(0);
  assign rb_masked_y = rb_side.present ? rb_y : z_t'(0);

  always_ff @(posedge clk) begin
    rb_before_x <= rb_masked_x;
    rb_before_y <= rb_masked_y;
  end

  // Products across the boundaries first + 1 to first + 4
  logic      rc_valid;
  rot_side_t rc_side;
  product_t  rc_x;
  product_t  rc_y;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rc_valid <= 1'b0;
    else rc_valid <= rb_valid && rb_side.index > 4'(unsigned'(LOOKAHEAD));
  end

  always_ff @(posedge clk) begin
    rc_side <= rb_side;
    rc_x    <= product_t'(rb_masked_x * rb_before_x) + product_t'(rb_masked_y * rb_before_y);
    rc_y    <= product_t'(rb_masked_y * rb_before_x) - product_t'(rb_masked_x * rb_before_y);
    if (rc_valid) begin
      product_x[rc_side.slot[BANK_W-1:0]][2'(rc_side.index-4'(unsigned'(LOOKAHEAD+1)))] <= rc_x;
      product_y[rc_side.slot[BANK_W-1:0]][2'(rc_side.index-4'(unsigned'(LOOKAHEAD+1)))] <= rc_y;
    end
  end

  logic                           rot_valid;
  y_t                             rot_x;
  y_t                             rot_y;
  rot_side_t [ROTATE_LATENCY-1:0] rot_delay;
  rot_side_t                      rot_side;

  rbd_cordic_rotate #(
      .WIDTH               (Y_W),
      .ANGLE_W             (PHASE_W),
      .ITERATIONS          (Y_W),
      .ITERATIONS_PER_STAGE(2)
  ) u_rotate (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rb_valid),
      .in_x     (Y_W'(rb_masked_x)),
      .in_y     (Y_W'(rb_masked_y)),
      .in_angle (rb_angle),
      .out_valid(rot_valid),
      .out_x    (rot_x),
      .out_y    (rot_y)
  );

  always_ff @(posedge clk) begin
    rot_delay[0] <= rb_side;
    for (int k = 1; k < ROTATE_LATENCY; k++) rot_delay[k] <= rot_delay[k-1];
  end

  assign rot_side = rot_delay[ROTATE_LATENCY-1];

  // Running sums of the rotated phasors, one bank per job in flight, so that
  // every window sum is the difference of two entries
  sum_t running_x;
  sum_t running_y;

  assign running_x = (rot_side.index == '0 ? sum_t'(0) : bank_x[rot_side.slot[BANK_W-1:0]][
      rot_side.index-1'b1]) + sum_t'(rot_x);
  assign running_y = (rot_side.index == '0 ? sum_t'(0) : bank_y[rot_side.slot[BANK_W-1:0]][
      rot_side.index-1'b1]) + sum_t'(rot_y);

  always_ff @(posedge clk) begin
    if (rot_valid) begin
      bank_x[rot_side.slot[BANK_W-1:0]][rot_side.index] <= running_x;
      bank_y[rot_side.slot[BANK_W-1:0]][rot_side.index] <= running_y;
    end
  end

  assign window_valid = rot_valid && rot_side.index == 4'(unsigned'(WINDOW - 1));
  assign window_slot  = rot_side.slot;

  // ==========================================================================
  // Drift of each test, with its own boundary left out
  // ==========================================================================

  logic             pd_valid;
  slot_t            pd_slot;
  drift_sum_t       pd_total_x;
  drift_sum_t       pd_total_y;
  drift_sum_t       pd_base_x;
  drift_sum_t       pd_base_y;
  drift_sum_t       pd_partial_x;
  drift_sum_t       pd_partial_y;
  drift_sum_t       pd_commit_x;
  drift_sum_t       pd_commit_y;
  logic             td_issue;
  logic       [2:0] td_index;
  slot_t            td_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pd_valid <= 1'b0;
    else pd_valid <= rc_valid && rc_side.index == 4'(unsigned'(WINDOW - 1));
  end

  // The context's drift sum is taken as the rotation starts. It cannot change
  // before the job ends, because a context's next commit waits for this job.
  always_ff @(posedge clk) begin
    if (rotate_start) begin
      pd_base_x <= job_word.sum_x;
      pd_base_y <= job_word.sum_y;
    end
  end

  // Products added one a clock as they are formed
  always_ff @(posedge clk) begin
    if (rc_valid) begin
      drift_sum_t from_x;
      drift_sum_t from_y;
      from_x = rc_side.index == 4'(unsigned'(LOOKAHEAD + 1)) ? pd_base_x : pd_partial_x;
      from_y = rc_side.index == 4'(unsigned'(LOOKAHEAD + 1)) ? pd_base_y : pd_partial_y;
      pd_partial_x <= from_x + DRIFT_W'(rc_x);
      pd_partial_y <= from_y + DRIFT_W'(rc_y);
      if (rc_side.index == 4'(unsigned'(LOOKAHEAD + 1))) begin
        pd_commit_x <= from_x + DRIFT_W'(rc_x);
        pd_commit_y <= from_y + DRIFT_W'(rc_y);
      end
      if (rc_side.index == 4'(unsigned'(WINDOW - 1))) begin
        pd_slot    <= rc_side.slot;
        pd_total_x <= from_x + DRIFT_W'(rc_x);
        pd_total_y <= from_y + DRIFT_W'(rc_y);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pd_valid) begin
      slot_total_x[pd_slot[BANK_W-1:0]] <= pd_total_x;
      slot_total_y[pd_slot[BANK_W-1:0]] <= pd_total_y;
    end
  end

  // Each test's drift, then the drift after the commit of the first product,
  // which the context's next job takes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      td_issue <= 1'b0;
      td_index <= '0;
    end else if (pd_valid) begin
      td_issue <= 1'b1;
      td_index <= '0;
    end else if (td_issue) begin
      td_issue <= td_index != 3'(unsigned'(TESTS));
      td_index <= td_index + 1'b1;
    end
  end

  drift_sum_t td_x;
  drift_sum_t td_y;

  assign td_x = td_index == 3'(unsigned'(TESTS)) ? pd_commit_x :
      pd_total_x - DRIFT_W'(product_x[td_slot[BANK_W-1:0]][td_index[1:0]]);
  assign td_y = td_index == 3'(unsigned'(TESTS)) ? pd_commit_y :
      pd_total_y - DRIFT_W'(product_y[td_slot[BANK_W-1:0]][td_index[1:0]]);

  always_ff @(posedge clk) if (pd_valid) td_slot <= pd_slot;

  assign drift_valid = td_issue;
  assign drift_x     = td_x;
  assign drift_y     = td_y;
  assign drift_slot  = td_slot;
  assign drift_index = td_index;

  always_ff @(posedge clk) begin
    if (drift_out_valid && drift_out_index == 3'(unsigned'(TESTS)))
      commit_drift[drift_out_slot[BANK_W-1:0]] <= drift_out_angle;
    else if (drift_out_valid)
      test_drift[drift_out_slot[BANK_W-1:0]][drift_out_index[1:0]] <= drift_out_angle;
  end

  // ==========================================================================
  // Per-context state
  // ==========================================================================

  // A job whose state word cannot be read is dropped at its start
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= '0;
    end else begin
      if (job_grant) busy[head_ctx] <= 1'b1;
      if (done_valid) busy[slot_desc[done_slot].ctx] <= 1'b0;
      if (job_word_valid && !job_word_ok) busy[slot_desc[job_word_slot].ctx] <= 1'b0;
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^{rotate_desc, rot_side, rc_side.present, unused_job_level, drift_out_slot,
                           job_word};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_job_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) job_push |-> job_in_ready);
`endif

endmodule
