// ============================================================================
// rbd_regs_tasks.svh : APB and interrupt helpers for register tests
// ============================================================================

  // ==========================================================================
  // APB master
  // ==========================================================================

  // Clock numbers are env.clock as read at a falling edge, which is the
  // number of the rising edge just before it.
  longint apb_setup_clock;
  longint apb_done_clock;
  longint apb_fewest_clocks = 1_000_000;
  int     apb_accesses = 0;

  task automatic access(input logic write, input logic [15:0] address, input logic [31:0] data,
                        input logic [3:0] strobe, input logic [2:0] prot,
                        output logic [31:0] rdata, output logic error);
    int waited = 0;

    // Setup phase
    @(negedge env.clk);
    apb_setup_clock = env.clock;
    env.apb.paddr   = address;
    env.apb.pwrite  = write;
    env.apb.pwdata  = data;
    env.apb.pstrb   = write ? strobe : 4'h0;
    env.apb.pprot   = prot;
    env.apb.psel    = 1'b1;
    env.apb.penable = 1'b0;

    // Access phase
    @(negedge env.clk);
    env.apb.penable = 1'b1;
    do begin
      @(posedge env.clk);
      waited++;
      if (waited > 50_000) $fatal(1, "APB access to %h never completed", address);
    end while (!env.apb.pready);
    rdata = env.apb.prdata;
    error = env.apb.pslverr;

    @(negedge env.clk);
    apb_done_clock  = env.clock;
    env.apb.psel    = 1'b0;
    env.apb.penable = 1'b0;
    env.apb.pprot   = 3'h0;
    apb_accesses++;
    if (apb_done_clock - apb_setup_clock < apb_fewest_clocks)
      apb_fewest_clocks = apb_done_clock - apb_setup_clock;
  endtask

  task automatic write_checked(logic [15:0] address, logic [31:0] data, bit refused,
                               string what);
    logic [31:0] unused;
    logic        error;
    access(1'b1, address, data, 4'hF, 3'h0, unused, error);
    if (error !== refused)
      env.sb.error($sformatf("%s: write %h to %h gave pslverr %b", what, data, address, error));
  endtask

  task automatic read_checked(logic [15:0] address, output logic [31:0] data, input string what);
    logic error;
    access(1'b0, address, 32'h0, 4'h0, 3'h0, data, error);
    if (error !== 1'b0) env.sb.error($sformatf("%s: read of %h gave pslverr", what, address));
  endtask

  task automatic expect_value(logic [15:0] address, logic [31:0] expected, string what);
    logic [31:0] value;
    read_checked(address, value, what);
    if (value !== expected)
      env.sb.error($sformatf("%s: %h reads %h, expected %h", what, address, value, expected));
  endtask

  task automatic write_name(string name, logic [31:0] data);
    write_checked(address_of(name), data, 1'b0, name);
  endtask

  task automatic read_name(string name, output logic [31:0] data);
    read_checked(address_of(name), data, name);
  endtask

  // ==========================================================================
  // Status FIFO
  // ==========================================================================

  // Pops one report, word 3 last because its read removes the entry
  task automatic pop_report(output logic [127:0] report);
    for (int word = 0; word < 4; word++) begin
      read_checked(address_of($sformatf("STATUS_DATA%0d", word)), report[32*word+:32],
                   "status report");
    end
  endtask

  // ==========================================================================
  // Clocks and interrupt edges
  // ==========================================================================

  longint pulse_clock = -1;
  longint irq_seen_clock = -1;

  always @(negedge env.clk) if (chosen) begin
    if (env.sf_pulse === 1'b1) pulse_clock = env.clock;
  end

  task automatic wait_irq(logic level, string what, int timeout = 400);
    int waited = 0;
    while (env.irq !== level) begin
      @(negedge env.clk);
      if (++waited > timeout) begin
        env.sb.error($sformatf("%s: irq never went %b", what, level));
        return;
      end
    end
    irq_seen_clock = env.clock;
  endtask

  task automatic wait_clock(longint target);
    while (env.clock < target) @(negedge env.clk);
  endtask

  // ==========================================================================
  // Outcome latency
  // ==========================================================================

  // Clock of each status beat taken from the stream, by terminal
  longint status_clock[int];

  always @(posedge env.clk) if (chosen) begin
    if (env.rst_n === 1'b1 && env.m_axis_tvalid === 1'b1 && env.m_axis_tready === 1'b1 &&
        env.m_axis_tuser === 1'b1)
      status_clock[field(env.m_axis_tdata, "RBD_SW_TERMINAL")] = env.clock;
  end

  // The scoreboard flags each outcome past the bound, this gives the largest
  task automatic report_latency();
    longint largest = -1;
    longint latency;
    foreach (env.sb.expected[i]) begin
      if (env.sb.expected[i].end_clock < 0) continue;
      if (!status_clock.exists(env.sb.expected[i].terminal)) continue;
      latency = status_clock[env.sb.expected[i].terminal] - env.sb.expected[i].end_clock;
      if (latency > largest) largest = latency;
    end
    $display("largest outcome latency %0d clocks after the burst end, bound %0d", largest,
             OUTCOME_BOUND_CLOCKS);
  endtask
