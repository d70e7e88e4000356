#ifndef AVH_GB_REGS_H
#define AVH_GB_REGS_H

#include <stdint.h>

/* Byte offsets on the AXI4-Lite port, 32-bit registers */
#define AVH_GB_REG_ID                 0x000u
#define AVH_GB_REG_CAPABILITY         0x004u
#define AVH_GB_REG_CONTROL            0x008u
#define AVH_GB_REG_STATUS             0x00Cu
#define AVH_GB_REG_JOB                0x010u
#define AVH_GB_REG_EPOCH              0x014u
#define AVH_GB_REG_INT_ENABLE         0x020u
#define AVH_GB_REG_INT_STATUS         0x024u
#define AVH_GB_REG_ERR_INFO           0x028u
#define AVH_GB_REG_ERR_ADDR_LO        0x02Cu
#define AVH_GB_REG_ERR_ADDR_HI        0x030u
#define AVH_GB_REG_ERR_COUNT          0x034u
#define AVH_GB_REG_CONFIG_ERR         0x038u
#define AVH_GB_REG_STREAM_ERRORS      0x03Cu
#define AVH_GB_REG_VERSION            0x040u

/* Job counters, i from AVH_GB_COUNTER_* */
#define AVH_GB_REG_COUNTER_BASE       0x100u
#define AVH_GB_REG_COUNTER_STRIDE     0x008u
#define AVH_GB_REG_COUNTER_LO(i)      (AVH_GB_REG_COUNTER_BASE + AVH_GB_REG_COUNTER_STRIDE * (uint32_t)(i))
#define AVH_GB_REG_COUNTER_HI(i)      (AVH_GB_REG_COUNTER_LO(i) + 0x004u)

/* Per-channel registers, c below the CAPABILITY channel count */
#define AVH_GB_REG_CHANNEL_BASE       0x400u
#define AVH_GB_REG_CHANNEL_STRIDE     0x020u
#define AVH_GB_REG_CHANNEL(c)         (AVH_GB_REG_CHANNEL_BASE + AVH_GB_REG_CHANNEL_STRIDE * (uint32_t)(c))
#define AVH_GB_REG_TABLE_BASE_LO(c)   (AVH_GB_REG_CHANNEL(c) + 0x000u)
#define AVH_GB_REG_TABLE_BASE_HI(c)   (AVH_GB_REG_CHANNEL(c) + 0x004u)
#define AVH_GB_REG_OVF_BASE_LO(c)     (AVH_GB_REG_CHANNEL(c) + 0x008u)
#define AVH_GB_REG_OVF_BASE_HI(c)     (AVH_GB_REG_CHANNEL(c) + 0x00Cu)
#define AVH_GB_REG_OVF_LIMIT_LO(c)    (AVH_GB_REG_CHANNEL(c) + 0x010u)
#define AVH_GB_REG_OVF_LIMIT_HI(c)    (AVH_GB_REG_CHANNEL(c) + 0x014u)
#define AVH_GB_REG_BUMP_LO(c)         (AVH_GB_REG_CHANNEL(c) + 0x018u)
#define AVH_GB_REG_BUMP_HI(c)         (AVH_GB_REG_CHANNEL(c) + 0x01Cu)

/* Sizes */
#define AVH_GB_MAX_CHANNELS           16u
#define AVH_GB_NUM_COUNTERS           13u
#define AVH_GB_COUNTER_BITS           48u
#define AVH_GB_ADDR_BITS              34u
#define AVH_GB_ADDR_HI_MASK           0x00000003u
#define AVH_GB_BUCKET_BYTES           128u
#define AVH_GB_RECORD_BYTES           32u
#define AVH_GB_LOG2_BUCKETS_MIN       1u
#define AVH_GB_LOG2_BUCKETS_MAX       21u

/* ID */
#define AVH_GB_ID_VALUE               0x41564847u

/* VERSION */
#define AVH_GB_VERSION_MAJOR_SHIFT    16u
#define AVH_GB_VERSION_MAJOR_MASK     0xFFFF0000u
#define AVH_GB_VERSION_MINOR_SHIFT    8u
#define AVH_GB_VERSION_MINOR_MASK     0x0000FF00u
#define AVH_GB_VERSION_PATCH_SHIFT    0u
#define AVH_GB_VERSION_PATCH_MASK     0x000000FFu
#define AVH_GB_VERSION_VALUE          0x00010000u

/* CAPABILITY */
#define AVH_GB_CAPABILITY_CHANNELS_SHIFT  0u
#define AVH_GB_CAPABILITY_CHANNELS_MASK   0x000000FFu
#define AVH_GB_CAPABILITY_ENTRIES_SHIFT   8u
#define AVH_GB_CAPABILITY_ENTRIES_MASK    0x0000FF00u
#define AVH_GB_CAPABILITY_SLOTS_SHIFT     16u
#define AVH_GB_CAPABILITY_SLOTS_MASK      0x00FF0000u

/* CONTROL commands, exactly one bit a write */
#define AVH_GB_CONTROL_START          0x00000001u
#define AVH_GB_CONTROL_FINISH         0x00000002u
#define AVH_GB_CONTROL_RESCAN         0x00000004u
#define AVH_GB_CONTROL_ABORT          0x00000008u

/* STATUS */
#define AVH_GB_STATUS_STATE_SHIFT     0u
#define AVH_GB_STATUS_STATE_MASK      0x00000007u
#define AVH_GB_STATUS_TABLE_VALID     0x00000010u
#define AVH_GB_STATUS_MARKER_PENDING  0x00000020u
#define AVH_GB_STATUS_FINISH_PENDING  0x00000040u

/* STATUS.state values */
#define AVH_GB_STATE_IDLE             0u
#define AVH_GB_STATE_AGGREGATE        1u
#define AVH_GB_STATE_DRAIN            2u
#define AVH_GB_STATE_SCAN             3u
#define AVH_GB_STATE_STOPPING         4u
#define AVH_GB_STATE_ERROR            5u

/* JOB */
#define AVH_GB_JOB_LOG2_SHIFT         0u
#define AVH_GB_JOB_LOG2_MASK          0x0000001Fu
#define AVH_GB_JOB_FN_A_SHIFT         8u
#define AVH_GB_JOB_FN_A_MASK          0x00000700u
#define AVH_GB_JOB_SIGNED_A           0x00000800u
#define AVH_GB_JOB_FN_B_SHIFT         12u
#define AVH_GB_JOB_FN_B_MASK          0x00007000u
#define AVH_GB_JOB_SIGNED_B           0x00008000u

/* JOB function codes */
#define AVH_GB_FN_NONE                0u
#define AVH_GB_FN_SUM                 1u
#define AVH_GB_FN_MIN                 2u
#define AVH_GB_FN_MAX                 3u

/* EPOCH */
#define AVH_GB_EPOCH_MASK             0x0000FFFFu

/* INT_ENABLE and INT_STATUS */
#define AVH_GB_INT_SCAN_DONE          0x00000001u
#define AVH_GB_INT_STOP_DONE          0x00000002u
#define AVH_GB_INT_ERROR              0x00000004u
#define AVH_GB_INT_CONFIG             0x00000008u
#define AVH_GB_INT_STREAM             0x00000010u
#define AVH_GB_INT_ALL                0x0000001Fu

/* ERR_INFO */
#define AVH_GB_ERR_INFO_CODE_SHIFT    0u
#define AVH_GB_ERR_INFO_CODE_MASK     0x0000000Fu
#define AVH_GB_ERR_INFO_CHANNEL_SHIFT 8u
#define AVH_GB_ERR_INFO_CHANNEL_MASK  0x00000F00u
#define AVH_GB_ERR_INFO_PHASE_SHIFT   16u
#define AVH_GB_ERR_INFO_PHASE_MASK    0x00030000u
#define AVH_GB_ERR_INFO_VALID         0x80000000u

/* ERR_INFO.code values */
#define AVH_GB_ERR_READ_SLVERR        1u
#define AVH_GB_ERR_READ_DECERR        2u
#define AVH_GB_ERR_WRITE_SLVERR       3u
#define AVH_GB_ERR_WRITE_DECERR       4u
#define AVH_GB_ERR_OVERFLOW           5u
#define AVH_GB_ERR_CHAIN              6u

/* ERR_INFO.phase values */
#define AVH_GB_PHASE_AGGREGATE        1u
#define AVH_GB_PHASE_SCAN             2u

/* CONFIG_ERR causes */
#define AVH_GB_CONFIG_ERR_MASK        0x0000000Fu
#define AVH_GB_CFG_ERR_NONE           0u
#define AVH_GB_CFG_ERR_LOG2           1u
#define AVH_GB_CFG_ERR_ALIGN          2u
#define AVH_GB_CFG_ERR_OVF_EMPTY      3u
#define AVH_GB_CFG_ERR_FUNCTION       4u
#define AVH_GB_CFG_ERR_COMMAND        5u
#define AVH_GB_CFG_ERR_LOCKED         6u
#define AVH_GB_CFG_ERR_RESULTS        7u
#define AVH_GB_CFG_ERR_NO_TABLE       8u

/* Job counter indices */
#define AVH_GB_COUNTER_ACCEPTED       0u
#define AVH_GB_COUNTER_APPLIED        1u
#define AVH_GB_COUNTER_DROPPED        2u
#define AVH_GB_COUNTER_UNCERTAIN      3u
#define AVH_GB_COUNTER_CREATED        4u
#define AVH_GB_COUNTER_EMITTED        5u
#define AVH_GB_COUNTER_BUCKET_READS   6u
#define AVH_GB_COUNTER_BUCKET_WRITES  7u
#define AVH_GB_COUNTER_MERGED         8u
#define AVH_GB_COUNTER_CHAIN_HOPS     9u
#define AVH_GB_COUNTER_OVERFLOW_TAKEN 10u
#define AVH_GB_COUNTER_BATCHES        11u
#define AVH_GB_COUNTER_BUSY_CYCLES    12u

/* End marker, bit offsets within the 32-byte record */
#define AVH_GB_MARK_EMITTED_LSB       0u
#define AVH_GB_MARK_COUNT_LSB         64u
#define AVH_GB_MARK_FLAGS_LSB         112u
#define AVH_GB_MARK_APPLIED_LSB       128u
#define AVH_GB_MARK_DROPPED_LSB       192u

/* End marker flags, counted from AVH_GB_MARK_FLAGS_LSB */
#define AVH_GB_MARK_ABORTED           0x1u
#define AVH_GB_MARK_ERROR             0x2u
#define AVH_GB_MARK_RESCAN            0x4u

/* Field access */
#define AVH_GB_FIELD_GET(value, name) (((uint32_t)(value) & name##_MASK) >> name##_SHIFT)
#define AVH_GB_FIELD_PUT(value, name) (((uint32_t)(value) << name##_SHIFT) & name##_MASK)

/* Joins a COUNTER_LO read and the COUNTER_HI read after it */
static inline uint64_t avh_gb_counter_value(uint32_t lo, uint32_t hi)
{
    return ((uint64_t)(hi & 0xFFFFu) << 32) | lo;
}

/* Joins the LO and HI words of a 34-bit address register */
static inline uint64_t avh_gb_addr_value(uint32_t lo, uint32_t hi)
{
    return ((uint64_t)(hi & AVH_GB_ADDR_HI_MASK) << 32) | lo;
}

#endif /* AVH_GB_REGS_H */
