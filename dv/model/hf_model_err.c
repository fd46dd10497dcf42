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
#define EV_POISON_FULL 12

struct event {
    int kind;
    int subch;
    int rank;
    int dev;
    int hosts;
    uint32_t info;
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
}

void hf_err_set_threshold(int value)
{
    threshold = (uint32_t)value & COUNT_MAX;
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

static void add_event(int kind, int subch, int rank, int dev, int hosts, uint32_t info)
{
    if (num_events >= ERR_MAX_EVENTS) {
        fprintf(stderr, "hf_model_err: event list full\n");
        return;
    }
    struct event *e = &events[num_events++];
    e->kind = kind;
    e->subch = subch;
    e->rank = rank;
    e->dev = dev;
    e->hosts = hosts;
    e->info = info;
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
    } else if (failed[subch][rank] != device && before <= threshold) {
        add_event(EV_DEV_REFUSED, subch, rank, device, 0, bucket[d]);
    }
}

static void record_corrected(int host, int subch, uint32_t line, const int count[HF_RS_DEVICES])
{
    int rank = (int)(line >> 30);
    int erased = failed[subch][rank];
    int most = NO_DEVICE;
    int failed_only = 1;

    for (int dev = 0; dev < HF_RS_DEVICES; dev++) {
        if (!count[dev])
            continue;
        int d = dev_index(subch, rank, dev);
        dev_corr[d] = saturate(dev_corr[d] + (uint32_t)count[dev]);
        if (most == NO_DEVICE || count[dev] > count[most])
            most = dev;
        if (dev != erased)
            failed_only = 0;
    }
    corr_lines[subch]++;
    add_event(EV_CORRECTED, subch, rank, most, 1 << host, line);
    if (failed_only && erased >= 0)
        return;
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
    add_event(EV_UNCORR, subch, rank, NO_DEVICE, 1 << host, line);
    add_poison(subch, line);
}

/* Record what a host read or a read-modify-write read of the line reports */
void hf_err_access(int host, int subch, uint32_t line)
{
    uint8_t rx[HF_RS_CODE_BYTES];
    uint8_t fixed[HF_RS_CODE_BYTES];
    uint8_t rem[HF_RS_CHECK_BYTES];
    int count[HF_RS_DEVICES];
    int changed;

    int how = hf_model_read_word(subch, line, rx);
    if (how < 0)
        return;
    /* An AXI read error is logged and poisoned, but the line counters leave it out */
    if (how > 0) {
        add_event(EV_RD_ERR, subch, (int)(line >> 30), NO_DEVICE, 1 << host, line);
        add_poison(subch, line);
        return;
    }

    /* Clean and poison-marked lines take the fast path and report nothing */
    hf_rs_remainder(rx, rem);
    int zero = 1;
    for (int i = 0; i < HF_RS_CHECK_BYTES; i++)
        zero &= rem[i] == 0;
    if (zero || hf_rs_is_poison(rem))
        return;

    memcpy(fixed, rx, sizeof fixed);
    if (!hf_model_corrector() ||
        hf_rs_decode(fixed, hf_err_erased_device(subch, line), &changed) != 0) {
        record_uncorr(host, subch, line);
        return;
    }
    for (int dev = 0; dev < HF_RS_DEVICES; dev++) {
        count[dev] = 0;
        for (int b = 0; b < HF_RS_DEVICE_BYTES; b++)
            count[dev] += fixed[HF_RS_DEVICE_BYTES * dev + b] != rx[HF_RS_DEVICE_BYTES * dev + b];
    }
    record_corrected(host, subch, line, count);
}

void hf_err_write_error(int host, int subch)
{
    add_event(EV_WR_ERR, subch, 0, 0, 1 << host, 0);
}

void hf_err_firewall(int host, int subch, uint32_t line, int write)
{
    add_event(EV_FIREWALL, subch, (int)(line >> 30), write ? 1 : 0, 1 << host, line);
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
    int dev = failed[subch & (ERR_SUBCH - 1)][rank & (ERR_RANKS - 1)];
    return dev < 0 ? 0 : (dev << 4) | 1;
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
