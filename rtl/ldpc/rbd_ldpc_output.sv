// ============================================================================
// rbd_ldpc_output.sv : hard decision beats, iteration metric, job done
// ============================================================================

module rbd_ldpc_output
  import rbd_pkg::*;
  import rbd_ldpc_pkg::*;
#(
    parameter rbd_cfg_t CFG = RBD_CFG_DEFAULT,
    parameter type dec_t = rbd_pkg::rbd_dec_beat_t,
    parameter type metric_t = rbd_pkg::rbd_metric_t,
    parameter type job_done_t = rbd_pkg::rbd_job_done_t
) (
    input  logic                                                    clk,
    input  logic                                                    rst_n,
    // job to send
    input  logic                                                    start,
    input  logic                                                    start_emit,
    input  rbd_tag_t                                                start_tag,
    input  logic        [CARRIER_W-1:0]                             start_carrier,
    input  logic        [  KBITS_W-1:0]                             start_k_prime,
    input  logic        [     ZC_W-1:0]                             start_zc,
    input  logic        [  GROUP_W-1:0]                             start_leader,
    input  logic        [   GROUPS-1:0]                             start_members,
    input  logic        [   GROUPS-1:0]                             start_slots,
    input  logic                                                    start_converged,
    input  rbd_reason_e                                             start_reason,
    input  logic        [   ITER_W-1:0]                             start_iterations,
    input  logic                                                    kill_valid,
    input  rbd_tag_t                                                kill_tag,
    output logic                                                    idle,
    output logic                                                    done,
    output logic                                                    read_error,
    // APP buffer reads
    output logic        [   GROUPS-1:0]                             read_valid,
    output logic        [   GROUPS-1:0]                             read_slot,
    output logic        [ COLUMN_W-1:0]                             read_column,
    input  logic        [   GROUPS-1:0][GROUP_LANES-1:0][APP_W-1:0] read_data,
    input  logic        [   GROUPS-1:0]                             read_data_error,
    // streams
    output logic                                                    metric_valid,
    input  logic                                                    metric_ready,
    output metric_t                                                 metric,
    output logic                                                    dec_valid,
    input  logic                                                    dec_ready,
    output dec_t                                                    dec,
    output logic                                                    job_done_valid,
    output job_done_t                                               job_done
);

  localparam int LANES = GROUPS * GROUP_LANES;
  localparam int BUFFER_W = 256;
  localparam int FILL_W = $clog2(BUFFER_W + 1);
  localparam int READ_LATENCY = 3;
  localparam int BEAT_SHIFT = $clog2(OUT_W);
  localparam logic [FILL_W-1:0] BEAT_BITS = FILL_W'(unsigned'(OUT_W));
  localparam logic [KBITS_W:0] BEAT_BITS_WIDE = (KBITS_W + 1)'(unsigned'(OUT_W));
  localparam logic [KBITS_W:0] BEAT_ROUND = (KBITS_W + 1)'(unsigned'(OUT_W - 1));

  typedef enum logic [1:0] {
    OUT_IDLE,
    OUT_METRIC,
    OUT_BEATS,
    OUT_DONE
  } state_e;

  state_e                         state;
  rbd_tag_t                       tag;
  logic        [   CARRIER_W-1:0] carrier;
  logic        [     KBITS_W-1:0] k_prime;
  logic        [        ZC_W-1:0] zc;
  logic        [     GROUP_W-1:0] leader;
  logic        [      GROUPS-1:0] members;
  logic        [      GROUPS-1:0] slots;
  logic                           converged;
  rbd_reason_e                    reason;
  logic        [      ITER_W-1:0] iterations;

  logic        [       KBITS_W:0] bits_read;
  logic        [     KBITS_W-1:0] beats_total;
  logic        [     KBITS_W-1:0] beats_sent;
  logic        [    BUFFER_W-1:0] buffer;
  logic        [      FILL_W-1:0] fill;
  logic        [READ_LATENCY-1:0] reading;
  logic        [    COLUMN_W-1:0] column;

  // ==========================================================================
  // Kill
  // ==========================================================================

  // A killed job sends no further beat, so the framer never completes its
  // block and claims for it. A beat already offered is held until taken.
  logic                           cancelled;
  logic                           cancel_now;
  logic                           beat_held;

  assign cancel_now = kill_valid && ((state != OUT_IDLE && kill_tag == tag) ||
                                     (state == OUT_IDLE && start && kill_tag == start_tag));

  // ==========================================================================
  // Column reads
  // ==========================================================================

  logic                           columns_left;
  logic                           read_issue;

  assign columns_left = bits_read < (KBITS_W + 1)'(k_prime);
  assign read_issue   = state == OUT_BEATS && columns_left && reading == '0 && fill < BEAT_BITS &&
      !cancelled;

  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      read_valid[group] = read_issue && members[group];
      read_slot[group]  = slots[group];
    end
  end

  assign read_column = column;

  // Hard decisions of the column, first lane in the top bit
  logic [   LANES-1:0] decisions;
  logic [BUFFER_W-1:0] aligned;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [GROUP_W-1:0] group;
      group           = GROUP_W'(unsigned'(lane / GROUP_LANES)) + leader;
      decisions[lane] = unsigned'(lane) < 32'(zc) && read_data[group][lane%GROUP_LANES][APP_W-1];
    end
    aligned = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      aligned[BUFFER_W-1-lane] = decisions[lane];
    end
  end

  // ==========================================================================
  // Beats
  // ==========================================================================

  logic [KBITS_W:0] bits_left;
  logic [OUT_W-1:0] beat_mask;
  logic             beat_ready;

  assign bits_left = (KBITS_W + 1)'(k_prime) - (KBITS_W + 1)'({beats_sent, {BEAT_SHIFT{1'b0}}});
  assign beat_mask  = (bits_left >= BEAT_BITS_WIDE) ? '1 :
      ~({OUT_W{1'b1}} >> bits_left[BEAT_SHIFT-1:0]);
  assign beat_ready = state == OUT_BEATS && beats_sent < beats_total &&
      (fill >= BEAT_BITS || (!columns_left && reading == '0 && fill != '0)) &&
      (!cancelled || beat_held);

  assign dec_valid = beat_ready;
  assign dec = '{
          tag: tag,
          data: buffer[BUFFER_W-1-:OUT_W] & beat_mask,
          first: beats_sent == '0,
          last: beats_sent == beats_total - 1'b1,
          converged: converged,
          reason: converged ? RSN_NONE : reason,
          iterations: iterations,
          k_prime: k_prime
      };

  assign metric_valid = state == OUT_METRIC;
  assign metric = '{tag: tag, kind: MET_ITERATIONS, value: METRIC_W'(iterations)};

  assign job_done_valid = state == OUT_DONE;
  assign job_done = '{tag: tag, carrier: carrier, iterations: iterations};

  // ==========================================================================
  // Control
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state       <= OUT_IDLE;
      tag         <= '0;
      carrier     <= '0;
      k_prime     <= '0;
      zc          <= '0;
      leader      <= '0;
      members     <= '0;
      slots       <= '0;
      converged   <= 1'b0;
      reason      <= RSN_NONE;
      iterations  <= '0;
      bits_read   <= '0;
      beats_total <= '0;
      beats_sent  <= '0;
      fill        <= '0;
      reading     <= '0;
      column      <= '0;
      read_error  <= 1'b0;
      buffer      <= '0;
      cancelled   <= 1'b0;
      beat_held   <= 1'b0;
    end else begin
      beat_held <= dec_valid && !dec_ready;
      if (state == OUT_IDLE && start) cancelled <= cancel_now;
      else if (cancel_now) cancelled <= 1'b1;

      reading    <= {reading[READ_LATENCY-2:0], read_issue};
      read_error <= reading[READ_LATENCY-1] && |(read_data_error & members);

      if (read_issue) begin
        column    <= column + 1'b1;
        bits_read <= bits_read + (KBITS_W + 1)'(zc);
      end

      case (state)
        OUT_IDLE: begin
          if (start) begin
            state       <= start_emit ? OUT_METRIC : OUT_DONE;
            tag         <= start_tag;
            carrier     <= start_carrier;
            k_prime     <= start_k_prime;
            zc          <= start_zc;
            leader      <= start_leader;
            members     <= start_members;
            slots       <= start_slots;
            converged   <= start_converged;
            reason      <= start_reason;
            iterations  <= start_iterations;
            bits_read   <= '0;
            beats_total <= KBITS_W'(({1'b0, start_k_prime} + BEAT_ROUND) >> BEAT_SHIFT);
            beats_sent  <= '0;
            fill        <= '0;
            column      <= '0;
          end
        end

        OUT_METRIC: begin
          if (metric_ready) state <= OUT_BEATS;
        end

        OUT_BEATS: begin
          if (cancelled && !beat_held) begin
            state <= OUT_DONE;
          end else if (reading[READ_LATENCY-1]) begin
            buffer <= buffer | (aligned >> fill);
            fill   <= fill + FILL_W'(zc);
          end else if (dec_valid && dec_ready) begin
            buffer     <= buffer << OUT_W;
            fill       <= (fill >= BEAT_BITS) ? fill - BEAT_BITS : '0;
            beats_sent <= beats_sent + 1'b1;
            if (beats_sent == beats_total - 1'b1) state <= OUT_DONE;
          end
        end

        OUT_DONE: begin
          state <= OUT_IDLE;
        end

        default: state <= OUT_IDLE;
      endcase

      if (state == OUT_IDLE && start) buffer <= '0;
    end
  end

  assign idle = state == OUT_IDLE;
  assign done = state == OUT_DONE;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) start |-> idle);
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_valid && !dec_ready |=> dec_valid && $stable(
      dec
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      metric_valid && !metric_ready |=> metric_valid && $stable(
      metric
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      reading[READ_LATENCY-1] |-> !(dec_valid && dec_ready));
  assert property (@(posedge clk) disable iff (!rst_n) reading[READ_LATENCY-1] |-> fill < 64);
`endif

endmodule
