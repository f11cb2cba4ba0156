// ============================================================================
// rbd_fifo.sv : synchronous FIFO with registered output
// ============================================================================

module rbd_fifo #(
    parameter type T     = logic,
    parameter int  DEPTH = 4
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       in_valid,
    output logic                       in_ready,
    input  T                           in_data,
    output logic                       out_valid,
    input  logic                       out_ready,
    output T                           out_data,
    output logic [$clog2(DEPTH+1)-1:0] level
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  // The head entry lives in the output register, the rest in the store
  localparam int STORE_DEPTH = (DEPTH > 1) ? DEPTH - 1 : 1;
  localparam int POINTER_W = (STORE_DEPTH > 1) ? $clog2(STORE_DEPTH) : 1;
  localparam int LEVEL_W = $clog2(DEPTH + 1);
  localparam logic [LEVEL_W-1:0] FULL_LEVEL = LEVEL_W'(DEPTH);
  localparam logic [POINTER_W-1:0] LAST_POINTER = POINTER_W'(STORE_DEPTH - 1);

  // ==========================================================================
  // Handshake
  // ==========================================================================

  logic push;
  logic pop;
  logic store_empty;
  logic load_output;

  assign in_ready    = level != FULL_LEVEL;
  assign push        = in_valid && in_ready;
  assign pop         = out_valid && out_ready;
  assign store_empty = level <= LEVEL_W'(out_valid);
  assign load_output = !out_valid || pop;

  // ==========================================================================
  // Store
  // ==========================================================================

  T                     store       [STORE_DEPTH];
  logic [POINTER_W-1:0] read_index;
  logic [POINTER_W-1:0] write_index;
  logic                 store_write;
  logic                 store_read;

  // An entry bypasses the store when the output register takes it at once
  assign store_write = push && !(load_output && store_empty);
  assign store_read  = load_output && !store_empty;

  always_ff @(posedge clk) begin
    if (store_write) store[write_index] <= in_data;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_index  <= '0;
      write_index <= '0;
    end else begin
      if (store_write) write_index <= (write_index == LAST_POINTER) ? '0 : write_index + 1'b1;
      if (store_read) read_index <= (read_index == LAST_POINTER) ? '0 : read_index + 1'b1;
    end
  end

  // ==========================================================================
  // Output register and level
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (store_read) out_data <= store[read_index];
    else if (load_output && push) out_data <= in_data;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      level     <= '0;
    end else begin
      if (load_output) out_valid <= store_read || push;
      level <= level + LEVEL_W'(push) - LEVEL_W'(pop);
    end
  end

  // ==========================================================================
  // Elaboration checks
  // ==========================================================================

  if (DEPTH < 1) begin : g_depth_error
    $error("rbd_fifo: DEPTH must be at least 1");
  end

  if ($bits(T) * DEPTH > 4096) begin : g_size_error
    $error("rbd_fifo: over 4096 bits, use a RAM wrapper");
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) level <= FULL_LEVEL);
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (level != '0));
  assert property (@(posedge clk) disable iff (!rst_n) !(push && level == FULL_LEVEL));
  assert property (@(posedge clk) disable iff (!rst_n) !(pop && level == '0));
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({out_valid, in_ready, level}));
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid);
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> $stable(
      out_data
  ));
`endif

endmodule
