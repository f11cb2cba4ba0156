// ============================================================================
// tb_ldpc_model.sv : decoder model against encoded code blocks
// ============================================================================

module tb_ldpc_model;

  // ==========================================================================
  // Model imports
  // ==========================================================================

  localparam int NCB_MAX = 50 * 160;
  localparam int K_MAX = 10 * 160;
  localparam int WATCHDOG_CYCLES = 100_000;
  localparam int CLEAN_ITERATIONS_MAX = 4;

  import "DPI-C" function int rbd_model_ldpc_load_table(input string path);
  import "DPI-C" function int rbd_model_ldpc_shift(
    input int row,
    input int column,
    input int zc
  );

  import "DPI-C" function int rbd_model_ldpc_decode(
    input  int           zc,
    input  int           k_prime,
    input  int           e,
    input  int           rows,
    input  int           norm_factor,
    input  int           iter_cap,
    input  byte          cb_llr     [NCB_MAX],
    output byte unsigned bits       [  K_MAX],
    output int           iterations,
    output int           converged
  );

  // ==========================================================================
  // Clock and watchdog
  // ==========================================================================

  logic clk = 1'b0;
  int   cycles = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) $fatal(1, "watchdog expired");
  end

  // ==========================================================================
  // Cases
  // ==========================================================================

  byte          llr         [NCB_MAX];
  byte unsigned bits        [  K_MAX];
  int           expected_bit[  K_MAX];
  int           errors = 0;

  initial begin
    string case_dir;
    int    fd;
    int    count;
    int    status;
    int    value;
    int    zc;
    int    k_prime;
    int    e;
    int    rows;
    int    norm_factor;
    int    iter_cap;
    int    expect_converged;
    int    iterations;
    int    converged;
    int    mismatches;

    if (!$value$plusargs("CASE_DIR=%s", case_dir)) $fatal(1, "CASE_DIR not given");
    if (rbd_model_ldpc_load_table({case_dir, "/bg2.csv"}) != 0) $fatal(1, "shift table not loaded");

    // Shift spot checks, 3GPP TS 38.212 Table 5.3.2-3
    if (rbd_model_ldpc_shift(0, 0, 36) != 3) errors++;
    if (rbd_model_ldpc_shift(0, 0, 64) != 9) errors++;
    if (rbd_model_ldpc_shift(1, 3, 48) != 36) errors++;
    if (rbd_model_ldpc_shift(1, 4, 60) != 183 % 60) errors++;
    if (rbd_model_ldpc_shift(0, 4, 36) != -1) errors++;
    if (errors != 0) $display("FAIL shift table spot checks");

    fd = $fopen({case_dir, "/blocks.txt"}, "r");
    if (fd == 0) $fatal(1, "blocks.txt missing");
    status = $fscanf(fd, "%d", count);
    if (status != 1 || count < 1) $fatal(1, "bad case count");

    for (int n = 0; n < count; n++) begin
      status = $fscanf(fd, "%d %d %d %d %d %d %d", zc, k_prime, e, rows, norm_factor, iter_cap,
                       expect_converged);
      if (status != 7) $fatal(1, "case %0d: bad header", n);

      // Inputs and expected block
      for (int p = 0; p < 50 * zc; p++) begin
        status = $fscanf(fd, "%d", value);
        if (status != 1) $fatal(1, "case %0d: short LLR list", n);
        llr[p] = byte'(value);
      end
      for (int k = 0; k < k_prime; k++) begin
        status = $fscanf(fd, "%d", expected_bit[k]);
        if (status != 1) $fatal(1, "case %0d: short bit list", n);
      end

      // Decode
      if (rbd_model_ldpc_decode(
              zc, k_prime, e, rows, norm_factor, iter_cap, llr, bits, iterations, converged
          ) != 0)
        $fatal(1, "case %0d: model rejected the block", n);

      // Compare
      mismatches = 0;
      for (int k = 0; k < k_prime; k++) begin
        if (int'(bits[k]) != expected_bit[k]) mismatches++;
      end
      if (expect_converged != 0) begin
        if (converged != 1 || mismatches != 0 || iterations > CLEAN_ITERATIONS_MAX) begin
          $display("FAIL case %0d zc %0d k' %0d e %0d: converged %0d after %0d, %0d bit errors", n,
                   zc, k_prime, e, converged, iterations, mismatches);
          errors++;
        end
      end else if (converged != 0 || iterations != iter_cap) begin
        $display("FAIL case %0d: converged after %0d iterations, expected none", n, iterations);
        errors++;
      end
      $display("case %0d zc %0d k' %0d e %0d rows %0d: iterations %0d converged %0d errors %0d", n,
               zc, k_prime, e, rows, iterations, converged, mismatches);
    end
    $fclose(fd);

    // Invalid arguments
    if (rbd_model_ldpc_decode(37, 272, 816, 18, 6, 20, llr, bits, iterations, converged) == 0) begin
      $display("FAIL lifting size 37 accepted");
      errors++;
    end
    if (rbd_model_ldpc_decode(36, 361, 816, 18, 6, 20, llr, bits, iterations, converged) == 0) begin
      $display("FAIL k' above K accepted");
      errors++;
    end

    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
