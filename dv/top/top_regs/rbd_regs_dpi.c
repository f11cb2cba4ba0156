/* ============================================================================
 * rbd_regs_dpi.c : register header and map for the testbench
 * ============================================================================ */

#include <stdint.h>
#include <stdio.h>
#include <string.h>

#include "../../../sw/rbd_regs.h"

/* Verilator builds this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

/* ============================================================================
 * Register map
 * ============================================================================ */

enum { ACCESS_RO = 0, ACCESS_RW = 1, ACCESS_W1C = 2, ACCESS_W1S = 3, ACCESS_WO = 4 };

/* Addresses and masks come from the header. The second address, the access
 * type and the reset value are typed in from the register map, so that a
 * header that drifts from the map shows. */
typedef struct {
  const char *name;
  uint32_t    address;
  uint32_t    spec_address;
  int         access;
  uint32_t    reset;
  uint32_t    mask;
  uint32_t    minimum;
  uint32_t    maximum;
} map_entry_t;

static const map_entry_t map[] = {
  {"ID",                RBD_REG_ID,                0x000, ACCESS_RO,  0x52424401u, 0, 0, 0},
  {"CTRL",              RBD_REG_CTRL,              0x004, ACCESS_RW,  0x2u,
   RBD_CTRL_ENABLE | RBD_CTRL_SCRUB, 0, RBD_CTRL_ENABLE | RBD_CTRL_SCRUB},
  {"CARRIER_EN",        RBD_REG_CARRIER_EN,        0x008, ACCESS_RW,  0u,
   RBD_CARRIER_EN_MASK, 0, RBD_CARRIER_EN_MASK},
  {"DETECT",            RBD_REG_DETECT,            0x00C, ACCESS_RW,  0x49u,
   RBD_DETECT_MASK, 0, RBD_DETECT_MASK},
  {"WATCHDOG",          RBD_REG_WATCHDOG,          0x010, ACCESS_RW,  19500u,
   RBD_WATCHDOG_MASK, 0, RBD_WATCHDOG_MAX},
  {"STALL",             RBD_REG_STALL,             0x014, ACCESS_RW,  2048u,
   RBD_STALL_MASK, 0, RBD_STALL_MASK},
  {"DEADLINE",          RBD_REG_DEADLINE,          0x018, ACCESS_RW,  16000u,
   RBD_DEADLINE_MASK, 0, RBD_DEADLINE_MASK},
  {"ITER_MAX",          RBD_REG_ITER_MAX,          0x01C, ACCESS_RW,  20u,
   RBD_ITER_MAX_MASK, 0, RBD_ITER_MAX_MASK},
  {"ITER_BUDGET",       RBD_REG_ITER_BUDGET,       0x020, ACCESS_RW,  0xFFFFFu,
   RBD_ITER_BUDGET_MASK, 0, RBD_ITER_BUDGET_MASK},
  {"ITER_SHARE",        RBD_REG_ITER_SHARE,        0x024, ACCESS_RW,  0xFFFFu,
   RBD_ITER_SHARE_MASK, 0, RBD_ITER_SHARE_MASK},
  {"NORM",              RBD_REG_NORM,              0x028, ACCESS_RW,  7u,
   RBD_NORM_MASK, 0, 7},
  {"LOOP",              RBD_REG_LOOP,              0x02C, ACCESS_RW,  0xF7u,
   RBD_LOOP_KP_MASK | RBD_LOOP_KI_MASK, 0, RBD_LOOP_KP_MASK | RBD_LOOP_KI_MASK},
  {"NOISE",             RBD_REG_NOISE,             0x030, ACCESS_RW,  8u,
   RBD_NOISE_MASK, 0, RBD_NOISE_MASK},
  {"PLAN_CTRL",         RBD_REG_PLAN_CTRL,         0x040, ACCESS_W1S, 0u,
   RBD_PLAN_SWAP, 0, RBD_PLAN_SWAP},
  {"PLAN_COUNT",        RBD_REG_PLAN_COUNT,        0x044, ACCESS_RW,  0u,
   RBD_PLAN_COUNT_MASK, 0, RBD_PLAN_ENTRIES},
  {"PLAN_ACTIVE_COUNT", RBD_REG_PLAN_ACTIVE_COUNT, 0x048, ACCESS_RO,  0u, 0, 0, 0},
  {"IRQ_STATUS",        RBD_REG_IRQ_STATUS,        0x050, ACCESS_W1C, 0u,
   RBD_IRQ_ALL, 0, RBD_IRQ_ALL},
  {"IRQ_ENABLE",        RBD_REG_IRQ_ENABLE,        0x054, ACCESS_RW,  0u,
   RBD_IRQ_ALL, 0, RBD_IRQ_ALL},
  {"STATUS_THRESH",     RBD_REG_STATUS_THRESH,     0x058, ACCESS_RW,  1u,
   RBD_STATUS_THRESH_MASK, 0, RBD_STATUS_THRESH_MAX},
  {"STATUS_LEVEL",      RBD_REG_STATUS_LEVEL,      0x05C, ACCESS_RO,  0u, 0, 0, 0},
  {"STATUS_DATA0",      RBD_REG_STATUS_DATA0,      0x060, ACCESS_RO,  0u, 0, 0, 0},
  {"STATUS_DATA1",      RBD_REG_STATUS_DATA1,      0x064, ACCESS_RO,  0u, 0, 0, 0},
  {"STATUS_DATA2",      RBD_REG_STATUS_DATA2,      0x068, ACCESS_RO,  0u, 0, 0, 0},
  {"STATUS_DATA3",      RBD_REG_STATUS_DATA3,      0x06C, ACCESS_RO,  0u, 0, 0, 0},
  {"STREAM_LOST",       RBD_REG_STREAM_LOST,       0x070, ACCESS_RO,  0u, 0, 0, 0},
  {"STATUS_LOST",       RBD_REG_STATUS_LOST,       0x074, ACCESS_RO,  0u, 0, 0, 0},
  {"SAMPLES_DROPPED",   RBD_REG_SAMPLES_DROPPED,   0x078, ACCESS_RO,  0u, 0, 0, 0},
  {"CORRECTED",         RBD_REG_CORRECTED,         0x07C, ACCESS_RO,  0u, 0, 0, 0},
  {"ERRLOG_COUNT",      RBD_REG_ERRLOG_COUNT,      0x080, ACCESS_RO,  0u, 0, 0, 0},
  {"UNCORRECTED",       RBD_REG_UNCORRECTED,       0x084, ACCESS_RO,  0u, 0, 0, 0},
#ifdef RBD_REG_ERRLOG_CLEAR
  {"ERRLOG_CLEAR",      RBD_REG_ERRLOG_CLEAR,      0x088, ACCESS_WO,  0u,
   RBD_ERRLOG_CLEAR, 0, RBD_ERRLOG_CLEAR},
#endif
  {"MEM_LOST",          RBD_REG_MEM_LOST,          0x090, ACCESS_RO,  0u, 0, 0, 0},
};

#define MAP_SIZE ((int)(sizeof(map) / sizeof(map[0])))

static const map_entry_t *entry(int index)
{
  static const map_entry_t none = {"", 0xFFFFFFFFu, 0, 0, 0, 0, 0, 0};
  return (index >= 0 && index < MAP_SIZE) ? &map[index] : &none;
}

int rbd_regs_count(void) { return MAP_SIZE; }
const char *rbd_regs_name(int index) { return entry(index)->name; }
int rbd_regs_address(int index) { return (int)entry(index)->address; }
int rbd_regs_spec_address(int index) { return (int)entry(index)->spec_address; }
int rbd_regs_access(int index) { return entry(index)->access; }
unsigned rbd_regs_reset(int index) { return entry(index)->reset; }
unsigned rbd_regs_mask(int index) { return entry(index)->mask; }
unsigned rbd_regs_minimum(int index) { return entry(index)->minimum; }
unsigned rbd_regs_maximum(int index) { return entry(index)->maximum; }

int rbd_regs_find(const char *name)
{
  for (int index = 0; index < MAP_SIZE; index++) {
    if (strcmp(map[index].name, name) == 0) return index;
  }
  return -1;
}

/* ============================================================================
 * Windows
 * ============================================================================ */

int rbd_regs_errlog(int slot, int word)
{
  return (int)(word ? RBD_REG_ERRLOG_WORD1(slot) : RBD_REG_ERRLOG_WORD0(slot));
}

int rbd_regs_stats(int carrier, int outcome) { return (int)RBD_REG_STATS(carrier, outcome); }

int rbd_regs_plan(int active, int plan_entry, int word)
{
  return (int)(active ? RBD_PLAN_ACTIVE(plan_entry, word) : RBD_PLAN_SHADOW(plan_entry, word));
}

/* ============================================================================
 * Field constants
 * ============================================================================ */

typedef struct {
  const char        *name;
  unsigned long long value;
} constant_t;

#define FIELD(symbol) {#symbol, (unsigned long long)(symbol)}

static const constant_t constants[] = {
  FIELD(RBD_ID_VALUE),           FIELD(RBD_ERRLOG_ENTRIES),     FIELD(RBD_PLAN_ENTRIES),
  FIELD(RBD_WATCHDOG_MAX),       FIELD(RBD_CTRL_ENABLE),        FIELD(RBD_CTRL_SCRUB),
  FIELD(RBD_WATCHDOG_MASK),      FIELD(RBD_STATUS_THRESH_MAX),
  FIELD(RBD_PLAN_SWAP),          FIELD(RBD_PLAN_PENDING),       FIELD(RBD_PLAN_FLUSHING),
  FIELD(RBD_PLAN_BANK),          FIELD(RBD_PLAN_COUNT_MASK),    FIELD(RBD_IRQ_STATUS_THRESH),
  FIELD(RBD_IRQ_STATUS_OVERFLOW), FIELD(RBD_IRQ_ERRLOG),        FIELD(RBD_IRQ_UNCORRECTABLE),
  FIELD(RBD_IRQ_SWAP_DONE),      FIELD(RBD_IRQ_INPUT_ERROR),    FIELD(RBD_IRQ_ALL),
  FIELD(RBD_STATUS_LEVEL_MASK),  FIELD(RBD_ERRLOG_HELD_SHIFT),  FIELD(RBD_ERRLOG_HELD_MASK),
  FIELD(RBD_ERRLOG_MISSED_SHIFT), FIELD(RBD_ERRLOG_MISSED_MASK), FIELD(RBD_ELW0_ADDRESS_SHIFT),
  FIELD(RBD_ELW0_ADDRESS_MASK),  FIELD(RBD_ELW0_SYNDROME_SHIFT), FIELD(RBD_ELW0_SYNDROME_MASK),
  FIELD(RBD_ELW0_MEM_SHIFT),     FIELD(RBD_ELW0_MEM_MASK),      FIELD(RBD_ELW0_UNCORRECTABLE),
  FIELD(RBD_ELW1_CTX_SHIFT),     FIELD(RBD_ELW1_CTX_MASK),      FIELD(RBD_ELW1_GEN_SHIFT),
  FIELD(RBD_ELW1_GEN_MASK),      FIELD(RBD_MEM_PLAN),           FIELD(RBD_MEM_RING),
  FIELD(RBD_MEM_SYMBUF),         FIELD(RBD_MEM_LLR),            FIELD(RBD_MEM_DECODER),
  FIELD(RBD_MEM_DETECT),         FIELD(RBD_RW0_SLOT_SHIFT),
  FIELD(RBD_RW0_SLOT_MASK),      FIELD(RBD_RW0_TERMINAL_SHIFT), FIELD(RBD_RW0_TERMINAL_MASK),
  FIELD(RBD_RW1_CARRIER_SHIFT),  FIELD(RBD_RW1_CARRIER_MASK),   FIELD(RBD_RW1_ENTRY_SHIFT),
  FIELD(RBD_RW1_ENTRY_MASK),     FIELD(RBD_RW1_OUTCOME_SHIFT),  FIELD(RBD_RW1_OUTCOME_MASK),
  FIELD(RBD_RW1_REASON_SHIFT),   FIELD(RBD_RW1_REASON_MASK),    FIELD(RBD_RW1_ITER_SHIFT),
  FIELD(RBD_RW1_ITER_MASK),      FIELD(RBD_RW1_SLIPS_SHIFT),    FIELD(RBD_RW1_SLIPS_MASK),
  FIELD(RBD_SW_SLOT_SHIFT),      FIELD(RBD_SW_SLOT_MASK),       FIELD(RBD_SW_TERMINAL_SHIFT),
  FIELD(RBD_SW_TERMINAL_MASK),   FIELD(RBD_SW_CARRIER_SHIFT),   FIELD(RBD_SW_CARRIER_MASK),
  FIELD(RBD_SW_OUTCOME_SHIFT),   FIELD(RBD_SW_OUTCOME_MASK),    FIELD(RBD_SW_REASON_SHIFT),
  FIELD(RBD_SW_REASON_MASK),     FIELD(RBD_SW_ITER_SHIFT),      FIELD(RBD_SW_ITER_MASK),
  FIELD(RBD_SW_BYTES_SHIFT),     FIELD(RBD_SW_BYTES_MASK),      FIELD(RBD_PE0_SLOT_SHIFT),
  FIELD(RBD_PE0_OFFSET_SHIFT),   FIELD(RBD_PE0_CARRIER_SHIFT),  FIELD(RBD_PE1_DLEN_SHIFT),
  FIELD(RBD_PE0_SLOT_MASK),      FIELD(RBD_PE0_OFFSET_MASK),    FIELD(RBD_PE0_CARRIER_MASK),
  FIELD(RBD_PE1_MOD_SHIFT),      FIELD(RBD_PE1_RATE_SHIFT),     FIELD(RBD_PE1_BYTES_SHIFT),
  FIELD(RBD_PE2_TERMINAL_SHIFT), FIELD(RBD_PE2_AMP_SHIFT),      FIELD(RBD_PE1_DLEN_MASK),
  FIELD(RBD_PE1_MOD_MASK),       FIELD(RBD_PE1_RATE_MASK),      FIELD(RBD_PE1_BYTES_MASK),
  FIELD(RBD_PE2_TERMINAL_MASK),  FIELD(RBD_PE2_AMP_MASK),       FIELD(RBD_OUT_MEM_ERROR),
  FIELD(RBD_OUT_LATE),           FIELD(RBD_OUT_DECODED),        FIELD(RBD_RSN_PLAN_RANGE),
  FIELD(RBD_RSN_PLAN_CARRIER),   FIELD(RBD_RSN_SF_ENDED),       FIELD(RBD_RSN_NONE),
#ifdef RBD_ERRLOG_CLEAR
  FIELD(RBD_ERRLOG_CLEAR),
#endif
};

#define CONSTANTS ((int)(sizeof(constants) / sizeof(constants[0])))

/* Unknown names return all ones and raise the miss count, which the
 * testbench checks at the end */
static int misses = 0;

unsigned long long rbd_regs_constant(const char *name)
{
  for (int index = 0; index < CONSTANTS; index++) {
    if (strcmp(constants[index].name, name) == 0) return constants[index].value;
  }
  misses++;
  printf("rbd_regs_dpi: no header constant %s\n", name);
  return ~0ull;
}

int rbd_regs_misses(void) { return misses; }

#ifdef __cplusplus
}
#endif
