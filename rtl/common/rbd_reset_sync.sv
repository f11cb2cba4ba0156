// ============================================================================
// rbd_reset_sync.sv : reset synchronizer, asynchronous assert
// ============================================================================

module rbd_reset_sync (
    input  logic clk,
    input  logic rst_n_in,
    output logic rst_n_out
);

  logic [1:0] stages;

  always_ff @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) stages <= '0;
    else stages <= {stages[0], 1'b1};
  end

  assign rst_n_out = stages[1];

endmodule
