// ============================================================================
// tb_rx_model.sv : receive chain model on generated bursts
// ============================================================================

module tb_rx_model;

  // ==========================================================================
  // Model imports
  // ==========================================================================

  localparam int WINDOW_MAX = 8704;
  localparam int BYTES_MAX = 192;
  localparam int METRICS = 8;
  localparam int METRIC_FREQ = 0;
  localparam int METRIC_TIMING = 1;
  localparam int DETECT_FACTOR = 12 * 16;
  localparam int NORM_FACTOR = 6;
  localparam int ITER_CAP = 20;
  localparam real TIMING_TOLERANCE = 0.25;  // samples
  localparam real FREQ_TOLERANCE = 0.002;  // cycles per symbol
  localparam int WATCHDOG_CYCLES = 100_000;

  import "DPI-C" function int rbd_model_ldpc_load_table(input string path);

  import "DPI-C" function int rbd_model_rx_burst(
    input  int           twin,
    input  int           samples      [WINDOW_MAX],
    input  int           count,
    input  int           nominal,
    input  int           previous_end,
    input  int           data_symbols,
    input  int           modulation,
    input  int           rate_index,
    input  int           payload_bytes,
    input  int           noise_power,
    input  int           detect_factor,
    input  int           norm_factor,
    input  int           iter_cap,
    output byte unsigned payload      [ BYTES_MAX],
    output int           outcome,
    output int           iterations,
    output real          metrics      [   METRICS]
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

  int           samples    [WINDOW_MAX];
  byte unsigned payload    [ BYTES_MAX];
  int           expected   [ BYTES_MAX];
  real          metrics    [   METRICS];
  int           errors = 0;

  initial begin
    string case_dir;
    int    fd;
    int    count;
    int    status;
    int    nominal;
    int    window;
    int    data_symbols;
    int    modulation;
    int    rate_index;
    int    payload_bytes;
    int    noise_power;
    int    expect_outcome;
    int    true_timing;
    int    true_freq;
    int    high_snr;
    int    outcome;
    int    iterations;
    int    mismatches;
    real   timing_error;
    real   freq_error;

    if (!$value$plusargs("CASE_DIR=%s", case_dir)) $fatal(1, "CASE_DIR not given");
    if (rbd_model_ldpc_load_table({case_dir, "/bg2.csv"}) != 0) $fatal(1, "shift table not loaded");
    fd = $fopen({case_dir, "/windows.txt"}, "r");
    if (fd == 0) $fatal(1, "windows.txt missing");
    status = $fscanf(fd, "%d", count);
    if (status != 1 || count < 1) $fatal(1, "bad case count");

    for (int n = 0; n < count; n++) begin
      status = $fscanf(
          fd,
          "%d %d %d %d %d %d %d %d %d %d %d",
          nominal,
          window,
          data_symbols,
          modulation,
          rate_index,
          payload_bytes,
          noise_power,
          expect_outcome,
          true_timing,
          true_freq,
          high_snr
      );
      if (status != 11 || window > WINDOW_MAX) $fatal(1, "case %0d: bad header", n);
      for (int s = 0; s < window; s++) begin
        if ($fscanf(fd, "%h", samples[s]) != 1) $fatal(1, "case %0d: short window", n);
      end
      for (int b = 0; b < payload_bytes; b++) begin
        if ($fscanf(fd, "%h", expected[b]) != 1) $fatal(1, "case %0d: short payload", n);
      end

      // Fixed-point chain, then its double-precision twin
      for (int twin = 0; twin < 2; twin++) begin
        if (rbd_model_rx_burst(
                twin,
                samples,
                window,
                nominal,
                -1,
                data_symbols,
                modulation,
                rate_index,
                payload_bytes,
                noise_power,
                DETECT_FACTOR,
                NORM_FACTOR,
                ITER_CAP,
                payload,
                outcome,
                iterations,
                metrics
            ) != 0)
          $fatal(1, "case %0d: model rejected the burst", n);

        mismatches = 0;
        if (outcome == 0) begin
          for (int b = 0; b < payload_bytes; b++) begin
            if (int'(payload[b]) != expected[b]) mismatches++;
          end
        end
        timing_error = metrics[METRIC_TIMING] - real'(true_timing) / 256.0;
        freq_error   = metrics[METRIC_FREQ] - real'(true_freq) / 65536.0;
        $display(
            "case %0d twin %0d: outcome %0d iterations %0d timing error %0.3f freq error %0.5f", n,
            twin, outcome, iterations, timing_error, freq_error);

        if (outcome != expect_outcome || mismatches != 0) begin
          $display("FAIL case %0d twin %0d: outcome %0d, expected %0d, %0d byte errors", n, twin,
                   outcome, expect_outcome, mismatches);
          errors++;
        end
        if (high_snr != 0 && expect_outcome == 0 &&
            (timing_error > TIMING_TOLERANCE || timing_error < -TIMING_TOLERANCE ||
             freq_error > FREQ_TOLERANCE || freq_error < -FREQ_TOLERANCE)) begin
          $display("FAIL case %0d twin %0d: estimate outside tolerance", n, twin);
          errors++;
        end
      end
    end
    $fclose(fd);

    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
