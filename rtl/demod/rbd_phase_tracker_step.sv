// ============================================================================
// rbd_phase_tracker_step.sv : block phase, slip test and tracking state update
// ============================================================================

module rbd_phase_tracker_step
  import rbd_pkg::*;
  import rbd_phase_tracker_pkg::*;
(
    input  job_e                  job,
    input  track_t                state,
    input  acc_t                  acc_x,
    input  acc_t                  acc_y,
    input  unwrap_t               predicted,
    input  unwrap_t               slow_predicted,
    input  turn_t                 angle,
    input  block_t                blocks,
    input  rbd_mod_e              modulation,
    output track_t                next,
    output logic                  block_end,
    output unwrap_t               block_phase
);

  turn_t threshold;

  always_comb begin
    case (modulation)
      MOD_QPSK:   threshold = SLIP_QPSK;
      MOD_8PSK:   threshold = SLIP_8PSK;
      MOD_16APSK: threshold = SLIP_16APSK;
      default:    threshold = SLIP_QPSK;
    endcase
  end

  logic signed [PHASE_W-1:0] step;
  logic signed [PHASE_W-1:0] deviation;
  logic signed [PHASE_W-1:0] slow_deviation;
  logic                      pending;
  logic                      over;
  logic                      agree;
  logic                      settle;
  logic                      confirm;
  logic                      extend;
  logic                      start;
  logic                      last;
  logic                      decisive;
  logic                      accept;
  logic                      trusted;
  turn_t                     slow_ahead;
  turn_t                     slow_behind;
  turn_t                     magnitude;
  logic signed [PHASE_W:0]   change_clipped;
  logic signed [PHASE_W:0]   change_measured;
  logic signed [PHASE_W:0]   spread_change;
  turn_t                     slip_step;
  logic        [PHASE_W+1:0] spread_wide;
  logic        [PHASE_W+1:0] threshold_wide;
  logic        [PHASE_W+1:0] margin;
  logic        [PHASE_W+1:0] level;
  logic        [PHASE_W+2:0] total_level;
  pend_sum_t                 total;
  logic signed [PHASE_W+3:0] total_wide;
  logic signed [PHASE_W+3:0] total_limit;
  logic        [        1:0] spread_shift;

  assign slip_step = threshold << 1;
  assign block_end   = job == JOB_MEASURE &&
      (state.m_preamble ? state.m_index == PREAMBLE_LAST :
                                   state.m_index == PILOT_LAST);
  assign step = signed'(angle - turn_t'(state.phase_last));
  assign block_phase = state.phase_last + unwrap_t'(step);
  assign last = state.m_block == blocks - 1'b1;

  // Deviations from the fast and slow predictions
  assign deviation = signed'(angle - turn_t'(predicted));
  assign slow_ahead = angle - turn_t'(slow_predicted);
  assign slow_behind = turn_t'(slow_predicted) - angle;
  assign slow_deviation = signed'(slow_ahead);
  assign pending = state.pend != '0;

  // Spread and slip level
  // The spread is taken on the slow track, whose own error adds less to the
  // block noise than the fast track's. It settles with weights 1/2 and 1/4
  // over the first blocks, because a short burst has few blocks to learn it
  // from.
  // Both subtractions are formed side by side, so that neither the
  // magnitude nor the clip adds a carry chain to the spread update
  assign magnitude = slow_deviation < 0 ? slow_behind : slow_ahead;
  assign change_clipped = signed'({1'b0, slip_step}) - signed'({1'b0, state.spread});
  assign change_measured = signed'({1'b0, magnitude}) - signed'({1'b0, state.spread});
  assign spread_change = magnitude > slip_step ? change_clipped : change_measured;
  assign spread_wide = {2'b0, state.spread};
  assign threshold_wide = {2'b0, threshold};
  assign margin = spread_wide << 1;
  assign level = threshold_wide + margin;
  assign total_level = state.pend == 2'd2 ? {1'b0, level} + {level, 1'b0} : {level, 1'b0};
  assign trusted = margin + spread_wide < threshold_wide;
  assign spread_shift = state.m_block <= block_t'(1) ? 2'd1 :
      state.m_block <= block_t'(3) ? 2'd2 : 2'd3;

  // Candidate and step test
  // The candidate is found on the fast track. Its block and the next two are
  // then averaged against the slow track, and the slip is taken when the
  // mean clears the threshold by two spreads.
  assign total = state.pend_sum + pend_sum_t'(slow_deviation);
  assign over = trusted && (deviation > signed'(threshold) || deviation < -signed'(threshold));
  assign agree = pending && (deviation < 0) == state.pend_negative;
  assign settle = agree && (state.pend == 2'd2 || last);
  assign total_wide = signed'({{2{total[PHASE_W+1]}}, total});
  assign total_limit = signed'({1'b0, total_level});
  assign decisive = total_wide > total_limit || total_wide < -total_limit;
  assign confirm = settle && decisive;
  assign extend = agree && !settle;
  assign start = over && !pending && !last && state.gap != 2'd3 && state.m_block >= block_t'(3);
  assign accept = !(start || extend || confirm);

  always_comb begin
    block_t last_block;
    last_block = blocks - 1'b1;
    next       = state;
    case (job)
      JOB_MEASURE: begin
        next.acc_x   = acc_x;
        next.acc_y   = acc_y;
        next.m_index = state.m_index + 1'b1;
        if (block_end) begin
          next.acc_x   = '0;
          next.acc_y   = '0;
          next.m_index = '0;
          if (state.m_preamble) begin
            next.m_preamble     = 1'b0;
            next.phase_preamble = unwrap_t'(signed'(angle));
            next.phase_last     = unwrap_t'(signed'(angle));
            next.track          = unwrap_t'(signed'(angle));
            next.slow_track     = unwrap_t'(signed'(angle));
            next.gap            = 2'd1;
            next.spread         = threshold >> 2;
          end else begin
            next.phase_last                       = block_phase;
            next.prefix                           = state.prefix + prefix_t'(block_phase);
            next.slips[RING_BITS'(state.m_block)] = 1'b0;
            if (confirm) next.slips[RING_BITS'(state.m_block-block_t'(state.pend))] = 1'b1;
            next.slip_count = state.slip_count + 8'(confirm);
            next.pend = start ? 2'd1 : extend ? state.pend + 1'b1 : 2'd0;
            if (start) next.pend_negative = deviation < 0;
            if (start) next.pend_sum = pend_sum_t'(slow_deviation);
            if (extend) next.pend_sum = total;
            if (start || extend) begin
              next.gap = state.gap + 1'b1;
            end else begin
              next.gap        = 2'd1;
              next.track      = block_phase;
              next.slow_track = block_phase;
            end
            if (accept && state.m_block != '0) begin
              next.track      = predicted + (unwrap_t'(deviation) >>> 1);
              next.slow_track = slow_predicted + (unwrap_t'(slow_deviation) >>> 2);
              next.drift      = state.drift + (deviation >>> 3);
              next.spread     = turn_t'(signed'({1'b0, state.spread}) +
                  (spread_change >>> spread_shift));
            end
            next.m_block = state.m_block + 1'b1;
            if (state.m_block == last_block) next.m_done = 1'b1;
          end
        end
      end
      JOB_SETUP, JOB_EMIT: ;
      default: ;
    endcase
  end

endmodule
