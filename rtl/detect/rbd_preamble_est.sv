// ============================================================================
// rbd_preamble_est.sv : data-aided frequency, timing and phase from the preamble
// ============================================================================

module rbd_preamble_est
  import rbd_pkg::*;
  import rbd_detect_pkg::*;
#(
    parameter rbd_cfg_t CFG        = RBD_CFG_DEFAULT,
    parameter type      hit_t      = rbd_detect_pkg::rbd_det_hit_t,
    parameter type      est_t      = rbd_pkg::rbd_est_t,
    parameter type      detected_t = rbd_pkg::rbd_detected_t,
    parameter type      claim_t    = rbd_pkg::rbd_claim_t,
    parameter type      metric_t   = rbd_pkg::rbd_metric_t
) (
    input  logic                         clk,
    input  logic                         rst_n,
    // Detector
    input  logic                         hit_valid,
    output logic                         hit_ready,
    input  hit_t                         hit,
    output logic                         store_rd_en,
    output logic      [STORE_ADDR_W-1:0] store_rd_addr,
    input  logic      [ RING_WORD_W-1:0] store_rd_data,
    input  logic                         store_rd_error,
    output logic                         release_valid,
    output logic                         release_bank,
    // Kills
    input  logic                         kill_valid,
    input  rbd_kill_t                    kill,
    // Timing engine
    output logic                         est_valid,
    input  logic                         est_ready,
    output est_t                         est,
    // Context manager and detector
    output logic                         detected_valid,
    output detected_t                    detected,
    // Report
    output logic                         metric_valid,
    input  logic                         metric_ready,
    output metric_t                      metric,
    // Outcome claims
    output logic                         claim_valid,
    input  logic                         claim_ready,
    output claim_t                       claim
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int L = PREAMBLE_SYMBOLS;
  localparam int SPAN_SAMPLES = 2 * L + 3;
  localparam int LAST_STORE_WORD = WINDOW_WORDS - 1;
  localparam int CORDIC_W = 16;
  localparam int NORM_LIMIT = CORDIC_W - 3;
  localparam int VECTORS = 1 + LAGS + TAPS;
  localparam logic [1:0] LAST_LAG = 2'(unsigned'(LAGS - 1));
  localparam int VEC_INDEX_W = $clog2(VECTORS + 1);
  localparam int Q_FRAC = 10;
  localparam int FREQ_DROP = EST_FREQ_W - FREQ_W;
  localparam int PRODUCT_Q_W = 2 * Q_FRAC + 4;
  localparam int DELTA_W = Q_FRAC + 2;
  localparam int MAG_W = CORDIC_W + 1;
  localparam int REM_W = MAG_W + 4;

  // Timing correction for the parabola through three correlation magnitudes
  // on a raised-cosine main lobe, true = raw * (C1 - C3 * raw^2), Q.10
  localparam int TIMING_C1 = 1184;
  localparam int TIMING_C3 = 678;

  // The unique word is removed without its common pi/4 rotation, which comes
  // back out of the phase here, in turns
  localparam logic [PHASE_W-1:0] UW_PHASE = PHASE_W'(unsigned'(1 << (PHASE_W - 3)));

  typedef logic signed [EST_ACC_W-1:0] acc_t;
  typedef est_freq_t freq_t;
  typedef logic [SCOUNT_W-1:0] count_t;

  function automatic logic same_tag(input rbd_tag_t a, input rbd_tag_t b);
    return a.ctx == b.ctx && a.gen == b.gen;
  endfunction

  // ==========================================================================
  // Control
  // ==========================================================================

  typedef enum logic [3:0] {
    ES_IDLE,
    ES_FETCH,
    ES_FREQ,
    ES_FREQ_ANGLES,
    ES_CASCADE,
    ES_ROTATE,
    ES_TIME_VECTORS,
    ES_DIVIDE,
    ES_CORRECT,
    ES_EMIT,
    ES_METRIC,
    ES_CLAIM,
    ES_ABORT
  } est_state_e;

  est_state_e                   state;
  hit_t                         job;
  logic                         job_killed;
  logic                         job_ecc;
  logic                         bank_held;
  logic                         kill_hit;
  logic       [VEC_INDEX_W-1:0] vec_results;
  logic       [            5:0] cordic_pending;

  assign hit_ready = state == ES_IDLE;
  assign kill_hit  = kill_valid && state != ES_IDLE && same_tag(kill.tag, job.tag);

  // ==========================================================================
  // Sample fetch
  // ==========================================================================

  // Even entries hold x(s - 2 + 2k), odd entries x(s - 1 + 2k), where s is
  // the detected hypothesis. Samples outside the window stay zero.
  sample_t even_re[EVEN_SAMPLES];
  sample_t even_im[EVEN_SAMPLES];
  sample_t odd_re [ ODD_SAMPLES];
  sample_t odd_im [ ODD_SAMPLES];

  localparam logic signed [SAMPLE_INDEX_W:0] SPAN_LIMIT = (SAMPLE_INDEX_W + 1)'(SPAN_SAMPLES);

  logic signed [SAMPLE_INDEX_W:0] fetch_base;
  logic        [WORD_INDEX_W-1:0] fetch_word;
  logic        [WORD_INDEX_W-1:0] fetch_last;
  logic        [WORD_INDEX_W-1:0] fetch_data_word;
  logic                           fetch_issue;
  logic                           fetch_data;
  logic                           fetch_done;

  assign fetch_issue   = state == ES_FETCH && fetch_word != fetch_last + 1'b1 && !job_killed;
  assign store_rd_en   = fetch_issue;
  assign store_rd_addr = {job.bank, fetch_word};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_data <= 1'b0;
    end else begin
      fetch_data <= fetch_issue;
    end
  end

  always_ff @(posedge clk) begin
    if (hit_valid && hit_ready) begin
      logic signed [SAMPLE_INDEX_W:0] base;
      logic signed [SAMPLE_INDEX_W:0] top;
      base = $signed({1'b0, SAMPLE_INDEX_W'(hit.hypothesis)}) + $signed({1'b0, 8'(hit.align)}) - 1;
      top  = base + (SAMPLE_INDEX_W + 1)'(SPAN_SAMPLES - 1);
      fetch_base <= base;
      fetch_word <= base < 0 ? '0 : WORD_INDEX_W'(unsigned'(base >>> 2));
      fetch_last <= top > (SAMPLE_INDEX_W + 1)'(LAST_STORE_WORD * RING_WORD_SAMPLES + 3) ?
          WORD_INDEX_W'(unsigned'(LAST_STORE_WORD)) : WORD_INDEX_W'(unsigned'(top >>> 2));
      for (int k = 0; k < EVEN_SAMPLES; k++) begin
        even_re[k] <= '0;
        even_im[k] <= '0;
      end
      for (int k = 0; k < ODD_SAMPLES; k++) begin
        odd_re[k] <= '0;
        odd_im[k] <= '0;
      end
    end else begin
      if (fetch_issue) fetch_word <= fetch_word + 1'b1;
      if (fetch_data) begin
        for (int n = 0; n < RING_WORD_SAMPLES; n++) begin
          logic signed [SAMPLE_INDEX_W:0] m;
          m = $signed({1'b0, fetch_data_word, 2'(n)}) - fetch_base;
          if (m >= 0 && m < SPAN_LIMIT) begin
            if (m[0]) begin
              odd_re[sample_index_t'(m>>>1)] <= signed'(store_rd_data[n*IQ_W+:SAMPLE_W]);
              odd_im[sample_index_t'(m>>>1)] <= signed'(store_rd_data[n*IQ_W+SAMPLE_W+:SAMPLE_W]);
            end else begin
              even_re[sample_index_t'(m>>>1)] <= signed'(store_rd_data[n*IQ_W+:SAMPLE_W]);
              even_im[sample_index_t'(m>>>1)] <= signed'(store_rd_data[n*IQ_W+SAMPLE_W+:SAMPLE_W]);
            end
          end
        end
      end
    end
    if (fetch_issue) fetch_data_word <= fetch_word;
  end

  assign fetch_done = fetch_data && fetch_data_word == fetch_last;

  // ==========================================================================
  // Frequency autocorrelations
  // ==========================================================================

  logic     freq_issue_last;
  logic     freq_done;
  logic     freq_busy;
  est_acc_t lag_re          [LAGS];
  est_acc_t lag_im          [LAGS];

  rbd_est_lag_corr u_lag_corr (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (hit_valid && hit_ready),
      .run       (state == ES_FREQ && !job_killed),
      .even_re   (even_re),
      .even_im   (even_im),
      .issue_last(freq_issue_last),
      .done      (freq_done),
      .busy      (freq_busy),
      .lag_re    (lag_re),
      .lag_im    (lag_im)
  );

  // ==========================================================================
  // Vectoring
  // ==========================================================================

  // A group of phasors shares one shift so that their magnitudes stay
  // comparable, then enters the CORDIC one per clock
  typedef enum logic [1:0] {
    FEED_IDLE,
    FEED_MASK,
    FEED_SHIFT,
    FEED_SEND
  } feed_state_e;

  typedef enum logic [1:0] {
    GROUP_LAG1,
    GROUP_LAGS,
    GROUP_TAPS
  } feed_group_e;

  feed_state_e                 feed_state;
  feed_group_e                 feed_group;
  logic                        feed_start;
  feed_group_e                 feed_start_group;
  logic        [          2:0] feed_index;
  logic        [          2:0] feed_count;
  logic        [EST_ACC_W-1:0] feed_mask;
  logic        [          5:0] feed_shift;
  acc_t                        feed_re;
  acc_t                        feed_im;

  acc_t                        tap_re            [   TAPS];
  acc_t                        tap_im            [   TAPS];

  logic                        vec_in_valid;
  logic signed [ CORDIC_W-1:0] vec_in_x;
  logic signed [ CORDIC_W-1:0] vec_in_y;
  logic                        vec_out_valid;
  logic        [   CORDIC_W:0] vec_out_magnitude;
  logic        [  PHASE_W-1:0] vec_out_angle;
  logic        [    MAG_W-1:0] vec_mag           [VECTORS];
  logic        [  PHASE_W-1:0] vec_ang           [VECTORS];

  function automatic logic [EST_ACC_W-1:0] magnitude(input acc_t value);
    return unsigned'(value[EST_ACC_W-1] ? -value : value);
  endfunction

  always_comb begin
    feed_re = '0;
    feed_im = '0;
    case (feed_group)
      GROUP_LAG1: begin
        feed_re = acc_t'(job.phasor_re);
        feed_im = acc_t'(job.phasor_im);
      end
      GROUP_LAGS: begin
        feed_re = lag_re[feed_index[1:0]];
        feed_im = lag_im[feed_index[1:0]];
      end
      GROUP_TAPS: begin
        feed_re = tap_re[feed_index];
        feed_im = tap_im[feed_index];
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feed_state   <= FEED_IDLE;
      vec_in_valid <= 1'b0;
    end else begin
      vec_in_valid <= 1'b0;
      unique case (feed_state)
        FEED_IDLE:  if (feed_start) feed_state <= FEED_MASK;
        FEED_MASK:  feed_state <= FEED_SHIFT;
        FEED_SHIFT: feed_state <= FEED_SEND;
        FEED_SEND: begin
          vec_in_valid <= 1'b1;
          if (feed_index == feed_count - 1'b1) feed_state <= FEED_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    unique case (feed_state)
      FEED_IDLE: begin
        feed_group <= feed_start_group;
        feed_index <= '0;
        feed_count <= feed_start_group == GROUP_LAG1 ? 3'd1 :
            feed_start_group == GROUP_LAGS ? 3'(LAGS) : 3'(TAPS);
      end
      FEED_MASK: begin
        logic [EST_ACC_W-1:0] mask;
        mask = '0;
        case (feed_group)
          GROUP_LAG1: mask = magnitude(acc_t'(job.phasor_re)) | magnitude(acc_t'(job.phasor_im));
          GROUP_LAGS:
          for (int l = 0; l < LAGS; l++) mask = mask | magnitude(lag_re[l]) | magnitude(lag_im[l]);
          GROUP_TAPS:
          for (int t = 0; t < TAPS; t++) mask = mask | magnitude(tap_re[t]) | magnitude(tap_im[t]);
          default: ;
        endcase
        feed_mask <= mask;
      end
      FEED_SHIFT: begin
        feed_shift <= '0;
        for (int b = NORM_LIMIT; b < EST_ACC_W; b++) begin
          if (feed_mask[b]) feed_shift <= 6'(unsigned'(b - NORM_LIMIT + 1));
        end
      end
      FEED_SEND: begin
        vec_in_x   <= CORDIC_W'(feed_re >>> feed_shift);
        vec_in_y   <= CORDIC_W'(feed_im >>> feed_shift);
        feed_index <= feed_index + 1'b1;
      end
    endcase
  end

  rbd_cordic_vector #(
      .WIDTH  (CORDIC_W),
      .ANGLE_W(PHASE_W)
  ) u_vector (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (vec_in_valid),
      .in_x         (vec_in_x),
      .in_y         (vec_in_y),
      .out_valid    (vec_out_valid),
      .out_magnitude(vec_out_magnitude),
      .out_angle    (vec_out_angle)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) vec_results <= '0;
    else if (hit_valid && hit_ready) vec_results <= '0;
    else if (vec_out_valid && vec_results != VEC_INDEX_W'(unsigned'(VECTORS)))
      vec_results <= vec_results + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (vec_out_valid && vec_results != VEC_INDEX_W'(unsigned'(VECTORS))) begin
      vec_mag[vec_results] <= vec_out_magnitude;
      vec_ang[vec_results] <= vec_out_angle;
    end
  end

  // ==========================================================================
  // Frequency cascade
  // ==========================================================================

  // Each lag resolves its phase ambiguity with the estimate of the lag before,
  // adding wrap(angle - lag * f) / lag to f (turns per symbol)
  localparam int LAG_SHIFT[LAGS] = '{2, 4, 5};

  freq_t       freq;
  logic  [1:0] cascade_step;

  function automatic freq_t turns(input logic [PHASE_W-1:0] angle);
    return freq_t'({angle, (EST_FREQ_W - PHASE_W)'(0)});
  endfunction

  always_ff @(posedge clk) begin
    if (state == ES_FREQ_ANGLES) begin
      freq         <= turns(vec_ang[0]);
      cascade_step <= '0;
    end else if (state == ES_CASCADE) begin
      freq_t residual;
      residual = turns(vec_ang[1+cascade_step]) - (freq <<< LAG_SHIFT[cascade_step]);
      freq         <= freq + (residual >>> LAG_SHIFT[cascade_step]);
      cascade_step <= cascade_step + 1'b1;
    end
  end

  // ==========================================================================
  // Timing correlations
  // ==========================================================================

  logic rot_in_valid;
  logic rot_out_valid;
  logic taps_done;
  logic taps_busy;

  rbd_est_tap_corr u_tap_corr (
      .clk          (clk),
      .rst_n        (rst_n),
      .setup        (state == ES_CASCADE),
      .run          (state == ES_ROTATE && !job_killed),
      .freq         (freq),
      .even_re      (even_re),
      .even_im      (even_im),
      .odd_re       (odd_re),
      .odd_im       (odd_im),
      .rot_in_valid (rot_in_valid),
      .rot_out_valid(rot_out_valid),
      .done         (taps_done),
      .busy         (taps_busy),
      .tap_re       (tap_re),
      .tap_im       (tap_im)
  );

  // ==========================================================================
  // Fine timing
  // ==========================================================================

  // The strongest of the three inner taps is the centre, and a parabola
  // through it and its neighbours gives the fraction
  localparam logic [VEC_INDEX_W-1:0] TAP_BASE = VEC_INDEX_W'(unsigned'(1 + LAGS));

  logic        [        1:0] centre;
  logic                      delta_negative;
  logic                      delta_clamp;
  logic        [  REM_W-1:0] div_remainder;
  logic        [  REM_W-1:0] div_divisor;
  logic        [ Q_FRAC-1:0] div_quotient;
  logic        [        3:0] div_step;
  logic        [   Q_FRAC:0] raw_square;
  logic        [ Q_FRAC+1:0] slope;
  logic signed [DELTA_W+2:0] offset_q10;
  logic        [        1:0] correct_step;

  logic        [  MAG_W-1:0] mag_left;
  logic        [  MAG_W-1:0] mag_mid;
  logic        [  MAG_W-1:0] mag_right;

  assign mag_left  = vec_mag[TAP_BASE+VEC_INDEX_W'(centre)-1'b1];
  assign mag_mid   = vec_mag[TAP_BASE+VEC_INDEX_W'(centre)];
  assign mag_right = vec_mag[TAP_BASE+VEC_INDEX_W'(centre)+1'b1];

  always_ff @(posedge clk) begin
    if (state == ES_TIME_VECTORS) begin
      logic [MAG_W-1:0] m1;
      logic [MAG_W-1:0] m2;
      logic [MAG_W-1:0] m3;
      m1 = vec_mag[TAP_BASE+1'b1];
      m2 = vec_mag[TAP_BASE+VEC_INDEX_W'(unsigned'(2))];
      m3 = vec_mag[TAP_BASE+VEC_INDEX_W'(unsigned'(3))];
      centre   <= (m1 > m2 && m1 >= m3) ? 2'd1 : (m3 > m2) ? 2'd3 : 2'd2;
      div_step <= '0;
    end else if (state == ES_DIVIDE) begin
      if (div_step == '0) begin
        logic signed [REM_W:0] numerator;
        logic signed [REM_W:0] denominator;
        numerator = signed'((REM_W + 1)'(mag_right) - (REM_W + 1)'(mag_left));
        denominator = signed'(((REM_W + 1)'(mag_mid) << 2) - ((REM_W + 1)'(mag_left) << 1)
            - ((REM_W + 1)'(mag_right) << 1));
        delta_negative <= numerator < 0;
        div_remainder <= REM_W'(unsigned'(numerator < 0 ? -numerator : numerator));
        div_divisor <= REM_W'(unsigned'(denominator));
        delta_clamp    <= denominator <= 0
            || ((numerator < 0 ? -numerator : numerator) <<< 1) >= denominator;
        div_quotient <= '0;
      end else begin
        logic [REM_W:0] shifted;
        shifted = {div_remainder, 1'b0};
        if (shifted >= (REM_W + 1)'(div_divisor)) begin
          div_remainder <= REM_W'(shifted - (REM_W + 1)'(div_divisor));
          div_quotient  <= {div_quotient[Q_FRAC-2:0], 1'b1};
        end else begin
          div_remainder <= REM_W'(shifted);
          div_quotient  <= {div_quotient[Q_FRAC-2:0], 1'b0};
        end
      end
      div_step <= div_step + 1'b1;
    end
  end

  // Cubic correction over three clocks
  logic [Q_FRAC:0] raw;

  assign raw = delta_clamp ? (Q_FRAC + 1)'(unsigned'(1 << (Q_FRAC - 1))) :
      (Q_FRAC + 1)'(div_quotient);

  always_ff @(posedge clk) begin
    if (state == ES_DIVIDE) begin
      correct_step <= '0;
    end else if (state == ES_CORRECT) begin
      correct_step <= correct_step + 1'b1;
      case (correct_step)
        2'd0:
        raw_square <= (Q_FRAC + 1)'(((2 * Q_FRAC + 2)'(raw) * (2 * Q_FRAC + 2)'(raw)) >> Q_FRAC);
        2'd1:
        slope <= (Q_FRAC + 2)'(unsigned'(TIMING_C1)) - (Q_FRAC + 2)'(
            ((2 * Q_FRAC + 2)'(raw_square) * (2 * Q_FRAC + 2)'(unsigned'(TIMING_C3))) >> Q_FRAC);
        2'd2: begin
          logic signed [DELTA_W+2:0] delta;
          delta = signed'((DELTA_W + 3)'(((PRODUCT_Q_W)'(raw) * (PRODUCT_Q_W)'(slope)) >> Q_FRAC));
          if (delta_negative) delta = -delta;
          offset_q10 <= delta + ((signed'((DELTA_W + 3)'(centre)) - (DELTA_W + 3)'(2)) <<< Q_FRAC);
        end
        default: ;
      endcase
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================

  localparam logic [3:0] DIVIDE_LAST = 4'(unsigned'(Q_FRAC));
  localparam int METRIC_DEPTH = 4;
  localparam int METRIC_LEVEL_W = $clog2(METRIC_DEPTH + 1);

  logic                         metric_push;
  metric_t                      metric_in;
  logic                         metric_in_ready;
  logic    [METRIC_LEVEL_W-1:0] metric_level;
  logic                         emit;
  logic                         drained;

  assign emit    = state == ES_EMIT && (!est_valid || est_ready)
      && metric_level <= METRIC_LEVEL_W'(unsigned'(METRIC_DEPTH - 2));
  assign drained = cordic_pending == '0 && !fetch_data && !freq_busy && !taps_busy
      && feed_state == FEED_IDLE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state            <= ES_IDLE;
      job_killed       <= 1'b0;
      job_ecc          <= 1'b0;
      bank_held        <= 1'b0;
      feed_start       <= 1'b0;
      feed_start_group <= GROUP_LAG1;
      release_valid    <= 1'b0;
      claim_valid      <= 1'b0;
      cordic_pending   <= '0;
    end else begin
      feed_start    <= 1'b0;
      release_valid <= 1'b0;
      if (claim_valid && claim_ready) claim_valid <= 1'b0;
      cordic_pending <= cordic_pending + 6'(vec_in_valid) + 6'(rot_in_valid)
          - 6'(vec_out_valid) - 6'(rot_out_valid);
      if (kill_hit) job_killed <= 1'b1;
      if (fetch_data && store_rd_error) job_ecc <= 1'b1;

      unique case (state)
        ES_IDLE:
        if (hit_valid) begin
          state            <= ES_FETCH;
          job_killed       <= 1'b0;
          job_ecc          <= 1'b0;
          bank_held        <= 1'b1;
          feed_start       <= 1'b1;
          feed_start_group <= GROUP_LAG1;
        end
        ES_FETCH:
        if (job_killed || kill_hit) state <= ES_ABORT;
        else if (fetch_done) begin
          release_valid <= 1'b1;
          bank_held     <= 1'b0;
          state         <= (job_ecc || store_rd_error) ? ES_CLAIM : ES_FREQ;
        end
        ES_FREQ:
        if (job_killed || kill_hit) state <= ES_ABORT;
        else if (freq_issue_last) state <= ES_FREQ_ANGLES;
        ES_FREQ_ANGLES:
        if (job_killed || kill_hit) state <= ES_ABORT;
        else if (freq_done) begin
          feed_start       <= 1'b1;
          feed_start_group <= GROUP_LAGS;
        end else if (vec_results == VEC_INDEX_W'(unsigned'(1 + LAGS))) begin
          state <= ES_CASCADE;
        end
        ES_CASCADE:
        if (job_killed || kill_hit) state <= ES_ABORT;
        else if (cascade_step == LAST_LAG) state <= ES_ROTATE;
        ES_ROTATE:
        if (job_killed || kill_hit) state <= ES_ABORT;
        else if (taps_done) begin
          feed_start       <= 1'b1;
          feed_start_group <= GROUP_TAPS;
          state            <= ES_TIME_VECTORS;
        end
        ES_TIME_VECTORS:
        if (job_killed || kill_hit) state <= ES_ABORT;
        else if (vec_results == VEC_INDEX_W'(unsigned'(VECTORS))) state <= ES_DIVIDE;
        ES_DIVIDE:
        if (job_killed || kill_hit) state <= ES_ABORT;
        else if (div_step == DIVIDE_LAST) state <= ES_CORRECT;
        ES_CORRECT:
        if (job_killed || kill_hit) state <= ES_ABORT;
        else if (correct_step == 2'd2) state <= ES_EMIT;
        ES_EMIT:
        if (job_killed || kill_hit) state <= ES_ABORT;
        else if (emit) state <= ES_METRIC;
        ES_METRIC: state <= ES_IDLE;
        ES_CLAIM:
        if (job_killed || kill_hit) begin
          state <= ES_ABORT;
        end else if (!claim_valid) begin
          claim_valid <= 1'b1;
          state       <= ES_ABORT;
        end
        ES_ABORT:
        if (drained) begin
          if (bank_held) release_valid <= 1'b1;
          bank_held <= 1'b0;
          state     <= ES_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (hit_valid && hit_ready) job <= hit;
    if (state == ES_CLAIM && !claim_valid) begin
      claim         <= '0;
      claim.tag     <= job.tag;
      claim.outcome <= OUT_MEM_ERROR;
      claim.reason  <= RSN_RING_ECC;
    end
  end

  assign release_bank = job.bank;

  // ==========================================================================
  // Results
  // ==========================================================================

  count_t                     hypothesis_start;
  count_t                     start_sample;
  logic signed [METRIC_W-1:0] timing_metric;
  logic        [ PHASE_W-1:0] centre_phase;
  logic signed [  FREQ_W-1:0] freq_out;

  assign hypothesis_start = job.desc.nominal_start - count_t'(WINDOW_EARLY_SAMPLES)
      + count_t'(job.hypothesis);
  assign start_sample = hypothesis_start + count_t'(SCOUNT_W'(offset_q10 >>> Q_FRAC));
  assign timing_metric = ((METRIC_W'(signed'({1'b0, job.hypothesis}))
      - METRIC_W'(WINDOW_EARLY_SAMPLES)) <<< FRAC_W) + METRIC_W'(offset_q10 >>> (Q_FRAC - FRAC_W));
  assign centre_phase = vec_ang[TAP_BASE+VEC_INDEX_W'(centre)] - UW_PHASE;
  assign freq_out = FREQ_W'((freq + freq_t'(1 << (FREQ_DROP - 1))) >>> FREQ_DROP);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      est_valid      <= 1'b0;
      detected_valid <= 1'b0;
    end else begin
      detected_valid <= emit;
      if (est_ready || (kill_valid && est_valid && same_tag(kill.tag, est.tag))) est_valid <= 1'b0;
      if (emit) est_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      est.tag             <= job.tag;
      est.desc            <= job.desc;
      est.start_sample    <= start_sample;
      est.start_frac      <= FRAC_W'(offset_q10[Q_FRAC-1-:FRAC_W]);
      est.freq            <= freq_out;
      est.phase           <= centre_phase;
      est.end_sample      <= start_sample + count_t'({job.desc.burst_len, 1'b0});
      detected.tag        <= job.tag;
      detected.carrier    <= job.desc.carrier;
      detected.end_sample <= start_sample + count_t'({job.desc.burst_len, 1'b0});
    end
  end

  // Frequency then timing, one a clock
  always_comb begin
    metric_in     = '0;
    metric_in.tag = job.tag;
    metric_push   = emit || state == ES_METRIC;
    if (state == ES_METRIC) begin
      metric_in.kind  = MET_TIMING;
      metric_in.value = unsigned'(timing_metric);
    end else begin
      metric_in.kind  = MET_FREQ;
      metric_in.value = unsigned'(freq_out);
    end
  end

  rbd_fifo #(
      .T    (metric_t),
      .DEPTH(METRIC_DEPTH)
  ) u_metric_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (metric_push),
      .in_ready (metric_in_ready),
      .in_data  (metric_in),
      .out_valid(metric_valid),
      .out_ready(metric_ready),
      .out_data (metric),
      .level    (metric_level)
  );

  // Fields of the shared structs that this unit does not need
  logic unused_fields;

  assign unused_fields = ^{job.power, job.noise, job.align, metric_in_ready};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) metric_push |-> metric_in_ready);
  assert property (@(posedge clk) disable iff (!rst_n)
      est_valid && !est_ready |=> (est_valid && $stable(
      est
  )) || !est_valid);
  assert property (@(posedge clk) disable iff (!rst_n)
      claim_valid && !claim_ready |=> claim_valid && $stable(
      claim
  ));
  assert property (@(posedge clk) disable iff (!rst_n) release_valid |=> !release_valid);
  assert property (@(posedge clk) disable iff (!rst_n) vec_out_valid |-> cordic_pending != '0);
  assert property (@(posedge clk) disable iff (!rst_n) !(vec_in_valid && rot_in_valid));
  assert property (@(posedge clk) disable iff (!rst_n) hit_valid && hit_ready |-> !bank_held);
  assert property (@(posedge clk) disable iff (!rst_n)
      hit_valid |-> 32'(hit.desc.carrier) < CFG.NUM_CARRIERS);
`endif

endmodule
