// ============================================================================
// rbd_ldpc_loader.sv : fills a job's APP buffers from the LLR pool
// ============================================================================

module rbd_ldpc_loader
  import rbd_pkg::*;
  import rbd_ldpc_pkg::*;
#(
    parameter rbd_cfg_t CFG = RBD_CFG_DEFAULT,
    parameter type job_t = rbd_pkg::rbd_job_t,
    parameter type load_req_t = rbd_pkg::rbd_llr_load_req_t,
    parameter type load_rsp_t = rbd_pkg::rbd_llr_load_rsp_t,
    parameter type region_t = rbd_pkg::rbd_region_t
) (
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    // job to load
    input  logic                                                 start,
    input  job_t                                                 start_job,
    input  logic      [ GROUP_W-1:0]                             start_leader,
    input  logic      [  GROUPS-1:0]                             start_members,
    input  logic      [  GROUPS-1:0]                             start_slots,
    input  logic                                                 cancel,
    output logic                                                 idle,
    output logic                                                 done,
    output logic                                                 failed,
    // LLR pool
    output logic                                                 load_req_valid,
    input  logic                                                 load_req_ready,
    output load_req_t                                            load_req,
    input  logic                                                 load_rsp_valid,
    input  load_rsp_t                                            load_rsp,
    // region release
    output logic                                                 region_release_valid,
    input  logic                                                 region_release_ready,
    output region_t                                              region_release,
    // APP buffer writes
    output logic      [  GROUPS-1:0]                             write_valid,
    output logic      [  GROUPS-1:0]                             write_slot,
    output logic      [COLUMN_W-1:0]                             write_column,
    output logic      [  GROUPS-1:0][GROUP_LANES-1:0][APP_W-1:0] write_data
);

  localparam int LANES = GROUPS * GROUP_LANES;
  localparam int BEAT = LOAD_LLRS;
  localparam int CB_POSITION_W = NCB_W + 1;
  localparam int PUNCTURED = 2;
  localparam int INFO_COLUMNS = 10;
  localparam int RESPONSE_LATENCY = 3;  // the LLR pool's POOL_LATENCY
  localparam int BEAT_SHIFT = $clog2(BEAT);
  localparam int LANE_SHIFT = $clog2(APP_W);
  localparam logic [ZC_W:0] BEAT_LANES = (ZC_W + 1)'(unsigned'(BEAT));
  localparam logic [COLUMN_W-1:0] LAST_PUNCTURED = COLUMN_W'(unsigned'(PUNCTURED - 1));
  localparam logic [COLUMN_W-1:0] SYSTEMATIC_COLUMNS = COLUMN_W'(unsigned'(INFO_COLUMNS));
  localparam logic [ROWS_W-1:0] ROW_OFFSET = ROWS_W'(unsigned'(INFO_COLUMNS - PUNCTURED));
  localparam logic [CB_POSITION_W-1:0] BEAT_ROUND = CB_POSITION_W'(unsigned'(BEAT - 1));

  typedef logic [LANES-1:0][APP_W-1:0] lanes_t;
  typedef logic [LANES*APP_W-1:0] wide_t;

  typedef enum logic [2:0] {
    LOAD_IDLE,
    LOAD_RUN,
    LOAD_DRAIN,
    LOAD_RELEASE
  } state_e;

  state_e                        state;
  job_t                          job;
  logic   [         GROUP_W-1:0] leader;
  logic   [          GROUPS-1:0] members;
  logic   [          GROUPS-1:0] slots;
  logic   [            ZC_W-1:0] zc;

  logic   [   CB_POSITION_W-1:0] transmitted_end;
  logic   [   CB_POSITION_W-1:0] filler_low;
  logic   [   CB_POSITION_W-1:0] filler_high;
  logic   [         LLR_ROW_W:0] request_rows;
  logic   [        COLUMN_W-1:0] columns;

  logic   [         LLR_ROW_W:0] request_row;
  logic   [         LLR_ROW_W:0] response_row;
  logic   [RESPONSE_LATENCY-1:0] in_flight;
  logic                          request_held;
  logic                          zero_column;

  // ==========================================================================
  // Requests
  // ==========================================================================

  // A request already offered stays valid until it is taken, also after a
  // cancel or a load error
  assign load_req_valid = (state == LOAD_RUN && request_row < request_rows) || request_held;
  assign load_req       = '{tag: job.tag, region: job.region, row: request_row[LLR_ROW_W-1:0]};

  // ==========================================================================
  // Stage 1: position rules on each response
  // ==========================================================================

  logic                       stage_valid;
  logic [BEAT-1:0][APP_W-1:0] stage_value;
  logic [BEAT-1:0][APP_W-1:0] value;

  always_comb begin
    for (int index = 0; index < BEAT; index++) begin
      logic [CB_POSITION_W-1:0] position;
      position = {response_row, {BEAT_SHIFT{1'b0}}} + CB_POSITION_W'(unsigned'(index));
      if (position >= transmitted_end) value[index] = '0;
      else if (position >= filler_low && position < filler_high) value[index] = APP_W'(APP_MAX);
      else
        value[index] = {
          {(APP_W - CH_LLR_W) {load_rsp.llr[index][CH_LLR_W-1]}}, load_rsp.llr[index]
        };
    end
  end

  // ==========================================================================
  // Stage 2: column assembly
  // ==========================================================================

  logic [   LANES-1:0][APP_W-1:0] column_buffer;
  logic [    ZC_W-1:0]            fill;
  logic [COLUMN_W-1:0]            column;
  logic [   LANES-1:0][APP_W-1:0] placed;
  logic [   LANES-1:0][APP_W-1:0] merged;
  logic [   LANES-1:0][APP_W-1:0] remainder;
  logic [      ZC_W:0]            filled;
  logic                           complete;

  assign placed    = lanes_t'(wide_t'(stage_value) << {fill, {LANE_SHIFT{1'b0}}});
  assign remainder = lanes_t'(wide_t'(stage_value) >> {zc - fill, {LANE_SHIFT{1'b0}}});
  assign filled    = {1'b0, fill} + BEAT_LANES;
  assign complete  = filled >= (ZC_W + 1)'(zc);

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      merged[lane] = (unsigned'(lane) < 32'(zc)) ? (column_buffer[lane] | placed[lane]) : '0;
    end
  end

  logic                        write_pending;
  logic [LANES-1:0][APP_W-1:0] write_word;

  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      logic [GROUP_W-1:0] member;
      member             = GROUP_W'(unsigned'(group)) - leader;
      write_valid[group] = write_pending && members[group];
      write_slot[group]  = slots[group];
      write_data[group]  = write_word[32'(member)*unsigned'(GROUP_LANES)+:GROUP_LANES];
    end
  end

  // ==========================================================================
  // Control
  // ==========================================================================

  logic last_column;
  logic responding;

  assign last_column = column == columns - 1'b1;
  assign responding  = load_rsp_valid && in_flight[RESPONSE_LATENCY-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state                <= LOAD_IDLE;
      job                  <= '0;
      leader               <= '0;
      members              <= '0;
      slots                <= '0;
      zc                   <= '0;
      transmitted_end      <= '0;
      filler_low           <= '0;
      filler_high          <= '0;
      request_rows         <= '0;
      columns              <= '0;
      request_row          <= '0;
      response_row         <= '0;
      in_flight            <= '0;
      request_held         <= 1'b0;
      zero_column          <= 1'b0;
      stage_valid          <= 1'b0;
      fill                 <= '0;
      column               <= '0;
      write_pending        <= 1'b0;
      write_column         <= '0;
      done                 <= 1'b0;
      failed               <= 1'b0;
      region_release_valid <= 1'b0;
    end else begin
      done          <= 1'b0;
      failed        <= 1'b0;
      write_pending <= 1'b0;
      in_flight     <= {in_flight[RESPONSE_LATENCY-2:0], load_req_valid && load_req_ready};
      request_held  <= load_req_valid && !load_req_ready;
      stage_valid   <= responding && state == LOAD_RUN;
      if (responding) response_row <= response_row + 1'b1;
      if (load_req_valid && load_req_ready) request_row <= request_row + 1'b1;

      case (state)
        LOAD_IDLE: begin
          if (start) state <= LOAD_RUN;
        end

        LOAD_RUN: begin
          // Punctured columns are written as zeros while the first rows are
          // still on their way from the pool
          if (zero_column) begin
            write_pending <= 1'b1;
            write_column  <= column;
            write_word    <= '0;
            column        <= column + 1'b1;
            if (column == LAST_PUNCTURED) zero_column <= 1'b0;
          end else if (stage_valid) begin
            if (complete) begin
              write_pending <= 1'b1;
              write_column  <= column;
              write_word    <= merged;
              column_buffer <= remainder;
              fill          <= ZC_W'(filled - (ZC_W + 1)'(zc));
              column        <= column + 1'b1;
              if (last_column) begin
                state                <= LOAD_RELEASE;
                done                 <= 1'b1;
                region_release_valid <= 1'b1;
              end
            end else begin
              column_buffer <= merged;
              fill          <= ZC_W'(filled);
            end
          end
          if (responding && load_rsp.error) begin
            state  <= LOAD_DRAIN;
            failed <= 1'b1;
          end
          if (cancel) begin
            state                <= LOAD_DRAIN;
            done                 <= 1'b0;
            region_release_valid <= 1'b0;
          end
        end

        LOAD_DRAIN: begin
          if (in_flight == '0 && !load_req_valid) state <= LOAD_IDLE;
        end

        LOAD_RELEASE: begin
          if (region_release_ready) begin
            region_release_valid <= 1'b0;
            state                <= LOAD_IDLE;
          end
        end

        default: state <= LOAD_IDLE;
      endcase

      if (start && state == LOAD_IDLE) begin
        job <= start_job;
        leader <= start_leader;
        members <= start_members;
        slots <= start_slots;
        zc <= start_job.code.zc;
        transmitted_end <= (start_job.code.e + CB_POSITION_W'(start_job.code.filler) >
            CB_POSITION_W'(start_job.code.ncb)) ? CB_POSITION_W'(start_job.code.ncb) :
            start_job.code.e + CB_POSITION_W'(start_job.code.filler);
        filler_low      <= CB_POSITION_W'(start_job.code.k_prime) -
            CB_POSITION_W'({start_job.code.zc, 1'b0});
        filler_high <= CB_POSITION_W'(start_job.code.k) - CB_POSITION_W'({start_job.code.zc, 1'b0});
        request_rows    <= (LLR_ROW_W + 1)'((CB_POSITION_W'(start_job.code.rows + ROW_OFFSET) *
            CB_POSITION_W'(start_job.code.zc) + BEAT_ROUND) >> BEAT_SHIFT);
        columns <= start_job.code.rows + SYSTEMATIC_COLUMNS;
        request_row <= '0;
        response_row <= '0;
        zero_column <= 1'b1;
        column <= '0;
        fill <= '0;
        column_buffer <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (responding) stage_value <= value;
  end

  assign idle           = state == LOAD_IDLE;
  assign region_release = '{tag: job.tag, pool: POOL_LLR, region: job.region};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) start |-> idle);
  assert property (@(posedge clk) disable iff (!rst_n)
      load_rsp_valid |-> in_flight[RESPONSE_LATENCY-1]);
  assert property (@(posedge clk) disable iff (!rst_n)
      load_req_valid && !load_req_ready |=> load_req_valid && $stable(
      load_req
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      region_release_valid && !region_release_ready |=> region_release_valid);
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_valid && state == LOAD_RUN |-> !zero_column);
`endif

endmodule
