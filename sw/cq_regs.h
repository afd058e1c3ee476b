/* Casiquiare-DBA register map */

#ifndef CQ_REGS_H
#define CQ_REGS_H

#include <stdint.h>

/* Global registers */
#define CQ_ID                   0x000u
#define CQ_CONFIG0              0x004u
#define CQ_CONFIG1              0x008u
#define CQ_STATUS               0x00Cu
#define CQ_IRQ_STATUS           0x010u
#define CQ_IRQ_ENABLE           0x014u
#define CQ_OVERFLOW_STICKY      0x018u
#define CQ_PROFILE_REFUSED      0x01Cu
#define CQ_TBL_CMD              0x020u
#define CQ_TBL_STATUS           0x024u
#define CQ_TBL_DATA(n)          ((n) < 4u ? 0x030u + 4u * (n) : 0x050u + 4u * ((n) - 4u))
#define CQ_TBL_DATA_WORDS       8u
#define CQ_COMMIT               0x040u
#define CQ_COMMIT_PENDING       0x044u
#define CQ_COMMIT_REFUSED       0x048u
#define CQ_COMMIT_SCALED        0x04Cu

#define CQ_ID_VALUE             0x43510103u
#define CQ_ID_PREFIX(v)         (((v) >> 16) & 0xFFFFu)
#define CQ_ID_MAJOR(v)          (((v) >> 8) & 0xFFu)
#define CQ_ID_MINOR(v)          ((v) & 0xFFu)

#define CQ_CONFIG0_VARIANT(v)   ((v) & 0x3u)
#define CQ_VARIANT_XGS          0u
#define CQ_VARIANT_GPON         1u
#define CQ_VARIANT_50G          2u
#define CQ_CONFIG0_PORTS(v)     (((v) >> 8) & 0x1Fu)
#define CQ_CONFIG1_TCONTS(v)    ((v) & 0x7FFu)
#define CQ_CONFIG1_ONUS(v)      (((v) >> 16) & 0x1FFu)

#define CQ_STATUS_INIT_DONE     (1u << 0)

/* Interrupt bits, in IRQ_STATUS and IRQ_ENABLE */
#define CQ_IRQ_MISS             (1u << 0)
#define CQ_IRQ_OVERRUN          (1u << 1)
#define CQ_IRQ_FIFO_OVERFLOW    (1u << 2)
#define CQ_IRQ_COMMIT_REFUSED   (1u << 3)
#define CQ_IRQ_ASSURED_SCALED   (1u << 4)
#define CQ_IRQ_QUIET_LATE       (1u << 5)
#define CQ_IRQ_GUARANTEE_DROP   (1u << 6)
#define CQ_IRQ_FORECAST_LATE    (1u << 7)
#define CQ_IRQ_FORECAST_DROP    (1u << 8)
#define CQ_IRQ_ONU_WAKE         (1u << 9)

/* Table command */
#define CQ_TBL_SLA_SHADOW       0u
#define CQ_TBL_SLA_ACTIVE       1u
#define CQ_TBL_STATE            2u
#define CQ_TBL_MAP              3u
#define CQ_TBL_ONU              4u
#define CQ_TBL_DEACTIVATE       5u
#define CQ_TBL_STATS            6u

#define CQ_OP_READ              0u
#define CQ_OP_WRITE             1u
#define CQ_OP_WRITE_MODE        2u
#define CQ_OP_LOOKUP            0u
#define CQ_OP_INSERT            1u
#define CQ_OP_DELETE            2u
#define CQ_OP_DEACTIVATE        1u
#define CQ_OP_READ_CLEAR        1u

#define CQ_TBL_CMD_VALUE(table, op, port, index) \
  (((uint32_t)(table) & 0x7u) | (((uint32_t)(op) & 0x3u) << 4) | \
   (((uint32_t)(port) & 0xFu) << 8) | (((uint32_t)(index) & 0x3FFu) << 16))

#define CQ_TBL_STATUS_BUSY      (1u << 0)
#define CQ_TBL_STATUS_RESULT(v) (((v) >> 4) & 0xFu)
#define CQ_TBL_STATUS_DROPPED   (1u << 8)

#define CQ_RESULT_DONE          0u
#define CQ_RESULT_BUSY          1u
#define CQ_RESULT_MAP_FULL      2u
#define CQ_RESULT_MAP_DUPLICATE 3u
#define CQ_RESULT_MAP_NOT_FOUND 4u
#define CQ_RESULT_FIXED_LIMIT   5u
#define CQ_RESULT_BAD_COMMAND   6u
#define CQ_RESULT_CHANNEL_HELD  7u

/* Map lookup result in TBL_DATA0 */
#define CQ_MAP_INDEX(v)         (((v) >> 16) & 0x3FFu)
#define CQ_MAP_FOUND            (1u << 31)

/* ONU config in TBL_DATA0: a write sets the shadow profile index and the PLOAM request, a mode
   write (CQ_OP_WRITE_MODE) sets the mode alone and clears the wake flag, a read also returns the
   profile index in force, the mode and the wake flag */
#define CQ_ONU_PROFILE(p)       ((uint32_t)(p) & 0x3u)
#define CQ_ONU_PLOAM_REQUEST    (1u << 2)
#define CQ_ONU_SHADOW_PROFILE(v) ((v) & 0x3u)
#define CQ_ONU_ACTIVE_PROFILE(v) (((v) >> 4) & 0x3u)
#define CQ_ONU_MODE(m)          (((uint32_t)(m) & 0x3u) << 8)
#define CQ_ONU_MODE_OF(v)       (((v) >> 8) & 0x3u)
#define CQ_ONU_WAKE             (1u << 12)

/* ONU modes; the value 3 is refused with bad command */
#define CQ_ONU_AWAKE            0u
#define CQ_ONU_DOZE             1u
#define CQ_ONU_SLEEP            2u

#define CQ_COMMIT_CHECKING      (1u << 31)

/* Per-port parameters */
#define CQ_PORT_BASE(p)         (0x100u + 0x40u * (p))
#define CQ_PORT_CTRL(p)         (CQ_PORT_BASE(p) + 0x00u)
#define CQ_PORT_SETPOINTS(p)    (CQ_PORT_BASE(p) + 0x04u)
#define CQ_PORT_GAINS(p)        (CQ_PORT_BASE(p) + 0x08u)
#define CQ_PORT_POLL(p)         (CQ_PORT_BASE(p) + 0x0Cu)
#define CQ_PORT_GAPS01(p)       (CQ_PORT_BASE(p) + 0x10u)
#define CQ_PORT_GAPS23(p)       (CQ_PORT_BASE(p) + 0x14u)
#define CQ_PORT_GUARANTEE(p)    (CQ_PORT_BASE(p) + 0x18u)
#define CQ_PORT_QUIET_FRAME(p)  (CQ_PORT_BASE(p) + 0x1Cu)
#define CQ_PORT_QUIET_WINDOW(p) (CQ_PORT_BASE(p) + 0x20u)
#define CQ_PORT_QUIET_STATUS(p) (CQ_PORT_BASE(p) + 0x24u)
#define CQ_PORT_FORECAST(p)     (CQ_PORT_BASE(p) + 0x28u)
#define CQ_PORT_SLOT_EPOCH(p)   (CQ_PORT_BASE(p) + 0x2Cu)
#define CQ_PORT_PROFILES(p)     (CQ_PORT_BASE(p) + 0x30u)
#define CQ_PORT_POWER(p)        (CQ_PORT_BASE(p) + 0x34u)
#define CQ_PORT_WAKE(p)         (CQ_PORT_BASE(p) + 0x38u)

#define CQ_PORT_CTRL_ENABLE     (1u << 0)
#define CQ_PORT_CTRL_CYCLE_LOG2(n) (((uint32_t)(n) & 0x3u) << 4)

/* SETPOINTS holds the idle setpoint (U4.12) in bits 15:0, and bits 31:16 read 0 */
#define CQ_SETPOINTS_RESET      0x00000080u
#define CQ_SETPOINTS_IDLE(s)    ((uint32_t)(s) & 0xFFFFu)
#define CQ_SETPOINTS_IDLE_OF(v) ((v) & 0xFFFFu)

#define CQ_QUIET_ARMED          (1u << 0)
#define CQ_QUIET_APPLIED        (1u << 1)
#define CQ_QUIET_LATE           (1u << 2)

#define CQ_FORECAST_ENABLE      (1u << 0)
#define CQ_FORECAST_SLOT_LOG2(n) (((uint32_t)(n) & 0x3u) << 4)
#define CQ_FORECAST_OVERHEAD(n) (((uint32_t)(n) & 0xFFFFu) << 16)
#define CQ_SLOT_EPOCH_FRAME(n)  ((uint32_t)(n) & 0xFFFFu)

/* Low power: POWER holds the probe size in units (a write of 0 stores 1) and the doze and sleep
   exponents, WAKE the wake threshold in units */
#define CQ_POWER_RESET          0x00330008u
#define CQ_POWER_PROBE_SIZE(n)  ((uint32_t)(n) & 0xFFFFu)
#define CQ_POWER_DOZE_LOG2(n)   (((uint32_t)(n) & 0x7u) << 16)
#define CQ_POWER_SLEEP_LOG2(n)  (((uint32_t)(n) & 0x7u) << 20)
#define CQ_POWER_PROBE_SIZE_OF(v) ((v) & 0xFFFFu)
#define CQ_POWER_DOZE_LOG2_OF(v) (((v) >> 16) & 0x7u)
#define CQ_POWER_SLEEP_LOG2_OF(v) (((v) >> 20) & 0x7u)
#define CQ_WAKE_THRESHOLD(n)    ((uint32_t)(n) & 0xFFFFu)

/* Burst profiles: GAPS01, GAPS23 and PROFILES are shadow figures that take effect with the commit */
#define CQ_GAPS_VALUE(low, high) (((uint32_t)(low) & 0xFFFFu) | (((uint32_t)(high) & 0xFFFFu) << 16))
#define CQ_PROFILE_SHIFT(k, s)  (((uint32_t)(s) & 0x3u) << (4u * (k)))
#define CQ_PROFILE_FEC(k)       (1u << (4u * (k) + 2u))
#define CQ_PROFILE_SHIFT_OF(v, k) (((v) >> (4u * (k))) & 0x3u)
#define CQ_PROFILE_FEC_OF(v, k) (((v) >> (4u * (k) + 2u)) & 0x1u)
#define CQ_RATE_SHIFT_MAX(variant) ((variant) == CQ_VARIANT_50G ? 2u : 0u)

/* Per-port counters */
#define CQ_COUNT_BASE(p)        (0x800u + 0x40u * (p))
#define CQ_MISSES(p)            (CQ_COUNT_BASE(p) + 0x00u)
#define CQ_OVERRUNS(p)          (CQ_COUNT_BASE(p) + 0x04u)
#define CQ_FIFO_OVERFLOWS(p)    (CQ_COUNT_BASE(p) + 0x08u)
#define CQ_UNMAPPED(p)          (CQ_COUNT_BASE(p) + 0x0Cu)
#define CQ_HEADER_ERRORS(p)     (CQ_COUNT_BASE(p) + 0x10u)
#define CQ_LOST_BURSTS(p)       (CQ_COUNT_BASE(p) + 0x14u)
#define CQ_CRC_ERRORS(p)        (CQ_COUNT_BASE(p) + 0x18u)
#define CQ_DEFERRED_BURSTS(p)   (CQ_COUNT_BASE(p) + 0x1Cu)
#define CQ_LATENCY_LAST(p)      (CQ_COUNT_BASE(p) + 0x20u)
#define CQ_LATENCY_MAX(p)       (CQ_COUNT_BASE(p) + 0x24u)
#define CQ_GRANTED_UNITS(p)     (CQ_COUNT_BASE(p) + 0x28u)
#define CQ_CAPACITY_UNITS(p)    (CQ_COUNT_BASE(p) + 0x2Cu)
#define CQ_ASSURED_SCALE(p)     (CQ_COUNT_BASE(p) + 0x30u)
#define CQ_FRAME_NUMBER(p)      (CQ_COUNT_BASE(p) + 0x34u)
#define CQ_GUARANTEE_DROPS(p)   (CQ_COUNT_BASE(p) + 0x38u)

/* PLOAMu size in units; in the 25G/50G variant it follows the rate shift */
#define CQ_PLOAMU_XGS           12u
#define CQ_PLOAMU_GPON          13u
#define CQ_PLOAMU_50G(s)        (3u << (s))

/* FEC codeword data and parity in units */
#define CQ_FEC_DATA_XGS         54u
#define CQ_FEC_PARITY_XGS       8u
#define CQ_FEC_DATA_GPON        239u
#define CQ_FEC_PARITY_GPON      16u
#define CQ_FEC_DATA_50G(s)      (114u << (s))
#define CQ_FEC_PARITY_50G(s)    (21u << (s))

/* Overhead that the commit check charges one guaranteed ONU on its shadow profile, with onu_sum
   the fixed sizes and assured figures of its guaranteed shadow entries; a port's overhead is the
   sum over its guaranteed ONUs */
static inline uint64_t cq_onu_overhead(uint32_t variant, uint32_t gap, uint32_t shift,
                                       uint32_t fec, uint64_t onu_sum)
{
  uint64_t ploamu;
  uint64_t data;
  uint64_t parity;
  if (variant == CQ_VARIANT_GPON) {
    ploamu = CQ_PLOAMU_GPON;
    data = CQ_FEC_DATA_GPON;
    parity = CQ_FEC_PARITY_GPON;
  } else if (variant == CQ_VARIANT_50G) {
    ploamu = CQ_PLOAMU_50G(shift);
    data = CQ_FEC_DATA_50G(shift);
    parity = CQ_FEC_PARITY_50G(shift);
  } else {
    ploamu = CQ_PLOAMU_XGS;
    data = CQ_FEC_DATA_XGS;
    parity = CQ_FEC_PARITY_XGS;
  }
  if (!fec) {
    return gap + ploamu;
  }
  return gap + ploamu + parity + ((onu_sum + ploamu) * parity + data - 1u) / data;
}

/* Per-port utilization */
#define CQ_UTIL_BASE(p)         (0xC00u + 0x40u * (p))
#define CQ_USED_UNITS(p)        (CQ_UTIL_BASE(p) + 0x00u)
#define CQ_IDLE_UNITS(p)        (CQ_UTIL_BASE(p) + 0x04u)
#define CQ_FC_RECORDS(p)        (CQ_UTIL_BASE(p) + 0x08u)
#define CQ_FC_LATE_SHARES(p)    (CQ_UTIL_BASE(p) + 0x0Cu)
#define CQ_FC_REFUSED_OLD(p)    (CQ_UTIL_BASE(p) + 0x10u)
#define CQ_FC_REFUSED_HORIZON(p) (CQ_UTIL_BASE(p) + 0x14u)
#define CQ_FC_REFUSED_UNBOUND(p) (CQ_UTIL_BASE(p) + 0x18u)
#define CQ_FC_REFUSED_DISABLED(p) (CQ_UTIL_BASE(p) + 0x1Cu)
#define CQ_FC_DROPPED_UNITS(p)  (CQ_UTIL_BASE(p) + 0x20u)
#define CQ_PROBES(p)            (CQ_UTIL_BASE(p) + 0x24u)
#define CQ_WAKES(p)             (CQ_UTIL_BASE(p) + 0x28u)

/* Statistics entry: granted, used and idle units, 48 bits each, one pair of table data words each */
#define CQ_STATS_MASK           0xFFFFFFFFFFFFull

static inline uint64_t cq_stats_counter(const uint32_t data[6], unsigned counter)
{
  return ((uint64_t)data[2u * counter] | ((uint64_t)data[2u * counter + 1u] << 32)) &
         CQ_STATS_MASK;
}

#define CQ_STATS_GRANTED        0u
#define CQ_STATS_USED           1u
#define CQ_STATS_IDLE           2u

/* SLA entry as four table data words, bit 0 in word 0 */
static inline void cq_sla_pack(uint32_t data[4], uint32_t active, uint32_t alloc_id,
                               uint32_t onu, uint32_t reporting, uint32_t fixed_interval,
                               uint32_t fixed_size, uint32_t assured, uint32_t nonassured,
                               uint32_t maximum, uint32_t weight)
{
  data[0] = (weight & 0xFFu) | ((maximum & 0xFFFFu) << 8) | ((nonassured & 0xFFu) << 24);
  data[1] = ((nonassured >> 8) & 0xFFu) | ((assured & 0xFFFFu) << 8) | ((fixed_size & 0xFFu) << 24);
  data[2] = ((fixed_size >> 8) & 0xFFu) | (((fixed_interval - 1u) & 0x7u) << 8) |
            ((reporting & 1u) << 11) | ((onu & 0xFFu) << 12) | ((alloc_id & 0xFFFu) << 20);
  data[3] = ((alloc_id >> 12) & 0x3u) | ((active & 1u) << 2);
}

/* Forecast channel of an SLA entry: valid at bit 99, channel at bits 105:100 */
#define CQ_SLA_CHANNEL_VALID    (1u << 3)
#define CQ_SLA_CHANNEL(v)       (((v) >> 4) & 0x3Fu)

static inline void cq_sla_set_channel(uint32_t data[4], uint32_t channel_valid, uint32_t channel)
{
  data[3] = (data[3] & ~0x3F8u) | ((channel_valid & 1u) << 3) | ((channel & 0x3Fu) << 4);
}

/* Probe bit of an SLA entry at bit 106: the T-CONT is probed while its ONU is in low power */
#define CQ_SLA_PROBE            (1u << 10)

static inline void cq_sla_set_probe(uint32_t data[4], uint32_t probe)
{
  data[3] = (data[3] & ~CQ_SLA_PROBE) | ((probe & 1u) << 10);
}

/* Low-power flags of a T-CONT state entry, bits 233:229, in table data word 7 */
#define CQ_STATE_LP_WORD        7u
#define CQ_STATE_LP_LAST        (1u << 5)
#define CQ_STATE_LP_PRIOR       (1u << 6)
#define CQ_STATE_LP_CYCLE       (1u << 7)
#define CQ_STATE_AWAKE_CYCLE    (1u << 8)
#define CQ_STATE_LP_EDGE        (1u << 9)

/* PI fields of a T-CONT state entry, which fills all eight table data words: caution, probe and
   fresh at bits 203:200 in word 6, epoch_mean, epoch_count and low at bits 255:234 in word 7 */
#define CQ_STATE_PI_WORD        6u
#define CQ_STATE_CAUTION_OF(v)  (((v) >> 8) & 0x3u)
#define CQ_STATE_PROBE          (1u << 10)
#define CQ_STATE_FRESH          (1u << 11)
#define CQ_STATE_EPOCH_WORD     7u
#define CQ_STATE_EPOCH_MEAN_OF(v) (((v) >> 10) & 0xFFFFu)
#define CQ_STATE_EPOCH_COUNT_OF(v) (((v) >> 26) & 0x1Fu)
#define CQ_STATE_LOW            (1u << 31)

#endif
