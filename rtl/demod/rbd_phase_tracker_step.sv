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
    input  unwrap_t               smoothed,
    input  turn_t                 angle,
    input  logic     [DLEN_W-1:0] data_len,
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
  unwrap_t                   predicted;
  logic                      pending;
  logic                      over;
  logic                      agree;
  logic                      confirm;
  logic                      extend;
  logic                      start;
  logic                      slip_here;
  logic                      last;
  block_t                    blocks;

  assign blocks = block_count(data_len);
  assign block_end   = job == JOB_MEASURE &&
      (state.m_preamble ? state.m_index == PREAMBLE_LAST :
                                   state.m_index == PILOT_LAST);
  assign step = signed'(angle - turn_t'(state.phase_last));
  assign block_phase = state.phase_last + unwrap_t'(step);
  assign last = state.m_block == blocks - 1'b1;

  // Slip test. Two pilots give a noisy block phase, so a block is tested
  // against a prediction from the smoothed track and the drift, not against
  // the block before. A block beyond the threshold is a candidate, and the
  // slip is taken only when the next two blocks lie beyond it on the same
  // side. A candidate that is not confirmed is dropped as an outlier. The
  // last blocks of a burst confirm with what is left.
  assign predicted = state.track + (state.gap[0] ? unwrap_t'(state.drift) : unwrap_t'(0))
      + (state.gap[1] ? unwrap_t'(state.drift) <<< 1 : unwrap_t'(0));
  assign deviation = signed'(angle - turn_t'(predicted));
  assign pending = state.pend != '0;
  assign over = deviation > signed'(threshold) || deviation < -signed'(threshold);
  assign agree = pending && over && (deviation < 0) == state.pend_negative;
  assign confirm = agree && (state.pend == 2'd2 || last);
  assign extend = agree && !confirm;
  assign start = over && !agree && !last && state.gap != 2'd3;
  assign slip_here = over && !agree && !start;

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
            next.gap            = 2'd1;
          end else begin
            next.phase_last                       = block_phase;
            next.prefix                           = state.prefix + prefix_t'(block_phase);
            next.slips[RING_BITS'(state.m_block)] = slip_here;
            if (confirm) next.slips[RING_BITS'(state.m_block-block_t'(state.pend))] = 1'b1;
            next.slip_count = state.slip_count + 8'(slip_here) + 8'(confirm);
            next.pend = start ? 2'd1 : extend ? state.pend + 1'b1 : 2'd0;
            if (start) next.pend_negative = deviation < 0;
            if (start || extend) begin
              next.gap = state.gap + 1'b1;
            end else begin
              next.gap   = 2'd1;
              next.track = block_phase;
            end
            if (!over && state.m_block != '0) begin
              next.track = predicted + (unwrap_t'(deviation) >>> 1);
              next.drift = state.drift + (deviation >>> 3);
            end
            next.m_block = state.m_block + 1'b1;
            if (state.m_block == last_block) next.m_done = 1'b1;
          end
        end
      end
      JOB_SETUP: begin
        next.s_cur     = smoothed;
        next.seg_ready = 1'b1;
        next.seg_slip  = state.slips[RING_BITS'(state.e_block)];
      end
      JOB_EMIT: ;
      default:  ;
    endcase
  end

endmodule
