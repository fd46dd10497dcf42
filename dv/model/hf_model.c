/* Top-level reference model */

#include "hf_model.h"

#include <limits.h>
#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "hf_aes.h"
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
#define MAX_CAND 8
#define MAX_PENDING 4096
#define SNAP_SLOTS 65536
#define SPARE_WALK_LINES (1u << 20)
#define KEY_ID_MASK (HF_MODEL_KEY_IDS - 1)
#define EXT_INDEX_MASK 0x1fff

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
    uint8_t key_id;
};

/* Key ID as the key manager holds it; key ID 0 holds no key and counts no extent */
struct key_rec {
    uint8_t valid;
    uint8_t owner;
    uint8_t k1[HF_AES_KEY_BYTES];
    uint8_t k2[HF_AES_KEY_BYTES];
    int extents;
};

/* Last key or extent command as its status and event show it */
struct cmd_rec {
    int issued;
    int op;
    int target;
    int why;
    int reasons;
    int hosts;
};

/* One value a line may hold, with the errors stored with it: a pattern injected when it was
   written or a corruption of the stored word, kept per physical codeword byte */
struct version {
    uint8_t data[HF_RS_DATA_BYTES];
    uint8_t poison;
    uint8_t injected;
    uint8_t inj[HF_RS_CODE_BYTES];
};

/*
 * Line as the owning host sees it. A write whose port was reset may or may not have landed, so
 * the line holds one of several candidate versions until a full write settles it. Pending
 * writes keep the version they replaced, and indices into the pending pool are stored plus one
 * so that a zeroed record has none.
 */
struct line_rec {
    uint8_t unknown;
    uint8_t maybe_poison;
    uint8_t maybe_clean;
    uint8_t count;
    int32_t first;
    int32_t last;
    long long lost_seq;
    long long full_seq;
    int full_host;
    struct version cand[MAX_CAND];
};

/* Write accepted but not yet answered, with the versions it replaced */
struct pending {
    int used;
    int host;
    int subch;
    uint32_t line;
    long long seq;
    int32_t next;
    uint8_t landed;
    uint8_t unknown;
    uint8_t count;
    struct version cand[MAX_CAND];
};

/* Outcomes a read may see when its line holds several versions */
struct outcome {
    uint8_t data[HF_RS_DATA_BYTES];
    uint8_t poison;
    uint8_t poison_ok;
};

struct snapshot {
    long long seq;
    int count;
    struct outcome out[2 * MAX_CAND];
};

struct inject {
    int enable;
    int once;
    int subch;
    int rank;
    int device;
    int fired;
    uint8_t pattern[HF_RS_DEVICE_BYTES];
};

/* Line as stored behind a subchannel port */
struct mem_rec {
    uint8_t data[HF_RS_DATA_BYTES];
    uint8_t user[HF_RS_CHECK_BYTES];
};

struct err_rec {
    uint8_t rresp;
    uint8_t bresp;
    uint8_t bresp_background;
    uint8_t bresp_once;
    uint8_t once_fired;
    int bresp_skip;
    int bresp_count;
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

/* Kinds of background read */
enum bg_kind { BG_OPEN, BG_DEMAND, BG_PATROL, BG_STRAY };

/* What a background read found in one layout, with the symbols it corrected per device */
struct bg_read {
    uint8_t cls;
    uint8_t failed_only;
    uint8_t count[HF_RS_DEVICES];
    uint8_t out[HF_RS_DATA_BYTES];
};

/*
 * Line as its subchannel port shows it: host reads the model still expects on AR, demand
 * records due, the background read that may still write the line back, and whether the
 * sparing engine has stored the line spared. The ID of a command tells a background
 * sequence from host traffic. A read of a rank whose marking the design may not have made
 * yet is decoded in both layouts (either), and its write-back or the lack of one decides
 * which record it gave. Demand records that only the normal layout gives are kept apart
 * (maybe_due). Host reads expected before the latest device fault change were predicted
 * under the old faults (stale_reads).
 */
struct port_rec {
    int32_t host_reads;
    int32_t due;
    int32_t maybe_due;
    int32_t stray;
    int32_t fault_epoch;
    int32_t stale_reads;
    int32_t inject_epoch;
    uint8_t open;
    uint8_t need_write;
    uint8_t may_spare;
    uint8_t place;
    uint8_t kind;
    uint8_t spared;
    uint8_t read_known;
    uint8_t read_demand;
    uint8_t either;
    uint8_t lost;
    uint8_t patrol_ok;
    uint8_t due_at_read;
    uint8_t host_between;
    uint16_t spare_errors;
    struct bg_read read[2];
};

/* Host read or merge read whose request a map commit caught before its decode, so its AR
   may come on any of its lines, or on none whose decode failed */
#define MAX_MOVED 4096
#define MOVED_LINES 4

struct moved_read {
    long long seq;
    int count;
    uint64_t keys[MOVED_LINES];
};

static int num_hosts = MAX_HOSTS;
static int num_subch = MAX_SUBCH;
static int corrector = HF_MODEL_CORRECTOR_DEFAULT;
static struct window windows[MAX_HOSTS][WINDOWS];
static struct extent extents[MAX_SUBCH * SLOTS_PER_SUBCH];
static struct extent before[MAX_SUBCH * SLOTS_PER_SUBCH];
static uint8_t changing[MAX_SUBCH * SLOTS_PER_SUBCH];
static int releases[MAX_SUBCH * SLOTS_PER_SUBCH];
static int release_running;
static int last_undo = -1;
static int last_firewall = -1;
static long long reads_over_background;
static struct table lines = {0, 0, 0, 0, sizeof(struct line_rec)};
static struct table memory = {0, 0, 0, 0, sizeof(struct mem_rec)};
static struct table errors = {0, 0, 0, 0, sizeof(struct err_rec)};
static struct table port = {0, 0, 0, 0, sizeof(struct port_rec)};
static int follow[MAX_SUBCH][HF_FOLLOW_COUNT];
static int spare_retries[MAX_SUBCH][4];
static long long spare_given_up[MAX_SUBCH][4];
static int follow_errors;
static int background_present;
static int32_t fault_epoch;
static struct moved_read moved[MAX_MOVED];
static int moved_count;
static int patrol_on;
static uint32_t patrol_next[MAX_SUBCH];

/* Inline encryption; the build setting survives hf_model_init, as a reset keeps the build */
static int encrypt_en;
static struct key_rec keys[HF_MODEL_KEY_IDS];
static int key_running;
static int key_done;
static int key_error;
static struct cmd_rec last_key;
static struct cmd_rec last_ext;

/* Markings the model has made, and those the ports have not yet shown the design making */
static uint8_t mark_seen[MAX_SUBCH][4];
static uint8_t mark_open[MAX_SUBCH][4];

/*
 * Writes that one release can refuse form a run, numbered by that release. A run starts with
 * the line's first write after the previous release has settled and ends with the release,
 * and its refused writes are the last of the run.
 */
struct run_rec {
    int run;
    int first;
};

static struct table undone = {0, 0, 0, 0, sizeof(struct run_rec)};

/* Line before a write, kept so that a write refused by a release can be taken back */
struct undo_rec {
    uint64_t key;
    long long seq;
    int run;
    int add_race;
    struct line_rec old;
};

static struct undo_rec *undo_log;
static int undo_count;
static int undo_cap;
static struct fault faults[MAX_FAULTS];
static struct inject inject;

/* Injection settings that commits replaced, by the epoch each was active in */
#define INJECT_HISTORY 16
static struct inject inject_history[INJECT_HISTORY];
static int32_t inject_epoch;

/* Lines of the writes a port reset let go, kept until the port reports them retired */
struct lost_line {
    int subch;
    uint32_t line;
};
static struct lost_line lost_lines[MAX_HOSTS][MAX_PENDING];
static int lost_count[MAX_HOSTS];
static int num_faults;
static int stats[HF_STAT_COUNT];
static int subch_stats[MAX_SUBCH][HF_SUBCH_STAT_COUNT];
static struct pending pend[MAX_PENDING];
static int32_t pend_stack[MAX_PENDING];
static int pend_top;
static struct snapshot *snaps[SNAP_SLOTS];
static long long next_seq;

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

/* Print what happens to one line, named by HF_MODEL_TRACE=subch:line (line in hex) */
static int trace_state = -1;
static uint64_t trace_key;

static void trace(int subch, uint32_t line, const char *fmt, ...)
{
    if (trace_state < 0) {
        const char *name = getenv("HF_MODEL_TRACE");
        unsigned int trace_subch = 0;
        unsigned int trace_line = 0;
        trace_state = name && sscanf(name, "%u:%x", &trace_subch, &trace_line) == 2;
        trace_key = line_key((int)trace_subch, trace_line);
    }
    if (!trace_state || line_key(subch, line) != trace_key)
        return;
    va_list args;
    va_start(args, fmt);
    printf("hf_model trace: subch %d line 0x%08x: ", subch, line);
    vprintf(fmt, args);
    printf("\n");
    va_end(args);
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
    if (created) {
        preload(subch, line, rec->cand[0].data);
        rec->count = 1;
    }
    return rec;
}

static struct port_rec *port_get(int subch, uint32_t line)
{
    int created;
    return (struct port_rec *)table_slot(&port, line_key(subch, line), &created);
}

/* Mark every read still expected on the line as stale after a device fault change */
static void note_fault_change(struct port_rec *a)
{
    if (a->fault_epoch == fault_epoch)
        return;
    a->stale_reads = a->host_reads;
    a->fault_epoch = fault_epoch;
}

static void follow_read(int subch, uint32_t line, int background);
static void expect_host_read(int subch, uint32_t line);
static void follow_write(int subch, uint32_t line, int background,
                         const uint8_t got[HF_RS_CODE_BYTES], int okay);

/* Record of a line, or a preloaded copy for a line never written */
static const struct line_rec *line_view(int subch, uint32_t line, struct line_rec *spare)
{
    const struct line_rec *rec = (const struct line_rec *)table_find(&lines, line_key(subch, line));
    if (rec)
        return rec;
    memset(spare, 0, sizeof *spare);
    preload(subch, line, spare->cand[0].data);
    spare->count = 1;
    return spare;
}

static int version_equal(const struct version *a, const struct version *b)
{
    if (a->injected != b->injected || memcmp(a->inj, b->inj, sizeof a->inj) != 0)
        return 0;
    if (a->poison || b->poison)
        return a->poison == b->poison;
    return memcmp(a->data, b->data, sizeof a->data) == 0;
}

/* Add a candidate; past MAX_CAND the line becomes unknown */
static void add_version(struct line_rec *rec, const struct version *v)
{
    if (rec->unknown)
        return;
    for (int i = 0; i < rec->count; i++)
        if (version_equal(&rec->cand[i], v))
            return;
    if (rec->count == MAX_CAND) {
        rec->unknown = 1;
        return;
    }
    rec->cand[rec->count++] = *v;
}

/* Pending writes */
static void pend_reset(void)
{
    memset(pend, 0, sizeof pend);
    for (int i = 0; i < MAX_PENDING; i++)
        pend_stack[i] = MAX_PENDING - 1 - i;
    pend_top = MAX_PENDING;
}

static void pend_release(int32_t index)
{
    pend[index].used = 0;
    pend_stack[pend_top++] = index;
}

static void pend_push(int host, int subch, uint32_t line, struct line_rec *rec)
{
    if (pend_top == 0) {
        fprintf(stderr, "hf_model: pending-write pool full, line 0x%08x marked unknown\n", line);
        rec->unknown = 1;
        return;
    }
    int32_t index = pend_stack[--pend_top];
    struct pending *p = &pend[index];
    p->used = 1;
    p->host = host;
    p->subch = subch;
    p->line = line;
    p->seq = next_seq;
    p->next = 0;
    p->landed = 0;
    p->unknown = rec->unknown;
    p->count = rec->count;
    memcpy(p->cand, rec->cand, sizeof p->cand);
    if (rec->last)
        pend[rec->last - 1].next = index + 1;
    else
        rec->first = index + 1;
    rec->last = index + 1;
}

/* Drop every pending write of a line, keeping the versions each may have left behind */
static void pend_spread(struct line_rec *rec)
{
    int32_t index = rec->first;
    while (index) {
        struct pending *p = &pend[index - 1];
        int32_t next = p->next;
        if (p->unknown)
            rec->unknown = 1;
        for (int i = 0; i < p->count; i++)
            add_version(rec, &p->cand[i]);
        pend_release(index - 1);
        index = next;
    }
    rec->first = 0;
    rec->last = 0;
}

static void pend_drop(struct line_rec *rec)
{
    int32_t index = rec->first;
    while (index) {
        int32_t next = pend[index - 1].next;
        pend_release(index - 1);
        index = next;
    }
    rec->first = 0;
    rec->last = 0;
}

static void snap_reset(void)
{
    for (int i = 0; i < SNAP_SLOTS; i++) {
        free(snaps[i]);
        snaps[i] = NULL;
    }
}

static const struct err_rec *err_find(int subch, uint32_t line)
{
    return (const struct err_rec *)table_find(&errors, line_key(subch, line));
}

void hf_model_default_map(void)
{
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
}

void hf_model_set_window(int host, int index, int valid, long long base, long long size,
                         int ways_log2, int gran_4k, int first_subch, int local_base)
{
    if (host < 0 || host >= MAX_HOSTS || index < 0 || index >= WINDOWS)
        return;
    struct window *w = &windows[host][index];
    w->valid = valid != 0;
    w->base = (uint64_t)base;
    w->size = (uint64_t)size;
    w->ways_log2 = ways_log2;
    w->gran_4k = gran_4k != 0;
    w->first_subch = first_subch;
    w->local_base = (uint32_t)local_base;
}

void hf_model_init(int hosts, int subch, int corrector_present)
{
    num_hosts = hosts > MAX_HOSTS ? MAX_HOSTS : hosts;
    num_subch = subch > MAX_SUBCH ? MAX_SUBCH : subch;
    corrector = corrector_present < 0 ? HF_MODEL_CORRECTOR_DEFAULT : corrector_present;
    table_clear(&lines);
    table_clear(&memory);
    table_clear(&errors);
    table_clear(&port);
    table_clear(&undone);
    free(undo_log);
    undo_log = NULL;
    memset(follow, 0, sizeof follow);
    memset(spare_retries, 0, sizeof spare_retries);
    for (int s = 0; s < MAX_SUBCH; s++)
        for (int r = 0; r < 4; r++)
            spare_given_up[s][r] = -1;
    memset(patrol_next, 0, sizeof patrol_next);
    memset(mark_seen, 0, sizeof mark_seen);
    memset(mark_open, 0, sizeof mark_open);
    follow_errors = 0;
    patrol_on = 0;
    undo_count = 0;
    undo_cap = 0;
    last_undo = -1;
    release_running = 0;
    memset(changing, 0, sizeof changing);
    memset(releases, 0, sizeof releases);
    num_faults = 0;
    memset(stats, 0, sizeof stats);
    memset(subch_stats, 0, sizeof subch_stats);
    pend_reset();
    snap_reset();
    next_seq = 0;
    hf_err_reset();

    memset(&inject, 0, sizeof inject);
    memset(inject_history, 0, sizeof inject_history);
    inject_epoch = 0;
    memset(lost_count, 0, sizeof lost_count);
    hf_model_default_map();

    /* Every key ID invalid */
    memset(keys, 0, sizeof keys);
    key_running = 0;
    key_done = 0;
    key_error = 0;
    memset(&last_key, 0, sizeof last_key);
    memset(&last_ext, 0, sizeof last_ext);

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

static int extent_permission(const struct extent *e, int host)
{
    if (e->state == EXT_OWNED && e->owner == host)
        return PERM_R | PERM_W;
    if (e->state == EXT_SHARED && ((e->share_mask >> host) & 1))
        return PERM_R;
    return 0;
}

static int permission(int host, int subch, uint32_t line)
{
    return extent_permission(&extents[subch * SLOTS_PER_SUBCH + (line >> EXT_LINE_BITS)], host);
}

/* Key ID of the line's extent now, 0 without encryption */
static int line_key_id(int subch, uint32_t line)
{
    if (!encrypt_en)
        return 0;
    return extents[subch * SLOTS_PER_SUBCH + (line >> EXT_LINE_BITS)].key_id;
}

/* Stored bytes of a plaintext line under a key ID; key ID 0 stores the plaintext */
static void seal_line(int key_id, int subch, uint32_t line, const uint8_t in[HF_RS_DATA_BYTES],
                      uint8_t out[HF_RS_DATA_BYTES])
{
    uint8_t copy[HF_RS_DATA_BYTES];
    memcpy(copy, in, sizeof copy);
    if (key_id == 0)
        memcpy(out, copy, sizeof copy);
    else
        hf_xts_encrypt_line(keys[key_id].k1, keys[key_id].k2, subch, line, copy, out);
}

/* Plaintext a host reads from stored bytes; key ID 0 returns the stored bytes */
static void open_line(int key_id, int subch, uint32_t line, const uint8_t in[HF_RS_DATA_BYTES],
                      uint8_t out[HF_RS_DATA_BYTES])
{
    uint8_t copy[HF_RS_DATA_BYTES];
    memcpy(copy, in, sizeof copy);
    if (key_id == 0)
        memcpy(out, copy, sizeof copy);
    else
        hf_xts_decrypt_line(keys[key_id].k1, keys[key_id].k2, subch, line, copy, out);
}

/* Permission the request meets; *race is set when a command running on the extent decides it */
static int race_permission(int host, int subch, uint32_t line, int need, int *race)
{
    int ext = subch * SLOTS_PER_SUBCH + (int)(line >> EXT_LINE_BITS);
    int now = (extent_permission(&extents[ext], host) & need) != 0;
    *race = 0;
    if (!changing[ext])
        return now;
    int then = (extent_permission(&before[ext], host) & need) != 0;
    if (now == then)
        return now;
    *race = 1;
    return 1;
}

static void save_undo(int subch, uint32_t line, int race)
{
    int ext = subch * SLOTS_PER_SUBCH + (int)(line >> EXT_LINE_BITS);
    int releasing = changing[ext] && extents[ext].state == EXT_RELEASING;
    int run = releases[ext] + (releasing ? 0 : 1);
    int created;

    /* Start a new run at the first write of a later release */
    struct run_rec *r = (struct run_rec *)table_slot(&undone, line_key(subch, line), &created);
    if (created || run > r->run) {
        r->run = run;
        r->first = INT_MAX;
    }
    if (undo_count == undo_cap) {
        undo_cap = undo_cap ? undo_cap * 2 : 4096;
        undo_log = (struct undo_rec *)realloc(undo_log, (size_t)undo_cap * sizeof *undo_log);
        if (!undo_log) {
            fprintf(stderr, "hf_model: out of memory\n");
            exit(2);
        }
    }
    undo_log[undo_count].key = line_key(subch, line);
    undo_log[undo_count].seq = next_seq;
    undo_log[undo_count].run = run;
    undo_log[undo_count].add_race = race && !releasing;
    undo_log[undo_count].old = *line_get(subch, line);
    last_undo = undo_count++;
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
        uint64_t garbage;
        memcpy(&garbage, f->pattern, sizeof garbage);
        garbage = mix(garbage ^ line_key(subch, line) ^ ((uint64_t)f->device << 56));
        for (int b = 0; b < HF_RS_DEVICE_BYTES; b++) {
            if (f->mode == HF_FAULT_STUCK)
                bytes[b] = f->pattern[b];
            else if (f->mode == HF_FAULT_GARBAGE)
                bytes[b] = (uint8_t)(garbage >> (8 * b));
            else
                bytes[b] ^= f->pattern[b];
        }
    }
}

/* XOR the pattern injected when the version was written */
static void apply_injection(const struct version *v, uint8_t cw[HF_RS_CODE_BYTES])
{
    if (!v->injected)
        return;
    for (int b = 0; b < HF_RS_CODE_BYTES; b++)
        cw[b] ^= v->inj[b];
}

/* Codeword the host's data gives, before any injected error */
static void expected_codeword(const struct version *v, uint8_t cw[HF_RS_CODE_BYTES])
{
    memcpy(cw, v->data, HF_RS_DATA_BYTES);
    hf_rs_encode(cw, cw + HF_RS_DATA_BYTES);
    if (v->poison)
        hf_rs_poison(cw);
}

/* Match a write against the injection, using up a once-injection */
static int inject_take(int subch, uint32_t line)
{
    if (!inject.enable || inject.subch != subch || inject.rank != (int)(line >> 30) ||
        inject.device >= HF_RS_DEVICES)
        return 0;
    inject.fired = 1;
    if (inject.once)
        inject.enable = 0;
    return 1;
}

/* Note the injection of one setting on a version that a write has just stored */
static void inject_mark_with(struct version *v, const struct inject *setting, int hit)
{
    v->injected = (uint8_t)hit;
    memset(v->inj, 0, sizeof v->inj);
    if (hit)
        memcpy(v->inj + HF_RS_DEVICE_BYTES * setting->device, setting->pattern,
               HF_RS_DEVICE_BYTES);
}

static void inject_mark(struct version *v, int hit)
{
    inject_mark_with(v, &inject, hit);
}

static int is_zero(const uint8_t *bytes, int count)
{
    for (int i = 0; i < count; i++)
        if (bytes[i])
            return 0;
    return 1;
}

/* Placement of the codeword groups on the devices */
#define PLACE_DIRECT 1
#define PLACE_SPARED 2

/* Placements the line may be stored in. A line whose sparing write-back was answered OKAY is
   spared for good, because a stopped pass reverts nothing. On a running rank any other line
   may still be spared, and on a stopped rank it is degraded. */
static int placements(int subch, uint32_t line)
{
    int mask = hf_err_layouts(subch, line);
    const struct port_rec *a = (const struct port_rec *)table_find(&port, line_key(subch, line));
    if (a && a->spared && hf_err_erased_device(subch, line) >= 0)
        return PLACE_SPARED;
    return mask;
}

/* Move group dev onto device 9, or back again, in the spared placement */
static void place(uint8_t w[HF_RS_CODE_BYTES], int place_kind, int dev)
{
    if (place_kind == PLACE_SPARED && dev >= 0 && dev < HF_RS_DEVICES - 1)
        memcpy(w + HF_RS_DEVICE_BYTES * (HF_RS_DEVICES - 1), w + HF_RS_DEVICE_BYTES * dev,
               HF_RS_DEVICE_BYTES);
}

static void unplace(uint8_t w[HF_RS_CODE_BYTES], int place_kind, int dev)
{
    if (place_kind == PLACE_SPARED && dev >= 0 && dev < HF_RS_DEVICES - 1)
        memcpy(w + HF_RS_DEVICE_BYTES * dev, w + HF_RS_DEVICE_BYTES * (HF_RS_DEVICES - 1),
               HF_RS_DEVICE_BYTES);
}

/* Remainder bytes the fast check looks at: group 8 only in the spared placement */
static int checked_bytes(int place_kind)
{
    return place_kind == PLACE_SPARED ? HF_RS_DEVICE_BYTES : HF_RS_CHECK_BYTES;
}

static int is_mark(const uint8_t *rem, int count)
{
    for (int i = 0; i < count; i++)
        if (rem[i] != HF_RS_POISON_BYTE)
            return 0;
    return 1;
}

/* What the corrector reports for one read, for the error manager's model */
struct read_report {
    int dev_count[HF_RS_DEVICES];
    int failed_only;
};

/* Outcome of reading one version of a line, stored in one placement, through the faults and
   the check path, with device dev erased (-1 for the normal layout) */
static int classify_as(int subch, uint32_t line, const struct version *v, int place_kind, int dev,
                       uint8_t out[HF_RS_DATA_BYTES], struct read_report *report)
{
    uint8_t cw[HF_RS_CODE_BYTES];
    uint8_t rx[HF_RS_CODE_BYTES];
    uint8_t rem[HF_RS_CHECK_BYTES];
    struct read_report unused;
    int store_kind = place_kind;
    int read_kind = place_kind;
    int checked = checked_bytes(read_kind);

    if (!report)
        report = &unused;
    memset(report, 0, sizeof *report);
    expected_codeword(v, cw);
    const struct err_rec *err = err_find(subch, line);
    if (err && err->rresp)
        return CLS_AXI_ERR;

    /* Stored errors and device faults act on the physical devices */
    memcpy(rx, cw, sizeof rx);
    place(rx, store_kind, dev);
    apply_injection(v, rx);
    apply_faults(subch, line, rx);
    unplace(rx, read_kind, dev);
    hf_rs_remainder(rx, rem);
    if (is_zero(rem, checked)) {
        memcpy(out, rx, HF_RS_DATA_BYTES);
        return CLS_CLEAN;
    }
    if (is_mark(rem, checked))
        return CLS_POISON;
    if (!corrector)
        return CLS_UNCORR;
    int mode = dev < 0 ? HF_RS_LAYOUT_NORMAL
                       : read_kind == PLACE_SPARED ? HF_RS_LAYOUT_SPARED : HF_RS_LAYOUT_DEGRADED;
    if (hf_rs_correct_line(rx, rx + HF_RS_DATA_BYTES, mode, dev < 0 ? 0 : dev, out,
                           report->dev_count, &report->failed_only) != 0) {
        memset(report, 0, sizeof *report);
        return CLS_UNCORR;
    }
    return memcmp(out, cw, HF_RS_DATA_BYTES) == 0 ? CLS_CORRECTED : CLS_MISCORRECT;
}

/* Outcome in the layout the model's failed-device table gives */
static int classify_in(int subch, uint32_t line, const struct version *v, int place_kind,
                       uint8_t out[HF_RS_DATA_BYTES], struct read_report *report)
{
    return classify_as(subch, line, v, place_kind, hf_err_erased_device(subch, line), out, report);
}

/* Outcome in the first placement the line may have */
static int classify(int subch, uint32_t line, const struct version *v,
                    uint8_t out[HF_RS_DATA_BYTES])
{
    int mask = placements(subch, line);
    return classify_in(subch, line, v, (mask & PLACE_DIRECT) ? PLACE_DIRECT : mask & -mask, out,
                       NULL);
}

/* Data bytes a read of one version receives, in the placement classify uses, before any
   correction */
static void received_line(int subch, uint32_t line, const struct version *v,
                          uint8_t out[HF_RS_DATA_BYTES])
{
    uint8_t rx[HF_RS_CODE_BYTES];
    int mask = placements(subch, line);
    int place_kind = (mask & PLACE_DIRECT) ? PLACE_DIRECT : mask & -mask;
    int dev = hf_err_erased_device(subch, line);

    expected_codeword(v, rx);
    place(rx, place_kind, dev);
    apply_injection(v, rx);
    apply_faults(subch, line, rx);
    unplace(rx, place_kind, dev);
    memcpy(out, rx, HF_RS_DATA_BYTES);
}

/* Record a read of the line gives the error manager, or -1 when the versions or placements of
   the line disagree */
int hf_model_read_record(int subch, uint32_t line, int dev_count[HF_RS_DEVICES], int *failed_only)
{
    static const int record_of[] = {HF_READ_CLEAN,  HF_READ_CORRECTED, HF_READ_POISON,
                                    HF_READ_UNCORR, HF_READ_AXI_ERR,   HF_READ_CORRECTED,
                                    -1};
    struct line_rec spare;
    struct read_report first;
    struct read_report report;
    uint8_t out[HF_RS_DATA_BYTES];
    int result = -1;
    const struct line_rec *rec = line_view(subch, line, &spare);
    int mask = placements(subch, line);

    if (rec->unknown || rec->count != 1)
        return -1;
    for (int p = PLACE_DIRECT; p <= PLACE_SPARED; p <<= 1) {
        if (!(mask & p))
            continue;
        int got = record_of[classify_in(subch, line, &rec->cand[0], p, out, &report)];
        if (result >= 0 && (got != result || memcmp(&report, &first, sizeof report) != 0))
            return -1;
        result = got;
        first = report;
    }
    memcpy(dev_count, first.dev_count, sizeof first.dev_count);
    *failed_only = first.failed_only;
    return result;
}

/* Count what the subchannel's corrector reports for one line read */
static void count_subch(int subch, int cls)
{
    if (cls == CLS_CORRECTED || cls == CLS_MISCORRECT)
        subch_stats[subch][HF_SUBCH_CORRECTED]++;
    else if (cls == CLS_UNCORR)
        subch_stats[subch][HF_SUBCH_UNCORR]++;
    else if (cls == CLS_AXI_ERR)
        subch_stats[subch][HF_SUBCH_AXI_ERR]++;
    else if (cls == CLS_UNKNOWN)
        subch_stats[subch][HF_SUBCH_UNKNOWN]++;
}

/* Count the record of a scrub or sparing read, which the subchannel counts as well */
static void count_record(int subch, int how)
{
    static const int cls_of[] = {CLS_CLEAN, CLS_CORRECTED, CLS_POISON, CLS_UNCORR, CLS_AXI_ERR};
    count_subch(subch, how < 0 ? CLS_UNKNOWN : cls_of[how]);
}

/* One class for the counts, unknown where the versions of a line disagree */
static int subch_class(const int *cls, int count)
{
    for (int c = 1; c < count; c++)
        if (cls[c] != cls[0])
            return CLS_UNKNOWN;
    return count > 0 ? cls[0] : CLS_UNKNOWN;
}

static void count_class(int cls)
{
    static const int stat_of[] = {HF_STAT_CLEAN,   HF_STAT_CORRECTED, HF_STAT_POISON,
                                  HF_STAT_UNCORR,  HF_STAT_AXI_ERR,   HF_STAT_MISCORRECT,
                                  HF_STAT_UNKNOWN};
    stats[stat_of[cls]]++;
}

/* Outcome of a host read of one version in one placement, decrypted under the key ID. A
   poisoned or uncorrectable line is not decrypted. */
static void read_outcome(int subch, uint32_t line, const struct version *v, int place_kind,
                         int maybe, int key_id, struct outcome *o, int *cls_out)
{
    uint8_t out[HF_RS_DATA_BYTES];
    memset(o, 0, sizeof *o);
    memset(out, 0, sizeof out);
    int cls = classify_in(subch, line, v, place_kind, out, NULL);
    *cls_out = cls;
    switch (cls) {
    case CLS_CLEAN:
    case CLS_CORRECTED:
        open_line(key_id, subch, line, out, o->data);
        o->poison_ok = (uint8_t)maybe;
        break;
    case CLS_MISCORRECT:
        open_line(key_id, subch, line, out, o->data);
        o->poison_ok = 1;
        break;
    default:
        o->poison = 1;
        break;
    }
}

/* Outcomes of every version in every placement the line may have; 1 if they differ */
static int collect_outcomes(int s, uint32_t l, const struct line_rec *rec, struct outcome *out,
                            int *cls, int *count)
{
    int mask = placements(s, l);
    int key_id = line_key_id(s, l);
    int differ = 0;
    int n = 0;
    for (int c = 0; c < rec->count; c++) {
        for (int p = PLACE_DIRECT; p <= PLACE_SPARED; p <<= 1) {
            if (!(mask & p))
                continue;
            read_outcome(s, l, &rec->cand[c], p, rec->maybe_poison, key_id, &out[n], &cls[n]);
            if (n > 0 && memcmp(&out[n], &out[0], sizeof out[0]) != 0)
                differ = 1;
            n++;
        }
    }
    *count = n;
    return differ;
}

static int predict_read(int s, uint32_t l, svBitVecVal *exp_data)
{
    struct line_rec spare;
    struct outcome out[2 * MAX_CAND];
    int cls[2 * MAX_CAND] = {CLS_UNKNOWN};
    const struct line_rec *rec = line_view(s, l, &spare);
    int count = 0;

    stats[HF_STAT_READS]++;
    if (rec->unknown) {
        count_class(CLS_UNKNOWN);
        count_subch(s, CLS_UNKNOWN);
        return HF_MODEL_ST_OK | HF_EXP_UNKNOWN;
    }
    int differ = collect_outcomes(s, l, rec, out, cls, &count);
    count_class(cls[0]);
    count_subch(s, subch_class(cls, count));

    /* The scrubber may rewrite an uncorrectable line with the poison marking, and a corrected
       line clean */
    for (int c = 0; c < count; c++) {
        if (cls[c] == CLS_UNCORR || cls[c] == CLS_AXI_ERR)
            line_get(s, l)->maybe_poison = 1;
        if ((cls[c] == CLS_CORRECTED || cls[c] == CLS_MISCORRECT) && hf_err_scrub_present())
            line_get(s, l)->maybe_clean = 1;
    }
    rec = line_view(s, l, &spare);

    /* Several versions: the testbench checks the response against all of them */
    if (differ) {
        struct snapshot *snap = (struct snapshot *)malloc(sizeof *snap);
        if (!snap) {
            fprintf(stderr, "hf_model: out of memory\n");
            exit(2);
        }
        snap->seq = next_seq;
        snap->count = count;
        memcpy(snap->out, out, sizeof snap->out[0] * (size_t)count);
        free(snaps[next_seq % SNAP_SLOTS]);
        snaps[next_seq % SNAP_SLOTS] = snap;
        memcpy(exp_data, out[0].data, HF_RS_DATA_BYTES);
        return HF_MODEL_ST_OK | HF_EXP_VERSIONS;
    }

    memcpy(exp_data, out[0].data, HF_RS_DATA_BYTES);
    if (out[0].poison)
        return HF_MODEL_ST_OK | HF_EXP_POISON;
    return HF_MODEL_ST_OK | HF_EXP_DATA | (out[0].poison_ok ? HF_EXP_POISON_OK : 0) |
           (cls[0] == CLS_CORRECTED ? HF_EXP_CORRECTED : 0) |
           (cls[0] == CLS_MISCORRECT ? HF_EXP_MISCORRECT : 0);
}

int hf_model_request(int host, int opcode, long long addr, long long mask, int poison,
                     const svBitVecVal *data, int *subch, long long *line, svBitVecVal *exp_data)
{
    uint8_t wdata[HF_RS_DATA_BYTES];
    uint8_t out[HF_RS_DATA_BYTES];
    int kind = opcode == HF_MODEL_OP_RD ? 0 : HF_EXP_KIND;
    int s = 0;
    uint32_t l = 0;

    next_seq++;
    memcpy(wdata, data, sizeof wdata);
    memset(out, 0, sizeof out);
    memset(exp_data, 0, HF_RS_DATA_BYTES);

    /* Decode and check permission */
    int race = 0;
    last_undo = -1;
    last_firewall = -1;
    int status = decode(host, (uint64_t)addr & HOST_ADDR_MASK, &s, &l);
    *subch = s;
    *line = l;
    if (status == HF_MODEL_ST_OK) {
        int need = opcode == HF_MODEL_OP_RD ? PERM_R : PERM_W;
        if (!race_permission(host, s, l, need, &race))
            status = HF_MODEL_ST_PERM_ERR;
    }
    if (race)
        kind |= HF_EXP_RACE;
    trace(s, l, "request of host %d, opcode %d, seq %lld, status %d%s%s", host, opcode, next_seq,
          status, race ? ", racing a command" : "",
          inject.enable && inject.subch == s && inject.rank == (int)(l >> 30) ? ", injection on"
                                                                             : "");
    if (status == HF_MODEL_ST_PERM_ERR)
        last_firewall = hf_err_firewall(host, s, l, opcode != HF_MODEL_OP_RD);
    if (status != HF_MODEL_ST_OK) {
        stats[status == HF_MODEL_ST_DECODE_ERR ? HF_STAT_DECODE_ERR : HF_STAT_PERM_ERR]++;
        return status | kind;
    }

    /* Predict a read, then report it; its AR is expected on the port */
    if (opcode == HF_MODEL_OP_RD) {
        if (port_get(s, l)->open)
            reads_over_background++;
        int result = predict_read(s, l, exp_data) | kind;
        hf_err_access(host, s, l, HF_SRC_HOST);
        expect_host_read(s, l);
        return result;
    }

    /* Report the read of a read-modify-write */
    if (opcode == HF_MODEL_OP_WR_PTL) {
        hf_err_access(host, s, l, HF_SRC_MERGE);
        struct port_rec *a = port_get(s, l);
        note_fault_change(a);
        a->host_reads++;
    }

    /* Apply a write */
    stats[opcode == HF_MODEL_OP_WR ? HF_STAT_WRITES : HF_STAT_PARTIAL]++;
    save_undo(s, l, race);
    const struct err_rec *err = err_find(s, l);
    struct line_rec *rec = line_get(s, l);
    if (err && err->bresp) {
        hf_err_write_error(host, s);
        stats[HF_STAT_MEM_ERR]++;
        rec->unknown = 1;
        return HF_MODEL_ST_MEM_ERR | kind;
    }
    pend_push(host, s, l, rec);
    int key_id = line_key_id(s, l);
    if (opcode == HF_MODEL_OP_WR) {
        rec->full_seq = next_seq;
        rec->full_host = host;
        seal_line(key_id, s, l, wdata, rec->cand[0].data);
        rec->cand[0].poison = (uint8_t)(poison != 0);
        rec->count = 1;
        rec->unknown = 0;
        rec->maybe_poison = 0;
        inject_mark(&rec->cand[0], inject_take(s, l));
        return HF_MODEL_ST_OK | kind;
    }

    /* Merge a partial write into every version of the line */
    int hit = inject_take(s, l);
    if (rec->unknown)
        return HF_MODEL_ST_OK | kind;
    struct version merged[MAX_CAND];
    int merge_cls[MAX_CAND];
    int count = rec->count;
    for (int c = 0; c < count; c++)
        merge_cls[c] = classify(s, l, &rec->cand[c], out);
    count_subch(s, subch_class(merge_cls, count));
    for (int c = 0; c < count; c++) {
        int cls = classify(s, l, &rec->cand[c], out);
        memset(&merged[c], 0, sizeof merged[c]);
        switch (cls) {
        case CLS_CLEAN:
        case CLS_CORRECTED:
            open_line(key_id, s, l, out, out);
            for (int i = 0; i < HF_RS_DATA_BYTES; i++)
                if ((mask >> i) & 1)
                    out[i] = wdata[i];
            seal_line(key_id, s, l, out, merged[c].data);
            merged[c].poison = (uint8_t)(poison != 0);
            break;
        case CLS_POISON:
        case CLS_UNCORR:
        case CLS_AXI_ERR:
            /* A keyed line is merged as received and encrypted, still poisoned */
            if (key_id != 0) {
                received_line(s, l, &rec->cand[c], out);
                for (int i = 0; i < HF_RS_DATA_BYTES; i++)
                    if ((mask >> i) & 1)
                        out[i] = wdata[i];
                seal_line(key_id, s, l, out, merged[c].data);
            } else {
                memcpy(merged[c].data, rec->cand[c].data, sizeof out);
            }
            merged[c].poison = 1;
            break;
        default:
            rec->unknown = 1;
            return HF_MODEL_ST_OK | kind;
        }
    }
    rec->count = 0;
    for (int c = 0; c < count; c++) {
        inject_mark(&merged[c], hit);
        add_version(rec, &merged[c]);
    }
    return HF_MODEL_ST_OK | kind;
}

long long hf_model_last_seq(void)
{
    return next_seq;
}

long long hf_model_reads_over_background(void)
{
    return reads_over_background;
}

int hf_model_last_firewall(void)
{
    return last_firewall;
}

void hf_model_firewall_timeout(int index, int reached)
{
    hf_err_firewall_timeout(index, reached);
}

void hf_model_write_done(int subch, long long line, long long seq)
{
    struct line_rec *rec = (struct line_rec *)table_find(&lines, line_key(subch, (uint32_t)line));
    if (!rec)
        return;
    trace(subch, (uint32_t)line, "write seq %lld completed", seq);
    while (rec->first && pend[rec->first - 1].seq <= seq) {
        int32_t index = rec->first - 1;
        rec->first = pend[index].next;
        pend_release(index);
    }
    if (!rec->first)
        rec->last = 0;
}

void hf_model_host_lost(int host)
{
    for (int i = 0; i < MAX_PENDING; i++) {
        if (!pend[i].used || pend[i].host != host)
            continue;
        port_get(pend[i].subch, pend[i].line)->lost = 1;
        if (host >= 0 && host < MAX_HOSTS && lost_count[host] < MAX_PENDING) {
            lost_lines[host][lost_count[host]].subch = pend[i].subch;
            lost_lines[host][lost_count[host]].line = pend[i].line;
            lost_count[host]++;
        }
        trace(pend[i].subch, pend[i].line, "pending write seq %lld of host %d lost", pend[i].seq,
              host);
        struct line_rec *rec = line_get(pend[i].subch, pend[i].line);
        pend_spread(rec);
    }
}

/* Every write the port reset let go has landed or never will */
void hf_model_host_retired(int host)
{
    if (host >= 0 && host < MAX_HOSTS)
        lost_count[host] = 0;
}

int hf_model_read_check(long long seq, const svBitVecVal *data, int poison)
{
    struct snapshot *snap = snaps[seq % SNAP_SLOTS];
    if (!snap || snap->seq != seq)
        return -1;
    int match = 0;
    for (int i = 0; i < snap->count && !match; i++) {
        const struct outcome *o = &snap->out[i];
        if (o->poison)
            match = poison != 0;
        else if (poison)
            match = o->poison_ok;
        else
            match = memcmp(o->data, data, HF_RS_DATA_BYTES) == 0;
    }
    free(snap);
    snaps[seq % SNAP_SLOTS] = NULL;
    return match;
}

int hf_model_versions(int subch, long long line)
{
    struct line_rec spare;
    const struct line_rec *rec = line_view(subch, (uint32_t)line, &spare);
    return rec->unknown ? 0 : rec->count;
}

/* Word a write of the line's first version puts on AXI, in the first placement the line may
   have; returns the number of versions, 0 when the line is unknown */
int hf_model_line_word(int subch, long long line, svBitVecVal *data, svBitVecVal *user)
{
    struct line_rec spare;
    uint8_t cw[HF_RS_CODE_BYTES];
    uint8_t wdata[HF_RS_DATA_BYTES];
    uint8_t wuser[HF_RS_CHECK_BYTES];
    uint32_t l = (uint32_t)line;
    const struct line_rec *rec = line_view(subch, l, &spare);
    int mask = placements(subch, l);
    int place_kind = (mask & PLACE_DIRECT) ? PLACE_DIRECT : mask & -mask;

    expected_codeword(&rec->cand[0], cw);
    place(cw, place_kind, hf_err_erased_device(subch, l));
    apply_injection(&rec->cand[0], cw);
    hf_rs_to_bus(cw, wdata, wuser);
    memcpy(data, wdata, sizeof wdata);
    memcpy(user, wuser, sizeof wuser);
    return rec->unknown ? 0 : rec->count;
}

int hf_model_peek(int host, int opcode, long long addr, int *subch, long long *line,
                  svBitVecVal *exp_data)
{
    int kind = opcode == HF_MODEL_OP_RD ? 0 : HF_EXP_KIND;
    int s = 0;
    uint32_t l = 0;

    memset(exp_data, 0, HF_RS_DATA_BYTES);
    int status = decode(host, (uint64_t)addr & HOST_ADDR_MASK, &s, &l);
    *subch = s;
    *line = l;
    if (status == HF_MODEL_ST_OK) {
        int need = opcode == HF_MODEL_OP_RD ? PERM_R : PERM_W;
        if (!(permission(host, s, l) & need))
            status = HF_MODEL_ST_PERM_ERR;
    }

    /* A write to a line that answers writes with an error gets HF_ST_MEM_ERR, as a request does */
    if (status == HF_MODEL_ST_OK && opcode != HF_MODEL_OP_RD) {
        const struct err_rec *err = err_find(s, l);
        if (err && err->bresp)
            status = HF_MODEL_ST_MEM_ERR;
    }
    if (status != HF_MODEL_ST_OK || opcode != HF_MODEL_OP_RD)
        return status | kind;

    /* Predict every version; versions that disagree leave the outcome open */
    struct line_rec spare;
    struct outcome out[2 * MAX_CAND];
    int cls[2 * MAX_CAND];
    int count = 0;
    const struct line_rec *rec = line_view(s, l, &spare);
    if (rec->unknown)
        return HF_MODEL_ST_OK | HF_EXP_UNKNOWN;
    if (collect_outcomes(s, l, rec, out, cls, &count))
        return HF_MODEL_ST_OK | HF_EXP_UNKNOWN;
    struct outcome first = out[0];
    int first_cls = cls[0];
    memcpy(exp_data, first.data, HF_RS_DATA_BYTES);
    if (first.poison)
        return HF_MODEL_ST_OK | HF_EXP_POISON;
    return HF_MODEL_ST_OK | HF_EXP_DATA | (first.poison_ok ? HF_EXP_POISON_OK : 0) |
           (first_cls == CLS_CORRECTED ? HF_EXP_CORRECTED : 0) |
           (first_cls == CLS_MISCORRECT ? HF_EXP_MISCORRECT : 0);
}

static int inject_covers(const struct inject *i, int subch, uint32_t line)
{
    return i->enable && i->subch == subch && i->rank == (int)(line >> 30) &&
           i->device < HF_RS_DEVICES;
}

static int inject_differs(const struct inject *a, const struct inject *b)
{
    if (a->enable != b->enable)
        return 1;
    if (!b->enable)
        return 0;
    return b->once || a->subch != b->subch || a->rank != b->rank || a->device != b->device ||
           memcmp(a->pattern, b->pattern, sizeof a->pattern) != 0;
}

/* Lose the lines of writes a port reset let go that the injection change can meet. The
   design applies the injection when it encodes the write, which for a write still queued
   at the reset, or the write-back of a partial write, can come after the commit. */
static void lose_retiring_lines(const struct inject *before)
{
    for (int h = 0; h < MAX_HOSTS; h++) {
        int kept = 0;
        for (int i = 0; i < lost_count[h]; i++) {
            struct lost_line entry = lost_lines[h][i];
            if (inject_covers(before, entry.subch, entry.line) ||
                inject_covers(&inject, entry.subch, entry.line)) {
                trace(entry.subch, entry.line, "injection changed before host %d's reset retired",
                      h);
                hf_model_line_lost(entry.subch, entry.line);
            } else {
                lost_lines[h][kept++] = entry;
            }
        }
        lost_count[h] = kept;
    }
}

void hf_model_set_inject(int enable, int once, int subch, int rank, int device, long long pattern)
{
    struct inject before = inject;
    inject.enable = enable != 0;
    inject.once = once != 0;
    inject.subch = subch;
    inject.rank = rank;
    inject.device = device;
    inject.fired = 0;
    memcpy(inject.pattern, &pattern, sizeof inject.pattern);
    if (inject_differs(&before, &inject)) {
        inject_history[inject_epoch % INJECT_HISTORY] = before;
        inject_epoch++;
        lose_retiring_lines(&before);
    }
}

int hf_model_inject_fired(void)
{
    return inject.fired;
}

/* Note the outcome of an extent command for its event */
static int ext_outcome(int op, int ext, int result, int why, int reasons)
{
    last_ext.issued = 1;
    last_ext.op = op & 3;
    last_ext.target = ext & EXT_INDEX_MASK;
    last_ext.why = result == HF_MODEL_EXT_REFUSED ? why : HF_MODEL_EXT_WHY_STATE;
    last_ext.reasons = result == HF_MODEL_EXT_OK ? 0 : reasons;
    last_ext.hosts = 0;
    return result;
}

/* Ownership changes when the command is taken; the extent stays changing until the testbench
   has seen the command finish, and a request that meets it then may see either side */
int hf_model_ext_cmd_key(int op, int ext, int owner, int share, int key_id)
{
    if (ext < 0 || ext >= MAX_SUBCH * SLOTS_PER_SUBCH)
        return ext_outcome(op, ext, HF_MODEL_EXT_REFUSED, HF_MODEL_EXT_WHY_STATE, 1);
    if (release_running || key_running)
        return ext_outcome(op, ext, HF_MODEL_EXT_BUSY, HF_MODEL_EXT_WHY_STATE, 1);
    struct extent *e = &extents[ext];
    int hosts = share & ((1 << num_hosts) - 1);
    int ok = ext / SLOTS_PER_SUBCH < num_subch;
    switch (op) {
    case HF_MODEL_EXT_ADD:
        ok = ok && e->state == EXT_FREE && owner >= 0 && owner < num_hosts;
        break;
    case HF_MODEL_EXT_SHARE:
        ok = ok && e->state == EXT_FREE && hosts != 0;
        break;
    case HF_MODEL_EXT_RELEASE:
        /* A release that timed out may be run again */
        ok = ok && e->state != EXT_FREE;
        break;
    default:
        ok = 0;
    }

    /* An add names key ID 0 or a valid key ID of the new owner, a share key ID 0 or any valid
       one. Without encryption the field is ignored. */
    int id = encrypt_en && (op == HF_MODEL_EXT_ADD || op == HF_MODEL_EXT_SHARE)
                 ? key_id & KEY_ID_MASK
                 : 0;
    int why = HF_MODEL_EXT_WHY_STATE;
    if (id != 0 && !keys[id].valid)
        why = HF_MODEL_EXT_WHY_KEY_INVALID;
    else if (id != 0 && op == HF_MODEL_EXT_ADD && keys[id].owner != owner)
        why = HF_MODEL_EXT_WHY_KEY_OWNER;
    int reasons = (ok ? 0 : 1) | (why != HF_MODEL_EXT_WHY_STATE ? 1 << why : 0);
    if (reasons != 0)
        return ext_outcome(op, ext, HF_MODEL_EXT_REFUSED, why, reasons);

    before[ext] = *e;
    changing[ext] = 1;
    if (op == HF_MODEL_EXT_ADD) {
        e->state = EXT_OWNED;
        e->owner = (uint8_t)owner;
        e->share_mask = 0;
        e->key_id = (uint8_t)id;
    } else if (op == HF_MODEL_EXT_SHARE) {
        e->state = EXT_SHARED;
        e->owner = 0;
        e->share_mask = (uint8_t)hosts;
        e->key_id = (uint8_t)id;
    } else {
        /* A retry revokes nothing, so it starts no new run of refused writes */
        if (e->state != EXT_RELEASING)
            releases[ext]++;
        e->state = EXT_RELEASING;
        release_running = 1;
    }
    if (op != HF_MODEL_EXT_RELEASE && id != 0)
        keys[id].extents++;
    return ext_outcome(op, ext, HF_MODEL_EXT_OK, HF_MODEL_EXT_WHY_STATE, 0);
}

int hf_model_ext_cmd(int op, int ext, int owner, int share)
{
    return hf_model_ext_cmd_key(op, ext, owner, share, 0);
}

/* A completed release frees the extent and its hold on the key ID */
void hf_model_ext_settled(int ext, int timed_out)
{
    if (ext < 0 || ext >= MAX_SUBCH * SLOTS_PER_SUBCH)
        return;
    struct extent *e = &extents[ext];
    changing[ext] = 0;
    if (e->state == EXT_RELEASING) {
        release_running = 0;
        if (!timed_out) {
            if (e->key_id != 0 && keys[e->key_id].extents > 0)
                keys[e->key_id].extents--;
            e->state = EXT_FREE;
            e->owner = 0;
            e->share_mask = 0;
            e->key_id = 0;
        }
    }
}

/* EVQ_HEAD1 of the HF_EV_EXT_ERR event of the last extent command, with its info in head0;
   0 when the command was taken, since its other events come at its end */
int hf_model_ext_event(int *head0)
{
    *head0 = 0;
    if (!last_ext.issued || last_ext.reasons == 0)
        return 0;
    *head0 = last_ext.op << 16 | last_ext.why << 13 | last_ext.target;
    return (int)(0x80000000u | (uint32_t)((last_ext.target >> 10) & 7) << 4 | HF_MODEL_EV_EXT_ERR);
}

/* Every reason that refuses the last extent command, bit why set for each; bit 0 for the
   extent's state, the subchannel, the operation or busy */
int hf_model_ext_reasons(void)
{
    return last_ext.reasons;
}

int hf_model_ext_key(int ext)
{
    return ext >= 0 && ext < MAX_SUBCH * SLOTS_PER_SUBCH ? extents[ext].key_id : -1;
}

/* Build with or without inline encryption, from a flag or from BUILD bit 3 */
void hf_model_set_encrypt(int enable)
{
    encrypt_en = enable != 0;
}

void hf_model_set_build(int build)
{
    encrypt_en = (build >> 3) & 1;
}

int hf_model_encrypt(void)
{
    return encrypt_en;
}

/* Key command as the commit starts it. Busy is judged first, because it refuses the command at
   the commit; the other reasons refuse it when it runs, and the lowest code is reported.
   blocked tells the model what it cannot see: the partition load after reset, or an extent
   command started by the same commit. Returns the reason, 0 when carried out, or -1 without
   encryption. */
int hf_model_key_cmd(int op, int key_id, int owner, const svBitVecVal *k1, const svBitVecVal *k2,
                     int blocked)
{
    if (!encrypt_en)
        return -1;
    int id = key_id & KEY_ID_MASK;
    op &= 1;
    int reasons = 0;
    if (id == 0)
        reasons |= 1 << HF_MODEL_KEY_WHY_ZERO;
    if (id != 0 && keys[id].extents != 0)
        reasons |= 1 << HF_MODEL_KEY_WHY_IN_USE;
    if (blocked || release_running || key_running)
        reasons |= 1 << HF_MODEL_KEY_WHY_BUSY;
    if (op == HF_MODEL_KEY_LOAD && (owner < 0 || owner >= num_hosts))
        reasons |= 1 << HF_MODEL_KEY_WHY_OWNER;

    int why = HF_MODEL_KEY_WHY_DONE;
    if (reasons & (1 << HF_MODEL_KEY_WHY_BUSY))
        why = HF_MODEL_KEY_WHY_BUSY;
    else
        for (int w = HF_MODEL_KEY_WHY_OWNER; w > HF_MODEL_KEY_WHY_DONE; w--)
            if (reasons & (1 << w))
                why = w;

    last_key.issued = 1;
    last_key.op = op;
    last_key.target = id;
    last_key.why = why;
    last_key.reasons = reasons;
    last_key.hosts = 0;

    /* A busy refusal leaves the status of the running command alone */
    if (why == HF_MODEL_KEY_WHY_BUSY) {
        key_error = 1;
        return why;
    }
    key_error = why != HF_MODEL_KEY_WHY_DONE;
    key_done = key_error;
    if (key_error)
        return why;

    struct key_rec *k = &keys[id];
    if (op == HF_MODEL_KEY_LOAD) {
        k->valid = 1;
        k->owner = (uint8_t)owner;
        memcpy(k->k1, k1, sizeof k->k1);
        memcpy(k->k2, k2, sizeof k->k2);
        last_key.hosts = 1 << owner;
    } else {
        k->valid = 0;
        k->owner = 0;
        memset(k->k1, 0, sizeof k->k1);
        memset(k->k2, 0, sizeof k->k2);
    }
    key_running = 1;
    return why;
}

/* The testbench has seen the taken key command end */
void hf_model_key_settled(void)
{
    if (key_running) {
        key_running = 0;
        key_done = 1;
    }
}

/* EVQ_HEAD1 of the HF_EV_KEY_CMD event of the last key command, with its info in head0 */
int hf_model_key_event(int *head0)
{
    *head0 = 0;
    if (!last_key.issued)
        return 0;
    *head0 = last_key.target | last_key.op << 8 | last_key.why << 12;
    return (int)(0x80000000u | (uint32_t)(last_key.hosts & 0xff) << 16 | HF_MODEL_EV_KEY_CMD);
}

/* Every reason that applies to the last key command, bit why set for each */
int hf_model_key_reasons(void)
{
    return last_key.reasons;
}

int hf_model_key_status(void)
{
    if (!encrypt_en)
        return 0;
    int busy = key_running || release_running;
    int why = last_key.issued ? last_key.why : 0;
    return busy | key_done << 1 | key_error << 2 | why << 4;
}

/* KEY_INFO[k]; key ID 0 holds no key and reads as zero */
int hf_model_key_info(int key_id)
{
    if (!encrypt_en || key_id <= 0 || key_id >= HF_MODEL_KEY_IDS)
        return 0;
    const struct key_rec *k = &keys[key_id];
    return k->valid | k->owner << 8 | k->extents << 16;
}

int hf_model_ext_state(int ext)
{
    return ext >= 0 && ext < MAX_SUBCH * SLOTS_PER_SUBCH ? extents[ext].state : -1;
}

int hf_model_last_undo(void)
{
    return last_undo;
}

/* Take back a write that a release refused. The refused writes of a run are its last ones, so
   the line goes back to the versions before the earliest of them. Writes of the run that were
   applied after an earlier refusal was taken back are refused as well, so the line is restored
   again at every refusal. The write's own pending entry is dropped, and the pending list of the
   line is kept. */
void hf_model_undo(int id)
{
    int created;
    if (id < 0 || id >= undo_count)
        return;
    const struct undo_rec *u = &undo_log[id];
    struct line_rec *rec = line_get((int)(u->key >> 32), (uint32_t)u->key);
    trace((int)(u->key >> 32), (uint32_t)u->key, "write seq %lld refused and taken back", u->seq);
    int32_t *link = &rec->first;
    int32_t prev = 0;
    while (*link) {
        int32_t index = *link - 1;
        if (pend[index].seq == u->seq) {
            *link = pend[index].next;
            if (rec->last == index + 1)
                rec->last = prev;
            pend_release(index);
            break;
        }
        prev = index + 1;
        link = &pend[index].next;
    }

    /* A write refused by an add may precede served writes, and a refusal may arrive after a
       later owner has written the line. Neither can be taken back exactly. */
    struct run_rec *r = (struct run_rec *)table_slot(&undone, u->key, &created);
    if (created || u->add_race || u->run != r->run) {
        rec->unknown = 1;
        return;
    }
    if (id < r->first)
        r->first = id;
    const struct undo_rec *earliest = &undo_log[r->first];

    /* Contents lost after the earliest refused write dropped the pending writes the saved
       versions need, so they stay lost */
    if (rec->lost_seq >= earliest->seq) {
        rec->unknown = 1;
        return;
    }
    rec->unknown = earliest->old.unknown;
    rec->maybe_poison = earliest->old.maybe_poison;
    rec->count = earliest->old.count;
    memcpy(rec->cand, earliest->old.cand, sizeof rec->cand);
}

/* Take back a request beat that the port discarded at a port reset or after a protocol
   error. The beat never reaches memory, so a write is removed from the line's pending writes
   and the line gets back its versions from before it, and a read or merge read is no longer
   expected on the port. A write that is not the line's newest pending write, or whose line was
   lost after it, cannot be taken back exactly and leaves the line unknown. */
void hf_model_withdraw(int opcode, int subch, long long line, long long seq, int undo)
{
    struct port_rec *a = port_get(subch, (uint32_t)line);
    if (opcode != HF_MODEL_OP_WR && a->host_reads > 0)
        a->host_reads--;
    if (a->stale_reads > a->host_reads)
        a->stale_reads = a->host_reads;
    if (opcode == HF_MODEL_OP_RD)
        return;
    struct line_rec *rec = line_get(subch, (uint32_t)line);
    trace(subch, (uint32_t)line, "write seq %lld discarded by the port", seq);
    int exact = undo >= 0 && undo < undo_count && undo_log[undo].seq == seq &&
                rec->lost_seq < seq;
    int32_t *link = &rec->first;
    int32_t prev = 0;
    int32_t found = 0;
    while (*link) {
        int32_t index = *link - 1;
        if (pend[index].seq == seq) {
            found = index + 1;
            exact = exact && pend[index].next == 0;
            *link = pend[index].next;
            if (rec->last == index + 1)
                rec->last = prev;
            pend_release(index);
            break;
        }
        prev = index + 1;
        link = &pend[index].next;
    }
    if (!found && !rec->unknown)
        exact = 0;
    if (!exact) {
        pend_drop(rec);
        rec->unknown = 1;
        rec->lost_seq = next_seq;
        return;
    }
    const struct line_rec *old = &undo_log[undo].old;
    rec->unknown = old->unknown;
    rec->maybe_poison = old->maybe_poison;
    rec->maybe_clean = old->maybe_clean;
    rec->count = old->count;
    rec->full_seq = old->full_seq;
    rec->full_host = old->full_host;
    memcpy(rec->cand, old->cand, sizeof rec->cand);
}

void hf_model_line_lost(int subch, long long line)
{
    struct line_rec *rec = line_get(subch, (uint32_t)line);
    trace(subch, (uint32_t)line, "contents lost");

    /* Allow the write that was let go, and every other write of the line still in flight, to
       reach the port once. A later full write makes the line known again before those land.
       Host reads already expected on the line may now find a correction and leave a demand
       record. */
    int in_flight = 0;
    for (int32_t index = rec->first; index; index = pend[index - 1].next)
        in_flight += !pend[index - 1].landed;
    pend_drop(rec);
    rec->unknown = 1;
    rec->lost_seq = next_seq;
    struct port_rec *a = port_get(subch, (uint32_t)line);
    a->stray += in_flight > 0 ? in_flight : 1;
    if (a->maybe_due < a->host_reads)
        a->maybe_due = a->host_reads;
}

/* A timed-out write that is stored keeps its place among its host's writes to the line, so a
   later full write of the host decides the line whatever became of the timed-out one */
void hf_model_write_timeout(int host, int subch, long long line, long long seq)
{
    struct line_rec *rec = (struct line_rec *)table_find(&lines, line_key(subch, (uint32_t)line));
    if (rec && !rec->unknown && rec->full_host == host && rec->full_seq > seq) {
        trace(subch, (uint32_t)line, "write seq %lld timed out behind full write seq %lld", seq,
              rec->full_seq);
        return;
    }
    hf_model_line_lost(subch, line);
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

int hf_mem_read(int subch, long long line, int id, svBitVecVal *data, svBitVecVal *user)
{
    uint8_t cw[HF_RS_CODE_BYTES];
    uint8_t wdata[HF_RS_DATA_BYTES];
    uint8_t wuser[HF_RS_CHECK_BYTES];

    stored_word(subch, (uint32_t)line, cw);
    apply_faults(subch, (uint32_t)line, cw);
    hf_rs_to_bus(cw, wdata, wuser);
    memcpy(data, wdata, sizeof wdata);
    memcpy(user, wuser, sizeof wuser);
    follow_read(subch, (uint32_t)line, id >= HF_MODEL_BG_ARID_FIRST);
    const struct err_rec *err = err_find(subch, (uint32_t)line);
    return err && err->rresp ? HF_AXI_RESP_SLVERR : HF_AXI_RESP_OKAY;
}

int hf_mem_write(int subch, long long line, int id, const svBitVecVal *data,
                 const svBitVecVal *user)
{
    uint8_t wdata[HF_RS_DATA_BYTES];
    uint8_t wuser[HF_RS_CHECK_BYTES];
    uint8_t got[HF_RS_CODE_BYTES];
    int created;
    int resp = HF_AXI_RESP_OKAY;

    /* Decide the response first, so the model knows whether the line changes */
    struct err_rec *err = (struct err_rec *)table_find(&errors, line_key(subch, (uint32_t)line));
    if (err && (err->bresp || (err->bresp_background && id >= HF_MODEL_BG_AWID_FIRST))) {
        resp = HF_AXI_RESP_SLVERR;
    } else if (err && err->bresp_once) {
        err->bresp_once = 0;
        err->once_fired++;
        resp = HF_AXI_RESP_SLVERR;
    } else if (err && err->bresp_count != 0) {
        if (err->bresp_skip > 0) {
            err->bresp_skip--;
        } else {
            if (err->bresp_count > 0)
                err->bresp_count--;
            resp = HF_AXI_RESP_SLVERR;
        }
    }
    memcpy(wdata, data, sizeof wdata);
    memcpy(wuser, user, sizeof wuser);
    hf_rs_from_bus(wdata, wuser, got);
    follow_write(subch, (uint32_t)line, id >= HF_MODEL_BG_AWID_FIRST, got,
                 resp == HF_AXI_RESP_OKAY);
    if (resp != HF_AXI_RESP_OKAY)
        return resp;

    struct mem_rec *m = (struct mem_rec *)table_slot(&memory, line_key(subch, (uint32_t)line), &created);
    memcpy(m->data, wdata, sizeof m->data);
    memcpy(m->user, wuser, sizeof m->user);
    return HF_AXI_RESP_OKAY;
}

void hf_model_set_fault(int subch, int rank, int device, int mode, long long pattern)
{
    if (num_faults >= MAX_FAULTS) {
        fprintf(stderr, "hf_model: fault table full\n");
        return;
    }
    struct fault *f = &faults[num_faults++];
    fault_epoch++;
    f->subch = subch;
    f->rank = rank;
    f->device = device;
    f->mode = mode;
    memcpy(f->pattern, &pattern, sizeof f->pattern);
}

void hf_model_clear_faults(void)
{
    fault_epoch++;
    num_faults = 0;
}

void hf_model_set_resp_err(int subch, long long line, int rresp, int bresp)
{
    int created;
    struct err_rec *err = (struct err_rec *)table_slot(&errors, line_key(subch, (uint32_t)line), &created);
    err->rresp = (uint8_t)(rresp != 0);
    err->bresp = (uint8_t)(bresp != 0);
}

/* Physical word a version is stored as in one placement, stored errors included */
static void placed_word(const struct version *v, int place_kind, int dev,
                        uint8_t w[HF_RS_CODE_BYTES])
{
    expected_codeword(v, w);
    place(w, place_kind, dev);
    apply_injection(v, w);
}

/* Compare two physical words; in the spared placement the failed device holds nothing */
static int same_word(const uint8_t *a, const uint8_t *b, int place_kind, int dev)
{
    for (int d = 0; d < HF_RS_DEVICES; d++) {
        if (place_kind == PLACE_SPARED && d == dev)
            continue;
        if (memcmp(a + HF_RS_DEVICE_BYTES * d, b + HF_RS_DEVICE_BYTES * d, HF_RS_DEVICE_BYTES))
            return 0;
    }
    return 1;
}

/* Whether the word is what a write of the version stores: its codeword with its own stored
   errors, or for a poisoned version the poison marking under them */
static int word_matches(int subch, uint32_t line, const struct version *v, int place_kind,
                        const uint8_t got[HF_RS_CODE_BYTES])
{
    uint8_t want[HF_RS_CODE_BYTES];
    uint8_t clean[HF_RS_CODE_BYTES];
    uint8_t rem[HF_RS_CHECK_BYTES];
    int dev = hf_err_erased_device(subch, line);

    if (v->poison) {
        memcpy(clean, got, sizeof clean);
        apply_injection(v, clean);
        unplace(clean, place_kind, dev);
        hf_rs_remainder(clean, rem);
        return is_mark(rem, checked_bytes(place_kind));
    }
    placed_word(v, place_kind, dev, want);
    return same_word(want, got, place_kind, dev);
}

/* Keep the data bytes that a poisoned write really stored. Any data passes under the poison
   marking, but a read through a device that returns the same garbage every time sees the
   stored bytes, and a rewrite of the garbage read makes the line read with the bare marking. */
static void keep_written_data(int subch, uint32_t line, struct version *v, int place_kind,
                              const uint8_t got[HF_RS_CODE_BYTES])
{
    uint8_t clean[HF_RS_CODE_BYTES];
    if (!v->poison)
        return;
    memcpy(clean, got, sizeof clean);
    apply_injection(v, clean);
    unplace(clean, place_kind, hf_err_erased_device(subch, line));
    memcpy(v->data, clean, HF_RS_DATA_BYTES);
}

/* Whether the stored word matches one version in one placement */
static int line_matches(int subch, uint32_t line, const struct line_rec *rec,
                        const struct version *v, int place_kind, const uint8_t got[HF_RS_CODE_BYTES])
{
    uint8_t want[HF_RS_CODE_BYTES];
    uint8_t clean[HF_RS_CODE_BYTES];
    uint8_t rem[HF_RS_CHECK_BYTES];
    uint8_t out[HF_RS_DATA_BYTES];
    int dev = hf_err_erased_device(subch, line);
    int checked = checked_bytes(place_kind);

    if (word_matches(subch, line, v, place_kind, got))
        return 1;

    /* Accept a scrub's rewrite: clean, or with the poison marking */
    if (!v->poison && v->injected && rec->maybe_clean) {
        struct version cleaned = *v;
        cleaned.injected = 0;
        memset(cleaned.inj, 0, sizeof cleaned.inj);
        placed_word(&cleaned, place_kind, dev, want);
        if (same_word(want, got, place_kind, dev))
            return 1;
    }
    memcpy(clean, got, sizeof clean);
    unplace(clean, place_kind, dev);
    hf_rs_remainder(clean, rem);
    if (is_mark(rem, checked) && !v->poison) {
        int cls = classify_in(subch, line, v, place_kind, out, NULL);
        if (rec->maybe_poison || cls == CLS_UNCORR || cls == CLS_AXI_ERR)
            return 1;
    }
    return 0;
}

/* Compare one stored line with the model */
static int check_line(int subch, uint32_t line, int *checked, int *reported)
{
    uint8_t want[HF_RS_CODE_BYTES];
    uint8_t got[HF_RS_CODE_BYTES];
    struct line_rec spare;

    const struct err_rec *err = err_find(subch, line);
    if (err && err->bresp)
        return 0;
    const struct line_rec *rec = line_view(subch, line, &spare);
    if (rec->unknown)
        return 0;
    stored_word(subch, line, got);
    (*checked)++;

    /* Accept any version the line may hold, in any placement it may have */
    int mask = placements(subch, line);
    for (int c = 0; c < rec->count; c++)
        for (int p = PLACE_DIRECT; p <= PLACE_SPARED; p <<= 1)
            if ((mask & p) && line_matches(subch, line, rec, &rec->cand[c],
                                           p, got))
                return 0;

    if ((*reported)++ < MAX_REPORTS) {
        int p = (mask & PLACE_DIRECT) ? PLACE_DIRECT : PLACE_SPARED;
        placed_word(&rec->cand[0], p, hf_err_erased_device(subch, line), want);
        printf("hf_model: memory mismatch subch %d line 0x%08x (%d versions%s%s): stored", subch,
               line, rec->count, rec->cand[0].poison ? ", first poisoned" : "",
               mask == PLACE_SPARED ? ", spared" : mask == PLACE_DIRECT ? "" : ", either placement");
        for (int i = HF_RS_CODE_BYTES - 1; i >= 0; i--)
            printf("%02x", got[i]);
        printf(" expected ");
        for (int i = HF_RS_CODE_BYTES - 1; i >= 0; i--)
            printf("%02x", want[i]);
        printf("\n");
    }
    return 1;
}

/* Check a run of lines of one rank, including lines no one has written */
int hf_model_check_lines(int subch, long long first, int count, int *checked)
{
    int failed = 0;
    int reported = 0;
    *checked = 0;
    for (int i = 0; i < count; i++)
        failed += check_line(subch, (uint32_t)(first + i), checked, &reported);
    return failed;
}

/* Errors a line holds in the memory model, XORed into one device of the stored word. Every
   version the model keeps for the line takes the same errors. */
void hf_model_corrupt(int subch, long long line, int device, long long pattern)
{
    uint8_t cw[HF_RS_CODE_BYTES];
    uint8_t bytes[HF_RS_DEVICE_BYTES];
    int created;
    uint32_t l = (uint32_t)line;

    if (device < 0 || device >= HF_RS_DEVICES)
        return;
    memcpy(bytes, &pattern, sizeof bytes);
    stored_word(subch, l, cw);
    for (int b = 0; b < HF_RS_DEVICE_BYTES; b++)
        cw[HF_RS_DEVICE_BYTES * device + b] ^= bytes[b];
    struct mem_rec *m = (struct mem_rec *)table_slot(&memory, line_key(subch, l), &created);
    hf_rs_to_bus(cw, m->data, m->user);

    struct line_rec *rec = line_get(subch, l);
    for (int c = 0; c < rec->count; c++) {
        rec->cand[c].injected = 1;
        for (int b = 0; b < HF_RS_DEVICE_BYTES; b++)
            rec->cand[c].inj[HF_RS_DEVICE_BYTES * device + b] ^= bytes[b];
    }
}

/* Answer every scrub and sparing write of a line with SLVERR, or none again; host writes of
   the line are not affected */
void hf_model_set_background_write_err(int subch, long long line, int enable)
{
    int created;
    struct err_rec *err =
        (struct err_rec *)table_slot(&errors, line_key(subch, (uint32_t)line), &created);
    err->bresp_background = (uint8_t)(enable != 0);
}

/* Answer the next write of a line with SLVERR and leave the line as it was */
void hf_model_set_write_err_once(int subch, long long line)
{
    int created;
    struct err_rec *err =
        (struct err_rec *)table_slot(&errors, line_key(subch, (uint32_t)line), &created);
    err->bresp_once = 1;
}

/* Let the next skip writes of a line through, then answer count writes with SLVERR, or every
   later write while count is negative */
void hf_model_set_write_err_after(int subch, long long line, int skip, int count)
{
    int created;
    struct err_rec *err =
        (struct err_rec *)table_slot(&errors, line_key(subch, (uint32_t)line), &created);
    err->bresp_skip = skip;
    err->bresp_count = count;
}

int hf_model_write_err_fired(int subch, long long line)
{
    const struct err_rec *err = err_find(subch, (uint32_t)line);
    return err ? err->once_fired : 0;
}

/* Record kind of a read outcome */
static int record_of(int cls)
{
    static const int how[] = {HF_READ_CLEAN,  HF_READ_CORRECTED, HF_READ_POISON,
                              HF_READ_UNCORR, HF_READ_AXI_ERR,   HF_READ_CORRECTED,
                              -1};
    return how[cls];
}

static void follow_error(const char *what, int subch, uint32_t line)
{
    if (follow_errors++ < MAX_REPORTS)
        printf("hf_model: subch %d line 0x%08x: %s\n", subch, line, what);
}

/* Versions the memory holds now, which are those before the oldest host write that has not
   yet reached the port */
static struct pending *first_unlanded(const struct line_rec *rec)
{
    for (int32_t index = rec->first; index; index = pend[index - 1].next)
        if (!pend[index - 1].landed)
            return &pend[index - 1];
    return NULL;
}

static struct version *held_versions(struct line_rec *rec, uint8_t **count, int *unknown)
{
    struct pending *p = first_unlanded(rec);
    if (p) {
        *count = &p->count;
        *unknown = p->unknown || rec->unknown;
        return p->cand;
    }
    *count = &rec->count;
    *unknown = rec->unknown;
    return rec->cand;
}

/* Land the oldest host write whose result the word is; 0 if the word is no host write */
static int host_write_lands(int subch, uint32_t line, struct line_rec *rec,
                            const uint8_t got[HF_RS_CODE_BYTES])
{
    int mask = placements(subch, line);
    for (int32_t index = rec->first; index; index = pend[index - 1].next) {
        struct pending *p = &pend[index - 1];
        if (p->landed)
            continue;
        struct version *after = p->next ? pend[p->next - 1].cand : rec->cand;
        int count = p->next ? pend[p->next - 1].count : rec->count;

        /* A write whose result the model lost can be any word */
        if (p->next ? pend[p->next - 1].unknown : rec->unknown) {
            p->landed = 1;
            return 1;
        }
        for (int c = 0; c < count; c++) {
            for (int place_kind = PLACE_DIRECT; place_kind <= PLACE_SPARED; place_kind <<= 1) {
                if ((mask & place_kind) && word_matches(subch, line, &after[c], place_kind, got)) {
                    keep_written_data(subch, line, &after[c], place_kind, got);
                    p->landed = 1;
                    return 1;
                }
            }
        }
    }
    return 0;
}

/* A write of a host whose port was reset can land after the model let it go. The line then
   holds one of several versions of which the write is one, or the write stores again what
   the line holds already. */
static int lost_write_lands(int subch, uint32_t line, struct line_rec *rec,
                            const struct port_rec *a, const uint8_t got[HF_RS_CODE_BYTES])
{
    uint8_t *count;
    int unknown;
    int mask = placements(subch, line);
    const struct version *held = held_versions(rec, &count, &unknown);
    if (*count < 2 && !a->lost)
        return 0;
    for (int c = 0; c < *count; c++)
        for (int place_kind = PLACE_DIRECT; place_kind <= PLACE_SPARED; place_kind <<= 1)
            if ((mask & place_kind) && word_matches(subch, line, &held[c], place_kind, got))
                return 1;
    return 0;
}

/* Markings the ports have not shown yet */

/* The model marks a device when it takes the record of a host read, at the request. The
   design marks it when its error manager takes the record, after the read has returned, and
   never if a port reset removed the read first. A background read of the rank can therefore
   use the normal layout until the ports show the design in the degraded one: a read that
   would need a write-back only in the normal layout ends without one, or a line of the rank
   is written back spared. */
static int marking_open(int subch, uint32_t line)
{
    int rank = (int)(line >> 30);
    if (subch < 0 || subch >= MAX_SUBCH || hf_err_erased_device(subch, line) < 0)
        return 0;
    if (!mark_seen[subch][rank]) {
        mark_seen[subch][rank] = 1;
        mark_open[subch][rank] = 1;
    }
    return mark_open[subch][rank];
}

static void marking_shown(int subch, uint32_t line)
{
    if (subch >= 0 && subch < MAX_SUBCH)
        mark_open[subch][line >> 30] = 0;
}

/* Decode one version as a background read finds it, with device dev erased */
static void decode_read(int subch, uint32_t line, const struct version *v, int place_kind,
                        int dev, struct bg_read *r)
{
    struct read_report report;
    memset(r, 0, sizeof *r);
    r->cls = (uint8_t)classify_as(subch, line, v, place_kind, dev, r->out, &report);
    r->failed_only = (uint8_t)report.failed_only;
    for (int d = 0; d < HF_RS_DEVICES; d++)
        r->count[d] = (uint8_t)report.dev_count[d];
}

static int read_needs_write(const struct bg_read *r)
{
    int how = record_of(r->cls);
    return (how == HF_READ_CORRECTED && !r->failed_only) || how == HF_READ_UNCORR ||
           how == HF_READ_AXI_ERR;
}

/* Report the record of a background read, which has no host */
static void report_read(int subch, uint32_t line, const struct port_rec *a,
                        const struct bg_read *r)
{
    int count[HF_RS_DEVICES];
    int how = record_of(r->cls);
    for (int d = 0; d < HF_RS_DEVICES; d++)
        count[d] = r->count[d];
    count_record(subch, how);

    int source = a->read_demand ? HF_SRC_DEMAND : HF_SRC_BACKGROUND;
    hf_err_record(-1, subch, line, how, count, r->failed_only, source);
}

/* Expect the AR of a host read. A read whose record the model cannot predict, because the
   line holds several versions or may be stored in either placement, may leave a demand record
   that the model's own record does not. So may a read while the marking of its rank is open,
   because the design may still decode it in the normal layout, where a correction on the
   failed device is not on the failed group. */
static void expect_host_read(int subch, uint32_t line)
{
    struct line_rec spare;
    struct bg_read model_read;
    struct bg_read normal_read;
    int count[HF_RS_DEVICES];
    int failed_only;
    struct port_rec *a = port_get(subch, line);

    note_fault_change(a);
    a->host_reads++;
    if (!hf_err_scrub_present())
        return;
    if (hf_model_read_record(subch, line, count, &failed_only) < 0) {
        a->maybe_due++;
        return;
    }
    if (!marking_open(subch, line) || !(placements(subch, line) & PLACE_DIRECT))
        return;
    const struct line_rec *rec = line_view(subch, line, &spare);
    if (rec->unknown || rec->count != 1)
        return;
    decode_read(subch, line, &rec->cand[0], PLACE_DIRECT, hf_err_erased_device(subch, line),
                &model_read);
    decode_read(subch, line, &rec->cand[0], PLACE_DIRECT, -1, &normal_read);
    if (!read_needs_write(&model_read) && read_needs_write(&normal_read))
        a->maybe_due++;
}

/* Give a scrub read its reason: a demand record due at its AR, or a line the patrol allowed at
   its AR. A read that sparing may own is attributed only when it ends, and must not take a
   demand record that a later host read left. */
static void attribute(int subch, uint32_t line, struct port_rec *a)
{
    follow[subch][HF_FOLLOW_SCRUB_READS]++;
    if ((a->due > 0 || a->maybe_due > 0) && a->due_at_read) {
        if (a->due > 0)
            a->due--;
        else
            a->maybe_due--;
        a->kind = BG_DEMAND;
        follow[subch][HF_FOLLOW_DEMAND_SCRUBS]++;
    } else if (a->patrol_ok) {
        if (line >= patrol_next[subch])
            patrol_next[subch] = line + 1;
        a->kind = BG_PATROL;
        follow[subch][HF_FOLLOW_PATROL_SCRUBS]++;
    } else {
        a->kind = BG_STRAY;
        follow[subch][HF_FOLLOW_STRAY]++;
    }
}

/* End a background read that wrote nothing. A read decoded in both layouts took the one that
   needs no write-back, which shows the marking when only the normal layout needed one. */
static void close_quiet(int subch, uint32_t line, struct port_rec *a)
{
    if (!a->open)
        return;
    a->open = 0;
    if (a->either) {
        int pick = !read_needs_write(&a->read[0]) ? 0 : !read_needs_write(&a->read[1]) ? 1 : -1;
        a->either = 0;
        if (pick < 0) {
            follow_error("background read that needed a write-back in either layout ended without one",
                         subch, line);
            pick = 0;
        } else if (pick == 0 && read_needs_write(&a->read[1])) {
            marking_shown(subch, line);
        }
        report_read(subch, line, a, &a->read[pick]);
    } else if (a->need_write) {
        follow_error("background read that needed a write-back ended without one", subch, line);
    }
    if (a->kind == BG_OPEN)
        attribute(subch, line, a);
}

/* Report a background read as the line stands and note what its write-back may be. Patrol
   reads reach the port in pointer order but their sequences end in any order, and a read
   that sparing may own is attributed only when it ends, so the patrol is judged at the AR. */
static void read_background(int subch, uint32_t line, struct port_rec *a)
{
    struct line_rec spare;
    uint8_t *count;
    int unknown;

    close_quiet(subch, line, a);
    int mask = hf_err_layouts(subch, line);
    a->may_spare = mask == (PLACE_DIRECT | PLACE_SPARED) && !a->spared;

    /* A scrub read with a demand record due is taken for that demand scrub, but a read that
       sparing may own counts as a sparing read. Decide it now, because the record may be
       reported only at the write-back, after the demand record was taken. */
    a->read_demand = (uint8_t)(!a->may_spare && a->due > 0);
    a->place = placements(subch, line) == PLACE_SPARED ? PLACE_SPARED : PLACE_DIRECT;
    a->need_write = 0;
    a->either = 0;
    a->kind = BG_OPEN;
    a->open = 1;
    a->host_between = 0;
    a->patrol_ok = (uint8_t)(patrol_on && line >= patrol_next[subch]);
    a->due_at_read = (uint8_t)(a->due > 0 || a->maybe_due > 0);
    a->inject_epoch = inject_epoch;

    struct line_rec *rec = (struct line_rec *)line_view(subch, line, &spare);
    struct version *held = held_versions(rec, &count, &unknown);
    int ambiguous = unknown || *count != 1;
    a->read_known = !ambiguous;
    trace(subch, line, "background read of %d versions%s", *count, unknown ? ", unknown" : "");
    if (ambiguous) {
        count_record(subch, -1);
    } else {
        /* Keep what the read found, since a marking before the write-back changes the decode */
        decode_read(subch, line, &held[0], a->place, hf_err_erased_device(subch, line),
                    &a->read[0]);
        if (a->place == PLACE_DIRECT && marking_open(subch, line)) {
            decode_read(subch, line, &held[0], PLACE_DIRECT, -1, &a->read[1]);
            a->either = memcmp(&a->read[0], &a->read[1], sizeof a->read[0]) != 0;
        }
        if (!a->either) {
            report_read(subch, line, a, &a->read[0]);
            a->need_write = (uint8_t)read_needs_write(&a->read[0]);
        }
    }

    /* A read that sparing cannot own is a scrub from the start */
    if (!a->may_spare) {
        attribute(subch, line, a);
        if (!a->need_write && !a->either && !ambiguous)
            a->open = 0;
    }
}

/* Take the AR of a read that a map commit moved; 0 if no such read may use the line */
static int moved_take(int subch, uint32_t line)
{
    uint64_t key = line_key(subch, line);
    for (int i = 0; i < moved_count; i++) {
        for (int k = 0; k < moved[i].count; k++) {
            if (moved[i].keys[k] != key)
                continue;
            trace(subch, line, "AR of read seq %lld moved by a map commit", moved[i].seq);
            moved[i] = moved[--moved_count];
            return 1;
        }
    }
    return 0;
}

/* Add a line to a moved read */
static void moved_add(struct moved_read *m, int subch, uint32_t line)
{
    uint64_t key = line_key(subch, line);
    for (int k = 0; k < m->count; k++)
        if (m->keys[k] == key)
            return;
    if (m->count < MOVED_LINES)
        m->keys[m->count++] = key;
    trace(subch, line, "read seq %lld may use the line after a map commit", m->seq);
}

/* A map commit caught an outstanding read or partial write before its decode. Its AR may then
   come on the line of either map, and never under a map whose decode fails (ok 0). The first
   commit that moves it takes its expected AR off the line it was predicted on. */
void hf_model_read_moved(long long seq, int subch, long long line, int ok, int new_subch,
                         long long new_line, int new_ok)
{
    struct moved_read *m = NULL;
    for (int i = 0; i < moved_count && !m; i++)
        if (moved[i].seq == seq)
            m = &moved[i];
    if (!m) {
        if (ok == new_ok && (!ok || (subch == new_subch && line == new_line)))
            return;
        if (moved_count == MAX_MOVED) {
            fprintf(stderr, "hf_model: more than %d reads moved by map commits\n", MAX_MOVED);
            exit(2);
        }
        m = &moved[moved_count++];
        memset(m, 0, sizeof *m);
        m->seq = seq;
        if (ok) {
            struct port_rec *a = port_get(subch, (uint32_t)line);
            if (a->host_reads > 0)
                a->host_reads--;
            if (a->stale_reads > a->host_reads)
                a->stale_reads = a->host_reads;
            moved_add(m, subch, (uint32_t)line);
        }
    }
    if (new_ok)
        moved_add(m, new_subch, (uint32_t)new_line);
}

/* A host read that a map commit moved to this line, or whose prediction a later device fault
   change made stale, may find the line as the AR serves it and leave a demand record that
   the prediction did not. The reads of a line can reach the port in any order, so each AR
   takes one of the stale reads until none is left. */
static void late_fault_record(int subch, uint32_t line, struct port_rec *a, int moved_here)
{
    struct line_rec spare;
    struct bg_read served;
    if (!hf_err_scrub_present())
        return;
    if (!moved_here) {
        if (a->stale_reads == 0)
            return;
        a->stale_reads--;
    }
    const struct line_rec *rec = line_view(subch, line, &spare);
    int mask = placements(subch, line);

    /* Allow a record for a moved read of a line the model cannot decode, because its
       prediction was made for the line it left */
    if (rec->unknown || rec->count != 1 || (mask != PLACE_DIRECT && mask != PLACE_SPARED)) {
        if (moved_here) {
            trace(subch, line, "moved host read of an unknown line may leave a demand record");
            a->maybe_due++;
        }
        return;
    }
    decode_read(subch, line, &rec->cand[0], mask, hf_err_erased_device(subch, line), &served);
    if (read_needs_write(&served)) {
        trace(subch, line, "host read served after a fault change may leave a demand record");
        a->maybe_due++;
    }
}

/* Take an AR as the ID shows it: a host read or merge read the model expects, or a scrub or
   sparing read */
static void follow_read(int subch, uint32_t line, int background)
{
    struct port_rec *a = port_get(subch, line);
    trace(subch, line, "%s AR with %d host reads and %d demand records due",
          background ? "background" : "host", a->host_reads, a->due + a->maybe_due);
    if (background) {
        if (!background_present)
            follow_error("background read in a build without the scrubber and the sparing engine",
                         subch, line);
        read_background(subch, line, a);
    } else if (a->host_reads > 0) {
        note_fault_change(a);
        a->host_reads--;
        a->host_between |= a->open;
        late_fault_record(subch, line, a, 0);
    } else if (moved_take(subch, line)) {
        a->host_between |= a->open;
        late_fault_record(subch, line, a, 1);
    } else {
        follow_error("host read the model did not expect", subch, line);
    }
}

/* Whether the word is a legal background write-back of the version as its read found it (r,
   or decoded again when the read could not be predicted): the corrected data re-encoded, or
   the poison marking. Sparing rewrites every line in the spared placement, and a scrub only
   a line it had to correct outside the failed group or could not read. The version the write
   leaves is returned in result. */
static int background_matches(int subch, uint32_t line, const struct version *v,
                              const struct bg_read *r, int read_place, int write_place,
                              int sparing, int any_group, const uint8_t got[HF_RS_CODE_BYTES],
                              const struct inject *setting, struct version *result)
{
    struct read_report report;
    uint8_t out[HF_RS_DATA_BYTES];
    struct version w;
    int cls;
    int failed_only;

    memset(&w, 0, sizeof w);
    if (r) {
        cls = r->cls;
        failed_only = r->failed_only;
        memcpy(out, r->out, sizeof out);
    } else {
        cls = classify_in(subch, line, v, read_place, out, &report);
        failed_only = report.failed_only;
    }
    switch (cls) {
    case CLS_CLEAN:
        if (!sparing)
            return 0;
        memcpy(w.data, out, sizeof out);
        break;
    case CLS_CORRECTED:
    case CLS_MISCORRECT:
        if (!sparing && !any_group && failed_only)
            return 0;
        memcpy(w.data, out, sizeof out);
        break;
    case CLS_POISON:
        if (!sparing)
            return 0;
        memcpy(w.data, v->data, sizeof w.data);
        w.poison = 1;
        break;
    case CLS_UNCORR:
    case CLS_AXI_ERR:
        memcpy(w.data, v->data, sizeof w.data);
        w.poison = 1;
        break;
    default:
        return 0;
    }
    inject_mark_with(&w, setting, inject_covers(setting, subch, line));
    if (!word_matches(subch, line, &w, write_place, got))
        return 0;
    keep_written_data(subch, line, &w, write_place, got);
    *result = w;
    return 1;
}

/* Injection matches a write of the line; background writes take it when they are seen */
static int inject_matches(int subch, uint32_t line)
{
    return inject.enable && inject.subch == subch && inject.rank == (int)(line >> 30) &&
           inject.device < HF_RS_DEVICES;
}

/* Match the word against every write-back the open background read allows under one
   injection setting, in the model's layout first and then in the normal one. Returns the
   number of versions it can have come from, with the layout that matched and whether it is a
   sparing write-back. */
static int match_background_with(int subch, uint32_t line, const struct port_rec *a,
                                 const struct version *held, int count, int any_group,
                                 const uint8_t got[HF_RS_CODE_BYTES],
                                 const struct inject *setting, struct version result[MAX_CAND],
                                 int *sparing, int *layout)
{
    int matched = 0;
    *sparing = 0;
    *layout = 0;
    for (int k = 0; k < (a->either ? 2 : 1) && matched == 0; k++) {
        const struct bg_read *r = a->read_known ? &a->read[k] : NULL;
        for (int c = 0; c < count; c++) {
            if (background_matches(subch, line, &held[c], r, a->place, a->place, 0, any_group,
                                   got, setting, &result[matched])) {
                matched++;
            } else if (k == 0 && a->may_spare &&
                       background_matches(subch, line, &held[c], r, a->place, PLACE_SPARED, 1,
                                          any_group, got, setting, &result[matched])) {
                matched++;
                *sparing = 1;
            }
        }
        *layout = k;
    }
    return matched;
}

/* Match the word under the injection setting active now, then under each setting that a
   commit replaced after the background read reached the port. The write-back is encoded
   after its read and before its AW, so it can carry any of them. Settings older than the
   history are not tried. The return is as above, and *current tells whether the setting
   active now matched. */
static int match_background(int subch, uint32_t line, const struct port_rec *a,
                            const struct version *held, int count, int any_group,
                            const uint8_t got[HF_RS_CODE_BYTES], struct version result[MAX_CAND],
                            int *sparing, int *layout, int *current)
{
    int matched = match_background_with(subch, line, a, held, count, any_group, got, &inject,
                                        result, sparing, layout);
    *current = matched > 0;
    int oldest = inject_epoch - INJECT_HISTORY;
    if (oldest < a->inject_epoch)
        oldest = a->inject_epoch;
    for (int epoch = inject_epoch - 1; matched == 0 && epoch >= oldest; epoch--) {
        matched = match_background_with(subch, line, a, held, count, any_group, got,
                                        &inject_history[epoch % INJECT_HISTORY], result, sparing,
                                        layout);
        if (matched)
            trace(subch, line, "write-back encoded under the injection of epoch %d", epoch);
    }
    return matched;
}

/* A sparing write-back answered with an error is tried again up to SPARE_RETRY times in one
   pass. The first line to fail its last try stops the pass, and the stop event names it. */
static void note_spare_error(int subch, int rank, uint32_t line, struct port_rec *a)
{
    spare_retries[subch][rank]++;
    hf_err_spare_error(subch, rank, line);
    if (++a->spare_errors <= hf_err_spare_retry())
        return;
    trace(subch, line, "sparing given up after %d errors", a->spare_errors);
    if (spare_given_up[subch][rank] < 0)
        spare_given_up[subch][rank] = line;
}

/* Classify a write seen on the port by its ID: the result of an outstanding host write or
   merge, or the write-back of the background read open on its line. The write-back's read has
   already been reported, and its new content replaces the held versions when the write is
   answered OKAY. */
static void follow_write(int subch, uint32_t line, int background,
                         const uint8_t got[HF_RS_CODE_BYTES], int okay)
{
    struct version result[MAX_CAND];
    uint8_t *count;
    int unknown;
    int matched = 0;
    int sparing = 0;
    int layout = 0;

    struct line_rec *rec = line_get(subch, line);
    struct port_rec *a = port_get(subch, line);
    trace(subch, line, "%s write%s, %s background read, %d versions%s",
          background ? "background" : "host", okay ? "" : " with an error",
          a->open ? "open" : "no open", rec->count, rec->unknown ? ", unknown" : "");

    /* A host read is served before a scrub's or sparing read or after its write-back */
    if (background && a->open && a->host_between)
        follow_error("host read between a background read and its write-back", subch, line);
    if (rec->unknown) {
        a->open = 0;
        a->either = 0;
        return;
    }
    int hit = inject_matches(subch, line);

    /* Land a host write or merge, which ends a background read that wrote nothing */
    struct version *held = held_versions(rec, &count, &unknown);
    if (!background) {
        if (host_write_lands(subch, line, rec, got)) {
            trace(subch, line, "host write landed");
        } else if (lost_write_lands(subch, line, rec, a, got)) {
            trace(subch, line, "lost host write landed");
        } else if (a->stray > 0) {
            /* A write that a commit or timeout let go lands ahead of the outstanding ones */
            struct pending *p = first_unlanded(rec);
            a->stray--;
            if (p)
                p->unknown = 1;
            else
                rec->unknown = 1;
            trace(subch, line, "host write let go with the line's contents landed");
        } else {
            follow_error("host write that is none of the line's outstanding writes", subch, line);
            for (int32_t index = rec->first; index && follow_errors <= MAX_REPORTS;
                 index = pend[index - 1].next)
                printf("hf_model:   pending write seq %lld of host %d%s%s\n", pend[index - 1].seq,
                       pend[index - 1].host, pend[index - 1].landed ? ", landed" : "",
                       pend[index - 1].unknown ? ", replaced lost contents" : "");
        }
        close_quiet(subch, line, a);
        return;
    }

    /* The line lock keeps every other command off the line between a background read and its
       write-back */
    if (!a->open) {
        follow_error("background write with no background read of the line open", subch, line);
        return;
    }
    a->open = 0;
    if (unknown) {
        a->either = 0;
        return;
    }
    int current = 0;
    matched = match_background(subch, line, a, held, *count, 0, got, result, &sparing, &layout,
                               &current);

    /* A write-back of a correction on the failed group alone needs the normal layout, which
       the read had the chance to use only while the marking was open */
    if (matched == 0) {
        matched = match_background(subch, line, a, held, *count, 1, got, result, &sparing,
                                   &layout, &current);
        if (matched)
            follow_error("scrub wrote back a line its read found wrong on the failed group only",
                         subch, line);
    }
    if (matched == 0) {
        follow_error("background write that is no legal write-back of its read", subch, line);
        if (follow_errors <= MAX_REPORTS)
            printf("hf_model:   %d versions, read %s class %d%s%s, placement %d%s%s, %d host reads and %d demand records due\n",
                   *count, a->read_known ? "known" : "open", a->read_known ? a->read[0].cls : -1,
                   a->read[0].failed_only ? " failed group only" : "",
                   a->either ? " (normal layout open)" : "", a->place,
                   a->may_spare ? ", may be spared" : "", hit ? ", injection on" : "",
                   a->host_reads, a->due + a->maybe_due);
        if (a->either)
            report_read(subch, line, a, &a->read[0]);
        a->either = 0;
        return;
    }
    trace(subch, line, "background write-back of %d versions, layout %d%s", matched, layout,
          sparing ? ", sparing" : "");
    if (a->either) {
        report_read(subch, line, a, &a->read[layout]);
        a->either = 0;
    }
    if (hit && current && okay)
        (void)inject_take(subch, line);

    /* Store the new content, keeping only the versions the write can have come from. A line
       with writes of a reset port keeps the versions those leave as well, because a write
       queued in drain mode can still land after the write-back. */
    if (okay) {
        struct version kept[MAX_CAND];
        int kept_count = 0;
        for (int c = 0; c < matched; c++)
            kept[kept_count++] = result[c];
        for (int c = 0; a->lost && c < *count; c++) {
            int same = 0;
            for (int k = 0; k < kept_count; k++)
                same |= version_equal(&kept[k], &held[c]);
            if (same)
                continue;
            if (kept_count == MAX_CAND) {
                rec->unknown = 1;
                break;
            }
            kept[kept_count++] = held[c];
        }
        *count = 0;
        for (int c = 0; c < kept_count; c++) {
            int same = 0;
            for (int k = 0; k < *count; k++)
                same |= version_equal(&held[k], &kept[c]);
            if (!same)
                held[(*count)++] = kept[c];
        }
    }

    /* Sparing owns a spared write-back, which shows the marking; an error response sends the
       line round again, up to its retry limit */
    int rank = (int)(line >> 30);
    if (sparing) {
        marking_shown(subch, line);
        follow[subch][HF_FOLLOW_SPARE_WRITES]++;
        if (a->spare_errors > hf_err_spare_retry())
            follow_error("sparing write-back of a line past its retry limit", subch, line);
        if (okay)
            a->spared = 1;
        else
            note_spare_error(subch, rank, line, a);
        return;
    }
    if (a->kind == BG_OPEN)
        attribute(subch, line, a);
    follow[subch][HF_FOLLOW_SCRUB_WRITES]++;
    if (a->kind == BG_STRAY)
        follow_error("scrub write-back of a line with no demand record due and off the patrol",
                     subch, line);
}

/* A demand record of a host read; the scrubber drops it if its queue is full */
void hf_model_demand_due(int subch, uint32_t line)
{
    trace(subch, line, "demand record due");
    port_get(subch, line)->due++;
    follow[subch][HF_FOLLOW_DEMAND_RECORDS]++;
}

void hf_model_set_patrol(int enable)
{
    if (enable)
        patrol_on = 1;
}

/* Forget what a reset of the block drops on one port: reads and writes in flight, expected
   host reads, demand records and the scrub counters. The patrol starts again at line 0. */
void hf_model_port_reset(int subch)
{
    for (size_t i = 0; i < port.cap; i++) {
        if (!port.keys[i] || (int)((port.keys[i] - 1) >> 32) != subch)
            continue;
        struct port_rec *a = (struct port_rec *)(port.vals + i * port.size);
        a->host_reads = 0;
        a->stale_reads = 0;
        a->due = 0;
        a->maybe_due = 0;
        a->stray = 0;
        a->open = 0;
        a->either = 0;
        a->patrol_ok = 0;
    }
    for (int i = 0; i < moved_count;) {
        if ((int)(moved[i].keys[0] >> 32) == subch || moved[i].count == 0)
            moved[i] = moved[--moved_count];
        else
            i++;
    }
    if (subch >= 0 && subch < MAX_SUBCH) {
        patrol_next[subch] = 0;
        memset(follow[subch], 0, sizeof follow[subch]);
    }
}

/* End every background read still waiting for a write-back; call only with the ports idle */
int hf_model_follow_settle(void)
{
    for (size_t i = 0; i < port.cap; i++) {
        if (!port.keys[i])
            continue;
        uint64_t key = port.keys[i] - 1;
        close_quiet((int)(key >> 32), (uint32_t)key,
                    (struct port_rec *)(port.vals + i * port.size));
    }
    return follow_errors;
}

int hf_model_follow_errors(void)
{
    return follow_errors;
}

/* Counts of the background traffic the model followed on one subchannel */
int hf_model_follow_stat(int subch, int which)
{
    if (subch < 0 || subch >= MAX_SUBCH || which < 0 || which >= HF_FOLLOW_COUNT)
        return 0;
    if (which != HF_FOLLOW_HOST_READS && which != HF_FOLLOW_DUE)
        return follow[subch][which];
    int total = 0;
    for (size_t i = 0; i < port.cap; i++) {
        if (!port.keys[i] || (int)((port.keys[i] - 1) >> 32) != subch)
            continue;
        const struct port_rec *a = (const struct port_rec *)(port.vals + i * port.size);
        total += which == HF_FOLLOW_DUE ? a->due + a->maybe_due : a->host_reads;
    }
    return total;
}

void hf_model_features(int scrubber, int sparing)
{
    background_present = scrubber || sparing;
    hf_err_set_features(scrubber, sparing);
}

void hf_model_set_spare(int enable, int limit)
{
    hf_err_set_spare(enable, limit);
}

/* End of a sparing run the testbench has seen finish. Every line up to the limit must have
   been written back spared; ranks spared whole are too large to walk. Returns the number of
   write-backs answered with an error. */
/* Whether the last sparing write-back of a line answered OKAY left it spared */
int hf_model_line_spared(int subch, long long line)
{
    const struct port_rec *a =
        (const struct port_rec *)table_find(&port, line_key(subch, (uint32_t)line));
    return a ? a->spared : 0;
}

/* Watermark and window bits of a rank as the sparing write-backs on its port left them. The
   watermark is the lowest line up to limit + 1 that is not spared, and window bit i stands for
   the line L with mark <= L < mark + window and L mod window == i. */
int hf_model_spare_window(int subch, int rank, int window, int *mark)
{
    uint32_t limit = (uint32_t)hf_err_spare_limit();
    int bits = 0;
    uint32_t l = 0;

    *mark = 0;
    if (subch < 0 || subch >= MAX_SUBCH || rank < 0 || rank > 3 || window <= 0 || window > 30)
        return 0;
    if (hf_err_spare_state(subch, rank) == HF_SPARE_FINISHED)
        limit = (uint32_t)hf_err_spare_done_limit(subch, rank);
    if (hf_err_spare_state(subch, rank) == HF_SPARE_FINISHED && limit == HF_RANK_LINE_MASK) {
        *mark = (int)HF_RANK_LINE_MASK;
        return 0;
    }
    while (l <= limit && l < SPARE_WALK_LINES && hf_model_line_spared(subch, ((uint32_t)rank << 30) | l))
        l++;
    *mark = (int)l;
    for (uint32_t k = l; k < l + (uint32_t)window && k <= HF_RANK_LINE_MASK; k++)
        if (hf_model_line_spared(subch, ((uint32_t)rank << 30) | k))
            bits |= 1 << (k % (uint32_t)window);
    return bits;
}

/* The testbench has seen the rank stopped: from now on each line of it is read in exactly one
   layout. Returns the line the model saw given up, or -1. */
long long hf_model_spare_stopped(int subch, int rank)
{
    if (subch < 0 || subch >= MAX_SUBCH || rank < 0 || rank > 3)
        return -1;
    hf_err_spare_stop(subch, rank);
    return spare_given_up[subch][rank];
}

long long hf_model_spare_given_up(int subch, int rank)
{
    if (subch < 0 || subch >= MAX_SUBCH || rank < 0 || rank > 3)
        return -1;
    return spare_given_up[subch][rank];
}

/* A restart committed: each line of the rank gets its full retry count again */
void hf_model_spare_restart(int subch, int rank)
{
    if (subch < 0 || subch >= MAX_SUBCH || rank < 0 || rank > 3)
        return;
    for (size_t i = 0; i < port.cap; i++) {
        if (!port.keys[i])
            continue;
        uint64_t key = port.keys[i] - 1;
        if ((int)(key >> 32) != subch || (int)((uint32_t)key >> 30) != rank)
            continue;
        ((struct port_rec *)(port.vals + i * port.size))->spare_errors = 0;
    }
    spare_given_up[subch][rank] = -1;
    hf_err_spare_restart(subch, rank);
}

int hf_model_spare_finish(int subch, int rank)
{
    if (hf_err_erased_device(subch, (uint32_t)rank << 30) < 0)
        return -1;
    uint32_t limit = (uint32_t)hf_err_spare_limit();
    int missing = 0;
    for (uint32_t i = 0; limit < SPARE_WALK_LINES && i <= limit; i++) {
        uint32_t l = ((uint32_t)rank << 30) | i;
        const struct port_rec *a = (const struct port_rec *)table_find(&port, line_key(subch, l));
        if (!a || !a->spared) {
            if (missing++ == 0)
                follow_error("line of the sparing range never written back spared", subch, l);
        }
    }
    hf_err_spare_finish(subch, rank);
    int retries = spare_retries[subch][rank];
    spare_retries[subch][rank] = 0;
    return missing ? -1 - missing : retries;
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

int hf_model_subch_stat(int subch, int which)
{
    if (subch < 0 || subch >= MAX_SUBCH || which < 0 || which >= HF_SUBCH_STAT_COUNT)
        return 0;
    return subch_stats[subch][which];
}

/* Leave the simulation with a status the make target can see */
void hf_model_finish(int status)
{
    fflush(stdout);
    fflush(stderr);
    table_clear(&lines);
    table_clear(&memory);
    table_clear(&errors);
    table_clear(&port);
    table_clear(&undone);
    free(undo_log);
    exit(status);
}
