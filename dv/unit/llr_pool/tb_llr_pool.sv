// ============================================================================
// tb_llr_pool.sv : LLR pool ownership, ECC, scrubbing and ports
// ============================================================================

module tb_llr_pool;

  import rbd_pkg::*;
  import rbd_decode_pkg::*;

  localparam int WATCHDOG_CLOCKS = 300000;
  localparam int REGIONS = 32;
  localparam int CHUNKS = 1024;
  localparam int ROWS_PER_REGION = 256;
  localparam int CODE_W = 55;
  // The wrapper read, then the response register after the decode
  localparam int LATENCY = ram_read_latency(CODE_W, REGIONS * ROWS_PER_REGION) + 1;
  localparam int SWEEP_CLOCKS = 8192;
  localparam int SWEEP_SLACK = 8;
  localparam int SCRUB_TIMEOUT = 120000;
  localparam int BANK_WORDS = REGIONS * ROWS_PER_REGION;
  localparam logic [1:0] SCRUB_READ = 2'd3;  // the pool's read kind of a scrub read

  typedef logic [CODE_W-1:0] code_t;
  typedef logic [CHUNK_W-1:0] chunk_bits_t;

  // ==========================================================================
  // Clock, reset and design
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  rbd_ctrl_t         ctrl;
  logic              region_event_valid;
  rbd_region_event_t region_event;
  logic              chunk_req_valid;
  logic              chunk_req_ready;
  rbd_chunk_req_t    chunk_req;
  logic              chunk_rsp_valid;
  rbd_chunk_rsp_t    chunk_rsp;
  logic              load_req_valid;
  logic              load_req_ready;
  rbd_llr_load_req_t load_req;
  logic              load_rsp_valid;
  rbd_llr_load_rsp_t load_rsp;
  logic              mem_event_valid;
  logic              mem_event_ready;
  rbd_mem_event_t    mem_event;
  logic [LLR_LOST_W-1:0] mem_event_lost;
  logic              sweep_done;

  rbd_llr_pool u_pool (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctrl              (ctrl),
      .region_event_valid(region_event_valid),
      .region_event      (region_event),
      .chunk_req_valid   (chunk_req_valid),
      .chunk_req_ready   (chunk_req_ready),
      .chunk_req         (chunk_req),
      .chunk_rsp_valid   (chunk_rsp_valid),
      .chunk_rsp         (chunk_rsp),
      .load_req_valid    (load_req_valid),
      .load_req_ready    (load_req_ready),
      .load_req          (load_req),
      .load_rsp_valid    (load_rsp_valid),
      .load_rsp          (load_rsp),
      .mem_event_valid   (mem_event_valid),
      .mem_event_ready   (mem_event_ready),
      .mem_event         (mem_event),
      .mem_event_lost    (mem_event_lost),
      .sweep_done        (sweep_done)
  );

  // ==========================================================================
  // Reference model
  // ==========================================================================

  chunk_bits_t model                   [REGIONS] [CHUNKS];
  bit          owned                   [REGIONS];
  rbd_tag_t    owner                   [REGIONS];
  int          errors = 0;
  int          cycle = 0;
  int          event_count = 0;
  int          uncorrectable_count = 0;
  int          corrected_count = 0;
  int          lost_count = 0;
  int          last_event_address;

  typedef struct {
    int                            due;
    bit                            load;
    bit                            write;
    bit                            error;
    rbd_tag_t                      tag;
    chunk_bits_t                   chunk;
    logic [LOAD_LLRS*CH_LLR_W-1:0] row;
  } expected_t;

  expected_t pending[$];

  function automatic void fail(string message);
    if (errors < 20) $display("ERROR clock %0d: %s", cycle, message);
    errors++;
  endfunction

  function automatic void clear_model();
    for (int region = 0; region < REGIONS; region++) begin
      owned[region] = 1'b0;
      for (int chunk = 0; chunk < CHUNKS; chunk++) model[region][chunk] = '0;
    end
  endfunction

  // ==========================================================================
  // Memory access through the hierarchy
  // ==========================================================================

  function automatic int bank_address(int region, int chunk);
    return region * ROWS_PER_REGION + chunk / 4;
  endfunction

  function automatic code_t peek(int region, int chunk);
    int address = bank_address(region, chunk);
    case (chunk % 4)
      0: return u_pool.g_bank[0].u_ram.g_flops.memory[address];
      1: return u_pool.g_bank[1].u_ram.g_flops.memory[address];
      2: return u_pool.g_bank[2].u_ram.g_flops.memory[address];
      default: return u_pool.g_bank[3].u_ram.g_flops.memory[address];
    endcase
  endfunction

  task automatic poke(int region, int chunk, code_t value);
    int address = bank_address(region, chunk);
    case (chunk % 4)
      0: u_pool.g_bank[0].u_ram.g_flops.memory[address] = value;
      1: u_pool.g_bank[1].u_ram.g_flops.memory[address] = value;
      2: u_pool.g_bank[2].u_ram.g_flops.memory[address] = value;
      default: u_pool.g_bank[3].u_ram.g_flops.memory[address] = value;
    endcase
  endtask

  task automatic flip_bits(int region, int chunk, int count);
    code_t mask = '0;
    int    first = $urandom_range(CODE_W - 1);
    int    second = (first + 1 + $urandom_range(CODE_W - 2)) % CODE_W;
    mask[first] = 1'b1;
    if (count > 1) mask[second] = 1'b1;
    poke(region, chunk, peek(region, chunk) ^ mask);
  endtask

  // ==========================================================================
  // Drivers (inputs change at the falling edge)
  // ==========================================================================

  task automatic idle_inputs();
    region_event_valid = 1'b0;
    chunk_req_valid    = 1'b0;
    load_req_valid     = 1'b0;
  endtask

  task automatic grant(int region, rbd_tag_t tag);
    region_event_valid         = 1'b1;
    region_event.grant         = 1'b1;
    region_event.region.tag    = tag;
    region_event.region.pool   = POOL_LLR;
    region_event.region.region = LREGION_W'(region);
    owned[region]              = 1'b1;
    owner[region]              = tag;
  endtask

  task automatic release_region(int region);
    region_event_valid         = 1'b1;
    region_event.grant         = 1'b0;
    region_event.region.tag    = owner[region];
    region_event.region.pool   = POOL_LLR;
    region_event.region.region = LREGION_W'(region);
    owned[region]              = 1'b0;
  endtask

  function automatic rbd_tag_t random_tag();
    rbd_tag_t tag;
    tag.ctx = CTX_W'($urandom);
    tag.gen = GEN_W'($urandom);
    return tag;
  endfunction

  // Offer a chunk access; returns once it has been accepted
  task automatic chunk_access(int region, int chunk, bit write, chunk_bits_t data, rbd_tag_t tag);
    expected_t item;
    chunk_req_valid  = 1'b1;
    chunk_req.tag    = tag;
    chunk_req.region = LREGION_W'(region);
    chunk_req.chunk  = CHUNK_INDEX_W'(chunk);
    chunk_req.write  = write;
    chunk_req.data   = rbd_chunk_t'(data);
    #1;
    while (!chunk_req_ready) begin
      @(negedge clk);
      #1;
    end
    item.due   = cycle + LATENCY;
    item.load  = 1'b0;
    item.write = write;
    item.tag   = tag;
    item.error = !(owned[region] && owner[region] == tag);
    item.chunk = item.error ? '0 : model[region][chunk];
    item.row   = '0;
    if (write && !item.error) model[region][chunk] = data;
    pending.push_back(item);
    @(negedge clk);
    chunk_req_valid = 1'b0;
  endtask

  task automatic load_access(int region, int row, rbd_tag_t tag);
    expected_t item;
    load_req_valid  = 1'b1;
    load_req.tag    = tag;
    load_req.region = LREGION_W'(region);
    load_req.row    = LLR_ROW_W'(row);
    #1;
    if (!load_req_ready) fail("load not accepted after the sweep");
    item.due   = cycle + LATENCY;
    item.load  = 1'b1;
    item.write = 1'b0;
    item.tag   = tag;
    item.error = !(owned[region] && owner[region] == tag);
    item.chunk = '0;
    for (int bank = 0; bank < 4; bank++) begin
      item.row[bank*CHUNK_W+:CHUNK_W] = item.error ? '0 : model[region][row*4+bank];
    end
    pending.push_back(item);
    @(negedge clk);
    load_req_valid = 1'b0;
  endtask

  // ==========================================================================
  // Monitors
  // ==========================================================================

  bit expect_ecc_error;
  bit hold_events;

  always @(negedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CLOCKS) $fatal(1, "watchdog: test did not finish in %0d clocks", cycle);
    if (!rst_n) begin
      pending.delete();
    end else begin
      if (load_rsp_valid || chunk_rsp_valid) begin
        if (pending.size() == 0) begin
          fail("response without a request");
        end else begin
          expected_t item;
          item = pending.pop_front();
          if (item.due != cycle) fail($sformatf("response at clock %0d, due %0d", cycle, item.due));
          if (load_rsp_valid != item.load) fail("response on the wrong port");
          if (item.load) begin
            if (load_rsp.tag != item.tag) fail("load response tag");
            if (!expect_ecc_error && load_rsp.error != item.error) fail("load error flag");
            if (!item.error && !load_rsp.error && load_rsp.llr != item.row) fail("load data");
            if (expect_ecc_error && !load_rsp.error) fail("double error not flagged on load");
          end else begin
            if (chunk_rsp.tag != item.tag || chunk_rsp.write != item.write) fail("chunk response");
            if (!expect_ecc_error && chunk_rsp.error != item.error) fail("chunk error flag");
            if (!item.write && !item.error && !chunk_rsp.error &&
                chunk_bits_t'(chunk_rsp.data) != item.chunk) begin
              fail($sformatf("chunk data %h, expected %h", chunk_rsp.data, item.chunk));
            end
            if (expect_ecc_error && !item.write && !chunk_rsp.error)
              fail("double error not flagged");
          end
        end
      end
      if (pending.size() != 0 && pending[0].due < cycle) fail("response missing");
      if (load_req_valid && chunk_req_valid && chunk_req_ready) fail("dematcher beat the loader");
      // The event register is stable until the coming edge, so the handshake
      // is decided here together with the new ready
      mem_event_ready = !hold_events && ($urandom_range(3) != 0);
      lost_count += int'(mem_event_lost);
      if (mem_event_valid && mem_event_ready) begin
        event_count++;
        last_event_address = int'(mem_event.address);
        if (mem_event.mem != MEM_LLR) fail("event memory kind");
        if (mem_event.uncorrectable) uncorrectable_count++;
        else corrected_count++;
      end
    end
  end

  // ==========================================================================
  // Test steps
  // ==========================================================================

  task automatic reset_and_sweep(bit under_traffic);
    int start;
    @(negedge clk);
    rst_n = 1'b0;
    idle_inputs();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    clear_model();

    // Requests in the first clock after reset must wait for the sweep
    if (under_traffic) begin
      load_req_valid  = 1'b1;
      load_req.region = '0;
      load_req.row    = '0;
      chunk_req_valid = 1'b1;
      #1;
      if (load_req_ready || chunk_req_ready) fail("request accepted during the sweep");
    end
    start = cycle;
    while (!sweep_done) begin
      @(negedge clk);
      #1;
      if (!sweep_done && (load_req_ready || chunk_req_ready)) fail("ready during the sweep");
    end
    idle_inputs();
    if (cycle - start < SWEEP_CLOCKS || cycle - start > SWEEP_CLOCKS + SWEEP_SLACK) begin
      fail($sformatf("sweep took %0d clocks", cycle - start));
    end
    @(negedge clk);
  endtask

  task automatic grant_all();
    rbd_tag_t tag;
    for (int region = 0; region < REGIONS; region++) begin
      tag.ctx = CTX_W'(region + 1);
      tag.gen = GEN_W'(region);
      grant(region, tag);
      @(negedge clk);
      idle_inputs();
    end
  endtask

  task automatic random_traffic(int operations);
    for (int n = 0; n < operations; n++) begin
      int       kind;
      int       region;
      int       chunk;
      rbd_tag_t tag;
      kind   = $urandom_range(99);
      region = $urandom_range(REGIONS - 1);
      chunk  = $urandom_range(CHUNKS - 1);
      tag    = ($urandom_range(9) == 0 || !owned[region]) ? random_tag() : owner[region];
      if (kind < 25) begin
        load_access(region, $urandom_range(ROWS_PER_REGION - 1), tag);
      end else if (kind < 60) begin
        chunk_access(region, chunk, 1'b1, {$urandom, $urandom}, tag);
      end else if (kind < 92) begin
        chunk_access(region, chunk, 1'b0, '0, tag);
      end else if (kind < 96) begin
        if (owned[region]) release_region(region);
        else grant(region, random_tag());
        @(negedge clk);
        idle_inputs();
      end else begin
        // Loader and dematcher in the same clock: the loader wins
        fork
          load_access(region, $urandom_range(ROWS_PER_REGION - 1),
                      owned[region] ? owner[region] : tag);
          chunk_access($urandom_range(REGIONS - 1), chunk, 1'b0, '0, tag);
        join
      end
    end
    repeat (4) @(negedge clk);
  endtask

  task automatic wait_events(int count);
    int limit = cycle + 20;
    while (event_count < count && cycle < limit) @(negedge clk);
    if (event_count < count) fail("memory event missing");
  endtask

  // Events pass a holding register and the queue, whose ready is random
  task automatic wait_corrected(int target);
    int limit = cycle + 20;
    while (corrected_count < target && cycle < limit) @(negedge clk);
  endtask

  task automatic wait_uncorrectable(int target);
    int limit = cycle + 20;
    while (uncorrectable_count < target && cycle < limit) @(negedge clk);
  endtask

  task automatic ecc_checks();
    rbd_tag_t tag;
    code_t    clean;
    int       events;
    for (int n = 0; n < 16; n++) begin
      int region;
      int chunk;
      region = $urandom_range(REGIONS - 1);
      chunk  = $urandom_range(CHUNKS - 1);
      if (!owned[region]) begin
        grant(region, random_tag());
        @(negedge clk);
        idle_inputs();
      end
      tag = owner[region];
      chunk_access(region, chunk, 1'b1, {$urandom, $urandom}, tag);
      repeat (3) @(negedge clk);
      clean  = peek(region, chunk);

      // Single error: corrected in flight and logged
      events = corrected_count;
      flip_bits(region, chunk, 1);
      if (n % 2 == 0) chunk_access(region, chunk, 1'b0, '0, tag);
      else load_access(region, chunk / 4, tag);
      wait_corrected(events + 1);
      repeat (2) @(negedge clk);
      if (corrected_count != events + 1)
        fail($sformatf("corrected events %0d, expected %0d", corrected_count, events + 1));
      if (last_event_address != region * CHUNKS + chunk) fail("corrected error address");

      // Double error: flagged and logged
      events = uncorrectable_count;
      poke(region, chunk, clean);
      flip_bits(region, chunk, 2);
      expect_ecc_error = 1'b1;
      if (n % 2 == 0) chunk_access(region, chunk, 1'b0, '0, tag);
      else load_access(region, chunk / 4, tag);
      repeat (3) @(negedge clk);
      expect_ecc_error = 1'b0;
      wait_uncorrectable(events + 1);
      repeat (2) @(negedge clk);
      if (uncorrectable_count != events + 1)
        fail($sformatf("uncorrectable events %0d, expected %0d", uncorrectable_count, events + 1));

      // A write makes the word good again without reading it
      chunk_access(region, chunk, 1'b1, {$urandom, $urandom}, tag);
    end
  endtask

  // Double errors in two banks of one load row are read in the same clock,
  // and each must be logged as its own event
  task automatic bank_pair_check();
    rbd_tag_t tag;
    int       region;
    int       row;
    int       events;
    region = $urandom_range(REGIONS - 1);
    row    = $urandom_range(255);
    if (!owned[region]) begin
      grant(region, random_tag());
      @(negedge clk);
      idle_inputs();
    end
    tag = owner[region];
    for (int bank = 0; bank < 4; bank++) begin
      chunk_access(region, row * 4 + bank, 1'b1, {$urandom, $urandom}, tag);
    end
    repeat (3) @(negedge clk);

    events = uncorrectable_count;
    flip_bits(region, row * 4, 2);
    flip_bits(region, row * 4 + 2, 2);
    expect_ecc_error = 1'b1;
    load_access(region, row, tag);
    repeat (3) @(negedge clk);
    expect_ecc_error = 1'b0;
    wait_uncorrectable(events + 2);
    repeat (2) @(negedge clk);
    if (uncorrectable_count != events + 2) begin
      fail($sformatf("two-bank error gave %0d events, expected 2", uncorrectable_count - events));
    end

    for (int bank = 0; bank < 4; bank++) begin
      chunk_access(region, row * 4 + bank, 1'b1, {$urandom, $urandom}, tag);
    end
  endtask

  // With the queue stalled, the event FIFO fills, each source keeps one
  // event and every later event of that source is counted as lost
  task automatic lost_event_check();
    rbd_tag_t tag;
    rbd_tag_t stale;
    int       region;
    int       events;
    int       lost;
    int       uncorrectable;
    int       corrected;
    region = 20;
    if (!owned[region]) begin
      grant(region, random_tag());
      @(negedge clk);
      idle_inputs();
    end
    tag       = owner[region];
    stale     = tag;
    stale.ctx = tag.ctx + 1'b1;
    for (int row = 50; row < 53; row++) begin
      chunk_access(region, row * 4, 1'b1, {$urandom, $urandom}, tag);
    end
    repeat (3) @(negedge clk);
    for (int row = 50; row < 53; row++) flip_bits(region, row * 4, 1);
    repeat (30) @(negedge clk);

    hold_events   = 1'b1;
    events        = event_count;
    lost          = lost_count;
    uncorrectable = uncorrectable_count;
    corrected     = corrected_count;

    // Eight ownership violations: four fill the FIFO, one is held
    for (int n = 0; n < 8; n++) chunk_access(region, n, 1'b0, '0, stale);

    // Three corrected reads of bank 0: one is held
    for (int row = 50; row < 53; row++) chunk_access(region, row * 4, 1'b0, '0, tag);
    repeat (4) @(negedge clk);
    if (lost_count - lost != 5) fail($sformatf("lost events %0d, expected 5", lost_count - lost));
    if (event_count != events) fail("event taken while the queue was stalled");

    hold_events = 1'b0;
    repeat (30) @(negedge clk);
    if (event_count - events != 6) begin
      fail($sformatf("%0d events logged after the stall, expected 6", event_count - events));
    end
    if (uncorrectable_count - uncorrectable != 5) fail("ownership events after the stall");
    if (corrected_count - corrected != 1) fail("corrected events after the stall");
    if (lost_count != lost + 5) fail("events lost after the stall");

    for (int row = 50; row < 53; row++) begin
      chunk_access(region, row * 4, 1'b1, {$urandom, $urandom}, tag);
    end
  endtask

  task automatic scrub_checks();
    rbd_tag_t tag;
    code_t    clean;
    int       region;
    int       chunk;
    int       limit;
    region = 3;
    chunk  = 2 * 4 + 1;
    if (!owned[region]) begin
      grant(region, random_tag());
      @(negedge clk);
      idle_inputs();
    end
    tag = owner[region];
    chunk_access(region, chunk, 1'b1, 48'h1234_5678_9ABC, tag);
    repeat (3) @(negedge clk);
    clean = peek(region, chunk);
    flip_bits(region, chunk, 1);
    ctrl.scrub_enable = 1'b1;
    for (int region_index = 0; region_index < REGIONS; region_index++) begin
      if (!owned[region_index]) begin
        grant(region_index, random_tag());
        @(negedge clk);
        idle_inputs();
      end
    end
    limit = cycle + SCRUB_TIMEOUT;
    while (peek(region, chunk) != clean && cycle < limit) @(negedge clk);
    if (peek(region, chunk) != clean) fail("scrubber did not repair the word");

    // Later write to the repaired word
    chunk_access(region, chunk, 1'b1, 48'h2468_ACE0_1357, tag);
    repeat (8) @(negedge clk);
    chunk_access(region, chunk, 1'b0, '0, tag);
    repeat (4) @(negedge clk);

    // A write that lands after the scrub read cancels the write-back: in
    // each clock of the read, and in the clock after the corrected word has
    // been queued for writing back
    for (int delay = 0; delay < LATENCY + 1; delay++) begin
      int address;
      region  = 6 + delay;
      chunk   = 4 * (10 + delay) + 1;
      address = bank_address(region, chunk);
      tag     = owner[region];
      chunk_access(region, chunk, 1'b1, 48'hAAAA_5555_0000 + 48'(delay), tag);
      repeat (3) @(negedge clk);
      flip_bits(region, chunk, 1);
      limit = cycle + SCRUB_TIMEOUT;
      while (!(u_pool.read_kind[1][0] == SCRUB_READ && int'(u_pool.read_addr[1][0]) == address) &&
             cycle < limit) begin
        @(negedge clk);
      end
      if (cycle >= limit) fail("scrubber never read the word");
      repeat (delay) @(negedge clk);
      chunk_access(region, chunk, 1'b1, 48'h0F0F_F0F0_1111 + 48'(delay), tag);
      repeat (8) @(negedge clk);
      chunk_access(region, chunk, 1'b0, '0, tag);
      repeat (4) @(negedge clk);
    end
    ctrl.scrub_enable = 1'b0;
  endtask

  // With the scrubber off, a latent error stays silent until it is read
  task automatic scrub_off_check();
    rbd_tag_t tag;
    int       region;
    int       chunk;
    int       events;
    region = 12;
    chunk  = 4 * 40 + 2;
    if (!owned[region]) begin
      grant(region, random_tag());
      @(negedge clk);
      idle_inputs();
    end
    tag = owner[region];
    chunk_access(region, chunk, 1'b1, 48'h5A5A_0F0F_C3C3, tag);
    repeat (8) @(negedge clk);

    // Idle for longer than one pass over the bank
    events = event_count;
    flip_bits(region, chunk, 1);
    repeat (BANK_WORDS + SWEEP_SLACK) @(negedge clk);
    if (event_count != events) fail("memory event while the scrubber was off");

    // The read still finds the error
    events = corrected_count;
    chunk_access(region, chunk, 1'b0, '0, tag);
    repeat (6) @(negedge clk);
    if (corrected_count != events + 1) fail("latent error not corrected on the read");
    if (last_event_address != region * CHUNKS + chunk) fail("latent error address");
    chunk_access(region, chunk, 1'b1, {$urandom, $urandom}, tag);
  endtask

  task automatic bandwidth_check();
    rbd_tag_t tag;
    int       start;
    if (!owned[9]) begin
      grant(9, random_tag());
      @(negedge clk);
      idle_inputs();
    end
    tag   = owner[9];
    start = cycle;
    for (int row = 0; row < ROWS_PER_REGION; row++) begin
      load_req_valid  = 1'b1;
      load_req.tag    = tag;
      load_req.region = LREGION_W'(9);
      load_req.row    = LLR_ROW_W'(row);
      #1;
      if (!load_req_ready) fail("loader stalled");
      begin
        expected_t item;
        item.due   = cycle + LATENCY;
        item.load  = 1'b1;
        item.write = 1'b0;
        item.tag   = tag;
        item.error = 1'b0;
        item.chunk = '0;
        for (int bank = 0; bank < 4; bank++) item.row[bank*CHUNK_W+:CHUNK_W] = model[9][row*4+bank];
        pending.push_back(item);
      end
      @(negedge clk);
    end
    load_req_valid = 1'b0;
    if (cycle - start != ROWS_PER_REGION) fail("loader did not take one row per clock");
    repeat (4) @(negedge clk);
  endtask

  initial begin
    ctrl             = '0;
    expect_ecc_error = 1'b0;
    hold_events      = 1'b0;
    mem_event_ready  = 1'b1;
    idle_inputs();
    reset_and_sweep(1'b0);
    grant_all();
    random_traffic(3000);
    bandwidth_check();
    ecc_checks();
    bank_pair_check();
    lost_event_check();
    scrub_off_check();
    scrub_checks();

    // Reset in the middle of traffic, then requests in the first clock
    fork
      random_traffic(200);
      begin
        repeat (150) @(negedge clk);
      end
    join_any
    disable fork;
    reset_and_sweep(1'b1);
    grant_all();
    for (int n = 0; n < 64; n++)
    load_access($urandom_range(REGIONS - 1), $urandom_range(255), owner[n%REGIONS]);
    random_traffic(500);

    repeat (10) @(negedge clk);
    if (pending.size() != 0) fail("responses outstanding at the end");
    if (errors == 0) begin
      $display("%0d memory events seen, %0d lost", event_count, lost_count);
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
