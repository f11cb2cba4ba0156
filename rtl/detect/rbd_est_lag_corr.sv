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
    input  logic     run,
    input  sample_t  even_re   [EVEN_SAMPLES],
    input  sample_t  even_im   [EVEN_SAMPLES],
    output logic     issue_last,
    output logic     done,
    output logic     busy,
    output est_acc_t lag_re    [        LAGS],
    output est_acc_t lag_im    [        LAGS]
);

  localparam int L = PREAMBLE_SYMBOLS;
  localparam int LANES = 4;
  localparam int MULT_W = 2 * ROT_W;

  typedef logic signed [MULT_W-1:0] product_t;

  // Lags 4, 16 and 32 symbols over the preamble with the unique word removed,
  // four products per clock
  localparam logic [5:0] LAG_FIRST[LAGS] = '{6'd4, 6'd16, 6'd32};
  localparam logic [5:0] GROUP_LAST = 6'(unsigned'(L - LANES));
  localparam logic [5:0] LANE_STEP = 6'(unsigned'(LANES));
  localparam logic [1:0] LAST_LAG = 2'(unsigned'(LAGS - 1));

  logic     [1:0] freq_lag;
  logic     [5:0] freq_k;
  logic           freq_issue;

  logic           f1_valid;
  logic           f1_last;
  logic     [1:0] f1_lag;
  cplx_t          f1_a       [LANES];
  cplx_t          f1_b       [LANES];
  logic           f2_valid;
  logic           f2_last;
  logic     [1:0] f2_lag;
  product_t       f2_rr      [LANES];
  product_t       f2_ii      [LANES];
  product_t       f2_ir      [LANES];
  product_t       f2_ri      [LANES];
  logic           f3_valid;
  logic           f3_last;
  logic     [1:0] f3_lag;
  est_acc_t       f3_re;
  est_acc_t       f3_im;

  assign freq_issue = run;
  assign issue_last = freq_lag == LAST_LAG && freq_k == GROUP_LAST;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f1_valid <= 1'b0;
      f2_valid <= 1'b0;
      f3_valid <= 1'b0;
      done     <= 1'b0;
    end else begin
      f1_valid <= freq_issue;
      f2_valid <= f1_valid;
      f3_valid <= f2_valid;
      done     <= f3_valid && f3_last;
    end
  end

  always_ff @(posedge clk) begin
    if (!run) begin
      freq_lag <= '0;
      freq_k   <= LAG_FIRST[0];
    end else if (freq_issue) begin
      if (freq_k == GROUP_LAST) begin
        freq_lag <= freq_lag + 1'b1;
        freq_k   <= LAG_FIRST[freq_lag+1'b1];
      end else begin
        freq_k <= freq_k + LANE_STEP;
      end
    end

    // Stage 1: pick and derotate
    f1_lag  <= freq_lag;
    f1_last <= issue_last;
    for (int i = 0; i < LANES; i++) begin
      logic [5:0] k;
      logic [5:0] back;
      k    = freq_k + 6'(unsigned'(i));
      back = k - LAG_FIRST[freq_lag];
      f1_a[i] <= derotate(
          even_re[sample_index_t'(k)+1'b1], even_im[sample_index_t'(k)+1'b1], uw_at(k)
      );
      f1_b[i] <= derotate(
          even_re[sample_index_t'(back)+1'b1], even_im[sample_index_t'(back)+1'b1], uw_at(back)
      );
    end

    // Stage 2: a * conj(b)
    f2_lag  <= f1_lag;
    f2_last <= f1_last;
    for (int i = 0; i < LANES; i++) begin
      f2_rr[i] <= f1_a[i].re * f1_b[i].re;
      f2_ii[i] <= f1_a[i].im * f1_b[i].im;
      f2_ir[i] <= f1_a[i].im * f1_b[i].re;
      f2_ri[i] <= f1_a[i].re * f1_b[i].im;
    end

    // Stage 3: lane sums
    f3_lag  <= f2_lag;
    f3_last <= f2_last;
    begin
      est_acc_t sum_re;
      est_acc_t sum_im;
      sum_re = '0;
      sum_im = '0;
      for (int i = 0; i < LANES; i++) begin
        sum_re = sum_re + est_acc_t'(f2_rr[i]) + est_acc_t'(f2_ii[i]);
        sum_im = sum_im + est_acc_t'(f2_ir[i]) - est_acc_t'(f2_ri[i]);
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
      lag_re[f3_lag] <= lag_re[f3_lag] + f3_re;
      lag_im[f3_lag] <= lag_im[f3_lag] + f3_im;
    end
  end


  assign busy = f1_valid || f2_valid || f3_valid;

endmodule
