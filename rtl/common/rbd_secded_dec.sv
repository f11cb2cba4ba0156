// ============================================================================
// rbd_secded_dec.sv : extended Hamming SECDED decoder and corrector
// ============================================================================

module rbd_secded_dec #(
    parameter int DATA_W  = 32,
    parameter int CHECK_W = $clog2(DATA_W + $clog2(DATA_W) + 1) + 1
) (
    input  logic [DATA_W+CHECK_W-1:0] code,
    output logic [        DATA_W-1:0] data,
    output logic [       CHECK_W-1:0] syndrome,
    output logic                      single_error,
    output logic                      double_error
);

  // ==========================================================================
  // Check matrix
  // ==========================================================================

  localparam int HAMMING_W = CHECK_W - 1;

  // Same position map as the encoder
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

  localparam int LAST_POSITION = data_position(DATA_W - 1);
  localparam logic [HAMMING_W-1:0] LAST = LAST_POSITION[HAMMING_W-1:0];

  // ==========================================================================
  // Syndrome
  // ==========================================================================

  logic [   DATA_W-1:0] stored_data;
  logic [HAMMING_W-1:0] stored_check;
  logic [HAMMING_W-1:0] hamming_syndrome;
  logic                 parity_error;
  logic                 position_valid;

  assign stored_data  = code[DATA_W-1:0];
  assign stored_check = code[DATA_W+HAMMING_W-1:DATA_W];

  for (genvar i = 0; i < HAMMING_W; i++) begin : g_syndrome
    localparam logic [DATA_W-1:0] MASK = check_mask(i);
    assign hamming_syndrome[i] = ^(stored_data & MASK) ^ stored_check[i];
  end

  assign parity_error = ^code;
  assign syndrome = {parity_error, hamming_syndrome};

  // A syndrome beyond the shortened code length can only come from three or
  // more flipped bits, so it is reported as uncorrectable.
  assign position_valid = hamming_syndrome <= LAST;

  // ==========================================================================
  // Classification and correction
  // ==========================================================================

  assign single_error = parity_error && position_valid;
  assign double_error = (!parity_error && hamming_syndrome != '0) || (parity_error && !position_valid);

  for (genvar j = 0; j < DATA_W; j++) begin : g_correct
    localparam logic [HAMMING_W-1:0] POSITION = HAMMING_W'(data_position(j));
    assign data[j] = stored_data[j] ^ (parity_error && hamming_syndrome == POSITION);
  end

  // ==========================================================================
  // Elaboration checks
  // ==========================================================================

  if (DATA_W < 1 || LAST_POSITION >= (1 << HAMMING_W)) begin : g_width_error
    $error("rbd_secded_dec: CHECK_W too small for DATA_W");
  end

endmodule
