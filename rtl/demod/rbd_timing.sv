// ============================================================================
// rbd_timing.sv : timing engine, job issue and per-context state
// ============================================================================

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
  // Sizes
  // ==========================================================================

  localparam int CONTEXTS = int'(CFG.NUM_CONTEXTS);
  localparam int CTX_BITS = $clog2(CONTEXTS);
  localparam int REGION_SYMBOLS = int'(CFG.SYMBUF_SYMBOLS);
  localparam int REGION_DEPTH = 4;
  localparam int LOOP_STATE_W = $bits(loop_t);

  // ==========================================================================
  // Per-context tables in flops
  // ==========================================================================

  logic            [ CONTEXTS-1:0] active;
  logic            [ CONTEXTS-1:0] killed;
  logic            [ CONTEXTS-1:0] busy;
  logic            [ CONTEXTS-1:0] fresh;
  logic            [ CONTEXTS-1:0] region_valid;
  logic            [ CONTEXTS-1:0] room_ready;
  rbd_tag_t                        ctx_tag             [CONTEXTS];
  logic            [CARRIER_W-1:0] ctx_carrier         [CONTEXTS];
  count_t                          ctx_length          [CONTEXTS];
  logic            [ SCOUNT_W-1:0] ctx_start           [CONTEXTS];
  logic            [   FRAC_W-1:0] ctx_frac            [CONTEXTS];
  logic            [SREGION_W-1:0] ctx_region          [CONTEXTS];
  count_t                          ctx_issued          [CONTEXTS];
  count_t                          ctx_freed           [CONTEXTS];
  logic            [          3:0] ctx_kp_shift        [CONTEXTS];
  logic            [          3:0] ctx_ki_shift        [CONTEXTS];

  // ==========================================================================
  // Estimate acceptance
  // ==========================================================================

  logic                            est_fire;
  logic            [ CTX_BITS-1:0] est_ctx;
  logic                            gain_start_ready;
  logic                            region_queue_ready;
  rbd_region_req_t                 region_in;
  logic            [          2:0] unused_region_level;

  assign est_ready = gain_start_ready && region_queue_ready;
  assign est_fire  = est_valid && est_ready;
  assign est_ctx   = est.tag.ctx;
  assign region_in = '{tag: est.tag, pool: POOL_SYMBOL};

  // Region requested with the estimate, just ahead of the first symbol
  rbd_fifo #(
      .T    (rbd_region_req_t),
      .DEPTH(REGION_DEPTH)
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
  // Ring word prefetch
  // ==========================================================================

  logic                                             issue_valid;
  logic             [CTX_BITS-1:0]                  issue_ctx;
  logic             [CONTEXTS-1:0]                  words_near;
  logic             [CONTEXTS-1:0]                  words_far;
  logic             [   SLOTS-1:0][RING_WORD_W-1:0] store_words;
  logic                                             g_write;
  logic             [CTX_BITS-1:0]                  g_ctx;
  loop_t                                            g_loop;
  logic             [         1:0]                  g_previous;
  logic                                             g_advance;
  logic             [SCOUNT_W-1:0]                  g_reach;
  logic                                             a_valid;
  logic             [CTX_BITS-1:0]                  a_ctx;
  logic                                             a_advance;
  logic             [SCOUNT_W-1:0]                  a_reach;
  logic                                             error_valid;
  rbd_tag_t                                         error_tag;
  rbd_ring_status_e                                 error_status;

  rbd_timing_fetch #(
      .CFG(CFG)
  ) u_fetch (
      .clk               (clk),
      .rst_n             (rst_n),
      .active            (active),
      .ctx_tag           (ctx_tag),
      .ctx_carrier       (ctx_carrier),
      .sample_count      (sample_count),
      .start_valid       (est_fire),
      .start_ctx         (est_ctx),
      .start_position    (est.start_sample),
      .advance_valid     (a_valid),
      .advance_ctx       (a_ctx),
      .advance_word      (a_advance),
      .advance_reach     (a_reach),
      .tim_ring_req_valid(tim_ring_req_valid),
      .tim_ring_req_ready(tim_ring_req_ready),
      .tim_ring_req      (tim_ring_req),
      .tim_ring_rsp_valid(tim_ring_rsp_valid),
      .tim_ring_rsp      (tim_ring_rsp),
      .words_near        (words_near),
      .words_far         (words_far),
      .read_valid        (issue_valid),
      .read_ctx          (issue_ctx),
      .read_words        (store_words),
      .error_valid       (error_valid),
      .error_tag         (error_tag),
      .error_status      (error_status)
  );

  // ==========================================================================
  // Job issue
  // ==========================================================================

  logic [CONTEXTS-1:0] gain_ready;
  logic [CONTEXTS-1:0] request;
  logic [CONTEXTS-1:0] words_ready;
  logic [CONTEXTS-1:0] issue_grant;
  logic                credit_ok;

  // A context may issue in the clock its previous job writes its state back,
  // which gives one symbol every eight clocks. The ring is never consulted
  // here, because the words a job reads are already in the store.
  for (genvar c = 0; c < CONTEXTS; c++) begin : g_request
    logic writing;
    assign writing = (g_write && g_ctx == CTX_BITS'(unsigned'(c))) ||
        (a_valid && a_ctx == CTX_BITS'(unsigned'(c)));
    assign words_ready[c] = writing ? words_far[c] : words_near[c];
    assign request[c] = active[c] && !busy[c] && gain_ready[c] && words_ready[c] &&
        room_ready[c] && credit_ok;
  end

  // Region room is registered to keep the count compare off the arbiter. The
  // issued count moves only when its context issues, which keeps the context
  // busy for several clocks, so the flag is current whenever it is read.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      room_ready <= '0;
    end else begin
      for (int c = 0; c < CONTEXTS; c++) begin
        room_ready[c] <= region_valid[c] && ctx_issued[c] != ctx_length[c] &&
            ctx_issued[c] - ctx_freed[c] < count_t'(REGION_SYMBOLS);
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

  assign issue_valid = request != '0;

  // ==========================================================================
  // Loop state RAM
  // ==========================================================================

  logic  [LOOP_STATE_W-1:0] loop_rd_data;
  loop_t                    g_state;

  // The square of the next fraction is formed on the way into the RAM, which
  // keeps it out of the clock that forms the cube
  always_comb begin
    g_state        = g_loop;
    g_state.square = fraction_square(g_loop.fraction[POS_FRAC-1-:MU_W]);
  end

  rbd_ram_2p #(
      .WIDTH(LOOP_STATE_W),
      .DEPTH(CONTEXTS)
  ) u_loop_state (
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
  // Stage S: state read and taps
  // ==========================================================================

  logic                    s_valid;
  logic     [CTX_BITS-1:0] s_ctx;
  rbd_tag_t                s_tag;
  logic                    s_fresh;
  logic     [         3:0] s_kp_shift;
  logic     [         3:0] s_ki_shift;
  logic                    s_forward;
  loop_t                   s_written;
  loop_t                   s_loop;
  sample_t                 s_tap_i    [TAPS];
  sample_t                 s_tap_q    [TAPS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) s_valid <= 1'b0;
    else s_valid <= issue_valid;
  end

  // A job that issues while its context's state is being written reads the
  // old word from the RAM, so the written state is kept for it
  always_ff @(posedge clk) begin
    s_ctx      <= issue_ctx;
    s_tag      <= ctx_tag[issue_ctx];
    s_fresh    <= fresh[issue_ctx];
    s_kp_shift <= ctx_kp_shift[issue_ctx];
    s_ki_shift <= ctx_ki_shift[issue_ctx];
    s_forward  <= g_write && g_ctx == issue_ctx;
    s_written  <= g_state;
  end

  // A fresh context starts at the estimated preamble start
  always_comb begin
    if (s_fresh) begin
      s_loop          = '0;
      s_loop.position = ctx_start[s_ctx];
      s_loop.fraction = {ctx_frac[s_ctx], (POS_FRAC - FRAC_W)'(0)};
      s_loop.square   = fraction_square(s_loop.fraction[POS_FRAC-1-:MU_W]);
    end else if (s_forward) begin
      s_loop = s_written;
    end else begin
      s_loop = loop_t'(loop_rd_data);
    end
  end

  // Five samples from two before the base sample, out of the sixteen that
  // the store holds for the context
  always_comb begin
    for (int k = 0; k < TAPS; k++) begin
      logic [     3:0] index;
      logic [IQ_W-1:0] iq;
      index      = s_loop.position[3:0] - BASE_BACK[3:0] + 4'(unsigned'(k));
      iq         = store_words[index[3:2]][IQ_W*int'(index[1:0])+:IQ_W];
      s_tap_i[k] = sample_t'(iq[SAMPLE_W-1:0]);
      s_tap_q[k] = sample_t'(iq[IQ_W-1:SAMPLE_W]);
    end
  end

  // ==========================================================================
  // Farrow interpolator and gain
  // ==========================================================================

  logic    f_valid;
  side_t   f_side;
  sample_t f_tap_i   [  TAPS];
  sample_t f_tap_q   [  TAPS];
  logic    six_valid;
  side_t   six_side;
  y6_t     six       [CHAINS];
  logic    z_valid;
  side_t   z_side;
  sample_t z_value   [CHAINS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) f_valid <= 1'b0;
    else f_valid <= s_valid;
  end

  always_ff @(posedge clk) begin
    f_side.tag      <= s_tag;
    f_side.kp_shift <= s_kp_shift;
    f_side.ki_shift <= s_ki_shift;
    f_side.loop     <= s_loop;
    f_tap_i         <= s_tap_i;
    f_tap_q         <= s_tap_q;
  end

  rbd_timing_farrow #(
      .side_t(side_t)
  ) u_farrow (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (f_valid),
      .in_side  (f_side),
      .in_tap_i (f_tap_i),
      .in_tap_q (f_tap_q),
      .in_mu    (f_side.loop.fraction[POS_FRAC-1-:MU_W]),
      .in_square(f_side.loop.square),
      .out_valid(six_valid),
      .out_side (six_side),
      .out_six  (six)
  );

  rbd_timing_gain #(
      .CONTEXTS(CONTEXTS),
      .side_t  (side_t)
  ) u_gain (
      .clk            (clk),
      .rst_n          (rst_n),
      .start_valid    (est_fire),
      .start_ready    (gain_start_ready),
      .start_ctx      (est_ctx),
      .start_amplitude(est.desc.amplitude),
      .gain_ready     (gain_ready),
      .lookup_ctx     (f_side.tag.ctx),
      .in_valid       (six_valid),
      .in_side        (six_side),
      .in_six         (six),
      .out_valid      (z_valid),
      .out_side       (z_side),
      .out_value      (z_value)
  );

  // ==========================================================================
  // Symbols out
  // ==========================================================================

  rbd_symbuf_wr_t push_data;

  always_comb begin
    push_data        = '0;
    push_data.tag    = z_side.tag;
    push_data.region = ctx_region[z_side.tag.ctx];
    push_data.index  = z_side.loop.count;
    push_data.data   = {z_value[1], z_value[0]};
  end

  rbd_timing_output #(
      .CONTEXTS(CONTEXTS)
  ) u_output (
      .clk              (clk),
      .rst_n            (rst_n),
      .issue_valid      (issue_valid),
      .credit_ok        (credit_ok),
      .push_valid       (z_valid),
      .push_data        (push_data),
      .killed           (killed),
      .ctx_tag          (ctx_tag),
      .kill_valid       (kill_valid),
      .kill             (kill),
      .symbuf_wr_valid  (symbuf_wr_valid),
      .symbuf_wr_ready  (symbuf_wr_ready),
      .symbuf_wr        (symbuf_wr),
      .sym_written_valid(sym_written_valid),
      .sym_written      (sym_written),
      .error_valid      (error_valid),
      .error_tag        (error_tag),
      .error_status     (error_status),
      .claim_valid      (claim_valid),
      .claim_ready      (claim_ready),
      .claim            (claim)
  );

  // ==========================================================================
  // Timing loop and state write-back
  // ==========================================================================

  logic           e_valid;
  rbd_tag_t       e_tag;
  logic     [1:0] e_previous;
  loop_t          e_loop;

  rbd_timing_loop #(
      .side_t(side_t)
  ) u_loop_filter (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (z_valid),
      .in_side     (z_side),
      .in_on_i     (z_value[0]),
      .in_on_q     (z_value[1]),
      .in_mid_i    (z_value[2]),
      .in_mid_q    (z_value[3]),
      .out_valid   (e_valid),
      .out_tag     (e_tag),
      .out_previous(e_previous),
      .out_loop    (e_loop)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) g_write <= 1'b0;
    else g_write <= e_valid && active[e_tag.ctx] && ctx_tag[e_tag.ctx] == e_tag;
  end

  always_ff @(posedge clk) begin
    g_ctx      <= e_tag.ctx;
    g_loop     <= e_loop;
    g_previous <= e_previous;
  end

  // The first tap p - 2 moves by at most one word a symbol, so its bit 2,
  // which is p[2] xor not p[1], tells whether it moved. The reach bounds the
  // last tap of the remaining symbols at three samples a symbol.
  always_comb begin
    count_t remaining;
    remaining = ctx_length[g_ctx] - g_loop.count;
    g_advance = (g_loop.position[2] ^ g_loop.position[1]) != (g_previous[1] ^ g_previous[0]);
    g_reach   = g_loop.position + SCOUNT_W'(remaining) + SCOUNT_W'({remaining, 1'b0});
  end

  // The fetch bounds take the write-back one clock later, because the reach
  // and the new word limit do not fit in one clock behind the length lookup.
  // Until then a job of the context needs the wider margin of three words.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) a_valid <= 1'b0;
    else a_valid <= g_write;
  end

  always_ff @(posedge clk) begin
    a_ctx     <= g_ctx;
    a_advance <= g_advance;
    a_reach   <= g_reach;
  end

  // ==========================================================================
  // Context bookkeeping
  // ==========================================================================

  logic [CONTEXTS-1:0] loop_done;

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_loop_done
    assign loop_done[c] = e_valid && e_tag.ctx == CTX_BITS'(unsigned'(c));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active       <= '0;
      killed       <= '0;
      busy         <= '0;
      fresh        <= '0;
      region_valid <= '0;
    end else begin
      busy  <= (busy | issue_grant) & ~loop_done;
      fresh <= fresh & ~issue_grant;

      if (g_write) begin
        if (g_loop.count == ctx_length[g_ctx]) active[g_ctx] <= 1'b0;
      end

      // A ring error is found a few words ahead of the symbols in flight, so
      // the context is marked killed to drop them with the rest of the burst
      if (error_valid) begin
        active[error_tag.ctx] <= 1'b0;
        killed[error_tag.ctx] <= 1'b1;
      end

      if (region_grant_valid && region_grant.pool == POOL_SYMBOL &&
          ctx_tag[region_grant.tag.ctx] == region_grant.tag) begin
        region_valid[region_grant.tag.ctx] <= 1'b1;
      end

      if (est_fire) begin
        active[est_ctx]       <= 1'b1;
        killed[est_ctx]       <= 1'b0;
        fresh[est_ctx]        <= 1'b1;
        region_valid[est_ctx] <= 1'b0;
      end

      if (kill_valid && ctx_tag[kill.tag.ctx] == kill.tag) begin
        active[kill.tag.ctx] <= 1'b0;
        killed[kill.tag.ctx] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (est_fire) begin
      ctx_tag[est_ctx]      <= est.tag;
      ctx_carrier[est_ctx]  <= est.desc.carrier;
      ctx_length[est_ctx]   <= est.desc.burst_len;
      ctx_start[est_ctx]    <= est.start_sample;
      ctx_frac[est_ctx]     <= est.start_frac;
      ctx_issued[est_ctx]   <= '0;
      ctx_freed[est_ctx]    <= '0;
      ctx_kp_shift[est_ctx] <= ctrl.loop_kp_shift;
      ctx_ki_shift[est_ctx] <= ctrl.loop_ki_shift;
    end

    if (region_grant_valid && region_grant.pool == POOL_SYMBOL) begin
      ctx_region[region_grant.tag.ctx] <= region_grant.region;
    end

    if (sym_freed_valid && ctx_tag[sym_freed.tag.ctx] == sym_freed.tag) begin
      ctx_freed[sym_freed.tag.ctx] <= sym_freed.count;
    end

    for (int c = 0; c < CONTEXTS; c++) begin
      if (issue_grant[c]) ctx_issued[c] <= ctx_issued[c] + 1'b1;
    end
  end

  // Fields the engine does not use
  logic unused_inputs;
  assign unused_inputs = ^{ctrl, est};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_one_issue :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(issue_grant));
  a_issue_free :
  assert property (@(posedge clk) disable iff (!rst_n) issue_valid |-> !busy[issue_ctx]);
  a_one_job_a_context :
  assert property (@(posedge clk) disable iff (!rst_n) e_valid |-> busy[e_tag.ctx]);
  a_written_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      g_write |-> g_loop.count <= ctx_issued[g_ctx]);
`endif

endmodule
