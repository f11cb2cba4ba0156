// ============================================================================
// tb_crc_framer.sv : CRC framer against py3gpp codewords
// ============================================================================

module tb_crc_framer;
  import rbd_pkg::*;

  // ==========================================================================
  // Case files
  // ==========================================================================

  localparam int NUM_CASES = 160;
  localparam int SLOT_BEATS = 32;
  localparam int SLOT_BYTES = 192;
  localparam int RESET_CASE = 40;
  localparam int WATCHDOG_CLOCKS = 100000;
  localparam int RUN_WORDS = 40;

  localparam int KIND_DECODED = 0;
  localparam int KIND_CRC_FAIL = 1;
  localparam int KILL_NONE = 0;
  localparam int KILL_IN_BEATS = 1;
  localparam int KILL_CLAIM_WAIT = 2;
  localparam int KILL_AT_CLAIM = 3;

  logic [31:0] info   [             NUM_CASES];
  logic [63:0] beats  [NUM_CASES * SLOT_BEATS];
  logic [ 7:0] payload[NUM_CASES * SLOT_BYTES];

  function automatic int case_bytes(int index);
    return int'(info[index][7:0]);
  endfunction

  function automatic int case_kind(int index);
    return int'(info[index][9:8]);
  endfunction

  function automatic int case_kill(int index);
    return int'(info[index][17:16]);
  endfunction

  function automatic int case_beats(int index);
    return (8 * case_bytes(index) + CRC_BITS + 63) / 64;
  endfunction

  function automatic rbd_tag_t case_tag(int index);
    rbd_tag_t tag;
    tag.ctx = CTX_W'(index);
    tag.gen = GEN_W'(index / 64 + 1);
    return tag;
  endfunction

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic                    dec_valid;
  logic                    dec_ready;
  rbd_dec_beat_t           dec;
  logic                    kill_valid;
  rbd_kill_t               kill;
  logic                    issued_valid;
  rbd_kill_t               issued;
  logic                    first_beat_kill;
  logic                    claim_valid;
  logic                    claim_ready;
  logic                    claim_committed;
  rbd_claim_t              claim;
  logic                    stream_full;
  logic                    status_valid;
  logic                    status_ready;
  rbd_status_beat_t        status;
  logic                    m_axis_tvalid;
  logic                    m_axis_tready;
  logic             [63:0] m_axis_tdata;
  logic             [ 7:0] m_axis_tkeep;
  logic                    m_axis_tlast;
  logic             [ 0:0] m_axis_tuser;

  rbd_crc_framer u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .dec_valid    (dec_valid),
      .dec_ready    (dec_ready),
      .dec          (dec),
      .kill_valid   (kill_valid),
      .kill         (kill),
      .claim_valid  (claim_valid),
      .claim_ready  (claim_ready),
      .claim_committed(claim_committed),
      .claim        (claim),
      .stream_full  (stream_full),
      .status_valid (status_valid),
      .status_ready (status_ready),
      .status       (status),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tuser (m_axis_tuser)
  );

  // ==========================================================================
  // Scoreboard state
  // ==========================================================================

  int          errors = 0;
  int          dec_case;
  int          dec_beat;
  int          last_case;
  bit          killed            [NUM_CASES];
  bit          killed_at_first   [NUM_CASES];
  bit          dropped           [NUM_CASES];
  int          committed_case;
  bit          claimed           [NUM_CASES];

  // Status words waiting for the framer, and case index or -1 beside each
  logic [63:0] status_queue      [        $];
  int          status_case       [        $];
  // Status words the framer took, in output order
  logic [63:0] sent_queue        [        $];
  int          sent_case         [        $];
  int          out_beat;

  int          count_decoded = 0;
  int          count_fail = 0;
  int          count_killed = 0;
  int          count_extra = 0;
  int          count_packets = 0;
  int          cycles = 0;
  bit          extras_on = 1'b1;

  // Run of status words with the stream always ready
  bit          run_phase = 1'b0;
  int          run_beats = 0;
  int          run_first_clock;
  int          run_last_clock;

  function automatic logic [63:0] make_status(int index, rbd_outcome_e outcome, rbd_reason_e reason,
                                              int bytes);
    logic [63:0] word = '0;
    word[SW_SLOT_LSB+:16]     = 16'(index);
    word[SW_TERMINAL_LSB+:16] = 16'(index * 7);
    word[SW_CARRIER_LSB+:4]   = 4'(index);
    word[SW_OUTCOME_LSB+:3]   = outcome;
    word[SW_REASON_LSB+:5]    = reason;
    word[SW_BYTES_LSB+:8]     = 8'(bytes);
    return word;
  endfunction

  task automatic fail(string message);
    errors++;
    $display("ERROR %0t: %s", $time, message);
    if (errors > 10) $fatal(1, "too many errors");
  endtask

  // ==========================================================================
  // Decoder and context manager model
  // ==========================================================================

  // A kill planned for beat 0 is driven in the clock in which the first beat
  // is taken, and an issued kill that meets it is offered again a clock later
  assign first_beat_kill = dec_valid && dec_ready && dec.first && dec_case < last_case &&
      case_kill(dec_case) == KILL_IN_BEATS && info[dec_case][23:18] == '0;
  assign kill_valid = issued_valid || first_beat_kill;
  assign kill.tag = first_beat_kill ? dec.tag : issued.tag;

  // A claim is committed unless its burst was killed, and some claims of
  // decoded bursts are dropped as if their burst had already ended unseen
  always_comb begin
    committed_case  = int'(claim.tag.ctx) + 64 * (int'(claim.tag.gen) - 1);
    claim_committed = 1'b0;
    if (claim_valid && claim_ready && committed_case >= 0 && committed_case < NUM_CASES) begin
      claim_committed = !killed[committed_case] && !dropped[committed_case];
    end
  end

  // Kills follow each case's plan. The claim port stalls to open a window
  // before the handshake, and never takes a claim in its first clock.
  int claim_case;
  int wait_clocks;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_beat    = 0;
      wait_clocks = 0;
      dec_valid   <= (dec_case < last_case);
      dec         <= '0;
      claim_ready <= 1'b0;
      issued_valid <= 1'b0;
      issued      <= '0;
      if (dec_case < last_case) dec <= make_beat(dec_case, 0);
    end else begin
      if (first_beat_kill) begin
        killed[dec_case]          = 1'b1;
        killed_at_first[dec_case] = 1'b1;
        count_killed++;
        status_queue.push_back(make_status(dec_case, OUT_LATE, RSN_WATCHDOG, 0));
        status_case.push_back(-1);
      end
      if (!first_beat_kill) issued_valid <= 1'b0;

      // Beat handshake
      if (dec_valid && dec_ready) begin
        dec_beat++;
        if (case_kill(dec_case) == KILL_IN_BEATS && dec_beat == int'(info[dec_case][23:18])) begin
          issue_kill(dec_case);
        end
        if (dec_beat == case_beats(dec_case)) begin
          dec_case++;
          dec_beat = 0;
        end
      end

      // The decoder drops the rest of a killed block, except after a kill in
      // the clock of its first beat, which it is taken to have missed
      if (dec_case < last_case && killed[dec_case] && !killed_at_first[dec_case] &&
          dec_beat > 0) begin
        dec_case++;
        dec_beat = 0;
        dec_valid <= 1'b0;
      end else if (!(dec_valid && !dec_ready)) begin
        dec_valid <= (dec_case < last_case) && ($urandom_range(0, 3) != 0);
      end
      if (dec_case < last_case) dec <= make_beat(dec_case, dec_beat);

      // Claim handshake and commit
      if (claim_valid && claim_ready) begin
        claim_case = int'(claim.tag.ctx) + 64 * (int'(claim.tag.gen) - 1);
        if (claim_case < 0 || claim_case >= NUM_CASES || claimed[claim_case]) begin
          fail($sformatf("claim for an unexpected tag %p", claim.tag));
        end else begin
          claimed[claim_case] = 1'b1;
          check_claim(claim_case);
          if (!killed[claim_case] && !dropped[claim_case]) begin
            status_queue.push_back(make_status(
                                   claim_case,
                                   claim.outcome,
                                   claim.reason,
                                   (claim.outcome == OUT_DECODED) ? case_bytes(
                                       claim_case) : 0
                                   ));
            status_case.push_back(claim_case);
          end
        end
      end

      // Claim port
      claim_ready <= claim_valid && ($urandom_range(0, 2) != 0);
      if (claim_valid && !(claim_valid && claim_ready)) begin
        claim_case = int'(claim.tag.ctx) + 64 * (int'(claim.tag.gen) - 1);
        if (claim_case < NUM_CASES && !killed[claim_case]) begin
          case (case_kill(
              claim_case
          ))
            KILL_CLAIM_WAIT: begin
              claim_ready <= 1'b0;
              wait_clocks++;
              if (wait_clocks == 3) begin
                issue_kill(claim_case);
                wait_clocks = 0;
              end
            end
            KILL_AT_CLAIM: begin
              claim_ready <= 1'b1;
              issue_kill(claim_case);
            end
            default: ;
          endcase
        end
      end
    end
  end

  function automatic rbd_dec_beat_t make_beat(int index, int beat);
    rbd_dec_beat_t value = '0;
    value.tag        = case_tag(index);
    value.data       = beats[index*SLOT_BEATS+beat];
    value.first      = beat == 0;
    value.last       = beat == case_beats(index) - 1;
    value.converged  = case_kind(index) != 2;
    value.reason     = rbd_reason_e'(info[index][14:10]);
    value.iterations = ITER_W'(index);
    value.k_prime    = KBITS_W'(8 * case_bytes(index) + CRC_BITS);
    return value;
  endfunction

  // A watchdog kill commits late, which reaches the stream as a status word
  task automatic issue_kill(int index);
    issued_valid <= 1'b1;
    issued.tag   <= case_tag(index);
    killed[index] = 1'b1;
    count_killed++;
    status_queue.push_back(make_status(index, OUT_LATE, RSN_WATCHDOG, 0));
    status_case.push_back(-1);
  endtask

  task automatic check_claim(int index);
    rbd_outcome_e outcome;
    rbd_reason_e  reason;
    outcome = (case_kind(index) == 2) ?
        OUT_NOT_CONVERGED : (case_kind(index) == KIND_CRC_FAIL) ? OUT_CRC_FAIL : OUT_DECODED;
    reason = (case_kind(index) == 2) ? rbd_reason_e'(info[index][14:10]) : RSN_NONE;
    if (claim.outcome != outcome || claim.reason != reason) begin
      fail($sformatf(
           "case %0d claimed %s/%s, expected %s/%s",
           index,
           claim.outcome.name(),
           claim.reason.name(),
           outcome.name(),
           reason.name()
           ));
    end
    if (case_kill(index) == KILL_IN_BEATS) fail($sformatf("case %0d claimed after kill", index));
  endtask

  // ==========================================================================
  // Report queue model
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_valid <= 1'b0;
      status       <= '0;
    end else begin
      if (status_valid && status_ready) begin
        sent_queue.push_back(status_queue.pop_front());
        sent_case.push_back(status_case.pop_front());
        status_valid <= 1'b0;
      end

      // Status-only outcomes of other slots
      if (extras_on && !run_phase && $urandom_range(0, 59) == 0) begin
        status_queue.push_back(make_status(
                               1000 + count_extra,
                               rbd_outcome_e'($urandom_range(
                                   2, 5
                               )),
                               rbd_reason_e'($urandom_range(
                                   1, 21
                               )),
                               0
                               ));
        status_case.push_back(-1);
        count_extra++;
      end

      if (!(status_valid && !status_ready) && status_queue.size() > 0 &&
          (run_phase || $urandom_range(0, 2) != 0)) begin
        status_valid <= 1'b1;
        status.word  <= status_queue[0];
        status.tag   <= (status_case[0] >= 0) ? case_tag(status_case[0]) : rbd_tag_t'('0);
      end
    end
  end

  // Stream queue level seen by the decoder, high in bursts
  int full_clocks;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_full <= 1'b0;
      full_clocks = 0;
    end else begin
      if (dec_valid && dec_ready && dec.first && stream_full) fail("block started while full");
      if (full_clocks > 0) full_clocks--;
      else if (!run_phase && $urandom_range(0, 199) == 0) full_clocks = $urandom_range(1, 60);
      stream_full <= full_clocks > 0;
    end
  end

  // ==========================================================================
  // Output checker
  // ==========================================================================

  logic [63:0] expect_data;
  logic [ 7:0] expect_keep;
  bit          expect_last;
  int          index_now;
  int          payload_beats;
  int          lanes;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axis_tready <= 1'b0;
      out_beat = 0;
    end else begin
      if (m_axis_tvalid && m_axis_tready) begin
        if (sent_queue.size() == 0) begin
          fail("output beat with no status word taken");
        end else begin
          index_now     = sent_case[0];
          payload_beats = 0;
          if (sent_queue[0][SW_OUTCOME_LSB+:3] == OUT_DECODED) begin
            payload_beats = (case_bytes(index_now) + 7) / 8;
          end
          expect_data = '0;
          expect_keep = '0;
          if (out_beat < payload_beats) begin
            lanes = case_bytes(index_now) - 8 * out_beat;
            for (int lane = 0; lane < 8; lane++) begin
              if (lane < lanes) begin
                expect_keep[lane]      = 1'b1;
                expect_data[8*lane+:8] = payload[index_now*SLOT_BYTES+8*out_beat+lane];
              end
            end
            expect_last = 1'b0;
          end else begin
            expect_data = sent_queue[0];
            expect_keep = '1;
            expect_last = 1'b1;
          end
          for (int lane = 0; lane < 8; lane++) begin
            if (expect_keep[lane] && m_axis_tdata[8*lane+:8] != expect_data[8*lane+:8]) begin
              fail($sformatf(
                   "packet %0d beat %0d lane %0d: %02x, expected %02x",
                   count_packets,
                   out_beat,
                   lane,
                   m_axis_tdata[8*lane+:8],
                   expect_data[8*lane+:8]
                   ));
            end
          end
          if (m_axis_tkeep != expect_keep || m_axis_tlast != expect_last ||
              m_axis_tuser[0] != expect_last) begin
            fail($sformatf(
                 "packet %0d beat %0d: keep %02x last %0d user %0d, expected %02x %0d",
                 count_packets,
                 out_beat,
                 m_axis_tkeep,
                 m_axis_tlast,
                 m_axis_tuser,
                 expect_keep,
                 expect_last
                 ));
          end
          out_beat++;
          if (run_phase) begin
            if (run_beats == 0) run_first_clock = cycles;
            run_last_clock = cycles;
            run_beats++;
          end
          if (expect_last) begin
            if (payload_beats > 0) count_decoded++;
            count_packets++;
            out_beat = 0;
            void'(sent_queue.pop_front());
            void'(sent_case.pop_front());
          end
        end
      end
      m_axis_tready <= run_phase || ($urandom_range(0, 3) != 0);
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================

  function automatic int expected_decoded(int first, int last);
    int count = 0;
    for (int index = first; index < last; index++) begin
      if (case_kind(index) == KIND_DECODED && case_kill(index) == KILL_NONE && !dropped[index]) begin
        count++;
      end
    end
    return count;
  endfunction

  function automatic int dropped_count(int first, int last);
    int count = 0;
    for (int index = first; index < last; index++) if (dropped[index]) count++;
    return count;
  endfunction

  always @(posedge clk) begin
    cycles++;
    if (cycles > WATCHDOG_CLOCKS) $fatal(1, "watchdog: case %0d", dec_case);
  end

  initial begin
    string case_dir;
    if (!$value$plusargs("CASE_DIR=%s", case_dir)) $fatal(1, "no +CASE_DIR");
    $readmemh({case_dir, "/info.hex"}, info);
    $readmemh({case_dir, "/beats.hex"}, beats);
    $readmemh({case_dir, "/payload.hex"}, payload);
    for (int index = 0; index < NUM_CASES; index++) begin
      dropped[index] = case_kind(index) == KIND_DECODED && case_kill(index) == KILL_NONE &&
          $urandom_range(0, 7) == 0;
    end

    // Traffic, then reset in the middle of it
    dec_case  = 0;
    last_case = RESET_CASE;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    wait (dec_case >= RESET_CASE / 2);
    repeat ($urandom_range(1, 20)) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    status_queue.delete();
    status_case.delete();
    sent_queue.delete();
    sent_case.delete();
    count_decoded = 0;
    count_packets = 0;
    count_extra   = 0;

    // The first beat is offered in the first clock after reset
    dec_case      = RESET_CASE;
    last_case     = NUM_CASES;
    @(negedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Extra words stop once the last block is in, so that none is in flight at the check
    wait (dec_case >= NUM_CASES);
    extras_on = 1'b0;
    while (!(status_queue.size() == 0 && sent_queue.size() == 0 && !m_axis_tvalid &&
             !claim_valid)) begin
      @(posedge clk);
    end
    repeat (50) @(posedge clk);
    if (sent_queue.size() != 0 || status_queue.size() != 0) fail("status words left over");

    if (count_decoded != expected_decoded(RESET_CASE, NUM_CASES)) begin
      fail($sformatf(
           "%0d payloads, expected %0d", count_decoded, expected_decoded(RESET_CASE, NUM_CASES)));
    end
    for (int index = RESET_CASE; index < NUM_CASES; index++) begin
      if (!killed[index] && !claimed[index]) fail($sformatf("case %0d never claimed", index));
    end

    if (dropped_count(RESET_CASE, NUM_CASES) == 0) fail("no claim was dropped");

    $display("packets %0d, payloads %0d, kills %0d, dropped claims %0d, extra status words %0d",
             count_packets, count_decoded, count_killed, dropped_count(RESET_CASE, NUM_CASES),
             count_extra);

    // Back-to-back status words with m_axis_tready high in every clock
    @(negedge clk);
    run_phase = 1'b1;
    while (!(status_queue.size() == 0 && sent_queue.size() == 0 && !m_axis_tvalid)) begin
      @(negedge clk);
    end
    repeat (2) @(negedge clk);
    count_packets = 0;
    run_beats     = 0;
    for (int word = 0; word < RUN_WORDS; word++) begin
      status_queue.push_back(make_status(
                             2000 + word,
                             rbd_outcome_e'($urandom_range(2, 5)),
                             rbd_reason_e'($urandom_range(1, 21)),
                             0
                             ));
      status_case.push_back(-1);
    end
    while (!(status_queue.size() == 0 && sent_queue.size() == 0 && !m_axis_tvalid)) begin
      @(posedge clk);
    end
    repeat (10) @(posedge clk);
    if (count_packets != RUN_WORDS) begin
      fail($sformatf("run: %0d packets, expected %0d", count_packets, RUN_WORDS));
    end
    if (run_beats != RUN_WORDS || run_last_clock - run_first_clock != RUN_WORDS - 1) begin
      fail($sformatf(
           "run: %0d beats in %0d clocks, expected one a clock",
           run_beats,
           run_last_clock - run_first_clock + 1
           ));
    end
    $display("run of %0d status words: %0d beats in %0d clocks", RUN_WORDS, run_beats,
             run_last_clock - run_first_clock + 1);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
