// ============================================================================
// rbd_demapper.sv : amplitude and Es/N0 estimation, max-log soft demapper
// ============================================================================

module rbd_demapper
  import rbd_pkg::*;
#(
    parameter rbd_cfg_t CFG   = RBD_CFG_DEFAULT,
    parameter type      sym_t = rbd_pkg::rbd_sym_t,
    parameter type      llr_t = rbd_pkg::rbd_llr_beat_t
) (
    input  logic           clk,
    input  logic           rst_n,
    input  logic           ctx_start_valid,
    input  rbd_ctx_start_t ctx_start,
    input  logic           kill_valid,
    input  rbd_kill_t      kill,
    input  logic           sym_valid,
    output logic           sym_ready,
    input  sym_t           sym,
    output logic           llr_valid,
    input  logic           llr_ready,
    output llr_t           llr,
    output logic           metric_valid,
    input  logic           metric_ready,
    output rbd_metric_t    metric,
    output logic           claim_valid,
    input  logic           claim_ready,
    output rbd_claim_t     claim,
    output logic           mem_event_valid,
    input  logic           mem_event_ready,
    output rbd_mem_event_t mem_event,
    output logic           mem_event_lost
);

  // ==========================================================================
  // Sizes and constants
  // ==========================================================================

  localparam int CONTEXTS = int'(CFG.NUM_CONTEXTS);
  localparam int CTX_BITS = $clog2(CONTEXTS);
  localparam int CORR_W = 22;
  localparam int ENERGY_W = 32;
  localparam int EST_COUNT_W = 7;
  localparam int EST_PILOT_BLOCKS = 5;
  localparam int EST_SYMBOLS = PREAMBLE_SYMBOLS + EST_PILOT_BLOCKS * PILOT_SYMBOLS;
  localparam int MANT_W = 16;
  localparam int SHIFT_W = 6;

  typedef logic signed [CORR_W-1:0] corr_t;
  typedef logic signed [2*SAMPLE_W:0] square_t;

  // ==========================================================================
  // State word
  // ==========================================================================

  typedef struct packed {
    corr_t                  corr;
    logic [ENERGY_W-1:0]    energy;
    logic [EST_COUNT_W-1:0] count;
  } sums_t;

  typedef struct packed {
    logic [MANT_W-1:0]  gain_mant;
    logic [SHIFT_W-1:0] gain_shift;
    logic [MANT_W-1:0]  scale_mant;
    logic [SHIFT_W-1:0] scale_shift;
  } gains_t;

  localparam int SUMS_W = $bits(sums_t);
  localparam int GAINS_W = $bits(gains_t);

  // The sums of the known symbols give way to the gains once ready is set,
  // and failed marks a word that was found uncorrectable
  typedef struct packed {
    rbd_mod_e           modulation;
    logic [RATIO_W-1:0] ratio;
    logic [AMP_W-1:0]   amplitude;
    logic               failed;
    logic               ready;
    logic [SUMS_W-1:0]  estimate;
  } state_t;

  localparam int STATE_W = $bits(state_t);

  // ==========================================================================
  // Pipeline control
  // ==========================================================================

  // A symbol reads its context's word as it leaves stage A, waits in two
  // hold stages and updates the word in stage B, where the read returns
  // when nothing stalls
  localparam int STAGES = 3;
  localparam int B = STAGES - 1;

  logic advance;
  logic b_hold;
  logic a_valid;

  function automatic logic killed(logic valid, rbd_tag_t tag);
    return valid && kill_valid && kill.tag == tag;
  endfunction

  assign sym_ready = advance && !b_hold;

  // ==========================================================================
  // Stage A: input
  // ==========================================================================

  sym_t a_sym;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_valid <= 1'b0;
    end else if (sym_ready) begin
      a_valid <= sym_valid && !killed(1'b1, sym.tag);
    end else if (killed(a_valid, a_sym.tag)) begin
      a_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (sym_ready) begin
      a_sym <= sym;
    end
  end

  // ==========================================================================
  // State RAM
  // ==========================================================================

  logic                  state_rd_en;
  logic   [CTX_BITS-1:0] state_rd_addr;
  logic                  state_rd_valid;
  logic   [CTX_BITS-1:0] state_rd_valid_addr;
  logic   [ STATE_W-1:0] state_rd_data;
  logic                  state_rd_corrected;
  logic                  state_rd_uncorrectable;
  logic   [         7:0] state_rd_syndrome;
  logic                  state_wr_en;
  logic   [CTX_BITS-1:0] state_wr_addr;
  state_t                state_wr_data;

  assign state_rd_en   = sym_ready && a_valid && !killed(1'b1, a_sym.tag);
  assign state_rd_addr = a_sym.tag.ctx;

  rbd_state_ram #(
      .WIDTH(STATE_W),
      .DEPTH(CONTEXTS)
  ) u_state (
      .clk             (clk),
      .rst_n           (rst_n),
      .rd_en           (state_rd_en),
      .rd_addr         (state_rd_addr),
      .rd_valid        (state_rd_valid),
      .rd_valid_addr   (state_rd_valid_addr),
      .rd_data         (state_rd_data),
      .rd_corrected    (state_rd_corrected),
      .rd_uncorrectable(state_rd_uncorrectable),
      .rd_syndrome     (state_rd_syndrome),
      .wr_en           (state_wr_en),
      .wr_addr         (state_wr_addr),
      .wr_data         (state_wr_data)
  );

  // ==========================================================================
  // Hold stages and stage B: words in flight
  // ==========================================================================

  // Reads return in order, so a response belongs to the frontmost stage still
  // waiting for one. A killed symbol's stage keeps waiting for its response
  // so that the next one is not taken for it. Once a stage holds its word,
  // every write to its context replaces the word, which forwards the writes
  // issued from the clock of the response on.
  logic   [  STAGES-1:0] stage_valid;
  logic   [  STAGES-1:0] stage_wait;
  sym_t                  stage_sym           [STAGES];
  state_t                stage_state         [STAGES];
  logic   [  STAGES-1:0] stage_corrected;
  logic   [  STAGES-1:0] stage_uncorrectable;
  logic   [         7:0] stage_syndrome      [STAGES];
  logic   [ENERGY_W-1:0] hold_power;
  logic   [ENERGY_W-1:0] b_power;

  logic   [  STAGES-1:0] land;
  logic   [CTX_BITS-1:0] land_ctx;
  logic   [  STAGES-1:0] view_wait;
  state_t                view_state          [STAGES];
  logic   [  STAGES-1:0] view_corrected;
  logic   [  STAGES-1:0] view_uncorrectable;
  logic   [         7:0] view_syndrome       [STAGES];

  always_comb begin
    logic waiting_ahead;
    waiting_ahead = 1'b0;
    land_ctx      = '0;
    for (int s = B; s >= 0; s--) begin
      land[s]       = state_rd_valid && stage_wait[s] && !waiting_ahead;
      waiting_ahead = waiting_ahead || stage_wait[s];
      if (land[s]) land_ctx = stage_sym[s].tag.ctx;
    end
  end

  always_comb begin
    for (int s = 0; s < STAGES; s++) begin
      view_wait[s] = stage_wait[s] && !land[s];
      if (land[s]) begin
        view_state[s]         = state_t'(state_rd_data);
        view_corrected[s]     = state_rd_corrected;
        view_uncorrectable[s] = state_rd_uncorrectable;
        view_syndrome[s]      = state_rd_syndrome;
      end else begin
        view_state[s]         = stage_state[s];
        view_corrected[s]     = stage_corrected[s];
        view_uncorrectable[s] = stage_uncorrectable[s];
        view_syndrome[s]      = stage_syndrome[s];
      end
      if (state_wr_en && state_wr_addr == stage_sym[s].tag.ctx && !view_wait[s]) begin
        view_state[s]         = state_wr_data;
        view_corrected[s]     = 1'b0;
        view_uncorrectable[s] = 1'b0;
        view_syndrome[s]      = '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= '0;
      stage_wait  <= '0;
    end else if (sym_ready) begin
      stage_valid[0] <= a_valid && !killed(1'b1, a_sym.tag);
      stage_wait[0]  <= state_rd_en;
      for (int s = 1; s < STAGES; s++) begin
        stage_valid[s] <= stage_valid[s-1] && !killed(1'b1, stage_sym[s-1].tag);
        stage_wait[s]  <= view_wait[s-1];
      end
    end else begin
      for (int s = 0; s < STAGES; s++) begin
        stage_valid[s] <= stage_valid[s] && !killed(1'b1, stage_sym[s].tag);
        stage_wait[s]  <= view_wait[s];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sym_ready) begin
      stage_sym[0]           <= a_sym;
      stage_state[0]         <= view_state[0];
      stage_corrected[0]     <= 1'b0;
      stage_uncorrectable[0] <= 1'b0;
      stage_syndrome[0]      <= '0;
      for (int s = 1; s < STAGES; s++) begin
        stage_sym[s]           <= stage_sym[s-1];
        stage_state[s]         <= view_state[s-1];
        stage_corrected[s]     <= view_corrected[s-1];
        stage_uncorrectable[s] <= view_uncorrectable[s-1];
        stage_syndrome[s]      <= view_syndrome[s-1];
      end
      hold_power <= ENERGY_W'(unsigned'(square_t'(stage_sym[0].i) * square_t'(stage_sym[0].i))) +
          ENERGY_W'(unsigned'(square_t'(stage_sym[0].q) * square_t'(stage_sym[0].q)));
      b_power <= hold_power;
    end else begin
      for (int s = 0; s < STAGES; s++) begin
        stage_state[s]         <= view_state[s];
        stage_corrected[s]     <= view_corrected[s];
        stage_uncorrectable[s] <= view_uncorrectable[s];
        stage_syndrome[s]      <= view_syndrome[s];
      end
    end
  end

  // ==========================================================================
  // Stage B: state update
  // ==========================================================================

  logic                  b_valid;
  sym_t                  b_sym;
  logic   [CTX_BITS-1:0] b_ctx;
  logic                  b_data;
  logic                  b_live;
  state_t                b_read;
  logic                  b_corrected;
  logic                  b_uncorrectable;
  logic   [         7:0] b_syndrome;
  state_t                b_state;
  state_t                b_next;
  sums_t                 b_sums;
  logic                  b_commit;
  logic                  b_write;
  logic                  b_usable;
  logic                  b_waits;
  logic                  alloc_pending;
  logic   [CTX_BITS-1:0] alloc_ctx;
  state_t                alloc_word;
  logic                  fin_start;
  logic                  fin_busy;
  logic                  fin_done;
  gains_t                fin_gains;

  assign b_valid = stage_valid[B];
  assign b_sym   = stage_sym[B];
  assign b_ctx   = b_sym.tag.ctx;
  assign b_data  = b_sym.kind == SYM_DATA;
  assign b_live  = b_valid && !killed(1'b1, b_sym.tag);

  always_comb begin
    if (land[B]) begin
      b_read          = state_t'(state_rd_data);
      b_corrected     = state_rd_corrected;
      b_uncorrectable = state_rd_uncorrectable;
      b_syndrome      = state_rd_syndrome;
    end else begin
      b_read          = stage_state[B];
      b_corrected     = stage_corrected[B];
      b_uncorrectable = stage_uncorrectable[B];
      b_syndrome      = stage_syndrome[B];
    end
    b_state = b_read;
    if (fin_done) begin
      b_state.ready    = 1'b1;
      b_state.estimate = SUMS_W'(fin_gains);
    end
  end

  assign b_sums = sums_t'(b_state.estimate);

  // Accumulate the preamble and the first five pilot blocks
  always_comb begin
    logic  [1:0] reference;
    corr_t       dot;
    sums_t       sums;
    b_next    = b_state;
    sums      = b_sums;
    reference = PILOT_INDEX;
    if (b_sym.kind == SYM_PREAMBLE && int'(b_sums.count) < PREAMBLE_SYMBOLS) begin
      reference = UNIQUE_WORD[2*b_sums.count[5:0]+:2];
    end
    case (reference)
      2'd0: dot = corr_t'(b_sym.i) + corr_t'(b_sym.q);
      2'd1: dot = corr_t'(b_sym.q) - corr_t'(b_sym.i);
      2'd2: dot = -corr_t'(b_sym.i) - corr_t'(b_sym.q);
      default: dot = corr_t'(b_sym.i) - corr_t'(b_sym.q);
    endcase
    if (!b_data && !b_state.ready && int'(b_sums.count) < EST_SYMBOLS) begin
      sums.corr   = b_sums.corr + dot;
      sums.energy = b_sums.energy + b_power;
      sums.count  = b_sums.count + 1'b1;
    end
    b_next.estimate = sums;
    // An uncorrectable word is replaced by a failed one, so that the
    // context's later symbols are dropped without another report
    if (b_uncorrectable) begin
      b_next        = b_read;
      b_next.failed = 1'b1;
    end
  end

  // A word that cannot be used leaves the symbol to be dropped
  assign b_usable = !b_uncorrectable && !b_read.failed;
  assign b_waits = b_valid && b_data && b_usable && !b_read.ready;
  assign fin_start = b_waits && !fin_busy && !killed(1'b1, b_sym.tag);

  // An allocation takes the write port for a clock, and a second
  // uncorrectable word waits for the claim of the first
  assign b_hold = (b_waits && !fin_done) || alloc_pending
      || (b_valid && b_uncorrectable && claim_valid);
  assign b_commit = b_valid && sym_ready;
  assign b_write = b_commit && b_live;

  // ==========================================================================
  // Writes
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) alloc_pending <= 1'b0;
    else alloc_pending <= ctx_start_valid;
  end

  always_ff @(posedge clk) begin
    if (ctx_start_valid) begin
      alloc_ctx             <= ctx_start.tag.ctx;
      alloc_word            <= '0;
      alloc_word.modulation <= ctx_start.desc.modulation;
      alloc_word.ratio      <= ctx_start.desc.ring_ratio;
      alloc_word.amplitude  <= ctx_start.desc.amplitude;
    end
  end

  // Every update is written, so that a corrected word goes back with it
  always_comb begin
    state_wr_en   = alloc_pending || b_write;
    state_wr_addr = alloc_pending ? alloc_ctx : b_ctx;
    state_wr_data = alloc_pending ? alloc_word : b_next;
  end

  // ==========================================================================
  // Memory events and claims
  // ==========================================================================

  logic b_report;

  assign b_report = b_write && (b_corrected || b_uncorrectable);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_event_valid <= 1'b0;
      claim_valid     <= 1'b0;
    end else begin
      mem_event_valid <= b_report;
      if (claim_valid && claim_ready) claim_valid <= 1'b0;
      if (b_write && b_uncorrectable) claim_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (b_report) begin
      mem_event               <= '0;
      mem_event.mem           <= MEM_STATE;
      mem_event.uncorrectable <= b_uncorrectable;
      mem_event.address       <= 16'(b_ctx) | (16'(STATE_DEMAPPER) << STATE_UNIT_LSB);
      mem_event.syndrome      <= b_syndrome;
      mem_event.tag           <= b_sym.tag;
    end
    if (b_write && b_uncorrectable) begin
      claim         <= '0;
      claim.tag     <= b_sym.tag;
      claim.outcome <= OUT_MEM_ERROR;
      claim.reason  <= RSN_STATE_ECC;
    end
  end

  assign mem_event_lost = mem_event_valid && !mem_event_ready;

  // ==========================================================================
  // Estimate finalization at the first data symbol, and its reports
  // ==========================================================================

  rbd_demapper_metrics #(
      .CORR_W  (CORR_W),
      .ENERGY_W(ENERGY_W),
      .NUM_W   (EST_COUNT_W),
      .MANT_W  (MANT_W),
      .SHIFT_W (SHIFT_W)
  ) u_metrics (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (fin_start),
      .start_tag      (b_sym.tag),
      .start_corr     (b_sums.corr),
      .start_energy   (b_sums.energy),
      .start_count    (b_sums.count),
      .start_amplitude(b_read.amplitude),
      .kill_valid     (kill_valid),
      .kill           (kill),
      .busy           (fin_busy),
      .done           (fin_done),
      .gain_mant      (fin_gains.gain_mant),
      .gain_shift     (fin_gains.gain_shift),
      .scale_mant     (fin_gains.scale_mant),
      .scale_shift    (fin_gains.scale_shift),
      .metric_valid   (metric_valid),
      .metric_ready   (metric_ready),
      .metric         (metric)
  );

  // ==========================================================================
  // Soft demapping
  // ==========================================================================

  gains_t b_gains;

  assign b_gains = gains_t'(b_state.estimate[GAINS_W-1:0]);

  rbd_demapper_llr #(
      .CFG    (CFG),
      .llr_t  (llr_t),
      .MANT_W (MANT_W),
      .SHIFT_W(SHIFT_W)
  ) u_llr (
      .clk           (clk),
      .rst_n         (rst_n),
      .kill_valid    (kill_valid),
      .kill          (kill),
      .advance       (advance),
      .in_valid      (b_commit && b_live && b_data && b_usable),
      .in_tag        (b_sym.tag),
      .in_last       (b_sym.last),
      .in_modulation (b_read.modulation),
      .in_ratio      (b_read.ratio),
      .in_i          (b_sym.i),
      .in_q          (b_sym.q),
      .in_gain_mant  (b_gains.gain_mant),
      .in_gain_shift (b_gains.gain_shift),
      .in_scale_mant (b_gains.scale_mant),
      .in_scale_shift(b_gains.scale_shift),
      .llr_valid     (llr_valid),
      .llr_ready     (llr_ready),
      .llr           (llr)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_gains_held :
  assert property (@(posedge clk) disable iff (!rst_n) fin_done |-> b_waits);
  a_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n) state_rd_valid |-> |stage_wait);
  a_response_address :
  assert property (@(posedge clk) disable iff (!rst_n) state_rd_valid |-> land_ctx == state_rd_valid_addr);
  a_word_before_update :
  assert property (@(posedge clk) disable iff (!rst_n) stage_wait[B] |-> land[B]);
  a_one_writer :
  assert property (@(posedge clk) disable iff (!rst_n) !(alloc_pending && b_write));
`endif

endmodule
