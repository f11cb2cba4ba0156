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
  // With z saturated to 16 bits a projection stays below 2^16, and the
  // metrics and their differences below 2^19 for every ring ratio (checked
  // at elaboration below), so they take 17 and 20 bits
  localparam int PROD_W = 17;
  localparam int METRIC_SUM_W = 20;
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

  // Largest metric difference, from the largest projection 4 cos(15 deg)
  // and the largest radius and square: a metric lies between -2 r p and
  // r^2 + 2 r p + 2
  /* verilator coverage_off */  // Kept out of coverage because it runs only during elaboration
  function automatic longint difference_bound();
    longint radius;
    longint square;
    longint scaled;
    radius = 0;
    square = 0;
    for (int c = 0; c < 256; c++) begin
      if (longint'(RADII[c].inner) > radius) radius = longint'(RADII[c].inner);
      if (longint'(RADII[c].outer) > radius) radius = longint'(RADII[c].outer);
      if (longint'(RADII[c].inner_square) > square) square = longint'(RADII[c].inner_square);
      if (longint'(RADII[c].outer_square) > square) square = longint'(RADII[c].outer_square);
    end
    scaled = ((4 * longint'(COS_Q14[0]) * radius) >>> 14) + 1;
    return square + 4 * scaled + 2;
  endfunction
  /* verilator coverage_on */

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
  // Stage F: projections on the point directions
  // ==========================================================================

  // Every point direction lies on or opposite one of these angles below half
  // a turn, and the projection on the opposite direction is the negative
  localparam int BASES = 10;
  localparam logic [BASES-1:0][5:0] BASE_ANGLE = {
    6'd22, 6'd21, 6'd18, 6'd15, 6'd14, 6'd10, 6'd9, 6'd6, 6'd3, 6'd2
  };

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

  function automatic int base_of(int angle);
    int index;
    index = 0;
    for (int n = 0; n < BASES; n++) begin
      if (int'(BASE_ANGLE[n]) == angle % (TURN / 2)) index = n;
    end
    return index;
  endfunction

  function automatic bit opposite(int angle);
    return angle >= TURN / 2;
  endfunction

  logic   f_valid;
  side_t  f_side;
  radii_t f_radii;
  prod_t  f_base  [BASES];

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
      for (int n = 0; n < BASES; n++) begin
        f_base[n] <= projection(int'(BASE_ANGLE[n]), e_prod_i, e_prod_q);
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
  localparam int RINGS = 2;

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

  // Radius products of the projections, outer ring first. Only the eight
  // that a 16APSK point uses are kept by synthesis. The product on the
  // opposite direction is floored from the other side, so it is the
  // negative less one where low bits were dropped.
  msum_t apsk_scaled [RINGS][BASES];
  logic  apsk_inexact[RINGS][BASES];

  always_comb begin
    for (int ring = 0; ring < RINGS; ring++) begin
      for (int n = 0; n < BASES; n++) begin
        logic signed [39:0] product;
        product = 40'(f_base[n]) * $signed({24'd0, ring == 0 ? f_radii.outer : f_radii.inner});
        apsk_scaled[ring][n] = msum_t'(product >>> 14);
        apsk_inexact[ring][n] = |product[13:0];
      end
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
        int           angle;
        int           ring;
        msum_t        point;
        logic  [15:0] square;
        case (f_side.modulation)
          MOD_QPSK: begin
            angle = int'(QPSK_ANGLE[k/4]);
            point = msum_t'(f_base[base_of(angle)]) <<< 1;
            if (k % 4 != 0) g_metric[k] <= NO_POINT;
            else if (opposite(angle)) g_metric[k] <= UNIT_METRIC + point;
            else g_metric[k] <= UNIT_METRIC - point;
          end
          MOD_8PSK: begin
            angle = int'(PSK8_ANGLE[k/2]);
            point = msum_t'(f_base[base_of(angle)]) <<< 1;
            if (k % 2 != 0) g_metric[k] <= NO_POINT;
            else if (opposite(angle)) g_metric[k] <= UNIT_METRIC + point;
            else g_metric[k] <= UNIT_METRIC - point;
          end
          MOD_16APSK: begin
            angle  = int'(APSK_ANGLE[k]);
            ring   = k >= APSK_INNER_FIRST ? 1 : 0;
            point  = apsk_scaled[ring][base_of(angle)] <<< 1;
            square = ring == 1 ? f_radii.inner_square : f_radii.outer_square;
            if (opposite(angle)) begin
              g_metric[k] <= msum_t'(square) + point +
                  (msum_t'(apsk_inexact[ring][base_of(angle)]) <<< 1);
            end else begin
              g_metric[k] <= msum_t'(square) - point;
            end
          end
          default: g_metric[k] <= NO_POINT;
        endcase
      end
    end
  end

  // ==========================================================================
  // Stage H: per-bit minima, first two levels
  // ==========================================================================

  // The minimum over the points with label bit b at v is taken as a tree
  // that shares its levels between the bits. Pairs that differ in index bit
  // 0 serve the bits above it, and so on up; index bit 0 has trees of its
  // own over the even and the odd indices.
  function automatic msum_t lower(msum_t a, msum_t b);
    return a < b ? a : b;
  endfunction

  logic h_valid;
  tail_t h_side;
  rbd_mod_e h_modulation;
  msum_t h_upper[4];  // indices 4k to 4k + 3
  msum_t h_middle[2][2];  // index bit 1 at v, index bit 3 at each value
  msum_t h_lower[2][2];  // index bit 0 at v, index bit 3 at each value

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
      msum_t pair[8];
      msum_t half[2] [4];
      h_side       <= g_side;
      h_modulation <= g_modulation;
      for (int j = 0; j < 8; j++) pair[j] = lower(g_metric[2*j], g_metric[2*j+1]);
      for (int v = 0; v < 2; v++) begin
        for (int j = 0; j < 4; j++) half[v][j] = lower(g_metric[4*j+v], g_metric[4*j+v+2]);
      end
      for (int k = 0; k < 4; k++) h_upper[k] <= lower(pair[2*k], pair[2*k+1]);
      for (int v = 0; v < 2; v++) begin
        for (int u = 0; u < 2; u++) begin
          h_middle[v][u] <= lower(pair[4*u+v], pair[4*u+v+2]);
          h_lower[v][u]  <= lower(half[v][2*u], half[v][2*u+1]);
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
      msum_t best[QM_MAX][2];
      // Label bit b sits in index bit 3 - b
      for (int v = 0; v < 2; v++) begin
        best[0][v] = lower(h_upper[2*v], h_upper[2*v+1]);
        best[1][v] = lower(h_upper[v], h_upper[v+2]);
        best[2][v] = lower(h_middle[v][0], h_middle[v][1]);
        best[3][v] = lower(h_lower[v][0], h_lower[v][1]);
      end
      i_side <= h_side;
      for (int b = 0; b < QM_MAX; b++) begin
        if (b < bits_of(h_modulation)) i_delta[b] <= best[b][1] - best[b][0];
        else i_delta[b] <= '0;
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
  initial assert (difference_bound() < (longint'(1) <<< (METRIC_SUM_W - 1)));
  a_llr_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      llr_valid && !llr_ready && !kill_valid |=> llr_valid && $stable(
      llr
  ));
`endif

endmodule
