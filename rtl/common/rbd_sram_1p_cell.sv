// ============================================================================
// rbd_sram_1p_cell.sv : one IHP SG13G2 single-port SRAM macro
// ============================================================================

module rbd_sram_1p_cell #(
    parameter int DEPTH = 1024,
    parameter int WIDTH = 32
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     en,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata
);

  // Reads are enabled only when not writing, so the macro output holds
  // through a write instead of showing the data written.
  logic read;

  assign read = !we;

  // ==========================================================================
  // Macro with bit mask and BIST ports
  // ==========================================================================

  // DLY must be tied high and BIST stays off
  `define RBD_SRAM_1P_BIST(CELL)                                                               \
    CELL macro (                                                                              \
        .A_CLK      (clk),                                                                    \
        .A_MEN      (en),                                                                     \
        .A_WEN      (we),                                                                     \
        .A_REN      (read),                                                                   \
        .A_ADDR     (addr),                                                                   \
        .A_DIN      (wdata),                                                                  \
        .A_DLY      (1'b1),                                                                   \
        .A_DOUT     (rdata),                                                                  \
        .A_BM       ({WIDTH{1'b1}}),                                                          \
        .A_BIST_CLK (1'b0),                                                                   \
        .A_BIST_EN  (1'b0),                                                                   \
        .A_BIST_MEN (1'b0),                                                                   \
        .A_BIST_WEN (1'b0),                                                                   \
        .A_BIST_REN (1'b0),                                                                   \
        .A_BIST_ADDR('0),                                                                     \
        .A_BIST_DIN ('0),                                                                     \
        .A_BIST_BM  ('0)                                                                      \
    );

  // ==========================================================================
  // Shape selection
  // ==========================================================================

  if (DEPTH == 64 && WIDTH == 64) begin : g_64x64
    `RBD_SRAM_1P_BIST(RM_IHPSG13_1P_64x64_c2_bm_bist)
  end else if (DEPTH == 256 && WIDTH == 8) begin : g_256x8
    `RBD_SRAM_1P_BIST(RM_IHPSG13_1P_256x8_c3_bm_bist)
  end else if (DEPTH == 256 && WIDTH == 16) begin : g_256x16
    `RBD_SRAM_1P_BIST(RM_IHPSG13_1P_256x16_c2_bm_bist)
  end else if (DEPTH == 256 && WIDTH == 32) begin : g_256x32
    `RBD_SRAM_1P_BIST(RM_IHPSG13_1P_256x32_c2_bm_bist)
  end else if (DEPTH == 256 && WIDTH == 48) begin : g_256x48
    `RBD_SRAM_1P_BIST(RM_IHPSG13_1P_256x48_c2_bm_bist)
  end else if (DEPTH == 256 && WIDTH == 64) begin : g_256x64
    `RBD_SRAM_1P_BIST(RM_IHPSG13_1P_256x64_c2_bm_bist)
  end else if (DEPTH == 512 && WIDTH == 8) begin : g_512x8
    `RBD_SRAM_1P_BIST(RM_IHPSG13_1P_512x8_c3_bm_bist)
  end else if (DEPTH == 512 && WIDTH == 16) begin : g_512x16
    `RBD_SRAM_1P_BIST(RM_IHPSG13_1P_512x16_c2_bm_bist)
  end else if (DEPTH == 512 && WIDTH == 32) begin : g_512x32
    `RBD_SRAM_1P_BIST(RM_IHPSG13_1P_512x32_c2_bm_bist)
  end else if (DEPTH == 512 && WIDTH == 64) begin : g_512x64
    `RBD_SRAM_1P_BIST(RM_IHPSG13_1P_512x64_c2_bm_bist)
  end else if (DEPTH == 1024 && WIDTH == 8) begin : g_1024x8
    `RBD_SRAM_1P_BIST(RM_IHPSG13_1P_1024x8_c2_bm_bist)
  end else if (DEPTH == 1024 && WIDTH == 16) begin : g_1024x16
    `RBD_SRAM_1P_BIST(RM_IHPSG13_1P_1024x16_c2_bm_bist)
  end else if (DEPTH == 1024 && WIDTH == 32) begin : g_1024x32
    `RBD_SRAM_1P_BIST(RM_IHPSG13_1P_1024x32_c2_bm_bist)
  end else if (DEPTH == 1024 && WIDTH == 64) begin : g_1024x64
    `RBD_SRAM_1P_BIST(RM_IHPSG13_1P_1024x64_c2_bm_bist)
  end else if (DEPTH == 2048 && WIDTH == 64) begin : g_2048x64
    `RBD_SRAM_1P_BIST(RM_IHPSG13_1P_2048x64_c2_bm_bist)
  end else if (DEPTH == 4096 && WIDTH == 8) begin : g_4096x8
    `RBD_SRAM_1P_BIST(RM_IHPSG13_1P_4096x8_c3_bm_bist)
  end else if (DEPTH == 4096 && WIDTH == 16) begin : g_4096x16
    `RBD_SRAM_1P_BIST(RM_IHPSG13_1P_4096x16_c3_bm_bist)
  end else if (DEPTH == 8192 && WIDTH == 32) begin : g_8192x32
    RM_IHPSG13_1P_8192x32_c4 macro (
        .A_CLK (clk),
        .A_MEN (en),
        .A_WEN (we),
        .A_REN (read),
        .A_ADDR(addr),
        .A_DIN (wdata),
        .A_DLY (1'b1),
        .A_DOUT(rdata)
    );
  end else begin : g_no_macro
    $error("rbd_sram_1p_cell: no SG13G2 macro of this shape");
  end

  `undef RBD_SRAM_1P_BIST

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(en));
  assert property (@(posedge clk) disable iff (!rst_n) en |-> !$isunknown({we, addr}));
`endif

endmodule
