// ============================================================================
// rbd_ram_2p.sv : one-write one-read RAM wrapper
// ============================================================================

module rbd_ram_2p #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 256,
    // Read latency of rbd_pkg::ram_read_latency. Callers not yet moved to it
    // keep one clock and the access limit of a macro read that feeds logic
    // in the same clock.
    parameter bit SIZE_LATENCY = 1'b0,
    parameter int ACCESS_LIMIT_PS = SIZE_LATENCY ? 9800 : 6600,
`ifdef RBD_SG13G2_MACROS
    parameter bit USE_MACROS = 1'b1
`else
    parameter bit USE_MACROS = 1'b0
`endif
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

  localparam int ADDR_W = $clog2(DEPTH);

  // Arrays up to this size stay as flops in every build
  localparam int FLOP_LIMIT_BITS = rbd_pkg::RAM_FLOP_LIMIT_BITS;
  localparam int READ_LATENCY = SIZE_LATENCY ? rbd_pkg::ram_read_latency(WIDTH, DEPTH) : 1;

  // ==========================================================================
  // SG13G2 two-port macro shapes
  // ==========================================================================

  // Areas in square micrometres from the macro LEF sizes, plus a fixed
  // overhead per macro for its halo and power straps
  localparam int NUM_SHAPES = 10;
  // verilog_format: off
  localparam int SHAPE_DEPTH[NUM_SHAPES] = '{
          64,     64,    256,    256,    256,    512,    512,    512,   1024,   1024
  };
  localparam int SHAPE_WIDTH[NUM_SHAPES] = '{
          22,     32,      8,     16,     32,      8,     16,     32,     16,     32
  };
  localparam int SHAPE_AREA[NUM_SHAPES] = '{
       39384,  52621,  38148,  57521,  96267,  57397,  88482, 150650, 155154, 264167
  };

  // Clock to read data at the slow corner, in picoseconds, from the macro
  // Liberty files. With the size-based latency a macro's read data goes
  // straight into a register placed beside it, so a shape only has to reach
  // that register within the clock less its uncertainty and setup, and the
  // default limit admits every shape.
  localparam int SHAPE_ACCESS_PS[NUM_SHAPES] = '{
        5103,   5228,   5000,   5090,   5270,   6275,   6373,   6571,   7221,   7424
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
    // Write buffer
    // ========================================================================

    // The macros give no defined read data when both ports hit one word, so
    // every write is held for a clock and a read of the held word is served
    // from the buffer. A read in the clock of its write then sees the old
    // data, as the behavioural array does. The buffer needs no reset because
    // it follows wr_en from the first clock. Address and data are taken in
    // every clock and count only while pending_write is set, so that wr_en
    // does not enable every data bit.
    logic              pending_write;
    logic [ADDR_W-1:0] pending_addr;
    logic [ WIDTH-1:0] pending_data;
    logic              bypass;
    logic [ WIDTH-1:0] bypass_data;

    always_ff @(posedge clk) begin
      pending_write <= wr_en;
      pending_addr  <= wr_addr;
      pending_data  <= wr_data;
      if (rd_en) begin
        bypass      <= pending_write && rd_addr == pending_addr;
        bypass_data <= pending_data;
      end
    end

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

    logic [MACRO_ADDR_W-1:0]               write_macro_addr;
    logic [MACRO_ADDR_W-1:0]               read_macro_addr;
    logic [       ROW_W-1:0]               write_row;
    logic [       ROW_W-1:0]               read_row;
    logic [       ROW_W-1:0]               last_read_row;
    logic [    PADDED_W-1:0]               padded_data;
    logic [        ROWS-1:0][PADDED_W-1:0] row_data;

    if (ROWS > 1) begin : g_rows
      assign write_macro_addr = pending_addr[MACRO_ADDR_W-1:0];
      assign read_macro_addr  = rd_addr[MACRO_ADDR_W-1:0];
      assign write_row        = pending_addr[ADDR_W-1:MACRO_ADDR_W];
      assign read_row         = rd_addr[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_one_row
      always_comb begin
        write_macro_addr             = '0;
        read_macro_addr              = '0;
        write_macro_addr[ADDR_W-1:0] = pending_addr;
        read_macro_addr[ADDR_W-1:0]  = rd_addr;
      end
      assign write_row = '0;
      assign read_row  = '0;
    end

    always_comb begin
      padded_data            = '0;
      padded_data[WIDTH-1:0] = pending_data;
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        rbd_sram_2p_cell #(
            .DEPTH(MACRO_DEPTH),
            .WIDTH(MACRO_WIDTH)
        ) tile (
            .clk    (clk),
            .rst_n  (rst_n),
            .wr_en  (pending_write && write_row == ROW_W'(unsigned'(r))),
            .wr_addr(write_macro_addr),
            .wr_data(padded_data[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_en  (rd_en && read_row == ROW_W'(unsigned'(r))),
            .rd_addr(read_macro_addr),
            .rd_data(row_data[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    always_ff @(posedge clk) begin
      if (rd_en) last_read_row <= read_row;
    end

    if (READ_LATENCY > 1) begin : g_macro_register

      // Each macro's read data is taken into a register placed beside it,
      // with nothing between, and the row and the write buffer are selected
      // in the next clock. The macros hold their read data between reads, so
      // the registers need no enable.
      logic [ROWS-1:0][PADDED_W-1:0] row_held;
      logic [   ROW_W-1:0]           held_row;
      logic                          held_bypass;
      logic [   WIDTH-1:0]           held_bypass_data;

      always_ff @(posedge clk) begin
        row_held         <= row_data;
        held_row         <= last_read_row;
        held_bypass      <= bypass;
        held_bypass_data <= bypass_data;
      end

      assign rd_data = held_bypass ? held_bypass_data : row_held[held_row][WIDTH-1:0];

    end else begin : g_macro_direct
      assign rd_data = bypass ? bypass_data : row_data[last_read_row][WIDTH-1:0];
    end

  end else begin : g_flops

    // ========================================================================
    // Behavioural array
    // ========================================================================

    // A read of the word being written returns the old data. Above the flop
    // limit the read data passes one more register, as it does beside a
    // macro, so that both builds have the same latency.
    logic [WIDTH-1:0] memory[DEPTH];
    logic [WIDTH-1:0] array_data;

    always_ff @(posedge clk) begin
      if (wr_en) memory[wr_addr] <= wr_data;
      if (rd_en) array_data <= memory[rd_addr];
    end

    if (READ_LATENCY > 1) begin : g_flop_register
      always_ff @(posedge clk) begin
        rd_data <= array_data;
      end
    end else begin : g_flop_direct
      assign rd_data = array_data;
    end

  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  localparam int unsigned DEPTH_LIMIT = unsigned'(DEPTH);

  // rst_n has no default, because Verilator 5.052 lets a port default
  // override the initial value of the signal connected to it
  assert property (@(posedge clk) disable iff (!rst_n) wr_en |-> 32'(wr_addr) < DEPTH_LIMIT);
  assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> 32'(rd_addr) < DEPTH_LIMIT);
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({wr_en, rd_en}));
  assert property (@(posedge clk) disable iff (!rst_n) wr_en |-> !$isunknown(wr_addr));
  assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> !$isunknown(rd_addr));
`endif

endmodule
