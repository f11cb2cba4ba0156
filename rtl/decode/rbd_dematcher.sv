// ============================================================================
// rbd_dematcher.sv : bit deinterleaving and inverse rate matching
// ============================================================================

module rbd_dematcher
  import rbd_pkg::*;
  import rbd_decode_pkg::*;
#(
    parameter rbd_cfg_t CFG         = RBD_CFG_DEFAULT,
    parameter type      llr_beat_t  = rbd_pkg::rbd_llr_beat_t,
    parameter type      job_t       = rbd_pkg::rbd_job_t,
    parameter type      ctx_start_t = rbd_pkg::rbd_ctx_start_t,
    parameter type      chunk_req_t = rbd_decode_pkg::rbd_chunk_req_t,
    parameter type      chunk_rsp_t = rbd_decode_pkg::rbd_chunk_rsp_t
) (
    input  logic            clk,
    input  logic            rst_n,
    input  logic            ctx_start_valid,
    input  ctx_start_t      ctx_start,
    input  logic            kill_valid,
    input  rbd_kill_t       kill,
    input  logic            llr_valid,
    output logic            llr_ready,
    input  llr_beat_t       llr,
    output logic            region_req_valid,
    input  logic            region_req_ready,
    output rbd_region_req_t region_req,
    input  logic            region_grant_valid,
    input  rbd_region_t     region_grant,
    output logic            chunk_req_valid,
    input  logic            chunk_req_ready,
    output chunk_req_t      chunk_req,
    input  logic            chunk_rsp_valid,
    input  chunk_rsp_t      chunk_rsp,
    output logic            job_valid,
    input  logic            job_ready,
    output job_t            job,
    output logic            claim_valid,
    input  logic            claim_ready,
    output rbd_claim_t      claim
);

  // ==========================================================================
  // Sizes and types
  // ==========================================================================

  localparam int CONTEXTS = int'(CFG.NUM_CONTEXTS);
  localparam int STREAMS = QM_MAX;
  localparam int POSITION_W = NCB_W;
  localparam int CHUNK_SLOT_W = $clog2(CHUNK_LLRS);
  localparam int FLUSH_FIFO_DEPTH = 8;
  localparam int TAIL_FIFO_DEPTH = 4;
  localparam int CLAIM_FIFO_DEPTH = 4;
  localparam int REQUEST_FIFO_DEPTH = 4;
  localparam int PARK_DEPTH = 8;
  localparam int LOAD_CHUNKS_LOG2 = $clog2(LOAD_LLRS / CHUNK_LLRS);
  localparam int LOAD_LLRS_LOG2 = $clog2(LOAD_LLRS);
  localparam int LLR_MAX = 31;

  localparam logic [NCB_W-1:0] ROW_ROUND = NCB_W'(LOAD_LLRS - 1);
  localparam logic [NCB_W-1:0] CHUNK_STEP = NCB_W'(CHUNK_LLRS);
  localparam logic [CHUNK_SLOT_W-1:0] LAST_SLOT = CHUNK_SLOT_W'(CHUNK_LLRS - 1);
  localparam int LEVEL_W = $clog2(CLAIM_FIFO_DEPTH + 1);
  localparam logic [LEVEL_W-1:0] CLAIM_ROOM = LEVEL_W'(CLAIM_FIFO_DEPTH - 3);
  localparam int FLUSH_LEVEL_W = $clog2(FLUSH_FIFO_DEPTH + 1);
  localparam logic [FLUSH_LEVEL_W-1:0] FLUSH_LEVEL_MAX = FLUSH_LEVEL_W'(FLUSH_FIFO_DEPTH);
  localparam int TAIL_LEVEL_W = $clog2(TAIL_FIFO_DEPTH + 1);
  localparam logic [TAIL_LEVEL_W-1:0] TAIL_LEVEL_MAX = TAIL_LEVEL_W'(TAIL_FIFO_DEPTH);
  localparam int REQUEST_LEVEL_W = $clog2(REQUEST_FIFO_DEPTH + 1);
  localparam logic [REQUEST_LEVEL_W-1:0] REQUEST_LEVEL_MAX = REQUEST_LEVEL_W'(REQUEST_FIFO_DEPTH);
  localparam int PARK_W = $clog2(PARK_DEPTH);
  localparam int PARK_LEVEL_W = $clog2(PARK_DEPTH + 1);
  localparam logic [PARK_LEVEL_W-1:0] PARK_LEVEL_MAX = PARK_LEVEL_W'(PARK_DEPTH);
  localparam logic signed [CH_LLR_W:0] SUM_MAX = (CH_LLR_W + 1)'(LLR_MAX);
  localparam logic signed [CH_LLR_W:0] SUM_MIN = -SUM_MAX;

  typedef logic [CTX_W-1:0] ctx_t;
  typedef logic [POSITION_W-1:0] position_t;
  typedef logic [CHUNK_INDEX_W-1:0] chunk_index_t;

  // Per-context constants, written at allocation
  typedef struct packed {
    logic [CARRIER_W-1:0]    carrier;
    logic [2:0]              qm;
    rbd_code_t               code;
    position_t               pass_length;    // non-filler positions per pass
    chunk_index_t            chunks;         // pass_length / 8
    chunk_index_t            filler_chunk;   // first filler chunk
    chunk_index_t            filler_chunks;
    position_t [STREAMS-1:0] start;          // first index of each stream
  } desc_t;

  // Per-stream progress, read and written once per beat
  typedef struct packed {
    position_t             index;  // next non-filler index
    rbd_chunk_t            data;
    logic [CHUNK_LLRS-1:0] mask;
  } stream_t;

  typedef stream_t [STREAMS-1:0] state_t;
  typedef logic [$bits(state_t)-1:0] state_bits_t;

  typedef struct packed {
    rbd_tag_t              tag;
    logic                  marker;
    logic                  merge;
    chunk_index_t          chunk;
    rbd_chunk_t            data;
    logic [CHUNK_LLRS-1:0] mask;
  } flush_t;

  typedef struct packed {
    rbd_tag_t tag;
    desc_t    desc;
  } tail_t;

  // ==========================================================================
  // Context table
  // ==========================================================================

  logic [ CONTEXTS-1:0] ctx_active;
  logic [ CONTEXTS-1:0] ctx_started;
  logic [ CONTEXTS-1:0] ctx_failed;
  logic [ CONTEXTS-1:0] ctx_has_region;
  logic [    GEN_W-1:0] ctx_gen        [CONTEXTS];
  logic [LREGION_W-1:0] ctx_region     [CONTEXTS];

  logic                 state_write;
  ctx_t                 state_ctx;
  logic                 failed_set;
  ctx_t                 failed_ctx;

  function automatic logic alive(input rbd_tag_t tag, input logic [CONTEXTS-1:0] active,
                                 input logic [GEN_W-1:0] gen, input logic failed);
    return active[tag.ctx] && gen == tag.gen && !failed;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_active     <= '0;
      ctx_started    <= '0;
      ctx_failed     <= '0;
      ctx_has_region <= '0;
    end else begin
      if (state_write) ctx_started[state_ctx] <= 1'b1;
      if (failed_set) ctx_failed[failed_ctx] <= 1'b1;
      if (region_grant_valid && region_grant.pool == POOL_LLR &&
          ctx_gen[region_grant.tag.ctx] == region_grant.tag.gen) begin
        ctx_has_region[region_grant.tag.ctx] <= 1'b1;
      end
      if (kill_valid && ctx_gen[kill.tag.ctx] == kill.tag.gen) begin
        ctx_active[kill.tag.ctx] <= 1'b0;
      end
      if (ctx_start_valid) begin
        ctx_active[ctx_start.tag.ctx]     <= 1'b1;
        ctx_started[ctx_start.tag.ctx]    <= 1'b0;
        ctx_failed[ctx_start.tag.ctx]     <= 1'b0;
        ctx_has_region[ctx_start.tag.ctx] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ctx_start_valid) ctx_gen[ctx_start.tag.ctx] <= ctx_start.tag.gen;
    if (region_grant_valid && region_grant.pool == POOL_LLR) begin
      ctx_region[region_grant.tag.ctx] <= region_grant.region;
    end
  end

  // ==========================================================================
  // Descriptor setup
  // ==========================================================================

  logic                       setup1_valid;
  logic                       setup2_valid;
  logic                       setup3_valid;
  ctx_t                       setup1_ctx;
  ctx_t                       setup2_ctx;
  ctx_t                       setup3_ctx;
  desc_t                      setup1_desc;
  desc_t                      setup2_desc;
  desc_t                      setup3_desc;
  position_t                  setup1_step;
  position_t                  setup2_step;
  desc_t                      setup_next;
  logic      [POSITION_W-1:0] filler_start;

  function automatic position_t advance(input position_t base, input position_t step,
                                        input position_t limit);
    logic [POSITION_W:0] sum;
    sum = {1'b0, base} + {1'b0, step};
    if (sum >= {1'b0, limit}) sum = sum - {1'b0, limit};
    return sum[POSITION_W-1:0];
  endfunction

  assign filler_start = POSITION_W'(ctx_start.desc.code.k_prime) -
      POSITION_W'({ctx_start.desc.code.zc, 1'b0});

  always_comb begin
    setup_next               = '0;
    setup_next.carrier       = ctx_start.desc.carrier;
    setup_next.qm            = ctx_start.desc.qm;
    setup_next.code          = ctx_start.desc.code;
    setup_next.pass_length   = ctx_start.desc.code.ncb - POSITION_W'(ctx_start.desc.code.filler);
    setup_next.chunks        = CHUNK_INDEX_W'(setup_next.pass_length >> CHUNK_SLOT_W);
    setup_next.filler_chunk  = CHUNK_INDEX_W'(filler_start >> CHUNK_SLOT_W);
    setup_next.filler_chunks = CHUNK_INDEX_W'(ctx_start.desc.code.filler >> CHUNK_SLOT_W);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup1_valid <= 1'b0;
      setup2_valid <= 1'b0;
      setup3_valid <= 1'b0;
    end else begin
      setup1_valid <= ctx_start_valid;
      setup2_valid <= setup1_valid;
      setup3_valid <= setup2_valid;
    end
  end

  always_ff @(posedge clk) begin
    setup1_ctx           <= ctx_start.tag.ctx;
    setup1_desc          <= setup_next;
    setup1_step          <= POSITION_W'(ctx_start.desc.data_len);
    setup2_ctx           <= setup1_ctx;
    setup2_desc          <= setup1_desc;
    setup2_desc.start[1] <= setup1_step;
    setup2_desc.start[2] <= advance(setup1_step, setup1_step, setup1_desc.pass_length);
    setup2_step          <= setup1_step;
    setup3_ctx           <= setup2_ctx;
    setup3_desc          <= setup2_desc;
    setup3_desc.start[3] <= advance(setup2_desc.start[2], setup2_step, setup2_desc.pass_length);
  end

  // ==========================================================================
  // Beat pipeline
  // ==========================================================================

  logic                          stage1_valid;
  llr_beat_t                     stage1_beat;
  logic                          stage1_advance;
  logic                          stage2_valid;
  logic                          stage2_fresh;
  logic                          stage2_advance;
  logic                          stage2_alive;
  logic                          stage2_first;
  rbd_tag_t                      stage2_tag;
  logic                          stage2_last;
  desc_t                         stage2_desc;
  state_t                        stage2_state;
  logic         [   STREAMS-1:0] stage2_flush;
  chunk_index_t                  stage2_chunk   [STREAMS];
  chunk_index_t                  stage2_next    [STREAMS];
  chunk_index_t                  stage2_start   [STREAMS];
  rbd_chunk_t                    stage2_data    [STREAMS];
  logic         [CHUNK_LLRS-1:0] stage2_mask    [STREAMS];
  logic                          stage3_valid;
  logic                          stage3_last;
  rbd_tag_t                      stage3_tag;
  desc_t                         stage3_desc;
  logic         [   STREAMS-1:0] stage3_pending;
  flush_t                        stage3_entry   [STREAMS];
  logic                          stage3_done;

  desc_t                         desc_rd;
  state_t                        state_rd;
  logic                          hazard;
  logic                          llr_fire;
  ctx_t                          read_ctx;

  // A beat waits while its own context is in the pipeline or its
  // descriptor is still being set up
  assign hazard    = (stage1_valid && stage1_beat.tag.ctx == llr.tag.ctx) ||
      (stage2_valid && stage2_tag.ctx == llr.tag.ctx) ||
      (setup1_valid && setup1_ctx == llr.tag.ctx) ||
      (setup2_valid && setup2_ctx == llr.tag.ctx) ||
      (setup3_valid && setup3_ctx == llr.tag.ctx);
  assign llr_ready = (!stage1_valid || stage1_advance) && !hazard;
  assign llr_fire = llr_valid && llr_ready;

  // A stalled first stage reads its own context again, because the RAM
  // output is valid for one clock only.
  assign read_ctx = (stage1_valid && !stage1_advance) ? stage1_beat.tag.ctx : llr.tag.ctx;

  rbd_ram_2p #(
      .WIDTH($bits(desc_t)),
      .DEPTH(CONTEXTS)
  ) u_desc_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (setup3_valid),
      .wr_addr(setup3_ctx),
      .wr_data(setup3_desc),
      .rd_en  (1'b1),
      .rd_addr(read_ctx),
      .rd_data(desc_rd)
  );

  state_t      state_wr;
  state_bits_t state_rd_bits;

  assign state_rd = state_t'(state_rd_bits);

  rbd_ram_2p #(
      .WIDTH($bits(state_t)),
      .DEPTH(CONTEXTS)
  ) u_state_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (state_write),
      .wr_addr(state_ctx),
      .wr_data(state_bits_t'(state_wr)),
      .rd_en  (1'b1),
      .rd_addr(read_ctx),
      .rd_data(state_rd_bits)
  );

  // --------------------------------------------------------------------------
  // Stage 1: place each stream's LLR in its chunk register
  // --------------------------------------------------------------------------

  logic                          stage1_alive;
  logic                          stage1_first;
  state_t                        stage1_state;
  state_t                        stage1_next_state;
  logic         [   STREAMS-1:0] stage1_flush;
  chunk_index_t                  stage1_chunk      [STREAMS];
  chunk_index_t                  stage1_next       [STREAMS];
  chunk_index_t                  stage1_start      [STREAMS];
  rbd_chunk_t                    stage1_data       [STREAMS];
  logic         [CHUNK_LLRS-1:0] stage1_mask       [STREAMS];

  assign stage1_alive = alive(
      stage1_beat.tag, ctx_active, ctx_gen[stage1_beat.tag.ctx], ctx_failed[stage1_beat.tag.ctx]
  );
  assign stage1_first = !ctx_started[stage1_beat.tag.ctx];

  always_comb begin
    stage1_state      = state_rd;
    stage1_next_state = '0;
    if (stage1_first) begin
      for (int i = 0; i < STREAMS; i++) begin
        stage1_state[i].index = desc_rd.start[i];
        stage1_state[i].data  = '0;
        stage1_state[i].mask  = '0;
      end
    end

    for (int i = 0; i < STREAMS; i++) begin
      logic         [CHUNK_SLOT_W-1:0] slot;
      logic                            in_use;
      chunk_index_t                    chunk;
      slot = stage1_state[i].index[CHUNK_SLOT_W-1:0];
      chunk = CHUNK_INDEX_W'(stage1_state[i].index >> CHUNK_SLOT_W);
      in_use = i < int'(desc_rd.qm);
      stage1_data[i] = stage1_state[i].data;
      stage1_mask[i] = stage1_state[i].mask;
      stage1_data[i][slot] = stage1_beat.llr[i];
      stage1_mask[i][slot] = 1'b1;
      stage1_flush[i] = in_use && (slot == LAST_SLOT || stage1_beat.last);
      stage1_chunk[i] = chunk;
      stage1_next[i] = (chunk + 1'b1 == desc_rd.chunks) ? '0 : chunk + 1'b1;
      stage1_start[i] = CHUNK_INDEX_W'(desc_rd.start[i] >> CHUNK_SLOT_W);

      stage1_next_state[i].index = (stage1_state[i].index + 1'b1 == desc_rd.pass_length) ? '0 :
          stage1_state[i].index + 1'b1;
      if (!stage1_flush[i]) begin
        stage1_next_state[i].data = stage1_data[i];
        stage1_next_state[i].mask = stage1_mask[i];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stage 2: decide first write or merge for every chunk leaving
  // --------------------------------------------------------------------------

  // A chunk was written before by this burst when it lies in another stream's
  // flushed range [start, frontier). Streams flush in index order, so lower
  // streams count their flush of this beat and higher ones do not.
  function automatic chunk_index_t circular_distance(
      input chunk_index_t to, input chunk_index_t from, input chunk_index_t size);
    logic [CHUNK_INDEX_W:0] difference;
    difference = {1'b0, to} - {1'b0, from};
    if (difference[CHUNK_INDEX_W]) difference = difference + {1'b0, size};
    return difference[CHUNK_INDEX_W-1:0];
  endfunction

  logic         [        STREAMS-1:0] stage2_merge;
  logic                               request_busy;
  logic                               request_push;
  logic         [REQUEST_LEVEL_W-1:0] request_level;
  chunk_index_t                       stage2_pool_chunk[STREAMS];

  always_comb begin
    for (int s = 0; s < STREAMS; s++) begin
      stage2_merge[s] = 1'b0;
      for (int t = 0; t < STREAMS; t++) begin
        chunk_index_t frontier;
        frontier = (t < s && stage2_flush[t]) ? stage2_next[t] : stage2_chunk[t];
        if (t != s && t < int'(stage2_desc.qm) && circular_distance(
                stage2_chunk[s], stage2_start[t], stage2_desc.chunks
            ) < circular_distance(
                frontier, stage2_start[t], stage2_desc.chunks
            )) begin
          stage2_merge[s] = 1'b1;
        end
      end
      stage2_pool_chunk[s] = (stage2_chunk[s] >= stage2_desc.filler_chunk) ?
          stage2_chunk[s] + stage2_desc.filler_chunks : stage2_chunk[s];
    end
  end

  assign state_wr = stage2_state;
  assign stage2_advance = stage2_valid && (!stage3_valid || stage3_done);
  // A first beat waits only while the request queue could not take its
  // request, counting the one that stage 2 raises in this clock
  assign request_push = stage2_valid && stage2_fresh && stage2_alive && stage2_first;
  assign request_busy = request_level + REQUEST_LEVEL_W'(request_push) >= REQUEST_LEVEL_MAX;
  assign stage1_advance = stage1_valid && (!stage2_valid || stage2_advance) &&
      !(stage1_first && stage1_alive && request_busy);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage1_valid <= 1'b0;
      stage2_valid <= 1'b0;
      stage2_fresh <= 1'b0;
    end else begin
      if (llr_fire) stage1_valid <= 1'b1;
      else if (stage1_advance) stage1_valid <= 1'b0;
      if (stage1_advance) stage2_valid <= 1'b1;
      else if (stage2_advance) stage2_valid <= 1'b0;
      stage2_fresh <= stage1_advance;
    end
  end

  always_ff @(posedge clk) begin
    if (llr_fire) stage1_beat <= llr;
    if (stage1_advance) begin
      stage2_tag   <= stage1_beat.tag;
      stage2_last  <= stage1_beat.last;
      stage2_alive <= stage1_alive;
      stage2_first <= stage1_first;
      stage2_desc  <= desc_rd;
      stage2_state <= stage1_next_state;
      stage2_flush <= stage1_flush;
      stage2_chunk <= stage1_chunk;
      stage2_next  <= stage1_next;
      stage2_start <= stage1_start;
      stage2_data  <= stage1_data;
      stage2_mask  <= stage1_mask;
    end
  end

  assign state_write = stage2_valid && stage2_fresh && stage2_alive;
  assign state_ctx   = stage2_tag.ctx;

  // Region requests
  rbd_region_req_t request_in;
  logic            request_in_ready;

  assign request_in.tag  = stage2_tag;
  assign request_in.pool = POOL_LLR;

  rbd_fifo #(
      .T    (rbd_region_req_t),
      .DEPTH(REQUEST_FIFO_DEPTH)
  ) u_request_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (request_push),
      .in_ready (request_in_ready),
      .in_data  (request_in),
      .out_valid(region_req_valid),
      .out_ready(region_req_ready),
      .out_data (region_req),
      .level    (request_level)
  );

  // --------------------------------------------------------------------------
  // Stage 3: hand the chunks over one per clock, then the tail
  // --------------------------------------------------------------------------

  logic                 flush_push_ready;
  logic                 tail_in_ready;
  logic   [STREAMS-1:0] stage3_pick;
  logic                 stage3_push_chunk;
  flush_t               stage3_push_entry;

  always_comb begin
    stage3_pick       = '0;
    stage3_push_entry = '0;
    for (int s = STREAMS - 1; s >= 0; s--) begin
      if (stage3_pending[s]) begin
        stage3_pick       = '0;
        stage3_pick[s]    = 1'b1;
        stage3_push_entry = stage3_entry[s];
      end
    end
  end

  assign stage3_push_chunk = stage3_valid && stage3_pending != '0;
  assign stage3_done = stage3_valid &&
      (stage3_pending == '0 || (stage3_pending == stage3_pick && flush_push_ready)) &&
      (!stage3_last || tail_in_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage3_valid   <= 1'b0;
      stage3_pending <= '0;
    end else begin
      if (stage2_advance) begin
        stage3_valid   <= 1'b1;
        stage3_pending <= stage2_alive ? stage2_flush : '0;
      end else begin
        if (stage3_done) stage3_valid <= 1'b0;
        if (stage3_push_chunk && flush_push_ready) stage3_pending <= stage3_pending & ~stage3_pick;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage2_advance) begin
      stage3_last <= stage2_last && stage2_alive;
      stage3_tag  <= stage2_tag;
      stage3_desc <= stage2_desc;
      for (int s = 0; s < STREAMS; s++) begin
        stage3_entry[s].tag    <= stage2_tag;
        stage3_entry[s].marker <= 1'b0;
        stage3_entry[s].merge  <= stage2_merge[s];
        stage3_entry[s].chunk  <= stage2_pool_chunk[s];
        stage3_entry[s].data   <= stage2_data[s];
        stage3_entry[s].mask   <= stage2_mask[s];
      end
    end
  end

  // ==========================================================================
  // Tail: zero fill past the last position and over the filler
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

  tail_state_e                                  tail_state;
  logic                                         tail_out_valid;
  logic                                         tail_out_ready;
  tail_t                                        tail_out;
  tail_t                                        tail_in;
  tail_t                                        tail_job;
  position_t                                    tail_last;
  position_t                                    tail_column;
  chunk_index_t                                 tail_chunk;
  chunk_index_t                                 tail_end;
  chunk_index_t                                 tail_filler_left;
  logic                                         tail_push;
  flush_t                                       tail_entry;
  logic                                         job_store_ready;
  logic         [$clog2(TAIL_FIFO_DEPTH+1)-1:0] tail_level;
  position_t                                    last_index;

  logic                                         tail_defer;
  logic                                         tail_rotate;

  assign tail_in.tag = stage3_tag;
  assign tail_in.desc = stage3_desc;

  // The tail of a context that still waits for its region goes to the back
  // of the queue, so that its fill cannot hold the writer for the others. A
  // new tail from stage 3 takes the queue input first.
  assign tail_defer = tail_out_valid && !ctx_has_region[tail_out.tag.ctx] && alive(
      tail_out.tag, ctx_active, ctx_gen[tail_out.tag.ctx], ctx_failed[tail_out.tag.ctx]
  );
  assign tail_rotate = tail_state == TAIL_IDLE && tail_defer && tail_in_ready &&
      !(stage3_valid && stage3_last);

  rbd_fifo #(
      .T    (tail_t),
      .DEPTH(TAIL_FIFO_DEPTH)
  ) u_tail_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid ((stage3_done && stage3_last) || tail_rotate),
      .in_ready (tail_in_ready),
      .in_data  (tail_rotate ? tail_out : tail_in),
      .out_valid(tail_out_valid),
      .out_ready(tail_out_ready),
      .out_data (tail_out),
      .level    (tail_level)
  );

  assign tail_out_ready = tail_state == TAIL_IDLE && (!tail_defer || tail_rotate);
  assign last_index     = POSITION_W'(tail_out.desc.code.e) - 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_state <= TAIL_IDLE;
    end else begin
      case (tail_state)
        TAIL_IDLE:   if (tail_out_valid && !tail_defer) tail_state <= TAIL_COLUMN;
        TAIL_COLUMN: if (tail_column > tail_last) tail_state <= TAIL_END;
        TAIL_END:    tail_state <= TAIL_FILL;
        TAIL_FILL:   if (tail_chunk >= tail_end) tail_state <= TAIL_FILLER;
        TAIL_FILLER: if (tail_filler_left == '0) tail_state <= TAIL_MARK;
        TAIL_MARK:   if (tail_push) tail_state <= TAIL_IDLE;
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
        if (tail_push) tail_chunk <= tail_chunk + 1'b1;
        else if (tail_chunk >= tail_end) tail_chunk <= tail_job.desc.filler_chunk;
      end
      TAIL_FILLER: begin
        if (tail_push) begin
          tail_chunk       <= tail_chunk + 1'b1;
          tail_filler_left <= tail_filler_left - 1'b1;
        end
      end
      TAIL_MARK: ;
      default:   ;
    endcase
  end

  always_comb begin
    tail_entry        = '0;
    tail_entry.tag    = tail_job.tag;
    tail_entry.chunk  = tail_chunk;
    tail_entry.marker = tail_state == TAIL_MARK;
  end

  assign tail_push = !stage3_push_chunk && flush_push_ready &&
      ((tail_state == TAIL_FILL && tail_chunk < tail_end) ||
       (tail_state == TAIL_FILLER && tail_filler_left != '0) ||
       (tail_state == TAIL_MARK && job_store_ready));

  // ==========================================================================
  // Chunk queue
  // ==========================================================================

  logic                                    flush_valid;
  logic                                    flush_pop;
  flush_t                                  flush_head;
  logic   [$clog2(FLUSH_FIFO_DEPTH+1)-1:0] flush_level;

  rbd_fifo #(
      .T    (flush_t),
      .DEPTH(FLUSH_FIFO_DEPTH)
  ) u_flush_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (stage3_push_chunk || tail_push),
      .in_ready (flush_push_ready),
      .in_data  (stage3_push_chunk ? stage3_push_entry : tail_entry),
      .out_valid(flush_valid),
      .out_ready(flush_pop),
      .out_data (flush_head),
      .level    (flush_level)
  );

  // ==========================================================================
  // Parked entries
  // ==========================================================================

  // An entry whose context still waits for its region, or has older entries
  // parked, moves here so that the entries of other contexts can pass it. The
  // oldest entry whose context is ready is taken first, which keeps the order
  // within each context. With the park full, the queue waits at its head.
  logic   [  PARK_DEPTH-1:0] park_valid;
  flush_t                    park_entry      [PARK_DEPTH];
  logic   [  PARK_DEPTH-1:0] park_valid_next;
  flush_t                    park_entry_next [PARK_DEPTH];
  logic   [PARK_LEVEL_W-1:0] park_level;
  logic   [  PARK_DEPTH-1:0] park_alive;
  logic   [  PARK_DEPTH-1:0] park_ready;
  logic   [  PARK_DEPTH-1:0] park_same;
  logic                      park_any;
  logic   [      PARK_W-1:0] park_pick;
  logic   [      PARK_W-1:0] park_slot;
  logic                      park_remove;
  logic                      park_append;
  logic                      head_alive;
  logic                      head_hold;

  assign head_alive = alive(
      flush_head.tag, ctx_active, ctx_gen[flush_head.tag.ctx], ctx_failed[flush_head.tag.ctx]
  );

  always_comb begin
    park_any  = 1'b0;
    park_pick = '0;
    for (int slot = PARK_DEPTH - 1; slot >= 0; slot--) begin
      park_alive[slot] = alive(
        park_entry[slot].tag,
        ctx_active,
        ctx_gen[park_entry[slot].tag.ctx],
        ctx_failed[park_entry[slot].tag.ctx]
      );
      park_ready[slot] = park_valid[slot] &&
          (!park_alive[slot] || ctx_has_region[park_entry[slot].tag.ctx]);
      park_same[slot] = park_valid[slot] && park_entry[slot].tag == flush_head.tag;
      if (park_ready[slot]) begin
        park_any  = 1'b1;
        park_pick = PARK_W'(unsigned'(slot));
      end
    end
  end

  assign head_hold = flush_valid && head_alive &&
      (!ctx_has_region[flush_head.tag.ctx] || park_same != '0);
  assign park_append = head_hold && park_level != PARK_LEVEL_MAX;

  // Take out the picked entry, close the gap, append the queue head
  always_comb begin
    park_slot = PARK_W'(park_level - PARK_LEVEL_W'(park_remove));
    for (int slot = 0; slot < PARK_DEPTH; slot++) begin
      park_valid_next[slot] = park_valid[slot];
      park_entry_next[slot] = park_entry[slot];
      if (park_remove && PARK_W'(unsigned'(slot)) >= park_pick) begin
        if (slot < PARK_DEPTH - 1) begin
          park_valid_next[slot] = park_valid[slot+1];
          park_entry_next[slot] = park_entry[slot+1];
        end else begin
          park_valid_next[slot] = 1'b0;
        end
      end
      if (park_append && PARK_W'(unsigned'(slot)) == park_slot) begin
        park_valid_next[slot] = 1'b1;
        park_entry_next[slot] = flush_head;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      park_valid <= '0;
      park_level <= '0;
    end else begin
      park_valid <= park_valid_next;
      park_level <= park_level + PARK_LEVEL_W'(park_append) - PARK_LEVEL_W'(park_remove);
    end
  end

  always_ff @(posedge clk) park_entry <= park_entry_next;

  // ==========================================================================
  // Job store
  // ==========================================================================

  // Markers can pass each other in the park, so a marker finds its job by tag
  localparam int JOB_SLOTS = TAIL_FIFO_DEPTH;

  flush_t                 current;
  logic                   current_valid;
  logic                   current_alive;
  logic                   current_take;
  logic                   marker_take;
  logic                   job_store_push;
  logic                   job_found;
  tail_t                  job_found_entry;
  logic   [JOB_SLOTS-1:0] job_slot_valid;
  tail_t                  job_slot        [JOB_SLOTS];
  logic   [JOB_SLOTS-1:0] job_slot_free;
  logic   [JOB_SLOTS-1:0] job_slot_match;

  assign job_store_ready = job_slot_valid != '1;
  assign job_store_push  = tail_push && tail_state == TAIL_MARK;

  always_comb begin
    job_slot_free   = '0;
    job_slot_match  = '0;
    job_found       = 1'b0;
    job_found_entry = job_slot[0];
    for (int slot = JOB_SLOTS - 1; slot >= 0; slot--) begin
      if (!job_slot_valid[slot]) begin
        job_slot_free       = '0;
        job_slot_free[slot] = 1'b1;
      end
      if (job_slot_valid[slot] && job_slot[slot].tag == current.tag) begin
        job_slot_match[slot] = 1'b1;
        job_found            = 1'b1;
        job_found_entry      = job_slot[slot];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_slot_valid <= '0;
    end else begin
      job_slot_valid <= (job_slot_valid & ~(marker_take ? job_slot_match : '0)) |
          (job_store_push ? job_slot_free : '0);
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < JOB_SLOTS; slot++) begin
      if (job_store_push && job_slot_free[slot]) job_slot[slot] <= tail_job;
    end
  end

  // ==========================================================================
  // Chunk writer
  // ==========================================================================

  typedef enum logic [1:0] {
    WRITER_NEXT,
    WRITER_READ_WAIT,
    WRITER_MERGE
  } writer_state_e;

  writer_state_e                                  writer_state;
  logic          [                           1:0] outstanding;
  logic                                           chunk_fire;
  logic                                           claim_fifo_ready;
  logic          [$clog2(CLAIM_FIFO_DEPTH+1)-1:0] claim_level;
  logic                                           issue_ok;
  rbd_tag_t                                       work_tag;
  chunk_index_t                                   work_chunk;
  rbd_chunk_t                                     work_data;
  logic          [                CHUNK_LLRS-1:0] work_mask;
  logic                                           work_alive;
  rbd_chunk_t                                     merged;
  rbd_chunk_t                                     read_data;
  logic                                           rsp_error;

  assign current_valid = park_any || (flush_valid && !head_hold);
  assign current = park_any ? park_entry[park_pick] : flush_head;
  assign current_alive = park_any ? park_alive[park_pick] : head_alive;
  assign work_alive = alive(work_tag, ctx_active, ctx_gen[work_tag.ctx], ctx_failed[work_tag.ctx]);
  assign chunk_fire = chunk_req_valid && chunk_req_ready;

  // Room for the claims of every access still in flight
  assign issue_ok = claim_level <= CLAIM_ROOM;

  // Saturating merge of the chunk just read
  always_comb begin
    for (int slot = 0; slot < CHUNK_LLRS; slot++) begin
      logic signed [CH_LLR_W:0] sum;
      sum = $signed({read_data[slot][CH_LLR_W-1], read_data[slot]}) +
          $signed({work_data[slot][CH_LLR_W-1], work_data[slot]});
      if (!work_mask[slot]) merged[slot] = read_data[slot];
      else if (sum > SUM_MAX) merged[slot] = SUM_MAX[CH_LLR_W-1:0];
      else if (sum < SUM_MIN) merged[slot] = SUM_MIN[CH_LLR_W-1:0];
      else merged[slot] = sum[CH_LLR_W-1:0];
    end
  end

  always_comb begin
    chunk_req_valid  = 1'b0;
    chunk_req        = '0;
    chunk_req.tag    = current.tag;
    chunk_req.chunk  = current.chunk;
    chunk_req.region = ctx_region[current.tag.ctx];
    current_take     = 1'b0;
    marker_take      = 1'b0;
    case (writer_state)
      WRITER_NEXT: begin
        if (current_valid && !current_alive) begin
          current_take = !current.marker || job_found;
          marker_take  = current.marker && job_found;
        end else if (current_valid && current.marker) begin
          if (outstanding == '0 && (!job_valid || job_ready)) begin
            current_take = job_found;
            marker_take  = job_found;
          end
        end else if (current_valid && issue_ok) begin
          chunk_req_valid = 1'b1;
          chunk_req.write = !current.merge;
          chunk_req.data  = current.data;
          current_take    = chunk_req_ready;
        end
      end
      WRITER_MERGE: begin
        chunk_req_valid  = 1'b1;
        chunk_req.tag    = work_tag;
        chunk_req.chunk  = work_chunk;
        chunk_req.region = ctx_region[work_tag.ctx];
        chunk_req.write  = 1'b1;
        chunk_req.data   = merged;
      end
      WRITER_READ_WAIT: ;
      default: ;
    endcase
  end

  assign park_remove = current_take && park_any;
  assign flush_pop   = (current_take && !park_any) || park_append;

  // A merge leaves its source when the read is issued and waits in the work
  // register. A failed read drops it, and the context is marked failed.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writer_state <= WRITER_NEXT;
      outstanding  <= '0;
    end else begin
      outstanding <= outstanding + 2'(chunk_fire) - 2'(chunk_rsp_valid);
      case (writer_state)
        WRITER_NEXT: if (chunk_fire && !chunk_req.write) writer_state <= WRITER_READ_WAIT;
        WRITER_READ_WAIT:
        if (chunk_rsp_valid && !chunk_rsp.write) begin
          writer_state <= (chunk_rsp.error || !work_alive) ? WRITER_NEXT : WRITER_MERGE;
        end
        WRITER_MERGE: if (chunk_fire) writer_state <= WRITER_NEXT;
        default: writer_state <= WRITER_NEXT;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (writer_state == WRITER_NEXT && chunk_fire && !chunk_req.write) begin
      work_tag   <= current.tag;
      work_chunk <= current.chunk;
      work_data  <= current.data;
      work_mask  <= current.mask;
    end
    if (chunk_rsp_valid && !chunk_rsp.write) read_data <= chunk_rsp.data;
  end

  // ==========================================================================
  // Errors and claims
  // ==========================================================================

  rbd_claim_t claim_in;

  assign rsp_error = chunk_rsp_valid && chunk_rsp.error && alive(
      chunk_rsp.tag, ctx_active, ctx_gen[chunk_rsp.tag.ctx], ctx_failed[chunk_rsp.tag.ctx]
  );
  assign failed_set = rsp_error;
  assign failed_ctx = chunk_rsp.tag.ctx;

  always_comb begin
    claim_in         = '0;
    claim_in.tag     = chunk_rsp.tag;
    claim_in.outcome = OUT_MEM_ERROR;
    claim_in.reason  = RSN_LLR_ECC;
  end

  rbd_fifo #(
      .T    (rbd_claim_t),
      .DEPTH(CLAIM_FIFO_DEPTH)
  ) u_claim_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rsp_error),
      .in_ready (claim_fifo_ready),
      .in_data  (claim_in),
      .out_valid(claim_valid),
      .out_ready(claim_ready),
      .out_data (claim),
      .level    (claim_level)
  );

  // ==========================================================================
  // Job out
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_valid <= 1'b0;
    end else if (marker_take && current_alive) begin
      job_valid <= 1'b1;
    end else if (job_ready) begin
      job_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (marker_take) begin
      job         <= '0;
      job.tag     <= job_found_entry.tag;
      job.carrier <= job_found_entry.desc.carrier;
      job.region  <= ctx_region[job_found_entry.tag.ctx];
      job.code    <= job_found_entry.desc.code;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic job_stalled;
  job_t job_before;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) job_stalled <= 1'b0;
    else job_stalled <= job_valid && !job_ready;
  end

  always_ff @(posedge clk) job_before <= job;

  assert property (@(posedge clk) disable iff (!rst_n) llr_fire |-> !hazard);
  assert property (@(posedge clk) disable iff (!rst_n) stage3_push_chunk |-> !tail_push);
  assert property (@(posedge clk) disable iff (!rst_n) rsp_error |-> claim_fifo_ready);
  assert property (@(posedge clk) disable iff (!rst_n) chunk_rsp_valid |-> outstanding != '0);
  assert property (@(posedge clk) disable iff (!rst_n)
      writer_state == WRITER_NEXT && current_valid && current.marker |-> job_found);
  assert property (@(posedge clk) disable iff (!rst_n) job_store_push |-> job_slot_free != '0);
  assert property (@(posedge clk) disable iff (!rst_n) request_push |-> request_in_ready);
  assert property (@(posedge clk) disable iff (!rst_n) request_level <= REQUEST_LEVEL_MAX);
  assert property (@(posedge clk) disable iff (!rst_n) park_level <= PARK_LEVEL_MAX && $countones(
      park_valid
  ) == int'(park_level));
  assert property (@(posedge clk) disable iff (!rst_n)
      job_stalled |-> job_valid && job == job_before);
  assert property (@(posedge clk) disable iff (!rst_n)
      region_req_valid && !region_req_ready |=> region_req_valid);
  assert property (@(posedge clk) disable iff (!rst_n) flush_level <= FLUSH_LEVEL_MAX);
  assert property (@(posedge clk) disable iff (!rst_n) tail_level <= TAIL_LEVEL_MAX);
  assert property (@(posedge clk) disable iff (!rst_n) tail_rotate |-> !(stage3_done && stage3_last));
  assert property (@(posedge clk) disable iff (!rst_n)
      setup3_valid |-> setup3_desc.start[1] + CHUNK_STEP < setup3_desc.pass_length);
`endif

endmodule
