// ============================================================================
// rbd_est_vector.sv : shared-shift feed of estimator phasor groups
// ============================================================================

module rbd_est_vector
  import rbd_pkg::*;
  import rbd_detect_pkg::*;
#(
    parameter int COUNT   = 4,
    parameter int INDEX_W = $clog2(COUNT + 1)
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           clear,
    input  logic                           start,
    input  logic        [     INDEX_W-1:0] length,
    input  est_acc_t                       in_re        [COUNT],
    input  est_acc_t                       in_im        [COUNT],
    output logic                           idle,
    output logic        [     INDEX_W-1:0] results,
    output est_mag_t                       magnitude    [COUNT],
    output logic        [     PHASE_W-1:0] angle        [COUNT],
    // Shared CORDIC
    output logic                           request,
    input  logic                           grant,
    input  logic                           send_ready,
    output logic                           in_valid,
    output logic signed [EST_CORDIC_W-1:0] in_x,
    output logic signed [EST_CORDIC_W-1:0] in_y,
    input  logic                           out_valid,
    input  logic        [  EST_CORDIC_W:0] out_magnitude,
    input  logic        [     PHASE_W-1:0] out_angle
);

  localparam int NORM_LIMIT = EST_CORDIC_W - 3;
  localparam int POSITION_W = $clog2(COUNT);
  localparam logic [INDEX_W-1:0] FULL = INDEX_W'(unsigned'(COUNT));

  // ==========================================================================
  // Feed
  // ==========================================================================

  // A group of phasors shares one shift so that their magnitudes stay
  // comparable, then enters the CORDIC once it is granted, each phasor when
  // the CORDIC can take it
  typedef enum logic [1:0] {
    FEED_IDLE,
    FEED_MASK,
    FEED_SHIFT,
    FEED_SEND
  } feed_state_e;

  feed_state_e                 state;
  logic        [  INDEX_W-1:0] index;
  logic        [  INDEX_W-1:0] count;
  logic        [EST_ACC_W-1:0] mask;
  logic        [          5:0] shift;


  function automatic logic [EST_ACC_W-1:0] absolute(input est_acc_t value);
    return unsigned'(value[EST_ACC_W-1] ? -value : value);
  endfunction

  assign idle    = state == FEED_IDLE;
  assign request = state == FEED_SHIFT;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state    <= FEED_IDLE;
      in_valid <= 1'b0;
    end else begin
      in_valid <= 1'b0;
      unique case (state)
        FEED_IDLE:  if (start) state <= FEED_MASK;
        FEED_MASK:  state <= FEED_SHIFT;
        FEED_SHIFT: if (grant) state <= FEED_SEND;
        FEED_SEND: begin
          if (send_ready) begin
            in_valid <= 1'b1;
            if (index == count - 1'b1) state <= FEED_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    unique case (state)
      FEED_IDLE: begin
        index <= '0;
        count <= length;
      end
      FEED_MASK: begin
        logic [EST_ACC_W-1:0] bits;
        bits = '0;
        for (int i = 0; i < COUNT; i++) begin
          if (INDEX_W'(unsigned'(i)) < count) bits = bits | absolute(in_re[i]) | absolute(in_im[i]);
        end
        mask <= bits;
      end
      FEED_SHIFT: begin
        shift <= '0;
        for (int b = NORM_LIMIT; b < EST_ACC_W; b++) begin
          if (mask[b]) shift <= 6'(unsigned'(b - NORM_LIMIT + 1));
        end
      end
      FEED_SEND: begin
        if (send_ready) begin
          in_x  <= EST_CORDIC_W'(in_re[index[POSITION_W-1:0]] >>> shift);
          in_y  <= EST_CORDIC_W'(in_im[index[POSITION_W-1:0]] >>> shift);
          index <= index + 1'b1;
        end
      end
    endcase
  end

  // ==========================================================================
  // Results
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) results <= '0;
    else if (clear) results <= '0;
    else if (out_valid && results != FULL) results <= results + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (out_valid && results != FULL) begin
      magnitude[results[POSITION_W-1:0]] <= out_magnitude;
      angle[results[POSITION_W-1:0]]     <= out_angle;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) start |-> idle);
  assert property (@(posedge clk) disable iff (!rst_n) start |-> length != '0);
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> results != FULL && !clear);
`endif

endmodule
