/* ==========================================================================
 * lyr_regmap_dpi.c : register header entries for the testbench
 * ========================================================================== */

#include <string.h>

#include "../../sw/lyr_pmc_regs.h"

/* C linkage also when a simulator builds this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif
int lyr_hdr_count(void);
void lyr_hdr_entry(int idx, int *offset, int *reset, int *rw_mask, int *type);
int lyr_hdr_event_count(void);
int lyr_hdr_event(const char *name, int *code, int *source);
#ifdef __cplusplus
}
#endif

#define MAX_ENTRIES 512

typedef struct {
  unsigned offset;
  unsigned reset;
  unsigned rw_mask;
  unsigned type;
} entry_t;

static entry_t entries[MAX_ENTRIES];
static int entry_count = -1;

static void add(unsigned offset, unsigned reset, unsigned rw_mask, unsigned type)
{
  if (entry_count < MAX_ENTRIES) {
    entries[entry_count].offset = offset;
    entries[entry_count].reset = reset;
    entries[entry_count].rw_mask = rw_mask;
    entries[entry_count].type = type;
  }
  entry_count++;
}

/* --------------------------------------------------------------------------
 * Entry builders
 * -------------------------------------------------------------------------- */

#define ADD_REG(name) \
  add(LYR_PMC_##name##_OFFSET, LYR_PMC_##name##_RESET, LYR_PMC_##name##_WMASK, \
      LYR_PMC_##name##_TYPE)

#define ADD_ARRAY(name) \
  for (n = 0; n < LYR_PMC_##name##_COUNT; n++) \
    add(LYR_PMC_##name##_OFFSET(n), LYR_PMC_##name##_RESET, LYR_PMC_##name##_WMASK, \
        LYR_PMC_##name##_TYPE)

#define ADD_INDEXED_ARRAY(name) \
  for (n = 0; n < LYR_PMC_##name##_COUNT; n++) \
    add(LYR_PMC_##name##_OFFSET(n), LYR_PMC_##name##_RESET(n), LYR_PMC_##name##_WMASK, \
        LYR_PMC_##name##_TYPE)

/* Each shadowed register is followed by its active copy */
#define ADD_SH(name) \
  do { \
    ADD_REG(name); \
    add(LYR_PMC_ACTIVE_OFFSET(LYR_PMC_##name##_OFFSET), LYR_PMC_##name##_RESET, 0u, \
        LYR_PMC_TYPE_RO); \
  } while (0)

#define ADD_SH_ARRAY(name) \
  for (n = 0; n < LYR_PMC_##name##_COUNT; n++) { \
    add(LYR_PMC_##name##_OFFSET(n), LYR_PMC_##name##_RESET, LYR_PMC_##name##_WMASK, \
        LYR_PMC_##name##_TYPE); \
    add(LYR_PMC_ACTIVE_OFFSET(LYR_PMC_##name##_OFFSET(n)), LYR_PMC_##name##_RESET, 0u, \
        LYR_PMC_TYPE_RO); \
  }

static void build(void)
{
  unsigned n;

  entry_count = 0;

  /* Direct registers */
  ADD_REG(ID);
  ADD_REG(UNITS);
  ADD_REG(CTRL);
  ADD_REG(STATUS);
  ADD_REG(COMMIT);
  ADD_REG(FAULT_CLEAR);
  ADD_REG(IRQ_STATUS);
  ADD_REG(IRQ_ENABLE);
  ADD_REG(TIMESTAMP);
  ADD_REG(EPOCH_COUNT);
  ADD_REG(TABLE_ERR_INFO);
  ADD_REG(DROOP_STATUS);
  ADD_REG(THROTTLE);
  ADD_REG(THERM_STATUS);
  ADD_ARRAY(THERM_CEIL);
  ADD_ARRAY(FCODE_ACK);
  ADD_ARRAY(GRANT);
  ADD_REG(CLK_STATUS);
  ADD_REG(RAIL_STATUS);
  ADD_REG(RAIL_PWR);
  ADD_REG(TOTAL_PWR);
  ADD_ARRAY(WINDOW);
  ADD_REG(HEADROOM);
  ADD_REG(LAMBDA);
  ADD_REG(CEILING);
  ADD_REG(I_FILT);
  ADD_REG(RAIL_VMED);
  ADD_REG(RAIL_IMED);
  ADD_REG(PROXY_RAIL);
  ADD_REG(PROXY_SCALE);
  ADD_ARRAY(CLIMB_BASE);
  ADD_REG(CLIMB_STATUS);
  ADD_REG(CLIMB_PAIRS);
  ADD_REG(CLIMB_STEP);
  ADD_ARRAY(ZONE_TEMP);
  ADD_ARRAY(DROOP_COUNT);
  ADD_REG(REG_RETRY);
  ADD_REG(REG_UNEXP);
  ADD_REG(CLK_UNEXP);
  ADD_REG(OVERRUN);
  ADD_REG(PAIR_DISCARD);
  ADD_REG(LOG_DROP);
  ADD_REG(PROXY_STATUS);
  ADD_REG(LOG_CLEAR);
  ADD_ARRAY(PROXY_CLUSTER);
  ADD_ARRAY(CLIMB_GT);
  ADD_ARRAY(CLIMB_GP);

  /* Shadowed registers and their active copies */
  ADD_SH(MODE);
  ADD_SH(TIMEBASE);
  ADD_SH_ARRAY(FMAX);
  ADD_SH_ARRAY(FIXED);
  ADD_SH(RAIL_CFG);
  ADD_SH(TELEM_GAIN);
  ADD_SH(TELEM_CFG);
  ADD_SH_ARRAY(LIMIT);
  ADD_SH(GUARD01);
  ADD_SH(GUARD2);
  ADD_SH(ALPHA01);
  ADD_SH(ALPHA2);
  ADD_SH(WSHIFT);
  ADD_SH(ILIMIT);
  ADD_SH(LAMBDA_CFG);
  ADD_SH(LAMBDA_RANGE);
  ADD_SH(CEIL_CFG);
  ADD_SH(REG_TMO);
  ADD_SH(REG_TMO_CODE);
  ADD_SH(REG_DRAIN);
  ADD_SH(CLK_TMO);
  ADD_SH(QUIET);
  ADD_SH(DROOP_CFG);
  ADD_SH(DROOP_TIME);
  ADD_SH(CLIMB_CFG0);
  ADD_SH(CLIMB_CFG1);
  ADD_SH(CLIMB_CFG2);
  ADD_SH(CLIMB_DEAD);
  ADD_SH_ARRAY(THERM_THRESH);
  ADD_SH(THERM_CFG);
  ADD_SH(THERM_TIME);
  ADD_SH(THERM_FLOOR);
  ADD_SH(PROXY_VMAP);
  ADD_SH(PROXY_CAL);
  ADD_SH(PROXY_SCALE_RANGE);
  ADD_SH(PROXY_BASE);
  ADD_SH(LOG_CFG);
  ADD_SH(PROXY_LEAK);
  ADD_SH(PROXY_DYN);
  ADD_SH(CLIMB_CFG3);
  ADD_SH(LAMBDA_ADAPT);

  /* Tables */
  ADD_REG(SAFE);
  ADD_ARRAY(VF_COMPUTE);
  ADD_ARRAY(VF_UNCORE);
  ADD_ARRAY(LEAK);
  ADD_ARRAY(ACT_WEIGHT);
  ADD_INDEXED_ARRAY(ZONE_MAP);
}

/* --------------------------------------------------------------------------
 * DPI functions
 * -------------------------------------------------------------------------- */

int lyr_hdr_count(void)
{
  if (entry_count < 0) {
    build();
  }
  /* An overflow is reported as no entry at all, so the test cannot pass */
  return (entry_count > MAX_ENTRIES) ? 0 : entry_count;
}

void lyr_hdr_entry(int idx, int *offset, int *reset, int *rw_mask, int *type)
{
  if ((idx < 0) || (idx >= lyr_hdr_count())) {
    *offset = -1;
    *reset = 0;
    *rw_mask = 0;
    *type = -1;
    return;
  }
  *offset = (int)entries[idx].offset;
  *reset = (int)entries[idx].reset;
  *rw_mask = (int)entries[idx].rw_mask;
  *type = (int)entries[idx].type;
}

/* --------------------------------------------------------------------------
 * Event codes
 * -------------------------------------------------------------------------- */

typedef struct {
  const char *name;
  unsigned code;
  unsigned source;
} event_entry_t;

#define EVENT(name, source) {#name, LYR_PMC_EV_##name, LYR_PMC_EV_SRC_##source}

static const event_entry_t events[] = {
  EVENT(COMMIT, REGS),
  EVENT(ENABLE, REGS),
  EVENT(DISABLE, REGS),
  EVENT(TABLE_ERR, REGS),
  EVENT(STALE, TELEM),
  EVENT(FRESH, TELEM),
  EVENT(OC, TELEM),
  EVENT(OVERRUN, PROXY),
  EVENT(CAL_BOUND, PROXY),
  EVENT(CEIL_ON, LIMIT),
  EVENT(CEIL_OFF, LIMIT),
  EVENT(PAIR_DISCARD, CLIMB),
  EVENT(PHASE_CHANGE, CLIMB),
  EVENT(PAIR_SKIP, CLIMB),
  EVENT(CLIMB_START, CLIMB),
  EVENT(THERM_THROTTLE, THERM),
  EVENT(THERM_TRIP, THERM),
  EVENT(THERM_RELEASE, THERM),
  EVENT(THERM_STALE, THERM),
  EVENT(DROOP, DROOP),
  EVENT(REG_RETRY, DVFS),
  EVENT(REG_FAULT, DVFS),
  EVENT(SAFE_ENTER, DVFS),
  EVENT(SAFE_EXIT, DVFS),
  EVENT(CLK_FAULT, DVFS),
  EVENT(UNEXP_ACK, DVFS),
  EVENT(CLK_TRANS, DVFS),
};

int lyr_hdr_event_count(void)
{
  return (int)(sizeof(events) / sizeof(events[0]));
}

/* Returns 0 when the header defines no code of that name */
int lyr_hdr_event(const char *name, int *code, int *source)
{
  int i;

  for (i = 0; i < lyr_hdr_event_count(); i++) {
    if (strcmp(events[i].name, name) == 0) {
      *code = (int)events[i].code;
      *source = (int)events[i].source;
      return 1;
    }
  }
  *code = -1;
  *source = -1;
  return 0;
}
