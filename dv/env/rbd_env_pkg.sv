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

  // Register values, the settings at their reset values
  localparam logic [31:0] CTRL_ENABLE = 32'h1 << CTRL_ENABLE_BIT;
  localparam logic [31:0] CTRL_SCRUB = 32'h1 << CTRL_SCRUB_BIT;
  localparam logic [31:0] PLAN_SWAP_REQUEST = 32'h1 << PLAN_SWAP_BIT;
  localparam logic [31:0] DETECT_FACTOR_UQ44 = 32'd73;
  localparam logic [31:0] WATCHDOG_CLOCKS = 32'd19_500;
  localparam logic [31:0] ITERATION_MAX = 32'd20;
  localparam logic [31:0] NORM_EIGHTHS = 32'd7;

  // Plan entry word holding the terminal and its amplitude (UQ12.4)
  localparam int PLAN_AMPLITUDE_WORD = 2;
  localparam real PLAN_AMPLITUDE_SCALE = 16.0;

  // ==========================================================================
  // Test choice
  // ==========================================================================

  // Every test module is built into one testbench, and only the one named by
  // +TEST=<name> runs
  function automatic bit test_chosen(string name);
    string chosen_name;
    return $value$plusargs("TEST=%s", chosen_name) != 0 && chosen_name == name;
  endfunction

  // ==========================================================================
  // Report tolerances against the fixed-point model
  // ==========================================================================

  localparam real ESN0_SIGMAS = 4.0;
  localparam real ESN0_CHECK_LIMIT_DB = 20.0;
  localparam real ESN0_FLOOR_DB = 18.5;
  localparam real ESN0_LOWEST_DB = -3.0;
  localparam real FREQ_SIGMAS = 8.0;
  localparam real FREQ_EXTRA_LSB = 2.0;
  localparam real TIMING_SIGMAS = 8.0;
  localparam real TIMING_EXTRA_SAMPLES = 0.125;
  localparam real ITER_EXTRA = 2.0;
  localparam real ITER_SHARE = 0.5;
  localparam real PREAMBLE_LENGTH = 64.0;
  localparam real TIMING_XI = 0.0863;  // 1/12 + b^2 (1/4 - 2/pi^2) at roll-off 0.25
  localparam real PI = 3.14159265358979;
  localparam real POWER_SIGMAS = 4.0;
  localparam real POWER_EXTRA_DB = 0.25;

  // ==========================================================================
  // Reference model
  // ==========================================================================

  localparam int MODEL_WINDOW = 8704;
  localparam int MODEL_METRICS = 8;
  localparam int MODEL_MARGIN = 40;  // samples either side of the search window
  localparam int MODEL_FIXED = 0;
  localparam int MODEL_DOUBLE = 1;
  localparam int MODEL_NO_BURST = 3;
  localparam int MODEL_FREQ = 0;
  localparam int MODEL_TIMING = 1;
  localparam int MODEL_ESN0 = 3;
  localparam int MODEL_AMPLITUDE = 4;
  localparam int MODEL_NOISE = 7;
  localparam int MODEL_DECODED = 0;

  import "DPI-C" function int rbd_model_ldpc_load_table(input string path);

  // Register reset values the front end takes per burst
  localparam int LOOP_KP_SHIFT = 7;
  localparam int LOOP_KI_SHIFT = 15;
  localparam int NOISE_SHIFT = 8;

  // Longest carrier stream and most windows of one carrier the floor
  // model is given
  localparam int FLOOR_SAMPLES = 1 << 20;
  localparam int FLOOR_WINDOWS = 4096;

  import "DPI-C" function void rbd_model_set_burst_config(
    input int amplitude,
    input int loop_kp_shift,
    input int loop_ki_shift,
    input int noise_floor
  );

  import "DPI-C" function int rbd_fe_noise_floor(
    input  int samples[FLOOR_SAMPLES],
    input  int count,
    input  int nominal[FLOOR_WINDOWS],
    input  int length [FLOOR_WINDOWS],
    input  int windows,
    input  int shift,
    output int floors [FLOOR_WINDOWS]
  );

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
  // Stage records of the fixed twin
  // ==========================================================================

  localparam int STAGE_DETECT = 2;
  localparam int STAGE_ESTIMATE = 3;
  localparam int STAGE_WRITTEN = 4;
  localparam int STAGE_EMITTED = 5;
  localparam int STAGE_LLR = 6;
  localparam int STAGE_SLIPS = 7;
  localparam int STAGE_FIELDS = 5;
  localparam int STAGE_CODES = STAGE_SLIPS + 1;

  // Masks of exact stages, one bit per stage code
  localparam int STAGES_NONE = 0;
  localparam int STAGES_ALL = 32'hFC;
  localparam int STAGES_FRONT = (1 << STAGE_DETECT) | (1 << STAGE_ESTIMATE) | (1 << STAGE_WRITTEN);
  localparam int STAGES_BACK = (1 << STAGE_EMITTED) | (1 << STAGE_LLR) | (1 << STAGE_SLIPS);

  import "DPI-C" function int rbd_model_stage_count(input int stage);

  import "DPI-C" function int rbd_model_stage_field(
    input int stage,
    input int record,
    input int field
  );

  typedef logic [STAGE_FIELDS-1:0][31:0] stage_record_t;

  function automatic string stage_name(int stage);
    case (stage)
      STAGE_DETECT:   return "detect";
      STAGE_ESTIMATE: return "estimate";
      STAGE_WRITTEN:  return "written";
      STAGE_EMITTED:  return "emitted";
      STAGE_LLR:      return "llr";
      STAGE_SLIPS:    return "slips";
      default:        return "unknown";
    endcase
  endfunction

  // Bits of a field that reach the next stage. LLR lanes above the
  // modulation's qm carry nothing, so they are left out.
  function automatic logic [31:0] field_mask(int stage, int field, int qm);
    int width;
    case (stage)
      STAGE_DETECT: begin
        case (field)
          0:       width = rbd_detect_pkg::HYP_W;
          1, 2:    width = rbd_detect_pkg::PHASOR_W;
          3:       width = rbd_detect_pkg::POWER_W;
          default: width = rbd_detect_pkg::NOISE_W;
        endcase
      end
      STAGE_ESTIMATE: begin
        case (field)
          1:       width = FRAC_W;
          2:       width = FREQ_W;
          3:       width = PHASE_W;
          default: width = 32;
        endcase
      end
      STAGE_WRITTEN: width = field == 0 ? SYMLEN_W : field == 1 ? IQ_W : 0;
      STAGE_EMITTED: width = field == 0 ? 2 : field == 1 ? IQ_W : field == 2 ? 1 : 0;
      STAGE_LLR:     width = field == 0 ? qm * CH_LLR_W : field == 1 ? 1 : 0;
      STAGE_SLIPS:   width = field == 0 ? 32 : 0;
      default:       width = 0;
    endcase
    return width >= 32 ? 32'hFFFF_FFFF : (32'h1 << width) - 32'h1;
  endfunction

  // Records of one burst as the design produced them
  class stage_set;
    stage_record_t records[STAGE_CODES][$];

    function void add(int stage, stage_record_t record);
      records[stage].push_back(record);
    endfunction

    // Timing engine writes in position order, which is the model's order
    function void sort_written();
      records[STAGE_WRITTEN].sort() with (item[0]);
    endfunction
  endclass

  // First difference of one stage
  typedef struct {
    bit          differs;
    int          record;
    int          field;  // -1 when only the record counts differ
    logic [31:0] design_value;
    logic [31:0] model_value;
    int          design_count;
    int          model_count;
  } stage_diff_t;

  class stage_log;
    stage_set bursts      [int];
    int       compared    [STAGE_CODES];
    int       exact       [STAGE_CODES];
    int       first_terminal[STAGE_CODES];
    int       bursts_compared;
    int       bursts_exact;
    int       rejected;

    function new();
      bursts_compared = 0;
      bursts_exact    = 0;
      rejected        = 0;
      foreach (compared[s]) begin
        compared[s]       = 0;
        exact[s]          = 0;
        first_terminal[s] = -1;
      end
    endfunction

    // A new instance of a terminal drops the records of an earlier one
    function void open(int terminal);
      bursts[terminal] = new();
    endfunction

    function void add(int terminal, int stage, stage_record_t record);
      if (!bursts.exists(terminal)) bursts[terminal] = new();
      bursts[terminal].add(stage, record);
    endfunction

    function bit reached_estimate(int terminal);
      return bursts.exists(terminal) && bursts[terminal].records[STAGE_ESTIMATE].size() != 0;
    endfunction

    // Design against the model's last run. The design's estimate positions
    // are kept from the descriptor's nominal start, and window_base is
    // samples[0] of the model's window on that scale.
    function stage_diff_t compare_stage(int terminal, int stage, int window_base, int qm);
      stage_diff_t   diff;
      stage_record_t mine;
      logic [31:0]   mask;
      logic [31:0]   theirs;
      stage_set      set = bursts.exists(terminal) ? bursts[terminal] : null;

      diff.differs      = 1'b0;
      diff.record       = 0;
      diff.field        = -1;
      diff.design_value = '0;
      diff.model_value  = '0;
      diff.model_count  = rbd_model_stage_count(stage);
      diff.design_count = set == null ? 0 : set.records[stage].size();

      for (int r = 0; r < diff.design_count && r < diff.model_count; r++) begin
        mine = set.records[stage][r];
        if (stage == STAGE_ESTIMATE) begin
          mine[0] = mine[0] - 32'(window_base);
          mine[4] = mine[4] - 32'(window_base);
        end
        for (int f = 0; f < STAGE_FIELDS; f++) begin
          mask   = field_mask(stage, f, qm);
          theirs = 32'(rbd_model_stage_field(stage, r, f));
          if (((mine[f] ^ theirs) & mask) != 0) begin
            diff.differs = 1'b1;
            diff.record  = r;
            diff.field   = f;
            diff.design_value = mine[f] & mask;
            diff.model_value  = theirs & mask;
            return diff;
          end
        end
      end
      if (diff.design_count != diff.model_count) begin
        diff.differs = 1'b1;
        diff.record  = diff.design_count < diff.model_count ? diff.design_count : diff.model_count;
      end
      return diff;
    endfunction

    // Every stage of one burst, reported on one line. Returns the mask of
    // stages that differ.
    function int compare(int terminal, int window_base, int qm, string name, int enforced = 0);
      stage_diff_t diff;
      int          differing = 0;
      string       first = "";
      string       text;

      if (bursts.exists(terminal)) bursts[terminal].sort_written();
      for (int stage = STAGE_DETECT; stage <= STAGE_SLIPS; stage++) begin
        diff = compare_stage(terminal, stage, window_base, qm);
        compared[stage]++;
        if (!diff.differs) begin
          exact[stage]++;
          continue;
        end
        differing |= 1 << stage;
        if (first_terminal[stage] < 0) first_terminal[stage] = terminal;
        if (diff.field < 0)
          text = $sformatf("%s record %0d: design %0d records, model %0d", stage_name(stage),
                           diff.record, diff.design_count, diff.model_count);
        else
          text = $sformatf("%s record %0d field %0d: design %h, model %h (%0d and %0d records)",
                           stage_name(stage), diff.record, diff.field, diff.design_value,
                           diff.model_value, diff.design_count, diff.model_count);
        if (first == "") first = text;
        else if (enforced[stage]) $display("%s: enforced stage of terminal %0d differs at %s", name,
                                           terminal, text);
      end
      bursts_compared++;
      if (differing == 0) bursts_exact++;
      else $display("%s: stages of terminal %0d first differ at %s", name, terminal, first);
      return differing;
    endfunction

    // Design records of one burst, estimate positions in the model's window
    function void dump(int fd, int terminal, int window_base);
      stage_record_t record;
      if (!bursts.exists(terminal)) return;
      for (int stage = STAGE_DETECT; stage <= STAGE_SLIPS; stage++) begin
        foreach (bursts[terminal].records[stage][r]) begin
          record = bursts[terminal].records[stage][r];
          if (stage == STAGE_ESTIMATE) begin
            record[0] = record[0] - 32'(window_base);
            record[4] = record[4] - 32'(window_base);
          end
          $fdisplay(fd, "%0d %0d %0d %h %h %h %h %h", terminal, stage, r, record[0], record[1],
                    record[2], record[3], record[4]);
        end
      end
    endfunction

    function void summary(string name, int exact_stages);
      $display("%s: stage comparison %s (mask %h), %0d bursts compared, %0d exact in every stage",
               name, exact_stages == 0 ? "reported only" : "enforced", exact_stages,
               bursts_compared, bursts_exact);
      if (rejected != 0) $display("%s: %0d bursts the model rejected", name, rejected);
      for (int stage = STAGE_DETECT; stage <= STAGE_SLIPS; stage++) begin
        if (compared[stage] == 0) continue;
        $display("%s: stage %-8s %s %0d of %0d bursts exact%s", name, stage_name(stage),
                 exact_stages[stage] ? "enforced" : "reported", exact[stage], compared[stage],
                 first_terminal[stage] < 0 ? "" :
                 $sformatf(", first differing terminal %0d", first_terminal[stage]));
      end
    endfunction
  endclass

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
    int unsigned  slips;
    real          esn0_db;
    real          freq;
    real          timing;
    real          power_db;
    bit           measured;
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
    status.slips         = 0;
    status.esn0_db       = 0.0;
    status.freq          = 0.0;
    status.timing        = 0.0;
    status.power_db      = 0.0;
    status.measured      = 1'b0;
    return status;
  endfunction

  function automatic status_t decode_report(logic [REPORT_W-1:0] report);
    status_t        status;
    logic    [31:0] word0 = report[31:0];
    logic    [31:0] word1 = report[63:32];
    logic    [31:0] word2 = report[95:64];
    logic    [31:0] word3 = report[127:96];
    status.terminal      = int'(word0[RW0_TERMINAL_LSB+:TERMINAL_W]);
    status.slot          = int'(word0[RW0_SLOT_LSB+:SLOT_INDEX_W]);
    status.carrier       = int'(word1[RW1_CARRIER_LSB+:CARRIER_W]);
    status.outcome       = rbd_outcome_e'(word1[RW1_OUTCOME_LSB+:3]);
    status.reason        = rbd_reason_e'(word1[RW1_REASON_LSB+:5]);
    status.iterations    = int'(word1[RW1_ITER_LSB+:ITER_W]);
    status.payload_bytes = 0;
    status.reserved_set  = 1'b0;
    status.slips         = int'(word1[RW1_SLIPS_LSB+:SLIPS_W]);
    status.esn0_db       = real'($signed(word2[RW2_ESN0_LSB+:16])) / 256.0;
    status.freq          = real'($signed(word2[RW2_FREQ_LSB+:16])) / 65536.0;
    status.timing        = real'($signed(word3[RW3_TIMING_LSB+:16])) / 256.0;
    status.power_db      = real'($signed(word3[RW3_POWER_LSB+:16])) / 256.0;
    status.measured      = {word2, word3} != '0;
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
  // Reference model result
  // ==========================================================================

  typedef struct {
    int  outcome;
    int  iterations;
    real freq;
    real timing;
    real esn0_db;
    real power_db;
    bit  power_known;
  } model_t;

  // Standard deviations at the model's Es/N0 over the 64 preamble symbols,
  // frequency in turns per symbol and timing in samples
  function automatic real linear_esn0(real esn0_db);
    return 10.0 ** ((esn0_db < ESN0_LOWEST_DB ? ESN0_LOWEST_DB : esn0_db) / 10.0);
  endfunction

  function automatic real freq_sigma(real esn0_db);
    real n = PREAMBLE_LENGTH;
    return $sqrt(3.0 / (2.0 * PI * PI * n * (n * n - 1.0) * linear_esn0(esn0_db)));
  endfunction

  function automatic real timing_sigma(real esn0_db);
    return 2.0 * $sqrt(1.0 / (8.0 * PI * PI * TIMING_XI * PREAMBLE_LENGTH * linear_esn0(esn0_db)));
  endfunction

  function automatic real esn0_sigma_db(real esn0_db);
    real rho = linear_esn0(esn0_db);
    return 10.0 / $ln(10.0) * $sqrt((2.0 + 1.0 / rho) / PREAMBLE_LENGTH);
  endfunction

  // Amplitude from the preamble correlation, in dB of power
  function automatic real power_sigma_db(real esn0_db);
    return 20.0 / $ln(10.0) * $sqrt(1.0 / (2.0 * PREAMBLE_LENGTH * linear_esn0(esn0_db)));
  endfunction

  function automatic real abs_real(real value);
    return value < 0.0 ? -value : value;
  endfunction

  // ==========================================================================
  // Scoreboard
  // ==========================================================================

  class scoreboard;
    expect_t expected             [           $];
    int      stream_outcomes[int];
    int      stream_reasons[int];
    int      fifo_outcomes[int];
    int      fifo_reasons[int];
    status_t stream_status[int];
    status_t fifo_status[int];
    model_t  model_results[int];
    int      outcome_count        [NUM_OUTCOMES];
    int      errors;
    int      decoded_wrong;
    longint  largest_latency;
    int      latency_count;
    int      model_allowance;
    int      model_mismatches;
    int      fields_checked;
    int      power_checked;
    int      slip_differences;
    int      slips_sent[int];
    real     worst_share[string];
    real     largest_high_esn0_gap;
    string   name;

    function new(string name);
      this.name        = name;
      errors           = 0;
      decoded_wrong    = 0;
      largest_latency  = 0;
      latency_count    = 0;
      model_allowance  = 0;
      model_mismatches = 0;
      fields_checked   = 0;
      power_checked    = 0;
      slip_differences = 0;
      largest_high_esn0_gap = 0.0;
      foreach (outcome_count[i]) outcome_count[i] = 0;
    endfunction

    function void error(string message);
      $display("%s ERROR: %s", name, message);
      errors++;
    endfunction

    // Largest difference seen for a report field, as a share of its limit
    function void note_share(string field, real difference, real limit);
      real share = abs_real(difference) / limit;
      if (!worst_share.exists(field) || share > worst_share[field]) worst_share[field] = share;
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
      stream_status[index]   = status;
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
      if (expected[index].end_clock >= 0) begin
        if (latency_count == 0 || latency > largest_latency) largest_latency = latency;
        latency_count++;
        if (latency > OUTCOME_BOUND_CLOCKS)
          entry_error(index, $sformatf("outcome %0d clocks after the burst end", latency));
      end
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
        fifo_status[index]   = status;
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
        else if (check_fifo && fifo_status[i].iterations != stream_status[i].iterations)
          entry_error(i, "FIFO and stream iterations differ");
      end
    endfunction

    // Outcome, reason and report fields of one entry against the model
    function void check_model(int index, model_t model);
      int      outcome = outcome_of(index);
      int      reason = reason_of(index);
      int      expected_reason;
      int      expected_slips;
      status_t report;
      real     limit;
      real     expected_iterations;

      model_results[index] = model;
      if (outcome < 0) return;
      if (outcome == int'(OUT_LATE) || outcome == int'(OUT_MEM_ERROR)) begin
        entry_error(index, $sformatf("outcome %0d reason %0d, model outcome %0d", outcome, reason,
                                     model.outcome));
        return;
      end
      if (outcome != model.outcome) begin
        model_mismatches++;
        report = fifo_status.exists(index) ? fifo_status[index] : stream_status[index];
        $display("%s: terminal %0d outcome %0d, model %0d, slips %0d, Es/N0 %.2f dB, model %.2f dB",
                 name, expected[index].terminal, outcome, model.outcome, report.slips,
                 report.esn0_db, model.esn0_db);
        return;
      end

      // Reason of each outcome the model can give
      case (outcome)
        int'(OUT_NO_BURST):      expected_reason = int'(RSN_DETECT);
        int'(OUT_NOT_CONVERGED): expected_reason = int'(RSN_ITER_MAX);
        default:                 expected_reason = int'(RSN_NONE);
      endcase
      if (reason != expected_reason)
        entry_error(index, $sformatf("reason %0d, expected %0d", reason, expected_reason));

      if (!fifo_status.exists(index)) return;
      report = fifo_status[index];

      // No burst reaches neither the estimator nor the demapper
      if (outcome == int'(OUT_NO_BURST)) begin
        if (report.esn0_db != 0.0 || report.power_db != 0.0 || report.timing != 0.0)
          entry_error(index, "measurements reported for no burst");
        return;
      end
      fields_checked++;

      // Es/N0
      limit = ESN0_SIGMAS * esn0_sigma_db(model.esn0_db);
      if (model.esn0_db <= ESN0_CHECK_LIMIT_DB) begin
        note_share("esn0", report.esn0_db - model.esn0_db, limit);
        if (abs_real(report.esn0_db - model.esn0_db) > limit)
          entry_error(index, $sformatf("Es/N0 %.2f dB, model %.2f dB, limit %.2f dB", report.esn0_db,
                                       model.esn0_db, limit));
      end else begin
        if (abs_real(report.esn0_db - model.esn0_db) > largest_high_esn0_gap)
          largest_high_esn0_gap = abs_real(report.esn0_db - model.esn0_db);
        if (report.esn0_db < ESN0_FLOOR_DB)
          entry_error(index, $sformatf("Es/N0 %.2f dB, model %.2f dB", report.esn0_db,
                                       model.esn0_db));
      end

      // Power, when the entry's plan amplitude is known
      if (model.power_known) begin
        power_checked++;
        limit = POWER_SIGMAS * power_sigma_db(model.esn0_db) + POWER_EXTRA_DB;
        note_share("power", report.power_db - model.power_db, limit);
        if (abs_real(report.power_db - model.power_db) > limit)
          entry_error(index, $sformatf("power %.2f dB, model %.2f dB, limit %.2f dB",
                                       report.power_db, model.power_db, limit));
      end

      // Slips against those sent, zero unless the test names them
      expected_slips = slips_sent.exists(index) ? slips_sent[index] : 0;
      if (int'(report.slips) != expected_slips) begin
        slip_differences++;
        entry_error(index, $sformatf("%0d slips, %0d sent", report.slips, expected_slips));
      end

      // Frequency
      limit = FREQ_SIGMAS * freq_sigma(model.esn0_db) + FREQ_EXTRA_LSB / 65536.0;
      note_share("frequency", report.freq - model.freq, limit);
      if (abs_real(report.freq - model.freq) > limit)
        entry_error(index, $sformatf("frequency %.5f, model %.5f, limit %.5f turns per symbol",
                                     report.freq, model.freq, limit));

      // Timing
      limit = TIMING_SIGMAS * timing_sigma(model.esn0_db) + TIMING_EXTRA_SAMPLES;
      note_share("timing", report.timing - model.timing, limit);
      if (abs_real(report.timing - model.timing) > limit)
        entry_error(index, $sformatf("timing %.3f, model %.3f, limit %.3f samples",
                                     report.timing, model.timing, limit));

      // Iterations of a decoded burst
      if (outcome == int'(OUT_DECODED)) begin
        expected_iterations = real'(model.iterations);
        limit = ITER_EXTRA + ITER_SHARE * expected_iterations;
        if (report.iterations == 0 || abs_real(real'(report.iterations) - expected_iterations) > limit)
          entry_error(index, $sformatf("%0d iterations, model %0d", report.iterations,
                                       model.iterations));
      end
    endfunction

    // Disagreements with the model beyond the test's allowance
    function void check_model_allowance();
      if (model_mismatches > model_allowance)
        error($sformatf("%0d outcomes differ from the model, %0d allowed", model_mismatches,
                        model_allowance));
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
      $display("%s: model disagreements %0d, reports checked %0d, power checked %0d", name,
               model_mismatches, fields_checked, power_checked);
      if (fields_checked != 0)
        $display("%s: slip counts differing from those sent %0d", name, slip_differences);
      if (largest_high_esn0_gap > 0.0)
        $display("%s: largest Es/N0 difference above 20 dB %.2f dB, not limited", name,
                 largest_high_esn0_gap);
      foreach (worst_share[field])
        $display("%s: largest %s difference %.2f of its limit", name, field, worst_share[field]);
      $display("largest outcome latency %0d clocks", largest_latency);
    endfunction
  endclass

endpackage
