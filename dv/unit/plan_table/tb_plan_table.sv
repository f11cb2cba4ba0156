// ============================================================================
// tb_plan_table.sv : access rules, swap, walk port, scrubber, events, sweep
// ============================================================================

module tb_plan_table;
  import rbd_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam int ENTRIES = 512;
  localparam int DEPTH = 2 * ENTRIES;
  localparam int TEST_ENTRIES = 24;
  localparam int WAIT_LIMIT = 20000;
  localparam int WATCHDOG_CLOCKS = 200000;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = ~clk;
  initial #1 rst_n = 1'b0;

  rbd_ctrl_t                                        ctrl;
  logic                                             sf_pulse;
  logic                                             plan_req_valid;
  logic                                             plan_req_ready;
  rbd_plan_req_t                                    plan_req;
  logic                                             plan_rsp_valid;
  rbd_plan_rsp_t                                    plan_rsp;
  logic                                             count_wr_valid;
  logic           [   COUNT_W-1:0]                  count_wr;
  logic                                             count_wr_refused;
  logic                                             swap_req;
  logic                                             walk_req_valid;
  logic                                             walk_req_ready;
  logic           [   ENTRY_W-1:0]                  walk_req;
  logic                                             walk_rsp_valid;
  rbd_plan_walk_t                                   walk_rsp;
  logic                                             flush_done;
  logic                                             active_bank;
  logic           [   COUNT_W-1:0]                  active_count;
  logic           [   COUNT_W-1:0]                  shadow_count;
  logic                                             swap_pending;
  logic                                             flushing;
  logic                                             swap_done;
  logic                                             mem_event_valid;
  logic                                             mem_event_ready;
  rbd_mem_event_t                                   mem_event;
  logic           [MEM_LOST_W-1:0]                  mem_event_lost;
  logic                                             sweep_done;

  rbd_plan_table u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctrl            (ctrl),
      .sf_pulse        (sf_pulse),
      .plan_req_valid  (plan_req_valid),
      .plan_req_ready  (plan_req_ready),
      .plan_req        (plan_req),
      .plan_rsp_valid  (plan_rsp_valid),
      .plan_rsp        (plan_rsp),
      .count_wr_valid  (count_wr_valid),
      .count_wr        (count_wr),
      .count_wr_refused(count_wr_refused),
      .swap_req        (swap_req),
      .walk_req_valid  (walk_req_valid),
      .walk_req_ready  (walk_req_ready),
      .walk_req        (walk_req),
      .walk_rsp_valid  (walk_rsp_valid),
      .walk_rsp        (walk_rsp),
      .flush_done      (flush_done),
      .active_bank     (active_bank),
      .active_count    (active_count),
      .shadow_count    (shadow_count),
      .swap_pending    (swap_pending),
      .flushing        (flushing),
      .swap_done       (swap_done),
      .mem_event_valid (mem_event_valid),
      .mem_event_ready (mem_event_ready),
      .mem_event       (mem_event),
      .mem_event_lost  (mem_event_lost),
      .sweep_done      (sweep_done)
  );

  // ==========================================================================
  // Model
  // ==========================================================================

  // Stored words per physical bank, as software wrote them
  logic           [PLAN_WORD_W-1:0] stored               [2] [ENTRIES][PLAN_WORDS];
  int                               model_active;
  int                               errors;
  int                               corrected_events;
  int                               uncorrectable_events;
  int                               swap_pulses;
  rbd_mem_event_t                   last_event;
  rbd_mem_event_t                   event_log            [$];
  int                               lost_events = 0;
  bit                               hold_events = 1'b0;

  task automatic fail(input string message);
    $display("ERROR at %0t: %s", $time, message);
    errors++;
  endtask

  // Extended Hamming (39,32), data bit j at the j-th non-power-of-two position
  function automatic logic [PLAN_CODE_W-1:0] encode(logic [PLAN_WORD_W-1:0] data);
    logic [5:0] check;
    int         position;
    check    = '0;
    position = 2;
    for (int j = 0; j < PLAN_WORD_W; j++) begin
      position++;
      while ((position & (position - 1)) == 0) position++;
      for (int i = 0; i < 6; i++) begin
        if (((position >> i) & 1) == 1) check[i] ^= data[j];
      end
    end
    return {^{check, data}, check, data};
  endfunction

  task automatic clear_model();
    for (int b = 0; b < 2; b++) begin
      for (int e = 0; e < ENTRIES; e++) begin
        for (int w = 0; w < PLAN_WORDS; w++) stored[b][e][w] = '0;
      end
    end
    model_active = 0;
  endtask

  always @(posedge clk) begin
    mem_event_ready <= !hold_events && ($urandom_range(0, 99) < 60);
    if (rst_n && mem_event_valid && mem_event_ready) begin
      last_event = mem_event;
      event_log.push_back(mem_event);
      if (mem_event.mem != MEM_PLAN) fail("event memory");
      if (mem_event.uncorrectable) uncorrectable_events++;
      else corrected_events++;
    end
    if (rst_n && swap_done) swap_pulses++;
    if (rst_n) lost_events += int'(mem_event_lost);

    // Coverage of the abandoned write-back, read from inside the scrubber
    if (rst_n && u_dut.scrub_state != u_dut.SCRUB_READ
        && (u_dut.scrub_pending & u_dut.write_hit) != '0) begin
      abandons++;
    end
  end

  // A response only answers a request taken, and none comes in reset
  int responses_owed = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      if (plan_rsp_valid) fail("plan response in reset");
      responses_owed = 0;
    end else begin
      if (plan_rsp_valid) begin
        if (responses_owed == 0) fail("plan response without a request");
        else responses_owed--;
      end
      if (plan_req_valid && plan_req_ready) responses_owed++;
    end
  end

  // ==========================================================================
  // Register file side
  // ==========================================================================

  task automatic plan_access(input logic write, input logic active, input int entry, input int word,
                             input logic [31:0] wdata, output logic [31:0] rdata,
                             output logic error);
    int waited;
    plan_req_valid  <= 1'b1;
    plan_req.write  <= write;
    plan_req.active <= active;
    plan_req.entry  <= ENTRY_W'(entry);
    plan_req.word   <= 2'(word);
    plan_req.wdata  <= wdata;
    waited = 0;
    do begin
      @(posedge clk);
      if (++waited > WAIT_LIMIT) $fatal(1, "TEST FAILED: plan request never taken");
    end while (!plan_req_ready);
    plan_req_valid <= 1'b0;
    waited = 0;
    do begin
      @(posedge clk);
      if (++waited > 4) $fatal(1, "TEST FAILED: no plan response");
    end while (!plan_rsp_valid);
    rdata = plan_rsp.rdata;
    error = plan_rsp.error;
  endtask

  task automatic write_word(input logic active, input int entry, input int word,
                            input logic [31:0] data, input logic refused);
    logic [31:0] rdata;
    logic        error;
    plan_access(1'b1, active, entry, word, data, rdata, error);
    if (error != refused) fail($sformatf("write error %0b, expected %0b", error, refused));
    if (!error) stored[active?model_active : 1-model_active][entry][word] = data;
  endtask

  task automatic check_word(input logic active, input int entry, input int word,
                            input logic expect_error);
    logic [31:0] rdata;
    logic        error;
    int          bank;
    bank = active ? model_active : 1 - model_active;
    plan_access(1'b0, active, entry, word, '0, rdata, error);
    if (error != expect_error) fail($sformatf("read error %0b at %0d.%0d", error, entry, word));
    if (!expect_error && rdata != stored[bank][entry][word]) begin
      fail($sformatf(
           "read %h at bank %0d entry %0d word %0d, expected %h",
           rdata,
           bank,
           entry,
           word,
           stored[bank][entry][word]
           ));
    end
  endtask

  task automatic write_count(input int value, input logic refused);
    count_wr_valid <= 1'b1;
    count_wr       <= COUNT_W'(value);
    @(negedge clk);
    if (count_wr_refused != refused) fail("count refusal");
    @(posedge clk);
    count_wr_valid <= 1'b0;
    @(posedge clk);
  endtask

  task automatic pulse_and_flush(input int flush_clocks);
    sf_pulse <= 1'b1;
    @(posedge clk);
    sf_pulse <= 1'b0;
    repeat (flush_clocks) begin
      @(posedge clk);
      if (!flushing) fail("flushing not held until the flush is done");
    end
    flush_done <= 1'b1;
    @(posedge clk);
    flush_done <= 1'b0;
    repeat (2) @(posedge clk);
  endtask

  // ==========================================================================
  // Stored words by hierarchy
  // ==========================================================================

  function automatic logic [PLAN_CODE_W-1:0] peek(int word, int address);
    case (word)
      0: return u_dut.g_ram[0].u_ram.g_flops.memory[address];
      1: return u_dut.g_ram[1].u_ram.g_flops.memory[address];
      2: return u_dut.g_ram[2].u_ram.g_flops.memory[address];
      default: return u_dut.g_ram[3].u_ram.g_flops.memory[address];
    endcase
  endfunction

  task automatic poke(input int word, input int address, input logic [PLAN_CODE_W-1:0] code);
    @(negedge clk);
    case (word)
      0: u_dut.g_ram[0].u_ram.g_flops.memory[address] = code;
      1: u_dut.g_ram[1].u_ram.g_flops.memory[address] = code;
      2: u_dut.g_ram[2].u_ram.g_flops.memory[address] = code;
      default: u_dut.g_ram[3].u_ram.g_flops.memory[address] = code;
    endcase
  endtask

  // ==========================================================================
  // Walk port
  // ==========================================================================

  // The walk answers from the response register after the decode, the
  // wrapper read plus one clock after each request taken
  localparam int WALK_LATENCY = ram_read_latency(PLAN_CODE_W, 2 * ENTRIES) + 1;

  typedef struct {
    longint         due;
    rbd_plan_walk_t response;
  } walk_seen_t;

  int         walk_reads;
  longint     walk_clock = 0;
  walk_seen_t walk_log   [$];

  always @(posedge clk) begin
    walk_clock <= walk_clock + 1;
    if (rst_n && walk_rsp_valid) walk_log.push_back('{walk_clock, walk_rsp});
  end

  task automatic walk_check(input int count);
    longint sent[$];
    walk_log.delete();
    while (sent.size() < count) begin
      walk_req_valid <= ($urandom_range(0, 99) < 70);
      walk_req       <= ENTRY_W'(sent.size());
      @(posedge clk);
      if (walk_req_valid && walk_req_ready) sent.push_back(walk_clock);
    end
    walk_req_valid <= 1'b0;
    repeat (WALK_LATENCY + 1) @(posedge clk);
    if (walk_log.size() != count) fail($sformatf("%0d walk responses for %0d reads", walk_log.size(), count));
    foreach (walk_log[entry]) begin
      if (entry >= count) break;
      if (walk_log[entry].due != sent[entry] + WALK_LATENCY) begin
        fail($sformatf("walk entry %0d answered after %0d clocks", entry,
                       walk_log[entry].due - sent[entry]));
      end
      for (int w = 0; w < PLAN_WORDS; w++) begin
        if (walk_log[entry].response.word[w] != stored[model_active][entry][w]) begin
          fail($sformatf("walk entry %0d word %0d", entry, w));
        end
      end
      if (walk_log[entry].response.ecc != '{bank: model_active[0], unknown: '0}) begin
        fail($sformatf("walk entry %0d bank %0b unknown %b", entry,
                       walk_log[entry].response.ecc.bank, walk_log[entry].response.ecc.unknown));
      end
      walk_reads++;
    end
  endtask

  // Double-bit errors in the given words of one entry of the active bank. The
  // walk marks the bad words and passes the others corrected with the bank,
  // and the lowest bad word is logged with the rest counted lost.
  task automatic walk_bad_words(input int entry, input logic [PLAN_WORDS-1:0] bad);
    int                     address;
    int                     lost;
    int                     first;
    logic [PLAN_CODE_W-1:0] code    [PLAN_WORDS];
    address = model_active * ENTRIES + entry;
    first   = -1;
    for (int w = PLAN_WORDS - 1; w >= 0; w--) begin
      code[w] = encode(stored[model_active][entry][w]);
      if (bad[w]) begin
        code[w] ^= 39'd3 << (2 * w + 5);
        poke(w, address, code[w]);
        first = w;
      end
    end
    event_log.delete();
    walk_log.delete();
    lost = lost_events;
    walk_req_valid <= 1'b1;
    walk_req       <= ENTRY_W'(entry);
    do @(posedge clk); while (!walk_req_ready);
    walk_req_valid <= 1'b0;
    repeat (40) @(posedge clk);
    if (walk_log.size() != 1) begin
      fail($sformatf("bad words %b: %0d walk responses", bad, walk_log.size()));
    end else begin
      if (walk_log[0].response.ecc.bank != model_active[0]) begin
        fail($sformatf("bad words %b: walk gave bank %0b, expected %0d", bad,
                       walk_log[0].response.ecc.bank, model_active));
      end
      if (walk_log[0].response.ecc.unknown != bad) begin
        fail($sformatf("bad words %b: walk marked %b", bad, walk_log[0].response.ecc.unknown));
      end
      for (int w = 0; w < PLAN_WORDS; w++) begin
        if (!bad[w] && walk_log[0].response.word[w] != stored[model_active][entry][w]) begin
          fail($sformatf("bad words %b: word %0d read %h, stored %h", bad, w,
                         walk_log[0].response.word[w], stored[model_active][entry][w]));
        end
      end
    end
    if (event_log.size() != 1 || !event_log[0].uncorrectable
        || int'(event_log[0].address) != address * 4 + first) begin
      fail($sformatf("bad words %b: %0d events, first at address %0d", bad, event_log.size(),
                     event_log.size() == 0 ? -1 : int'(event_log[0].address)));
    end
    if (lost_events - lost != $countones(bad) - 1) begin
      fail($sformatf("bad words %b: %0d events counted lost", bad, lost_events - lost));
    end
    for (int w = 0; w < PLAN_WORDS; w++) poke(w, address, encode(stored[model_active][entry][w]));
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  logic [31:0] value;
  int          address;
  int          abandons;

  initial begin
    logic [31:0] rdata;
    logic        error;
    errors               = 0;
    corrected_events     = 0;
    uncorrectable_events = 0;
    swap_pulses          = 0;
    walk_reads           = 0;
    abandons             = 0;
    ctrl                 = '0;
    sf_pulse             = 1'b0;
    plan_req_valid       = 1'b0;
    plan_req             = '0;
    count_wr_valid       = 1'b0;
    count_wr             = '0;
    swap_req             = 1'b0;
    walk_req_valid       = 1'b0;
    walk_req             = '0;
    flush_done           = 1'b0;
    clear_model();

    // Sweep after reset, with a request waiting from the first clock
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    plan_access(1'b0, 1'b0, 5, 1, '0, rdata, error);
    if (!sweep_done || error || rdata != '0) fail("first read after the sweep");
    if (active_count != '0 || shadow_count != '0) fail("counts after reset");

    // Shadow writes read back from both views after a swap
    for (int e = 0; e < TEST_ENTRIES; e++) begin
      for (int w = 0; w < PLAN_WORDS; w++) write_word(1'b0, e, w, $urandom, 1'b0);
    end
    write_count(TEST_ENTRIES, 1'b0);
    write_count(ENTRIES + 1, 1'b1);
    if (shadow_count != COUNT_W'(TEST_ENTRIES)) fail("shadow count");
    write_word(1'b1, 3, 0, 32'hdead_beef, 1'b1);
    for (int e = 0; e < TEST_ENTRIES; e++) check_word(1'b0, e, e % 4, 1'b0);

    // Reset under traffic clears the counts and sweeps again
    fork
      for (int e = 0; e < 8; e++) write_word(1'b0, 100 + e, 0, $urandom, 1'b0);
      begin
        repeat (7) @(posedge clk);
        rst_n <= 1'b0;
      end
    join_any
    disable fork;
    plan_req_valid <= 1'b0;
    repeat (2) @(posedge clk);
    clear_model();
    rst_n <= 1'b1;
    plan_access(1'b0, 1'b0, 0, 0, '0, rdata, error);
    if (!sweep_done || error || rdata != '0 || shadow_count != '0) fail("state after reset");
    for (int e = 0; e < TEST_ENTRIES; e++) begin
      for (int w = 0; w < PLAN_WORDS; w++) write_word(1'b0, e, w, $urandom, 1'b0);
    end
    write_count(TEST_ENTRIES, 1'b0);

    // Swap request: writes refused while pending and while flushing
    swap_req <= 1'b1;
    @(posedge clk);
    swap_req <= 1'b0;
    @(posedge clk);
    if (!swap_pending) fail("swap not pending");
    write_word(1'b0, 2, 2, 32'h1234_5678, 1'b1);
    write_count(3, 1'b1);
    sf_pulse <= 1'b1;
    @(posedge clk);
    sf_pulse <= 1'b0;
    @(posedge clk);
    if (!flushing || active_bank != 1'b0) fail("flush at the pulse");
    write_word(1'b0, 2, 2, 32'h1234_5678, 1'b1);
    flush_done <= 1'b1;
    @(posedge clk);
    flush_done <= 1'b0;
    repeat (2) @(posedge clk);
    model_active = 1;
    if (active_bank != 1'b1 || swap_pending || flushing || swap_pulses != 1)
      fail($sformatf(
           "swap: bank %0b pending %0b flushing %0b pulses %0d",
           active_bank,
           swap_pending,
           flushing,
           swap_pulses
           ));
    if (active_count != COUNT_W'(TEST_ENTRIES) || shadow_count != '0) fail("counts after swap");
    for (int e = 0; e < TEST_ENTRIES; e++) check_word(1'b1, e, (e + 1) % 4, 1'b0);
    walk_check(TEST_ENTRIES);

    // A request made during the flush waits for the next pulse
    sf_pulse <= 1'b1;
    @(posedge clk);
    sf_pulse <= 1'b0;
    @(posedge clk);
    swap_req <= 1'b1;
    @(posedge clk);
    swap_req <= 1'b0;
    repeat (3) @(posedge clk);
    flush_done <= 1'b1;
    @(posedge clk);
    flush_done <= 1'b0;
    @(posedge clk);
    if (active_bank != 1'b1 || !swap_pending) fail("swap taken at a flush that began before it");
    pulse_and_flush(5);
    model_active = 0;
    if (active_bank != 1'b0 || swap_pending || swap_pulses != 2) fail("second swap");

    // Scrubber corrects a single error in memory and reports it
    ctrl.scrub_enable = 1'b1;
    address           = ENTRIES + 7;
    value             = stored[1][7][2];
    poke(2, address, encode(value) ^ (39'd1 << 11));
    for (int n = 0; n < WAIT_LIMIT && peek(2, address) != encode(value); n++) @(posedge clk);
    if (peek(2, address) != encode(value)) fail("single error not scrubbed");
    repeat (20) @(posedge clk);
    if (corrected_events == 0 || last_event.uncorrectable
        || int'(last_event.address) != address * 4 + 2) begin
      fail("corrected event");
    end

    // A double error is reported and left in place; reads flag it
    poke(1, 9, encode(stored[0][9][1]) ^ 39'h0_0000_0005);
    for (int n = 0; n < WAIT_LIMIT && uncorrectable_events == 0; n++) @(posedge clk);
    if (uncorrectable_events == 0) fail("double error not reported");
    check_word(1'b1, 9, 1, 1'b1);
    check_word(1'b1, 9, 0, 1'b0);
    poke(1, 9, encode(stored[0][9][1]));

    // A write that reaches the word after the scrubber read it wins
    for (int round = 0; round < 4; round++) begin
      int entry;
      entry = 10 + round;
      poke(round, ENTRIES + entry, encode(stored[1][entry][round]) ^ (39'd1 << (3 + round)));
      while (!(u_dut.check_scrub && int'(u_dut.scrub_addr) == ENTRIES + entry))
      @(posedge clk);
      value = $urandom;
      write_word(1'b0, entry, round, value, 1'b0);
      repeat (10) @(posedge clk);
      if (peek(round, ENTRIES + entry) != encode(value)) begin
        fail($sformatf("scrub write-back overwrote a newer write, word %0d", round));
      end
    end
    if (abandons == 0) fail("no write-back abandoned");

    // Single errors met by the walk are logged as corrected, and while the
    // log takes nothing the walk waits rather than lose an event
    ctrl.scrub_enable = 1'b0;
    repeat (10) @(posedge clk);
    for (int e = 16; e < 22; e++) begin
      poke(e % 4, e, encode(stored[0][e][e%4]) ^ (39'd1 << (e + 4)));
    end
    event_log.delete();
    hold_events = 1'b1;
    fork
      begin
        repeat (60) @(posedge clk);
        hold_events = 1'b0;
      end
      begin
        int entry;
        int stalls;
        entry  = 16;
        stalls = 0;
        while (entry < 22) begin
          walk_req_valid <= 1'b1;
          walk_req       <= ENTRY_W'(entry);
          @(posedge clk);
          if (walk_req_ready) entry++;
          else stalls++;
        end
        walk_req_valid <= 1'b0;
        if (stalls < 40) fail($sformatf("walk waited %0d clocks for a held event queue", stalls));
      end
    join
    repeat (40) @(posedge clk);
    if (event_log.size() != 6) fail($sformatf("%0d walk events, expected 6", event_log.size()));
    foreach (event_log[n]) begin
      if (event_log[n].uncorrectable || int'(event_log[n].address) != (16 + n) * 4 + (16 + n) % 4)
      begin
        fail($sformatf("walk event %0d address %0d", n, event_log[n].address));
      end
    end
    for (int e = 16; e < 22; e++) poke(e % 4, e, encode(stored[0][e][e%4]));
    if (lost_events != 0) fail($sformatf("%0d events lost with one bad word an entry", lost_events));

    // Three bad words of one entry give one event, for the lowest, and two
    // lost events
    for (int w = 1; w < PLAN_WORDS; w++) begin
      poke(w, 24, encode(stored[0][24][w]) ^ (39'd1 << (w + 7)));
    end
    event_log.delete();
    walk_req_valid <= 1'b1;
    walk_req       <= ENTRY_W'(24);
    do @(posedge clk); while (!walk_req_ready);
    walk_req_valid <= 1'b0;
    repeat (40) @(posedge clk);
    if (event_log.size() != 1 || int'(event_log[0].address) != 24 * 4 + 1) begin
      fail($sformatf("%0d events for three bad words of one entry", event_log.size()));
    end
    if (lost_events != PLAN_WORDS - 2) fail($sformatf("%0d events counted lost, expected %0d",
                                                      lost_events, PLAN_WORDS - 2));
    for (int w = 1; w < PLAN_WORDS; w++) poke(w, 24, encode(stored[0][24][w]));

    // An uncorrectable error in each word of an entry in turn
    for (int w = 0; w < PLAN_WORDS; w++) walk_bad_words(8 + w, PLAN_WORDS'(1) << w);

    // A request in the clock before the pulse is taken at it. One in the
    // clock of the pulse, which comes from an APB write one clock after it,
    // and one in the clock of the exchange wait for the next pulse.
    for (int round = 0; round < 4; round++) begin
      if (round == 0) begin
        swap_req <= 1'b1;
        @(posedge clk);
      end
      swap_req <= round == 1;
      sf_pulse <= 1'b1;
      @(posedge clk);
      swap_req <= 1'b0;
      sf_pulse <= 1'b0;
      repeat (3) @(posedge clk);
      flush_done <= 1'b1;
      swap_req   <= round == 2;
      @(posedge clk);
      flush_done <= 1'b0;
      swap_req   <= 1'b0;
      repeat (2) @(posedge clk);
      if (round != 1) model_active = 1 - model_active;
      if (active_bank != model_active[0] || swap_pending != (round == 1 || round == 2)) begin
        fail($sformatf(
             "round %0d: bank %0b pending %0b after a request near the pulse or the exchange",
             round,
             active_bank,
             swap_pending
             ));
      end
    end

    // A flush with no swap pending takes shadow entry writes and refuses the
    // count
    sf_pulse <= 1'b1;
    @(posedge clk);
    sf_pulse <= 1'b0;
    @(posedge clk);
    if (!flushing || swap_pending) fail("flush without a swap");
    write_word(1'b0, 5, 3, 32'h0bad_cafe, 1'b0);
    write_count(TEST_ENTRIES, 1'b1);
    flush_done <= 1'b1;
    @(posedge clk);
    flush_done <= 1'b0;
    repeat (2) @(posedge clk);
    check_word(1'b0, 5, 3, 1'b0);

    // Words 0 and 2 of one entry in the other bank
    walk_bad_words(TEST_ENTRIES - 1, 4'b0101);

    // Everything still reads back
    for (int e = 0; e < TEST_ENTRIES; e++) begin
      for (int w = 0; w < PLAN_WORDS; w++) check_word(1'b1, e, w, 1'b0);
    end

    if (errors != 0) $fatal(1, "TEST FAILED with %0d errors", errors);
    $display("%0d walk reads, %0d corrected and %0d uncorrectable events, %0d abandons",
             walk_reads, corrected_events, uncorrectable_events, abandons);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CLOCKS) @(posedge clk);
    $fatal(1, "TEST FAILED: watchdog");
  end

endmodule
