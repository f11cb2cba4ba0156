// ============================================================================
// rbd_timing_fetch.sv : ring word prefetch and per-context word store
// ============================================================================

module rbd_timing_fetch
  import rbd_pkg::*;
  import rbd_timing_pkg::*;
#(
    parameter rbd_cfg_t CFG      = RBD_CFG_DEFAULT,
    parameter int       CONTEXTS = int'(CFG.NUM_CONTEXTS),
    parameter int       CTX_BITS = $clog2(CONTEXTS)
) (
    input  logic                                                     clk,
    input  logic                                                     rst_n,
    input  logic             [        CONTEXTS-1:0]                  active,
    input  rbd_tag_t                                                 ctx_tag           [CONTEXTS],
    input  logic             [       CARRIER_W-1:0]                  ctx_carrier       [CONTEXTS],
    input  logic             [CFG.NUM_CARRIERS-1:0][   SCOUNT_W-1:0] sample_count,
    input  logic                                                     start_valid,
    input  logic             [        CTX_BITS-1:0]                  start_ctx,
    input  logic             [        SCOUNT_W-1:0]                  start_position,
    input  logic                                                     advance_valid,
    input  logic             [        CTX_BITS-1:0]                  advance_ctx,
    input  logic                                                     advance_word,
    input  logic             [        SCOUNT_W-1:0]                  advance_reach,
    output logic                                                     tim_ring_req_valid,
    input  logic                                                     tim_ring_req_ready,
    output rbd_ring_req_t                                            tim_ring_req,
    input  logic                                                     tim_ring_rsp_valid,
    input  rbd_ring_rsp_t                                            tim_ring_rsp,
    output logic             [        CONTEXTS-1:0]                  words_near,
    output logic             [        CONTEXTS-1:0]                  words_far,
    input  logic                                                     read_valid,
    input  logic             [        CTX_BITS-1:0]                  read_ctx,
    output logic             [           SLOTS-1:0][RING_WORD_W-1:0] read_words,
    output logic                                                     error_valid,
    output rbd_tag_t                                                 error_tag,
    output rbd_ring_status_e                                         error_status
);

  // ==========================================================================
  // Word bounds
  // ==========================================================================

  localparam logic [SCOUNT_W-1:0] WORD_SAMPLES = RING_WORD_SAMPLES;
  localparam logic [SCOUNT_W-1:0] OPEN_REACH = {2'b01, (SCOUNT_W - 2)'(0)};
  localparam ahead_t SLOTS_FULL = AHEAD_W'(SLOTS);
  localparam ahead_t NEAR_WORDS = AHEAD_W'(2);
  localparam ahead_t FAR_WORDS = AHEAD_W'(3);

  // Samples the rest of the burst may take from a word: the whole word, or
  // up to the reach near the burst end
  function automatic logic [SCOUNT_W-1:0] word_limit(word_t word, logic [SCOUNT_W-1:0] bound);
    logic [SCOUNT_W-1:0] word_end;
    logic [SCOUNT_W-1:0] beyond;
    word_end = {word, 2'b00} + WORD_SAMPLES;
    beyond   = word_end - bound;
    return beyond[SCOUNT_W-1] ? word_end : bound;
  endfunction

  // The word lies wholly at or past the reach, so no tap can use it
  function automatic logic past_reach(word_t word, logic [SCOUNT_W-1:0] bound);
    logic [SCOUNT_W-1:0] beyond;
    beyond = {word, 2'b00} - bound;
    return !beyond[SCOUNT_W-1];
  endfunction

  // ==========================================================================
  // Per-context fetch state
  // ==========================================================================

  // The counts run from the first word of the context's next job: words
  // requested (ahead) and words in the store (have)
  word_t                 fetch_word  [CONTEXTS];
  logic   [SCOUNT_W-1:0] reach       [CONTEXTS];
  logic   [SCOUNT_W-1:0] threshold   [CONTEXTS];
  ahead_t                ahead       [CONTEXTS];
  ahead_t                have        [CONTEXTS];
  logic   [CONTEXTS-1:0] done;
  logic   [CONTEXTS-1:0] want;

  logic   [CONTEXTS-1:0] start_hit;
  logic   [CONTEXTS-1:0] advance_hit;
  logic   [CONTEXTS-1:0] written;

  word_t                 start_word;
  logic   [SCOUNT_W-1:0] start_reach;

  // A burst is longer than one symbol, so the reach never limits the first
  // word it reads
  assign start_word  = first_word(start_position);
  // The reach starts open and is set by the first write-back. A burst is
  // far longer than the few words read before it, and the open reach keeps
  // the length add off the estimate's input path.
  assign start_reach = start_position + OPEN_REACH;

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_hit
    assign start_hit[c]   = start_valid && start_ctx == CTX_BITS'(unsigned'(c));
    assign advance_hit[c] = advance_valid && advance_ctx == CTX_BITS'(unsigned'(c));
  end

  // ==========================================================================
  // Fetch choice and request register
  // ==========================================================================

  logic [CONTEXTS-1:0] candidate;
  logic [CONTEXTS-1:0] grant;
  logic [CONTEXTS-1:0] take;
  logic [CTX_BITS-1:0] grant_ctx;
  logic                load;
  logic                take_any;

  // A context written back in this clock is left out, so that its bounds
  // are updated from one event at a time. A start needs no such mask,
  // because it takes priority and a request already made for the context
  // carries the old tag, whose response is dropped.
  assign candidate = want & ~advance_hit;
  assign load      = !tim_ring_req_valid || tim_ring_req_ready;
  assign take_any  = load && candidate != '0;
  assign take      = take_any ? grant : '0;

  rbd_rr_arbiter #(
      .N(CONTEXTS)
  ) u_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (candidate),
      .advance    (take_any),
      .grant      (grant),
      .grant_index(grant_ctx)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) tim_ring_req_valid <= 1'b0;
    else if (load) tim_ring_req_valid <= candidate != '0;
  end

  always_ff @(posedge clk) begin
    if (take_any) begin
      tim_ring_req.tag     <= ctx_tag[grant_ctx];
      tim_ring_req.carrier <= ctx_carrier[grant_ctx];
      tim_ring_req.word    <= fetch_word[grant_ctx];
    end
  end

  // ==========================================================================
  // Bounds of the three events
  // ==========================================================================

  // A granted context steps its own word, and its threshold and done flag
  // follow one clock later from that word, so the arbiter does not reach
  // the word limit. The context is left out of the choice until the bounds
  // are in place.
  logic  [      CONTEXTS-1:0] taken;
  logic  [      CTX_BITS-1:0] taken_ctx;
  logic  [      SCOUNT_W-1:0] taken_threshold;
  logic                       taken_done;
  logic  [      SCOUNT_W-1:0] advance_threshold;
  logic                       advance_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) taken <= '0;
    else taken <= take & ~start_hit;
  end

  always_ff @(posedge clk) begin
    if (take_any) taken_ctx <= grant_ctx;
  end

  assign taken_threshold   = word_limit(fetch_word[taken_ctx], reach[taken_ctx]);
  assign taken_done        = past_reach(fetch_word[taken_ctx], reach[taken_ctx]);
  assign advance_threshold = word_limit(fetch_word[advance_ctx], advance_reach);
  assign advance_done      = past_reach(fetch_word[advance_ctx], advance_reach);

  always_ff @(posedge clk) begin
    for (int c = 0; c < CONTEXTS; c++) begin
      if (start_hit[c]) begin
        fetch_word[c] <= start_word;
        reach[c]      <= start_reach;
        threshold[c]  <= {start_word, 2'b00} + WORD_SAMPLES;
      end else if (advance_hit[c]) begin
        reach[c]     <= advance_reach;
        threshold[c] <= advance_threshold;
      end else begin
        if (take[c]) fetch_word[c] <= fetch_word[c] + 1'b1;
        if (taken[c]) threshold[c] <= taken_threshold;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done <= '0;
      want <= '0;
      for (int c = 0; c < CONTEXTS; c++) begin
        ahead[c] <= '0;
        have[c]  <= '0;
      end
    end else begin
      for (int c = 0; c < CONTEXTS; c++) begin
        logic                step;
        logic [SCOUNT_W-1:0] margin;
        step   = advance_hit[c] && advance_word;
        margin = sample_count[ctx_carrier[c]] - threshold[c];
        if (start_hit[c]) begin
          done[c]  <= 1'b0;
          ahead[c] <= '0;
          have[c]  <= '0;
        end else begin
          if (advance_hit[c]) done[c] <= advance_done;
          else if (taken[c]) done[c] <= taken_done;
          ahead[c] <= ahead[c] + AHEAD_W'(take[c]) - AHEAD_W'(step);
          have[c]  <= have[c] + AHEAD_W'(written[c]) - AHEAD_W'(step);
        end

        // Registered from this clock's bounds, so a context is left out for
        // the clock after any event that moves them
        want[c] <= active[c] && !done[c] && ahead[c] != SLOTS_FULL && !margin[SCOUNT_W-1] &&
            !take[c] && !taken[c] && !advance_hit[c] && !start_hit[c];
      end
    end
  end

  // A job reads the first word of its strobe and the next. Once the state
  // is written back two words suffice. A job that issues in the write-back
  // clock still counts from the previous strobe's first word, and three
  // words from there cover both wherever the strobe moved.
  for (genvar c = 0; c < CONTEXTS; c++) begin : g_ready
    logic all_in;
    assign all_in        = have[c] == ahead[c] && done[c];
    assign words_near[c] = have[c] >= NEAR_WORDS || all_in;
    assign words_far[c]  = have[c] >= FAR_WORDS || all_in;
  end

  // ==========================================================================
  // Responses
  // ==========================================================================

  logic                                 sent_valid[3];
  logic             [STORE_INDEX_W-1:0] sent_slot [2];
  logic                                 r_valid;
  logic             [STORE_INDEX_W-1:0] r_slot;
  rbd_tag_t                             r_tag;
  logic             [  RING_WORD_W-1:0] r_data;
  rbd_ring_status_e                     r_status;
  logic                                 r_live;
  logic                                 r_write;

  // The ring answers from its response register three clocks after it takes
  // a request, in order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_valid[0] <= 1'b0;
      sent_valid[1] <= 1'b0;
      sent_valid[2] <= 1'b0;
    end else begin
      sent_valid[0] <= tim_ring_req_valid && tim_ring_req_ready;
      sent_valid[1] <= sent_valid[0];
      sent_valid[2] <= sent_valid[1];
    end
  end

  always_ff @(posedge clk) begin
    sent_slot[0] <= tim_ring_req.word[STORE_INDEX_W-1:0];
    sent_slot[1] <= sent_slot[0];
    r_slot       <= sent_slot[1];
  end

  assign r_valid  = tim_ring_rsp_valid;
  assign r_tag    = tim_ring_rsp.tag;
  assign r_data   = tim_ring_rsp.data;
  assign r_status = tim_ring_rsp.status;

  assign r_live  = r_valid && active[r_tag.ctx] && ctx_tag[r_tag.ctx] == r_tag;
  assign r_write = r_live && r_status == RING_OK;

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_written
    assign written[c] = r_write && r_tag.ctx == CTX_BITS'(unsigned'(c));
  end

  assign error_valid  = r_live && r_status != RING_OK;
  assign error_tag    = r_tag;
  assign error_status = r_status;

  // ==========================================================================
  // Word store, one RAM per slot
  // ==========================================================================

  // Word w of a context sits in slot w mod 4, so the sixteen samples read
  // for a job are indexed by the low four bits of the sample number
  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    rbd_ram_2p #(
        .WIDTH(RING_WORD_W),
        .DEPTH(CONTEXTS)
    ) u_store (
        .clk    (clk),
        .rst_n  (rst_n),
        .wr_en  (r_write && r_slot == STORE_INDEX_W'(unsigned'(s))),
        .wr_addr(r_tag.ctx),
        .wr_data(r_data),
        .rd_en  (read_valid),
        .rd_addr(read_ctx),
        .rd_data(read_words[s])
    );
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_response_in_step :
  assert property (@(posedge clk) disable iff (!rst_n) sent_valid[2] == tim_ring_rsp_valid);
  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      tim_ring_req_valid && !tim_ring_req_ready |=> tim_ring_req_valid && $stable(
      tim_ring_req
  ));
  a_no_double_event :
  assert property (@(posedge clk) disable iff (!rst_n) (take & advance_hit) == '0);
  a_taken_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(taken));
  a_taken_index :
  assert property (@(posedge clk) disable iff (!rst_n) taken != '0 |-> taken[taken_ctx]);
  a_store_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      advance_valid && advance_word |-> have[advance_ctx] != '0);
  for (genvar c = 0; c < CONTEXTS; c++) begin : g_assert
    a_have_within_ahead :
    assert property (@(posedge clk) disable iff (!rst_n) have[c] <= ahead[c]);
  end
`endif

endmodule
