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
    output rbd_claim_t                                           claim,
    output logic                                                 mem_event_valid,
    input  logic                                                 mem_event_ready,
    output rbd_mem_event_t                                       mem_event,
    output logic            [                 1:0]               mem_event_lost
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int CONTEXTS = int'(CFG.NUM_CONTEXTS);
  localparam int CTX_BITS = $clog2(CONTEXTS);
  localparam int REGION_SYMBOLS = int'(CFG.SYMBUF_SYMBOLS);
  localparam int REGION_DEPTH = 4;
  localparam int FREED_W = $clog2(REGION_SYMBOLS) + 1;
  localparam int STORE_LATENCY = ram_read_latency(RING_WORD_W, CONTEXTS);
  localparam int STORE_LEAD = STATE_READ_LATENCY - STORE_LATENCY;

  // The loop sends its reach to the fetch only this close to the burst end,
  // because before then it lies beyond every word the fetch may take, and
  // only after every other symbol, so that requests still get half the
  // fetch's operations. A reach held longer is only looser. The last one
  // sent, one symbol before the end, is exact.
  localparam count_t REACH_SYMBOLS = count_t'(4 * SLOTS / 3 + 3);

  // ==========================================================================
  // Per-context flags and values in flops
  // ==========================================================================

  // The loop, burst and fetch state live in state RAMs. The flags below are
  // read for every context in every clock, and the generation and freed
  // count are compared with every event that names a context. A context's
  // tag is its index and its generation.
  logic            [ CONTEXTS-1:0] active;
  logic            [ CONTEXTS-1:0] killed;
  logic            [ CONTEXTS-1:0] busy;
  logic            [ CONTEXTS-1:0] unwritten;
  logic            [ CONTEXTS-1:0] region_valid;
  logic            [ CONTEXTS-1:0] last;
  logic            [ CONTEXTS-1:0] full;
  logic            [    GEN_W-1:0] ctx_gen             [CONTEXTS];
  logic            [SREGION_W-1:0] ctx_region          [CONTEXTS];
  logic            [  FREED_W-1:0] ctx_freed           [CONTEXTS];

  // ==========================================================================
  // Estimate acceptance
  // ==========================================================================

  // An estimate takes the issue slot of its clock for the context's first
  // state word, and the fetch's first operation with it. Its gain joins the
  // word on the way, when the reciprocal is done.
  logic                            est_fire;
  logic                            region_queue_ready;
  rbd_region_req_t                 region_in;
  logic            [          2:0] unused_region_level;
  logic                            fetch_start_ready;
  logic                            first_busy;
  logic            [ SCOUNT_W-1:0] first_start;
  logic            [   FRAC_W-1:0] first_frac;
  burst_t                          first_burst;

  // The first word's fields wait here for stage S, and a context's previous
  // burst must have no job left before the issue
  assign est_ready = region_queue_ready && fetch_start_ready && !first_busy && !busy[est.tag.ctx];
  assign est_fire  = est_valid && est_ready;
  assign region_in = '{tag: est.tag, pool: POOL_SYMBOL};

  always_ff @(posedge clk) begin
    if (est_fire) begin
      first_start            <= est.start_sample;
      first_frac             <= est.start_frac;
      first_burst            <= '0;
      first_burst.length     <= est.desc.burst_len;
      first_burst.end_sample <= est.end_sample[END_W-1:0];
      first_burst.kp_shift   <= ctrl.loop_kp_shift;
      first_burst.ki_shift   <= ctrl.loop_ki_shift;
    end
  end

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

  logic                                             store_read;
  logic             [CTX_BITS-1:0]                  store_ctx;
  logic             [CONTEXTS-1:0]                  words_near;
  logic             [CONTEXTS-1:0]                  words_far;
  logic             [   SLOTS-1:0][RING_WORD_W-1:0] store_words;
  logic                                             advance_valid;
  logic             [CTX_BITS-1:0]                  advance_ctx;
  logic                                             advance_word;
  logic                                             reach_valid;
  rbd_tag_t                                         reach_tag;
  logic             [SCOUNT_W-1:0]                  reach_value;
  logic                                             error_valid;
  rbd_tag_t                                         error_tag;
  rbd_ring_status_e                                 error_status;
  logic                                             fetch_event_valid;
  logic                                             fetch_event_uncorrectable;
  logic             [         7:0]                  fetch_event_syndrome;
  rbd_tag_t                                         fetch_event_tag;

  rbd_timing_fetch #(
      .CFG(CFG)
  ) u_fetch (
      .clk                (clk),
      .rst_n              (rst_n),
      .active             (active),
      .ctx_gen            (ctx_gen),
      .sample_count       (sample_count),
      .start_valid        (est_fire),
      .start_tag          (est.tag),
      .start_carrier      (est.desc.carrier),
      .start_position     (est.start_sample),
      .start_end          (est.end_sample),
      .start_ready        (fetch_start_ready),
      .advance_valid      (advance_valid),
      .advance_ctx        (advance_ctx),
      .advance_word       (advance_word),
      .reach_valid        (reach_valid),
      .reach_tag          (reach_tag),
      .reach_value        (reach_value),
      .tim_ring_req_valid (tim_ring_req_valid),
      .tim_ring_req_ready (tim_ring_req_ready),
      .tim_ring_req       (tim_ring_req),
      .tim_ring_rsp_valid (tim_ring_rsp_valid),
      .tim_ring_rsp       (tim_ring_rsp),
      .words_near         (words_near),
      .words_far          (words_far),
      .read_valid         (store_read),
      .read_ctx           (store_ctx),
      .read_words         (store_words),
      .error_valid        (error_valid),
      .error_tag          (error_tag),
      .error_status       (error_status),
      .event_valid        (fetch_event_valid),
      .event_uncorrectable(fetch_event_uncorrectable),
      .event_syndrome     (fetch_event_syndrome),
      .event_tag          (fetch_event_tag)
  );

  // ==========================================================================
  // Job issue
  // ==========================================================================

  // A context issues at most once every eight clocks. Its next job is read
  // two clocks before the previous one writes back, and the state RAM
  // forwards that write to the read. A first word takes the issue slot of a
  // job, so that its write-back has the write port to itself, and keeps the
  // context busy like a job.
  logic     [CONTEXTS-1:0] request;
  logic     [CONTEXTS-1:0] words_ready;
  logic     [CONTEXTS-1:0] issue_grant;
  logic     [CTX_BITS-1:0] issue_ctx;
  logic                    issue_valid;
  logic                    credit_ok;
  logic                    op_valid;
  logic                    op_first;
  logic     [CTX_BITS-1:0] op_ctx;
  rbd_tag_t                op_tag;

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_request
    assign words_ready[c] = unwritten[c] ? words_far[c] : words_near[c];
    assign request[c] = active[c] && !busy[c] && region_valid[c] && !last[c] &&
        !full[c] && words_ready[c] && credit_ok;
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

  assign issue_valid = request != '0 && !est_fire;
  assign op_valid    = issue_valid || est_fire;
  assign op_first    = est_fire;
  assign op_ctx      = est_fire ? est.tag.ctx : issue_ctx;
  assign op_tag      = est_fire ? est.tag : '{ctx: issue_ctx, gen: ctx_gen[issue_ctx]};

  // ==========================================================================
  // Loop state RAM
  // ==========================================================================

  logic                  loop_rd_valid;
  logic   [CTX_BITS-1:0] loop_rd_addr;
  state_t                loop_rd_data;
  logic                  loop_corrected;
  logic                  loop_uncorrectable;
  logic   [         7:0] loop_syndrome;
  logic                  g_write;
  logic   [CTX_BITS-1:0] g_ctx;
  state_t                g_state;

  rbd_state_ram #(
      .WIDTH($bits(state_t)),
      .DEPTH(CONTEXTS)
  ) u_loop_state (
      .clk             (clk),
      .rst_n           (rst_n),
      .rd_en           (issue_valid),
      .rd_addr         (issue_ctx),
      .rd_valid        (loop_rd_valid),
      .rd_valid_addr   (loop_rd_addr),
      .rd_data         (loop_rd_data),
      .rd_corrected    (loop_corrected),
      .rd_uncorrectable(loop_uncorrectable),
      .rd_syndrome     (loop_syndrome),
      .wr_en           (g_write),
      .wr_addr         (g_ctx),
      .wr_data         (g_state)
  );

  // ==========================================================================
  // Issue to state read
  // ==========================================================================

  logic     [STATE_READ_LATENCY-1:0]               lane_valid;
  logic     [STATE_READ_LATENCY-1:0]               lane_first;
  logic     [STATE_READ_LATENCY-1:0][CTX_BITS-1:0] lane_ctx;
  rbd_tag_t                                        lane_tag   [STATE_READ_LATENCY];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_valid <= '0;
    end else begin
      lane_valid[0] <= op_valid;
      for (int k = 1; k < STATE_READ_LATENCY; k++) lane_valid[k] <= lane_valid[k-1];
    end
  end

  always_ff @(posedge clk) begin
    lane_first[0] <= op_first;
    lane_ctx[0]   <= op_ctx;
    lane_tag[0]   <= op_tag;
    for (int k = 1; k < STATE_READ_LATENCY; k++) begin
      lane_first[k] <= lane_first[k-1];
      lane_ctx[k]   <= lane_ctx[k-1];
      lane_tag[k]   <= lane_tag[k-1];
    end
  end

  // A first word in the lanes still needs the fields held for it
  always_comb begin
    first_busy = 1'b0;
    for (int k = 0; k < STATE_READ_LATENCY - 1; k++) begin
      if (lane_valid[k] && lane_first[k]) first_busy = 1'b1;
    end
  end

  // The word store is read so that its words arrive with the state
  if (STORE_LEAD == 0) begin : g_store_at_issue
    assign store_read = issue_valid;
    assign store_ctx  = issue_ctx;
  end else begin : g_store_later
    assign store_read = lane_valid[STORE_LEAD-1] && !lane_first[STORE_LEAD-1];
    assign store_ctx  = lane_ctx[STORE_LEAD-1];
  end

  // ==========================================================================
  // Stage S: state word and taps
  // ==========================================================================

  logic                    s_valid;
  logic                    s_first;
  logic     [CTX_BITS-1:0] s_ctx;
  rbd_tag_t                s_tag;
  logic                    s_live;
  logic                    s_read;
  logic                    s_bad;
  state_t                  s_state;
  state_t                  first_state;
  sample_t                 s_tap_i     [TAPS];
  sample_t                 s_tap_q     [TAPS];

  assign s_valid = lane_valid[STATE_READ_LATENCY-1];
  assign s_first = lane_first[STATE_READ_LATENCY-1];
  assign s_ctx   = lane_ctx[STATE_READ_LATENCY-1];
  assign s_tag   = lane_tag[STATE_READ_LATENCY-1];
  assign s_live  = s_valid && active[s_ctx] && ctx_gen[s_ctx] == s_tag.gen;
  assign s_read  = s_live && !s_first;
  assign s_bad   = s_read && loop_uncorrectable;

  // The first word starts the strobe at the estimated preamble start. Its
  // square is formed at the write-back like every other.
  always_comb begin
    first_state               = '0;
    first_state.burst         = first_burst;
    first_state.loop.position = first_start;
    first_state.loop.fraction = {first_frac, (POS_FRAC - FRAC_W)'(0)};
  end

  assign s_state = s_first ? first_state : loop_rd_data;

  // Five samples from two before the base sample, out of those that the
  // store holds for the context. A tap at or past the burst end reads zero
  // whether or not the carrier sent that sample, so the fetch never waits
  // beyond the end and the symbols do not depend on what follows the burst.
  always_comb begin
    logic [END_W-1:0] distance;
    distance = s_state.loop.position[END_W-1:0] - s_state.burst.end_sample;
    for (int k = 0; k < TAPS; k++) begin
      logic [STORE_SAMPLE_W-1:0] index;
      logic [          IQ_W-1:0] iq;
      logic [         END_W-1:0] beyond;
      index = s_state.loop.position[STORE_SAMPLE_W-1:0] - BASE_BACK[STORE_SAMPLE_W-1:0] +
          STORE_SAMPLE_W'(unsigned'(k));
      iq = store_words[index[STORE_SAMPLE_W-1:2]][IQ_W*int'(index[1:0])+:IQ_W];
      beyond = distance - BASE_BACK[END_W-1:0] + END_W'(unsigned'(k));
      if (!beyond[END_W-1]) iq = '0;
      s_tap_i[k] = sample_t'(iq[SAMPLE_W-1:0]);
      s_tap_q[k] = sample_t'(iq[IQ_W-1:SAMPLE_W]);
    end
  end

  // The next job of the context may issue once the region has room for its
  // symbol. A full region holds exactly its size, so any symbol freed after
  // that makes room again.
  logic                 freed_hit;
  logic   [FREED_W-1:0] s_freed;
  logic   [FREED_W-1:0] s_backlog;
  count_t               s_next;

  assign freed_hit = sym_freed_valid && ctx_gen[sym_freed.tag.ctx] == sym_freed.tag.gen;
  assign s_freed   = freed_hit && sym_freed.tag.ctx == s_ctx ? FREED_W'(sym_freed.count) :
      ctx_freed[s_ctx];
  assign s_next = s_state.loop.count + 1'b1;
  assign s_backlog = FREED_W'(s_next) - s_freed;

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
    f_side.tag   <= s_tag;
    f_side.first <= s_first;
    f_side.burst <= s_state.burst;
    f_side.loop  <= s_state.loop;
    f_tap_i      <= s_tap_i;
    f_tap_q      <= s_tap_q;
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
      .side_t(side_t)
  ) u_gain (
      .clk            (clk),
      .rst_n          (rst_n),
      .start_valid    (est_fire),
      .start_amplitude(est.desc.amplitude),
      .in_valid       (six_valid),
      .in_side        (six_side),
      .in_six         (six),
      .out_valid      (z_valid),
      .out_side       (z_side),
      .out_value      (z_value)
  );

  // A context may issue again once its job has passed the interpolator
  logic                release_valid;
  logic [CTX_BITS-1:0] release_ctx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) release_valid <= 1'b0;
    else release_valid <= six_valid;
  end

  always_ff @(posedge clk) begin
    release_ctx <= six_side.tag.ctx;
  end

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
      .clk                      (clk),
      .rst_n                    (rst_n),
      .issue_valid              (issue_valid),
      .credit_ok                (credit_ok),
      .push_valid               (z_valid && !z_side.first),
      .push_data                (push_data),
      .killed                   (killed),
      .ctx_gen                  (ctx_gen),
      .kill_valid               (kill_valid),
      .kill                     (kill),
      .symbuf_wr_valid          (symbuf_wr_valid),
      .symbuf_wr_ready          (symbuf_wr_ready),
      .symbuf_wr                (symbuf_wr),
      .sym_written_valid        (sym_written_valid),
      .sym_written              (sym_written),
      .error_valid              (error_valid),
      .error_tag                (error_tag),
      .error_status             (error_status),
      .loop_event_valid         (s_read && (loop_corrected || loop_uncorrectable)),
      .loop_event_uncorrectable (loop_uncorrectable),
      .loop_event_syndrome      (loop_syndrome),
      .loop_event_tag           (s_tag),
      .fetch_event_valid        (fetch_event_valid),
      .fetch_event_uncorrectable(fetch_event_uncorrectable),
      .fetch_event_syndrome     (fetch_event_syndrome),
      .fetch_event_tag          (fetch_event_tag),
      .claim_valid              (claim_valid),
      .claim_ready              (claim_ready),
      .claim                    (claim),
      .mem_event_valid          (mem_event_valid),
      .mem_event_ready          (mem_event_ready),
      .mem_event                (mem_event),
      .mem_event_lost           (mem_event_lost)
  );

  // ==========================================================================
  // Timing loop and state write-back
  // ==========================================================================

  logic        e_valid;
  side_t       e_side;
  logic  [1:0] e_previous;
  logic        g_valid;
  side_t       g_side;
  logic  [1:0] g_previous;
  logic        g_job;
  logic        g_end;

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
      .out_side    (e_side),
      .out_previous(e_previous)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) g_valid <= 1'b0;
    else g_valid <= e_valid;
  end

  always_ff @(posedge clk) begin
    g_side     <= e_side;
    g_previous <= e_previous;
  end

  // The square of the next fraction is formed on the way into the RAM, which
  // keeps it out of the clock that forms the cube
  always_comb begin
    g_state.burst       = g_side.burst;
    g_state.loop        = g_side.loop;
    g_state.loop.square = fraction_square(g_side.loop.fraction[POS_FRAC-1-:MU_W]);
  end

  assign g_ctx   = g_side.tag.ctx;
  assign g_write = g_valid && active[g_ctx] && ctx_gen[g_ctx] == g_side.tag.gen;
  assign g_job   = g_write && !g_side.first;
  assign g_end   = g_job && g_side.loop.count == g_side.burst.length;

  // The first tap p - 2 moves by at most one word a symbol, so its bit 2,
  // which is p[2] xor not p[1], tells whether it moved. The reach bounds the
  // last tap of the remaining symbols at three samples a symbol.
  always_comb begin
    count_t remaining;
    remaining = g_side.burst.length - g_side.loop.count;
    advance_word  = (g_side.loop.position[2] ^ g_side.loop.position[1]) !=
        (g_previous[1] ^ g_previous[0]);
    reach_value = g_side.loop.position + SCOUNT_W'(remaining) + SCOUNT_W'({remaining, 1'b0});
    reach_valid = g_job && remaining <= REACH_SYMBOLS && remaining[0];
  end

  assign advance_valid = g_job;
  assign advance_ctx   = g_ctx;
  assign reach_tag     = g_side.tag;

  // ==========================================================================
  // Context bookkeeping
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active       <= '0;
      killed       <= '0;
      busy         <= '0;
      unwritten    <= '0;
      region_valid <= '0;
      last         <= '0;
      full         <= '0;
    end else begin
      if (op_valid) busy[op_ctx] <= 1'b1;
      if (release_valid) begin
        busy[release_ctx]      <= 1'b0;
        unwritten[release_ctx] <= 1'b1;
      end
      if (g_valid) unwritten[g_ctx] <= 1'b0;

      if (freed_hit && full[sym_freed.tag.ctx] &&
          FREED_W'(sym_freed.count) != ctx_freed[sym_freed.tag.ctx]) begin
        full[sym_freed.tag.ctx] <= 1'b0;
      end
      if (s_read) begin
        last[s_ctx] <= s_next == s_state.burst.length;
        full[s_ctx] <= s_backlog[FREED_W-1];
      end

      if (g_end) active[g_ctx] <= 1'b0;

      // A ring error is found a few words ahead of the symbols in flight, so
      // the context is marked killed to drop them with the rest of the burst
      if (error_valid) begin
        active[error_tag.ctx] <= 1'b0;
        killed[error_tag.ctx] <= 1'b1;
      end

      // So is a state word that cannot be corrected
      if (s_bad) begin
        active[s_ctx] <= 1'b0;
        killed[s_ctx] <= 1'b1;
      end
      if (fetch_event_valid && fetch_event_uncorrectable) begin
        active[fetch_event_tag.ctx] <= 1'b0;
        killed[fetch_event_tag.ctx] <= 1'b1;
      end

      if (region_grant_valid && region_grant.pool == POOL_SYMBOL &&
          ctx_gen[region_grant.tag.ctx] == region_grant.tag.gen) begin
        region_valid[region_grant.tag.ctx] <= 1'b1;
      end

      if (est_fire) begin
        active[est.tag.ctx]       <= 1'b1;
        killed[est.tag.ctx]       <= 1'b0;
        region_valid[est.tag.ctx] <= 1'b0;
        last[est.tag.ctx]         <= est.desc.burst_len == '0;
        full[est.tag.ctx]         <= 1'b0;
      end

      if (kill_valid && ctx_gen[kill.tag.ctx] == kill.tag.gen) begin
        active[kill.tag.ctx] <= 1'b0;
        killed[kill.tag.ctx] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (est_fire) begin
      ctx_gen[est.tag.ctx]   <= est.tag.gen;
      ctx_freed[est.tag.ctx] <= '0;
    end

    if (region_grant_valid && region_grant.pool == POOL_SYMBOL) begin
      ctx_region[region_grant.tag.ctx] <= region_grant.region;
    end

    if (freed_hit) begin
      ctx_freed[sym_freed.tag.ctx] <= FREED_W'(sym_freed.count);
    end
  end

  // Fields the engine does not use
  logic unused_inputs;
  assign unused_inputs = ^{ctrl, est, loop_rd_addr};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  localparam int WRITE_AGE = STATE_WRITE_STAGE;

  // Jobs read in the last clocks before each write, oldest last
  logic [WRITE_AGE:1]               read_seen;
  logic [WRITE_AGE:1][CTX_BITS-1:0] read_seen_ctx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_seen <= '0;
    end else begin
      read_seen[1] <= op_valid;
      for (int age = 2; age <= WRITE_AGE; age++) read_seen[age] <= read_seen[age-1];
    end
  end

  always_ff @(posedge clk) begin
    read_seen_ctx[1] <= op_ctx;
    for (int age = 2; age <= WRITE_AGE; age++) read_seen_ctx[age] <= read_seen_ctx[age-1];
  end

  a_one_issue :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(issue_grant));
  a_issue_free :
  assert property (@(posedge clk) disable iff (!rst_n) issue_valid |-> !busy[issue_ctx]);
  a_read_in_step :
  assert property (@(posedge clk) disable iff (!rst_n) loop_rd_valid == (s_valid && !s_first));
  a_read_address :
  assert property (@(posedge clk) disable iff (!rst_n) loop_rd_valid |-> loop_rd_addr == s_ctx);
  a_write_in_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      g_valid |-> read_seen[WRITE_AGE] && read_seen_ctx[WRITE_AGE] == g_ctx);
  a_written_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      g_job |-> g_side.loop.count <= g_side.burst.length);

  // A write reaches every later read of its context: none is issued in the
  // clocks from which the state RAM would no longer forward it
  for (genvar age = STATE_READ_LATENCY; age < WRITE_AGE; age++) begin : g_assert_forward
    a_write_forwarded :
    assert property (@(posedge clk) disable iff (!rst_n)
        g_write |-> !(read_seen[age] && read_seen_ctx[age] == g_ctx));
  end
`endif

endmodule
