// ============================================================================
// rbd_sram_models.v : SG13G2 SRAM macro models for netlist simulation
// ============================================================================

`timescale 1ns / 1ps

// ============================================================================
// One macro port
// ============================================================================

// The array starts as X, so a read of a word never written returns X as the
// macro would. A port whose enables are X writes X over the whole array and
// reads X, to avoid hiding an unknown enable after reset.
module rbd_sram_model_port #(
    parameter DEPTH = 256,
    parameter WIDTH = 32,
    parameter ADDR_W = 8
) (
    input                   clk,
    input                   men,
    input                   wen,
    input                   ren,
    input      [ADDR_W-1:0] addr,
    input      [ WIDTH-1:0] din,
    input      [ WIDTH-1:0] bm,
    output reg [ WIDTH-1:0] dout
);

  reg [WIDTH-1:0] array[0:DEPTH-1];
  integer word;

  always @(posedge clk) begin
    if (men === 1'bx || (men && (wen === 1'bx || ren === 1'bx || ^addr === 1'bx))) begin
      for (word = 0; word < DEPTH; word = word + 1) array[word] = {WIDTH{1'bx}};
      dout <= {WIDTH{1'bx}};
    end else if (men) begin
      if (wen) array[addr] = (array[addr] & ~bm) | (din & bm);
      if (ren) dout <= array[addr];
    end
  end

endmodule

// ============================================================================
// Port sets
// ============================================================================

`define RBD_BIST_PORTS(P, addr_w, width)                                                      \
    input                P``_BIST_CLK,                                                         \
    input                P``_BIST_EN,                                                          \
    input                P``_BIST_MEN,                                                         \
    input                P``_BIST_WEN,                                                         \
    input                P``_BIST_REN,                                                         \
    input  [addr_w-1:0]  P``_BIST_ADDR,                                                        \
    input  [ width-1:0]  P``_BIST_DIN,                                                         \
    input  [ width-1:0]  P``_BIST_BM,

`define RBD_PORT(P, addr_w, width)                                                            \
    input                P``_CLK,                                                              \
    input                P``_MEN,                                                              \
    input                P``_WEN,                                                              \
    input                P``_REN,                                                              \
    input  [addr_w-1:0]  P``_ADDR,                                                             \
    input  [ width-1:0]  P``_DIN,                                                              \
    input                P``_DLY,                                                              \
    output [ width-1:0]  P``_DOUT

`define RBD_PORT_MODEL(P, depth, addr_w, width, MASK)                                         \
  rbd_sram_model_port #(                                                                      \
      .DEPTH (depth),                                                                         \
      .WIDTH (width),                                                                         \
      .ADDR_W(addr_w)                                                                         \
  ) u_``P (                                                                                   \
      .clk (P``_CLK),                                                                         \
      .men (P``_MEN),                                                                         \
      .wen (P``_WEN),                                                                         \
      .ren (P``_REN),                                                                         \
      .addr(P``_ADDR),                                                                        \
      .din (P``_DIN),                                                                         \
      .bm  (MASK),                                                                            \
      .dout(P``_DOUT)                                                                         \
  );

// ============================================================================
// Single-port macros
// ============================================================================

`define RBD_1P_BIST(NAME, depth, addr_w, width)                                               \
module NAME (                                                                                 \
    input  [ width-1:0]  A_BM,                                                                \
    `RBD_BIST_PORTS(A, addr_w, width)                                                         \
    `RBD_PORT(A, addr_w, width)                                                               \
);                                                                                            \
  `RBD_PORT_MODEL(A, depth, addr_w, width, A_BM)                                              \
endmodule

`RBD_1P_BIST(RM_IHPSG13_1P_64x64_c2_bm_bist, 64, 6, 64)
`RBD_1P_BIST(RM_IHPSG13_1P_256x8_c3_bm_bist, 256, 8, 8)
`RBD_1P_BIST(RM_IHPSG13_1P_256x16_c2_bm_bist, 256, 8, 16)
`RBD_1P_BIST(RM_IHPSG13_1P_256x32_c2_bm_bist, 256, 8, 32)
`RBD_1P_BIST(RM_IHPSG13_1P_256x48_c2_bm_bist, 256, 8, 48)
`RBD_1P_BIST(RM_IHPSG13_1P_256x64_c2_bm_bist, 256, 8, 64)
`RBD_1P_BIST(RM_IHPSG13_1P_512x8_c3_bm_bist, 512, 9, 8)
`RBD_1P_BIST(RM_IHPSG13_1P_512x16_c2_bm_bist, 512, 9, 16)
`RBD_1P_BIST(RM_IHPSG13_1P_512x32_c2_bm_bist, 512, 9, 32)
`RBD_1P_BIST(RM_IHPSG13_1P_512x64_c2_bm_bist, 512, 9, 64)
`RBD_1P_BIST(RM_IHPSG13_1P_1024x8_c2_bm_bist, 1024, 10, 8)
`RBD_1P_BIST(RM_IHPSG13_1P_1024x16_c2_bm_bist, 1024, 10, 16)
`RBD_1P_BIST(RM_IHPSG13_1P_1024x32_c2_bm_bist, 1024, 10, 32)
`RBD_1P_BIST(RM_IHPSG13_1P_1024x64_c2_bm_bist, 1024, 10, 64)
`RBD_1P_BIST(RM_IHPSG13_1P_2048x64_c2_bm_bist, 2048, 11, 64)
`RBD_1P_BIST(RM_IHPSG13_1P_4096x8_c3_bm_bist, 4096, 12, 8)
`RBD_1P_BIST(RM_IHPSG13_1P_4096x16_c3_bm_bist, 4096, 12, 16)

module RM_IHPSG13_1P_8192x32_c4 (
    `RBD_PORT(A, 13, 32)
);
  `RBD_PORT_MODEL(A, 8192, 13, 32, {32{1'b1}})
endmodule

// ============================================================================
// Two-port macros
// ============================================================================

`define RBD_2P_BIST(NAME, depth, addr_w, width)                                               \
module NAME (                                                                                 \
    input  [ width-1:0]  A_BM,                                                                \
    input  [ width-1:0]  B_BM,                                                                \
    `RBD_BIST_PORTS(A, addr_w, width)                                                         \
    `RBD_BIST_PORTS(B, addr_w, width)                                                         \
    `RBD_PORT(A, addr_w, width),                                                              \
    `RBD_PORT(B, addr_w, width)                                                               \
);                                                                                            \
  rbd_sram_2p_model #(                                                                        \
      .DEPTH (depth),                                                                         \
      .WIDTH (width),                                                                         \
      .ADDR_W(addr_w)                                                                         \
  ) u_model (                                                                                 \
      .a_clk (A_CLK),                                                                         \
      .a_men (A_MEN),                                                                         \
      .a_wen (A_WEN),                                                                         \
      .a_addr(A_ADDR),                                                                        \
      .a_din (A_DIN),                                                                         \
      .a_bm  (A_BM),                                                                          \
      .b_clk (B_CLK),                                                                         \
      .b_men (B_MEN),                                                                         \
      .b_ren (B_REN),                                                                         \
      .b_addr(B_ADDR),                                                                        \
      .b_dout(B_DOUT)                                                                         \
  );                                                                                          \
  assign A_DOUT = {width{1'bx}};                                                              \
endmodule

`define RBD_2P_PLAIN(NAME, depth, addr_w, width)                                              \
module NAME (                                                                                 \
    `RBD_PORT(A, addr_w, width),                                                              \
    `RBD_PORT(B, addr_w, width)                                                               \
);                                                                                            \
  rbd_sram_2p_model #(                                                                        \
      .DEPTH (depth),                                                                         \
      .WIDTH (width),                                                                         \
      .ADDR_W(addr_w)                                                                         \
  ) u_model (                                                                                 \
      .a_clk (A_CLK),                                                                         \
      .a_men (A_MEN),                                                                         \
      .a_wen (A_WEN),                                                                         \
      .a_addr(A_ADDR),                                                                        \
      .a_din (A_DIN),                                                                         \
      .a_bm  ({width{1'b1}}),                                                                 \
      .b_clk (B_CLK),                                                                         \
      .b_men (B_MEN),                                                                         \
      .b_ren (B_REN),                                                                         \
      .b_addr(B_ADDR),                                                                        \
      .b_dout(B_DOUT)                                                                         \
  );                                                                                          \
  assign A_DOUT = {width{1'bx}};                                                              \
endmodule

// The RAM wrappers only write on port A and only read on port B, so the
// model has one array with a write side and a read side. A read of the word
// written in the same clock returns X, as the macro gives no collision
// guarantee.
module rbd_sram_2p_model #(
    parameter DEPTH = 256,
    parameter WIDTH = 32,
    parameter ADDR_W = 8
) (
    input                   a_clk,
    input                   a_men,
    input                   a_wen,
    input      [ADDR_W-1:0] a_addr,
    input      [ WIDTH-1:0] a_din,
    input      [ WIDTH-1:0] a_bm,
    input                   b_clk,
    input                   b_men,
    input                   b_ren,
    input      [ADDR_W-1:0] b_addr,
    output reg [ WIDTH-1:0] b_dout
);

  reg [WIDTH-1:0] array[0:DEPTH-1];
  integer word;

  // Write side
  always @(posedge a_clk) begin
    if (a_men === 1'bx || (a_men && (a_wen === 1'bx || ^a_addr === 1'bx))) begin
      for (word = 0; word < DEPTH; word = word + 1) array[word] <= {WIDTH{1'bx}};
    end else if (a_men && a_wen) begin
      array[a_addr] <= (array[a_addr] & ~a_bm) | (a_din & a_bm);
    end
  end

  // Read side
  always @(posedge b_clk) begin
    if (b_men === 1'bx || (b_men && (b_ren === 1'bx || ^b_addr === 1'bx))) begin
      b_dout <= {WIDTH{1'bx}};
    end else if (b_men && b_ren) begin
      if (a_men && a_wen && a_addr == b_addr) b_dout <= {WIDTH{1'bx}};
      else b_dout <= array[b_addr];
    end
  end

endmodule

`RBD_2P_PLAIN(RM_IHPSG13_2P_64x22_c2, 64, 6, 22)
`RBD_2P_PLAIN(RM_IHPSG13_2P_64x32_c2, 64, 6, 32)
`RBD_2P_BIST(RM_IHPSG13_2P_256x8_c2_bm_bist, 256, 8, 8)
`RBD_2P_BIST(RM_IHPSG13_2P_256x16_c2_bm_bist, 256, 8, 16)
`RBD_2P_BIST(RM_IHPSG13_2P_256x32_c2_bm_bist, 256, 8, 32)
`RBD_2P_BIST(RM_IHPSG13_2P_512x8_c2_bm_bist, 512, 9, 8)
`RBD_2P_BIST(RM_IHPSG13_2P_512x16_c2_bm_bist, 512, 9, 16)
`RBD_2P_BIST(RM_IHPSG13_2P_512x32_c2_bm_bist, 512, 9, 32)
`RBD_2P_BIST(RM_IHPSG13_2P_1024x16_c2_bm_bist, 1024, 10, 16)
`RBD_2P_BIST(RM_IHPSG13_2P_1024x32_c2_bm_bist, 1024, 10, 32)
