// ============================================================================
// rbd_phase_tracker_test.sv : slip test windows, margins and decisions
// ============================================================================

module rbd_phase_tracker_test
  import rbd_pkg::*;
  import rbd_phase_tracker_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    // Rotated window of a job
    input  logic                   window_valid,
    input  slot_t                  window_slot,
    input  desc_t                  slot_desc   [SLOTS],
    input  sum_t                   bank_x      [BANKS][WINDOW],
    input  sum_t                   bank_y      [BANKS][WINDOW],
    input  turn_t                  test_drift  [BANKS][ TESTS],
    // Window angles through the vector
    output logic                   vector_valid,
    output sum_t                   vector_x,
    output sum_t                   vector_y,
    output slot_t                  vector_slot,
    output logic       [      2:0] vector_index,
    input  logic                   angle_valid,
    input  slot_t                  angle_slot,
    input  logic       [      2:0] angle_index,
    input  turn_t                  angle,
    // Decision
    output logic                   decide,
    output slot_t                  decide_slot,
    output logic       [TESTS-1:0] found_now
);

  // ==========================================================================
  // Test windows
  // ==========================================================================

  logic  t1_valid;
  slot_t t1_slot;
  desc_t t1_desc;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) t1_valid <= 1'b0;
    else t1_valid <= window_valid;
  end

  always_ff @(posedge clk) t1_slot <= window_slot;

  assign t1_desc = slot_desc[t1_slot];

  // Left and right block counts of boundary first + 1 + q
  logic [TESTS-1:0]      t1_test;
  logic [TESTS-1:0][2:0] t1_left;
  logic [TESTS-1:0][2:0] t1_right;
  logic [      4:0]      t1_count;

  always_comb begin
    for (int q = 0; q < TESTS; q++) begin
      block_t boundary;
      block_t since;
      boundary    = t1_desc.first + block_t'(q + 1);
      since       = boundary - t1_desc.last_slip;
      t1_test[q]  = boundary <= t1_desc.newest;
      t1_left[q]  = since >= block_t'(LOOKAHEAD) ? 3'(LOOKAHEAD) : 3'(since);
      t1_right[q] = 3'(t1_desc.newest - boundary + 1'b1);
    end
    t1_count = 5'(t1_desc.products) + 5'(unsigned'($countones(t1_test))) - 5'd1;
  end

  // The bank holds running sums of the rotated window, so each window is the
  // difference of two of them. Windows L0 R0 L1 R1 and so on.
  typedef logic [3:0] edge_t;

  edge_t                         window_low  [2*TESTS];
  edge_t                         window_high [2*TESTS];
  logic  [      3:0]             window_blocks[BANKS] [TESTS];
  logic  [TESTS-1:0]             tested       [BANKS];

  always_ff @(posedge clk) begin
    if (t1_valid) begin
      tested[t1_slot[BANK_W-1:0]] <= t1_test;
      for (int q = 0; q < TESTS; q++) begin
        int centre;
        int right_end;
        centre                    = q + LOOKAHEAD + 1;
        right_end                 = centre + int'(t1_right[q]);
        window_low[2*q]           <= edge_t'(centre - int'(t1_left[q]));
        window_high[2*q]          <= edge_t'(centre);
        window_low[2*q+1]         <= edge_t'(centre);
        window_high[2*q+1]        <= edge_t'(right_end > WINDOW ? WINDOW : right_end);
        window_blocks[t1_slot[BANK_W-1:0]][q] <= 4'(t1_left[q]) + 4'(t1_right[q]);
      end
    end
  end

  function automatic sum_t running(input sum_t bank[WINDOW], input edge_t index);
    return index == '0 ? sum_t'(0) : bank[index-1'b1];
  endfunction

  // ==========================================================================
  // Margins, one test a clock
  // ==========================================================================

  // The squared margin saturates at 28 bits, which every switched-on test is
  // below because LIMIT squared is
  localparam int LIMIT_SQUARE_W = 32;

  logic                                            m_run;
  logic  [               1:0]                      m_index;
  slot_t                                           m_slot;
  logic  [         TESTS-1:0]                      m_test;
  logic  [         TESTS-1:0][                2:0] m_left;
  logic  [         TESTS-1:0][                2:0] m_right;
  logic  [               3:0]                      m_count;
  logic  [       SIGMA_W-1:0]                      m_sigma;
  logic  [LIMIT_SQUARE_W-1:0]                      m_limit_square;
  logic  [         TESTS-1:0][MARGIN_SQUARE_W-1:0] margin_square   [BANKS];
  logic  [         TESTS-1:0]                      test_on         [BANKS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_run   <= 1'b0;
      m_index <= '0;
    end else if (t1_valid) begin
      m_run   <= 1'b1;
      m_index <= '0;
    end else if (m_run) begin
      m_run   <= m_index != 2'(unsigned'(TESTS - 1));
      m_index <= m_index + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (t1_valid) begin
      logic [15:0] limit;
      case (t1_desc.modulation)
        MOD_QPSK:   limit = LIMIT_QPSK;
        MOD_8PSK:   limit = LIMIT_8PSK;
        MOD_16APSK: limit = LIMIT_16APSK;
        default:    limit = LIMIT_16APSK;
      endcase
      m_slot         <= t1_slot;
      m_test         <= t1_test;
      m_left         <= t1_left;
      m_right        <= t1_right;
      m_count        <= t1_count > 5'd15 ? 4'hF : 4'(t1_count);
      m_sigma        <= SIGMA[t1_desc.esn0_class];
      m_limit_square <= LIMIT_SQUARE_W'(limit) * LIMIT_SQUARE_W'(limit);
    end
  end

  // Window shape and phase noise of test m_index
  logic                     a_valid;
  logic [          1:0]     a_index;
  logic                     a_test;
  logic [  SHAPE_W-1:0]     a_shape;
  logic [  NOISE_W-1:0]     a_noise;
  logic                     b_valid;
  logic [          1:0]     b_index;
  logic                     b_test;
  logic [         15:0]     b_margin;
  logic [  NOISE_W-1:0]     b_noise;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_valid <= 1'b0;
      b_valid <= 1'b0;
    end else begin
      a_valid <= m_run;
      b_valid <= a_valid;
    end
  end

  always_ff @(posedge clk) begin
    logic [1:0] left;
    logic [1:0] right;
    logic [3:0] pair;
    logic [SIGMA_W+SHAPE_W-1:0] product;
    logic [SIGMA_W+SHAPE_W-1:0] rounded;
    left    = 2'(m_left[m_index] - 1'b1);
    right   = 2'(m_right[m_index] - 1'b1);
    pair    = PAIR_OF[left][right];
    a_index <= m_index;
    a_test  <= m_test[m_index];
    a_shape <= m_test[m_index] ? SHAPE_PAIR[pair][m_count] : '0;
    a_noise <= m_test[m_index] ? NOISE_PAIR[pair][m_count] : '0;
    product = (SIGMA_W + SHAPE_W)'(m_sigma) * (SIGMA_W + SHAPE_W)'(a_shape);
    rounded = (product + (SIGMA_W + SHAPE_W)'(unsigned'(2048))) >> 12;
    b_index  <= a_index;
    b_test   <= a_test;
    b_margin <= rounded > 65535 ? 16'hFFFF : 16'(rounded);
    b_noise  <= a_noise;
  end

  always_ff @(posedge clk) begin
    if (b_valid) begin
      logic [LIMIT_SQUARE_W:0] square;
      square = (LIMIT_SQUARE_W + 1)'(b_margin) * (LIMIT_SQUARE_W + 1)'(b_margin) +
          (LIMIT_SQUARE_W + 1)'(b_noise);
      margin_square[m_slot[BANK_W-1:0]][b_index] <= square > (LIMIT_SQUARE_W + 1)'({MARGIN_SQUARE_W{1'b1}}) ?
          '1 : MARGIN_SQUARE_W'(square);
      test_on[m_slot[BANK_W-1:0]][b_index] <= b_test && square <= (LIMIT_SQUARE_W + 1)'(m_limit_square);
    end
  end

  // ==========================================================================
  // Window angles and slip decisions
  // ==========================================================================

  logic        test_issue;
  logic  [2:0] test_index;
  slot_t       test_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      test_issue <= 1'b0;
      test_index <= '0;
    end else if (m_run && m_index == '0) begin
      test_issue <= 1'b1;
      test_index <= '0;
    end else if (test_issue) begin
      test_issue <= test_index != 3'(unsigned'(2 * TESTS - 1));
      test_index <= test_index + 1'b1;
    end
  end

  always_ff @(posedge clk) if (m_run && m_index == '0) test_slot <= m_slot;

  assign vector_valid = test_issue;
  assign vector_x     = running(bank_x[test_slot[BANK_W-1:0]], window_high[test_index]) -
      running(bank_x[test_slot[BANK_W-1:0]], window_low[test_index]);
  assign vector_y     = running(bank_y[test_slot[BANK_W-1:0]], window_high[test_index]) -
      running(bank_y[test_slot[BANK_W-1:0]], window_low[test_index]);
  assign vector_slot  = test_slot;
  assign vector_index = test_index;

  turn_t test_angles [2*TESTS];
  logic  sizing;
  slot_t sizing_slot;

  always_ff @(posedge clk) begin
    if (angle_valid) test_angles[angle_index] <= angle;
    sizing_slot <= angle_slot;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sizing <= 1'b0;
    else sizing <= angle_valid && angle_index == 3'(unsigned'(2 * TESTS - 1));
  end

  // The step is taken back by half the window span times the drift change
  logic [TESTS-1:0][16:0] size_now;
  logic [TESTS-1:0][16:0] size;

  always_comb begin
    turn_t job_drift;
    job_drift = slot_desc[sizing_slot].drift;
    for (int q = 0; q < TESTS; q++) begin
      turn_t change;
      turn_t correction;
      turn_t step;
      change = test_drift[sizing_slot[BANK_W-1:0]][q] - job_drift;
      correction = turn_t'((21'(signed'(change)) *
                            21'(signed'({1'b0, window_blocks[sizing_slot[BANK_W-1:0]][q]}))) >>> 1);
      step = test_angles[2*q+1] - test_angles[2*q] - correction;
      size_now[q] = step[PHASE_W-1] ? unsigned'(-signed'({1'b1, step})) : {1'b0, step};
      if (!tested[sizing_slot[BANK_W-1:0]][q]) size_now[q] = '0;
    end
  end

  // Ranking, and the square of the largest step
  logic               ranking;
  slot_t              rank_slot;
  logic  [       1:0] rank_largest;
  logic  [       1:0] decide_largest;
  logic  [      33:0] decide_square;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ranking <= 1'b0;
      decide  <= 1'b0;
    end else begin
      ranking <= sizing;
      decide  <= ranking;
    end
  end

  always_ff @(posedge clk) begin
    rank_slot <= sizing_slot;
    size      <= size_now;
  end

  // A slip inside a right window also shows, reduced, at the boundaries
  // before it, so only the largest step of a job can be a slip
  always_comb begin
    rank_largest = '0;
    for (int q = 1; q < TESTS; q++)
    if (size[q] > size[rank_largest]) rank_largest = 2'(unsigned'(q));
  end

  always_ff @(posedge clk) begin
    decide_slot    <= rank_slot;
    decide_largest <= rank_largest;
    decide_square  <= 34'(size[rank_largest]) * 34'(size[rank_largest]);
  end

  always_comb begin
    for (int q = 0; q < TESTS; q++) begin
      found_now[q] = 2'(unsigned'(q)) == decide_largest && test_on[decide_slot[BANK_W-1:0]][q] &&
          decide_square > 34'(margin_square[decide_slot[BANK_W-1:0]][q]);
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^{t1_desc};

  // ==========================================================================
  // Assertions
  // ==========================================================================

  if (!tables_symmetric()) begin : g_table_error
    $error("rbd_phase_tracker_test: the margin tables are not symmetric");
  end

`ifndef SYNTHESIS
  a_windows_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      t1_valid |-> !test_issue || test_index == 3'(unsigned'(2 * TESTS - 1)));
  a_margins_held :
  assert property (@(posedge clk) disable iff (!rst_n) t1_valid |-> !m_run && !a_valid && !b_valid);
  a_margins_before_decision :
  assert property (@(posedge clk) disable iff (!rst_n) decide |-> !b_valid || m_slot != decide_slot);
`endif

endmodule
