// ============================================================================
// tb_fifo.sv : FIFO against a queue model, random backpressure
// ============================================================================

`timescale 1ns / 1ps

module tb_fifo;

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam int NUM_DEPTHS = 5;
  localparam int DEPTHS[NUM_DEPTHS] = '{1, 2, 3, 4, 7};
  localparam int CYCLES = 20_000;
  localparam int RESET_CYCLE = 9_000;
  localparam int RESET_LENGTH = 3;
  localparam int WATCHDOG_CYCLES = CYCLES + 1_000;

  typedef struct packed {
    logic [7:0]  tag;
    logic [15:0] value;
  } entry_t;

  logic                  clk = 1'b0;
  logic [NUM_DEPTHS-1:0] done;
  int                    errors = 0;

  always #5 clk = ~clk;

  // ==========================================================================
  // One FIFO and model per depth
  // ==========================================================================

  for (genvar d = 0; d < NUM_DEPTHS; d++) begin : g_depth
    localparam int DEPTH = DEPTHS[d];

    logic                         rst_n;
    logic                         in_valid;
    logic                         in_ready;
    entry_t                       in_data;
    logic                         out_valid;
    logic                         out_ready;
    entry_t                       out_data;
    logic   [$clog2(DEPTH+1)-1:0] level;

    entry_t                       model      [$];
    int                           pushed = 0;
    int                           popped = 0;

    rbd_fifo #(
        .T    (entry_t),
        .DEPTH(DEPTH)
    ) dut (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid),
        .in_ready (in_ready),
        .in_data  (in_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data (out_data),
        .level    (level)
    );

    task automatic fail(string what);
      errors++;
      if (errors < 20) $display("ERROR depth %0d at %0t: %s", DEPTH, $time, what);
    endtask

    initial begin
      int push_percent;
      int pop_percent;
      done[d]   = 1'b0;
      rst_n     = 1'b0;
      in_valid  = 1'b0;
      out_ready = 1'b0;
      in_data   = '0;
      repeat (3) @(negedge clk);

      for (int cycle = 0; cycle < CYCLES; cycle++) begin
        @(negedge clk);

        // Traffic phases: balanced, slow reader, fast reader
        case ((cycle / 2000) % 3)
          0: begin
            push_percent = 50;
            pop_percent  = 50;
          end
          1: begin
            push_percent = 80;
            pop_percent  = 20;
          end
          default: begin
            push_percent = 20;
            pop_percent  = 90;
          end
        endcase

        // Reset under traffic, with a push in the first clock after release
        if (cycle == 0 || cycle == RESET_CYCLE + RESET_LENGTH) begin
          rst_n        = 1'b1;
          push_percent = 100;
        end else if (cycle == RESET_CYCLE) begin
          rst_n = 1'b0;
        end

        in_valid  = $urandom_range(99) < push_percent;
        in_data   = entry_t'($urandom);
        out_ready = $urandom_range(99) < pop_percent;
        #1;

        if (!rst_n) begin
          model.delete();
          if (level != '0 || out_valid) fail("not empty in reset");
          continue;
        end

        // Outputs against the model before the next edge
        if (int'(level) != model.size())
          fail($sformatf("level %0d, model %0d", level, model.size()));
        if (in_ready != (model.size() < DEPTH)) fail("in_ready");
        if (out_valid != (model.size() != 0)) fail("out_valid");
        if (out_valid && out_data != model[0]) fail("out_data");

        if (out_valid && out_ready) begin
          void'(model.pop_front());
          popped++;
        end
        if (in_valid && in_ready) begin
          model.push_back(in_data);
          pushed++;
        end
      end

      if (pushed < CYCLES / 8 || popped < CYCLES / 8) fail("too little traffic");
      $display("depth %0d: %0d pushed, %0d popped", DEPTH, pushed, popped);
      done[d] = 1'b1;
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
