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

  /* verilator coverage_off */  // Kept out of coverage because it runs only during elaboration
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
  /* verilator coverage_on */

  localparam radii_t [255:0] RADII = radii_table();

  logic out_valid;

  function automatic logic killed(logic valid, rbd_tag_t tag);
    return valid && kill_valid && kill.tag == tag;
  endfunction

  assign advance = !out_valid || llr_ready;

  // ==========================================================================
  // Stage C: inputs
  // ==========================================================================

  // The symbol and its gains come straight from the estimator state macro,
  // so they are registered before any arithmetic
  typedef struct packed {
    rbd_tag_t           tag;
    logic               last;
    rbd_mod_e           modulation;
    logic [MANT_W-1:0]  scale_mant;
    logic [SHIFT_W-1:0] scale_shift;
  } side_t;

  typedef struct packed {
    rbd_tag_t           tag;
    logic               last;
    logic [MANT_W-1:0]  scale_mant;
    logic [SHIFT_W-1:0] scale_shift;
  } tail_t;

  logic                       c_valid;
  side_t                      c_side;
  logic        [ RATIO_W-1:0] c_ratio;
  logic signed [SAMPLE_W-1:0] c_i;
  logic signed [SAMPLE_W-1:0] c_q;
  logic        [  MANT_W-1:0] c_gain_mant;
  logic        [ SHIFT_W-1:0] c_gain_shift;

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
      c_side.scale_mant  <= in_scale_mant;
      c_side.scale_shift <= in_scale_shift;
      c_ratio            <= in_ratio;
      c_i                <= in_i;
      c_q                <= in_q;
      c_gain_mant        <= in_gain_mant;
      c_gain_shift       <= in_gain_shift;
    end
  end

  // ==========================================================================
  // Stage D: normalization to the unit constellation
  // ==========================================================================

  logic   d_valid;
  side_t  d_side;
  radii_t d_radii;
  z_t     d_zi;
  z_t     d_zq;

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
      d_valid <= 1'b0;
    end else if (advance) begin
      d_valid <= c_valid && !killed(1'b1, c_side.tag);
    end else if (killed(d_valid, d_side.tag)) begin
      d_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      d_side  <= c_side;
      d_radii <= RADII[c_ratio];
      d_zi    <= normalize(c_i, c_gain_mant, c_gain_shift);
      d_zq    <= normalize(c_q, c_gain_mant, c_gain_shift);
    end
  end

  // ==========================================================================
  // Stage E: products with the point cosines
  // ==========================================================================

  logic   e_valid;
  side_t  e_side;
  radii_t e_radii;
  prod_t  e_prod_i[ANGLES];
  prod_t  e_prod_q[ANGLES];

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
      e_side  <= d_side;
      e_radii <= d_radii;
      for (int n = 0; n < ANGLES; n++) begin
        e_prod_i[n] <= prod_t'((32'(d_zi) * $signed({16'd0, COS_Q14[n]})) >>> 14);
        e_prod_q[n] <= prod_t'((32'(d_zq) * $signed({16'd0, COS_Q14[n]})) >>> 14);
      end
    end
  end

  // ==========================================================================
  // Stage F: projections on every point direction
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

  logic   f_valid;
  side_t  f_side;
  radii_t f_radii;
  prod_t  f_qpsk  [     4];
  prod_t  f_psk8  [     8];
  prod_t  f_apsk  [POINTS];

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
      f_side  <= e_side;
      f_radii <= e_radii;
      for (int k = 0; k < 4; k++) f_qpsk[k] <= projection(int'(QPSK_ANGLE[k]), e_prod_i, e_prod_q);
      for (int k = 0; k < 8; k++) f_psk8[k] <= projection(int'(PSK8_ANGLE[k]), e_prod_i, e_prod_q);
      for (int k = 0; k < POINTS; k++) begin
        f_apsk[k] <= projection(int'(APSK_ANGLE[k]), e_prod_i, e_prod_q);
      end
    end
  end

  // ==========================================================================
  // Stage G: distance metrics, r^2 - 2 r p
  // ==========================================================================

  // Metrics are placed by label shifted up to four bits, so that label bit b
  // of every modulation sits in index bit 3 - b. Indices that carry no point
  // hold the largest metric and never win a minimum.
  localparam msum_t NO_POINT = {1'b0, {(METRIC_SUM_W - 1) {1'b1}}};

  logic     g_valid;
  tail_t    g_side;
  rbd_mod_e g_modulation;
  msum_t    g_metric     [POINTS];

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
      g_side.tag         <= f_side.tag;
      g_side.last        <= f_side.last;
      g_side.scale_mant  <= f_side.scale_mant;
      g_side.scale_shift <= f_side.scale_shift;
      g_modulation       <= f_side.modulation;
      for (int k = 0; k < POINTS; k++) begin
        logic  [15:0] radius;
        logic  [15:0] square;
        msum_t        scaled;
        radius = k >= APSK_INNER_FIRST ? f_radii.inner : f_radii.outer;
        square = k >= APSK_INNER_FIRST ? f_radii.inner_square : f_radii.outer_square;
        scaled = msum_t'((40'(f_apsk[k]) * $signed({24'd0, radius})) >>> 14);
        case (f_side.modulation)
          MOD_QPSK: begin
            g_metric[k] <= k % 4 == 0 ? UNIT_METRIC - (msum_t'(f_qpsk[k/4]) <<< 1) : NO_POINT;
          end
          MOD_8PSK: begin
            g_metric[k] <= k % 2 == 0 ? UNIT_METRIC - (msum_t'(f_psk8[k/2]) <<< 1) : NO_POINT;
          end
          MOD_16APSK: g_metric[k] <= msum_t'(square) - (scaled <<< 1);
          default: g_metric[k] <= NO_POINT;
        endcase
      end
    end
  end

  // ==========================================================================
  // Stage H: per-bit minima, first two levels
  // ==========================================================================

  // Each bit compares eight metrics with the bit clear and eight with it
  // set, as trees of three levels over stages H and I
  localparam int SETS = 2 * QM_MAX;
  localparam int SET_POINTS = POINTS / 2;
  localparam int SET_PAIRS = SET_POINTS / 4;

  function automatic msum_t lower(msum_t a, msum_t b);
    return a < b ? a : b;
  endfunction

  // Metric index of point n of the set for label bit b with value v
  function automatic int set_member(int b, int v, int n);
    int position;
    int low;
    position = 3 - b;
    low      = n & ((1 << position) - 1);
    return ((n >>> position) << (position + 1)) | (v << position) | low;
  endfunction

  logic     h_valid;
  tail_t    h_side;
  rbd_mod_e h_modulation;
  msum_t    h_partial    [SETS][SET_PAIRS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      h_valid <= 1'b0;
    end else if (advance) begin
      h_valid <= g_valid && !killed(1'b1, g_side.tag);
    end else if (killed(h_valid, h_side.tag)) begin
      h_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      h_side       <= g_side;
      h_modulation <= g_modulation;
      for (int b = 0; b < QM_MAX; b++) begin
        for (int v = 0; v < 2; v++) begin
          for (int p = 0; p < SET_PAIRS; p++) begin
            h_partial[2*b+v][p] <= lower(
                lower(
                    g_metric[set_member(b, v, 4*p)], g_metric[set_member(b, v, 4*p+1)]
                ),
                lower(
                    g_metric[set_member(b, v, 4*p+2)], g_metric[set_member(b, v, 4*p+3)])
            );
          end
        end
      end
    end
  end

  // ==========================================================================
  // Stage I: per-bit minima, last level and difference
  // ==========================================================================

  logic  i_valid;
  tail_t i_side;
  msum_t i_delta [QM_MAX];

  // Arms assign and one return follows, so that line coverage counts them
  function automatic int bits_of(rbd_mod_e modulation);
    int bits;
    case (modulation)
      MOD_QPSK:   bits = 2;
      MOD_8PSK:   bits = 3;
      MOD_16APSK: bits = 4;
      default:    bits = 0;
    endcase
    return bits;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      i_valid <= 1'b0;
    end else if (advance) begin
      i_valid <= h_valid && !killed(1'b1, h_side.tag);
    end else if (killed(i_valid, i_side.tag)) begin
      i_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      i_side <= h_side;
      for (int b = 0; b < QM_MAX; b++) begin
        if (b < bits_of(h_modulation)) begin
          i_delta[b] <= lower(h_partial[2*b+1][0], h_partial[2*b+1][1]) -
              lower(h_partial[2*b][0], h_partial[2*b][1]);
        end else begin
          i_delta[b] <= '0;
        end
      end
    end
  end

  // ==========================================================================
  // Stage J: noise scaling product
  // ==========================================================================

  localparam int SCALED_W = METRIC_SUM_W + MANT_W + 1;

  typedef logic signed [SCALED_W-1:0] scaled_t;

  logic                   j_valid;
  rbd_tag_t               j_tag;
  logic                   j_last;
  logic                   j_unshifted;
  logic     [SHIFT_W-1:0] j_shift_less;
  scaled_t                j_product    [QM_MAX];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      j_valid <= 1'b0;
    end else if (advance) begin
      j_valid <= i_valid && !killed(1'b1, i_side.tag);
    end else if (killed(j_valid, j_tag)) begin
      j_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      j_tag <= i_side.tag;
      j_last <= i_side.last;
      j_unshifted <= i_side.scale_shift == '0;
      j_shift_less <= i_side.scale_shift - 1'b1;
      for (int b = 0; b < QM_MAX; b++) begin
        j_product[b] <= SCALED_W'(i_delta[b]) * SCALED_W'($signed({1'b0, i_side.scale_mant}));
      end
    end
  end

  // ==========================================================================
  // Stage K: rounding and saturation
  // ==========================================================================

  // The shift less one is formed in stage J to keep it off this path
  function automatic logic [LLR_BITS-1:0] scale_llr(scaled_t product, logic unshifted,
                                                    logic [SHIFT_W-1:0] shift_less);
    scaled_t rounded;
    localparam scaled_t ROUND_ONE = 1;
    if (unshifted) rounded = product;
    else rounded = ((product >>> shift_less) + ROUND_ONE) >>> 1;
    if (rounded > SCALED_W'(LLR_MAX)) return LLR_BITS'(LLR_MAX);
    if (rounded < -SCALED_W'(LLR_MAX)) return LLR_BITS'(-LLR_MAX);
    return LLR_BITS'(unsigned'(rounded));
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (advance) begin
      out_valid <= j_valid && !killed(1'b1, j_tag);
    end else if (killed(out_valid, llr.tag)) begin
      out_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      llr      <= '0;
      llr.tag  <= j_tag;
      llr.last <= j_last;
      for (int b = 0; b < QM_MAX; b++) begin
        llr.llr[b] <= scale_llr(j_product[b], j_unshifted, j_shift_less);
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
