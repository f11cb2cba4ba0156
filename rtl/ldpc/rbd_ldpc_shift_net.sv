// ============================================================================
// rbd_ldpc_shift_net.sv : cyclic shifter across ganged lane groups
// ============================================================================

module rbd_ldpc_shift_net
  import rbd_pkg::*;
  import rbd_ldpc_pkg::*;
#(
    parameter rbd_cfg_t CFG = RBD_CFG_DEFAULT
) (
    input  logic [GROUPS-1:0][GROUP_LANES-1:0][APP_W-1:0] in_data,
    input  logic [GROUPS-1:0][            1:0]            span,
    input  logic [GROUPS-1:0][       ZC_W-1:0]            length,
    input  logic [GROUPS-1:0][    SHIFT_W-1:0]            amount,
    output logic [GROUPS-1:0][GROUP_LANES-1:0][APP_W-1:0] out_data
);

  localparam int PAIR_LANES = 2 * GROUP_LANES;
  localparam int ALL_LANES = GROUPS * GROUP_LANES;
  localparam int PAIRS = GROUPS / 2;

  typedef logic [PAIR_LANES-1:0][APP_W-1:0] pair_t;
  typedef logic [ALL_LANES-1:0][APP_W-1:0] whole_t;
  typedef logic [GROUP_LANES-1:0][APP_W-1:0] lanes_t;
  typedef lanes_t [1:0] pair_groups_t;
  typedef lanes_t [GROUPS-1:0] whole_groups_t;

  logic   [GROUPS-1:0][GROUP_LANES-1:0][APP_W-1:0] single;
  pair_t  [ PAIRS-1:0]                             pair_in;
  pair_t  [ PAIRS-1:0]                             pair;
  whole_t                                          whole_in;
  whole_t                                          whole;

  for (genvar index = 0; index < PAIRS; index++) begin : g_pair_in
    assign pair_in[index] = pair_t'({in_data[2*index+1], in_data[2*index]});
  end

  assign whole_in = whole_t'(in_data);

  // ==========================================================================
  // One rotator per segment size
  // ==========================================================================

  for (genvar group = 0; group < GROUPS; group++) begin : g_single
    rbd_ldpc_rotate #(
        .LANES   (GROUP_LANES),
        .WIDTH   (APP_W),
        .AMOUNT_W(ZC_W)
    ) u_rotate (
        .in_data (in_data[group]),
        .length  (length[group]),
        .amount  (amount[group]),
        .out_data(single[group])
    );
  end

  for (genvar index = 0; index < PAIRS; index++) begin : g_pair
    rbd_ldpc_rotate #(
        .LANES   (PAIR_LANES),
        .WIDTH   (APP_W),
        .AMOUNT_W(ZC_W)
    ) u_rotate (
        .in_data (pair_in[index]),
        .length  (length[2*index]),
        .amount  (amount[2*index]),
        .out_data(pair[index])
    );
  end

  rbd_ldpc_rotate #(
      .LANES   (ALL_LANES),
      .WIDTH   (APP_W),
      .AMOUNT_W(ZC_W)
  ) u_whole (
      .in_data (whole_in),
      .length  (length[0]),
      .amount  (amount[0]),
      .out_data(whole)
  );

  // ==========================================================================
  // Output select
  // ==========================================================================

  pair_groups_t  [PAIRS-1:0] pair_split;
  whole_groups_t             whole_split;

  for (genvar index = 0; index < PAIRS; index++) begin : g_pair_split
    assign pair_split[index] = pair_groups_t'(pair[index]);
  end

  assign whole_split = whole_groups_t'(whole);

  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      case (span[group])
        2'd1:    out_data[group] = pair_split[group/2][group%2];
        2'd2:    out_data[group] = whole_split[group];
        default: out_data[group] = single[group];
      endcase
    end
  end

endmodule
