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
  localparam int COEF_W = SAMPLE_W + 5;
  localparam int Y6_W = SAMPLE_W + 7;
  localparam int GAIN_W = 16;
  localparam int GAIN_SHIFT_W = 5;
  localparam int ERROR_W = 2 * SAMPLE_W + 3;
  localparam int LOOP_W = 24;
  localparam int TAPS = 5;
  localparam int CHAINS = 4;  // on-time I and Q, mid-point I and Q
  localparam int SLOTS = 4;  // ring words held per context
  localparam int STORE_INDEX_W = $clog2(SLOTS);
  localparam int AHEAD_W = $clog2(SLOTS + 1);

  // The first tap sits this far before the on-time base sample
  localparam logic [SCOUNT_W-1:0] BASE_BACK = 2;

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
  // Per-context state
  // ==========================================================================

  // Written back when the symbol's timing error is known
  typedef struct packed {
    logic [SCOUNT_W-1:0]      position;
    logic [POS_FRAC-1:0]      fraction;
    logic signed [LOOP_W-1:0] integrator;
    sample_t                  prev_i;
    sample_t                  prev_q;
    count_t                   count;
    power_t                   square;
  } loop_t;

  // Job fields that travel down the pipeline
  typedef struct packed {
    rbd_tag_t   tag;
    logic [3:0] kp_shift;
    logic [3:0] ki_shift;
    loop_t      loop;
  } side_t;

endpackage
