// ============================================================================
// rbd_equiv_est_taps.sv : estimator taps state against the M66 check's model
// ============================================================================

module rbd_equiv_est_taps
  import rbd_pkg::*;
  import rbd_detect_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                hit_valid,
    output logic                                hit_ready,
    input  rbd_det_hit_t                        hit,
    output logic                                store_rd_en,
    output logic         [STORE_ADDR_W-1:0]     store_rd_addr,
    input  logic         [ RING_WORD_W-1:0]     store_rd_data,
    input  logic                                store_rd_error,
    output logic                                release_valid,
    output logic                                release_bank,
    input  logic                                kill_valid,
    input  rbd_kill_t                           kill,
    output logic                                est_valid,
    input  logic                                est_ready,
    output rbd_est_t                            est,
    output logic                                detected_valid,
    output rbd_detected_t                       detected,
    output logic                                metric_valid,
    input  logic                                metric_ready,
    output rbd_metric_t                         metric,
    output logic                                claim_valid,
    input  logic                                claim_ready,
    output rbd_claim_t                          claim
);

  rbd_preamble_est u_est (.*);

  // ==========================================================================
  // Taps state seen by the tap correlator
  // ==========================================================================

  logic setup;
  logic run;
  logic done;
  logic past_valid = 1'b0;
  logic past_setup;
  logic past_run;
  logic past_done;

  assign setup = u_est.u_tap_corr.setup;
  assign run   = u_est.u_tap_corr.run;
  assign done  = u_est.u_tap_corr.done;

  always_ff @(posedge clk) begin
    past_valid <= 1'b1;
    past_setup <= setup;
    past_run   <= run;
    past_done  <= done;
  end

  // The model of rbd_equiv_tap_corr_pair.sv: reset and idle lead to set-up,
  // set-up to run, and a run lasts until done and then goes back to idle
  always_comb begin
    if (!past_valid) assume (!rst_n);
    assert (!(setup && run));
    if (!rst_n) assert (!setup && !run);
    if (past_valid && rst_n) begin
      if (past_setup) assert (run);
      if (past_run && !past_done) assert (run);
      if (past_run && past_done) assert (!run && !setup);
      if (run && !past_run) assert (past_setup);
    end
  end

endmodule
