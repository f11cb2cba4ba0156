// ============================================================================
// rbd_sram_2p_cell.sv : one IHP SG13G2 two-port SRAM macro
// ============================================================================

module rbd_sram_2p_cell #(
    parameter int DEPTH = 1024,
    parameter int WIDTH = 32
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

  // Port A only writes and port B only reads. The macro has no collision
  // handling, which the caller resolves.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [WIDTH-1:0] write_port_data;
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Macro with bit mask and BIST ports
  // ==========================================================================

  // DLY must be tied high and BIST stays off
  `define RBD_SRAM_2P_BIST(CELL)                                                               \
    CELL macro (                                                                              \
        .A_CLK      (clk),                                                                    \
        .A_MEN      (wr_en),                                                                  \
        .A_WEN      (1'b1),                                                                   \
        .A_REN      (1'b0),                                                                   \
        .A_ADDR     (wr_addr),                                                                \
        .A_DIN      (wr_data),                                                                \
        .A_DLY      (1'b1),                                                                   \
        .A_DOUT     (write_port_data),                                                        \
        .A_BM       ({WIDTH{1'b1}}),                                                          \
        .A_BIST_CLK (1'b0),                                                                   \
        .A_BIST_EN  (1'b0),                                                                   \
        .A_BIST_MEN (1'b0),                                                                   \
        .A_BIST_WEN (1'b0),                                                                   \
        .A_BIST_REN (1'b0),                                                                   \
        .A_BIST_ADDR('0),                                                                     \
        .A_BIST_DIN ('0),                                                                     \
        .A_BIST_BM  ('0),                                                                     \
        .B_CLK      (clk),                                                                    \
        .B_MEN      (rd_en),                                                                  \
        .B_WEN      (1'b0),                                                                   \
        .B_REN      (1'b1),                                                                   \
        .B_ADDR     (rd_addr),                                                                \
        .B_DIN      ('0),                                                                     \
        .B_DLY      (1'b1),                                                                   \
        .B_DOUT     (rd_data),                                                                \
        .B_BM       ('0),                                                                     \
        .B_BIST_CLK (1'b0),                                                                   \
        .B_BIST_EN  (1'b0),                                                                   \
        .B_BIST_MEN (1'b0),                                                                   \
        .B_BIST_WEN (1'b0),                                                                   \
        .B_BIST_REN (1'b0),                                                                   \
        .B_BIST_ADDR('0),                                                                     \
        .B_BIST_DIN ('0),                                                                     \
        .B_BIST_BM  ('0)                                                                      \
    );

  `define RBD_SRAM_2P_PLAIN(CELL)                                                              \
    CELL macro (                                                                              \
        .A_CLK (clk),                                                                         \
        .A_MEN (wr_en),                                                                       \
        .A_WEN (1'b1),                                                                        \
        .A_REN (1'b0),                                                                        \
        .A_ADDR(wr_addr),                                                                     \
        .A_DIN (wr_data),                                                                     \
        .A_DLY (1'b1),                                                                        \
        .A_DOUT(write_port_data),                                                             \
        .B_CLK (clk),                                                                         \
        .B_MEN (rd_en),                                                                       \
        .B_WEN (1'b0),                                                                        \
        .B_REN (1'b1),                                                                        \
        .B_ADDR(rd_addr),                                                                     \
        .B_DIN ('0),                                                                          \
        .B_DLY (1'b1),                                                                        \
        .B_DOUT(rd_data)                                                                      \
    );

  // ==========================================================================
  // Shape selection
  // ==========================================================================

  if (DEPTH == 64 && WIDTH == 22) begin : g_64x22
    `RBD_SRAM_2P_PLAIN(RM_IHPSG13_2P_64x22_c2)
  end else if (DEPTH == 64 && WIDTH == 32) begin : g_64x32
    `RBD_SRAM_2P_PLAIN(RM_IHPSG13_2P_64x32_c2)
  end else if (DEPTH == 256 && WIDTH == 8) begin : g_256x8
    `RBD_SRAM_2P_BIST(RM_IHPSG13_2P_256x8_c2_bm_bist)
  end else if (DEPTH == 256 && WIDTH == 16) begin : g_256x16
    `RBD_SRAM_2P_BIST(RM_IHPSG13_2P_256x16_c2_bm_bist)
  end else if (DEPTH == 256 && WIDTH == 32) begin : g_256x32
    `RBD_SRAM_2P_BIST(RM_IHPSG13_2P_256x32_c2_bm_bist)
  end else if (DEPTH == 512 && WIDTH == 8) begin : g_512x8
    `RBD_SRAM_2P_BIST(RM_IHPSG13_2P_512x8_c2_bm_bist)
  end else if (DEPTH == 512 && WIDTH == 16) begin : g_512x16
    `RBD_SRAM_2P_BIST(RM_IHPSG13_2P_512x16_c2_bm_bist)
  end else if (DEPTH == 512 && WIDTH == 32) begin : g_512x32
    `RBD_SRAM_2P_BIST(RM_IHPSG13_2P_512x32_c2_bm_bist)
  end else if (DEPTH == 1024 && WIDTH == 16) begin : g_1024x16
    `RBD_SRAM_2P_BIST(RM_IHPSG13_2P_1024x16_c2_bm_bist)
  end else if (DEPTH == 1024 && WIDTH == 32) begin : g_1024x32
    `RBD_SRAM_2P_BIST(RM_IHPSG13_2P_1024x32_c2_bm_bist)
  end else begin : g_no_macro
    $error("rbd_sram_2p_cell: no SG13G2 macro of this shape");
  end

  `undef RBD_SRAM_2P_BIST
  `undef RBD_SRAM_2P_PLAIN

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({wr_en, rd_en}));
  assert property (@(posedge clk) disable iff (!rst_n) wr_en |-> !$isunknown(wr_addr));
  assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> !$isunknown(rd_addr));
`endif

endmodule
