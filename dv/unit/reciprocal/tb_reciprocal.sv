// ============================================================================
// tb_reciprocal.sv : reciprocal against real arithmetic
// ============================================================================

`timescale 1ns / 1ps

module tb_reciprocal;

  // ==========================================================================
  // Settings and error bound
  // ==========================================================================

  localparam int NUM_WIDTHS = 2;
  localparam int WIDTHS[NUM_WIDTHS] = '{16, 32};
  localparam int RANDOM_SAMPLES = 60_000;
  localparam int RESET_SAMPLE = 30_000;
  localparam int WATCHDOG_CYCLES = 400_000;

  // Error of mantissa * 2^-shift against 1/x, in mantissa LSB (2^-15)
  localparam real ERROR_BOUND = 0.9;
  localparam real MANTISSA_ONE = 32768.0;

  logic                  clk = 1'b0;
  logic [NUM_WIDTHS-1:0] done;
  int                    errors = 0;

  always #5 clk = ~clk;

  function automatic real absolute(real value);
    return (value < 0.0) ? -value : value;
  endfunction

  // ==========================================================================
  // One unit and checker per width
  // ==========================================================================

  for (genvar w = 0; w < NUM_WIDTHS; w++) begin : g_width
    localparam int WIDTH = WIDTHS[w];
    localparam int SHIFT_W = $clog2(WIDTH);
    localparam longint SAMPLES = (WIDTH <= 16) ? (longint'(1) << WIDTH) : RANDOM_SAMPLES;

    logic               rst_n;
    logic               in_valid;
    logic [  WIDTH-1:0] in_value;
    logic               out_valid;
    logic [       15:0] out_mantissa;
    logic [SHIFT_W-1:0] out_shift;

    logic [  WIDTH-1:0] pending      [$];
    real                worst = 0.0;
    int                 checked = 0;

    rbd_reciprocal #(
        .WIDTH(WIDTH)
    ) dut (
        .clk         (clk),
        .rst_n       (rst_n),
        .in_valid    (in_valid),
        .in_value    (in_value),
        .out_valid   (out_valid),
        .out_mantissa(out_mantissa),
        .out_shift   (out_shift)
    );

    task automatic fail(string what);
      errors++;
      if (errors < 20) $display("ERROR width %0d at %0t: %s", WIDTH, $time, what);
    endtask

    task automatic check(logic [WIDTH-1:0] value);
      real expected;
      real error;
      if (value == '0) begin
        if (out_mantissa != '1 || out_shift != '0) fail("zero input");
        return;
      end

      // Mantissa scaled back by the reported shift, in LSB of 2^-15
      expected = MANTISSA_ONE * real'(longint'(1) << out_shift) / real'(value);
      error    = real'(out_mantissa) - expected;
      if (absolute(error) > worst) worst = absolute(error);
      if (absolute(error) > ERROR_BOUND)
        fail($sformatf(
             "1/%0d: mantissa %0d shift %0d, expected mantissa %f",
             value,
             out_mantissa,
             out_shift,
             expected
             ));

      // Normalized: the mantissa lies in [0.5, 1] so no precision is lost
      if (out_mantissa < 16'h4000 || out_mantissa > 16'h8000)
        fail($sformatf("1/%0d: mantissa %h not normalized", value, out_mantissa));
      checked++;
    endtask

    function automatic logic [WIDTH-1:0] next_value(longint index);
      logic [WIDTH-1:0] value;
      if (WIDTH <= 16) return WIDTH'(index);
      case (index % 4)
        0: value = WIDTH'(longint'(1) << $urandom_range(WIDTH - 1));
        1: value = WIDTH'($urandom) >> $urandom_range(WIDTH - 1);
        2: value = WIDTH'((longint'(1) << $urandom_range(WIDTH - 1)) - 1);
        default: value = WIDTH'({$urandom, $urandom});
      endcase
      if (index < 3) value = WIDTH'(index);
      return value;
    endfunction

    initial begin
      longint index;
      done[w]  = 1'b0;
      rst_n    = 1'b0;
      in_valid = 1'b0;
      in_value = '0;
      index    = 0;
      repeat (3) @(negedge clk);
      rst_n = 1'b1;

      while (index < SAMPLES || pending.size() != 0) begin
        if (out_valid) begin
          if (pending.size() == 0) fail("unexpected result");
          else check(pending.pop_front());
        end

        // Reset under traffic, then an input in the first clock
        if (index == RESET_SAMPLE && rst_n) begin
          rst_n = 1'b0;
          pending.delete();
        end else begin
          rst_n = 1'b1;
        end

        in_valid = rst_n && index < SAMPLES && ($urandom_range(4) != 0 || index == RESET_SAMPLE);
        if (in_valid) begin
          in_value = next_value(index);
          pending.push_back(in_value);
          index++;
        end
        @(negedge clk);
        #1;
      end

      $display("width %0d: %0d checked, worst error %f LSB", WIDTH, checked, worst);
      done[w] = 1'b1;
    end
  end

  // ==========================================================================
  // Result and watchdog
  // ==========================================================================

  initial begin
    wait (done == '1);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "TEST FAILED: watchdog expired");
  end

endmodule
