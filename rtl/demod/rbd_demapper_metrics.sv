// ============================================================================
// rbd_demapper_metrics.sv : Es/N0, power and noise reports in dB
// ============================================================================

module rbd_demapper_metrics
  import rbd_pkg::*;
#(
    parameter int WIDE_W = 48,
    parameter int NUM_W  = 8
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     job_valid,
    output logic                     job_ready,
    input  rbd_tag_t                 job_tag,
    input  logic        [WIDE_W-1:0] job_signal,     // C^2
    input  logic        [WIDE_W-1:0] job_noise,      // 2NE - C^2
    input  logic        [ NUM_W-1:0] job_count,      // N
    input  logic        [ AMP_W-1:0] job_amplitude,  // expected RMS, UQ12.4
    input  logic                     kill_valid,
    input  rbd_kill_t                kill,
    output logic                     metric_valid,
    input  logic                     metric_ready,
    output rbd_metric_t              metric
);

  // ==========================================================================
  // Log and power-of-two tables
  // ==========================================================================

  localparam int TABLE_BITS = 7;
  localparam int TABLE_SIZE = 1 << TABLE_BITS;
  localparam int FRAC_BITS = 12;
  localparam int INT_BITS = $clog2(WIDE_W);
  localparam int LOG_W = INT_BITS + FRAC_BITS + 2;

  // 10*log10(2) in Q.12 and 2^(1/128) in Q.30
  localparam longint DB_PER_OCTAVE = 12330;
  localparam longint ROOT_128_OF_2 = 1079572136;

  // Power-of-two references of the three reports
  localparam int SYMBOL_POWER_LOG2 = 2 * $clog2(SYMBOL_RMS);
  localparam int AMP_FRAC = 4;
  localparam int NOISE_REPORT_SHIFT = 8;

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

  typedef logic signed [LOG_W-1:0] log_t;

  localparam logic [INT_BITS-1:0] TABLE_LEAD = INT_BITS'(TABLE_BITS);

  // log2 in Q.12, leading one plus the table entry of the next seven bits
  function automatic log_t log2_of(logic [WIDE_W-1:0] value);
    logic [  INT_BITS-1:0] lead;
    logic [TABLE_BITS-1:0] index;
    lead = '0;
    for (int i = 0; i < WIDE_W; i++) begin
      if (value[i]) lead = INT_BITS'(unsigned'(i));
    end
    if (lead >= TABLE_LEAD) index = TABLE_BITS'(value >> (lead - TABLE_LEAD));
    else index = TABLE_BITS'(value << (TABLE_LEAD - lead));
    return log_t'({lead, LOG_TABLE[index]});
  endfunction

  // ==========================================================================
  // Sequencer
  // ==========================================================================

  typedef enum logic [2:0] {
    STEP_IDLE,
    STEP_LOGS,
    STEP_SUMS,
    STEP_SCALE,
    STEP_NOISE,
    STEP_SEND
  } step_e;

  step_e                      step;
  rbd_tag_t                   tag;
  logic        [  WIDE_W-1:0] signal_power;
  logic        [  WIDE_W-1:0] noise_power;
  logic        [   NUM_W-1:0] count;
  logic        [   AMP_W-1:0] amplitude;
  log_t                       log_signal;
  log_t                       log_noise;
  log_t                       log_count;
  log_t                       log_amplitude;
  log_t                       ratio_esn0;
  log_t                       ratio_power;
  log_t                       ratio_noise;
  logic signed [        47:0] db_esn0;
  logic signed [        47:0] db_power;
  logic        [METRIC_W-1:0] noise_value;
  logic        [         1:0] sent;
  logic                       out_valid;
  logic                       out_ready;
  rbd_metric_t                out_metric;

  assign job_ready = step == STEP_IDLE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step <= STEP_IDLE;
      sent <= '0;
    end else begin
      case (step)
        STEP_IDLE: if (job_valid) step <= STEP_LOGS;
        STEP_LOGS: step <= STEP_SUMS;
        STEP_SUMS: step <= STEP_SCALE;
        STEP_SCALE: step <= STEP_NOISE;
        STEP_NOISE: begin
          step <= STEP_SEND;
          sent <= '0;
        end
        STEP_SEND: begin
          if (out_valid && out_ready) begin
            sent <= sent + 1'b1;
            if (sent == 2'd2) step <= STEP_IDLE;
          end
        end
        default: step <= STEP_IDLE;
      endcase

      // A killed burst reports nothing more
      if (kill_valid && kill.tag == tag && step != STEP_IDLE) step <= STEP_IDLE;
    end
  end

  // ==========================================================================
  // Arithmetic
  // ==========================================================================

  logic [2*AMP_W-1:0] amplitude_square;
  logic [ WIDE_W-1:0] count_square;
  log_t               noise_exponent;
  logic [       15:0] noise_mantissa;

  assign amplitude_square = amplitude * amplitude;
  assign count_square     = WIDE_W'(count) * WIDE_W'(count);

  always_ff @(posedge clk) begin
    case (step)
      STEP_IDLE: begin
        tag          <= job_tag;
        signal_power <= job_signal;
        noise_power  <= job_noise;
        count        <= job_count;
        amplitude    <= job_amplitude;
      end
      STEP_LOGS: begin
        log_signal    <= log2_of(signal_power);
        log_noise     <= log2_of(noise_power);
        log_count     <= log2_of(count_square);
        log_amplitude <= log2_of(WIDE_W'(amplitude_square));
      end
      STEP_SUMS: begin
        ratio_esn0 <= log_signal - log_noise;
        ratio_power <= log_signal - log_count - log_t'((SYMBOL_POWER_LOG2 + 1) << FRAC_BITS);
        ratio_noise <= log_noise + log_amplitude - log_count -
            log_t'((SYMBOL_POWER_LOG2 + 2 * AMP_FRAC + NOISE_REPORT_SHIFT + 1) << FRAC_BITS);
      end
      STEP_SCALE: begin
        db_esn0  <= 48'(ratio_esn0) * 48'(DB_PER_OCTAVE);
        db_power <= 48'(ratio_power) * 48'(DB_PER_OCTAVE);
      end
      STEP_NOISE: noise_value <= noise_mantissa;
      STEP_SEND: ;
      default: ;
    endcase
  end

  // Noise power from its log, saturated to the report width
  assign noise_exponent = ratio_noise >>> FRAC_BITS;

  always_comb begin
    logic [15:0] fraction;
    fraction = EXP_TABLE[ratio_noise[FRAC_BITS-1-:TABLE_BITS]];
    if (noise_exponent < 0) begin
      noise_mantissa = '0;
    end else if (noise_exponent >= log_t'(METRIC_W)) begin
      noise_mantissa = '1;
    end else begin
      noise_mantissa = 16'((32'(fraction) << noise_exponent[$clog2(METRIC_W)-1:0]) >> 15);
    end
  end

  // ==========================================================================
  // Report beats
  // ==========================================================================

  function automatic logic [METRIC_W-1:0] to_q8_8(logic signed [47:0] product);
    logic signed [47:0] rounded;
    rounded = (product + 48'sd32768) >>> 16;
    if (rounded > 48'sd32767) return 16'h7FFF;
    if (rounded < -48'sd32768) return 16'h8000;
    return rounded[15:0];
  endfunction

  always_comb begin
    out_metric     = '0;
    out_metric.tag = tag;
    case (sent)
      2'd0: begin
        out_metric.kind  = MET_ESN0;
        out_metric.value = to_q8_8(db_esn0);
      end
      2'd1: begin
        out_metric.kind  = MET_POWER;
        out_metric.value = to_q8_8(db_power);
      end
      default: begin
        out_metric.kind  = MET_NOISE;
        out_metric.value = noise_value;
      end
    endcase
  end

  assign out_valid    = step == STEP_SEND;
  assign out_ready    = metric_ready;
  assign metric_valid = out_valid;
  assign metric       = out_metric;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_metric_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      metric_valid && !metric_ready && !(kill_valid && kill.tag == tag) |=> metric_valid &&
      $stable(
      metric
  ));
`endif

endmodule
