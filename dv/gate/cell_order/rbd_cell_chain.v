// ============================================================================
// rbd_cell_chain.v : four flip-flop cells with a buffer and an inverter
// ============================================================================

module rbd_cell_chain (
    input        clk,
    input        rst_n,
    input        data,
    output [3:0] cell_q
);

  wire buffered;
  wire inverted;

  sg13g2_dfrbp_1 stage0 (
      .CLK    (clk),
      .D      (data),
      .RESET_B(rst_n),
      .Q      (cell_q[0]),
      .Q_N    ()
  );

  sg13g2_dfrbp_1 stage1 (
      .CLK    (clk),
      .D      (cell_q[0]),
      .RESET_B(rst_n),
      .Q      (cell_q[1]),
      .Q_N    ()
  );

  sg13g2_buf_1 buffer (
      .A(cell_q[1]),
      .X(buffered)
  );

  sg13g2_dfrbp_1 stage2 (
      .CLK    (clk),
      .D      (buffered),
      .RESET_B(rst_n),
      .Q      (cell_q[2]),
      .Q_N    ()
  );

  sg13g2_inv_1 inverter (
      .A(cell_q[2]),
      .Y(inverted)
  );

  sg13g2_dfrbp_1 stage3 (
      .CLK    (clk),
      .D      (inverted),
      .RESET_B(rst_n),
      .Q      (cell_q[3]),
      .Q_N    ()
  );

endmodule
