// ============================================================================
// rbd_dematcher_place.sv : stream positions and chunk registers per beat
// ============================================================================

module rbd_dematcher_place
  import rbd_pkg::*;
  import rbd_decode_pkg::*;
  import rbd_dematcher_pkg::*;
#(
    parameter rbd_cfg_t CFG         = RBD_CFG_DEFAULT,
    parameter type      llr_beat_t  = rbd_pkg::rbd_llr_beat_t,
    parameter type      ctx_start_t = rbd_pkg::rbd_ctx_start_t
) (
    input  logic                                                         clk,
    input  logic                                                         rst_n,
    input  logic                                                         ctx_start_valid,
    input  ctx_start_t                                                   ctx_start,
    input  logic                 [int'(CFG.NUM_CONTEXTS)-1:0]            ctx_live,
    input  logic                 [int'(CFG.NUM_CONTEXTS)-1:0][GEN_W-1:0] ctx_gen,
    input  logic                 [int'(CFG.NUM_CONTEXTS)-1:0]            ctx_started,
    input  logic                                                         llr_valid,
    output logic                                                         llr_ready,
    input  llr_beat_t                                                    llr,
    output logic                                                         state_write,
    output logic                 [                 CTX_W-1:0]            state_ctx,
    output logic                                                         chunk_valid,
    input  logic                                                         chunk_ready,
    output rbd_dematcher_flush_t                                         chunk_entry,
    output logic                                                         tail_valid,
    input  logic                                                         tail_ready,
    output rbd_dematcher_tail_t                                          tail
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int CONTEXTS = int'(CFG.NUM_CONTEXTS);
  localparam int CHUNK_SLOT_W = $clog2(CHUNK_LLRS);
  localparam logic [NCB_W-1:0] CHUNK_STEP = NCB_W'(CHUNK_LLRS);
  localparam logic [CHUNK_SLOT_W-1:0] LAST_SLOT = CHUNK_SLOT_W'(CHUNK_LLRS - 1);

  typedef logic [CTX_W-1:0] ctx_t;
  typedef logic [$bits(rbd_dematcher_state_t)-1:0] state_bits_t;

  function automatic logic alive(input rbd_tag_t tag);
    return ctx_live[tag.ctx] && ctx_gen[tag.ctx] == tag.gen;
  endfunction

  // ==========================================================================
  // Descriptor setup
  // ==========================================================================

  logic                setup1_valid;
  logic                setup2_valid;
  logic                setup3_valid;
  ctx_t                setup1_ctx;
  ctx_t                setup2_ctx;
  ctx_t                setup3_ctx;
  rbd_dematcher_desc_t setup1_desc;
  rbd_dematcher_desc_t setup2_desc;
  rbd_dematcher_desc_t setup3_desc;
  rbd_position_t       setup1_step;
  rbd_position_t       setup2_step;
  rbd_dematcher_desc_t setup_next;
  rbd_position_t       filler_start;

  function automatic rbd_position_t advance(input rbd_position_t base, input rbd_position_t step,
                                            input rbd_position_t limit);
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
  // Descriptor and stream state RAMs
  // ==========================================================================

  logic                                  stage0_valid;
  llr_beat_t                             stage0_beat;
  logic                                  stage0_advance;
  logic                                  stage0_forward;
  rbd_dematcher_state_t                  stage0_forward_state;
  logic                                  stage1_valid;
  llr_beat_t                             stage1_beat;
  logic                                  stage1_advance;
  logic                                  stage1_entered;
  logic                                  stage1_forward;
  rbd_dematcher_state_t                  stage1_forward_state;
  logic                                  stage2_valid;
  logic                                  stage2_fresh;
  logic                                  stage2_advance;
  logic                                  stage2_alive;
  rbd_tag_t                              stage2_tag;
  logic                                  stage2_last;
  rbd_dematcher_desc_t                   stage2_desc;
  rbd_dematcher_state_t                  stage2_state;
  logic                 [   STREAMS-1:0] stage2_flush;
  rbd_chunk_index_t                      stage2_chunk   [STREAMS];
  rbd_chunk_index_t                      stage2_next    [STREAMS];
  rbd_chunk_index_t                      stage2_start   [STREAMS];
  rbd_chunk_t                            stage2_data    [STREAMS];
  logic                 [CHUNK_LLRS-1:0] stage2_mask    [STREAMS];
  logic                                  stage3_valid;
  logic                                  stage3_last;
  rbd_tag_t                              stage3_tag;
  rbd_dematcher_desc_t                   stage3_desc;
  logic                 [   STREAMS-1:0] stage3_pending;
  rbd_dematcher_flush_t                  stage3_entry   [STREAMS];
  logic                                  stage3_done;

  rbd_dematcher_desc_t                   desc_rd;
  rbd_dematcher_state_t                  state_rd;
  state_bits_t                           state_rd_bits;
  rbd_dematcher_desc_t                   desc_held;
  rbd_dematcher_state_t                  state_held;
  rbd_dematcher_desc_t                   stage1_desc;
  rbd_dematcher_state_t                  stage1_stored;
  logic                                  hazard;
  logic                                  llr_fire;

  // A beat waits while its own context is in the first two stages or its
  // descriptor is still being set up. A beat of the context in stage 2 may
  // enter, and the state written in that clock is forwarded to it, so one
  // context takes a beat every three clocks.
  assign hazard    = (stage0_valid && stage0_beat.tag.ctx == llr.tag.ctx) ||
      (stage1_valid && stage1_beat.tag.ctx == llr.tag.ctx) ||
      (setup1_valid && setup1_ctx == llr.tag.ctx) ||
      (setup2_valid && setup2_ctx == llr.tag.ctx) ||
      (setup3_valid && setup3_ctx == llr.tag.ctx);
  assign llr_ready = (!stage0_valid || stage0_advance) && !hazard;
  assign llr_fire = llr_valid && llr_ready;

  // The RAMs are read once, when a beat is taken, and their outputs hold
  // until the next beat's read, which comes no earlier than the clock this
  // beat leaves stage 0. Stage 1 takes the words in its first clock and
  // keeps them while it stalls.
  rbd_ram_2p #(
      .WIDTH       ($bits(rbd_dematcher_desc_t)),
      .DEPTH       (CONTEXTS),
      .SIZE_LATENCY(1'b1)
  ) u_desc_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (setup3_valid),
      .wr_addr(setup3_ctx),
      .wr_data(setup3_desc),
      .rd_en  (llr_fire),
      .rd_addr(llr.tag.ctx),
      .rd_data(desc_rd)
  );

  assign state_rd = rbd_dematcher_state_t'(state_rd_bits);

  rbd_ram_2p #(
      .WIDTH       ($bits(rbd_dematcher_state_t)),
      .DEPTH       (CONTEXTS),
      .SIZE_LATENCY(1'b1)
  ) u_state_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (state_write),
      .wr_addr(state_ctx),
      .wr_data(state_bits_t'(stage2_state)),
      .rd_en  (llr_fire),
      .rd_addr(llr.tag.ctx),
      .rd_data(state_rd_bits)
  );

  // ==========================================================================
  // Stage 0: wait for the RAM words
  // ==========================================================================

  assign stage0_advance = stage0_valid && (!stage1_valid || stage1_advance);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage0_valid   <= 1'b0;
      stage1_valid   <= 1'b0;
      stage1_entered <= 1'b0;
    end else begin
      if (llr_fire) stage0_valid <= 1'b1;
      else if (stage0_advance) stage0_valid <= 1'b0;
      if (stage0_advance) stage1_valid <= 1'b1;
      else if (stage1_advance) stage1_valid <= 1'b0;
      stage1_entered <= stage0_advance;
    end
  end

  always_ff @(posedge clk) begin
    if (llr_fire) begin
      stage0_beat          <= llr;
      stage0_forward       <= state_write && state_ctx == llr.tag.ctx;
      stage0_forward_state <= stage2_state;
    end
    if (stage0_advance) begin
      stage1_beat          <= stage0_beat;
      stage1_forward       <= stage0_forward;
      stage1_forward_state <= stage0_forward_state;
    end
    if (stage1_entered) begin
      desc_held  <= desc_rd;
      state_held <= state_rd;
    end
  end

  assign stage1_desc = stage1_entered ? desc_rd : desc_held;

  always_comb begin
    if (stage1_forward) stage1_stored = stage1_forward_state;
    else if (stage1_entered) stage1_stored = state_rd;
    else stage1_stored = state_held;
  end

  // ==========================================================================
  // Stage 1: place each stream's LLR in its chunk register
  // ==========================================================================

  logic                                  stage1_alive;
  logic                                  stage1_first;
  rbd_dematcher_state_t                  stage1_state;
  rbd_dematcher_state_t                  stage1_next_state;
  logic                 [   STREAMS-1:0] stage1_flush;
  rbd_chunk_index_t                      stage1_chunk      [STREAMS];
  rbd_chunk_index_t                      stage1_next       [STREAMS];
  rbd_chunk_index_t                      stage1_start      [STREAMS];
  rbd_chunk_t                            stage1_data       [STREAMS];
  logic                 [CHUNK_LLRS-1:0] stage1_mask       [STREAMS];

  assign stage1_alive = alive(stage1_beat.tag);
  assign stage1_first = !ctx_started[stage1_beat.tag.ctx];

  always_comb begin
    stage1_state      = stage1_stored;
    stage1_next_state = '0;
    if (stage1_first) begin
      for (int i = 0; i < STREAMS; i++) begin
        stage1_state[i].index = stage1_desc.start[i];
        stage1_state[i].data  = '0;
        stage1_state[i].mask  = '0;
      end
    end

    for (int i = 0; i < STREAMS; i++) begin
      logic             [CHUNK_SLOT_W-1:0] slot;
      logic                                in_use;
      rbd_chunk_index_t                    chunk;
      slot = stage1_state[i].index[CHUNK_SLOT_W-1:0];
      chunk = CHUNK_INDEX_W'(stage1_state[i].index >> CHUNK_SLOT_W);
      in_use = i < int'(stage1_desc.qm);
      stage1_data[i] = stage1_state[i].data;
      stage1_mask[i] = stage1_state[i].mask;
      stage1_data[i][slot] = stage1_beat.llr[i];
      stage1_mask[i][slot] = 1'b1;
      stage1_flush[i] = in_use && (slot == LAST_SLOT || stage1_beat.last);
      stage1_chunk[i] = chunk;
      stage1_next[i] = (chunk + 1'b1 == stage1_desc.chunks) ? '0 : chunk + 1'b1;
      stage1_start[i] = CHUNK_INDEX_W'(stage1_desc.start[i] >> CHUNK_SLOT_W);

      stage1_next_state[i].index = (stage1_state[i].index + 1'b1 == stage1_desc.pass_length) ? '0 :
          stage1_state[i].index + 1'b1;
      if (!stage1_flush[i]) begin
        stage1_next_state[i].data = stage1_data[i];
        stage1_next_state[i].mask = stage1_mask[i];
      end
    end
  end

  // ==========================================================================
  // Stage 2: decide first write or merge for every chunk leaving
  // ==========================================================================

  // A chunk was written before by this burst when it lies in another stream's
  // flushed range [start, frontier). Streams flush in index order, so lower
  // streams count their flush of this beat and higher ones do not.
  function automatic rbd_chunk_index_t circular_distance(
      input rbd_chunk_index_t to, input rbd_chunk_index_t from, input rbd_chunk_index_t size);
    logic [CHUNK_INDEX_W:0] difference;
    difference = {1'b0, to} - {1'b0, from};
    if (difference[CHUNK_INDEX_W]) difference = difference + {1'b0, size};
    return difference[CHUNK_INDEX_W-1:0];
  endfunction

  logic             [STREAMS-1:0] stage2_merge;
  rbd_chunk_index_t               stage2_pool_chunk[STREAMS];

  always_comb begin
    for (int s = 0; s < STREAMS; s++) begin
      stage2_merge[s] = 1'b0;
      for (int t = 0; t < STREAMS; t++) begin
        rbd_chunk_index_t frontier;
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

  assign stage2_advance = stage2_valid && (!stage3_valid || stage3_done);
  assign stage1_advance = stage1_valid && (!stage2_valid || stage2_advance);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage2_valid <= 1'b0;
      stage2_fresh <= 1'b0;
    end else begin
      if (stage1_advance) stage2_valid <= 1'b1;
      else if (stage2_advance) stage2_valid <= 1'b0;
      stage2_fresh <= stage1_advance;
    end
  end

  always_ff @(posedge clk) begin
    if (stage1_advance) begin
      stage2_tag   <= stage1_beat.tag;
      stage2_last  <= stage1_beat.last;
      stage2_alive <= stage1_alive;
      stage2_desc  <= stage1_desc;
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

  // ==========================================================================
  // Stage 3: hand the chunks over one per clock, then the tail
  // ==========================================================================

  logic [STREAMS-1:0] stage3_pick;

  always_comb begin
    stage3_pick = '0;
    chunk_entry = '0;
    for (int s = STREAMS - 1; s >= 0; s--) begin
      if (stage3_pending[s]) begin
        stage3_pick    = '0;
        stage3_pick[s] = 1'b1;
        chunk_entry    = stage3_entry[s];
      end
    end
  end

  assign chunk_valid = stage3_valid && stage3_pending != '0;
  assign stage3_done = stage3_valid &&
      (stage3_pending == '0 || (stage3_pending == stage3_pick && chunk_ready)) &&
      (!stage3_last || tail_ready);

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
        if (chunk_valid && chunk_ready) stage3_pending <= stage3_pending & ~stage3_pick;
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
  assign tail_valid = stage3_done && stage3_last;
  assign tail.tag   = stage3_tag;
  assign tail.desc  = stage3_desc;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_beat_no_hazard :
  assert property (@(posedge clk) disable iff (!rst_n) llr_fire |-> !hazard);
  a_stream_starts :
  assert property (@(posedge clk) disable iff (!rst_n)
      setup3_valid |-> setup3_desc.start[1] + CHUNK_STEP < setup3_desc.pass_length);
`endif

endmodule
