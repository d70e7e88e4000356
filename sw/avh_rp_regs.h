#ifndef AVH_RP_REGS_H
#define AVH_RP_REGS_H

#include <stdint.h>

/* Byte offsets on the AXI4-Lite port, 32-bit registers */
#define AVH_RP_REG_ID                 0x000u
#define AVH_RP_REG_CAPABILITY         0x004u
#define AVH_RP_REG_CONTROL            0x008u
#define AVH_RP_REG_STATUS             0x00Cu
#define AVH_RP_REG_JOB                0x010u
#define AVH_RP_REG_TAG                0x014u
#define AVH_RP_REG_SEED_LO            0x018u
#define AVH_RP_REG_SEED_HI            0x01Cu
#define AVH_RP_REG_INT_ENABLE         0x020u
#define AVH_RP_REG_INT_STATUS         0x024u
#define AVH_RP_REG_ERR_INFO           0x028u
#define AVH_RP_REG_ERR_ADDR_LO        0x02Cu
#define AVH_RP_REG_ERR_ADDR_HI        0x030u
#define AVH_RP_REG_ERR_COUNT          0x034u
#define AVH_RP_REG_CONFIG_ERR         0x038u
#define AVH_RP_REG_STREAM_ERRORS      0x03Cu
#define AVH_RP_REG_VERSION            0x040u
#define AVH_RP_REG_HBM_PAGES          0x050u
#define AVH_RP_REG_HOST_PAGES         0x054u
#define AVH_RP_REG_HOST_BASE_LO       0x058u
#define AVH_RP_REG_HOST_BASE_HI       0x05Cu
#define AVH_RP_REG_DIR_ADDR_LO        0x060u
#define AVH_RP_REG_DIR_ADDR_HI        0x064u

/* Job counters, i from AVH_RP_COUNTER_* */
#define AVH_RP_REG_COUNTER_BASE       0x100u
#define AVH_RP_REG_COUNTER_STRIDE     0x008u
#define AVH_RP_REG_COUNTER_LO(i)      (AVH_RP_REG_COUNTER_BASE + AVH_RP_REG_COUNTER_STRIDE * (uint32_t)(i))
#define AVH_RP_REG_COUNTER_HI(i)      (AVH_RP_REG_COUNTER_LO(i) + 0x004u)

/* HBM pool bases, c below the CAPABILITY port count */
#define AVH_RP_REG_POOL_BASE          0x400u
#define AVH_RP_REG_POOL_STRIDE        0x008u
#define AVH_RP_REG_POOL_BASE_LO(c)    (AVH_RP_REG_POOL_BASE + AVH_RP_REG_POOL_STRIDE * (uint32_t)(c))
#define AVH_RP_REG_POOL_BASE_HI(c)    (AVH_RP_REG_POOL_BASE_LO(c) + 0x004u)

/* Sizes */
#define AVH_RP_MAX_HBM_PORTS          16u
#define AVH_RP_HOST_PORT              16u
#define AVH_RP_MAX_BITS               10u
#define AVH_RP_NUM_COUNTERS           13u
#define AVH_RP_COUNTER_BITS           48u
#define AVH_RP_HBM_ADDR_BITS          34u
#define AVH_RP_POOL_BASE_HI_MASK      0x00000003u
#define AVH_RP_TUPLE_BYTES            16u
#define AVH_RP_LINE_BYTES             64u
#define AVH_RP_LINE_TUPLES            4u
#define AVH_RP_PAGE_BYTES             16384u
#define AVH_RP_PAGE_LINES             256u
#define AVH_RP_PAGE_TUPLES            1020u
#define AVH_RP_HOST_PAGES_MAX         0x80000000u
#define AVH_RP_DIR_ENTRY_BYTES        32u

/* ID */
#define AVH_RP_ID_VALUE               0x41564850u

/* VERSION */
#define AVH_RP_VERSION_MAJOR_SHIFT    16u
#define AVH_RP_VERSION_MAJOR_MASK     0xFFFF0000u
#define AVH_RP_VERSION_MINOR_SHIFT    8u
#define AVH_RP_VERSION_MINOR_MASK     0x0000FF00u
#define AVH_RP_VERSION_PATCH_SHIFT    0u
#define AVH_RP_VERSION_PATCH_MASK     0x000000FFu
#define AVH_RP_VERSION_VALUE          0x00000100u

/* CAPABILITY */
#define AVH_RP_CAPABILITY_PORTS_SHIFT     0u
#define AVH_RP_CAPABILITY_PORTS_MASK      0x000000FFu
#define AVH_RP_CAPABILITY_MAX_BITS_SHIFT  8u
#define AVH_RP_CAPABILITY_MAX_BITS_MASK   0x0000FF00u
#define AVH_RP_CAPABILITY_LANES_SHIFT     16u
#define AVH_RP_CAPABILITY_LANES_MASK      0x00FF0000u

/* CONTROL commands, exactly one bit a write */
#define AVH_RP_CONTROL_START          0x00000001u
#define AVH_RP_CONTROL_FINISH         0x00000002u
#define AVH_RP_CONTROL_ABORT          0x00000004u

/* STATUS */
#define AVH_RP_STATUS_STATE_SHIFT     0u
#define AVH_RP_STATUS_STATE_MASK      0x00000007u
#define AVH_RP_STATUS_FINISH_PENDING  0x00000010u
#define AVH_RP_STATUS_SWEEP           0x00000020u

/* STATUS.state values */
#define AVH_RP_STATE_IDLE             0u
#define AVH_RP_STATE_PARTITION        1u
#define AVH_RP_STATE_FLUSH            2u
#define AVH_RP_STATE_DONE             3u
#define AVH_RP_STATE_STOPPING         4u
#define AVH_RP_STATE_ERROR            5u

/* JOB */
#define AVH_RP_JOB_BITS_SHIFT         0u
#define AVH_RP_JOB_BITS_MASK          0x0000000Fu
#define AVH_RP_JOB_SHIFT_SHIFT        8u
#define AVH_RP_JOB_SHIFT_MASK         0x00007F00u

/* TAG */
#define AVH_RP_TAG_MASK               0x0000FFFFu

/* INT_ENABLE and INT_STATUS */
#define AVH_RP_INT_DONE               0x00000001u
#define AVH_RP_INT_STOP_DONE          0x00000002u
#define AVH_RP_INT_ERROR              0x00000004u
#define AVH_RP_INT_CONFIG             0x00000008u
#define AVH_RP_INT_STREAM             0x00000010u
#define AVH_RP_INT_ALL                0x0000001Fu

/* ERR_INFO */
#define AVH_RP_ERR_INFO_CODE_SHIFT    0u
#define AVH_RP_ERR_INFO_CODE_MASK     0x0000000Fu
#define AVH_RP_ERR_INFO_PORT_SHIFT    8u
#define AVH_RP_ERR_INFO_PORT_MASK     0x00001F00u
#define AVH_RP_ERR_INFO_PHASE_SHIFT   16u
#define AVH_RP_ERR_INFO_PHASE_MASK    0x00030000u
#define AVH_RP_ERR_INFO_VALID         0x80000000u

/* ERR_INFO.code values, numbered as the join's */
#define AVH_RP_ERR_WRITE_SLVERR       3u
#define AVH_RP_ERR_WRITE_DECERR       4u
#define AVH_RP_ERR_POOLS_SPENT        5u

/* ERR_INFO.phase values */
#define AVH_RP_PHASE_PARTITION        1u
#define AVH_RP_PHASE_FLUSH            2u
#define AVH_RP_PHASE_STOPPING         3u

/* CONFIG_ERR causes */
#define AVH_RP_CONFIG_ERR_MASK        0x0000000Fu
#define AVH_RP_CFG_ERR_NONE           0u
#define AVH_RP_CFG_ERR_BITS           1u
#define AVH_RP_CFG_ERR_ALIGN          2u
#define AVH_RP_CFG_ERR_POOLS_EMPTY    3u
#define AVH_RP_CFG_ERR_SHIFT          4u
#define AVH_RP_CFG_ERR_COMMAND        5u
#define AVH_RP_CFG_ERR_LOCKED         6u
#define AVH_RP_CFG_ERR_RANGE          7u
#define AVH_RP_CFG_ERR_OVERLAP        8u

/* Job counter indices */
#define AVH_RP_COUNTER_ACCEPTED          0u
#define AVH_RP_COUNTER_WRITTEN           1u
#define AVH_RP_COUNTER_DROPPED           2u
#define AVH_RP_COUNTER_HBM_LINES         3u
#define AVH_RP_COUNTER_HOST_LINES        4u
#define AVH_RP_COUNTER_HBM_PAGES_TAKEN   5u
#define AVH_RP_COUNTER_HOST_PAGES_TAKEN  6u
#define AVH_RP_COUNTER_HEADERS           7u
#define AVH_RP_COUNTER_DIR_LINES         8u
#define AVH_RP_COUNTER_BATCHES           9u
#define AVH_RP_COUNTER_HELD_CYCLES       10u
#define AVH_RP_COUNTER_BUSY_CYCLES       11u
#define AVH_RP_COUNTER_FLUSH_CYCLES      12u

/* Page reference */
#define AVH_RP_REF_HOST               0x80000000u
#define AVH_RP_REF_NUMBER_MASK        0x7FFFFFFFu

/* Page header, byte offsets within line 0 of a page */
#define AVH_RP_HDR_NEXT               0x00u  /* uint32_t page reference */
#define AVH_RP_HDR_FLAGS              0x04u  /* uint32_t, bit 0 next valid */
#define AVH_RP_HDR_PARTITION          0x08u  /* uint16_t */
#define AVH_RP_HDR_TUPLES             0x0Au  /* uint16_t, 1 to 1,020 */
#define AVH_RP_HDR_POSITION           0x0Cu  /* uint32_t, from 0 along the chain */
#define AVH_RP_HDR_TAG                0x10u  /* uint16_t */
#define AVH_RP_HDR_NEXT_VALID         0x00000001u

/* Directory entry, byte offsets within its 32 bytes */
#define AVH_RP_DIR_FIRST              0x00u  /* uint32_t page reference */
#define AVH_RP_DIR_LAST               0x04u  /* uint32_t page reference */
#define AVH_RP_DIR_PAGES              0x08u  /* uint32_t */
#define AVH_RP_DIR_FLAGS              0x0Cu  /* uint32_t, bit 0 empty */
#define AVH_RP_DIR_TUPLES             0x10u  /* 48 bits, low word first */
#define AVH_RP_DIR_PARTITION          0x18u  /* uint16_t */
#define AVH_RP_DIR_TAG                0x1Au  /* uint16_t */
#define AVH_RP_DIR_EMPTY              0x00000001u

/* Field access */
#define AVH_RP_FIELD_GET(value, name) (((uint32_t)(value) & name##_MASK) >> name##_SHIFT)
#define AVH_RP_FIELD_PUT(value, name) (((uint32_t)(value) << name##_SHIFT) & name##_MASK)

/* Joins a COUNTER_LO read and the COUNTER_HI read after it */
static inline uint64_t avh_rp_counter_value(uint32_t lo, uint32_t hi)
{
    return ((uint64_t)(hi & 0xFFFFu) << 32) | lo;
}

/* Joins the LO and HI words of a 64-bit address register */
static inline uint64_t avh_rp_addr_value(uint32_t lo, uint32_t hi)
{
    return ((uint64_t)hi << 32) | lo;
}

/* Segment of a page on one HBM port, 16 KiB over the ports */
static inline uint32_t avh_rp_segment_bytes(uint32_t hbm_ports)
{
    return AVH_RP_PAGE_BYTES / hbm_ports;
}

/* Directory size, in whole 64-byte lines of two entries */
static inline uint64_t avh_rp_dir_bytes(uint32_t bits)
{
    return (uint64_t)AVH_RP_LINE_BYTES * (((1u << bits) + 1u) / 2u);
}

/* HBM port and address of line k of HBM page n, with pool_base indexed by port */
static inline uint32_t avh_rp_hbm_port(uint32_t n, uint32_t k, uint32_t hbm_ports)
{
    return (n + k) % hbm_ports;
}

static inline uint64_t avh_rp_hbm_line_addr(const uint64_t *pool_base, uint32_t n, uint32_t k,
                                            uint32_t hbm_ports)
{
    return pool_base[avh_rp_hbm_port(n, k, hbm_ports)]
        + (uint64_t)avh_rp_segment_bytes(hbm_ports) * n
        + (uint64_t)AVH_RP_LINE_BYTES * (k / hbm_ports);
}

/* Address of line k of host page n */
static inline uint64_t avh_rp_host_line_addr(uint64_t host_base, uint32_t n, uint32_t k)
{
    return host_base + (uint64_t)AVH_RP_PAGE_BYTES * n + (uint64_t)AVH_RP_LINE_BYTES * k;
}

#endif /* AVH_RP_REGS_H */
