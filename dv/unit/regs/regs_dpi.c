#include <stdint.h>
#include <string.h>

#include "../../../sw/avh_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Constants of the register header, looked up by macro name. Unknown names
   return -1, so a macro the testbench expects but the header lacks fails. */

struct named_value {
    const char *name;
    uint32_t value;
};

#define ENTRY(macro) { #macro, (uint32_t)(macro) }

static const struct named_value constants[] = {
    ENTRY(AVH_REG_ID),
    ENTRY(AVH_REG_CAPABILITY),
    ENTRY(AVH_REG_CONTROL),
    ENTRY(AVH_REG_STATUS),
    ENTRY(AVH_REG_JOB),
    ENTRY(AVH_REG_EPOCH),
    ENTRY(AVH_REG_PRED_LO),
    ENTRY(AVH_REG_PRED_HI),
    ENTRY(AVH_REG_INT_ENABLE),
    ENTRY(AVH_REG_INT_STATUS),
    ENTRY(AVH_REG_ERR_INFO),
    ENTRY(AVH_REG_ERR_ADDR_LO),
    ENTRY(AVH_REG_ERR_ADDR_HI),
    ENTRY(AVH_REG_ERR_COUNT),
    ENTRY(AVH_REG_CONFIG_ERR),
    ENTRY(AVH_REG_STREAM_ERRORS),
    ENTRY(AVH_REG_VERSION),
    ENTRY(AVH_REG_COUNTER_BASE),
    ENTRY(AVH_REG_COUNTER_STRIDE),
    ENTRY(AVH_REG_CHANNEL_BASE),
    ENTRY(AVH_REG_CHANNEL_STRIDE),
    ENTRY(AVH_MAX_CHANNELS),
    ENTRY(AVH_NUM_COUNTERS),
    ENTRY(AVH_COUNTER_BITS),
    ENTRY(AVH_ADDR_BITS),
    ENTRY(AVH_ADDR_HI_MASK),
    ENTRY(AVH_BUCKET_BYTES),
    ENTRY(AVH_LOG2_BUCKETS_MIN),
    ENTRY(AVH_LOG2_BUCKETS_MAX),
    ENTRY(AVH_ID_VALUE),
    ENTRY(AVH_VERSION_MAJOR_SHIFT),
    ENTRY(AVH_VERSION_MAJOR_MASK),
    ENTRY(AVH_VERSION_MINOR_SHIFT),
    ENTRY(AVH_VERSION_MINOR_MASK),
    ENTRY(AVH_VERSION_PATCH_SHIFT),
    ENTRY(AVH_VERSION_PATCH_MASK),
    ENTRY(AVH_VERSION_VALUE),
    ENTRY(AVH_CAPABILITY_CHANNELS_SHIFT),
    ENTRY(AVH_CAPABILITY_CHANNELS_MASK),
    ENTRY(AVH_CAPABILITY_ENTRIES_SHIFT),
    ENTRY(AVH_CAPABILITY_ENTRIES_MASK),
    ENTRY(AVH_CAPABILITY_BLOOM),
    ENTRY(AVH_CAPABILITY_PREDICATE),
    ENTRY(AVH_CONTROL_START_BUILD),
    ENTRY(AVH_CONTROL_START_PROBE),
    ENTRY(AVH_CONTROL_PROBE),
    ENTRY(AVH_CONTROL_FINISH),
    ENTRY(AVH_CONTROL_ABORT),
    ENTRY(AVH_CONTROL_RESUME),
    ENTRY(AVH_STATUS_STATE_SHIFT),
    ENTRY(AVH_STATUS_STATE_MASK),
    ENTRY(AVH_STATUS_FILTER_VALID),
    ENTRY(AVH_STATUS_DRAIN_TO_PROBE),
    ENTRY(AVH_STATUS_OPEN_SHIFT),
    ENTRY(AVH_STATUS_OPEN_MASK),
    ENTRY(AVH_STATE_IDLE),
    ENTRY(AVH_STATE_CLEAR),
    ENTRY(AVH_STATE_BUILD),
    ENTRY(AVH_STATE_DRAIN),
    ENTRY(AVH_STATE_PROBE),
    ENTRY(AVH_STATE_STOPPING),
    ENTRY(AVH_STATE_STOPPED),
    ENTRY(AVH_JOB_JOIN_SHIFT),
    ENTRY(AVH_JOB_JOIN_MASK),
    ENTRY(AVH_JOB_BLOOM_EN),
    ENTRY(AVH_JOB_PREDICATE_EN),
    ENTRY(AVH_JOB_LOG2_SHIFT),
    ENTRY(AVH_JOB_LOG2_MASK),
    ENTRY(AVH_JOIN_INNER),
    ENTRY(AVH_JOIN_SEMI),
    ENTRY(AVH_JOIN_ANTI),
    ENTRY(AVH_JOIN_COUNT),
    ENTRY(AVH_EPOCH_MASK),
    ENTRY(AVH_INT_PHASE_DONE),
    ENTRY(AVH_INT_STOP_DONE),
    ENTRY(AVH_INT_ERROR),
    ENTRY(AVH_INT_CONFIG),
    ENTRY(AVH_INT_STREAM),
    ENTRY(AVH_INT_ALL),
    ENTRY(AVH_ERR_INFO_CODE_SHIFT),
    ENTRY(AVH_ERR_INFO_CODE_MASK),
    ENTRY(AVH_ERR_INFO_CHANNEL_SHIFT),
    ENTRY(AVH_ERR_INFO_CHANNEL_MASK),
    ENTRY(AVH_ERR_INFO_PHASE_SHIFT),
    ENTRY(AVH_ERR_INFO_PHASE_MASK),
    ENTRY(AVH_ERR_INFO_VALID),
    ENTRY(AVH_ERR_READ_SLVERR),
    ENTRY(AVH_ERR_READ_DECERR),
    ENTRY(AVH_ERR_WRITE_SLVERR),
    ENTRY(AVH_ERR_WRITE_DECERR),
    ENTRY(AVH_ERR_OVERFLOW),
    ENTRY(AVH_ERR_CHAIN),
    ENTRY(AVH_PHASE_BUILD),
    ENTRY(AVH_PHASE_PROBE),
    ENTRY(AVH_CONFIG_ERR_MASK),
    ENTRY(AVH_CFG_ERR_NONE),
    ENTRY(AVH_CFG_ERR_LOG2),
    ENTRY(AVH_CFG_ERR_ALIGN),
    ENTRY(AVH_CFG_ERR_OVF_EMPTY),
    ENTRY(AVH_CFG_ERR_BLOOM_STALE),
    ENTRY(AVH_CFG_ERR_COMMAND),
    ENTRY(AVH_CFG_ERR_LOCKED),
    ENTRY(AVH_CFG_ERR_RESULTS),
    ENTRY(AVH_COUNTER_ACCEPTED),
    ENTRY(AVH_COUNTER_FILTERED),
    ENTRY(AVH_COUNTER_INSERTED),
    ENTRY(AVH_COUNTER_DROPPED),
    ENTRY(AVH_COUNTER_UNCERTAIN),
    ENTRY(AVH_COUNTER_PROBES),
    ENTRY(AVH_COUNTER_MATCHES),
    ENTRY(AVH_COUNTER_EMITTED),
    ENTRY(AVH_COUNTER_BUCKET_READS),
    ENTRY(AVH_COUNTER_CHAIN_HOPS),
    ENTRY(AVH_COUNTER_BLOOM_ABSENT),
    ENTRY(AVH_COUNTER_BATCHES),
    ENTRY(AVH_COUNTER_BUSY_CYCLES),
};

long long avh_hdr(const char *name)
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
long long avh_hdr_at(const char *name, int index)
{
    static const struct {
        const char *name;
        int kind;
    } indexed[] = {
        { "AVH_REG_COUNTER_LO", 0 },    { "AVH_REG_COUNTER_HI", 1 },
        { "AVH_REG_CHANNEL", 2 },       { "AVH_REG_TABLE_BASE_LO", 3 },
        { "AVH_REG_TABLE_BASE_HI", 4 }, { "AVH_REG_OVF_BASE_LO", 5 },
        { "AVH_REG_OVF_BASE_HI", 6 },   { "AVH_REG_OVF_LIMIT_LO", 7 },
        { "AVH_REG_OVF_LIMIT_HI", 8 },  { "AVH_REG_BUMP_LO", 9 },
        { "AVH_REG_BUMP_HI", 10 },
    };
    size_t i;
    for (i = 0; i < sizeof(indexed) / sizeof(indexed[0]); i++) {
        if (strcmp(indexed[i].name, name) != 0) {
            continue;
        }
        switch (indexed[i].kind) {
        case 0: return AVH_REG_COUNTER_LO(index);
        case 1: return AVH_REG_COUNTER_HI(index);
        case 2: return AVH_REG_CHANNEL(index);
        case 3: return AVH_REG_TABLE_BASE_LO(index);
        case 4: return AVH_REG_TABLE_BASE_HI(index);
        case 5: return AVH_REG_OVF_BASE_LO(index);
        case 6: return AVH_REG_OVF_BASE_HI(index);
        case 7: return AVH_REG_OVF_LIMIT_LO(index);
        case 8: return AVH_REG_OVF_LIMIT_HI(index);
        case 9: return AVH_REG_BUMP_LO(index);
        default: return AVH_REG_BUMP_HI(index);
        }
    }
    return -1;
}

/* The header's accessors, as software would use them */
long long avh_hdr_counter_value(int lo, int hi)
{
    return (long long)avh_counter_value((uint32_t)lo, (uint32_t)hi);
}

long long avh_hdr_addr_value(int lo, int hi)
{
    return (long long)avh_addr_value((uint32_t)lo, (uint32_t)hi);
}

int avh_hdr_job(int join, int log2, int bloom, int predicate)
{
    uint32_t job = AVH_FIELD_PUT(join, AVH_JOB_JOIN) | AVH_FIELD_PUT(log2, AVH_JOB_LOG2);
    if (bloom) {
        job |= AVH_JOB_BLOOM_EN;
    }
    if (predicate) {
        job |= AVH_JOB_PREDICATE_EN;
    }
    return (int)job;
}

int avh_hdr_status_state(int status)
{
    return (int)AVH_FIELD_GET(status, AVH_STATUS_STATE);
}

int avh_hdr_status_open(int status)
{
    return (int)AVH_FIELD_GET(status, AVH_STATUS_OPEN);
}

int avh_hdr_err_field(int info, int field)
{
    switch (field) {
    case 0: return (int)AVH_FIELD_GET(info, AVH_ERR_INFO_CODE);
    case 1: return (int)AVH_FIELD_GET(info, AVH_ERR_INFO_CHANNEL);
    case 2: return (int)AVH_FIELD_GET(info, AVH_ERR_INFO_PHASE);
    default: return ((uint32_t)info & AVH_ERR_INFO_VALID) != 0;
    }
}

int avh_hdr_capability_field(int capability, int field)
{
    switch (field) {
    case 0: return (int)AVH_FIELD_GET(capability, AVH_CAPABILITY_CHANNELS);
    case 1: return (int)AVH_FIELD_GET(capability, AVH_CAPABILITY_ENTRIES);
    case 2: return ((uint32_t)capability & AVH_CAPABILITY_BLOOM) != 0;
    default: return ((uint32_t)capability & AVH_CAPABILITY_PREDICATE) != 0;
    }
}

#ifdef __cplusplus
}
#endif
