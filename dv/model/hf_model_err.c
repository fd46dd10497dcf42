/* Error manager reference model */

#include "hf_model_err.h"

#include <stdio.h>
#include <string.h>

#include "hf_model.h"
#include "hf_rs.h"

#define ERR_SUBCH 8
#define ERR_RANKS 4
#define ERR_DEVICES (ERR_SUBCH * ERR_RANKS * HF_RS_DEVICES)
#define ERR_MAX_EVENTS 65536
#define ERR_POISON_ENTRIES 256
#define COUNT_MAX 0xffff
#define NO_DEVICE 15

/* Event kinds */
#define EV_CORRECTED 0
#define EV_UNCORR 1
#define EV_RD_ERR 2
#define EV_WR_ERR 3
#define EV_FIREWALL 4
#define EV_DEV_FAILED 5
#define EV_DEV_REFUSED 6
#define EV_SPARE_DONE 7
#define EV_SPARE_ERR 8
#define EV_POISON_FULL 12

#define RANK_LINES (1u << 30)
#define SPARE_RETRY_RESET 15
#define SPARE_WINDOW 8

/* Sparing state of a rank */
enum {
    SPARE_NONE = HF_SPARE_NONE,
    SPARE_WAITING = HF_SPARE_WAITING,
    SPARE_FINISHED = HF_SPARE_FINISHED,
    SPARE_STOPPED = HF_SPARE_STOPPED
};

struct event {
    int kind;
    int subch;
    int rank;
    int dev;
    int hosts;
    uint32_t info;
    int state;
};

static uint16_t dev_corr[ERR_DEVICES];
static uint16_t dev_uncorr[ERR_DEVICES];
static uint16_t bucket[ERR_DEVICES];
static int failed[ERR_SUBCH][ERR_RANKS];
static uint32_t corr_lines[ERR_SUBCH];
static uint32_t uncorr_lines[ERR_SUBCH];
static uint32_t threshold = 64;
static struct event events[ERR_MAX_EVENTS];
static int num_events;
static uint32_t poison_line[ERR_POISON_ENTRIES];
static int poison_subch[ERR_POISON_ENTRIES];
static int poison_count;

/* Scrubber and sparing engine */
static int scrub_present;
static int sparing_present;
static int spare_en = 1;
static uint32_t spare_limit = RANK_LINES - 1;
static int spare_retry = SPARE_RETRY_RESET;
static int spare_state[ERR_SUBCH][ERR_RANKS];
static uint32_t spare_mark[ERR_SUBCH][ERR_RANKS];
static uint32_t spare_done_limit[ERR_SUBCH][ERR_RANKS];

void hf_err_reset(void)
{
    memset(dev_corr, 0, sizeof dev_corr);
    memset(dev_uncorr, 0, sizeof dev_uncorr);
    memset(bucket, 0, sizeof bucket);
    memset(corr_lines, 0, sizeof corr_lines);
    memset(uncorr_lines, 0, sizeof uncorr_lines);
    for (int s = 0; s < ERR_SUBCH; s++)
        for (int r = 0; r < ERR_RANKS; r++)
            failed[s][r] = -1;
    threshold = 64;
    num_events = 0;
    poison_count = 0;
    spare_en = 1;
    spare_limit = RANK_LINES - 1;
    spare_retry = SPARE_RETRY_RESET;
    memset(spare_state, 0, sizeof spare_state);
    memset(spare_mark, 0, sizeof spare_mark);
    memset(spare_done_limit, 0, sizeof spare_done_limit);
}

void hf_err_set_features(int scrubber, int sparing)
{
    scrub_present = scrubber != 0;
    sparing_present = sparing != 0;
}

int hf_err_scrub_present(void)
{
    return scrub_present;
}

void hf_err_set_spare(int enable, int limit)
{
    spare_en = enable != 0;
    spare_limit = (uint32_t)limit & (RANK_LINES - 1);
}

/* Placements a line may be stored in: a rank that may be sparing allows both, and a finished
   rank has its lines up to the limit spared. On a stopped rank only the lines the request
   model saw published are spared, and it upgrades them itself. */
int hf_err_layouts(int subch, uint32_t line)
{
    if (subch < 0 || subch >= ERR_SUBCH)
        return 1;
    int rank = (int)(line >> 30);
    if (failed[subch][rank] < 0)
        return 1;
    switch (spare_state[subch][rank]) {
    case SPARE_WAITING:
        return (line & (RANK_LINES - 1)) <= spare_limit ? 3 : 1;
    case SPARE_FINISHED:
        return (line & (RANK_LINES - 1)) <= spare_done_limit[subch][rank] ? 2 : 1;
    default:
        return 1;
    }
}

void hf_err_set_threshold(int value)
{
    threshold = (uint32_t)value & COUNT_MAX;
}

int hf_err_threshold(void)
{
    return (int)threshold;
}

int hf_err_erased_device(int subch, uint32_t line)
{
    if (subch < 0 || subch >= ERR_SUBCH)
        return -1;
    return failed[subch][line >> 30];
}

static int dev_index(int subch, int rank, int device)
{
    return 40 * subch + 10 * rank + device;
}

static uint16_t saturate(uint32_t value)
{
    return value > COUNT_MAX ? COUNT_MAX : (uint16_t)value;
}

static int add_event(int kind, int subch, int rank, int dev, int hosts, uint32_t info)
{
    if (num_events >= ERR_MAX_EVENTS) {
        fprintf(stderr, "hf_model_err: event list full\n");
        return -1;
    }
    struct event *e = &events[num_events++];
    e->kind = kind;
    e->subch = subch;
    e->rank = rank;
    e->dev = dev;
    e->hosts = hosts;
    e->info = info;
    e->state = HF_EV_REQUIRED;
    return num_events - 1;
}

/* Enter a line in the poison list, skipping a repeat of the last entry */
static void add_poison(int subch, uint32_t line)
{
    if (poison_count >= ERR_POISON_ENTRIES)
        return;
    if (poison_count > 0 && poison_subch[poison_count - 1] == subch &&
        poison_line[poison_count - 1] == line)
        return;
    poison_subch[poison_count] = subch;
    poison_line[poison_count] = line;
    poison_count++;
    if (poison_count == ERR_POISON_ENTRIES)
        add_event(EV_POISON_FULL, 0, 0, NO_DEVICE, 0, ERR_POISON_ENTRIES);
}

/* Raise one bucket and apply the marking rule */
static void raise_bucket(int subch, int rank, int device, int symbols)
{
    int d = dev_index(subch, rank, device);
    uint32_t before = bucket[d];
    bucket[d] = saturate(before + (uint32_t)symbols);
    if (bucket[d] <= threshold)
        return;
    if (failed[subch][rank] < 0) {
        failed[subch][rank] = device;
        add_event(EV_DEV_FAILED, subch, rank, device, 0, bucket[d]);
        if (sparing_present && spare_en)
            spare_state[subch][rank] = SPARE_WAITING;
    } else if (failed[subch][rank] != device && before <= threshold) {
        add_event(EV_DEV_REFUSED, subch, rank, device, 0, bucket[d]);
    }
}

static int host_bit(int host)
{
    return host < 0 ? 0 : 1 << host;
}

/* A line corrected on the failed group only counts its symbols but raises no event and no
   bucket, because those errors are expected once the device is marked */
static void record_corrected(int host, int subch, uint32_t line, const int count[HF_RS_DEVICES],
                             int failed_only)
{
    int rank = (int)(line >> 30);
    int most = NO_DEVICE;

    for (int dev = 0; dev < HF_RS_DEVICES; dev++) {
        if (!count[dev])
            continue;
        int d = dev_index(subch, rank, dev);
        dev_corr[d] = saturate(dev_corr[d] + (uint32_t)count[dev]);
        if (most == NO_DEVICE || count[dev] > count[most])
            most = dev;
    }
    corr_lines[subch]++;
    if (failed_only)
        return;
    add_event(EV_CORRECTED, subch, rank, most, host_bit(host), line);
    for (int dev = 0; dev < HF_RS_DEVICES; dev++)
        if (count[dev])
            raise_bucket(subch, rank, dev, count[dev]);
}

static void record_uncorr(int host, int subch, uint32_t line)
{
    int rank = (int)(line >> 30);
    for (int dev = 0; dev < HF_RS_DEVICES; dev++) {
        int d = dev_index(subch, rank, dev);
        dev_uncorr[d] = saturate(dev_uncorr[d] + 1u);
    }
    uncorr_lines[subch]++;
    add_event(EV_UNCORR, subch, rank, NO_DEVICE, host_bit(host), line);
    add_poison(subch, line);
}

/* Apply one correction record. Host -1 is a scrub or sparing read. A host read that finds an
   error leaves a demand record for the scrubber. */
void hf_err_record(int host, int subch, uint32_t line, int how, const int count[HF_RS_DEVICES],
                   int failed_only, int source)
{
    /* A demand scrub re-reads what its host read reported, so it only enters a line it could
       not read in the poison list */
    if (source == HF_SRC_DEMAND) {
        if (how == HF_READ_UNCORR || how == HF_READ_AXI_ERR)
            add_poison(subch, line);
        return;
    }

    /* Log and poison an AXI read error, which the line counters leave out */
    if (how == HF_READ_AXI_ERR) {
        add_event(EV_RD_ERR, subch, (int)(line >> 30), NO_DEVICE, host_bit(host), line);
        add_poison(subch, line);
    } else if (how == HF_READ_UNCORR) {
        record_uncorr(host, subch, line);
    } else if (how == HF_READ_CORRECTED) {
        record_corrected(host, subch, line, count, failed_only);
    }

    /* Queue a demand scrub unless the line is clean, marked or wrong on the failed group only */
    if (source != HF_SRC_HOST || !scrub_present || how == HF_READ_CLEAN || how == HF_READ_POISON ||
        (how == HF_READ_CORRECTED && failed_only))
        return;
    hf_model_demand_due(subch, line);
}

/* Record what a host read or the read of a read-modify-write reports */
void hf_err_access(int host, int subch, uint32_t line, int source)
{
    int count[HF_RS_DEVICES];
    int failed_only = 0;

    int how = hf_model_read_record(subch, line, count, &failed_only);
    if (how >= 0)
        hf_err_record(host, subch, line, how, count, failed_only, source);
}

/* Sparing events, and the state a finished run leaves */
void hf_err_spare_error(int subch, int rank, uint32_t line)
{
    add_event(EV_SPARE_ERR, subch, rank, failed[subch][rank] & 0xf, 0, line);
}

void hf_err_spare_finish(int subch, int rank)
{
    spare_state[subch][rank] = SPARE_FINISHED;
    spare_done_limit[subch][rank] = spare_limit;
    spare_mark[subch][rank] = spare_limit == RANK_LINES - 1 ? RANK_LINES - 1 : spare_limit + 1;
    add_event(EV_SPARE_DONE, subch, rank, failed[subch][rank] & 0xf, 0, spare_mark[subch][rank]);
}

/* A stopped rank takes its watermark from the write-backs the request model saw */
int hf_err_spare_mark(int subch, int rank)
{
    int s = subch & (ERR_SUBCH - 1);
    int r = rank & (ERR_RANKS - 1);
    int mark;
    if (spare_state[s][r] == SPARE_STOPPED) {
        (void)hf_model_spare_window(s, r, SPARE_WINDOW, &mark);
        return mark;
    }
    return (int)spare_mark[s][r];
}

/* The testbench saw the pass stop at its retry limit, or committed a restart */
void hf_err_spare_stop(int subch, int rank)
{
    if (spare_state[subch & (ERR_SUBCH - 1)][rank & (ERR_RANKS - 1)] == SPARE_WAITING)
        spare_state[subch & (ERR_SUBCH - 1)][rank & (ERR_RANKS - 1)] = SPARE_STOPPED;
}

void hf_err_spare_restart(int subch, int rank)
{
    if (spare_state[subch & (ERR_SUBCH - 1)][rank & (ERR_RANKS - 1)] == SPARE_STOPPED)
        spare_state[subch & (ERR_SUBCH - 1)][rank & (ERR_RANKS - 1)] = SPARE_WAITING;
}

int hf_err_spare_state(int subch, int rank)
{
    return spare_state[subch & (ERR_SUBCH - 1)][rank & (ERR_RANKS - 1)];
}

int hf_err_spare_done_limit(int subch, int rank)
{
    return (int)spare_done_limit[subch & (ERR_SUBCH - 1)][rank & (ERR_RANKS - 1)];
}

int hf_err_spare_limit(void)
{
    return (int)spare_limit;
}

void hf_err_set_spare_retry(int retries)
{
    spare_retry = retries & 0xff;
}

int hf_err_spare_retry(void)
{
    return spare_retry;
}

void hf_err_write_error(int host, int subch)
{
    add_event(EV_WR_ERR, subch, 0, 0, 1 << host, 0);
}

int hf_err_firewall(int host, int subch, uint32_t line, int write)
{
    return add_event(EV_FIREWALL, subch, (int)(line >> 30), write ? 1 : 0, 1 << host, line);
}

/* A violation that timed out is logged only if the firewall checked it first */
void hf_err_firewall_timeout(int index, int reached)
{
    if (index < 0 || index >= num_events || events[index].kind != EV_FIREWALL)
        return;
    if (reached == HF_FW_CHECKED)
        events[index].state = HF_EV_REQUIRED;
    else if (reached == HF_FW_IN_INGRESS)
        events[index].state = HF_EV_WITHDRAWN;
    else
        events[index].state = HF_EV_OPTIONAL;
}

/* Register words as the register block returns them */
int hf_err_dev_corr(int dev)
{
    return dev >= 0 && dev < ERR_DEVICES ? dev_corr[dev] : 0;
}

int hf_err_dev_uncorr(int dev)
{
    return dev >= 0 && dev < ERR_DEVICES ? (int)((uint32_t)bucket[dev] << 16 | dev_uncorr[dev]) : 0;
}

int hf_err_rank_state(int subch, int rank)
{
    int s = subch & (ERR_SUBCH - 1);
    int r = rank & (ERR_RANKS - 1);
    int dev = failed[s][r];
    int spared = spare_state[s][r] == SPARE_FINISHED && spare_done_limit[s][r] == RANK_LINES - 1;
    int stopped = spare_state[s][r] == SPARE_STOPPED;
    int mark;
    int window = 0;
    if (dev < 0)
        return 0;

    /* Window bits are stable only while the rank is not running */
    if (sparing_present && (stopped || spare_state[s][r] == SPARE_FINISHED))
        window = hf_model_spare_window(s, r, SPARE_WINDOW, &mark);
    return (window << 16) | (stopped << 10) | (spared << 8) | (dev << 4) | 1;
}

/* A rank counts as sparing from its marking until the testbench has seen the run end, so
   the running bit of RANK_STATE may read either value in that time */
int hf_err_rank_sparing(int subch, int rank)
{
    return spare_state[subch & (ERR_SUBCH - 1)][rank & (ERR_RANKS - 1)] == SPARE_WAITING;
}

int hf_err_lines(int subch, int uncorr)
{
    if (subch < 0 || subch >= ERR_SUBCH)
        return 0;
    return (int)(uncorr ? uncorr_lines[subch] : corr_lines[subch]);
}

int hf_err_poison_count(void)
{
    return poison_count;
}

int hf_err_poison_line(int i)
{
    return i >= 0 && i < poison_count ? (int)poison_line[i] : 0;
}

int hf_err_poison_info(int i)
{
    return i >= 0 && i < poison_count ? (int)(0x80000000u | (uint32_t)poison_subch[i]) : 0;
}

int hf_err_event_count(void)
{
    return num_events;
}

int hf_err_event_state(int i)
{
    return i >= 0 && i < num_events ? events[i].state : HF_EV_WITHDRAWN;
}

/* Event i as EVQ_HEAD1 shows it, with its info word in head0 */
int hf_err_event(int i, int *head0)
{
    if (i < 0 || i >= num_events) {
        *head0 = 0;
        return 0;
    }
    const struct event *e = &events[i];
    *head0 = (int)e->info;
    return (int)(0x80000000u | (uint32_t)(e->hosts & 0xff) << 16 | (uint32_t)(e->dev & 0xf) << 12 |
                 (uint32_t)(e->rank & 3) << 8 | (uint32_t)(e->subch & 7) << 4 |
                 (uint32_t)(e->kind & 0xf));
}
