/* Register map from the C header, for the testbenches */

#include <stdio.h>
#include <string.h>

#include "hf_pmc_regs.h"

/* Verilator compiles this file as C++ */
#ifdef __cplusplus
#define DPI_EXPORT extern "C"
#else
#define DPI_EXPORT
#endif

/* Kinds and owning units of the table entries */
enum { KIND_CFG, KIND_RO_CONST, KIND_RO, KIND_WO, KIND_INDIRECT };
enum { UNIT_CORE, UNIT_SCRUB, UNIT_SPARING, UNIT_EXTENT };

struct reg_entry {
    char name[32];
    unsigned offset;
    int kind;
    int unit;
    unsigned mask;
    unsigned reset;
};

#define MAX_ENTRIES 2048

static struct reg_entry table[MAX_ENTRIES];
static int entries;

/* Named constants of the header */
#define CONST(x) {#x, (long long)(x)}
static const struct {
    const char *name;
    long long value;
} constants[] = {
    CONST(HF_PMC_HOSTS),
    CONST(HF_PMC_SUBCH),
    CONST(HF_PMC_RANKS),
    CONST(HF_PMC_WINDOWS),
    CONST(HF_PMC_DEVICES),
    CONST(HF_PMC_POISON_ENTRIES),
    CONST(HF_PMC_ID),
    CONST(HF_PMC_ID_VALUE),
    CONST(HF_PMC_BUILD),
    CONST(HF_PMC_BUILD_DEFAULT_VALUE),
    CONST(HF_PMC_BUILD_MINIMAL_VALUE),
    CONST(HF_PMC_COMMIT),
    CONST(HF_PMC_COMMIT_GO),
    CONST(HF_PMC_CLASS_WEIGHT),
    CONST(HF_PMC_CLASS_WEIGHT_FIELD_MASK),
    CONST(HF_PMC_CTX_CAP),
    CONST(HF_PMC_CTX_CAP_RD_SHIFT),
    CONST(HF_PMC_CTX_CAP_RD_MASK),
    CONST(HF_PMC_CTX_CAP_WR_SHIFT),
    CONST(HF_PMC_CTX_CAP_WR_MASK),
    CONST(HF_PMC_TIMEOUT_PRESCALE),
    CONST(HF_PMC_TIMEOUT_PRESCALE_MASK),
    CONST(HF_PMC_TIMEOUT_TICKS),
    CONST(HF_PMC_TIMEOUT_TICKS_MASK),
    CONST(HF_PMC_BUCKET_THRESHOLD),
    CONST(HF_PMC_BUCKET_THRESHOLD_MASK),
    CONST(HF_PMC_LEAK_PERIOD),
    CONST(HF_PMC_LEAK_PERIOD_MASK),
    CONST(HF_PMC_SCRUB_CTRL),
    CONST(HF_PMC_SCRUB_CTRL_EN),
    CONST(HF_PMC_SCRUB_INTERVAL),
    CONST(HF_PMC_SCRUB_INTERVAL_MASK),
    CONST(HF_PMC_SPARE_CTRL),
    CONST(HF_PMC_SPARE_CTRL_EN),
    CONST(HF_PMC_SPARE_CTRL_RESTART),
    CONST(HF_PMC_SPARE_LIMIT),
    CONST(HF_PMC_SPARE_LIMIT_MASK),
    CONST(HF_PMC_SPARE_RETRY),
    CONST(HF_PMC_SPARE_RETRY_MASK),
    CONST(HF_PMC_RELEASE_TIMEOUT),
    CONST(HF_PMC_RELEASE_TIMEOUT_MASK),
    CONST(HF_PMC_MSI_CTRL),
    CONST(HF_PMC_MSI_CTRL_EN),
    CONST(HF_PMC_MSI_DATA),
    CONST(HF_PMC_INJ_CTRL),
    CONST(HF_PMC_INJ_CTRL_EN),
    CONST(HF_PMC_INJ_CTRL_ONCE),
    CONST(HF_PMC_INJ_CTRL_SUBCH_SHIFT),
    CONST(HF_PMC_INJ_CTRL_SUBCH_MASK),
    CONST(HF_PMC_INJ_CTRL_RANK_SHIFT),
    CONST(HF_PMC_INJ_CTRL_RANK_MASK),
    CONST(HF_PMC_INJ_CTRL_DEV_SHIFT),
    CONST(HF_PMC_INJ_CTRL_DEV_MASK),
    CONST(HF_PMC_INJ_PATTERN_LO),
    CONST(HF_PMC_INJ_PATTERN_HI),
    CONST(HF_PMC_INJ_STATUS),
    CONST(HF_PMC_INJ_STATUS_FIRED),
    CONST(HF_PMC_EXT_TARGET),
    CONST(HF_PMC_EXT_TARGET_MASK),
    CONST(HF_PMC_EXT_OWNER),
    CONST(HF_PMC_EXT_OWNER_OWNER_SHIFT),
    CONST(HF_PMC_EXT_OWNER_OWNER_MASK),
    CONST(HF_PMC_EXT_OWNER_SHARE_SHIFT),
    CONST(HF_PMC_EXT_OWNER_SHARE_MASK),
    CONST(HF_PMC_EXT_CMD),
    CONST(HF_PMC_EXT_CMD_OP_SHIFT),
    CONST(HF_PMC_EXT_CMD_OP_MASK),
    CONST(HF_PMC_EXT_CMD_GO),
    CONST(HF_PMC_EXT_STATUS),
    CONST(HF_PMC_EXT_STATUS_BUSY),
    CONST(HF_PMC_EXT_STATUS_DONE),
    CONST(HF_PMC_EXT_STATUS_ERROR),
    CONST(HF_PMC_EXT_STATUS_TIMEOUT),
    CONST(HF_PMC_EXT_STATUS_HOLDERS_SHIFT),
    CONST(HF_PMC_EXT_STATUS_HOLDERS_MASK),
    CONST(HF_PMC_EVQ_STATUS),
    CONST(HF_PMC_EVQ_STATUS_COUNT_SHIFT),
    CONST(HF_PMC_EVQ_STATUS_COUNT_MASK),
    CONST(HF_PMC_EVQ_STATUS_OVERFLOW),
    CONST(HF_PMC_EVQ_HEAD0),
    CONST(HF_PMC_EVQ_HEAD1),
    CONST(HF_PMC_EVQ_HEAD1_KIND_SHIFT),
    CONST(HF_PMC_EVQ_HEAD1_KIND_MASK),
    CONST(HF_PMC_EVQ_HEAD1_SUBCH_SHIFT),
    CONST(HF_PMC_EVQ_HEAD1_SUBCH_MASK),
    CONST(HF_PMC_EVQ_HEAD1_RANK_SHIFT),
    CONST(HF_PMC_EVQ_HEAD1_RANK_MASK),
    CONST(HF_PMC_EVQ_HEAD1_DEV_SHIFT),
    CONST(HF_PMC_EVQ_HEAD1_DEV_MASK),
    CONST(HF_PMC_EVQ_HEAD1_HOSTS_SHIFT),
    CONST(HF_PMC_EVQ_HEAD1_HOSTS_MASK),
    CONST(HF_PMC_EVQ_HEAD1_VALID),
    CONST(HF_PMC_EV_UNCORR),
    CONST(HF_PMC_EV_SPARE_DONE),
    CONST(HF_PMC_EV_SPARE_ERR),
    CONST(HF_PMC_EV_SPARE_STOP),
    CONST(HF_PMC_EVQ_POP),
    CONST(HF_PMC_EVQ_POP_GO),
    CONST(HF_PMC_POISON_STATUS),
    CONST(HF_PMC_POISON_STATUS_COUNT_SHIFT),
    CONST(HF_PMC_POISON_STATUS_COUNT_MASK),
    CONST(HF_PMC_POISON_STATUS_FULL),
    CONST(HF_PMC_RANK_STATE_FAILED),
    CONST(HF_PMC_RANK_STATE_DEV_SHIFT),
    CONST(HF_PMC_RANK_STATE_DEV_MASK),
    CONST(HF_PMC_RANK_STATE_SPARED),
    CONST(HF_PMC_RANK_STATE_SPARING),
    CONST(HF_PMC_RANK_STATE_STOPPED),
    CONST(HF_PMC_RANK_STATE_WINDOW_SHIFT),
    CONST(HF_PMC_RANK_STATE_WINDOW_MASK),
    CONST(HF_PMC_SPARE_MARK_MASK),
    CONST(HF_PMC_WIN_BASE_BASE_SHIFT),
    CONST(HF_PMC_WIN_BASE_BASE_MASK),
    CONST(HF_PMC_WIN_BASE_VALID),
    CONST(HF_PMC_WIN_SIZE_MASK),
    CONST(HF_PMC_WIN_CTRL_WAYS_SHIFT),
    CONST(HF_PMC_WIN_CTRL_WAYS_MASK),
    CONST(HF_PMC_WIN_CTRL_GRAN_4K),
    CONST(HF_PMC_WIN_CTRL_FIRST_SHIFT),
    CONST(HF_PMC_WIN_CTRL_FIRST_MASK),
    CONST(HF_PMC_WIN_CTRL_LOCAL_SHIFT),
    CONST(HF_PMC_WIN_CTRL_LOCAL_MASK),
    CONST(HF_PMC_HOST_CTRL_QOS_SHIFT),
    CONST(HF_PMC_HOST_CTRL_QOS_MASK),
    CONST(HF_PMC_HOST_CTRL_PORT_RST),
    CONST(HF_PMC_HOST_CTRL_DRAIN),
    CONST(HF_PMC_HOST_STATUS_FATAL),
    CONST(HF_PMC_HOST_STATUS_RST_ACTIVE),
    CONST(HF_PMC_HOST_STATUS_RST_DONE),
    CONST(HF_PMC_DEV_CORR_COUNT_MASK),
    CONST(HF_PMC_DEV_UNCORR_COUNT_MASK),
    CONST(HF_PMC_DEV_UNCORR_BUCKET_SHIFT),
    CONST(HF_PMC_DEV_UNCORR_BUCKET_MASK),
    CONST(HF_PMC_POISON_INFO_SUBCH_MASK),
    CONST(HF_PMC_POISON_INFO_VALID),
};

static void add(const char *name, unsigned offset, int kind, int unit, unsigned mask,
                unsigned reset)
{
    if (entries >= MAX_ENTRIES) {
        fprintf(stderr, "hf_tb_regs: table full at %s\n", name);
        return;
    }
    struct reg_entry *e = &table[entries++];
    snprintf(e->name, sizeof e->name, "%s", name);
    e->offset = offset;
    e->kind = kind;
    e->unit = unit;
    e->mask = mask;
    e->reset = reset;
}

/* Fill the table once from the header */
static void build(void)
{
    char name[32];

    if (entries)
        return;
    add("ID", HF_PMC_ID, KIND_RO_CONST, UNIT_CORE, 0, HF_PMC_ID_VALUE);
    add("BUILD", HF_PMC_BUILD, KIND_RO_CONST, UNIT_CORE, 0, HF_PMC_BUILD_DEFAULT_VALUE);
    add("COMMIT", HF_PMC_COMMIT, KIND_WO, UNIT_CORE, 0, 0);
    add("CLASS_WEIGHT", HF_PMC_CLASS_WEIGHT, KIND_CFG, UNIT_CORE, HF_PMC_CLASS_WEIGHT_MASK,
        HF_PMC_CLASS_WEIGHT_RESET);
    add("CTX_CAP", HF_PMC_CTX_CAP, KIND_CFG, UNIT_CORE,
        HF_PMC_CTX_CAP_RD_MASK | HF_PMC_CTX_CAP_WR_MASK, HF_PMC_CTX_CAP_RESET);
    add("TIMEOUT_PRESCALE", HF_PMC_TIMEOUT_PRESCALE, KIND_CFG, UNIT_CORE,
        HF_PMC_TIMEOUT_PRESCALE_MASK, HF_PMC_TIMEOUT_PRESCALE_RESET);
    add("TIMEOUT_TICKS", HF_PMC_TIMEOUT_TICKS, KIND_CFG, UNIT_CORE, HF_PMC_TIMEOUT_TICKS_MASK,
        HF_PMC_TIMEOUT_TICKS_RESET);
    add("BUCKET_THRESHOLD", HF_PMC_BUCKET_THRESHOLD, KIND_CFG, UNIT_CORE,
        HF_PMC_BUCKET_THRESHOLD_MASK, HF_PMC_BUCKET_THRESHOLD_RESET);
    add("LEAK_PERIOD", HF_PMC_LEAK_PERIOD, KIND_CFG, UNIT_CORE, HF_PMC_LEAK_PERIOD_MASK,
        HF_PMC_LEAK_PERIOD_RESET);
    add("SCRUB_CTRL", HF_PMC_SCRUB_CTRL, KIND_CFG, UNIT_SCRUB, HF_PMC_SCRUB_CTRL_MASK,
        HF_PMC_SCRUB_CTRL_RESET);
    add("SCRUB_INTERVAL", HF_PMC_SCRUB_INTERVAL, KIND_CFG, UNIT_SCRUB, HF_PMC_SCRUB_INTERVAL_MASK,
        HF_PMC_SCRUB_INTERVAL_RESET);
    add("SPARE_CTRL", HF_PMC_SPARE_CTRL, KIND_CFG, UNIT_SPARING, HF_PMC_SPARE_CTRL_MASK,
        HF_PMC_SPARE_CTRL_RESET);
    add("SPARE_LIMIT", HF_PMC_SPARE_LIMIT, KIND_CFG, UNIT_SPARING, HF_PMC_SPARE_LIMIT_MASK,
        HF_PMC_SPARE_LIMIT_RESET);
    add("SPARE_RETRY", HF_PMC_SPARE_RETRY, KIND_CFG, UNIT_SPARING, HF_PMC_SPARE_RETRY_MASK,
        HF_PMC_SPARE_RETRY_RESET);
    add("RELEASE_TIMEOUT", HF_PMC_RELEASE_TIMEOUT, KIND_CFG, UNIT_EXTENT,
        HF_PMC_RELEASE_TIMEOUT_MASK, HF_PMC_RELEASE_TIMEOUT_RESET);
    add("MSI_CTRL", HF_PMC_MSI_CTRL, KIND_CFG, UNIT_CORE, HF_PMC_MSI_CTRL_MASK,
        HF_PMC_MSI_CTRL_RESET);
    add("MSI_DATA", HF_PMC_MSI_DATA, KIND_CFG, UNIT_CORE, HF_PMC_MSI_DATA_MASK,
        HF_PMC_MSI_DATA_RESET);
    add("INJ_CTRL", HF_PMC_INJ_CTRL, KIND_CFG, UNIT_CORE, HF_PMC_INJ_CTRL_MASK,
        HF_PMC_INJ_CTRL_RESET);
    add("INJ_PATTERN_LO", HF_PMC_INJ_PATTERN_LO, KIND_CFG, UNIT_CORE, HF_PMC_INJ_PATTERN_LO_MASK,
        HF_PMC_INJ_PATTERN_LO_RESET);
    add("INJ_PATTERN_HI", HF_PMC_INJ_PATTERN_HI, KIND_CFG, UNIT_CORE, HF_PMC_INJ_PATTERN_HI_MASK,
        HF_PMC_INJ_PATTERN_HI_RESET);
    /* Status reset values come from the register table of the specification, since the header
       gives none. EVQ_HEAD1 of the empty queue reads as an overflow record with no losses. */
    add("INJ_STATUS", HF_PMC_INJ_STATUS, KIND_RO, UNIT_CORE, 0, 0);
    add("EXT_TARGET", HF_PMC_EXT_TARGET, KIND_CFG, UNIT_EXTENT, HF_PMC_EXT_TARGET_MASK,
        HF_PMC_EXT_TARGET_RESET);
    add("EXT_OWNER", HF_PMC_EXT_OWNER, KIND_CFG, UNIT_EXTENT, HF_PMC_EXT_OWNER_MASK,
        HF_PMC_EXT_OWNER_RESET);
    add("EXT_CMD", HF_PMC_EXT_CMD, KIND_CFG, UNIT_EXTENT, HF_PMC_EXT_CMD_MASK,
        HF_PMC_EXT_CMD_RESET);
    add("EXT_STATUS", HF_PMC_EXT_STATUS, KIND_RO, UNIT_EXTENT, 0, 0);
    add("EVQ_STATUS", HF_PMC_EVQ_STATUS, KIND_RO, UNIT_CORE, 0, 0);
    add("EVQ_HEAD0", HF_PMC_EVQ_HEAD0, KIND_RO, UNIT_CORE, 0, 0);
    add("EVQ_HEAD1", HF_PMC_EVQ_HEAD1, KIND_RO, UNIT_CORE, 0, 0x0000000fu);
    add("EVQ_POP", HF_PMC_EVQ_POP, KIND_WO, UNIT_CORE, 0, 0);
    add("POISON_STATUS", HF_PMC_POISON_STATUS, KIND_RO, UNIT_CORE, 0, 0);
    for (unsigned s = 0; s < HF_PMC_SUBCH; s++) {
        snprintf(name, sizeof name, "CORR_LINES[%u]", s);
        add(name, HF_PMC_CORR_LINES(s), KIND_RO, UNIT_CORE, 0, 0);
        snprintf(name, sizeof name, "UNCORR_LINES[%u]", s);
        add(name, HF_PMC_UNCORR_LINES(s), KIND_RO, UNIT_CORE, 0, 0);
        snprintf(name, sizeof name, "SCRUB_POS[%u]", s);
        add(name, HF_PMC_SCRUB_POS(s), KIND_RO, UNIT_SCRUB, 0, 0);
        snprintf(name, sizeof name, "SCRUB_DONE[%u]", s);
        add(name, HF_PMC_SCRUB_DONE(s), KIND_RO, UNIT_SCRUB, 0, 0);
        snprintf(name, sizeof name, "SCRUB_WRITTEN[%u]", s);
        add(name, HF_PMC_SCRUB_WRITTEN(s), KIND_RO, UNIT_SCRUB, 0, 0);
        snprintf(name, sizeof name, "SCRUB_ERR[%u]", s);
        add(name, HF_PMC_SCRUB_ERR(s), KIND_RO, UNIT_SCRUB, 0, 0);
        snprintf(name, sizeof name, "SCRUB_DROP[%u]", s);
        add(name, HF_PMC_SCRUB_DROP(s), KIND_RO, UNIT_SCRUB, 0, 0);
        for (unsigned r = 0; r < HF_PMC_RANKS; r++) {
            snprintf(name, sizeof name, "RANK_STATE[%u][%u]", s, r);
            add(name, HF_PMC_RANK_STATE(s, r), KIND_RO, UNIT_CORE, 0, 0);
            snprintf(name, sizeof name, "SPARE_MARK[%u][%u]", s, r);
            add(name, HF_PMC_SPARE_MARK(s, r), KIND_RO, UNIT_SPARING, 0, 0);
        }
    }
    for (unsigned h = 0; h < HF_PMC_HOSTS; h++) {
        for (unsigned w = 0; w < HF_PMC_WINDOWS; w++) {
            snprintf(name, sizeof name, "WIN_BASE[%u][%u]", h, w);
            add(name, HF_PMC_WIN_BASE(h, w), KIND_CFG, UNIT_CORE, HF_PMC_WIN_BASE_MASK,
                HF_PMC_WIN_BASE_RESET(h, w));
            snprintf(name, sizeof name, "WIN_SIZE[%u][%u]", h, w);
            add(name, HF_PMC_WIN_SIZE(h, w), KIND_CFG, UNIT_CORE, HF_PMC_WIN_SIZE_MASK,
                HF_PMC_WIN_SIZE_RESET(h, w));
            snprintf(name, sizeof name, "WIN_CTRL[%u][%u]", h, w);
            add(name, HF_PMC_WIN_CTRL(h, w), KIND_CFG, UNIT_CORE, HF_PMC_WIN_CTRL_MASK,
                HF_PMC_WIN_CTRL_RESET(h, w));
        }
        snprintf(name, sizeof name, "HOST_CTRL[%u]", h);
        add(name, HF_PMC_HOST_CTRL(h), KIND_CFG, UNIT_CORE, HF_PMC_HOST_CTRL_MASK,
            HF_PMC_HOST_CTRL_RESET);
        snprintf(name, sizeof name, "HOST_STATUS[%u]", h);
        add(name, HF_PMC_HOST_STATUS(h), KIND_RO, UNIT_CORE, 0, 0);
    }
    for (unsigned d = 0; d < HF_PMC_DEVICES; d++) {
        snprintf(name, sizeof name, "DEV_CORR[%u]", d);
        add(name, HF_PMC_DEV_CORR(d), KIND_INDIRECT, UNIT_CORE, 0, 0);
        snprintf(name, sizeof name, "DEV_UNCORR[%u]", d);
        add(name, HF_PMC_DEV_UNCORR(d), KIND_INDIRECT, UNIT_CORE, 0, 0);
    }
    for (unsigned i = 0; i < HF_PMC_POISON_ENTRIES; i++) {
        snprintf(name, sizeof name, "POISON_LINE[%u]", i);
        add(name, HF_PMC_POISON_LINE(i), KIND_INDIRECT, UNIT_CORE, 0, 0);
        snprintf(name, sizeof name, "POISON_INFO[%u]", i);
        add(name, HF_PMC_POISON_INFO(i), KIND_INDIRECT, UNIT_CORE, 0, 0);
    }
}

DPI_EXPORT int hf_regs_count(void)
{
    build();
    return entries;
}

DPI_EXPORT int hf_regs_entry(int index, int *offset, int *kind, int *unit, int *mask, int *reset)
{
    build();
    if (index < 0 || index >= entries)
        return -1;
    *offset = (int)table[index].offset;
    *kind = table[index].kind;
    *unit = table[index].unit;
    *mask = (int)table[index].mask;
    *reset = (int)table[index].reset;
    return 0;
}

DPI_EXPORT const char *hf_regs_name(int index)
{
    build();
    return index >= 0 && index < entries ? table[index].name : "?";
}

/* Offset of a named register, -1 if the table has none */
DPI_EXPORT int hf_regs_offset(const char *name)
{
    build();
    for (int i = 0; i < entries; i++)
        if (strcmp(table[i].name, name) == 0)
            return (int)table[i].offset;
    fprintf(stderr, "hf_tb_regs: no register %s\n", name);
    return -1;
}

/* Value of a named header constant; *found is 0 when the header has none */
DPI_EXPORT long long hf_regs_const(const char *name, int *found)
{
    for (size_t i = 0; i < sizeof constants / sizeof constants[0]; i++) {
        if (strcmp(constants[i].name, name) == 0) {
            *found = 1;
            return constants[i].value;
        }
    }
    fprintf(stderr, "hf_tb_regs: no constant %s\n", name);
    *found = 0;
    return 0;
}
