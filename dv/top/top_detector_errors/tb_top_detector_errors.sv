// ============================================================================
// tb_top_detector_errors.sv : descriptor and window store errors in the detector
// ============================================================================

module tb_top_detector_errors;

  import rbd_pkg::*;
  import rbd_env_pkg::*;

  localparam int SLOTS = 6;
  localparam int SLOT_CLOCKS = 22_400;
  localparam int TAIL_CLOCKS = 30_000;
  localparam int READY_PERCENT = 70;
  localparam logic [15:0] CARRIERS = 16'h000F;

  // Terminals of the case file. Slot 1 takes both descriptor faults while
  // the other two carriers decode, slots 2 and 3 one window store fault
  // each, and slot 4 shows every carrier decoding again.
  localparam int DESC_DOUBLE_TERMINAL = 1;
  localparam int DESC_SINGLE_TERMINAL = 2;
  localparam int STORE_SINGLE_TERMINAL = 5;
  localparam int STORE_DOUBLE_TERMINAL = 9;

  // Descriptor words hold three SECDED segments of 98 bits, each with its
  // data in the low 90 bits, at the carrier's address. The log address of
  // a segment is 0x80 + 4 * carrier + segment, and window store words log
  // below 0x80.
  localparam int SEGMENT_BITS = 98;
  localparam int DESC_DOUBLE_SEGMENT = 1;
  localparam int DESC_SINGLE_SEGMENT = 0;
  localparam int DESC_LOG_BASE = 'h80;

  // Window store writes are hit from 8 symbols before the target's nominal
  // start to 150 symbols after it, while no other burst is in its window.
  // Single-bit errors go into two words of the preamble, past the early
  // margin that the estimator may not read back.
  localparam int STORE_FIRST_SYMBOL = -8;
  localparam int STORE_LAST_SYMBOL = 150;
  localparam int STORE_SINGLE_FIRST = 10;
  localparam int STORE_SINGLE_WORDS = 2;

  // Each phase's log is read this far into its slot, then cleared
  localparam int LOG_READ_CLOCKS = 12_000;

  // Set when +TEST names this test
  bit chosen = test_chosen("top_detector_errors");

  // Every stage must equal the fixed twin's
  initial if (chosen) env.exact_stages = STAGES_ALL;

  `include "rbd_recovery_tasks.svh"

  // ==========================================================================
  // Descriptor faults
  // ==========================================================================

  // Every write of the target carrier's descriptor is hit until the first
  // read after a hit, so that the word read for the target's window is bad.
  // Reads of a bad word in either store are counted until it is written
  // again, since each must be held in the log or counted in MEM_LOST.
  int bad_reads = 0;
  bit desc_bad[int];
  bit store_bad[int];

  bit desc_armed[2] = '{1'b0, 1'b0};
  bit desc_hit[2] = '{1'b0, 1'b0};
  int desc_carrier[2];
  int desc_writes_hit[2] = '{0, 0};
  int desc_reads[2] = '{0, 0};
  int desc_written[$];

  always @(posedge env.clk) if (chosen) begin
    int address;
    if (env.rst_n && env.dut.u_preamble_detector.u_desc_table.rd_en) begin
      address = int'(env.dut.u_preamble_detector.u_desc_table.rd_addr);
      if (desc_bad.exists(address)) bad_reads++;
      for (int fault = 0; fault < 2; fault++) begin
        if (desc_armed[fault] && desc_hit[fault] && address == desc_carrier[fault]) begin
          desc_reads[fault]++;
          desc_armed[fault] = 1'b0;
        end
      end
    end
    if (env.rst_n && env.dut.u_preamble_detector.u_desc_table.wr_en) begin
      address = int'(env.dut.u_preamble_detector.u_desc_table.wr_addr);
      desc_bad.delete(address);
      desc_written.push_back(address);
    end
  end

  always @(negedge env.clk) if (chosen) begin
    int address;
    while (desc_written.size() != 0) begin
      address = desc_written.pop_front();
      if (desc_armed[0] && address == desc_carrier[0]) begin
        env.dut.u_preamble_detector.u_desc_table.g_flops.memory[address][
            SEGMENT_BITS*DESC_DOUBLE_SEGMENT+:2] ^= 2'b11;
        desc_hit[0]       = 1'b1;
        desc_bad[address] = 1'b1;
        desc_writes_hit[0]++;
      end
      if (desc_armed[1] && address == desc_carrier[1]) begin
        env.dut.u_preamble_detector.u_desc_table.g_flops.memory[address][
            SEGMENT_BITS*DESC_SINGLE_SEGMENT+3] ^= 1'b1;
        desc_hit[1]       = 1'b1;
        desc_bad[address] = 1'b1;
        desc_writes_hit[1]++;
      end
    end
  end

  // ==========================================================================
  // Window store faults
  // ==========================================================================

  bit store_window = 1'b0;
  bit store_double = 1'b0;
  int store_writes = 0;
  int store_flips = 0;
  int store_written[$];

  always @(posedge env.clk) if (chosen) begin
    int address;
    if (env.rst_n && env.dut.u_preamble_detector.u_store.rd_en &&
        store_bad.exists(int'(env.dut.u_preamble_detector.u_store.rd_addr)))
      bad_reads++;
    if (env.rst_n && env.dut.u_preamble_detector.u_store.wr_en) begin
      address = int'(env.dut.u_preamble_detector.u_store.wr_addr);
      store_bad.delete(address);
      if (store_window) store_written.push_back(address);
    end
  end

  always @(negedge env.clk) if (chosen) begin
    int address;
    while (store_written.size() != 0) begin
      address = store_written.pop_front();
      if (store_double) begin
        env.dut.u_preamble_detector.u_store.g_flops.memory[address][1:0] ^= 2'b11;
        store_bad[address] = 1'b1;
        store_flips++;
      end else if (store_writes >= STORE_SINGLE_FIRST && store_flips < STORE_SINGLE_WORDS) begin
        env.dut.u_preamble_detector.u_store.g_flops.memory[address][store_flips+2] ^= 1'b1;
        store_bad[address] = 1'b1;
        store_flips++;
      end
      store_writes++;
    end
  end

  task automatic open_store_window(int terminal, bit double_error);
    int     index = index_of(terminal);
    int     carrier = env.sb.expected[index].carrier;
    longint nominal = longint'(env.sb.expected[index].nominal_sample);
    longint first = env.run_start + env.channelizer.sample_clock(carrier, nominal + 2 * STORE_FIRST_SYMBOL);
    longint last = env.run_start + env.channelizer.sample_clock(carrier, nominal + 2 * STORE_LAST_SYMBOL);
    store_writes = 0;
    store_flips  = 0;
    store_double = double_error;
    while (env.clock < first) @(posedge env.clk);
    store_window = 1'b1;
    while (env.clock < last) @(posedge env.clk);
    store_window = 1'b0;
    $display("terminal %0d: %0s errors in %0d of %0d window store words written", terminal,
             double_error ? "double-bit" : "single-bit", store_flips, store_writes);
    if (store_flips == 0) env.sb.error($sformatf("terminal %0d: no window store write to hit", terminal));
  endtask

  // ==========================================================================
  // Log of one phase
  // ==========================================================================

  logic [31:0] corrected_before;
  logic [31:0] uncorrected_before;

  // Reads the log of the slot, checks that every entry is the detector's and
  // that every read of a bad word is held or counted lost, and clears the
  // log for the next phase
  task automatic read_phase(int slot, output int corrected, output int uncorrected);
    logic [31:0] value;
    logic [31:0] lost;
    wait_slot(slot);
    repeat (LOG_READ_CLOCKS) @(posedge env.clk);
    $display("slot %0d:", slot);
    read_error_log();
    foreach (error_log[n]) begin
      if (error_log[n].memory != int'(MEM_DETECT))
        env.sb.error($sformatf("slot %0d: log entry %0d from memory %0d", slot, n, error_log[n].memory));
    end
    env.read_register(REG_CORRECTED, value);
    corrected        = int'(value - corrected_before);
    corrected_before = value;
    env.read_register(REG_UNCORRECTED, value);
    uncorrected        = int'(value - uncorrected_before);
    uncorrected_before = value;
    env.read_register(REG_MEM_LOST, lost);
    $display("slot %0d: CORRECTED up by %0d, UNCORRECTED up by %0d, MEM_LOST %0d, %0d reads of bad words",
             slot, corrected, uncorrected, lost, bad_reads);
    if (error_log.size() + int'(lost) != bad_reads)
      env.sb.error($sformatf("slot %0d: %0d bad reads, but %0d held and %0d counted lost", slot,
                             bad_reads, error_log.size(), lost));
    if (corrected + uncorrected != error_log.size() + log_missed)
      env.sb.error($sformatf("slot %0d: CORRECTED and UNCORRECTED up by %0d, log took %0d", slot,
                             corrected + uncorrected, error_log.size() + log_missed));
    env.write_register(REG_ERRLOG_CLEAR, 32'h1 << ERRLOG_CLEAR_BIT);
    bad_reads = 0;
  endtask

  // Held entries of the detector of one kind, in the descriptor or window
  // store range, naming the terminal's context instance
  function automatic int detector_entries(int terminal, bit uncorrectable, int address);
    int       index = index_of(terminal);
    int       count = 0;
    rbd_tag_t tag;
    if (!start_tag.exists(index)) begin
      env.sb.entry_error(index, "no context started");
      return 0;
    end
    tag = start_tag[index];
    foreach (error_log[n]) begin
      if (error_log[n].memory == int'(MEM_DETECT) && error_log[n].uncorrectable == uncorrectable &&
          (address >= 0 ? error_log[n].address == address : error_log[n].address < DESC_LOG_BASE) &&
          error_log[n].context_number == int'(tag.ctx) && error_log[n].generation == int'(tag.gen))
        count++;
    end
    return count;
  endfunction

  // ==========================================================================
  // Test
  // ==========================================================================

  initial if (chosen) begin
    string case_dir;
    int    corrected;
    int    uncorrected;

    bring_up(case_dir, CARRIERS, READY_PERCENT, SLOTS * SLOT_CLOCKS + 4 * TAIL_CLOCKS);
    env.read_register(REG_CORRECTED, corrected_before);
    env.read_register(REG_UNCORRECTED, uncorrected_before);
    start_case(case_dir);

    // Slot 1, double-bit descriptor error on one carrier and single-bit on
    // another
    desc_carrier[0] = env.sb.expected[index_of(DESC_DOUBLE_TERMINAL)].carrier;
    desc_carrier[1] = env.sb.expected[index_of(DESC_SINGLE_TERMINAL)].carrier;
    desc_armed = '{1'b1, 1'b1};
    read_phase(1, corrected, uncorrected);
    desc_armed = '{1'b0, 1'b0};
    $display("descriptor faults: double %0d writes hit and %0d read, single %0d writes hit and %0d read",
             desc_writes_hit[0], desc_reads[0], desc_writes_hit[1], desc_reads[1]);
    if (desc_reads[0] == 0 || desc_reads[1] == 0) env.sb.error("a descriptor fault was never read");
    if (detector_entries(DESC_DOUBLE_TERMINAL, 1'b1,
                         DESC_LOG_BASE + 4 * desc_carrier[0] + DESC_DOUBLE_SEGMENT) == 0)
      env.sb.error("no uncorrectable descriptor error of the target in the log");
    if (detector_entries(DESC_SINGLE_TERMINAL, 1'b0,
                         DESC_LOG_BASE + 4 * desc_carrier[1] + DESC_SINGLE_SEGMENT) == 0)
      env.sb.error("no corrected descriptor error of the target in the log");
    if (corrected == 0) env.sb.error("the corrected descriptor error was not counted");
    if (uncorrected == 0) env.sb.error("the uncorrectable descriptor error was not counted");

    // Slot 2, single-bit window store errors
    fork
      open_store_window(STORE_SINGLE_TERMINAL, 1'b0);
    join_none
    read_phase(2, corrected, uncorrected);
    if (detector_entries(STORE_SINGLE_TERMINAL, 1'b0, -1) == 0)
      env.sb.error("no corrected window store error of the target in the log");
    if (corrected == 0) env.sb.error("the corrected window store errors were not counted");
    if (uncorrected != 0) env.sb.error("uncorrectable errors counted for single-bit faults");

    // Slot 3, double-bit window store errors
    fork
      open_store_window(STORE_DOUBLE_TERMINAL, 1'b1);
    join_none
    read_phase(3, corrected, uncorrected);
    if (detector_entries(STORE_DOUBLE_TERMINAL, 1'b1, -1) == 0)
      env.sb.error("no uncorrectable window store error of the target in the log");
    if (uncorrected == 0) env.sb.error("the uncorrectable window store errors were not counted");

    collect_outcomes(SLOTS * SLOT_CLOCKS + TAIL_CLOCKS);

    // Only the bursts with uncorrectable errors fail, with the ring reason
    expect_memory_errors('{DESC_DOUBLE_TERMINAL, STORE_DOUBLE_TERMINAL}, '{RSN_RING_ECC, RSN_RING_ECC});

    check_resources_returned();
    close_test(CARRIERS);
  end

endmodule
