// ============================================================================
// tb_sample_ring.sv : two readers, overrun, ECC injection and sweep
// ============================================================================

module tb_sample_ring;
  import rbd_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam int CARRIERS = 16;
  localparam int RING_WORDS = 128;
  localparam int DEPTH = CARRIERS * RING_WORDS;
  // The wrapper read, then the response register after the decode
  localparam int LATENCY = ram_read_latency(RING_WORD_W + 8, DEPTH) + 1;
  localparam int READERS = 2;
  localparam int TRAFFIC_CLOCKS = 30000;
  localparam int WATCHDOG_CLOCKS = 200000;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = ~clk;
  initial #1 rst_n = 1'b0;

  logic           ring_wr_valid;
  rbd_ring_wr_t   ring_wr;
  logic           req_valid       [READERS];
  logic           req_ready       [READERS];
  rbd_ring_req_t  req             [READERS];
  logic           rsp_valid       [READERS];
  rbd_ring_rsp_t  rsp             [READERS];
  logic           mem_event_valid;
  logic           mem_event_ready;
  rbd_mem_event_t mem_event;
  logic           sweep_done;

  rbd_sample_ring u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .ring_wr_valid     (ring_wr_valid),
      .ring_wr           (ring_wr),
      .det_ring_req_valid(req_valid[0]),
      .det_ring_req_ready(req_ready[0]),
      .det_ring_req      (req[0]),
      .det_ring_rsp_valid(rsp_valid[0]),
      .det_ring_rsp      (rsp[0]),
      .tim_ring_req_valid(req_valid[1]),
      .tim_ring_req_ready(req_ready[1]),
      .tim_ring_req      (req[1]),
      .tim_ring_rsp_valid(rsp_valid[1]),
      .tim_ring_rsp      (rsp[1]),
      .mem_event_valid   (mem_event_valid),
      .mem_event_ready   (mem_event_ready),
      .mem_event         (mem_event),
      .sweep_done        (sweep_done)
  );

  // ==========================================================================
  // Model
  // ==========================================================================

  typedef struct {
    longint                 due;
    rbd_tag_t               tag;
    logic [RING_WORD_W-1:0] data;
    rbd_ring_status_e       status;
  } expect_t;

  logic    [RING_WORD_W-1:0] written                [CARRIERS] [int];
  int                        count                  [CARRIERS];
  expect_t                   expected               [ READERS] [$];
  logic                      corrupt                [CARRIERS] [int];
  logic                      corrupt_double         [CARRIERS] [int];
  int                        responses              [ READERS];
  int                        overruns;
  int                        corrected_events;
  int                        uncorrectable_events;
  int                        ecc_responses;
  int                        errors;
  longint                    now;
  logic                      traffic;
  int                        overrun_percent;
  int                        expected_corrected;
  int                        expected_uncorrectable;
  logic                      hold_events;

  task automatic fail(input string message);
    $display("ERROR at %0d: %s", now, message);
    errors++;
  endtask

  task automatic clear_model();
    for (int c = 0; c < CARRIERS; c++) begin
      written[c].delete();
      corrupt[c].delete();
      corrupt_double[c].delete();
      count[c] = 0;
    end
    for (int r = 0; r < READERS; r++) expected[r].delete();
  endtask

  always @(posedge clk) begin
    now <= now + 1;
    if (rst_n) begin
      // Requests see the counts before this clock's write
      for (int r = 0; r < READERS; r++) begin
        if (req_valid[r] && req_ready[r]) begin
          expect_t item;
          int      c;
          int      w;
          c        = int'(req[r].carrier);
          w        = int'(req[r].word);
          item.due = now + LATENCY;
          item.tag = req[r].tag;
          if (count[c] - w < 1 || count[c] - w > RING_WORDS) begin
            item.status = RING_OVERRUN;
            item.data   = 'x;
          end else if (corrupt_double[c].exists(w)) begin
            item.status = RING_ECC;
            item.data   = 'x;
            expected_uncorrectable++;
          end else begin
            item.status = RING_OK;
            item.data   = written[c][w];
            if (corrupt[c].exists(w)) expected_corrected++;
          end
          expected[r].push_back(item);
        end
      end

      // Writes
      if (ring_wr_valid) begin
        int c;
        c                              = int'(ring_wr.carrier);
        written[c][int'(ring_wr.word)] = ring_wr.data;
        corrupt[c].delete(int'(ring_wr.word) - RING_WORDS);
        corrupt_double[c].delete(int'(ring_wr.word) - RING_WORDS);
        count[c]++;
      end

      // Responses at the fixed latency, in request order
      for (int r = 0; r < READERS; r++) begin
        if (expected[r].size() != 0 && expected[r][0].due == now) begin
          expect_t item;
          item = expected[r].pop_front();
          if (!rsp_valid[r]) begin
            fail($sformatf("reader %0d: no response at the fixed latency", r));
          end else if (rsp[r].tag != item.tag || rsp[r].status != item.status
                       || (item.status == RING_OK && rsp[r].data != item.data)) begin
            fail($sformatf("reader %0d: status %0d, expected %0d", r, rsp[r].status, item.status));
          end
          if (item.status == RING_OVERRUN) overruns++;
          if (item.status == RING_ECC) ecc_responses++;
          responses[r]++;
        end else if (rsp_valid[r]) begin
          fail($sformatf("reader %0d: unexpected response", r));
        end
      end

      if (mem_event_valid && mem_event_ready) begin
        if (mem_event.mem != MEM_RING) fail("event memory");
        if (mem_event.uncorrectable) uncorrectable_events++;
        else corrected_events++;
      end
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  int write_gap;
  int next_word [CARRIERS];

  // Writer: one word every four clocks at most
  always @(posedge clk) begin
    ring_wr_valid <= 1'b0;
    if (!rst_n) begin
      write_gap <= 0;
      for (int c = 0; c < CARRIERS; c++) next_word[c] <= 0;
    end else if (traffic && sweep_done) begin
      if (write_gap == 0 && $urandom_range(0, 99) < 80) begin
        int c;
        c = $urandom_range(0, CARRIERS - 1);
        ring_wr_valid   <= 1'b1;
        ring_wr.carrier <= CARRIER_W'(c);
        ring_wr.word    <= 30'(next_word[c]);
        ring_wr.data    <= {$urandom, $urandom, $urandom};
        next_word[c]    <= next_word[c] + 1;
        write_gap       <= 3;
      end else if (write_gap != 0) begin
        write_gap <= write_gap - 1;
      end
    end
  end

  // Readers: one word every two clocks at most, held until taken
  for (genvar r = 0; r < READERS; r++) begin : g_reader
    always @(posedge clk) begin
      if (!rst_n) begin
        req_valid[r] <= 1'b0;
      end else if (req_valid[r] && req_ready[r]) begin
        req_valid[r] <= 1'b0;
      end else if (!req_valid[r] && traffic && $urandom_range(0, 99) < 70) begin
        int c;
        int back;
        c = $urandom_range(0, CARRIERS - 1);
        if (count[c] != 0) begin
          back = ($urandom_range(0, 99) < overrun_percent) ?
              $urandom_range(RING_WORDS - 3, RING_WORDS + 40) : $urandom_range(1, RING_WORDS);
          if (back > count[c]) back = count[c];
          req_valid[r]   <= 1'b1;
          req[r].carrier <= CARRIER_W'(c);
          req[r].word    <= 30'(count[c] - back);
          req[r].tag     <= rbd_tag_t'($urandom);
        end
      end
    end
  end

  always @(posedge clk) mem_event_ready <= !hold_events && ($urandom_range(0, 99) < 50);

  // Flip stored bits of a held word, away from the clock edge so that no
  // write of the same clock is lost
  task automatic inject(input int c, input int w, input int flips);
    int address;
    int first;
    if (corrupt[c].exists(w) || corrupt_double[c].exists(w)) return;
    @(negedge clk);
    address                                    = c * RING_WORDS + w % RING_WORDS;
    first                                      = $urandom_range(0, RING_WORD_W + 7);
    u_dut.u_ram.g_flops.memory[address][first] = !u_dut.u_ram.g_flops.memory[address][first];
    if (flips == 2) begin
      int second;
      second = (first + 1 + $urandom_range(0, RING_WORD_W + 5)) % (RING_WORD_W + 8);
      u_dut.u_ram.g_flops.memory[address][second] = !u_dut.u_ram.g_flops.memory[address][second];
      corrupt_double[c][w] = 1'b1;
    end else begin
      corrupt[c][w] = 1'b1;
    end
  endtask

  initial begin
    errors               = 0;
    now                  = 0;
    traffic              = 1'b0;
    overrun_percent      = 20;
    overruns             = 0;
    ecc_responses        = 0;
    corrected_events     = 0;
    uncorrectable_events = 0;
    hold_events          = 1'b0;
    responses[0]         = 0;
    responses[1]         = 0;
    for (int r = 0; r < READERS; r++) begin
      req_valid[r] = 1'b0;
      req[r]       = '0;
    end
    clear_model();

    // Sweep of every word after reset, no read taken meanwhile
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (DEPTH) begin
      @(posedge clk);
      if (sweep_done) fail("sweep done too early");
    end
    repeat (4) @(posedge clk);
    if (!sweep_done) fail("sweep not done");

    // Traffic, reset under traffic, requests waiting in the first clock after
    traffic = 1'b1;
    repeat (3000) @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    clear_model();
    rst_n          <= 1'b1;
    req_valid[0]   <= 1'b1;
    req[0].carrier <= '0;
    req[0].word    <= 30'd5000;
    req[0].tag     <= '0;
    repeat (DEPTH + 4) begin
      @(posedge clk);
      if (req_ready[0] || req_ready[1]) begin
        if (!sweep_done) fail("read taken during the sweep");
      end
    end

    // Traffic with injected single and double errors in held words. The
    // event queue is held full now and then, and no event may be lost.
    corrected_events       = 0;
    uncorrectable_events   = 0;
    expected_corrected     = 0;
    expected_uncorrectable = 0;
    for (int round = 0; round < TRAFFIC_CLOCKS / 100; round++) begin
      hold_events = round % 10 == 5;
      repeat (100) @(posedge clk);
      for (int n = 0; n < 2; n++) begin
        int c;
        c = $urandom_range(0, CARRIERS - 1);
        if (count[c] > 8) inject(c, count[c] - $urandom_range(2, 8), 1 + (round + n) % 2);
      end
    end
    hold_events = 1'b0;
    traffic     = 1'b0;
    repeat (200) @(posedge clk);
    if (corrected_events != expected_corrected || uncorrectable_events != expected_uncorrectable)
    begin
      fail($sformatf(
           "events %0d corrected %0d uncorrectable, expected %0d and %0d",
           corrected_events,
           uncorrectable_events,
           expected_corrected,
           expected_uncorrectable
           ));
    end

    if (overruns == 0 || ecc_responses == 0 || corrected_events == 0 || uncorrectable_events == 0)
    begin
      fail($sformatf(
           "coverage: overruns %0d ecc %0d corrected %0d uncorrectable %0d",
           overruns,
           ecc_responses,
           corrected_events,
           uncorrectable_events
           ));
    end
    if (responses[0] < 1000 || responses[1] < 1000) fail("too few responses");
    if (errors != 0) $fatal(1, "TEST FAILED with %0d errors", errors);
    $display("responses %0d %0d, overruns %0d, ECC %0d, events %0d corrected %0d uncorrectable",
             responses[0], responses[1], overruns, ecc_responses, corrected_events,
             uncorrectable_events);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CLOCKS) @(posedge clk);
    $fatal(1, "TEST FAILED: watchdog");
  end

endmodule
