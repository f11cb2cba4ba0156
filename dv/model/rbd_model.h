/* ============================================================================
 * rbd_model.h : reference model entry points, C and DPI-C
 * ============================================================================ */
#ifndef RBD_MODEL_H
#define RBD_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

/* ============================================================================
 * Code limits
 * ============================================================================ */
#define RBD_BG2_ROWS      42
#define RBD_BG2_COLUMNS   52
#define RBD_BG2_SYSTEMATIC 10
#define RBD_BG2_ENTRIES   197
#define RBD_BG2_SETS      8
#define RBD_ZC_LIMIT      384
#define RBD_APP_LIMIT     127
#define RBD_R_LIMIT       31
#define RBD_CH_LLR_MIN    (-32)
#define RBD_CH_LLR_MAX    31

/* ============================================================================
 * LDPC decoder, base graph 2
 * ============================================================================ */

/* Reads the py3gpp bg2.csv shift table. Returns 0 on success. */
int rbd_model_ldpc_load_table(const char *path);

/* Set index of a lifting size, or -1 when zc is not a lifting size. */
int rbd_model_ldpc_set_index(int zc);

/* Shift of circulant (row, column) for zc, or -1 when the entry is empty. */
int rbd_model_ldpc_shift(int row, int column, int zc);

/* cb_llr holds 50 * zc channel LLRs by circular buffer position, bits gets
 * k_prime hard decisions. norm_factor is in eighths, 0 or 8 for 8/8.
 * Returns 0 on success. */
int rbd_model_ldpc_decode(int zc, int k_prime, int e, int rows, int norm_factor,
                          int iter_cap, const signed char *cb_llr, unsigned char *bits,
                          int *iterations, int *converged);

/* APPs of exactly zero at the end of the last fixed decode, over the
 * columns of its active rows; 0 after a refused call. */
int rbd_model_ldpc_zero_apps(void);

/* Channel LLR, APP and check message widths of the fixed decoder, and
 * rounding of the normalized magnitude (0 down, 1 half up), for sweeps.
 * The design's are 6, 8, 6 and 0. Returns 0 on success. */
int rbd_model_ldpc_set_widths(int llr_w, int q_w, int r_w, int round_half);

/* Double-precision twin: unquantized LLRs, normalization 0.75, no
 * saturation. llr holds 50 * zc values by circular buffer position. */
int rbd_model_ldpc_decode_double(int zc, int k_prime, int e, int rows, int iter_cap,
                                 const double *llr, unsigned char *bits, int *iterations,
                                 int *converged);

/* ============================================================================
 * Receive chain
 * ============================================================================ */
#define RBD_MODEL_FIXED  0
#define RBD_MODEL_DOUBLE 1

#define RBD_OUT_DECODED       0
#define RBD_OUT_CRC_FAIL      1
#define RBD_OUT_NOT_CONVERGED 2
#define RBD_OUT_NO_BURST      3

#define RBD_MOD_QPSK   0
#define RBD_MOD_8PSK   1
#define RBD_MOD_16APSK 2

#define RBD_METRIC_FREQ      0 /* cycles per symbol */
#define RBD_METRIC_TIMING    1 /* samples from the nominal start */
#define RBD_METRIC_PHASE     2 /* radians at the preamble centre */
#define RBD_METRIC_ESN0      3 /* dB, from the preamble */
#define RBD_METRIC_AMPLITUDE 4 /* symbol amplitude, LSB */
#define RBD_METRIC_DETECT    5 /* best pair power over 2^8 noise^2, units of eta */
#define RBD_METRIC_HYPOTHESIS 6 /* detected start, half symbols */
#define RBD_METRIC_NOISE     7 /* preamble noise estimate at the input, LSB^2 */
#define RBD_METRICS          8

#define RBD_WINDOW_MAX 8704

/* Runs one burst through the chain. samples are packed like s_axis_tdata
 * (I in bits 11:0, Q in bits 23:12) and sample `nominal` is the nominal
 * start. Pairs whose first hypothesis starts more than one sample before
 * previous_end (the detected end of the carrier's previous burst, negative
 * for none) are excluded. noise_power is the noise reference in LSB^2 (the larger of the
 * idle mean |x|^2 and the carrier's last decoded burst's RBD_METRIC_NOISE), and
 * detect_factor is UQ4.4. payload gets payload_bytes bytes. */
int rbd_model_rx_burst(int twin, const int *samples, int count, int nominal, int previous_end,
                       int data_symbols,
                       int modulation, int rate_index, int payload_bytes, int noise_power,
                       int detect_factor, int norm_factor, int iter_cap,
                       unsigned char *payload, int *outcome, int *iterations, double *metrics);

/* Register and plan values that the fixed twin's front end needs besides
 * the arguments above, kept until changed: desc.amplitude (UQ12.4), the LOOP
 * shifts and the detector's floor N (negative to take noise_power >> 8).
 * The defaults are 256 LSB, 7, 15 and -1. */
void rbd_model_set_burst_config(int amplitude, int loop_kp_shift, int loop_ki_shift, int noise_floor);

/* Tracker constants of the fixed twin, for sweeps only. The design's are
 * taken until this is called. */
void rbd_model_set_tracker(int w_drift, double z_false, double z_miss, double v_prior);

/* Phase noise variance over one pilot stride in the slip margin, rad^2, for
 * sweeps only */
void rbd_model_set_tracker_noise(double q_pn);

/* Symbols of the last burst run, by burst position. For the double twin
 * they are taken after the preamble estimate, derotation and gain
 * (RBD_STAGE_TIMED) or after pilot tracking (RBD_STAGE_TRACKED). For the
 * fixed twin RBD_STAGE_TIMED gives the timing engine's words, before any
 * derotation, and RBD_STAGE_TRACKED the tracker's output. Returns the count
 * written, 0 when no burst was demodulated. */
#define RBD_STAGE_TIMED   0
#define RBD_STAGE_TRACKED 1

int rbd_model_last_symbols(int stage, double *re, double *im, int limit);

/* LLRs of the last burst in natural-log units, rate-matched bit i * D + j
 * for bit i of data symbol j. Returns the count written. */
int rbd_model_last_llrs(double *llr, int limit);

/* ============================================================================
 * Stage records of the fixed twin
 * ============================================================================ */

/* After rbd_model_rx_burst with the fixed twin, the records of each front-end
 * stage of that burst, in the form and order that the top-level probes log
 * them, so that a testbench can name the first stage that differs. Sample
 * positions are counted from samples[0]. */
#define RBD_STAGE_DETECT   2 /* 1 record for a hit: hypothesis, phasor re, phasor im, power (low 32 bits), noise */
#define RBD_STAGE_ESTIMATE 3 /* 1 record: start sample, start frac, freq, phase, end sample */
#define RBD_STAGE_WRITTEN  4 /* timing engine writes by position: index, word (Q above I) */
#define RBD_STAGE_EMITTED  5 /* tracker output in order: kind, word (Q above I), last */
#define RBD_STAGE_LLR      6 /* demapper beats in order: packed LLRs (label bit 0 lowest), last */
#define RBD_STAGE_SLIPS    7 /* 1 record: slips reported */
#define RBD_STAGE_FIELDS   5

/* Records of a stage, 0 when the stage was not reached */
int rbd_model_stage_count(int stage);

/* Field of one record, 0 outside the record */
int rbd_model_stage_field(int stage, int record, int field);

/* CRC16 remainder of a block with its parity bits appended, zero when it passes */
int rbd_model_crc16(const unsigned char *bits, int count);

#ifdef __cplusplus
}
#endif

#endif
