// ============================================================================
// rbd_reciprocal.sv : pipelined reciprocal, table seed and Newton step
// ============================================================================

module rbd_reciprocal #(
    parameter int WIDTH = 16
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     in_valid,
    input  logic [        WIDTH-1:0] in_value,
    output logic                     out_valid,
    output logic [             15:0] out_mantissa,
    output logic [$clog2(WIDTH)-1:0] out_shift
);

  // ==========================================================================
  // Sizes and seed table
  // ==========================================================================

  localparam int SHIFT_W = $clog2(WIDTH);
  localparam int MANTISSA_W = 16;
  localparam int DIVISOR_W = 18;  // UQ1.17
  localparam int TABLE_BITS = 7;
  localparam int SEED_W = 12;  // UQ0.12
  localparam int PRODUCT_W = DIVISOR_W + SEED_W;  // UQ1.29
  localparam int ERROR_W = 20;  // UQ1.19
  localparam int RESULT_W = SEED_W + ERROR_W;  // UQ1.31
  localparam int TABLE_SIZE = 1 << TABLE_BITS;

  // Half an LSB for rounding plus a quarter, because the Newton step always
  // lands below the true reciprocal by up to half an LSB.
  localparam logic [RESULT_W-1:0] ROUNDING = (RESULT_W'(1'b1) << (RESULT_W - MANTISSA_W - 1))
                                            + (RESULT_W'(1'b1) << (RESULT_W - MANTISSA_W - 3));

  // Reciprocal of each interval midpoint, 2^(SEED_W + TABLE_BITS + 1) / (2^(TABLE_BITS + 1) + 2k + 1)
  /* verilator coverage_off */  // Kept out of coverage because it runs only during elaboration
  function automatic logic [TABLE_SIZE-1:0][SEED_W-1:0] seed_table();
    logic        [TABLE_SIZE-1:0][SEED_W-1:0] table_value;
    int unsigned                              denominator;
    int unsigned                              numerator;
    numerator = 1 << (SEED_W + TABLE_BITS + 1);
    for (int k = 0; k < TABLE_SIZE; k++) begin
      denominator    = (1 << (TABLE_BITS + 1)) + 2 * unsigned'(k) + 1;
      table_value[k] = SEED_W'((numerator + denominator / 2) / denominator);
    end
    return table_value;
  endfunction
  /* verilator coverage_on */

  localparam logic [TABLE_SIZE-1:0][SEED_W-1:0] SEED_TABLE = seed_table();

  // ==========================================================================
  // Normalization by leading-one position
  // ==========================================================================

  logic [  SHIFT_W-1:0] leading_one;
  logic [    WIDTH-1:0] normalized;
  logic [DIVISOR_W-1:0] divisor_next;

  always_comb begin
    leading_one = '0;
    for (int i = 0; i < WIDTH; i++) begin
      if (in_value[i]) leading_one = SHIFT_W'(unsigned'(i));
    end
  end

  assign normalized = in_value << (SHIFT_W'(unsigned'(WIDTH - 1)) - leading_one);

  if (WIDTH >= DIVISOR_W) begin : g_truncate
    assign divisor_next = normalized[WIDTH-1-:DIVISOR_W];
  end else begin : g_pad
    assign divisor_next = {normalized, {(DIVISOR_W - WIDTH) {1'b0}}};
  end

  logic [DIVISOR_W-1:0] divisor_1;
  logic [  SHIFT_W-1:0] shift_1;
  logic                 zero_1;

  always_ff @(posedge clk) begin
    divisor_1 <= divisor_next;
    shift_1   <= leading_one;
    zero_1    <= in_value == '0;
  end

  // ==========================================================================
  // Seed lookup
  // ==========================================================================

  logic [DIVISOR_W-1:0] divisor_2;
  logic [   SEED_W-1:0] seed_2;
  logic [  SHIFT_W-1:0] shift_2;
  logic                 zero_2;

  always_ff @(posedge clk) begin
    divisor_2 <= divisor_1;
    seed_2    <= SEED_TABLE[divisor_1[DIVISOR_W-2-:TABLE_BITS]];
    shift_2   <= shift_1;
    zero_2    <= zero_1;
  end

  // ==========================================================================
  // Newton step, divisor times seed
  // ==========================================================================

  logic [PRODUCT_W-1:0] product_3;
  logic [   SEED_W-1:0] seed_3;
  logic [  SHIFT_W-1:0] shift_3;
  logic                 zero_3;

  always_ff @(posedge clk) begin
    product_3 <= PRODUCT_W'(divisor_2) * PRODUCT_W'(seed_2);
    seed_3    <= seed_2;
    shift_3   <= shift_2;
    zero_3    <= zero_2;
  end

  // ==========================================================================
  // Newton step, seed times (2 - product)
  // ==========================================================================

  // The ones' complement stands in for 2 - product and is low by one LSB of
  // the product, far below the result precision.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PRODUCT_W-1:0] correction;
  /* verilator lint_on UNUSEDSIGNAL */

  logic [ RESULT_W-1:0] result_4;
  logic [  SHIFT_W-1:0] shift_4;
  logic                 zero_4;

  assign correction = ~product_3;

  always_ff @(posedge clk) begin
    result_4 <= RESULT_W'(seed_3) * RESULT_W'(correction[PRODUCT_W-1-:ERROR_W]);
    shift_4  <= shift_3;
    zero_4   <= zero_3;
  end

  // ==========================================================================
  // Rounding and output
  // ==========================================================================

  /* verilator lint_off UNUSEDSIGNAL */
  logic [RESULT_W-1:0] result_rounded;
  /* verilator lint_on UNUSEDSIGNAL */

  assign result_rounded = result_4 + ROUNDING;

  // A zero input returns the largest mantissa with no shift
  always_ff @(posedge clk) begin
    out_mantissa <= zero_4 ? '1 : result_rounded[RESULT_W-1-:MANTISSA_W];
    out_shift    <= zero_4 ? '0 : shift_4;
  end

  // ==========================================================================
  // Valid pipeline
  // ==========================================================================

  localparam int LATENCY = 5;

  logic [LATENCY-1:0] valid_pipe;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_pipe <= '0;
    else valid_pipe <= {valid_pipe[LATENCY-2:0], in_valid};
  end

  assign out_valid = valid_pipe[LATENCY-1];

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(out_valid));
  assert property (@(posedge clk) disable iff (!rst_n)
                   valid_pipe[3] && !zero_4 |-> result_4[RESULT_W-1:RESULT_W-2] != 2'b11);
`endif

endmodule
