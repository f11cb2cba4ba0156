// ============================================================================
// rbd_equiv_ram_2p_tilings.sv : two-port RAM macro tilings
// ============================================================================

module rbd_equiv_ram_2p_tilings #(
    parameter int NUM_RAMS = 4,
    parameter int ADDR_W   = 12,
    parameter int DATA_W   = 104
) (
    input  logic                            clk,
    input  logic [NUM_RAMS-1:0]             wr_en,
    input  logic [  ADDR_W-1:0]             wr_addr,
    input  logic [  DATA_W-1:0]             wr_data,
    input  logic [NUM_RAMS-1:0]             rd_en,
    input  logic [  ADDR_W-1:0]             rd_addr,
    output logic [NUM_RAMS-1:0][DATA_W-1:0] rd_data
);

  // ==========================================================================
  // Shapes
  // ==========================================================================

  // The last entry raises the access limit so that the deep macros compete
  // verilog_format: off
  localparam int WIDTHS[NUM_RAMS]        = '{   31,   104,    22,    32 };
  localparam int DEPTHS[NUM_RAMS]        = '{ 1500,   128,   640,  4096 };
  localparam int ACCESS_LIMITS[NUM_RAMS] = '{ 6600,  6600,  6600,  8000 };
  // verilog_format: on

  for (genvar k = 0; k < NUM_RAMS; k++) begin : g_ram
    localparam int WIDTH = WIDTHS[k];
    localparam int DEPTH = DEPTHS[k];
    localparam int RAM_ADDR_W = $clog2(DEPTH);

    logic [WIDTH-1:0] word;

    rbd_ram_2p #(
        .WIDTH          (WIDTH),
        .DEPTH          (DEPTH),
        .ACCESS_LIMIT_PS(ACCESS_LIMITS[k]),
        .USE_MACROS     (1'b1)
    ) ram (
        .clk    (clk),
        .rst_n  (1'b1),
        .wr_en  (wr_en[k]),
        .wr_addr(wr_addr[RAM_ADDR_W-1:0]),
        .wr_data(wr_data[WIDTH-1:0]),
        .rd_en  (rd_en[k]),
        .rd_addr(rd_addr[RAM_ADDR_W-1:0]),
        .rd_data(word)
    );

    assign rd_data[k] = DATA_W'(word);
  end

endmodule
