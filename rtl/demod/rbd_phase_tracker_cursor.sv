// ============================================================================
// rbd_phase_tracker_cursor.sv : symbol choice and emission order of a job
// ============================================================================

module rbd_phase_tracker_cursor
  import rbd_pkg::*;
  import rbd_phase_tracker_pkg::*;
(
    input  job_e                           job,
    input  track_t                         state,
    input  logic          [    DLEN_W-1:0] data_len,
    output block_t                         blocks,
    output pos_t                           position,
    output rbd_sym_kind_e                  kind,
    output logic                           last,
    output turn_t                          reference,
    output logic          [   LOOKAHEAD:0] radius_onehot,
    output block_t                         ring_low,
    output logic          [ RING_BITS-1:0] ring_high,
    output logic                           low_zero,
    output logic          [HALF_POS_W-1:0] anchor,
    output logic          [HALF_POS_W-1:0] target,
    output track_t                         next,
    output logic                           ends_segment
);

  assign blocks = block_count(data_len);

  // Symbol position, kind and measurement reference of the job
  always_comb begin
    position  = '0;
    kind      = SYM_DATA;
    last      = 1'b0;
    reference = EIGHTH_TURN;
    if (job == JOB_MEASURE) begin
      if (state.m_preamble) begin
        position  = pos_t'(state.m_index);
        reference = EIGHTH_TURN + QUARTER_TURN * turn_t'(UNIQUE_WORD[2*state.m_index+:2]);
      end else begin
        position = pilot_pos(state.m_block, state.m_index, data_len);
      end
    end else begin
      case (state.e_stage)
        EMIT_PREAMBLE: begin
          position = pos_t'(state.e_index);
          kind     = SYM_PREAMBLE;
        end
        EMIT_FIRST_PILOTS, EMIT_PILOTS: begin
          position = pilot_pos(state.e_block, state.e_index, data_len);
          kind     = SYM_PILOT;
        end
        EMIT_DATA: begin
          position = segment_start(state.e_block) + pos_t'(state.e_index);
          last = state.e_block == blocks - 1'b1 &&
              state.e_index == segment_len(state.e_block, data_len) - 1'b1;
        end
        EMIT_DONE: ;
        default:   ;
      endcase
    end
  end

  // Smoothing radius, limited by the burst ends and by slips on either side
  always_comb begin
    logic   left_ok;
    logic   right_ok;
    block_t j;
    j                = state.e_block;
    radius_onehot    = '0;
    radius_onehot[0] = 1'b1;
    left_ok          = 1'b1;
    right_ok         = 1'b1;
    for (int d = 1; d <= LOOKAHEAD; d++) begin
      left_ok  = left_ok && int'(j) >= d && !state.slips[RING_BITS'(int'(j)-d+1)];
      right_ok = right_ok && int'(j) + d < int'(blocks) && !state.slips[RING_BITS'(int'(j)+d)];
      if (left_ok && right_ok) radius_onehot = RADIUS_ONE << d;
    end
  end

  always_comb begin
    int radius;
    radius = 0;
    for (int d = 0; d <= LOOKAHEAD; d++) if (radius_onehot[d]) radius = d;
    ring_high = RING_BITS'(state.e_block + block_t'(radius));
    ring_low  = state.e_block - block_t'(radius) - 1'b1;
    low_zero  = int'(state.e_block) - radius == 0;
  end

  assign anchor = state.e_block == '0 ? PREAMBLE_CENTRE : pilot_centre(
      state.e_block - 1'b1, data_len
  );
  assign target = pilot_centre(state.e_block, data_len);

  // Emission cursor advance, written back one clock after issue
  always_comb begin
    block_t last_block;
    last_block = blocks - 1'b1;
    next = state;
    ends_segment = state.e_stage == EMIT_DATA &&
        state.e_index == segment_len(state.e_block, data_len) - 1'b1;
    next.e_index = state.e_index + 1'b1;
    case (state.e_stage)
      EMIT_PREAMBLE: begin
        if (state.e_index == PREAMBLE_LAST) begin
          next.e_stage = EMIT_FIRST_PILOTS;
          next.e_index = '0;
          next.e_block = '0;
        end
      end
      EMIT_FIRST_PILOTS: begin
        if (state.e_index == PILOT_LAST) begin
          next.e_index = '0;
          next.e_block = state.e_block + 1'b1;
          if (state.e_block == last_block || state.e_block == block_t'(LOOKAHEAD)) begin
            next.e_stage = EMIT_DATA;
            next.e_block = '0;
          end
        end
      end
      EMIT_DATA: begin
        if (state.e_index == segment_len(state.e_block, data_len) - 1'b1) begin
          next.e_index   = '0;
          next.seg_ready = 1'b0;
          next.s_prev    = state.s_cur;
          if (state.e_block == last_block) begin
            next.e_stage = EMIT_DONE;
          end else if (state.e_block + block_t'(LOOKAHEAD + 1) <= last_block) begin
            next.e_stage = EMIT_PILOTS;
            next.e_block = state.e_block + block_t'(LOOKAHEAD + 1);
          end else begin
            next.e_block = state.e_block + 1'b1;
          end
        end
      end
      EMIT_PILOTS: begin
        if (state.e_index == PILOT_LAST) begin
          next.e_index = '0;
          next.e_stage = EMIT_DATA;
          next.e_block = state.e_block - block_t'(LOOKAHEAD);
        end
      end
      EMIT_DONE: ;
      default:   ;
    endcase
  end

endmodule
