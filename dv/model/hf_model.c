/* Top-level reference model */

#include "hf_model.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "hf_model_err.h"
#include "hf_rs.h"

#define MAX_HOSTS 8
#define MAX_SUBCH 8
#define WINDOWS 8
#define EXT_LINE_BITS 22
#define SLOTS_PER_SUBCH 1024
#define DEFAULT_SLOTS 128
#define HOST_ADDR_MASK ((1ULL << 40) - 1)
#define MAX_FAULTS 64
#define MAX_REPORTS 10

#define PERM_R 1
#define PERM_W 2

enum extent_state { EXT_FREE, EXT_OWNED, EXT_SHARED, EXT_RELEASING };

enum line_class {
    CLS_CLEAN,
    CLS_CORRECTED,
    CLS_POISON,
    CLS_UNCORR,
    CLS_AXI_ERR,
    CLS_MISCORRECT,
    CLS_UNKNOWN
};

struct window {
    int valid;
    uint64_t base;
    uint64_t size;
    int ways_log2;
    int gran_4k;
    int first_subch;
    uint32_t local_base;
};

struct extent {
    uint8_t state;
    uint8_t owner;
    uint8_t share_mask;
};

/* Line as the owning host sees it */
struct line_rec {
    uint8_t data[HF_RS_DATA_BYTES];
    uint8_t poison;
    uint8_t unknown;
    uint8_t maybe_poison;
};

/* Line as stored behind a subchannel port */
struct mem_rec {
    uint8_t data[HF_RS_DATA_BYTES];
    uint8_t user[HF_RS_CHECK_BYTES];
};

struct err_rec {
    uint8_t rresp;
    uint8_t bresp;
};

struct fault {
    int subch;
    int rank;
    int device;
    int mode;
    uint8_t pattern[HF_RS_DEVICE_BYTES];
};

/* Open-addressing map from {subchannel, line} to a fixed-size record */
struct table {
    uint64_t *keys;
    uint8_t *vals;
    size_t cap;
    size_t count;
    size_t size;
};

static int num_hosts = MAX_HOSTS;
static int num_subch = MAX_SUBCH;
static int corrector = HF_MODEL_CORRECTOR_DEFAULT;
static struct window windows[MAX_HOSTS][WINDOWS];
static struct extent extents[MAX_SUBCH * SLOTS_PER_SUBCH];
static struct table lines = {0, 0, 0, 0, sizeof(struct line_rec)};
static struct table memory = {0, 0, 0, 0, sizeof(struct mem_rec)};
static struct table errors = {0, 0, 0, 0, sizeof(struct err_rec)};
static struct fault faults[MAX_FAULTS];
static int num_faults;
static int stats[HF_STAT_COUNT];

static uint64_t mix(uint64_t x)
{
    x += 0x9e3779b97f4a7c15ULL;
    x = (x ^ (x >> 30)) * 0xbf58476d1ce4e5b9ULL;
    x = (x ^ (x >> 27)) * 0x94d049bb133111ebULL;
    return x ^ (x >> 31);
}

static uint64_t line_key(int subch, uint32_t line)
{
    return ((uint64_t)subch << 32) | line;
}

static void table_clear(struct table *t)
{
    free(t->keys);
    free(t->vals);
    t->keys = NULL;
    t->vals = NULL;
    t->cap = 0;
    t->count = 0;
}

static void *table_find(const struct table *t, uint64_t key)
{
    if (t->cap == 0)
        return NULL;
    size_t i = mix(key) & (t->cap - 1);
    while (t->keys[i]) {
        if (t->keys[i] == key + 1)
            return t->vals + i * t->size;
        i = (i + 1) & (t->cap - 1);
    }
    return NULL;
}

static void *table_slot(struct table *t, uint64_t key, int *created)
{
    /* Grow at half load */
    if ((t->count + 1) * 2 > t->cap) {
        struct table bigger = {0, 0, t->cap ? t->cap * 2 : 1024, 0, t->size};
        bigger.keys = (uint64_t *)calloc(bigger.cap, sizeof(uint64_t));
        bigger.vals = (uint8_t *)calloc(bigger.cap, bigger.size);
        if (!bigger.keys || !bigger.vals) {
            fprintf(stderr, "hf_model: out of memory\n");
            exit(2);
        }
        for (size_t i = 0; i < t->cap; i++) {
            if (!t->keys[i])
                continue;
            size_t j = mix(t->keys[i] - 1) & (bigger.cap - 1);
            while (bigger.keys[j])
                j = (j + 1) & (bigger.cap - 1);
            bigger.keys[j] = t->keys[i];
            memcpy(bigger.vals + j * bigger.size, t->vals + i * t->size, t->size);
        }
        bigger.count = t->count;
        table_clear(t);
        *t = bigger;
    }

    size_t i = mix(key) & (t->cap - 1);
    while (t->keys[i]) {
        if (t->keys[i] == key + 1) {
            *created = 0;
            return t->vals + i * t->size;
        }
        i = (i + 1) & (t->cap - 1);
    }
    t->keys[i] = key + 1;
    t->count++;
    memset(t->vals + i * t->size, 0, t->size);
    *created = 1;
    return t->vals + i * t->size;
}

/* Contents of a line that was never written */
static void preload(int subch, uint32_t line, uint8_t data[HF_RS_DATA_BYTES])
{
    for (int word = 0; word < HF_RS_DATA_BYTES / 8; word++) {
        uint64_t value = mix(((uint64_t)subch << 40) ^ ((uint64_t)line << 4) ^ (uint64_t)word);
        memcpy(data + 8 * word, &value, 8);
    }
}

static struct line_rec *line_get(int subch, uint32_t line)
{
    int created;
    struct line_rec *rec = (struct line_rec *)table_slot(&lines, line_key(subch, line), &created);
    if (created)
        preload(subch, line, rec->data);
    return rec;
}

static const struct err_rec *err_find(int subch, uint32_t line)
{
    return (const struct err_rec *)table_find(&errors, line_key(subch, line));
}

void hf_model_init(int hosts, int subch, int corrector_present)
{
    num_hosts = hosts > MAX_HOSTS ? MAX_HOSTS : hosts;
    num_subch = subch > MAX_SUBCH ? MAX_SUBCH : subch;
    corrector = corrector_present < 0 ? HF_MODEL_CORRECTOR_DEFAULT : corrector_present;
    table_clear(&lines);
    table_clear(&memory);
    table_clear(&errors);
    num_faults = 0;
    memset(stats, 0, sizeof stats);
    hf_err_reset();

    /* Default windows */
    int ways_log2 = num_subch >= 8 ? 3 : num_subch >= 4 ? 2 : num_subch >= 2 ? 1 : 0;
    memset(windows, 0, sizeof windows);
    for (int h = 0; h < num_hosts; h++) {
        struct window *w = &windows[h][0];
        w->valid = 1;
        w->base = 0;
        w->size = (uint64_t)DEFAULT_SLOTS * (uint64_t)num_subch;
        w->ways_log2 = ways_log2;
        w->gran_4k = 1;
        w->first_subch = 0;
        w->local_base = (uint32_t)(h * DEFAULT_SLOTS);
    }

    /* Static partition */
    memset(extents, 0, sizeof extents);
    for (int s = 0; s < num_subch; s++) {
        for (int slot = 0; slot < SLOTS_PER_SUBCH; slot++) {
            int group = slot / DEFAULT_SLOTS;
            if (group < num_hosts) {
                extents[s * SLOTS_PER_SUBCH + slot].state = EXT_OWNED;
                extents[s * SLOTS_PER_SUBCH + slot].owner = (uint8_t)group;
            }
        }
    }
}

int hf_model_corrector(void)
{
    return corrector;
}

static int decode(int host, uint64_t addr, int *subch, uint32_t *line)
{
    uint64_t unit = addr >> EXT_LINE_BITS;
    for (int w = 0; w < WINDOWS; w++) {
        const struct window *win = &windows[host][w];
        if (!win->valid || unit < win->base || unit >= win->base + win->size)
            continue;
        uint64_t offset = addr - (win->base << EXT_LINE_BITS);
        int gran = win->gran_4k ? 6 : 2;
        int ways = win->ways_log2;
        uint64_t way = (offset >> gran) & ((1ULL << ways) - 1);
        uint64_t sub_line = ((offset >> (gran + ways)) << gran) + (offset & ((1ULL << gran) - 1)) +
                            ((uint64_t)win->local_base << EXT_LINE_BITS);
        *subch = win->first_subch + (int)way;
        *line = (uint32_t)sub_line;
        return *subch < num_subch ? HF_MODEL_ST_OK : HF_MODEL_ST_DECODE_ERR;
    }
    return HF_MODEL_ST_DECODE_ERR;
}

static int permission(int host, int subch, uint32_t line)
{
    const struct extent *e = &extents[subch * SLOTS_PER_SUBCH + (line >> EXT_LINE_BITS)];
    if (e->state == EXT_OWNED && e->owner == host)
        return PERM_R | PERM_W;
    if (e->state == EXT_SHARED && ((e->share_mask >> host) & 1))
        return PERM_R;
    return 0;
}

/* Word the memory holds, before device faults */
static void stored_word(int subch, uint32_t line, uint8_t cw[HF_RS_CODE_BYTES])
{
    const struct mem_rec *m = (const struct mem_rec *)table_find(&memory, line_key(subch, line));
    if (m) {
        hf_rs_from_bus(m->data, m->user, cw);
        return;
    }
    preload(subch, line, cw);
    hf_rs_encode(cw, cw + HF_RS_DATA_BYTES);
}

static void apply_faults(int subch, uint32_t line, uint8_t cw[HF_RS_CODE_BYTES])
{
    int rank = (int)(line >> 30);
    for (int i = 0; i < num_faults; i++) {
        const struct fault *f = &faults[i];
        if (f->subch != subch || f->rank != rank)
            continue;
        uint8_t *bytes = cw + HF_RS_DEVICE_BYTES * f->device;
        for (int b = 0; b < HF_RS_DEVICE_BYTES; b++)
            bytes[b] = f->mode == HF_FAULT_STUCK ? f->pattern[b] : (uint8_t)(bytes[b] ^ f->pattern[b]);
    }
}

/* Word the model expects in memory; -1 when the line is unknown */
static int expected_word(int subch, uint32_t line, uint8_t cw[HF_RS_CODE_BYTES])
{
    const struct line_rec *rec = (const struct line_rec *)table_find(&lines, line_key(subch, line));
    if (rec && rec->unknown)
        return -1;
    if (rec)
        memcpy(cw, rec->data, HF_RS_DATA_BYTES);
    else
        preload(subch, line, cw);
    hf_rs_encode(cw, cw + HF_RS_DATA_BYTES);
    if (rec && rec->poison)
        hf_rs_poison(cw);
    return 0;
}

static int is_zero(const uint8_t *bytes, int count)
{
    for (int i = 0; i < count; i++)
        if (bytes[i])
            return 0;
    return 1;
}

/* Outcome of reading a line through the faults and the check path */
static int classify(int subch, uint32_t line, uint8_t out[HF_RS_DATA_BYTES])
{
    uint8_t cw[HF_RS_CODE_BYTES];
    uint8_t rx[HF_RS_CODE_BYTES];
    uint8_t rem[HF_RS_CHECK_BYTES];
    int changed;

    if (expected_word(subch, line, cw) < 0)
        return CLS_UNKNOWN;
    const struct err_rec *err = err_find(subch, line);
    if (err && err->rresp)
        return CLS_AXI_ERR;

    memcpy(rx, cw, sizeof rx);
    apply_faults(subch, line, rx);
    hf_rs_remainder(rx, rem);
    if (is_zero(rem, HF_RS_CHECK_BYTES)) {
        memcpy(out, rx, HF_RS_DATA_BYTES);
        return CLS_CLEAN;
    }
    if (hf_rs_is_poison(rem))
        return CLS_POISON;
    if (!corrector)
        return CLS_UNCORR;
    if (hf_rs_decode(rx, hf_err_erased_device(subch, line), &changed) != 0)
        return CLS_UNCORR;
    memcpy(out, rx, HF_RS_DATA_BYTES);
    return memcmp(rx, cw, sizeof rx) == 0 ? CLS_CORRECTED : CLS_MISCORRECT;
}

int hf_model_read_word(int subch, uint32_t line, uint8_t rx[HF_RS_CODE_BYTES])
{
    if (expected_word(subch, line, rx) < 0)
        return -1;
    const struct err_rec *err = err_find(subch, line);
    if (err && err->rresp)
        return 1;
    apply_faults(subch, line, rx);
    return 0;
}

static void count_class(int cls)
{
    static const int stat_of[] = {HF_STAT_CLEAN,   HF_STAT_CORRECTED, HF_STAT_POISON,
                                  HF_STAT_UNCORR,  HF_STAT_AXI_ERR,   HF_STAT_MISCORRECT,
                                  HF_STAT_UNKNOWN};
    stats[stat_of[cls]]++;
}

int hf_model_request(int host, int opcode, long long addr, long long mask, int poison,
                     const svBitVecVal *data, int *subch, long long *line, svBitVecVal *exp_data)
{
    uint8_t wdata[HF_RS_DATA_BYTES];
    uint8_t out[HF_RS_DATA_BYTES];
    int kind = opcode == HF_MODEL_OP_RD ? 0 : HF_EXP_KIND;
    int s = 0;
    uint32_t l = 0;

    memcpy(wdata, data, sizeof wdata);
    memset(out, 0, sizeof out);
    memset(exp_data, 0, HF_RS_DATA_BYTES);

    /* Decode and check permission */
    int status = decode(host, (uint64_t)addr & HOST_ADDR_MASK, &s, &l);
    *subch = s;
    *line = l;
    if (status == HF_MODEL_ST_OK) {
        int need = opcode == HF_MODEL_OP_RD ? PERM_R : PERM_W;
        if (!(permission(host, s, l) & need))
            status = HF_MODEL_ST_PERM_ERR;
    }
    if (status == HF_MODEL_ST_PERM_ERR)
        hf_err_firewall(host, s, l, opcode != HF_MODEL_OP_RD);
    if (status != HF_MODEL_ST_OK) {
        stats[status == HF_MODEL_ST_DECODE_ERR ? HF_STAT_DECODE_ERR : HF_STAT_PERM_ERR]++;
        return status | kind;
    }

    /* Report the read or the read of a read-modify-write */
    if (opcode != HF_MODEL_OP_WR)
        hf_err_access(host, s, l);

    /* Predict a read */
    if (opcode == HF_MODEL_OP_RD) {
        stats[HF_STAT_READS]++;
        int cls = classify(s, l, out);
        count_class(cls);
        const struct line_rec *known = (const struct line_rec *)table_find(&lines, line_key(s, l));
        int maybe = known && known->maybe_poison;
        switch (cls) {
        case CLS_CLEAN:
            memcpy(exp_data, out, sizeof out);
            return HF_MODEL_ST_OK | HF_EXP_DATA | (maybe ? HF_EXP_POISON_OK : 0);
        case CLS_CORRECTED:
            memcpy(exp_data, out, sizeof out);
            return HF_MODEL_ST_OK | HF_EXP_DATA | HF_EXP_CORRECTED | (maybe ? HF_EXP_POISON_OK : 0);
        case CLS_MISCORRECT:
            memcpy(exp_data, out, sizeof out);
            return HF_MODEL_ST_OK | HF_EXP_DATA | HF_EXP_POISON_OK | HF_EXP_MISCORRECT;
        case CLS_UNCORR:
        case CLS_AXI_ERR:
            /* The scrubber may rewrite the line with the poison marking */
            line_get(s, l)->maybe_poison = 1;
            return HF_MODEL_ST_OK | HF_EXP_POISON;
        case CLS_POISON:
            return HF_MODEL_ST_OK | HF_EXP_POISON;
        default:
            return HF_MODEL_ST_OK | HF_EXP_UNKNOWN;
        }
    }

    /* Apply a write */
    stats[opcode == HF_MODEL_OP_WR ? HF_STAT_WRITES : HF_STAT_PARTIAL]++;
    const struct err_rec *err = err_find(s, l);
    if (err && err->bresp) {
        hf_err_write_error(host, s);
        stats[HF_STAT_MEM_ERR]++;
        line_get(s, l)->unknown = 1;
        return HF_MODEL_ST_MEM_ERR | kind;
    }
    if (opcode == HF_MODEL_OP_WR) {
        struct line_rec *rec = line_get(s, l);
        memcpy(rec->data, wdata, sizeof wdata);
        rec->poison = (uint8_t)(poison != 0);
        rec->unknown = 0;
        rec->maybe_poison = 0;
        return HF_MODEL_ST_OK | kind;
    }

    /* Merge a partial write with what its read returns */
    int cls = classify(s, l, out);
    struct line_rec *rec = line_get(s, l);
    switch (cls) {
    case CLS_CLEAN:
    case CLS_CORRECTED:
        for (int i = 0; i < HF_RS_DATA_BYTES; i++)
            if ((mask >> i) & 1)
                out[i] = wdata[i];
        memcpy(rec->data, out, sizeof out);
        rec->poison = (uint8_t)(poison != 0);
        break;
    case CLS_POISON:
    case CLS_UNCORR:
    case CLS_AXI_ERR:
        rec->poison = 1;
        break;
    default:
        rec->unknown = 1;
        break;
    }
    return HF_MODEL_ST_OK | kind;
}

void hf_model_line_lost(int subch, long long line)
{
    line_get(subch, (uint32_t)line)->unknown = 1;
}

int hf_model_decode(int host, long long addr, int *subch, long long *line)
{
    int s = 0;
    uint32_t l = 0;
    int status = decode(host, (uint64_t)addr & HOST_ADDR_MASK, &s, &l);
    *subch = s;
    *line = l;
    return status;
}

int hf_mem_read(int subch, long long line, svBitVecVal *data, svBitVecVal *user)
{
    uint8_t cw[HF_RS_CODE_BYTES];
    uint8_t wdata[HF_RS_DATA_BYTES];
    uint8_t wuser[HF_RS_CHECK_BYTES];

    stored_word(subch, (uint32_t)line, cw);
    apply_faults(subch, (uint32_t)line, cw);
    hf_rs_to_bus(cw, wdata, wuser);
    memcpy(data, wdata, sizeof wdata);
    memcpy(user, wuser, sizeof wuser);
    const struct err_rec *err = err_find(subch, (uint32_t)line);
    return err && err->rresp ? HF_AXI_RESP_SLVERR : HF_AXI_RESP_OKAY;
}

int hf_mem_write(int subch, long long line, const svBitVecVal *data, const svBitVecVal *user)
{
    int created;
    const struct err_rec *err = err_find(subch, (uint32_t)line);
    if (err && err->bresp)
        return HF_AXI_RESP_SLVERR;
    struct mem_rec *m = (struct mem_rec *)table_slot(&memory, line_key(subch, (uint32_t)line), &created);
    memcpy(m->data, data, sizeof m->data);
    memcpy(m->user, user, sizeof m->user);
    return HF_AXI_RESP_OKAY;
}

void hf_model_set_fault(int subch, int rank, int device, int mode, long long pattern)
{
    if (num_faults >= MAX_FAULTS) {
        fprintf(stderr, "hf_model: fault table full\n");
        return;
    }
    struct fault *f = &faults[num_faults++];
    f->subch = subch;
    f->rank = rank;
    f->device = device;
    f->mode = mode;
    memcpy(f->pattern, &pattern, sizeof f->pattern);
}

void hf_model_clear_faults(void)
{
    num_faults = 0;
}

void hf_model_set_resp_err(int subch, long long line, int rresp, int bresp)
{
    int created;
    struct err_rec *err = (struct err_rec *)table_slot(&errors, line_key(subch, (uint32_t)line), &created);
    err->rresp = (uint8_t)(rresp != 0);
    err->bresp = (uint8_t)(bresp != 0);
}

/* Compare one stored line with the model */
static int check_line(int subch, uint32_t line, int *checked, int *reported)
{
    uint8_t want[HF_RS_CODE_BYTES];
    uint8_t got[HF_RS_CODE_BYTES];
    uint8_t rem[HF_RS_CHECK_BYTES];
    uint8_t out[HF_RS_DATA_BYTES];

    const struct err_rec *err = err_find(subch, line);
    if (err && err->bresp)
        return 0;
    if (expected_word(subch, line, want) < 0)
        return 0;
    stored_word(subch, line, got);
    (*checked)++;

    const struct line_rec *rec = (const struct line_rec *)table_find(&lines, line_key(subch, line));
    hf_rs_remainder(got, rem);
    int stored_poison = hf_rs_is_poison(rem);
    if (rec && rec->poison && stored_poison)
        return 0;
    if (!(rec && rec->poison) && memcmp(want, got, sizeof want) == 0)
        return 0;

    /* Accept the poison marking where a scrub may have written it */
    if (stored_poison && !(rec && rec->poison)) {
        int cls = classify(subch, line, out);
        if ((rec && rec->maybe_poison) || cls == CLS_UNCORR || cls == CLS_AXI_ERR)
            return 0;
    }

    if ((*reported)++ < MAX_REPORTS) {
        printf("hf_model: memory mismatch subch %d line 0x%08x%s: stored", subch, line,
               rec && rec->poison ? " (poisoned)" : "");
        for (int i = HF_RS_CODE_BYTES - 1; i >= 0; i--)
            printf("%02x", got[i]);
        printf(" expected ");
        for (int i = HF_RS_CODE_BYTES - 1; i >= 0; i--)
            printf("%02x", want[i]);
        printf("\n");
    }
    return 1;
}

int hf_model_check_memory(int *checked)
{
    int failed = 0;
    int reported = 0;
    *checked = 0;

    /* Lines the hosts wrote */
    for (size_t i = 0; i < lines.cap; i++) {
        if (!lines.keys[i])
            continue;
        uint64_t key = lines.keys[i] - 1;
        failed += check_line((int)(key >> 32), (uint32_t)key, checked, &reported);
    }

    /* Lines the block wrote on its own */
    for (size_t i = 0; i < memory.cap; i++) {
        if (!memory.keys[i])
            continue;
        uint64_t key = memory.keys[i] - 1;
        if (table_find(&lines, key))
            continue;
        failed += check_line((int)(key >> 32), (uint32_t)key, checked, &reported);
    }
    return failed;
}

int hf_model_stat(int which)
{
    return which >= 0 && which < HF_STAT_COUNT ? stats[which] : 0;
}

/* Leave the simulation with a status the make target can see */
void hf_model_finish(int status)
{
    fflush(stdout);
    fflush(stderr);
    table_clear(&lines);
    table_clear(&memory);
    table_clear(&errors);
    exit(status);
}
