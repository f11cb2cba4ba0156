// ============================================================================
// rbd_phase_tracker_state.sv : per-context state words and run forwarding
// ============================================================================

module rbd_phase_tracker_state
  import rbd_pkg::*;
  import rbd_phase_tracker_pkg::*;
#(
    parameter int CONTEXTS = 64,
    parameter int CTX_BITS = $clog2(CONTEXTS)
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             read_en,
    input  logic          [  CTX_BITS-1:0]   read_ctx,
    input  logic                             emit_write_en,
    input  logic          [  CTX_BITS-1:0]   emit_write_ctx,
    input  emit_word_t                       emit_write_word,
    input  logic                             measure_write_en,
    input  logic          [  CTX_BITS-1:0]   measure_write_ctx,
    input  measure_word_t                    measure_write_word,
    // Job in stage L
    input  logic                             load_valid,
    input  logic                             load_fresh_emit,
    output emit_word_t                       load_emit_word,
    // Job in stage S
    input  logic                             valid,
    input  job_e                             job,
    input  logic                             continued,
    input  logic                             fresh_measure,
    input  logic                             seg_ready,
    input  logic                             seg_slip,
    input  unwrap_t                          seg_phase,
    input  logic signed   [   SLOPE_W-1:0]   seg_slope,
    output track_t                           state
);

  // ==========================================================================
  // State RAMs
  // ==========================================================================

  logic [   EMIT_WORD_W-1:0] emit_rd_data;
  logic [MEASURE_WORD_W-1:0] measure_rd_data;

  rbd_ram_2p #(
      .WIDTH(EMIT_WORD_W),
      .DEPTH(CONTEXTS)
  ) u_emit_state (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (emit_write_en),
      .wr_addr(emit_write_ctx),
      .wr_data(emit_write_word),
      .rd_en  (read_en),
      .rd_addr(read_ctx),
      .rd_data(emit_rd_data)
  );

  rbd_ram_2p #(
      .WIDTH(MEASURE_WORD_W),
      .DEPTH(CONTEXTS)
  ) u_measure_state (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (measure_write_en),
      .wr_addr(measure_write_ctx),
      .wr_data(measure_write_word),
      .rd_en  (read_en),
      .rd_addr(read_ctx),
      .rd_data(measure_rd_data)
  );

  // ==========================================================================
  // Stage L: register the reads
  // ==========================================================================

  // The measure word comes from a macro, so it is taken into flops before
  // any logic sees it. The emit word is advanced in this stage, a clock
  // ahead of the measure word, so that one context can emit every other
  // clock.
  measure_word_t measure_held;
  emit_word_t    emit_held;

  assign load_emit_word = load_fresh_emit ? '0 : emit_word_t'(emit_rd_data);

  always_ff @(posedge clk) begin
    if (load_valid) begin
      measure_held <= measure_word_t'(measure_rd_data);
      emit_held    <= load_emit_word;
    end
  end

  // ==========================================================================
  // Stage S: job state
  // ==========================================================================

  // A fresh context starts from the all-zero words with the preamble pending.
  // The later symbols of a measurement run take the word left by the symbol
  // before, because the state RAM is only written at the end of the pipeline.
  measure_word_t measure_word;
  measure_word_t run_word;
  logic          first_segment;

  always_comb begin
    if (continued) begin
      measure_word = run_word;
    end else if (fresh_measure) begin
      measure_word            = '0;
      measure_word.m_preamble = 1'b1;
    end else begin
      measure_word = measure_held;
    end
  end

  always_ff @(posedge clk) begin
    if (valid && job == JOB_MEASURE) begin
      run_word         <= measure_word;
      run_word.m_index <= measure_word.m_index + 1'b1;
    end
  end

  // The first segment starts from the preamble phase. It is taken from the
  // measure word here rather than stored at the end of the first pilots,
  // because the emit word is written a clock before the measure word is read.
  assign first_segment = emit_held.e_stage == EMIT_DATA && emit_held.e_block == '0;

  always_comb begin
    state                = '0;
    state.m_done         = measure_word.m_done;
    state.m_preamble     = measure_word.m_preamble;
    state.m_block        = measure_word.m_block;
    state.m_index        = measure_word.m_index;
    state.acc_x          = measure_word.acc_x;
    state.acc_y          = measure_word.acc_y;
    state.phase_preamble = measure_word.phase_preamble;
    state.phase_last     = measure_word.phase_last;
    state.drift          = measure_word.drift;
    state.prefix         = measure_word.prefix;
    state.slips          = measure_word.slips;
    state.slip_count     = measure_word.slip_count;
    state.track          = measure_word.track;
    state.slow_track     = measure_word.slow_track;
    state.gap            = measure_word.gap;
    state.pend           = measure_word.pend;
    state.pend_negative  = measure_word.pend_negative;
    state.pend_sum       = measure_word.pend_sum;
    state.spread         = measure_word.spread;
    state.e_stage        = emit_held.e_stage;
    state.e_block        = emit_held.e_block;
    state.e_index        = emit_held.e_index;
    state.s_prev         = first_segment ? measure_word.phase_preamble : emit_held.s_prev;
    state.seg_ready      = seg_ready;
    state.seg_slip       = seg_slip;
    state.s_cur          = seg_phase;
    state.slope          = seg_slope;
  end

endmodule
