// ============================================================================
// rbd_preamble_detector.sv : window loading, preamble search and threshold
// ============================================================================

module rbd_preamble_detector
  import rbd_pkg::*;
  import rbd_detect_pkg::*;
#(
    parameter rbd_cfg_t CFG         = RBD_CFG_DEFAULT,
    parameter type      win_t       = rbd_pkg::rbd_win_req_t,
    parameter type      ring_req_t  = rbd_pkg::rbd_ring_req_t,
    parameter type      ring_rsp_t  = rbd_pkg::rbd_ring_rsp_t,
    parameter type      claim_t     = rbd_pkg::rbd_claim_t,
    parameter type      detected_t  = rbd_pkg::rbd_detected_t,
    parameter type      hit_t       = rbd_detect_pkg::rbd_det_hit_t,
    parameter type      mem_event_t = rbd_pkg::rbd_mem_event_t
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  rbd_ctrl_t                         ctrl,
    // Windows from the context manager
    input  logic                              win_req_valid,
    output logic                              win_req_ready,
    input  win_t                              win_req,
    // Ingress and report
    input  logic       [        SCOUNT_W-1:0] sample_count      [CFG.NUM_CARRIERS],
    input  logic       [         NOISE_W-1:0] noise_floor       [CFG.NUM_CARRIERS],
    input  logic       [CFG.NUM_CARRIERS-1:0] noise_ref_valid,
    input  logic       [         NOISE_W-1:0] noise_ref         [CFG.NUM_CARRIERS],
    // Ring read port
    output logic                              det_ring_req_valid,
    input  logic                              det_ring_req_ready,
    output ring_req_t                         det_ring_req,
    input  logic                              det_ring_rsp_valid,
    input  ring_rsp_t                         det_ring_rsp,
    // Detected ends and kills
    input  logic                              detected_valid,
    input  detected_t                         detected,
    input  logic                              kill_valid,
    input  rbd_kill_t                         kill,
    // Outcome claims
    output logic                              claim_valid,
    input  logic                              claim_ready,
    output claim_t                            claim,
    // Estimator
    output logic                              hit_valid,
    input  logic                              hit_ready,
    output hit_t                              hit,
    input  logic                              store_rd_en,
    input  logic       [    STORE_ADDR_W-1:0] store_rd_addr,
    output logic       [     RING_WORD_W-1:0] store_rd_data,
    output logic                              store_rd_error,
    input  logic                              release_valid,
    input  logic                              release_bank,
    output logic                              sweep_done,
    // Error log
    output logic                              mem_event_valid,
    input  logic                              mem_event_ready,
    output mem_event_t                        mem_event,
    output logic                              mem_event_lost
);

  localparam int NC = int'(CFG.NUM_CARRIERS);
  localparam int NC_W = (NC > 1) ? $clog2(NC) : 1;
  localparam int WORD_W = SCOUNT_W - 2;
  localparam int CLAIM_DEPTH = 4;
  localparam int CLAIM_LEVEL_W = $clog2(CLAIM_DEPTH + 1);
  localparam int DESC_W = $bits(rbd_desc_t);
  localparam int SEGMENT_W = (DESC_W + DESC_SEGMENTS - 1) / DESC_SEGMENTS;
  localparam int SEGMENT_CODE_W = SEGMENT_W + $clog2(SEGMENT_W + $clog2(SEGMENT_W) + 1) + 1;
  localparam int SEGMENT_CHECK_W = SEGMENT_CODE_W - SEGMENT_W;
  localparam int DESC_CODE_W = DESC_SEGMENTS * SEGMENT_CODE_W;
  localparam int EVENT_DEPTH = 4;
  localparam int EVENT_LEVEL_W = $clog2(EVENT_DEPTH + 1);
  localparam int STORE_CODE_W = RING_WORD_W + $clog2(RING_WORD_W + $clog2(RING_WORD_W) + 1) + 1;
  localparam int SQUARE_STEPS = NOISE_W;
  localparam int FACTOR_STEPS = FACTOR_W;
  localparam logic [HYP_W-1:0] SCAN_LAST = HYP_W'(unsigned'(HYPOTHESES - 1));
  localparam int EVAL_STAGES = 5;
  localparam logic [WORD_INDEX_W-1:0] LAST_WORD = WORD_INDEX_W'(unsigned'(WINDOW_WORDS - 1));

  typedef logic [SCOUNT_W-1:0] count_t;
  typedef logic [WORD_W-1:0] word_t;
  typedef logic signed [CORR_W-1:0] corr_t;
  typedef logic signed [PHASOR_W-1:0] phasor_t;
  typedef logic [POWER_W-1:0] power_t;

  function automatic logic same_tag(input rbd_tag_t a, input rbd_tag_t b);
    return a.ctx == b.ctx && a.gen == b.gen;
  endfunction

  // True when a is behind b on the wrapping sample count
  function automatic logic count_difference(input count_t a, input count_t b);
    count_t difference;
    difference = a - b;
    return difference[SCOUNT_W-1];
  endfunction

  // ==========================================================================
  // Pending windows, one per carrier
  // ==========================================================================

  logic     [  NC-1:0] slot_valid;
  logic     [  NC-1:0] slot_ready;
  rbd_tag_t            slot_tag         [NC];
  count_t              slot_need        [NC];

  logic                win_accept;
  logic     [NC_W-1:0] win_carrier;
  count_t              win_ns;
  word_t               win_first_word;

  logic                dispatch;
  logic     [  NC-1:0] dispatch_request;
  logic     [  NC-1:0] dispatch_grant;
  logic     [NC_W-1:0] dispatch_index;

  assign win_carrier = win_req.desc.carrier;
  assign win_ns = win_req.desc.nominal_start;
  assign win_first_word = word_t'((win_ns - count_t'(WINDOW_EARLY_SAMPLES + 1)) >> 2);
  assign win_req_ready = !slot_valid[win_carrier];
  assign win_accept = win_req_valid && win_req_ready && !(kill_valid && same_tag(
      kill.tag, win_req.tag
  ));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid <= '0;
      slot_ready <= '0;
    end else begin
      for (int c = 0; c < NC; c++) begin
        slot_ready[c] <= slot_valid[c] && !count_difference(sample_count[c], slot_need[c]);
        if (kill_valid && slot_valid[c] && same_tag(kill.tag, slot_tag[c])) slot_valid[c] <= 1'b0;
      end
      if (dispatch) slot_valid[dispatch_index] <= 1'b0;
      if (win_accept) slot_valid[win_carrier] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (win_accept) begin
      slot_tag[win_carrier]  <= win_req.tag;
      slot_need[win_carrier] <= count_t'({win_first_word + word_t'(WINDOW_WORDS), 2'b00});
    end
  end

  // ==========================================================================
  // Descriptor table
  // ==========================================================================

  // Descriptors wait here until their window is loaded. Each of the three
  // segments carries its own code, so that a syndrome fits the 8-bit field
  // of the error log.
  logic [DESC_SEGMENTS*SEGMENT_W-1:0] desc_wr_padded;
  logic [            DESC_CODE_W-1:0] desc_wr_code;
  logic [            DESC_CODE_W-1:0] desc_rd_data;

  assign desc_wr_padded = (DESC_SEGMENTS * SEGMENT_W)'(win_req.desc);

  for (genvar s = 0; s < DESC_SEGMENTS; s++) begin : g_desc_enc
    rbd_secded_enc #(
        .DATA_W(SEGMENT_W)
    ) u_enc (
        .data(desc_wr_padded[s*SEGMENT_W+:SEGMENT_W]),
        .code(desc_wr_code[s*SEGMENT_CODE_W+:SEGMENT_CODE_W])
    );
  end

  rbd_ram_2p #(
      .WIDTH(DESC_CODE_W),
      .DEPTH(NC)
  ) u_desc_table (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (win_accept),
      .wr_addr(win_carrier),
      .wr_data(desc_wr_code),
      .rd_en  (dispatch),
      .rd_addr(dispatch_index),
      .rd_data(desc_rd_data)
  );

  // ==========================================================================
  // Dispatch
  // ==========================================================================

  typedef enum logic [2:0] {
    LD_IDLE,
    LD_DESC,
    LD_CHECK,
    LD_WORD,
    LD_LOAD
  } load_state_e;

  load_state_e                     load_state;
  logic        [              1:0] bank_busy;
  logic                            free_bank;
  logic        [CLAIM_LEVEL_W-1:0] claim_level;
  logic                            refuse_valid;
  logic        [DESC_SEGMENTS-1:0] desc_event_pending;

  assign free_bank = bank_busy[0];
  assign dispatch_request = slot_valid & slot_ready;
  assign dispatch         = sweep_done && load_state == LD_IDLE && bank_busy != 2'b11
      && claim_level <= CLAIM_LEVEL_W'(unsigned'(CLAIM_DEPTH - 2)) && !refuse_valid
      && desc_event_pending == '0 && dispatch_request != '0;

  rbd_rr_arbiter #(
      .N(NC)
  ) u_dispatch_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (dispatch_request),
      .advance    (dispatch),
      .grant      (dispatch_grant),
      .grant_index(dispatch_index)
  );

  // ==========================================================================
  // Window loader
  // ==========================================================================

  rbd_tag_t                     load_tag;
  rbd_desc_t                    load_desc;
  logic                         load_bank;
  logic                         load_killed;
  logic      [        NC_W-1:0] load_carrier;
  logic      [     NOISE_W-1:0] load_noise;
  word_t                        load_word;
  logic      [             1:0] load_align;
  logic      [WORD_INDEX_W-1:0] load_requested;
  logic      [WORD_INDEX_W-1:0] load_received;
  logic                         load_gap;
  logic                         load_overrun;
  logic                         load_ecc;
  logic                         load_done;

  count_t                       load_early;
  assign load_early = load_desc.nominal_start - count_t'(WINDOW_EARLY_SAMPLES + 1);

  // The macro read is registered as it stands and checked a clock later
  logic [            DESC_CODE_W-1:0] desc_code;
  logic [DESC_SEGMENTS*SEGMENT_W-1:0] desc_fixed;
  logic [        SEGMENT_CHECK_W-1:0] desc_syndrome[DESC_SEGMENTS];
  logic [          DESC_SEGMENTS-1:0] desc_single;
  logic [          DESC_SEGMENTS-1:0] desc_double;
  logic                               desc_refused;

  always_ff @(posedge clk) begin
    if (load_state == LD_DESC) desc_code <= desc_rd_data;
  end

  for (genvar s = 0; s < DESC_SEGMENTS; s++) begin : g_desc_dec
    rbd_secded_dec #(
        .DATA_W(SEGMENT_W)
    ) u_dec (
        .code        (desc_code[s*SEGMENT_CODE_W+:SEGMENT_CODE_W]),
        .data        (desc_fixed[s*SEGMENT_W+:SEGMENT_W]),
        .syndrome    (desc_syndrome[s]),
        .single_error(desc_single[s]),
        .double_error(desc_double[s])
    );
  end

  assign desc_refused = load_state == LD_CHECK && desc_double != '0;

  assign det_ring_req_valid   = load_state == LD_LOAD && !load_gap
      && load_requested != WORD_INDEX_W'(unsigned'(WINDOW_WORDS));
  assign det_ring_req.tag = load_tag;
  assign det_ring_req.carrier = load_carrier;
  assign det_ring_req.word = load_word + word_t'(load_requested);

  assign load_done = det_ring_rsp_valid && load_received == LAST_WORD;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_state     <= LD_IDLE;
      load_requested <= '0;
      load_received  <= '0;
      load_gap       <= 1'b0;
    end else begin
      load_gap <= det_ring_req_valid && det_ring_req_ready;
      unique case (load_state)
        LD_IDLE:  if (dispatch) load_state <= LD_DESC;
        LD_DESC:  load_state <= LD_CHECK;
        LD_CHECK: load_state <= desc_refused ? LD_IDLE : LD_WORD;
        LD_WORD:  load_state <= LD_LOAD;
        LD_LOAD:  if (load_done) load_state <= LD_IDLE;
      endcase
      if (dispatch) begin
        load_requested <= '0;
        load_received  <= '0;
      end
      if (det_ring_req_valid && det_ring_req_ready) load_requested <= load_requested + 1'b1;
      if (det_ring_rsp_valid) load_received <= load_received + 1'b1;
    end
  end

  // The reference is the larger of the idle floor and the last decoded burst's
  // estimate. Either one alone varies by about 12 percent, and a low reference
  // raises false detections far faster than a high one raises misses.
  logic [NOISE_W-1:0] noise_pick[NC];

  always_ff @(posedge clk) begin
    for (int c = 0; c < NC; c++) begin
      noise_pick[c] <= noise_ref_valid[c] && noise_ref[c] > noise_floor[c] ? noise_ref[c] :
          noise_floor[c];
    end
  end

  always_ff @(posedge clk) begin
    if (dispatch) begin
      load_tag <= slot_tag[dispatch_index];
      load_carrier <= dispatch_index;
      load_bank <= free_bank;
      load_killed <= kill_valid && same_tag(kill.tag, slot_tag[dispatch_index]);
      load_noise <= noise_pick[dispatch_index];
      load_overrun <= 1'b0;
      load_ecc <= 1'b0;
    end else if (kill_valid && same_tag(kill.tag, load_tag)) begin
      load_killed <= 1'b1;
    end
    if (load_state == LD_CHECK) load_desc <= rbd_desc_t'(desc_fixed[DESC_W-1:0]);
    if (load_state == LD_WORD) begin
      load_word  <= word_t'(load_early >> 2);
      load_align <= load_early[1:0];
    end
    if (det_ring_rsp_valid) begin
      if (det_ring_rsp.status == RING_OVERRUN) load_overrun <= 1'b1;
      if (det_ring_rsp.status == RING_ECC) load_ecc <= 1'b1;
    end
  end

  // ==========================================================================
  // Threshold
  // ==========================================================================

  // A serial shift-and-add squares the noise power and then scales it by
  // detect_factor. It finishes long before the window has loaded.
  logic   [          4:0] thr_step;
  logic                   thr_busy;
  logic   [2*NOISE_W-1:0] thr_square;
  logic   [  POWER_W-1:0] thr_product;
  logic   [  NOISE_W-1:0] thr_multiplier;
  logic   [ FACTOR_W-1:0] thr_factor;
  power_t                 load_threshold;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      thr_busy <= 1'b0;
      thr_step <= '0;
    end else if (load_state == LD_DESC) begin
      thr_busy <= 1'b1;
      thr_step <= '0;
    end else if (thr_busy) begin
      thr_step <= thr_step + 1'b1;
      if (thr_step == 5'(unsigned'(SQUARE_STEPS + FACTOR_STEPS - 1))) thr_busy <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load_state == LD_DESC) begin
      thr_square     <= '0;
      thr_product    <= '0;
      thr_multiplier <= load_noise;
      thr_factor     <= ctrl.detect_factor;
    end else if (thr_busy) begin
      if (thr_step < 5'(unsigned'(SQUARE_STEPS))) begin
        if (thr_multiplier[SQUARE_STEPS-1-int'(thr_step)])
          thr_square <= (thr_square << 1) + (2 * NOISE_W)'(load_noise);
        else thr_square <= thr_square << 1;
      end else begin
        if (thr_factor[FACTOR_STEPS-1-(int'(thr_step)-SQUARE_STEPS)])
          thr_product <= (thr_product << 1) + POWER_W'(thr_square);
        else thr_product <= thr_product << 1;
      end
    end
  end

  assign load_threshold = thr_product << THRESHOLD_SHIFT;

  // ==========================================================================
  // Window store
  // ==========================================================================

  logic [            STORE_CODE_W-1:0] store_wr_code;
  logic [            STORE_CODE_W-1:0] store_rd_code;
  logic                                store_single;
  logic [STORE_CODE_W-RING_WORD_W-1:0] store_syndrome;

  rbd_secded_enc #(
      .DATA_W(RING_WORD_W)
  ) u_store_enc (
      .data(det_ring_rsp.data),
      .code(store_wr_code)
  );

  // Sweep to the all-zero codeword after reset
  logic [STORE_ADDR_W-1:0] sweep_addr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_addr <= '0;
      sweep_done <= 1'b0;
    end else if (!sweep_done) begin
      sweep_addr <= sweep_addr + 1'b1;
      if (sweep_addr == STORE_ADDR_W'(unsigned'(STORE_DEPTH - 1))) sweep_done <= 1'b1;
    end
  end

  rbd_ram_2p #(
      .WIDTH(STORE_CODE_W),
      .DEPTH(STORE_DEPTH)
  ) u_store (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (det_ring_rsp_valid || !sweep_done),
      .wr_addr(sweep_done ? {load_bank, load_received} : sweep_addr),
      .wr_data(sweep_done ? store_wr_code : '0),
      .rd_en  (store_rd_en),
      .rd_addr(store_rd_addr),
      .rd_data(store_rd_code)
  );

  // The macro read is registered before its decode, so read data reaches
  // the estimator two clocks after the address
  logic                    store_fetched;
  logic                    store_checked;
  logic [STORE_CODE_W-1:0] store_code;
  logic [STORE_ADDR_W-1:0] store_fetched_addr;
  logic [STORE_ADDR_W-1:0] store_checked_addr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_fetched <= 1'b0;
      store_checked <= 1'b0;
    end else begin
      store_fetched <= store_rd_en;
      store_checked <= store_fetched;
    end
  end

  always_ff @(posedge clk) begin
    if (store_rd_en) store_fetched_addr <= store_rd_addr;
    if (store_fetched) begin
      store_code         <= store_rd_code;
      store_checked_addr <= store_fetched_addr;
    end
  end

  rbd_secded_dec #(
      .DATA_W(RING_WORD_W)
  ) u_store_dec (
      .code        (store_code),
      .data        (store_rd_data),
      .syndrome    (store_syndrome),
      .single_error(store_single),
      .double_error(store_rd_error)
  );

  // ==========================================================================
  // Correlator
  // ==========================================================================

  logic  snap_valid;
  corr_t snap_re    [HYPOTHESES];
  corr_t snap_im    [HYPOTHESES];

  rbd_det_correlator u_correlator (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (det_ring_rsp_valid),
      .in_word  (det_ring_rsp.data),
      .in_first (load_received == '0),
      .in_last  (load_done),
      .in_align (load_align),
      .out_valid(snap_valid),
      .out_re   (snap_re),
      .out_im   (snap_im)
  );

  // ==========================================================================
  // Burst ends per carrier
  // ==========================================================================

  count_t          last_end       [NC];
  logic   [NC-1:0] last_end_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) last_end_valid <= '0;
    else if (detected_valid) last_end_valid[detected.carrier] <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (detected_valid) last_end[detected.carrier] <= detected.end_sample;
  end

  // ==========================================================================
  // Evaluation
  // ==========================================================================

  typedef enum logic [2:0] {
    EV_IDLE,
    EV_WAIT,
    EV_SETUP,
    EV_SCAN,
    EV_DRAIN,
    EV_OUT
  } eval_state_e;

  eval_state_e               eval_state;
  rbd_tag_t                  eval_tag;
  rbd_desc_t                 eval_desc;
  logic                      eval_bank;
  logic                      eval_killed;
  logic                      eval_overrun;
  logic                      eval_ecc;
  logic        [        1:0] eval_align;
  logic        [   NC_W-1:0] eval_carrier;
  logic        [NOISE_W-1:0] eval_noise;
  power_t                    eval_threshold;
  logic        [  HYP_W-1:0] eval_first_eligible;
  count_t                    eval_limit;
  corr_t                     eval_re             [HYPOTHESES];
  corr_t                     eval_im             [HYPOTHESES];

  logic                      eval_finish;
  logic                      eval_pass;
  logic                      eval_claim;
  logic                      eval_hit;
  logic                      claim_push_ready;
  claim_t                    claim_push;

  // Hypotheses that start more than half a symbol before the carrier's last
  // detected end are excluded. A margin of a symbol after the end instead would
  // drop an on-time burst that follows a late one with a one-symbol guard.
  assign eval_limit = last_end[eval_carrier] - eval_desc.nominal_start
      + count_t'(WINDOW_EARLY_SAMPLES - 1);

  always_ff @(posedge clk) begin
    if (load_done) begin
      eval_tag       <= load_tag;
      eval_desc      <= load_desc;
      eval_bank      <= load_bank;
      eval_align     <= load_align;
      eval_carrier   <= load_carrier;
      eval_noise     <= load_noise;
      eval_threshold <= load_threshold;
      eval_overrun   <= load_overrun || det_ring_rsp.status == RING_OVERRUN;
      eval_ecc       <= load_ecc || det_ring_rsp.status == RING_ECC;
      eval_killed    <= load_killed || (kill_valid && same_tag(kill.tag, load_tag));
    end else if (kill_valid && same_tag(kill.tag, eval_tag)) begin
      eval_killed <= 1'b1;
    end
    if (snap_valid) begin
      eval_re <= snap_re;
      eval_im <= snap_im;
    end
    if (eval_state == EV_SETUP) begin
      if (!last_end_valid[eval_carrier] || eval_limit[SCOUNT_W-1]) eval_first_eligible <= '0;
      else if (eval_limit > count_t'(HYPOTHESES - 1)) eval_first_eligible <= HYP_W'(HYPOTHESES - 1);
      else eval_first_eligible <= HYP_W'(eval_limit);
    end
  end

  // Single hypotheses are scanned, and pairs form as their powers come out
  logic [HYP_W-1:0] scan_index;
  logic             scan_issue;

  assign scan_issue = eval_state == EV_SCAN;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eval_state <= EV_IDLE;
      scan_index <= '0;
    end else begin
      unique case (eval_state)
        EV_IDLE: if (load_done) eval_state <= EV_WAIT;
        EV_WAIT: if (snap_valid) eval_state <= EV_SETUP;
        EV_SETUP: eval_state <= EV_SCAN;
        EV_SCAN: if (scan_index == SCAN_LAST) eval_state <= EV_DRAIN;
        EV_DRAIN: if (eval_finish) eval_state <= EV_OUT;
        EV_OUT:
        if (eval_killed || (eval_hit && !hit_valid) || (eval_claim && claim_push_ready))
          eval_state <= EV_IDLE;
      endcase
      if (eval_state == EV_SETUP) scan_index <= '0;
      else if (scan_issue) scan_index <= scan_index + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Scan pipeline
  // --------------------------------------------------------------------------

  localparam int LOW_W = CORR_W / 2 + 1;
  localparam int HIGH_W = CORR_W - LOW_W;

  typedef logic [CORR_W-1:0] magnitude_t;

  function automatic magnitude_t magnitude(input corr_t value);
    return unsigned'(value[CORR_W-1] ? -value : value);
  endfunction

  logic       [ EVAL_STAGES-1:0] pipe_valid;
  logic       [       HYP_W-1:0] pipe_index    [EVAL_STAGES];
  corr_t                         pipe_re       [EVAL_STAGES];
  corr_t                         pipe_im       [EVAL_STAGES];

  magnitude_t                    s1_abs        [          2];
  logic       [    2*HIGH_W-1:0] s2_high       [          2];
  logic       [HIGH_W+LOW_W-1:0] s2_cross      [          2];
  logic       [     2*LOW_W-1:0] s2_low        [          2];
  power_t                        s3_power;
  power_t                        s3_prev_power;
  power_t                        s4_sum;
  logic                          s4_pick;
  logic                          s4_eligible;
  phasor_t                       s4_re;
  phasor_t                       s4_im;

  power_t                        best_power;
  logic                          best_valid;
  logic       [       HYP_W-1:0] best_index;
  logic                          best_pick;
  phasor_t                       best_re;
  phasor_t                       best_im;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pipe_valid <= '0;
    else pipe_valid <= {pipe_valid[EVAL_STAGES-2:0], scan_issue};
  end

  always_ff @(posedge clk) begin
    // Stage 1: select and rectify
    pipe_index[0] <= scan_index;
    pipe_re[0]    <= eval_re[scan_index];
    pipe_im[0]    <= eval_im[scan_index];
    s1_abs[0]     <= magnitude(eval_re[scan_index]);
    s1_abs[1]     <= magnitude(eval_im[scan_index]);
    for (int s = 1; s < EVAL_STAGES; s++) begin
      pipe_index[s] <= pipe_index[s-1];
      pipe_re[s]    <= pipe_re[s-1];
      pipe_im[s]    <= pipe_im[s-1];
    end

    // Stage 2: partial squares
    for (int n = 0; n < 2; n++) begin
      s2_high[n] <= s1_abs[n][CORR_W-1-:HIGH_W] * s1_abs[n][CORR_W-1-:HIGH_W];
      s2_cross[n] <= (HIGH_W + LOW_W)'(s1_abs[n][CORR_W-1-:HIGH_W])
          * (HIGH_W + LOW_W)'(s1_abs[n][LOW_W-1:0]);
      s2_low[n] <= s1_abs[n][LOW_W-1:0] * s1_abs[n][LOW_W-1:0];
    end

    // Stage 3: power of one hypothesis
    if (pipe_valid[2]) s3_prev_power <= s3_power;
    s3_power <= (power_t'(s2_high[0]) << (2 * LOW_W)) + (power_t'(s2_cross[0]) << (LOW_W + 1))
        + power_t'(s2_low[0]) + (power_t'(s2_high[1]) << (2 * LOW_W))
        + (power_t'(s2_cross[1]) << (LOW_W + 1)) + power_t'(s2_low[1]);

    // Stage 4: pair with the hypothesis half a symbol earlier
    s4_sum <= s3_power + s3_prev_power;
    s4_pick <= s3_power > s3_prev_power;
    s4_eligible <= pipe_index[2] > eval_first_eligible;
    s4_re <= phasor_t'(pipe_re[2]) + phasor_t'(pipe_re[3]);
    s4_im <= phasor_t'(pipe_im[2]) + phasor_t'(pipe_im[3]);

    // Stage 5: best eligible pair
    if (eval_state == EV_SETUP) begin
      best_valid <= 1'b0;
      best_power <= '0;
    end else if (pipe_valid[3] && pipe_index[3] != '0 && s4_eligible
                 && (!best_valid || s4_sum > best_power)) begin
      best_valid <= 1'b1;
      best_power <= s4_sum;
      best_index <= pipe_index[3] - 1'b1;
      best_pick  <= s4_pick;
      best_re    <= s4_re;
      best_im    <= s4_im;
    end
  end

  assign eval_finish = pipe_valid[EVAL_STAGES-1] && pipe_index[EVAL_STAGES-1] == SCAN_LAST;

  // ==========================================================================
  // Results
  // ==========================================================================

  // A pair whose phasor lies more than 45 degrees off the real axis (1/8 turn
  // per symbol, 2.5 times the search range) is refused. Three quarters of the
  // peaks of noise alone lie there, while a burst's pair lies within 18 degrees
  // plus an error of about 7 degrees rms at the sensitivity point.
  logic                best_in_range;
  logic [PHASOR_W-1:0] best_im_magnitude;

  assign best_im_magnitude = best_im[PHASOR_W-1] ? unsigned'(-best_im) : unsigned'(best_im);

  always_ff @(posedge clk) begin
    if (eval_finish) begin
      best_in_range <= !best_re[PHASOR_W-1] && best_re != '0
          && best_im_magnitude <= unsigned'(best_re);
    end
  end

  assign eval_pass = best_valid && best_in_range && best_power > eval_threshold;
  assign eval_hit = eval_state == EV_OUT && !eval_killed && !eval_overrun && !eval_ecc && eval_pass;
  assign eval_claim = eval_state == EV_OUT && !eval_killed && !eval_hit;

  always_comb begin
    claim_push         = '0;
    claim_push.tag     = eval_tag;
    claim_push.outcome = OUT_NO_BURST;
    claim_push.reason  = RSN_DETECT;
    if (eval_overrun) begin
      claim_push.outcome = OUT_LATE;
      claim_push.reason  = RSN_RING_OVERRUN;
    end else if (eval_ecc) begin
      claim_push.outcome = OUT_MEM_ERROR;
      claim_push.reason  = RSN_RING_ECC;
    end
  end

  // Refused descriptors
  rbd_tag_t refuse_tag;
  logic     refuse_killed;
  logic     refuse_push;
  claim_t   refuse_claim;
  claim_t   claim_in;

  assign refuse_killed = kill_valid && same_tag(kill.tag, refuse_tag);
  assign refuse_push   = refuse_valid && !refuse_killed && !eval_claim && claim_push_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refuse_valid <= 1'b0;
    end else begin
      if (refuse_push || refuse_killed) refuse_valid <= 1'b0;
      if (desc_refused && !load_killed && !(kill_valid && same_tag(kill.tag, load_tag)))
        refuse_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (desc_refused) refuse_tag <= load_tag;
  end

  always_comb begin
    refuse_claim         = '0;
    refuse_claim.tag     = refuse_tag;
    refuse_claim.outcome = OUT_MEM_ERROR;
    refuse_claim.reason  = RSN_RING_ECC;
  end

  assign claim_in = eval_claim ? claim_push : refuse_claim;

  rbd_fifo #(
      .T    (claim_t),
      .DEPTH(CLAIM_DEPTH)
  ) u_claim_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (eval_claim || refuse_push),
      .in_ready (claim_push_ready),
      .in_data  (claim_in),
      .out_valid(claim_valid),
      .out_ready(claim_ready),
      .out_data (claim),
      .level    (claim_level)
  );

  logic hit_killed;

  assign hit_killed = hit_valid && kill_valid && same_tag(kill.tag, hit.tag);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_valid <= 1'b0;
    end else begin
      if (hit_ready || hit_killed) hit_valid <= 1'b0;
      if (eval_hit && !hit_valid) hit_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (eval_hit && !hit_valid) begin
      hit.tag        <= eval_tag;
      hit.desc       <= eval_desc;
      hit.bank       <= eval_bank;
      hit.align      <= eval_align;
      hit.hypothesis <= best_index + HYP_W'(best_pick);
      hit.phasor_re  <= best_re;
      hit.phasor_im  <= best_im;
      hit.power      <= best_power;
      hit.noise      <= eval_noise;
    end
  end

  // ==========================================================================
  // Bank ownership
  // ==========================================================================

  logic eval_drop;

  assign eval_drop = eval_state == EV_OUT && (eval_killed || (eval_claim && claim_push_ready));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_busy <= '0;
    end else begin
      if (eval_drop) bank_busy[eval_bank] <= 1'b0;
      if (desc_refused) bank_busy[load_bank] <= 1'b0;
      if (hit_killed) bank_busy[hit.bank] <= 1'b0;
      if (release_valid) bank_busy[release_bank] <= 1'b0;
      if (dispatch) bank_busy[free_bank] <= 1'b1;
    end
  end

  // ==========================================================================
  // Memory events
  // ==========================================================================

  rbd_tag_t                               bank_tag           [            2];
  logic       [                 NC_W-1:0] desc_event_carrier;
  rbd_tag_t                               desc_event_tag;
  logic       [      SEGMENT_CHECK_W-1:0] desc_event_syndrome[DESC_SEGMENTS];
  logic       [        DESC_SEGMENTS-1:0] desc_event_double;
  logic       [$clog2(DESC_SEGMENTS)-1:0] desc_event_segment;
  logic                                   desc_event_push;
  logic                                   store_event_push;
  mem_event_t                             store_event;
  mem_event_t                             event_in;
  logic                                   event_ready;
  logic       [        EVENT_LEVEL_W-1:0] event_level;

  always_ff @(posedge clk) begin
    if (dispatch) bank_tag[free_bank] <= slot_tag[dispatch_index];
  end

  // Window store errors, registered after the decode
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) store_event_push <= 1'b0;
    else store_event_push <= store_checked && (store_single || store_rd_error);
  end

  always_ff @(posedge clk) begin
    store_event               <= '0;
    store_event.mem           <= MEM_DETECT;
    store_event.uncorrectable <= store_rd_error;
    store_event.address       <= 16'(store_checked_addr);
    store_event.syndrome      <= store_syndrome;
    store_event.tag           <= bank_tag[store_checked_addr[STORE_ADDR_W-1]];
  end

  // Descriptor errors leave one segment at a time. Dispatch waits for them,
  // so none is lost.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_event_pending <= '0;
    end else if (load_state == LD_CHECK) begin
      desc_event_pending <= desc_single | desc_double;
    end else if (desc_event_push) begin
      desc_event_pending[desc_event_segment] <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load_state == LD_CHECK) begin
      desc_event_carrier  <= load_carrier;
      desc_event_tag      <= load_tag;
      desc_event_syndrome <= desc_syndrome;
      desc_event_double   <= desc_double;
    end
  end

  always_comb begin
    desc_event_segment = '0;
    for (int n = DESC_SEGMENTS - 1; n >= 0; n--) begin
      if (desc_event_pending[n]) desc_event_segment = ($clog2(DESC_SEGMENTS))'(unsigned'(n));
    end
  end

  // A store event always goes first. A descriptor event leaves room for one.
  assign desc_event_push = desc_event_pending != '0 && !store_event_push
      && event_level <= EVENT_LEVEL_W'(unsigned'(EVENT_DEPTH - 2));

  always_comb begin
    event_in = store_event;
    if (!store_event_push) begin
      event_in               = '0;
      event_in.mem           = MEM_DETECT;
      event_in.uncorrectable = desc_event_double[desc_event_segment];
      event_in.address       = DESC_EVENT_BASE + 16'({desc_event_carrier, desc_event_segment});
      event_in.syndrome      = desc_event_syndrome[desc_event_segment];
      event_in.tag           = desc_event_tag;
    end
  end

  rbd_fifo #(
      .T    (mem_event_t),
      .DEPTH(EVENT_DEPTH)
  ) u_event_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (store_event_push || desc_event_push),
      .in_ready (event_ready),
      .in_data  (event_in),
      .out_valid(mem_event_valid),
      .out_ready(mem_event_ready),
      .out_data (mem_event),
      .level    (event_level)
  );

  // Only a store event can find the queue full, and only while the error log
  // has refused events for several clocks
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) mem_event_lost <= 1'b0;
    else mem_event_lost <= store_event_push && !event_ready;
  end

  // Fields of the shared structs that this unit does not need
  logic unused_fields;

  assign unused_fields = ^{ctrl, det_ring_rsp.tag, detected.tag, dispatch_grant};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n)
      det_ring_rsp_valid |-> load_state == LD_LOAD);
  assert property (@(posedge clk) disable iff (!rst_n) load_done |-> eval_state == EV_IDLE);
  assert property (@(posedge clk) disable iff (!rst_n) det_ring_req_valid |-> !load_gap);
  assert property (@(posedge clk) disable iff (!rst_n) store_rd_en |-> sweep_done);
  assert property (@(posedge clk) disable iff (!rst_n)
      det_ring_req_valid && !det_ring_req_ready |=> det_ring_req_valid && $stable(
      det_ring_req
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      hit_valid && !hit_ready && !hit_killed |=> hit_valid && $stable(
      hit
  ));
  assert property (@(posedge clk) disable iff (!rst_n) dispatch |-> !bank_busy[free_bank]);
  assert property (@(posedge clk) disable iff (!rst_n) release_valid |-> bank_busy[release_bank]);
  assert property (@(posedge clk) disable iff (!rst_n) eval_claim |-> claim_push_ready);
  assert property (@(posedge clk) disable iff (!rst_n) snap_valid |-> eval_state == EV_WAIT);
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(store_rd_en));
  assert property (@(posedge clk) disable iff (!rst_n) desc_event_push |-> event_ready);
  assert property (@(posedge clk) disable iff (!rst_n) refuse_valid |-> load_state != LD_CHECK);
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_event_valid && !mem_event_ready |=> mem_event_valid && $stable(
      mem_event
  ));
`endif

endmodule
