#include <stdint.h>
#include <string.h>

#include "../../../sw/avh_gb_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Constants of the group-by register header by macro name. Unknown names
   return -1, so a macro the testbench expects but the header lacks fails. */

struct named_value {
    const char *name;
    uint32_t value;
};

#define ENTRY(macro) { #macro, (uint32_t)(macro) }

static const struct named_value constants[] = {
    ENTRY(AVH_GB_REG_ID),
    ENTRY(AVH_GB_REG_CAPABILITY),
    ENTRY(AVH_GB_REG_CONTROL),
    ENTRY(AVH_GB_REG_STATUS),
    ENTRY(AVH_GB_REG_JOB),
    ENTRY(AVH_GB_REG_EPOCH),
    ENTRY(AVH_GB_REG_INT_ENABLE),
    ENTRY(AVH_GB_REG_INT_STATUS),
    ENTRY(AVH_GB_REG_ERR_INFO),
    ENTRY(AVH_GB_REG_ERR_ADDR_LO),
    ENTRY(AVH_GB_REG_ERR_ADDR_HI),
    ENTRY(AVH_GB_REG_ERR_COUNT),
    ENTRY(AVH_GB_REG_CONFIG_ERR),
    ENTRY(AVH_GB_REG_STREAM_ERRORS),
    ENTRY(AVH_GB_REG_VERSION),
    ENTRY(AVH_GB_REG_COUNTER_BASE),
    ENTRY(AVH_GB_REG_COUNTER_STRIDE),
    ENTRY(AVH_GB_REG_CHANNEL_BASE),
    ENTRY(AVH_GB_REG_CHANNEL_STRIDE),
    ENTRY(AVH_GB_MAX_CHANNELS),
    ENTRY(AVH_GB_NUM_COUNTERS),
    ENTRY(AVH_GB_COUNTER_BITS),
    ENTRY(AVH_GB_ADDR_BITS),
    ENTRY(AVH_GB_ADDR_HI_MASK),
    ENTRY(AVH_GB_BUCKET_BYTES),
    ENTRY(AVH_GB_RECORD_BYTES),
    ENTRY(AVH_GB_LOG2_BUCKETS_MIN),
    ENTRY(AVH_GB_LOG2_BUCKETS_MAX),
    ENTRY(AVH_GB_ID_VALUE),
    ENTRY(AVH_GB_VERSION_MAJOR_SHIFT),
    ENTRY(AVH_GB_VERSION_MAJOR_MASK),
    ENTRY(AVH_GB_VERSION_MINOR_SHIFT),
    ENTRY(AVH_GB_VERSION_MINOR_MASK),
    ENTRY(AVH_GB_VERSION_PATCH_SHIFT),
    ENTRY(AVH_GB_VERSION_PATCH_MASK),
    ENTRY(AVH_GB_VERSION_VALUE),
    ENTRY(AVH_GB_CAPABILITY_CHANNELS_SHIFT),
    ENTRY(AVH_GB_CAPABILITY_CHANNELS_MASK),
    ENTRY(AVH_GB_CAPABILITY_ENTRIES_SHIFT),
    ENTRY(AVH_GB_CAPABILITY_ENTRIES_MASK),
    ENTRY(AVH_GB_CAPABILITY_SLOTS_SHIFT),
    ENTRY(AVH_GB_CAPABILITY_SLOTS_MASK),
    ENTRY(AVH_GB_CONTROL_START),
    ENTRY(AVH_GB_CONTROL_FINISH),
    ENTRY(AVH_GB_CONTROL_RESCAN),
    ENTRY(AVH_GB_CONTROL_ABORT),
    ENTRY(AVH_GB_STATUS_STATE_SHIFT),
    ENTRY(AVH_GB_STATUS_STATE_MASK),
    ENTRY(AVH_GB_STATUS_TABLE_VALID),
    ENTRY(AVH_GB_STATUS_MARKER_PENDING),
    ENTRY(AVH_GB_STATUS_FINISH_PENDING),
    ENTRY(AVH_GB_STATE_IDLE),
    ENTRY(AVH_GB_STATE_AGGREGATE),
    ENTRY(AVH_GB_STATE_DRAIN),
    ENTRY(AVH_GB_STATE_SCAN),
    ENTRY(AVH_GB_STATE_STOPPING),
    ENTRY(AVH_GB_STATE_ERROR),
    ENTRY(AVH_GB_JOB_LOG2_SHIFT),
    ENTRY(AVH_GB_JOB_LOG2_MASK),
    ENTRY(AVH_GB_JOB_FN_A_SHIFT),
    ENTRY(AVH_GB_JOB_FN_A_MASK),
    ENTRY(AVH_GB_JOB_SIGNED_A),
    ENTRY(AVH_GB_JOB_FN_B_SHIFT),
    ENTRY(AVH_GB_JOB_FN_B_MASK),
    ENTRY(AVH_GB_JOB_SIGNED_B),
    ENTRY(AVH_GB_FN_NONE),
    ENTRY(AVH_GB_FN_SUM),
    ENTRY(AVH_GB_FN_MIN),
    ENTRY(AVH_GB_FN_MAX),
    ENTRY(AVH_GB_EPOCH_MASK),
    ENTRY(AVH_GB_INT_SCAN_DONE),
    ENTRY(AVH_GB_INT_STOP_DONE),
    ENTRY(AVH_GB_INT_ERROR),
    ENTRY(AVH_GB_INT_CONFIG),
    ENTRY(AVH_GB_INT_STREAM),
    ENTRY(AVH_GB_INT_ALL),
    ENTRY(AVH_GB_ERR_INFO_CODE_SHIFT),
    ENTRY(AVH_GB_ERR_INFO_CODE_MASK),
    ENTRY(AVH_GB_ERR_INFO_CHANNEL_SHIFT),
    ENTRY(AVH_GB_ERR_INFO_CHANNEL_MASK),
    ENTRY(AVH_GB_ERR_INFO_PHASE_SHIFT),
    ENTRY(AVH_GB_ERR_INFO_PHASE_MASK),
    ENTRY(AVH_GB_ERR_INFO_VALID),
    ENTRY(AVH_GB_ERR_READ_SLVERR),
    ENTRY(AVH_GB_ERR_READ_DECERR),
    ENTRY(AVH_GB_ERR_WRITE_SLVERR),
    ENTRY(AVH_GB_ERR_WRITE_DECERR),
    ENTRY(AVH_GB_ERR_OVERFLOW),
    ENTRY(AVH_GB_ERR_CHAIN),
    ENTRY(AVH_GB_PHASE_AGGREGATE),
    ENTRY(AVH_GB_PHASE_SCAN),
    ENTRY(AVH_GB_CONFIG_ERR_MASK),
    ENTRY(AVH_GB_CFG_ERR_NONE),
    ENTRY(AVH_GB_CFG_ERR_LOG2),
    ENTRY(AVH_GB_CFG_ERR_ALIGN),
    ENTRY(AVH_GB_CFG_ERR_OVF_EMPTY),
    ENTRY(AVH_GB_CFG_ERR_FUNCTION),
    ENTRY(AVH_GB_CFG_ERR_COMMAND),
    ENTRY(AVH_GB_CFG_ERR_LOCKED),
    ENTRY(AVH_GB_CFG_ERR_RESULTS),
    ENTRY(AVH_GB_CFG_ERR_NO_TABLE),
    ENTRY(AVH_GB_COUNTER_ACCEPTED),
    ENTRY(AVH_GB_COUNTER_APPLIED),
    ENTRY(AVH_GB_COUNTER_DROPPED),
    ENTRY(AVH_GB_COUNTER_UNCERTAIN),
    ENTRY(AVH_GB_COUNTER_CREATED),
    ENTRY(AVH_GB_COUNTER_EMITTED),
    ENTRY(AVH_GB_COUNTER_BUCKET_READS),
    ENTRY(AVH_GB_COUNTER_BUCKET_WRITES),
    ENTRY(AVH_GB_COUNTER_MERGED),
    ENTRY(AVH_GB_COUNTER_CHAIN_HOPS),
    ENTRY(AVH_GB_COUNTER_OVERFLOW_TAKEN),
    ENTRY(AVH_GB_COUNTER_BATCHES),
    ENTRY(AVH_GB_COUNTER_BUSY_CYCLES),
    ENTRY(AVH_GB_MARK_EMITTED_LSB),
    ENTRY(AVH_GB_MARK_COUNT_LSB),
    ENTRY(AVH_GB_MARK_FLAGS_LSB),
    ENTRY(AVH_GB_MARK_APPLIED_LSB),
    ENTRY(AVH_GB_MARK_DROPPED_LSB),
    ENTRY(AVH_GB_MARK_ABORTED),
    ENTRY(AVH_GB_MARK_ERROR),
    ENTRY(AVH_GB_MARK_RESCAN),
};

long long avh_gb_hdr(const char *name)
{
    size_t i;
    for (i = 0; i < sizeof(constants) / sizeof(constants[0]); i++) {
        if (strcmp(constants[i].name, name) == 0) {
            return (long long)constants[i].value;
        }
    }
    return -1;
}

/* Register macros that take a counter or channel number */
long long avh_gb_hdr_at(const char *name, int index)
{
    if (strcmp(name, "AVH_GB_REG_COUNTER_LO") == 0) return AVH_GB_REG_COUNTER_LO(index);
    if (strcmp(name, "AVH_GB_REG_COUNTER_HI") == 0) return AVH_GB_REG_COUNTER_HI(index);
    if (strcmp(name, "AVH_GB_REG_CHANNEL") == 0) return AVH_GB_REG_CHANNEL(index);
    if (strcmp(name, "AVH_GB_REG_TABLE_BASE_LO") == 0) return AVH_GB_REG_TABLE_BASE_LO(index);
    if (strcmp(name, "AVH_GB_REG_TABLE_BASE_HI") == 0) return AVH_GB_REG_TABLE_BASE_HI(index);
    if (strcmp(name, "AVH_GB_REG_OVF_BASE_LO") == 0) return AVH_GB_REG_OVF_BASE_LO(index);
    if (strcmp(name, "AVH_GB_REG_OVF_BASE_HI") == 0) return AVH_GB_REG_OVF_BASE_HI(index);
    if (strcmp(name, "AVH_GB_REG_OVF_LIMIT_LO") == 0) return AVH_GB_REG_OVF_LIMIT_LO(index);
    if (strcmp(name, "AVH_GB_REG_OVF_LIMIT_HI") == 0) return AVH_GB_REG_OVF_LIMIT_HI(index);
    if (strcmp(name, "AVH_GB_REG_BUMP_LO") == 0) return AVH_GB_REG_BUMP_LO(index);
    if (strcmp(name, "AVH_GB_REG_BUMP_HI") == 0) return AVH_GB_REG_BUMP_HI(index);
    return -1;
}

/* The header's accessors, as software would use them */
long long avh_gb_hdr_counter_value(int lo, int hi)
{
    return (long long)avh_gb_counter_value((uint32_t)lo, (uint32_t)hi);
}

long long avh_gb_hdr_addr_value(int lo, int hi)
{
    return (long long)avh_gb_addr_value((uint32_t)lo, (uint32_t)hi);
}

int avh_gb_hdr_job(int log2, int fn_a, int signed_a, int fn_b, int signed_b)
{
    uint32_t job = AVH_GB_FIELD_PUT(log2, AVH_GB_JOB_LOG2) | AVH_GB_FIELD_PUT(fn_a, AVH_GB_JOB_FN_A)
                   | AVH_GB_FIELD_PUT(fn_b, AVH_GB_JOB_FN_B);
    if (signed_a) {
        job |= AVH_GB_JOB_SIGNED_A;
    }
    if (signed_b) {
        job |= AVH_GB_JOB_SIGNED_B;
    }
    return (int)job;
}

int avh_gb_hdr_field(int value, int field)
{
    switch (field) {
    case 0: return (int)AVH_GB_FIELD_GET(value, AVH_GB_STATUS_STATE);
    case 1: return (int)AVH_GB_FIELD_GET(value, AVH_GB_CAPABILITY_CHANNELS);
    case 2: return (int)AVH_GB_FIELD_GET(value, AVH_GB_CAPABILITY_ENTRIES);
    case 3: return (int)AVH_GB_FIELD_GET(value, AVH_GB_CAPABILITY_SLOTS);
    case 4: return (int)AVH_GB_FIELD_GET(value, AVH_GB_ERR_INFO_CODE);
    case 5: return (int)AVH_GB_FIELD_GET(value, AVH_GB_ERR_INFO_CHANNEL);
    case 6: return (int)AVH_GB_FIELD_GET(value, AVH_GB_ERR_INFO_PHASE);
    default: return (int)AVH_GB_FIELD_GET(value, AVH_GB_VERSION_MAJOR);
    }
}

#ifdef __cplusplus
}
#endif
