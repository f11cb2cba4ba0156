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
    output rbd_metric_t    metric
);

  // ==========================================================================
  // Sizes and constants
  // ==========================================================================

  localparam int CONTEXTS = int'(CFG.NUM_CONTEXTS);
  localparam int CTX_BITS = $clog2(CONTEXTS);
  localparam int CORR_W = 22;
  localparam int ENERGY_W = 32;
  localparam int EST_COUNT_W = 8;
  localparam int EST_PILOT_BLOCKS = 5;
  localparam int EST_SYMBOLS = PREAMBLE_SYMBOLS + EST_PILOT_BLOCKS * PILOT_SYMBOLS;
  localparam int MANT_W = 16;
  localparam int SHIFT_W = 6;
  localparam int WIDE_W = 48;
  localparam int RECIP_SHIFT_W = $clog2(MANT_W);
  localparam logic [WIDE_W-1:0] SQRT2_Q14 = 23170;  // sqrt(2) in Q2.14
  localparam logic [SHIFT_W:0] TOP_LEAD = (SHIFT_W + 1)'(MANT_W - 1);
  typedef logic signed [CORR_W-1:0] corr_t;
  typedef logic signed [2*SAMPLE_W:0] square_t;
  // ==========================================================================
  // Per-context descriptor fields
  // ==========================================================================

  rbd_mod_e                desc_mod      [CONTEXTS];
  logic     [ RATIO_W-1:0] desc_ratio    [CONTEXTS];
  logic     [   AMP_W-1:0] desc_amplitude[CONTEXTS];
  logic     [CONTEXTS-1:0] fresh;

  always_ff @(posedge clk) begin
    if (ctx_start_valid) begin
      desc_mod[ctx_start.tag.ctx]       <= ctx_start.desc.modulation;
      desc_ratio[ctx_start.tag.ctx]     <= ctx_start.desc.ring_ratio;
      desc_amplitude[ctx_start.tag.ctx] <= ctx_start.desc.amplitude;
    end
  end

  // ==========================================================================
  // Pipeline control
  // ==========================================================================

  typedef struct packed {
    corr_t                  corr;
    logic [ENERGY_W-1:0]    energy;
    logic [EST_COUNT_W-1:0] count;
    logic                   ready;
    logic [MANT_W-1:0]      gain_mant;
    logic [SHIFT_W-1:0]     gain_shift;
    logic [MANT_W-1:0]      scale_mant;
    logic [SHIFT_W-1:0]     scale_shift;
  } est_t;

  localparam int EST_W = $bits(est_t);

  logic advance;
  logic b_hold;
  logic a_valid;
  logic r_valid;
  logic b_valid;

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
  // Stage R: estimator state read
  // ==========================================================================

  logic                state_rd_en;
  logic [CTX_BITS-1:0] state_rd_addr;
  logic [   EST_W-1:0] state_rd_data;
  logic                state_wr_en;
  logic [CTX_BITS-1:0] state_wr_addr;
  est_t                state_wr_data;
  logic                last_wr_valid;
  logic [CTX_BITS-1:0] last_wr_ctx;
  est_t                last_wr_state;

  sym_t                r_sym;
  logic [ENERGY_W-1:0] r_power;
  logic                r_first;
  logic [CTX_BITS-1:0] r_ctx;
  est_t                r_held;
  est_t                r_current;
  est_t                r_state;

  assign state_rd_en   = sym_ready && a_valid;
  assign state_rd_addr = a_sym.tag.ctx;
  assign r_ctx         = r_sym.tag.ctx;

  rbd_ram_2p #(
      .WIDTH(EST_W),
      .DEPTH(CONTEXTS)
  ) u_state (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (state_wr_en),
      .wr_addr(state_wr_addr),
      .wr_data(state_wr_data),
      .rd_en  (state_rd_en),
      .rd_addr(state_rd_addr),
      .rd_data(state_rd_data)
  );

  // The macro read goes only through two multiplexers to a register. A read
  // returns the old word in the clock of a write to the same context, so
  // that write is forwarded, and so is every write while the symbol waits.
  always_comb begin
    if (!r_first) r_current = r_held;
    else if (last_wr_valid && last_wr_ctx == r_ctx) r_current = last_wr_state;
    else r_current = est_t'(state_rd_data);
    r_state = r_current;
    if (state_wr_en && state_wr_addr == r_ctx) r_state = state_wr_data;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid       <= 1'b0;
      r_first       <= 1'b0;
      last_wr_valid <= 1'b0;
    end else begin
      if (sym_ready) begin
        r_valid <= a_valid && !killed(1'b1, a_sym.tag);
        r_first <= a_valid;
      end else begin
        r_first <= 1'b0;
        if (killed(r_valid, r_sym.tag)) r_valid <= 1'b0;
      end
      last_wr_valid <= state_wr_en;
    end
  end

  always_ff @(posedge clk) begin
    if (sym_ready) begin
      r_sym <= a_sym;
      r_power <= ENERGY_W'(unsigned'(square_t'(a_sym.i) * square_t'(a_sym.i))) +
          ENERGY_W'(unsigned'(square_t'(a_sym.q) * square_t'(a_sym.q)));
    end
    r_held        <= r_state;
    last_wr_ctx   <= state_wr_addr;
    last_wr_state <= state_wr_data;
  end

  // ==========================================================================
  // Stage B: estimator state update
  // ==========================================================================

  sym_t                b_sym;
  logic [ENERGY_W-1:0] b_power;
  est_t                b_read;
  est_t                b_state;
  est_t                b_next;
  logic [CTX_BITS-1:0] b_ctx;
  logic                b_data;
  logic                b_commit;
  logic                fin_start;
  logic                fin_busy;
  logic                fin_done;
  est_t                fin_state;

  assign b_ctx  = b_sym.tag.ctx;
  assign b_data = b_sym.kind == SYM_DATA;

  always_comb begin
    if (fin_done) b_state = fin_state;
    else if (fresh[b_ctx]) b_state = '0;
    else b_state = b_read;
  end

  // Accumulate the preamble and the first five pilot blocks
  always_comb begin
    logic  [1:0] reference;
    corr_t       dot;
    b_next    = b_state;
    reference = PILOT_INDEX;
    if (b_sym.kind == SYM_PREAMBLE && int'(b_state.count) < PREAMBLE_SYMBOLS) begin
      reference = UNIQUE_WORD[2*b_state.count[5:0]+:2];
    end
    case (reference)
      2'd0: dot = corr_t'(b_sym.i) + corr_t'(b_sym.q);
      2'd1: dot = corr_t'(b_sym.q) - corr_t'(b_sym.i);
      2'd2: dot = -corr_t'(b_sym.i) - corr_t'(b_sym.q);
      default: dot = corr_t'(b_sym.i) - corr_t'(b_sym.q);
    endcase
    if (!b_data && !b_state.ready && int'(b_state.count) < EST_SYMBOLS) begin
      b_next.corr   = b_state.corr + dot;
      b_next.energy = b_state.energy + b_power;
      b_next.count  = b_state.count + 1'b1;
    end
  end

  assign fin_start = b_valid && b_data && !b_state.ready && !fin_busy && !killed(1'b1, b_sym.tag);
  assign b_hold    = b_valid && b_data && !b_state.ready && !fin_done;
  assign b_commit  = b_valid && advance && !b_hold;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid <= 1'b0;
      fresh   <= '0;
    end else begin
      if (sym_ready) b_valid <= r_valid && !killed(1'b1, r_sym.tag);
      else if (killed(b_valid, b_sym.tag)) b_valid <= 1'b0;
      if (b_commit) fresh[b_ctx] <= 1'b0;
      if (ctx_start_valid) fresh[ctx_start.tag.ctx] <= 1'b1;
    end
  end

  // A held symbol keeps its state, because only its own commit writes it
  always_ff @(posedge clk) begin
    if (sym_ready) begin
      b_sym   <= r_sym;
      b_power <= r_power;
      b_read  <= r_state;
    end
  end

  assign state_wr_en   = b_commit && (b_next != b_state || fresh[b_ctx] || fin_done);
  assign state_wr_addr = b_ctx;
  assign state_wr_data = b_next;

  // ==========================================================================
  // Estimate finalization at the first data symbol
  // ==========================================================================

  typedef enum logic [3:0] {
    FIN_IDLE,
    FIN_SQUARE,
    FIN_DIFF,
    FIN_RECIP,
    FIN_WAIT,
    FIN_GAIN,
    FIN_SCALE,
    FIN_NORM,
    FIN_REPORT,
    FIN_DONE
  } fin_state_e;

  fin_state_e                     fin_step;
  est_t                           fin_base;
  rbd_tag_t                       fin_tag;
  logic       [       WIDE_W-1:0] signal_power;
  logic       [       WIDE_W-1:0] count_energy;
  logic       [       WIDE_W-1:0] noise_power;
  logic       [       WIDE_W-1:0] corr_positive;
  logic                           recip_in_valid;
  logic       [       MANT_W-1:0] recip_in_value;
  logic                           recip_out_valid;
  logic       [       MANT_W-1:0] recip_mantissa;
  logic       [RECIP_SHIFT_W-1:0] recip_shift;
  logic                           recip_second;
  logic       [       MANT_W-1:0] corr_mant;
  logic       [RECIP_SHIFT_W-1:0] corr_shift;
  logic       [       MANT_W-1:0] noise_mant;
  logic       [RECIP_SHIFT_W-1:0] noise_shift;
  logic       [       WIDE_W-1:0] gain_full;
  logic       [       MANT_W-1:0] scale_full;
  logic       [        SHIFT_W:0] signal_lead;
  logic       [        SHIFT_W:0] corr_lead;
  logic       [        SHIFT_W:0] noise_lead;
  logic                           job_valid;
  logic                           job_ready;
  logic                           fin_abandon;

  assign fin_busy = fin_step != FIN_IDLE;
  assign fin_done = fin_step == FIN_DONE && !fin_abandon;

  // Leading one position and the top MANT_W bits below it
  function automatic logic [SHIFT_W:0] lead_one(logic [WIDE_W-1:0] value);
    logic [SHIFT_W:0] lead;
    lead = '0;
    for (int i = 0; i < WIDE_W; i++) begin
      if (value[i]) lead = (SHIFT_W + 1)'(unsigned'(i));
    end
    return lead;
  endfunction

  function automatic logic [MANT_W-1:0] top_bits(logic [WIDE_W-1:0] value, logic [SHIFT_W:0] lead);
    if (lead >= TOP_LEAD) return MANT_W'(value >> (lead - TOP_LEAD));
    return MANT_W'(value << (TOP_LEAD - lead));
  endfunction

  // A shift below zero means a gain beyond the mantissa range, so it saturates
  function automatic logic [MANT_W+SHIFT_W-1:0] clamp_gain(logic [MANT_W-1:0] mant,
                                                           int signed shift);
    if (shift < 0) return {{MANT_W{1'b1}}, SHIFT_W'(0)};
    if (shift >= (1 << SHIFT_W)) return {MANT_W'(0), {SHIFT_W{1'b1}}};
    return {mant, SHIFT_W'(shift)};
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fin_step     <= FIN_IDLE;
      recip_second <= 1'b0;
      fin_abandon  <= 1'b0;
    end else begin
      case (fin_step)
        FIN_IDLE:   if (fin_start) fin_step <= FIN_SQUARE;
        FIN_SQUARE: fin_step <= FIN_DIFF;
        FIN_DIFF:   fin_step <= FIN_RECIP;
        FIN_RECIP: begin
          fin_step     <= FIN_WAIT;
          recip_second <= 1'b0;
        end
        FIN_WAIT: begin
          if (recip_out_valid) begin
            recip_second <= 1'b1;
            if (recip_second) fin_step <= FIN_GAIN;
          end
        end
        FIN_GAIN:   fin_step <= FIN_SCALE;
        FIN_SCALE:  fin_step <= FIN_NORM;
        FIN_NORM:   fin_step <= FIN_REPORT;
        FIN_REPORT: if (job_ready || fin_abandon) fin_step <= FIN_DONE;
        FIN_DONE:   fin_step <= FIN_IDLE;
        default:    fin_step <= FIN_IDLE;
      endcase

      // A killed burst lets its estimate run out without effect, so the
      // reciprocal results in flight are never mistaken for the next burst's
      if (fin_step == FIN_IDLE) fin_abandon <= 1'b0;
      else if (kill_valid && kill.tag == fin_tag) fin_abandon <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    case (fin_step)
      FIN_IDLE: begin
        fin_base <= b_state;
        fin_tag  <= b_sym.tag;
      end
      FIN_SQUARE: begin
        corr_positive <= fin_base.corr > 0 ? WIDE_W'(unsigned'(fin_base.corr)) : WIDE_W'(1);
        signal_power  <= unsigned'(WIDE_W'(fin_base.corr) * WIDE_W'(fin_base.corr));
        count_energy  <= (WIDE_W'(fin_base.count) * WIDE_W'(fin_base.energy)) << 1;
      end
      FIN_DIFF: begin
        noise_power <= count_energy > signal_power ? count_energy - signal_power : WIDE_W'(1);
        corr_lead   <= lead_one(corr_positive);
      end
      FIN_RECIP: noise_lead <= lead_one(noise_power);
      FIN_WAIT: begin
        if (recip_out_valid && !recip_second) begin
          corr_mant  <= recip_mantissa;
          corr_shift <= recip_shift;
        end
        if (recip_out_valid && recip_second) begin
          noise_mant  <= recip_mantissa;
          noise_shift <= recip_shift;
        end
      end
      FIN_GAIN: begin
        gain_full   <= WIDE_W'(fin_base.count) * WIDE_W'(corr_mant);
        signal_lead <= lead_one(signal_power);
      end
      FIN_SCALE: begin
        gain_full <= gain_full * SQRT2_Q14;
        scale_full <= MANT_W'((32'(top_bits(
            signal_power, signal_lead
        )) * 32'(noise_mant)) >> MANT_W);
      end
      FIN_NORM: begin : norm
        logic [SHIFT_W:0] gain_lead;
        gain_lead = lead_one(gain_full);
        fin_state <= fin_base;
        fin_state.ready <= 1'b1;
        {fin_state.gain_mant, fin_state.gain_shift} <= clamp_gain(
            top_bits(
                gain_full, gain_lead
            ),
            32 + int'(corr_shift) + int'(corr_lead) - (MANT_W - 1) - int'(gain_lead)
        );
        // One shift more than the unit gain gives two LSB per nat. At four,
        // most LLRs above 10 dB saturate, and a wrong-sign channel LLR at the
        // limit on a degree-1 parity column outweighs what its one check can
        // return, so the codeword never converges
        {fin_state.scale_mant, fin_state.scale_shift} <= clamp_gain(
            scale_full, 25 + int'(noise_shift) + int'(noise_lead) - (MANT_W - 1) - int'(signal_lead)
        );
      end
      FIN_REPORT, FIN_DONE: ;
      default: ;
    endcase
  end

  assign recip_in_valid = fin_step == FIN_DIFF || fin_step == FIN_RECIP;
  // The reciprocal takes the top bits only; the leading-one position is
  // added back to its shift
  assign recip_in_value = fin_step == FIN_DIFF ? top_bits(
      corr_positive, lead_one(corr_positive)
  ) : top_bits(
      noise_power, lead_one(noise_power)
  );

  rbd_reciprocal #(
      .WIDTH(MANT_W)
  ) u_reciprocal (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (recip_in_valid),
      .in_value    (recip_in_value),
      .out_valid   (recip_out_valid),
      .out_mantissa(recip_mantissa),
      .out_shift   (recip_shift)
  );

  assign job_valid = fin_step == FIN_REPORT && !fin_abandon;

  rbd_demapper_metrics #(
      .WIDE_W(WIDE_W),
      .NUM_W (EST_COUNT_W)
  ) u_metrics (
      .clk          (clk),
      .rst_n        (rst_n),
      .job_valid    (job_valid),
      .job_ready    (job_ready),
      .job_tag      (fin_tag),
      .job_signal   (signal_power),
      .job_noise    (noise_power),
      .job_count    (fin_base.count),
      .job_amplitude(desc_amplitude[fin_tag.ctx]),
      .kill_valid   (kill_valid),
      .kill         (kill),
      .metric_valid (metric_valid),
      .metric_ready (metric_ready),
      .metric       (metric)
  );

  // ==========================================================================
  // Soft demapping
  // ==========================================================================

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
      .in_valid      (b_commit && b_data && !killed(1'b1, b_sym.tag)),
      .in_tag        (b_sym.tag),
      .in_last       (b_sym.last),
      .in_modulation (desc_mod[b_ctx]),
      .in_ratio      (desc_ratio[b_ctx]),
      .in_i          (b_sym.i),
      .in_q          (b_sym.q),
      .in_gain_mant  (b_state.gain_mant),
      .in_gain_shift (b_state.gain_shift),
      .in_scale_mant (b_state.scale_mant),
      .in_scale_shift(b_state.scale_shift),
      .llr_valid     (llr_valid),
      .llr_ready     (llr_ready),
      .llr           (llr)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_finalize_held :
  assert property (@(posedge clk) disable iff (!rst_n) fin_busy && !fin_abandon && !fin_done |-> !sym_ready);
  a_recip_in_wait :
  assert property (@(posedge clk) disable iff (!rst_n) recip_out_valid |-> fin_step == FIN_WAIT);
`endif

endmodule
