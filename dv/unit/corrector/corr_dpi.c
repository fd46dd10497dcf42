/* Corrector testbench stimulus and reference */

#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "hf_rs.h"
#include "svdpi.h"

/* Verilator compiles this file as C++, so keep the DPI names unmangled */
#ifdef __cplusplus
extern "C" {
#endif

#define RING 8192
#define MAX_VECTORS 4096
#define MAX_REPORTS 20
#define MAX_REDRAWS 64
#define LINE_CHARS 1024

/* Stimulus classes, shared with the testbench */
enum category {
    CAT_VECTOR,
    CAT_SINGLE,
    CAT_DEVICE,
    CAT_SCATTER,
    CAT_DEGRADED,
    CAT_SPARED,
    CAT_TWO_NORMAL,
    CAT_TWO_ERASURE,
    CAT_MIXED,
    CAT_COUNT
};

static const char *category_name[CAT_COUNT] = {
    "vectors", "single", "device", "scatter", "degraded",
    "spared", "two-normal", "two-erasure", "mixed"};

/* Counters kept per class */
enum stat {
    ST_LINES,
    ST_REDRAWS,
    ST_MODEL_CORRECT,
    ST_MODEL_UNCORR,
    ST_MODEL_MISCORRECT,
    ST_RTL_CORRECT,
    ST_RTL_UNCORR,
    ST_RTL_MISCORRECT,
    ST_MISMATCH,
    ST_MODEL_WRONG,
    ST_COUNT
};

/* Expectation of one line in flight */
struct trial {
    int used;
    int category;
    int within;
    uint8_t sent[HF_RS_DATA_BYTES];
    uint8_t data[HF_RS_DATA_BYTES];
    uint8_t check[HF_RS_CHECK_BYTES];
    int mode;
    int dev;
    int uncorr;
    uint8_t out[HF_RS_DATA_BYTES];
    int count[HF_RS_DEVICES];
    int failed_only;
};

/* Line read from the corrector vector file */
struct vector {
    uint8_t data[HF_RS_DATA_BYTES];
    uint8_t check[HF_RS_CHECK_BYTES];
    int mode;
    int dev;
    int fail;
    uint8_t out[HF_RS_DATA_BYTES];
    int count[HF_RS_DEVICES];
    int failed_only;
};

static struct trial ring[RING];
static struct vector *vectors;
static int num_vectors;
static long long stats[CAT_COUNT][ST_COUNT];
static uint64_t rng_state;
static int reports;

static uint64_t next_random(void)
{
    uint64_t z = (rng_state += 0x9e3779b97f4a7c15ull);
    z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ull;
    z = (z ^ (z >> 27)) * 0x94d049bb133111ebull;
    return z ^ (z >> 31);
}

static int below(int bound)
{
    return (int)(next_random() % (uint64_t)bound);
}

static uint8_t nonzero_byte(void)
{
    return (uint8_t)(1 + below(255));
}

void corr_init(int seed)
{
    rng_state = 0x6a09e667f3bcc909ull ^ (uint64_t)(unsigned)seed * 0x100000001b3ull;
    memset(ring, 0, sizeof ring);
    memset(stats, 0, sizeof stats);
    reports = 0;
}

/* XOR nonzero values into count distinct positions chosen from a list */
static void flip_some(uint8_t *word, const int *positions, int available, int count)
{
    int pool[HF_RS_CODE_BYTES];
    memcpy(pool, positions, sizeof(int) * (size_t)available);
    for (int k = 0; k < count && available > 0; k++) {
        int pick = below(available);
        word[pool[pick]] ^= nonzero_byte();
        pool[pick] = pool[--available];
    }
}

/* Positions of the devices whose bit is set in a mask */
static int positions_of(unsigned device_mask, int *positions)
{
    int count = 0;
    for (int i = 0; i < HF_RS_CODE_BYTES; i++)
        if ((device_mask >> (i / HF_RS_DEVICE_BYTES)) & 1)
            positions[count++] = i;
    return count;
}

static void garble(uint8_t *word, int device)
{
    for (int i = 0; i < HF_RS_DEVICE_BYTES; i++)
        word[HF_RS_DEVICE_BYTES * device + i] = (uint8_t)next_random();
}

#define ALL_DEVICES ((1u << HF_RS_DEVICES) - 1)

/*
 * Store a codeword on the ten physical devices of its layout, corrupt the devices and read it
 * back the way the fast check hands it on. Returns 0 when the fast check would pass the line
 * as clean or poisoned, so the caller draws again.
 */
static int build(struct trial *t, int category, int arg)
{
    uint8_t cw[HF_RS_CODE_BYTES];
    uint8_t phys[HF_RS_CODE_BYTES];
    uint8_t rem[HF_RS_CHECK_BYTES];
    int positions[HF_RS_CODE_BYTES];
    int count;
    int f = -1;

    for (int i = 0; i < HF_RS_DATA_BYTES; i++)
        cw[i] = (uint8_t)next_random();
    hf_rs_encode(cw, cw + HF_RS_DATA_BYTES);
    memcpy(t->sent, cw, HF_RS_DATA_BYTES);
    t->mode = HF_RS_LAYOUT_NORMAL;
    t->dev = 0;
    t->within = 1;

    /* Choose the layout */
    switch (category) {
    case CAT_DEGRADED:
    case CAT_TWO_ERASURE:
        t->mode = HF_RS_LAYOUT_DEGRADED;
        f = category == CAT_DEGRADED ? arg / 5 : arg;
        break;
    case CAT_SPARED:
        t->mode = HF_RS_LAYOUT_SPARED;
        f = arg / 4;
        break;
    case CAT_MIXED:
        t->mode = below(3);
        f = t->mode == HF_RS_LAYOUT_NORMAL ? -1 : below(HF_RS_DEVICES);
        break;
    default:
        break;
    }
    if (f >= 0)
        t->dev = f;

    /* Place the groups on the devices */
    memcpy(phys, cw, sizeof phys);
    if (t->mode == HF_RS_LAYOUT_SPARED) {
        memcpy(phys + HF_RS_DEVICE_BYTES * (HF_RS_DEVICES - 1), cw + HF_RS_DEVICE_BYTES * f,
               HF_RS_DEVICE_BYTES);
        if (f != HF_RS_DEVICES - 1)
            garble(phys, f);
    }

    /* Corrupt the devices */
    switch (category) {
    case CAT_SINGLE:
        phys[arg / 255] ^= (uint8_t)(arg % 255 + 1);
        break;
    case CAT_DEVICE:
        if (below(8) == 0) {
            garble(phys, arg);
        } else {
            count = positions_of(1u << arg, positions);
            flip_some(phys, positions, count, 1 + below(HF_RS_DEVICE_BYTES));
        }
        break;
    case CAT_SCATTER:
        count = positions_of(ALL_DEVICES, positions);
        flip_some(phys, positions, count, 1 + below(8));
        break;
    case CAT_DEGRADED:
        /* The failed device mostly returns garbage and sometimes the right bytes */
        if (arg % 5 == 0 || below(8) != 0)
            garble(phys, f);
        count = positions_of(ALL_DEVICES & ~(1u << f), positions);
        flip_some(phys, positions, count, arg % 5);
        break;
    case CAT_SPARED:
        count = positions_of(ALL_DEVICES & ~(1u << f), positions);
        flip_some(phys, positions, count, arg % 4 + 1);
        if (f == HF_RS_DEVICES - 1)
            garble(phys, f);
        break;
    case CAT_TWO_NORMAL:
    case CAT_TWO_ERASURE: {
        int first = category == CAT_TWO_ERASURE ? f : below(HF_RS_DEVICES);
        int second = (first + 1 + below(HF_RS_DEVICES - 1)) % HF_RS_DEVICES;
        garble(phys, first);
        garble(phys, second);
        t->within = 0;
        break;
    }
    case CAT_MIXED: {
        int weight = below(17);
        unsigned skip = f >= 0 ? 1u << f : 0;
        if (t->mode == HF_RS_LAYOUT_DEGRADED || (t->mode == HF_RS_LAYOUT_SPARED && f == 9))
            garble(phys, f);
        if (below(4) == 0)
            garble(phys, below(HF_RS_DEVICES));
        count = positions_of(ALL_DEVICES & ~skip, positions);
        flip_some(phys, positions, count, weight);
        t->within = 0;
        break;
    }
    default:
        break;
    }

    /* Read back as the fast check delivers it */
    memcpy(t->data, phys, HF_RS_DATA_BYTES);
    memcpy(t->check, phys + HF_RS_DATA_BYTES, HF_RS_CHECK_BYTES);
    if (t->mode == HF_RS_LAYOUT_SPARED && f != HF_RS_DEVICES - 1) {
        const uint8_t *stored = phys + HF_RS_DEVICE_BYTES * (HF_RS_DEVICES - 1);
        if (f < HF_RS_DEVICES - 2)
            memcpy(t->data + HF_RS_DEVICE_BYTES * f, stored, HF_RS_DEVICE_BYTES);
        else
            memcpy(t->check, stored, HF_RS_DEVICE_BYTES);
    }
    hf_rs_encode(t->data, rem);
    for (int j = 0; j < HF_RS_CHECK_BYTES; j++)
        rem[j] ^= t->check[j];

    /* Lines the fast check passes on its own */
    int checked = t->mode == HF_RS_LAYOUT_SPARED ? HF_RS_DEVICE_BYTES : HF_RS_CHECK_BYTES;
    int zero = 1;
    int poison = 1;
    for (int j = 0; j < checked; j++) {
        zero &= rem[j] == 0;
        poison &= rem[j] == HF_RS_POISON_BYTE;
    }
    return !zero && !poison;
}

static void to_bits(svBitVecVal *bits, const uint8_t *bytes, int count)
{
    memset(bits, 0, (size_t)((count + 3) / 4) * 4);
    memcpy(bits, bytes, (size_t)count);
}

static void from_bits(uint8_t *bytes, const svBitVecVal *bits, int count)
{
    memcpy(bytes, bits, (size_t)count);
}

int corr_load_vectors(const char *path)
{
    FILE *file = fopen(path, "r");
    char line[LINE_CHARS];
    free(vectors);
    vectors = (struct vector *)calloc(MAX_VECTORS, sizeof *vectors);
    num_vectors = 0;
    if (!file || !vectors)
        return -1;

    /* Parse <layout> <dev> <data> <check> <out or FAIL> <counts or -> <failed_only> */
    while (fgets(line, sizeof line, file) && num_vectors < MAX_VECTORS) {
        char layout[16], data[160], check[40], out[160], counts[32];
        int dev, failed_only;
        struct vector *v = &vectors[num_vectors];
        if (line[0] == '#' || line[0] == '\n')
            continue;
        if (sscanf(line, "%15s %d %159s %39s %159s %31s %d", layout, &dev, data, check, out, counts,
                   &failed_only) != 7 ||
            strlen(data) != 128 || strlen(check) != 32) {
            fclose(file);
            return -1;
        }
        v->mode = layout[0] == 'N' ? HF_RS_LAYOUT_NORMAL
                  : layout[0] == 'D' ? HF_RS_LAYOUT_DEGRADED
                                     : HF_RS_LAYOUT_SPARED;
        v->dev = dev;
        v->fail = strcmp(out, "FAIL") == 0;
        v->failed_only = failed_only;
        for (int k = 0; k < HF_RS_DATA_BYTES; k++) {
            unsigned value;
            sscanf(data + 2 * k, "%2x", &value);
            v->data[HF_RS_DATA_BYTES - 1 - k] = (uint8_t)value;
            if (!v->fail) {
                sscanf(out + 2 * k, "%2x", &value);
                v->out[HF_RS_DATA_BYTES - 1 - k] = (uint8_t)value;
            }
        }
        for (int k = 0; k < HF_RS_CHECK_BYTES; k++) {
            unsigned value;
            sscanf(check + 2 * k, "%2x", &value);
            v->check[HF_RS_CHECK_BYTES - 1 - k] = (uint8_t)value;
        }
        if (v->fail)
            memcpy(v->out, v->data, HF_RS_DATA_BYTES);
        for (int d = 0; d < HF_RS_DEVICES; d++)
            v->count[d] = v->fail ? 0 : counts[d] - '0';
        num_vectors++;
    }
    fclose(file);
    return num_vectors;
}

/* Build one line of a class and keep its expectation under the id */
int corr_make(int id, int category, int arg, svBitVecVal *data, svBitVecVal *check,
              svBitVecVal *rem, int *mode, int *dev)
{
    struct trial *t = &ring[id & (RING - 1)];
    uint8_t remainder[HF_RS_CHECK_BYTES];
    int redraws = 0;

    memset(t, 0, sizeof *t);
    t->category = category;
    if (category == CAT_VECTOR) {
        const struct vector *v = &vectors[arg % (num_vectors ? num_vectors : 1)];
        if (!num_vectors)
            return -1;
        memcpy(t->data, v->data, sizeof t->data);
        memcpy(t->check, v->check, sizeof t->check);
        memcpy(t->sent, v->out, sizeof t->sent);
        t->mode = v->mode;
        t->dev = v->dev;
        t->within = !v->fail;
    } else {
        while (!build(t, category, arg)) {
            if (++redraws > MAX_REDRAWS)
                return -1;
        }
    }
    stats[category][ST_REDRAWS] += redraws;

    /* Predict the outcome with the reference codec */
    t->uncorr = hf_rs_correct_line(t->data, t->check, t->mode, t->dev, t->out, t->count,
                                   &t->failed_only) != 0;
    if (category == CAT_VECTOR) {
        const struct vector *v = &vectors[arg % num_vectors];
        int agree = t->uncorr == v->fail && memcmp(t->out, v->out, sizeof t->out) == 0 &&
                    t->failed_only == v->failed_only &&
                    memcmp(t->count, v->count, sizeof t->count) == 0;
        if (!agree) {
            stats[category][ST_MODEL_WRONG]++;
            if (reports++ < MAX_REPORTS)
                printf("corr: C codec disagrees with vector %d\n", arg);
        }
    } else if (t->within && (t->uncorr || memcmp(t->out, t->sent, sizeof t->out) != 0)) {
        stats[category][ST_MODEL_WRONG]++;
        if (reports++ < MAX_REPORTS)
            printf("corr: C codec failed a %s line within capability (arg %d)\n",
                   category_name[category], arg);
    }
    if (t->uncorr)
        stats[category][ST_MODEL_UNCORR]++;
    else if (memcmp(t->out, t->sent, sizeof t->out) == 0)
        stats[category][ST_MODEL_CORRECT]++;
    else
        stats[category][ST_MODEL_MISCORRECT]++;
    stats[category][ST_LINES]++;
    t->used = 1;

    hf_rs_encode(t->data, remainder);
    for (int j = 0; j < HF_RS_CHECK_BYTES; j++)
        remainder[j] ^= t->check[j];
    to_bits(data, t->data, HF_RS_DATA_BYTES);
    to_bits(check, t->check, HF_RS_CHECK_BYTES);
    to_bits(rem, remainder, HF_RS_CHECK_BYTES);
    *mode = t->mode;
    *dev = t->dev;
    return 0;
}

static void print_bytes(const char *label, const uint8_t *bytes, int count)
{
    printf("  %s ", label);
    for (int i = count - 1; i >= 0; i--)
        printf("%02x", bytes[i]);
    printf("\n");
}

/* Compare one output with the expectation; 0 when it matches */
int corr_check(int id, const svBitVecVal *data, int uncorr, const svBitVecVal *counts,
               int failed_only)
{
    struct trial *t = &ring[id & (RING - 1)];
    uint8_t out[HF_RS_DATA_BYTES];
    uint64_t packed = 0;
    int count[HF_RS_DEVICES];

    if (!t->used)
        return 2;
    from_bits(out, data, HF_RS_DATA_BYTES);
    memcpy(&packed, counts, 5);
    for (int d = 0; d < HF_RS_DEVICES; d++)
        count[d] = (int)((packed >> (4 * d)) & 0xf);

    /* Classify what the design did against the data sent */
    long long *s = stats[t->category];
    if (uncorr)
        s[ST_RTL_UNCORR]++;
    else if (memcmp(out, t->sent, sizeof out) == 0)
        s[ST_RTL_CORRECT]++;
    else
        s[ST_RTL_MISCORRECT]++;

    int match = uncorr == t->uncorr && memcmp(out, t->out, sizeof out) == 0 &&
                memcmp(count, t->count, sizeof count) == 0 && failed_only == t->failed_only;
    t->used = 0;
    if (match)
        return 0;
    s[ST_MISMATCH]++;
    if (reports++ < MAX_REPORTS) {
        printf("corr: %s line %d layout %d dev %d: uncorr %d (expected %d), failed_only %d "
               "(expected %d)\n",
               category_name[t->category], id, t->mode, t->dev, uncorr, t->uncorr, failed_only,
               t->failed_only);
        printf("  counts  ");
        for (int d = HF_RS_DEVICES - 1; d >= 0; d--)
            printf("%d", count[d]);
        printf(" expected ");
        for (int d = HF_RS_DEVICES - 1; d >= 0; d--)
            printf("%d", t->count[d]);
        printf(" (device 9 first)\n");
        print_bytes("in data ", t->data, HF_RS_DATA_BYTES);
        print_bytes("in check", t->check, HF_RS_CHECK_BYTES);
        print_bytes("out     ", out, HF_RS_DATA_BYTES);
        print_bytes("expected", t->out, HF_RS_DATA_BYTES);
    }
    return 1;
}

void corr_forget(int id)
{
    ring[id & (RING - 1)].used = 0;
}

long long corr_stat(int category, int which)
{
    if (category < 0 || category >= CAT_COUNT || which < 0 || which >= ST_COUNT)
        return 0;
    return stats[category][which];
}

double corr_theory(int erased_devices)
{
    return hf_rs_miscorrect_rate(erased_devices);
}

/* Poisson probability of the observed count or fewer (lower) or more (upper) */
double corr_tail(double mean, long long observed, int upper)
{
    double below_sum = 0.0;
    double at = 0.0;
    for (long long i = 0; i <= observed; i++) {
        double p = mean > 0.0 ? exp(-mean + (double)i * log(mean) - lgamma((double)i + 1.0))
                              : (i == 0);
        below_sum += p;
        if (i == observed)
            at = p;
    }
    if (below_sum > 1.0)
        below_sum = 1.0;
    return upper ? 1.0 - below_sum + at : below_sum;
}

#ifdef __cplusplus
}
#endif
