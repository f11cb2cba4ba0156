// ============================================================================
// rbd_decode_pkg.sv : chunk port types of the LLR pool
// ============================================================================

package rbd_decode_pkg;

  import rbd_pkg::*;

  // ==========================================================================
  // Chunk geometry
  // ==========================================================================

  localparam int CHUNK_LLRS = 8;
  localparam int CHUNK_W = CHUNK_LLRS * CH_LLR_W;
  localparam int CHUNK_INDEX_W = $clog2(int'(RBD_CFG_DEFAULT.LLR_REGION) / CHUNK_LLRS);

  typedef logic [CHUNK_LLRS-1:0][CH_LLR_W-1:0] rbd_chunk_t;

  // Events lost in one clock, up to one per bank and one from the owner check
  localparam int LLR_LOST_W = 3;

  // ==========================================================================
  // Dematcher port
  // ==========================================================================

  // One chunk read or write; chunk c holds positions 8c to 8c+7
  typedef struct packed {
    rbd_tag_t                 tag;
    logic [LREGION_W-1:0]     region;
    logic [CHUNK_INDEX_W-1:0] chunk;
    logic                     write;
    rbd_chunk_t               data;
  } rbd_chunk_req_t;

  // Clocks from an accepted chunk or load request to its answer
  localparam int POOL_LATENCY = 3;

  // Answer to every accepted request, POOL_LATENCY clocks later
  typedef struct packed {
    rbd_tag_t   tag;
    logic       write;
    rbd_chunk_t data;
    logic       error;  // uncorrectable or not owner
  } rbd_chunk_rsp_t;

endpackage
