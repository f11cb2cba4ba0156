// ============================================================================
// tb_arbiter.sv : round-robin arbiter order and fairness
// ============================================================================

`timescale 1ns / 1ps

module tb_arbiter;

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam int NUM_SIZES = 5;
  localparam int SIZES[NUM_SIZES] = '{1, 2, 3, 5, 8};
  localparam int CYCLES = 20_000;
  localparam int RESET_CYCLE = 11_000;
  localparam int RESET_LENGTH = 2;
  localparam int WATCHDOG_CYCLES = CYCLES + 1_000;

  logic                 clk = 1'b0;
  logic [NUM_SIZES-1:0] done;
  int                   errors = 0;

  always #5 clk = ~clk;

  // ==========================================================================
  // One arbiter and model per size
  // ==========================================================================

  for (genvar n = 0; n < NUM_SIZES; n++) begin : g_size
    localparam int N = SIZES[n];
    localparam int INDEX_W = (N > 1) ? $clog2(N) : 1;

    logic               rst_n;
    logic [      N-1:0] request;
    logic               advance;
    logic [      N-1:0] grant;
    logic [INDEX_W-1:0] grant_index;

    int                 next_in_turn;
    int                 granted      [N];
    int                 waited       [N];
    int                 longest_wait;

    rbd_rr_arbiter #(
        .N(N)
    ) dut (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (request),
        .advance    (advance),
        .grant      (grant),
        .grant_index(grant_index)
    );

    task automatic fail(string what);
      errors++;
      if (errors < 20) $display("ERROR N %0d at %0t: %s", N, $time, what);
    endtask

    // Expected winner: first requester at or after the index in turn
    function automatic int expected_winner();
      for (int i = 0; i < N; i++) begin
        if (request[(next_in_turn+i)%N]) return (next_in_turn + i) % N;
      end
      return -1;
    endfunction

    initial begin
      int winner;
      int served;
      served       = -1;
      done[n]      = 1'b0;
      rst_n        = 1'b0;
      request      = '0;
      advance      = 1'b0;
      next_in_turn = 0;
      longest_wait = 0;
      foreach (granted[i]) granted[i] = 0;
      foreach (waited[i]) waited[i] = 0;
      repeat (3) @(negedge clk);

      for (int cycle = 0; cycle < CYCLES; cycle++) begin
        @(negedge clk);

        // Reset under traffic, then an arbitration in the first clock
        if (cycle == 0 || cycle == RESET_CYCLE + RESET_LENGTH) begin
          rst_n        = 1'b1;
          next_in_turn = 0;
        end else if (cycle == RESET_CYCLE) begin
          rst_n = 1'b0;
        end

        // Requests stay up until granted, as a real requester would hold them
        if (served >= 0) request[served] = 1'b0;
        served = -1;
        for (int i = 0; i < N; i++) begin
          if (!request[i] || cycle >= CYCLES - 1000) request[i] = $urandom_range(99) < 60;
          if (cycle >= CYCLES - 1000) request[i] = 1'b1;
        end
        advance = $urandom_range(99) < 70;
        #1;

        if (!rst_n) begin
          foreach (waited[i]) waited[i] = 0;
          continue;
        end

        // Grant against the model
        winner = expected_winner();
        if (winner < 0) begin
          if (grant != '0) fail("grant without request");
        end else begin
          if (grant != N'(1) << winner) fail($sformatf("grant %b, expected %0d", grant, winner));
          if (int'(grant_index) != winner) fail("grant_index");
        end

        // Waiting time in grants, counted while a request is pending
        if (advance && winner >= 0) begin
          for (int i = 0; i < N; i++) begin
            if (i == winner) begin
              granted[i]++;
              waited[i] = 0;
            end else if (request[i]) begin
              waited[i]++;
              if (waited[i] > longest_wait) longest_wait = waited[i];
            end
          end
          served       = winner;
          next_in_turn = (winner + 1) % N;
        end
      end

      // Fairness: no requester waits more than N - 1 grants of others
      if (longest_wait > N - 1) fail($sformatf("longest wait %0d grants", longest_wait));
      for (int i = 0; i < N; i++) begin
        if (granted[i] < CYCLES / (4 * N)) fail($sformatf("requester %0d starved", i));
      end
      $display("N %0d: longest wait %0d grants", N, longest_wait);
      done[n] = 1'b1;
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
