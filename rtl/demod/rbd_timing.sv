module rbd_timing
  import rbd_pkg::*;
  import rbd_timing_pkg::*;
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
  localparam int OUT_DEPTH = 8;
  localparam int CLAIM_DEPTH = 4;
  localparam int GAIN_DEPTH = 8;
  localparam int WINDOW = 2 * RING_WORD_SAMPLES;

  // 2^16 / 6 for the Farrow scale of six
  localparam logic [15:0] SIXTH_Q16 = 16'd10923;
  localparam logic [$clog2(OUT_DEPTH+1)-1:0] OUT_LIMIT = ($clog2(OUT_DEPTH + 1))'(OUT_DEPTH);

  localparam logic [SCOUNT_W-1:0] WORD_SAMPLES = RING_WORD_SAMPLES;
  localparam logic [SCOUNT_W-1:0] WINDOW_SPAN = WINDOW;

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
  logic     [          2:0] ctx_next_fill      [CONTEXTS];
  logic     [          3:0] ctx_kp_shift       [CONTEXTS];
  logic     [          3:0] ctx_ki_shift       [CONTEXTS];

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
  logic [           CONTEXTS-1:0] room_ready;
  logic [           CONTEXTS-1:0] word_ready;
  logic [           CONTEXTS-1:0] issue_grant;
  logic [           CONTEXTS-1:0] issue_take;
  logic [           CTX_BITS-1:0] issue_ctx;
  logic                           issue_valid;
  logic                           issue_fetch;
  logic [$clog2(OUT_DEPTH+1)-1:0] out_reserved;
  logic                           credit_ok;
  logic                           out_pop;


  for (genvar c = 0; c < CONTEXTS; c++) begin : g_request
    assign request[c] = active[c] && !busy[c] && gain_ready[c] &&
        (!need_fetch[c] || word_ready[c]) && (!primed[c] || (room_ready[c] && credit_ok));
  end

  // Region room is registered to keep the count compare off the arbiter. The
  // produced count moves only when its context issues, which keeps the
  // context busy for several clocks, so the flag is current whenever it is
  // read. A grant or freed count seen a clock late only delays an issue.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      room_ready <= '0;
    end else begin
      for (int c = 0; c < CONTEXTS; c++) begin
        room_ready[c] <= region_valid[c] &&
            ctx_produced[c] - ctx_freed[c] < count_t'(REGION_SYMBOLS);
      end
    end
  end

  rbd_rr_arbiter #(
      .N(CONTEXTS)
  ) u_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (request),
      .advance    (issue_valid),
      .grant      (issue_grant),
      .grant_index(issue_ctx)
  );

  // The ring's ready only holds back a chosen job that fetches, so it stays
  // off the arbiter and the request fields. Nothing issues in that clock, and
  // the ring gives the engine the next turn.
  assign issue_fetch          = (issue_grant & need_fetch) != '0;
  assign issue_valid          = request != '0 && (!issue_fetch || tim_ring_req_ready);
  assign issue_take           = issue_valid ? issue_grant : '0;

  assign tim_ring_req_valid   = request != '0 && issue_fetch;

  // The request fields are selected by the one-hot grant, which skips the
  // index encoder on the way to the port
  always_comb begin
    tim_ring_req = '0;
    for (int c = 0; c < CONTEXTS; c++) begin
      if (issue_grant[c]) begin
        tim_ring_req.tag     = tim_ring_req.tag | ctx_tag[c];
        tim_ring_req.carrier = tim_ring_req.carrier | ctx_carrier[c];
        tim_ring_req.word    = tim_ring_req.word | ctx_next_word[c];
      end
    end
  end

  // Both next reservation counts and their credit flags are formed ahead of
  // the issue, which then only selects one, so the credit compare stays off
  // the arbiter
  logic [$clog2(OUT_DEPTH+1)-1:0] reserved_held;
  logic [$clog2(OUT_DEPTH+1)-1:0] reserved_taken;
  logic                           issue_primed;

  assign reserved_held  = out_reserved - ($clog2(OUT_DEPTH + 1))'(out_pop);
  assign reserved_taken = reserved_held + 1'b1;
  assign issue_primed   = (issue_take & primed) != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_reserved <= '0;
      credit_ok    <= 1'b1;
    end else begin
      out_reserved <= issue_primed ? reserved_taken : reserved_held;
      credit_ok    <= issue_primed ? reserved_taken < OUT_LIMIT : reserved_held < OUT_LIMIT;
    end
  end

  // ==========================================================================
  // Per-context state in RAM
  // ==========================================================================

  localparam int WINDOW_W = $bits(window_t);
  localparam int LOOP_STATE_W = $bits(loop_t);

  logic                        s_valid;
  logic     [    CTX_BITS-1:0] s_ctx;
  rbd_tag_t                    s_tag;
  logic                        s_fetch;
  logic                        s_fresh;
  logic     [             3:0] s_kp_shift;
  logic     [             3:0] s_ki_shift;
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
  loop_t                       g_state;

  // The square of the next fraction is formed on the way into the RAM, which
  // keeps it out of the clock that forms the cube
  always_comb begin
    g_state        = g_loop;
    g_state.square = fraction_square(g_loop.fraction[POS_FRAC-1-:MU_W]);
  end

  rbd_ram_2p #(
      .WIDTH(WINDOW_W),
      .DEPTH(CONTEXTS)
  ) u_window (
      .clk    (clk),
      .rst_n  (rst_n),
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
      .rst_n  (rst_n),
      .wr_en  (g_write),
      .wr_addr(g_ctx),
      .wr_data(g_state),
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
    s_kp_shift <= ctx_kp_shift[issue_ctx];
    s_ki_shift <= ctx_ki_shift[issue_ctx];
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
      s_loop.square       = fraction_square(s_loop.fraction[POS_FRAC-1-:MU_W]);
    end
  end

  // ==========================================================================
  // Stage F: ring word into the window
  // ==========================================================================

  logic                   f_valid;
  side_t                  f_side;
  logic                   f_fetch;
  window_t                f_base;
  logic                   f_status_error;
  rbd_ring_status_e       f_status;
  logic             [2:0] f_first;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) f_valid <= 1'b0;
    else f_valid <= s_valid;
  end

  always_ff @(posedge clk) begin
    f_side.tag    <= s_tag;
    f_side.symbol <= s_window.loaded == 2'd2;
    f_side.kp_shift <= s_kp_shift;
    f_side.ki_shift <= s_ki_shift;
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

  assign f_ctx          = f_side.tag.ctx;
  assign f_window_write = f_valid && f_fetch && !f_status_error;
  assign f_first        = 3'(f_side.loop.position - {f_window.first_word, 2'b00} - BASE_BACK);

  // ==========================================================================
  // Farrow interpolator
  // ==========================================================================

  logic  y_valid;
  side_t y_side;
  y6_t   y_six   [CHAINS];

  rbd_timing_farrow #(
      .side_t(side_t)
  ) u_farrow (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (f_valid && !f_status_error),
      .in_side  (f_side),
      .in_words (f_window.words),
      .in_first (f_first),
      .in_mu    (f_side.loop.fraction[POS_FRAC-1-:MU_W]),
      .in_square(f_side.loop.square),
      .out_valid(y_valid),
      .out_side (y_side),
      .out_six  (y_six)
  );

  // ==========================================================================
  // Stage Z: gain
  // ==========================================================================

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

  logic    [15:0] p_gain;
  logic    [ 4:0] p_shift;
  logic    [15:0] y_gain;
  logic    [ 4:0] y_shift;
  logic           z_valid;
  side_t          z_side;
  sample_t        z_on_i;
  sample_t        z_on_q;
  sample_t        z_mid_i;
  sample_t        z_mid_q;

  // The gain is read as the job enters the two Farrow stages and travels with
  // it, which keeps the context lookup off the multiplier. A context's gain is
  // written before its first job can issue.
  always_ff @(posedge clk) begin
    p_gain  <= ctx_gain[f_side.tag.ctx];
    p_shift <= ctx_shift[f_side.tag.ctx];
    y_gain  <= p_gain;
    y_shift <= p_shift;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) z_valid <= 1'b0;
    else z_valid <= y_valid;
  end

  always_ff @(posedge clk) begin
    z_side  <= y_side;
    z_on_i  <= scale(y_six[0], y_gain, y_shift);
    z_on_q  <= scale(y_six[1], y_gain, y_shift);
    z_mid_i <= scale(y_six[2], y_gain, y_shift);
    z_mid_q <= scale(y_six[3], y_gain, y_shift);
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
    out_in.region = ctx_region[z_side.tag.ctx];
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
  // Timing loop and state write-back
  // ==========================================================================

  logic     e_valid;
  rbd_tag_t e_tag;
  loop_t    e_loop;

  rbd_timing_loop #(
      .side_t(side_t)
  ) u_loop_filter (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (z_valid),
      .in_side  (z_side),
      .in_on_i  (z_on_i),
      .in_on_q  (z_on_q),
      .in_mid_i (z_mid_i),
      .in_mid_q (z_mid_q),
      .out_valid(e_valid),
      .out_tag  (e_tag),
      .out_loop (e_loop)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) g_write <= 1'b0;
    else g_write <= e_valid && active[e_tag.ctx] && ctx_tag[e_tag.ctx] == e_tag;
  end

  always_ff @(posedge clk) begin
    g_ctx  <= e_tag.ctx;
    g_loop <= e_loop;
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

  // Samples of the next word that the rest of the burst reads. The strobe
  // moves at most 2.5 samples a symbol, so the last tap of the remaining
  // symbols lies below the next base sample plus three per symbol.
  function automatic logic [2:0] next_fill(logic [SCOUNT_W-1:0] position, count_t remaining,
                                           word_t word);
    logic [SCOUNT_W-1:0] reach;
    reach = position + SCOUNT_W'({remaining, 1'b0}) + SCOUNT_W'(remaining) - {word, 2'b00};
    if (reach[SCOUNT_W-1] || reach == '0) return 3'd1;
    if (reach >= WORD_SAMPLES) return 3'(RING_WORD_SAMPLES);
    return 3'(reach);
  endfunction

  // The window word of a context is also kept beside the flags, so the next
  // fetch can be chosen when the loop state is written
  word_t       ctx_first_word[CONTEXTS];
  logic  [1:0] ctx_loaded    [CONTEXTS];

  word_t       next_word;

  assign next_word = ctx_loaded[g_ctx] == 2'd2 ? ctx_first_word[g_ctx] + word_t'(2) :
      ctx_first_word[g_ctx] + word_t'(ctx_loaded[g_ctx]);

  // A word may be read once the ring holds the samples the burst will take
  // from it, which is all four except near the burst end
  function automatic logic word_in_ring(word_t word, logic [2:0] fill,
                                        logic [SCOUNT_W-1:0] count);
    logic [SCOUNT_W-1:0] margin;
    margin = count - ({word, 2'b00} + SCOUNT_W'(fill));
    return !margin[SCOUNT_W-1];
  endfunction

  // Word readiness is registered to keep the sample count compare off the
  // arbiter. The write-back forms the flag from the new word, so it is
  // current when the context is free again. It assumes a full word there,
  // because the fill comes too late in that clock, so near the burst end a
  // fetch can wait one clock longer. A new burst waits for its gain.
  logic [2:0] next_word_fill;

  assign next_word_fill = next_fill(g_loop.position, ctx_length[g_ctx] - g_loop.count, next_word);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_ready <= '0;
    end else begin
      for (int c = 0; c < CONTEXTS; c++) begin
        if (g_write && g_ctx == CTX_BITS'(unsigned'(c))) begin
          word_ready[c] <= word_in_ring(
              next_word, 3'(RING_WORD_SAMPLES), sample_count[ctx_carrier[c]]
          );
        end else begin
          word_ready[c] <= word_in_ring(
              ctx_next_word[c], ctx_next_fill[c], sample_count[ctx_carrier[c]]
          );
        end
      end
    end
  end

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
      busy  <= busy | issue_take;
      fresh <= fresh & ~issue_take;
      if (g_write) begin
        busy[g_ctx] <= 1'b0;
        primed[g_ctx] <= ctx_loaded[g_ctx] == 2'd2;
        need_fetch[g_ctx] <= fetch_needed(
            ctx_loaded[g_ctx], ctx_first_word[g_ctx], g_loop.position
        );
        if (g_loop.count == ctx_length[g_ctx]) active[g_ctx] <= 1'b0;
      end

      // A ring error ends the context; its job still clears busy
      if (e_valid && !(active[e_tag.ctx] && ctx_tag[e_tag.ctx] == e_tag)) busy[e_tag.ctx] <= 1'b0;
      if (f_valid && f_status_error) begin
        active[f_side.tag.ctx] <= 1'b0;
        busy[f_side.tag.ctx]   <= 1'b0;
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
      ctx_next_fill[est_ctx]  <= 3'(RING_WORD_SAMPLES);
      ctx_first_word[est_ctx] <= word_t'((est.start_sample - BASE_BACK) >> 2);
      ctx_loaded[est_ctx]     <= '0;
      ctx_kp_shift[est_ctx]   <= ctrl.loop_kp_shift;
      ctx_ki_shift[est_ctx]   <= ctrl.loop_ki_shift;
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

    for (int c = 0; c < CONTEXTS; c++) begin
      if (issue_take[c] && primed[c]) ctx_produced[c] <= ctx_produced[c] + 1'b1;
    end

    if (f_window_write) begin
      ctx_first_word[f_ctx] <= f_window.first_word;
      ctx_loaded[f_ctx]     <= f_window.loaded;
    end

    if (g_write) begin
      ctx_next_word[g_ctx] <= next_word;
      ctx_next_fill[g_ctx] <= next_word_fill;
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
  a_fetch_is_handshake :
  assert property (@(posedge clk) disable iff (!rst_n)
      (tim_ring_req_valid && tim_ring_req_ready) == (issue_valid && issue_fetch));
  a_credit_current :
  assert property (@(posedge clk) disable iff (!rst_n) credit_ok == (out_reserved < OUT_LIMIT));
  a_gain_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) recip_out_valid |-> gain_out_valid);
`endif

endmodule
