// ============================================================================
// rbd_timing.sv : Farrow interpolation and Gardner timing recovery
// ============================================================================

module rbd_timing
  import rbd_pkg::*;
#(
    parameter rbd_cfg_t CFG   = RBD_CFG_DEFAULT,
    parameter type      est_t = rbd_pkg::rbd_est_t
) (
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    input  rbd_ctrl_t                                            ctrl,
    input  logic                                                 kill_valid,
    input  rbd_kill_t                                            kill,
    input  logic                                                 est_valid,
    output logic                                                 est_ready,
    input  est_t                                                 est,
    input  logic            [CFG.NUM_CARRIERS-1:0][SCOUNT_W-1:0] sample_count,
    output logic                                                 tim_ring_req_valid,
    input  logic                                                 tim_ring_req_ready,
    output rbd_ring_req_t                                        tim_ring_req,
    input  logic                                                 tim_ring_rsp_valid,
    input  rbd_ring_rsp_t                                        tim_ring_rsp,
    output logic                                                 region_req_valid,
    input  logic                                                 region_req_ready,
    output rbd_region_req_t                                      region_req,
    input  logic                                                 region_grant_valid,
    input  rbd_region_t                                          region_grant,
    input  logic                                                 sym_freed_valid,
    input  rbd_sym_count_t                                       sym_freed,
    output logic                                                 symbuf_wr_valid,
    input  logic                                                 symbuf_wr_ready,
    output rbd_symbuf_wr_t                                       symbuf_wr,
    output logic                                                 sym_written_valid,
    output rbd_sym_count_t                                       sym_written,
    output logic                                                 claim_valid,
    input  logic                                                 claim_ready,
    output rbd_claim_t                                           claim
);

  // ==========================================================================
  // Sizes and constants
  // ==========================================================================

  localparam int CONTEXTS = int'(CFG.NUM_CONTEXTS);
  localparam int CTX_BITS = $clog2(CONTEXTS);
  localparam int REGION_SYMBOLS = int'(CFG.SYMBUF_SYMBOLS);
  localparam int WORD_W = SCOUNT_W - 2;
  localparam int POS_FRAC = 16;
  localparam int MU_W = 12;
  localparam int COEF_W = SAMPLE_W + 5;
  localparam int Y6_W = SAMPLE_W + 7;
  localparam int ERROR_W = 2 * SAMPLE_W + 3;
  localparam int LOOP_W = 24;
  localparam int OUT_DEPTH = 8;
  localparam int CLAIM_DEPTH = 4;
  localparam int GAIN_DEPTH = 8;
  localparam int WINDOW = 2 * RING_WORD_SAMPLES;
  localparam int TAPS = 5;

  // The raw Gardner error is in LSB squared of the 512 RMS symbols. It is
  // scaled down by 16 so that the register's default shifts give a narrow
  // loop, because at the raw scale the loop noise alone costs several dB at
  // an Es/N0 of 6 dB.
  localparam int ERROR_SHIFT = 4;

  // Two samples per symbol, and 2^16 / 6 for the Farrow scale of six
  localparam logic [POS_FRAC+1:0] SYMBOL_STEP = (POS_FRAC + 2)'(2) << POS_FRAC;
  localparam logic [15:0] SIXTH_Q16 = 16'd10923;
  localparam logic [3:0] SHIFT_OFF = 4'd15;
  localparam logic signed [LOOP_W-1:0] LOOP_ZERO = '0;
  localparam logic signed [LOOP_W-1:0] STEP_LIMIT = LOOP_W'(1) <<< (POS_FRAC - 1);
  localparam logic [$clog2(OUT_DEPTH+1)-1:0] OUT_LIMIT = ($clog2(OUT_DEPTH + 1))'(OUT_DEPTH);

  localparam logic [SCOUNT_W-1:0] WORD_SAMPLES = RING_WORD_SAMPLES;
  localparam logic [SCOUNT_W-1:0] BASE_BACK = 2;
  localparam logic [SCOUNT_W-1:0] WINDOW_SPAN = WINDOW;

  typedef logic signed [SAMPLE_W-1:0] sample_t;
  typedef logic signed [COEF_W-1:0] coef_t;
  typedef logic signed [Y6_W-1:0] y6_t;
  typedef logic [WORD_W-1:0] word_t;
  typedef logic [SYMLEN_W-1:0] count_t;

  // ==========================================================================
  // Per-context tables in flops
  // ==========================================================================

  logic     [ CONTEXTS-1:0] active;
  logic     [ CONTEXTS-1:0] killed;
  logic     [ CONTEXTS-1:0] busy;
  logic     [ CONTEXTS-1:0] fresh;
  logic     [ CONTEXTS-1:0] gain_ready;
  logic     [ CONTEXTS-1:0] region_valid;
  logic     [ CONTEXTS-1:0] need_fetch;
  logic     [ CONTEXTS-1:0] primed;
  rbd_tag_t                 ctx_tag            [CONTEXTS];
  logic     [CARRIER_W-1:0] ctx_carrier        [CONTEXTS];
  count_t                   ctx_length         [CONTEXTS];
  logic     [ SCOUNT_W-1:0] ctx_start          [CONTEXTS];
  logic     [   FRAC_W-1:0] ctx_frac           [CONTEXTS];
  logic     [SREGION_W-1:0] ctx_region         [CONTEXTS];
  logic     [         15:0] ctx_gain           [CONTEXTS];
  logic     [          4:0] ctx_shift          [CONTEXTS];
  count_t                   ctx_produced       [CONTEXTS];
  count_t                   ctx_freed          [CONTEXTS];
  word_t                    ctx_next_word      [CONTEXTS];

  // ==========================================================================
  // Gain from the expected amplitude
  // ==========================================================================

  logic                     est_fire;
  logic     [ CTX_BITS-1:0] est_ctx;
  logic                     gain_queue_ready;
  logic                     gain_out_valid;
  logic     [ CTX_BITS-1:0] gain_ctx;
  logic                     recip_out_valid;
  logic     [         15:0] recip_mantissa;
  logic     [          3:0] recip_shift;
  logic     [          3:0] unused_gain_level;
  logic                     region_queue_ready;

  assign est_ready = gain_queue_ready && region_queue_ready;
  assign est_fire  = est_valid && est_ready;
  assign est_ctx   = est.tag.ctx;

  rbd_reciprocal #(
      .WIDTH(AMP_W)
  ) u_reciprocal (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (est_fire),
      .in_value    (est.desc.amplitude),
      .out_valid   (recip_out_valid),
      .out_mantissa(recip_mantissa),
      .out_shift   (recip_shift)
  );

  rbd_fifo #(
      .T    (logic [CTX_BITS-1:0]),
      .DEPTH(GAIN_DEPTH)
  ) u_gain_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (est_fire),
      .in_ready (gain_queue_ready),
      .in_data  (est_ctx),
      .out_valid(gain_out_valid),
      .out_ready(recip_out_valid),
      .out_data (gain_ctx),
      .level    (unused_gain_level)
  );

  // Region requested with the estimate, just ahead of the first symbol
  rbd_region_req_t       region_in;
  logic            [2:0] unused_region_level;

  assign region_in = '{tag: est.tag, pool: POOL_SYMBOL};

  rbd_fifo #(
      .T    (rbd_region_req_t),
      .DEPTH(4)
  ) u_region_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (est_fire),
      .in_ready (region_queue_ready),
      .in_data  (region_in),
      .out_valid(region_req_valid),
      .out_ready(region_req_ready),
      .out_data (region_req),
      .level    (unused_region_level)
  );

  // ==========================================================================
  // Job issue
  // ==========================================================================

  logic [           CONTEXTS-1:0] request;
  logic [           CONTEXTS-1:0] unused_grant;
  logic [           CTX_BITS-1:0] issue_ctx;
  logic                           issue_valid;
  logic                           issue_fetch;
  logic [$clog2(OUT_DEPTH+1)-1:0] out_reserved;
  logic                           credit_ok;
  logic                           out_pop;

  assign credit_ok = out_reserved < OUT_LIMIT;

  // A word may be read once the ring holds all four of its samples
  for (genvar c = 0; c < CONTEXTS; c++) begin : g_request
    logic                word_ready;
    logic                room;
    logic [SCOUNT_W-1:0] word_end;
    logic [SCOUNT_W-1:0] margin;

    assign word_end = {ctx_next_word[c], 2'b00} + WORD_SAMPLES;
    assign margin = sample_count[ctx_carrier[c]] - word_end;
    assign word_ready = !margin[SCOUNT_W-1] && tim_ring_req_ready;
    assign room       = region_valid[c] && credit_ok &&
        ctx_produced[c] - ctx_freed[c] < count_t'(REGION_SYMBOLS);
    assign request[c] = active[c] && !busy[c] && gain_ready[c] &&
        (!need_fetch[c] || word_ready) && (!primed[c] || room);
  end

  rbd_rr_arbiter #(
      .N(CONTEXTS)
  ) u_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (request),
      .advance    (issue_valid),
      .grant      (unused_grant),
      .grant_index(issue_ctx)
  );

  assign issue_valid          = |request;
  assign issue_fetch          = need_fetch[issue_ctx];

  assign tim_ring_req_valid   = issue_valid && issue_fetch;
  assign tim_ring_req.tag     = ctx_tag[issue_ctx];
  assign tim_ring_req.carrier = ctx_carrier[issue_ctx];
  assign tim_ring_req.word    = ctx_next_word[issue_ctx];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_reserved <= '0;
    end else begin
      out_reserved <= out_reserved + ($clog2(OUT_DEPTH + 1))'(issue_valid && primed[issue_ctx]) -
          ($clog2(OUT_DEPTH + 1))'(out_pop);
    end
  end

  // ==========================================================================
  // Per-context state in RAM
  // ==========================================================================

  // The sample window is rewritten when its word arrives; the loop state
  // when the symbol's timing error is known
  typedef struct packed {
    word_t                       first_word;
    logic [1:0]                  loaded;
    logic [1:0][RING_WORD_W-1:0] words;
  } window_t;

  typedef struct packed {
    logic [SCOUNT_W-1:0]      position;
    logic [POS_FRAC-1:0]      fraction;
    logic signed [LOOP_W-1:0] integrator;
    sample_t                  prev_i;
    sample_t                  prev_q;
    count_t                   count;
  } loop_t;

  localparam int WINDOW_W = $bits(window_t);
  localparam int LOOP_STATE_W = $bits(loop_t);

  logic                        s_valid;
  logic     [    CTX_BITS-1:0] s_ctx;
  rbd_tag_t                    s_tag;
  logic                        s_fetch;
  logic                        s_fresh;
  logic     [    WINDOW_W-1:0] window_rd_data;
  logic     [LOOP_STATE_W-1:0] loop_rd_data;
  window_t                     s_window;
  loop_t                       s_loop;

  logic                        f_window_write;
  logic     [    CTX_BITS-1:0] f_ctx;
  window_t                     f_window;
  logic                        g_write;
  logic     [    CTX_BITS-1:0] g_ctx;
  loop_t                       g_loop;

  rbd_ram_2p #(
      .WIDTH(WINDOW_W),
      .DEPTH(CONTEXTS)
  ) u_window (
      .clk    (clk),
      .wr_en  (f_window_write),
      .wr_addr(f_ctx),
      .wr_data(f_window),
      .rd_en  (issue_valid),
      .rd_addr(issue_ctx),
      .rd_data(window_rd_data)
  );

  rbd_ram_2p #(
      .WIDTH(LOOP_STATE_W),
      .DEPTH(CONTEXTS)
  ) u_loop (
      .clk    (clk),
      .wr_en  (g_write),
      .wr_addr(g_ctx),
      .wr_data(g_loop),
      .rd_en  (issue_valid),
      .rd_addr(issue_ctx),
      .rd_data(loop_rd_data)
  );

  // ==========================================================================
  // Stage S: state read
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) s_valid <= 1'b0;
    else s_valid <= issue_valid;
  end

  always_ff @(posedge clk) begin
    s_ctx   <= issue_ctx;
    s_tag   <= ctx_tag[issue_ctx];
    s_fetch <= issue_fetch;
    s_fresh <= fresh[issue_ctx];
  end

  // A fresh context starts at the estimated preamble start
  always_comb begin
    s_window = window_t'(window_rd_data);
    s_loop   = loop_t'(loop_rd_data);
    if (s_fresh) begin
      s_window            = '0;
      s_window.first_word = word_t'((ctx_start[s_ctx] - BASE_BACK) >> 2);
      s_loop              = '0;
      s_loop.position     = ctx_start[s_ctx];
      s_loop.fraction     = {ctx_frac[s_ctx], (POS_FRAC - FRAC_W)'(0)};
    end
  end

  // ==========================================================================
  // Stage F0: ring word, window and Farrow coefficients
  // ==========================================================================

  typedef struct packed {
    logic [CTX_BITS-1:0] ctx;
    rbd_tag_t            tag;
    logic                symbol;
    loop_t               loop;
  } side_t;

  logic             f_valid;
  side_t            f_side;
  logic             f_fetch;
  window_t          f_base;
  logic             f_status_error;
  rbd_ring_status_e f_status;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) f_valid <= 1'b0;
    else f_valid <= s_valid;
  end

  always_ff @(posedge clk) begin
    f_side.ctx    <= s_ctx;
    f_side.tag    <= s_tag;
    f_side.symbol <= s_window.loaded == 2'd2;
    f_side.loop   <= s_loop;
    f_fetch       <= s_fetch;
    f_base        <= s_window;
  end

  // The response arrives two clocks after the request, in this stage
  always_comb begin
    f_window       = f_base;
    f_status       = tim_ring_rsp.status;
    f_status_error = f_fetch && tim_ring_rsp.status != RING_OK;
    if (f_fetch) begin
      case (f_base.loaded)
        2'd0: begin
          f_window.words[0] = tim_ring_rsp.data;
          f_window.loaded   = 2'd1;
        end
        2'd1: begin
          f_window.words[1] = tim_ring_rsp.data;
          f_window.loaded   = 2'd2;
        end
        default: begin
          f_window.words[0]   = f_base.words[1];
          f_window.words[1]   = tim_ring_rsp.data;
          f_window.first_word = f_base.first_word + 1'b1;
        end
      endcase
    end
  end

  assign f_ctx          = f_side.ctx;
  assign f_window_write = f_valid && f_fetch && !f_status_error;

  // Five samples m-2 .. m+2 around the on-time base sample m
  sample_t f_tap_i[TAPS];
  sample_t f_tap_q[TAPS];

  always_comb begin
    logic [2:0] first;
    first = 3'(f_side.loop.position - {f_window.first_word, 2'b00} - BASE_BACK);
    for (int k = 0; k < TAPS; k++) begin
      logic [     2:0] index;
      logic [IQ_W-1:0] iq;
      index      = first + 3'(unsigned'(k));
      iq         = f_window.words[index[2]][IQ_W*int'(index[1:0])+:IQ_W];
      f_tap_i[k] = sample_t'(iq[SAMPLE_W-1:0]);
      f_tap_q[k] = sample_t'(iq[IQ_W-1:SAMPLE_W]);
    end
  end

  // Cubic Lagrange in Farrow form, all coefficients times six
  typedef struct packed {
    coef_t c0;
    coef_t c1;
    coef_t c2;
    coef_t c3;
  } farrow_t;

  function automatic farrow_t farrow(sample_t early, sample_t base, sample_t next, sample_t late);
    farrow_t f;
    coef_t   b;
    coef_t   x0;
    coef_t   x1;
    coef_t   x2;
    b    = coef_t'(early);
    x0   = coef_t'(base);
    x1   = coef_t'(next);
    x2   = coef_t'(late);
    f.c0 = 6 * x0;
    f.c1 = -2 * b - 3 * x0 + 6 * x1 - x2;
    f.c2 = 3 * b - 6 * x0 + 3 * x1;
    f.c3 = -b + 3 * x0 - 3 * x1 + x2;
    return f;
  endfunction

  // ==========================================================================
  // Stages F1 to F3: Horner steps in the fraction
  // ==========================================================================

  localparam int CHAINS = 4;  // on-time I and Q, mid-point I and Q

  logic                 h_valid[3];
  side_t                h_side [3];
  farrow_t              h_coef [3] [CHAINS];
  y6_t                  h_acc  [3] [CHAINS];
  logic signed [MU_W:0] h_mu   [3];

  function automatic y6_t horner(y6_t acc, logic signed [MU_W:0] mu, coef_t add);
    logic signed [Y6_W+MU_W:0] product;
    product = (Y6_W + MU_W + 1)'(acc) * (Y6_W + MU_W + 1)'(mu);
    return y6_t'(product >>> MU_W) + y6_t'(add);
  endfunction

  farrow_t f_coef[CHAINS];

  assign f_coef[0] = farrow(f_tap_i[1], f_tap_i[2], f_tap_i[3], f_tap_i[4]);
  assign f_coef[1] = farrow(f_tap_q[1], f_tap_q[2], f_tap_q[3], f_tap_q[4]);
  assign f_coef[2] = farrow(f_tap_i[0], f_tap_i[1], f_tap_i[2], f_tap_i[3]);
  assign f_coef[3] = farrow(f_tap_q[0], f_tap_q[1], f_tap_q[2], f_tap_q[3]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int n = 0; n < 3; n++) h_valid[n] <= 1'b0;
    end else begin
      h_valid[0] <= f_valid && !f_status_error;
      h_valid[1] <= h_valid[0];
      h_valid[2] <= h_valid[1];
    end
  end

  always_ff @(posedge clk) begin
    h_side[0] <= f_side;
    h_mu[0]   <= $signed({1'b0, f_side.loop.fraction[POS_FRAC-1-:MU_W]});
    h_coef[0] <= f_coef;
    for (int k = 0; k < CHAINS; k++) h_acc[0][k] <= y6_t'(f_coef[k].c3);
    for (int n = 1; n < 3; n++) begin
      h_side[n] <= h_side[n-1];
      h_mu[n]   <= h_mu[n-1];
      h_coef[n] <= h_coef[n-1];
    end
    for (int k = 0; k < CHAINS; k++) begin
      h_acc[1][k] <= horner(h_acc[0][k], h_mu[0], h_coef[0][k].c2);
      h_acc[2][k] <= horner(h_acc[1][k], h_mu[1], h_coef[1][k].c1);
    end
  end

  // ==========================================================================
  // Stage G0: last Horner step and gain
  // ==========================================================================

  logic  y_valid;
  side_t y_side;
  y6_t   y_six   [CHAINS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) y_valid <= 1'b0;
    else y_valid <= h_valid[2];
  end

  always_ff @(posedge clk) begin
    y_side <= h_side[2];
    for (int k = 0; k < CHAINS; k++) y_six[k] <= horner(h_acc[2][k], h_mu[2], h_coef[2][k].c0);
  end

  function automatic sample_t scale(y6_t value, logic [15:0] gain, logic [4:0] shift);
    logic signed [Y6_W+16:0] product;
    logic signed [Y6_W+16:0] rounded;
    localparam logic signed [Y6_W+16:0] ONE = 1;
    localparam logic signed [Y6_W+16:0] TOP = (Y6_W + 17)'(2 ** (SAMPLE_W - 1) - 1);
    product = (Y6_W + 17)'(value) * (Y6_W + 17)'($signed({1'b0, gain}));
    rounded = ((product >>> (shift - 5'd1)) + ONE) >>> 1;
    if (rounded > TOP) return sample_t'(TOP);
    if (rounded < -TOP) return sample_t'(-TOP);
    return sample_t'(rounded);
  endfunction

  logic    z_valid;
  side_t   z_side;
  sample_t z_on_i;
  sample_t z_on_q;
  sample_t z_mid_i;
  sample_t z_mid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) z_valid <= 1'b0;
    else z_valid <= y_valid;
  end

  always_ff @(posedge clk) begin
    logic [15:0] gain;
    logic [ 4:0] shift;
    gain  = ctx_gain[y_side.ctx];
    shift = ctx_shift[y_side.ctx];
    z_side  <= y_side;
    z_on_i  <= scale(y_six[0], gain, shift);
    z_on_q  <= scale(y_six[1], gain, shift);
    z_mid_i <= scale(y_six[2], gain, shift);
    z_mid_q <= scale(y_six[3], gain, shift);
  end

  // Symbols to the buffer region
  rbd_symbuf_wr_t                           out_in;
  rbd_symbuf_wr_t                           out_data;
  logic                                     out_in_ready;
  logic                                     out_valid_raw;
  logic                                     out_live;
  logic           [$clog2(OUT_DEPTH+1)-1:0] unused_out_level;

  always_comb begin
    out_in        = '0;
    out_in.tag    = z_side.tag;
    out_in.region = ctx_region[z_side.ctx];
    out_in.index  = z_side.loop.count;
    out_in.data   = {z_on_q, z_on_i};
  end

  rbd_fifo #(
      .T    (rbd_symbuf_wr_t),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (z_valid && z_side.symbol),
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
  assign symbuf_wr_valid = out_valid_raw && out_live;
  assign symbuf_wr = out_data;
  assign out_pop = out_valid_raw && (symbuf_wr_ready || !out_live);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sym_written_valid <= 1'b0;
    else sym_written_valid <= symbuf_wr_valid && symbuf_wr_ready;
  end

  always_ff @(posedge clk) begin
    sym_written.tag   <= out_data.tag;
    sym_written.count <= out_data.index + 1'b1;
  end

  // ==========================================================================
  // Stage G1: Gardner timing error
  // ==========================================================================

  logic                      e_valid;
  side_t                     e_side;
  logic signed [ERROR_W-1:0] e_error;
  sample_t                   e_on_i;
  sample_t                   e_on_q;

  // Positive when the strobes are late: Re{conj(mid) (y(k) - y(k-1))}
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) e_valid <= 1'b0;
    else e_valid <= z_valid;
  end

  always_ff @(posedge clk) begin
    logic signed [SAMPLE_W:0] step_i;
    logic signed [SAMPLE_W:0] step_q;
    step_i = (SAMPLE_W + 1)'(z_on_i) - (SAMPLE_W + 1)'(z_side.loop.prev_i);
    step_q = (SAMPLE_W + 1)'(z_on_q) - (SAMPLE_W + 1)'(z_side.loop.prev_q);
    e_side <= z_side;
    e_on_i <= z_on_i;
    e_on_q <= z_on_q;
    if (z_side.symbol && z_side.loop.count != '0) begin
      e_error <= (ERROR_W'(step_i * (SAMPLE_W + 1)'(z_mid_i)) +
          ERROR_W'(step_q * (SAMPLE_W + 1)'(z_mid_q))) >>> ERROR_SHIFT;
    end else begin
      e_error <= '0;
    end
  end

  // ==========================================================================
  // Stage G2: loop filter and next strobe
  // ==========================================================================

  logic signed [           LOOP_W-1:0] loop_proportional;
  logic signed [           LOOP_W-1:0] loop_integral;
  logic signed [           LOOP_W-1:0] loop_step;
  logic        [SCOUNT_W+POS_FRAC-1:0] strobe;
  logic        [SCOUNT_W+POS_FRAC-1:0] strobe_next;

  // The largest shift turns its path off, which leaves the strobes on the
  // feedforward estimate
  assign loop_proportional = ctrl.loop_kp_shift == SHIFT_OFF ? LOOP_ZERO :
      LOOP_W'(e_error >>> ctrl.loop_kp_shift);
  assign loop_integral     = ctrl.loop_ki_shift == SHIFT_OFF ? e_side.loop.integrator :
      e_side.loop.integrator + LOOP_W'(e_error >>> ctrl.loop_ki_shift);

  always_comb begin
    logic signed [LOOP_W-1:0] raw;
    raw = loop_proportional + loop_integral;
    if (raw > STEP_LIMIT) loop_step = STEP_LIMIT;
    else if (raw < -STEP_LIMIT) loop_step = -STEP_LIMIT;
    else loop_step = raw;
  end

  assign strobe = {e_side.loop.position, e_side.loop.fraction};
  assign strobe_next = strobe + (SCOUNT_W + POS_FRAC)'(SYMBOL_STEP) -
      unsigned'((SCOUNT_W + POS_FRAC)'(loop_step));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) g_write <= 1'b0;
    else g_write <= e_valid && active[e_side.ctx] && ctx_tag[e_side.ctx] == e_side.tag;
  end

  always_ff @(posedge clk) begin
    g_ctx  <= e_side.ctx;
    g_loop <= e_side.loop;
    if (e_side.symbol) begin
      {g_loop.position, g_loop.fraction} <= strobe_next;
      g_loop.integrator                  <= loop_integral;
      g_loop.prev_i                      <= e_on_i;
      g_loop.prev_q                      <= e_on_q;
      g_loop.count                       <= e_side.loop.count + 1'b1;
    end
  end

  // ==========================================================================
  // Context bookkeeping
  // ==========================================================================

  // Next fetch: fill the window, or slide it when m + 2 leaves it
  function automatic logic fetch_needed(logic [1:0] loaded, word_t first_word,
                                        logic [SCOUNT_W-1:0] position);
    logic [SCOUNT_W-1:0] reach;
    if (loaded != 2'd2) return 1'b1;
    reach = position + BASE_BACK - {first_word, 2'b00};
    return reach >= WINDOW_SPAN;
  endfunction

  // The window word of a context is also kept beside the flags, so the next
  // fetch can be chosen when the loop state is written
  word_t       ctx_first_word[CONTEXTS];
  logic  [1:0] ctx_loaded    [CONTEXTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active       <= '0;
      killed       <= '0;
      busy         <= '0;
      fresh        <= '0;
      gain_ready   <= '0;
      region_valid <= '0;
      need_fetch   <= '0;
      primed       <= '0;
    end else begin
      if (issue_valid) begin
        busy[issue_ctx]  <= 1'b1;
        fresh[issue_ctx] <= 1'b0;
      end
      if (g_write) begin
        busy[g_ctx] <= 1'b0;
        primed[g_ctx] <= ctx_loaded[g_ctx] == 2'd2;
        need_fetch[g_ctx] <= fetch_needed(
            ctx_loaded[g_ctx], ctx_first_word[g_ctx], g_loop.position
        );
        if (g_loop.count == ctx_length[g_ctx]) active[g_ctx] <= 1'b0;
      end

      // A ring error ends the context; its job still clears busy
      if (e_valid && !(active[e_side.ctx] && ctx_tag[e_side.ctx] == e_side.tag))
        busy[e_side.ctx] <= 1'b0;
      if (f_valid && f_status_error) begin
        active[f_side.ctx] <= 1'b0;
        busy[f_side.ctx]   <= 1'b0;
      end

      if (recip_out_valid) gain_ready[gain_ctx] <= 1'b1;

      if (region_grant_valid && region_grant.pool == POOL_SYMBOL &&
          ctx_tag[region_grant.tag.ctx] == region_grant.tag) begin
        region_valid[region_grant.tag.ctx] <= 1'b1;
      end

      if (est_fire) begin
        active[est_ctx]       <= 1'b1;
        killed[est_ctx]       <= 1'b0;
        fresh[est_ctx]        <= 1'b1;
        gain_ready[est_ctx]   <= 1'b0;
        region_valid[est_ctx] <= 1'b0;
        need_fetch[est_ctx]   <= 1'b1;
        primed[est_ctx]       <= 1'b0;
      end

      if (kill_valid && ctx_tag[kill.tag.ctx] == kill.tag) begin
        active[kill.tag.ctx] <= 1'b0;
        killed[kill.tag.ctx] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (est_fire) begin
      ctx_tag[est_ctx]        <= est.tag;
      ctx_carrier[est_ctx]    <= est.desc.carrier;
      ctx_length[est_ctx]     <= est.desc.burst_len;
      ctx_start[est_ctx]      <= est.start_sample;
      ctx_frac[est_ctx]       <= est.start_frac;
      ctx_produced[est_ctx]   <= '0;
      ctx_freed[est_ctx]      <= '0;
      ctx_next_word[est_ctx]  <= word_t'((est.start_sample - BASE_BACK) >> 2);
      ctx_first_word[est_ctx] <= word_t'((est.start_sample - BASE_BACK) >> 2);
      ctx_loaded[est_ctx]     <= '0;
    end

    // Gain 512 * 16 / (6 * amplitude) as a mantissa and a right shift
    if (recip_out_valid) begin
      ctx_gain[gain_ctx]  <= 16'((32'(recip_mantissa) * 32'(SIXTH_Q16)) >> 14);
      ctx_shift[gain_ctx] <= 5'(recip_shift) + 5'd4;
    end

    if (region_grant_valid && region_grant.pool == POOL_SYMBOL) begin
      ctx_region[region_grant.tag.ctx] <= region_grant.region;
    end

    if (sym_freed_valid && ctx_tag[sym_freed.tag.ctx] == sym_freed.tag) begin
      ctx_freed[sym_freed.tag.ctx] <= sym_freed.count;
    end

    if (issue_valid && primed[issue_ctx]) ctx_produced[issue_ctx] <= ctx_produced[issue_ctx] + 1'b1;

    if (f_window_write) begin
      ctx_first_word[f_ctx] <= f_window.first_word;
      ctx_loaded[f_ctx]     <= f_window.loaded;
    end

    if (g_write) begin
      ctx_next_word[g_ctx] <= ctx_loaded[g_ctx] == 2'd2 ? ctx_first_word[g_ctx] + word_t'(2) :
          ctx_first_word[g_ctx] + word_t'(ctx_loaded[g_ctx]);
    end
  end

  // ==========================================================================
  // Ring errors end the burst
  // ==========================================================================

  // Fields the engine does not use; the ring response comes in request order
  logic unused_inputs;
  assign unused_inputs = ^{ctrl, est, tim_ring_rsp.tag};

  rbd_claim_t       claim_in;
  logic             claim_in_ready;
  logic       [2:0] unused_claim_level;

  always_comb begin
    claim_in         = '0;
    claim_in.tag     = f_side.tag;
    claim_in.outcome = f_status == RING_OVERRUN ? OUT_LATE : OUT_MEM_ERROR;
    claim_in.reason  = f_status == RING_OVERRUN ? RSN_RING_OVERRUN : RSN_RING_ECC;
  end

  rbd_fifo #(
      .T    (rbd_claim_t),
      .DEPTH(CLAIM_DEPTH)
  ) u_claims (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (f_valid && f_status_error && claim_in_ready),
      .in_ready (claim_in_ready),
      .in_data  (claim_in),
      .out_valid(claim_valid),
      .out_ready(claim_ready),
      .out_data (claim),
      .level    (unused_claim_level)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_response_in_step :
  assert property (@(posedge clk) disable iff (!rst_n) f_valid && f_fetch |-> tim_ring_rsp_valid);
  a_output_credit :
  assert property (@(posedge clk) disable iff (!rst_n) z_valid && z_side.symbol |-> out_in_ready);
  a_request_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) tim_ring_req_valid |-> tim_ring_req_ready);
  a_gain_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) recip_out_valid |-> gain_out_valid);
`endif

endmodule
