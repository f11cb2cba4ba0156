// ============================================================================
// rbd_phase_tracker_measure.sv : preamble and pilot phasors from the writes
// ============================================================================

module rbd_phase_tracker_measure
  import rbd_pkg::*;
  import rbd_phase_tracker_pkg::*;
#(
    parameter int CONTEXTS = 64
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  wr_valid,
    input  rbd_symbuf_wr_t                        wr,
    input  logic           [        CONTEXTS-1:0] live,
    input  rbd_tag_t                              ctx_tag       [CONTEXTS],
    input  logic           [          DLEN_W-1:0] ctx_data_len  [CONTEXTS],
    input  logic signed    [          FREQ_W-1:0] ctx_freq      [CONTEXTS],
    input  turn_t                                 ctx_phase0    [CONTEXTS],
    input  logic                                  start_valid,
    input  logic           [$clog2(CONTEXTS)-1:0] start_ctx,
    // Accumulation in the state word
    output logic                                  sym_rd_valid,
    output rbd_tag_t                              sym_rd_tag,
    input  logic                                  sym_word_valid,
    input  logic                                  sym_word_ok,
    input  measure_word_t                         sym_word,
    output measure_word_t                         sym_wr_word,
    // Block phasor, written to the set-up ring
    output logic                                  z_valid,
    output rbd_tag_t                              z_tag,
    output block_t                                z_block,
    output z_t                                    z_x,
    output z_t                                    z_y,
    // Block and preamble angles
    output logic                                  angle_valid,
    output rbd_tag_t                              angle_tag,
    output logic                                  angle_preamble,
    output block_t                                angle_block,
    output turn_t                                 angle,
    // Preamble end
    output logic                                  preamble_valid,
    output rbd_tag_t                              preamble_tag
);

  localparam int CTX_BITS = $clog2(CONTEXTS);
  localparam int ROTATE_LATENCY = (SAMPLE_W + 1) / 2 + 3;
  localparam int VECTOR_LATENCY = 10;
  localparam int STATE_LATENCY = state_latency($bits(measure_word_t));

  // The state word is read so that it returns with the rotated symbol
  localparam int READ_STAGE = ROTATE_LATENCY - 1 - STATE_LATENCY;

  // ==========================================================================
  // Per-context block count, compared at every write
  // ==========================================================================

  block_t next_block[CONTEXTS];

  // ==========================================================================
  // Stage 1: symbol class
  // ==========================================================================

  typedef struct packed {
    logic [CTX_BITS-1:0]         ctx;
    rbd_tag_t                    tag;
    pos_t                        pos;
    logic                        preamble;
    logic                        group_first;
    logic                        group_last;
    block_t                      block;
    logic        [2*SAMPLE_W-1:0] power;
  } side_t;

  logic                       s1_valid;
  side_t                      s1_side;
  logic signed [SAMPLE_W-1:0] s1_x;
  logic signed [SAMPLE_W-1:0] s1_y;
  logic        [CTX_BITS-1:0] in_ctx;
  pos_t                       in_pos;
  block_t                     in_block;
  pos_t                       in_pilot;
  logic                       in_live;
  logic                       in_preamble;
  logic                       in_pilot_first;
  logic                       in_pilot_second;

  assign in_ctx          = wr.tag.ctx;
  assign in_pos          = wr.index;
  assign in_block        = next_block[in_ctx];
  assign in_pilot        = pilot_pos(in_block, ctx_data_len[in_ctx]);
  assign in_live         = wr_valid && live[in_ctx] && ctx_tag[in_ctx] == wr.tag;
  assign in_preamble     = in_pos < pos_t'(PREAMBLE_SYMBOLS);
  assign in_pilot_first  = in_pos == in_pilot;
  assign in_pilot_second = in_pos == in_pilot + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) s1_valid <= 1'b0;
    else s1_valid <= in_live && (in_preamble || in_pilot_first || in_pilot_second);
  end

  always_ff @(posedge clk) begin
    s1_side             <= '0;
    s1_side.ctx         <= in_ctx;
    s1_side.tag         <= wr.tag;
    s1_side.pos         <= in_pos;
    s1_side.preamble    <= in_preamble;
    s1_side.group_first <= in_preamble ? in_pos == '0 : in_pilot_first;
    s1_side.group_last  <= in_preamble ? in_pos == pos_t'(PREAMBLE_SYMBOLS - 1) : in_pilot_second;
    s1_side.block       <= in_block;
    s1_x                <= signed'(wr.data[SAMPLE_W-1:0]);
    s1_y                <= signed'(wr.data[IQ_W-1:SAMPLE_W]);
  end

  // The next block is counted as its predecessor's second pilot is taken, so
  // a write in the next clock already sees it. A start of another context in
  // the same clock must not hold the advance back, so the start is applied
  // after it and overrides it only for its own context.
  always_ff @(posedge clk) begin
    if (in_live && !in_preamble && in_pilot_second) next_block[in_ctx] <= in_block + 1'b1;
    if (start_valid) next_block[start_ctx] <= '0;
  end

  // ==========================================================================
  // Stage 2: NCO angle and symbol energy
  // ==========================================================================

  logic                       s2_valid;
  side_t                      s2_side;
  logic signed [SAMPLE_W-1:0] s2_x;
  logic signed [SAMPLE_W-1:0] s2_y;
  turn_t                      s2_angle;
  turn_t                      s1_reference;
  turn_t                      s1_nco;

  assign s1_reference = s1_side.preamble ?
      EIGHTH_TURN + QUARTER_TURN * turn_t'(UNIQUE_WORD[2*s1_side.pos[5:0]+:2]) : EIGHTH_TURN;
  assign s1_nco = ctx_phase0[s1_side.ctx] +
      turn_t'(unsigned'(32'(ctx_freq[s1_side.ctx]) * signed'(32'(s1_side.pos))));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) s2_valid <= 1'b0;
    else s2_valid <= s1_valid;
  end

  always_ff @(posedge clk) begin
    s2_side <= s1_side;
    s2_side.power <= unsigned'((2 * SAMPLE_W)'(s1_x) * (2 * SAMPLE_W)'(s1_x)) +
        unsigned'((2 * SAMPLE_W)'(s1_y) * (2 * SAMPLE_W)'(s1_y));
    s2_x <= s1_x;
    s2_y <= s1_y;
    s2_angle <= -(s1_nco + s1_reference);
  end

  // ==========================================================================
  // Derotation and accumulation
  // ==========================================================================

  logic                             rot_valid;
  logic signed [      SAMPLE_W-1:0] rot_x;
  logic signed [      SAMPLE_W-1:0] rot_y;
  logic        [ROTATE_LATENCY-1:0] rot_delay_valid;
  side_t       [ROTATE_LATENCY-1:0] rot_delay;
  side_t                            rot_side;

  rbd_cordic_rotate #(
      .WIDTH               (SAMPLE_W),
      .ANGLE_W             (PHASE_W),
      .ITERATIONS          (SAMPLE_W),
      .ITERATIONS_PER_STAGE(2)
  ) u_rotate (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s2_valid),
      .in_x     (s2_x),
      .in_y     (s2_y),
      .in_angle (s2_angle),
      .out_valid(rot_valid),
      .out_x    (rot_x),
      .out_y    (rot_y)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rot_delay_valid <= '0;
    else rot_delay_valid <= {rot_delay_valid[ROTATE_LATENCY-2:0], s2_valid};
  end

  always_ff @(posedge clk) begin
    rot_delay[0] <= s2_side;
    for (int k = 1; k < ROTATE_LATENCY; k++) rot_delay[k] <= rot_delay[k-1];
  end

  assign rot_side     = rot_delay[ROTATE_LATENCY-1];
  assign sym_rd_valid = rot_delay_valid[READ_STAGE];
  assign sym_rd_tag   = rot_delay[READ_STAGE].tag;

  // The group sums live in the state word, which returns with the symbol
  logic signed [    ZP_W-1:0] sum_x;
  logic signed [    ZP_W-1:0] sum_y;
  logic        [ENERGY_W-1:0] energy;

  assign sum_x  = rot_side.group_first ? ZP_W'(rot_x) : sym_word.acc_x + ZP_W'(rot_x);
  assign sum_y  = rot_side.group_first ? ZP_W'(rot_y) : sym_word.acc_y + ZP_W'(rot_y);
  assign energy = (rot_side.group_first ? '0 : sym_word.energy) + ENERGY_W'(rot_side.power);

  always_comb begin
    sym_wr_word       = sym_word;
    sym_wr_word.acc_x = sum_x;
    sym_wr_word.acc_y = sum_y;
    if (rot_side.preamble) sym_wr_word.energy = energy;
    if (rot_side.preamble && rot_side.group_last) begin
      sym_wr_word.preamble_x = sum_x;
      sym_wr_word.preamble_y = sum_y;
    end
  end

  // ==========================================================================
  // Group end: block phasor, angle and preamble power
  // ==========================================================================

  logic                       group_valid;
  side_t                      group_side;
  logic signed [    ZP_W-1:0] group_x;
  logic signed [    ZP_W-1:0] group_y;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) group_valid <= 1'b0;
    else group_valid <= rot_valid && sym_word_ok && rot_side.group_last;
  end

  always_ff @(posedge clk) begin
    group_side <= rot_side;
    group_x      <= sum_x;
    group_y      <= sum_y;
  end

  assign z_valid = group_valid && !group_side.preamble;
  assign z_tag   = group_side.tag;
  assign z_block = group_side.block;
  assign z_x     = Z_W'(group_x);
  assign z_y     = Z_W'(group_y);

  assign preamble_valid = group_valid && group_side.preamble;
  assign preamble_tag   = group_side.tag;

  side_t [VECTOR_LATENCY-1:0] vec_delay;
  logic  [      SAMPLE_W+6:0] unused_magnitude;

  rbd_cordic_vector #(
      .WIDTH               (ZP_W),
      .ANGLE_W             (PHASE_W),
      .ITERATIONS          (PHASE_W),
      .ITERATIONS_PER_STAGE(2)
  ) u_vector (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (group_valid),
      .in_x         (group_x),
      .in_y         (group_y),
      .out_valid    (angle_valid),
      .out_magnitude(unused_magnitude),
      .out_angle    (angle)
  );

  always_ff @(posedge clk) begin
    vec_delay[0] <= group_side;
    for (int k = 1; k < VECTOR_LATENCY; k++) vec_delay[k] <= vec_delay[k-1];
  end

  assign angle_tag      = vec_delay[VECTOR_LATENCY-1].tag;
  assign angle_preamble = vec_delay[VECTOR_LATENCY-1].preamble;
  assign angle_block    = vec_delay[VECTOR_LATENCY-1].block;

  logic unused_inputs;
  assign unused_inputs = ^{unused_magnitude, wr.region, vec_delay[VECTOR_LATENCY-1].ctx,
                           vec_delay[VECTOR_LATENCY-1].pos, vec_delay[VECTOR_LATENCY-1].power,
                           vec_delay[VECTOR_LATENCY-1].group_first,
                           vec_delay[VECTOR_LATENCY-1].group_last};

  // ==========================================================================
  // Assertions
  // ==========================================================================

  if (READ_STAGE < 0) begin : g_read_stage_error
    $error("rbd_phase_tracker_measure: the state read cannot be hidden in the rotation");
  end

`ifndef SYNTHESIS
  a_group_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      s1_valid && !s1_side.preamble |-> s1_side.pos >= pos_t'(PREAMBLE_SYMBOLS));
  a_rotate_in_step :
  assert property (@(posedge clk) disable iff (!rst_n) rot_valid == rot_delay_valid[ROTATE_LATENCY-1]);
  a_word_in_step :
  assert property (@(posedge clk) disable iff (!rst_n) rot_valid == sym_word_valid);
`endif

endmodule
