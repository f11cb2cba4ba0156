// ============================================================================
// rbd_equiv_ram_1p_tilings.sv : single-port RAM macro tilings
// ============================================================================

module rbd_equiv_ram_1p_tilings #(
    parameter int NUM_RAMS = 4,
    parameter int ADDR_W   = 12,
    parameter int DATA_W   = 128
) (
    input  logic                            clk,
    input  logic [NUM_RAMS-1:0]             en,
    input  logic [NUM_RAMS-1:0]             we,
    input  logic [  ADDR_W-1:0]             addr,
    input  logic [  DATA_W-1:0]             wdata,
    output logic [NUM_RAMS-1:0][DATA_W-1:0] rdata
);

  // ==========================================================================
  // Shapes
  // ==========================================================================

  // Depth and width tiling, a partial last row, padded columns and a
  // single-row tiling
  // verilog_format: off
  localparam int WIDTHS[NUM_RAMS] = '{   55,    39,   128,    40 };
  localparam int DEPTHS[NUM_RAMS] = '{ 2500,  4096,    64,   256 };
  // verilog_format: on

  for (genvar k = 0; k < NUM_RAMS; k++) begin : g_ram
    localparam int WIDTH = WIDTHS[k];
    localparam int DEPTH = DEPTHS[k];
    localparam int RAM_ADDR_W = $clog2(DEPTH);

    logic [WIDTH-1:0] word;

    rbd_ram_1p #(
        .WIDTH     (WIDTH),
        .DEPTH     (DEPTH),
        .USE_MACROS(1'b1)
    ) ram (
        .clk  (clk),
        .rst_n(1'b1),
        .en   (en[k]),
        .we   (we[k]),
        .addr (addr[RAM_ADDR_W-1:0]),
        .wdata(wdata[WIDTH-1:0]),
        .rdata(word)
    );

    assign rdata[k] = DATA_W'(word);
  end

endmodule
