// ============================================================================
// rbd_ldpc_pkg.sv : decoder internal widths and control bundles
// ============================================================================

package rbd_ldpc_pkg;

  import rbd_pkg::*;

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int GROUPS = RBD_CFG_DEFAULT.LANE_GROUPS;
  localparam int GROUP_LANES = RBD_CFG_DEFAULT.Z_MAX / RBD_CFG_DEFAULT.LANE_GROUPS;
  localparam int SLOTS = 2;
  localparam int BANKS = 2;

  localparam int COLUMN_W = 6;
  localparam int ROW_W = 6;
  localparam int POSITION_W = 4;
  localparam int SHIFT_W = ZC_W;
  localparam int GROUP_W = $clog2(GROUPS);

  localparam int APP_W = RBD_CFG_DEFAULT.Q_W;
  localparam int MAG_W = APP_W - 1;
  localparam int NORM_W = RBD_CFG_DEFAULT.R_W - 1;
  localparam int NORM_FACTOR_W = 3;
  localparam int DEGREE_MAX = 10;

  // SECDED words that a group reads in one clock: an APP column, a check
  // message row and a hard decision column. All but one of them can be
  // dropped as merged, and each group can lose its held event as well.
  localparam int GROUP_READ_WORDS = 2 * GROUP_LANES * APP_W / 32 + GROUP_LANES;
  localparam int MERGED_W = $clog2(GROUP_READ_WORDS);
  localparam int DECODER_LOST_W = MEM_LOST_W;

  localparam int APP_MAX = 127;
  localparam int NORM_MAX = 31;

  // Compressed check message of one lane
  typedef struct packed {
    logic [NORM_W-1:0]     min1;
    logic [NORM_W-1:0]     min2;
    logic [POSITION_W-1:0] index;
    logic [DEGREE_MAX-1:0] signs;
  } rbd_ldpc_check_t;

  localparam int CHECK_MSG_W = $bits(rbd_ldpc_check_t);

  // ==========================================================================
  // Control bundle from a job's leading group to every group of its gang
  // ==========================================================================

  typedef struct packed {
    logic                  valid;
    logic [COLUMN_W-1:0]   column;
    logic [POSITION_W-1:0] position;
    logic [ROW_W-1:0]      row;
    logic [SHIFT_W-1:0]    shift;
    logic                  bank;
    logic                  first;
    logic                  last;
    logic                  fresh;     // first iteration, old messages are zero
  } rbd_ldpc_read_t;

  typedef struct packed {
    logic                  valid;
    logic [COLUMN_W-1:0]   column;
    logic [POSITION_W-1:0] position;
    logic [ROW_W-1:0]      row;
    logic [SHIFT_W-1:0]    shift;     // reverse shift back to column order
    logic [POSITION_W-1:0] degree;
    logic                  bank;
    logic                  first;
    logic                  last;
  } rbd_ldpc_write_t;

  typedef struct packed {
    rbd_ldpc_read_t           read;
    rbd_ldpc_write_t          write;
    logic                     flush;
    logic [NORM_FACTOR_W-1:0] norm_factor;
  } rbd_ldpc_bundle_t;

  // Per-group job placement, latched when a job starts decoding
  typedef struct packed {
    logic               slot;
    logic [GROUP_W-1:0] leader;
    logic [GROUP_W-1:0] member;  // position of this group in the gang
    logic [1:0]         span;    // 0 alone, 1 pair, 2 all four
    logic [ZC_W-1:0]    zc;
  } rbd_ldpc_place_t;

endpackage
