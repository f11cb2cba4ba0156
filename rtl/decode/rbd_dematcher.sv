// ============================================================================
// rbd_dematcher.sv : bit deinterleaving and inverse rate matching
// ============================================================================

module rbd_dematcher
  import rbd_pkg::*;
  import rbd_decode_pkg::*;
  import rbd_dematcher_pkg::*;
#(
    parameter rbd_cfg_t CFG         = RBD_CFG_DEFAULT,
    parameter type      llr_beat_t  = rbd_pkg::rbd_llr_beat_t,
    parameter type      job_t       = rbd_pkg::rbd_job_t,
    parameter type      ctx_start_t = rbd_pkg::rbd_ctx_start_t,
    parameter type      chunk_req_t = rbd_decode_pkg::rbd_chunk_req_t,
    parameter type      chunk_rsp_t = rbd_decode_pkg::rbd_chunk_rsp_t
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        ctx_start_valid,
    input  ctx_start_t  ctx_start,
    input  logic        kill_valid,
    input  rbd_kill_t   kill,
    input  logic        llr_valid,
    output logic        llr_ready,
    input  llr_beat_t   llr,
    input  logic        region_grant_valid,
    input  rbd_region_t region_grant,
    output logic        chunk_req_valid,
    input  logic        chunk_req_ready,
    output chunk_req_t  chunk_req,
    input  logic        chunk_rsp_valid,
    input  chunk_rsp_t  chunk_rsp,
    output logic        job_valid,
    input  logic        job_ready,
    output job_t        job,
    output logic        claim_valid,
    input  logic        claim_ready,
    output rbd_claim_t  claim
);

  // ==========================================================================
  // Context table
  // ==========================================================================

  localparam int CONTEXTS = int'(CFG.NUM_CONTEXTS);

  logic [CONTEXTS-1:0]                ctx_active;
  logic [CONTEXTS-1:0]                ctx_started;
  logic [CONTEXTS-1:0]                ctx_failed;
  logic [CONTEXTS-1:0]                ctx_live;
  logic [CONTEXTS-1:0][    GEN_W-1:0] ctx_gen;
  logic [CONTEXTS-1:0][LREGION_W-1:0] ctx_region;

  logic                               state_write;
  logic [   CTX_W-1:0]                state_ctx;
  logic                               failed_set;
  logic [   CTX_W-1:0]                failed_ctx;

  assign ctx_live = ctx_active & ~ctx_failed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_active  <= '0;
      ctx_started <= '0;
      ctx_failed  <= '0;
    end else begin
      if (state_write) ctx_started[state_ctx] <= 1'b1;
      if (failed_set) ctx_failed[failed_ctx] <= 1'b1;
      if (kill_valid && ctx_gen[kill.tag.ctx] == kill.tag.gen) begin
        ctx_active[kill.tag.ctx] <= 1'b0;
      end
      if (ctx_start_valid) begin
        ctx_active[ctx_start.tag.ctx]  <= 1'b1;
        ctx_started[ctx_start.tag.ctx] <= 1'b0;
        ctx_failed[ctx_start.tag.ctx]  <= 1'b0;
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
  // Beat placement
  // ==========================================================================

  logic                 chunk_valid;
  logic                 chunk_ready;
  rbd_dematcher_flush_t chunk_entry;
  logic                 tail_valid;
  logic                 tail_ready;
  rbd_dematcher_tail_t  tail;

  rbd_dematcher_place #(
      .CFG        (CFG),
      .llr_beat_t (llr_beat_t),
      .ctx_start_t(ctx_start_t)
  ) u_place (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctx_start_valid(ctx_start_valid),
      .ctx_start      (ctx_start),
      .ctx_live       (ctx_live),
      .ctx_gen        (ctx_gen),
      .ctx_started    (ctx_started),
      .llr_valid      (llr_valid),
      .llr_ready      (llr_ready),
      .llr            (llr),
      .state_write    (state_write),
      .state_ctx      (state_ctx),
      .chunk_valid    (chunk_valid),
      .chunk_ready    (chunk_ready),
      .chunk_entry    (chunk_entry),
      .tail_valid     (tail_valid),
      .tail_ready     (tail_ready),
      .tail           (tail)
  );

  // ==========================================================================
  // Burst tail
  // ==========================================================================

  logic                 fill_valid;
  logic                 fill_ready;
  rbd_dematcher_flush_t fill;
  logic                 job_push;
  logic                 job_room;
  rbd_dematcher_tail_t  job_entry;

  rbd_dematcher_tail u_tail (
      .clk       (clk),
      .rst_n     (rst_n),
      .tail_valid(tail_valid),
      .tail_ready(tail_ready),
      .tail      (tail),
      .fill_valid(fill_valid),
      .fill_ready(fill_ready),
      .fill      (fill),
      .job_push  (job_push),
      .job_room  (job_room),
      .job_entry (job_entry)
  );

  // ==========================================================================
  // Chunk writer
  // ==========================================================================

  // Chunks of the beat pipeline go ahead of the tail fill
  logic                 entry_valid;
  logic                 entry_ready;
  rbd_dematcher_flush_t entry;

  assign entry_valid = chunk_valid || fill_valid;
  assign entry       = chunk_valid ? chunk_entry : fill;
  assign chunk_ready = entry_ready;
  assign fill_ready  = entry_ready && !chunk_valid;

  rbd_dematcher_writer #(
      .CFG        (CFG),
      .job_t      (job_t),
      .chunk_req_t(chunk_req_t),
      .chunk_rsp_t(chunk_rsp_t)
  ) u_writer (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctx_live       (ctx_live),
      .ctx_gen        (ctx_gen),
      .ctx_region     (ctx_region),
      .entry_valid    (entry_valid),
      .entry_ready    (entry_ready),
      .entry          (entry),
      .job_push       (job_push),
      .job_room       (job_room),
      .job_entry      (job_entry),
      .chunk_req_valid(chunk_req_valid),
      .chunk_req_ready(chunk_req_ready),
      .chunk_req      (chunk_req),
      .chunk_rsp_valid(chunk_rsp_valid),
      .chunk_rsp      (chunk_rsp),
      .failed_set     (failed_set),
      .failed_ctx     (failed_ctx),
      .job_valid      (job_valid),
      .job_ready      (job_ready),
      .job            (job),
      .claim_valid    (claim_valid),
      .claim_ready    (claim_ready),
      .claim          (claim)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) chunk_valid && chunk_ready |-> !(fill_valid && fill_ready));
`endif

endmodule
