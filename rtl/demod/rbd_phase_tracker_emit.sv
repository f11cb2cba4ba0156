// ============================================================================
// rbd_phase_tracker_emit.sv : emission state, piece choice and LLR regions
// ============================================================================

module rbd_phase_tracker_emit
  import rbd_pkg::*;
  import rbd_phase_tracker_pkg::*;
#(
    parameter int CONTEXTS  = 64,
    parameter int OUT_DEPTH = 24
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic            [        CONTEXTS-1:0] live,
    input  rbd_tag_t                               ctx_tag           [CONTEXTS],
    // Allocation
    input  logic                                   start_valid,
    input  rbd_tag_t                               start_tag,
    input  logic            [          DLEN_W-1:0] start_data_len,
    input  logic                                   est_valid,
    input  rbd_tag_t                               est_tag,
    input  logic signed     [          FREQ_W-1:0] est_freq,
    input  turn_t                                  est_phase0,
    input  logic                                   region_grant_valid,
    input  rbd_region_t                            region_grant,
    // Measured angles and smoothed phases
    input  logic                                   angle_valid,
    input  rbd_tag_t                               angle_tag,
    input  logic                                   angle_preamble,
    input  block_t                                 angle_block,
    input  turn_t                                  angle,
    input  logic                                   seg_valid,
    input  rbd_tag_t                               seg_tag,
    input  block_t                                 seg_block,
    input  turn_t                                  seg_phase,
    input  logic                                   seg_slip,
    input  logic            [          SLIP_W-1:0] seg_slips,
    // LLR region
    output logic                                   region_req_valid,
    input  logic                                   region_req_ready,
    output rbd_region_req_t                        region_req,
    // Symbol buffer
    output logic                                   symbuf_rd_valid,
    output rbd_symbuf_rd_t                         symbuf_rd,
    input  logic                                   symbuf_rsp_valid,
    input  rbd_symbuf_rsp_t                        symbuf_rsp,
    output logic                                   sym_freed_valid,
    output rbd_sym_count_t                         sym_freed,
    // Derotated symbols
    output logic                                   out_valid,
    output rbd_tag_t                               out_tag,
    output rbd_sym_kind_e                          out_kind,
    output logic                                   out_last,
    output logic signed     [        SAMPLE_W-1:0] out_x,
    output logic signed     [        SAMPLE_W-1:0] out_y,
    input  logic                                   out_pop,
    // Burst end
    output logic                                   done_valid,
    output rbd_tag_t                               done_tag,
    output logic            [       SREGION_W-1:0] done_region,
    output logic            [          SLIP_W-1:0] done_slips,
    // State RAM errors
    output logic                                   error_valid,
    output state_error_t                           error
);

  localparam int CTX_BITS = $clog2(CONTEXTS);
  localparam int PREPARED = 6;
  localparam int WORD_W = $bits(emit_word_t);
  localparam int LATENCY = state_latency(WORD_W);

  typedef logic [CTX_BITS-1:0] ctx_t;

  // ==========================================================================
  // Flags seen for every context
  // ==========================================================================

  // Ready and urgent are set from the state word each time it is written,
  // and a context is busy from its pick to the write of its next piece
  logic [CONTEXTS-1:0] ready;
  logic [CONTEXTS-1:0] urgent;
  logic [CONTEXTS-1:0] needs_llr;
  logic [CONTEXTS-1:0] busy;
  logic [CONTEXTS-1:0] llr_wanted;
  logic [CONTEXTS-1:0] llr_asked;
  logic [CONTEXTS-1:0] llr_granted;

  // ==========================================================================
  // Update queues
  // ==========================================================================

  emit_item_t       start_item;
  logic       [3:0] queue_valid;
  logic       [3:0] queue_pop;
  emit_item_t       queue_head [4];
  logic             theta_wr_valid;
  logic             grant_llr_live;

  rbd_phase_tracker_events #(
      .CONTEXTS(CONTEXTS)
  ) u_events (
      .clk               (clk),
      .rst_n             (rst_n),
      .live              (live),
      .ctx_tag           (ctx_tag),
      .start_tag         (start_tag),
      .start_data_len    (start_data_len),
      .est_valid         (est_valid),
      .est_tag           (est_tag),
      .est_freq          (est_freq),
      .est_phase0        (est_phase0),
      .region_grant_valid(region_grant_valid),
      .region_grant      (region_grant),
      .angle_valid       (angle_valid),
      .angle_tag         (angle_tag),
      .angle_preamble    (angle_preamble),
      .angle_block       (angle_block),
      .angle             (angle),
      .seg_valid         (seg_valid),
      .seg_tag           (seg_tag),
      .seg_block         (seg_block),
      .seg_phase         (seg_phase),
      .seg_slip          (seg_slip),
      .seg_slips         (seg_slips),
      .start_item        (start_item),
      .queue_valid       (queue_valid),
      .queue_pop         (queue_pop),
      .queue_head        (queue_head),
      .theta_wr_valid    (theta_wr_valid),
      .grant_llr_live    (grant_llr_live)
  );

  // ==========================================================================
  // Piece choice
  // ==========================================================================

  logic [CONTEXTS-1:0] eligible;
  logic [CONTEXTS-1:0] request_urgent;
  logic [CONTEXTS-1:0] request;
  logic [CONTEXTS-1:0] unused_grant;
  ctx_t                pick_ctx;
  logic                pick;
  logic                queue_issue;
  logic [         2:0] outstanding;
  logic                run_dropped;
  logic                prepared_pop;

  // Urgent contexts are served first
  assign eligible       = live & ready & (~needs_llr | llr_granted) & ~busy;
  assign request_urgent = eligible & urgent;
  assign request        = request_urgent != '0 ? request_urgent : eligible;
  assign queue_issue    = start_valid || queue_valid != '0;
  assign pick           = !queue_issue && request != '0 && outstanding < 3'(unsigned'(PREPARED));

  rbd_rr_arbiter #(
      .N(CONTEXTS)
  ) u_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (request),
      .advance    (pick),
      .grant      (unused_grant),
      .grant_index(pick_ctx)
  );

  // Runs picked and not yet taken by the lanes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) outstanding <= '0;
    else outstanding <= outstanding + 3'(pick) - 3'(prepared_pop) - 3'(run_dropped);
  end

  // ==========================================================================
  // State read
  // ==========================================================================

  logic       issue;
  emit_item_t issue_item;

  always_comb begin
    queue_pop  = '0;
    issue_item = start_item;
    if (!start_valid) begin
      for (int q = 3; q >= 0; q--) begin
        if (queue_valid[q]) begin
          queue_pop  = 4'(unsigned'(1 << q));
          issue_item = queue_head[q];
        end
      end
      if (queue_valid == '0) begin
        issue_item      = '0;
        issue_item.kind = ITEM_PICK;
        issue_item.tag  = ctx_tag[pick_ctx];
      end
    end
  end

  assign issue = queue_issue || pick;

  logic                           rd_valid;
  logic       [     CTX_BITS-1:0] rd_valid_addr;
  emit_word_t                     rd_word;
  logic                           rd_corrected;
  logic                           rd_uncorrectable;
  logic       [              7:0] rd_syndrome;
  logic                           wr_en;
  emit_word_t                     wr_word;
  logic       [      LATENCY-1:0] item_valid;
  emit_item_t [      LATENCY-1:0] item;

  rbd_state_ram #(
      .WIDTH(WORD_W),
      .DEPTH(CONTEXTS)
  ) u_state (
      .clk             (clk),
      .rst_n           (rst_n),
      .rd_en           (issue),
      .rd_addr         (issue_item.tag.ctx),
      .rd_valid        (rd_valid),
      .rd_valid_addr   (rd_valid_addr),
      .rd_data         (rd_word),
      .rd_corrected    (rd_corrected),
      .rd_uncorrectable(rd_uncorrectable),
      .rd_syndrome     (rd_syndrome),
      .wr_en           (wr_en),
      .wr_addr         (item[LATENCY-1].tag.ctx),
      .wr_data         (wr_word)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) item_valid <= '0;
    else item_valid <= {item_valid[LATENCY-2:0], issue};
  end

  always_ff @(posedge clk) begin
    item[0] <= issue_item;
    for (int k = 1; k < LATENCY; k++) item[k] <= item[k-1];
  end

  // ==========================================================================
  // Update
  // ==========================================================================

  logic       d_valid;
  emit_item_t d;
  ctx_t       d_ctx;
  logic       d_live;
  logic       d_bad;
  logic       d_accept;
  emit_word_t d_word;
  piece_e     next_piece;
  block_t     next_block;

  assign d_valid  = item_valid[LATENCY-1];
  assign d        = item[LATENCY-1];
  assign d_ctx    = d.tag.ctx;
  assign d_live   = ctx_tag[d_ctx] == d.tag &&
      (d.kind == ITEM_START || d.kind == ITEM_EST || d.kind == ITEM_GRANT || live[d_ctx]);
  assign d_bad    = d.kind != ITEM_START && rd_uncorrectable;
  assign d_accept = d_valid && d_live && !d_bad;
  assign d_word   = rd_word;

  assign {next_piece, next_block} = next_piece_of(d_word.piece, d_word.piece_block,
                                                 block_count(d_word.data_len));

  always_comb begin
    wr_word = d_word;
    case (d.kind)
      ITEM_PICK: begin
        wr_word.piece       = next_piece;
        wr_word.piece_block = next_block;
      end
      ITEM_START: begin
        wr_word          = '0;
        wr_word.piece    = PIECE_PREAMBLE;
        wr_word.data_len = DLEN_W'(d.value);
      end
      ITEM_EST: begin
        wr_word.freq   = signed'(d.value);
        wr_word.phase0 = d.angle;
      end
      ITEM_GRANT: wr_word.region = SREGION_W'(d.value);
      ITEM_ANGLE: begin
        if (d.flag) begin
          wr_word.preamble_angle = d.angle;
          wr_word.preamble_ready = 1'b1;
        end else begin
          wr_word.measured = d.block + 1'b1;
        end
      end
      ITEM_SEGMENT: begin
        wr_word.set_up     = d.block + 1'b1;
        wr_word.last_phase = d.angle;
      end
      default: ;
    endcase
  end

  assign wr_en = d_accept;

  logic word_ready;
  logic word_urgent;

  assign word_ready = piece_ready(wr_word.piece, wr_word.piece_block, wr_word.measured,
                                  wr_word.set_up, wr_word.preamble_ready);
  assign word_urgent = piece_urgent(wr_word.piece, wr_word.piece_block, wr_word.measured);

  logic update_flags;
  assign update_flags = d_valid && d_live;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready       <= '0;
      urgent      <= '0;
      needs_llr   <= '0;
      busy        <= '0;
      llr_wanted  <= '0;
      llr_asked   <= '0;
      llr_granted <= '0;
    end else begin
      if (d_valid && d.kind == ITEM_PICK) busy[d_ctx] <= 1'b0;
      if (pick) busy[pick_ctx] <= 1'b1;
      if (update_flags) begin
        ready[d_ctx]     <= !d_bad && word_ready;
        urgent[d_ctx]    <= !d_bad && word_urgent;
        needs_llr[d_ctx] <= wr_word.piece == PIECE_DATA;
        if (d_accept && d.kind == ITEM_PICK && next_piece == PIECE_DATA &&
            d_word.piece == PIECE_FIRST)
          llr_wanted[d_ctx] <= 1'b1;
      end
      if (region_req_valid && region_req_ready) llr_asked[region_req.tag.ctx] <= 1'b1;
      if (grant_llr_live) llr_granted[region_grant.tag.ctx] <= 1'b1;
      // A start wins over an update of the instance before it
      if (start_valid) begin
        ready[start_tag.ctx]       <= 1'b0;
        urgent[start_tag.ctx]      <= 1'b0;
        needs_llr[start_tag.ctx]   <= 1'b0;
        busy[start_tag.ctx]        <= 1'b0;
        llr_wanted[start_tag.ctx]  <= 1'b0;
        llr_asked[start_tag.ctx]   <= 1'b0;
        llr_granted[start_tag.ctx] <= 1'b0;
      end
    end
  end

  // Errors, with the corrected word written back by the update
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) error_valid <= 1'b0;
    else error_valid <= d_valid && d_live && d.kind != ITEM_START &&
        (rd_corrected || rd_uncorrectable);
  end

  always_ff @(posedge clk) begin
    error.tag           <= d.tag;
    error.uncorrectable <= rd_uncorrectable;
    error.syndrome      <= rd_syndrome;
  end

  // ==========================================================================
  // Run preparation and lanes
  // ==========================================================================

  run_request_t run_request;
  logic         run_valid;
  segment_t     segment_entry;
  logic         prepared_valid;
  run_t         prepared;

  assign run_valid   = d_accept && d.kind == ITEM_PICK;
  assign run_dropped = d_valid && d.kind == ITEM_PICK && !d_accept;

  always_comb begin
    run_request                = '0;
    run_request.tag            = d.tag;
    run_request.piece          = d_word.piece;
    run_request.block          = d_word.piece_block;
    run_request.data_len       = d_word.data_len;
    run_request.preamble_angle = d_word.preamble_angle;
    run_request.burst.freq     = d_word.freq;
    run_request.burst.phase0   = d_word.phase0;
    run_request.burst.region   = d_word.region;
    segment_entry              = '0;
    segment_entry.slips        = SLIP_W'(d.value);
    segment_entry.slip         = d.flag;
    segment_entry.left         = d_word.last_phase;
    segment_entry.phase        = d.angle;
  end

  rbd_phase_tracker_run #(
      .CONTEXTS(CONTEXTS),
      .PREPARED(PREPARED)
  ) u_run (
      .clk             (clk),
      .rst_n           (rst_n),
      .theta_wr_valid  (theta_wr_valid),
      .theta_wr_ctx    (angle_tag.ctx),
      .theta_wr_index  (angle_block[Z_RING_W-1:0]),
      .theta_wr_angle  (angle),
      .segment_wr_valid(d_accept && d.kind == ITEM_SEGMENT),
      .segment_wr_ctx  (d_ctx),
      .segment_wr_index(d.block[SEG_RING_W-1:0]),
      .segment_wr      (segment_entry),
      .request_valid   (run_valid),
      .request         (run_request),
      .prepared_valid  (prepared_valid),
      .prepared        (prepared),
      .prepared_pop    (prepared_pop)
  );

  rbd_phase_tracker_lanes #(
      .CONTEXTS (CONTEXTS),
      .OUT_DEPTH(OUT_DEPTH)
  ) u_lanes (
      .clk             (clk),
      .rst_n           (rst_n),
      .live            (live),
      .ctx_tag         (ctx_tag),
      .prepared_valid  (prepared_valid),
      .prepared        (prepared),
      .prepared_pop    (prepared_pop),
      .symbuf_rd_valid (symbuf_rd_valid),
      .symbuf_rd       (symbuf_rd),
      .symbuf_rsp_valid(symbuf_rsp_valid),
      .symbuf_rsp      (symbuf_rsp),
      .sym_freed_valid (sym_freed_valid),
      .sym_freed       (sym_freed),
      .out_valid       (out_valid),
      .out_tag         (out_tag),
      .out_kind        (out_kind),
      .out_last        (out_last),
      .out_x           (out_x),
      .out_y           (out_y),
      .out_pop         (out_pop),
      .done_valid      (done_valid),
      .done_tag        (done_tag),
      .done_region     (done_region),
      .done_slips      (done_slips)
  );

  // ==========================================================================
  // LLR region request
  // ==========================================================================

  logic [CONTEXTS-1:0] asking;
  ctx_t                ask_ctx;
  logic                ask_any;
  logic [CONTEXTS-1:0] unused_ask_grant;

  assign asking  = llr_wanted & ~llr_asked & ~llr_granted & live;
  assign ask_any = asking != '0;

  // Taken in turn, so that a waiting context is asked for after at most one
  // request of every other waiting context
  rbd_rr_arbiter #(
      .N(CONTEXTS)
  ) u_ask (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (asking),
      .advance    (!region_req_valid),
      .grant      (unused_ask_grant),
      .grant_index(ask_ctx)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) region_req_valid <= 1'b0;
    else if (region_req_valid && region_req_ready) region_req_valid <= 1'b0;
    else if (!region_req_valid && ask_any) region_req_valid <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!region_req_valid) begin
      region_req.tag  <= ctx_tag[ask_ctx];
      region_req.pool <= POOL_LLR;
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^{unused_grant, unused_ask_grant, rd_valid_addr};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_state_in_step :
  assert property (@(posedge clk) disable iff (!rst_n) d_valid == rd_valid);
  a_state_address :
  assert property (@(posedge clk) disable iff (!rst_n) d_valid |-> rd_valid_addr == d_ctx);
  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      region_req_valid && !region_req_ready |=> region_req_valid && $stable(
      region_req
  ));
  a_segment_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      d_accept && d.kind == ITEM_SEGMENT |-> d.block == d_word.set_up);
  a_picked_piece_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      d_accept && d.kind == ITEM_PICK |-> d_word.piece != PIECE_DONE);
`endif

endmodule
