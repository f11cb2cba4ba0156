// ============================================================================
// rbd_secded_enc.sv : extended Hamming SECDED encoder
// ============================================================================

module rbd_secded_enc #(
    parameter int DATA_W  = 32,
    parameter int CHECK_W = $clog2(DATA_W + $clog2(DATA_W) + 1) + 1
) (
    input  logic [        DATA_W-1:0] data,
    output logic [DATA_W+CHECK_W-1:0] code
);

  // ==========================================================================
  // Check matrix
  // ==========================================================================

  localparam int HAMMING_W = CHECK_W - 1;

  // Data bit j sits at the j-th Hamming position that is not a power of two
  /* verilator coverage_off */  // Kept out of coverage because it runs only during elaboration
  function automatic int data_position(int index);
    int position = 2;
    for (int count = 0; count <= index; count++) begin
      position++;
      while ((position & (position - 1)) == 0) position++;
    end
    return position;
  endfunction

  function automatic logic [DATA_W-1:0] check_mask(int bit_index);
    logic        [DATA_W-1:0] mask = '0;
    int unsigned              position;
    for (int j = 0; j < DATA_W; j++) begin
      position = unsigned'(data_position(j));
      mask[j]  = ((position >> bit_index) & 1) != 0;
    end
    return mask;
  endfunction
  /* verilator coverage_on */

  // ==========================================================================
  // Encoder
  // ==========================================================================

  logic [HAMMING_W-1:0] hamming;

  for (genvar i = 0; i < HAMMING_W; i++) begin : g_check
    localparam logic [DATA_W-1:0] MASK = check_mask(i);
    assign hamming[i] = ^(data & MASK);
  end

  assign code = {^{hamming, data}, hamming, data};

  // ==========================================================================
  // Elaboration checks
  // ==========================================================================

  if (DATA_W < 1 || data_position(DATA_W - 1) >= (1 << HAMMING_W)) begin : g_width_error
    $error("rbd_secded_enc: CHECK_W too small for DATA_W");
  end

endmodule
