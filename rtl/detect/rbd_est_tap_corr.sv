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
  localparam int PHASOR_OUT_W = CORDIC_W - PHASOR_SHIFT;
  localparam int TERM_W = ROT_W + PHASOR_OUT_W;
  localparam logic [5:0] LAST_SYMBOL = 6'(unsigned'(L - 1));

  typedef logic signed [TERM_W-1:0] term_t;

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
  typedef logic signed [PHASOR_OUT_W-1:0] phasor_t;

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

  logic          t1_valid;
  logic          t1_last;
  cplx_t         t1_sample[TAPS];
  phasor_t       t1_re;
  phasor_t       t1_im;
  logic          t2_valid;
  logic          t2_last;
  term_t         t2_re    [TAPS];
  term_t         t2_im    [TAPS];

  function automatic phasor_t round_phasor(input logic signed [CORDIC_W-1:0] value);
    logic signed [CORDIC_W:0] rounded;
    rounded = (CORDIC_W + 1)'(value) + (CORDIC_W + 1)'(1 << (PHASOR_SHIFT - 1));
    return phasor_t'(rounded >>> PHASOR_SHIFT);
  endfunction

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
    t1_last      <= rot_received == LAST_SYMBOL;
    t1_re        <= round_phasor(rot_out_x);
    t1_im        <= round_phasor(rot_out_y);
    t1_sample[0] <= derotate(even_re[0], even_im[0], uw_at(rot_received));
    t1_sample[1] <= derotate(odd_re[0], odd_im[0], uw_at(rot_received));
    t1_sample[2] <= derotate(even_re[1], even_im[1], uw_at(rot_received));
    t1_sample[3] <= derotate(odd_re[1], odd_im[1], uw_at(rot_received));
    t1_sample[4] <= derotate(even_re[2], even_im[2], uw_at(rot_received));

    // Stage 2: sample times phasor
    t2_last      <= t1_last;
    for (int t = 0; t < TAPS; t++) begin
      t2_re[t] <= t1_sample[t].re * t1_re - t1_sample[t].im * t1_im;
      t2_im[t] <= t1_sample[t].re * t1_im + t1_sample[t].im * t1_re;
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

endmodule
