// ============================================================================
// rbd_timing_output.sv : symbol queue, output credit and ring claims
// ============================================================================

module rbd_timing_output
  import rbd_pkg::*;
#(
    parameter int CONTEXTS = 64
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            issue_valid,
    output logic                            credit_ok,
    input  logic                            push_valid,
    input  rbd_symbuf_wr_t                  push_data,
    input  logic             [CONTEXTS-1:0] killed,
    input  rbd_tag_t                        ctx_tag          [CONTEXTS],
    input  logic                            kill_valid,
    input  rbd_kill_t                       kill,
    output logic                            symbuf_wr_valid,
    input  logic                            symbuf_wr_ready,
    output rbd_symbuf_wr_t                  symbuf_wr,
    output logic                            sym_written_valid,
    output rbd_sym_count_t                  sym_written,
    input  logic                            error_valid,
    input  rbd_tag_t                        error_tag,
    input  rbd_ring_status_e                error_status,
    output logic                            claim_valid,
    input  logic                            claim_ready,
    output rbd_claim_t                      claim
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  // Deep enough to cover the clocks from issue to the queue's head at one
  // job a clock
  localparam int OUT_DEPTH = 12;
  localparam int CLAIM_DEPTH = 4;
  localparam int LEVEL_W = $clog2(OUT_DEPTH + 1);
  localparam logic [LEVEL_W-1:0] OUT_LIMIT = LEVEL_W'(OUT_DEPTH);

  // ==========================================================================
  // Output credit
  // ==========================================================================

  // Every job issued holds a queue entry until its symbol leaves. Both next
  // counts and their flags are formed ahead of the issue, which only selects
  // one, so the compare stays off the arbiter.
  logic [LEVEL_W-1:0] reserved;
  logic [LEVEL_W-1:0] reserved_held;
  logic [LEVEL_W-1:0] reserved_taken;
  logic               pop;

  assign reserved_held  = reserved - LEVEL_W'(pop);
  assign reserved_taken = reserved_held + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved  <= '0;
      credit_ok <= 1'b1;
    end else begin
      reserved  <= issue_valid ? reserved_taken : reserved_held;
      credit_ok <= issue_valid ? reserved_taken < OUT_LIMIT : reserved_held < OUT_LIMIT;
    end
  end

  // ==========================================================================
  // Symbol queue
  // ==========================================================================

  logic                         push_ready;
  logic                         head_valid;
  rbd_symbuf_wr_t               head;
  logic                         head_live;
  logic           [LEVEL_W-1:0] unused_level;

  rbd_fifo #(
      .T    (rbd_symbuf_wr_t),
      .DEPTH(OUT_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push_valid),
      .in_ready (push_ready),
      .in_data  (push_data),
      .out_valid(head_valid),
      .out_ready(pop),
      .out_data (head),
      .level    (unused_level)
  );

  // Symbols of a killed burst are dropped at the head. The last symbols of a
  // finished burst can still be queued after its context went inactive, so
  // the test is on the kill, not on the active flag.
  assign head_live = !killed[head.tag.ctx] && ctx_tag[head.tag.ctx] == head.tag &&
      !(kill_valid && kill.tag == head.tag);
  assign symbuf_wr_valid = head_valid && head_live;
  assign symbuf_wr = head;
  assign pop = head_valid && (symbuf_wr_ready || !head_live);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sym_written_valid <= 1'b0;
    else sym_written_valid <= symbuf_wr_valid && symbuf_wr_ready;
  end

  always_ff @(posedge clk) begin
    sym_written.tag   <= head.tag;
    sym_written.count <= head.index + 1'b1;
  end

  // ==========================================================================
  // Ring errors end the burst
  // ==========================================================================

  rbd_claim_t       claim_in;
  logic             claim_in_ready;
  logic       [2:0] unused_claim_level;

  always_comb begin
    claim_in         = '0;
    claim_in.tag     = error_tag;
    claim_in.outcome = error_status == RING_OVERRUN ? OUT_LATE : OUT_MEM_ERROR;
    claim_in.reason  = error_status == RING_OVERRUN ? RSN_RING_OVERRUN : RSN_RING_ECC;
  end

  rbd_fifo #(
      .T    (rbd_claim_t),
      .DEPTH(CLAIM_DEPTH)
  ) u_claims (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (error_valid && claim_in_ready),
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
  a_output_credit :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> push_ready);
  a_credit_current :
  assert property (@(posedge clk) disable iff (!rst_n) credit_ok == (reserved < OUT_LIMIT));
`endif

endmodule
