// ============================================================================
// rbd_timing_loop.sv : Gardner detector and PI loop filter
// ============================================================================

module rbd_timing_loop
  import rbd_pkg::*;
  import rbd_timing_pkg::*;
#(
    parameter type side_t = rbd_timing_pkg::side_t
) (
    input  logic          clk,
    input  logic          rst_n,
    input  logic          in_valid,
    input  side_t         in_side,
    input  sample_t       in_on_i,
    input  sample_t       in_on_q,
    input  sample_t       in_mid_i,
    input  sample_t       in_mid_q,
    output logic          out_valid,
    output side_t         out_side,
    output logic    [1:0] out_previous
);

  // ==========================================================================
  // Constants
  // ==========================================================================

  // The raw Gardner error is in LSB squared of the 512 RMS symbols. It is
  // scaled down by 16 so that the register's default shifts give a narrow
  // loop, because at the raw scale the loop noise alone costs several dB at
  // an Es/N0 of 6 dB.
  localparam int ERROR_SHIFT = 4;
  localparam int STROBE_W = SCOUNT_W + POS_FRAC;

  // Two samples per symbol
  localparam logic [STROBE_W-1:0] SYMBOL_STEP = STROBE_W'(2) << POS_FRAC;
  localparam logic [3:0] SHIFT_OFF = 4'd15;
  localparam logic signed [LOOP_W-1:0] LOOP_ZERO = '0;
  localparam logic signed [LOOP_W-1:0] STEP_LIMIT = LOOP_W'(1) <<< (POS_FRAC - 1);

  // ==========================================================================
  // Stage D: timing error
  // ==========================================================================

  logic                       d_valid;
  side_t                      d_side;
  logic signed [   ERROR_W:0] d_round_p;
  logic signed [   ERROR_W:0] d_round_i;
  logic        [STROBE_W-1:0] d_strobe;
  sample_t                    d_on_i;
  sample_t                    d_on_q;

  // The shifts round to nearest. The floor of a plain arithmetic shift feeds
  // half an LSB a symbol into the integrator, which a narrow loop cannot
  // pull back.
  function automatic logic signed [ERROR_W:0] round_half(logic signed [ERROR_W-1:0] value,
                                                         logic [3:0] shift);
    logic signed [ERROR_W:0] half;
    half = '0;
    if (shift != '0) half[5'(shift)-5'd1] = 1'b1;
    return (ERROR_W + 1)'(value) + half;
  endfunction

  // Positive when the strobes are late: Re{conj(mid) (y(k) - y(k-1))}
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) d_valid <= 1'b0;
    else d_valid <= in_valid;
  end

  // The rounding halves and the nominal strobe step are added here, which
  // leaves only the shifts and the loop sums to stage L
  always_ff @(posedge clk) begin
    logic signed [ SAMPLE_W:0] step_i;
    logic signed [ SAMPLE_W:0] step_q;
    logic signed [ERROR_W-1:0] error;
    step_i = (SAMPLE_W + 1)'(in_on_i) - (SAMPLE_W + 1)'(in_side.loop.prev_i);
    step_q = (SAMPLE_W + 1)'(in_on_q) - (SAMPLE_W + 1)'(in_side.loop.prev_q);
    error  = '0;
    if (in_side.loop.count != '0) begin
      error = (ERROR_W'(step_i * (SAMPLE_W + 1)'(in_mid_i)) +
          ERROR_W'(step_q * (SAMPLE_W + 1)'(in_mid_q))) >>> ERROR_SHIFT;
    end
    d_side    <= in_side;
    d_on_i    <= in_on_i;
    d_on_q    <= in_on_q;
    d_round_p <= round_half(error, in_side.burst.kp_shift);
    d_round_i <= round_half(error, in_side.burst.ki_shift);
    d_strobe  <= {in_side.loop.position, in_side.loop.fraction} + SYMBOL_STEP;
  end

  // ==========================================================================
  // Stage L: loop filter and next strobe
  // ==========================================================================

  logic signed [  LOOP_W-1:0] proportional;
  logic signed [  LOOP_W-1:0] integral;
  logic signed [  LOOP_W-1:0] step;
  logic        [STROBE_W-1:0] strobe_next;

  // The largest shift turns its path off, which leaves the strobes on the
  // feedforward estimate
  assign proportional = d_side.burst.kp_shift == SHIFT_OFF ? LOOP_ZERO :
      LOOP_W'(d_round_p >>> d_side.burst.kp_shift);
  assign integral = d_side.burst.ki_shift == SHIFT_OFF ? d_side.loop.integrator :
      d_side.loop.integrator + LOOP_W'(d_round_i >>> d_side.burst.ki_shift);

  always_comb begin
    logic signed [LOOP_W-1:0] raw;
    raw = proportional + integral;
    if (raw > STEP_LIMIT) step = STEP_LIMIT;
    else if (raw < -STEP_LIMIT) step = -STEP_LIMIT;
    else step = raw;
  end

  assign strobe_next  = d_strobe - unsigned'(STROBE_W'(step));

  assign out_valid    = d_valid;

  // Two bits of the strobe just used tell the write-back whether the first
  // tap moved to the next ring word
  assign out_previous = d_side.loop.position[2:1];

  // An allocation's first word goes back as it came
  always_comb begin
    out_side = d_side;
    if (!d_side.first) begin
      {out_side.loop.position, out_side.loop.fraction} = strobe_next;
      out_side.loop.integrator                         = integral;
      out_side.loop.prev_i                             = d_on_i;
      out_side.loop.prev_q                             = d_on_q;
      out_side.loop.count                              = d_side.loop.count + 1'b1;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_step_limited :
  assert property (@(posedge clk) disable iff (!rst_n) d_valid |->
      step <= STEP_LIMIT && step >= -STEP_LIMIT);
`endif

endmodule
