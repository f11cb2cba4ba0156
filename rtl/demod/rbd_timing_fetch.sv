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
    input  logic             [           GEN_W-1:0]                  ctx_gen            [CONTEXTS],
    input  logic             [CFG.NUM_CARRIERS-1:0][   SCOUNT_W-1:0] sample_count,
    input  logic                                                     start_valid,
    input  rbd_tag_t                                                 start_tag,
    input  logic             [       CARRIER_W-1:0]                  start_carrier,
    input  logic             [        SCOUNT_W-1:0]                  start_position,
    input  logic             [        SCOUNT_W-1:0]                  start_end,
    output logic                                                     start_ready,
    input  logic                                                     advance_valid,
    input  logic             [        CTX_BITS-1:0]                  advance_ctx,
    input  logic                                                     advance_word,
    input  logic                                                     reach_valid,
    input  rbd_tag_t                                                 reach_tag,
    input  logic             [        SCOUNT_W-1:0]                  reach_value,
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
    output rbd_ring_status_e                                         error_status,
    output logic                                                     event_valid,
    output logic                                                     event_uncorrectable,
    output logic             [                 7:0]                  event_syndrome,
    output rbd_tag_t                                                 event_tag
);

  // ==========================================================================
  // Sizes and bounds
  // ==========================================================================

  localparam int REQUEST_DEPTH = 6;
  localparam int OUTSTANDING = 8;
  localparam int REQUEST_LEVEL_W = $clog2(REQUEST_DEPTH + 1);
  localparam int OUTSTANDING_LEVEL_W = $clog2(OUTSTANDING + 1);
  localparam int CARRIERS = int'(CFG.NUM_CARRIERS);
  localparam int WAKE_W = 12;
  localparam logic [SCOUNT_W-1:0] WAKE_SPAN = 1 << WAKE_W;

  localparam logic [SCOUNT_W-1:0] WORD_SAMPLES = RING_WORD_SAMPLES;
  localparam ahead_t SLOTS_FULL = AHEAD_W'(SLOTS);
  localparam ahead_t NEAR_WORDS = AHEAD_W'(2);
  localparam ahead_t FAR_WORDS = AHEAD_W'(3);

  typedef enum logic [1:0] {
    OP_REQUEST = 2'd0,
    OP_REACH   = 2'd1,
    OP_START   = 2'd2
  } op_e;

  // ==========================================================================
  // Per-context flags and counts
  // ==========================================================================

  // The counts run from the first word of the context's next job: words
  // requested (ahead) and words in the store (have). A request operation
  // counts as requested from its issue and is taken back if it finds no
  // word to request. A waiting context found its next word not yet in the
  // ring and sleeps until its carrier moves.
  logic   [CARRIER_W-1:0] ctx_carrier   [CONTEXTS];
  ahead_t                 ahead         [CONTEXTS];
  ahead_t                 have          [CONTEXTS];
  logic   [ CONTEXTS-1:0] done;
  logic   [ CONTEXTS-1:0] waiting;
  logic   [ CONTEXTS-1:0] want;
  logic   [ CONTEXTS-1:0] moved;
  logic   [ CONTEXTS-1:0] start_hit;
  logic   [ CONTEXTS-1:0] step;
  logic   [ CONTEXTS-1:0] written;
  logic   [ CONTEXTS-1:0] taken;
  logic   [ CONTEXTS-1:0] undone;
  logic   [ CONTEXTS-1:0] slept;
  logic   [ CONTEXTS-1:0] finished;
  logic   [ CONTEXTS-1:0] reached;

  // ==========================================================================
  // Carrier wake-up
  // ==========================================================================

  // The ingress moves a count by at most one ring word a clock, so the low
  // bits are enough to see that it moved
  logic   [   WAKE_W-1:0] last_count    [CARRIERS];
  logic   [ CARRIERS-1:0] carrier_moved;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int x = 0; x < CARRIERS; x++) last_count[x] <= '0;
    end else begin
      for (int x = 0; x < CARRIERS; x++) last_count[x] <= sample_count[x][WAKE_W-1:0];
    end
  end

  for (genvar x = 0; x < CARRIERS; x++) begin : g_carrier
    assign carrier_moved[x] = sample_count[x][WAKE_W-1:0] != last_count[x];
  end

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_context
    assign moved[c]     = carrier_moved[ctx_carrier[c]];
    assign start_hit[c] = start_valid && start_tag.ctx == CTX_BITS'(unsigned'(c));
    assign step[c]      = advance_valid && advance_word && advance_ctx == CTX_BITS'(unsigned'(c));
    assign want[c]      = active[c] && !done[c] && !waiting[c] && ahead[c] != SLOTS_FULL;
  end

  // ==========================================================================
  // Operation choice
  // ==========================================================================

  // A reach update from the loop goes first, because the loop cannot wait,
  // then a context's first word in the clock of its estimate, then a request
  // chosen in turn. The request queue has room for every request operation
  // in flight.
  logic                    reach_pending;
  rbd_tag_t                reach_pending_tag;
  logic     [SCOUNT_W-1:0] reach_pending_value;
  logic                    request_room;
  logic     [CONTEXTS-1:0] grant;
  logic     [CTX_BITS-1:0] grant_ctx;
  logic                    take;
  logic                    op_valid;
  op_e                     op_kind;
  logic     [CTX_BITS-1:0] op_ctx;
  rbd_tag_t                op_tag;
  logic     [SCOUNT_W-1:0] op_value;
  logic     [SCOUNT_W-1:0] op_start;
  logic                    op_read;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) reach_pending <= 1'b0;
    else reach_pending <= reach_valid;
  end

  always_ff @(posedge clk) begin
    reach_pending_tag   <= reach_tag;
    reach_pending_value <= reach_value;
  end

  rbd_rr_arbiter #(
      .N(CONTEXTS)
  ) u_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (request_room ? want : '0),
      .advance    (take),
      .grant      (grant),
      .grant_index(grant_ctx)
  );

  assign start_ready = !reach_pending;
  assign taken       = take ? grant : '0;
  assign take        = !reach_pending && !start_valid && request_room && want != '0;
  assign op_valid    = reach_pending || start_valid || take;
  assign op_read     = reach_pending || take;

  always_comb begin
    op_kind  = OP_REQUEST;
    op_ctx   = grant_ctx;
    op_tag   = '{ctx: grant_ctx, gen: ctx_gen[grant_ctx]};
    op_value = '0;
    op_start = start_position;
    if (reach_pending) begin
      op_kind  = OP_REACH;
      op_ctx   = reach_pending_tag.ctx;
      op_tag   = reach_pending_tag;
      op_value = reach_pending_value;
    end else if (start_valid) begin
      op_kind  = OP_START;
      op_ctx   = start_tag.ctx;
      op_tag   = start_tag;
      op_value = start_end;
    end
  end

  // ==========================================================================
  // Operation pipeline
  // ==========================================================================

  localparam int OP_STAGES = STATE_READ_LATENCY;

  logic     [OP_STAGES-1:0]               stage_valid;
  op_e                                    stage_kind  [OP_STAGES];
  logic     [OP_STAGES-1:0][CTX_BITS-1:0] stage_ctx;
  rbd_tag_t                               stage_tag   [OP_STAGES];
  logic     [OP_STAGES-1:0][SCOUNT_W-1:0] stage_value;
  logic     [OP_STAGES-1:0][SCOUNT_W-1:0] stage_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid[0] <= op_valid;
      for (int s = 1; s < OP_STAGES; s++) stage_valid[s] <= stage_valid[s-1];
    end
  end

  always_ff @(posedge clk) begin
    stage_kind[0]  <= op_kind;
    stage_ctx[0]   <= op_ctx;
    stage_tag[0]   <= op_tag;
    stage_value[0] <= op_value;
    stage_start[0] <= op_start;
    for (int s = 1; s < OP_STAGES; s++) begin
      stage_kind[s]  <= stage_kind[s-1];
      stage_ctx[s]   <= stage_ctx[s-1];
      stage_tag[s]   <= stage_tag[s-1];
      stage_value[s] <= stage_value[s-1];
      stage_start[s] <= stage_start[s-1];
    end
  end

  // ==========================================================================
  // Fetch state RAM
  // ==========================================================================

  // Every operation reads, updates and writes in the clock of its read data,
  // so the RAM itself forwards each write to every later read of the context
  logic                  state_rd_valid;
  logic   [CTX_BITS-1:0] state_rd_addr;
  fetch_t                state_rd_data;
  logic                  state_corrected;
  logic                  state_uncorrectable;
  logic   [         7:0] state_syndrome;
  logic                  state_write;
  fetch_t                state_wr_data;

  rbd_state_ram #(
      .WIDTH($bits(fetch_t)),
      .DEPTH(CONTEXTS)
  ) u_state (
      .clk             (clk),
      .rst_n           (rst_n),
      .rd_en           (op_read),
      .rd_addr         (op_ctx),
      .rd_valid        (state_rd_valid),
      .rd_valid_addr   (state_rd_addr),
      .rd_data         (state_rd_data),
      .rd_corrected    (state_corrected),
      .rd_uncorrectable(state_uncorrectable),
      .rd_syndrome     (state_syndrome),
      .wr_en           (state_write),
      .wr_addr         (stage_ctx[OP_STAGES-1]),
      .wr_data         (state_wr_data)
  );

  // ==========================================================================
  // Stage C: bounds, decision and write-back
  // ==========================================================================

  logic                    c_valid;
  op_e                     c_kind;
  logic     [CTX_BITS-1:0] c_ctx;
  rbd_tag_t                c_tag;
  logic                    c_read;
  logic                    c_current;
  logic                    c_live;
  logic                    c_bad;
  word_t                   c_word;
  logic     [SCOUNT_W-1:0] c_reach;
  logic     [SCOUNT_W-1:0] c_bound;
  logic     [SCOUNT_W-1:0] c_next_reach;
  logic     [SCOUNT_W-1:0] c_count;
  logic                    c_past;
  logic                    c_ready;
  logic                    c_fire;
  logic                    c_sleep;

  assign c_valid = stage_valid[OP_STAGES-1];
  assign c_kind = stage_kind[OP_STAGES-1];
  assign c_ctx = stage_ctx[OP_STAGES-1];
  assign c_tag = stage_tag[OP_STAGES-1];
  assign c_read = c_kind != OP_START;
  assign c_current = c_valid && ctx_gen[c_ctx] == c_tag.gen;
  assign c_live = c_current && active[c_ctx];
  assign c_bad = c_live && c_read && state_uncorrectable;
  assign c_count = sample_count[ctx_carrier[c_ctx]];

  // A start reads nothing, and its reach is the burst end. A reach from the
  // loop counts only where it lies below the one held, so the reach never
  // passes the burst end. Taps from the end on read zero, so a context
  // waits for no sample past its own burst.
  always_comb begin
    c_word  = state_rd_data.word;
    c_reach = state_rd_data.reach;
    c_bound = state_rd_data.reach;
    if (c_kind == OP_START) begin
      c_word  = first_word(stage_start[OP_STAGES-1]);
      c_reach = stage_value[OP_STAGES-1];
      c_bound = stage_value[OP_STAGES-1];
    end else if (c_kind == OP_REACH) begin
      c_bound = stage_value[OP_STAGES-1];
    end
  end

  // The word is wanted if some tap can use it, and can be read once the
  // ring holds the whole word or every sample up to the lower reach. Each
  // test is made against both reaches, which keeps the choice of the lower
  // one off the path of the decision.
  always_comb begin
    logic [SCOUNT_W-1:0] word_start;
    logic [SCOUNT_W-1:0] beyond;
    logic [SCOUNT_W-1:0] beyond_bound;
    logic [SCOUNT_W-1:0] whole_margin;
    logic [SCOUNT_W-1:0] reach_margin;
    logic [SCOUNT_W-1:0] bound_margin;
    logic [SCOUNT_W-1:0] lower;
    word_start   = {c_word, 2'b00};
    beyond       = word_start - c_reach;
    beyond_bound = word_start - c_bound;
    whole_margin = c_count - (word_start + WORD_SAMPLES);
    reach_margin = c_count - c_reach;
    bound_margin = c_count - c_bound;
    lower        = c_bound - c_reach;
    c_past       = !beyond[SCOUNT_W-1] || !beyond_bound[SCOUNT_W-1];
    c_ready      = !whole_margin[SCOUNT_W-1] || !reach_margin[SCOUNT_W-1] ||
        !bound_margin[SCOUNT_W-1];
    c_next_reach = lower[SCOUNT_W-1] ? c_bound : c_reach;
  end

  assign c_fire = c_live && !c_bad && c_kind == OP_REQUEST && !c_past && c_ready;
  assign c_sleep = c_live && !c_bad && c_kind == OP_REQUEST && !c_past && !c_ready;

  // A corrected word goes back even when nothing else changed
  assign state_write = c_live && !c_bad && (c_fire || c_kind != OP_REQUEST || state_corrected);

  always_comb begin
    state_wr_data.word  = c_fire ? c_word + 1'b1 : c_word;
    state_wr_data.reach = c_next_reach;
  end

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_decision
    logic here;
    assign here        = c_ctx == CTX_BITS'(unsigned'(c));
    assign undone[c]   = c_current && c_kind == OP_REQUEST && !c_fire && here;
    assign slept[c]    = c_sleep && here;
    assign finished[c] = c_live && !c_bad && c_kind != OP_START && c_past && here;
    assign reached[c]  = c_live && !c_bad && c_kind == OP_REACH && !c_past && here;
  end

  // ==========================================================================
  // Flag and count updates
  // ==========================================================================

  always_ff @(posedge clk) begin
    for (int c = 0; c < CONTEXTS; c++) begin
      if (start_hit[c]) ctx_carrier[c] <= start_carrier;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done    <= '0;
      waiting <= '0;
      for (int c = 0; c < CONTEXTS; c++) begin
        ahead[c] <= '0;
        have[c]  <= '0;
      end
    end else begin
      for (int c = 0; c < CONTEXTS; c++) begin
        if (start_hit[c]) begin
          done[c]    <= 1'b0;
          waiting[c] <= 1'b0;
          ahead[c]   <= '0;
          have[c]    <= '0;
        end else begin
          if (finished[c]) done[c] <= 1'b1;

          // Going to sleep wins over a wake-up in the same clock, because
          // the decision saw this clock's count
          if (slept[c]) waiting[c] <= 1'b1;
          else if (moved[c] || reached[c]) waiting[c] <= 1'b0;

          ahead[c] <= ahead[c] + AHEAD_W'(taken[c]) - AHEAD_W'(undone[c]) - AHEAD_W'(step[c]);
          have[c]  <= have[c] + AHEAD_W'(written[c]) - AHEAD_W'(step[c]);
        end
      end
    end
  end

  // A job reads the first word of its strobe and the next. Once the state
  // is written back two words suffice. A job that issues before its
  // predecessor's write-back still counts from the previous strobe's first
  // word, and three words from there cover both wherever the strobe moved.
  for (genvar c = 0; c < CONTEXTS; c++) begin : g_ready
    logic all_in;
    assign all_in        = have[c] == ahead[c] && done[c];
    assign words_near[c] = have[c] >= NEAR_WORDS || all_in;
    assign words_far[c]  = have[c] >= FAR_WORDS || all_in;
  end

  // ==========================================================================
  // Request queue
  // ==========================================================================

  logic                                queue_ready;
  logic                                queue_valid;
  rbd_ring_req_t                       queue_in;
  rbd_ring_req_t                       queue_out;
  logic          [REQUEST_LEVEL_W-1:0] queue_level;
  logic          [REQUEST_LEVEL_W-1:0] requests_in_flight;
  logic                                outstanding_room;
  logic                                accept;

  always_comb begin
    requests_in_flight = '0;
    for (int s = 0; s < OP_STAGES; s++) begin
      requests_in_flight = requests_in_flight +
          REQUEST_LEVEL_W'(stage_valid[s] && stage_kind[s] == OP_REQUEST);
    end
  end

  assign request_room = REQUEST_LEVEL_W'(unsigned'(REQUEST_DEPTH)) - queue_level >
      requests_in_flight;

  always_comb begin
    queue_in.tag     = c_tag;
    queue_in.carrier = ctx_carrier[c_ctx];
    queue_in.word    = c_word;
  end

  rbd_fifo #(
      .T    (rbd_ring_req_t),
      .DEPTH(REQUEST_DEPTH)
  ) u_requests (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (c_fire),
      .in_ready (queue_ready),
      .in_data  (queue_in),
      .out_valid(queue_valid),
      .out_ready(accept),
      .out_data (queue_out),
      .level    (queue_level)
  );

  // A request is shown only while its response has a place to land, which
  // can only grow until the ring takes it, so a shown request stays shown
  assign tim_ring_req_valid = queue_valid && outstanding_room;
  assign tim_ring_req       = queue_out;
  assign accept             = tim_ring_req_valid && tim_ring_req_ready;

  // ==========================================================================
  // Responses
  // ==========================================================================

  // The ring answers in order after any number of clocks, so the store slot
  // of each request waits in a queue for its response
  logic                                       slot_valid;
  logic             [      STORE_INDEX_W-1:0] slot_head;
  logic             [OUTSTANDING_LEVEL_W-1:0] unused_slot_level;
  logic                                       r_valid;
  logic             [      STORE_INDEX_W-1:0] r_slot;
  rbd_tag_t                                   r_tag;
  logic             [        RING_WORD_W-1:0] r_data;
  rbd_ring_status_e                           r_status;
  logic                                       r_live;
  logic                                       r_write;

  rbd_fifo #(
      .T    (logic [STORE_INDEX_W-1:0]),
      .DEPTH(OUTSTANDING)
  ) u_slots (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (accept),
      .in_ready (outstanding_room),
      .in_data  (queue_out.word[STORE_INDEX_W-1:0]),
      .out_valid(slot_valid),
      .out_ready(tim_ring_rsp_valid),
      .out_data (slot_head),
      .level    (unused_slot_level)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) r_valid <= 1'b0;
    else r_valid <= tim_ring_rsp_valid;
  end

  always_ff @(posedge clk) begin
    r_slot   <= slot_head;
    r_tag    <= tim_ring_rsp.tag;
    r_data   <= tim_ring_rsp.data;
    r_status <= tim_ring_rsp.status;
  end

  assign r_live  = r_valid && active[r_tag.ctx] && ctx_gen[r_tag.ctx] == r_tag.gen;
  assign r_write = r_live && r_status == RING_OK;

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_written
    assign written[c] = r_write && r_tag.ctx == CTX_BITS'(unsigned'(c));
  end

  assign error_valid         = r_live && r_status != RING_OK;
  assign error_tag           = r_tag;
  assign error_status        = r_status;

  // ==========================================================================
  // State errors
  // ==========================================================================

  assign event_valid         = c_live && c_read && (state_corrected || state_uncorrectable);
  assign event_uncorrectable = state_uncorrectable;
  assign event_syndrome      = state_syndrome;
  assign event_tag           = c_tag;

  // ==========================================================================
  // Word store, one RAM per slot
  // ==========================================================================

  // Word w of a context sits in slot w mod 4, so the samples read for a job
  // are indexed by the low four bits of the sample number
  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    rbd_ram_2p #(
        .WIDTH       (RING_WORD_W),
        .DEPTH       (CONTEXTS),
        .SIZE_LATENCY(1'b1)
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
  a_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n) tim_ring_rsp_valid |-> slot_valid);
  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      tim_ring_req_valid && !tim_ring_req_ready |=> tim_ring_req_valid && $stable(
      tim_ring_req
  ));
  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) c_fire |-> queue_ready);
  a_read_in_step :
  assert property (@(posedge clk) disable iff (!rst_n) state_rd_valid == (c_valid && c_read));
  a_read_address :
  assert property (@(posedge clk) disable iff (!rst_n) state_rd_valid |-> state_rd_addr == c_ctx);
  for (genvar x = 0; x < CARRIERS; x++) begin : g_assert_carrier
    a_count_moves_slowly :
    assert property (@(posedge clk) disable iff (!rst_n) sample_count[x] - $past(
        sample_count[x]
    ) < WAKE_SPAN);
  end
  a_store_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      advance_valid && advance_word |-> have[advance_ctx] != '0);
  for (genvar c = 0; c < CONTEXTS; c++) begin : g_assert
    a_have_within_ahead :
    assert property (@(posedge clk) disable iff (!rst_n) have[c] <= ahead[c]);
    a_ahead_bounded :
    assert property (@(posedge clk) disable iff (!rst_n) ahead[c] <= SLOTS_FULL);
  end
`endif

endmodule
