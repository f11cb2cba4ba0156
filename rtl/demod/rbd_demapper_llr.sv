// ============================================================================
// rbd_demapper_llr.sv : max-log LLRs for QPSK, 8PSK and 16APSK
// ============================================================================

module rbd_demapper_llr
  import rbd_pkg::*;
#(
    parameter rbd_cfg_t CFG     = RBD_CFG_DEFAULT,
    parameter type      llr_t   = rbd_pkg::rbd_llr_beat_t,
    parameter int       MANT_W  = 16,
    parameter int       SHIFT_W = 6
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       kill_valid,
    input  rbd_kill_t                  kill,
    output logic                       advance,
    input  logic                       in_valid,
    input  rbd_tag_t                   in_tag,
    input  logic                       in_last,
    input  rbd_mod_e                   in_modulation,
    input  logic        [ RATIO_W-1:0] in_ratio,
    input  logic signed [SAMPLE_W-1:0] in_i,
    input  logic signed [SAMPLE_W-1:0] in_q,
    input  logic        [  MANT_W-1:0] in_gain_mant,
    input  logic        [ SHIFT_W-1:0] in_gain_shift,
    input  logic        [  MANT_W-1:0] in_scale_mant,
    input  logic        [ SHIFT_W-1:0] in_scale_shift,
    output logic                       llr_valid,
    input  logic                       llr_ready,
    output llr_t                       llr
);

  // ==========================================================================
  // Sizes and constants
  // ==========================================================================

  localparam int LLR_BITS = int'(CFG.LLR_W);
  localparam int LLR_MAX = (1 << (LLR_BITS - 1)) - 1;
  localparam int Z_W = 16;  // Q3.12, unit constellation
  localparam int UNIT = 1 << 12;
  localparam int PROD_W = 18;
  localparam int METRIC_SUM_W = 24;
  localparam int POINTS = 16;
  localparam int ANGLES = 5;
  localparam int TURN = 48;  // angle unit pi/24

  // cos 15, 22.5, 45, 67.5 and 75 degrees in Q1.14
  localparam logic [ANGLES-1:0][15:0] COS_Q14 = {
    16'd4240, 16'd6270, 16'd11585, 16'd15137, 16'd15826
  };
  localparam logic [ANGLES-1:0][5:0] COS_ANGLE = {6'd10, 6'd9, 6'd6, 6'd3, 6'd2};

  // Point angles in pi/24 indexed by label, b0 the most significant label bit
  localparam logic [3:0][5:0] QPSK_ANGLE = {6'd30, 6'd18, 6'd42, 6'd6};
  localparam logic [7:0][5:0] PSK8_ANGLE = {6'd33, 6'd27, 6'd39, 6'd45, 6'd15, 6'd21, 6'd9, 6'd3};
  localparam logic [POINTS-1:0][5:0] APSK_ANGLE = {
    6'd30,
    6'd18,
    6'd42,
    6'd6,
    6'd34,
    6'd14,
    6'd38,
    6'd10,
    6'd26,
    6'd22,
    6'd46,
    6'd2,
    6'd30,
    6'd18,
    6'd42,
    6'd6
  };
  localparam int APSK_INNER_FIRST = 12;

  typedef logic signed [Z_W-1:0] z_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [METRIC_SUM_W-1:0] msum_t;

  localparam msum_t UNIT_METRIC = msum_t'(UNIT);
  localparam msum_t ZERO_METRIC = msum_t'(0);

  // ==========================================================================
  // Constant tables
  // ==========================================================================

  // Sign and cosine index of cos(angle), angle in pi/24
  function automatic logic [3:0] cos_term(int angle);
    int reduced;
    int folded;
    bit negative;
    reduced = ((angle % TURN) + TURN) % TURN;
    if (reduced <= TURN / 4) begin
      folded   = reduced;
      negative = 1'b0;
    end else if (reduced <= TURN / 2) begin
      folded   = TURN / 2 - reduced;
      negative = 1'b1;
    end else if (reduced <= 3 * TURN / 4) begin
      folded   = reduced - TURN / 2;
      negative = 1'b1;
    end else begin
      folded   = TURN - reduced;
      negative = 1'b0;
    end
    for (int n = 0; n < ANGLES; n++) begin
      if (int'(COS_ANGLE[n]) == folded) return {negative, 3'(n)};
    end
    return '0;
  endfunction

  function automatic longint isqrt(longint value);
    longint low;
    longint high;
    longint middle;
    low  = 0;
    high = longint'(1) <<< 32;
    while (high - low > 1) begin
      middle = (low + high) / 2;
      if (middle * middle <= value) low = middle;
      else high = middle;
    end
    return low;
  endfunction

  // 16APSK radii for ring ratio code c (UQ3.5): R1 = 2 / sqrt(1 + 3 (c/32)^2),
  // R2 = R1 c / 32; radii in Q2.14 and their squares in Q.12
  typedef struct packed {
    logic [15:0] inner;
    logic [15:0] outer;
    logic [15:0] inner_square;
    logic [15:0] outer_square;
  } radii_t;

  function automatic radii_t [255:0] radii_table();
    radii_t [255:0] table_value;
    longint         root;
    longint         inner;
    longint         outer;
    for (int c = 0; c < 256; c++) begin
      root                        = isqrt((longint'(1024) + longint'(3 * c * c)) <<< 16);
      inner                       = ((longint'(1) <<< 28) + root / 2) / root;
      outer                       = (inner * longint'(c) + 64'sd16) / 64'sd32;
      table_value[c].inner        = 16'(unsigned'(inner));
      table_value[c].outer        = 16'(unsigned'(outer));
      table_value[c].inner_square = 16'(unsigned'((inner * inner + (longint'(1) <<< 15)) >>> 16));
      table_value[c].outer_square = 16'(unsigned'((outer * outer + (longint'(1) <<< 15)) >>> 16));
    end
    return table_value;
  endfunction

  localparam radii_t [255:0] RADII = radii_table();

  logic out_valid;

  function automatic logic killed(logic valid, rbd_tag_t tag);
    return valid && kill_valid && kill.tag == tag;
  endfunction

  assign advance = !out_valid || llr_ready;

  // ==========================================================================
  // Stage C: normalization to the unit constellation
  // ==========================================================================

  typedef struct packed {
    rbd_tag_t           tag;
    logic               last;
    rbd_mod_e           modulation;
    logic [RATIO_W-1:0] ratio;
    logic [MANT_W-1:0]  scale_mant;
    logic [SHIFT_W-1:0] scale_shift;
  } side_t;

  typedef struct packed {
    rbd_tag_t           tag;
    logic               last;
    logic [MANT_W-1:0]  scale_mant;
    logic [SHIFT_W-1:0] scale_shift;
  } tail_t;

  logic  c_valid;
  side_t c_side;
  z_t    c_zi;
  z_t    c_zq;

  function automatic z_t normalize(logic signed [SAMPLE_W-1:0] value, logic [MANT_W-1:0] mant,
                                   logic [SHIFT_W-1:0] shift);
    logic signed [SAMPLE_W+MANT_W:0] product;
    logic signed [SAMPLE_W+MANT_W:0] shifted;
    product = (SAMPLE_W + MANT_W + 1)'(value) * (SAMPLE_W + MANT_W + 1)'($signed({1'b0, mant}));
    shifted = product >>> shift;
    if (shifted > (SAMPLE_W + MANT_W + 1)'(2 ** (Z_W - 1) - 1)) return z_t'(2 ** (Z_W - 1) - 1);
    if (shifted < -(SAMPLE_W + MANT_W + 1)'(2 ** (Z_W - 1))) return z_t'(-(2 ** (Z_W - 1)));
    return z_t'(shifted);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_valid <= 1'b0;
    end else if (advance) begin
      c_valid <= in_valid;
    end else if (killed(c_valid, c_side.tag)) begin
      c_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      c_side.tag         <= in_tag;
      c_side.last        <= in_last;
      c_side.modulation  <= in_modulation;
      c_side.ratio       <= in_ratio;
      c_side.scale_mant  <= in_scale_mant;
      c_side.scale_shift <= in_scale_shift;
      c_zi               <= normalize(in_i, in_gain_mant, in_gain_shift);
      c_zq               <= normalize(in_q, in_gain_mant, in_gain_shift);
    end
  end

  // ==========================================================================
  // Stage D: products with the point cosines
  // ==========================================================================

  logic  d_valid;
  side_t d_side;
  prod_t d_prod_i[ANGLES];
  prod_t d_prod_q[ANGLES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d_valid <= 1'b0;
    end else if (advance) begin
      d_valid <= c_valid && !killed(1'b1, c_side.tag);
    end else if (killed(d_valid, d_side.tag)) begin
      d_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      d_side <= c_side;
      for (int n = 0; n < ANGLES; n++) begin
        d_prod_i[n] <= prod_t'((32'(c_zi) * $signed({16'd0, COS_Q14[n]})) >>> 14);
        d_prod_q[n] <= prod_t'((32'(c_zq) * $signed({16'd0, COS_Q14[n]})) >>> 14);
      end
    end
  end

  // ==========================================================================
  // Stage E: projections on every point direction
  // ==========================================================================

  function automatic prod_t projection(int angle, prod_t prod_i[ANGLES], prod_t prod_q[ANGLES]);
    logic  [3:0] cos_part;
    logic  [3:0] sin_part;
    prod_t       term_i;
    prod_t       term_q;
    cos_part = cos_term(angle);
    sin_part = cos_term(angle - TURN / 4);
    term_i   = prod_i[cos_part[2:0]];
    term_q   = prod_q[sin_part[2:0]];
    return (cos_part[3] ? -term_i : term_i) + (sin_part[3] ? -term_q : term_q);
  endfunction

  logic  e_valid;
  side_t e_side;
  prod_t e_qpsk  [     4];
  prod_t e_psk8  [     8];
  prod_t e_apsk  [POINTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e_valid <= 1'b0;
    end else if (advance) begin
      e_valid <= d_valid && !killed(1'b1, d_side.tag);
    end else if (killed(e_valid, e_side.tag)) begin
      e_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      e_side <= d_side;
      for (int k = 0; k < 4; k++) e_qpsk[k] <= projection(int'(QPSK_ANGLE[k]), d_prod_i, d_prod_q);
      for (int k = 0; k < 8; k++) e_psk8[k] <= projection(int'(PSK8_ANGLE[k]), d_prod_i, d_prod_q);
      for (int k = 0; k < POINTS; k++) begin
        e_apsk[k] <= projection(int'(APSK_ANGLE[k]), d_prod_i, d_prod_q);
      end
    end
  end

  // ==========================================================================
  // Stage F: distance metrics, r^2 - 2 r p
  // ==========================================================================

  logic     f_valid;
  tail_t    f_side;
  rbd_mod_e f_modulation;
  msum_t    f_metric     [POINTS];
  radii_t   e_radii;

  assign e_radii = RADII[e_side.ratio];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f_valid <= 1'b0;
    end else if (advance) begin
      f_valid <= e_valid && !killed(1'b1, e_side.tag);
    end else if (killed(f_valid, f_side.tag)) begin
      f_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      f_side.tag         <= e_side.tag;
      f_side.last        <= e_side.last;
      f_side.scale_mant  <= e_side.scale_mant;
      f_side.scale_shift <= e_side.scale_shift;
      f_modulation       <= e_side.modulation;
      for (int k = 0; k < POINTS; k++) begin
        logic  [15:0] radius;
        logic  [15:0] square;
        msum_t        scaled;
        radius = k >= APSK_INNER_FIRST ? e_radii.inner : e_radii.outer;
        square = k >= APSK_INNER_FIRST ? e_radii.inner_square : e_radii.outer_square;
        scaled = msum_t'((40'(e_apsk[k]) * $signed({24'd0, radius})) >>> 14);
        case (e_side.modulation)
          MOD_QPSK: f_metric[k] <= k < 4 ? UNIT_METRIC - (msum_t'(e_qpsk[k%4]) <<< 1) : ZERO_METRIC;
          MOD_8PSK: f_metric[k] <= k < 8 ? UNIT_METRIC - (msum_t'(e_psk8[k%8]) <<< 1) : ZERO_METRIC;
          MOD_16APSK: f_metric[k] <= msum_t'(square) - (scaled <<< 1);
          default: f_metric[k] <= ZERO_METRIC;
        endcase
      end
    end
  end

  // ==========================================================================
  // Stage G: per-bit minima
  // ==========================================================================

  logic               g_valid;
  tail_t              g_side;
  msum_t [QM_MAX-1:0] g_delta;

  function automatic msum_t bit_delta(msum_t metrics[POINTS], int points, int position);
    msum_t zero_min;
    msum_t one_min;
    zero_min = {1'b0, {(METRIC_SUM_W - 1) {1'b1}}};
    one_min  = zero_min;
    for (int k = 0; k < POINTS; k++) begin
      if (k < points) begin
        if (((k >>> position) & 1) == 0) begin
          if (metrics[k] < zero_min) zero_min = metrics[k];
        end else begin
          if (metrics[k] < one_min) one_min = metrics[k];
        end
      end
    end
    return one_min - zero_min;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      g_valid <= 1'b0;
    end else if (advance) begin
      g_valid <= f_valid && !killed(1'b1, f_side.tag);
    end else if (killed(g_valid, g_side.tag)) begin
      g_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      g_side  <= f_side;
      g_delta <= '0;
      case (f_modulation)
        MOD_QPSK: begin
          for (int b = 0; b < 2; b++) g_delta[b] <= bit_delta(f_metric, 4, 1 - b);
        end
        MOD_8PSK: begin
          for (int b = 0; b < 3; b++) g_delta[b] <= bit_delta(f_metric, 8, 2 - b);
        end
        MOD_16APSK: begin
          for (int b = 0; b < 4; b++) g_delta[b] <= bit_delta(f_metric, POINTS, 3 - b);
        end
        default: ;
      endcase
    end
  end

  // ==========================================================================
  // Stage H: noise scaling and saturation
  // ==========================================================================

  function automatic logic [LLR_BITS-1:0] scale_llr(msum_t delta, logic [MANT_W-1:0] mant,
                                                    logic [SHIFT_W-1:0] shift);
    logic signed [METRIC_SUM_W+MANT_W:0] product;
    logic signed [METRIC_SUM_W+MANT_W:0] rounded;
    localparam logic signed [METRIC_SUM_W+MANT_W:0] ROUND_ONE = 1;
    product = (METRIC_SUM_W + MANT_W + 1)'(delta) *
        (METRIC_SUM_W + MANT_W + 1)'($signed({1'b0, mant}));
    if (shift == '0) rounded = product;
    else rounded = ((product >>> (shift - 1'b1)) + ROUND_ONE) >>> 1;
    if (rounded > (METRIC_SUM_W + MANT_W + 1)'(LLR_MAX)) return LLR_BITS'(LLR_MAX);
    if (rounded < -(METRIC_SUM_W + MANT_W + 1)'(LLR_MAX)) return LLR_BITS'(-LLR_MAX);
    return LLR_BITS'(unsigned'(rounded));
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (advance) begin
      out_valid <= g_valid && !killed(1'b1, g_side.tag);
    end else if (killed(out_valid, llr.tag)) begin
      out_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      llr      <= '0;
      llr.tag  <= g_side.tag;
      llr.last <= g_side.last;
      for (int b = 0; b < QM_MAX; b++) begin
        llr.llr[b] <= scale_llr(g_delta[b], g_side.scale_mant, g_side.scale_shift);
      end
    end
  end

  assign llr_valid = out_valid;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_llr_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      llr_valid && !llr_ready && !kill_valid |=> llr_valid && $stable(
      llr
  ));
`endif

endmodule
