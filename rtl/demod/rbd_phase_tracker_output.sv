// ============================================================================
// rbd_phase_tracker_output.sv : symbol queue, releases, reports and errors
// ============================================================================

module rbd_phase_tracker_output
  import rbd_pkg::*;
  import rbd_phase_tracker_pkg::*;
#(
    parameter int  CONTEXTS  = 64,
    parameter int  OUT_DEPTH = 16,
    parameter type sym_t     = rbd_pkg::rbd_sym_t
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          kill_valid,
    input  rbd_kill_t                     kill,
    input  logic          [ CONTEXTS-1:0] killed,
    input  rbd_tag_t                      ctx_tag             [CONTEXTS],
    // Derotated symbols
    input  logic                          in_valid,
    input  rbd_tag_t                      in_tag,
    input  rbd_sym_kind_e                 in_kind,
    input  logic                          in_last,
    input  logic signed   [ SAMPLE_W-1:0] in_x,
    input  logic signed   [ SAMPLE_W-1:0] in_y,
    output logic                          out_pop,
    output logic                          sym_valid,
    input  logic                          sym_ready,
    output sym_t                          sym,
    // Burst end
    input  logic                          done_valid,
    input  rbd_tag_t                      done_tag,
    input  logic          [SREGION_W-1:0] done_region,
    input  logic          [   SLIP_W-1:0] done_slips,
    output logic                          region_release_valid,
    input  logic                          region_release_ready,
    output rbd_region_t                   region_release,
    output logic                          metric_valid,
    input  logic                          metric_ready,
    output rbd_metric_t                   metric,
    // State RAM errors
    input  logic                          measure_error_valid,
    input  state_error_t                  measure_error,
    input  logic                          emit_error_valid,
    input  state_error_t                  emit_error,
    input  logic          [ CONTEXTS-1:0] failed,
    output logic                          fail_valid,
    output logic          [$clog2(CONTEXTS)-1:0] fail_ctx,
    output logic                          claim_valid,
    input  logic                          claim_ready,
    output rbd_claim_t                    claim,
    output logic                          mem_event_valid,
    input  logic                          mem_event_ready,
    output rbd_mem_event_t                mem_event,
    output logic          [          1:0] mem_event_lost
);

  localparam int EVENT_DEPTH = 2;
  localparam int CLAIM_DEPTH = 4;

  // ==========================================================================
  // Symbols to the demapper
  // ==========================================================================

  logic                           in_ready;
  sym_t                           queue_in;
  logic                           queue_valid;
  sym_t                           queue_head;
  logic                           head_live;
  logic [$clog2(OUT_DEPTH+1)-1:0] unused_level;

  always_comb begin
    queue_in      = '0;
    queue_in.tag  = in_tag;
    queue_in.kind = in_kind;
    queue_in.i    = in_x;
    queue_in.q    = in_y;
    queue_in.last = in_last;
  end

  rbd_fifo #(
      .T    (sym_t),
      .DEPTH(OUT_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (queue_in),
      .out_valid(queue_valid),
      .out_ready(out_pop),
      .out_data (queue_head),
      .level    (unused_level)
  );

  // Symbols of a killed burst are dropped at the head. The last symbols of a
  // finished burst can still be queued after its context went inactive, so
  // the test is on the kill, not on the active flag.
  assign head_live = !killed[queue_head.tag.ctx] && ctx_tag[queue_head.tag.ctx] == queue_head.tag
      && !(kill_valid && kill.tag == queue_head.tag);
  assign sym_valid = queue_valid && head_live;
  assign sym = queue_head;
  assign out_pop = queue_valid && (sym_ready || !head_live);

  // ==========================================================================
  // Region release and slip count
  // ==========================================================================

  logic              release_ready;
  logic              report_ready;
  rbd_region_t       release_in;
  rbd_metric_t       report_in;
  logic        [2:0] unused_release_level;
  logic        [2:0] unused_report_level;

  always_comb begin
    release_in        = '0;
    release_in.tag    = done_tag;
    release_in.pool   = POOL_SYMBOL;
    release_in.region = done_region;
    report_in         = '0;
    report_in.tag     = done_tag;
    report_in.kind    = MET_SLIPS;
    report_in.value   = METRIC_W'(done_slips);
  end

  rbd_fifo #(
      .T    (rbd_region_t),
      .DEPTH(4)
  ) u_release (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (done_valid),
      .in_ready (release_ready),
      .in_data  (release_in),
      .out_valid(region_release_valid),
      .out_ready(region_release_ready),
      .out_data (region_release),
      .level    (unused_release_level)
  );

  rbd_fifo #(
      .T    (rbd_metric_t),
      .DEPTH(4)
  ) u_report (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (done_valid),
      .in_ready (report_ready),
      .in_data  (report_in),
      .out_valid(metric_valid),
      .out_ready(metric_ready),
      .out_data (metric),
      .level    (unused_report_level)
  );

  // ==========================================================================
  // State RAM errors
  // ==========================================================================

  // An uncorrectable word ends its context once, through one claim and one
  // event, and the context is no longer served. Both RAMs can report the
  // same context in one clock, and the measurement's report is then kept.
  logic           measure_live;
  logic           emit_live;
  logic           measure_fail;
  logic           emit_fail;
  rbd_mem_event_t measure_event;
  rbd_mem_event_t emit_event;

  assign measure_live = measure_error_valid &&
      ctx_tag[measure_error.tag.ctx] == measure_error.tag && !failed[measure_error.tag.ctx];
  assign measure_fail = measure_live && measure_error.uncorrectable;
  assign emit_live    = emit_error_valid && ctx_tag[emit_error.tag.ctx] == emit_error.tag &&
      !failed[emit_error.tag.ctx] && !(measure_fail && measure_error.tag.ctx == emit_error.tag.ctx);
  assign emit_fail    = emit_live && emit_error.uncorrectable;
  assign fail_valid   = measure_fail || emit_fail;
  assign fail_ctx     = measure_fail ? measure_error.tag.ctx : emit_error.tag.ctx;

  function automatic rbd_mem_event_t state_event(state_error_t error, rbd_state_unit_e unit);
    rbd_mem_event_t value;
    value                                              = '0;
    value.mem                                          = MEM_STATE;
    value.uncorrectable                                = error.uncorrectable;
    value.address[STATE_UNIT_LSB+:$bits(rbd_state_unit_e)] = unit;
    value.address[CTX_W-1:0]                           = error.tag.ctx;
    value.syndrome                                     = error.syndrome;
    value.tag                                          = error.tag;
    return value;
  endfunction

  assign measure_event = state_event(measure_error, STATE_TRACK_MEASURE);
  assign emit_event    = state_event(emit_error, STATE_TRACK_EMIT);

  // Events are dropped and counted while their queue is full
  logic                               measure_in_ready;
  logic                               emit_in_ready;
  logic                               measure_out_valid;
  logic                               emit_out_valid;
  rbd_mem_event_t                     measure_out;
  rbd_mem_event_t                     emit_out;
  logic [$clog2(EVENT_DEPTH+1)-1:0] unused_measure_level;
  logic [$clog2(EVENT_DEPTH+1)-1:0] unused_emit_level;

  rbd_fifo #(
      .T    (rbd_mem_event_t),
      .DEPTH(EVENT_DEPTH)
  ) u_measure_events (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (measure_live && measure_in_ready),
      .in_ready (measure_in_ready),
      .in_data  (measure_event),
      .out_valid(measure_out_valid),
      .out_ready(mem_event_ready),
      .out_data (measure_out),
      .level    (unused_measure_level)
  );

  rbd_fifo #(
      .T    (rbd_mem_event_t),
      .DEPTH(EVENT_DEPTH)
  ) u_emit_events (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (emit_live && emit_in_ready),
      .in_ready (emit_in_ready),
      .in_data  (emit_event),
      .out_valid(emit_out_valid),
      .out_ready(mem_event_ready && !measure_out_valid),
      .out_data (emit_out),
      .level    (unused_emit_level)
  );

  assign mem_event_valid = measure_out_valid || emit_out_valid;
  assign mem_event       = measure_out_valid ? measure_out : emit_out;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) mem_event_lost <= '0;
    else mem_event_lost <= 2'(measure_live && !measure_in_ready) + 2'(emit_live && !emit_in_ready);
  end

  rbd_claim_t                       claim_in;
  logic                             claim_in_ready;
  logic [$clog2(CLAIM_DEPTH+1)-1:0] unused_claim_level;

  always_comb begin
    claim_in         = '0;
    claim_in.tag     = measure_fail ? measure_error.tag : emit_error.tag;
    claim_in.outcome = OUT_MEM_ERROR;
    claim_in.reason  = RSN_STATE_ECC;
  end

  rbd_fifo #(
      .T    (rbd_claim_t),
      .DEPTH(CLAIM_DEPTH)
  ) u_claims (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fail_valid && claim_in_ready),
      .in_ready (claim_in_ready),
      .in_data  (claim_in),
      .out_valid(claim_valid),
      .out_ready(claim_ready),
      .out_data (claim),
      .level    (unused_claim_level)
  );

  logic unused_error_inputs;
  assign unused_error_inputs = ^{unused_measure_level, unused_emit_level, unused_claim_level};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_output_credit :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> in_ready);
  a_end_queues :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> release_ready && report_ready);
`endif

endmodule
