// ============================================================================
// rbd_demapper_metrics.sv : gains and Es/N0, power and noise reports
// ============================================================================

module rbd_demapper_metrics
  import rbd_pkg::*;
#(
    parameter int CORR_W   = 22,
    parameter int ENERGY_W = 32,
    parameter int NUM_W    = 7,
    parameter int MANT_W   = 16,
    parameter int SHIFT_W  = 6
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       start,
    input  rbd_tag_t                   start_tag,
    input  logic signed [  CORR_W-1:0] start_corr,
    input  logic        [ENERGY_W-1:0] start_energy,
    input  logic        [   NUM_W-1:0] start_count,
    input  logic        [   AMP_W-1:0] start_amplitude,
    input  logic                       kill_valid,
    input  rbd_kill_t                  kill,
    output logic                       busy,
    output logic                       done,
    output logic        [  MANT_W-1:0] gain_mant,
    output logic        [ SHIFT_W-1:0] gain_shift,
    output logic        [  MANT_W-1:0] scale_mant,
    output logic        [ SHIFT_W-1:0] scale_shift,
    output logic                       metric_valid,
    input  logic                       metric_ready,
    output rbd_metric_t                metric
);

  // ==========================================================================
  // Sizes and constants
  // ==========================================================================

  localparam int WIDE_W = 48;
  localparam int LEAD_W = SHIFT_W + 1;
  localparam int RECIP_SHIFT_W = $clog2(MANT_W);
  localparam int MUL_A_W = 32;
  localparam int MUL_B_W = 22;
  localparam int PRODUCT_W = MUL_A_W + MUL_B_W;
  localparam logic [MUL_B_W-1:0] SQRT2_Q14 = 23170;  // sqrt(2) in Q2.14
  localparam logic [LEAD_W-1:0] TOP_LEAD = LEAD_W'(MANT_W - 1);

  // Log and power-of-two tables
  localparam int TABLE_BITS = 7;
  localparam int TABLE_SIZE = 1 << TABLE_BITS;
  localparam int FRAC_BITS = 12;
  localparam int INT_BITS = $clog2(WIDE_W);
  localparam int LOG_W = INT_BITS + FRAC_BITS + 2;

  // 10*log10(2) in Q.12 and 2^(1/128) in Q.30
  localparam logic [MUL_B_W-1:0] DB_PER_OCTAVE = 12330;
  localparam longint ROOT_128_OF_2 = 1079572136;

  // Power-of-two references of the three reports
  localparam int SYMBOL_POWER_LOG2 = 2 * $clog2(SYMBOL_RMS);
  localparam int AMP_FRAC = 4;
  localparam int NOISE_REPORT_SHIFT = 8;

  typedef logic signed [CORR_W-1:0] corr_t;
  typedef logic signed [LOG_W-1:0] log_t;

  // log2(1 + k/128) in Q.12, bit by bit from repeated squaring
  /* verilator coverage_off */  // Kept out of coverage because it runs only during elaboration
  function automatic logic [TABLE_SIZE-1:0][FRAC_BITS-1:0] log_table();
    logic   [TABLE_SIZE-1:0][FRAC_BITS-1:0] table_value;
    longint                                 x;
    longint                                 result;
    for (int k = 0; k < TABLE_SIZE; k++) begin
      x      = ((longint'(TABLE_SIZE) + longint'(k)) <<< 30) / longint'(TABLE_SIZE);
      result = 0;
      for (int b = 0; b < FRAC_BITS + 2; b++) begin
        x      = (x * x) >>> 30;
        result = result << 1;
        if (x >= (longint'(2) <<< 30)) begin
          x      = x >>> 1;
          result = result | 1;
        end
      end
      table_value[k] = FRAC_BITS'(unsigned'((result + 2) >>> 2));
    end
    return table_value;
  endfunction

  // 2^(k/128) in Q1.15 by repeated multiplication
  function automatic logic [TABLE_SIZE-1:0][15:0] exp_table();
    logic   [TABLE_SIZE-1:0][15:0] table_value;
    longint                        x;
    x = longint'(1) <<< 30;
    for (int k = 0; k < TABLE_SIZE; k++) begin
      table_value[k] = 16'(unsigned'((x + (longint'(1) <<< 14)) >>> 15));
      x              = (x * ROOT_128_OF_2) >>> 30;
    end
    return table_value;
  endfunction
  /* verilator coverage_on */

  localparam logic [TABLE_SIZE-1:0][FRAC_BITS-1:0] LOG_TABLE = log_table();
  localparam logic [TABLE_SIZE-1:0][15:0] EXP_TABLE = exp_table();

  // ==========================================================================
  // Sequence
  // ==========================================================================

  // The gains are formed first, while the first data symbol waits, and the
  // reports after it has gone on. One multiplier and one normalizer serve
  // every step, each registering its result for the next.
  typedef enum logic [4:0] {
    STEP_IDLE,
    STEP_SQUARE,
    STEP_ENERGY,
    STEP_NOISE,
    STEP_NOISE_TOP,
    STEP_NOISE_RECIP,
    STEP_COUNT_LOG,
    STEP_AMP_LOG,
    STEP_WAIT,
    STEP_GAIN,
    STEP_GAIN_ROOT,
    STEP_SCALE,
    STEP_CLAMP,
    STEP_DONE,
    STEP_SUMS,
    STEP_ESN0,
    STEP_POWER,
    STEP_REPORT,
    STEP_HAND
  } step_e;

  step_e                        step;
  logic                         abandon;
  rbd_tag_t                     tag;
  corr_t                        corr;
  logic     [     ENERGY_W-1:0] energy;
  logic     [        NUM_W-1:0] count;
  logic     [        AMP_W-1:0] amplitude;
  logic     [       WIDE_W-1:0] signal_power;
  logic     [       WIDE_W-1:0] noise_power;
  logic     [       LEAD_W-1:0] corr_lead;
  logic     [       LEAD_W-1:0] signal_lead;
  logic     [       MANT_W-1:0] signal_top;
  logic     [       LEAD_W-1:0] noise_lead;
  logic     [      2*NUM_W-1:0] count_square;
  logic     [      2*AMP_W-1:0] amplitude_square;
  logic     [              1:0] recip_results;
  logic     [       MANT_W-1:0] corr_mant;
  logic     [RECIP_SHIFT_W-1:0] corr_shift;
  logic     [       MANT_W-1:0] noise_mant;
  logic     [RECIP_SHIFT_W-1:0] noise_shift;
  log_t                         log_signal;
  log_t                         log_noise;
  log_t                         log_count;
  log_t                         log_amplitude;
  log_t                         ratio_esn0;
  log_t                         ratio_power;
  log_t                         ratio_noise;
  logic     [     METRIC_W-1:0] esn0_value;
  logic     [     METRIC_W-1:0] power_value;
  logic     [     METRIC_W-1:0] noise_value;
  logic                         sender_busy;

  assign busy = step != STEP_IDLE;
  assign done = step == STEP_DONE && !abandon;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step <= STEP_IDLE;
    end else begin
      case (step)
        STEP_IDLE:        if (start) step <= STEP_SQUARE;
        STEP_SQUARE:      step <= STEP_ENERGY;
        STEP_ENERGY:      step <= STEP_NOISE;
        STEP_NOISE:       step <= STEP_NOISE_TOP;
        STEP_NOISE_TOP:   step <= STEP_NOISE_RECIP;
        STEP_NOISE_RECIP: step <= STEP_COUNT_LOG;
        STEP_COUNT_LOG:   step <= STEP_AMP_LOG;
        STEP_AMP_LOG:     step <= STEP_WAIT;
        STEP_WAIT:        if (recip_results == 2'd2) step <= STEP_GAIN;
        STEP_GAIN:        step <= STEP_GAIN_ROOT;
        STEP_GAIN_ROOT:   step <= STEP_SCALE;
        STEP_SCALE:       step <= STEP_CLAMP;
        STEP_CLAMP:       step <= STEP_DONE;
        STEP_DONE:        step <= STEP_SUMS;
        STEP_SUMS:        step <= STEP_ESN0;
        STEP_ESN0:        step <= STEP_POWER;
        STEP_POWER:       step <= STEP_REPORT;
        STEP_REPORT:      step <= STEP_HAND;
        STEP_HAND:        if (abandon || !sender_busy) step <= STEP_IDLE;
        default:          step <= STEP_IDLE;
      endcase
    end
  end

  // A killed burst lets its steps run out without effect, so the reciprocal
  // results in flight are never mistaken for the next burst's
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) abandon <= 1'b0;
    else if (step == STEP_IDLE) abandon <= 1'b0;
    else if (kill_valid && kill.tag == tag) abandon <= 1'b1;
  end

  // ==========================================================================
  // Shared multiplier and normalizer
  // ==========================================================================

  logic [  MUL_A_W-1:0] mul_a;
  logic [  MUL_B_W-1:0] mul_b;
  logic [PRODUCT_W-1:0] product;
  logic [   WIDE_W-1:0] norm_in;
  logic [   LEAD_W-1:0] norm_lead;
  logic [   MANT_W-1:0] norm_top;
  log_t                 norm_log;
  logic [   WIDE_W-1:0] count_energy;
  logic [  MUL_B_W-1:0] corr_magnitude;
  logic [   WIDE_W-1:0] corr_positive;

  function automatic logic [MUL_A_W-1:0] magnitude(log_t value);
    return MUL_A_W'(unsigned'(value[LOG_W-1] ? -value : value));
  endfunction

  assign corr_magnitude = unsigned'(corr[CORR_W-1] ? -corr : corr);
  assign corr_positive  = corr > 0 ? WIDE_W'(unsigned'(corr)) : WIDE_W'(1);
  assign count_energy   = WIDE_W'(product) << 1;

  always_comb begin
    mul_a   = '0;
    mul_b   = '0;
    norm_in = '0;
    case (step)
      STEP_SQUARE: begin
        mul_a   = MUL_A_W'(corr_magnitude);
        mul_b   = corr_magnitude;
        norm_in = corr_positive;
      end
      STEP_ENERGY: begin
        mul_a   = energy;
        mul_b   = MUL_B_W'(count);
        norm_in = WIDE_W'(product);
      end
      STEP_NOISE: begin
        mul_a = MUL_A_W'(count);
        mul_b = MUL_B_W'(count);
      end
      STEP_NOISE_TOP: begin
        mul_a   = MUL_A_W'(amplitude);
        mul_b   = MUL_B_W'(amplitude);
        norm_in = noise_power;
      end
      STEP_NOISE_RECIP: norm_in = WIDE_W'(count_square);
      STEP_COUNT_LOG: norm_in = WIDE_W'(amplitude_square);
      STEP_GAIN: begin
        mul_a = MUL_A_W'(corr_mant);
        mul_b = MUL_B_W'(count);
      end
      STEP_GAIN_ROOT: begin
        mul_a = MUL_A_W'(product);
        mul_b = SQRT2_Q14;
      end
      STEP_SCALE: begin
        mul_a   = MUL_A_W'(signal_top);
        mul_b   = MUL_B_W'(noise_mant);
        norm_in = WIDE_W'(product);
      end
      STEP_SUMS: ;
      STEP_ESN0: begin
        mul_a = magnitude(ratio_esn0);
        mul_b = DB_PER_OCTAVE;
      end
      STEP_POWER: begin
        mul_a = magnitude(ratio_power);
        mul_b = DB_PER_OCTAVE;
      end
      STEP_IDLE, STEP_AMP_LOG, STEP_WAIT, STEP_CLAMP, STEP_DONE, STEP_REPORT, STEP_HAND: ;
      default: ;
    endcase
  end

  // Leading one position and the top MANT_W bits below it
  function automatic logic [LEAD_W-1:0] lead_one(logic [WIDE_W-1:0] value);
    logic [LEAD_W-1:0] lead;
    lead = '0;
    for (int i = 0; i < WIDE_W; i++) begin
      if (value[i]) lead = LEAD_W'(unsigned'(i));
    end
    return lead;
  endfunction

  function automatic logic [MANT_W-1:0] top_bits(logic [WIDE_W-1:0] value, logic [LEAD_W-1:0] lead);
    if (lead >= TOP_LEAD) return MANT_W'(value >> (lead - TOP_LEAD));
    return MANT_W'(value << (TOP_LEAD - lead));
  endfunction

  always_ff @(posedge clk) begin
    logic [LEAD_W-1:0] lead;
    lead = lead_one(norm_in);
    product   <= PRODUCT_W'(mul_a) * PRODUCT_W'(mul_b);
    norm_lead <= lead;
    norm_top  <= top_bits(norm_in, lead);
  end

  // log2 in Q.12, the leading one and the table entry of the next seven bits
  assign norm_log = log_t'({norm_lead[INT_BITS-1:0], LOG_TABLE[norm_top[MANT_W-2-:TABLE_BITS]]});

  // ==========================================================================
  // Reciprocals
  // ==========================================================================

  logic                     recip_in_valid;
  logic                     recip_out_valid;
  logic [       MANT_W-1:0] recip_mantissa;
  logic [RECIP_SHIFT_W-1:0] recip_shift;

  // The reciprocal takes the top bits only; the leading-one position is
  // added back to its shift
  assign recip_in_valid = step == STEP_ENERGY || step == STEP_NOISE_RECIP;

  rbd_reciprocal #(
      .WIDTH(MANT_W)
  ) u_reciprocal (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (recip_in_valid),
      .in_value    (norm_top),
      .out_valid   (recip_out_valid),
      .out_mantissa(recip_mantissa),
      .out_shift   (recip_shift)
  );

  // ==========================================================================
  // Gains
  // ==========================================================================

  // A shift below zero means a gain beyond the mantissa range, so it saturates
  function automatic logic [MANT_W+SHIFT_W-1:0] clamp_gain(logic [MANT_W-1:0] mant,
                                                           int signed shift);
    if (shift < 0) return {{MANT_W{1'b1}}, SHIFT_W'(0)};
    if (shift >= (1 << SHIFT_W)) return {MANT_W'(0), {SHIFT_W{1'b1}}};
    return {mant, SHIFT_W'(shift)};
  endfunction

  always_ff @(posedge clk) begin
    if (recip_out_valid) begin
      if (recip_results == 2'd0) begin
        corr_mant  <= recip_mantissa;
        corr_shift <= recip_shift;
      end else begin
        noise_mant  <= recip_mantissa;
        noise_shift <= recip_shift;
      end
    end
    case (step)
      STEP_IDLE: begin
        tag       <= start_tag;
        corr      <= start_corr;
        energy    <= start_energy;
        count     <= start_count;
        amplitude <= start_amplitude;
      end
      STEP_ENERGY: begin
        signal_power <= WIDE_W'(product);
        corr_lead    <= norm_lead;
      end
      STEP_NOISE: begin
        noise_power <= count_energy > signal_power ? count_energy - signal_power : WIDE_W'(1);
        signal_lead <= norm_lead;
        signal_top  <= norm_top;
        log_signal  <= norm_log;
      end
      STEP_NOISE_TOP: count_square <= (2 * NUM_W)'(product);
      STEP_NOISE_RECIP: begin
        noise_lead       <= norm_lead;
        log_noise        <= norm_log;
        amplitude_square <= (2 * AMP_W)'(product);
      end
      STEP_COUNT_LOG: log_count <= norm_log;
      STEP_AMP_LOG: log_amplitude <= norm_log;
      STEP_CLAMP: begin
        {gain_mant, gain_shift} <= clamp_gain(
            norm_top, 32 + int'(corr_shift) + int'(corr_lead) - (MANT_W - 1) - int'(norm_lead)
        );
        // One shift more than the unit gain gives two LSB per nat. At four,
        // most LLRs above 10 dB saturate, and a wrong-sign channel LLR at the
        // limit on a degree-1 parity column outweighs what its one check can
        // return, so the codeword never converges
        {scale_mant, scale_shift} <= clamp_gain(
            MANT_W'(product >> MANT_W),
            25 + int'(noise_shift) + int'(noise_lead) - (MANT_W - 1) - int'(signal_lead)
        );
      end
      STEP_SQUARE,
      STEP_WAIT,
      STEP_GAIN,
      STEP_GAIN_ROOT,
      STEP_SCALE,
      STEP_DONE,
      STEP_SUMS,
      STEP_ESN0,
      STEP_POWER,
      STEP_REPORT,
      STEP_HAND:
      ;
      default: ;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) recip_results <= '0;
    else if (step == STEP_IDLE) recip_results <= '0;
    else if (recip_out_valid) recip_results <= recip_results + 1'b1;
  end

  // ==========================================================================
  // Reports
  // ==========================================================================

  // Saturated Q8.8 of a product in Q.16, negated for a negative ratio
  function automatic logic [METRIC_W-1:0] to_q8_8(logic [PRODUCT_W-1:0] magnitude_product,
                                                  logic negative);
    logic signed [PRODUCT_W:0] signed_product;
    logic signed [PRODUCT_W:0] rounded;
    signed_product = signed'({1'b0, magnitude_product});
    if (negative) signed_product = -signed_product;
    rounded = (signed_product + (PRODUCT_W + 1)'(32768)) >>> 16;
    if (rounded > (PRODUCT_W + 1)'(32767)) return 16'h7FFF;
    if (rounded < -(PRODUCT_W + 1)'(32768)) return 16'h8000;
    return rounded[15:0];
  endfunction

  // Noise power from its log, saturated to the report width
  function automatic logic [METRIC_W-1:0] noise_of(log_t ratio);
    log_t        exponent;
    logic [15:0] fraction;
    exponent = ratio >>> FRAC_BITS;
    fraction = EXP_TABLE[ratio[FRAC_BITS-1-:TABLE_BITS]];
    if (exponent < 0) return '0;
    if (exponent >= log_t'(METRIC_W)) return '1;
    return 16'((32'(fraction) << exponent[$clog2(METRIC_W)-1:0]) >> 15);
  endfunction

  always_ff @(posedge clk) begin
    case (step)
      STEP_SUMS: begin
        ratio_esn0 <= log_signal - log_noise;
        ratio_power <= log_signal - log_count - log_t'((SYMBOL_POWER_LOG2 + 1) << FRAC_BITS);
        ratio_noise <= log_noise + log_amplitude - log_count -
            log_t'((SYMBOL_POWER_LOG2 + 2 * AMP_FRAC + NOISE_REPORT_SHIFT + 1) << FRAC_BITS);
      end
      STEP_POWER: esn0_value <= to_q8_8(product, ratio_esn0 < 0);
      STEP_REPORT: begin
        power_value <= to_q8_8(product, ratio_power < 0);
        noise_value <= noise_of(ratio_noise);
      end
      STEP_IDLE,
      STEP_SQUARE,
      STEP_ENERGY,
      STEP_NOISE,
      STEP_NOISE_TOP,
      STEP_NOISE_RECIP,
      STEP_COUNT_LOG,
      STEP_AMP_LOG,
      STEP_WAIT,
      STEP_GAIN,
      STEP_GAIN_ROOT,
      STEP_SCALE,
      STEP_CLAMP,
      STEP_DONE,
      STEP_ESN0,
      STEP_HAND:
      ;
      default: ;
    endcase
  end

  // Three beats go out from their own registers, so that the next burst's
  // gains can be formed while the report waits
  rbd_tag_t    sender_tag;
  logic [ 1:0] sent;
  logic [METRIC_W-1:0] sender_value[3];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sender_busy <= 1'b0;
      sent        <= '0;
    end else begin
      if (step == STEP_HAND && !abandon && !sender_busy) begin
        sender_busy <= 1'b1;
        sent        <= '0;
      end else if (sender_busy && metric_ready) begin
        sent <= sent + 1'b1;
        if (sent == 2'd2) sender_busy <= 1'b0;
      end

      // A killed burst reports nothing more
      if (kill_valid && kill.tag == sender_tag && sender_busy) sender_busy <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (step == STEP_HAND && !sender_busy) begin
      sender_tag      <= tag;
      sender_value[0] <= esn0_value;
      sender_value[1] <= power_value;
      sender_value[2] <= noise_value;
    end
  end

  always_comb begin
    metric       = '0;
    metric.tag   = sender_tag;
    metric.value = sender_value[sent];
    case (sent)
      2'd0:    metric.kind = MET_ESN0;
      2'd1:    metric.kind = MET_POWER;
      default: metric.kind = MET_NOISE;
    endcase
  end

  assign metric_valid = sender_busy;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy);
  a_recip_two :
  assert property (@(posedge clk) disable iff (!rst_n) recip_out_valid |-> recip_results < 2'd2);
  a_metric_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      metric_valid && !metric_ready && !(kill_valid && kill.tag == sender_tag) |=> metric_valid &&
      $stable(
      metric
  ));
`endif

endmodule
