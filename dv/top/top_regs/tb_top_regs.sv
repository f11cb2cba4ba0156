// ============================================================================
// tb_top_regs.sv : register map, access rules and meeting requests
// ============================================================================

module tb_top_regs;

  import rbd_pkg::*;
  import rbd_env_pkg::*;
  import rbd_regs_dpi_pkg::*;

  localparam int SLOT_CLOCKS       = 2_000;
  localparam int DISABLED_CARRIER  = 15;
  localparam int PROBE_CARRIER     = 5;
  localparam int MEET_OFFSETS      = 4;
  localparam logic [31:0] ALL_ONES = 32'hFFFF_FFFF;

  // Set when +TEST names this test
  bit chosen = test_chosen("top_regs");

  // Every stage must equal the fixed twin's
  initial if (chosen) env.exact_stages = STAGES_ALL;

  `include "rbd_regs_tasks.svh"

  int     samples_injected = 0;
  bit     count_irq_low = 1'b0;
  int     irq_low_clocks = 0;
  logic   active_bank = 1'b0;

  always @(negedge env.clk) if (chosen) begin
    if (count_irq_low && env.irq !== 1'b1) irq_low_clocks++;
  end

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic logic [31:0] reset_of(string name);
    return rbd_regs_reset(rbd_regs_find(name));
  endfunction

  function automatic logic [31:0] irq_bit(string name);
    return 32'(constant({"RBD_IRQ_", name}));
  endfunction

  // Entry for a carrier that stays disabled, so it ends at validation
  function automatic logic [31:0] entry_word(int plan_entry, int word, int terminal);
    case (word)
      0: return 32'(place(0, "RBD_PE0_SLOT") | place(10 + plan_entry, "RBD_PE0_OFFSET") |
                    place(DISABLED_CARRIER, "RBD_PE0_CARRIER"));
      1: return 32'(100 | (0 << 12) | (2 << 14) | (32 << 18));
      2: return 32'(terminal | (16'h1000 << 16));
      default: return 32'h0;
    endcase
  endfunction

  task automatic inject_probe();
    env.channelizer.inject(PROBE_CARRIER, 24'h010_020);
    samples_injected++;
  endtask


  // Every named register, word 3 of the status FIFO left out because its read pops
  task automatic snapshot(output logic [31:0] values[$]);
    logic [31:0] value;
    values.delete();
    for (int index = 0; index < rbd_regs_count(); index++) begin
      if (rbd_regs_name(index) == "STATUS_DATA3") value = 32'h0;
      else read_checked(16'(rbd_regs_address(index)), value, "snapshot");
      values.push_back(value);
    end
  endtask

  task automatic compare_snapshot(logic [31:0] saved[$], string what);
    logic [31:0] after[$];
    snapshot(after);
    foreach (saved[i]) begin
      if (after[i] !== saved[i])
        env.sb.error($sformatf("%s changed %s from %h to %h", what, rbd_regs_name(i), saved[i],
                               after[i]));
    end
  endtask

  // ==========================================================================
  // Header against the specified map
  // ==========================================================================

  task automatic check_header();
    for (int index = 0; index < rbd_regs_count(); index++) begin
      if (rbd_regs_address(index) != rbd_regs_spec_address(index))
        env.sb.error($sformatf("header puts %s at %h, the map at %h", rbd_regs_name(index),
                               rbd_regs_address(index), rbd_regs_spec_address(index)));
    end
    if (rbd_regs_errlog(15, 1) != 'h17C || rbd_regs_stats(15, 7) != 'h5FC ||
        rbd_regs_plan(0, 511, 3) != 'h5FFC || rbd_regs_plan(1, 511, 3) != 'h7FFC)
      env.sb.error("header window macros disagree with the map");
    if (constant("RBD_ID_VALUE") != 64'h5242_4401) env.sb.error("header ID value");
    if (constant("RBD_MEM_PLAN") != 0 || constant("RBD_MEM_RING") != 1 ||
        constant("RBD_MEM_SYMBUF") != 2 || constant("RBD_MEM_LLR") != 3 ||
        constant("RBD_MEM_DECODER") != 4 || constant("RBD_MEM_DETECT") != 5)
      env.sb.error("header memory codes disagree with the error log entry");
  endtask

  // ==========================================================================
  // Reset values
  // ==========================================================================

  task automatic check_reset_values();
    int entries[4] = '{0, 1, 255, 511};

    for (int index = 0; index < rbd_regs_count(); index++)
      expect_value(16'(rbd_regs_address(index)), rbd_regs_reset(index),
                   {"reset value of ", rbd_regs_name(index)});
    for (int slot = 0; slot < 16; slot++) begin
      expect_value(16'(rbd_regs_errlog(slot, 0)), 32'h0, "error log after reset");
      expect_value(16'(rbd_regs_errlog(slot, 1)), 32'h0, "error log after reset");
    end
    for (int carrier = 0; carrier < 16; carrier++)
      for (int outcome = 0; outcome < NUM_OUTCOMES; outcome++)
        expect_value(16'(rbd_regs_stats(carrier, outcome)), 32'h0, "statistics after reset");
    foreach (entries[i]) begin
      for (int word = 0; word < 4; word++) begin
        expect_value(16'(rbd_regs_plan(0, entries[i], word)), 32'h0, "shadow plan after the sweep");
        expect_value(16'(rbd_regs_plan(1, entries[i], word)), 32'h0, "active plan after the sweep");
      end
    end
  endtask

  // ==========================================================================
  // Access types
  // ==========================================================================

  task automatic check_read_write();
    logic [31:0] patterns[4];
    logic [31:0] mask;
    logic [31:0] value;
    string       name;

    for (int index = 0; index < rbd_regs_count(); index++) begin
      if (rbd_regs_access(index) != ACCESS_RW) continue;
      name        = rbd_regs_name(index);
      mask        = rbd_regs_mask(index);
      patterns[0] = mask;
      patterns[1] = 32'h5555_5555 & mask;
      patterns[2] = 32'hAAAA_AAAA & mask;
      patterns[3] = rbd_regs_minimum(index);
      foreach (patterns[p]) begin
        value = patterns[p];
        if (value > rbd_regs_maximum(index)) value = rbd_regs_maximum(index);
        if (value < rbd_regs_minimum(index)) value = rbd_regs_minimum(index);
        write_checked(16'(rbd_regs_address(index)), value, 1'b0, name);
        expect_value(16'(rbd_regs_address(index)), value, {name, " read back"});
      end

      // Bits outside the fields are dropped, except where the whole value has a range
      if (name == "WATCHDOG" || name == "PLAN_COUNT" || name == "STATUS_THRESH") begin
        write_checked(16'(rbd_regs_address(index)), ALL_ONES, 1'b1, {name, " above its range"});
        expect_value(16'(rbd_regs_address(index)), value, {name, " after a refusal"});
      end else begin
        write_checked(16'(rbd_regs_address(index)), ALL_ONES, 1'b0, name);
        expect_value(16'(rbd_regs_address(index)), mask, {name, " with every bit written"});
      end
      write_checked(16'(rbd_regs_address(index)), rbd_regs_reset(index), 1'b0, name);
    end
    write_name("NORM", 8);
    expect_value(address_of("NORM"), 0, "NORM written with 8");
    write_name("NORM", reset_of("NORM"));

    // Read-only registers and windows refuse writes and keep their value
    for (int index = 0; index < rbd_regs_count(); index++) begin
      if (rbd_regs_access(index) != ACCESS_RO) continue;
      name = rbd_regs_name(index);
      if (name == "STATUS_DATA3") value = 32'h0;
      else read_checked(16'(rbd_regs_address(index)), value, name);
      write_checked(16'(rbd_regs_address(index)), ALL_ONES, 1'b1, {name, " is read-only"});
      expect_value(16'(rbd_regs_address(index)), value, {name, " after a refused write"});
    end
    // Write-only registers read as zero
    for (int index = 0; index < rbd_regs_count(); index++) begin
      if (rbd_regs_access(index) != ACCESS_WO) continue;
      name = rbd_regs_name(index);
      expect_value(16'(rbd_regs_address(index)), 32'h0, {name, " reads as zero"});
      write_checked(16'(rbd_regs_address(index)), rbd_regs_mask(index), 1'b0, name);
      expect_value(16'(rbd_regs_address(index)), 32'h0, {name, " after a write"});
    end
    if (rbd_regs_find("ERRLOG_CLEAR") < 0) env.sb.error("header has no ERRLOG_CLEAR");

    write_checked(16'(rbd_regs_errlog(3, 1)), ALL_ONES, 1'b1, "error log is read-only");
    write_checked(16'(rbd_regs_stats(7, 2)), ALL_ONES, 1'b1, "statistics are read-only");
    write_checked(16'(rbd_regs_plan(1, 9, 1)), ALL_ONES, 1'b1, "active plan is read-only");
    expect_value(16'(rbd_regs_errlog(3, 1)), 32'h0, "error log after a refused write");
    expect_value(16'(rbd_regs_stats(7, 2)), 32'h0, "statistics after a refused write");
    expect_value(16'(rbd_regs_plan(1, 9, 1)), 32'h0, "active plan after a refused write");

    // Shadow plan window
    write_checked(16'(rbd_regs_plan(0, 300, 2)), 32'hDEAD_BEEF, 1'b0, "shadow plan");
    expect_value(16'(rbd_regs_plan(0, 300, 2)), 32'hDEAD_BEEF, "shadow plan read back");
    write_checked(16'(rbd_regs_plan(0, 300, 2)), 32'h0, 1'b0, "shadow plan");

    // Values out of range
    write_checked(address_of("WATCHDOG"), WATCHDOG_MAX + 1, 1'b1, "watchdog above its bound");
    write_checked(address_of("WATCHDOG"), 32'(constant("RBD_WATCHDOG_MASK")), 1'b1,
                  "watchdog above its bound");
    expect_value(address_of("WATCHDOG"), reset_of("WATCHDOG"), "watchdog after a refusal");
    write_checked(address_of("WATCHDOG"), WATCHDOG_MAX, 1'b0, "watchdog at its bound");
    write_checked(address_of("STATUS_THRESH"), constant("RBD_STATUS_THRESH_MAX") + 1, 1'b1,
                  "status threshold above the FIFO depth");
    expect_value(address_of("STATUS_THRESH"), reset_of("STATUS_THRESH"),
                 "status threshold after a refusal");
    write_checked(address_of("PLAN_COUNT"), 513, 1'b1, "plan count above 512");
    write_checked(address_of("PLAN_COUNT"), 32'(constant("RBD_PLAN_COUNT_MASK")), 1'b1,
                  "plan count above 512");
    expect_value(address_of("PLAN_COUNT"), 0, "plan count after a refusal");
  endtask

  // ==========================================================================
  // Byte strobes and protection
  // ==========================================================================

  task automatic check_strobes();
    logic [15:0] share = address_of("ITER_SHARE");
    logic [15:0] word = 16'(rbd_regs_plan(0, 40, 1));
    logic [31:0] unused;
    logic        error;

    for (int strobe = 0; strobe < 15; strobe++) begin
      access(1'b1, share, 32'h0000_1234, 4'(strobe), 3'h0, unused, error);
      if (error !== 1'b1) env.sb.error($sformatf("pstrb %h write accepted", strobe));
      access(1'b1, word, 32'h0BAD_0BAD, 4'(strobe), 3'h0, unused, error);
      if (error !== 1'b1) env.sb.error($sformatf("pstrb %h plan write accepted", strobe));
    end
    expect_value(share, reset_of("ITER_SHARE"), "ITER_SHARE after partial writes");
    expect_value(word, 32'h0, "shadow plan after partial writes");
  endtask

  task automatic check_protection();
    logic [15:0] share = address_of("ITER_SHARE");
    logic [31:0] value;
    logic        error;

    for (int prot = 0; prot < 8; prot++) begin
      access(1'b1, share, 32'(16'h0111 * (prot + 1)), 4'hF, 3'(prot), value, error);
      if (error !== 1'b0) env.sb.error($sformatf("pprot %0d write refused", prot));
      access(1'b0, share, 32'h0, 4'h0, 3'(prot), value, error);
      if (error !== 1'b0 || value !== 32'(16'h0111 * (prot + 1)))
        env.sb.error($sformatf("pprot %0d read %h, pslverr %b", prot, value, error));
      access(1'b0, address_of("ID"), 32'h0, 4'h0, 3'(prot), value, error);
      if (error !== 1'b0 || value !== reset_of("ID"))
        env.sb.error($sformatf("pprot %0d ID read %h, pslverr %b", prot, value, error));
      access(1'b0, 16'h0034, 32'h0, 4'h0, 3'(prot), value, error);
      if (error !== 1'b1) env.sb.error($sformatf("pprot %0d unmapped read accepted", prot));
    end
    write_checked(share, reset_of("ITER_SHARE"), 1'b0, "ITER_SHARE");
  endtask

  // ==========================================================================
  // Unmapped and unaligned addresses
  // ==========================================================================

  task automatic check_unmapped();
    logic [15:0] addresses[$] = '{
        16'h0034, 16'h0038, 16'h003C, 16'h004C, 16'h008C, 16'h00FC, 16'h0180, 16'h03FC,
        16'h0600, 16'h1000, 16'h3FFC, 16'h8000, 16'hC000, 16'hFFFC,
        16'h0001, 16'h0002, 16'h0003, 16'h0005, 16'h0016, 16'h0407, 16'h4001, 16'h6002};
    logic [31:0] saved[$];
    logic [31:0] value;
    logic        error;

    snapshot(saved);
    foreach (addresses[i]) begin
      access(1'b0, addresses[i], 32'h0, 4'h0, 3'h0, value, error);
      if (error !== 1'b1) env.sb.error($sformatf("read of %h accepted", addresses[i]));
      access(1'b1, addresses[i], ALL_ONES, 4'hF, 3'h0, value, error);
      if (error !== 1'b1) env.sb.error($sformatf("write to %h accepted", addresses[i]));
    end
    compare_snapshot(saved, "an unmapped write");
    expect_value(16'(rbd_regs_plan(0, 0, 0)), 32'h0, "shadow plan after an unaligned write");
  endtask

  // ==========================================================================
  // Interrupt status, enable and clear
  // ==========================================================================

  task automatic check_interrupts();
    logic [31:0] input_error = irq_bit("INPUT_ERROR");
    logic [31:0] value;

    write_name("CTRL", 32'(constant("RBD_CTRL_ENABLE") | constant("RBD_CTRL_SCRUB")));
    write_name("IRQ_ENABLE", 32'h0);

    // Status set while masked, irq stays low
    @(negedge env.clk);
    inject_probe();
    repeat (100) @(negedge env.clk);
    expect_value(address_of("IRQ_STATUS"), input_error, "input error status");
    if (env.irq !== 1'b0) env.sb.error("irq high with every enable clear");

    // Enable raises irq, other enables do not
    write_name("IRQ_ENABLE", 32'(constant("RBD_IRQ_ALL")) & ~input_error);
    repeat (4) @(negedge env.clk);
    if (env.irq !== 1'b0) env.sb.error("irq high for a bit whose enable is clear");
    write_name("IRQ_ENABLE", input_error);
    wait_irq(1'b1, "input error enabled");

    // Clear by writing one to the bit, zeros and other ones leave it
    write_name("IRQ_STATUS", 32'h0);
    write_name("IRQ_STATUS", ~32'(constant("RBD_IRQ_ALL")));
    write_name("IRQ_STATUS", 32'(constant("RBD_IRQ_ALL")) & ~input_error);
    expect_value(address_of("IRQ_STATUS"), input_error, "status after clearing other bits");
    if (env.irq !== 1'b1) env.sb.error("irq fell on a write of other bits");
    write_name("IRQ_STATUS", input_error);
    wait_irq(1'b0, "input error cleared");
    expect_value(address_of("IRQ_STATUS"), 32'h0, "status after its clear");
    read_name("SAMPLES_DROPPED", value);
    if (value != samples_injected)
      env.sb.error($sformatf("SAMPLES_DROPPED %0d after %0d samples", value, samples_injected));
  endtask

  // A clear and a new event in one clock leave the bit set. The event is
  // placed at offsets around the clear, measured by when each moves irq.
  // The event and clear paths to the status bit need not have equal delays,
  // so the test asks only that the sweep pass from cleared, through exactly
  // one offset at which irq never falls, to a fall followed by a new rise.
  // A lost event would take the sweep from cleared straight to fall and rise.
  typedef enum int {
    MEET_CLEARED,
    MEET_KEPT,
    MEET_SET_AGAIN
  } meet_e;

  task automatic check_clear_meets_event();
    logic [31:0] input_error = irq_bit("INPUT_ERROR");
    logic [31:0] value;
    logic [31:0] unused;
    logic        error;
    longint      event_delay;
    longint      clear_delay;
    longint      start;
    longint      setup;
    meet_e       results[$];
    int          kept = 0;

    write_name("IRQ_ENABLE", input_error);

    @(negedge env.clk);
    start = env.clock;
    inject_probe();
    wait_irq(1'b1, "event delay");
    event_delay = irq_seen_clock - start;
    repeat (20) @(negedge env.clk);
    access(1'b1, address_of("IRQ_STATUS"), input_error, 4'hF, 3'h0, unused, error);
    setup = apb_setup_clock;
    wait_irq(1'b0, "clear delay");
    clear_delay = irq_seen_clock - setup;
    $display("input error to irq %0d clocks, clear set-up to irq %0d clocks", event_delay,
             clear_delay);

    for (int offset = -MEET_OFFSETS; offset <= MEET_OFFSETS; offset++) begin
      longint event_clock;

      @(negedge env.clk);
      inject_probe();
      wait_irq(1'b1, "meet set-up");
      repeat (20) @(negedge env.clk);

      setup          = env.clock + event_delay + 30;
      event_clock    = setup + clear_delay + offset - event_delay;
      irq_low_clocks = 0;
      count_irq_low  = 1'b1;
      fork
        begin
          wait_clock(event_clock);
          inject_probe();
        end
        begin
          wait_clock(setup - 1);
          access(1'b1, address_of("IRQ_STATUS"), input_error, 4'hF, 3'h0, unused, error);
          if (apb_setup_clock != setup) env.sb.error("clear started off its clock");
        end
      join
      repeat (event_delay + 20) @(negedge env.clk);
      count_irq_low = 1'b0;
      read_name("IRQ_STATUS", value);

      if (!value[IRQ_INPUT_ERROR]) results.push_back(MEET_CLEARED);
      else if (irq_low_clocks == 0) results.push_back(MEET_KEPT);
      else results.push_back(MEET_SET_AGAIN);
      $display("event at offset %0d from the clear: %s, irq low %0d clocks", offset,
               results[$].name(), irq_low_clocks);
      write_name("IRQ_STATUS", input_error);
    end

    foreach (results[i]) begin
      if (results[i] == MEET_KEPT) kept++;
      if (i > 0 && results[i] < results[i-1]) env.sb.error("clear and event sweep not in order");
    end
    if (results[0] != MEET_CLEARED || results[$] != MEET_SET_AGAIN)
      env.sb.error("clear and event sweep does not span the clear");
    if (kept != 1)
      env.sb.error($sformatf("%0d offsets kept the bit through the clear, expected 1", kept));
    wait_irq(1'b0, "meets done");
    write_name("IRQ_ENABLE", 32'h0);
  endtask

  // ==========================================================================
  // Plan writes against a swap
  // ==========================================================================

  task automatic wait_before_pulse(int margin);
    longint period = SLOT_CLOCKS;
    @(negedge env.clk);
    while (pulse_clock < 0 || (pulse_clock + period - env.clock) < margin) @(negedge env.clk);
  endtask

  task automatic check_plan_swap();
    logic [31:0] swap = 32'(constant("RBD_PLAN_SWAP"));
    logic [31:0] pending = 32'(constant("RBD_PLAN_PENDING"));
    logic [31:0] bank = 32'(constant("RBD_PLAN_BANK"));
    logic [31:0] value;
    longint      pulse_before;

    // Shadow entries and count, clear of a pulse
    wait_before_pulse(600);
    for (int plan_entry = 0; plan_entry < 2; plan_entry++)
      for (int word = 0; word < 4; word++)
        write_checked(16'(rbd_regs_plan(0, plan_entry, word)),
                      entry_word(plan_entry, word, 100 + plan_entry), 1'b0, "shadow entry");
    write_name("PLAN_COUNT", 2);
    expect_value(address_of("PLAN_COUNT"), 2, "shadow count");
    add_expected(0, 300);
    add_expected(1, 101);

    // A write just ahead of the request lands, writes after it are refused
    wait_before_pulse(600);
    pulse_before = pulse_clock;
    write_checked(16'(rbd_regs_plan(0, 0, 2)), entry_word(0, 2, 300), 1'b0,
                  "shadow write before the swap");
    write_checked(address_of("PLAN_CTRL"), swap, 1'b0, "swap request");
    write_checked(16'(rbd_regs_plan(0, 0, 2)), entry_word(0, 2, 400), 1'b1,
                  "shadow write while the swap is pending");
    write_checked(16'(rbd_regs_plan(0, 1, 0)), 32'h0, 1'b1,
                  "shadow write while the swap is pending");
    write_checked(address_of("PLAN_COUNT"), 1, 1'b1, "shadow count while the swap is pending");
    read_name("PLAN_CTRL", value);
    if (pulse_clock != pulse_before) env.sb.error("superframe pulse during the pending checks");
    if ((value & (swap | pending)) != (swap | pending) || value[PLAN_BANK_BIT] != active_bank)
      env.sb.error($sformatf("PLAN_CTRL %h while the swap is pending", value));

    // Exchange at the pulse
    while (pulse_clock == pulse_before) @(negedge env.clk);
    repeat (100) @(negedge env.clk);
    active_bank = ~active_bank;
    read_name("PLAN_CTRL", value);
    if (value[2:0] != 3'b000 || value[PLAN_BANK_BIT] != active_bank)
      env.sb.error($sformatf("PLAN_CTRL %h after the swap", value));
    expect_value(address_of("PLAN_ACTIVE_COUNT"), 2, "active count after the swap");
    expect_value(address_of("PLAN_COUNT"), 0, "shadow count after the swap");
    for (int plan_entry = 0; plan_entry < 2; plan_entry++)
      for (int word = 0; word < 4; word++)
        expect_value(16'(rbd_regs_plan(1, plan_entry, word)),
                     entry_word(plan_entry, word, plan_entry == 0 && word == 2 ? 300 :
                                100 + plan_entry), "active entry after the swap");

    // Status bits and a zero request bit are accepted and do nothing
    write_checked(address_of("PLAN_CTRL"), pending | bank | 32'(constant("RBD_PLAN_FLUSHING")),
                  1'b0, "PLAN_CTRL status bits");
    write_checked(address_of("PLAN_CTRL"), 32'h0, 1'b0, "PLAN_CTRL zero");
    read_name("PLAN_CTRL", value);
    if (value[2:0] != 3'b000 || value[PLAN_BANK_BIT] != active_bank)
      env.sb.error($sformatf("PLAN_CTRL %h after writes of its status bits", value));

    // Swap done, masked then enabled, then cleared
    expect_value(address_of("IRQ_STATUS"), irq_bit("SWAP_DONE") | irq_bit("STATUS_THRESH"),
                 "status after the swap");
    if (env.irq !== 1'b0) env.sb.error("irq high with every enable clear");
    write_name("IRQ_ENABLE", irq_bit("SWAP_DONE"));
    wait_irq(1'b1, "swap done enabled");
    write_name("IRQ_STATUS", irq_bit("SWAP_DONE"));
    wait_irq(1'b0, "swap done cleared");
    write_name("IRQ_ENABLE", 32'h0);

    // The count of the active bank is frozen
    write_name("PLAN_COUNT", 5);
    expect_value(address_of("PLAN_ACTIVE_COUNT"), 2, "active count after a shadow count write");

    // Empty plan from the next pulse, so the entries are walked once
    write_name("PLAN_COUNT", 0);
    write_name("PLAN_CTRL", swap);
    if (pulse_clock != pulse_before + SLOT_CLOCKS)
      env.sb.error("second swap requested after the next pulse");
  endtask

  task automatic add_expected(int plan_entry, int terminal);
    expect_t entry;
    entry.entry          = plan_entry;
    entry.terminal       = terminal;
    entry.carrier        = DISABLED_CARRIER;
    entry.slot           = 0;
    entry.slot_index     = 0;
    entry.present        = 1'b0;
    entry.payload_bytes  = 32;
    entry.burst_length   = 0;
    entry.end_sample     = 0;
    entry.nominal_sample = 0;
    entry.data_symbols   = 100;
    entry.modulation     = 0;
    entry.rate_index     = 2;
    entry.end_clock      = -1;
    env.sb.expected.push_back(entry);
  endtask

  // With no swap pending, a pulse only restarts the walk, so shadow writes
  // around it are accepted
  task automatic check_shadow_write_at_pulse();
    logic [31:0] unused;
    logic [31:0] value;
    logic        error;
    longint      latency;
    longint      pulse;
    longint      setup;
    logic [15:0] address = 16'(rbd_regs_plan(0, 200, 1));

    read_checked(address, value, "shadow plan");
    latency = apb_done_clock - apb_setup_clock;
    for (int offset = -2; offset <= 3; offset++) begin
      wait_before_pulse(200);
      pulse = pulse_clock + SLOT_CLOCKS;
      setup = pulse + 1 - latency + offset;
      wait_clock(setup - 1);
      access(1'b1, address, 32'h0100 + 32'(offset + 2), 4'hF, 3'h0, unused, error);
      if (error !== 1'b0)
        env.sb.error($sformatf("shadow write done %0d clocks from a pulse with no swap refused",
                               apb_done_clock - pulse - 1));
      expect_value(address, error ? value : 32'h0100 + 32'(offset + 2), "shadow write at a pulse");
      read_checked(address, value, "shadow plan");
    end
    write_checked(address, 32'h0, 1'b0, "shadow plan");
  endtask

  // Shadow writes back to back from the start of the time base, so that the
  // first ones meet the first pulse
  task automatic check_first_pulse_writes();
    for (int word = 0; word < 8; word++)
      write_checked(16'(rbd_regs_plan(0, 201 + word / 4, word % 4)), 32'h0200 + 32'(word), 1'b0,
                    $sformatf("shadow write %0d after the time base starts", word));
    for (int word = 0; word < 8; word++) begin
      expect_value(16'(rbd_regs_plan(0, 201 + word / 4, word % 4)), 32'h0200 + 32'(word),
                   "shadow write at the first pulse");
      write_checked(16'(rbd_regs_plan(0, 201 + word / 4, word % 4)), 32'h0, 1'b0, "shadow plan");
    end
  endtask

  // A request set in the clock of the pulse takes effect at that pulse.
  // Requests land at offsets around the pulse, with empty banks.
  task automatic check_swap_meets_pulse();
    logic [31:0] swap = 32'(constant("RBD_PLAN_SWAP"));
    logic [31:0] value;
    logic [31:0] unused;
    logic        error;
    longint      latency;
    longint      pulse;
    longint      setup;

    // The empty bank requested at the end of the swap test
    pulse = pulse_clock;
    while (pulse_clock == pulse) @(negedge env.clk);
    repeat (100) @(negedge env.clk);
    active_bank = ~active_bank;
    expect_value(address_of("PLAN_ACTIVE_COUNT"), 0, "active count of the empty bank");
    write_name("PLAN_COUNT", 0);

    read_name("PLAN_CTRL", value);
    latency = apb_done_clock - apb_setup_clock;

    for (int offset = -2; offset <= 2; offset++) begin
      wait_before_pulse(200);
      pulse = pulse_clock + SLOT_CLOCKS;
      setup = pulse + 1 - latency + offset;
      wait_clock(setup - 1);
      access(1'b1, address_of("PLAN_CTRL"), swap, 4'hF, 3'h0, unused, error);
      if (error !== 1'b0 || apb_done_clock != pulse + 1 + offset)
        env.sb.error($sformatf("swap request done at %0d for a pulse sampled at %0d",
                               apb_done_clock, pulse + 1));
      wait_clock(pulse + 100);
      read_name("PLAN_CTRL", value);
      $display("clock %0d: swap request %0d clocks from the pulse at %0d, PLAN_CTRL %h",
               env.clock, offset, pulse + 1, value);
      if (offset <= 0 && (value[PLAN_BANK_BIT] == active_bank || value[PLAN_PENDING_BIT]))
        env.sb.error($sformatf("request %0d clocks before the pulse not taken at it: PLAN_CTRL %h",
                               -offset, value));
      if (offset > 0 && (value[PLAN_BANK_BIT] != active_bank || !value[PLAN_PENDING_BIT]))
        env.sb.error($sformatf("request %0d clocks after the pulse: PLAN_CTRL %h", offset, value));

      // Follow the bank the design reports, so one miss does not spoil the rest
      while (value[PLAN_PENDING_BIT] || value[PLAN_FLUSHING_BIT]) begin
        repeat (200) @(negedge env.clk);
        read_name("PLAN_CTRL", value);
      end
      active_bank = value[PLAN_BANK_BIT];
    end
    write_name("IRQ_STATUS", 32'(constant("RBD_IRQ_ALL")));
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================

  initial if (chosen) begin
    env.watchdog_clocks = 400_000;

    env.reset_for(10);
    env.wait_sweep();

    check_header();
    check_reset_values();
    check_read_write();
    check_strobes();
    check_protection();
    check_unmapped();
    check_interrupts();
    check_clear_meets_event();

    // Time base with one slot a superframe and no samples
    env.slot_clocks      = SLOT_CLOCKS;
    env.superframe_slots = 1;
    env.time_run <= 1'b1;
    check_first_pulse_writes();
    check_shadow_write_at_pulse();
    check_plan_swap();
    check_swap_meets_pulse();

    // Outcomes of the swap test's entries
    repeat (2_000) @(negedge env.clk);
    env.drain_status_fifo();
    foreach (env.sb.expected[i]) env.sb.expect_outcome(i, OUT_MEM_ERROR, int'(RSN_PLAN_CARRIER));
    env.sb.check_complete(1'b1);

    if (apb_fewest_clocks < 3)
      env.sb.error($sformatf("an access completed in %0d clocks", apb_fewest_clocks));
    if (rbd_regs_misses() != 0) env.sb.error("header constants missing from the DPI table");
    $display("%0d APB accesses, the shortest %0d clocks", apb_accesses, apb_fewest_clocks);
    $display("largest outcome latency: no bursts in this test");
    env.finish();
    $finish;
  end

endmodule
