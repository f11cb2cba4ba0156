// ============================================================================
// tb_scheduler.sv : plan walk, validation, queues and flush
// ============================================================================

module tb_scheduler;
  import rbd_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam int CARRIERS = 16;
  localparam int MAX_ENTRIES = 80;
  localparam int SLOT_CLOCKS = 400;
  localparam int SLOT_SAMPLES = 100000;
  localparam int FIRST_SLOT = 100;
  localparam int SKIPPED_SLOT = 6;
  localparam int DISABLED_CARRIER = 12;
  localparam int GAP_CARRIER = 13;
  localparam int SILENT_CARRIER = 15;
  localparam int WATCHDOG_CLOCKS = 200000;

  // Wrap phases: a superframe across the slot count wrap, and carriers whose
  // sample counts wrap 2,000 samples into the second slot of the first
  // superframe
  localparam logic [SLOT_W-1:0] WRAP_FIRST_SLOT = 32'hffff_fffe;
  localparam logic [SCOUNT_W-1:0] NO_SAMPLE_WRAP = 32'h4000_0000;
  localparam logic [SCOUNT_W-1:0] SAMPLE_WRAP = SCOUNT_W'(0) - SCOUNT_W'(2000)
      - SCOUNT_W'((FIRST_SLOT + 1) * SLOT_SAMPLES);

  localparam int KIND_START = 0;
  localparam int KIND_MEM_ERROR = 1;
  localparam int KIND_LATE = 2;

  typedef struct {
    logic [PLAN_WORDS-1:0][PLAN_WORD_W-1:0] word;
    logic [PLAN_WORDS-1:0][PLAN_CODE_W-1:0] flip;
    int kind;
    int reason;
    int carrier;
    int slot_index;
    int offset;
    int data_len;
    int burst_len;
    int qm;
    int ratio;
    int terminal;
    int amplitude;
    int k_prime;
    int kb;
    int zc;
    int zc_index;
    int k;
    int filler;
    int ncb;
    int e;
    int rows;
  } plan_line_t;

  plan_line_t plan     [2] [MAX_ENTRIES];
  int         plan_size[2];

  // ==========================================================================
  // Plan files
  // ==========================================================================

  task automatic load_plan(input int which, input string path);
    int handle;
    int count;
    int index;
    int fields;
    handle = $fopen(path, "r");
    if (handle == 0) $fatal(1, "cannot open %s", path);
    fields = $fscanf(handle, "%d\n", count);
    if (fields != 1 || count > MAX_ENTRIES) $fatal(1, "bad plan header in %s", path);
    plan_size[which] = count;
    for (int n = 0; n < count; n++) begin
      plan_line_t line;
      logic [31:0] w0, w1, w2, w3;
      logic [63:0] f0, f1, f2, f3;
      int kind, reason, carrier, slot_index, offset, data_len, burst_len, qm, ratio;
      int terminal, amplitude, k_prime, kb, zc, zc_index, k, filler, ncb, e, rows, valid;
      fields = $fscanf(
          handle,
          "%d %h %h %h %h %h %h %h %h %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d\n",
          index,
          w0,
          w1,
          w2,
          w3,
          f0,
          f1,
          f2,
          f3,
          kind,
          reason,
          carrier,
          slot_index,
          offset,
          data_len,
          burst_len,
          qm,
          ratio,
          terminal,
          amplitude,
          k_prime,
          kb,
          zc,
          zc_index,
          k,
          filler,
          ncb,
          e,
          rows,
          valid
      );
      if (index != n || fields != 30) $fatal(1, "plan line %0d unreadable in %s", n, path);
      line.word       = {w3, w2, w1, w0};
      line.flip       = {f3[38:0], f2[38:0], f1[38:0], f0[38:0]};
      line.kind       = kind;
      line.reason     = reason;
      line.carrier    = carrier;
      line.slot_index = slot_index;
      line.offset     = offset;
      line.data_len   = data_len;
      line.burst_len  = burst_len;
      line.qm         = qm;
      line.ratio      = ratio;
      line.terminal   = terminal;
      line.amplitude  = amplitude;
      line.k_prime    = k_prime;
      line.kb         = kb;
      line.zc         = zc;
      line.zc_index   = zc_index;
      line.k          = k;
      line.filler     = filler;
      line.ncb        = ncb;
      line.e          = e;
      line.rows       = rows;
      plan[which][n]  = line;
    end
    $fclose(handle);
  endtask

  // Extended Hamming (39,32): data bit j at the j-th position that is not a
  // power of two, check bit i over the positions with bit i set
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

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  rbd_ctrl_t                                          ctrl;
  logic           [      SLOT_W-1:0]                  slot_count;
  logic                                               sf_pulse;
  logic           [SLOT_INDEX_W-1:0]                  slot_index;
  logic           [    SCOUNT_W-1:0]                  sample_count    [CARRIERS];
  logic           [    SCOUNT_W-1:0]                  slot_base       [CARRIERS];
  logic           [      SLOT_W-1:0]                  slot_base_slot  [CARRIERS];
  logic           [    CARRIERS-1:0]                  slot_base_valid;
  logic           [    CARRIERS-1:0]                  stall;
  logic                                               walk_req_valid;
  logic                                               walk_req_ready;
  logic           [     ENTRY_W-1:0]                  walk_req;
  logic                                               walk_rsp_valid;
  rbd_plan_walk_t                                     walk_rsp;
  logic           [     COUNT_W-1:0]                  active_count;
  logic                                               flush_done;
  logic                                               sched_req_valid;
  logic                                               sched_req_ready;
  rbd_sched_req_t                                     sched_req;

  rbd_scheduler u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctrl           (ctrl),
      .slot_count     (slot_count),
      .sf_pulse       (sf_pulse),
      .slot_index     (slot_index),
      .sample_count   (sample_count),
      .slot_base      (slot_base),
      .slot_base_slot (slot_base_slot),
      .slot_base_valid(slot_base_valid),
      .stall          (stall),
      .walk_req_valid (walk_req_valid),
      .walk_req_ready (walk_req_ready),
      .walk_req       (walk_req),
      .walk_rsp_valid (walk_rsp_valid),
      .walk_rsp       (walk_rsp),
      .active_count   (active_count),
      .flush_done     (flush_done),
      .sched_req_valid(sched_req_valid),
      .sched_req_ready(sched_req_ready),
      .sched_req      (sched_req)
  );

  // ==========================================================================
  // Plan table model
  // ==========================================================================

  // Stored entries keep their codes, which the model decodes as the plan
  // table does and answers three clocks after the read
  typedef struct packed {
    logic                                   bank;
    logic [PLAN_WORDS-1:0][PLAN_CODE_W-1:0] code;
  } stored_entry_t;

  localparam int WALK_LATENCY = 3;

  stored_entry_t                          bank         [2] [512];
  logic                                   read_valid   [WALK_LATENCY];
  stored_entry_t                          read_entry   [WALK_LATENCY];
  logic [PLAN_WORDS-1:0][PLAN_WORD_W-1:0] read_word;
  logic [PLAN_WORDS-1:0]                  read_double;
  int                                     bank_count   [2];
  int                                     plan_bank    [2];
  int                                     active;
  logic                                   swap_pending;
  int                                     swaps;

  assign active_count = COUNT_W'(bank_count[active]);

  task automatic write_shadow(input int which);
    int shadow;
    shadow = 1 - active;
    for (int n = 0; n < plan_size[which]; n++) begin
      bank[shadow][n].bank = shadow[0];
      for (int w = 0; w < PLAN_WORDS; w++) begin
        bank[shadow][n].code[w] = encode(plan[which][n].word[w]) ^ plan[which][n].flip[w];
      end
    end
    bank_count[shadow] = plan_size[which];
    plan_bank[which]   = shadow;
    swap_pending       = 1'b1;
  endtask

  task automatic write_empty_shadow();
    bank_count[1-active] = 0;
    swap_pending         = 1'b1;
  endtask

  for (genvar w = 0; w < PLAN_WORDS; w++) begin : g_decode
    logic [PLAN_CODE_W-PLAN_WORD_W-1:0] unused_syndrome;
    logic                               unused_single;

    rbd_secded_dec #(
        .DATA_W(PLAN_WORD_W)
    ) u_dec (
        .code        (read_entry[WALK_LATENCY-2].code[w]),
        .data        (read_word[w]),
        .syndrome    (unused_syndrome),
        .single_error(unused_single),
        .double_error(read_double[w])
    );
  end

  always @(posedge clk) begin
    walk_req_ready <= ($urandom_range(0, 99) < 80);
    read_valid[0]  <= rst_n && walk_req_valid && walk_req_ready;
    read_entry[0]  <= bank[active][walk_req];
    for (int stage = 1; stage < WALK_LATENCY - 1; stage++) begin
      read_valid[stage] <= read_valid[stage-1];
      read_entry[stage] <= read_entry[stage-1];
    end
    walk_rsp_valid          <= read_valid[WALK_LATENCY-2];
    walk_rsp.ecc.bank       <= read_entry[WALK_LATENCY-2].bank;
    walk_rsp.ecc.unknown    <= read_double;
    walk_rsp.word           <= read_word;
    if (rst_n && flush_done && swap_pending) begin
      active       <= 1 - active;
      swap_pending <= 1'b0;
      swaps        <= swaps + 1;
    end
  end

  // ==========================================================================
  // Carrier model
  // ==========================================================================

  // With gradual counts a carrier's count stays at its slot base for a
  // quarter of the slot before it moves to the middle of the slot
  logic [CARRIERS-1:0] silent;
  logic [  SLOT_W-1:0] slot_seen;
  logic [SCOUNT_W-1:0] sample_offset;
  logic                gradual;
  int                  slot_age;

  always @(posedge clk) begin
    logic [SCOUNT_W-1:0] base;
    slot_seen <= slot_count;
    slot_age  <= slot_count != slot_seen ? 0 : slot_age + 1;
    base = SCOUNT_W'(slot_count * SLOT_SAMPLES) + sample_offset;
    if (slot_count != slot_seen) begin
      for (int c = 0; c < CARRIERS; c++) begin
        if (!silent[c]) begin
          slot_base[c]       <= base;
          slot_base_slot[c]  <= slot_count;
          slot_base_valid[c] <= 1'b1;
          sample_count[c]    <= gradual ? base : base + SCOUNT_W'(SLOT_SAMPLES / 2);
        end
      end
    end else if (gradual && slot_age == SLOT_CLOCKS / 4) begin
      for (int c = 0; c < CARRIERS; c++) begin
        if (!silent[c]) sample_count[c] <= base + SCOUNT_W'(SLOT_SAMPLES / 2);
      end
    end
  end

  // ==========================================================================
  // Scoreboard
  // ==========================================================================

  int   received  [2][MAX_ENTRIES];
  int   started;
  int   checked;
  int   ecc_reports;
  int   plan_seen;
  int   reports;
  int   errors;
  int   sf_base;
  logic sink_hold;

  always @(posedge clk) begin
    sched_req_ready <= !sink_hold && ($urandom_range(0, 99) < 70);
  end

  function automatic int plan_reports(int which);
    return plan_size[which];
  endfunction

  task automatic check_report(input rbd_sched_req_t req);
    int         which;
    int         n;
    plan_line_t line;
    int         base;
    which = plan_seen;
    n     = int'(req.desc.entry);
    if (which > 1) begin
      $display("ERROR: report after both plans ended: entry %0d", n);
      errors++;
      return;
    end
    if (n >= plan_size[which]) begin
      $display("ERROR: report for entry %0d beyond plan %0d", n, which);
      errors++;
      return;
    end
    line = plan[which][n];
    received[which][n]++;
    checked++;
    if (req.start) started++;
    if (received[which][n] != 1) begin
      $display("ERROR: plan %0d entry %0d reported %0d times", which, n, received[which][n]);
      errors++;
    end
    case (line.kind)
      KIND_START: begin
        if (!req.start) begin
          $display("ERROR: plan %0d entry %0d expected start, got outcome %0d reason %0d", which,
                   n, req.outcome, req.reason);
          errors++;
        end
      end
      KIND_MEM_ERROR, KIND_LATE: begin
        if (req.start || int'(req.reason) != line.reason
            || req.outcome != (line.kind == KIND_LATE ? OUT_LATE : OUT_MEM_ERROR)) begin
          $display("ERROR: plan %0d entry %0d expected kind %0d reason %0d, got start %0b %0d %0d",
                   which, n, line.kind, line.reason, req.start, req.outcome, req.reason);
          errors++;
        end
      end
      default: $fatal(1, "bad kind in plan file");
    endcase

    // Plan ECC reports mark the bad words and give zero for their fields
    if (line.reason == int'(RSN_PLAN_ECC)) begin
      logic [PLAN_WORDS-1:0] unknown;
      for (int w = 0; w < PLAN_WORDS; w++) unknown[w] = $countones(line.flip[w]) > 1;
      if (req.plan_ecc.unknown != unknown || int'(req.plan_ecc.bank) != plan_bank[which]) begin
        $display("ERROR: plan %0d entry %0d unknown %b bank %0b, expected %b and %0d", which, n,
                 req.plan_ecc.unknown, req.plan_ecc.bank, unknown, plan_bank[which]);
        errors++;
      end
      if (int'(req.desc.slot_index) != (unknown[0] ? 0 : line.slot_index)
          || int'(req.desc.carrier) != (unknown[0] ? 0 : line.carrier)
          || int'(req.desc.terminal) != (unknown[2] ? 0 : line.terminal)) begin
        $display("ERROR: plan %0d entry %0d unknown %b: slot %0d carrier %0d terminal %0d", which,
                 n, unknown, req.desc.slot_index, req.desc.carrier, req.desc.terminal);
        errors++;
      end
      ecc_reports++;
    end else if (req.plan_ecc.unknown != '0) begin
      $display("ERROR: plan %0d entry %0d reason %0d with unknown words %b", which, n, req.reason,
               req.plan_ecc.unknown);
      errors++;
    end

    // Late and start reports carry the entry
    if (req.start || line.kind == KIND_LATE) begin
      base = sf_base + line.slot_index;
      if (int'(req.desc.carrier) != line.carrier || int'(req.desc.slot_index) != line.slot_index
          || int'(req.desc.offset) != line.offset || int'(req.desc.data_len) != line.data_len
          || int'(req.desc.burst_len) != line.burst_len || int'(req.desc.qm) != line.qm
          || int'(req.desc.ring_ratio) != line.ratio || int'(req.desc.terminal) != line.terminal
          || int'(req.desc.amplitude) != line.amplitude) begin
        $display("ERROR: plan %0d entry %0d descriptor fields differ: %p", which, n, req.desc);
        errors++;
      end
      if (req.start && (int'(req.desc.slot) != base
          || req.desc.nominal_start
          != SCOUNT_W'(base * SLOT_SAMPLES + 2 * line.offset) + sample_offset)) begin
        $display("ERROR: plan %0d entry %0d slot %0d start %0d", which, n, req.desc.slot,
                 req.desc.nominal_start);
        errors++;
      end
      if (req.start && $signed(slot_count - SLOT_W'(base)) < 0) begin
        $display("ERROR: plan %0d entry %0d started before its slot", which, n);
        errors++;
      end
      if (req.start && $signed(sample_count[line.carrier] - req.desc.nominal_start) <= 0) begin
        $display("ERROR: plan %0d entry %0d started at sample %0h before its start %0h", which, n,
                 sample_count[line.carrier], req.desc.nominal_start);
        errors++;
      end
      if (req.reason == RSN_INPUT_STALL && $signed(slot_count - SLOT_W'(base)) < 0) begin
        $display("ERROR: plan %0d entry %0d stalled before its slot was reached", which, n);
        errors++;
      end
    end
    if (req.start) begin
      if (int'(req.desc.code.k_prime) != line.k_prime || int'(req.desc.code.kb) != line.kb
          || int'(req.desc.code.zc) != line.zc || int'(req.desc.code.zc_index) != line.zc_index
          || int'(req.desc.code.k) != line.k || int'(req.desc.code.filler) != line.filler
          || int'(req.desc.code.ncb) != line.ncb || int'(req.desc.code.e) != line.e
          || int'(req.desc.code.rows) != line.rows) begin
        $display("ERROR: plan %0d entry %0d code %p, expected K'=%0d Kb=%0d Zc=%0d rows=%0d",
                 which, n, req.desc.code, line.k_prime, line.kb, line.zc, line.rows);
        errors++;
      end
    end

    // The first plan is finished before anything of the next
    reports++;
    if (reports == plan_reports(which)) begin
      plan_seen++;
      reports = 0;
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && sched_req_valid && sched_req_ready) check_report(sched_req);
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================

  task automatic next_slot(input int index);
    slot_count <= SLOT_W'(sf_base + index);
    repeat (SLOT_CLOCKS) @(posedge clk);
  endtask

  task automatic pulse(input int slot);
    slot_count <= SLOT_W'(slot);
    sf_pulse   <= 1'b1;
    @(posedge clk);
    sf_pulse <= 1'b0;
  endtask

  task automatic clear_state();
    for (int which = 0; which < 2; which++) begin
      for (int n = 0; n < MAX_ENTRIES; n++) received[which][n] = 0;
    end
    plan_seen     = 0;
    reports       = 0;
    checked       = 0;
    ecc_reports   = 0;
    started       = 0;
    bank_count[0] = 0;
    bank_count[1] = 0;
    active        = 0;
    swap_pending  = 1'b0;
    swaps         = 0;
  endtask

  // Reset under traffic, then a pulse in the first clock after reset
  task automatic reset_phase(input logic [SLOT_W-1:0] first_slot, input logic under_traffic);
    rst_n <= 1'b0;
    clear_state();
    silent          = '0;
    stall           = '0;
    slot_base_valid = '0;
    sf_base         = int'(first_slot);
    slot_count <= first_slot - 1'b1;
    repeat (5) @(posedge clk);
    if (under_traffic) begin
      rst_n <= 1'b1;
      write_shadow(0);
      repeat (3) @(posedge clk);
      pulse(int'(first_slot));
      repeat (40) @(posedge clk);
      rst_n <= 1'b0;
      repeat (4) @(posedge clk);
      clear_state();
      slot_count <= first_slot - 1'b1;
      repeat (2) @(posedge clk);
    end
    write_shadow(0);
    rst_n <= 1'b1;
    pulse(int'(first_slot));
  endtask

  // Both plans, then a swap to an empty plan, from the superframe at the
  // first slot
  task automatic run_plans(input string phase, input logic [SLOT_W-1:0] first_slot);
    int phase_errors;
    phase_errors = errors;

    // First superframe on plan A
    silent[SILENT_CARRIER] = 1'b1;
    stall[SILENT_CARRIER]  = 1'b1;
    stall[GAP_CARRIER]     = 1'b1;
    repeat (SLOT_CLOCKS - 1) @(posedge clk);
    for (int index = 1; index < 16; index++) begin
      if (index == 3) stall[GAP_CARRIER] = 1'b0;
      if (index == 8) begin
        // Output held off for a while, the walk must pause and lose nothing
        sink_hold = 1'b1;
        repeat (60) @(posedge clk);
        sink_hold = 1'b0;
      end
      if (index == 10) write_shadow(1);
      if (index != SKIPPED_SLOT) next_slot(index);
    end

    // Second superframe on plan B, then a swap to an empty plan
    sf_base = int'(first_slot) + 16;
    pulse(sf_base);
    repeat (SLOT_CLOCKS - 1) @(posedge clk);
    for (int index = 1; index < 6; index++) begin
      if (index == 3) write_empty_shadow();
      next_slot(index);
    end
    sf_base = int'(first_slot) + 22;
    pulse(sf_base);
    repeat (SLOT_CLOCKS) @(posedge clk);

    // Every entry of both plans ended exactly once
    for (int which = 0; which < 2; which++) begin
      for (int n = 0; n < plan_size[which]; n++) begin
        if (received[which][n] != 1) begin
          $display("ERROR: plan %0d entry %0d reported %0d times", which, n, received[which][n]);
          errors++;
        end
      end
    end
    if (swaps != 3) begin
      $display("ERROR: %0d swaps, expected 3", swaps);
      errors++;
    end
    if (active_count != '0 || sched_req_valid) begin
      $display("ERROR: walk not idle on the empty plan");
      errors++;
    end
    $display("%s: %0d reports checked, %0d starts, %0d plan ECC", phase, checked, started,
             ecc_reports);
    if (ecc_reports != 6) begin
      $display("ERROR: %0d plan ECC reports, expected 6", ecc_reports);
      errors++;
    end
    if (checked != plan_size[0] + plan_size[1]) begin
      $display("ERROR: %0d reports, expected %0d", checked, plan_size[0] + plan_size[1]);
      errors++;
    end
    $display("%s: %0d errors", phase, errors - phase_errors);
  endtask

  initial begin
    string case_dir;
    if (!$value$plusargs("CASE_DIR=%s", case_dir)) $fatal(1, "CASE_DIR not given");
    load_plan(0, {case_dir, "/plan_a.txt"});
    load_plan(1, {case_dir, "/plan_b.txt"});

    errors              = 0;
    swaps               = 0;
    sink_hold           = 1'b0;
    ctrl                = '0;
    ctrl.carrier_enable = ~(16'd1 << DISABLED_CARRIER);
    sf_pulse            = 1'b0;
    sample_offset       = '0;
    gradual             = 1'b0;
    for (int c = 0; c < CARRIERS; c++) begin
      sample_count[c]   = '0;
      slot_base[c]      = '0;
      slot_base_slot[c] = '0;
    end

    reset_phase(SLOT_W'(FIRST_SLOT), 1'b1);
    run_plans("plain counts", SLOT_W'(FIRST_SLOT));

    // Slot count wrap, with sample counts clear of their own wrap
    sample_offset = NO_SAMPLE_WRAP;
    gradual       = 1'b1;
    reset_phase(WRAP_FIRST_SLOT, 1'b0);
    run_plans("slot count wrap", WRAP_FIRST_SLOT);

    // Sample count wrap inside the second slot
    sample_offset = SAMPLE_WRAP;
    reset_phase(SLOT_W'(FIRST_SLOT), 1'b0);
    run_plans("sample count wrap", SLOT_W'(FIRST_SLOT));

    if (errors != 0) $fatal(1, "TEST FAILED with %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CLOCKS) @(posedge clk);
    $fatal(1, "TEST FAILED: watchdog");
  end

endmodule
