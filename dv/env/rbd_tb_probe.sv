// ============================================================================
// rbd_tb_probe.sv : stage stream log of the demodulator chain
// ============================================================================

module rbd_tb_probe
  import rbd_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input longint                        clock,
    input logic                          ctx_start_valid,
    input rbd_ctx_start_t                ctx_start,
    input logic                          hit_valid,
    input logic                          hit_ready,
    input rbd_detect_pkg::rbd_det_hit_t  hit,
    input logic                          est_valid,
    input logic                          est_ready,
    input rbd_est_t                      est,
    input logic                          symbuf_wr_valid,
    input logic                          symbuf_wr_ready,
    input rbd_symbuf_wr_t                symbuf_wr,
    input logic                          sym_valid,
    input logic                          sym_ready,
    input rbd_sym_t                      sym,
    input logic                          llr_valid,
    input logic                          llr_ready,
    input rbd_llr_beat_t                 llr
);

  localparam int CONTEXTS = RBD_CFG_DEFAULT.NUM_CONTEXTS;

  // ==========================================================================
  // Log file
  // ==========================================================================

  // The log is written only with +PROBE=<file>, so a test's run time does
  // not change when it is off.
  int  fd = 0;
  int  terminal_of[CONTEXTS];
  string path;

  initial begin
    foreach (terminal_of[c]) terminal_of[c] = -1;
    if ($value$plusargs("PROBE=%s", path)) begin
      fd = $fopen(path, "w");
      if (fd == 0) $fatal(1, "probe log %s not opened", path);
    end
  end

  final if (fd != 0) $fclose(fd);

  function automatic int terminal(rbd_tag_t tag);
    return terminal_of[int'(tag.ctx)];
  endfunction

  // ==========================================================================
  // Stream records
  // ==========================================================================

  // Record kinds: C context start, D detector hit, E estimate, S timing
  // engine output, T tracker output, L demapper output. Signed fields are written as hex
  // words and sign-extended by the reader, because Verilator prints a
  // $signed() slice of a packed struct with stray upper bits.
  always @(posedge clk) begin
    if (fd != 0 && rst_n) begin
      if (ctx_start_valid) begin
        terminal_of[int'(ctx_start.tag.ctx)] = int'(ctx_start.desc.terminal);
        $fdisplay(fd, "C %0d %0d %0d %0d", clock, ctx_start.tag.ctx, ctx_start.tag.gen,
                  ctx_start.desc.terminal);
      end

      if (hit_valid && hit_ready) begin
        $fdisplay(fd, "D %0d %0d %0d %h %h %h %0d", clock, hit.desc.terminal, hit.hypothesis,
                  hit.phasor_re, hit.phasor_im, hit.power, hit.noise);
      end

      if (est_valid && est_ready) begin
        $fdisplay(fd, "E %0d %0d %0d %0d %h %h %0d", clock, terminal(est.tag), est.start_sample,
                  est.start_frac, est.freq, est.phase, est.end_sample);
      end

      if (symbuf_wr_valid && symbuf_wr_ready) begin
        $fdisplay(fd, "S %0d %0d %0d %h", clock, terminal(symbuf_wr.tag), symbuf_wr.index,
                  symbuf_wr.data);
      end

      if (sym_valid && sym_ready) begin
        $fdisplay(fd, "T %0d %0d %0d %h %0d", clock, terminal(sym.tag), sym.kind,
                  {sym.q, sym.i}, sym.last);
      end

      if (llr_valid && llr_ready) begin
        $fdisplay(fd, "L %0d %0d %h %0d", clock, terminal(llr.tag), llr.llr, llr.last);
      end
    end
  end

endmodule
