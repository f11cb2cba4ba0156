// ============================================================================
// rbd_est_lag_corr.sv : preamble autocorrelations at lags 4, 16 and 32
// ============================================================================

module rbd_est_lag_corr
  import rbd_pkg::*;
  import rbd_detect_pkg::*;
(
    input  logic     clk,
    input  logic     rst_n,
    input  logic     clear,
    input  sample_t  load_re   [EVEN_SAMPLES],
    input  sample_t  load_im   [EVEN_SAMPLES],
    output logic     issue_last,
    output logic     done,
    output logic     busy,
    output logic     turning,
    output sample_t  even_re   [EVEN_SAMPLES],
    output sample_t  even_im   [EVEN_SAMPLES],
    output est_acc_t lag_re    [        LAGS],
    output est_acc_t lag_im    [        LAGS]
);

  localparam int L = PREAMBLE_SYMBOLS;
  localparam int LANES = 3;
  localparam int TERM_W = 2 * SAMPLE_W + 2;
  localparam int TURN_W = $clog2(EVEN_SAMPLES);

  typedef logic signed [TERM_W-1:0] product_t;
  typedef logic signed [SAMPLE_W:0] pair_t;

  // ==========================================================================
  // Lane schedule
  // ==========================================================================

  // The window turns by one even sample a clock, so that sample k + turn
  // sits at position k. Each lane reads its two samples at fixed positions
  // and forms one product a clock, lag 4 from symbol 4, then the rest of
  // lag 4 and lag 16 from 16, then the rest of lag 16 and lag 32. Lane n
  // covers symbols FIRST_K[n][s] onwards in segment s, and its second
  // segment begins at turn SPLIT[n]. The 140 products take 47 clocks.
  localparam logic [5:0] LAG_SYMBOLS[LAGS] = '{6'd4, 6'd16, 6'd32};
  localparam int FIRST_K[LANES][2] = '{'{4, 4}, '{51, 3}, '{50, 18}};
  localparam int LAG_OF[LANES][2] = '{'{0, 0}, '{0, 1}, '{1, 2}};
  localparam int SPLIT[LANES] = '{47, 13, 14};
  localparam int LAST_TURN[LANES] = '{46, 46, 45};
  localparam logic [TURN_W-1:0] ISSUE_LAST = TURN_W'(46);
  localparam logic [TURN_W-1:0] TURNS_LAST = TURN_W'(EVEN_SAMPLES - 1);

  // Positions of the samples k + 1 and k + 1 - lag at the first symbol k of
  // each segment
  localparam int A_POSITION[LANES][2] = '{'{5, 5}, '{52, 4}, '{51, 19}};
  localparam int B_POSITION[LANES][2] = '{'{1, 1}, '{48, 54}, '{35, 53}};

  // ==========================================================================
  // Turning window
  // ==========================================================================

  logic [TURN_W-1:0] turn;
  logic              issuing;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turning <= 1'b0;
    end else if (clear) begin
      turning <= 1'b1;
    end else if (turning && turn == TURNS_LAST) begin
      turning <= 1'b0;
    end
  end

  // After a full turn the window is back in order for the taps stage
  always_ff @(posedge clk) begin
    if (clear) begin
      turn    <= '0;
      even_re <= load_re;
      even_im <= load_im;
    end else if (turning) begin
      turn <= turn + 1'b1;
      for (int k = 0; k < EVEN_SAMPLES; k++) begin
        even_re[k] <= even_re[(k+1)%EVEN_SAMPLES];
        even_im[k] <= even_im[(k+1)%EVEN_SAMPLES];
      end
    end
  end

  assign issuing    = turning && turn <= ISSUE_LAST;
  assign issue_last = turning && turn == ISSUE_LAST;

  // ==========================================================================
  // Products
  // ==========================================================================

  // With a and b the samples with the unique word removed, a conj(b) is
  // j^(q_b - q_a) times the product of the samples as they are. That
  // product takes three multiplications.
  logic                 f1_valid;
  logic                 f1_last;
  logic     [LANES-1:0] f1_lane;
  logic     [LANES-1:0] f1_second;
  logic     [      1:0] f1_turn   [LANES];
  sample_t              f1_a_re   [LANES];
  sample_t              f1_a_im   [LANES];
  sample_t              f1_b_re   [LANES];
  sample_t              f1_b_im   [LANES];
  logic                 f2_valid;
  logic                 f2_last;
  logic     [LANES-1:0] f2_lane;
  logic     [LANES-1:0] f2_second;
  product_t             f2_re     [LANES];
  product_t             f2_im     [LANES];
  logic                 f3_valid;
  logic                 f3_last;
  est_acc_t             f3_re     [ LAGS];
  est_acc_t             f3_im     [ LAGS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f1_valid <= 1'b0;
      f2_valid <= 1'b0;
      f3_valid <= 1'b0;
      done     <= 1'b0;
    end else begin
      f1_valid <= issuing;
      f2_valid <= f1_valid;
      f3_valid <= f2_valid;
      done     <= f3_valid && f3_last;
    end
  end

  always_ff @(posedge clk) begin
    // Stage 1: pick the samples and the quarter turn
    f1_last <= issue_last;
    for (int n = 0; n < LANES; n++) begin
      logic       second;
      logic [5:0] k;
      logic [5:0] back;
      second = int'(turn) >= SPLIT[n];
      if (second) begin
        k    = 6'(unsigned'(FIRST_K[n][1])) + 6'(turn);
        back = k - LAG_SYMBOLS[LAG_OF[n][1]];
        f1_a_re[n] <= even_re[A_POSITION[n][1]];
        f1_a_im[n] <= even_im[A_POSITION[n][1]];
        f1_b_re[n] <= even_re[B_POSITION[n][1]];
        f1_b_im[n] <= even_im[B_POSITION[n][1]];
      end else begin
        k    = 6'(unsigned'(FIRST_K[n][0])) + 6'(turn);
        back = k - LAG_SYMBOLS[LAG_OF[n][0]];
        f1_a_re[n] <= even_re[A_POSITION[n][0]];
        f1_a_im[n] <= even_im[A_POSITION[n][0]];
        f1_b_re[n] <= even_re[B_POSITION[n][0]];
        f1_b_im[n] <= even_im[B_POSITION[n][0]];
      end
      f1_turn[n]   <= uw_at(back) - uw_at(k);
      f1_lane[n]   <= int'(turn) <= LAST_TURN[n];
      f1_second[n] <= second;
    end

    // Stage 2: a conj(b)
    f2_last   <= f1_last;
    f2_lane   <= f1_lane;
    f2_second <= f1_second;
    for (int n = 0; n < LANES; n++) begin
      product_t common;
      product_t re;
      product_t im;
      common = TERM_W'(f1_b_re[n]) * TERM_W'(pair_t'(f1_a_re[n]) + pair_t'(f1_a_im[n]));
      re = common - TERM_W'(f1_a_im[n]) * TERM_W'(pair_t'(f1_b_re[n]) - pair_t'(f1_b_im[n]));
      im = common - TERM_W'(f1_a_re[n]) * TERM_W'(pair_t'(f1_b_im[n]) + pair_t'(f1_b_re[n]));
      unique case (f1_turn[n])
        2'd0: begin
          f2_re[n] <= re;
          f2_im[n] <= im;
        end
        2'd1: begin
          f2_re[n] <= -im;
          f2_im[n] <= re;
        end
        2'd2: begin
          f2_re[n] <= -re;
          f2_im[n] <= -im;
        end
        2'd3: begin
          f2_re[n] <= im;
          f2_im[n] <= -re;
        end
      endcase
    end

    // Stage 3: lane sums by lag
    f3_last <= f2_last;
    begin
      est_acc_t sum_re[LAGS];
      est_acc_t sum_im[LAGS];
      for (int l = 0; l < LAGS; l++) begin
        sum_re[l] = '0;
        sum_im[l] = '0;
      end
      for (int n = 0; n < LANES; n++) begin
        for (int l = 0; l < LAGS; l++) begin
          if (f2_lane[n] && l == LAG_OF[n][f2_second[n]]) begin
            sum_re[l] = sum_re[l] + est_acc_t'(f2_re[n]);
            sum_im[l] = sum_im[l] + est_acc_t'(f2_im[n]);
          end
        end
      end
      f3_re <= sum_re;
      f3_im <= sum_im;
    end

    // Stage 4: accumulate per lag
    if (clear) begin
      for (int l = 0; l < LAGS; l++) begin
        lag_re[l] <= '0;
        lag_im[l] <= '0;
      end
    end else if (f3_valid) begin
      for (int l = 0; l < LAGS; l++) begin
        lag_re[l] <= lag_re[l] + f3_re[l];
        lag_im[l] <= lag_im[l] + f3_im[l];
      end
    end
  end

  assign busy = f1_valid || f2_valid || f3_valid;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Every product once: the lanes cover the symbols from each lag to the
  // end, and the positions follow from the first symbols
  initial begin
    int products;
    products = 0;
    for (int n = 0; n < LANES; n++) begin
      products += LAST_TURN[n] + 1;
      for (int s = 0; s < 2; s++) begin
        assert (A_POSITION[n][s] == (FIRST_K[n][s] + 1) % EVEN_SAMPLES);
        assert (B_POSITION[n][s] == (FIRST_K[n][s] + 1 - int'(LAG_SYMBOLS[LAG_OF[n][s]])
            + EVEN_SAMPLES) % EVEN_SAMPLES);
      end
    end
    assert (products == (L - 4) + (L - 16) + (L - 32));
  end
  assert property (@(posedge clk) disable iff (!rst_n) clear |-> !turning && !busy);
`endif

endmodule
