// ============================================================================
// rbd_ram_1p.sv : single-port RAM wrapper
// ============================================================================

module rbd_ram_1p #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 256,
    parameter int ACCESS_LIMIT_PS = 9800,
`ifdef RBD_SG13G2_MACROS
    parameter bit USE_MACROS = 1'b1
`else
    parameter bit USE_MACROS = 1'b0
`endif
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     en,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata
);

  localparam int ADDR_W = $clog2(DEPTH);

  // Arrays up to this size stay as flops in every build
  localparam int FLOP_LIMIT_BITS = rbd_pkg::RAM_FLOP_LIMIT_BITS;
  localparam int READ_LATENCY = rbd_pkg::ram_read_latency(WIDTH, DEPTH);

  // ==========================================================================
  // SG13G2 single-port macro shapes
  // ==========================================================================

  // Areas in square micrometres from the macro LEF sizes. Each macro is also
  // charged a fixed overhead for its halo and power straps, so that a few
  // large macros win over many small ones of equal area.
  localparam int NUM_SHAPES = 18;
  // verilog_format: off
  localparam int SHAPE_DEPTH[NUM_SHAPES] = '{
          64,    256,    256,    256,    256,    256,    512,    512,    512,
         512,   1024,   1024,   1024,   1024,   2048,   4096,   4096,   8192
  };
  localparam int SHAPE_WIDTH[NUM_SHAPES] = '{
          64,      8,     16,     32,     48,     64,      8,     16,     32,
          64,      8,     16,     32,     64,     64,      8,     16,     32
  };
  localparam int SHAPE_AREA[NUM_SHAPES] = '{
       50489,  17547,  28127,  49488,  70850,  93181,  26138,  45309,  79720,
      150102,  49419,  79674, 140183, 263946, 491634, 146413, 257609, 939915
  };

  // Clock to read data at the slow corner, in picoseconds, from the macro
  // Liberty files. A macro's read data goes straight into a register placed
  // beside it, so a shape only has to reach that register within the clock
  // less its uncertainty and setup. The default limit admits every shape.
  localparam int SHAPE_ACCESS_PS[NUM_SHAPES] = '{
        5168,   4977,   5009,   5141,   5274,   5166,   4971,   6265,   6397,
        6432,   7065,   7131,   7263,   7290,   9010,   8822,   8909,   9384
  };
  // verilog_format: on

  localparam int MACRO_OVERHEAD = 20000;

  /* verilator coverage_off */  // Kept out of coverage because it runs only during elaboration
  function automatic int best_shape();
    int best_cost = -1;
    int count;
    int cost;
    int best = 0;
    for (int s = 0; s < NUM_SHAPES; s++) begin
      if (SHAPE_ACCESS_PS[s] > ACCESS_LIMIT_PS) continue;
      count = ((WIDTH + SHAPE_WIDTH[s] - 1) / SHAPE_WIDTH[s]) *
          ((DEPTH + SHAPE_DEPTH[s] - 1) / SHAPE_DEPTH[s]);
      cost = count * (SHAPE_AREA[s] + MACRO_OVERHEAD);
      if (best_cost < 0 || cost < best_cost) begin
        best_cost = cost;
        best      = s;
      end
    end
    return best;
  endfunction
  /* verilator coverage_on */

  if (USE_MACROS && WIDTH * DEPTH > FLOP_LIMIT_BITS) begin : g_macro

    // ========================================================================
    // Macro tiling
    // ========================================================================

    localparam int SHAPE = best_shape();
    localparam int MACRO_DEPTH = SHAPE_DEPTH[SHAPE];
    localparam int MACRO_WIDTH = SHAPE_WIDTH[SHAPE];
    localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int PADDED_W = COLUMNS * MACRO_WIDTH;

    logic [MACRO_ADDR_W-1:0]               macro_addr;
    logic [       ROW_W-1:0]               row;
    logic [       ROW_W-1:0]               read_row;
    logic [    PADDED_W-1:0]               padded_wdata;
    logic [        ROWS-1:0][PADDED_W-1:0] row_rdata;

    if (ROWS > 1) begin : g_rows
      assign macro_addr = addr[MACRO_ADDR_W-1:0];
      assign row        = addr[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_one_row
      always_comb begin
        macro_addr             = '0;
        macro_addr[ADDR_W-1:0] = addr;
      end
      assign row = '0;
    end

    always_comb begin
      padded_wdata            = '0;
      padded_wdata[WIDTH-1:0] = wdata;
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        rbd_sram_1p_cell #(
            .DEPTH(MACRO_DEPTH),
            .WIDTH(MACRO_WIDTH)
        ) tile (
            .clk  (clk),
            .rst_n(rst_n),
            .en   (en && row == ROW_W'(unsigned'(r))),
            .we   (we),
            .addr (macro_addr),
            .wdata(padded_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rdata(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    // Row of the last read, so rdata holds like a single macro
    always_ff @(posedge clk) begin
      if (en && !we) read_row <= row;
    end

    // Each macro's read data is taken into a register placed beside it, with
    // nothing between, and the row is selected in the next clock. The macros
    // hold their read data through writes and idle clocks, so the registers
    // need no enable.
    logic [ROWS-1:0][PADDED_W-1:0] row_held;
    logic [   ROW_W-1:0]           held_row;

    always_ff @(posedge clk) begin
      row_held <= row_rdata;
      held_row <= read_row;
    end

    assign rdata = row_held[held_row][WIDTH-1:0];

  end else begin : g_flops

    // ========================================================================
    // Behavioural array
    // ========================================================================

    // rdata changes only after a read and holds through writes and idle
    // clocks. Above the flop limit the read data passes one more register,
    // as it does beside a macro, so that both builds have the same latency.
    logic [WIDTH-1:0] memory[DEPTH];
    logic [WIDTH-1:0] array_data;

    always_ff @(posedge clk) begin
      if (en && we) memory[addr] <= wdata;
      if (en && !we) array_data <= memory[addr];
    end

    if (READ_LATENCY > 1) begin : g_flop_register
      always_ff @(posedge clk) begin
        rdata <= array_data;
      end
    end else begin : g_flop_direct
      assign rdata = array_data;
    end

  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  localparam int unsigned DEPTH_LIMIT = unsigned'(DEPTH);

  // rst_n has no default, because Verilator 5.052 lets a port default
  // override the initial value of the signal connected to it
  assert property (@(posedge clk) disable iff (!rst_n) en |-> 32'(addr) < DEPTH_LIMIT);
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(en));
  assert property (@(posedge clk) disable iff (!rst_n) en |-> !$isunknown({we, addr}));
`endif

endmodule
