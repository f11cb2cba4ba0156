/* ============================================================================
 * rbd_ldpc_model.c : layered normalized min-sum decoder model
 * ============================================================================ */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "rbd_model.h"

/* ============================================================================
 * Shift table
 * ============================================================================ */
#define SET_SIZES_MAX 8
#define LINE_MAX_CHARS 256

static const int lifting_sets[RBD_BG2_SETS][SET_SIZES_MAX] = {
    {2, 4, 8, 16, 32, 64, 128, 256},
    {3, 6, 12, 24, 48, 96, 192, 384},
    {5, 10, 20, 40, 80, 160, 320, 0},
    {7, 14, 28, 56, 112, 224, 0, 0},
    {9, 18, 36, 72, 144, 288, 0, 0},
    {11, 22, 44, 88, 176, 352, 0, 0},
    {13, 26, 52, 104, 208, 0, 0, 0},
    {15, 30, 60, 120, 240, 0, 0, 0}};

/* Table entries of one row in increasing column order */
typedef struct {
  int count;
  int column[RBD_BG2_COLUMNS];
  int value[RBD_BG2_COLUMNS][RBD_BG2_SETS];
} bg2_row_t;

static bg2_row_t bg2[RBD_BG2_ROWS];
static int table_loaded = 0;

int rbd_model_ldpc_set_index(int zc) {
  int set;
  int index;

  for (set = 0; set < RBD_BG2_SETS; set++) {
    for (index = 0; index < SET_SIZES_MAX; index++) {
      if (lifting_sets[set][index] == zc && zc != 0) return set;
    }
  }
  return -1;
}

static int parse_fields(char *line, char fields[][32], int max_fields) {
  int count = 0;
  int length = 0;
  char *p;

  for (p = line; *p != '\0' && *p != '\n' && *p != '\r'; p++) {
    if (*p == ';') {
      fields[count][length] = '\0';
      count++;
      length = 0;
      if (count >= max_fields) return -1;
    } else if (*p != ' ') {
      if (length >= 31) return -1;
      fields[count][length++] = *p;
    }
  }
  fields[count][length] = '\0';
  return count + 1;
}

static int parse_int(const char *text, int *value) {
  char *end;
  long number;

  if (text[0] == '\0') return -1;
  number = strtol(text, &end, 10);
  if (*end != '\0' || number < 0 || number > 100000) return -1;
  *value = (int)number;
  return 0;
}

int rbd_model_ldpc_load_table(const char *path) {
  FILE *file;
  char line[LINE_MAX_CHARS];
  char fields[RBD_BG2_SETS + 4][32];
  int row = -1;
  int entries = 0;
  int line_number = 0;
  int status = 0;
  int count;
  int column;
  int set;
  int slot;
  int r;

  table_loaded = 0;
  memset(bg2, 0, sizeof(bg2));
  file = fopen(path, "r");
  if (file == NULL) return -1;

  while (status == 0 && fgets(line, sizeof(line), file) != NULL) {
    line_number++;

    /* Two header lines */
    if (line_number <= 2) continue;

    count = parse_fields(line, fields, RBD_BG2_SETS + 4);
    if (count == 1 && fields[0][0] == '\0') continue;
    if (count != RBD_BG2_SETS + 2) {
      status = -1;
      break;
    }

    /* Row index is blank while unchanged */
    if (fields[0][0] != '\0') {
      if (parse_int(fields[0], &row) != 0 || row >= RBD_BG2_ROWS) status = -1;
    }
    if (row < 0 || parse_int(fields[1], &column) != 0 || column >= RBD_BG2_COLUMNS) status = -1;
    if (status != 0) break;

    /* Insert in column order */
    slot = bg2[row].count;
    while (slot > 0 && bg2[row].column[slot - 1] > column) {
      bg2[row].column[slot] = bg2[row].column[slot - 1];
      memcpy(bg2[row].value[slot], bg2[row].value[slot - 1], sizeof(bg2[row].value[slot]));
      slot--;
    }
    if (slot > 0 && bg2[row].column[slot - 1] == column) {
      status = -1;
      break;
    }
    bg2[row].column[slot] = column;
    for (set = 0; set < RBD_BG2_SETS; set++) {
      if (parse_int(fields[2 + set], &bg2[row].value[slot][set]) != 0) status = -1;
    }
    bg2[row].count++;
    entries++;
  }
  fclose(file);

  if (status != 0 || entries != RBD_BG2_ENTRIES) return -1;
  for (r = 0; r < RBD_BG2_ROWS; r++) {
    if (bg2[r].count == 0) return -1;
  }
  table_loaded = 1;
  return 0;
}

int rbd_model_ldpc_shift(int row, int column, int zc) {
  int set = rbd_model_ldpc_set_index(zc);
  int k;

  if (!table_loaded || set < 0 || row < 0 || row >= RBD_BG2_ROWS) return -1;
  for (k = 0; k < bg2[row].count; k++) {
    if (bg2[row].column[k] == column) return bg2[row].value[k][set] % zc;
  }
  return -1;
}

/* ============================================================================
 * Decoder
 * ============================================================================ */
#define MAGNITUDE_NONE 255
#define ITER_CAP_LIMIT 1000
#define NORM_LIMIT 8

static int app[RBD_BG2_COLUMNS * RBD_ZC_LIMIT];
static int check_msg[RBD_BG2_ROWS][RBD_BG2_COLUMNS][RBD_ZC_LIMIT];

/* APP positions of the active rows in the last fixed decode */
static int app_used = 0;

/* Widths of the design unless a sweep sets others */
static int app_limit = RBD_APP_LIMIT;
static int r_limit   = RBD_R_LIMIT;
static int llr_min   = RBD_CH_LLR_MIN;
static int llr_max   = RBD_CH_LLR_MAX;
static int norm_half = 0;

int rbd_model_ldpc_set_widths(int llr_w, int q_w, int r_w, int round_half) {
  if (llr_w < 3 || llr_w > 8 || q_w < llr_w || q_w > 12 || r_w < 3 || r_w > q_w) return -1;
  norm_half = round_half ? 4 : 0;
  llr_min   = -(1 << (llr_w - 1));
  llr_max   = (1 << (llr_w - 1)) - 1;
  app_limit = (1 << (q_w - 1)) - 1;
  r_limit   = (1 << (r_w - 1)) - 1;
  return 0;
}

static int saturate(int value, int limit) {
  if (value > limit) return limit;
  if (value < -limit) return -limit;
  return value;
}

/* A magnitude of 2 LSB or more keeps 1 LSB, so that low factors still pass
 * the check's sign. From 4/8 up the floor changes no value. */
static int normalize(int magnitude, int norm_factor) {
  int scaled = (magnitude * norm_factor + norm_half) >> 3;
  if (scaled == 0 && magnitude > 1) scaled = 1;
  return scaled > r_limit ? r_limit : scaled;
}

int rbd_model_ldpc_decode(int zc, int k_prime, int e, int rows, int norm_factor,
                          int iter_cap, const signed char *cb_llr, unsigned char *bits,
                          int *iterations, int *converged) {
  const int k = RBD_BG2_SYSTEMATIC * zc;
  const int ncb = (RBD_BG2_COLUMNS - 2) * zc;
  int filler;
  int tx_end;
  int shift[RBD_BG2_COLUMNS];
  int variable[RBD_BG2_COLUMNS];
  int q[RBD_BG2_COLUMNS];
  int degree;
  int iteration;
  int r;
  int t;
  int c;
  int p;
  int v;

  if (iterations == NULL || converged == NULL || cb_llr == NULL || bits == NULL) return -1;
  *iterations = 0;
  *converged = 0;
  app_used = 0;
  if (!table_loaded || rbd_model_ldpc_set_index(zc) < 0 || zc > RBD_ZC_LIMIT) return -1;
  if (k_prime < 1 || k_prime > k || e < 1) return -1;
  if (rows < 4 || rows > RBD_BG2_ROWS) return -1;
  if (norm_factor < 0 || norm_factor > NORM_LIMIT) return -1;
  if (iter_cap < 0 || iter_cap > ITER_CAP_LIMIT) return -1;

  /* Zero means eight eighths, as in the NORM register */
  if (norm_factor == 0) norm_factor = NORM_LIMIT;

  /* Transmitted end of the circular buffer */
  filler = k - k_prime;
  tx_end = (e + filler <= ncb) ? e + filler : ncb;

  /* Initial APP values */
  for (v = 0; v < RBD_BG2_COLUMNS * zc; v++) {
    p = v - 2 * zc;
    if (v < 2 * zc) {
      app[v] = 0;
    } else if (v >= k_prime && v < k) {
      app[v] = app_limit;
    } else if (p >= tx_end) {
      app[v] = 0;
    } else {
      if (cb_llr[p] < llr_min || cb_llr[p] > llr_max) return -1;
      app[v] = cb_llr[p];
    }
  }
  for (r = 0; r < rows; r++) {
    for (c = 0; c < bg2[r].count; c++) {
      memset(check_msg[r][c], 0, sizeof(int) * (size_t)zc);
    }
  }

  /* Iterations */
  for (iteration = 1; iteration <= iter_cap; iteration++) {
    int changed = 0;
    int satisfied = 1;

    for (r = 0; r < rows; r++) {
      degree = bg2[r].count;
      for (c = 0; c < degree; c++) {
        shift[c] = rbd_model_ldpc_shift(r, bg2[r].column[c], zc);
      }

      for (t = 0; t < zc; t++) {
        int min1 = MAGNITUDE_NONE;
        int min2 = MAGNITUDE_NONE;
        int min1_index = -1;
        int sign_all = 0;
        int parity = 0;
        int zeros = 0;

        /* Variable to check */
        for (c = 0; c < degree; c++) {
          int magnitude;

          variable[c] = bg2[r].column[c] * zc + (t + shift[c]) % zc;
          q[c] = saturate(app[variable[c]] - check_msg[r][c][t], app_limit);
          magnitude = q[c] < 0 ? -q[c] : q[c];
          sign_all ^= (q[c] < 0);
          if (magnitude < min1) {
            min2 = min1;
            min1 = magnitude;
            min1_index = c;
          } else if (magnitude < min2) {
            min2 = magnitude;
          }
        }

        /* Check to variable and APP update */
        for (c = 0; c < degree; c++) {
          int magnitude = normalize(c == min1_index ? min2 : min1, norm_factor);
          int negative = sign_all ^ (q[c] < 0);
          int message = negative ? -magnitude : magnitude;
          int updated = saturate(q[c] + message, app_limit);

          if ((updated < 0) != (app[variable[c]] < 0)) changed = 1;
          app[variable[c]] = updated;
          check_msg[r][c][t] = message;
          parity ^= (updated < 0);
          zeros += (updated == 0);
        }

        /* A zero APP reads as bit 0 in the parity. Two zero APPs in one
           check could both flip without breaking it, so the check fails. */
        if (parity || zeros > 1) satisfied = 0;
      }
    }

    *iterations = iteration;
    if (satisfied && !changed) {
      *converged = 1;
      break;
    }
  }

  for (v = 0; v < k_prime; v++) {
    bits[v] = (unsigned char)(app[v] < 0);
  }
  app_used = (RBD_BG2_SYSTEMATIC + rows) * zc;
  return 0;
}

int rbd_model_ldpc_zero_apps(void) {
  int count = 0;
  int v;
  for (v = 0; v < app_used; v++) count += (app[v] == 0);
  return count;
}

/* ============================================================================
 * Double-precision twin
 * ============================================================================ */
#define DOUBLE_NORM 0.75

static double app_double[RBD_BG2_COLUMNS * RBD_ZC_LIMIT];
static double check_double[RBD_BG2_ROWS][RBD_BG2_COLUMNS][RBD_ZC_LIMIT];

int rbd_model_ldpc_decode_double(int zc, int k_prime, int e, int rows, int iter_cap,
                                 const double *llr, unsigned char *bits, int *iterations,
                                 int *converged) {
  const int k = RBD_BG2_SYSTEMATIC * zc;
  const int ncb = (RBD_BG2_COLUMNS - 2) * zc;
  const double known = 1e9;
  int filler;
  int tx_end;
  int shift[RBD_BG2_COLUMNS];
  int variable[RBD_BG2_COLUMNS];
  double q[RBD_BG2_COLUMNS];
  int iteration;
  int r;
  int t;
  int c;
  int v;

  if (iterations == NULL || converged == NULL || llr == NULL || bits == NULL) return -1;
  *iterations = 0;
  *converged = 0;
  if (!table_loaded || rbd_model_ldpc_set_index(zc) < 0 || zc > RBD_ZC_LIMIT) return -1;
  if (k_prime < 1 || k_prime > k || e < 1 || rows < 4 || rows > RBD_BG2_ROWS) return -1;
  if (iter_cap < 0 || iter_cap > ITER_CAP_LIMIT) return -1;

  filler = k - k_prime;
  tx_end = (e + filler <= ncb) ? e + filler : ncb;
  for (v = 0; v < RBD_BG2_COLUMNS * zc; v++) {
    int p = v - 2 * zc;
    if (v < 2 * zc || p >= tx_end) {
      app_double[v] = 0.0;
    } else if (v >= k_prime && v < k) {
      app_double[v] = known;
    } else {
      app_double[v] = llr[p];
    }
  }
  for (r = 0; r < rows; r++) {
    for (c = 0; c < bg2[r].count; c++) {
      for (t = 0; t < zc; t++) check_double[r][c][t] = 0.0;
    }
  }

  for (iteration = 1; iteration <= iter_cap; iteration++) {
    int changed = 0;
    int satisfied = 1;

    for (r = 0; r < rows; r++) {
      const int degree = bg2[r].count;
      for (c = 0; c < degree; c++) shift[c] = rbd_model_ldpc_shift(r, bg2[r].column[c], zc);

      for (t = 0; t < zc; t++) {
        double min1 = 1e30;
        double min2 = 1e30;
        int min1_index = -1;
        int sign_all = 0;
        int parity = 0;
        int zeros = 0;

        for (c = 0; c < degree; c++) {
          double magnitude;
          variable[c] = bg2[r].column[c] * zc + (t + shift[c]) % zc;
          q[c] = app_double[variable[c]] - check_double[r][c][t];
          magnitude = q[c] < 0 ? -q[c] : q[c];
          sign_all ^= (q[c] < 0);
          if (magnitude < min1) {
            min2 = min1;
            min1 = magnitude;
            min1_index = c;
          } else if (magnitude < min2) {
            min2 = magnitude;
          }
        }

        for (c = 0; c < degree; c++) {
          double magnitude = DOUBLE_NORM * (c == min1_index ? min2 : min1);
          double message = (sign_all ^ (q[c] < 0)) ? -magnitude : magnitude;
          double updated = q[c] + message;
          if ((updated < 0) != (app_double[variable[c]] < 0)) changed = 1;
          app_double[variable[c]] = updated;
          check_double[r][c][t] = message;
          parity ^= (updated < 0);
          zeros += (updated == 0.0);
        }
        if (parity || zeros > 1) satisfied = 0;
      }
    }

    *iterations = iteration;
    if (satisfied && !changed) {
      *converged = 1;
      break;
    }
  }

  for (v = 0; v < k_prime; v++) bits[v] = (unsigned char)(app_double[v] < 0);
  return 0;
}
