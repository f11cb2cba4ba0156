// ============================================================================
// rbd_phase_tracker_state.sv : measurement and set-up state RAM and updates
// ============================================================================

module rbd_phase_tracker_state
  import rbd_pkg::*;
  import rbd_phase_tracker_pkg::*;
#(
    parameter int CONTEXTS = 64
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic          [       CONTEXTS-1:0] live,
    input  rbd_tag_t                            ctx_tag         [CONTEXTS],
    input  logic                                est_valid,
    input  logic          [$clog2(CONTEXTS)-1:0] est_ctx,
    // Symbol accumulation, read LATENCY clocks before its update
    input  logic                                sym_rd_valid,
    input  rbd_tag_t                            sym_rd_tag,
    output logic                                sym_word_valid,
    output logic                                sym_word_ok,
    output measure_word_t                       sym_word,
    input  measure_word_t                       sym_wr_word,
    // Preamble end, and its prior formed from the state word
    input  logic                                preamble_valid,
    input  rbd_tag_t                            preamble_tag,
    output logic                                prior_read_valid,
    output rbd_tag_t                            prior_read_tag,
    output measure_word_t                       prior_read_word,
    input  logic                                prior_valid,
    input  measure_item_t                       prior,
    // End of a set-up job
    input  logic                                end_valid,
    input  measure_item_t                       end_item,
    // Start of a set-up job
    input  logic                                job_request,
    input  rbd_tag_t                            job_tag,
    input  slot_t                               job_slot,
    output logic                                job_grant,
    output logic                                job_word_valid,
    output logic                                job_word_ok,
    output slot_t                               job_word_slot,
    output measure_word_t                       job_word,
    // Drift written since the last job of each context
    output logic          [       CONTEXTS-1:0] drift_ready,
    // State RAM errors
    output logic                                error_valid,
    output state_error_t                        error
);

  localparam int CTX_BITS = $clog2(CONTEXTS);
  localparam int WORD_W = $bits(measure_word_t);
  localparam int LATENCY = state_latency(WORD_W);
  localparam int PRIORS = 4;
  localparam int PRIOR_W = $clog2(PRIORS + 1);
  localparam int END_DEPTH = SLOTS;

  typedef logic [CTX_BITS-1:0] ctx_t;

  // A word not written since its context was allocated is read as zero,
  // whatever the RAM holds, and its first update writes it whole
  logic [CONTEXTS-1:0] fresh;

  // ==========================================================================
  // Update queues
  // ==========================================================================

  // A prior is formed from the state word after the preamble ends, and at
  // most PRIORS are open at a time. A context waits with its flag set while
  // symbol accumulations fill every read slot, so nothing is queued for it.
  // Job ends are bounded by the jobs in flight.
  logic          [CONTEXTS-1:0] prior_pending;
  logic          [         1:0] queue_in_valid;
  logic          [         1:0] queue_in_ready;
  logic          [         1:0] queue_valid;
  logic          [         1:0] queue_pop;
  measure_item_t                queue_head    [2];

  assign queue_in_valid = {prior_valid, end_valid};

  for (genvar q = 0; q < 2; q++) begin : g_queue
    localparam int DEPTH = q == 0 ? END_DEPTH : PRIORS;

    measure_item_t              queue_in;
    logic [$clog2(DEPTH+1)-1:0] unused_level;

    assign queue_in = q == 0 ? end_item : prior;

    rbd_fifo #(
        .T    (measure_item_t),
        .DEPTH(DEPTH)
    ) u_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (queue_in_valid[q]),
        .in_ready (queue_in_ready[q]),
        .in_data  (queue_in),
        .out_valid(queue_valid[q]),
        .out_ready(queue_pop[q]),
        .out_data (queue_head[q]),
        .level    (unused_level)
    );
  end

  // Lowest context with a prior to form
  logic               prior_any;
  ctx_t               prior_ctx;
  logic [PRIOR_W-1:0] priors_open;
  logic               prior_issue;

  always_comb begin
    prior_any = 1'b0;
    prior_ctx = '0;
    for (int c = CONTEXTS - 1; c >= 0; c--) begin
      if (prior_pending[c]) begin
        prior_any = 1'b1;
        prior_ctx = ctx_t'(c);
      end
    end
  end

  // A prior closes when it is written, or at its read if the context ended
  logic prior_dropped;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) priors_open <= '0;
    else priors_open <= priors_open + PRIOR_W'(prior_issue) - PRIOR_W'(queue_pop[1]) -
        PRIOR_W'(prior_dropped);
  end

  // ==========================================================================
  // State read
  // ==========================================================================

  // Symbol accumulations keep their fixed place behind the rotation, and
  // the other updates take the clocks between them, job starts last
  logic          issue;
  logic          issue_sym;
  measure_item_t issue_item;

  always_comb begin
    queue_pop      = '0;
    job_grant      = 1'b0;
    prior_issue    = 1'b0;
    issue_item     = '0;
    issue_item.tag = sym_rd_tag;
    if (!sym_rd_valid) begin
      if (queue_valid == '0 && !job_request) begin
        prior_issue     = prior_any && priors_open < PRIOR_W'(unsigned'(PRIORS));
        issue_item.kind = MEASURE_PRIOR_READ;
        issue_item.tag  = ctx_tag[prior_ctx];
      end
      if (queue_valid == '0 && job_request) begin
        job_grant       = 1'b1;
        issue_item.kind = MEASURE_JOB_START;
        issue_item.tag  = job_tag;
        issue_item.slot = job_slot;
      end
      for (int q = 1; q >= 0; q--) begin
        if (queue_valid[q]) begin
          queue_pop  = 2'(unsigned'(1 << q));
          issue_item = queue_head[q];
        end
      end
    end
  end

  assign issue_sym = sym_rd_valid;
  assign issue     = sym_rd_valid || queue_valid != '0 || job_grant || prior_issue;

  logic                                rd_valid;
  logic          [     CTX_BITS-1:0]   rd_valid_addr;
  measure_word_t                       rd_word;
  logic                                rd_corrected;
  logic                                rd_uncorrectable;
  logic          [              7:0]   rd_syndrome;
  logic                                wr_en;
  measure_word_t                       wr_word;
  logic          [      LATENCY-1:0]   item_valid;
  logic          [      LATENCY-1:0]   item_sym;
  measure_item_t [      LATENCY-1:0]   item;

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
    if (!rst_n) begin
      item_valid <= '0;
      item_sym   <= '0;
    end else begin
      item_valid <= {item_valid[LATENCY-2:0], issue};
      item_sym   <= {item_sym[LATENCY-2:0], issue_sym};
    end
  end

  always_ff @(posedge clk) begin
    item[0] <= issue_item;
    for (int k = 1; k < LATENCY; k++) item[k] <= item[k-1];
  end

  // ==========================================================================
  // Update
  // ==========================================================================

  logic          d_valid;
  logic          d_sym;
  measure_item_t d;
  ctx_t          d_ctx;
  logic          d_fresh;
  logic          d_live;
  logic          d_bad;
  logic          d_ok;
  measure_word_t d_word;
  measure_word_t item_word;

  assign d_valid = item_valid[LATENCY-1];
  assign d_sym   = item_sym[LATENCY-1];
  assign d       = item[LATENCY-1];
  assign d_ctx   = d.tag.ctx;
  assign d_fresh = fresh[d_ctx];
  assign d_live  = live[d_ctx] && ctx_tag[d_ctx] == d.tag;
  assign d_bad   = rd_uncorrectable && !d_fresh;
  assign d_ok    = d_valid && d_live && !d_bad;
  assign d_word  = d_fresh ? '0 : rd_word;

  // Set-up updates
  always_comb begin
    item_word = d_word;
    case (d.kind)
      MEASURE_PRIOR: begin
        item_word.sum_x      = d.x;
        item_word.sum_y      = '0;
        item_word.products   = '0;
        item_word.drift      = d.angle;
        item_word.esn0_class = d.esn0_class;
        item_word.last_slip  = '0;
        item_word.slips      = '0;
      end
      MEASURE_JOB_END: begin
        if (!d.last && d.add) begin
          item_word.sum_x    = d_word.sum_x + d.x;
          item_word.sum_y    = d_word.sum_y + DRIFT_W'(d.y);
          item_word.products = d_word.products == 4'hF ? 4'hF : d_word.products + 1'b1;
          item_word.drift    = d.angle;
        end
        item_word.slips = d_word.slips + SLIP_W'(d.found);
        if (d.first_slip) item_word.last_slip = d.block + 1'b1;
      end
      MEASURE_PRIOR_READ, MEASURE_JOB_START: ;
      default: ;
    endcase
  end

  assign wr_en   = d_ok;
  assign wr_word = d_sym ? sym_wr_word : item_word;

  assign sym_word_valid = d_valid && d_sym;
  assign sym_word_ok    = d_ok;
  assign sym_word       = d_word;

  assign job_word_valid = d_valid && !d_sym && d.kind == MEASURE_JOB_START;
  assign job_word_ok    = d_ok;
  assign job_word_slot  = d.slot;
  assign job_word       = d_word;

  // A prior read of a context that ended meanwhile gives no prior
  assign prior_read_valid = d_ok && !d_sym && d.kind == MEASURE_PRIOR_READ;
  assign prior_dropped    = d_valid && !d_ok && !d_sym && d.kind == MEASURE_PRIOR_READ;
  assign prior_read_tag   = d.tag;
  assign prior_read_word  = d_word;

  // ==========================================================================
  // Flags
  // ==========================================================================

  logic drift_written;
  assign drift_written = d_ok && !d_sym &&
      (d.kind == MEASURE_PRIOR || (d.kind == MEASURE_JOB_END && !d.last));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh         <= '0;
      drift_ready   <= '0;
      prior_pending <= '0;
    end else begin
      if (wr_en) fresh[d_ctx] <= 1'b0;
      if (drift_written) drift_ready[d_ctx] <= 1'b1;
      if (end_valid && !end_item.last) drift_ready[end_item.tag.ctx] <= 1'b0;
      if (prior_issue) prior_pending[prior_ctx] <= 1'b0;
      if (preamble_valid && live[preamble_tag.ctx] && ctx_tag[preamble_tag.ctx] == preamble_tag)
        prior_pending[preamble_tag.ctx] <= 1'b1;
      if (est_valid) begin
        fresh[est_ctx]         <= 1'b1;
        drift_ready[est_ctx]   <= 1'b0;
        prior_pending[est_ctx] <= 1'b0;
      end
    end
  end

  // Errors, with the corrected word written back by the update
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) error_valid <= 1'b0;
    else error_valid <= d_valid && d_live && !d_fresh && (rd_corrected || rd_uncorrectable);
  end

  always_ff @(posedge clk) begin
    error.tag           <= d.tag;
    error.uncorrectable <= rd_uncorrectable;
    error.syndrome      <= rd_syndrome;
  end

  logic unused_inputs;
  assign unused_inputs = ^{rd_valid_addr, g_queue[0].unused_level, g_queue[1].unused_level};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      (queue_in_valid & ~queue_in_ready) == '0);
  a_priors_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) priors_open <= PRIOR_W'(unsigned'(PRIORS)));
  a_state_in_step :
  assert property (@(posedge clk) disable iff (!rst_n) d_valid == rd_valid);
  a_state_address :
  assert property (@(posedge clk) disable iff (!rst_n) d_valid |-> rd_valid_addr == d_ctx);
  a_end_after_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      d_ok && !d_sym && d.kind == MEASURE_JOB_END && !d.last |-> !drift_ready[d_ctx]);
`endif

endmodule
