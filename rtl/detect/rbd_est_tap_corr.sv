// ============================================================================
// rbd_est_tap_corr.sv : derotated unique word correlation at five timing taps
// ============================================================================

module rbd_est_tap_corr
  import rbd_pkg::*;
  import rbd_detect_pkg::*;
(
    input  logic      clk,
    input  logic      rst_n,
    input  logic      load,
    input  logic      setup,
    input  logic      run,
    input  est_freq_t freq,
    input  sample_t   load_even_re [EVEN_SAMPLES],
    input  sample_t   load_even_im [EVEN_SAMPLES],
    input  sample_t   load_odd_re  [ ODD_SAMPLES],
    input  sample_t   load_odd_im  [ ODD_SAMPLES],
    output logic      rot_in_valid,
    output logic      rot_out_valid,
    output logic      done,
    output logic      busy,
    output est_acc_t  tap_re       [        TAPS],
    output est_acc_t  tap_im       [        TAPS]
);

  localparam int L = PREAMBLE_SYMBOLS;
  localparam int F_W = EST_FREQ_W;
  localparam int CORDIC_W = 16;
  localparam int PHASOR_AMPLITUDE = 16000;
  localparam int PHASOR_SHIFT = 3;
  // The rotated phasors of every angle stay within +-2000, so a phasor with
  // the unique word removed fits the sample width
  localparam int WEIGHT_W = SAMPLE_W;
  localparam int TERM_W = SAMPLE_W + WEIGHT_W + 1;
  localparam logic [5:0] LAST_SYMBOL = 6'(unsigned'(L - 1));

  typedef logic signed [TERM_W-1:0] term_t;
  typedef logic signed [WEIGHT_W-1:0] weight_t;
  typedef logic signed [WEIGHT_W:0] pair_t;

  // ==========================================================================
  // Derotation phasors
  // ==========================================================================

  // Phasor k is exp(-j 2 pi f (k - 31.5)), so the correlation phase refers
  // to the preamble centre
  logic        [ PHASE_W-1:0] rot_in_angle;
  logic signed [CORDIC_W-1:0] rot_out_x;
  logic signed [CORDIC_W-1:0] rot_out_y;
  est_freq_t                  rot_angle;
  logic        [         6:0] rot_issued;
  logic                       rot_primed;
  logic        [         5:0] rot_received;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rot_in_valid <= 1'b0;
    end else begin
      rot_in_valid <= run && rot_primed && !rot_issued[6];
    end
  end

  always_ff @(posedge clk) begin
    // The cascade's last step lands as the state changes, so the first angle
    // is taken one clock into the rotation
    if (setup) begin
      rot_primed <= 1'b0;
      rot_issued <= '0;
    end else if (run && !rot_primed) begin
      logic signed [F_W+6:0] first_angle;
      first_angle = ((F_W + 7)'(freq) <<< 6) - (F_W + 7)'(freq);
      rot_angle  <= est_freq_t'(first_angle >>> 1);
      rot_primed <= 1'b1;
    end else if (run && !rot_issued[6]) begin
      rot_in_angle <= unsigned'(rot_angle[F_W-1-:PHASE_W])
          + {(PHASE_W - 1)'(0), rot_angle[F_W-PHASE_W-1]};
      rot_angle <= rot_angle - freq;
      rot_issued <= rot_issued + 1'b1;
    end
  end

  rbd_cordic_rotate #(
      .WIDTH  (CORDIC_W),
      .ANGLE_W(PHASE_W)
  ) u_rotate (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rot_in_valid),
      .in_x     (CORDIC_W'(PHASOR_AMPLITUDE)),
      .in_y     ('0),
      .in_angle (rot_in_angle),
      .out_valid(rot_out_valid),
      .out_x    (rot_out_x),
      .out_y    (rot_out_y)
  );

  // ==========================================================================
  // Timing correlations
  // ==========================================================================

  // Tap t correlates the unique word with the samples starting t - 2 samples
  // from the detected hypothesis. The window turns by one symbol with each
  // phasor, so that the five samples of symbol k sit at the first positions.

  sample_t even_re[EVEN_SAMPLES];
  sample_t even_im[EVEN_SAMPLES];
  sample_t odd_re [ ODD_SAMPLES];
  sample_t odd_im [ ODD_SAMPLES];

  always_ff @(posedge clk) begin
    if (load) begin
      even_re <= load_even_re;
      even_im <= load_even_im;
      odd_re  <= load_odd_re;
      odd_im  <= load_odd_im;
    end else if (rot_out_valid) begin
      for (int k = 0; k < EVEN_SAMPLES; k++) begin
        even_re[k] <= even_re[(k+1)%EVEN_SAMPLES];
        even_im[k] <= even_im[(k+1)%EVEN_SAMPLES];
      end
      for (int k = 0; k < ODD_SAMPLES; k++) begin
        odd_re[k] <= odd_re[(k+1)%ODD_SAMPLES];
        odd_im[k] <= odd_im[(k+1)%ODD_SAMPLES];
      end
    end
  end

  logic    t1_valid;
  logic    t1_last;
  sample_t t1_sample_re  [TAPS];
  sample_t t1_sample_im  [TAPS];
  weight_t t1_re;
  pair_t   t1_sum;
  pair_t   t1_difference;
  logic    t2_valid;
  logic    t2_last;
  term_t   t2_re         [TAPS];
  term_t   t2_im         [TAPS];

  function automatic weight_t round_phasor(input logic signed [CORDIC_W-1:0] value);
    logic signed [CORDIC_W:0] rounded;
    rounded = (CORDIC_W + 1)'(value) + (CORDIC_W + 1)'(1 << (PHASOR_SHIFT - 1));
    return weight_t'(rounded >>> PHASOR_SHIFT);
  endfunction

  // The sample times the phasor with the unique word removed equals the
  // sample with it removed times the phasor, so the five samples go in as
  // they are and the phasor turns by j^(-q) instead
  logic    [1:0] uw_code;
  weight_t       phasor_re;
  weight_t       phasor_im;
  weight_t       weight_re;
  weight_t       weight_im;

  assign uw_code   = uw_at(rot_received);
  assign phasor_re = round_phasor(rot_out_x);
  assign phasor_im = round_phasor(rot_out_y);

  always_comb begin
    unique case (uw_code)
      2'd0: begin
        weight_re = phasor_re;
        weight_im = phasor_im;
      end
      2'd1: begin
        weight_re = phasor_im;
        weight_im = -phasor_re;
      end
      2'd2: begin
        weight_re = -phasor_re;
        weight_im = -phasor_im;
      end
      2'd3: begin
        weight_re = -phasor_im;
        weight_im = phasor_re;
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t1_valid <= 1'b0;
      t2_valid <= 1'b0;
      done     <= 1'b0;
    end else begin
      t1_valid <= rot_out_valid && run;
      t2_valid <= t1_valid;
      done     <= t2_valid && t2_last;
    end
  end

  always_ff @(posedge clk) begin
    // Stage 1: samples of symbol k for every tap
    if (setup) rot_received <= '0;
    else if (rot_out_valid) rot_received <= rot_received + 1'b1;
    t1_last         <= rot_received == LAST_SYMBOL;
    t1_re           <= weight_re;
    t1_sum          <= pair_t'(weight_re) + pair_t'(weight_im);
    t1_difference   <= pair_t'(weight_im) - pair_t'(weight_re);
    t1_sample_re[0] <= even_re[0];
    t1_sample_im[0] <= even_im[0];
    t1_sample_re[1] <= odd_re[0];
    t1_sample_im[1] <= odd_im[0];
    t1_sample_re[2] <= even_re[1];
    t1_sample_im[2] <= even_im[1];
    t1_sample_re[3] <= odd_re[1];
    t1_sample_im[3] <= odd_im[1];
    t1_sample_re[4] <= even_re[2];
    t1_sample_im[4] <= even_im[2];

    // Stage 2: sample times phasor, three products each. The phasor sums
    // serve all five taps.
    t2_last         <= t1_last;
    for (int t = 0; t < TAPS; t++) begin
      term_t common;
      common = TERM_W'(t1_re) * TERM_W'(pair_t'(t1_sample_re[t]) + pair_t'(t1_sample_im[t]));
      t2_re[t] <= common - TERM_W'(t1_sample_im[t]) * TERM_W'(t1_sum);
      t2_im[t] <= common + TERM_W'(t1_sample_re[t]) * TERM_W'(t1_difference);
    end

    // Stage 3: accumulate
    if (setup) begin
      for (int t = 0; t < TAPS; t++) begin
        tap_re[t] <= '0;
        tap_im[t] <= '0;
      end
    end else if (t2_valid) begin
      for (int t = 0; t < TAPS; t++) begin
        tap_re[t] <= tap_re[t] + est_acc_t'(t2_re[t]);
        tap_im[t] <= tap_im[t] + est_acc_t'(t2_im[t]);
      end
    end
  end


  assign busy = t1_valid || t2_valid;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  localparam logic signed [CORDIC_W-1:0] PHASOR_LIMIT = CORDIC_W'(16380);

  assert property (@(posedge clk) disable iff (!rst_n)
      rot_out_valid |-> rot_out_x < PHASOR_LIMIT && rot_out_x > -PHASOR_LIMIT &&
      rot_out_y < PHASOR_LIMIT && rot_out_y > -PHASOR_LIMIT);
`endif

endmodule
