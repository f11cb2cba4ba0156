// ============================================================================
// rbd_sample_ring.sv : per-carrier circular sample store with SECDED
// ============================================================================

module rbd_sample_ring
  import rbd_pkg::*;
#(
    parameter rbd_cfg_t CFG        = RBD_CFG_DEFAULT,
    parameter type      ring_wr_t  = rbd_ring_wr_t,
    parameter type      ring_req_t = rbd_ring_req_t,
    parameter type      ring_rsp_t = rbd_ring_rsp_t
) (
    input logic clk,
    input logic rst_n,

    // Writer
    input logic     ring_wr_valid,
    input ring_wr_t ring_wr,

    // Detector reader
    input  logic      det_ring_req_valid,
    output logic      det_ring_req_ready,
    input  ring_req_t det_ring_req,
    output logic      det_ring_rsp_valid,
    output ring_rsp_t det_ring_rsp,

    // Timing engine reader
    input  logic      tim_ring_req_valid,
    output logic      tim_ring_req_ready,
    input  ring_req_t tim_ring_req,
    output logic      tim_ring_rsp_valid,
    output ring_rsp_t tim_ring_rsp,

    // Memory errors
    output logic           mem_event_valid,
    input  logic           mem_event_ready,
    output rbd_mem_event_t mem_event,

    output logic sweep_done
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int CARRIERS = int'(CFG.NUM_CARRIERS);
  localparam int RING_WORDS = int'(CFG.RING_SYMBOLS) / 2;
  localparam int RING_WORD_INDEX_W = $clog2(RING_WORDS);
  localparam int DEPTH = CARRIERS * RING_WORDS;
  localparam int ADDR_W = $clog2(DEPTH);
  localparam int WORD_INDEX_W = SCOUNT_W - 2;
  localparam int CHECK_W = int'($clog2(RING_WORD_W + int'($clog2(RING_WORD_W)) + 1)) + 1;
  localparam int CODE_W = RING_WORD_W + CHECK_W;
  localparam int EVENT_DEPTH = 5;

  typedef enum logic {
    PORT_DET = 1'b0,
    PORT_TIM = 1'b1
  } port_e;

  // ==========================================================================
  // Sweep
  // ==========================================================================

  logic [ADDR_W-1:0] sweep_addr;
  logic              sweeping;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_addr <= '0;
      sweeping   <= 1'b1;
      sweep_done <= 1'b0;
    end else if (sweeping) begin
      sweep_addr <= sweep_addr + 1'b1;
      if (sweep_addr == ADDR_W'(unsigned'(DEPTH - 1))) begin
        sweeping   <= 1'b0;
        sweep_done <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Write port
  // ==========================================================================

  logic [WORD_INDEX_W-1:0] write_next  [CARRIERS];
  logic [      CODE_W-1:0] write_code;
  logic                    ram_wr_en;
  logic [      ADDR_W-1:0] ram_wr_addr;
  logic [      CODE_W-1:0] ram_wr_data;

  rbd_secded_enc #(
      .DATA_W(RING_WORD_W)
  ) u_enc (
      .data(ring_wr.data),
      .code(write_code)
  );

  assign ram_wr_en = sweeping || ring_wr_valid;
  assign ram_wr_addr = sweeping ? sweep_addr : {ring_wr.carrier, ring_wr.word[RING_WORD_INDEX_W-1:0]};
  assign ram_wr_data = sweeping ? '0 : write_code;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < CARRIERS; c++) write_next[c] <= '0;
    end else if (ring_wr_valid && !sweeping) begin
      write_next[ring_wr.carrier] <= ring_wr.word + 1'b1;
    end
  end

  // ==========================================================================
  // Read arbitration
  // ==========================================================================

  // Neither ready waits for its own port's request. The turn alternates when
  // both ports ask.
  port_e     read_turn;
  logic      event_room;
  logic      det_accept;
  logic      tim_accept;
  logic      read_index;
  logic      read_accept;
  ring_req_t read_req;

  assign det_ring_req_ready = sweep_done && event_room &&
      (!tim_ring_req_valid || read_turn == PORT_DET);
  assign tim_ring_req_ready = sweep_done && event_room &&
      (!det_ring_req_valid || read_turn == PORT_TIM);
  assign det_accept = det_ring_req_valid && det_ring_req_ready;
  assign tim_accept = tim_ring_req_valid && tim_ring_req_ready;
  assign read_accept = det_accept || tim_accept;
  assign read_index = tim_accept;
  assign read_req = tim_accept ? tim_ring_req : det_ring_req;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_turn <= PORT_DET;
    end else if (tim_accept) begin
      read_turn <= PORT_DET;
    end else if (det_accept) begin
      read_turn <= PORT_TIM;
    end
  end

  // A word is held while it is among the last RING_WORDS written. A word
  // written in this same clock is still read with its old contents.
  logic [WORD_INDEX_W-1:0] read_distance;
  logic                    read_held;

  assign read_distance = write_next[read_req.carrier] - read_req.word;
  assign read_held = read_distance != '0 && read_distance <= WORD_INDEX_W'(unsigned'(RING_WORDS));

  // ==========================================================================
  // RAM and correction
  // ==========================================================================

  localparam int RAM_LATENCY = ram_read_latency(CODE_W, DEPTH);

  logic [CODE_W-1:0] ram_rd_data;

  rbd_ram_2p #(
      .WIDTH       (CODE_W),
      .DEPTH       (DEPTH),
      .SIZE_LATENCY(1'b1)
  ) u_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data),
      .rd_en  (read_accept),
      .rd_addr({read_req.carrier, read_req.word[RING_WORD_INDEX_W-1:0]}),
      .rd_data(ram_rd_data)
  );

  // Read details travel beside the RAM, and the word is decoded in the clock
  // it leaves the wrapper
  logic     [RAM_LATENCY-1:0]             ram_valid;
  port_e    [RAM_LATENCY-1:0]             ram_port;
  rbd_tag_t [RAM_LATENCY-1:0]             ram_tag;
  logic     [RAM_LATENCY-1:0]             ram_held;
  logic     [RAM_LATENCY-1:0][ADDR_W-1:0] ram_addr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_valid <= '0;
    end else begin
      ram_valid[0] <= read_accept;
      for (int stage = 1; stage < RAM_LATENCY; stage++) ram_valid[stage] <= ram_valid[stage-1];
    end
  end

  always_ff @(posedge clk) begin
    ram_port[0] <= port_e'(read_index);
    ram_tag[0]  <= read_req.tag;
    ram_held[0] <= read_held;
    ram_addr[0] <= {read_req.carrier, read_req.word[RING_WORD_INDEX_W-1:0]};
    for (int stage = 1; stage < RAM_LATENCY; stage++) begin
      ram_port[stage] <= ram_port[stage-1];
      ram_tag[stage]  <= ram_tag[stage-1];
      ram_held[stage] <= ram_held[stage-1];
      ram_addr[stage] <= ram_addr[stage-1];
    end
  end

  logic                       check_valid;
  port_e                      check_port;
  rbd_tag_t                   check_tag;
  logic                       check_held;
  logic     [     ADDR_W-1:0] check_addr;
  logic     [RING_WORD_W-1:0] corrected;
  logic     [    CHECK_W-1:0] syndrome;
  logic                       single_error;
  logic                       double_error;

  assign check_valid = ram_valid[RAM_LATENCY-1];
  assign check_port  = ram_port[RAM_LATENCY-1];
  assign check_tag   = ram_tag[RAM_LATENCY-1];
  assign check_held  = ram_held[RAM_LATENCY-1];
  assign check_addr  = ram_addr[RAM_LATENCY-1];

  rbd_secded_dec #(
      .DATA_W(RING_WORD_W)
  ) u_dec (
      .code        (ram_rd_data),
      .data        (corrected),
      .syndrome    (syndrome),
      .single_error(single_error),
      .double_error(double_error)
  );

  // ==========================================================================
  // Responses
  // ==========================================================================

  // Both ports share one response register
  ring_rsp_t response_next;
  ring_rsp_t response;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      det_ring_rsp_valid <= 1'b0;
      tim_ring_rsp_valid <= 1'b0;
    end else begin
      det_ring_rsp_valid <= check_valid && check_port == PORT_DET;
      tim_ring_rsp_valid <= check_valid && check_port == PORT_TIM;
    end
  end

  always_comb begin
    response_next      = '0;
    response_next.tag  = check_tag;
    response_next.data = corrected;
    if (!check_held) response_next.status = RING_OVERRUN;
    else if (double_error) response_next.status = RING_ECC;
    else response_next.status = RING_OK;
  end

  always_ff @(posedge clk) begin
    response <= response_next;
  end

  assign det_ring_rsp = response;
  assign tim_ring_rsp = response;

  // ==========================================================================
  // Error events
  // ==========================================================================

  rbd_mem_event_t                             event_next;
  rbd_mem_event_t                             event_in;
  logic                                       event_push;
  logic                                       event_ready;
  logic           [$clog2(EVENT_DEPTH+1)-1:0] event_level;

  // Reads wait while the queue could not take the events of the reads and
  // the event register in flight and their own, so no event is lost
  assign event_room = event_level <= ($clog2(EVENT_DEPTH + 1))'(unsigned'(EVENT_DEPTH - RAM_LATENCY - 2));

  always_comb begin
    event_next               = '0;
    event_next.mem           = MEM_RING;
    event_next.uncorrectable = double_error;
    event_next.address       = 16'(check_addr);
    event_next.syndrome      = syndrome;
    event_next.tag           = check_tag;
  end

  // Events are registered before the queue to keep the decoder off its input
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_push <= 1'b0;
    end else begin
      event_push <= check_valid && check_held && (single_error || double_error);
    end
  end

  always_ff @(posedge clk) begin
    event_in <= event_next;
  end

  rbd_fifo #(
      .T    (rbd_mem_event_t),
      .DEPTH(EVENT_DEPTH)
  ) u_event_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (event_push),
      .in_ready (event_ready),
      .in_data  (event_in),
      .out_valid(mem_event_valid),
      .out_ready(mem_event_ready),
      .out_data (mem_event),
      .level    (event_level)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) !(det_accept && tim_accept));
  assert property (@(posedge clk) disable iff (!rst_n) event_push |-> event_ready);
  assert property (@(posedge clk) disable iff (!rst_n) event_level <= ($clog2(
      EVENT_DEPTH + 1
  ))'(unsigned'(EVENT_DEPTH)));
  assert property (@(posedge clk) disable iff (!rst_n) !(sweeping && ring_wr_valid));
  assert property (@(posedge clk) disable iff (!rst_n)
      !(det_ring_req_valid && det_ring_req_ready
        && write_next[det_ring_req.carrier] - det_ring_req.word == '0));
  assert property (@(posedge clk) disable iff (!rst_n)
      !(tim_ring_req_valid && tim_ring_req_ready
        && write_next[tim_ring_req.carrier] - tim_ring_req.word == '0));

  // Words come in order, and a flushed partial word is written again in full
  assert property (@(posedge clk) disable iff (!rst_n)
      ring_wr_valid |-> ring_wr.word == write_next[ring_wr.carrier]
          || ring_wr.word + 1'b1 == write_next[ring_wr.carrier]);

  // Readers wait for the sweep, one response per clock
  assert property (@(posedge clk) disable iff (!rst_n)
      sweep_done || !(det_ring_req_ready || tim_ring_req_ready));
  assert property (@(posedge clk) disable iff (!rst_n) !(det_ring_rsp_valid && tim_ring_rsp_valid));
`endif

endmodule
