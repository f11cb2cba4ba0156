// ============================================================================
// rbd_dematcher_pkg.sv : dematcher descriptor, stream and chunk types
// ============================================================================

package rbd_dematcher_pkg;

  import rbd_pkg::*;
  import rbd_decode_pkg::*;

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int STREAMS = QM_MAX;
  localparam int POSITION_W = NCB_W;

  typedef logic [POSITION_W-1:0] rbd_position_t;
  typedef logic [CHUNK_INDEX_W-1:0] rbd_chunk_index_t;

  // ==========================================================================
  // Per-context descriptor, written at allocation
  // ==========================================================================

  typedef struct packed {
    logic [CARRIER_W-1:0]        carrier;
    logic [2:0]                  qm;
    rbd_code_t                   code;
    rbd_position_t               pass_length;    // non-filler positions per pass
    rbd_chunk_index_t            chunks;         // pass_length / 8
    rbd_chunk_index_t            filler_chunk;   // first filler chunk
    rbd_chunk_index_t            filler_chunks;
    rbd_position_t [STREAMS-1:0] start;          // first index of each stream
  } rbd_dematcher_desc_t;

  // ==========================================================================
  // Per-stream progress, read and written once per beat
  // ==========================================================================

  typedef struct packed {
    rbd_position_t         index;  // next non-filler index
    rbd_chunk_t            data;
    logic [CHUNK_LLRS-1:0] mask;
  } rbd_dematcher_stream_t;

  typedef rbd_dematcher_stream_t [STREAMS-1:0] rbd_dematcher_state_t;

  // ==========================================================================
  // Chunk queue entry and burst tail
  // ==========================================================================

  typedef struct packed {
    rbd_tag_t              tag;
    logic                  marker;
    logic                  merge;
    rbd_chunk_index_t      chunk;
    rbd_chunk_t            data;
    logic [CHUNK_LLRS-1:0] mask;
  } rbd_dematcher_flush_t;

  typedef struct packed {
    rbd_tag_t            tag;
    rbd_dematcher_desc_t desc;
  } rbd_dematcher_tail_t;

endpackage
