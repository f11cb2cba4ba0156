// ============================================================================
// rbd_phase_tracker_output.sv : symbol queue, region release and slip report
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
    output rbd_metric_t                   metric
);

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
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_output_credit :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> in_ready);
  a_end_queues :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> release_ready && report_ready);
`endif

endmodule
