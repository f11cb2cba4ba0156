// ============================================================================
// rbd_rr_arbiter.sv : round-robin arbiter with one-hot grant
// ============================================================================

module rbd_rr_arbiter #(
    parameter int N = 4
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic [                        N-1:0] request,
    input  logic                                 advance,
    output logic [                        N-1:0] grant,
    output logic [((N > 1) ? $clog2(N) : 1)-1:0] grant_index
);

  localparam int INDEX_W = (N > 1) ? $clog2(N) : 1;

  // ==========================================================================
  // Priority
  // ==========================================================================

  // Bits at and above the next index in turn are set
  logic [N-1:0] priority_mask;
  logic [N-1:0] masked_request;
  logic [N-1:0] chosen_request;

  assign masked_request = request & priority_mask;
  assign chosen_request = (masked_request != '0) ? masked_request : request;
  assign grant          = chosen_request & (~chosen_request + 1'b1);

  always_comb begin
    grant_index = '0;
    for (int i = 0; i < N; i++) begin
      if (grant[i]) grant_index = grant_index | INDEX_W'(unsigned'(i));
    end
  end

  // ==========================================================================
  // Pointer update
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) priority_mask <= '1;
    else if (advance && grant != '0) priority_mask <= ~(grant | (grant - 1'b1));
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~request) == '0);
  assert property (@(posedge clk) disable iff (!rst_n) (request != '0) == (grant != '0));
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(priority_mask));
`endif

endmodule
