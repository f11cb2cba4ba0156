/* ============================================================================
 * rbd_model_fe.h : fixed-point front end, floor to symbol writes
 * ============================================================================ */
#ifndef RBD_MODEL_FE_H
#define RBD_MODEL_FE_H

#ifdef __cplusplus
extern "C" {
#endif

#define RBD_FE_HYPOTHESES  33
#define RBD_FE_MAX_SYMBOLS 4096

/* ============================================================================
 * Registers and plan fields that reach the front end
 * ============================================================================ */
typedef struct {
  int detect_factor; /* DETECT, UQ4.4 */
  int noise;         /* N, the window floor from rbd_fe_noise_floor */
  int loop_kp_shift; /* LOOP bits 3:0 */
  int loop_ki_shift; /* LOOP bits 7:4 */
  int amplitude;     /* desc.amplitude, UQ12.4 LSB */
} rbd_fe_cfg_t;

/* ============================================================================
 * Stage results of one burst
 * ============================================================================ */

/* Sample positions count from samples[0] of the call. The estimate's
 * start_sample and end_sample, and the end given as previous_end, use the
 * same origin. */
typedef struct {
  /* Detector */
  int       detected;
  int       hypothesis; /* 0 to 32, half symbols from the window start */
  int       phasor_re;
  int       phasor_im;
  long long power;
  int       noise;
  long long threshold;

  /* Correlation of every hypothesis, for diagnosis */
  int corr_re[RBD_FE_HYPOTHESES];
  int corr_im[RBD_FE_HYPOTHESES];

  /* Estimator */
  int estimated;
  int start_sample;
  int start_frac; /* UQ0.8 */
  int freq;       /* Q0.16 turns per symbol */
  int phase;      /* UQ0.16 turns at the preamble centre */
  int end_sample;
  int met_timing; /* Q8.8 samples from the nominal start */
  int met_freq;   /* Q0.16 */

  /* Timing engine, one 24-bit word per burst position, Q above I */
  int symbols;
  int word[RBD_FE_MAX_SYMBOLS];
} rbd_fe_out_t;

/* Runs the detector, the estimator and the timing engine over one burst.
 * samples are packed like s_axis_tdata (I in bits 11:0, Q in bits 23:12),
 * sample `nominal` is the nominal start and previous_end is the carrier's
 * last burst end E, negative for none. A window that fails the test
 * returns 0 with out->detected clear. Returns -1 for bad arguments.
 *
 * The caller keeps E. After a refused descriptor it is
 * nominal - 16 + hypothesis + 2L when this call finds the window passing,
 * and nominal + 2L otherwise. */
int rbd_fe_run(const int *samples, int count, int nominal, int previous_end, int data_symbols,
               const rbd_fe_cfg_t *cfg, rbd_fe_out_t *out);

/* The estimator alone, from a detector hit. Fills the estimate fields of
 * out. Returns -1 for bad arguments. */
int rbd_fe_estimate(const int *samples, int count, int nominal, int hypothesis, int phasor_re,
                    int phasor_im, int data_symbols, rbd_fe_out_t *out);

/* Detector and estimator with flat arguments, for DPI. fields gets
 * RBD_FE_FIELDS values, all zero when the window fails the test. */
#define RBD_FE_FIELD_DETECTED   0
#define RBD_FE_FIELD_HYPOTHESIS 1
#define RBD_FE_FIELD_START      2
#define RBD_FE_FIELD_FRAC       3
#define RBD_FE_FIELD_FREQ       4
#define RBD_FE_FIELD_PHASE      5
#define RBD_FE_FIELD_END        6
#define RBD_FE_FIELD_TIMING     7
#define RBD_FE_FIELDS           8

int rbd_fe_detect_estimate(const int *samples, int count, int nominal, int previous_end,
                           int data_symbols, int detect_factor, int noise, int *fields);

/* The timing engine alone, from an estimate, with desc.amplitude (UQ12.4)
 * and the loop shifts. word gets length symbol words. Returns -1 for bad
 * arguments. */
int rbd_fe_timing(const int *samples, int count, int start_sample, int start_frac, int length,
                  int amplitude, int kp_shift, int ki_shift, int *word);

/* Window floors of one carrier. samples is the carrier's whole stream from
 * sample 0, and nominal and length give the nominal start and burst length
 * L of every window the detector accepts, in start order. Each request is
 * taken to arrive in time for the checkpoint restore. shift is the NOISE
 * register. floor[w] gets N of window w. Returns 0, or -1 for bad
 * arguments. */
int rbd_fe_noise_floor(const int *samples, int count, const int *nominal, const int *length,
                       int windows, int shift, int *floor);

#ifdef __cplusplus
}
#endif

#endif
