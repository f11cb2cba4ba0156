// ============================================================================
// rbd_scheduler.sv : plan walk, entry validation and burst start queues
// ============================================================================

module rbd_scheduler
  import rbd_pkg::*;
#(
    parameter rbd_cfg_t CFG         = RBD_CFG_DEFAULT,
    parameter type      sched_req_t = rbd_sched_req_t,
    parameter type      walk_rsp_t  = rbd_plan_walk_t
) (
    input logic      clk,
    input logic      rst_n,
    input rbd_ctrl_t ctrl,

    // Time base
    input  logic [      SLOT_W-1:0] slot_count,
    input  logic                    sf_pulse,
    output logic [SLOT_INDEX_W-1:0] slot_index,

    // Carrier state from the ingress
    input logic [        SCOUNT_W-1:0] sample_count   [CFG.NUM_CARRIERS],
    input logic [        SCOUNT_W-1:0] slot_base      [CFG.NUM_CARRIERS],
    input logic [          SLOT_W-1:0] slot_base_slot [CFG.NUM_CARRIERS],
    input logic [CFG.NUM_CARRIERS-1:0] slot_base_valid,
    input logic [CFG.NUM_CARRIERS-1:0] stall,

    // Plan table walk port
    output logic                    walk_req_valid,
    input  logic                    walk_req_ready,
    output logic      [ENTRY_W-1:0] walk_req,
    input  logic                    walk_rsp_valid,
    input  walk_rsp_t               walk_rsp,
    input  logic      [COUNT_W-1:0] active_count,
    output logic                    flush_done,

    // Requests to the context manager
    output logic       sched_req_valid,
    input  logic       sched_req_ready,
    output sched_req_t sched_req
);

  // ==========================================================================
  // Sizes and code tables
  // ==========================================================================

  localparam int CARRIERS = int'(CFG.NUM_CARRIERS);
  localparam int QUEUE_DEPTH = 4;
  localparam int QUEUE_PTR_W = $clog2(QUEUE_DEPTH);
  localparam int QUEUE_SLOTS = CARRIERS * QUEUE_DEPTH;
  localparam int QUEUE_ADDR_W = $clog2(QUEUE_SLOTS);
  localparam int OUT_DEPTH = 4;
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int DESC_W = $bits(rbd_desc_t);
  localparam int LIFTING_SIZES = 18;
  localparam int RECIP_SHIFT = 21;
  localparam int RECIP_W = 16;
  localparam int QUOTIENT_W = 8;
  localparam int DATA_COLUMNS = 10;
  localparam int CODE_COLUMNS = 50;
  localparam int PUNCTURED_COLUMNS = 2;
  localparam int MIN_ROWS = 4;
  localparam int MAX_ROWS = 42;
  localparam int MIN_PAYLOAD_BYTES = MIN_PAYLOAD_BITS / 8;
  localparam int MAX_PAYLOAD_BYTES = MAX_PAYLOAD_BITS / 8;
  localparam int MAX_RATE_INDEX = 8;
  localparam int RATE_FRACTION = 5;  // rate limits are 1/5 and 4/5
  localparam int RATE_UPPER = 4;

  // NR choice of Kb for base graph 2, by K'
  localparam int KB_10_ABOVE = 640;
  localparam int KB_9_ABOVE = 560;
  localparam int KB_8_ABOVE = 192;

  localparam logic [1:0] MOD_RESERVED = 2'd3;
  localparam int QM_QPSK = 2;
  localparam int QM_8PSK = 3;
  localparam int QM_16APSK = 4;

  localparam logic [RATE_W-1:0] RATE_INDEX_3_4 = RATE_W'(unsigned'(7));
  localparam logic [RATE_W-1:0] RATE_INDEX_4_5 = RATE_W'(unsigned'(8));
  localparam logic [RATIO_W-1:0] RATIO_LOW_RATES = RATIO_W'(unsigned'(101));
  localparam logic [RATIO_W-1:0] RATIO_RATE_3_4 = RATIO_W'(unsigned'(91));
  localparam logic [RATIO_W-1:0] RATIO_RATE_4_5 = RATIO_W'(unsigned'(88));

  // Base graph 2 lifting sizes for 256 to 1,536 payload bits. The case arms
  // assign and one return follows, because Verilator 5.052 does not count a
  // case arm that returns in line coverage.
  function automatic int lifting_size(int index);
    int size;
    case (index)
      0: size = 36;
      1: size = 40;
      2: size = 44;
      3: size = 48;
      4: size = 52;
      5: size = 56;
      6: size = 60;
      7: size = 64;
      8: size = 72;
      9: size = 80;
      10: size = 88;
      11: size = 96;
      12: size = 104;
      13: size = 112;
      14: size = 120;
      15: size = 128;
      16: size = 144;
      default: size = 160;
    endcase
    return size;
  endfunction

  // Rounded-up reciprocal, exact for floor division of any 13-bit value
  function automatic int lifting_recip(int index);
    return ((1 << RECIP_SHIFT) + lifting_size(index) - 1) / lifting_size(index);
  endfunction

  // 16APSK ring ratio, UQ3.5
  function automatic logic [RATIO_W-1:0] ring_ratio_of(logic [RATE_W-1:0] rate);
    logic [RATIO_W-1:0] ratio;
    case (rate)
      RATE_INDEX_3_4: ratio = RATIO_RATE_3_4;
      RATE_INDEX_4_5: ratio = RATIO_RATE_4_5;
      default:        ratio = RATIO_LOW_RATES;
    endcase
    return ratio;
  endfunction

  // ==========================================================================
  // Time base
  // ==========================================================================

  // Entries of the old plan still walked during a flush keep the old base
  logic [SLOT_W-1:0] sf_base;
  logic [SLOT_W-1:0] sf_base_previous;
  logic              flushing;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sf_base          <= '0;
      sf_base_previous <= '0;
    end else if (sf_pulse && !flushing) begin
      sf_base          <= slot_count;
      sf_base_previous <= sf_base;
    end
  end

  assign slot_index = SLOT_INDEX_W'(slot_count - sf_base);

  // ==========================================================================
  // Walk pipeline
  // ==========================================================================

  typedef struct packed {
    logic [ENTRY_W-1:0]                     entry;
    logic [PLAN_WORDS-1:0][PLAN_WORD_W-1:0] word;
    rbd_plan_ecc_t                          plan_ecc;
    logic                                   ecc_error;
    logic                                   range_error;
    logic                                   carrier_error;
    logic                                   length_error;
    logic                                   rate_error;
    logic [CARRIER_W-1:0]                   carrier;
    logic [SLOT_INDEX_W-1:0]                slot_index;
    logic [SLOT_W-1:0]                      slot;
    logic [OFFSET_W-1:0]                    offset;
    logic [DLEN_W-1:0]                      data_len;
    logic [SYMLEN_W:0]                      burst_len;
    logic [1:0]                             modulation;
    logic [2:0]                             qm;
    logic [RATE_W-1:0]                      rate_index;
    logic [PAYLOAD_BYTES_W-1:0]             payload_bytes;
    logic [KB_W-1:0]                        kb;
    logic [KBITS_W-1:0]                     k_prime;
    logic [E_W-1:0]                         e;
    logic [ZC_INDEX_W-1:0]                  zc_index;
    logic [ZC_W-1:0]                        zc;
    logic [KBITS_W-1:0]                     k;
    logic [KBITS_W-1:0]                     filler;
    logic [NCB_W-1:0]                       ncb;
    logic [NCB_W-1:0]                       last;
    logic [RECIP_W-1:0]                     recip;
    logic [QUOTIENT_W-1:0]                  quotient;
  } walk_t;

  localparam int STAGES = 6;

  logic  [ STAGES-1:0] stage_valid;
  logic  [ STAGES-1:0] stage_move;
  walk_t               stage        [STAGES];
  walk_t               stage_next   [STAGES];
  logic                final_accept;

  // Walk position and read issue. Entries come back in order from the plan
  // table's response register into a queue, whose room the reads in flight
  // reserve, so that a stalled walk never loses or reads again an entry.
  // The queue holds the four clocks from a read to its entry's turn for
  // stage 0 and one more, so the walk keeps one entry per clock without the
  // stage chain reaching the read.
  localparam int WALK_DEPTH = 5;

  logic           [COUNT_W-1:0] walk_head;
  logic           [COUNT_W-1:0] issue_index;
  logic           [COUNT_W-1:0] walk_outstanding;
  logic                         walk_pop;
  logic                         walk_in_ready;
  logic                         walk_out_valid;
  walk_rsp_t                    walk_out;
  logic [$clog2(WALK_DEPTH+1)-1:0] unused_walk_level;

  assign walk_outstanding = issue_index - walk_head;
  assign walk_req_valid   = issue_index < active_count
      && walk_outstanding < COUNT_W'(unsigned'(WALK_DEPTH));
  assign walk_req         = ENTRY_W'(issue_index);
  assign walk_pop         = walk_out_valid && (!stage_valid[0] || stage_move[0]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_head   <= '0;
      issue_index <= '0;
    end else if (flush_done) begin
      walk_head   <= '0;
      issue_index <= '0;
    end else begin
      if (walk_req_valid && walk_req_ready) issue_index <= issue_index + 1'b1;
      if (walk_pop) walk_head <= walk_head + 1'b1;
    end
  end

  rbd_fifo #(
      .T    (walk_rsp_t),
      .DEPTH(WALK_DEPTH)
  ) u_walk_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (walk_rsp_valid),
      .in_ready (walk_in_ready),
      .in_data  (walk_rsp),
      .out_valid(walk_out_valid),
      .out_ready(walk_pop),
      .out_data (walk_out),
      .level    (unused_walk_level)
  );

  // Stage 0: entry index and uncorrectable words
  always_comb begin
    stage_next[0]           = '0;
    stage_next[0].entry     = ENTRY_W'(walk_head);
    stage_next[0].word      = walk_out.word;
    stage_next[0].plan_ecc  = walk_out.ecc;
    stage_next[0].ecc_error = |walk_out.ecc.unknown;
  end

  // Stage 1: fields, range checks, length, K' and Kb
  always_comb begin
    walk_t s;
    s = stage[0];

    // Fields of an uncorrectable word are reported as zero
    for (int w = 0; w < PLAN_WORDS; w++) begin
      if (s.plan_ecc.unknown[w]) s.word[w] = '0;
    end

    s.slot_index = s.word[0][PE0_SLOT_LSB+:SLOT_INDEX_W];
    s.offset = s.word[0][PE0_OFFSET_LSB+:OFFSET_W];
    s.carrier = s.word[0][PE0_CARRIER_LSB+:CARRIER_W];
    s.data_len = s.word[1][PE1_DLEN_LSB+:DLEN_W];
    s.modulation = s.word[1][PE1_MOD_LSB+:2];
    s.rate_index = s.word[1][PE1_RATE_LSB+:RATE_W];
    s.payload_bytes = s.word[1][PE1_BYTES_LSB+:PAYLOAD_BYTES_W];
    s.slot = (flushing ? sf_base_previous : sf_base) + SLOT_W'(s.slot_index);

    s.range_error = s.modulation == MOD_RESERVED || s.rate_index > RATE_W'(unsigned'(MAX_RATE_INDEX))
        || s.payload_bytes < PAYLOAD_BYTES_W'(unsigned'(MIN_PAYLOAD_BYTES))
        || s.payload_bytes > PAYLOAD_BYTES_W'(unsigned'(MAX_PAYLOAD_BYTES))
        || s.word[1][PLAN_WORD_W-1:PE1_RSVD_LSB] != '0 || s.word[3] != '0;
    s.carrier_error = !ctrl.carrier_enable[s.carrier];

    s.burst_len = (SYMLEN_W + 1)'(unsigned'(PREAMBLE_SYMBOLS)) + (SYMLEN_W + 1)'(s.data_len)
        + (SYMLEN_W + 1)'({(s.data_len + DLEN_W'(unsigned'(SEGMENT_SYMBOLS - 1))) >> $clog2(
        SEGMENT_SYMBOLS), 1'b0});
    s.length_error = s.data_len == '0 || s.burst_len > (SYMLEN_W + 1)'(unsigned'(MAX_BURST_SYMBOLS));

    if (s.modulation == MOD_8PSK) begin
      s.qm = 3'(unsigned'(QM_8PSK));
      s.e  = E_W'({s.data_len, 1'b0}) + E_W'(s.data_len);
    end else if (s.modulation == MOD_16APSK) begin
      s.qm = 3'(unsigned'(QM_16APSK));
      s.e  = {s.data_len, 2'b00};
    end else begin
      s.qm = 3'(unsigned'(QM_QPSK));
      s.e  = E_W'({s.data_len, 1'b0});
    end

    s.k_prime = {s.payload_bytes, 3'b000} + KBITS_W'(unsigned'(CRC_BITS));
    if (s.k_prime > KBITS_W'(unsigned'(KB_10_ABOVE))) s.kb = KB_W'(unsigned'(10));
    else if (s.k_prime > KBITS_W'(unsigned'(KB_9_ABOVE))) s.kb = KB_W'(unsigned'(9));
    else if (s.k_prime > KBITS_W'(unsigned'(KB_8_ABOVE))) s.kb = KB_W'(unsigned'(8));
    else s.kb = KB_W'(unsigned'(6));
    stage_next[1] = s;
  end

  // Stage 2: rate check and lifting size
  always_comb begin
    walk_t                     s;
    logic  [      KBITS_W+2:0] rate_k;
    logic  [          E_W+2:0] rate_e;
    logic  [LIFTING_SIZES-1:0] fits;
    s = stage[1];
    rate_k = (KBITS_W + 3)'(s.k_prime) * (KBITS_W + 3)'(unsigned'(RATE_FRACTION));
    rate_e = (E_W + 3)'(s.e);
    s.rate_error = (E_W + 3)'(rate_k) < rate_e
        || (E_W + 3)'(rate_k) > rate_e * (E_W + 3)'(unsigned'(RATE_UPPER));
    for (int i = 0; i < LIFTING_SIZES; i++) begin
      fits[i] = (KBITS_W + 1)'(s.kb) * (KBITS_W + 1)'(unsigned'(lifting_size(i))) >=
          (KBITS_W + 1)'(s.k_prime);
    end
    s.zc_index = ZC_INDEX_W'(unsigned'(LIFTING_SIZES - 1));
    for (int i = LIFTING_SIZES - 1; i >= 0; i--) begin
      if (fits[i]) s.zc_index = ZC_INDEX_W'(unsigned'(i));
    end
    s.zc          = ZC_W'(unsigned'(lifting_size(int'(s.zc_index))));
    stage_next[2] = s;
  end

  // Stage 3: K, filler, Ncb and the last circular buffer position
  always_comb begin
    walk_t         s;
    logic  [E_W:0] span;
    s        = stage[2];
    s.k      = KBITS_W'(s.zc) * KBITS_W'(unsigned'(DATA_COLUMNS));
    s.filler = s.k - s.k_prime;
    s.ncb    = NCB_W'(s.zc) * NCB_W'(unsigned'(CODE_COLUMNS));
    span     = (E_W + 1)'(s.e) + (E_W + 1)'(s.filler);
    s.last   = span <= (E_W + 1)'(s.ncb) ? NCB_W'(span - 1'b1) : s.ncb - 1'b1;
    s.recip  = '0;
    for (int i = 0; i < LIFTING_SIZES; i++) begin
      if (s.zc_index == ZC_INDEX_W'(unsigned'(i))) s.recip = RECIP_W'(unsigned'(lifting_recip(i)));
    end
    stage_next[3] = s;
  end

  // Stage 4: floor(last / Zc) by reciprocal
  always_comb begin
    walk_t                     s;
    logic  [NCB_W+RECIP_W-1:0] product;
    s             = stage[3];
    product       = (NCB_W + RECIP_W)'(s.last) * (NCB_W + RECIP_W)'(s.recip);
    s.quotient    = QUOTIENT_W'(product >> RECIP_SHIFT);
    stage_next[4] = s;
  end

  // Stage 5 only holds the entry for the queue decision
  assign stage_next[5] = stage[4];

  // Elastic stages
  always_comb begin
    stage_move[STAGES-1] = stage_valid[STAGES-1] && final_accept;
    for (int k = STAGES - 2; k >= 0; k--) begin
      stage_move[k] = stage_valid[k] && (!stage_valid[k+1] || stage_move[k+1]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      if (!stage_valid[0] || stage_move[0]) stage_valid[0] <= walk_pop;
      for (int k = 1; k < STAGES; k++) begin
        if (!stage_valid[k] || stage_move[k]) stage_valid[k] <= stage_move[k-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!stage_valid[0] || stage_move[0]) stage[0] <= stage_next[0];
    for (int k = 1; k < STAGES; k++) begin
      if (!stage_valid[k] || stage_move[k]) stage[k] <= stage_next[k];
    end
  end

  // ==========================================================================
  // Walk result
  // ==========================================================================

  walk_t                    result;
  logic                     result_invalid;
  rbd_reason_e              result_reason;
  rbd_desc_t                result_desc;
  logic        [ROWS_W-1:0] result_rows;

  assign result = stage[STAGES-1];

  always_comb begin
    result_invalid = 1'b1;
    if (result.ecc_error) result_reason = RSN_PLAN_ECC;
    else if (result.range_error) result_reason = RSN_PLAN_RANGE;
    else if (result.carrier_error) result_reason = RSN_PLAN_CARRIER;
    else if (result.length_error) result_reason = RSN_PLAN_LENGTH;
    else if (result.rate_error) result_reason = RSN_PLAN_RATE;
    else begin
      result_reason  = RSN_NONE;
      result_invalid = 1'b0;
    end

    // rows = floor(last / Zc) + 2 - 10 + 1, within 4..42
    if (result.quotient < QUOTIENT_W'(unsigned'(MIN_ROWS + DATA_COLUMNS - PUNCTURED_COLUMNS - 1))) begin
      result_rows = ROWS_W'(unsigned'(MIN_ROWS));
    end else if (result.quotient > QUOTIENT_W'(unsigned'(MAX_ROWS + DATA_COLUMNS - PUNCTURED_COLUMNS - 1))) begin
      result_rows = ROWS_W'(unsigned'(MAX_ROWS));
    end else begin
      result_rows = ROWS_W'(result.quotient - QUOTIENT_W'(unsigned'(DATA_COLUMNS - PUNCTURED_COLUMNS - 1)));
    end

    result_desc               = '0;
    result_desc.entry         = result.entry;
    result_desc.carrier       = result.carrier;
    result_desc.slot_index    = result.slot_index;
    result_desc.slot          = result.slot;
    result_desc.offset        = result.offset;
    result_desc.data_len      = result.data_len;
    result_desc.burst_len     = SYMLEN_W'(result.burst_len);
    result_desc.modulation    = rbd_mod_e'(result.modulation);
    result_desc.qm            = result.qm;
    result_desc.rate_index    = result.rate_index;
    result_desc.ring_ratio    = ring_ratio_of(result.rate_index);
    result_desc.payload_bytes = result.payload_bytes;
    result_desc.terminal      = result.word[2][PE2_TERMINAL_LSB+:TERMINAL_W];
    result_desc.amplitude     = result.word[2][PE2_AMP_LSB+:AMP_W];
    result_desc.code.zc_index = result.zc_index;
    result_desc.code.zc       = result.zc;
    result_desc.code.kb       = result.kb;
    result_desc.code.k_prime  = result.k_prime;
    result_desc.code.k        = result.k;
    result_desc.code.filler   = result.filler;
    result_desc.code.ncb      = result.ncb;
    result_desc.code.e        = result.e;
    result_desc.code.rows     = result_rows;
  end

  // ==========================================================================
  // Carrier queues
  // ==========================================================================

  logic [ QUEUE_PTR_W-1:0] queue_head  [   CARRIERS];
  logic [   QUEUE_PTR_W:0] queue_count [   CARRIERS];
  logic [      SLOT_W-1:0] queue_slot  [QUEUE_SLOTS];
  logic [    OFFSET_W-1:0] queue_offset[QUEUE_SLOTS];
  logic [    SYMLEN_W-1:0] queue_len   [QUEUE_SLOTS];

  logic                    queue_push;
  logic [QUEUE_ADDR_W-1:0] push_addr;
  logic                    queue_room;

  assign queue_room = queue_count[result.carrier] < (QUEUE_PTR_W + 1)'(unsigned'(QUEUE_DEPTH));
  assign push_addr = {
    result.carrier, queue_head[result.carrier] + QUEUE_PTR_W'(queue_count[result.carrier])
  };

  // Walk reports share the output with queue events
  logic                   report_push;
  logic [OUT_COUNT_W-1:0] out_count;
  logic                   event_stage_valid;
  logic                   event_issue;

  assign report_push  = stage_valid[STAGES-1] && (flushing || result_invalid)
      && !event_stage_valid && out_count < OUT_COUNT_W'(unsigned'(OUT_DEPTH));
  assign queue_push = stage_valid[STAGES-1] && !flushing && !result_invalid && queue_room;
  assign final_accept = report_push || queue_push;

  // Head evaluation, one clock behind the queue state. A carrier whose head
  // was just taken is skipped for one clock, because its flags still belong
  // to the old head. Slot and sample counts wrap, so every compare takes the
  // sign of their difference.
  logic [CARRIERS-1:0] head_nonempty;
  logic [CARRIERS-1:0] head_known;
  logic [CARRIERS-1:0] head_reached;
  logic [CARRIERS-1:0] head_passed;
  logic [SCOUNT_W-1:0] head_start    [CARRIERS];
  logic [SYMLEN_W-1:0] head_len      [CARRIERS];
  logic [CARRIERS-1:0] recent;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_nonempty <= '0;
      head_known    <= '0;
      head_reached  <= '0;
      head_passed   <= '0;
    end else begin
      for (int c = 0; c < CARRIERS; c++) begin
        logic [QUEUE_ADDR_W-1:0] addr;
        logic [SLOT_W-1:0] slot_ahead;
        addr = {CARRIER_W'(unsigned'(c)), queue_head[c]};
        slot_ahead = slot_count - queue_slot[addr];
        head_nonempty[c] <= queue_count[c] != '0;
        head_known[c]    <= slot_base_valid[c] && slot_base_slot[c] == queue_slot[addr];
        head_reached[c]  <= !slot_ahead[SLOT_W-1];
        head_passed[c]   <= !slot_ahead[SLOT_W-1] && slot_ahead != '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < CARRIERS; c++) begin
      head_start[c] <= slot_base[c] + SCOUNT_W'({queue_offset[{CARRIER_W'(c), queue_head[c]}], 1'b0});
      head_len[c] <= queue_len[{CARRIER_W'(unsigned'(c)), queue_head[c]}];
    end
  end

  // ==========================================================================
  // Queue events
  // ==========================================================================

  typedef enum logic [1:0] {
    EVENT_START,
    EVENT_MISSED,
    EVENT_STALL,
    EVENT_FLUSH
  } event_e;

  logic   [ CARRIERS-1:0] head_due;
  logic   [ CARRIERS-1:0] head_overlap;
  logic   [ CARRIERS-1:0] event_request;
  logic   [ CARRIERS-1:0] event_grant;
  logic   [CARRIER_W-1:0] event_carrier;
  logic   [ SCOUNT_W-1:0] last_end      [CARRIERS];
  logic   [ CARRIERS-1:0] last_end_valid;
  logic   [ CARRIERS-1:0] last_end_old;
  logic   [ SCOUNT_W-1:0] samples_seen  [CARRIERS];
  event_e                 event_kind;

  // The sample counts are registered at the port to keep the input off the
  // event arbiter, so a start is seen one clock after its first sample
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < CARRIERS; c++) samples_seen[c] <= '0;
    end else begin
      for (int c = 0; c < CARRIERS; c++) samples_seen[c] <= sample_count[c];
    end
  end

  // The last burst end of a carrier is forgotten once the carrier is a
  // quarter of the count range past it, which no sample step can jump over,
  // so a stale end never reaches the half range and looks ahead again.
  always_comb begin
    for (int c = 0; c < CARRIERS; c++) begin
      logic [SCOUNT_W-1:0] start_passed;
      logic [SCOUNT_W-1:0] start_after_end;
      start_passed = samples_seen[c] - head_start[c];
      start_after_end = head_start[c] - last_end[c];
      head_due[c] = head_nonempty[c] && head_known[c] && !start_passed[SCOUNT_W-1]
          && start_passed != '0;
      head_overlap[c] = last_end_valid[c] && start_after_end[SCOUNT_W-1];
      last_end_old[c] = 2'((samples_seen[c] - last_end[c]) >> (SCOUNT_W - 2)) == 2'b01;
      event_request[c] = head_nonempty[c] && !recent[c] && (flushing || head_due[c]
          || head_passed[c] || (head_reached[c] && (stall[c] || !ctrl.carrier_enable[c])));
    end
  end

  rbd_rr_arbiter #(
      .N(CARRIERS)
  ) u_event_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (event_request),
      .advance    (event_issue),
      .grant      (event_grant),
      .grant_index(event_carrier)
  );

  assign event_issue = |event_request
      && out_count + OUT_COUNT_W'(report_push) < OUT_COUNT_W'(unsigned'(OUT_DEPTH));

  always_comb begin
    if (flushing) event_kind = EVENT_FLUSH;
    else if (head_due[event_carrier]) event_kind = EVENT_START;
    else if (head_passed[event_carrier]) event_kind = EVENT_MISSED;
    else event_kind = EVENT_STALL;
  end

  // Descriptor store
  localparam int DESC_LATENCY = ram_read_latency(DESC_W, QUEUE_SLOTS);

  logic [DESC_W-1:0] desc_read;

  rbd_ram_2p #(
      .WIDTH       (DESC_W),
      .DEPTH       (QUEUE_SLOTS),
      .SIZE_LATENCY(1'b1)
  ) u_desc_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (queue_push),
      .wr_addr(push_addr),
      .wr_data(result_desc),
      .rd_en  (event_issue),
      .rd_addr({event_carrier, queue_head[event_carrier]}),
      .rd_data(desc_read)
  );

  // Queue state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recent         <= '0;
      last_end_valid <= '0;
      for (int c = 0; c < CARRIERS; c++) begin
        queue_head[c]  <= '0;
        queue_count[c] <= '0;
        last_end[c]    <= '0;
      end
    end else begin
      recent         <= '0;
      last_end_valid <= last_end_valid & ~last_end_old;
      for (int c = 0; c < CARRIERS; c++) begin
        logic push;
        logic pop;
        push = queue_push && result.carrier == CARRIER_W'(unsigned'(c));
        pop  = event_issue && event_carrier == CARRIER_W'(unsigned'(c));
        queue_count[c] <= queue_count[c] + (QUEUE_PTR_W + 1)'(push) - (QUEUE_PTR_W + 1)'(pop);
        if (pop) begin
          queue_head[c] <= queue_head[c] + 1'b1;
          recent[c]     <= 1'b1;
        end
      end
      if (event_issue && event_kind == EVENT_START && !head_overlap[event_carrier]) begin
        last_end[event_carrier] <= head_start[event_carrier]
            + SCOUNT_W'({head_len[event_carrier], 1'b0});
        last_end_valid[event_carrier] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (queue_push) begin
      queue_slot[push_addr]   <= result.slot;
      queue_offset[push_addr] <= result.offset;
      queue_len[push_addr]    <= SYMLEN_W'(result.burst_len);
    end
  end

  // ==========================================================================
  // Output
  // ==========================================================================

  // An event waits beside the descriptor read and leaves with its word
  logic       [DESC_LATENCY-1:0]               event_delay_valid;
  event_e     [DESC_LATENCY-1:0]               event_delay_kind;
  logic       [DESC_LATENCY-1:0]               event_delay_overlap;
  logic       [DESC_LATENCY-1:0][SCOUNT_W-1:0] event_delay_start;
  event_e                                      event_stage_kind;
  logic                                        event_stage_overlap;
  logic       [    SCOUNT_W-1:0]               event_stage_start;
  sched_req_t                                  out_data;
  logic                                        out_valid;
  logic                                        out_ready;
  logic       [ OUT_COUNT_W-1:0]               out_level;
  logic                                        out_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_delay_valid <= '0;
    end else begin
      event_delay_valid[0] <= event_issue;
      for (int delay = 1; delay < DESC_LATENCY; delay++) begin
        event_delay_valid[delay] <= event_delay_valid[delay-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    event_delay_kind[0]    <= event_kind;
    event_delay_start[0]   <= head_start[event_carrier];
    event_delay_overlap[0] <= head_overlap[event_carrier];
    for (int delay = 1; delay < DESC_LATENCY; delay++) begin
      event_delay_kind[delay]    <= event_delay_kind[delay-1];
      event_delay_start[delay]   <= event_delay_start[delay-1];
      event_delay_overlap[delay] <= event_delay_overlap[delay-1];
    end
  end

  assign event_stage_valid   = event_delay_valid[DESC_LATENCY-1];
  assign event_stage_kind    = event_delay_kind[DESC_LATENCY-1];
  assign event_stage_start   = event_delay_start[DESC_LATENCY-1];
  assign event_stage_overlap = event_delay_overlap[DESC_LATENCY-1];

  // An entry with an uncorrectable word keeps reason plan ECC in a flush, so
  // that its unknown fields stay marked
  logic flush_late;

  assign flush_late = flushing && !result.ecc_error;

  always_comb begin
    out_data = '0;
    if (event_stage_valid) begin
      out_data.desc               = rbd_desc_t'(desc_read);
      out_data.desc.nominal_start = event_stage_start;
      out_data.outcome            = OUT_LATE;
      unique case (event_stage_kind)
        EVENT_START: begin
          out_data.start   = !event_stage_overlap;
          out_data.outcome = event_stage_overlap ? OUT_MEM_ERROR : OUT_DECODED;
          out_data.reason  = event_stage_overlap ? RSN_PLAN_OVERLAP : RSN_NONE;
        end
        EVENT_MISSED: out_data.reason = RSN_SLOT_MISSED;
        EVENT_STALL:  out_data.reason = RSN_INPUT_STALL;
        EVENT_FLUSH:  out_data.reason = RSN_SF_ENDED;
      endcase
    end else begin
      out_data.desc     = result_desc;
      out_data.outcome  = flush_late ? OUT_LATE : OUT_MEM_ERROR;
      out_data.reason   = flush_late ? RSN_SF_ENDED : result_reason;
      out_data.plan_ecc = result.plan_ecc;
    end
  end

  rbd_fifo #(
      .T    (sched_req_t),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (event_stage_valid || report_push),
      .in_ready (out_ready),
      .in_data  (out_data),
      .out_valid(sched_req_valid),
      .out_ready(sched_req_ready),
      .out_data (sched_req),
      .level    (out_level)
  );

  assign out_valid = event_stage_valid || report_push;
  assign out_done  = sched_req_valid && sched_req_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_count <= '0;
    end else begin
      out_count <= out_count + OUT_COUNT_W'(event_issue) + OUT_COUNT_W'(report_push)
          - OUT_COUNT_W'(out_done);
    end
  end

  // ==========================================================================
  // Superframe flush
  // ==========================================================================

  logic queues_empty;

  always_comb begin
    queues_empty = 1'b1;
    for (int c = 0; c < CARRIERS; c++) begin
      if (queue_count[c] != '0) queues_empty = 1'b0;
    end
  end

  assign flush_done = flushing && queues_empty && event_delay_valid == '0
      && stage_valid == '0 && walk_head >= active_count;

  // A pulse during a flush is ignored. A flush takes a few hundred clocks at
  // most, far less than a superframe.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flushing <= 1'b0;
    end else if (flush_done) begin
      flushing <= 1'b0;
    end else if (sf_pulse) begin
      flushing <= 1'b1;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Every response finds room, and the walk is idle when it restarts
  assert property (@(posedge clk) disable iff (!rst_n) walk_rsp_valid |-> walk_in_ready);
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_outstanding <= COUNT_W'(unsigned'(WALK_DEPTH)));
  assert property (@(posedge clk) disable iff (!rst_n)
      flush_done |-> issue_index == walk_head && !walk_out_valid && !walk_rsp_valid);

  // Output queue never overflows and reports are never dropped
  assert property (@(posedge clk) disable iff (!rst_n) !(out_valid && !out_ready));
  assert property (@(posedge clk) disable iff (!rst_n) !(event_stage_valid && report_push));
  assert property (@(posedge clk) disable iff (!rst_n) out_level <= out_count);
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(event_grant));

  // Queue bounds
  for (genvar c = 0; c < CARRIERS; c++) begin : g_queue
    assert property (@(posedge clk) disable iff (!rst_n)
        queue_count[c] <= (QUEUE_PTR_W + 1)'(unsigned'(QUEUE_DEPTH)));
    assert property (@(posedge clk) disable iff (!rst_n)
        !(event_issue && event_carrier == CARRIER_W'(unsigned'(c)) && queue_count[c] == '0));
  end

  // The entry held at the end of the walk stays put until it leaves
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_valid[STAGES-1] && !final_accept |=> stage_valid[STAGES-1] && $stable(
      result
  ));

  assert property (@(posedge clk) disable iff (!rst_n)
      sched_req_valid && !sched_req_ready |=> sched_req_valid && $stable(
      sched_req
  ));
`endif

endmodule
