// ============================================================================
// rbd_equiv_ram_2p_box.sv : two-port RAM wrapper as an empty black box
// ============================================================================

module rbd_ram_2p #(
    parameter int WIDTH           = 32,
    parameter int DEPTH           = 256,
    parameter int ACCESS_LIMIT_PS = 6600,
    parameter bit SIZE_LATENCY    = 1'b0,
    parameter bit USE_MACROS      = 1'b0
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     wr_en,
    input  logic [$clog2(DEPTH)-1:0] wr_addr,
    input  logic [        WIDTH-1:0] wr_data,
    input  logic                     rd_en,
    input  logic [$clog2(DEPTH)-1:0] rd_addr,
    output logic [        WIDTH-1:0] rd_data
);
endmodule
