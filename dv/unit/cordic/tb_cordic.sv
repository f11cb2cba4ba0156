// ============================================================================
// tb_cordic.sv : CORDIC vectoring and rotation against a C model
// ============================================================================

`timescale 1ns / 1ps

module tb_cordic;

  import "DPI-C" function real model_magnitude(
    input int x,
    input int y,
    input int iterations
  );
  import "DPI-C" function real model_angle(
    input int x,
    input int y,
    input int angle_bits
  );
  import "DPI-C" function void model_rotate(
    input  int  x,
    input  int  y,
    input  int  angle,
    input  int  angle_bits,
    output real out_x,
    output real out_y
  );

  // ==========================================================================
  // Configurations and error bounds
  // ==========================================================================

  // The first configuration is the one the design uses (16-bit data, 16-bit
  // angles, two iterations per stage). The others cover other widths and one
  // iteration per stage.
  localparam int NUM_CONFIGS = 3;
  localparam int WIDTHS[NUM_CONFIGS] = '{16, 12, 20};
  localparam int ANGLE_WS[NUM_CONFIGS] = '{16, 10, 18};
  localparam int PER_STAGE[NUM_CONFIGS] = '{2, 1, 2};

  localparam int SAMPLES = 30_000;
  localparam int RESET_SAMPLE = 20_000;
  localparam int WATCHDOG_CYCLES = 4 * SAMPLES;

  // Errors in output LSB. The angle is checked only where the input vector
  // is long enough for its own rounding to stay below one angle LSB.
  localparam real MAGNITUDE_BOUND = 1.0;
  localparam real ANGLE_BOUND = 1.0;
  localparam real ROTATE_BOUND = 1.0;
  localparam int ANGLE_RADIUS_SHIFT = 3;

  typedef struct {
    int x;
    int y;
    int angle;
  } sample_t;

  logic                   clk = 1'b0;
  logic [NUM_CONFIGS-1:0] done;
  int                     errors = 0;

  always #5 clk = ~clk;

  function automatic real absolute(real value);
    return (value < 0.0) ? -value : value;
  endfunction

  task automatic fail(string what);
    errors++;
    if (errors < 20) $display("ERROR at %0t: %s", $time, what);
  endtask

  // ==========================================================================
  // One vectoring and one rotation unit per configuration
  // ==========================================================================

  for (genvar c = 0; c < NUM_CONFIGS; c++) begin : g_config
    localparam int WIDTH = WIDTHS[c];
    localparam int ANGLE_W = ANGLE_WS[c];
    localparam int FULL_TURN = 1 << ANGLE_W;
    localparam int INPUT_MAX = (1 << (WIDTH - 1)) - 1;
    localparam int INPUT_MIN = -(1 << (WIDTH - 1));
    localparam real ANGLE_MIN_RADIUS = real'(1 << (WIDTH - ANGLE_RADIUS_SHIFT));

    logic                      rst_n;
    logic                      in_valid;
    logic signed [  WIDTH-1:0] in_x;
    logic signed [  WIDTH-1:0] in_y;
    logic        [ANGLE_W-1:0] in_angle;
    logic                      vector_valid;
    logic        [    WIDTH:0] vector_magnitude;
    logic        [ANGLE_W-1:0] vector_angle;
    logic                      rotate_valid;
    logic signed [  WIDTH-1:0] rotate_x;
    logic signed [  WIDTH-1:0] rotate_y;

    sample_t                   vector_queue          [$];
    sample_t                   rotate_queue          [$];
    int                        checked = 0;
    real                       worst_magnitude = 0.0;
    real                       worst_angle = 0.0;
    real                       worst_rotate = 0.0;

    rbd_cordic_vector #(
        .WIDTH               (WIDTH),
        .ANGLE_W             (ANGLE_W),
        .ITERATIONS_PER_STAGE(PER_STAGE[c])
    ) vector (
        .clk          (clk),
        .rst_n        (rst_n),
        .in_valid     (in_valid),
        .in_x         (in_x),
        .in_y         (in_y),
        .out_valid    (vector_valid),
        .out_magnitude(vector_magnitude),
        .out_angle    (vector_angle)
    );

    rbd_cordic_rotate #(
        .WIDTH               (WIDTH),
        .ANGLE_W             (ANGLE_W),
        .ITERATIONS_PER_STAGE(PER_STAGE[c])
    ) rotate (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid),
        .in_x     (in_x),
        .in_y     (in_y),
        .in_angle (in_angle),
        .out_valid(rotate_valid),
        .out_x    (rotate_x),
        .out_y    (rotate_y)
    );

    // ========================================================================
    // Checks
    // ========================================================================

    function automatic real saturate(real value);
      if (value > INPUT_MAX) return real'(INPUT_MAX);
      if (value < INPUT_MIN) return real'(INPUT_MIN);
      return value;
    endfunction

    // The vectoring unit runs ANGLE_W iterations, so its gain is that of
    // ANGLE_W micro-rotations
    task automatic check_vector(sample_t sample);
      real expected_magnitude;
      real expected_angle;
      real angle_error;
      real radius;
      expected_magnitude = model_magnitude(sample.x, sample.y, ANGLE_W);
      if (absolute(real'(vector_magnitude) - expected_magnitude) > worst_magnitude)
        worst_magnitude = absolute(real'(vector_magnitude) - expected_magnitude);
      if (absolute(real'(vector_magnitude) - expected_magnitude) > MAGNITUDE_BOUND)
        fail($sformatf(
             "%0d bits, magnitude of (%0d, %0d): %0d, expected %f",
             WIDTH,
             sample.x,
             sample.y,
             vector_magnitude,
             expected_magnitude
             ));

      radius = $sqrt(real'(sample.x) * real'(sample.x) + real'(sample.y) * real'(sample.y));
      if (radius >= ANGLE_MIN_RADIUS) begin
        expected_angle = model_angle(sample.x, sample.y, ANGLE_W);
        angle_error    = real'(vector_angle) - expected_angle;
        if (angle_error > FULL_TURN / 2) angle_error -= FULL_TURN;
        if (angle_error < -FULL_TURN / 2) angle_error += FULL_TURN;
        if (absolute(angle_error) > worst_angle) worst_angle = absolute(angle_error);
        if (absolute(angle_error) > ANGLE_BOUND)
          fail($sformatf(
               "%0d bits, angle of (%0d, %0d): %0d, expected %f",
               WIDTH,
               sample.x,
               sample.y,
               vector_angle,
               expected_angle
               ));
      end
    endtask

    task automatic check_rotate(sample_t sample);
      real expected_x;
      real expected_y;
      model_rotate(sample.x, sample.y, sample.angle, ANGLE_W, expected_x, expected_y);
      expected_x = saturate(expected_x);
      expected_y = saturate(expected_y);
      if (absolute(real'(rotate_x) - expected_x) > worst_rotate)
        worst_rotate = absolute(real'(rotate_x) - expected_x);
      if (absolute(real'(rotate_y) - expected_y) > worst_rotate)
        worst_rotate = absolute(real'(rotate_y) - expected_y);
      if (absolute(
              real'(rotate_x) - expected_x
          ) > ROTATE_BOUND || absolute(
              real'(rotate_y) - expected_y
          ) > ROTATE_BOUND)
        fail($sformatf(
             "%0d bits, rotate (%0d, %0d) by %0d: (%0d, %0d), expected (%f, %f)",
             WIDTH,
             sample.x,
             sample.y,
             sample.angle,
             rotate_x,
             rotate_y,
             expected_x,
             expected_y
             ));
    endtask

    // ========================================================================
    // Stimulus
    // ========================================================================

    // Corners first: full-scale negative axes and diagonal, zero, the
    // quadrant edges of the angle, then random vectors of mixed lengths
    function automatic sample_t next_sample(int index);
      sample_t sample;
      int      radius;
      case (index)
        0: sample = '{INPUT_MIN, INPUT_MIN, FULL_TURN / 8};
        1: sample = '{INPUT_MIN, 0, FULL_TURN / 4};
        2: sample = '{0, INPUT_MIN, FULL_TURN / 2};
        3: sample = '{INPUT_MAX, INPUT_MAX, 3 * FULL_TURN / 4};
        4: sample = '{0, 0, FULL_TURN / 3};
        5: sample = '{INPUT_MAX, 0, FULL_TURN - 1};
        6: sample = '{-1, 0, FULL_TURN / 2 - 1};
        default: begin
          radius   = 1 << $urandom_range(WIDTH - 1, 2);
          sample.x = $urandom_range(2 * radius - 1) - radius;
          sample.y = $urandom_range(2 * radius - 1) - radius;
          if (sample.x > INPUT_MAX) sample.x = INPUT_MAX;
          if (sample.y > INPUT_MAX) sample.y = INPUT_MAX;
          sample.angle = $urandom_range(FULL_TURN - 1);
        end
      endcase
      return sample;
    endfunction

    initial begin
      sample_t sample;
      int      index;
      done[c]  = 1'b0;
      rst_n    = 1'b0;
      in_valid = 1'b0;
      in_x     = '0;
      in_y     = '0;
      in_angle = '0;
      index    = 0;
      repeat (3) @(negedge clk);
      rst_n = 1'b1;

      while (index < SAMPLES || vector_queue.size() != 0 || rotate_queue.size() != 0) begin

        // Results of the previous edge
        if (vector_valid) begin
          if (vector_queue.size() == 0) fail("unexpected vector result");
          else check_vector(vector_queue.pop_front());
          checked++;
        end
        if (rotate_valid) begin
          if (rotate_queue.size() == 0) fail("unexpected rotate result");
          else check_rotate(rotate_queue.pop_front());
        end

        // Reset under traffic drops everything in flight
        if (index == RESET_SAMPLE && rst_n) begin
          rst_n = 1'b0;
          vector_queue.delete();
          rotate_queue.delete();
        end else begin
          rst_n = 1'b1;
        end

        // New input on about three clocks in four, and always after reset
        in_valid = rst_n && index < SAMPLES && ($urandom_range(3) != 0 || index == RESET_SAMPLE);
        if (in_valid) begin
          sample   = next_sample(index);
          in_x     = WIDTH'(sample.x);
          in_y     = WIDTH'(sample.y);
          in_angle = ANGLE_W'(sample.angle);
          vector_queue.push_back(sample);
          rotate_queue.push_back(sample);
          index++;
        end
        @(negedge clk);
        #1;
      end

      $display("%0d-bit data, %0d-bit angle: %0d checked, worst errors: magnitude %f,", WIDTH,
               ANGLE_W, checked, worst_magnitude, " angle %f, rotate %f LSB", worst_angle,
               worst_rotate);
      done[c] = 1'b1;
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
