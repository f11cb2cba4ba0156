// ============================================================================
// rbd_report.sv : outcome records, status FIFO and statistics
// ============================================================================

module rbd_report
  import rbd_pkg::*;
#(
    parameter  rbd_cfg_t CFG           = RBD_CFG_DEFAULT,
    parameter  int       METRIC_PORTS  = NUM_METRIC_PORTS,
    parameter  int       STREAM_DEPTH  = 16,
    parameter  int       STREAM_MARGIN = 4,
    parameter  type      commit_t      = rbd_pkg::rbd_commit_t,
    parameter  type      ctx_start_t   = rbd_pkg::rbd_ctx_start_t,
    parameter  type      metric_t      = rbd_pkg::rbd_metric_t,
    parameter  type      status_t      = rbd_pkg::rbd_status_beat_t,
    localparam int       LEVEL_W       = $clog2(CFG.STATUS_DEPTH + 1),
    localparam int       STATS_INDEX_W = CARRIER_W + $bits(rbd_outcome_e)
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic                                            commit_valid,
    output logic                                            commit_ready,
    input  commit_t                                         commit,
    input  logic                                            ctx_start_valid,
    input  ctx_start_t                                      ctx_start,
    input  logic       [    METRIC_PORTS-1:0]               metric_valid,
    output logic       [    METRIC_PORTS-1:0]               metric_ready,
    input  metric_t                                         metric             [METRIC_PORTS],
    output logic                                            status_valid,
    input  logic                                            status_ready,
    output status_t                                         status,
    output logic                                            stream_full,
    output logic       [CFG.NUM_CARRIERS-1:0][METRIC_W-1:0] noise_ref,
    output logic       [CFG.NUM_CARRIERS-1:0]               noise_ref_valid,
    input  logic                                            report_rd_valid,
    input  logic                                            report_rd_status,
    input  logic       [   STATS_INDEX_W-1:0]               report_rd_index,
    output logic                                            report_rd_rsp_valid,
    output logic       [                31:0]               report_rd_rsp_data,
    output logic       [         LEVEL_W-1:0]               status_level,
    output logic                                            status_overflow,
    output logic       [                31:0]               status_lost_count,
    output logic       [                31:0]               stream_lost_count
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int CONTEXTS = int'(CFG.NUM_CONTEXTS);
  localparam int CARRIERS = int'(CFG.NUM_CARRIERS);
  localparam int DEPTH = int'(CFG.STATUS_DEPTH);
  localparam int POINTER_W = $clog2(DEPTH);
  localparam int CONTEXT_W = $clog2(CONTEXTS);
  localparam int METRIC_KINDS = int'(MET_NOISE) + 1;
  localparam int STREAM_LEVEL_W = $clog2(STREAM_DEPTH + 1);
  localparam int OUTCOME_W = $bits(rbd_outcome_e);
  localparam int REASON_W = $bits(rbd_reason_e);
  localparam int WORD_W = 32;
  localparam int WORD_INDEX_W = $clog2(REPORT_WORDS);
  localparam logic [$clog2(WORD_W)-1:0] WORD_ZEROS = '0;
  localparam logic [WORD_INDEX_W-1:0] LAST_WORD = WORD_INDEX_W'(REPORT_WORDS - 1);

  localparam logic [LEVEL_W-1:0] FULL_LEVEL = LEVEL_W'(DEPTH);
  localparam logic [STREAM_LEVEL_W-1:0] STREAM_LAST_SLOT = STREAM_LEVEL_W'(STREAM_DEPTH - 1);
  localparam logic [STREAM_LEVEL_W-1:0] STREAM_FULL_LEVEL =
      STREAM_LEVEL_W'(STREAM_DEPTH - STREAM_MARGIN);
  localparam logic [METRIC_W-1:0] SLIPS_MAX = METRIC_W'((1 << SLIPS_W) - 1);
  localparam logic [METRIC_W-1:0] ITER_MAX = METRIC_W'((1 << ITER_W) - 1);

  // ==========================================================================
  // Per-context state
  // ==========================================================================

  logic [ CONTEXTS-1:0]            context_active;
  logic [ CONTEXTS-1:0]            noise_seen;
  logic [ CONTEXTS-1:0][GEN_W-1:0] context_gen;

  logic                            commit_fire;
  logic [CONTEXT_W-1:0]            commit_ctx;
  logic [CONTEXT_W-1:0]            start_ctx;

  assign commit_fire = commit_valid && commit_ready;
  assign commit_ctx  = commit.tag.ctx;
  assign start_ctx   = ctx_start.tag.ctx;

  // ==========================================================================
  // Metric ports
  // ==========================================================================

  // Each kind takes one write per clock, lowest port first. Allocation
  // clears the context's row in that clock, so metrics wait one clock.
  logic [METRIC_KINDS-1:0]                kind_write;
  logic [METRIC_KINDS-1:0][CONTEXT_W-1:0] kind_ctx;
  logic [METRIC_KINDS-1:0][ METRIC_W-1:0] kind_value;
  logic [METRIC_KINDS-1:0]                kind_taken;
  logic [METRIC_KINDS-1:0][ METRIC_W-1:0] metric_read;
  logic [METRIC_KINDS-1:0]                forward_valid;
  logic [METRIC_KINDS-1:0][ METRIC_W-1:0] forward_value;

  always_comb begin
    kind_write   = '0;
    kind_ctx     = '0;
    kind_value   = '0;
    kind_taken   = '0;
    metric_ready = '0;
    for (int port = 0; port < METRIC_PORTS; port++) begin
      if (!ctx_start_valid && metric_valid[port]) begin
        if (int'(metric[port].kind) >= METRIC_KINDS) begin
          metric_ready[port] = 1'b1;
        end else if (!kind_taken[metric[port].kind]) begin
          kind_taken[metric[port].kind] = 1'b1;
          metric_ready[port]            = 1'b1;
          if (context_active[metric[port].tag.ctx] &&
              context_gen[metric[port].tag.ctx] == metric[port].tag.gen) begin
            kind_write[metric[port].kind] = 1'b1;
            kind_ctx[metric[port].kind]   = metric[port].tag.ctx;
            kind_value[metric[port].kind] = metric[port].value;
          end
        end
      end
    end
  end

  for (genvar kind = 0; kind < METRIC_KINDS; kind++) begin : g_metric
    logic                 table_write;
    logic [CONTEXT_W-1:0] table_address;

    assign table_write   = ctx_start_valid || kind_write[kind];
    assign table_address = ctx_start_valid ? start_ctx : kind_ctx[kind];

    rbd_ram_2p #(
        .WIDTH(METRIC_W),
        .DEPTH(CONTEXTS)
    ) u_table (
        .clk    (clk),
        .rst_n  (rst_n),
        .wr_en  (table_write),
        .wr_addr(table_address),
        .wr_data(ctx_start_valid ? '0 : kind_value[kind]),
        .rd_en  (commit_fire),
        .rd_addr(commit_ctx),
        .rd_data(metric_read[kind])
    );

    // A metric written in the commit clock misses the table read, so it is forwarded
    always_ff @(posedge clk) begin
      forward_valid[kind] <= kind_write[kind] && kind_ctx[kind] == commit_ctx;
      forward_value[kind] <= kind_value[kind];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      context_active <= '0;
      noise_seen     <= '0;
      context_gen    <= '0;
    end else begin
      if (commit_fire && commit.has_context) context_active[commit_ctx] <= 1'b0;
      if (kind_write[MET_NOISE]) noise_seen[kind_ctx[MET_NOISE]] <= 1'b1;
      if (ctx_start_valid) begin
        context_active[start_ctx] <= 1'b1;
        noise_seen[start_ctx]     <= 1'b0;
        context_gen[start_ctx]    <= ctx_start.tag.gen;
      end
    end
  end

  // ==========================================================================
  // Commit pipeline, stage 1
  // ==========================================================================

  logic                                record_valid;
  logic                                record_has_context;
  logic                                record_noise_seen;
  rbd_tag_t                            record_tag;
  rbd_outcome_e                        record_outcome;
  rbd_reason_e                         record_reason;
  logic          [      CARRIER_W-1:0] record_carrier;
  logic          [        ENTRY_W-1:0] record_entry;
  logic          [   SLOT_INDEX_W-1:0] record_slot;
  logic          [     TERMINAL_W-1:0] record_terminal;
  logic          [PAYLOAD_BYTES_W-1:0] record_bytes;
  rbd_plan_ecc_t                       record_plan_ecc;
  logic                                noise_seen_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_ready <= 1'b0;
      record_valid <= 1'b0;
    end else begin
      commit_ready <= 1'b1;
      record_valid <= commit_fire;
    end
  end

  assign noise_seen_now = noise_seen[commit_ctx] ||
      (kind_write[MET_NOISE] && kind_ctx[MET_NOISE] == commit_ctx);

  always_ff @(posedge clk) begin
    if (commit_fire) begin
      record_has_context <= commit.has_context;
      record_noise_seen  <= noise_seen_now;
      record_tag         <= commit.tag;
      record_outcome     <= commit.outcome;
      record_reason      <= commit.reason;
      record_carrier     <= commit.desc.carrier;
      record_entry       <= commit.desc.entry;
      record_slot        <= commit.desc.slot_index;
      record_terminal    <= commit.desc.terminal;
      record_bytes       <= commit.desc.payload_bytes;
      record_plan_ecc    <= commit.plan_ecc;
    end
  end

  // ==========================================================================
  // Record and status word
  // ==========================================================================

  logic [METRIC_KINDS-1:0][METRIC_W-1:0] metric_value;
  logic [     SLIPS_W-1:0]               slips;
  logic [      ITER_W-1:0]               iterations;
  logic [    REPORT_W-1:0]               record;
  logic [       OUT_W-1:0]               status_word;
  logic                                  record_decoded;
  logic                                  record_plan_ecc_error;
  logic [  PLAN_WORDS-1:0]               unknown;
  logic                                  carrier_known;

  always_comb begin
    for (int kind = 0; kind < METRIC_KINDS; kind++) begin
      if (!record_has_context) metric_value[kind] = '0;
      else if (forward_valid[kind]) metric_value[kind] = forward_value[kind];
      else metric_value[kind] = metric_read[kind];
    end
  end

  assign slips = (metric_value[MET_SLIPS] > SLIPS_MAX) ? '1 : metric_value[MET_SLIPS][SLIPS_W-1:0];
  assign iterations = (metric_value[MET_ITERATIONS] > ITER_MAX) ? '1 :
      metric_value[MET_ITERATIONS][ITER_W-1:0];
  assign record_decoded = record_outcome == OUT_DECODED;
  assign record_plan_ecc_error = record_reason == RSN_PLAN_ECC;
  assign unknown = record_plan_ecc_error ? record_plan_ecc.unknown : '0;
  assign carrier_known = !unknown[0];

  always_comb begin
    record                                    = '0;

    // Word 0
    record[RW0_SLOT_LSB+:SLOT_INDEX_W]        = record_slot;
    record[RW0_TERMINAL_LSB+:TERMINAL_W]      = record_terminal;

    // Word 1
    record[WORD_W+RW1_CARRIER_LSB+:CARRIER_W] = record_carrier;
    record[WORD_W+RW1_ENTRY_LSB+:ENTRY_W]     = record_entry;
    record[WORD_W+RW1_OUTCOME_LSB+:OUTCOME_W] = record_outcome;
    record[WORD_W+RW1_REASON_LSB+:REASON_W]   = record_reason;
    record[WORD_W+RW1_ITER_LSB+:ITER_W]       = iterations;
    record[WORD_W+RW1_SLIPS_LSB+:SLIPS_W]     = slips;

    // Words 2 and 3
    if (record_plan_ecc_error) begin
      record[2*WORD_W+RW2_UNKNOWN_LSB+:PLAN_WORDS] = unknown;
      record[2*WORD_W+RW2_BANK_BIT]                = record_plan_ecc.bank;
    end else begin
      record[2*WORD_W+RW2_ESN0_LSB+:METRIC_W]   = metric_value[MET_ESN0];
      record[2*WORD_W+RW2_FREQ_LSB+:METRIC_W]   = metric_value[MET_FREQ];
      record[3*WORD_W+RW3_TIMING_LSB+:METRIC_W] = metric_value[MET_TIMING];
      record[3*WORD_W+RW3_POWER_LSB+:METRIC_W]  = metric_value[MET_POWER];
    end
  end

  always_comb begin
    status_word                                = '0;
    status_word[SW_SLOT_LSB+:SLOT_INDEX_W]     = record_slot;
    status_word[SW_TERMINAL_LSB+:TERMINAL_W]   = record_terminal;
    status_word[SW_CARRIER_LSB+:CARRIER_W]     = record_carrier;
    status_word[SW_OUTCOME_LSB+:OUTCOME_W]     = record_outcome;
    status_word[SW_REASON_LSB+:REASON_W]       = record_reason;
    status_word[SW_ITER_LSB+:ITER_W]           = iterations;
    status_word[SW_BYTES_LSB+:PAYLOAD_BYTES_W] = record_decoded ? record_bytes : '0;
    status_word[SW_UNKNOWN_LSB+:PLAN_WORDS]    = unknown;
  end

  // ==========================================================================
  // Status FIFO
  // ==========================================================================

  logic [POINTER_W-1:0] write_pointer;
  logic [POINTER_W-1:0] read_pointer;
  logic                 read_last_word;
  logic                 status_pop;
  logic                 status_write;
  logic [ REPORT_W-1:0] head_record;

  assign read_last_word = report_rd_index[WORD_INDEX_W-1:0] == LAST_WORD;
  assign status_pop = report_rd_valid && report_rd_status && read_last_word && status_level != '0;
  assign status_write = record_valid && (status_level != FULL_LEVEL || status_pop);

  rbd_ram_2p #(
      .WIDTH(REPORT_W),
      .DEPTH(DEPTH)
  ) u_status_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (status_write),
      .wr_addr(write_pointer),
      .wr_data(record),
      .rd_en  (report_rd_valid && report_rd_status),
      .rd_addr(read_pointer),
      .rd_data(head_record)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer     <= '0;
      read_pointer      <= '0;
      status_level      <= '0;
      status_overflow   <= 1'b0;
      status_lost_count <= '0;
    end else begin
      if (status_write) write_pointer <= write_pointer + 1'b1;
      if (status_pop) read_pointer <= read_pointer + 1'b1;
      status_level    <= status_level + LEVEL_W'(status_write) - LEVEL_W'(status_pop);
      status_overflow <= record_valid && !status_write;
      if (record_valid && !status_write && status_lost_count != '1) begin
        status_lost_count <= status_lost_count + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Stream queue
  // ==========================================================================

  // Only the framer's claim makes a decoded outcome and it holds one payload
  // at a time, so the last slot is kept for it and its status word is never lost
  logic                         stream_push;
  logic                         stream_in_ready;
  logic    [STREAM_LEVEL_W-1:0] stream_level;
  status_t                      stream_entry;

  assign stream_push = record_valid &&
      (record_decoded ? stream_in_ready : stream_level < STREAM_LAST_SLOT);
  assign stream_entry.tag = record_tag;
  assign stream_entry.word = status_word;

  rbd_fifo #(
      .T    (status_t),
      .DEPTH(STREAM_DEPTH)
  ) u_stream_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (stream_push),
      .in_ready (stream_in_ready),
      .in_data  (stream_entry),
      .out_valid(status_valid),
      .out_ready(status_ready),
      .out_data (status),
      .level    (stream_level)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_full       <= 1'b0;
      stream_lost_count <= '0;
    end else begin
      stream_full <= stream_level >= STREAM_FULL_LEVEL;
      if (record_valid && !stream_push && stream_lost_count != '1) begin
        stream_lost_count <= stream_lost_count + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Statistics and noise reference
  // ==========================================================================

  logic [CARRIERS-1:0][NUM_OUTCOMES-1:0][WORD_W-1:0] stats;
  logic [CARRIERS-1:0][NUM_OUTCOMES-1:0]             count_select;
  logic [  WORD_W-1:0]                               count_current;

  // The counter to update is decoded a clock early, so each select bit fans
  // out to one counter and the read-modify-write stays within a clock
  always_comb begin
    count_current = '0;
    for (int carrier = 0; carrier < CARRIERS; carrier++) begin
      for (int outcome = 0; outcome < NUM_OUTCOMES; outcome++) begin
        if (count_select[carrier][outcome]) count_current |= stats[carrier][outcome];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_select    <= '0;
      stats           <= '0;
      noise_ref       <= '0;
      noise_ref_valid <= '0;
    end else begin
      for (int carrier = 0; carrier < CARRIERS; carrier++) begin
        for (int outcome = 0; outcome < NUM_OUTCOMES; outcome++) begin
          count_select[carrier][outcome] <= record_valid && carrier_known &&
              record_carrier == CARRIER_W'(unsigned'(carrier)) &&
              record_outcome == rbd_outcome_e'(outcome);
          if (count_select[carrier][outcome] && count_current != '1) begin
            stats[carrier][outcome] <= count_current + 1'b1;
          end
        end
      end

      // Only a decoded burst is trusted as a noise reference
      if (record_valid && record_decoded && record_has_context && record_noise_seen) begin
        noise_ref[record_carrier]       <= metric_value[MET_NOISE];
        noise_ref_valid[record_carrier] <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Read port
  // ==========================================================================

  logic                    read_status;
  logic                    read_empty;
  logic [WORD_INDEX_W-1:0] read_word;
  logic [   OUTCOME_W-1:0] read_outcome;
  logic [   CARRIER_W-1:0] read_carrier;
  logic [      WORD_W-1:0] read_stats;

  assign read_outcome = report_rd_index[OUTCOME_W-1:0];
  assign read_carrier = report_rd_index[OUTCOME_W+:CARRIER_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_rd_rsp_valid <= 1'b0;
    end else begin
      report_rd_rsp_valid <= report_rd_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (report_rd_valid) begin
      read_status <= report_rd_status;
      read_empty  <= status_level == '0;
      read_word   <= report_rd_index[WORD_INDEX_W-1:0];
      read_stats  <= '0;
      if (int'(read_outcome) < NUM_OUTCOMES) begin
        read_stats <= stats[read_carrier][read_outcome];
      end
    end
  end

  always_comb begin
    if (!read_status) report_rd_rsp_data = read_stats;
    else if (read_empty) report_rd_rsp_data = '0;
    else report_rd_rsp_data = head_record[{read_word, WORD_ZEROS}+:WORD_W];
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic status_stall;

  assign status_stall = status_valid && !status_ready;

  assert property (@(posedge clk) disable iff (!rst_n) status_level <= FULL_LEVEL);
  assert property (@(posedge clk) disable iff (!rst_n)
                   record_valid && record_decoded |-> stream_push);
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(ctx_start_valid && commit_fire && commit.has_context &&
                     commit_ctx == start_ctx));
  assert property (@(posedge clk) disable iff (!rst_n) status_stall |=> status_valid);
  assert property (@(posedge clk) disable iff (!rst_n) status_stall |=> $stable(status));
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(commit_ready));
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(metric_ready));
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(report_rd_rsp_valid));
`endif

endmodule
