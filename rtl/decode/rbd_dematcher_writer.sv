// ============================================================================
// rbd_dematcher_writer.sv : chunk writes, merges, claims and jobs
// ============================================================================

module rbd_dematcher_writer
  import rbd_pkg::*;
  import rbd_decode_pkg::*;
  import rbd_dematcher_pkg::*;
#(
    parameter rbd_cfg_t CFG         = RBD_CFG_DEFAULT,
    parameter type      job_t       = rbd_pkg::rbd_job_t,
    parameter type      chunk_req_t = rbd_decode_pkg::rbd_chunk_req_t,
    parameter type      chunk_rsp_t = rbd_decode_pkg::rbd_chunk_rsp_t
) (
    input  logic                                                             clk,
    input  logic                                                             rst_n,
    input  logic                 [int'(CFG.NUM_CONTEXTS)-1:0]                ctx_live,
    input  logic                 [int'(CFG.NUM_CONTEXTS)-1:0][    GEN_W-1:0] ctx_gen,
    input  logic                 [int'(CFG.NUM_CONTEXTS)-1:0][LREGION_W-1:0] ctx_region,
    input  logic                                                             entry_valid,
    output logic                                                             entry_ready,
    input  rbd_dematcher_flush_t                                             entry,
    input  logic                                                             job_push,
    output logic                                                             job_room,
    input  rbd_dematcher_tail_t                                              job_entry,
    output logic                                                             chunk_req_valid,
    input  logic                                                             chunk_req_ready,
    output chunk_req_t                                                       chunk_req,
    input  logic                                                             chunk_rsp_valid,
    input  chunk_rsp_t                                                       chunk_rsp,
    output logic                                                             failed_set,
    output logic                 [                 CTX_W-1:0]                failed_ctx,
    output logic                                                             job_valid,
    input  logic                                                             job_ready,
    output job_t                                                             job,
    output logic                                                             claim_valid,
    input  logic                                                             claim_ready,
    output rbd_claim_t                                                       claim
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int FLUSH_FIFO_DEPTH = 8;
  localparam int CLAIM_FIFO_DEPTH = POOL_LATENCY + 2;
  localparam int JOB_SLOTS = 4;
  localparam int JOB_LEVEL_W = $clog2(JOB_SLOTS + 1);
  localparam logic [JOB_LEVEL_W-1:0] JOB_LEVEL_MAX = JOB_LEVEL_W'(JOB_SLOTS);
  localparam int LLR_MAX = 31;

  localparam int LEVEL_W = $clog2(CLAIM_FIFO_DEPTH + 1);
  localparam logic [LEVEL_W-1:0] CLAIM_ROOM = LEVEL_W'(CLAIM_FIFO_DEPTH - POOL_LATENCY - 1);
  localparam int OUTSTANDING_W = $clog2(POOL_LATENCY + 1);
  localparam int FLUSH_LEVEL_W = $clog2(FLUSH_FIFO_DEPTH + 1);
  localparam logic [FLUSH_LEVEL_W-1:0] FLUSH_LEVEL_MAX = FLUSH_LEVEL_W'(FLUSH_FIFO_DEPTH);
  localparam logic signed [CH_LLR_W:0] SUM_MAX = (CH_LLR_W + 1)'(LLR_MAX);
  localparam logic signed [CH_LLR_W:0] SUM_MIN = -SUM_MAX;

  function automatic logic alive(input rbd_tag_t tag);
    return ctx_live[tag.ctx] && ctx_gen[tag.ctx] == tag.gen;
  endfunction

  // ==========================================================================
  // Chunk queue
  // ==========================================================================

  logic                                     flush_valid;
  logic                                     flush_pop;
  rbd_dematcher_flush_t                     flush_head;
  logic                 [FLUSH_LEVEL_W-1:0] flush_level;

  rbd_fifo #(
      .T    (rbd_dematcher_flush_t),
      .DEPTH(FLUSH_FIFO_DEPTH)
  ) u_flush_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (entry_valid),
      .in_ready (entry_ready),
      .in_data  (entry),
      .out_valid(flush_valid),
      .out_ready(flush_pop),
      .out_data (flush_head),
      .level    (flush_level)
  );

  // ==========================================================================
  // Job store
  // ==========================================================================

  // Tails are filled in arrival order and their markers pass the chunk queue
  // in the same order, so the job at the head of this queue is the marker's
  rbd_dematcher_flush_t                   current;
  logic                                   current_valid;
  logic                                   current_alive;
  logic                                   current_take;
  logic                                   marker_take;
  logic                                   job_found;
  rbd_dematcher_tail_t                    job_found_entry;
  logic                                   job_store_ready;
  logic                 [JOB_LEVEL_W-1:0] job_level;

  rbd_fifo #(
      .T    (rbd_dematcher_tail_t),
      .DEPTH(JOB_SLOTS)
  ) u_job_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (job_push),
      .in_ready (job_store_ready),
      .in_data  (job_entry),
      .out_valid(job_found),
      .out_ready(marker_take),
      .out_data (job_found_entry),
      .level    (job_level)
  );

  assign job_room = job_store_ready;

  // ==========================================================================
  // Chunk writer
  // ==========================================================================

  typedef enum logic [1:0] {
    WRITER_NEXT,
    WRITER_READ_WAIT,
    WRITER_MERGE
  } writer_state_e;

  writer_state_e                     writer_state;
  logic             [OUTSTANDING_W-1:0] outstanding;
  logic                              chunk_fire;
  logic                              claim_fifo_ready;
  logic             [   LEVEL_W-1:0] claim_level;
  logic                              issue_ok;
  rbd_tag_t                          work_tag;
  rbd_chunk_index_t                  work_chunk;
  rbd_chunk_t                        work_data;
  logic             [CHUNK_LLRS-1:0] work_mask;
  logic                              work_alive;
  rbd_chunk_t                        merged;
  rbd_chunk_t                        read_data;
  logic                              rsp_error;

  assign current_valid = flush_valid;
  assign current       = flush_head;
  assign current_alive = alive(flush_head.tag);
  assign work_alive    = alive(work_tag);
  assign chunk_fire    = chunk_req_valid && chunk_req_ready;

  // Room for the claims of every access still in flight
  assign issue_ok      = claim_level <= CLAIM_ROOM;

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

  assign flush_pop = current_take;

  // A merge leaves its source when the read is issued and waits in the work
  // register. A failed read drops it, and the context is marked failed.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writer_state <= WRITER_NEXT;
      outstanding  <= '0;
    end else begin
      outstanding <= outstanding + OUTSTANDING_W'(chunk_fire) - OUTSTANDING_W'(chunk_rsp_valid);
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

  assign rsp_error  = chunk_rsp_valid && chunk_rsp.error && alive(chunk_rsp.tag);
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

  a_claim_room :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_error |-> claim_fifo_ready);
  a_answer_expected :
  assert property (@(posedge clk) disable iff (!rst_n) chunk_rsp_valid |-> outstanding != '0);
  a_marker_has_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      writer_state == WRITER_NEXT && current_valid && current.marker |-> job_found);
  a_job_room :
  assert property (@(posedge clk) disable iff (!rst_n) job_push |-> job_store_ready);
  a_job_level :
  assert property (@(posedge clk) disable iff (!rst_n) job_level <= JOB_LEVEL_MAX);
  a_job_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_stalled |-> job_valid && job == job_before);
  a_flush_level :
  assert property (@(posedge clk) disable iff (!rst_n) flush_level <= FLUSH_LEVEL_MAX);
`endif

endmodule
