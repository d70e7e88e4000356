#ifndef AVH_REGS_H
#define AVH_REGS_H

#include <stdint.h>

/* Byte offsets on the AXI4-Lite port, 32-bit registers */
#define AVH_REG_ID                 0x000u
#define AVH_REG_CAPABILITY         0x004u
#define AVH_REG_CONTROL            0x008u
#define AVH_REG_STATUS             0x00Cu
#define AVH_REG_JOB                0x010u
#define AVH_REG_EPOCH              0x014u
#define AVH_REG_PRED_LO            0x018u
#define AVH_REG_PRED_HI            0x01Cu
#define AVH_REG_INT_ENABLE         0x020u
#define AVH_REG_INT_STATUS         0x024u
#define AVH_REG_ERR_INFO           0x028u
#define AVH_REG_ERR_ADDR_LO        0x02Cu
#define AVH_REG_ERR_ADDR_HI        0x030u
#define AVH_REG_ERR_COUNT          0x034u
#define AVH_REG_CONFIG_ERR         0x038u
#define AVH_REG_STREAM_ERRORS      0x03Cu
#define AVH_REG_VERSION            0x040u

/* Job counters, i from AVH_COUNTER_* */
#define AVH_REG_COUNTER_BASE       0x100u
#define AVH_REG_COUNTER_STRIDE     0x008u
#define AVH_REG_COUNTER_LO(i)      (AVH_REG_COUNTER_BASE + AVH_REG_COUNTER_STRIDE * (uint32_t)(i))
#define AVH_REG_COUNTER_HI(i)      (AVH_REG_COUNTER_LO(i) + 0x004u)

/* Per-channel registers, c below the CAPABILITY channel count */
#define AVH_REG_CHANNEL_BASE       0x400u
#define AVH_REG_CHANNEL_STRIDE     0x020u
#define AVH_REG_CHANNEL(c)         (AVH_REG_CHANNEL_BASE + AVH_REG_CHANNEL_STRIDE * (uint32_t)(c))
#define AVH_REG_TABLE_BASE_LO(c)   (AVH_REG_CHANNEL(c) + 0x000u)
#define AVH_REG_TABLE_BASE_HI(c)   (AVH_REG_CHANNEL(c) + 0x004u)
#define AVH_REG_OVF_BASE_LO(c)     (AVH_REG_CHANNEL(c) + 0x008u)
#define AVH_REG_OVF_BASE_HI(c)     (AVH_REG_CHANNEL(c) + 0x00Cu)
#define AVH_REG_OVF_LIMIT_LO(c)    (AVH_REG_CHANNEL(c) + 0x010u)
#define AVH_REG_OVF_LIMIT_HI(c)    (AVH_REG_CHANNEL(c) + 0x014u)
#define AVH_REG_BUMP_LO(c)         (AVH_REG_CHANNEL(c) + 0x018u)
#define AVH_REG_BUMP_HI(c)         (AVH_REG_CHANNEL(c) + 0x01Cu)

/* Sizes */
#define AVH_MAX_CHANNELS           16u
#define AVH_NUM_COUNTERS           13u
#define AVH_COUNTER_BITS           48u
#define AVH_ADDR_BITS              34u
#define AVH_ADDR_HI_MASK           0x00000003u
#define AVH_BUCKET_BYTES           64u
#define AVH_LOG2_BUCKETS_MIN       1u
#define AVH_LOG2_BUCKETS_MAX       22u

/* ID */
#define AVH_ID_VALUE               0x41564831u

/* VERSION */
#define AVH_VERSION_MAJOR_SHIFT    16u
#define AVH_VERSION_MAJOR_MASK     0xFFFF0000u
#define AVH_VERSION_MINOR_SHIFT    8u
#define AVH_VERSION_MINOR_MASK     0x0000FF00u
#define AVH_VERSION_PATCH_SHIFT    0u
#define AVH_VERSION_PATCH_MASK     0x000000FFu
#define AVH_VERSION_VALUE          0x00010000u

/* CAPABILITY */
#define AVH_CAPABILITY_CHANNELS_SHIFT   0u
#define AVH_CAPABILITY_CHANNELS_MASK    0x000000FFu
#define AVH_CAPABILITY_ENTRIES_SHIFT    8u
#define AVH_CAPABILITY_ENTRIES_MASK     0x0000FF00u
#define AVH_CAPABILITY_BLOOM            0x00010000u
#define AVH_CAPABILITY_PREDICATE        0x00020000u

/* CONTROL commands */
#define AVH_CONTROL_START_BUILD    0x00000001u
#define AVH_CONTROL_START_PROBE    0x00000002u
#define AVH_CONTROL_PROBE          0x00000004u
#define AVH_CONTROL_FINISH         0x00000008u
#define AVH_CONTROL_ABORT          0x00000010u
#define AVH_CONTROL_RESUME         0x00000020u

/* STATUS */
#define AVH_STATUS_STATE_SHIFT     0u
#define AVH_STATUS_STATE_MASK      0x00000007u
#define AVH_STATUS_FILTER_VALID    0x00000008u
#define AVH_STATUS_DRAIN_TO_PROBE  0x00000010u
#define AVH_STATUS_OPEN_SHIFT      8u
#define AVH_STATUS_OPEN_MASK       0x00001F00u

/* STATUS.state values */
#define AVH_STATE_IDLE             0u
#define AVH_STATE_CLEAR            1u
#define AVH_STATE_BUILD            2u
#define AVH_STATE_DRAIN            3u
#define AVH_STATE_PROBE            4u
#define AVH_STATE_STOPPING         5u
#define AVH_STATE_STOPPED          6u

/* JOB */
#define AVH_JOB_JOIN_SHIFT         0u
#define AVH_JOB_JOIN_MASK          0x00000003u
#define AVH_JOB_BLOOM_EN           0x00000010u
#define AVH_JOB_PREDICATE_EN       0x00000020u
#define AVH_JOB_LOG2_SHIFT         8u
#define AVH_JOB_LOG2_MASK          0x00001F00u

/* JOB.join_type values */
#define AVH_JOIN_INNER             0u
#define AVH_JOIN_SEMI              1u
#define AVH_JOIN_ANTI              2u
#define AVH_JOIN_COUNT             3u

/* EPOCH */
#define AVH_EPOCH_MASK             0x0000FFFFu

/* INT_ENABLE and INT_STATUS */
#define AVH_INT_PHASE_DONE         0x00000001u
#define AVH_INT_STOP_DONE          0x00000002u
#define AVH_INT_ERROR              0x00000004u
#define AVH_INT_CONFIG             0x00000008u
#define AVH_INT_STREAM             0x00000010u
#define AVH_INT_ALL                0x0000001Fu

/* ERR_INFO */
#define AVH_ERR_INFO_CODE_SHIFT    0u
#define AVH_ERR_INFO_CODE_MASK     0x0000000Fu
#define AVH_ERR_INFO_CHANNEL_SHIFT 8u
#define AVH_ERR_INFO_CHANNEL_MASK  0x00000F00u
#define AVH_ERR_INFO_PHASE_SHIFT   16u
#define AVH_ERR_INFO_PHASE_MASK    0x00030000u
#define AVH_ERR_INFO_VALID         0x80000000u

/* ERR_INFO.code values */
#define AVH_ERR_READ_SLVERR        1u
#define AVH_ERR_READ_DECERR        2u
#define AVH_ERR_WRITE_SLVERR       3u
#define AVH_ERR_WRITE_DECERR       4u
#define AVH_ERR_OVERFLOW           5u
#define AVH_ERR_CHAIN              6u

/* ERR_INFO.phase values */
#define AVH_PHASE_BUILD            1u
#define AVH_PHASE_PROBE            2u

/* CONFIG_ERR causes */
#define AVH_CONFIG_ERR_MASK        0x0000000Fu
#define AVH_CFG_ERR_NONE           0u
#define AVH_CFG_ERR_LOG2           1u
#define AVH_CFG_ERR_ALIGN          2u
#define AVH_CFG_ERR_OVF_EMPTY      3u
#define AVH_CFG_ERR_BLOOM_STALE    4u
#define AVH_CFG_ERR_COMMAND        5u
#define AVH_CFG_ERR_LOCKED         6u
#define AVH_CFG_ERR_RESULTS        7u

/* Job counter indices */
#define AVH_COUNTER_ACCEPTED       0u
#define AVH_COUNTER_FILTERED       1u
#define AVH_COUNTER_INSERTED       2u
#define AVH_COUNTER_DROPPED        3u
#define AVH_COUNTER_UNCERTAIN      4u
#define AVH_COUNTER_PROBES         5u
#define AVH_COUNTER_MATCHES        6u
#define AVH_COUNTER_EMITTED        7u
#define AVH_COUNTER_BUCKET_READS   8u
#define AVH_COUNTER_CHAIN_HOPS     9u
#define AVH_COUNTER_BLOOM_ABSENT   10u
#define AVH_COUNTER_BATCHES        11u
#define AVH_COUNTER_BUSY_CYCLES    12u

/* Field access */
#define AVH_FIELD_GET(value, name) (((uint32_t)(value) & name##_MASK) >> name##_SHIFT)
#define AVH_FIELD_PUT(value, name) (((uint32_t)(value) << name##_SHIFT) & name##_MASK)

/* Joins a COUNTER_LO read and the COUNTER_HI read after it */
static inline uint64_t avh_counter_value(uint32_t lo, uint32_t hi)
{
    return ((uint64_t)(hi & 0xFFFFu) << 32) | lo;
}

/* Joins the LO and HI words of a 34-bit address register */
static inline uint64_t avh_addr_value(uint32_t lo, uint32_t hi)
{
    return ((uint64_t)(hi & AVH_ADDR_HI_MASK) << 32) | lo;
}

#endif /* AVH_REGS_H */
