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
    // Jobs decided, for the smoothing
    output logic                      decide,
    output slot_t                     decide_slot,
    output logic       [   TESTS-1:0] found_now,
    output desc_t                     slot_desc    [   SLOTS],
    output y_t                        bank_x       [   BANKS][WINDOW],
    output y_t                        bank_y       [   BANKS][WINDOW],
    output product_t                  product_x    [   SLOTS][ TESTS],
    output product_t                  product_y    [   SLOTS][ TESTS],
    output drift_sum_t                slot_total_x [   SLOTS],
    output drift_sum_t                slot_total_y [   SLOTS],
    output turn_t                     commit_drift [   SLOTS],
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
  localparam int ROTATE_LATENCY = (Y_W + 1) / 2 + 3;
  localparam int VECTOR_LATENCY = 10;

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
      .WIDTH(2 * Z_W),
      .DEPTH(CONTEXTS * Z_RING)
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
  // when the word returns. The next job waits for the rotation to end.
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

  assign head_ctx     = job_head.tag.ctx;
  assign head_live    = live[head_ctx] && ctx_tag[head_ctx] == job_head.tag;
  assign head_last    = job_head.block == block_count(ctx_data_len[head_ctx]) - 1'b1;
  assign rotate_done  = rotating && rotate_index == 4'(unsigned'(WINDOW - 1));
  assign head_ready   = job_valid && head_live && drift_ready[head_ctx] && !busy[head_ctx];
  assign job_request  = head_ready && !starting && !rotating;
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

  logic      ra_valid;
  rot_side_t ra_side;
  turn_t     ra_angle;
  logic      rb_valid;
  rot_side_t rb_side;
  turn_t     rb_angle;
  z_t        rb_x;
  z_t        rb_y;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ra_valid <= 1'b0;
      rb_valid <= 1'b0;
    end else begin
      ra_valid <= rotating;
      rb_valid <= ra_valid;
    end
  end

  // The ring word is registered before it is used
  always_ff @(posedge clk) begin
    ra_side  <= '{slot: rotate_slot, index: rotate_index, present: rotate_present};
    ra_angle <= turn_t'(unsigned'(int'(rotate_desc.drift) * (LOOKAHEAD - int'(rotate_index))));
    rb_side  <= ra_side;
    rb_angle <= ra_angle;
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
      product_x[rc_side.slot][2'(rc_side.index-4'(unsigned'(LOOKAHEAD+1)))] <= rc_x;
      product_y[rc_side.slot][2'(rc_side.index-4'(unsigned'(LOOKAHEAD+1)))] <= rc_y;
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

  // Rotated phasors, one bank per job in flight

  always_ff @(posedge clk) begin
    if (rot_valid) begin
      bank_x[rot_side.slot[BANK_W-1:0]][rot_side.index] <= rot_x;
      bank_y[rot_side.slot[BANK_W-1:0]][rot_side.index] <= rot_y;
    end
  end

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
      slot_total_x[pd_slot] <= pd_total_x;
      slot_total_y[pd_slot] <= pd_total_y;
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
      pd_total_x - DRIFT_W'(product_x[td_slot][td_index[1:0]]);
  assign td_y = td_index == 3'(unsigned'(TESTS)) ? pd_commit_y :
      pd_total_y - DRIFT_W'(product_y[td_slot][td_index[1:0]]);

  always_ff @(posedge clk) if (pd_valid) td_slot <= pd_slot;

  turn_t test_drift[SLOTS][TESTS];

  assign drift_valid = td_issue;
  assign drift_x     = td_x;
  assign drift_y     = td_y;
  assign drift_slot  = td_slot;
  assign drift_index = td_index;

  always_ff @(posedge clk) begin
    if (drift_out_valid && drift_out_index == 3'(unsigned'(TESTS)))
      commit_drift[drift_out_slot] <= drift_out_angle;
    else if (drift_out_valid) test_drift[drift_out_slot][drift_out_index[1:0]] <= drift_out_angle;
  end

  // ==========================================================================
  // Test windows
  // ==========================================================================

  logic  t1_valid;
  slot_t t1_slot;
  desc_t t1_desc;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) t1_valid <= 1'b0;
    else t1_valid <= rot_valid && rot_side.index == 4'(unsigned'(WINDOW - 1));
  end

  always_ff @(posedge clk) t1_slot <= rot_side.slot;

  assign t1_desc = slot_desc[t1_slot];

  // Left and right block counts of boundary first + 1 + q
  logic [TESTS-1:0]      t1_test;
  logic [TESTS-1:0][2:0] t1_left;
  logic [TESTS-1:0][2:0] t1_right;
  logic [      4:0]      t1_count;

  always_comb begin
    for (int q = 0; q < TESTS; q++) begin
      block_t boundary;
      block_t since;
      boundary    = t1_desc.first + block_t'(q + 1);
      since       = boundary - t1_desc.last_slip;
      t1_test[q]  = boundary <= t1_desc.newest;
      t1_left[q]  = since >= block_t'(LOOKAHEAD) ? 3'(LOOKAHEAD) : 3'(since);
      t1_right[q] = 3'(t1_desc.newest - boundary + 1'b1);
    end
    t1_count = 5'(t1_desc.products) + 5'(unsigned'($countones(t1_test))) - 5'd1;
  end

  // Sums of each window, L0 R0 L1 R1 and so on
  sum_t                             t2_sum_x     [2*TESTS];
  sum_t                             t2_sum_y     [2*TESTS];
  logic                             t2_valid;
  slot_t                            t2_slot;
  logic  [  TESTS-1:0]              t2_test;
  logic  [  TESTS-1:0][SHAPE_W-1:0] t2_shape;
  logic  [SIGMA_W-1:0]              t2_sigma;
  logic  [  TESTS-1:0][NOISE_W-1:0] t2_noise;
  logic  [        3:0]              window_blocks[  SLOTS] [TESTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) t2_valid <= 1'b0;
    else t2_valid <= t1_valid;
  end

  always_ff @(posedge clk) begin
    if (t1_valid) begin
      t2_slot  <= t1_slot;
      t2_test  <= t1_test;
      t2_sigma <= SIGMA[t1_desc.esn0_class];
      for (int q = 0; q < TESTS; q++) begin
        sum_t left_x;
        sum_t left_y;
        sum_t right_x;
        sum_t right_y;
        left_x  = '0;
        left_y  = '0;
        right_x = '0;
        right_y = '0;
        for (int i = 0; i < WINDOW; i++) begin
          if (i <= q + LOOKAHEAD && i >= q + LOOKAHEAD + 1 - int'(t1_left[q])) begin
            left_x = left_x + sum_t'(bank_x[t1_slot[BANK_W-1:0]][i]);
            left_y = left_y + sum_t'(bank_y[t1_slot[BANK_W-1:0]][i]);
          end
          if (i >= q + LOOKAHEAD + 1 && i <= q + LOOKAHEAD + int'(t1_right[q])) begin
            right_x = right_x + sum_t'(bank_x[t1_slot[BANK_W-1:0]][i]);
            right_y = right_y + sum_t'(bank_y[t1_slot[BANK_W-1:0]][i]);
          end
        end
        t2_sum_x[2*q] <= left_x;
        t2_sum_y[2*q] <= left_y;
        t2_sum_x[2*q+1] <= right_x;
        t2_sum_y[2*q+1] <= right_y;
        t2_shape[q] <= t1_test[q] ? SHAPE[t1_left[q]-1'b1][t1_right[q]-1'b1][
            t1_count > 5'd15 ? 4'hF : 4'(t1_count)] : '0;
        t2_noise[q] <= t1_test[q] ? NOISE[t1_left[q]-1'b1][t1_right[q]-1'b1][
            t1_count > 5'd15 ? 4'hF : 4'(t1_count)] : '0;
        window_blocks[t1_slot][q] <= 4'(t1_left[q]) + 4'(t1_right[q]);
      end
    end
  end

  // Margins and their switch, formed while the windows go through the CORDIC.
  // The squared margin saturates at 28 bits, which every switched-on test is
  // below because LIMIT squared is.
  localparam int LIMIT_SQUARE_W = 32;

  logic                                            m3_valid;
  slot_t                                           m3_slot;
  logic  [         TESTS-1:0]                      m3_test;
  logic  [         TESTS-1:0][               15:0] m3_margin;
  logic  [         TESTS-1:0][        NOISE_W-1:0] m3_noise;
  logic  [LIMIT_SQUARE_W-1:0]                      m3_limit_square;
  logic  [         TESTS-1:0][MARGIN_SQUARE_W-1:0] margin_square   [SLOTS];
  logic  [         TESTS-1:0]                      test_on         [SLOTS];
  logic  [         TESTS-1:0]                      tested          [SLOTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) m3_valid <= 1'b0;
    else m3_valid <= t2_valid;
  end

  always_ff @(posedge clk) begin
    if (t2_valid) begin
      logic [15:0] limit;
      case (slot_desc[t2_slot].modulation)
        MOD_QPSK: limit = LIMIT_QPSK;
        MOD_8PSK: limit = LIMIT_8PSK;
        MOD_16APSK: limit = LIMIT_16APSK;
        default: limit = LIMIT_16APSK;
      endcase
      tested[t2_slot] <= t2_test;
      m3_slot <= t2_slot;
      m3_test <= t2_test;
      m3_noise <= t2_noise;
      m3_limit_square <= LIMIT_SQUARE_W'(limit) * LIMIT_SQUARE_W'(limit);
      for (int q = 0; q < TESTS; q++) begin
        logic [SIGMA_W+SHAPE_W-1:0] product;
        logic [SIGMA_W+SHAPE_W-1:0] rounded;
        product = (SIGMA_W + SHAPE_W)'(t2_sigma) * (SIGMA_W + SHAPE_W)'(t2_shape[q]);
        rounded = (product + (SIGMA_W + SHAPE_W)'(unsigned'(2048))) >> 12;
        m3_margin[q] <= rounded > 65535 ? 16'hFFFF : 16'(rounded);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (m3_valid) begin
      for (int q = 0; q < TESTS; q++) begin
        logic [LIMIT_SQUARE_W:0] square;
        square = (LIMIT_SQUARE_W + 1)'(m3_margin[q]) * (LIMIT_SQUARE_W + 1)'(m3_margin[q]) +
            (LIMIT_SQUARE_W + 1)'(m3_noise[q]);
        margin_square[m3_slot][q] <= square > (LIMIT_SQUARE_W + 1)'({MARGIN_SQUARE_W{1'b1}}) ?
            '1 : MARGIN_SQUARE_W'(square);
        test_on[m3_slot][q] <= m3_test[q] && square <= (LIMIT_SQUARE_W + 1)'(m3_limit_square);
      end
    end
  end

  // ==========================================================================
  // Window angles and slip decisions
  // ==========================================================================

  logic        test_issue;
  logic  [2:0] test_index;
  slot_t       test_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      test_issue <= 1'b0;
      test_index <= '0;
    end else if (t2_valid) begin
      test_issue <= 1'b1;
      test_index <= '0;
    end else if (test_issue) begin
      test_issue <= test_index != 3'(unsigned'(2 * TESTS - 1));
      test_index <= test_index + 1'b1;
    end
  end

  always_ff @(posedge clk) if (t2_valid) test_slot <= t2_slot;

  typedef struct packed {
    slot_t      slot;
    logic [2:0] index;
  } test_side_t;

  logic                            test_out_valid;
  turn_t                           test_angle;
  test_side_t [VECTOR_LATENCY-1:0] test_delay;
  test_side_t                      test_side;
  logic       [           SUM_W:0] unused_test_magnitude;

  rbd_cordic_vector #(
      .WIDTH               (SUM_W),
      .ANGLE_W             (PHASE_W),
      .ITERATIONS          (PHASE_W),
      .ITERATIONS_PER_STAGE(2)
  ) u_test_vector (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (test_issue),
      .in_x         (t2_sum_x[test_index]),
      .in_y         (t2_sum_y[test_index]),
      .out_valid    (test_out_valid),
      .out_magnitude(unused_test_magnitude),
      .out_angle    (test_angle)
  );

  always_ff @(posedge clk) begin
    test_delay[0] <= '{slot: test_slot, index: test_index};
    for (int k = 1; k < VECTOR_LATENCY; k++) test_delay[k] <= test_delay[k-1];
  end

  assign test_side = test_delay[VECTOR_LATENCY-1];

  turn_t test_angles [2*TESTS];
  logic  sizing;
  slot_t sizing_slot;

  always_ff @(posedge clk) begin
    if (test_out_valid) test_angles[test_side.index] <= test_angle;
    sizing_slot <= test_side.slot;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sizing <= 1'b0;
    else sizing <= test_out_valid && test_side.index == 3'(unsigned'(2 * TESTS - 1));
  end

  // The step is taken back by half the window span times the drift change
  logic [TESTS-1:0][16:0] size_now;
  logic [TESTS-1:0][16:0] size;

  always_comb begin
    turn_t job_drift;
    job_drift = slot_desc[sizing_slot].drift;
    for (int q = 0; q < TESTS; q++) begin
      turn_t change;
      turn_t correction;
      turn_t step;
      change = test_drift[sizing_slot][q] - job_drift;
      correction = turn_t'((21'(signed'(change)) *
                            21'(signed'({1'b0, window_blocks[sizing_slot][q]}))) >>> 1);
      step = test_angles[2*q+1] - test_angles[2*q] - correction;
      size_now[q] = step[PHASE_W-1] ? unsigned'(-signed'({1'b1, step})) : {1'b0, step};
      if (!tested[sizing_slot][q]) size_now[q] = '0;
    end
  end

  // Ranking and squares of the step sizes
  logic                    ranking;
  slot_t                   rank_slot;
  logic  [      1:0]       rank_largest;
  logic  [      1:0]       decide_largest;
  logic  [TESTS-1:0][33:0] size_square;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ranking <= 1'b0;
      decide  <= 1'b0;
    end else begin
      ranking <= sizing;
      decide  <= ranking;
    end
  end

  always_ff @(posedge clk) begin
    rank_slot <= sizing_slot;
    size      <= size_now;
  end

  // A slip inside a right window also shows, reduced, at the boundaries
  // before it, so only the largest step of a job can be a slip
  always_comb begin
    rank_largest = '0;
    for (int q = 1; q < TESTS; q++)
    if (size[q] > size[rank_largest]) rank_largest = 2'(unsigned'(q));
  end

  always_ff @(posedge clk) begin
    decide_slot    <= rank_slot;
    decide_largest <= rank_largest;
    for (int q = 0; q < TESTS; q++) size_square[q] <= 34'(size[q]) * 34'(size[q]);
  end

  always_comb begin
    for (int q = 0; q < TESTS; q++) begin
      found_now[q] = 2'(unsigned'(q)) == decide_largest && test_on[decide_slot][q] &&
          size_square[q] > 34'(margin_square[decide_slot][q]);
    end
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
  assign unused_inputs = ^{rotate_desc, rot_side, rc_side.present, t1_desc, unused_job_level,
                           unused_test_magnitude, job_word};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_job_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) job_push |-> job_in_ready);
  a_test_sums_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      t1_valid |-> !test_issue || test_index == 3'(unsigned'(2 * TESTS - 1)));
  a_drift_before_decision :
  assert property (@(posedge clk) disable iff (!rst_n) decide |-> !td_issue || td_slot != decide_slot);
`endif

endmodule
