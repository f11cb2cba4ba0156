// ============================================================================
// rbd_phase_tracker_lanes.sv : interleaved runs, interpolation and derotation
// ============================================================================

module rbd_phase_tracker_lanes
  import rbd_pkg::*;
  import rbd_phase_tracker_pkg::*;
#(
    parameter int CONTEXTS  = 64,
    parameter int OUT_DEPTH = 24
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic            [ CONTEXTS-1:0] live,
    input  rbd_tag_t                        ctx_tag        [CONTEXTS],
    // Prepared runs
    input  logic                            prepared_valid,
    input  run_t                            prepared,
    output logic                            prepared_pop,
    // Symbol buffer
    output logic                            symbuf_rd_valid,
    output rbd_symbuf_rd_t                  symbuf_rd,
    input  logic                            symbuf_rsp_valid,
    input  rbd_symbuf_rsp_t                 symbuf_rsp,
    output logic                            sym_freed_valid,
    output rbd_sym_count_t                  sym_freed,
    // Derotated symbols
    output logic                            out_valid,
    output rbd_tag_t                        out_tag,
    output rbd_sym_kind_e                   out_kind,
    output logic                            out_last,
    output logic signed     [ SAMPLE_W-1:0] out_x,
    output logic signed     [ SAMPLE_W-1:0] out_y,
    input  logic                            out_pop,
    // Burst end
    output logic                            done_valid,
    output rbd_tag_t                        done_tag,
    output logic            [SREGION_W-1:0] done_region,
    output logic            [   SLIP_W-1:0] done_slips
);

  localparam int CTX_BITS = $clog2(CONTEXTS);
  localparam int ROTATE_LATENCY = (SAMPLE_W + 1) / 2 + 3;
  localparam int CREDIT_W = $clog2(OUT_DEPTH + 1);
  localparam int LANES = 4;
  localparam int READS = 12;
  localparam int READ_W = $clog2(READS + 1);
  localparam int RESPONSE_WAIT = 15;

  typedef logic [CTX_BITS-1:0] ctx_t;
  typedef logic [$clog2(LANES)-1:0] lane_t;

  // ==========================================================================
  // Run lanes
  // ==========================================================================

  // Runs of different contexts take turns, one symbol a clock, because the
  // dematcher accepts a second beat of one context only three clocks after
  // the first. One run at a time would pass a third of a symbol a clock.
  logic  [   LANES-1:0] lane_busy;
  run_t                 lane_run    [LANES];
  logic  [         5:0] lane_index  [LANES];
  logic  [   LANES-1:0] lane_grant;
  lane_t                issue_lane;
  run_t                 run;
  logic  [         5:0] run_index;
  logic  [CREDIT_W-1:0] credit_used;
  logic                 issue;
  logic                 run_end;
  logic  [   LANES-1:0] lane_open;
  logic  [   LANES-1:0] lane_clash;
  lane_t                fill_lane;
  logic                 read_room;

  assign issue     = lane_busy != '0 && credit_used < CREDIT_W'(unsigned'(OUT_DEPTH)) && read_room;
  assign run       = lane_run[issue_lane];
  assign run_index = lane_index[issue_lane];
  assign run_end   = issue && run_index == run.geometry.length;

  rbd_rr_arbiter #(
      .N(LANES)
  ) u_lane_turn (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (lane_busy),
      .advance    (issue),
      .grant      (lane_grant),
      .grant_index(issue_lane)
  );

  // A run enters a free lane, or the lane that ends in this clock, and waits
  // while another lane still holds its context, which keeps each context's
  // symbols in order
  always_comb begin
    lane_open = ~lane_busy | (run_end ? lane_grant : '0);
    for (int l = 0; l < LANES; l++) begin
      lane_clash[l] = lane_busy[l] && !(run_end && lane_grant[l]) &&
          lane_run[l].geometry.ctx == prepared.geometry.ctx;
    end
    fill_lane = '0;
    for (int l = LANES - 1; l >= 0; l--) if (lane_open[l]) fill_lane = lane_t'(l);
  end

  assign prepared_pop = prepared_valid && lane_open != '0 && lane_clash == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_busy   <= '0;
      credit_used <= '0;
    end else begin
      credit_used <= credit_used + CREDIT_W'(issue) - CREDIT_W'(out_pop);
      if (run_end) lane_busy[issue_lane] <= 1'b0;
      if (prepared_pop) lane_busy[fill_lane] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) lane_index[issue_lane] <= run_index + 1'b1;
    if (prepared_pop) begin
      lane_run[fill_lane]   <= prepared;
      lane_index[fill_lane] <= '0;
    end
  end

  // ==========================================================================
  // Symbol pipeline
  // ==========================================================================

  // Run values the symbol pipeline needs after the issue, and after the NCO
  typedef struct packed {
    logic                        freed_counts;
    pos_t                        freed;
    logic        [HALF_POS_W-1:0] anchor;
    logic        [           7:0] span;
    logic signed [    FREQ_W-1:0] freq;
    turn_t                       phase0;
    turn_t                       left;
    turn_t                       right;
    logic                        slip;
    logic signed [   SLOPE_W-1:0] slope;
  } symbol_run_t;

  typedef struct packed {
    turn_t      left;
    turn_t      right;
    logic       slip;
    logic [7:0] span;
  } phase_run_t;

  typedef struct packed {
    ctx_t                        ctx;
    rbd_tag_t                    tag;
    rbd_sym_kind_e               kind;
    logic                        last;
    logic                        live;
    logic        [SREGION_W-1:0] region;
    logic        [   SLIP_W-1:0] slips;
  } sym_side_t;

  logic            e1_valid;
  sym_side_t       e1_side;
  symbol_run_t     e1_run;
  pos_t            e1_pos;
  logic      [5:0] e1_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) e1_valid <= 1'b0;
    else e1_valid <= issue;
  end

  always_ff @(posedge clk) begin
    e1_run.freed_counts <= run.geometry.freed_counts;
    e1_run.freed        <= run.geometry.freed;
    e1_run.anchor       <= run.geometry.anchor;
    e1_run.span         <= run.geometry.span;
    e1_run.freq         <= run.burst.freq;
    e1_run.phase0       <= run.burst.phase0;
    e1_run.left         <= run.left;
    e1_run.right        <= run.right;
    e1_run.slip         <= run.slip;
    e1_run.slope        <= run.slope;
    e1_pos <= run.geometry.start + pos_t'(run_index);
    e1_index <= run_index;
    e1_side.ctx <= run.geometry.ctx;
    e1_side.tag <= run.geometry.tag;
    e1_side.last <= run.geometry.burst_end && run_index == run.geometry.length;
    e1_side.live <= 1'b0;
    e1_side.region <= run.burst.region;
    e1_side.slips <= run.burst.slips;
    case (run.geometry.piece)
      PIECE_PREAMBLE:                       e1_side.kind <= SYM_PREAMBLE;
      PIECE_DATA:                           e1_side.kind <= SYM_DATA;
      PIECE_FIRST, PIECE_PILOT, PIECE_DONE: e1_side.kind <= SYM_PILOT;
      default:                              e1_side.kind <= SYM_PILOT;
    endcase
  end

  // A killed context's symbols still take their credit but read nothing
  logic e1_live;
  assign e1_live = live[e1_side.ctx] && ctx_tag[e1_side.ctx] == e1_side.tag;

  assign symbuf_rd_valid  = e1_valid && e1_live;
  assign symbuf_rd.tag    = e1_side.tag;
  assign symbuf_rd.region = e1_side.region;
  assign symbuf_rd.index  = e1_pos;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sym_freed_valid <= 1'b0;
    else sym_freed_valid <= e1_valid && e1_live;
  end

  always_ff @(posedge clk) begin
    sym_freed.tag   <= e1_side.tag;
    sym_freed.count <= e1_run.freed_counts ? e1_pos + 1'b1 : e1_run.freed;
  end

  // NCO and interpolation products
  logic                               e2_valid;
  sym_side_t                          e2_side;
  phase_run_t                         e2_run;
  turn_t                              e2_nco;
  logic signed [SLOPE_W+HALF_POS_W:0] e2_product;
  logic        [      HALF_POS_W-1:0] e2_offset;
  logic        [      HALF_POS_W-1:0] e1_offset;

  assign e1_offset = (HALF_POS_W'(e1_pos) << 1) - e1_run.anchor;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) e2_valid <= 1'b0;
    else e2_valid <= e1_valid;
  end

  always_ff @(posedge clk) begin
    e2_side <= e1_side;
    e2_side.live <= e1_live;
    e2_run <= '{left: e1_run.left, right: e1_run.right, slip: e1_run.slip, span: e1_run.span};
    e2_offset <= e1_offset;
    e2_nco       <= e1_run.phase0 +
        turn_t'(unsigned'(32'(e1_run.freq) * signed'(32'(e1_pos))));
    e2_product   <= (SLOPE_W + HALF_POS_W + 1)'(signed'(e1_run.slope)) *
        (SLOPE_W + HALF_POS_W + 1)'(signed'({1'b0, e1_offset}));
  end

  // Symbol phase and rotation angle
  logic      e3_valid;
  sym_side_t e3_side;
  turn_t     e3_angle;
  turn_t     e2_phase;

  always_comb begin
    if (e2_side.kind != SYM_DATA) begin
      e2_phase = e2_run.left;
    end else if (e2_run.slip) begin
      e2_phase = (9'(e2_offset) << 1) < 9'(e2_run.span) ? e2_run.left : e2_run.right;
    end else begin
      e2_phase = e2_run.left + turn_t'(e2_product >>> 16);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) e3_valid <= 1'b0;
    else e3_valid <= e2_valid;
  end

  always_ff @(posedge clk) begin
    e3_side  <= e2_side;
    e3_angle <= -(e2_nco + e2_phase);
  end

  // ==========================================================================
  // Read responses
  // ==========================================================================

  // The buffer's answer can take any number of clocks, so each symbol waits
  // in the side queue for its response. A read of a killed context can be
  // dropped by the buffer, which answers every other read in order. Such a
  // read is given up when a response of another context is waiting, or after
  // RESPONSE_WAIT clocks at the head, longer than any response takes.
  typedef struct packed {
    sym_side_t side;
    turn_t     angle;
    logic      read;
  } waiting_t;

  localparam int WAIT_W = $clog2(RESPONSE_WAIT + 1);

  waiting_t                     wait_in;
  logic                         wait_in_ready;
  logic                         wait_valid;
  waiting_t                     wait_head;
  logic                         wait_pop;
  logic                         answer_valid;
  logic                         answer_in_ready;
  rbd_symbuf_rsp_t              answer;
  logic                         answer_pop;
  logic        [READ_W-1:0]     in_flight;
  logic        [WAIT_W-1:0]     head_wait;
  logic                         head_dead;
  logic                         head_answered;
  logic                         head_given_up;
  logic        [READ_W-1:0]     unused_wait_level;
  logic        [READ_W-1:0]     unused_answer_level;

  always_comb begin
    wait_in       = '0;
    wait_in.side  = e3_side;
    wait_in.angle = e3_angle;
    wait_in.read  = e3_side.live;
  end

  rbd_fifo #(
      .T    (waiting_t),
      .DEPTH(READS)
  ) u_waiting (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (e3_valid),
      .in_ready (wait_in_ready),
      .in_data  (wait_in),
      .out_valid(wait_valid),
      .out_ready(wait_pop),
      .out_data (wait_head),
      .level    (unused_wait_level)
  );

  rbd_fifo #(
      .T    (rbd_symbuf_rsp_t),
      .DEPTH(READS)
  ) u_answers (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (symbuf_rsp_valid),
      .in_ready (answer_in_ready),
      .in_data  (symbuf_rsp),
      .out_valid(answer_valid),
      .out_ready(answer_pop),
      .out_data (answer),
      .level    (unused_answer_level)
  );

  assign head_dead     = !(live[wait_head.side.ctx] && ctx_tag[wait_head.side.ctx] == wait_head.side.tag);
  assign head_answered = answer_valid && answer.tag == wait_head.side.tag;
  assign head_given_up = head_dead && (answer_valid || head_wait == WAIT_W'(unsigned'(RESPONSE_WAIT)));
  assign wait_pop      = wait_valid && (!wait_head.read || head_answered || head_given_up);
  assign answer_pop    = wait_valid && wait_head.read && head_answered;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) head_wait <= '0;
    else if (wait_pop || !wait_valid) head_wait <= '0;
    else if (head_wait != WAIT_W'(unsigned'(RESPONSE_WAIT))) head_wait <= head_wait + 1'b1;
  end

  // Symbols issued and not yet out of the side queue
  assign read_room = in_flight < READ_W'(unsigned'(READS));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) in_flight <= '0;
    else in_flight <= in_flight + READ_W'(issue) - READ_W'(wait_pop);
  end

  // The response word is registered before the CORDIC
  logic                       e4_valid;
  sym_side_t                  e4_side;
  turn_t                      e4_angle;
  logic signed [SAMPLE_W-1:0] e4_x;
  logic signed [SAMPLE_W-1:0] e4_y;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) e4_valid <= 1'b0;
    else e4_valid <= wait_pop;
  end

  always_ff @(posedge clk) begin
    e4_side      <= wait_head.side;
    e4_side.live <= wait_head.side.live && head_answered;
    e4_angle     <= wait_head.angle;
    e4_x         <= signed'(answer.data[SAMPLE_W-1:0]);
    e4_y         <= signed'(answer.data[IQ_W-1:SAMPLE_W]);
  end

  sym_side_t [ROTATE_LATENCY-1:0] rot_delay;

  rbd_cordic_rotate #(
      .WIDTH               (SAMPLE_W),
      .ANGLE_W             (PHASE_W),
      .ITERATIONS          (SAMPLE_W),
      .ITERATIONS_PER_STAGE(2)
  ) u_rotate (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (e4_valid),
      .in_x     (e4_x),
      .in_y     (e4_y),
      .in_angle (e4_angle),
      .out_valid(out_valid),
      .out_x    (out_x),
      .out_y    (out_y)
  );

  always_ff @(posedge clk) begin
    rot_delay[0] <= e4_side;
    for (int k = 1; k < ROTATE_LATENCY; k++) rot_delay[k] <= rot_delay[k-1];
  end

  assign out_tag  = rot_delay[ROTATE_LATENCY-1].tag;
  assign out_kind = rot_delay[ROTATE_LATENCY-1].kind;
  assign out_last = rot_delay[ROTATE_LATENCY-1].last;

  // The region goes back once the last symbol has been read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) done_valid <= 1'b0;
    else
      done_valid <= e4_valid && e4_side.last && e4_side.live &&
        live[e4_side.ctx] && ctx_tag[e4_side.ctx] == e4_side.tag;
  end

  always_ff @(posedge clk) begin
    done_tag    <= e4_side.tag;
    done_region <= e4_side.region;
    done_slips  <= e4_side.slips;
  end

  logic unused_inputs;
  assign unused_inputs = ^{answer.error, e1_index, e2_offset, unused_wait_level,
                           unused_answer_level};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic lanes_distinct;

  always_comb begin
    lanes_distinct = 1'b1;
    for (int l = 0; l < LANES; l++) begin
      for (int m = l + 1; m < LANES; m++) begin
        if (lane_busy[l] && lane_busy[m] && lane_run[l].geometry.ctx == lane_run[m].geometry.ctx)
          lanes_distinct = 1'b0;
      end
    end
  end

  a_lane_contexts :
  assert property (@(posedge clk) disable iff (!rst_n) lanes_distinct);
  a_credit :
  assert property (@(posedge clk) disable iff (!rst_n) credit_used <= CREDIT_W'(unsigned'(OUT_DEPTH)));
  a_waiting_room :
  assert property (@(posedge clk) disable iff (!rst_n) e3_valid |-> wait_in_ready);
  a_answer_room :
  assert property (@(posedge clk) disable iff (!rst_n) symbuf_rsp_valid |-> answer_in_ready);
  a_answer_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      answer_valid && wait_valid && wait_head.read && !head_dead |-> head_answered);
`endif

endmodule
