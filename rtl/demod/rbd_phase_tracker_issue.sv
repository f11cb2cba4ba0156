// ============================================================================
// rbd_phase_tracker_issue.sv : tracker job choice, measurement runs, credit
// ============================================================================

module rbd_phase_tracker_issue
  import rbd_pkg::*;
  import rbd_phase_tracker_pkg::*;
#(
    parameter int CONTEXTS  = 64,
    parameter int CTX_BITS  = $clog2(CONTEXTS),
    parameter int OUT_DEPTH = 16
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic       [CONTEXTS-1:0] active,
    input  logic       [CONTEXTS-1:0] region_valid,
    input  logic       [CONTEXTS-1:0] busy_emit,
    input  logic       [CONTEXTS-1:0] busy_measure,
    input  logic       [CONTEXTS-1:0] measure_preamble,
    input  logic       [CONTEXTS-1:0] measure_done,
    input  logic       [CONTEXTS-1:0] seg_ready,
    input  block_t                    measure_block[CONTEXTS],
    input  logic       [         5:0] measure_index[CONTEXTS],
    input  pos_t                      measure_pos  [CONTEXTS],
    input  pos_t                      written      [CONTEXTS],
    input  emit_e                     emit_stage   [CONTEXTS],
    input  block_t                    emit_block   [CONTEXTS],
    input  logic                      read_ready,
    input  logic                      out_pop,
    output logic                      issue_valid,
    output logic       [CTX_BITS-1:0] issue_ctx,
    output job_e                      issue_job,
    output logic                      issue_continue,
    output logic                      issue_run_last
);

  localparam int LEVEL_W = $clog2(OUT_DEPTH + 1);
  localparam logic [LEVEL_W-1:0] OUT_LIMIT = LEVEL_W'(OUT_DEPTH);
  localparam logic [BLOCK_W:0] SETUP_AHEAD = (BLOCK_W + 1)'(LOOKAHEAD + 2);
  localparam int RUN_MAX = 16;
  localparam int RUN_W = $clog2(RUN_MAX + 1);

  // ==========================================================================
  // Job choice
  // ==========================================================================

  logic [CONTEXTS-1:0] request;
  logic [CONTEXTS-1:0] grant;
  logic [CTX_BITS-1:0] grant_index;
  logic [CONTEXTS-1:0] emit_ok;
  logic [CONTEXTS-1:0] setup_ok;
  logic [CONTEXTS-1:0] measure_ok;
  logic [ LEVEL_W-1:0] out_reserved;
  logic                credit_ok;
  logic [   RUN_W-1:0] available   [CONTEXTS];

  assign credit_ok = out_reserved < OUT_LIMIT;

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_request
    logic             measured;
    logic             can_emit;
    logic [BLOCK_W:0] needed;

    assign measured = measure_done[c] || measure_block[c] > emit_block[c];
    // A block's slip is settled two blocks later, so a segment's set-up
    // waits for two blocks past its smoothing window. Near the end of the
    // burst it waits for the last block, whose measurement sets measure_done.
    assign needed = {1'b0, emit_block[c]} + SETUP_AHEAD;

    always_comb begin
      case (emit_stage[c])
        EMIT_PREAMBLE:     can_emit = !measure_preamble[c];
        EMIT_FIRST_PILOTS: can_emit = !measure_preamble[c] && measured;
        EMIT_PILOTS:       can_emit = measured;
        EMIT_DATA:         can_emit = seg_ready[c];
        EMIT_DONE:         can_emit = 1'b0;
        default:           can_emit = 1'b0;
      endcase
    end

    assign emit_ok[c] = !busy_emit[c] && can_emit && credit_ok;
    assign setup_ok[c] = !busy_emit[c] && emit_stage[c] == EMIT_DATA && !seg_ready[c] &&
        !measure_preamble[c] && (measure_done[c] || {1'b0, measure_block[c]} > needed);
    assign measure_ok[c] = !busy_measure[c] && !measure_done[c] && available[c] != '0;

    // Written symbols not yet measured, up to a run, formed before the
    // arbiter so that the run length does not wait for a subtraction
    always_comb begin
      pos_t waiting;
      waiting = written[c] - measure_pos[c];
      if (written[c] <= measure_pos[c]) available[c] = '0;
      else if (waiting > pos_t'(RUN_MAX)) available[c] = RUN_W'(RUN_MAX);
      else available[c] = RUN_W'(waiting);
    end
    assign request[c] = active[c] && region_valid[c] &&
        (emit_ok[c] || setup_ok[c] || measure_ok[c]);
  end

  // ==========================================================================
  // Measurement runs
  // ==========================================================================

  // A measure job reads up to RUN_MAX written symbols of one block in
  // consecutive clocks and holds the issue slot meanwhile. The run's later
  // symbols take the state of the one before from the pipeline, not from
  // the state RAM, so the whole run costs one pass through the pipeline.
  localparam logic [6:0] PREAMBLE_COUNT = 7'(PREAMBLE_SYMBOLS);
  localparam logic [6:0] PILOT_COUNT = 7'(PILOT_SYMBOLS);

  logic [   RUN_W-1:0] run_left;
  logic [CTX_BITS-1:0] run_ctx;
  logic                run_on;
  logic [   RUN_W-1:0] run_length;

  assign run_on = run_left != '0;

  always_comb begin
    logic [6:0] block_left;
    block_left = (measure_preamble[grant_index] ? PREAMBLE_COUNT : PILOT_COUNT)
        - 7'(measure_index[grant_index]);
    run_length = available[grant_index];
    if (block_left < 7'(run_length)) run_length = RUN_W'(block_left);
  end

  // ==========================================================================
  // Issue
  // ==========================================================================

  // The symbol buffer read port is taken two clocks later, so a job is only
  // issued while it is free of other traffic
  assign issue_valid = (run_on || |request) && read_ready;
  assign issue_ctx = run_on ? run_ctx : grant_index;
  assign issue_continue = run_on;

  always_comb begin
    if (run_on) issue_job = JOB_MEASURE;
    else if ((emit_ok & grant) != '0) issue_job = JOB_EMIT;
    else if ((setup_ok & grant) != '0) issue_job = JOB_SETUP;
    else issue_job = JOB_MEASURE;
  end

  assign issue_run_last = run_on ? run_left == RUN_W'(1'b1) :
      issue_job != JOB_MEASURE || run_length == RUN_W'(1'b1);

  rbd_rr_arbiter #(
      .N(CONTEXTS)
  ) u_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (request),
      .advance    (issue_valid && !run_on),
      .grant      (grant),
      .grant_index(grant_index)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_left     <= '0;
      out_reserved <= '0;
    end else begin
      if (issue_valid && run_on) run_left <= run_left - 1'b1;
      else if (issue_valid && issue_job == JOB_MEASURE) run_left <= run_length - 1'b1;
      out_reserved <= out_reserved + LEVEL_W'(issue_valid && issue_job == JOB_EMIT)
          - LEVEL_W'(out_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (issue_valid && !run_on) run_ctx <= grant_index;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_run_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_valid && !run_on && issue_job == JOB_MEASURE |-> run_length != '0);
  a_run_busy :
  assert property (@(posedge clk) disable iff (!rst_n) run_on |-> busy_measure[run_ctx]);
  a_credit :
  assert property (@(posedge clk) disable iff (!rst_n) out_reserved <= OUT_LIMIT);
`endif

endmodule
