/* ============================================================================
 * gsb_regmap.c : register addresses of the C header for DPI
 * ============================================================================ */

#include <stdint.h>
#include <stdio.h>
#include <string.h>

/* Relative to this file, so that every build that compiles it finds the
 * header without an include path of its own */
#include "../../../sw/gsb_regs.h"

#define MAX_ENTRIES 65536
#define NAME_LEN    48

typedef struct {
  uint32_t address;
  int      first;
  int      second;
  char     name[NAME_LEN];
} entry_t;

static entry_t registers[MAX_ENTRIES];
static int     register_count;
static entry_t beyond[MAX_ENTRIES];
static int     beyond_count;
static int     overflow;

static void push(entry_t *list, int *count, uint32_t address, const char *name, int first,
                 int second) {
  entry_t *entry;
  if (*count >= MAX_ENTRIES) {
    overflow = 1;
    return;
  }
  entry          = &list[(*count)++];
  entry->address = address;
  entry->first   = first;
  entry->second  = second;
  strncpy(entry->name, name, NAME_LEN - 1);
  entry->name[NAME_LEN - 1] = 0;
}

/* ----------------------------------------------------------------------------
 * Register lists
 * ---------------------------------------------------------------------------- */

/* A register array adds every element and, to the list of words beyond the
 * arrays, the element one past the end in each dimension. The address is an
 * expression in the element indices i and j. */
#define ONE(base, name) push(registers, &register_count, (base) + (name), #name, -1, -1)

#define ARRAY1(label, count, address)                                  \
  do {                                                                 \
    int i;                                                             \
    for (i = 0; i < (count); i++)                                      \
      push(registers, &register_count, (address), label, i, -1);       \
    i = (count);                                                       \
    push(beyond, &beyond_count, (address), label, i, -1);              \
  } while (0)

#define ARRAY2(label, count, size, address)                            \
  do {                                                                 \
    int i, j;                                                          \
    for (i = 0; i < (count); i++)                                      \
      for (j = 0; j < (size); j++)                                     \
        push(registers, &register_count, (address), label, i, j);     \
    i = (count);                                                       \
    j = 0;                                                             \
    push(beyond, &beyond_count, (address), label, i, j);               \
    i = 0;                                                             \
    j = (size);                                                        \
    push(beyond, &beyond_count, (address), label, i, j);               \
  } while (0)

#define ROW(base, name, count)        ARRAY1(#name, count, (base) + name(i))
#define GRID(base, name, count, size) ARRAY2(#name, count, size, (base) + name(i, j))

/* Registers at a fixed offset inside a repeated group, named by the caller
 * because the offset macro is expanded before it gets here */
#define REPEAT(base, stride_of, name, label, count) \
  ARRAY1(label, count, (base) + stride_of(i) + (name))
#define SLOT_REPEAT(base, stride_of, name, label, slots, count) \
  ARRAY2(label, slots, count, (base) + stride_of(i, j) + (name))

#define PORT_REG(name, ports) REPEAT(0u, GSB_PORT_BASE, name, #name, ports)
#define LANE_REG(name, lanes) REPEAT(GSB_BLK_PROBE_GEN, GSB_PGEN_LANE, name, #name, lanes)
#define LANE_ACTIVE_REG(name, slots, lanes) \
  SLOT_REPEAT(GSB_BLK_PROBE_GEN, GSB_PGEN_LANE_ACTIVE, name, "GSB_PGEN_LANE_ACTIVE." #name, slots, lanes)
#define RING_REG(name, rings) REPEAT(GSB_BLK_DMA, GSB_DMA_RING, name, #name, rings)

#ifdef __cplusplus
extern "C" {
#endif

/* Builds both lists for the given sizes and returns the register count, or
 * -1 when a list overflows */
int gsb_regmap_build(int ports, int rules, int profiles, int groups, int hists, int streams,
                     int lanes, int rings) {
  const int slots     = 4;
  const int epochs    = 4;
  const int banks     = 4;
  const int sources   = 16 + streams;
  const int quantiles = 4;
  const int bins      = 512;
  const int rule_words = 5;
  const int fields    = 4;
  const int sumsq_words = 3;
  const int stream_counters = GSB_PCHK_FLUSHED + 1;
  const int lane_counters = GSB_PCHK_RESEEDS + 1;

  register_count = 0;
  beyond_count   = 0;
  overflow       = 0;

  /* Control */
  ONE(GSB_BLK_CONTROL, GSB_CTRL_ID);
  ONE(GSB_BLK_CONTROL, GSB_CTRL_VERSION);
  ONE(GSB_BLK_CONTROL, GSB_CTRL_CONFIG0);
  ONE(GSB_BLK_CONTROL, GSB_CTRL_CONFIG1);
  ONE(GSB_BLK_CONTROL, GSB_CTRL_COMMIT);
  ONE(GSB_BLK_CONTROL, GSB_CTRL_COMMIT_STATUS);
  ONE(GSB_BLK_CONTROL, GSB_CTRL_GENERATION);
  ONE(GSB_BLK_CONTROL, GSB_CTRL_COMMIT_LATENCY);
  ONE(GSB_BLK_CONTROL, GSB_CTRL_COMMIT_LATENCY_MAX);
  ONE(GSB_BLK_CONTROL, GSB_CTRL_CONTROL);
  ONE(GSB_BLK_CONTROL, GSB_CTRL_COMMIT_COUNT);
  ONE(GSB_BLK_CONTROL, GSB_CTRL_IRQ_STATUS);
  ONE(GSB_BLK_CONTROL, GSB_CTRL_IRQ_ENABLE);
  ONE(GSB_BLK_CONTROL, GSB_CTRL_ERROR_STATUS);
  ONE(GSB_BLK_CONTROL, GSB_CTRL_SCRATCH);

  /* Time base */
  ONE(GSB_BLK_TIME, GSB_TIME_CTRL);
  ONE(GSB_BLK_TIME, GSB_TIME_STATUS);
  ONE(GSB_BLK_TIME, GSB_TIME_EVENT);
  ONE(GSB_BLK_TIME, GSB_TIME_U_NS_LO);
  ONE(GSB_BLK_TIME, GSB_TIME_U_NS_HI);
  ONE(GSB_BLK_TIME, GSB_TIME_U_FRAC);
  ONE(GSB_BLK_TIME, GSB_TIME_W_NS_LO);
  ONE(GSB_BLK_TIME, GSB_TIME_W_NS_HI);
  ONE(GSB_BLK_TIME, GSB_TIME_W_FRAC);
  ONE(GSB_BLK_TIME, GSB_TIME_SNAP_EPOCH);
  ONE(GSB_BLK_TIME, GSB_TIME_INCR_LO);
  ONE(GSB_BLK_TIME, GSB_TIME_INCR_HI);
  ONE(GSB_BLK_TIME, GSB_TIME_RATE_INCR_LO);
  ONE(GSB_BLK_TIME, GSB_TIME_RATE_INCR_HI);
  ONE(GSB_BLK_TIME, GSB_TIME_RATE_TIME_LO);
  ONE(GSB_BLK_TIME, GSB_TIME_RATE_TIME_HI);
  ONE(GSB_BLK_TIME, GSB_TIME_RATE_ARM);
  ONE(GSB_BLK_TIME, GSB_TIME_STEP_DELTA_FRAC);
  ONE(GSB_BLK_TIME, GSB_TIME_STEP_DELTA_LO);
  ONE(GSB_BLK_TIME, GSB_TIME_STEP_DELTA_HI);
  ONE(GSB_BLK_TIME, GSB_TIME_STEP_TIME_LO);
  ONE(GSB_BLK_TIME, GSB_TIME_STEP_TIME_HI);
  ONE(GSB_BLK_TIME, GSB_TIME_STEP_ARM);
  ROW(GSB_BLK_TIME, GSB_TIME_OFFSET_FRAC, epochs);
  ROW(GSB_BLK_TIME, GSB_TIME_OFFSET_LO, epochs);
  ROW(GSB_BLK_TIME, GSB_TIME_OFFSET_HI, epochs);
  ONE(GSB_BLK_TIME, GSB_TIME_PPS_WIDTH);
  ONE(GSB_BLK_TIME, GSB_TIME_CAP_U_NS_LO);
  ONE(GSB_BLK_TIME, GSB_TIME_CAP_U_NS_HI);
  ONE(GSB_BLK_TIME, GSB_TIME_CAP_U_FRAC);
  ONE(GSB_BLK_TIME, GSB_TIME_CAP_EPOCH);
  ONE(GSB_BLK_TIME, GSB_TIME_CAP_W_NS_LO);
  ONE(GSB_BLK_TIME, GSB_TIME_CAP_W_NS_HI);
  ONE(GSB_BLK_TIME, GSB_TIME_CAP_W_FRAC);
  ONE(GSB_BLK_TIME, GSB_TIME_CAP_COUNT);

  /* Ports */
  PORT_REG(GSB_PORT_CONTROL, ports);
  PORT_REG(GSB_PORT_STATUS, ports);
  PORT_REG(GSB_PORT_MAX_LENGTH, ports);
  PORT_REG(GSB_PORT_PROBE_ETHERTYPE, ports);
  PORT_REG(GSB_PORT_FRAMES_LO, ports);
  PORT_REG(GSB_PORT_FRAMES_HI, ports);
  PORT_REG(GSB_PORT_GOOD_FRAMES_LO, ports);
  PORT_REG(GSB_PORT_GOOD_FRAMES_HI, ports);
  PORT_REG(GSB_PORT_BYTES_LO, ports);
  PORT_REG(GSB_PORT_BYTES_HI, ports);
  PORT_REG(GSB_PORT_FCS_ERRORS, ports);
  PORT_REG(GSB_PORT_RUNTS, ports);
  PORT_REG(GSB_PORT_OVERSIZE, ports);
  PORT_REG(GSB_PORT_CODE_ERRORS, ports);
  PORT_REG(GSB_PORT_PREAMBLE_ERRORS, ports);
  PORT_REG(GSB_PORT_GAP_ERRORS, ports);
  PORT_REG(GSB_PORT_INGRESS_OVERRUNS, ports);
  PORT_REG(GSB_PORT_INGRESS_TRUNCATED, ports);
  PORT_REG(GSB_PORT_RECORD_PEAK, ports);

  /* Classifier */
  ONE(GSB_BLK_CLASSIFY, GSB_CLS_CONTROL);
  ONE(GSB_BLK_CLASSIFY, GSB_CLS_STATUS);
  ONE(GSB_BLK_CLASSIFY, GSB_CLS_SIZES);
  ONE(GSB_BLK_CLASSIFY, GSB_CLS_TICK_COUNT);
  ONE(GSB_BLK_CLASSIFY, GSB_CLS_ORDER_COUNT);
  ONE(GSB_BLK_CLASSIFY, GSB_CLS_PROBE_COUNT);
  ONE(GSB_BLK_CLASSIFY, GSB_CLS_IGNORE_COUNT);
  ONE(GSB_BLK_CLASSIFY, GSB_CLS_MISS_COUNT);
  ONE(GSB_BLK_CLASSIFY, GSB_CLS_DEMOTE_COUNT);
  ONE(GSB_BLK_CLASSIFY, GSB_CLS_STALE_MARKER_COUNT);
  ONE(GSB_BLK_CLASSIFY, GSB_CLS_BARRIER_COUNT);
  GRID(GSB_BLK_CLASSIFY, GSB_CLS_RULE_VALUE, rules, rule_words);
  GRID(GSB_BLK_CLASSIFY, GSB_CLS_RULE_MASK, rules, rule_words);
  ROW(GSB_BLK_CLASSIFY, GSB_CLS_RULE_RESULT, rules);
  GRID(GSB_BLK_CLASSIFY, GSB_CLS_PROFILE_FIELD, profiles, fields);
  GRID(GSB_BLK_CLASSIFY, GSB_CLS_PROFILE_MASK_LO, profiles, fields);
  GRID(GSB_BLK_CLASSIFY, GSB_CLS_PROFILE_MASK_HI, profiles, fields);

  /* Correlator */
  ONE(GSB_BLK_CORR, GSB_CORR_CONTROL);
  ONE(GSB_BLK_CORR, GSB_CORR_STATUS);
  ONE(GSB_BLK_CORR, GSB_CORR_UNMATCHED);
  ONE(GSB_BLK_CORR, GSB_CORR_EXPIRED);
  ONE(GSB_BLK_CORR, GSB_CORR_TABLE_FULL);
  ONE(GSB_BLK_CORR, GSB_CORR_DUPLICATES);
  ONE(GSB_BLK_CORR, GSB_CORR_REPEATS);
  ONE(GSB_BLK_CORR, GSB_CORR_RETRACTS);
  ONE(GSB_BLK_CORR, GSB_CORR_STALE_PENDING);
  ONE(GSB_BLK_CORR, GSB_CORR_WAITS);
  ONE(GSB_BLK_CORR, GSB_CORR_SAMPLES_LO);
  ONE(GSB_BLK_CORR, GSB_CORR_SAMPLES_HI);
  ONE(GSB_BLK_CORR, GSB_CORR_CYCLES_LO);
  ONE(GSB_BLK_CORR, GSB_CORR_CYCLES_HI);
  ROW(GSB_BLK_CORR, GSB_CORR_STASH_PEAK, banks);
  ROW(GSB_BLK_CORR, GSB_CORR_BANK_OPS_LO, banks);
  ROW(GSB_BLK_CORR, GSB_CORR_BANK_OPS_HI, banks);
  GRID(GSB_BLK_CORR, GSB_CORR_GROUP_ACTIVE, slots, groups);
  ROW(GSB_BLK_CORR, GSB_CORR_GROUP, groups);

  /* Sample router */
  ONE(GSB_BLK_ROUTER, GSB_ROUTER_CONTROL);
  ONE(GSB_BLK_ROUTER, GSB_ROUTER_STATUS);
  ONE(GSB_BLK_ROUTER, GSB_ROUTER_INTERVAL_PERIOD);
  ONE(GSB_BLK_ROUTER, GSB_ROUTER_SAMPLES);
  ONE(GSB_BLK_ROUTER, GSB_ROUTER_HIST_SAMPLES);
  ONE(GSB_BLK_ROUTER, GSB_ROUTER_DMA_SAMPLES);
  ONE(GSB_BLK_ROUTER, GSB_ROUTER_BELOW_THRESHOLD);
  ONE(GSB_BLK_ROUTER, GSB_ROUTER_UNMAPPED);
  ONE(GSB_BLK_ROUTER, GSB_ROUTER_SWAPS);
  ONE(GSB_BLK_ROUTER, GSB_ROUTER_SWAP_CONFLICTS);
  GRID(GSB_BLK_ROUTER, GSB_ROUTER_MAP_ACTIVE, slots, sources);
  GRID(GSB_BLK_ROUTER, GSB_ROUTER_THRESHOLD_ACTIVE, slots, rings);
  ROW(GSB_BLK_ROUTER, GSB_ROUTER_MAP, sources);
  ROW(GSB_BLK_ROUTER, GSB_ROUTER_THRESHOLD, rings);

  /* Histogram engine and frozen bins */
  ONE(GSB_BLK_HIST, GSB_HIST_STATUS);
  ONE(GSB_BLK_HIST, GSB_HIST_BANK0_INTERVAL);
  ONE(GSB_BLK_HIST, GSB_HIST_BANK1_INTERVAL);
  ONE(GSB_BLK_HIST, GSB_HIST_FROZEN_INTERVAL);
  GRID(GSB_BLK_HIST, GSB_HIST_QUANTILE_RESULT, hists, quantiles);
  ROW(GSB_BLK_HIST, GSB_HIST_STAT_COUNT_LO, hists);
  ROW(GSB_BLK_HIST, GSB_HIST_STAT_COUNT_HI, hists);
  ROW(GSB_BLK_HIST, GSB_HIST_STAT_MIN, hists);
  ROW(GSB_BLK_HIST, GSB_HIST_STAT_MAX, hists);
  ROW(GSB_BLK_HIST, GSB_HIST_STAT_SUM_LO, hists);
  ROW(GSB_BLK_HIST, GSB_HIST_STAT_SUM_HI, hists);
  GRID(GSB_BLK_HIST, GSB_HIST_STAT_SUMSQ, hists, sumsq_words);
  ROW(GSB_BLK_HIST, GSB_HIST_MAP_CONFIG, hists);
  ROW(GSB_BLK_HIST, GSB_HIST_MAP_OFFSET, hists);
  ROW(GSB_BLK_HIST, GSB_HIST_QUANTILE_FRACTION, quantiles);
  GRID(0u, GSB_HIST_BIN_LO, hists, bins);
  GRID(0u, GSB_HIST_BIN_HI, hists, bins);

  /* Probe generator */
  ONE(GSB_BLK_PROBE_GEN, GSB_PGEN_CONTROL);
  ONE(GSB_BLK_PROBE_GEN, GSB_PGEN_STATUS);
  ONE(GSB_BLK_PROBE_GEN, GSB_PGEN_ETHERTYPE);
  ROW(GSB_BLK_PROBE_GEN, GSB_PGEN_FRAMES_LO, lanes);
  ROW(GSB_BLK_PROBE_GEN, GSB_PGEN_FRAMES_HI, lanes);
  ROW(GSB_BLK_PROBE_GEN, GSB_PGEN_ABANDONED, lanes);
  ROW(GSB_BLK_PROBE_GEN, GSB_PGEN_SEQUENCE, lanes);
  LANE_ACTIVE_REG(GSB_PGEN_LANE_CONTROL, slots, lanes);
  LANE_ACTIVE_REG(GSB_PGEN_LANE_INTERVAL, slots, lanes);
  LANE_ACTIVE_REG(GSB_PGEN_LANE_LENGTH, slots, lanes);
  LANE_ACTIVE_REG(GSB_PGEN_LANE_DST_MAC_LO, slots, lanes);
  LANE_ACTIVE_REG(GSB_PGEN_LANE_DST_MAC_HI, slots, lanes);
  LANE_ACTIVE_REG(GSB_PGEN_LANE_SRC_MAC_LO, slots, lanes);
  LANE_ACTIVE_REG(GSB_PGEN_LANE_SRC_MAC_HI, slots, lanes);
  LANE_REG(GSB_PGEN_LANE_CONTROL, lanes);
  LANE_REG(GSB_PGEN_LANE_INTERVAL, lanes);
  LANE_REG(GSB_PGEN_LANE_LENGTH, lanes);
  LANE_REG(GSB_PGEN_LANE_DST_MAC_LO, lanes);
  LANE_REG(GSB_PGEN_LANE_DST_MAC_HI, lanes);
  LANE_REG(GSB_PGEN_LANE_SRC_MAC_LO, lanes);
  LANE_REG(GSB_PGEN_LANE_SRC_MAC_HI, lanes);

  /* Probe checker */
  ONE(GSB_BLK_PROBE_CHK, GSB_PCHK_CONTROL);
  ONE(GSB_BLK_PROBE_CHK, GSB_PCHK_STATUS);
  ONE(GSB_BLK_PROBE_CHK, GSB_PCHK_LOCK_RUN);
  ONE(GSB_BLK_PROBE_CHK, GSB_PCHK_LOCK_WINDOW);
  ONE(GSB_BLK_PROBE_CHK, GSB_PCHK_LOCK_THRESHOLD);
  GRID(GSB_BLK_PROBE_CHK, GSB_PCHK_STREAM_COUNT_LO, streams, stream_counters);
  GRID(GSB_BLK_PROBE_CHK, GSB_PCHK_STREAM_COUNT_HI, streams, stream_counters);
  ROW(GSB_BLK_PROBE_CHK, GSB_PCHK_EXPECTED, streams);
  GRID(GSB_BLK_PROBE_CHK, GSB_PCHK_LANE_COUNT_LO, ports, lane_counters);
  GRID(GSB_BLK_PROBE_CHK, GSB_PCHK_LANE_COUNT_HI, ports, lane_counters);
  GRID(GSB_BLK_PROBE_CHK, GSB_PCHK_STREAM_ACTIVE, slots, streams);
  ROW(GSB_BLK_PROBE_CHK, GSB_PCHK_STREAM, streams);

  /* Record DMA */
  ONE(GSB_BLK_DMA, GSB_DMA_CONTROL);
  ONE(GSB_BLK_DMA, GSB_DMA_STATUS);
  ONE(GSB_BLK_DMA, GSB_DMA_IRQ_STATUS);
  ONE(GSB_BLK_DMA, GSB_DMA_STRAY_RESPONSES);
  RING_REG(GSB_DMA_RING_CONTROL, rings);
  RING_REG(GSB_DMA_RING_SIZE, rings);
  RING_REG(GSB_DMA_RING_BASE_LO, rings);
  RING_REG(GSB_DMA_RING_BASE_HI, rings);
  RING_REG(GSB_DMA_RING_WRITE_INDEX, rings);
  RING_REG(GSB_DMA_RING_READ_INDEX, rings);
  RING_REG(GSB_DMA_RING_FLUSH_TIMEOUT, rings);
  RING_REG(GSB_DMA_RING_IRQ_COUNT, rings);
  RING_REG(GSB_DMA_RING_IRQ_TIMEOUT, rings);
  RING_REG(GSB_DMA_RING_RECORD_NUMBER, rings);
  RING_REG(GSB_DMA_RING_WRITTEN_LO, rings);
  RING_REG(GSB_DMA_RING_WRITTEN_HI, rings);
  RING_REG(GSB_DMA_RING_DROP_FULL, rings);
  RING_REG(GSB_DMA_RING_DROP_STAGING, rings);
  RING_REG(GSB_DMA_RING_DROP_STOPPED, rings);
  RING_REG(GSB_DMA_RING_ERRORS, rings);

  return overflow ? -1 : register_count;
}

/* ----------------------------------------------------------------------------
 * Entries
 * ---------------------------------------------------------------------------- */

int gsb_regmap_beyond_count(void) { return beyond_count; }

static const entry_t *entry_of(int list, int index) {
  if (list == 0 && index >= 0 && index < register_count) return &registers[index];
  if (list == 1 && index >= 0 && index < beyond_count) return &beyond[index];
  return NULL;
}

/* List 0 holds the registers, list 1 the words one past each array */
int gsb_regmap_address(int list, int index) {
  const entry_t *entry = entry_of(list, index);
  return entry ? (int)entry->address : -1;
}

/* Header name with its indices, for messages */
const char *gsb_regmap_name(int list, int index) {
  static char    text[NAME_LEN + 32];
  const entry_t *entry = entry_of(list, index);
  if (entry == NULL) return "";
  if (entry->second >= 0)
    snprintf(text, sizeof text, "%s(%d, %d)", entry->name, entry->first, entry->second);
  else if (entry->first >= 0)
    snprintf(text, sizeof text, "%s(%d)", entry->name, entry->first);
  else
    snprintf(text, sizeof text, "%s", entry->name);
  return text;
}

/* Header name without indices, which selects the registers that move on
 * their own */
const char *gsb_regmap_macro(int list, int index) {
  const entry_t *entry = entry_of(list, index);
  return entry ? entry->name : "";
}

#ifdef __cplusplus
}
#endif
