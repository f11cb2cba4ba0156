// ============================================================================
// rbd_phase_tracker_pkg.sv : phase tracker state, constants and burst geometry
// ============================================================================

package rbd_phase_tracker_pkg;

  import rbd_pkg::*;

  // ==========================================================================
  // Sizes and constants
  // ==========================================================================

  localparam int POS_W = SYMLEN_W;
  localparam int BLOCK_W = 7;
  localparam int RING = 16;
  localparam int RING_BITS = $clog2(RING);
  localparam int UNWRAP_W = PHASE_W + 4;  // turns, Q4.16
  localparam int PREFIX_W = UNWRAP_W + BLOCK_W;
  localparam int ACC_W = SAMPLE_W + 8;
  // Interpolation slope in 2^-32 turns per half symbol. It holds a step of
  // two turns across a full segment and 67 degrees across the shortest one.
  localparam int SLOPE_W = UNWRAP_W + 8;
  localparam int RECIP_W = 17;
  localparam int HALF_POS_W = POS_W + 2;
  localparam int LOOKAHEAD = 4;
  localparam int SEGMENT_STRIDE = SEGMENT_SYMBOLS + PILOT_SYMBOLS;
  localparam int MAX_SPAN = 2 * (PREAMBLE_SYMBOLS + SEGMENT_SYMBOLS) + 2;

  typedef logic signed [UNWRAP_W-1:0] unwrap_t;
  typedef logic signed [PREFIX_W-1:0] prefix_t;
  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic [PHASE_W-1:0] turn_t;
  typedef logic [POS_W-1:0] pos_t;
  typedef logic [BLOCK_W-1:0] block_t;
  typedef logic signed [PHASE_W+1:0] pend_sum_t;

  localparam logic [DLEN_W-1:0] SEGMENT_ROUND = DLEN_W'(SEGMENT_SYMBOLS - 1);
  localparam logic [5:0] PREAMBLE_LAST = 6'(PREAMBLE_SYMBOLS - 1);
  localparam logic [5:0] PILOT_LAST = 6'(PILOT_SYMBOLS - 1);
  localparam logic [BLOCK_W:0] LOOKAHEAD_WIDE = (BLOCK_W + 1)'(LOOKAHEAD);
  localparam logic [LOOKAHEAD:0] RADIUS_ONE = 1;

  // Reference angles in turns: pi/4 for the pilots and pi/4 + q pi/2 for the
  // preamble
  localparam turn_t EIGHTH_TURN = turn_t'(1 << (PHASE_W - 3));
  localparam turn_t QUARTER_TURN = turn_t'(1 << (PHASE_W - 2));

  // Slip thresholds, half the phase ambiguity of each constellation
  localparam turn_t SLIP_QPSK = turn_t'(1 << (PHASE_W - 3));
  localparam turn_t SLIP_8PSK = turn_t'(1 << (PHASE_W - 4));
  localparam turn_t SLIP_16APSK = turn_t'(((1 << PHASE_W) + 12) / 24);

  // 1 / (2r + 1) in Q.16 for the smoothing radius r
  localparam logic [LOOKAHEAD:0][16:0] WINDOW_INVERSE = {
    17'd7282, 17'd9362, 17'd13107, 17'd21845, 17'd65536
  };

  // 2^16 / span for phase interpolation, span in half symbols
  function automatic logic [MAX_SPAN:0][RECIP_W-1:0] span_table();
    logic [MAX_SPAN:0][RECIP_W-1:0] table_value;
    table_value[0] = '0;
    for (int span = 1; span <= MAX_SPAN; span++) begin
      table_value[span] = RECIP_W'(unsigned'(((1 << 16) + span / 2) / span));
    end
    return table_value;
  endfunction

  localparam logic [MAX_SPAN:0][RECIP_W-1:0] SPAN_INVERSE = span_table();

  // ==========================================================================
  // Jobs and emission stages
  // ==========================================================================

  typedef enum logic [1:0] {
    JOB_MEASURE,
    JOB_SETUP,
    JOB_EMIT
  } job_e;

  typedef enum logic [2:0] {
    EMIT_PREAMBLE,
    EMIT_FIRST_PILOTS,
    EMIT_DATA,
    EMIT_PILOTS,
    EMIT_DONE
  } emit_e;

  // ==========================================================================
  // Per-context tracking state in RAM
  // ==========================================================================

  // The emit word is rewritten by each emit job one clock after issue; the
  // measure word travels with its job through both CORDICs
  typedef struct packed {
    emit_e      e_stage;
    block_t     e_block;
    logic [5:0] e_index;
    unwrap_t    s_prev;
  } emit_word_t;

  typedef struct packed {
    logic                      m_done;
    logic                      m_preamble;
    block_t                    m_block;
    logic [5:0]                m_index;
    acc_t                      acc_x;
    acc_t                      acc_y;
    unwrap_t                   phase_preamble;
    unwrap_t                   phase_last;
    logic signed [PHASE_W-1:0] drift;
    prefix_t                   prefix;
    logic [RING-1:0]           slips;
    logic [7:0]                slip_count;
    unwrap_t                   track;
    unwrap_t                   slow_track;
    logic [1:0]                gap;
    logic [1:0]                pend;
    logic                      pend_negative;
    pend_sum_t                 pend_sum;
    turn_t                     spread;
  } measure_word_t;

  typedef struct packed {
    logic                      m_done;
    logic                      m_preamble;
    block_t                    m_block;
    logic [5:0]                m_index;
    acc_t                      acc_x;
    acc_t                      acc_y;
    unwrap_t                   phase_preamble;
    unwrap_t                   phase_last;
    logic signed [PHASE_W-1:0] drift;
    prefix_t                   prefix;
    logic [RING-1:0]           slips;
    logic [7:0]                slip_count;
    unwrap_t                   track;
    unwrap_t                   slow_track;
    logic [1:0]                gap;
    logic [1:0]                pend;
    logic                      pend_negative;
    pend_sum_t                 pend_sum;
    turn_t                     spread;
    emit_e                     e_stage;
    block_t                    e_block;
    logic [5:0]                e_index;
    logic                      seg_ready;
    logic                      seg_slip;
    unwrap_t                   s_prev;
    unwrap_t                   s_cur;
    logic signed [SLOPE_W-1:0] slope;
  } track_t;

  localparam int EMIT_WORD_W = $bits(emit_word_t);
  localparam int MEASURE_WORD_W = $bits(measure_word_t);

  // ==========================================================================
  // Burst geometry
  // ==========================================================================

  function automatic block_t block_count(logic [DLEN_W-1:0] data_len);
    return block_t'((data_len + SEGMENT_ROUND) >> $clog2(SEGMENT_SYMBOLS));
  endfunction

  // Data symbols in segment k
  function automatic logic [5:0] segment_len(block_t k, logic [DLEN_W-1:0] data_len);
    block_t last;
    last = block_count(data_len) - 1'b1;
    if (k == last) return 6'(data_len - (DLEN_W'(last) << $clog2(SEGMENT_SYMBOLS)));
    return 6'(SEGMENT_SYMBOLS);
  endfunction

  function automatic pos_t segment_start(block_t k);
    return pos_t'(PREAMBLE_SYMBOLS) + pos_t'(k) * pos_t'(SEGMENT_STRIDE);
  endfunction

  function automatic pos_t pilot_pos(block_t k, logic [5:0] index, logic [DLEN_W-1:0] data_len);
    return segment_start(k) + pos_t'(segment_len(k, data_len)) + pos_t'(index);
  endfunction

  // Centre of pilot block k in half symbols
  function automatic logic [HALF_POS_W-1:0] pilot_centre(block_t k, logic [DLEN_W-1:0] data_len);
    return (HALF_POS_W'(pilot_pos(k, 6'd0, data_len)) << 1) + 1'b1;
  endfunction

  localparam logic [HALF_POS_W-1:0] PREAMBLE_CENTRE = HALF_POS_W'(PREAMBLE_SYMBOLS - 1);

  // Track phase carried over gap blocks by the drift
  function automatic unwrap_t predict(unwrap_t phase, logic signed [PHASE_W-1:0] drift,
                                      logic [1:0] gap);
    return phase + (gap[0] ? unwrap_t'(drift) : unwrap_t'(0)) +
        (gap[1] ? unwrap_t'(drift) <<< 1 : unwrap_t'(0));
  endfunction

endpackage
