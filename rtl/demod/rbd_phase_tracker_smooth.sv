// ============================================================================
// rbd_phase_tracker_smooth.sv : smoothed block phases of a set-up job
// ============================================================================

module rbd_phase_tracker_smooth
  import rbd_pkg::*;
  import rbd_phase_tracker_pkg::*;
#(
    parameter int CONTEXTS = 64
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic        [        CONTEXTS-1:0] live,
    input  rbd_tag_t                           ctx_tag      [CONTEXTS],
    // Decided job
    input  logic                               decide,
    input  slot_t                              decide_slot,
    input  logic        [           TESTS-1:0] found_now,
    input  desc_t                              slot_desc    [   SLOTS],
    input  sum_t                               bank_x       [   BANKS][WINDOW],
    input  sum_t                               bank_y       [   BANKS][WINDOW],
    input  product_t                           product_x    [   BANKS][ TESTS],
    input  product_t                           product_y    [   BANKS][ TESTS],
    input  drift_sum_t                         slot_total_x [   BANKS],
    input  drift_sum_t                         slot_total_y [   BANKS],
    input  turn_t                              commit_drift [   BANKS],
    output logic                               bank_free_valid,
    output logic        [          BANK_W-1:0] bank_free,
    output logic                               done_valid,
    output slot_t                              done_slot,
    // Final product, drift and slips to the state word
    output logic                               end_valid,
    output measure_item_t                      end_item,
    // Smoothing drift through the shared vector
    output logic                               drift_valid,
    input  logic                               drift_ready,
    output drift_sum_t                         drift_x,
    output drift_sum_t                         drift_y,
    output slot_t                              drift_slot,
    input  logic                               drift_out_valid,
    input  slot_t                              drift_out_slot,
    input  turn_t                              drift_out_angle,
    // Window angles through the shared vector, after the tests
    output logic                               vector_valid,
    input  logic                               vector_ready,
    output sum_t                               vector_x,
    output sum_t                               vector_y,
    output slot_t                              vector_slot,
    output logic        [                 2:0] vector_index,
    input  logic                               angle_valid,
    input  slot_t                              angle_slot,
    input  logic        [                 2:0] angle_index,
    input  turn_t                              angle,
    // Smoothed phase of each block, in block order per context
    output logic                               seg_valid,
    output rbd_tag_t                           seg_tag,
    output block_t                             seg_block,
    output turn_t                              seg_phase,
    output logic                               seg_slip,
    output logic        [              SLIP_W-1:0] seg_slips
);


  // ==========================================================================
  // Smoothing windows and commit
  // ==========================================================================

  logic                   s0_valid;
  slot_t                  s0_slot;
  logic       [TESTS-1:0] s0_found;
  desc_t                  s0_desc;
  drift_sum_t             s0_total_x;
  drift_sum_t             s0_total_y;
  product_t               s0_product_x[TESTS];
  product_t               s0_product_y[TESTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) s0_valid <= 1'b0;
    else s0_valid <= decide;
  end

  always_ff @(posedge clk) begin
    s0_slot <= decide_slot;
    s0_found <= found_now;
    s0_total_x <= slot_total_x[decide_slot[BANK_W-1:0]];
    s0_total_y <= slot_total_y[decide_slot[BANK_W-1:0]];
    for (int q = 0; q < TESTS; q++) begin
      s0_product_x[q] <= product_x[decide_slot[BANK_W-1:0]][q];
      s0_product_y[q] <= product_y[decide_slot[BANK_W-1:0]][q];
    end
  end

  assign s0_desc = slot_desc[s0_slot];

  logic [  TESTS-1:0]             s0_declared;
  logic [  TESTS-1:0]             s0_tested;
  logic [SMOOTHS-1:0]             s0_smooth;
  logic [SMOOTHS-1:0][       3:0] s0_low;
  logic [SMOOTHS-1:0][       3:0] s0_high;
  logic [SMOOTHS-1:0]             s0_slip;
  logic [SMOOTHS-1:0][       3:0] s0_lean;

  always_comb begin
    for (int q = 0; q < TESTS; q++) begin
      s0_tested[q]   = s0_desc.first + block_t'(q + 1) <= s0_desc.newest;
      s0_declared[q] = s0_found[q] && (s0_desc.last || q == 0);
    end
    for (int p = 0; p < SMOOTHS; p++) begin
      block_t block;
      block_t cut;
      block_t since;
      int     left;
      int     right;
      logic   open;
      block        = s0_desc.first + block_t'(p);
      s0_smooth[p] = p == 0 || (s0_desc.last && block <= s0_desc.newest);
      cut          = s0_desc.last_slip;
      for (int q = 0; q < TESTS; q++) begin
        if (q < p && s0_declared[q]) cut = s0_desc.first + block_t'(q + 1);
      end
      since = block - cut;
      left  = since >= block_t'(LOOKAHEAD) ? LOOKAHEAD : int'(since);
      right = 0;
      open  = 1'b1;
      for (int q = 0; q < TESTS; q++) begin
        if (q >= p) begin
          if (open && s0_tested[q] && !s0_found[q]) right = right + 1;
          else open = 1'b0;
        end
      end
      s0_low[p]  = 4'(unsigned'(p + LOOKAHEAD - left));
      s0_high[p] = p + LOOKAHEAD + 1 + right > WINDOW ? 4'(WINDOW) :
          4'(unsigned'(p + LOOKAHEAD + 1 + right));
      s0_lean[p] = 4'(unsigned'(left - right));
      if (p == 0) s0_slip[p] = s0_desc.last_slip == s0_desc.first && s0_desc.first != '0;
      else s0_slip[p] = s0_declared[p-1];
    end
  end

  // The first product joins the drift sum unless a slip is declared across
  // it, and the drift after it was formed with the tests
  logic [2:0] s0_found_count;

  assign s0_found_count = 3'(unsigned'($countones(s0_declared)));
  assign end_valid = s0_valid && live[s0_desc.ctx] && ctx_tag[s0_desc.ctx] == s0_desc.tag;

  always_comb begin
    end_item            = '0;
    end_item.kind       = MEASURE_JOB_END;
    end_item.tag        = s0_desc.tag;
    end_item.x          = DRIFT_W'(s0_product_x[0]);
    end_item.y          = s0_product_y[0];
    end_item.angle      = commit_drift[s0_slot[BANK_W-1:0]];
    end_item.block      = s0_desc.first;
    end_item.found      = s0_found_count;
    end_item.last       = s0_desc.last;
    end_item.add        = !s0_declared[0];
    end_item.first_slip = !s0_desc.last && s0_declared[0];
  end

  // Drift of the smoothing, without the products across slips found here.
  // The job's total holds all four products, and at most one test finds a
  // slip, so its product is taken back out.
  drift_sum_t sd_x;
  drift_sum_t sd_y;
  logic       sd_valid;
  slot_t      sd_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sd_valid <= 1'b0;
    else sd_valid <= s0_valid;
  end

  always_ff @(posedge clk) begin
    product_t removed_x;
    product_t removed_y;
    removed_x = product_t'(0);
    removed_y = product_t'(0);
    for (int q = 0; q < TESTS; q++) begin
      removed_x = removed_x | (s0_found[q] ? s0_product_x[q] : product_t'(0));
      removed_y = removed_y | (s0_found[q] ? s0_product_y[q] : product_t'(0));
    end
    if (s0_valid) begin
      sd_x    <= s0_total_x - DRIFT_W'(removed_x);
      sd_y    <= s0_total_y - DRIFT_W'(removed_y);
      sd_slot <= s0_slot;
    end
  end

  // The request waits while the tests hold the shared vector
  logic sd_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sd_pending <= 1'b0;
    else sd_pending <= drift_valid && !drift_ready;
  end

  assign drift_valid = sd_valid || sd_pending;
  assign drift_x     = sd_x;
  assign drift_y     = sd_y;
  assign drift_slot  = sd_slot;

  logic  sd_out_valid;
  turn_t sd_angle;

  assign sd_out_valid = drift_out_valid;
  assign sd_angle     = drift_out_angle;

  // ==========================================================================
  // Smoothing sums and angles
  // ==========================================================================

  // The bank holds running sums of the rotated window, so each smoothing
  // window is the difference of two of them
  logic  [SMOOTHS-1:0]             smooth_wanted[SLOTS];
  logic  [SMOOTHS-1:0]             smooth_slip  [SLOTS];
  logic  [SMOOTHS-1:0][       3:0] smooth_lean  [SLOTS];
  logic  [ SLIP_W-1:0]             smooth_slips [SLOTS];
  logic  [SMOOTHS-1:0][       3:0] issue_low;
  logic  [SMOOTHS-1:0][       3:0] issue_high;
  logic                            smooth_issue;
  logic  [         2:0]            smooth_index;
  slot_t                           smooth_slot;

  always_ff @(posedge clk) begin
    if (s0_valid) begin
      smooth_wanted[s0_slot] <= s0_smooth;
      smooth_slip[s0_slot]   <= s0_slip;
      smooth_lean[s0_slot]   <= s0_lean;
      smooth_slips[s0_slot]  <= s0_desc.slips + SLIP_W'(s0_found_count);
      issue_low              <= s0_low;
      issue_high             <= s0_high;
      smooth_slot            <= s0_slot;
    end
  end

  // The windows wait while the tests hold the shared vector
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      smooth_issue <= 1'b0;
      smooth_index <= '0;
    end else if (s0_valid) begin
      smooth_issue <= 1'b1;
      smooth_index <= '0;
    end else if (smooth_issue && vector_ready) begin
      smooth_issue <= smooth_index != 3'(unsigned'(SMOOTHS - 1));
      smooth_index <= smooth_index + 1'b1;
    end
  end

  function automatic sum_t running(input sum_t bank[WINDOW], input logic [3:0] index);
    return index == '0 ? sum_t'(0) : bank[index-1'b1];
  endfunction

  assign vector_valid    = smooth_issue;
  assign bank_free_valid = smooth_issue && vector_ready &&
      smooth_index == 3'(unsigned'(SMOOTHS - 1));
  assign bank_free       = smooth_slot[BANK_W-1:0];
  assign vector_x     = running(bank_x[smooth_slot[BANK_W-1:0]], issue_high[smooth_index]) -
      running(bank_x[smooth_slot[BANK_W-1:0]], issue_low[smooth_index]);
  assign vector_y     = running(bank_y[smooth_slot[BANK_W-1:0]], issue_high[smooth_index]) -
      running(bank_y[smooth_slot[BANK_W-1:0]], issue_low[smooth_index]);
  assign vector_slot  = smooth_slot;
  assign vector_index = smooth_index;

  // Angles of the two jobs last smoothed, each complete once its fifth
  // window is back
  turn_t       smooth_angles[2][SMOOTHS];
  logic  [1:0] smooth_done;

  always_ff @(posedge clk) begin
    if (angle_valid) smooth_angles[angle_slot[0]][angle_index] <= angle;
  end

  // ==========================================================================
  // Smoothed phases, once the smoothing drift is known
  // ==========================================================================

  // The phases go out once the smoothing drift and all five window angles
  // of the job are known
  logic        out_wait;
  logic        out_run;
  logic  [2:0] out_index;
  slot_t       out_slot;
  turn_t       out_drift;
  logic        out_start;

  assign out_start = out_wait && smooth_done[out_slot[0]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_wait    <= 1'b0;
      out_run     <= 1'b0;
      out_index   <= '0;
      smooth_done <= '0;
    end else begin
      if (angle_valid && angle_index == 3'(unsigned'(SMOOTHS - 1)))
        smooth_done[angle_slot[0]] <= 1'b1;
      if (sd_out_valid) out_wait <= 1'b1;
      else if (out_start) out_wait <= 1'b0;
      if (out_start) begin
        out_run   <= 1'b1;
        out_index <= '0;
        smooth_done[out_slot[0]] <= 1'b0;
      end else if (out_run) begin
        out_run   <= out_index != 3'(unsigned'(SMOOTHS - 1));
        out_index <= out_index + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sd_out_valid) begin
      out_slot  <= drift_out_slot;
      out_drift <= sd_angle;
    end
  end

  desc_t out_desc;
  assign out_desc = slot_desc[out_slot];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) seg_valid <= 1'b0;
    else
      seg_valid <= out_run && smooth_wanted[out_slot][out_index] && live[out_desc.ctx] &&
        ctx_tag[out_desc.ctx] == out_desc.tag;
  end

  always_ff @(posedge clk) begin
    turn_t change;
    turn_t correction;
    change = out_drift - out_desc.drift;
    correction = turn_t'((21'(signed'(change)) *
                          21'(signed'(smooth_lean[out_slot][out_index]))) >>> 1);
    seg_tag <= out_desc.tag;
    seg_block <= out_desc.first + block_t'(out_index);
    seg_phase  <= smooth_angles[out_slot[0]][out_index] +
        turn_t'(unsigned'(32'(out_desc.drift) * 32'(out_index))) + correction;
    seg_slip <= smooth_slip[out_slot][out_index];
    seg_slips <= smooth_slips[out_slot];
  end

  assign done_valid = s0_valid;
  assign done_slot  = s0_slot;

  logic unused_inputs;
  assign unused_inputs = ^{out_desc, s0_desc, angle_slot};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_smooth_windows_held :
  assert property (@(posedge clk) disable iff (!rst_n) s0_valid |-> !smooth_issue);
  a_one_output_wait :
  assert property (@(posedge clk) disable iff (!rst_n) sd_out_valid |-> !out_wait && !out_run);
  a_smooth_angles_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      angle_valid && angle_index == '0 |-> !smooth_done[angle_slot[0]]);
  a_drift_taken :
  assert property (@(posedge clk) disable iff (!rst_n) sd_valid |-> !sd_pending);
  a_one_slip_a_job :
  assert property (@(posedge clk) disable iff (!rst_n) s0_valid |-> $countones(s0_found) <= 1);
`endif

endmodule
