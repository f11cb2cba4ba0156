// ============================================================================
// tb_state_ram.sv : state RAM forwarding, SECDED and latency
// ============================================================================

`timescale 1ns / 1ps

module tb_state_ram;

  // ==========================================================================
  // Configurations
  // ==========================================================================

  // A narrow word stays in flops with one clock of array latency, a wide one
  // is above the flop limit and takes two
  localparam int NUM_CONFIGS = 2;
  localparam int WIDTH_OF[NUM_CONFIGS] = '{40, 150};
  localparam int LATENCY_OF[NUM_CONFIGS] = '{2, 3};
  localparam int STORED_OF[NUM_CONFIGS] = '{47, 172};
  localparam int DEPTH = 64;
  localparam int ADDR_W = $clog2(DEPTH);

  localparam int CYCLES = 40_000;
  localparam int WATCHDOG_CYCLES = CYCLES + 10_000;
  localparam int RESET_CYCLES = 6;

  logic                   clk = 1'b0;
  logic                   rst_n = 1'b0;
  logic [NUM_CONFIGS-1:0] done;
  int                     errors = 0;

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

  // ==========================================================================
  // One instance per configuration
  // ==========================================================================

  for (genvar k = 0; k < NUM_CONFIGS; k++) begin : g_config
    localparam int WIDTH = WIDTH_OF[k];
    localparam int LATENCY = LATENCY_OF[k];
    localparam int STORED_W = STORED_OF[k];
    localparam int FIRST_CODE_W = 47;

    typedef struct {
      int               addr;
      int               injected;
      logic [WIDTH-1:0] corrupt_free;
    } read_t;

    logic              rd_en;
    logic [ADDR_W-1:0] rd_addr;
    logic              rd_valid;
    logic [ADDR_W-1:0] rd_valid_addr;
    logic [ WIDTH-1:0] rd_data;
    logic              rd_corrected;
    logic              rd_uncorrectable;
    logic [       7:0] rd_syndrome;
    logic              wr_en;
    logic [ADDR_W-1:0] wr_addr;
    logic [ WIDTH-1:0] wr_data;

    rbd_state_ram #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) dut (
        .clk             (clk),
        .rst_n           (rst_n),
        .rd_en           (rd_en),
        .rd_addr         (rd_addr),
        .rd_valid        (rd_valid),
        .rd_valid_addr   (rd_valid_addr),
        .rd_data         (rd_data),
        .rd_corrected    (rd_corrected),
        .rd_uncorrectable(rd_uncorrectable),
        .rd_syndrome     (rd_syndrome),
        .wr_en           (wr_en),
        .wr_addr         (wr_addr),
        .wr_data         (wr_data)
    );

    logic [WIDTH-1:0] model    [DEPTH];
    int               injected [DEPTH];
    read_t            in_flight[$];
    int               issued_at[$];
    int               returned;
    int               forwarded;
    int               corrected;
    int               uncorrectable;

    function automatic logic [WIDTH-1:0] random_word();
      logic [((WIDTH+31)/32)*32-1:0] word;
      for (int b = 0; b < WIDTH; b += 32) word[b+:32] = $urandom;
      return WIDTH'(word);
    endfunction

    // Reads and writes cluster on a few contexts, as in a unit that serves
    // one to three contexts in turn
    function automatic int pick_address(int base);
      if ($urandom_range(3) != 0) return (base + $urandom_range(2)) % DEPTH;
      return $urandom_range(DEPTH - 1);
    endfunction

    initial begin
      int cycle = 0;
      int base = 0;
      done[k]       = 1'b0;
      rd_en         = 1'b0;
      rd_addr       = '0;
      wr_en         = 1'b0;
      wr_addr       = '0;
      wr_data       = '0;
      returned      = 0;
      forwarded     = 0;
      corrected     = 0;
      uncorrectable = 0;
      for (int a = 0; a < DEPTH; a++) injected[a] = 0;
      wait (rst_n);

      // Every word written whole first, as at allocation
      for (int a = 0; a < DEPTH; a++) begin
        @(negedge clk);
        model[a] = random_word();
        wr_en    = 1'b1;
        wr_addr  = ADDR_W'(a);
        wr_data  = model[a];
      end
      @(negedge clk);
      wr_en = 1'b0;

      while (cycle < CYCLES || in_flight.size() != 0) begin
        @(negedge clk);
        cycle++;

        // Response of this clock
        if (rd_valid) begin
          read_t r;
          if (in_flight.size() == 0) begin
            fail($sformatf("w%0d: response without a read", WIDTH));
          end else begin
            r = in_flight.pop_front();
            if (cycle - issued_at.pop_front() != LATENCY)
              fail($sformatf("w%0d: latency differs from %0d", WIDTH, LATENCY));
            if (int'(rd_valid_addr) != r.addr)
              fail($sformatf("w%0d: address %0d, expected %0d", WIDTH, rd_valid_addr, r.addr));
            if (r.injected < 2 && rd_data !== model[r.addr])
              fail($sformatf("w%0d: context %0d data differs", WIDTH, r.addr));
            if (rd_corrected != (r.injected == 1))
              fail($sformatf("w%0d: context %0d corrected %0b, injected %0d", WIDTH, r.addr,
                             rd_corrected, r.injected));
            if (rd_uncorrectable != (r.injected == 2))
              fail($sformatf("w%0d: context %0d uncorrectable %0b, injected %0d", WIDTH, r.addr,
                             rd_uncorrectable, r.injected));
            if ((r.injected != 0) != (rd_syndrome != 0))
              fail($sformatf("w%0d: syndrome %0h with %0d flips", WIDTH, rd_syndrome, r.injected));
            returned++;
            if (rd_corrected) corrected++;
            if (rd_uncorrectable) uncorrectable++;
          end
        end

        // Stimulus of this clock
        rd_en = 1'b0;
        wr_en = 1'b0;
        if (cycle % 500 == 0) base = $urandom_range(DEPTH - 1);
        if (cycle < CYCLES) begin
          if (cycle % 31 == 0 && in_flight.size() == 0) begin
            // One bit anywhere, or two adjacent bits of the first segment's
            // code, in a word that no read has in flight
            automatic int addr = $urandom_range(DEPTH - 1);
            automatic int bits = 1 + $urandom_range(1);
            automatic int first = (bits == 1) ? $urandom_range(STORED_W - 1) : $urandom_range(FIRST_CODE_W - 2);
            if (injected[addr] == 0) begin
              dut.u_ram.g_flops.memory[addr][first] ^= 1'b1;
              if (bits > 1) dut.u_ram.g_flops.memory[addr][first+1] ^= 1'b1;
              injected[addr] = bits;
            end
          end
          if ($urandom_range(3) != 0) begin
            read_t r;
            r.addr     = pick_address(base);
            r.injected = injected[r.addr];
            rd_en      = 1'b1;
            rd_addr    = ADDR_W'(r.addr);
            in_flight.push_back(r);
            issued_at.push_back(cycle);
          end
          if ($urandom_range(2) != 0) begin
            automatic int addr = pick_address(base);
            wr_en   = 1'b1;
            wr_addr = ADDR_W'(addr);
            wr_data = random_word();
            model[addr]    = wr_data;
            injected[addr] = 0;

            // A write after a read was issued reaches that read, error or not
            foreach (in_flight[i]) begin
              if (in_flight[i].addr == addr) begin
                forwarded++;
                in_flight[i].injected = 0;
              end
            end
          end
        end
      end

      $display("w%0d: %0d reads, %0d forwarded, %0d corrected, %0d uncorrectable", WIDTH, returned,
               forwarded, corrected, uncorrectable);
      if (forwarded < 1000 || corrected < 20 || uncorrectable < 20)
        fail($sformatf("w%0d: too few forwarded or injected reads", WIDTH));
      done[k] = 1'b1;
    end
  end

  // ==========================================================================
  // End and watchdog
  // ==========================================================================

  initial begin
    wait (&done);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: the test did not finish");
  end

endmodule
