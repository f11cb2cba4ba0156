// ============================================================================
// rbd_env_pkg.sv : top-level testbench types, formats and scoreboard
// ============================================================================

package rbd_env_pkg;

  import rbd_pkg::*;

  // ==========================================================================
  // Limits and settings
  // ==========================================================================

  localparam int MAX_PAYLOAD_BYTES = 192;
  localparam int OUTCOME_BOUND_CLOCKS = 20_000;

  // Register values used by every top-level test
  localparam logic [31:0] CTRL_ENABLE = 32'h1 << CTRL_ENABLE_BIT;
  localparam logic [31:0] CTRL_SCRUB = 32'h1 << CTRL_SCRUB_BIT;
  localparam logic [31:0] PLAN_SWAP_REQUEST = 32'h1 << PLAN_SWAP_BIT;
  localparam logic [31:0] DETECT_FACTOR_UQ44 = 32'd192;
  localparam logic [31:0] WATCHDOG_CLOCKS = 32'd19_000;
  localparam logic [31:0] ITERATION_MAX = 32'd20;
  localparam logic [31:0] NORM_EIGHTHS = 32'd6;

  // ==========================================================================
  // Reference model
  // ==========================================================================

  localparam int MODEL_WINDOW = 8704;
  localparam int MODEL_METRICS = 8;
  localparam int MODEL_MARGIN = 40;  // samples either side of the search window
  localparam int MODEL_FIXED = 0;
  localparam int MODEL_DOUBLE = 1;
  localparam int MODEL_NO_BURST = 3;
  localparam int MODEL_TIMING = 1;

  import "DPI-C" function int rbd_model_ldpc_load_table(input string path);

  import "DPI-C" function int rbd_model_rx_burst(
    input  int           twin,
    input  int           samples      [     MODEL_WINDOW],
    input  int           count,
    input  int           nominal,
    input  int           previous_end,
    input  int           data_symbols,
    input  int           modulation,
    input  int           rate_index,
    input  int           payload_bytes,
    input  int           noise_power,
    input  int           detect_factor,
    input  int           norm_factor,
    input  int           iter_cap,
    output byte unsigned payload      [MAX_PAYLOAD_BYTES],
    output int           outcome,
    output int           iterations,
    output real          metrics      [    MODEL_METRICS]
  );

  // ==========================================================================
  // Status word and status FIFO report
  // ==========================================================================

  typedef struct {
    int unsigned  terminal;
    rbd_outcome_e outcome;
    rbd_reason_e  reason;
    int unsigned  carrier;
    int unsigned  slot;
    int unsigned  iterations;
    int unsigned  payload_bytes;
    bit           reserved_set;
  } status_t;

  function automatic status_t decode_status(logic [OUT_W-1:0] word);
    status_t status;
    status.terminal      = int'(word[SW_TERMINAL_LSB+:TERMINAL_W]);
    status.outcome       = rbd_outcome_e'(word[SW_OUTCOME_LSB+:3]);
    status.reason        = rbd_reason_e'(word[SW_REASON_LSB+:5]);
    status.carrier       = int'(word[SW_CARRIER_LSB+:CARRIER_W]);
    status.slot          = int'(word[SW_SLOT_LSB+:SLOT_INDEX_W]);
    status.iterations    = int'(word[SW_ITER_LSB+:ITER_W]);
    status.payload_bytes = int'(word[SW_BYTES_LSB+:PAYLOAD_BYTES_W]);
    status.reserved_set  = word[OUT_W-1:SW_RSVD_LSB] != '0;
    return status;
  endfunction

  function automatic status_t decode_report(logic [REPORT_W-1:0] report);
    status_t        status;
    logic    [31:0] word0 = report[31:0];
    logic    [31:0] word1 = report[63:32];
    status.terminal      = int'(word0[RW0_TERMINAL_LSB+:TERMINAL_W]);
    status.slot          = int'(word0[RW0_SLOT_LSB+:SLOT_INDEX_W]);
    status.carrier       = int'(word1[RW1_CARRIER_LSB+:CARRIER_W]);
    status.outcome       = rbd_outcome_e'(word1[RW1_OUTCOME_LSB+:3]);
    status.reason        = rbd_reason_e'(word1[RW1_REASON_LSB+:5]);
    status.iterations    = int'(word1[RW1_ITER_LSB+:ITER_W]);
    status.payload_bytes = 0;
    status.reserved_set  = 1'b0;
    return status;
  endfunction

  // ==========================================================================
  // Output packets
  // ==========================================================================

  typedef struct {
    byte unsigned payload[$];
    logic [63:0]  status_word;
    longint       clock;
  } packet_t;

  // ==========================================================================
  // Expected entries
  // ==========================================================================

  typedef struct {
    int           entry;
    int           terminal;
    int           carrier;
    int           slot;
    int           slot_index;
    bit           present;
    int           payload_bytes;
    int           burst_length;
    int           end_sample;
    int           nominal_sample;
    int           data_symbols;
    int           modulation;
    int           rate_index;
    byte unsigned payload[$];
    longint       end_clock;
  } expect_t;

  // ==========================================================================
  // Scoreboard
  // ==========================================================================

  class scoreboard;
    expect_t expected             [           $];
    int      stream_outcomes[int];
    int      stream_reasons[int];
    int      fifo_outcomes[int];
    int      fifo_reasons[int];
    int      outcome_count        [NUM_OUTCOMES];
    int      errors;
    int      decoded_wrong;
    string   name;

    function new(string name);
      this.name     = name;
      errors        = 0;
      decoded_wrong = 0;
      foreach (outcome_count[i]) outcome_count[i] = 0;
    endfunction

    function void error(string message);
      $display("%s ERROR: %s", name, message);
      errors++;
    endfunction

    // Error about the entry of one terminal
    function void entry_error(int index, string message);
      error($sformatf("terminal %0d: %s", expected[index].terminal, message));
    endfunction

    function int find(int terminal);
      foreach (expected[i]) begin
        if (expected[i].terminal == terminal) return i;
      end
      return -1;
    endfunction

    // Reads expect.txt written by the stimulus generator
    function void load(string path, int superframe_slots);
      int      fd;
      int      count;
      int      fields;
      int      value;
      expect_t entry;

      fd = $fopen(path, "r");
      if (fd == 0) $fatal(1, "%s missing", path);
      if ($fscanf(fd, "%d", count) != 1) $fatal(1, "%s: bad count", path);
      for (int n = 0; n < count; n++) begin
        fields = $fscanf(
            fd,
            "%d %d %d %d %d %d %d %d %d %d %d %d",
            entry.entry,
            entry.terminal,
            entry.carrier,
            entry.slot,
            value,
            entry.payload_bytes,
            entry.burst_length,
            entry.end_sample,
            entry.nominal_sample,
            entry.data_symbols,
            entry.modulation,
            entry.rate_index
        );
        if (fields != 12) $fatal(1, "%s: bad entry %0d", path, n);
        entry.present    = (value != 0);
        entry.slot_index = entry.slot % superframe_slots;
        entry.end_clock  = -1;
        entry.payload.delete();
        for (int b = 0; b < entry.payload_bytes; b++) begin
          if ($fscanf(fd, "%h", value) != 1) $fatal(1, "%s: short payload %0d", path, n);
          entry.payload.push_back(byte'(value));
        end
        expected.push_back(entry);
      end
      $fclose(fd);
    endfunction

    // One packet from the output stream
    function void add_packet(packet_t packet);
      status_t status = decode_status(packet.status_word);
      int      index = find(int'(status.terminal));
      int      sent = packet.payload.size();
      longint  latency;

      if (index < 0) begin
        error($sformatf("status for unknown terminal %0d", status.terminal));
        return;
      end
      if (stream_outcomes.exists(index)) begin
        entry_error(index, "second stream outcome");
        return;
      end

      // Status word fields
      if (status.reserved_set) entry_error(index, "reserved status bits set");
      if (status.payload_bytes != sent)
        entry_error(index, $sformatf("%0d bytes sent, %0d counted", sent, status.payload_bytes));
      if (int'(status.carrier) != expected[index].carrier)
        entry_error(index, $sformatf("carrier %0d in the status word", status.carrier));
      if (int'(status.slot) != expected[index].slot_index)
        entry_error(index, $sformatf("slot %0d in the status word", status.slot));
      stream_outcomes[index] = int'(status.outcome);
      stream_reasons[index]  = int'(status.reason);
      outcome_count[status.outcome]++;

      // Payload only after a CRC pass, and then the generated bytes
      if (status.outcome != OUT_DECODED && sent != 0)
        entry_error(index, $sformatf("payload with outcome %s", status.outcome.name()));
      if (status.outcome == OUT_DECODED && packet.payload != expected[index].payload) begin
        entry_error(index, $sformatf("payload differs, %0d bytes sent", sent));
        decoded_wrong++;
      end

      // Outcome bound from the burst end
      latency = packet.clock - expected[index].end_clock;
      if (expected[index].end_clock >= 0 && latency > OUTCOME_BOUND_CLOCKS)
        entry_error(index, $sformatf("outcome %0d clocks after the burst end", latency));
    endfunction

    // One status FIFO entry
    function void add_fifo(logic [REPORT_W-1:0] report);
      status_t status = decode_report(report);
      int      index = find(int'(status.terminal));
      if (index < 0) begin
        error($sformatf("FIFO status for unknown terminal %0d", status.terminal));
      end else if (fifo_outcomes.exists(index)) begin
        entry_error(index, "second FIFO outcome");
      end else begin
        fifo_outcomes[index] = int'(status.outcome);
        fifo_reasons[index]  = int'(status.reason);
      end
    endfunction

    // Exactly one outcome per scheduled entry, the same on both paths
    function void check_complete(bit check_fifo);
      foreach (expected[i]) begin
        if (!stream_outcomes.exists(i)) entry_error(i, "no stream outcome");
        else if (check_fifo && !fifo_outcomes.exists(i)) entry_error(i, "no FIFO outcome");
        else if (check_fifo && fifo_outcomes[i] != stream_outcomes[i])
          entry_error(i, "FIFO and stream outcomes differ");
        else if (check_fifo && fifo_reasons[i] != stream_reasons[i])
          entry_error(i, "FIFO and stream reasons differ");
      end
    endfunction

    function int outcome_of(int index);
      return stream_outcomes.exists(index) ? stream_outcomes[index] : -1;
    endfunction

    function int reason_of(int index);
      return stream_reasons.exists(index) ? stream_reasons[index] : -1;
    endfunction

    // Expected stream outcome of one entry, and its reason when given
    function void expect_outcome(int index, rbd_outcome_e outcome, int reason = -1);
      if (outcome_of(index) != int'(outcome))
        entry_error(index, $sformatf("outcome %0d, expected %0d", outcome_of(index), outcome));
      else if (reason >= 0 && reason_of(index) != reason)
        entry_error(index, $sformatf("reason %0d, expected %0d", reason_of(index), reason));
    endfunction

    function void summary();
      $display("%s: %0d entries, decoded %0d, CRC fail %0d, not converged %0d, no burst %0d,",
               name, expected.size(), outcome_count[OUT_DECODED], outcome_count[OUT_CRC_FAIL],
               outcome_count[OUT_NOT_CONVERGED], outcome_count[OUT_NO_BURST]);
      $display("%s: late %0d, memory error %0d, wrong payloads %0d, errors %0d", name,
               outcome_count[OUT_LATE], outcome_count[OUT_MEM_ERROR], decoded_wrong, errors);
    endfunction
  endclass

endpackage
