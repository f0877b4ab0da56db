#include <string.h>

#include "../../sw/gq_regs.h"

/* Verilator compiles this file as C++, and the DPI imports expect C names. */
#ifdef __cplusplus
extern "C" {
#endif

int gq_reg(const char *name, int index);
int gq_field(const char *name);
int gq_field_get(const char *name, int value);
int gq_bank_addr_value(int bank, int row, int word);
int gq_norm_scl_value(int scale, int shift);

struct named {
    const char *name;
    unsigned value;
};

/* OFFSETS */
static const struct named offsets[] = {
    {"ID", GQ_ID},
    {"BUILD", GQ_BUILD},
    {"SCRATCH", GQ_SCRATCH},
    {"STATUS", GQ_STATUS},
    {"CAV_EN", GQ_CAV_EN},
    {"POLICY", GQ_POLICY},
    {"STALE_LIMIT", GQ_STALE_LIMIT},
    {"SKEW_LIMIT", GQ_SKEW_LIMIT},
    {"DEADLINE", GQ_DEADLINE},
    {"DIGEST", GQ_DIGEST},
    {"SWAP", GQ_SWAP},
    {"ARM_STATUS", GQ_ARM_STATUS},
    {"CRC_RESULT", GQ_CRC_RESULT},
    {"DISARM_CAUSE", GQ_DISARM_CAUSE},
    {"TRIP_HI", GQ_TRIP_HI},
    {"TRIP_LO", GQ_TRIP_LO},
    {"PERSIST", GQ_PERSIST},
    {"TRIP_STATUS", GQ_TRIP_STATUS},
    {"CLEAR_KEY", GQ_CLEAR_KEY},
    {"CLEAR_MASK", GQ_CLEAR_MASK},
    {"TRIP_FIFO_STAT", GQ_TRIP_FIFO_STAT},
    {"TRIP_POP", GQ_TRIP_POP},
    {"MAX_LATENCY", GQ_MAX_LATENCY},
    {"IRQ_STATUS", GQ_IRQ_STATUS},
    {"IRQ_ENABLE", GQ_IRQ_ENABLE},
    {"IRQ_RAW", GQ_IRQ_RAW},
    {"MODULE_FAULT", GQ_MODULE_FAULT},
    {"BANK_ADDR", GQ_BANK_ADDR},
    {"BANK_CMD", GQ_BANK_CMD},
    {"BANK_STATUS", GQ_BANK_STATUS},
    {"PM_CTRL", GQ_PM_CTRL},
    {"PM_POST", GQ_PM_POST},
    {"PM_STATUS", GQ_PM_STATUS},
    {"DMA_ADDR_LO", GQ_DMA_ADDR_LO},
    {"DMA_ADDR_HI", GQ_DMA_ADDR_HI},
    {"DMA_CTRL", GQ_DMA_CTRL},
    {"DMA_STATUS", GQ_DMA_STATUS},
    {"ECC_CORR_WBANK", GQ_ECC_CORR_WBANK},
    {"ECC_UNCORR_WBANK", GQ_ECC_UNCORR_WBANK},
    {"ECC_CORR_HIST", GQ_ECC_CORR_HIST},
    {"ECC_UNCORR_HIST", GQ_ECC_UNCORR_HIST},
    {"ECC_CORR_PM", GQ_ECC_CORR_PM},
    {"ECC_UNCORR_PM", GQ_ECC_UNCORR_PM},
    {"TRIP_COUNT", GQ_TRIP_COUNT},
    {"DEADLINE_MISS", GQ_DEADLINE_MISS},
    {"FAULT_GAP", GQ_FAULT_GAP},
    {"FAULT_ORDER", GQ_FAULT_ORDER},
    {"FAULT_STALE", GQ_FAULT_STALE},
    {"FAULT_FRAME", GQ_FAULT_FRAME},
    {"MISSED_CAPTURE", GQ_MISSED_CAPTURE},
    {"DROPPED", GQ_DROPPED},
    {"EVAL_COUNT", GQ_EVAL_COUNT},
#ifdef GQ_SCHED_ERR
    {"SCHED_ERR", GQ_SCHED_ERR},
#endif
};

/* CONSTANT FIELDS */
static const struct named fields[] = {
    {"ID_VALUE", GQ_ID_VALUE},
    {"STATUS_INIT_DONE", GQ_STATUS_INIT_DONE},
    {"STATUS_ARMED", GQ_STATUS_ARMED},
    {"STATUS_PM_FROZEN", GQ_STATUS_PM_FROZEN},
    {"STATUS_DMA_BUSY", GQ_STATUS_DMA_BUSY},
    {"POLICY_DROP", GQ_POLICY_DROP},
    {"ARM_ARMED", GQ_ARM_ARMED},
    {"ARM_BANK", GQ_ARM_BANK},
    {"ARM_PENDING", GQ_ARM_PENDING},
    {"ARM_WALKING", GQ_ARM_WALKING},
    {"ARM_READY", GQ_ARM_READY},
    {"ARM_TARGET", GQ_ARM_TARGET},
    {"ARM_LAST_DIGEST", GQ_ARM_LAST_DIGEST},
    {"ARM_LAST_REFILL", GQ_ARM_LAST_REFILL},
    {"ARM_LAST_CAUSE", GQ_ARM_LAST_CAUSE},
    {"ARM_LAST_SAME", GQ_ARM_LAST_SAME},
    {"ARM_LAST_ARMED", GQ_ARM_LAST_ARMED},
    {"CAUSE_RESET", GQ_CAUSE_RESET},
    {"CAUSE_PROT", GQ_CAUSE_PROT},
    {"CAUSE_ECC", GQ_CAUSE_ECC},
    {"CAUSE_DEADLINE", GQ_CAUSE_DEADLINE},
    {"CAUSE_STREAM", GQ_CAUSE_STREAM},
    {"CAUSE_SWAP", GQ_CAUSE_SWAP},
    {"CLEAR_KEY_VALUE", GQ_CLEAR_KEY_VALUE},
    {"CLEAR_WINDOW_CYCLES", GQ_CLEAR_WINDOW_CYCLES},
    {"TRIP_FIFO_OVF", GQ_TRIP_FIFO_OVF},
    {"TRIP_CAUSE_NET", GQ_TRIP_CAUSE_NET},
    {"TRIP_CAUSE_BACKSTOP", GQ_TRIP_CAUSE_BACKSTOP},
    {"TRIP_CAUSE_POLICY", GQ_TRIP_CAUSE_POLICY},
    {"IRQ_TRIP", GQ_IRQ_TRIP},
    {"IRQ_STREAM", GQ_IRQ_STREAM},
    {"IRQ_ECC_CORR", GQ_IRQ_ECC_CORR},
    {"IRQ_ECC_UNCORR", GQ_IRQ_ECC_UNCORR},
    {"IRQ_DEADLINE", GQ_IRQ_DEADLINE},
    {"IRQ_DISARM", GQ_IRQ_DISARM},
    {"IRQ_SWAP", GQ_IRQ_SWAP},
    {"IRQ_PM_FROZEN", GQ_IRQ_PM_FROZEN},
    {"IRQ_DMA_DONE", GQ_IRQ_DMA_DONE},
    {"IRQ_DMA_ERR", GQ_IRQ_DMA_ERR},
    {"IRQ_FIFO_OVF", GQ_IRQ_FIFO_OVF},
    {"MODULE_FAULT_FRAME", GQ_MODULE_FAULT_FRAME},
    {"FAULT_CAUSE_GAP", GQ_FAULT_CAUSE_GAP},
    {"FAULT_CAUSE_ORDER", GQ_FAULT_CAUSE_ORDER},
    {"FAULT_CAUSE_STALE", GQ_FAULT_CAUSE_STALE},
    {"BANK_CMD_WRITE", GQ_BANK_CMD_WRITE},
    {"BANK_CMD_READ", GQ_BANK_CMD_READ},
    {"BANK_STATUS_REFUSED", GQ_BANK_STATUS_REFUSED},
    {"PM_CTRL_CAPTURE", GQ_PM_CTRL_CAPTURE},
    {"PM_CTRL_UNFREEZE", GQ_PM_CTRL_UNFREEZE},
    {"PM_STATUS_FROZEN", GQ_PM_STATUS_FROZEN},
    {"PM_STATUS_COUNTING", GQ_PM_STATUS_COUNTING},
    {"PM_STATUS_DRAINING", GQ_PM_STATUS_DRAINING},
    {"DMA_CTRL_START", GQ_DMA_CTRL_START},
    {"DMA_STATUS_BUSY", GQ_DMA_STATUS_BUSY},
    {"DMA_STATUS_DONE", GQ_DMA_STATUS_DONE},
    {"DMA_STATUS_ERROR", GQ_DMA_STATUS_ERROR},
    {"DMA_STATUS_REFUSED", GQ_DMA_STATUS_REFUSED},
    {"DMA_HEADER_BEATS", GQ_DMA_HEADER_BEATS},
    {"DMA_RECORD_BEATS", GQ_DMA_RECORD_BEATS},
    {"PM_RECORDS", GQ_PM_RECORDS},
};

static int lookup(const struct named *table, unsigned count, const char *name)
{
    unsigned k;

    for (k = 0; k < count; k++)
        if (!strcmp(table[k].name, name))
            return (int)table[k].value;
    return -1;
}

/* Unknown names return -1, which the testbench treats as fatal. */
int gq_reg(const char *name, int index)
{
    unsigned n = (unsigned)index;

    if (!strcmp(name, "TRIP_REC"))
        return (int)GQ_TRIP_REC(n);
    if (!strcmp(name, "BANK_DATA"))
        return (int)GQ_BANK_DATA(n);
    if (!strcmp(name, "FAULT_CAV"))
        return (int)GQ_FAULT_CAV(n);
    if (!strcmp(name, "SAT_CAV"))
        return (int)GQ_SAT_CAV(n);
    if (!strcmp(name, "FAULT_CAUSE"))
        return (int)GQ_FAULT_CAUSE(n);
    if (!strcmp(name, "REFILL"))
        return (int)GQ_REFILL(n);
    if (!strcmp(name, "SCORE"))
        return (int)GQ_SCORE(n);
    if (!strcmp(name, "NORM_OFF"))
        return (int)GQ_NORM_OFF(n / 8u, n % 8u);
    if (!strcmp(name, "NORM_SCL"))
        return (int)GQ_NORM_SCL(n / 8u, n % 8u);
    if (!strcmp(name, "CAL_KF"))
        return (int)GQ_CAL_KF(n);
    if (!strcmp(name, "CAL_KR"))
        return (int)GQ_CAL_KR(n);
    if (!strcmp(name, "CAL_KU"))
        return (int)GQ_CAL_KU(n);
    if (!strcmp(name, "PHI_REF"))
        return (int)GQ_PHI_REF(n);
    if (!strcmp(name, "BS_PD"))
        return (int)GQ_BS_PD(n);
    if (!strcmp(name, "BS_D"))
        return (int)GQ_BS_D(n);
    if (!strcmp(name, "BS_PR"))
        return (int)GQ_BS_PR(n);
    return lookup(offsets, sizeof(offsets) / sizeof(offsets[0]), name);
}

int gq_field(const char *name)
{
    return lookup(fields, sizeof(fields) / sizeof(fields[0]), name);
}

/* FIELD EXTRACTION */
int gq_field_get(const char *name, int value)
{
    unsigned v = (unsigned)value;

    if (!strcmp(name, "BUILD_N_CAV"))
        return (int)GQ_BUILD_N_CAV(v);
    if (!strcmp(name, "BUILD_N_CH"))
        return (int)GQ_BUILD_N_CH(v);
    if (!strcmp(name, "BUILD_N_LAYERS"))
        return (int)GQ_BUILD_N_LAYERS(v);
    if (!strcmp(name, "ARM_SWAPS"))
        return (int)GQ_ARM_SWAPS(v);
    if (!strcmp(name, "TRIP_FIFO_COUNT"))
        return (int)GQ_TRIP_FIFO_COUNT(v);
    if (!strcmp(name, "TRIP_REC0_CAV"))
        return (int)GQ_TRIP_REC0_CAV(v);
    if (!strcmp(name, "TRIP_REC0_CAUSE"))
        return (int)GQ_TRIP_REC0_CAUSE(v);
    if (!strcmp(name, "TRIP_REC0_ARMED"))
        return (int)GQ_TRIP_REC0_ARMED(v);
    if (!strcmp(name, "TRIP_REC0_SCORE"))
        return (int)GQ_TRIP_REC0_SCORE(v);
    if (!strcmp(name, "PM_STATUS_NEXT_SLOT"))
        return (int)GQ_PM_STATUS_NEXT_SLOT(v);
    if (!strcmp(name, "DMA_STATUS_BRESP"))
        return (int)GQ_DMA_STATUS_BRESP(v);
    return -1;
}

int gq_bank_addr_value(int bank, int row, int word)
{
    return (int)GQ_BANK_ADDR_VALUE(bank, row, word);
}

int gq_norm_scl_value(int scale, int shift)
{
    return (int)GQ_NORM_SCL_VALUE(scale, shift);
}

#ifdef __cplusplus
}
#endif
