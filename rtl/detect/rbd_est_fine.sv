// ============================================================================
// rbd_est_fine.sv : fine timing and phase from the five tap correlations
// ============================================================================

module rbd_est_fine
  import rbd_pkg::*;
  import rbd_detect_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           start,
    input  est_acc_t                       tap_re              [TAPS],
    input  est_acc_t                       tap_im              [TAPS],
    output logic                           done,
    output est_offset_t                    offset,
    output logic        [     PHASE_W-1:0] phase,
    // Shared CORDIC
    output logic                           cordic_idle,
    output logic                           cordic_request,
    input  logic                           cordic_grant,
    input  logic                           cordic_send_ready,
    output logic                           cordic_in_valid,
    output logic signed [EST_CORDIC_W-1:0] cordic_in_x,
    output logic signed [EST_CORDIC_W-1:0] cordic_in_y,
    input  logic                           cordic_out_valid,
    input  logic        [  EST_CORDIC_W:0] cordic_out_magnitude,
    input  logic        [     PHASE_W-1:0] cordic_out_angle
);

  localparam int Q_FRAC = EST_TIME_FRAC;
  localparam int PRODUCT_Q_W = 2 * Q_FRAC + 4;
  localparam int MAG_W = EST_CORDIC_W + 1;
  localparam int REM_W = MAG_W + 4;
  localparam int VEC_INDEX_W = 3;
  localparam logic [3:0] DIVIDE_LAST = 4'(unsigned'(Q_FRAC));

  // Timing correction for the parabola through three correlation magnitudes
  // on a raised-cosine main lobe, true = raw * (C1 - C3 * raw^2), Q.10
  localparam int TIMING_C1 = 1184;
  localparam int TIMING_C3 = 678;

  // The unique word is removed without its common pi/4 rotation, which comes
  // back out of the phase here, in turns
  localparam logic [PHASE_W-1:0] UW_PHASE = PHASE_W'(unsigned'(1 << (PHASE_W - 3)));

  // ==========================================================================
  // Sequence
  // ==========================================================================

  typedef enum logic [1:0] {
    FINE_IDLE,
    FINE_VECTORS,
    FINE_DIVIDE,
    FINE_CORRECT
  } fine_state_e;

  fine_state_e                   state;
  logic                          vec_start;
  logic        [            3:0] div_step;
  logic        [            1:0] correct_step;
  logic        [VEC_INDEX_W-1:0] vec_results;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state     <= FINE_IDLE;
      vec_start <= 1'b0;
      done      <= 1'b0;
    end else begin
      vec_start <= start;
      done      <= 1'b0;
      unique case (state)
        FINE_IDLE: if (start) state <= FINE_VECTORS;
        FINE_VECTORS: if (vec_results == VEC_INDEX_W'(unsigned'(TAPS))) state <= FINE_DIVIDE;
        FINE_DIVIDE: if (div_step == DIVIDE_LAST) state <= FINE_CORRECT;
        FINE_CORRECT:
        if (correct_step == 2'd2) begin
          state <= FINE_IDLE;
          done  <= 1'b1;
        end
      endcase
    end
  end

  // ==========================================================================
  // Tap magnitudes and angles
  // ==========================================================================

  // The taps are copied in so that the next burst's rotation can start while
  // these are vectored
  est_acc_t               held_re  [TAPS];
  est_acc_t               held_im  [TAPS];
  logic                   vec_idle;
  est_mag_t               magnitude[TAPS];
  logic     [PHASE_W-1:0] angle    [TAPS];

  always_ff @(posedge clk) begin
    if (start) begin
      held_re <= tap_re;
      held_im <= tap_im;
    end
  end

  assign cordic_idle = vec_idle;

  rbd_est_vector #(
      .COUNT  (TAPS),
      .INDEX_W(VEC_INDEX_W)
  ) u_vector (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (start),
      .start        (vec_start),
      .length       (VEC_INDEX_W'(unsigned'(TAPS))),
      .in_re        (held_re),
      .in_im        (held_im),
      .idle         (vec_idle),
      .results      (vec_results),
      .magnitude    (magnitude),
      .angle        (angle),
      .request      (cordic_request),
      .grant        (cordic_grant),
      .send_ready   (cordic_send_ready),
      .in_valid     (cordic_in_valid),
      .in_x         (cordic_in_x),
      .in_y         (cordic_in_y),
      .out_valid    (cordic_out_valid),
      .out_magnitude(cordic_out_magnitude),
      .out_angle    (cordic_out_angle)
  );

  // ==========================================================================
  // Parabola
  // ==========================================================================

  // The strongest of the three inner taps is the centre, and a parabola
  // through it and its neighbours gives the fraction
  logic [       1:0] centre;
  logic              delta_negative;
  logic              delta_clamp;
  logic [ REM_W-1:0] div_remainder;
  logic [ REM_W-1:0] div_divisor;
  logic [Q_FRAC-1:0] div_quotient;
  logic [  Q_FRAC:0] raw_square;
  logic [Q_FRAC+1:0] slope;

  logic [ MAG_W-1:0] mag_left;
  logic [ MAG_W-1:0] mag_mid;
  logic [ MAG_W-1:0] mag_right;

  assign mag_left  = magnitude[VEC_INDEX_W'(centre)-1'b1];
  assign mag_mid   = magnitude[VEC_INDEX_W'(centre)];
  assign mag_right = magnitude[VEC_INDEX_W'(centre)+1'b1];
  assign phase     = angle[VEC_INDEX_W'(centre)] - UW_PHASE;

  always_ff @(posedge clk) begin
    if (state == FINE_VECTORS) begin
      logic [MAG_W-1:0] m1;
      logic [MAG_W-1:0] m2;
      logic [MAG_W-1:0] m3;
      m1 = magnitude[1];
      m2 = magnitude[2];
      m3 = magnitude[3];
      centre   <= (m1 > m2 && m1 >= m3) ? 2'd1 : (m3 > m2) ? 2'd3 : 2'd2;
      div_step <= '0;
    end else if (state == FINE_DIVIDE) begin
      if (div_step == '0) begin
        logic signed [REM_W:0] numerator;
        logic signed [REM_W:0] denominator;
        numerator = signed'((REM_W + 1)'(mag_right) - (REM_W + 1)'(mag_left));
        denominator = signed'(((REM_W + 1)'(mag_mid) << 2) - ((REM_W + 1)'(mag_left) << 1)
            - ((REM_W + 1)'(mag_right) << 1));
        delta_negative <= numerator < 0;
        div_remainder <= REM_W'(unsigned'(numerator < 0 ? -numerator : numerator));
        div_divisor <= REM_W'(unsigned'(denominator));
        delta_clamp <= denominator <= 0
            || ((numerator < 0 ? -numerator : numerator) <<< 1) >= denominator;
        div_quotient <= '0;
      end else begin
        logic [REM_W:0] shifted;
        shifted = {div_remainder, 1'b0};
        if (shifted >= (REM_W + 1)'(div_divisor)) begin
          div_remainder <= REM_W'(shifted - (REM_W + 1)'(div_divisor));
          div_quotient  <= {div_quotient[Q_FRAC-2:0], 1'b1};
        end else begin
          div_remainder <= REM_W'(shifted);
          div_quotient  <= {div_quotient[Q_FRAC-2:0], 1'b0};
        end
      end
      div_step <= div_step + 1'b1;
    end
  end

  // Cubic correction over three clocks
  logic [Q_FRAC:0] raw;

  assign raw = delta_clamp ? (Q_FRAC + 1)'(unsigned'(1 << (Q_FRAC - 1))) :
      (Q_FRAC + 1)'(div_quotient);

  always_ff @(posedge clk) begin
    if (state == FINE_DIVIDE) begin
      correct_step <= '0;
    end else if (state == FINE_CORRECT) begin
      correct_step <= correct_step + 1'b1;
      case (correct_step)
        2'd0:
        raw_square <= (Q_FRAC + 1)'(((2 * Q_FRAC + 2)'(raw) * (2 * Q_FRAC + 2)'(raw)) >> Q_FRAC);
        2'd1:
        slope <= (Q_FRAC + 2)'(unsigned'(TIMING_C1)) - (Q_FRAC + 2)'(
            ((2 * Q_FRAC + 2)'(raw_square) * (2 * Q_FRAC + 2)'(unsigned'(TIMING_C3))) >> Q_FRAC);
        2'd2: begin
          est_offset_t delta;
          delta = signed'(EST_OFFSET_W'(((PRODUCT_Q_W)'(raw) * (PRODUCT_Q_W)'(slope)) >> Q_FRAC));
          if (delta_negative) delta = -delta;
          offset <= delta + ((signed'(EST_OFFSET_W'(centre)) - EST_OFFSET_W'(2)) <<< Q_FRAC);
        end
        default: ;
      endcase
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) start |-> state == FINE_IDLE && vec_idle);
`endif

endmodule
