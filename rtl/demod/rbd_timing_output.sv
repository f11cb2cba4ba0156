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
    input  logic             [   GEN_W-1:0] ctx_gen                  [CONTEXTS],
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
    input  logic                            loop_event_valid,
    input  logic                            loop_event_uncorrectable,
    input  logic             [         7:0] loop_event_syndrome,
    input  rbd_tag_t                        loop_event_tag,
    input  logic                            fetch_event_valid,
    input  logic                            fetch_event_uncorrectable,
    input  logic             [         7:0] fetch_event_syndrome,
    input  rbd_tag_t                        fetch_event_tag,
    output logic                            claim_valid,
    input  logic                            claim_ready,
    output rbd_claim_t                      claim,
    output logic                            mem_event_valid,
    input  logic                            mem_event_ready,
    output rbd_mem_event_t                  mem_event,
    output logic             [         1:0] mem_event_lost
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
  assign head_live = !killed[head.tag.ctx] && ctx_gen[head.tag.ctx] == head.tag.gen &&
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
  // Ring and state errors end the burst
  // ==========================================================================

  // Each source holds one claim until the queue takes it, the ring first.
  // Every claim also ends its context, so a source sees its next error only
  // in another burst.
  localparam int SOURCES = 3;
  localparam int SOURCE_RING = 0;
  localparam int SOURCE_LOOP = 1;
  localparam int SOURCE_FETCH = 2;

  logic       [SOURCES-1:0] found;
  rbd_claim_t               found_claim        [SOURCES];
  logic       [SOURCES-1:0] held_valid;
  rbd_claim_t               held_claim         [SOURCES];
  logic       [SOURCES-1:0] held_take;
  logic                     claim_in_valid;
  logic                     claim_in_ready;
  rbd_claim_t               claim_in;
  logic       [        2:0] unused_claim_level;

  assign found[SOURCE_RING]  = error_valid;
  assign found[SOURCE_LOOP]  = loop_event_valid && loop_event_uncorrectable;
  assign found[SOURCE_FETCH] = fetch_event_valid && fetch_event_uncorrectable;

  always_comb begin
    found_claim[SOURCE_RING] = '0;
    found_claim[SOURCE_RING].tag = error_tag;
    found_claim[SOURCE_RING].outcome = error_status == RING_OVERRUN ? OUT_LATE : OUT_MEM_ERROR;
    found_claim[SOURCE_RING].reason   = error_status == RING_OVERRUN ? RSN_RING_OVERRUN : RSN_RING_ECC;
    found_claim[SOURCE_LOOP] = '0;
    found_claim[SOURCE_LOOP].tag = loop_event_tag;
    found_claim[SOURCE_LOOP].outcome = OUT_MEM_ERROR;
    found_claim[SOURCE_LOOP].reason = RSN_STATE_ECC;
    found_claim[SOURCE_FETCH] = '0;
    found_claim[SOURCE_FETCH].tag = fetch_event_tag;
    found_claim[SOURCE_FETCH].outcome = OUT_MEM_ERROR;
    found_claim[SOURCE_FETCH].reason = RSN_STATE_ECC;
  end

  always_comb begin
    held_take = '0;
    claim_in  = held_claim[0];
    for (int s = SOURCES - 1; s >= 0; s--) begin
      if (held_valid[s]) begin
        held_take    = '0;
        held_take[s] = 1'b1;
        claim_in  = held_claim[s];
      end
    end
    if (!claim_in_ready) held_take = '0;
  end

  assign claim_in_valid = held_take != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) held_valid <= '0;
    else held_valid <= (held_valid & ~held_take) | found;
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < SOURCES; s++) begin
      if (found[s]) held_claim[s] <= found_claim[s];
    end
  end

  rbd_fifo #(
      .T    (rbd_claim_t),
      .DEPTH(CLAIM_DEPTH)
  ) u_claims (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (claim_in_valid),
      .in_ready (claim_in_ready),
      .in_data  (claim_in),
      .out_valid(claim_valid),
      .out_ready(claim_ready),
      .out_data (claim),
      .level    (unused_claim_level)
  );

  // ==========================================================================
  // State memory events
  // ==========================================================================

  // Each RAM holds one event until the queue takes it, the loop first. An
  // event that replaces one still held is counted as lost.
  localparam int EVENT_SOURCES = 2;
  localparam int EVENT_LOOP = 0;
  localparam int EVENT_FETCH = 1;
  localparam int EVENT_DEPTH = 4;

  logic           [EVENT_SOURCES-1:0] event_found;
  rbd_mem_event_t                     found_event        [EVENT_SOURCES];
  logic           [EVENT_SOURCES-1:0] event_held;
  rbd_mem_event_t                     held_event         [EVENT_SOURCES];
  logic           [EVENT_SOURCES-1:0] event_take;
  logic           [EVENT_SOURCES-1:0] event_replaced;
  logic                               event_in_ready;
  rbd_mem_event_t                     event_in;
  logic           [              2:0] unused_event_level;

  function automatic rbd_mem_event_t state_event(logic uncorrectable, logic [7:0] syndrome,
                                                 rbd_tag_t tag);
    rbd_mem_event_t value;
    value               = '0;
    value.mem           = MEM_STATE;
    value.uncorrectable = uncorrectable;
    value.address       = (16'(STATE_TIMING) << STATE_UNIT_LSB) | 16'(tag.ctx);
    value.syndrome      = syndrome;
    value.tag           = tag;
    return value;
  endfunction

  assign event_found[EVENT_LOOP] = loop_event_valid;
  assign event_found[EVENT_FETCH] = fetch_event_valid;
  assign found_event[EVENT_LOOP] = state_event(
      loop_event_uncorrectable, loop_event_syndrome, loop_event_tag
  );
  assign found_event[EVENT_FETCH] = state_event(
      fetch_event_uncorrectable, fetch_event_syndrome, fetch_event_tag
  );

  always_comb begin
    event_take = '0;
    event_in   = held_event[0];
    for (int s = EVENT_SOURCES - 1; s >= 0; s--) begin
      if (event_held[s]) begin
        event_take    = '0;
        event_take[s] = 1'b1;
        event_in   = held_event[s];
      end
    end
    if (!event_in_ready) event_take = '0;
  end

  assign event_replaced = event_found & event_held & ~event_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_held     <= '0;
      mem_event_lost <= '0;
    end else begin
      event_held     <= (event_held & ~event_take) | event_found;
      mem_event_lost <= 2'(event_replaced[EVENT_LOOP]) + 2'(event_replaced[EVENT_FETCH]);
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < EVENT_SOURCES; s++) begin
      if (event_found[s]) held_event[s] <= found_event[s];
    end
  end

  rbd_fifo #(
      .T    (rbd_mem_event_t),
      .DEPTH(EVENT_DEPTH)
  ) u_events (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (event_take != '0),
      .in_ready (event_in_ready),
      .in_data  (event_in),
      .out_valid(mem_event_valid),
      .out_ready(mem_event_ready),
      .out_data (mem_event),
      .level    (unused_event_level)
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
