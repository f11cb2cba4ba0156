// ============================================================================
// tb_top_region_reuse.sv : short bursts in LLR regions of longer ones
// ============================================================================

module tb_top_region_reuse;

  import rbd_pkg::*;
  import rbd_env_pkg::*;

  localparam int SLOTS = 4;
  localparam int SLOT_CLOCKS = 57_600;
  localparam int TAIL_CLOCKS = 30_000;
  localparam logic [15:0] CARRIERS = 16'h00FF;

  // Each carrier sends a long 64-byte burst at rate 1/3 and then three
  // 32-byte bursts at rate 4/5, whose transmitted end lies far below the
  // long burst's. A short burst that takes a region last held by a long one
  // finds the long burst's LLRs past its own end.
  localparam int LONG_BYTES = 64;
  localparam int LEAST_REUSES = 4;
  localparam int CHUNK = 8;

  // Set when +TEST names this test
  bit chosen = test_chosen("top_region_reuse");

  // Every stage must equal the fixed twin's
  initial if (chosen) env.exact_stages = STAGES_ALL;

  `include "rbd_recovery_tasks.svh"

  // ==========================================================================
  // Code parameters
  // ==========================================================================

  localparam int NUM_LIFTS = 18;
  localparam int LIFTS[NUM_LIFTS] = '{
      36, 40, 44, 48, 52, 56, 60, 64, 72, 80, 88, 96, 104, 112, 120, 128, 144, 160
  };

  typedef struct {
    int qm;
    int zc;
    int k_prime;
    int filler;
    int ncb;
    int e;
  } code_t;

  function automatic code_t code_of(int index);
    code_t code;
    int    kb;
    code.qm      = env.sb.expected[index].modulation + 2;
    code.k_prime = 8 * env.sb.expected[index].payload_bytes + 16;
    kb           = code.k_prime > 640 ? 10 : code.k_prime > 560 ? 9 : code.k_prime > 192 ? 8 : 6;
    code.zc      = 0;
    foreach (LIFTS[n]) begin
      if (code.zc == 0 && kb * LIFTS[n] >= code.k_prime) code.zc = LIFTS[n];
    end
    code.filler = 10 * code.zc - code.k_prime;
    code.ncb    = 50 * code.zc;
    code.e      = code.qm * env.sb.expected[index].data_symbols;
    return code;
  endfunction

  // Circular-buffer position of each transmitted bit, filler skipped
  function automatic void positions_of(code_t code, ref int position[$]);
    int first_filler = code.k_prime - 2 * code.zc;
    int p = 0;
    position.delete();
    while (position.size() < code.e) begin
      if (p < first_filler || p >= first_filler + code.filler) position.push_back(p);
      p = (p + 1) % code.ncb;
    end
  endfunction

  // ==========================================================================
  // LLR regions, demapper output and decoder input
  // ==========================================================================

  typedef logic signed [CH_LLR_W-1:0] llr_t;

  int   last_owner[int];
  int   llr_region[int];
  int   previous_owner[int];
  llr_t demapped[int][$];
  int   load_rows[int][$];
  llr_t loaded[int][int];

  always @(posedge env.clk) if (chosen) begin
    int index;
    int row;
    if (env.rst_n) begin
      if (env.dut.region_event_valid && env.dut.region_event.grant &&
          env.dut.region_event.region.pool == POOL_LLR) begin
        index = index_from_tag(env.dut.region_event.region.tag);
        if (index >= 0) begin
          llr_region[index] = int'(env.dut.region_event.region.region);
          previous_owner[index] = last_owner.exists(llr_region[index]) ? last_owner[llr_region[index]] : -1;
          last_owner[llr_region[index]] = index;
        end
      end

      // Demapper beats, one data symbol each, b0 in llr[0]
      if (env.dut.llr_valid && env.dut.llr_ready) begin
        index = index_from_tag(env.dut.llr.tag);
        if (index >= 0) begin
          for (int bit_index = 0; bit_index < env.sb.expected[index].modulation + 2; bit_index++)
            demapped[index].push_back(llr_t'(env.dut.llr.llr[bit_index]));
        end
      end

      // Loader rows, answered in request order
      if (env.dut.load_req_valid && env.dut.load_req_ready) begin
        index = index_from_tag(env.dut.load_req.tag);
        if (index >= 0) load_rows[index].push_back(int'(env.dut.load_req.row));
      end
      if (env.dut.load_rsp_valid) begin
        index = index_from_tag(env.dut.load_rsp.tag);
        if (index >= 0 && load_rows[index].size() != 0) begin
          row = load_rows[index].pop_front();
          for (int lane = 0; lane < LOAD_LLRS; lane++)
            loaded[index][LOAD_LLRS*row+lane] = llr_t'(env.dut.load_rsp.llr[lane]);
        end
      end
    end
  end

  // ==========================================================================
  // Decoder input of one burst
  // ==========================================================================

  // Transmitted positions must hold the demapped LLRs, and the rest of the
  // last chunk zeros. Positions past the chunk are counted when they still
  // hold a nonzero LLR, which the decoder must load as zero.
  function automatic void check_input(int index, output int stale);
    code_t code = code_of(index);
    int    position[$];
    int    data_symbols = env.sb.expected[index].data_symbols;
    int    bit_index;
    int    mismatches = 0;
    int    end_position;
    int    chunk_end;

    stale = 0;
    positions_of(code, position);
    if (demapped[index].size() != code.e) begin
      env.sb.entry_error(index, $sformatf("%0d LLRs demapped, expected %0d", demapped[index].size(),
                                          code.e));
      return;
    end
    for (int k = 0; k < code.e; k++) begin

      // Bit e(k) rides in symbol k mod D as its bit k div D
      bit_index = (k % data_symbols) * code.qm + k / data_symbols;
      if (!loaded[index].exists(position[k])) begin
        env.sb.entry_error(index, $sformatf("position %0d never loaded", position[k]));
        return;
      end
      if (loaded[index][position[k]] != demapped[index][bit_index]) begin
        if (mismatches < 4)
          $display("terminal %0d position %0d: loaded %0d, demapped %0d",
                   env.sb.expected[index].terminal, position[k], loaded[index][position[k]],
                   demapped[index][bit_index]);
        mismatches++;
      end
    end
    if (mismatches != 0)
      env.sb.entry_error(index, $sformatf("%0d loaded LLRs differ from the demapper", mismatches));

    end_position = position[code.e-1] + 1;
    chunk_end    = ((end_position + CHUNK - 1) / CHUNK) * CHUNK;
    foreach (loaded[index][p]) begin
      if (p < end_position || loaded[index][p] == 0) continue;
      if (p < chunk_end) env.sb.entry_error(index, $sformatf("position %0d not zeroed", p));
      else stale++;
    end
  endfunction

  // ==========================================================================
  // Test
  // ==========================================================================

  initial if (chosen) begin
    string case_dir;
    int    reuses = 0;
    int    stale;
    int    owner;
    int    own_end[$];
    int    owner_end[$];

    bring_up(case_dir, CARRIERS, 100, SLOTS * SLOT_CLOCKS + 4 * TAIL_CLOCKS);

    // Traffic, with the status FIFO drained as it fills
    start_case(case_dir);
    env.start_status_service();
    env.wait_outcomes(SLOTS * SLOT_CLOCKS + TAIL_CLOCKS);
    env.stop_status_service();

    // Short bursts in regions last held by a long burst
    foreach (env.sb.expected[i]) begin
      env.sb.expect_outcome(i, OUT_DECODED);
      if (env.sb.expected[i].payload_bytes == LONG_BYTES || !previous_owner.exists(i)) continue;
      owner = previous_owner[i];
      if (owner < 0 || env.sb.expected[owner].payload_bytes != LONG_BYTES) continue;
      reuses++;
      check_input(i, stale);
      positions_of(code_of(i), own_end);
      positions_of(code_of(owner), owner_end);
      $display("terminal %0d: LLR region %0d after terminal %0d, ends at %0d against %0d, %0d positions loaded, %0d nonzero past its end",
               env.sb.expected[i].terminal, llr_region[i], env.sb.expected[owner].terminal,
               own_end[$] + 1, owner_end[$] + 1, loaded[i].num(), stale);
    end
    $display("%0d short bursts reused a long burst's region", reuses);
    if (reuses < LEAST_REUSES) env.sb.error("too few regions reused from a long burst");

    env.check_against_model(MODEL_FIXED);
    close_test(CARRIERS);
  end

endmodule
