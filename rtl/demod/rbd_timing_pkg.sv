// ============================================================================
// rbd_timing_pkg.sv : timing engine widths and per-context state
// ============================================================================

package rbd_timing_pkg;

  import rbd_pkg::*;

  // ==========================================================================
  // Widths
  // ==========================================================================

  localparam int WORD_W = SCOUNT_W - 2;
  localparam int POS_FRAC = 16;
  localparam int MU_W = 12;
  localparam int POW_FRAC = 16;
  // The Farrow coefficients times six reach 12 times a sample at most
  localparam int COEF_W = SAMPLE_W + 4;
  localparam int Y6_W = SAMPLE_W + 7;
  localparam int GAIN_W = 16;
  localparam int GAIN_SHIFT_W = 5;
  localparam int ERROR_W = 2 * SAMPLE_W + 3;
  localparam int LOOP_W = 24;
  localparam int TAPS = 5;
  localparam int CHAINS = 4;  // on-time I and Q, mid-point I and Q
  localparam int SLOTS = 4;  // ring words held per context
  localparam int STORE_INDEX_W = $clog2(SLOTS);
  localparam int STORE_SAMPLE_W = STORE_INDEX_W + 2;
  localparam int AHEAD_W = $clog2(SLOTS + 1);

  // Low bits of the burst end kept with the loop state. A tap lies within
  // 2L + 2 samples of the end, so these bits decide on which side it lies.
  localparam int END_W = SYMLEN_W + 3;

  // The first tap sits this far before the on-time base sample
  localparam logic [SCOUNT_W-1:0] BASE_BACK = 2;

  // Clocks from a job's issue to its state read, and from the read to the
  // write-back of its update
  localparam int STATE_READ_LATENCY = 3;
  localparam int STATE_WRITE_STAGE = 10;

  // A context issues at most once in this many clocks
  localparam int CONTEXT_SPACING = 8;

  typedef logic signed [SAMPLE_W-1:0] sample_t;
  typedef logic signed [COEF_W-1:0] coef_t;
  typedef logic signed [Y6_W-1:0] y6_t;
  typedef logic [WORD_W-1:0] word_t;
  typedef logic [SYMLEN_W-1:0] count_t;
  typedef logic [POW_FRAC-1:0] power_t;
  typedef logic [AHEAD_W-1:0] ahead_t;

  // The square and cube of the fraction are kept in Q16, wider than the
  // fraction, so that their truncation stays well below one sample LSB
  function automatic power_t fraction_square(logic [MU_W-1:0] mu);
    logic [2*MU_W-1:0] square;
    square = (2 * MU_W)'(mu) * (2 * MU_W)'(mu);
    return power_t'(square >> (2 * MU_W - POW_FRAC));
  endfunction

  // Ring word that holds the first tap of a strobe
  function automatic word_t first_word(logic [SCOUNT_W-1:0] position);
    logic [SCOUNT_W-1:0] first;
    first = position - BASE_BACK;
    return word_t'(first >> 2);
  endfunction

  // ==========================================================================
  // Loop state word
  // ==========================================================================

  // Moved by every symbol
  typedef struct packed {
    logic [SCOUNT_W-1:0]      position;
    logic [POS_FRAC-1:0]      fraction;
    logic signed [LOOP_W-1:0] integrator;
    sample_t                  prev_i;
    sample_t                  prev_q;
    count_t                   count;
    power_t                   square;
  } loop_t;

  // Fixed when the context is allocated
  typedef struct packed {
    count_t                  length;
    logic [END_W-1:0]        end_sample;
    logic [3:0]              kp_shift;
    logic [3:0]              ki_shift;
    logic [GAIN_W-1:0]       gain;
    logic [GAIN_SHIFT_W-1:0] shift;
  } burst_t;

  typedef struct packed {
    burst_t burst;
    loop_t  loop;
  } state_t;

  // A job's state travels down the pipeline and is written back whole. The
  // allocation's first word travels the same way, marked first.
  typedef struct packed {
    rbd_tag_t tag;
    logic     first;
    burst_t   burst;
    loop_t    loop;
  } side_t;

  // ==========================================================================
  // Fetch state word
  // ==========================================================================

  // Next ring word to request, and the bound on the last tap of the burst
  typedef struct packed {
    word_t               word;
    logic [SCOUNT_W-1:0] reach;
  } fetch_t;

endpackage
