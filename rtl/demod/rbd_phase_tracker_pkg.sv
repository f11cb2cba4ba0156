// ============================================================================
// rbd_phase_tracker_pkg.sv : phase tracker sizes, tables and burst geometry
// ============================================================================

package rbd_phase_tracker_pkg;

  import rbd_pkg::*;

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int POS_W = SYMLEN_W;
  localparam int BLOCK_W = 7;
  localparam int Z_RING = 16;
  localparam int Z_RING_W = $clog2(Z_RING);
  localparam int SEG_RING = 8;
  localparam int SEG_RING_W = $clog2(SEG_RING);
  localparam int Z_W = SAMPLE_W + 1;  // block phasor
  localparam int ZP_W = SAMPLE_W + 6;  // preamble phasor
  localparam int Y_W = Z_W + 1;  // block phasor after the drift rotation
  localparam int SUM_W = 18;  // window sums
  localparam int ENERGY_W = 2 * SAMPLE_W + 5;
  localparam int POWER_W = 2 * ZP_W;
  localparam int PRODUCT_W = 2 * Z_W + 1;
  localparam int DRIFT_W = 36;
  localparam int CLASS_W = 4;
  localparam int CLASSES = 16;
  localparam int SLIP_W = 8;
  localparam int LOOKAHEAD = 4;
  localparam int WINDOW = 2 * LOOKAHEAD + 1;
  localparam int TESTS = LOOKAHEAD;
  localparam int SMOOTHS = LOOKAHEAD + 1;
  localparam int HALF_POS_W = POS_W + 2;
  localparam int SEGMENT_STRIDE = SEGMENT_SYMBOLS + PILOT_SYMBOLS;
  localparam int MAX_SPAN = 2 * (PREAMBLE_SYMBOLS + SEGMENT_SYMBOLS) + 2;
  localparam int INV_W = 17;
  localparam int SLOPE_W = PHASE_W + INV_W + 1;
  localparam int SHAPE_W = 14;
  localparam int SIGMA_W = 16;

  typedef logic [PHASE_W-1:0] turn_t;
  typedef logic [POS_W-1:0] pos_t;
  typedef logic [BLOCK_W-1:0] block_t;
  typedef logic signed [Z_W-1:0] z_t;
  typedef logic signed [Y_W-1:0] y_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [DRIFT_W-1:0] drift_sum_t;
  typedef logic [CLASS_W-1:0] class_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;

  // ==========================================================================
  // Set-up jobs in flight
  // ==========================================================================

  localparam int SLOTS = 8;
  localparam int JOB_SLOT_W = $clog2(SLOTS);
  localparam int BANKS = 4;
  localparam int BANK_W = $clog2(BANKS);

  typedef logic [JOB_SLOT_W-1:0] slot_t;

  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    rbd_tag_t         tag;
    block_t           newest;
    block_t           first;
    logic             last;
    turn_t            drift;
    class_t           esn0_class;
    logic [3:0]       products;
    block_t           last_slip;
    logic [SLIP_W-1:0] slips;
    rbd_mod_e         modulation;
  } desc_t;

  // ==========================================================================
  // Slip margin constants
  // ==========================================================================

  localparam real PI = 3.14159265358979323846;
  localparam int W_DRIFT = 512;
  localparam real Z_FALSE = 5.0;
  localparam real Z_MISS = 2.33;
  localparam real V_PRIOR = 0.106;
  localparam real Q_PN = 6.5e-4;
  localparam real PRIOR_PN = 0.637;
  localparam int NOISE_W = 25;
  localparam int MARGIN_SQUARE_W = 28;

  // Es/N0 class thresholds R(j) = 65536 rho / (1 + rho), rho from -2 dB in 2 dB steps
  function automatic logic [CLASSES-2:0][15:0] class_table();
    logic [CLASSES-2:0][15:0] table_value;
    for (int j = 0; j < CLASSES - 1; j++) begin
      real rho;
      rho            = $pow(10.0, real'(2 * j - 2) / 10.0);
      table_value[j] = 16'(unsigned'($rtoi(65536.0 * rho / (1.0 + rho) + 0.5)));
    end
    return table_value;
  endfunction

  // Margin per class in turns, Q0.16, before the window shape
  function automatic logic [CLASSES-1:0][SIGMA_W-1:0] sigma_table();
    logic [CLASSES-1:0][SIGMA_W-1:0] table_value;
    for (int e = 0; e < CLASSES; e++) begin
      real rho;
      rho = $pow(10.0, real'(e == 0 ? -4 : 2 * e - 4) / 10.0);
      table_value[e] = SIGMA_W
          '(unsigned'($rtoi(Z_FALSE * 65536.0 / (2.0 * PI) * $sqrt(1.0 / (4.0 * rho)) + 0.5)));
    end
    return table_value;
  endfunction

  // Window shape in Q.12 by left blocks, right blocks and drift products
  function automatic logic [TESTS-1:0][TESTS-1:0][15:0][SHAPE_W-1:0] shape_table();
    logic [TESTS-1:0][TESTS-1:0][15:0][SHAPE_W-1:0] table_value;
    for (int left = 1; left <= TESTS; left++) begin
      for (int right = 1; right <= TESTS; right++) begin
        for (int d = 0; d < 16; d++) begin
          real variance;
          real centre;
          variance = 1.0 / (1.0 / V_PRIOR + real'(d * d) / 2.0);
          centre = real'(left + right) / 2.0;
          table_value[left-1][right-1][d] = SHAPE_W'(unsigned'($rtoi(
              4096.0 * $sqrt(
                  1.0 / real'(left) + 1.0 / real'(right) + centre * centre * variance
              ) + 0.5
          )));
        end
      end
    end
    return table_value;
  endfunction

  // Phase noise walk over both windows and in the drift, in squared margin units
  function automatic logic [TESTS-1:0][TESTS-1:0][15:0][NOISE_W-1:0] phase_noise_table();
    logic [TESTS-1:0][TESTS-1:0][15:0][NOISE_W-1:0] table_value;
    for (int left = 1; left <= TESTS; left++) begin
      for (int right = 1; right <= TESTS; right++) begin
        for (int d = 0; d < 16; d++) begin
          real scale;
          real walk;
          real half;
          real drift;
          scale = Z_FALSE * 65536.0 / (2.0 * PI);
          walk  = 1.0;
          half  = real'(left + right) / 2.0;
          drift = (64.0 * PRIOR_PN + real'(d)) / ((8.0 + real'(d)) * (8.0 + real'(d)));
          for (int m = 1; m < left; m++) walk = walk + real'(m * m) / real'(left * left);
          for (int m = 1; m < right; m++) walk = walk + real'(m * m) / real'(right * right);
          table_value[left-1][right-1][d] =
              NOISE_W'(unsigned'($rtoi(scale * scale * Q_PN * (walk + half * half * drift) + 0.5)));
        end
      end
    end
    return table_value;
  endfunction

  // Largest margin at which a slip of the modulation's angle is still found
  function automatic logic [15:0] limit_of(real turns);
    return 16'(unsigned'($rtoi(65536.0 * turns * Z_FALSE / (Z_FALSE + Z_MISS) + 0.5)));
  endfunction

  localparam logic [CLASSES-2:0][15:0] CLASS_THRESHOLD = class_table();
  localparam logic [CLASSES-1:0][SIGMA_W-1:0] SIGMA = sigma_table();
  localparam logic [TESTS-1:0][TESTS-1:0][15:0][SHAPE_W-1:0] SHAPE = shape_table();
  localparam logic [15:0] LIMIT_QPSK = limit_of(1.0 / 4.0);
  localparam logic [15:0] LIMIT_8PSK = limit_of(1.0 / 8.0);
  localparam logic [15:0] LIMIT_16APSK = limit_of(1.0 / 12.0);
  localparam logic [TESTS-1:0][TESTS-1:0][15:0][NOISE_W-1:0] NOISE = phase_noise_table();

  // Both tables are symmetric in the left and right block counts, so they
  // are kept for the ten pairs with left no larger than right
  localparam int PAIRS = TESTS * (TESTS + 1) / 2;

  function automatic int pair_index(int low, int high);
    return low * (2 * TESTS - 1 - low) / 2 + high;
  endfunction

  function automatic logic [PAIRS-1:0][15:0][SHAPE_W-1:0] shape_pairs();
    logic [PAIRS-1:0][15:0][SHAPE_W-1:0] table_value;
    for (int low = 0; low < TESTS; low++) begin
      for (int high = low; high < TESTS; high++) table_value[pair_index(low, high)] = SHAPE[low][high];
    end
    return table_value;
  endfunction

  function automatic logic [PAIRS-1:0][15:0][NOISE_W-1:0] noise_pairs();
    logic [PAIRS-1:0][15:0][NOISE_W-1:0] table_value;
    for (int low = 0; low < TESTS; low++) begin
      for (int high = low; high < TESTS; high++) table_value[pair_index(low, high)] = NOISE[low][high];
    end
    return table_value;
  endfunction

  function automatic bit tables_symmetric();
    for (int left = 0; left < TESTS; left++) begin
      for (int right = 0; right < TESTS; right++) begin
        if (SHAPE[left][right] != SHAPE[right][left] || NOISE[left][right] != NOISE[right][left])
          return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Pair of each left and right count, in either order
  function automatic logic [TESTS-1:0][TESTS-1:0][3:0] pair_table();
    logic [TESTS-1:0][TESTS-1:0][3:0] table_value;
    for (int left = 0; left < TESTS; left++) begin
      for (int right = 0; right < TESTS; right++) begin
        table_value[left][right] =
            4'(unsigned'(left < right ? pair_index(left, right) : pair_index(right, left)));
      end
    end
    return table_value;
  endfunction

  localparam logic [TESTS-1:0][TESTS-1:0][3:0] PAIR_OF = pair_table();
  localparam logic [PAIRS-1:0][15:0][SHAPE_W-1:0] SHAPE_PAIR = shape_pairs();
  localparam logic [PAIRS-1:0][15:0][NOISE_W-1:0] NOISE_PAIR = noise_pairs();

  // ==========================================================================
  // Interpolation
  // ==========================================================================

  // floor((2^16 + floor(span / 2)) / span), span in half symbols
  function automatic logic [MAX_SPAN:0][INV_W-1:0] span_table();
    logic [MAX_SPAN:0][INV_W-1:0] table_value;
    table_value[0] = '0;
    for (int span = 1; span <= MAX_SPAN; span++) begin
      table_value[span] = INV_W'(unsigned'(((1 << 16) + span / 2) / span));
    end
    return table_value;
  endfunction

  localparam logic [MAX_SPAN:0][INV_W-1:0] SPAN_INVERSE = span_table();

  // Reference angles of the known symbols
  localparam turn_t EIGHTH_TURN = turn_t'(1 << (PHASE_W - 3));
  localparam turn_t QUARTER_TURN = turn_t'(1 << (PHASE_W - 2));

  // ==========================================================================
  // Emission runs
  // ==========================================================================

  typedef enum logic [2:0] {
    PIECE_PREAMBLE,
    PIECE_FIRST,
    PIECE_DATA,
    PIECE_PILOT,
    PIECE_DONE
  } piece_e;

  typedef struct packed {
    logic [CTX_W-1:0]      ctx;
    rbd_tag_t              tag;
    piece_e                piece;
    block_t                block;
    pos_t                  start;
    logic [5:0]            length;
    logic                  burst_end;
    pos_t                  freed;
    logic                  freed_counts;
    logic [HALF_POS_W-1:0] anchor;
    logic [7:0]            span;
  } geometry_t;

  // Burst values every symbol of a run needs
  typedef struct packed {
    logic signed [FREQ_W-1:0]    freq;
    turn_t                       phase0;
    logic        [SREGION_W-1:0] region;
    logic        [SLIP_W-1:0]    slips;
  } burst_t;

  // Interpolation slope of a data segment
  typedef struct packed {
    geometry_t                 geometry;
    burst_t                    burst;
    turn_t                     left;
    turn_t                     right;
    logic                      slip;
    logic signed [SLOPE_W-1:0] slope;
  } run_t;

  // Smoothed phase of a block with the phase of the block before, as the
  // segment ring holds it
  typedef struct packed {
    logic [SLIP_W-1:0] slips;
    logic              slip;
    turn_t             left;
    turn_t             phase;
  } segment_t;

  // ==========================================================================
  // State words
  // ==========================================================================

  // Clocks from a state RAM read to its data, as rbd_state_ram gives them
  function automatic int state_latency(int width);
    int segments;
    int last_w;
    int stored_w;
    segments = (width + 63) / 64;
    last_w   = width - (segments - 1) * 64;
    stored_w = (segments - 1) * 72 + last_w + $clog2(last_w + $clog2(last_w) + 1) + 1;
    return ram_read_latency(stored_w, RBD_CFG_DEFAULT.NUM_CONTEXTS) + 1;
  endfunction

  // Measurement and set-up state of a context
  typedef struct packed {
    logic        [ENERGY_W-1:0] energy;
    logic signed [    ZP_W-1:0] acc_x;
    logic signed [    ZP_W-1:0] acc_y;
    logic signed [    ZP_W-1:0] preamble_x;
    logic signed [    ZP_W-1:0] preamble_y;
    drift_sum_t                 sum_x;
    drift_sum_t                 sum_y;
    logic        [         3:0] products;
    turn_t                      drift;
    class_t                     esn0_class;
    block_t                     last_slip;
    logic        [  SLIP_W-1:0] slips;
  } measure_word_t;

  typedef enum logic [1:0] {
    MEASURE_PRIOR_READ,
    MEASURE_PRIOR,
    MEASURE_JOB_END,
    MEASURE_JOB_START
  } measure_item_e;

  // A measurement state update other than a symbol. A prior carries its sum
  // in x and its drift in angle, a job end its drift product in x and y.
  typedef struct packed {
    measure_item_e              kind;
    rbd_tag_t                   tag;
    drift_sum_t                 x;
    product_t                   y;
    turn_t                      angle;
    block_t                     block;
    class_t                     esn0_class;
    logic        [         2:0] found;
    logic                       last;
    logic                       add;
    logic                       first_slip;
    slot_t                      slot;
  } measure_item_t;

  // Emission state of a context
  typedef struct packed {
    piece_e                      piece;
    block_t                      piece_block;
    block_t                      measured;
    block_t                      set_up;
    logic                        preamble_ready;
    turn_t                       preamble_angle;
    turn_t                       last_phase;
    logic        [DLEN_W-1:0]    data_len;
    logic signed [FREQ_W-1:0]    freq;
    turn_t                       phase0;
    logic        [SREGION_W-1:0] region;
  } emit_word_t;

  typedef enum logic [2:0] {
    ITEM_PICK,
    ITEM_START,
    ITEM_EST,
    ITEM_GRANT,
    ITEM_ANGLE,
    ITEM_SEGMENT
  } emit_item_e;

  // An emission state update. Start carries the data length in value, the
  // estimate its frequency in value and phase at symbol 0 in angle, a grant
  // its region in value, and a segment its slip count in value.
  typedef struct packed {
    emit_item_e       kind;
    rbd_tag_t         tag;
    logic             flag;
    block_t           block;
    turn_t            angle;
    logic [15:0]      value;
  } emit_item_t;

  // Next piece of a context and its block
  function automatic logic [$bits(piece_e)+BLOCK_W-1:0] next_piece_of(piece_e piece, block_t block,
                                                                     block_t blocks);
    piece_e next;
    block_t next_block;
    next       = piece;
    next_block = block;
    case (piece)
      PIECE_PREAMBLE: begin
        next       = PIECE_FIRST;
        next_block = '0;
      end
      PIECE_FIRST: begin
        if (block == blocks - 1'b1 || block == block_t'(LOOKAHEAD)) begin
          next       = PIECE_DATA;
          next_block = '0;
        end else begin
          next_block = block + 1'b1;
        end
      end
      PIECE_DATA: begin
        if (block == blocks - 1'b1) begin
          next = PIECE_DONE;
        end else if (block + block_t'(LOOKAHEAD + 1) <= blocks - 1'b1) begin
          next       = PIECE_PILOT;
          next_block = block + block_t'(LOOKAHEAD + 1);
        end else begin
          next_block = block + 1'b1;
        end
      end
      PIECE_PILOT: begin
        next       = PIECE_DATA;
        next_block = block - block_t'(LOOKAHEAD);
      end
      PIECE_DONE: ;
      default: ;
    endcase
    return {next, next_block};
  endfunction

  // Readiness of the piece a context waits to send
  function automatic logic piece_ready(piece_e piece, block_t block, block_t measured,
                                       block_t set_up, logic preamble_ready);
    case (piece)
      PIECE_PREAMBLE: return preamble_ready;
      PIECE_FIRST:    return measured > block;
      PIECE_DATA:     return set_up > block;
      PIECE_PILOT:    return measured > block;
      PIECE_DONE:     return 1'b0;
      default:        return 1'b0;
    endcase
  endfunction

  // A context is urgent once its region holds about six blocks behind the
  // piece it waits to send, which leaves it about 50 writes of room
  localparam int URGENT_BLOCKS = 6;

  function automatic logic piece_urgent(piece_e piece, block_t block, block_t measured);
    logic [BLOCK_W:0] seen;
    logic [BLOCK_W:0] base;
    seen = {1'b0, measured};
    base = {1'b0, block};
    case (piece)
      PIECE_PREAMBLE: return seen >= (BLOCK_W + 1)'(unsigned'(URGENT_BLOCKS - 2));
      PIECE_FIRST:    return seen >= (BLOCK_W + 1)'(unsigned'(URGENT_BLOCKS));
      PIECE_DATA:     return seen >= base + (BLOCK_W + 1)'(unsigned'(URGENT_BLOCKS));
      PIECE_PILOT:    return seen >= base + (BLOCK_W + 1)'(unsigned'(URGENT_BLOCKS - LOOKAHEAD));
      PIECE_DONE:     return 1'b0;
      default:        return 1'b0;
    endcase
  endfunction

  // A picked piece, for the run preparation
  typedef struct packed {
    rbd_tag_t              tag;
    piece_e                piece;
    block_t                block;
    logic     [DLEN_W-1:0] data_len;
    turn_t                 preamble_angle;
    burst_t                burst;
  } run_request_t;

  // State RAM error of one context
  typedef struct packed {
    rbd_tag_t    tag;
    logic        uncorrectable;
    logic [7:0]  syndrome;
  } state_error_t;

  // ==========================================================================
  // Burst geometry
  // ==========================================================================

  localparam logic [DLEN_W-1:0] SEGMENT_ROUND = DLEN_W'(SEGMENT_SYMBOLS - 1);
  localparam logic [HALF_POS_W-1:0] PREAMBLE_CENTRE = HALF_POS_W'(PREAMBLE_SYMBOLS - 1);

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

  function automatic pos_t pilot_pos(block_t k, logic [DLEN_W-1:0] data_len);
    return segment_start(k) + pos_t'(segment_len(k, data_len));
  endfunction

  // Centre of pilot block k in half symbols
  function automatic logic [HALF_POS_W-1:0] pilot_centre(block_t k, logic [DLEN_W-1:0] data_len);
    return (HALF_POS_W'(pilot_pos(k, data_len)) << 1) + 1'b1;
  endfunction

endpackage
