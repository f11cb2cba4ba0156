// ============================================================================
// tb_ram.sv : RAM wrappers, flops and SG13G2 macro tilings
// ============================================================================

`timescale 1ns / 1ps

module tb_ram;

  // ==========================================================================
  // Configurations
  // ==========================================================================

  // The macro configurations cover depth and width tiling, a partial last
  // row of macros, padded columns and the shapes of the LLR pool, sample
  // ring and symbol buffer. The flop configurations cover both latencies,
  // and the last two-port one keeps the one-clock read of SIZE_LATENCY 0.
  localparam int NUM_1P = 6;
  localparam int WIDTH_1P[NUM_1P] = '{24, 55, 39, 128, 55, 55};
  localparam int DEPTH_1P[NUM_1P] = '{100, 2500, 4096, 64, 8192, 2500};
  localparam int MACROS_1P[NUM_1P] = '{0, 1, 1, 1, 1, 0};
  localparam int NUM_2P = 8;
  localparam int WIDTH_2P[NUM_2P] = '{31, 31, 104, 22, 104, 30, 16, 31};
  localparam int DEPTH_2P[NUM_2P] = '{300, 1500, 128, 640, 2048, 8192, 64, 300};
  localparam int MACROS_2P[NUM_2P] = '{0, 1, 1, 1, 1, 1, 0, 0};
  localparam int SIZED_2P[NUM_2P] = '{1, 1, 1, 1, 1, 1, 1, 0};

  localparam int CYCLES = 30_000;
  localparam int WATCHDOG_CYCLES = CYCLES + 30_000;
  localparam int RESET_CYCLES = 8;

  logic                     clk = 1'b0;
  logic                     rst_n = 1'b0;
  logic [NUM_1P+NUM_2P-1:0] done;
  int                       errors = 0;

  always #5 clk = ~clk;

  initial begin
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  end

  task automatic fail(string what);
    errors++;
    if (errors < 20) $display("ERROR at %0t: %s", $time, what);
  endtask

  // Addresses cluster in a small window half of the time so reads meet
  // recent writes, including the word written in the same clock
  function automatic int pick_address(int depth, int window_base);
    if ($urandom_range(1) == 0) return (window_base + $urandom_range(3)) % depth;
    return $urandom_range(depth - 1);
  endfunction

  // ==========================================================================
  // Single-port instances
  // ==========================================================================

  for (genvar k = 0; k < NUM_1P; k++) begin : g_1p
    localparam int WIDTH = WIDTH_1P[k];
    localparam int DEPTH = DEPTH_1P[k];
    localparam bit MACROS = MACROS_1P[k] != 0;
    localparam int ADDR_W = $clog2(DEPTH);
    localparam int LATENCY = rbd_pkg::ram_read_latency(WIDTH, DEPTH);

    logic              en;
    logic              we;
    logic [ADDR_W-1:0] addr;
    logic [ WIDTH-1:0] wdata;
    logic [ WIDTH-1:0] rdata;
    logic [ WIDTH-1:0] model       [  DEPTH];
    logic [ WIDTH-1:0] expected;
    logic              checking;
    logic              read_sent   [LATENCY];
    logic [ WIDTH-1:0] read_word   [LATENCY];
    int                held_off;

    rbd_ram_1p #(
        .WIDTH     (WIDTH),
        .DEPTH     (DEPTH),
        .USE_MACROS(MACROS)
    ) dut (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (en),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(rdata)
    );

    function automatic logic [WIDTH-1:0] random_word();
      logic [((WIDTH+31)/32)*32-1:0] word;
      for (int b = 0; b < WIDTH; b += 32) word[b+:32] = $urandom;
      return WIDTH'(word);
    endfunction

    initial begin
      int window;
      done[k]  = 1'b0;
      en       = 1'b0;
      we       = 1'b0;
      addr     = '0;
      wdata    = '0;
      checking = 1'b0;
      window   = 0;
      held_off = 0;
      for (int s = 0; s < LATENCY; s++) read_sent[s] = 1'b0;

      // An out-of-range read is held through reset, where the wrapper must
      // not check it. The count shows that those clocks were really run.
      if (k == 0) begin
        en   = 1'b1;
        addr = '1;
        repeat (RESET_CYCLES) begin
          @(posedge clk);
          if (!rst_n && en && 32'(addr) >= DEPTH) held_off++;
        end
        if (held_off < RESET_CYCLES)
          fail($sformatf("1p %0dx%0d: %0d checks held off in reset", DEPTH, WIDTH, held_off));
      end

      // Sweep every word first, as the units do after reset
      for (int a = 0; a < DEPTH; a++) begin
        @(negedge clk);
        en       = 1'b1;
        we       = 1'b1;
        addr     = ADDR_W'(a);
        wdata    = random_word();
        model[a] = wdata;
      end

      // A read's word appears exactly LATENCY clocks after it and holds
      // until the next read's word appears
      for (int cycle = 0; cycle < CYCLES + LATENCY; cycle++) begin
        @(negedge clk);
        if (read_sent[LATENCY-1]) begin
          expected = read_word[LATENCY-1];
          checking = 1'b1;
        end
        if (checking && rdata !== expected)
          fail($sformatf("1p %0dx%0d: rdata %h, expected %h", DEPTH, WIDTH, rdata, expected));
        for (int s = LATENCY - 1; s > 0; s--) begin
          read_sent[s] = read_sent[s-1];
          read_word[s] = read_word[s-1];
        end
        if (cycle % 64 == 0) window = $urandom_range(DEPTH - 1);
        en    = cycle < CYCLES && $urandom_range(99) < 80;
        we    = $urandom_range(1) == 0;
        addr  = ADDR_W'(pick_address(DEPTH, window));
        wdata = random_word();
        if (en && we) model[addr] = wdata;
        read_sent[0] = en && !we;
        read_word[0] = model[addr];
      end

      if (!checking) fail("1p no read checked");
      en = 1'b0;
      done[k] = 1'b1;
    end
  end

  // ==========================================================================
  // Two-port instances
  // ==========================================================================

  for (genvar k = 0; k < NUM_2P; k++) begin : g_2p
    localparam int WIDTH = WIDTH_2P[k];
    localparam int DEPTH = DEPTH_2P[k];
    localparam bit MACROS = MACROS_2P[k] != 0;
    localparam bit SIZED = SIZED_2P[k] != 0;
    localparam int ADDR_W = $clog2(DEPTH);
    localparam int LATENCY = SIZED ? rbd_pkg::ram_read_latency(WIDTH, DEPTH) : 1;

    logic              wr_en;
    logic [ADDR_W-1:0] wr_addr;
    logic [ WIDTH-1:0] wr_data;
    logic              rd_en;
    logic [ADDR_W-1:0] rd_addr;
    logic [ WIDTH-1:0] rd_data;
    logic [ WIDTH-1:0] model      [  DEPTH];
    logic [ WIDTH-1:0] expected;
    logic              checking;
    logic              read_sent  [LATENCY];
    logic [ WIDTH-1:0] read_word  [LATENCY];
    int                collisions;
    int                held_off;

    rbd_ram_2p #(
        .WIDTH       (WIDTH),
        .DEPTH       (DEPTH),
        .SIZE_LATENCY(SIZED),
        .USE_MACROS  (MACROS)
    ) dut (
        .clk    (clk),
        .rst_n  (rst_n),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data)
    );

    function automatic logic [WIDTH-1:0] random_word();
      logic [((WIDTH+31)/32)*32-1:0] word;
      for (int b = 0; b < WIDTH; b += 32) word[b+:32] = $urandom;
      return WIDTH'(word);
    endfunction

    initial begin
      int window;
      done[NUM_1P+k] = 1'b0;
      wr_en          = 1'b0;
      rd_en          = 1'b0;
      wr_addr        = '0;
      rd_addr        = '0;
      wr_data        = '0;
      checking       = 1'b0;
      collisions     = 0;
      window         = 0;
      held_off       = 0;
      for (int s = 0; s < LATENCY; s++) read_sent[s] = 1'b0;
      if (k == 0) begin
        rd_en   = 1'b1;
        wr_en   = 1'b1;
        rd_addr = '1;
        wr_addr = '1;
        repeat (RESET_CYCLES) begin
          @(posedge clk);
          if (!rst_n && rd_en && wr_en && 32'(rd_addr) >= DEPTH && 32'(wr_addr) >= DEPTH)
            held_off++;
        end
        if (held_off < RESET_CYCLES)
          fail($sformatf("2p %0dx%0d: %0d checks held off in reset", DEPTH, WIDTH, held_off));
      end

      for (int a = 0; a < DEPTH; a++) begin
        @(negedge clk);
        rd_en    = 1'b0;
        wr_en    = 1'b1;
        wr_addr  = ADDR_W'(a);
        wr_data  = random_word();
        model[a] = wr_data;
      end

      for (int cycle = 0; cycle < CYCLES + LATENCY; cycle++) begin
        @(negedge clk);
        if (read_sent[LATENCY-1]) begin
          expected = read_word[LATENCY-1];
          checking = 1'b1;
        end
        if (checking && rd_data !== expected)
          fail($sformatf("2p %0dx%0d: rd_data %h, expected %h", DEPTH, WIDTH, rd_data, expected));
        for (int s = LATENCY - 1; s > 0; s--) begin
          read_sent[s] = read_sent[s-1];
          read_word[s] = read_word[s-1];
        end
        if (cycle % 64 == 0) window = $urandom_range(DEPTH - 1);
        wr_en   = cycle < CYCLES && $urandom_range(99) < 70;
        rd_en   = cycle < CYCLES && $urandom_range(99) < 70;
        wr_addr = ADDR_W'(pick_address(DEPTH, window));
        rd_addr = ADDR_W'(pick_address(DEPTH, window));
        wr_data = random_word();

        // The read sees the array before this clock's write
        read_sent[0] = rd_en;
        read_word[0] = model[rd_addr];
        if (wr_en) model[wr_addr] = wr_data;
        if (wr_en && rd_en && wr_addr == rd_addr) collisions++;
      end

      wr_en = 1'b0;
      rd_en = 1'b0;
      if (!checking) fail("2p no read checked");
      if (collisions < CYCLES / 100) fail("too few same-word read and write clocks");
      $display("2p %0dx%0d, %0d-clock read: %0d same-word clocks", DEPTH, WIDTH, LATENCY,
               collisions);
      done[NUM_1P+k] = 1'b1;
    end
  end

  // ==========================================================================
  // Result and watchdog
  // ==========================================================================

  initial begin
    wait (done == '1);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "TEST FAILED: watchdog expired");
  end

endmodule
