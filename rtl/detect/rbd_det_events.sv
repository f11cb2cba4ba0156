// ============================================================================
// rbd_det_events.sv : detector memory error events for the error log
// ============================================================================

module rbd_det_events
  import rbd_pkg::*;
  import rbd_detect_pkg::*;
#(
    parameter int  CARRIER_INDEX_W = 4,
    parameter type mem_event_t     = rbd_pkg::rbd_mem_event_t
) (
    input  logic                             clk,
    input  logic                             rst_n,
    // Window store reads after their decode
    input  logic                             store_checked,
    input  logic                             store_single,
    input  logic                             store_double,
    input  logic       [   STORE_ADDR_W-1:0] store_addr,
    input  logic       [                7:0] store_syndrome,
    input  rbd_tag_t                         bank_tag       [            2],
    // Descriptor check
    input  logic                             desc_check,
    input  logic       [CARRIER_INDEX_W-1:0] desc_carrier,
    input  rbd_tag_t                         desc_tag,
    input  logic       [  DESC_SEGMENTS-1:0] desc_single,
    input  logic       [  DESC_SEGMENTS-1:0] desc_double,
    input  logic       [                7:0] desc_syndrome  [DESC_SEGMENTS],
    output logic                             desc_pending,
    // Error log
    output logic                             mem_event_valid,
    input  logic                             mem_event_ready,
    output mem_event_t                       mem_event,
    output logic                             mem_event_lost
);

  localparam int EVENT_DEPTH = 4;
  localparam int EVENT_LEVEL_W = $clog2(EVENT_DEPTH + 1);
  localparam int SEGMENT_INDEX_W = $clog2(DESC_SEGMENTS);

  logic       [CARRIER_INDEX_W-1:0] desc_event_carrier;
  rbd_tag_t                         desc_event_tag;
  logic       [                7:0] desc_event_syndrome[DESC_SEGMENTS];
  logic       [  DESC_SEGMENTS-1:0] desc_event_double;
  logic       [  DESC_SEGMENTS-1:0] desc_event_pending;
  logic       [SEGMENT_INDEX_W-1:0] desc_event_segment;
  logic                             desc_event_push;
  logic                             store_event_push;
  mem_event_t                       store_event;
  mem_event_t                       event_in;
  logic                             event_ready;
  logic       [  EVENT_LEVEL_W-1:0] event_level;

  // ==========================================================================
  // Window store
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) store_event_push <= 1'b0;
    else store_event_push <= store_checked && (store_single || store_double);
  end

  always_ff @(posedge clk) begin
    store_event               <= '0;
    store_event.mem           <= MEM_DETECT;
    store_event.uncorrectable <= store_double;
    store_event.address       <= 16'(store_addr);
    store_event.syndrome      <= store_syndrome;
    store_event.tag           <= bank_tag[store_addr[STORE_ADDR_W-1]];
  end

  // ==========================================================================
  // Descriptor table
  // ==========================================================================

  // Descriptor errors leave one segment at a time. Dispatch waits for them,
  // so none is lost.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_event_pending <= '0;
    end else if (desc_check) begin
      desc_event_pending <= desc_single | desc_double;
    end else if (desc_event_push) begin
      desc_event_pending[desc_event_segment] <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (desc_check) begin
      desc_event_carrier  <= desc_carrier;
      desc_event_tag      <= desc_tag;
      desc_event_syndrome <= desc_syndrome;
      desc_event_double   <= desc_double;
    end
  end

  always_comb begin
    desc_event_segment = '0;
    for (int n = DESC_SEGMENTS - 1; n >= 0; n--) begin
      if (desc_event_pending[n]) desc_event_segment = SEGMENT_INDEX_W'(unsigned'(n));
    end
  end

  assign desc_pending = desc_event_pending != '0;

  // ==========================================================================
  // Event queue
  // ==========================================================================

  // A store event always goes first. A descriptor event leaves room for one.
  assign desc_event_push = desc_pending && !store_event_push
      && event_level <= EVENT_LEVEL_W'(unsigned'(EVENT_DEPTH - 2));

  always_comb begin
    event_in = store_event;
    if (!store_event_push) begin
      event_in               = '0;
      event_in.mem           = MEM_DETECT;
      event_in.uncorrectable = desc_event_double[desc_event_segment];
      event_in.address       = DESC_EVENT_BASE + 16'({desc_event_carrier, desc_event_segment});
      event_in.syndrome      = desc_event_syndrome[desc_event_segment];
      event_in.tag           = desc_event_tag;
    end
  end

  rbd_fifo #(
      .T    (mem_event_t),
      .DEPTH(EVENT_DEPTH)
  ) u_event_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (store_event_push || desc_event_push),
      .in_ready (event_ready),
      .in_data  (event_in),
      .out_valid(mem_event_valid),
      .out_ready(mem_event_ready),
      .out_data (mem_event),
      .level    (event_level)
  );

  // Only a store event can find the queue full, and only while the error log
  // has refused events for several clocks
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) mem_event_lost <= 1'b0;
    else mem_event_lost <= store_event_push && !event_ready;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) desc_event_push |-> event_ready);
  assert property (@(posedge clk) disable iff (!rst_n) desc_check |-> !desc_pending);
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_event_valid && !mem_event_ready |=> mem_event_valid && $stable(
      mem_event
  ));
`endif

endmodule
