// ============================================================================
// rbd_ldpc_rotate.sv : cyclic lane rotation over a variable length
// ============================================================================

module rbd_ldpc_rotate #(
    parameter int LANES = 40,
    parameter int WIDTH = 8,
    parameter int AMOUNT_W = 8
) (
    input  logic [   LANES-1:0][WIDTH-1:0] in_data,
    input  logic [AMOUNT_W-1:0]            length,
    input  logic [AMOUNT_W-1:0]            amount,
    output logic [   LANES-1:0][WIDTH-1:0] out_data
);

  // Lane j takes lane (j + amount) mod length. Lanes at or above length are
  // zero. The amount must be below the length.
  localparam int BITS_W = $clog2(LANES * WIDTH) + 1;
  localparam logic [BITS_W-1:0] LANE_BITS = BITS_W'(unsigned'(WIDTH));

  logic [   LANES-1:0][WIDTH-1:0] low;
  logic [   LANES-1:0][WIDTH-1:0] high;
  logic [AMOUNT_W-1:0]            wrap;

  assign wrap = length - amount;
  assign low  = in_data >> (BITS_W'(amount) * LANE_BITS);
  assign high = in_data << (BITS_W'(wrap) * LANE_BITS);

  always_comb begin
    for (int unsigned lane = 0; lane < unsigned'(LANES); lane++) begin
      if (lane >= 32'(length)) out_data[lane] = '0;
      else if (lane < 32'(wrap)) out_data[lane] = low[lane];
      else out_data[lane] = high[lane];
    end
  end

endmodule
