// ============================================================================
// tb_cell_order.sv : flip-flop cell models against a shift register
// ============================================================================

`timescale 1ns / 1ps

module tb_cell_order;

  localparam int CLOCKS = 400;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic data = 1'b0;
  always #5 clk = ~clk;

  // Cell chain
  wire [3:0] cell_q;

  rbd_cell_chain u_chain (
      .clk   (clk),
      .rst_n (rst_n),
      .data  (data),
      .cell_q(cell_q)
  );

  // Reference chain
  logic [3:0] expected;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) expected <= '0;
    else expected <= {~expected[2], expected[1], expected[0], data};
  end

  always @(posedge clk) data <= 1'($urandom_range(0, 1));

  // Check
  int errors = 0;

  initial begin
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int clock = 0; clock < CLOCKS; clock++) begin
      @(negedge clk);
      if (cell_q !== expected) begin
        errors++;
        if (errors <= 5) $display("clock %0d: cells %b, expected %b", clock, cell_q, expected);
      end
    end
    $display("checked %0d clocks, %0d differences", CLOCKS, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
