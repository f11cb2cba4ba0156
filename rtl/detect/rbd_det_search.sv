// ============================================================================
// rbd_det_search.sv : best eligible hypothesis pair and its phasor test
// ============================================================================

module rbd_det_search
  import rbd_pkg::*;
  import rbd_detect_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       setup,
    input  logic                       scan,
    input  logic        [   HYP_W-1:0] first_eligible,
    input  logic signed [  CORR_W-1:0] corr_re        [HYPOTHESES],
    input  logic signed [  CORR_W-1:0] corr_im        [HYPOTHESES],
    output logic                       scan_done,
    output logic                       finish,
    output logic                       best_valid,
    output logic        [ POWER_W-1:0] best_power,
    output logic        [   HYP_W-1:0] best_hypothesis,
    output logic signed [PHASOR_W-1:0] best_re,
    output logic signed [PHASOR_W-1:0] best_im,
    output logic                       best_in_range
);

  localparam int STAGES = 5;
  localparam int LOW_W = CORR_W / 2 + 1;
  localparam int HIGH_W = CORR_W - LOW_W;
  localparam logic [HYP_W-1:0] SCAN_LAST = HYP_W'(unsigned'(HYPOTHESES - 1));

  typedef logic signed [CORR_W-1:0] corr_t;
  typedef logic signed [PHASOR_W-1:0] phasor_t;
  typedef logic [POWER_W-1:0] power_t;
  typedef logic [CORR_W-1:0] magnitude_t;

  function automatic magnitude_t magnitude(input corr_t value);
    return unsigned'(value[CORR_W-1] ? -value : value);
  endfunction

  // ==========================================================================
  // Scan
  // ==========================================================================

  // Single hypotheses are scanned, and pairs form as their powers come out
  logic [HYP_W-1:0] scan_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) scan_index <= '0;
    else if (setup) scan_index <= '0;
    else if (scan) scan_index <= scan_index + 1'b1;
  end

  assign scan_done = scan_index == SCAN_LAST;

  // ==========================================================================
  // Pipeline
  // ==========================================================================

  logic       [      STAGES-1:0] pipe_valid;
  logic       [       HYP_W-1:0] pipe_index    [STAGES];
  corr_t                         pipe_re       [STAGES];
  corr_t                         pipe_im       [STAGES];

  magnitude_t                    s1_abs        [     2];
  logic       [    2*HIGH_W-1:0] s2_high       [     2];
  logic       [HIGH_W+LOW_W-1:0] s2_cross      [     2];
  logic       [     2*LOW_W-1:0] s2_low        [     2];
  power_t                        s3_power;
  power_t                        s3_prev_power;
  power_t                        s4_sum;
  logic                          s4_pick;
  logic                          s4_eligible;
  phasor_t                       s4_re;
  phasor_t                       s4_im;
  logic       [       HYP_W-1:0] best_index;
  logic                          best_take;
  logic                          best_pick;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pipe_valid <= '0;
    else pipe_valid <= {pipe_valid[STAGES-2:0], scan};
  end

  always_ff @(posedge clk) begin
    // Stage 1: select and rectify
    pipe_index[0] <= scan_index;
    pipe_re[0]    <= corr_re[scan_index];
    pipe_im[0]    <= corr_im[scan_index];
    s1_abs[0]     <= magnitude(corr_re[scan_index]);
    s1_abs[1]     <= magnitude(corr_im[scan_index]);
    for (int s = 1; s < STAGES; s++) begin
      pipe_index[s] <= pipe_index[s-1];
      pipe_re[s]    <= pipe_re[s-1];
      pipe_im[s]    <= pipe_im[s-1];
    end

    // Stage 2: partial squares
    for (int n = 0; n < 2; n++) begin
      s2_high[n] <= s1_abs[n][CORR_W-1-:HIGH_W] * s1_abs[n][CORR_W-1-:HIGH_W];
      s2_cross[n] <= (HIGH_W + LOW_W)'(s1_abs[n][CORR_W-1-:HIGH_W])
          * (HIGH_W + LOW_W)'(s1_abs[n][LOW_W-1:0]);
      s2_low[n] <= s1_abs[n][LOW_W-1:0] * s1_abs[n][LOW_W-1:0];
    end

    // Stage 3: power of one hypothesis
    if (pipe_valid[2]) s3_prev_power <= s3_power;
    s3_power <= (power_t'(s2_high[0]) << (2 * LOW_W)) + (power_t'(s2_cross[0]) << (LOW_W + 1))
        + power_t'(s2_low[0]) + (power_t'(s2_high[1]) << (2 * LOW_W))
        + (power_t'(s2_cross[1]) << (LOW_W + 1)) + power_t'(s2_low[1]);

    // Stage 4: pair with the hypothesis half a symbol earlier
    s4_sum <= s3_power + s3_prev_power;
    s4_pick <= s3_power > s3_prev_power;
    s4_eligible <= pipe_index[2] > first_eligible;
    s4_re <= phasor_t'(pipe_re[2]) + phasor_t'(pipe_re[3]);
    s4_im <= phasor_t'(pipe_im[2]) + phasor_t'(pipe_im[3]);

    // Stage 5: best eligible pair, the first on a tie
    if (setup) begin
      best_power <= '0;
    end else if (best_take) begin
      best_power <= s4_sum;
      best_index <= pipe_index[3] - 1'b1;
      best_pick  <= s4_pick;
      best_re    <= s4_re;
      best_im    <= s4_im;
    end
  end

  assign best_take = pipe_valid[3] && pipe_index[3] != '0 && s4_eligible
      && (!best_valid || s4_sum > best_power);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) best_valid <= 1'b0;
    else if (setup) best_valid <= 1'b0;
    else if (best_take) best_valid <= 1'b1;
  end

  assign finish = pipe_valid[STAGES-1] && pipe_index[STAGES-1] == SCAN_LAST;
  assign best_hypothesis = best_index + HYP_W'(best_pick);

  // ==========================================================================
  // Phasor test
  // ==========================================================================

  // A pair whose phasor lies more than 45 degrees off the real axis (1/8 turn
  // per symbol, 2.5 times the search range) is refused. Three quarters of the
  // peaks of noise alone lie there, while a burst's pair lies within 18 degrees
  // plus an error of about 7 degrees rms at the sensitivity point.
  logic [PHASOR_W-1:0] best_im_magnitude;

  assign best_im_magnitude = best_im[PHASOR_W-1] ? unsigned'(-best_im) : unsigned'(best_im);

  always_ff @(posedge clk) begin
    if (finish) begin
      best_in_range <= !best_re[PHASOR_W-1] && best_re != '0
          && best_im_magnitude <= unsigned'(best_re);
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) scan |-> !setup);
  assert property (@(posedge clk) disable iff (!rst_n)
      best_valid |-> best_index < HYP_W'(unsigned'(HYPOTHESES - 1)));
`endif

endmodule
