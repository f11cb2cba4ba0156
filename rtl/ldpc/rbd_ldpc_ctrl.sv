// ============================================================================
// rbd_ldpc_ctrl.sv : layer schedule and early stop for one job
// ============================================================================

module rbd_ldpc_ctrl
  import rbd_pkg::*;
  import rbd_ldpc_pkg::*;
  import rbd_ldpc_table::*;
#(
    parameter rbd_cfg_t CFG = RBD_CFG_DEFAULT
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    // job start and cancel
    input  logic                                 start,
    input  logic             [   ZC_INDEX_W-1:0] start_zc_index,
    input  logic             [         ZC_W-1:0] start_zc,
    input  logic             [       ROWS_W-1:0] start_rows,
    input  logic             [       ITER_W-1:0] start_iter_cap,
    input  logic             [NORM_FACTOR_W-1:0] start_norm_factor,
    input  logic                                 cancel,
    // gang results
    input  logic                                 layer_valid,
    input  logic                                 layer_parity_fail,
    input  logic                                 layer_change,
    input  logic                                 decode_error,
    // control to the gang
    output rbd_ldpc_bundle_t                     bundle,
    output logic                                 busy,
    // end of job
    output logic                                 done,
    output logic                                 done_error,
    output logic                                 done_converged,
    output logic             [       ITER_W-1:0] done_iterations
);

  localparam int HANDOFF_DELAY = 4;
  localparam int TABLE_SLOTS = 3;
  localparam int TABLE_SLOT_W = $clog2(TABLE_SLOTS);
  localparam int RELEASE_LEAD = 5;
  localparam logic [ITER_W-1:0] FIRST_ITERATION = ITER_W'(unsigned'(1));
  localparam logic [ROWS_W-1:0] MIN_ROWS = ROWS_W'(unsigned'(4));
  localparam logic [ROWS_W-1:0] MAX_ROWS = ROWS_W'(unsigned'(BG_ROWS));

  function automatic logic [TABLE_SLOT_W-1:0] next_slot(input logic [TABLE_SLOT_W-1:0] slot);
    return (slot == TABLE_SLOT_W'(unsigned'(TABLE_SLOTS - 1))) ? '0 : slot + 1'b1;
  endfunction

  logic [   ZC_INDEX_W-1:0] zc_index;
  logic [         ZC_W-1:0] zc;
  logic [       ROWS_W-1:0] rows;
  logic [       ITER_W-1:0] iter_cap;
  logic [NORM_FACTOR_W-1:0] norm_factor;
  logic                     running;
  logic                     flush;

  // ==========================================================================
  // Read side
  // ==========================================================================

  logic                     reading;
  logic [       ITER_W-1:0] read_iteration;
  logic [        ROW_W-1:0] read_row;
  logic [   POSITION_W-1:0] read_position;
  logic                     read_bank;
  logic [   BG_COLUMNS-1:0] pending;
  logic [        BANKS-1:0] bank_busy;
  logic [        BANKS-1:0] bank_ready;
  logic [ TABLE_SLOT_W-1:0] read_slot;

  logic [TABLE_ENTRY_W-1:0] read_entry;
  logic [     COLUMN_W-1:0] read_column;
  logic [      SHIFT_W-1:0] read_shift;
  logic [   POSITION_W-1:0] read_degree;
  logic                     read_last;
  logic                     column_free;
  logic                     issue;
  logic                     write_issue;
  logic [     COLUMN_W-1:0] write_column;

  assign read_column = ENTRY_COLUMN[read_entry];
  assign read_shift = ENTRY_SHIFT[zc_index][read_entry];
  assign read_degree = ROW_DEGREE[read_row];
  assign read_last = read_position == read_degree - 1'b1;

  // A read waits while an earlier layer still has a write pending on its
  // column, so every layer sees the updates of the layers before it. It may
  // go in the clock of that write step, which the group forwards.
  assign column_free = !pending[read_column] || (write_issue && write_column == read_column);
  assign issue = reading && column_free && (read_position != '0 || !bank_busy[read_bank]);

  // Column and shift of every read, kept for the write steps of that layer.
  // A bank is read again before its last writes, so three layers are kept.
  logic [TABLE_SLOTS-1:0][DEGREE_MAX-1:0][COLUMN_W-1:0] layer_column;
  logic [TABLE_SLOTS-1:0][DEGREE_MAX-1:0][ SHIFT_W-1:0] layer_shift;

  always_ff @(posedge clk) begin
    if (issue) begin
      layer_column[read_slot][read_position] <= read_column;
      layer_shift[read_slot][read_position]  <= read_shift;
    end
  end

  // The write side starts four clocks after the last read of a layer is
  // issued, in the clock the group registers that layer's minimum, and the
  // group bypasses the minimum and the last q value into the write side
  logic [HANDOFF_DELAY-1:0] handoff_valid;
  logic [HANDOFF_DELAY-1:0] handoff_bank;

  // ==========================================================================
  // Write side
  // ==========================================================================

  logic                     write_bank;
  logic [ TABLE_SLOT_W-1:0] write_slot;
  logic [        ROW_W-1:0] write_row;
  logic [       ITER_W-1:0] write_iteration;
  logic [   POSITION_W-1:0] write_step;
  logic                     deciding;
  logic                     iteration_bad;

  logic [TABLE_ENTRY_W-1:0] write_entry;
  logic [   POSITION_W-1:0] write_position;
  logic [   POSITION_W-1:0] write_degree;
  logic [      SHIFT_W-1:0] forward_shift;
  logic [      SHIFT_W-1:0] reverse_shift;
  logic                     write_last;
  logic                     write_release;

  assign write_position = ENTRY_WRITE_POSITION[write_entry];
  assign write_column   = layer_column[write_slot][write_position];
  assign write_degree   = ROW_DEGREE[write_row];
  assign write_last     = write_step == write_degree - 1'b1;
  assign forward_shift  = layer_shift[write_slot][write_position];
  assign reverse_shift  = (forward_shift == '0) ? '0 : zc - forward_shift;

  // The first layer of the next iteration is not written until the early
  // stop decision, because a finished job must keep its last hard decisions
  assign write_issue    = running && bank_ready[write_bank] && !deciding;

  // The next layer on a bank may start reading five clocks before this
  // layer's last write, because its first q value lands in the bank five
  // clocks after its read and this layer reads the bank no later than that
  assign write_release  = (write_degree > POSITION_W'(unsigned'(RELEASE_LEAD))) ?
      write_step == write_degree - POSITION_W'(unsigned'(RELEASE_LEAD + 1)) : write_step == '0;

  // ==========================================================================
  // Bundle
  // ==========================================================================

  always_comb begin
    bundle                = '0;
    bundle.read.valid     = issue;
    bundle.read.column    = read_column;
    bundle.read.position  = read_position;
    bundle.read.row       = read_row;
    bundle.read.shift     = read_shift;
    bundle.read.bank      = read_bank;
    bundle.read.first     = read_position == '0;
    bundle.read.last      = read_last;
    bundle.read.fresh     = read_iteration == FIRST_ITERATION;
    bundle.write.valid    = write_issue;
    bundle.write.column   = write_column;
    bundle.write.position = write_position;
    bundle.write.row      = write_row;
    bundle.write.shift    = reverse_shift;
    bundle.write.degree   = write_degree;
    bundle.write.bank     = write_bank;
    bundle.write.first    = write_step == '0;
    bundle.write.last     = write_last;
    bundle.flush          = flush;
    bundle.norm_factor    = norm_factor;
  end

  // ==========================================================================
  // Schedule
  // ==========================================================================

  logic decision_now;
  logic converged_now;
  logic finish_now;

  assign decision_now  = running && deciding && layer_valid;
  assign converged_now = !(iteration_bad || layer_parity_fail || layer_change);
  assign finish_now    = decision_now && (converged_now || write_iteration == iter_cap);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running         <= 1'b0;
      flush           <= 1'b0;
      reading         <= 1'b0;
      read_iteration  <= '0;
      read_row        <= '0;
      read_position   <= '0;
      read_entry      <= '0;
      read_bank       <= 1'b0;
      read_slot       <= '0;
      pending         <= '0;
      bank_busy       <= '0;
      bank_ready      <= '0;
      handoff_valid   <= '0;
      handoff_bank    <= '0;
      write_bank      <= 1'b0;
      write_slot      <= '0;
      write_row       <= '0;
      write_iteration <= '0;
      write_step      <= '0;
      write_entry     <= '0;
      deciding        <= 1'b0;
      iteration_bad   <= 1'b0;
      zc_index        <= '0;
      zc              <= '0;
      rows            <= '0;
      iter_cap        <= '0;
      norm_factor     <= '0;
      done            <= 1'b0;
      done_error      <= 1'b0;
      done_converged  <= 1'b0;
      done_iterations <= '0;
    end else begin
      done       <= 1'b0;
      done_error <= 1'b0;
      flush      <= 1'b0;

      // Read issue
      if (issue) begin
        read_entry <= read_entry + 1'b1;
        if (read_position == '0) bank_busy[read_bank] <= 1'b1;
        if (read_last) begin
          read_position <= '0;
          read_bank     <= !read_bank;
          read_slot     <= next_slot(read_slot);
          if (read_row == rows - 1'b1) begin
            read_row       <= '0;
            read_entry     <= '0;
            read_iteration <= read_iteration + 1'b1;
            if (read_iteration == iter_cap) reading <= 1'b0;
          end else begin
            read_row <= read_row + 1'b1;
          end
        end else begin
          read_position <= read_position + 1'b1;
        end
      end

      // Layer results ready for the write side
      handoff_valid <= {handoff_valid[HANDOFF_DELAY-2:0], issue && read_last};
      handoff_bank  <= {handoff_bank[HANDOFF_DELAY-2:0], read_bank};
      if (handoff_valid[HANDOFF_DELAY-1]) bank_ready[handoff_bank[HANDOFF_DELAY-1]] <= 1'b1;

      // Write issue. A read of the column in this clock sets it pending again.
      if (write_issue) begin
        pending[write_column] <= 1'b0;
        write_entry           <= write_entry + 1'b1;
        if (write_release) bank_busy[write_bank] <= 1'b0;
        if (write_last) begin
          write_step             <= '0;
          write_bank             <= !write_bank;
          write_slot             <= next_slot(write_slot);
          bank_ready[write_bank] <= 1'b0;
          if (write_row == rows - 1'b1) begin
            write_row <= '0;
            write_entry <= '0;
            deciding    <= 1'b1;
          end else begin
            write_row <= write_row + 1'b1;
          end
        end else begin
          write_step <= write_step + 1'b1;
        end
      end

      if (issue) pending[read_column] <= 1'b1;

      // Early stop after the last layer of every iteration
      if (running && layer_valid) begin
        iteration_bad <= iteration_bad || layer_parity_fail || layer_change;
      end
      if (decision_now) begin
        deciding        <= 1'b0;
        iteration_bad   <= 1'b0;
        write_iteration <= write_iteration + 1'b1;
      end

      // End of job
      if (running && (finish_now || decode_error || cancel)) begin
        running         <= 1'b0;
        reading         <= 1'b0;
        flush           <= 1'b1;
        done            <= !cancel;
        done_error      <= decode_error && !cancel;
        done_converged  <= converged_now && !decode_error;
        done_iterations <= write_iteration;
      end

      if (flush) begin
        pending       <= '0;
        bank_busy     <= '0;
        bank_ready    <= '0;
        handoff_valid <= '0;
        deciding      <= 1'b0;
        iteration_bad <= 1'b0;
      end

      // Job start
      if (start) begin
        running         <= 1'b1;
        reading         <= 1'b1;
        read_iteration  <= FIRST_ITERATION;
        read_row        <= '0;
        read_position   <= '0;
        read_entry      <= '0;
        read_bank       <= 1'b0;
        read_slot       <= '0;
        write_bank      <= 1'b0;
        write_slot      <= '0;
        write_row       <= '0;
        write_step      <= '0;
        write_entry     <= '0;
        write_iteration <= FIRST_ITERATION;
        zc_index        <= start_zc_index;
        zc              <= start_zc;
        rows            <= start_rows;
        iter_cap        <= start_iter_cap;
        norm_factor     <= start_norm_factor;
      end
    end
  end

  assign busy = running || flush;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy);
  assert property (@(posedge clk) disable iff (!rst_n) start |-> start_iter_cap != '0);
  assert property (@(posedge clk) disable iff (!rst_n)
      start |-> start_rows >= MIN_ROWS && start_rows <= MAX_ROWS);
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> read_row < rows);
  assert property (@(posedge clk) disable iff (!rst_n)
      running |-> read_entry == ROW_BASE[read_row] + TABLE_ENTRY_W'(read_position));
  assert property (@(posedge clk) disable iff (!rst_n)
      running |-> write_entry == ROW_BASE[write_row] + TABLE_ENTRY_W'(write_step));
  assert property (@(posedge clk) disable iff (!rst_n)
      write_issue |-> !(issue && read_column == bundle.write.column && !pending[read_column]));
  assert property (@(posedge clk) disable iff (!rst_n)
      write_issue && write_last && handoff_valid[HANDOFF_DELAY-1] |->
      handoff_bank[HANDOFF_DELAY-1] != write_bank);
  assert property (@(posedge clk) disable iff (!rst_n)
      issue && read_position == '0 |-> !(write_issue && write_bank == read_bank && write_release));
`endif

endmodule
