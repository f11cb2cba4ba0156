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
  localparam logic [1:0] LAST_LAG = 2'(unsigned'(LAGS - 1));
  localparam int FREQ_VECTORS = 1 + LAGS;
  localparam int VEC_INDEX_W = 3;
  localparam int Q_FRAC = EST_TIME_FRAC;
  localparam int FREQ_DROP = EST_FREQ_W - FREQ_W;

  // The lags are taken at the detected hypothesis before the timing is known,
  // and the unique word's intersymbol interference at an offset of tau
  // symbols turns their angles by about -3.3e-3 * tau cycles per symbol. The
  // fine offset (Q.10 samples) times this gain in Q0.24 removes it.
  localparam int FREQ_TIMING_GAIN = 27;

  typedef logic signed [EST_ACC_W-1:0] acc_t;
  typedef est_freq_t freq_t;
  typedef logic [SCOUNT_W-1:0] count_t;

  function automatic logic same_tag(input rbd_tag_t a, input rbd_tag_t b);
    return a.ctx == b.ctx && a.gen == b.gen;
  endfunction

  // ==========================================================================
  // Stage states
  // ==========================================================================

  // Four stages hold one burst each: the window fetch, the frequency
  // cascade, the timing taps and the fine timing with the results. A stage
  // hands its burst on when the next stage is idle, and the sample windows
  // are copied along with it.
  typedef enum logic [1:0] {
    FETCH_IDLE,
    FETCH_READ,
    FETCH_CLAIM,
    FETCH_FULL
  } fetch_state_e;

  typedef enum logic [2:0] {
    FREQ_IDLE,
    FREQ_CORR,
    FREQ_ANGLES,
    FREQ_CASCADE,
    FREQ_FULL
  } freq_state_e;

  typedef enum logic [1:0] {
    TAPS_IDLE,
    TAPS_SETUP,
    TAPS_RUN,
    TAPS_FULL
  } taps_state_e;

  typedef enum logic [1:0] {
    FINE_IDLE,
    FINE_BUSY,
    FINE_EMIT,
    FINE_METRIC
  } fine_state_e;

  fetch_state_e fetch_state;
  freq_state_e  freq_state;
  taps_state_e  taps_state;
  fine_state_e  fine_state;

  hit_t         fetch_job;
  hit_t         freq_job;
  hit_t         taps_job;
  hit_t         fine_job;
  logic         fetch_killed;
  logic         freq_killed;
  logic         taps_killed;
  logic         fine_killed;
  logic         fetch_kill_now;
  logic         freq_kill_now;
  logic         taps_kill_now;
  logic         fine_kill_now;

  logic         hit_take;
  logic         freq_take;
  logic         taps_take;
  logic         fine_take;

  assign fetch_kill_now = kill_valid && same_tag(kill.tag, fetch_job.tag);
  assign freq_kill_now = kill_valid && same_tag(kill.tag, freq_job.tag);
  assign taps_kill_now = kill_valid && same_tag(kill.tag, taps_job.tag);
  assign fine_kill_now = kill_valid && same_tag(kill.tag, fine_job.tag);

  assign hit_ready = fetch_state == FETCH_IDLE;
  assign hit_take = hit_valid && hit_ready;
  assign freq_take = fetch_state == FETCH_FULL && freq_state == FREQ_IDLE;
  assign taps_take = freq_state == FREQ_FULL && taps_state == TAPS_IDLE;
  assign fine_take = taps_state == TAPS_FULL && fine_state == FINE_IDLE;

  // ==========================================================================
  // Sample windows
  // ==========================================================================

  // Even entries hold x(s - 2 + 2k), odd entries x(s - 1 + 2k), where s is
  // the detected hypothesis. Samples outside the store are zero. The fetch
  // shifts four samples in a clock, the frequency stage keeps the odd
  // samples while its correlator turns the even ones, and the timing stage
  // takes both.
  localparam int FETCH_ODD = ODD_SAMPLES + 1;

  sample_t fetch_even_re[EVEN_SAMPLES];
  sample_t fetch_even_im[EVEN_SAMPLES];
  sample_t fetch_odd_re [   FETCH_ODD];
  sample_t fetch_odd_im [   FETCH_ODD];
  sample_t freq_odd_re  [ ODD_SAMPLES];
  sample_t freq_odd_im  [ ODD_SAMPLES];

  always_ff @(posedge clk) begin
    if (freq_take) begin
      for (int k = 0; k < ODD_SAMPLES; k++) begin
        freq_odd_re[k] <= fetch_odd_re[k];
        freq_odd_im[k] <= fetch_odd_im[k];
      end
    end
  end

  // ==========================================================================
  // Window fetch
  // ==========================================================================

  // The window starts at sample offset align within ring word first, and 33
  // groups of four samples follow from the 34 words from there on. Words
  // outside the store or past the window read as zero.
  localparam int GROUPS = (EVEN_SAMPLES + 1) / 2;
  localparam int FETCH_WORDS = GROUPS + 1;
  localparam int VIRTUAL_W = WORD_INDEX_W + 2;
  localparam int LEFT_W = $clog2(FETCH_WORDS + 1);

  typedef logic signed [VIRTUAL_W-1:0] virtual_t;

  virtual_t                   fetch_word;
  virtual_t                   fetch_last;
  logic     [     LEFT_W-1:0] fetch_left;
  logic     [     LEFT_W-1:0] fetch_received;
  logic     [            1:0] fetch_align;
  logic                       fetch_issue;
  logic                       fetch_read;
  logic                       fetch_wait;
  logic                       fetch_wait_read;
  logic                       fetch_hold;
  logic                       fetch_hold_read;
  logic                       fetch_data;
  logic                       fetch_data_read;
  logic                       fetch_done;
  logic                       fetch_ecc;
  logic     [RING_WORD_W-1:0] fetch_word_data;
  logic     [RING_WORD_W-1:0] fetch_previous;
  logic     [RING_WORD_W-1:0] fetch_group;

  assign fetch_issue = fetch_state == FETCH_READ && fetch_left != '0 && !fetch_killed;
  assign fetch_read = fetch_issue && fetch_word >= 0 && fetch_word <= fetch_last;
  assign store_rd_en = fetch_read;
  assign store_rd_addr = {fetch_job.bank, WORD_INDEX_W'(unsigned'(fetch_word))};
  assign fetch_done = fetch_data && fetch_received == LEFT_W'(unsigned'(FETCH_WORDS - 1));
  assign release_bank = fetch_job.bank;
  assign fetch_word_data = fetch_data_read ? store_rd_data : '0;

  // Samples align to 3 of the previous word and the first ones of this word
  always_comb begin
    logic [2*RING_WORD_W-1:0] pair;
    pair        = {fetch_word_data, fetch_previous};
    fetch_group = RING_WORD_W'(pair >> (int'(fetch_align) * IQ_W));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_wait <= 1'b0;
      fetch_hold <= 1'b0;
      fetch_data <= 1'b0;
    end else begin
      fetch_wait <= fetch_issue;
      fetch_hold <= fetch_wait;
      fetch_data <= fetch_hold;
    end
  end

  always_ff @(posedge clk) begin
    if (hit_take) begin
      logic signed [SAMPLE_INDEX_W:0] base;
      logic signed [SAMPLE_INDEX_W:0] top;
      base = $signed({1'b0, SAMPLE_INDEX_W'(hit.hypothesis)}) + $signed({1'b0, 8'(hit.align)}) - 1;
      top  = base + (SAMPLE_INDEX_W + 1)'(SPAN_SAMPLES - 1);
      fetch_job <= hit;
      fetch_align <= base[1:0];
      fetch_word <= VIRTUAL_W'(base >>> 2);
      fetch_last     <= top > (SAMPLE_INDEX_W + 1)'(LAST_STORE_WORD * RING_WORD_SAMPLES + 3) ?
          VIRTUAL_W'(LAST_STORE_WORD) : VIRTUAL_W'(top >>> 2);
      fetch_left <= LEFT_W'(unsigned'(FETCH_WORDS));
      fetch_received <= '0;
    end else begin
      if (fetch_issue) begin
        fetch_word <= fetch_word + virtual_t'(1);
        fetch_left <= fetch_left - 1'b1;
      end
      if (fetch_data) begin
        fetch_received <= fetch_received + 1'b1;
        fetch_previous <= fetch_word_data;
      end
    end

    // Each word after the first completes a group, shifted in from the top
    if (fetch_data && fetch_received != '0) begin
      for (int k = 0; k < EVEN_SAMPLES - 2; k++) begin
        fetch_even_re[k] <= fetch_even_re[k+2];
        fetch_even_im[k] <= fetch_even_im[k+2];
      end
      for (int k = 0; k < FETCH_ODD - 2; k++) begin
        fetch_odd_re[k] <= fetch_odd_re[k+2];
        fetch_odd_im[k] <= fetch_odd_im[k+2];
      end
      for (int n = 0; n < 2; n++) begin
        fetch_even_re[EVEN_SAMPLES-2+n] <= signed'(fetch_group[2*n*IQ_W+:SAMPLE_W]);
        fetch_even_im[EVEN_SAMPLES-2+n] <= signed'(fetch_group[2*n*IQ_W+SAMPLE_W+:SAMPLE_W]);
        fetch_odd_re[FETCH_ODD-2+n]     <= signed'(fetch_group[(2*n+1)*IQ_W+:SAMPLE_W]);
        fetch_odd_im[FETCH_ODD-2+n]     <= signed'(fetch_group[(2*n+1)*IQ_W+SAMPLE_W+:SAMPLE_W]);
      end
    end
    if (fetch_issue) fetch_wait_read <= fetch_read;
    if (fetch_wait) fetch_hold_read <= fetch_wait_read;
    if (fetch_hold) fetch_data_read <= fetch_hold_read;
    if (fetch_state == FETCH_CLAIM && !claim_valid) begin
      claim         <= '0;
      claim.tag     <= fetch_job.tag;
      claim.outcome <= OUT_MEM_ERROR;
      claim.reason  <= RSN_RING_ECC;
    end
  end

  // The bank goes back to the detector once the last word is in, or once the
  // reads in flight have drained after a kill
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_state   <= FETCH_IDLE;
      fetch_killed  <= 1'b0;
      fetch_ecc     <= 1'b0;
      release_valid <= 1'b0;
      claim_valid   <= 1'b0;
    end else begin
      release_valid <= 1'b0;
      if (claim_valid && claim_ready) claim_valid <= 1'b0;
      if (fetch_kill_now) fetch_killed <= 1'b1;
      if (fetch_data && fetch_data_read && store_rd_error) fetch_ecc <= 1'b1;

      unique case (fetch_state)
        FETCH_IDLE:
        if (hit_valid) begin
          fetch_state  <= FETCH_READ;
          fetch_killed <= 1'b0;
          fetch_ecc    <= 1'b0;
        end
        FETCH_READ:
        if (fetch_done) begin
          release_valid <= 1'b1;
          if (fetch_killed || fetch_kill_now) fetch_state <= FETCH_IDLE;
          else if (fetch_ecc || (fetch_data_read && store_rd_error)) fetch_state <= FETCH_CLAIM;
          else fetch_state <= FETCH_FULL;
        end else if (fetch_killed && !fetch_wait && !fetch_hold && !fetch_data) begin
          release_valid <= 1'b1;
          fetch_state   <= FETCH_IDLE;
        end
        FETCH_CLAIM:
        if (fetch_killed || fetch_kill_now) begin
          fetch_state <= FETCH_IDLE;
        end else if (!claim_valid) begin
          claim_valid <= 1'b1;
          fetch_state <= FETCH_IDLE;
        end
        FETCH_FULL: if (fetch_killed || fetch_kill_now || freq_take) fetch_state <= FETCH_IDLE;
      endcase
    end
  end

  // ==========================================================================
  // Frequency cascade
  // ==========================================================================

  logic                           lag_issue_last;
  logic                           lag_done;
  logic                           lag_busy;
  logic                           lag_turning;
  logic                           lag_ready;
  sample_t                        freq_even_re          [EVEN_SAMPLES];
  sample_t                        freq_even_im          [EVEN_SAMPLES];
  est_acc_t                       lag_re                [        LAGS];
  est_acc_t                       lag_im                [        LAGS];

  logic                           freq_vec_start;
  logic                           freq_vec_lags;
  logic                           freq_vec_idle;
  est_acc_t                       freq_vec_re           [FREQ_VECTORS];
  est_acc_t                       freq_vec_im           [FREQ_VECTORS];
  logic        [ VEC_INDEX_W-1:0] freq_vec_results;
  est_mag_t                       freq_vec_mag          [FREQ_VECTORS];
  logic        [     PHASE_W-1:0] freq_vec_ang          [FREQ_VECTORS];
  logic                           freq_cordic_request;
  logic                           freq_cordic_grant;
  logic                           freq_cordic_in_valid;
  logic signed [EST_CORDIC_W-1:0] freq_cordic_in_x;
  logic signed [EST_CORDIC_W-1:0] freq_cordic_in_y;
  logic                           freq_cordic_out_valid;
  logic                           fine_cordic_request;
  logic                           fine_cordic_grant;
  logic                           fine_cordic_in_valid;
  logic signed [EST_CORDIC_W-1:0] fine_cordic_in_x;
  logic signed [EST_CORDIC_W-1:0] fine_cordic_in_y;
  logic                           fine_cordic_out_valid;
  logic                           fine_vec_idle;
  logic                           cordic_in_ready;
  logic                           cordic_send_ready;
  logic        [  EST_CORDIC_W:0] cordic_out_magnitude;
  logic        [     PHASE_W-1:0] cordic_out_angle;

  rbd_est_lag_corr u_lag_corr (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (freq_take),
      .load_re   (fetch_even_re),
      .load_im   (fetch_even_im),
      .issue_last(lag_issue_last),
      .done      (lag_done),
      .busy      (lag_busy),
      .turning   (lag_turning),
      .even_re   (freq_even_re),
      .even_im   (freq_even_im),
      .lag_re    (lag_re),
      .lag_im    (lag_im)
  );

  // The detector's lag-1 phasor goes first, then the three lags as a group
  always_comb begin
    freq_vec_re[0] = freq_vec_lags ? lag_re[0] : acc_t'(freq_job.phasor_re);
    freq_vec_im[0] = freq_vec_lags ? lag_im[0] : acc_t'(freq_job.phasor_im);
    for (int l = 1; l < LAGS; l++) begin
      freq_vec_re[l] = lag_re[l];
      freq_vec_im[l] = lag_im[l];
    end
    freq_vec_re[LAGS] = '0;
    freq_vec_im[LAGS] = '0;
  end

  rbd_est_vector #(
      .COUNT  (FREQ_VECTORS),
      .INDEX_W(VEC_INDEX_W)
  ) u_freq_vector (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (freq_take),
      .start        (freq_vec_start),
      .length       (freq_vec_lags ? VEC_INDEX_W'(unsigned'(LAGS)) : VEC_INDEX_W'(1)),
      .in_re        (freq_vec_re),
      .in_im        (freq_vec_im),
      .idle         (freq_vec_idle),
      .results      (freq_vec_results),
      .magnitude    (freq_vec_mag),
      .angle        (freq_vec_ang),
      .request      (freq_cordic_request),
      .grant        (freq_cordic_grant),
      .send_ready   (cordic_send_ready),
      .in_valid     (freq_cordic_in_valid),
      .in_x         (freq_cordic_in_x),
      .in_y         (freq_cordic_in_y),
      .out_valid    (freq_cordic_out_valid),
      .out_magnitude(cordic_out_magnitude),
      .out_angle    (cordic_out_angle)
  );

  // Each lag resolves its phase ambiguity with the estimate of the lag before,
  // adding wrap(angle - lag * f) / lag to f (turns per symbol)
  localparam int LAG_SHIFT[LAGS] = '{2, 4, 5};

  freq_t       freq;
  logic  [1:0] cascade_step;

  function automatic freq_t turns(input logic [PHASE_W-1:0] angle);
    return freq_t'({angle, (EST_FREQ_W - PHASE_W)'(0)});
  endfunction

  always_ff @(posedge clk) begin
    if (freq_take) freq_job <= fetch_job;
    if (freq_state == FREQ_ANGLES) begin
      freq         <= turns(freq_vec_ang[0]);
      cascade_step <= '0;
    end else if (freq_state == FREQ_CASCADE) begin
      freq_t residual;
      residual = turns(freq_vec_ang[1+cascade_step]) - (freq <<< LAG_SHIFT[cascade_step]);
      freq         <= freq + (residual >>> LAG_SHIFT[cascade_step]);
      cascade_step <= cascade_step + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freq_state     <= FREQ_IDLE;
      freq_killed    <= 1'b0;
      freq_vec_start <= 1'b0;
      freq_vec_lags  <= 1'b0;
      lag_ready      <= 1'b0;
    end else begin
      freq_vec_start <= 1'b0;
      if (freq_kill_now) freq_killed <= 1'b1;
      if (freq_take) lag_ready <= 1'b0;
      else if (lag_done) lag_ready <= 1'b1;

      unique case (freq_state)
        FREQ_IDLE:
        if (freq_take) begin
          freq_state     <= FREQ_CORR;
          freq_killed    <= fetch_killed || fetch_kill_now;
          freq_vec_start <= 1'b1;
          freq_vec_lags  <= 1'b0;
        end
        FREQ_CORR: if (lag_issue_last) freq_state <= FREQ_ANGLES;
        // The lags go in once the detector's phasor has left the feed,
        // which may wait for the CORDIC
        FREQ_ANGLES:
        if ((lag_done || lag_ready) && freq_vec_idle && !freq_vec_lags) begin
          freq_vec_start <= 1'b1;
          freq_vec_lags  <= 1'b1;
        end else if (freq_vec_results == VEC_INDEX_W'(unsigned'(FREQ_VECTORS))) begin
          freq_state <= FREQ_CASCADE;
        end
        // The window must be back in order before the timing stage copies it
        FREQ_CASCADE: if (cascade_step == LAST_LAG && !lag_turning) freq_state <= FREQ_FULL;
        FREQ_FULL: if (freq_killed || freq_kill_now || taps_take) freq_state <= FREQ_IDLE;
      endcase
    end
  end

  // ==========================================================================
  // Timing taps
  // ==========================================================================

  freq_t    taps_freq;
  logic     rot_in_valid;
  logic     rot_out_valid;
  logic     taps_done;
  logic     taps_busy;
  est_acc_t tap_re        [TAPS];
  est_acc_t tap_im        [TAPS];

  rbd_est_tap_corr u_tap_corr (
      .clk          (clk),
      .rst_n        (rst_n),
      .load         (taps_take),
      .setup        (taps_state == TAPS_SETUP),
      .run          (taps_state == TAPS_RUN),
      .freq         (taps_freq),
      .load_even_re (freq_even_re),
      .load_even_im (freq_even_im),
      .load_odd_re  (freq_odd_re),
      .load_odd_im  (freq_odd_im),
      .rot_in_valid (rot_in_valid),
      .rot_out_valid(rot_out_valid),
      .done         (taps_done),
      .busy         (taps_busy),
      .tap_re       (tap_re),
      .tap_im       (tap_im)
  );

  always_ff @(posedge clk) begin
    if (taps_take) begin
      taps_job  <= freq_job;
      taps_freq <= freq;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taps_state  <= TAPS_IDLE;
      taps_killed <= 1'b0;
    end else begin
      if (taps_kill_now) taps_killed <= 1'b1;

      unique case (taps_state)
        TAPS_IDLE:
        if (taps_take) begin
          taps_state  <= TAPS_SETUP;
          taps_killed <= freq_killed || freq_kill_now;
        end
        TAPS_SETUP: taps_state <= TAPS_RUN;
        TAPS_RUN:   if (taps_done) taps_state <= TAPS_FULL;
        TAPS_FULL:  if (taps_killed || taps_kill_now || fine_take) taps_state <= TAPS_IDLE;
      endcase
    end
  end

  // ==========================================================================
  // Fine timing
  // ==========================================================================

  freq_t                     fine_freq;
  logic                      fine_done;
  est_offset_t               offset_q10;
  logic        [PHASE_W-1:0] centre_phase;

  always_ff @(posedge clk) begin
    if (fine_take) begin
      fine_job  <= taps_job;
      fine_freq <= taps_freq;
    end
  end

  rbd_est_fine u_fine (
      .clk                 (clk),
      .rst_n               (rst_n),
      .start               (fine_take),
      .tap_re              (tap_re),
      .tap_im              (tap_im),
      .done                (fine_done),
      .offset              (offset_q10),
      .phase               (centre_phase),
      .cordic_idle         (fine_vec_idle),
      .cordic_request      (fine_cordic_request),
      .cordic_grant        (fine_cordic_grant),
      .cordic_send_ready   (cordic_send_ready),
      .cordic_in_valid     (fine_cordic_in_valid),
      .cordic_in_x         (fine_cordic_in_x),
      .cordic_in_y         (fine_cordic_in_y),
      .cordic_out_valid    (fine_cordic_out_valid),
      .cordic_out_magnitude(cordic_out_magnitude),
      .cordic_out_angle    (cordic_out_angle)
  );

  // ==========================================================================
  // Shared vectoring CORDIC
  // ==========================================================================

  // The frequency cascade and the fine timing take turns, each holding the
  // CORDIC from its grant until its last result is back, the cascade first.
  // At three micro-rotations a clock it takes a vector every seven clocks,
  // and the nine vectors of a burst fit between its timing taps. At two the
  // contention stretches the bursts to 96 clocks.
  localparam int OUTSTANDING_W = 4;

  logic                            cordic_owner;
  logic                            cordic_held;
  logic        [OUTSTANDING_W-1:0] cordic_outstanding;
  logic                            cordic_in_valid;
  logic signed [ EST_CORDIC_W-1:0] cordic_in_x;
  logic signed [ EST_CORDIC_W-1:0] cordic_in_y;
  logic                            cordic_out_valid;
  logic                            cordic_owner_idle;

  assign cordic_send_ready = cordic_in_ready && !cordic_in_valid;

  // The holder may start its next group at once
  assign freq_cordic_grant = freq_cordic_request && (!cordic_held || !cordic_owner);
  assign fine_cordic_grant = fine_cordic_request &&
      (cordic_held ? cordic_owner : !freq_cordic_request);
  assign cordic_in_valid = cordic_owner ? fine_cordic_in_valid : freq_cordic_in_valid;
  assign cordic_in_x = cordic_owner ? fine_cordic_in_x : freq_cordic_in_x;
  assign cordic_in_y = cordic_owner ? fine_cordic_in_y : freq_cordic_in_y;
  assign freq_cordic_out_valid = cordic_out_valid && !cordic_owner;
  assign fine_cordic_out_valid = cordic_out_valid && cordic_owner;
  assign cordic_owner_idle = cordic_owner ? fine_vec_idle : freq_vec_idle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cordic_owner       <= 1'b0;
      cordic_held        <= 1'b0;
      cordic_outstanding <= '0;
    end else begin
      cordic_outstanding <= cordic_outstanding + OUTSTANDING_W'(cordic_in_valid)
          - OUTSTANDING_W'(cordic_out_valid);
      if (freq_cordic_grant || fine_cordic_grant) begin
        cordic_held  <= 1'b1;
        cordic_owner <= fine_cordic_grant;
      end else if (cordic_held && cordic_owner_idle && !cordic_in_valid
          && cordic_outstanding == OUTSTANDING_W'(cordic_out_valid)) begin
        cordic_held <= 1'b0;
      end
    end
  end

  rbd_est_cordic #(
      .WIDTH               (EST_CORDIC_W),
      .ANGLE_W             (PHASE_W),
      .ITERATIONS_PER_CLOCK(3)
  ) u_cordic (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_ready     (cordic_in_ready),
      .in_valid     (cordic_in_valid),
      .in_x         (cordic_in_x),
      .in_y         (cordic_in_y),
      .out_valid    (cordic_out_valid),
      .out_magnitude(cordic_out_magnitude),
      .out_angle    (cordic_out_angle)
  );

  // ==========================================================================
  // Fine sequence
  // ==========================================================================

  localparam int METRIC_DEPTH = 4;
  localparam int METRIC_LEVEL_W = $clog2(METRIC_DEPTH + 1);

  logic                         metric_push;
  metric_t                      metric_in;
  logic                         metric_in_ready;
  logic    [METRIC_LEVEL_W-1:0] metric_level;
  logic                         emit;

  assign emit = fine_state == FINE_EMIT && !fine_killed && !fine_kill_now
      && (!est_valid || est_ready) && metric_level <= METRIC_LEVEL_W'(unsigned'(METRIC_DEPTH - 2));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fine_state  <= FINE_IDLE;
      fine_killed <= 1'b0;
    end else begin
      if (fine_kill_now) fine_killed <= 1'b1;

      unique case (fine_state)
        FINE_IDLE:
        if (fine_take) begin
          fine_state  <= FINE_BUSY;
          fine_killed <= taps_killed || taps_kill_now;
        end
        FINE_BUSY: if (fine_done) fine_state <= FINE_EMIT;
        FINE_EMIT:
        if (fine_killed || fine_kill_now) fine_state <= FINE_IDLE;
        else if (emit) fine_state <= FINE_METRIC;
        FINE_METRIC: fine_state <= FINE_IDLE;
      endcase
    end
  end

  // ==========================================================================
  // Results
  // ==========================================================================

  count_t                     hypothesis_start;
  count_t                     start_sample;
  logic signed [METRIC_W-1:0] timing_metric;
  logic signed [  FREQ_W-1:0] freq_out;
  freq_t                      freq_corrected;

  assign hypothesis_start = fine_job.desc.nominal_start - count_t'(WINDOW_EARLY_SAMPLES)
      + count_t'(fine_job.hypothesis);
  assign start_sample = hypothesis_start + count_t'(SCOUNT_W'(offset_q10 >>> Q_FRAC));
  assign timing_metric = ((METRIC_W'(signed'({1'b0, fine_job.hypothesis}))
      - METRIC_W'(WINDOW_EARLY_SAMPLES)) <<< FRAC_W) + METRIC_W'(offset_q10 >>> (Q_FRAC - FRAC_W));
  assign freq_corrected = fine_freq + freq_t'(offset_q10) * freq_t'(FREQ_TIMING_GAIN);
  assign freq_out = FREQ_W'((freq_corrected + freq_t'(1 << (FREQ_DROP - 1))) >>> FREQ_DROP);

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
      est.tag             <= fine_job.tag;
      est.desc            <= fine_job.desc;
      est.start_sample    <= start_sample;
      est.start_frac      <= FRAC_W'(unsigned'(offset_q10) >> (Q_FRAC - FRAC_W));
      est.freq            <= freq_out;
      est.phase           <= centre_phase;
      est.end_sample      <= start_sample + count_t'({fine_job.desc.burst_len, 1'b0});
      detected.tag        <= fine_job.tag;
      detected.carrier    <= fine_job.desc.carrier;
      detected.end_sample <= start_sample + count_t'({fine_job.desc.burst_len, 1'b0});
    end
  end

  // Frequency then timing, one a clock
  always_comb begin
    metric_in     = '0;
    metric_in.tag = fine_job.tag;
    metric_push   = emit || fine_state == FINE_METRIC;
    if (fine_state == FINE_METRIC) begin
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

  // Fields and flags that this unit does not need
  logic unused_fields;

  assign unused_fields = ^{
    fetch_job.power,
    fetch_job.noise,
    fetch_job.align,
    fine_job.bank,
    fine_job.align,
    fine_job.phasor_re,
    fine_job.phasor_im,
    fine_job.power,
    fine_job.noise,
    metric_in_ready,
    lag_busy,
    taps_busy,
    rot_in_valid,
    rot_out_valid,
    freq_vec_mag[0],
    freq_vec_mag[1],
    freq_vec_mag[2],
    freq_vec_mag[3]
  };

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
  assert property (@(posedge clk) disable iff (!rst_n) store_rd_en |-> fetch_state == FETCH_READ);
  assert property (@(posedge clk) disable iff (!rst_n) lag_done |-> freq_state == FREQ_ANGLES);
  assert property (@(posedge clk) disable iff (!rst_n) freq_take |-> freq_vec_idle && !lag_busy);
  assert property (@(posedge clk) disable iff (!rst_n) taps_done |-> taps_state == TAPS_RUN);
  assert property (@(posedge clk) disable iff (!rst_n) taps_take |-> !taps_busy);
  assert property (@(posedge clk) disable iff (!rst_n)
      hit_valid |-> 32'(hit.desc.carrier) < CFG.NUM_CARRIERS);
`endif

endmodule
