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
  localparam int STORE_CODE_W = RING_WORD_W + $clog2(RING_WORD_W + $clog2(RING_WORD_W) + 1) + 1;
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
  count_t              slot_start       [NC];
  logic     [SYMLEN_W-1:0] slot_length    [NC];
  logic     [  NC-1:0] end_pending;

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
      slot_start[win_carrier]  <= win_ns;
      slot_length[win_carrier] <= win_req.desc.burst_len;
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
      .WIDTH       (DESC_CODE_W),
      .DEPTH       (NC),
      .SIZE_LATENCY(1'b1)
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
  logic                            desc_event_pending;

  assign free_bank = bank_busy[0];
  assign dispatch_request = slot_valid & slot_ready & ~end_pending;
  assign dispatch         = sweep_done && load_state == LD_IDLE && bank_busy != 2'b11
      && claim_level <= CLAIM_LEVEL_W'(unsigned'(CLAIM_DEPTH - 2))
      && !desc_event_pending && dispatch_request != '0;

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
  count_t                       load_start;
  logic      [    SYMLEN_W-1:0] load_length;
  logic                         load_refused;
  word_t                        load_word;
  logic      [             1:0] load_align;
  logic      [WORD_INDEX_W-1:0] load_requested;
  logic      [WORD_INDEX_W-1:0] load_received;
  logic                         load_gap;
  logic                         load_overrun;
  logic                         load_ecc;
  logic                         load_done;

  count_t                       load_early;
  assign load_early = load_start - count_t'(WINDOW_EARLY_SAMPLES + 1);

  // The table answers in the check state, two clocks after the dispatch,
  // and holds its word until the next dispatch
  logic [DESC_SEGMENTS*SEGMENT_W-1:0] desc_fixed;
  logic [        SEGMENT_CHECK_W-1:0] desc_syndrome[DESC_SEGMENTS];
  logic [          DESC_SEGMENTS-1:0] desc_single;
  logic [          DESC_SEGMENTS-1:0] desc_double;
  logic                               desc_refused;

  for (genvar s = 0; s < DESC_SEGMENTS; s++) begin : g_desc_dec
    rbd_secded_dec #(
        .DATA_W(SEGMENT_W)
    ) u_dec (
        .code        (desc_rd_data[s*SEGMENT_CODE_W+:SEGMENT_CODE_W]),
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
        LD_CHECK: load_state <= LD_WORD;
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

  always_ff @(posedge clk) begin
    if (dispatch) begin
      load_tag <= slot_tag[dispatch_index];
      load_carrier <= dispatch_index;
      load_bank <= free_bank;
      load_killed <= kill_valid && same_tag(kill.tag, slot_tag[dispatch_index]);
      load_noise <= noise_floor[dispatch_index];
      load_start <= slot_start[dispatch_index];
      load_length <= slot_length[dispatch_index];
      load_overrun <= 1'b0;
      load_ecc <= 1'b0;
    end else if (kill_valid && same_tag(kill.tag, load_tag)) begin
      load_killed <= 1'b1;
    end
    if (load_state == LD_CHECK) begin
      load_desc    <= rbd_desc_t'(desc_fixed[DESC_W-1:0]);
      load_refused <= desc_refused;
    end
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

  power_t load_threshold;
  logic   threshold_busy;

  rbd_det_threshold u_threshold (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (load_state == LD_DESC),
      .noise    (load_noise),
      .factor   (ctrl.detect_factor),
      .busy     (threshold_busy),
      .threshold(load_threshold)
  );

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
      .WIDTH       (STORE_CODE_W),
      .DEPTH       (STORE_DEPTH),
      .SIZE_LATENCY(1'b1)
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

  // The word is decoded as it leaves the wrapper, and the estimator takes it
  // from the response register, one clock after the wrapper's read latency
  localparam int STORE_LATENCY = ram_read_latency(STORE_CODE_W, STORE_DEPTH);

  logic [STORE_LATENCY-1:0]                   store_stage;
  logic [STORE_LATENCY-1:0][STORE_ADDR_W-1:0] store_stage_addr;
  logic                                       store_checked;
  logic [ STORE_ADDR_W-1:0]                   store_checked_addr;
  logic [  RING_WORD_W-1:0]                   store_fixed;
  logic                                       store_double;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_stage <= '0;
    end else begin
      store_stage[0] <= store_rd_en;
      for (int stage = 1; stage < STORE_LATENCY; stage++) store_stage[stage] <= store_stage[stage-1];
    end
  end

  always_ff @(posedge clk) begin
    store_stage_addr[0] <= store_rd_addr;
    for (int stage = 1; stage < STORE_LATENCY; stage++) begin
      store_stage_addr[stage] <= store_stage_addr[stage-1];
    end
  end

  assign store_checked      = store_stage[STORE_LATENCY-1];
  assign store_checked_addr = store_stage_addr[STORE_LATENCY-1];

  rbd_secded_dec #(
      .DATA_W(RING_WORD_W)
  ) u_store_dec (
      .code        (store_rd_code),
      .data        (store_fixed),
      .syndrome    (store_syndrome),
      .single_error(store_single),
      .double_error(store_double)
  );

  always_ff @(posedge clk) begin
    store_rd_data  <= store_fixed;
    store_rd_error <= store_double;
  end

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
  count_t                    eval_start;
  logic        [SYMLEN_W-1:0] eval_length;
  logic                      eval_refused;
  power_t                    eval_threshold;
  logic        [  HYP_W-1:0] eval_first_eligible;
  count_t                    eval_limit;
  corr_t                     eval_re             [HYPOTHESES];
  corr_t                     eval_im             [HYPOTHESES];

  logic                      eval_finish;
  logic                      eval_pass;
  logic                      eval_claim;
  logic                      eval_hit;
  logic                      eval_leave;
  logic                      claim_push_ready;
  claim_t                    claim_push;

  // Hypotheses that start more than half a symbol before the carrier's last
  // detected end are excluded. A margin of a symbol after the end instead would
  // drop an on-time burst that follows a late one with a one-symbol guard.
  assign eval_limit = last_end[eval_carrier] - eval_start
      + count_t'(WINDOW_EARLY_SAMPLES - 1);

  always_ff @(posedge clk) begin
    if (load_done) begin
      eval_tag       <= load_tag;
      eval_desc      <= load_desc;
      eval_bank      <= load_bank;
      eval_align     <= load_align;
      eval_carrier   <= load_carrier;
      eval_noise     <= load_noise;
      eval_start     <= load_start;
      eval_length    <= load_length;
      eval_refused   <= load_refused;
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

  logic scan_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eval_state <= EV_IDLE;
    end else begin
      unique case (eval_state)
        EV_IDLE:  if (load_done) eval_state <= EV_WAIT;
        EV_WAIT:  if (snap_valid) eval_state <= EV_SETUP;
        EV_SETUP: eval_state <= EV_SCAN;
        EV_SCAN:  if (scan_done) eval_state <= EV_DRAIN;
        EV_DRAIN: if (eval_finish) eval_state <= EV_OUT;
        EV_OUT:   if (eval_leave) eval_state <= EV_IDLE;
      endcase
    end
  end

  // ==========================================================================
  // Pair search
  // ==========================================================================

  logic                best_valid;
  power_t              best_power;
  logic    [HYP_W-1:0] best_hypothesis;
  phasor_t             best_re;
  phasor_t             best_im;
  logic                best_in_range;

  rbd_det_search u_search (
      .clk            (clk),
      .rst_n          (rst_n),
      .setup          (eval_state == EV_SETUP),
      .scan           (eval_state == EV_SCAN),
      .first_eligible (eval_first_eligible),
      .corr_re        (eval_re),
      .corr_im        (eval_im),
      .scan_done      (scan_done),
      .finish         (eval_finish),
      .best_valid     (best_valid),
      .best_power     (best_power),
      .best_hypothesis(best_hypothesis),
      .best_re        (best_re),
      .best_im        (best_im),
      .best_in_range  (best_in_range)
  );

  // ==========================================================================
  // Results
  // ==========================================================================

  assign eval_pass = best_valid && best_in_range && best_power > eval_threshold;
  // A kill in the clock of the result drops it, because the hit register
  // would otherwise pass a dead context to the estimator
  logic eval_live;

  assign eval_live = !eval_killed && !(kill_valid && same_tag(kill.tag, eval_tag));
  assign eval_hit = eval_state == EV_OUT && eval_live && !eval_refused && !eval_overrun && !eval_ecc
      && eval_pass;
  assign eval_claim = eval_state == EV_OUT && eval_live && !eval_hit;
  assign eval_leave = eval_killed || (eval_hit && !hit_valid) || (eval_claim && claim_push_ready);

  always_comb begin
    claim_push         = '0;
    claim_push.tag     = eval_tag;
    claim_push.outcome = OUT_NO_BURST;
    claim_push.reason  = RSN_DETECT;
    if (eval_refused) begin
      claim_push.outcome = OUT_MEM_ERROR;
      claim_push.reason  = RSN_RING_ECC;
    end else if (eval_overrun) begin
      claim_push.outcome = OUT_LATE;
      claim_push.reason  = RSN_RING_OVERRUN;
    end else if (eval_ecc) begin
      claim_push.outcome = OUT_MEM_ERROR;
      claim_push.reason  = RSN_RING_ECC;
    end
  end

  // A refused window is searched all the same and gives its own end as it
  // leaves, killed or not: the found start plus 2L, or the nominal end when
  // nothing passes, so that its tail is excluded from the next window.
  // Dispatch waits for every outstanding end, so a detected end never meets
  // it on one carrier.
  logic   refused_end_valid;
  count_t refused_end;

  assign refused_end_valid = eval_state == EV_OUT && eval_refused && eval_leave;
  assign refused_end = eval_pass && !eval_overrun && !eval_ecc ?
      eval_start - count_t'(WINDOW_EARLY_SAMPLES) + count_t'(best_hypothesis)
      + count_t'({eval_length, 1'b0}) :
      eval_start + count_t'({eval_length, 1'b0});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_end_valid <= '0;
    end else begin
      if (detected_valid) last_end_valid[detected.carrier] <= 1'b1;
      if (refused_end_valid) last_end_valid[eval_carrier] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (detected_valid) last_end[detected.carrier] <= detected.end_sample;
    if (refused_end_valid) last_end[eval_carrier] <= refused_end;
  end


  rbd_fifo #(
      .T    (claim_t),
      .DEPTH(CLAIM_DEPTH)
  ) u_claim_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (eval_claim),
      .in_ready (claim_push_ready),
      .in_data  (claim_push),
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
      hit.hypothesis <= best_hypothesis;
      hit.phasor_re  <= best_re;
      hit.phasor_im  <= best_im;
      hit.power      <= best_power;
      hit.noise      <= eval_noise;
    end
  end

  // A hit holds back its carrier's next window until its end arrives or
  // its context is killed, so the exclusion never depends on estimator lag
  rbd_tag_t end_tag[NC];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_pending <= '0;
    end else begin
      for (int c = 0; c < NC; c++) begin
        if (kill_valid && same_tag(kill.tag, end_tag[c])) end_pending[c] <= 1'b0;
      end
      if (detected_valid) end_pending[detected.carrier] <= 1'b0;
      if (eval_hit && !hit_valid) end_pending[eval_carrier] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (eval_hit && !hit_valid) end_tag[eval_carrier] <= eval_tag;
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
      if (hit_killed) bank_busy[hit.bank] <= 1'b0;
      if (release_valid) bank_busy[release_bank] <= 1'b0;
      if (dispatch) bank_busy[free_bank] <= 1'b1;
    end
  end

  // ==========================================================================
  // Memory events
  // ==========================================================================

  rbd_tag_t bank_tag[2];

  always_ff @(posedge clk) begin
    if (dispatch) bank_tag[free_bank] <= slot_tag[dispatch_index];
  end

  rbd_det_events #(
      .CARRIER_INDEX_W(NC_W),
      .mem_event_t    (mem_event_t)
  ) u_events (
      .clk            (clk),
      .rst_n          (rst_n),
      .store_checked  (store_checked),
      .store_single   (store_single),
      .store_double   (store_double),
      .store_addr     (store_checked_addr),
      .store_syndrome (store_syndrome),
      .bank_tag       (bank_tag),
      .desc_check     (load_state == LD_CHECK),
      .desc_carrier   (load_carrier),
      .desc_tag       (load_tag),
      .desc_single    (desc_single),
      .desc_double    (desc_double),
      .desc_syndrome  (desc_syndrome),
      .desc_pending   (desc_event_pending),
      .mem_event_valid(mem_event_valid),
      .mem_event_ready(mem_event_ready),
      .mem_event      (mem_event),
      .mem_event_lost (mem_event_lost)
  );

  // Fields of the shared structs that this unit does not need
  logic unused_fields;

  assign unused_fields = ^{ctrl, det_ring_rsp.tag, detected.tag, dispatch_grant, threshold_busy};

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
`endif

endmodule
