/* ============================================================================
 * gsb_regs.h : Grassbird-XLM register offsets and fields
 * ============================================================================ */

#ifndef GSB_REGS_H
#define GSB_REGS_H

#include <stdint.h>

/* ----------------------------------------------------------------------------
 * Register blocks
 * ---------------------------------------------------------------------------- */

#define GSB_BLK_CONTROL                       0x00000u
#define GSB_BLK_TIME                          0x10000u
#define GSB_BLK_PORT                          0x20000u
#define GSB_BLK_CLASSIFY                      0x30000u
#define GSB_BLK_CORR                          0x40000u
#define GSB_BLK_ROUTER                        0x50000u
#define GSB_BLK_HIST                          0x60000u
#define GSB_BLK_PROBE_GEN                     0x70000u
#define GSB_BLK_HIST_BINS                     0x80000u
#define GSB_BLK_HIST_BIN2                     0x90000u
#define GSB_BLK_PROBE_CHK                     0xA0000u
#define GSB_BLK_DMA                           0xB0000u
#define GSB_SHADOW                            0x08000u

/* ----------------------------------------------------------------------------
 * Control
 * ---------------------------------------------------------------------------- */

#define GSB_CTRL_ID                           0x000u
#define GSB_CTRL_ID_VALUE                     0x47534258u
#define GSB_CTRL_VERSION                      0x004u
#define GSB_CTRL_VERSION_MAJOR(v)             (((v) >> 16) & 0xFFFFu)
#define GSB_CTRL_VERSION_MINOR(v)             ((v) & 0xFFFFu)
#define GSB_CTRL_CONFIG0                      0x008u
#define GSB_CTRL_CONFIG0_NUM_PORTS(v)         ((v) & 0xFFu)
#define GSB_CTRL_CONFIG0_NUM_GROUPS(v)        (((v) >> 8) & 0xFFu)
#define GSB_CTRL_CONFIG0_NUM_HISTS(v)         (((v) >> 16) & 0xFFu)
#define GSB_CTRL_CONFIG0_TABLE_BANKS(v)       (((v) >> 24) & 0xFFu)
#define GSB_CTRL_CONFIG1                      0x00Cu
#define GSB_CTRL_CONFIG1_NUM_RULES(v)         ((v) & 0xFFFFu)
#define GSB_CTRL_CONFIG1_BUCKETS_PER_HALF(v)  (((v) >> 16) & 0xFFFFu)
#define GSB_CTRL_COMMIT                       0x010u
#define GSB_CTRL_COMMIT_REQUEST               (1u << 0)
#define GSB_CTRL_COMMIT_STATUS                0x014u
#define GSB_CTRL_COMMIT_PENDING               (1u << 0)
#define GSB_CTRL_COMMIT_HELD_SLOT             (1u << 1)
#define GSB_CTRL_COMMIT_HELD_SCAN             (1u << 2)
#define GSB_CTRL_COMMIT_BARRIER               (1u << 3)
#define GSB_CTRL_COMMIT_MAP_DIRTY             (1u << 4)
#define GSB_CTRL_COMMIT_BARRIERS(v)           (((v) >> 5) & 3u)
#define GSB_CTRL_GENERATION                   0x018u
#define GSB_CTRL_GEN_CURRENT(v)               ((v) & 0xFFu)
#define GSB_CTRL_GEN_LIVE_FLOOR(v)            (((v) >> 8) & 0xFFu)
#define GSB_CTRL_COMMIT_LATENCY               0x01Cu
#define GSB_CTRL_COMMIT_LATENCY_MAX           0x020u
#define GSB_CTRL_COMMIT_LATENCY_VALUE(v)      ((v) & 0xFFFFu)
#define GSB_CTRL_CONTROL                      0x024u
#define GSB_CTRL_CONTROL_CLEAR                (1u << 0)
#define GSB_CTRL_COMMIT_COUNT                 0x028u
#define GSB_CTRL_IRQ_STATUS                   0x02Cu
#define GSB_CTRL_IRQ_ENABLE                   0x030u
#define GSB_IRQ_ERROR                         (1u << 0)
#define GSB_IRQ_TABLE_FULL                    (1u << 1)
#define GSB_IRQ_TIME_EVENT                    (1u << 2)
#define GSB_IRQ_LOCK_CHANGE                   (1u << 3)
#define GSB_IRQ_QUANTILE_READY                (1u << 4)
#define GSB_IRQ_HIST_SWAP                     (1u << 5)
#define GSB_IRQ_COMMIT_DONE                   (1u << 6)
#define GSB_IRQ_PROBE_EVENT                   (1u << 7)
#define GSB_IRQ_DMA_RING                      (1u << 8)
#define GSB_CTRL_ERROR_STATUS                 0x034u
#define GSB_ERR_DECODE                        (1u << 0)
#define GSB_ERR_UNIT_ERROR                    (1u << 1)
#define GSB_ERR_TIMEOUT                       (1u << 2)
#define GSB_ERR_COMMIT_OVERRUN                (1u << 3)
#define GSB_CTRL_SCRATCH                      0x038u

/* ----------------------------------------------------------------------------
 * Time base
 * ---------------------------------------------------------------------------- */

#define GSB_TIME_CTRL                         0x000u
#define GSB_TIME_STATUS                       0x004u
#define GSB_TIME_EVENT                        0x008u
#define GSB_TIME_U_NS_LO                      0x010u
#define GSB_TIME_U_NS_HI                      0x014u
#define GSB_TIME_U_FRAC                       0x018u
#define GSB_TIME_W_NS_LO                      0x020u
#define GSB_TIME_W_NS_HI                      0x024u
#define GSB_TIME_W_FRAC                       0x028u
#define GSB_TIME_SNAP_EPOCH                   0x02Cu
#define GSB_TIME_INCR_LO                      0x030u
#define GSB_TIME_INCR_HI                      0x034u
#define GSB_TIME_RATE_INCR_LO                 0x040u
#define GSB_TIME_RATE_INCR_HI                 0x044u
#define GSB_TIME_RATE_TIME_LO                 0x048u
#define GSB_TIME_RATE_TIME_HI                 0x04Cu
#define GSB_TIME_RATE_ARM                     0x050u
#define GSB_TIME_STEP_DELTA_FRAC              0x060u
#define GSB_TIME_STEP_DELTA_LO                0x064u
#define GSB_TIME_STEP_DELTA_HI                0x068u
#define GSB_TIME_STEP_TIME_LO                 0x06Cu
#define GSB_TIME_STEP_TIME_HI                 0x070u
#define GSB_TIME_STEP_ARM                     0x074u
#define GSB_TIME_OFFSET_FRAC(e)               (0x080u + 0x10u * (e))
#define GSB_TIME_OFFSET_LO(e)                 (0x084u + 0x10u * (e))
#define GSB_TIME_OFFSET_HI(e)                 (0x088u + 0x10u * (e))
#define GSB_TIME_PPS_WIDTH                    0x0C0u
#define GSB_TIME_CAP_U_NS_LO                  0x0D0u
#define GSB_TIME_CAP_U_NS_HI                  0x0D4u
#define GSB_TIME_CAP_U_FRAC                   0x0D8u
#define GSB_TIME_CAP_EPOCH                    0x0DCu
#define GSB_TIME_CAP_W_NS_LO                  0x0E0u
#define GSB_TIME_CAP_W_NS_HI                  0x0E4u
#define GSB_TIME_CAP_W_FRAC                   0x0E8u
#define GSB_TIME_CAP_COUNT                    0x0ECu
#define GSB_TIME_CTRL_PPS_OUT_EN              (1u << 0)
#define GSB_TIME_CTRL_PPS_IN_EN               (1u << 1)
#define GSB_TIME_CTRL_CLEAR                   (1u << 8)
#define GSB_TIME_STATUS_RATE_ARMED            (1u << 0)
#define GSB_TIME_STATUS_STEP_ARMED            (1u << 1)
#define GSB_TIME_STATUS_EPOCH(v)              (((v) >> 2) & 3u)
#define GSB_TIME_STATUS_PPS_SEARCH            (1u << 4)
#define GSB_TIME_EVENT_PPS_CAPTURED           (1u << 0)
#define GSB_TIME_EVENT_RATE_APPLIED           (1u << 1)
#define GSB_TIME_EVENT_STEP_APPLIED           (1u << 2)
#define GSB_TIME_EVENT_PPS_OUT                (1u << 3)
#define GSB_TIME_ARM                          (1u << 0)
#define GSB_TIME_INCR_NOMINAL_LO              0x55555555u
#define GSB_TIME_INCR_NOMINAL_HI              0x215u

/* ----------------------------------------------------------------------------
 * Ports, relative to GSB_PORT_BASE(p)
 * ---------------------------------------------------------------------------- */

#define GSB_PORT_BASE(p)                      (GSB_BLK_PORT + 0x400u * (p))
#define GSB_PORT_CONTROL                      0x000u
#define GSB_PORT_CONTROL_RX_ENABLE            (1u << 0)
#define GSB_PORT_CONTROL_TX_ENABLE            (1u << 1)
#define GSB_PORT_CONTROL_CLEAR                (1u << 8)
#define GSB_PORT_STATUS                       0x004u
#define GSB_PORT_STATUS_LOCKED                (1u << 0)
#define GSB_PORT_STATUS_IN_RESET              (1u << 1)
#define GSB_PORT_STATUS_SYNCED                (1u << 2)
#define GSB_PORT_MAX_LENGTH                   0x008u
#define GSB_PORT_MAX_LENGTH_MASK              0x3FFFu
#define GSB_PORT_PROBE_ETHERTYPE              0x00Cu
#define GSB_PORT_FRAMES_LO                    0x040u
#define GSB_PORT_FRAMES_HI                    0x044u
#define GSB_PORT_GOOD_FRAMES_LO               0x048u
#define GSB_PORT_GOOD_FRAMES_HI               0x04Cu
#define GSB_PORT_BYTES_LO                     0x050u
#define GSB_PORT_BYTES_HI                     0x054u
#define GSB_PORT_FCS_ERRORS                   0x058u
#define GSB_PORT_RUNTS                        0x05Cu
#define GSB_PORT_OVERSIZE                     0x060u
#define GSB_PORT_CODE_ERRORS                  0x064u
#define GSB_PORT_PREAMBLE_ERRORS              0x068u
#define GSB_PORT_GAP_ERRORS                   0x06Cu
#define GSB_PORT_INGRESS_OVERRUNS             0x070u
#define GSB_PORT_INGRESS_TRUNCATED            0x074u
#define GSB_PORT_RECORD_PEAK                  0x078u

/* ----------------------------------------------------------------------------
 * Classifier
 * ---------------------------------------------------------------------------- */

#define GSB_CLS_CONTROL                       0x0000u
#define GSB_CLS_STATUS                        0x0004u
#define GSB_CLS_SIZES                         0x0008u
#define GSB_CLS_TICK_COUNT                    0x0010u
#define GSB_CLS_ORDER_COUNT                   0x0014u
#define GSB_CLS_PROBE_COUNT                   0x0018u
#define GSB_CLS_IGNORE_COUNT                  0x001Cu
#define GSB_CLS_MISS_COUNT                    0x0020u
#define GSB_CLS_DEMOTE_COUNT                  0x0024u
#define GSB_CLS_STALE_MARKER_COUNT            0x0028u
#define GSB_CLS_BARRIER_COUNT                 0x002Cu
#define GSB_CLS_RULE_VALUE(r, w)              (0x8000u + 0x40u * (r) + 4u * (w))
#define GSB_CLS_RULE_MASK(r, w)               (0x8014u + 0x40u * (r) + 4u * (w))
#define GSB_CLS_RULE_RESULT(r)                (0x8028u + 0x40u * (r))
#define GSB_CLS_RESULT(role, group, profile) \
  (((uint32_t)(role) & 3u) | (((uint32_t)(group) & 15u) << 4) | \
   (((uint32_t)(profile) & 15u) << 8) | (1u << 31))
#define GSB_ROLE_IGNORE                       0u
#define GSB_ROLE_TICK                         1u
#define GSB_ROLE_ORDER                        2u
#define GSB_ROLE_PROBE                        3u
#define GSB_CLS_PROFILE_FIELD(p, f)           (0xC000u + 0x40u * (p) + 0x10u * (f))
#define GSB_CLS_PROFILE_MASK_LO(p, f)         (0xC004u + 0x40u * (p) + 0x10u * (f))
#define GSB_CLS_PROFILE_MASK_HI(p, f)         (0xC008u + 0x40u * (p) + 0x10u * (f))
#define GSB_CLS_FIELD(offset, size)           (((uint32_t)(offset) & 0x7Fu) | (((uint32_t)(size) & 15u) << 8))
#define GSB_CLS_CONTROL_CLEAR                 (1u << 0)
#define GSB_CLS_STATUS_BARRIER_PENDING        (1u << 0)
#define GSB_CLS_STATUS_BARRIERS(v)            (((v) >> 4) & 7u)
#define GSB_CLS_STATUS_ARRIVED(v)             (((v) >> 8) & 0xFFu)
#define GSB_CLS_STATUS_BARRIER_GEN(v)         (((v) >> 16) & 0xFFu)
#define GSB_CLS_STATUS_ACTIVE_GEN(v)          (((v) >> 24) & 0xFFu)
#define GSB_CLS_SIZES_NUM_RULES(v)            ((v) & 0xFFFFu)
#define GSB_CLS_SIZES_NUM_PROFILES(v)         (((v) >> 16) & 0xFFu)
#define GSB_CLS_SIZES_NUM_PORTS(v)            (((v) >> 24) & 0xFu)

/* ----------------------------------------------------------------------------
 * Correlator
 * ---------------------------------------------------------------------------- */

#define GSB_CORR_CONTROL                      0x0000u
#define GSB_CORR_STATUS                       0x0004u
#define GSB_CORR_UNMATCHED                    0x0010u
#define GSB_CORR_EXPIRED                      0x0014u
#define GSB_CORR_TABLE_FULL                   0x0018u
#define GSB_CORR_DUPLICATES                   0x001Cu
#define GSB_CORR_REPEATS                      0x0020u
#define GSB_CORR_RETRACTS                     0x0024u
#define GSB_CORR_STALE_PENDING                0x0028u
#define GSB_CORR_WAITS                        0x002Cu
#define GSB_CORR_SAMPLES_LO                   0x0030u
#define GSB_CORR_SAMPLES_HI                   0x0034u
#define GSB_CORR_CYCLES_LO                    0x0038u
#define GSB_CORR_CYCLES_HI                    0x003Cu
#define GSB_CORR_STASH_PEAK(b)                (0x0040u + 4u * (b))
#define GSB_CORR_BANK_OPS_LO(b)               (0x0060u + 8u * (b))
#define GSB_CORR_BANK_OPS_HI(b)               (0x0064u + 8u * (b))
#define GSB_CORR_GROUP_ACTIVE(n, g)           (0x1000u + 0x40u * (n) + 4u * (g))
#define GSB_CORR_GROUP(g)                     (0x8000u + 4u * (g))
#define GSB_CORR_GROUP_AGE(limit64)           ((uint32_t)(limit64) & 0x7FFFu)
#define GSB_CORR_GROUP_ALL_MATCH              (1u << 16)
#define GSB_CORR_GROUP_RESTART                (1u << 17)
#define GSB_CORR_CONTROL_CLEAR                (1u << 0)
#define GSB_CORR_STATUS_IDLE                  (1u << 0)
#define GSB_CORR_STATUS_READY                 (1u << 1)
#define GSB_CORR_STASH_PEAK_VALUE(v)          ((v) & 0x1Fu)
#define GSB_CORR_GROUP_FVG(v)                 (((v) >> 24) & 0xFFu)

/* ----------------------------------------------------------------------------
 * Sample router
 * ---------------------------------------------------------------------------- */

#define GSB_ROUTER_CONTROL                    0x0000u
#define GSB_ROUTER_CONTROL_CLEAR              (1u << 0)
#define GSB_ROUTER_CONTROL_SWAP               (1u << 1)
#define GSB_ROUTER_STATUS                     0x0004u
#define GSB_ROUTER_INTERVAL_PERIOD            0x0008u
#define GSB_ROUTER_SAMPLES                    0x0010u
#define GSB_ROUTER_HIST_SAMPLES               0x0014u
#define GSB_ROUTER_DMA_SAMPLES                0x0018u
#define GSB_ROUTER_BELOW_THRESHOLD            0x001Cu
#define GSB_ROUTER_UNMAPPED                   0x0020u
#define GSB_ROUTER_SWAPS                      0x0024u
#define GSB_ROUTER_SWAP_CONFLICTS             0x0028u
#define GSB_ROUTER_MAP_ACTIVE(n, s)           (0x1000u + 0x100u * (n) + 4u * (s))
#define GSB_ROUTER_THRESHOLD_ACTIVE(n, r)     (0x1080u + 0x100u * (n) + 4u * (r))
#define GSB_ROUTER_MAP(s)                     (0x8000u + 4u * (s))
#define GSB_ROUTER_MAP_HIST(h)                (((uint32_t)(h) & 31u) | (1u << 8))
#define GSB_ROUTER_MAP_RING(r)                ((((uint32_t)(r) & 3u) << 16) | (1u << 24))
#define GSB_ROUTER_THRESHOLD(r)               (0x8080u + 4u * (r))
#define GSB_ROUTER_STATUS_ACTIVE_BANK         (1u << 0)
#define GSB_ROUTER_STATUS_SWAP_PENDING        (1u << 1)
#define GSB_ROUTER_STATUS_SPLIT_ACTIVE        (1u << 2)
#define GSB_ROUTER_STATUS_SPLIT_GEN(v)        (((v) >> 8) & 0xFFu)
#define GSB_ROUTER_STATUS_INTERVAL(v)         (((v) >> 16) & 0xFFFFu)

/* ----------------------------------------------------------------------------
 * Histogram engine
 * ---------------------------------------------------------------------------- */

#define GSB_HIST_STATUS                       0x0000u
#define GSB_HIST_BANK0_INTERVAL               0x0004u
#define GSB_HIST_BANK1_INTERVAL               0x0008u
#define GSB_HIST_FROZEN_INTERVAL              0x000Cu
#define GSB_HIST_QUANTILE_RESULT(h, k)        (0x0400u + 4u * (4u * (h) + (k)))
#define GSB_HIST_QUANTILE_VALID               (1u << 31)
#define GSB_HIST_STAT_COUNT_LO(h)             (0x1000u + 0x40u * (h))
#define GSB_HIST_STAT_COUNT_HI(h)             (0x1004u + 0x40u * (h))
#define GSB_HIST_STAT_MIN(h)                  (0x1008u + 0x40u * (h))
#define GSB_HIST_STAT_MAX(h)                  (0x100Cu + 0x40u * (h))
#define GSB_HIST_STAT_SUM_LO(h)               (0x1010u + 0x40u * (h))
#define GSB_HIST_STAT_SUM_HI(h)               (0x1014u + 0x40u * (h))
#define GSB_HIST_STAT_SUMSQ(h, i)             (0x1018u + 0x40u * (h) + 4u * (i))
#define GSB_HIST_MAP_CONFIG(h)                (0x8000u + 8u * (h))
#define GSB_HIST_MAP_LINEAR                   (1u << 0)
#define GSB_HIST_MAP_SHIFT(s)                 (((uint32_t)(s) & 31u) << 8)
#define GSB_HIST_MAP_OFFSET(h)                (0x8004u + 8u * (h))
#define GSB_HIST_QUANTILE_FRACTION(k)         (0x8400u + 4u * (k))
#define GSB_HIST_BIN_LO(h, b)                 (GSB_BLK_HIST_BINS + 8u * (512u * (h) + (b)))
#define GSB_HIST_BIN_HI(h, b)                 (GSB_HIST_BIN_LO(h, b) + 4u)
#define GSB_HIST_STATUS_ACTIVE_BANK           (1u << 0)
#define GSB_HIST_STATUS_FROZEN_VALID          (1u << 1)
#define GSB_HIST_STATUS_FROZEN_BANK           (1u << 2)
#define GSB_HIST_STATUS_SCAN_BUSY             (1u << 3)
#define GSB_HIST_STATUS_INIT_BUSY             (1u << 4)
#define GSB_HIST_STATUS_RESULT_VALID          (1u << 5)
#define GSB_HIST_QUANTILE_BIN(v)              ((v) & 0x1FFu)
#define GSB_HIST_INTERVAL_VALUE(v)            ((v) & 0xFFFFu)

/* ----------------------------------------------------------------------------
 * Probe generator
 * ---------------------------------------------------------------------------- */

#define GSB_PGEN_CONTROL                      0x0000u
#define GSB_PGEN_CONTROL_CLEAR                (1u << 0)
#define GSB_PGEN_STATUS                       0x0004u
#define GSB_PGEN_STATUS_BUSY(v)               ((v) & 0xFFu)
#define GSB_PGEN_ETHERTYPE                    0x0008u
#define GSB_PGEN_FRAMES_LO(i)                 (0x0100u + 0x10u * (i))
#define GSB_PGEN_FRAMES_HI(i)                 (0x0104u + 0x10u * (i))
#define GSB_PGEN_ABANDONED(i)                 (0x0108u + 0x10u * (i))
#define GSB_PGEN_SEQUENCE(i)                  (0x010Cu + 0x10u * (i))
#define GSB_PGEN_LANE_ACTIVE(n, i)            (0x1000u + 0x100u * (n) + 0x20u * (i))
#define GSB_PGEN_LANE(i)                      (0x8000u + 0x20u * (i))
#define GSB_PGEN_LANE_CONTROL                 0x00u
#define GSB_PGEN_LANE_ENABLE                  (1u << 0)
#define GSB_PGEN_LANE_PRBS(order)             (((uint32_t)(order) & 3u) << 4)
#define GSB_PGEN_LANE_STREAM(s)               (((uint32_t)(s) & 7u) << 8)
#define GSB_PGEN_LANE_INTERVAL                0x04u
#define GSB_PGEN_LANE_LENGTH                  0x08u
#define GSB_PGEN_LANE_DST_MAC_LO              0x0Cu
#define GSB_PGEN_LANE_DST_MAC_HI              0x10u
#define GSB_PGEN_LANE_SRC_MAC_LO              0x14u
#define GSB_PGEN_LANE_SRC_MAC_HI              0x18u

/* ----------------------------------------------------------------------------
 * Probe checker
 * ---------------------------------------------------------------------------- */

#define GSB_PCHK_CONTROL                      0x0000u
#define GSB_PCHK_CONTROL_CLEAR                (1u << 0)
#define GSB_PCHK_CONTROL_RESTART(s)           (1u << (8 + (s)))
#define GSB_PCHK_STATUS                       0x0004u
#define GSB_PCHK_STATUS_LOCKED(v)             ((v) & 0xFFu)
#define GSB_PCHK_STATUS_STARTED(v)            (((v) >> 8) & 0xFFu)
#define GSB_PCHK_STATUS_STREAMS(v)            (((v) >> 16) & 0xFFu)
#define GSB_PCHK_LOCK_RUN                     0x0008u
#define GSB_PCHK_LOCK_WINDOW                  0x000Cu
#define GSB_PCHK_LOCK_THRESHOLD               0x0010u
#define GSB_PCHK_STREAM_COUNT_LO(s, k)        (0x0100u + 0x40u * (s) + 8u * (k))
#define GSB_PCHK_STREAM_COUNT_HI(s, k)        (0x0104u + 0x40u * (s) + 8u * (k))
#define GSB_PCHK_EXPECTED(s)                  (0x0138u + 0x40u * (s))
#define GSB_PCHK_LANE_COUNT_LO(p, k)          (0x0400u + 0x40u * (p) + 8u * (k))
#define GSB_PCHK_LANE_COUNT_HI(p, k)          (0x0404u + 0x40u * (p) + 8u * (k))
#define GSB_PCHK_STREAM_ACTIVE(n, s)          (0x1000u + 0x100u * (n) + 4u * (s))
#define GSB_PCHK_STREAM(s)                    (0x8000u + 4u * (s))
#define GSB_PCHK_STREAM_ENABLE                (1u << 0)
#define GSB_PCHK_STREAM_PORT(p)               (((uint32_t)(p) & 7u) << 4)
#define GSB_PCHK_STREAM_ORDER(order)          (((uint32_t)(order) & 3u) << 8)
#define GSB_PCHK_RECEIVED                     0u
#define GSB_PCHK_LOST                         1u
#define GSB_PCHK_DUPLICATE                    2u
#define GSB_PCHK_REORDERED                    3u
#define GSB_PCHK_LATE                         4u
#define GSB_PCHK_BAD                          5u
#define GSB_PCHK_FLUSHED                      6u
#define GSB_PCHK_CHECKED_BITS                 0u
#define GSB_PCHK_ERROR_BITS                   1u
#define GSB_PCHK_UNLOCKED_BITS                2u
#define GSB_PCHK_LOCK_GAINS                   3u
#define GSB_PCHK_LOCK_LOSSES                  4u
#define GSB_PCHK_FRAMES                       5u
#define GSB_PCHK_MISROUTED                    6u
#define GSB_PCHK_RESEEDS                      7u

/* ----------------------------------------------------------------------------
 * Record DMA
 * ---------------------------------------------------------------------------- */

#define GSB_DMA_CONTROL                       0x000u
#define GSB_DMA_CONTROL_CLEAR                 (1u << 0)
#define GSB_DMA_STATUS                        0x004u
#define GSB_DMA_STATUS_ENABLED(v)             ((v) & 0xFu)
#define GSB_DMA_STATUS_STOPPED(v)             (((v) >> 4) & 0xFu)
#define GSB_DMA_STATUS_BUSY(v)                (((v) >> 8) & 0xFu)
#define GSB_DMA_STATUS_OUTSTANDING(v)         (((v) >> 16) & 0x3Fu)
#define GSB_DMA_IRQ_STATUS                    0x008u
#define GSB_DMA_IRQ_MODERATION(r)             (1u << (r))
#define GSB_DMA_IRQ_ERROR(r)                  (1u << (4 + (r)))
#define GSB_DMA_STRAY_RESPONSES               0x00Cu
#define GSB_DMA_RING(r)                       (0x100u + 0x100u * (r))
#define GSB_DMA_RING_CONTROL                  0x00u
#define GSB_DMA_RING_ENABLE                   (1u << 0)
#define GSB_DMA_RING_SIZE                     0x04u
#define GSB_DMA_RING_BASE_LO                  0x08u
#define GSB_DMA_RING_BASE_HI                  0x0Cu
#define GSB_DMA_RING_WRITE_INDEX              0x10u
#define GSB_DMA_RING_READ_INDEX               0x14u
#define GSB_DMA_RING_FLUSH_TIMEOUT            0x18u
#define GSB_DMA_RING_IRQ_COUNT                0x1Cu
#define GSB_DMA_RING_IRQ_TIMEOUT              0x20u
#define GSB_DMA_RING_RECORD_NUMBER            0x24u
#define GSB_DMA_RING_WRITTEN_LO               0x30u
#define GSB_DMA_RING_WRITTEN_HI               0x34u
#define GSB_DMA_RING_DROP_FULL                0x38u
#define GSB_DMA_RING_DROP_STAGING             0x3Cu
#define GSB_DMA_RING_DROP_STOPPED             0x40u
#define GSB_DMA_RING_ERRORS                   0x44u

#endif
