// ============================================================================
// rbd_dematcher_tail.sv : zero fill after the last beat of a burst
// ============================================================================

module rbd_dematcher_tail
  import rbd_pkg::*;
  import rbd_decode_pkg::*;
  import rbd_dematcher_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 tail_valid,
    output logic                 tail_ready,
    input  rbd_dematcher_tail_t  tail,
    output logic                 fill_valid,
    input  logic                 fill_ready,
    output rbd_dematcher_flush_t fill,
    output logic                 job_push,
    input  logic                 job_room,
    output rbd_dematcher_tail_t  job_entry
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int TAIL_FIFO_DEPTH = 4;
  localparam int CHUNK_SLOT_W = $clog2(CHUNK_LLRS);
  localparam int TAIL_LEVEL_W = $clog2(TAIL_FIFO_DEPTH + 1);
  localparam logic [TAIL_LEVEL_W-1:0] TAIL_LEVEL_MAX = TAIL_LEVEL_W'(TAIL_FIFO_DEPTH);
  localparam int LOAD_CHUNKS_LOG2 = $clog2(LOAD_LLRS / CHUNK_LLRS);
  localparam int LOAD_LLRS_LOG2 = $clog2(LOAD_LLRS);
  localparam logic [NCB_W-1:0] ROW_ROUND = NCB_W'(LOAD_LLRS - 1);

  // ==========================================================================
  // Tail queue
  // ==========================================================================

  // The loader reads whole rows of 32 LLRs up to the end of the last column
  // in use, and columns 0 to 13 at least, so every chunk it can reach is
  // written here. Filler chunks are never written by the streams and would
  // otherwise keep the previous owner's words.
  typedef enum logic [2:0] {
    TAIL_IDLE,
    TAIL_COLUMN,
    TAIL_END,
    TAIL_FILL,
    TAIL_FILLER,
    TAIL_MARK
  } tail_state_e;

  tail_state_e                            tail_state;
  logic                                   tail_out_valid;
  logic                                   tail_out_ready;
  rbd_dematcher_tail_t                    tail_out;
  rbd_dematcher_tail_t                    tail_job;
  rbd_position_t                          tail_last;
  rbd_position_t                          tail_column;
  rbd_chunk_index_t                       tail_chunk;
  rbd_chunk_index_t                       tail_end;
  rbd_chunk_index_t                       tail_filler_left;
  logic                                   fill_fire;
  logic                [TAIL_LEVEL_W-1:0] tail_level;
  rbd_position_t                          last_index;

  rbd_fifo #(
      .T    (rbd_dematcher_tail_t),
      .DEPTH(TAIL_FIFO_DEPTH)
  ) u_tail_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (tail_valid),
      .in_ready (tail_ready),
      .in_data  (tail),
      .out_valid(tail_out_valid),
      .out_ready(tail_out_ready),
      .out_data (tail_out),
      .level    (tail_level)
  );

  assign tail_out_ready = tail_state == TAIL_IDLE;
  assign last_index     = POSITION_W'(tail_out.desc.code.e) - 1'b1;

  // ==========================================================================
  // Fill sequence
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_state <= TAIL_IDLE;
    end else begin
      case (tail_state)
        TAIL_IDLE:   if (tail_out_valid) tail_state <= TAIL_COLUMN;
        TAIL_COLUMN: if (tail_column > tail_last) tail_state <= TAIL_END;
        TAIL_END:    tail_state <= TAIL_FILL;
        TAIL_FILL:   if (tail_chunk >= tail_end) tail_state <= TAIL_FILLER;
        TAIL_FILLER: if (tail_filler_left == '0) tail_state <= TAIL_MARK;
        TAIL_MARK:   if (fill_fire) tail_state <= TAIL_IDLE;
        default:     tail_state <= TAIL_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    case (tail_state)
      TAIL_IDLE: begin
        tail_job <= tail_out;
        tail_column <= POSITION_W'({tail_out.desc.code.zc, 3'b000}) +
            POSITION_W'({tail_out.desc.code.zc, 2'b00});
        if (POSITION_W'(tail_out.desc.code.e) > tail_out.desc.pass_length) begin
          tail_last <= tail_out.desc.code.ncb - 1'b1;
        end else if (CHUNK_INDEX_W'(last_index >> CHUNK_SLOT_W) >= tail_out.desc.filler_chunk) begin
          tail_last <= last_index + POSITION_W'(tail_out.desc.code.filler);
        end else begin
          tail_last <= last_index;
        end
      end
      TAIL_COLUMN: begin
        if (tail_column <= tail_last)
          tail_column <= tail_column + POSITION_W'(tail_job.desc.code.zc);
      end
      TAIL_END: begin
        tail_chunk <= CHUNK_INDEX_W'(tail_last >> CHUNK_SLOT_W) + 1'b1;
        tail_end <= CHUNK_INDEX_W'(
            ((tail_column + ROW_ROUND) >> LOAD_LLRS_LOG2) << LOAD_CHUNKS_LOG2);
        tail_filler_left <= tail_job.desc.filler_chunks;
      end
      TAIL_FILL: begin
        if (fill_fire) tail_chunk <= tail_chunk + 1'b1;
        else if (tail_chunk >= tail_end) tail_chunk <= tail_job.desc.filler_chunk;
      end
      TAIL_FILLER: begin
        if (fill_fire) begin
          tail_chunk       <= tail_chunk + 1'b1;
          tail_filler_left <= tail_filler_left - 1'b1;
        end
      end
      TAIL_MARK: ;
      default:   ;
    endcase
  end

  // ==========================================================================
  // Zero chunks and the job marker
  // ==========================================================================

  always_comb begin
    fill        = '0;
    fill.tag    = tail_job.tag;
    fill.chunk  = tail_chunk;
    fill.marker = tail_state == TAIL_MARK;
  end

  assign fill_valid = (tail_state == TAIL_FILL && tail_chunk < tail_end) ||
      (tail_state == TAIL_FILLER && tail_filler_left != '0) ||
      (tail_state == TAIL_MARK && job_room);
  assign fill_fire = fill_valid && fill_ready;
  assign job_push = fill_fire && tail_state == TAIL_MARK;
  assign job_entry = tail_job;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_tail_level :
  assert property (@(posedge clk) disable iff (!rst_n) tail_level <= TAIL_LEVEL_MAX);
`endif

endmodule
