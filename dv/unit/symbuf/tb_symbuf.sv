// ============================================================================
// tb_symbuf.sv : symbol buffer ownership, ECC and scrub test
// ============================================================================

module tb_symbuf;
  import rbd_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam int DEPTH = RBD_CFG_DEFAULT.SYMBUF_REGIONS * RBD_CFG_DEFAULT.SYMBUF_SYMBOLS;
  localparam int SYMBOLS = RBD_CFG_DEFAULT.SYMBUF_SYMBOLS;
  // The wrapper read, then the response register after the decode
  localparam int LATENCY = ram_read_latency(30, DEPTH) + 1;
  localparam int WATCHDOG = 400_000;
  localparam int SEED = 7;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // ==========================================================================
  // Device under test
  // ==========================================================================

  rbd_ctrl_t               ctrl;
  logic                    symbuf_wr_valid;
  logic                    symbuf_wr_ready;
  rbd_symbuf_wr_t          symbuf_wr;
  logic                    symbuf_rd_valid;
  logic                    symbuf_rd_ready;
  rbd_symbuf_rd_t          symbuf_rd;
  logic                    symbuf_rsp_valid;
  rbd_symbuf_rsp_t         symbuf_rsp;
  logic                    region_event_valid;
  rbd_region_event_t       region_event;
  logic                    kill_valid;
  rbd_kill_t               kill;
  logic                    claim_valid;
  logic                    claim_ready;
  rbd_claim_t              claim;
  logic                    mem_event_valid;
  logic                    mem_event_ready;
  rbd_mem_event_t          mem_event;
  logic                    sweep_done;
  logic              [1:0] mem_event_lost;
  logic                    hold_events = 1'b0;
  int                      lost_total = 0;

  rbd_symbuf dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctrl              (ctrl),
      .symbuf_wr_valid   (symbuf_wr_valid),
      .symbuf_wr_ready   (symbuf_wr_ready),
      .symbuf_wr         (symbuf_wr),
      .symbuf_rd_valid   (symbuf_rd_valid),
      .symbuf_rd_ready   (symbuf_rd_ready),
      .symbuf_rd         (symbuf_rd),
      .symbuf_rsp_valid  (symbuf_rsp_valid),
      .symbuf_rsp        (symbuf_rsp),
      .region_event_valid(region_event_valid),
      .region_event      (region_event),
      .kill_valid        (kill_valid),
      .kill              (kill),
      .claim_valid       (claim_valid),
      .claim_ready       (claim_ready),
      .claim             (claim),
      .mem_event_valid   (mem_event_valid),
      .mem_event_ready   (mem_event_ready),
      .mem_event         (mem_event),
      .mem_event_lost    (mem_event_lost),
      .sweep_done        (sweep_done)
  );

  // ==========================================================================
  // Check tasks
  // ==========================================================================

  int              errors = 0;
  int              cycles = 0;
  rbd_mem_event_t  events     [$];
  rbd_claim_t      claims     [$];
  rbd_symbuf_rsp_t responses  [$];

  task automatic check(input bit condition, input string message);
    if (!condition) begin
      errors++;
      $display("ERROR %0t: %s", $time, message);
    end
  endtask

  always @(posedge clk) begin
    cycles++;
    if (cycles > WATCHDOG) $fatal(1, "watchdog expired");
    if (rst_n && mem_event_valid && mem_event_ready) events.push_back(mem_event);
    if (rst_n) lost_total += int'(mem_event_lost);
    if (rst_n && claim_valid && claim_ready) claims.push_back(claim);
    if (rst_n && symbuf_rsp_valid) responses.push_back(symbuf_rsp);
  end

  // Backpressure on the event and claim streams
  always @(negedge clk) begin
    mem_event_ready <= !hold_events && ($urandom % 4) != 0;
    claim_ready     <= ($urandom % 3) != 0;
  end

  function automatic rbd_tag_t make_tag(int ctx, int gen);
    rbd_tag_t tag;
    tag.ctx = CTX_W'(ctx);
    tag.gen = GEN_W'(gen);
    return tag;
  endfunction

  // ==========================================================================
  // Drivers
  // ==========================================================================

  task automatic idle_inputs();
    symbuf_wr_valid    = 1'b0;
    symbuf_rd_valid    = 1'b0;
    region_event_valid = 1'b0;
    kill_valid         = 1'b0;
    symbuf_wr          = '0;
    symbuf_rd          = '0;
    region_event       = '0;
    kill               = '0;
  endtask

  task automatic region(input bit grant, input int number, input rbd_tag_t tag);
    @(negedge clk);
    region_event_valid         = 1'b1;
    region_event.grant         = grant;
    region_event.region.tag    = tag;
    region_event.region.pool   = POOL_SYMBOL;
    region_event.region.region = LREGION_W'(number);
    @(negedge clk);
    region_event_valid = 1'b0;
  endtask

  // flip selects check or data bits to corrupt in the stored code word
  task automatic write(input rbd_tag_t tag, input int number, input int index,
                       input logic [IQ_W-1:0] data, input logic [29:0] flip = '0);
    logic [29:0] code;
    @(negedge clk);
    symbuf_wr_valid  = 1'b1;
    symbuf_wr.tag    = tag;
    symbuf_wr.region = SREGION_W'(number);
    symbuf_wr.index  = SYMLEN_W'(index);
    symbuf_wr.data   = data;
    if (flip != '0) begin
      #1;
      code = dut.write_code;
      force dut.write_code = code ^ flip;
    end
    do @(posedge clk); while (!symbuf_wr_ready);
    #1;
    release dut.write_code;
    symbuf_wr_valid = 1'b0;
  endtask

  task automatic read(input rbd_tag_t tag, input int number, input int index,
                      output rbd_symbuf_rsp_t response);
    int count_before;
    @(negedge clk);
    symbuf_rd_valid  = 1'b1;
    symbuf_rd.tag    = tag;
    symbuf_rd.region = SREGION_W'(number);
    symbuf_rd.index  = SYMLEN_W'(index);
    do @(posedge clk); while (!symbuf_rd_ready);
    count_before = responses.size();
    #1;
    symbuf_rd_valid = 1'b0;
    repeat (LATENCY - 1) @(posedge clk);
    #1;
    check(responses.size() == count_before, "read response early");
    @(posedge clk);
    #1;
    check(responses.size() == count_before + 1, "read response missing or late");
    response = responses.size() > 0 ? responses[$] : '0;
  endtask

  task automatic drain_events();
    repeat (20) @(posedge clk);
  endtask

  // ==========================================================================
  // Test sequence
  // ==========================================================================

  logic            [IQ_W-1:0] stored   [SYMBOLS];
  rbd_tag_t                   tag_a;
  rbd_tag_t                   tag_b;
  rbd_symbuf_rsp_t            response;

  initial begin
    void'($urandom(SEED));
    ctrl = '0;
    idle_inputs();
    tag_a = make_tag(5, 3);
    tag_b = make_tag(9, 1);

    // Access held from the first clock after reset until the sweep ends
    repeat (3) @(negedge clk);
    rst_n           = 1'b1;
    symbuf_wr_valid = 1'b1;
    symbuf_wr       = '0;
    check(!symbuf_wr_ready, "write accepted during sweep");
    wait (sweep_done);
    check(cycles >= DEPTH, "sweep ended early");
    @(posedge clk);
    #1;
    symbuf_wr_valid = 1'b0;
    drain_events();
    check(events.size() == 1 && events[0].syndrome == 8'hFF, "unowned write not logged");
    events.delete();

    // Plain write and read back
    region(1'b1, 3, tag_a);
    region(1'b1, 7, tag_b);
    for (int index = 0; index < SYMBOLS; index++) begin
      stored[index] = IQ_W'($urandom);
      write(tag_a, 3, index, stored[index]);
    end
    for (int index = 0; index < SYMBOLS; index++) begin
      read(tag_a, 3, index, response);
      check(response.data == stored[index] && !response.error, $sformatf("data %0d", index));
    end
    drain_events();
    check(events.size() == 0, "events on clean reads");

    // Ownership: other context, stale generation, released region
    write(tag_b, 3, 10, ~stored[10]);
    write(make_tag(5, 4), 3, 11, ~stored[11]);
    read(tag_a, 3, 10, response);
    check(response.data == stored[10] && !response.error, "foreign write landed");
    read(tag_a, 3, 11, response);
    check(response.data == stored[11] && !response.error, "stale write landed");
    read(tag_b, 3, 12, response);
    check(response.error, "foreign read not blocked");
    drain_events();
    check(events.size() == 3, $sformatf("ownership events %0d", events.size()));
    foreach (events[n])
    check(events[n].syndrome == 8'hFF && events[n].uncorrectable, "owner event");
    events.delete();
    check(claims.size() == 0, "claim on ownership violation");
    region(1'b0, 3, tag_a);
    read(tag_a, 3, 13, response);
    check(response.error, "read after release not blocked");
    drain_events();
    events.delete();

    // Single error corrected in flight
    write(tag_b, 7, 5, 24'h123456, 30'h0000_0100);
    read(tag_b, 7, 5, response);
    check(response.data == 24'h123456 && !response.error, "single error not corrected");
    drain_events();
    check(
        events.size() == 1 && !events[0].uncorrectable && events[0].syndrome != 0 &&
          events[0].address == 16'(7 * SYMBOLS + 5),
        "single error event");
    events.delete();
    check(claims.size() == 0, "claim on corrected error");

    // Double error detected and claimed
    write(tag_b, 7, 6, 24'hABCDEF, 30'h2000_0001);
    read(tag_b, 7, 6, response);
    check(response.error, "double error not flagged");
    drain_events();
    check(events.size() == 1 && events[0].uncorrectable, "double error event");
    check(
        claims.size() == 1 && claims[0].tag == tag_b && claims[0].outcome == OUT_MEM_ERROR &&
          claims[0].reason == RSN_SYMBUF_ECC,
        "double error claim");
    events.delete();
    claims.delete();

    // Scrub finds and writes back a single error
    write(tag_b, 7, 9, 24'h0F0F0F, 30'h0004_0000);
    ctrl.scrub_enable = 1'b1;
    wait (events.size() > 0 && events[$].address == 16'(7 * SYMBOLS + 9));
    ctrl.scrub_enable = 1'b0;
    check(!events[$].uncorrectable, "scrub event");
    check(events.size() == 3 && !events[0].uncorrectable && events[1].uncorrectable,
          "scrub missed the earlier errors");
    repeat (5) @(posedge clk);
    check(claims.size() == 1 && claims[0].tag == tag_b, "scrub claim for the owner");
    events.delete();
    claims.delete();
    read(tag_b, 7, 9, response);
    check(response.data == 24'h0F0F0F && !response.error, "scrubbed data");
    drain_events();
    check(events.size() == 0, "word not written back by the scrubber");

    // A functional write after the scrub read abandons the write-back
    write(tag_b, 7, 11, 24'h111111, 30'h0000_0004);
    ctrl.scrub_enable = 1'b1;
    @(negedge clk);
    while (!(dut.scrub_check && dut.scrub_addr == 13'(7 * SYMBOLS + 11))) begin
      @(negedge clk);
    end
    symbuf_wr_valid  = 1'b1;
    symbuf_wr.tag    = tag_b;
    symbuf_wr.region = 7;
    symbuf_wr.index  = 11;
    symbuf_wr.data   = 24'h222222;
    @(negedge clk);
    symbuf_wr_valid   = 1'b0;
    ctrl.scrub_enable = 1'b0;
    repeat (5) @(negedge clk);
    events.delete();
    read(tag_b, 7, 11, response);
    check(response.data == 24'h222222 && !response.error, "scrub write-back not abandoned");
    drain_events();
    check(events.size() == 0, "new word not clean");
    events.delete();

    // Events dropped while the log holds them off are counted
    hold_events = 1'b1;
    repeat (3) @(negedge clk);
    events.delete();
    lost_total = 0;
    for (int n = 0; n < 5; n++) write(tag_a, 3, n, 24'h0);
    repeat (3) @(negedge clk);
    hold_events = 1'b0;
    drain_events();
    check(events.size() == 2 && lost_total == 3, $sformatf(
          "%0d events kept and %0d counted as lost", events.size(), lost_total));
    events.delete();

    // A kill in any clock from the request to the response register drops
    // the read's response
    for (int delay = 0; delay < LATENCY; delay++) begin
      int count_before;
      @(negedge clk);
      count_before     = responses.size();
      symbuf_rd_valid  = 1'b1;
      symbuf_rd.tag    = tag_b;
      symbuf_rd.region = 7;
      symbuf_rd.index  = 9;
      for (int wait_clock = 0; wait_clock < delay; wait_clock++) begin
        @(negedge clk);
        symbuf_rd_valid = 1'b0;
      end
      kill_valid = 1'b1;
      kill.tag   = tag_b;
      @(negedge clk);
      symbuf_rd_valid = 1'b0;
      kill_valid      = 1'b0;
      repeat (LATENCY) @(negedge clk);
      check(responses.size() == count_before, $sformatf("read killed %0d clocks after it answered",
                                                        delay));
    end

    // Reset under traffic clears ownership and sweeps the data
    fork
      begin
        for (int index = 0; index < 20; index++) write(tag_b, 7, index, 24'h55AA55);
      end
      begin
        repeat (15) @(negedge clk);
        rst_n = 1'b0;
      end
    join_any
    disable fork;
    release dut.write_code;
    idle_inputs();
    repeat (2) @(negedge clk);
    rst_n            = 1'b1;
    symbuf_rd_valid  = 1'b1;
    symbuf_rd.tag    = tag_b;
    symbuf_rd.region = 7;
    symbuf_rd.index  = 0;
    check(!symbuf_rd_ready, "read accepted during sweep");
    wait (sweep_done);
    @(negedge clk);
    symbuf_rd_valid = 1'b0;
    region(1'b1, 7, tag_b);
    read(tag_b, 7, 0, response);
    check(response.data == '0 && !response.error, "sweep left data");

    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
