// ============================================================================
// tb_secded.sv : SECDED encoder and decoder, all single and double errors
// ============================================================================

module tb_secded;

  // ==========================================================================
  // Widths under test
  // ==========================================================================

  localparam int NUM_WIDTHS = 7;
  localparam int WIDTHS[NUM_WIDTHS] = '{8, 24, 32, 48, 64, 96, 128};
  localparam int WORDS_PER_WIDTH = 6;
  localparam int TIMEOUT_NS = 50_000_000;

  logic [NUM_WIDTHS-1:0] done;
  int                    errors = 0;

  // ==========================================================================
  // One encoder and decoder pair per width
  // ==========================================================================

  for (genvar w = 0; w < NUM_WIDTHS; w++) begin : g_width
    localparam int DATA_W = WIDTHS[w];
    localparam int CHECK_W = $clog2(DATA_W + $clog2(DATA_W) + 1) + 1;
    localparam int CODE_W = DATA_W + CHECK_W;

    logic [ DATA_W-1:0] data;
    logic [ CODE_W-1:0] code;
    logic [ CODE_W-1:0] received;
    logic [ DATA_W-1:0] decoded;
    logic [CHECK_W-1:0] syndrome;
    logic               single_error;
    logic               double_error;

    rbd_secded_enc #(
        .DATA_W(DATA_W)
    ) encoder (
        .data(data),
        .code(code)
    );

    rbd_secded_dec #(
        .DATA_W(DATA_W)
    ) decoder (
        .code        (received),
        .data        (decoded),
        .syndrome    (syndrome),
        .single_error(single_error),
        .double_error(double_error)
    );

    task automatic check(string what, logic condition);
      if (!condition) begin
        errors++;
        if (errors < 20)
          $display("ERROR width %0d %s data %h received %h", DATA_W, what, data, received);
      end
    endtask

    initial begin
      done[w] = 1'b0;
      for (int word = 0; word < WORDS_PER_WIDTH; word++) begin

        // Data patterns: zero, ones, then random
        if (word == 0) data = '0;
        else if (word == 1) data = '1;
        else for (int b = 0; b < DATA_W; b++) data[b] = 1'($urandom);
        #1;

        // Clean word
        check("systematic", code[DATA_W-1:0] == data);
        if (word == 0) check("zero codeword", code == '0);
        received = code;
        #1;
        check("clean data", decoded == data);
        check("clean flags", !single_error && !double_error && syndrome == '0);

        // Every single-bit error
        for (int i = 0; i < CODE_W; i++) begin
          received = code ^ (CODE_W'(1) << i);
          #1;
          check("single corrected", decoded == data);
          check("single flags", single_error && !double_error);
        end

        // Every double-bit error
        for (int i = 0; i < CODE_W; i++) begin
          for (int j = i + 1; j < CODE_W; j++) begin
            received = code ^ (CODE_W'(1) << i) ^ (CODE_W'(1) << j);
            #1;
            check("double flags", !single_error && double_error);
          end
        end
      end
      $display("width %0d checked, code width %0d", DATA_W, CODE_W);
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
    #(TIMEOUT_NS);
    $fatal(1, "TEST FAILED: watchdog expired");
  end

endmodule
