// ============================================================================
// rbd_detect_pkg.sv : preamble detector and estimator shared types
// ============================================================================

package rbd_detect_pkg;

  import rbd_pkg::*;

  // ==========================================================================
  // Window store
  // ==========================================================================

  // A window runs from one sample before the earliest hypothesis to the end of
  // the latest preamble, 161 samples, which never spans more than 41 ring words.
  localparam int WINDOW_WORDS = 41;
  localparam int WORD_INDEX_W = 6;
  localparam int STORE_ADDR_W = WORD_INDEX_W + 1;
  localparam int STORE_DEPTH = 2 ** STORE_ADDR_W;
  localparam int SAMPLE_INDEX_W = 8;
  localparam int WINDOW_EARLY_SAMPLES = 2 * WINDOW_EARLY_SYMBOLS;

  // ==========================================================================
  // Memory events
  // ==========================================================================

  // Both detector stores log under MEM_DETECT. Window store words take
  // addresses from 0, and descriptor segments start at DESC_EVENT_BASE.
  localparam int DESC_SEGMENTS = 3;
  localparam logic [15:0] DESC_EVENT_BASE = 16'h0080;

  // ==========================================================================
  // Correlation widths
  // ==========================================================================

  localparam int HYP_W = 6;
  localparam int PRODUCT_W = 2 * SAMPLE_W + 1;
  localparam int Z_SHIFT = 8;
  localparam int Z_W = PRODUCT_W - Z_SHIFT;
  localparam int CORR_W = Z_W + 6;
  localparam int PHASOR_W = CORR_W + 1;
  localparam int POWER_W = 2 * PHASOR_W;
  localparam int NOISE_W = 16;
  localparam int FACTOR_W = 8;

  // The reference is the noise power times 2^REF_SHIFT, and detect_factor
  // carries four fraction bits.
  localparam int REF_SHIFT = 4;
  localparam int FACTOR_FRAC = 4;
  localparam int THRESHOLD_SHIFT = 2 * REF_SHIFT - FACTOR_FRAC;

  // ==========================================================================
  // Detector to estimator
  // ==========================================================================

  typedef struct packed {
    rbd_tag_t                   tag;
    rbd_desc_t                  desc;
    logic                       bank;
    logic [1:0]                 align;       // store index of the sample before the window
    logic [HYP_W-1:0]           hypothesis;  // 0 to 32, half symbols from the window start
    logic signed [PHASOR_W-1:0] phasor_re;
    logic signed [PHASOR_W-1:0] phasor_im;
    logic [POWER_W-1:0]         power;
    logic [NOISE_W-1:0]         noise;
  } rbd_det_hit_t;

  // ==========================================================================
  // Unique word helpers
  // ==========================================================================

  function automatic logic [1:0] uw_index(input int symbol);
    return UNIQUE_WORD[2*symbol+:2];
  endfunction

  // Weight of the differential product ending at symbol k, as a rotation by
  // j^code that removes the unique word's phase step from symbol k-1 to k
  function automatic logic [1:0] diff_code(input int symbol);
    return uw_index(symbol - 1) - uw_index(symbol);
  endfunction

  // ==========================================================================
  // Estimator datapath
  // ==========================================================================

  localparam int EVEN_SAMPLES = PREAMBLE_SYMBOLS + 2;
  localparam int ODD_SAMPLES = PREAMBLE_SYMBOLS + 1;
  localparam int ROT_W = SAMPLE_W + 1;
  localparam int EST_ACC_W = 32;
  localparam int EST_FREQ_W = 24;
  localparam int LAGS = 3;
  localparam int TAPS = 5;
  localparam int EST_CORDIC_W = 16;
  localparam int EST_TIME_FRAC = 10;
  localparam int EST_OFFSET_W = EST_TIME_FRAC + 5;

  typedef logic signed [SAMPLE_W-1:0] sample_t;
  typedef logic signed [ROT_W-1:0] rot_t;
  typedef logic signed [EST_ACC_W-1:0] est_acc_t;
  typedef logic signed [EST_FREQ_W-1:0] est_freq_t;
  typedef logic [6:0] sample_index_t;
  typedef logic [EST_CORDIC_W:0] est_mag_t;
  typedef logic signed [EST_OFFSET_W-1:0] est_offset_t;

  typedef struct packed {
    rot_t re;
    rot_t im;
  } cplx_t;

  // Multiply by j^(-q), which removes unique word symbol q
  function automatic cplx_t derotate(input sample_t re, input sample_t im, input logic [1:0] q);
    cplx_t out;
    unique case (q)
      2'd0: begin
        out.re = rot_t'(re);
        out.im = rot_t'(im);
      end
      2'd1: begin
        out.re = rot_t'(im);
        out.im = -rot_t'(re);
      end
      2'd2: begin
        out.re = -rot_t'(re);
        out.im = -rot_t'(im);
      end
      2'd3: begin
        out.re = -rot_t'(im);
        out.im = rot_t'(re);
      end
    endcase
    return out;
  endfunction

  function automatic logic [1:0] uw_at(input logic [5:0] position);
    return UNIQUE_WORD[{position, 1'b0}+:2];
  endfunction

endpackage
