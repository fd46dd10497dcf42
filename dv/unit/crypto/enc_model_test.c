/* Key and keyed memory rules of the reference model */

#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "hf_aes.h"
#include "hf_model.h"
#include "hf_rs.h"

#define HOSTS 8
#define SUBCH 8
#define SLOTS 1024
#define EXT_LINE_BITS 22
#define POOL_BASE 1024LL
#define POOL_WINDOW 1
#define LINE_BYTES 64
#define LINE_WORDS (LINE_BYTES / 4)
#define CHECK_WORDS (HF_RS_CHECK_BYTES / 4)
#define LINE_MAX_CHARS 4096
#define MAX_UNIT_BYTES 512
#define MAX_FIELDS 16
#define FULL_MASK (-1LL)

static long passed;
static long failed;
static uint64_t rng_state = 0x4846454e43524e47ull;

static void check(int ok, const char *what, long index)
{
    if (ok) {
        passed++;
        return;
    }
    failed++;
    if (failed <= 30)
        printf("enc_model: FAIL %s (case %ld)\n", what, index);
}

static void check_eq(long got, long want, const char *what, long index)
{
    if (got != want && failed < 30)
        printf("enc_model: %s got 0x%lx, expected 0x%lx\n", what, got, want);
    check(got == want, what, index);
}

static uint64_t next_random(void)
{
    uint64_t z = (rng_state += 0x9e3779b97f4a7c15ull);
    z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ull;
    z = (z ^ (z >> 27)) * 0x94d049bb133111ebull;
    return z ^ (z >> 31);
}

static void random_bytes(uint8_t *bytes, int count)
{
    for (int k = 0; k < count; k++)
        bytes[k] = (uint8_t)next_random();
}

/* Parse hex in byte order, byte 0 first; the byte count or -1 */
static int parse_bytes(const char *text, uint8_t *bytes, int max_count)
{
    int length = (int)strlen(text);
    if (length % 2 || length / 2 > max_count)
        return -1;
    for (int k = 0; k < length / 2; k++) {
        char pair[3] = {text[2 * k], text[2 * k + 1], 0};
        char *end;
        bytes[k] = (uint8_t)strtoul(pair, &end, 16);
        if (*end != 0)
            return -1;
    }
    return length / 2;
}

/* Parse a bus field printed MSB first, so the last two digits are byte 0 */
static int parse_bus(const char *text, uint8_t *bytes, int count)
{
    uint8_t reversed[MAX_UNIT_BYTES];
    if (parse_bytes(text, reversed, MAX_UNIT_BYTES) != count)
        return -1;
    for (int k = 0; k < count; k++)
        bytes[k] = reversed[count - 1 - k];
    return 0;
}

static int split(char *line, char **fields, int max_fields)
{
    int count = 0;
    for (char *token = strtok(line, " \t\r\n"); token && count < max_fields;
         token = strtok(NULL, " \t\r\n"))
        fields[count++] = token;
    return count;
}

/* Bus word of a stored line: the data bytes, their check bytes, and the poison marking */
static void bus_word(const uint8_t data[LINE_BYTES], int poison, uint8_t wdata[LINE_BYTES],
                     uint8_t wuser[HF_RS_CHECK_BYTES])
{
    uint8_t cw[HF_RS_CODE_BYTES];
    memcpy(cw, data, LINE_BYTES);
    hf_rs_encode(cw, cw + HF_RS_DATA_BYTES);
    if (poison)
        hf_rs_poison(cw);
    hf_rs_to_bus(cw, wdata, wuser);
}

/* Host address of a line through the pool window */
static long long pool_addr(uint32_t line)
{
    return (POOL_BASE << EXT_LINE_BITS) + (line & ((1u << EXT_LINE_BITS) - 1));
}

/* Point the pool window of every host at one extent */
static void open_window(int subch, uint32_t line)
{
    for (int h = 0; h < HOSTS; h++)
        hf_model_set_window(h, POOL_WINDOW, 1, POOL_BASE, 1, 0, 1, subch,
                            (int)(line >> EXT_LINE_BITS));
}

static int extent_of(int subch, uint32_t line)
{
    return subch * SLOTS + (int)(line >> EXT_LINE_BITS);
}

/* Run a release to its end */
static int release(int ext)
{
    int result = hf_model_ext_cmd_key(HF_MODEL_EXT_RELEASE, ext, 0, 0, 0);
    if (result == HF_MODEL_EXT_OK)
        hf_model_ext_settled(ext, 0);
    return result;
}

static int add(int ext, int owner, int key_id)
{
    int result = hf_model_ext_cmd_key(HF_MODEL_EXT_ADD, ext, owner, 0, key_id);
    if (result == HF_MODEL_EXT_OK)
        hf_model_ext_settled(ext, 0);
    return result;
}

static int share(int ext, int mask, int key_id)
{
    int result = hf_model_ext_cmd_key(HF_MODEL_EXT_SHARE, ext, 0, mask, key_id);
    if (result == HF_MODEL_EXT_OK)
        hf_model_ext_settled(ext, 0);
    return result;
}

/* Run a key command to its end */
static int key_cmd(int op, int key_id, int owner, const uint8_t k1[16], const uint8_t k2[16])
{
    uint32_t w1[4];
    uint32_t w2[4];
    memset(w1, 0, sizeof w1);
    memset(w2, 0, sizeof w2);
    if (k1)
        memcpy(w1, k1, sizeof w1);
    if (k2)
        memcpy(w2, k2, sizeof w2);
    int why = hf_model_key_cmd(op, key_id, owner, w1, w2, 0);
    if (why == HF_MODEL_KEY_WHY_DONE)
        hf_model_key_settled();
    return why;
}

/* Write a line as the design would: request, the merge read of a partial write, the model's
   word on AXI, then the completion. The word the model predicts is returned in wdata and
   wuser, and the data bytes the merge read received in received. */
static int host_write_read(int host, int opcode, uint32_t line, long long mask,
                           const uint8_t data[LINE_BYTES], int poison, uint8_t wdata[LINE_BYTES],
                           uint8_t wuser[HF_RS_CHECK_BYTES], uint8_t received[LINE_BYTES])
{
    uint32_t in[LINE_WORDS];
    uint32_t exp[LINE_WORDS];
    uint32_t got_data[LINE_WORDS];
    uint32_t got_user[CHECK_WORDS];
    uint32_t merge_data[LINE_WORDS];
    uint32_t merge_user[CHECK_WORDS];
    int subch;
    long long sub_line;

    memcpy(in, data, sizeof in);
    int flags = hf_model_request(host, opcode, pool_addr(line), mask, poison, in, &subch, &sub_line,
                                 exp);
    int status = flags & HF_EXP_STATUS_MASK;
    if (status != HF_MODEL_ST_OK)
        return status;
    long long seq = hf_model_last_seq();

    /* A partial write reads the line first */
    memset(merge_data, 0, sizeof merge_data);
    if (opcode == HF_MODEL_OP_WR_PTL)
        hf_mem_read(subch, sub_line, 0, merge_data, merge_user);
    memcpy(received, merge_data, LINE_BYTES);
    hf_model_line_word(subch, sub_line, got_data, got_user);
    memcpy(wdata, got_data, LINE_BYTES);
    memcpy(wuser, got_user, HF_RS_CHECK_BYTES);
    hf_mem_write(subch, sub_line, 0, got_data, got_user);
    hf_model_write_done(subch, sub_line, seq);
    return status;
}

static int host_write(int host, int opcode, uint32_t line, long long mask,
                      const uint8_t data[LINE_BYTES], int poison, uint8_t wdata[LINE_BYTES],
                      uint8_t wuser[HF_RS_CHECK_BYTES])
{
    uint8_t received[LINE_BYTES];
    return host_write_read(host, opcode, line, mask, data, poison, wdata, wuser, received);
}

/* Read a line as the design would; returns the expectation word, the expected data and the
   data bytes the memory returned */
static int host_read_raw(int host, uint32_t line, uint8_t data[LINE_BYTES], uint8_t raw[LINE_BYTES])
{
    uint32_t in[LINE_WORDS];
    uint32_t exp[LINE_WORDS];
    uint32_t raw_data[LINE_WORDS];
    uint32_t raw_user[CHECK_WORDS];
    int subch;
    long long sub_line;

    memset(in, 0, sizeof in);
    memset(raw_data, 0, sizeof raw_data);
    int flags = hf_model_request(host, HF_MODEL_OP_RD, pool_addr(line), 0, 0, in, &subch, &sub_line,
                                 exp);
    if ((flags & HF_EXP_STATUS_MASK) == HF_MODEL_ST_OK)
        hf_mem_read(subch, sub_line, 0, raw_data, raw_user);
    memcpy(data, exp, LINE_BYTES);
    memcpy(raw, raw_data, LINE_BYTES);
    return flags;
}

static int host_read(int host, uint32_t line, uint8_t data[LINE_BYTES])
{
    uint8_t raw[LINE_BYTES];
    return host_read_raw(host, line, data, raw);
}

/* Take an extent away from its holders and give it to one host under a key ID */
static void bind(int subch, uint32_t line, int host, int key_id)
{
    int ext = extent_of(subch, line);
    if (hf_model_ext_state(ext) != 0)
        release(ext);
    open_window(subch, line);
    check_eq(add(ext, host, key_id), HF_MODEL_EXT_OK, "add of a free extent", ext);
}

/* Disabled model */
static void run_disabled(void)
{
    uint8_t key[16], plain[LINE_BYTES], wdata[LINE_BYTES], wuser[HF_RS_CHECK_BYTES];
    uint8_t want_data[LINE_BYTES], want_user[HF_RS_CHECK_BYTES], out[LINE_BYTES];
    int head0;
    long start_failed = failed;
    uint32_t line = (1016u << EXT_LINE_BITS) + 5;
    int ext = extent_of(2, line);

    hf_model_set_build(0x10080807);
    check_eq(hf_model_encrypt(), 0, "BUILD bit 3 clear disables encryption", 0);
    hf_model_init(HOSTS, SUBCH, 1);
    random_bytes(key, 16);
    check_eq(key_cmd(HF_MODEL_KEY_LOAD, 5, 7, key, key), -1, "key command without encryption", 0);
    check_eq(hf_model_key_event(&head0), 0, "no key event without encryption", 0);
    check_eq(hf_model_key_status(), 0, "KEY_STATUS without encryption", 0);
    check_eq(hf_model_key_info(5), 0, "KEY_INFO without encryption", 0);

    /* The key ID field of an add is ignored */
    check_eq(release(ext), HF_MODEL_EXT_OK, "release of a static extent", 0);
    open_window(2, line);
    check_eq(add(ext, 7, 5), HF_MODEL_EXT_OK, "add naming a key ID without encryption", 0);
    check_eq(hf_model_ext_key(ext), 0, "extent key ID without encryption", 0);
    random_bytes(plain, LINE_BYTES);
    host_write(7, HF_MODEL_OP_WR, line, FULL_MASK, plain, 0, wdata, wuser);
    bus_word(plain, 0, want_data, want_user);
    check(memcmp(wdata, want_data, LINE_BYTES) == 0 && memcmp(wuser, want_user, 16) == 0,
          "plaintext on AXI without encryption", 0);
    int flags = host_read(7, line, out);
    check((flags & HF_EXP_DATA) && memcmp(out, plain, LINE_BYTES) == 0,
          "plaintext read without encryption", 0);

    hf_model_set_build(0x1008080F);
    check_eq(hf_model_encrypt(), 1, "BUILD bit 3 set enables encryption", 0);
    hf_model_init(HOSTS, SUBCH, 1);
    check_eq(hf_model_encrypt(), 1, "init keeps the build setting", 0);
    printf("enc_model: disabled model and build setting %s\n",
           failed == start_failed ? "passed" : "FAILED");
}

/* Expect one key event, status and reason set */
static void expect_key(int why, int reasons, int key_id, int op, int hosts, int status,
                       const char *what)
{
    int head0;
    int head1 = hf_model_key_event(&head0);
    long index = key_id;
    if (failed < 30 && (head1 != (int)(0x8000000Eu | (uint32_t)hosts << 16) ||
                        head0 != (key_id | op << 8 | why << 12)))
        printf("enc_model: %s: event 0x%08x 0x%08x\n", what, head1, head0);
    check(head1 == (int)(0x8000000Eu | (uint32_t)hosts << 16), what, index);
    check(head0 == (key_id | op << 8 | why << 12), what, index);
    check_eq(hf_model_key_reasons(), reasons, what, index);
    check_eq(hf_model_key_status(), status, what, index);
}

/* Key commands, their refusals and reasons, counts, KEY_INFO and the extent key checks */
static void run_key_rules(void)
{
    uint8_t k1[16], k2[16];
    uint32_t w[4];
    long start_failed = failed;
    int head0;
    int ext = extent_of(3, 1016u << EXT_LINE_BITS);
    int other = extent_of(3, 1017u << EXT_LINE_BITS);
    int done_ok = 1 << 1;
    int done_error = 1 << 1 | 1 << 2;

    hf_model_init(HOSTS, SUBCH, 1);
    random_bytes(k1, 16);
    random_bytes(k2, 16);
    memset(w, 0, sizeof w);

    /* Load and erase of key ID 0 */
    check_eq(key_cmd(HF_MODEL_KEY_LOAD, 0, 1, k1, k2), HF_MODEL_KEY_WHY_ZERO, "load of key ID 0", 0);
    expect_key(1, 1 << 1, 0, 0, 0, done_error | 1 << 4, "load of key ID 0");
    check_eq(key_cmd(HF_MODEL_KEY_ERASE, 0, 0, NULL, NULL), HF_MODEL_KEY_WHY_ZERO,
             "erase of key ID 0", 0);
    expect_key(1, 1 << 1, 0, 1, 0, done_error | 1 << 4, "erase of key ID 0");
    check_eq(hf_model_key_info(0), 0, "KEY_INFO of key ID 0", 0);

    /* Erase of an invalid key ID is carried out */
    check_eq(key_cmd(HF_MODEL_KEY_ERASE, 9, 0, NULL, NULL), 0, "erase of an invalid key ID", 9);
    expect_key(0, 0, 9, 1, 0, done_ok, "erase of an invalid key ID");
    check_eq(hf_model_key_info(9), 0, "KEY_INFO after an erase of an invalid key ID", 9);

    /* Load, then KEY_INFO, the event hosts and a running command */
    uint32_t w1[4];
    uint32_t w2[4];
    memcpy(w1, k1, sizeof w1);
    memcpy(w2, k2, sizeof w2);
    check_eq(hf_model_key_cmd(HF_MODEL_KEY_LOAD, 12, 5, w1, w2, 0), 0, "load of key ID 12", 12);
    check_eq(hf_model_key_status(), 1, "KEY_STATUS while a load runs", 12);
    check_eq(hf_model_key_cmd(HF_MODEL_KEY_ERASE, 13, 0, w, w, 0), HF_MODEL_KEY_WHY_BUSY,
             "key command while a load runs", 13);
    expect_key(3, 1 << 3, 13, 1, 0, 1 | 1 << 2 | 3 << 4, "key command while a load runs");
    check_eq(hf_model_ext_cmd_key(HF_MODEL_EXT_RELEASE, ext, 0, 0, 0), HF_MODEL_EXT_BUSY,
             "extent command while a load runs", ext);
    check_eq(hf_model_ext_event(&head0), (int)(0x8000000Au | 3u << 4), "busy extent event", ext);
    check_eq(head0, 2 << 16 | (ext & 0x1fff), "busy extent event info", ext);
    hf_model_key_settled();
    check_eq(hf_model_key_status(), done_error | 3 << 4, "KEY_STATUS after the load", 12);
    check_eq(hf_model_key_info(12), 1 | 5 << 8, "KEY_INFO after the load", 12);
    key_cmd(HF_MODEL_KEY_LOAD, 12, 5, k1, k2);
    expect_key(0, 0, 12, 0, 1 << 5, done_ok, "reload of an unused key ID");

    /* Commands that the partition load or an extent command of the same commit block */
    check_eq(hf_model_key_cmd(HF_MODEL_KEY_LOAD, 14, 1, w, w, 1), HF_MODEL_KEY_WHY_BUSY,
             "key command the testbench blocks", 14);
    check_eq(hf_model_key_info(14), 0, "busy load leaves the key ID invalid", 14);
    check_eq(hf_model_key_cmd(HF_MODEL_KEY_LOAD, 0, 1, w, w, 1), HF_MODEL_KEY_WHY_BUSY,
             "busy is judged before key ID 0", 0);
    check_eq(hf_model_key_reasons(), 1 << 1 | 1 << 3, "reasons of a busy load of key ID 0", 0);

    /* Add under a key ID: invalid, of another owner, of the owner */
    check_eq(release(ext), HF_MODEL_EXT_OK, "release of a static extent", ext);
    check_eq(add(ext, 5, 20), HF_MODEL_EXT_REFUSED, "add under an invalid key ID", ext);
    check_eq(hf_model_ext_event(&head0), (int)(0x8000000Au | 3u << 4), "extent event", ext);
    check_eq(head0, 0 << 16 | 1 << 13 | (ext & 0x1fff), "why of an add under an invalid key ID",
             ext);
    check_eq(add(ext, 4, 12), HF_MODEL_EXT_REFUSED, "add under a key ID of another owner", ext);
    hf_model_ext_event(&head0);
    check_eq(head0, 0 << 16 | 2 << 13 | (ext & 0x1fff), "why of an add under another owner's key",
             ext);
    check_eq(hf_model_ext_key(ext), 0, "refused add leaves the key ID", ext);
    check_eq(add(ext, 5, 12), HF_MODEL_EXT_OK, "add under the owner's key ID", ext);
    check_eq(hf_model_ext_event(&head0), 0, "taken add raises no event at its start", ext);
    check_eq(hf_model_ext_key(ext), 12, "extent key ID after the add", ext);
    check_eq(hf_model_key_info(12), 1 | 5 << 8 | 1 << 16, "KEY_INFO count after an add", 12);

    /* An add of an owned extent is refused by its state, and by a bad key ID as well */
    check_eq(add(ext, 5, 12), HF_MODEL_EXT_REFUSED, "add of an owned extent", ext);
    hf_model_ext_event(&head0);
    check_eq(head0, 0 << 16 | 0 << 13 | (ext & 0x1fff), "why of an add of an owned extent", ext);
    check_eq(add(ext, 5, 30), HF_MODEL_EXT_REFUSED, "add of an owned extent, invalid key", ext);
    hf_model_ext_event(&head0);
    check_eq(head0, 1 << 13 | (ext & 0x1fff), "why of an owned extent under an invalid key", ext);
    check_eq(hf_model_ext_reasons(), 1 | 1 << 1, "reasons of that add", ext);
    check_eq(hf_model_ext_cmd_key(3, ext, 5, 0, 0), HF_MODEL_EXT_REFUSED, "reserved operation", ext);
    hf_model_ext_event(&head0);
    check_eq(head0, 3 << 16 | (ext & 0x1fff), "event info of the reserved operation", ext);

    /* A share names key ID 0 or any valid key ID */
    check_eq(release(other), HF_MODEL_EXT_OK, "release of a second static extent", other);
    check_eq(share(other, 0x0c, 21), HF_MODEL_EXT_REFUSED, "share under an invalid key ID", other);
    hf_model_ext_event(&head0);
    check_eq(head0, 1 << 16 | 1 << 13 | (other & 0x1fff), "why of a share under an invalid key",
             other);
    check_eq(share(other, 0x0c, 12), HF_MODEL_EXT_OK, "share under another owner's key", other);
    check_eq(hf_model_key_info(12), 1 | 5 << 8 | 2 << 16, "KEY_INFO count after a share", 12);

    /* Load and erase of a key ID that extents hold */
    check_eq(key_cmd(HF_MODEL_KEY_LOAD, 12, 5, k2, k1), HF_MODEL_KEY_WHY_IN_USE,
             "load of a key ID in use", 12);
    expect_key(2, 1 << 2, 12, 0, 0, done_error | 2 << 4, "load of a key ID in use");
    check_eq(key_cmd(HF_MODEL_KEY_ERASE, 12, 0, NULL, NULL), HF_MODEL_KEY_WHY_IN_USE,
             "erase of a key ID in use", 12);
    check_eq(hf_model_key_info(12), 1 | 5 << 8 | 2 << 16, "refused commands leave KEY_INFO", 12);

    /* A running release is busy; a timed-out one keeps its extent and count */
    check_eq(hf_model_ext_cmd_key(HF_MODEL_EXT_RELEASE, ext, 0, 0, 0), HF_MODEL_EXT_OK,
             "release of a keyed extent", ext);
    check_eq(key_cmd(HF_MODEL_KEY_ERASE, 12, 0, NULL, NULL), HF_MODEL_KEY_WHY_BUSY,
             "key command while a release runs", 12);
    check_eq(hf_model_key_status() & 1, 1, "KEY_STATUS busy while a release runs", 12);
    hf_model_ext_settled(ext, 1);
    check_eq(hf_model_key_info(12), 1 | 5 << 8 | 2 << 16, "count after a timed-out release", 12);
    check_eq(key_cmd(HF_MODEL_KEY_ERASE, 12, 0, NULL, NULL), HF_MODEL_KEY_WHY_IN_USE,
             "erase while a releasing extent holds the key ID", 12);
    check_eq(release(ext), HF_MODEL_EXT_OK, "retried release", ext);
    check_eq(hf_model_key_info(12), 1 | 5 << 8 | 1 << 16, "count after the release completes", 12);
    check_eq(hf_model_ext_key(ext), 0, "released extent holds no key ID", ext);
    check_eq(release(other), HF_MODEL_EXT_OK, "release of the share", other);
    check_eq(hf_model_key_info(12), 1 | 5 << 8, "count after both releases", 12);

    /* The erase now runs and invalidates the key ID */
    check_eq(key_cmd(HF_MODEL_KEY_ERASE, 12, 0, NULL, NULL), 0, "erase of an unused key ID", 12);
    expect_key(0, 0, 12, 1, 0, done_ok, "erase of an unused key ID");
    check_eq(hf_model_key_info(12), 0, "KEY_INFO after the erase", 12);
    check_eq(add(ext, 5, 12), HF_MODEL_EXT_REFUSED, "add under an erased key ID", ext);
    hf_model_ext_event(&head0);
    check_eq(head0, 1 << 13 | (ext & 0x1fff), "why of an add under an erased key ID", ext);

    /* An owner at or above NumHosts in a two-host build */
    hf_model_init(2, 2, 1);
    check_eq(key_cmd(HF_MODEL_KEY_LOAD, 3, 2, k1, k2), HF_MODEL_KEY_WHY_OWNER,
             "load naming an owner outside the build", 3);
    expect_key(4, 1 << 4, 3, 0, 0, done_error | 4 << 4, "load naming an owner outside the build");
    check_eq(key_cmd(HF_MODEL_KEY_ERASE, 3, 2, NULL, NULL), 0, "erase ignores the owner", 3);
    check_eq(key_cmd(HF_MODEL_KEY_LOAD, 0, 2, k1, k2), HF_MODEL_KEY_WHY_ZERO,
             "key ID 0 and a bad owner", 0);
    check_eq(hf_model_key_reasons(), 1 << 1 | 1 << 4, "reasons of key ID 0 and a bad owner", 0);
    hf_model_init(HOSTS, SUBCH, 1);
    printf("enc_model: key commands, refusals, counts and extent key checks %s\n",
           failed == start_failed ? "passed" : "FAILED");
}

/* Known answers: IEEE 1619 vectors whose data unit number is a line of subchannel 0 */
static void run_ieee(const char *path)
{
    FILE *file = fopen(path, "r");
    char text[LINE_MAX_CHARS];
    uint8_t key1[16], key2[16];
    static uint8_t plain[MAX_UNIT_BYTES], cipher[MAX_UNIT_BYTES];
    int plain_bytes = -1;
    int have = 0;
    long number = 0;
    long used = 0;
    unsigned long long dusn = 0;
    long start_failed = failed;
    int key_id = 1;

    check(file != NULL, "open the IEEE 1619 fixture", 0);
    if (!file)
        return;
    hf_model_init(HOSTS, SUBCH, 1);
    while (fgets(text, sizeof text, file)) {
        char *fields[MAX_FIELDS];
        uint8_t wdata[LINE_BYTES], wuser[HF_RS_CHECK_BYTES], out[LINE_BYTES];
        uint8_t want_data[LINE_BYTES], want_user[HF_RS_CHECK_BYTES];

        if (text[0] == '#' || text[0] == '\n')
            continue;
        int count = split(text, fields, MAX_FIELDS);
        if (count != 2)
            continue;
        if (strcmp(fields[0], "vector") == 0) {
            number = atol(fields[1]);
            have = 0;
        } else if (strcmp(fields[0], "key1") == 0) {
            have |= (parse_bytes(fields[1], key1, 16) == 16) << 0;
        } else if (strcmp(fields[0], "key2") == 0) {
            have |= (parse_bytes(fields[1], key2, 16) == 16) << 1;
        } else if (strcmp(fields[0], "dusn") == 0) {
            dusn = strtoull(fields[1], NULL, 16);
            have |= 1 << 2;
        } else if (strcmp(fields[0], "ptx") == 0) {
            plain_bytes = parse_bytes(fields[1], plain, MAX_UNIT_BYTES);
            have |= (plain_bytes >= 32) << 3;
        } else if (strcmp(fields[0], "ctx") == 0) {
            have |= (parse_bytes(fields[1], cipher, MAX_UNIT_BYTES) == plain_bytes) << 4;
        }
        if (have != 0x1f)
            continue;
        have = 0;

        /* The tweak of subchannel s, line l is s * 2^32 + l */
        int subch = (int)(dusn >> 32);
        uint32_t line = (uint32_t)dusn;
        if (subch >= SUBCH)
            continue;
        used++;

        /* Vectors of 32 bytes give the first two blocks of the line; fill the rest */
        int compared = plain_bytes < LINE_BYTES ? plain_bytes : LINE_BYTES;
        uint8_t line_plain[LINE_BYTES];
        random_bytes(line_plain, LINE_BYTES);
        memcpy(line_plain, plain, (size_t)compared);
        check_eq(key_cmd(HF_MODEL_KEY_LOAD, key_id, 6, key1, key2), 0, "load of a fixture key",
                 number);
        bind(subch, line, 6, key_id);
        host_write(6, HF_MODEL_OP_WR, line, FULL_MASK, line_plain, 0, wdata, wuser);
        check(memcmp(wdata, cipher, (size_t)compared) == 0, "WDATA against the IEEE 1619 answer",
              number);
        hf_xts_encrypt_line(key1, key2, subch, line, line_plain, out);
        bus_word(out, 0, want_data, want_user);
        check(memcmp(wdata, want_data, LINE_BYTES) == 0, "WDATA against the XTS model", number);
        check(memcmp(wuser, want_user, HF_RS_CHECK_BYTES) == 0, "WUSER over the ciphertext",
              number);
        int flags = host_read(6, line, out);
        check((flags & HF_EXP_DATA) && memcmp(out, line_plain, LINE_BYTES) == 0,
              "read of the known answer", number);
        printf("enc_model: %s vector %ld, subchannel %d line 0x%x, %d bytes known %s\n", path,
               number, subch, line, compared, failed == start_failed ? "passed" : "FAILED");
        key_id++;
    }
    fclose(file);
    check(used >= 7, "fixture holds the vectors of subchannel 0", used);
    check_eq(hf_model_follow_errors(), 0, "writes the model cannot account for", 0);
}

/* Generated lines of every subchannel, from an independent XTS implementation */
static void run_cases(const char *path)
{
    FILE *file = fopen(path, "r");
    char text[LINE_MAX_CHARS];
    long index = 0;
    long lines = 0;
    long start_failed = failed;
    int checked = 0;

    check(file != NULL, "open the generated vectors", 0);
    if (!file)
        return;
    hf_model_init(HOSTS, SUBCH, 1);
    while (fgets(text, sizeof text, file)) {
        char *fields[MAX_FIELDS];
        uint8_t key1[16], key2[16], plain[LINE_BYTES], cipher[LINE_BYTES];
        uint8_t wdata[LINE_BYTES], wuser[HF_RS_CHECK_BYTES], out[LINE_BYTES];

        if (text[0] == '#' || text[0] == '\n')
            continue;
        index++;
        int count = split(text, fields, MAX_FIELDS);
        if (count != 7 || strcmp(fields[0], "xts") != 0)
            continue;
        if (parse_bus(fields[1], key1, 16) || parse_bus(fields[2], key2, 16) ||
            parse_bus(fields[5], plain, LINE_BYTES) || parse_bus(fields[6], cipher, LINE_BYTES)) {
            check(0, "malformed vector", index);
            continue;
        }
        int subch = atoi(fields[3]);
        uint32_t line = (uint32_t)strtoul(fields[4], NULL, 16);
        int key_id = 1 + (int)(lines % (HF_MODEL_KEY_IDS - 1));
        int host = (int)(lines % HOSTS);
        int ext = extent_of(subch, line);

        if (hf_model_ext_state(ext) != 0)
            release(ext);
        key_cmd(HF_MODEL_KEY_ERASE, key_id, 0, NULL, NULL);
        check_eq(key_cmd(HF_MODEL_KEY_LOAD, key_id, host, key1, key2), 0, "load", index);
        bind(subch, line, host, key_id);
        host_write(host, HF_MODEL_OP_WR, line, FULL_MASK, plain, 0, wdata, wuser);
        check(memcmp(wdata, cipher, LINE_BYTES) == 0, "WDATA against the generated ciphertext",
              index);
        int flags = host_read(host, line, out);
        check((flags & HF_EXP_DATA) && memcmp(out, plain, LINE_BYTES) == 0,
              "read back of a generated line", index);
        release(ext);
        lines++;
    }
    fclose(file);
    check(lines > 0, "file holds lines", index);
    check_eq(hf_model_check_memory(&checked), 0, "memory against the model", 0);
    check_eq(hf_model_follow_errors(), 0, "writes the model cannot account for", 0);
    printf("enc_model: %s, %ld lines written and read back, %d lines of memory checked %s\n", path,
           lines, checked, failed == start_failed ? "passed" : "FAILED");
}

/* Reassignment, key ID 0 reads of ciphertext, shares, partial writes and poisoned merges */
static void run_memory(void)
{
    uint8_t ka1[16], ka2[16], kb1[16], kb2[16];
    uint8_t plain[LINE_BYTES], cipher[LINE_BYTES], want[LINE_BYTES], out[LINE_BYTES];
    uint8_t wdata[LINE_BYTES], wuser[HF_RS_CHECK_BYTES];
    uint8_t want_data[LINE_BYTES], want_user[HF_RS_CHECK_BYTES], host_bytes[LINE_BYTES];
    uint8_t raw[LINE_BYTES], plain_bytes[LINE_BYTES], stored_plain[LINE_BYTES];
    long start_failed = failed;
    int subch = 4;
    uint32_t line = (1020u << EXT_LINE_BITS) + 0x1234;
    uint32_t fresh = line + 1;
    uint32_t plain_line = line + 2;
    int ext = extent_of(subch, line);
    int checked = 0;
    int flags;

    hf_model_init(HOSTS, SUBCH, 1);
    random_bytes(ka1, 16);
    random_bytes(ka2, 16);
    random_bytes(kb1, 16);
    random_bytes(kb2, 16);
    check_eq(key_cmd(HF_MODEL_KEY_LOAD, 7, 1, ka1, ka2), 0, "load of key A", 7);
    check_eq(key_cmd(HF_MODEL_KEY_LOAD, 8, 2, kb1, kb2), 0, "load of key B", 8);

    /* Write a keyed line and a line of key ID 0 */
    bind(subch, line, 1, 0);
    random_bytes(plain_bytes, LINE_BYTES);
    host_write(1, HF_MODEL_OP_WR, plain_line, FULL_MASK, plain_bytes, 0, wdata, wuser);
    check(memcmp(wdata, plain_bytes, LINE_BYTES) == 0, "key ID 0 line stored in plaintext", 1);
    release(ext);
    check_eq(add(ext, 1, 7), HF_MODEL_EXT_OK, "add under key A", 1);
    random_bytes(plain, LINE_BYTES);
    host_write(1, HF_MODEL_OP_WR, line, FULL_MASK, plain, 0, wdata, wuser);
    hf_xts_encrypt_line(ka1, ka2, subch, line, plain, cipher);
    bus_word(cipher, 0, want_data, want_user);
    check(memcmp(wdata, want_data, LINE_BYTES) == 0 && memcmp(wuser, want_user, 16) == 0,
          "keyed full write on AXI", 1);

    /* A never-written keyed line reads as its stored bytes decrypted */
    flags = host_read_raw(1, fresh, out, raw);
    hf_xts_decrypt_line(ka1, ka2, subch, fresh, raw, want);
    check((flags & HF_EXP_DATA) && memcmp(out, want, LINE_BYTES) == 0,
          "never-written keyed line decrypted", 1);

    /* A line written under key ID 0 and read under a key is decrypted */
    memcpy(stored_plain, plain_bytes, LINE_BYTES);
    flags = host_read_raw(1, plain_line, out, raw);
    check(memcmp(raw, stored_plain, LINE_BYTES) == 0, "key ID 0 line still plaintext in memory",
          1);
    hf_xts_decrypt_line(ka1, ka2, subch, plain_line, stored_plain, want);
    check((flags & HF_EXP_DATA) && memcmp(out, want, LINE_BYTES) == 0,
          "key ID 0 line read under a key", 1);

    /* Keyed partial write: decrypt, merge, encrypt */
    long long mask = (long long)(next_random() | 1);
    random_bytes(host_bytes, LINE_BYTES);
    host_write(1, HF_MODEL_OP_WR_PTL, line, mask, host_bytes, 0, wdata, wuser);
    for (int i = 0; i < LINE_BYTES; i++)
        if ((mask >> i) & 1)
            plain[i] = host_bytes[i];
    hf_xts_encrypt_line(ka1, ka2, subch, line, plain, cipher);
    bus_word(cipher, 0, want_data, want_user);
    check(memcmp(wdata, want_data, LINE_BYTES) == 0 && memcmp(wuser, want_user, 16) == 0,
          "keyed partial write on AXI", 2);
    flags = host_read(1, line, out);
    check((flags & HF_EXP_DATA) && memcmp(out, plain, LINE_BYTES) == 0,
          "read of the merged keyed line", 2);

    /* A corrected keyed line is decrypted after correction */
    hf_model_set_fault(subch, (int)(line >> 30), 3, HF_FAULT_XOR, 0x0102030405060708LL);
    flags = host_read(1, line, out);
    check((flags & HF_EXP_CORRECTED) && (flags & HF_EXP_DATA) &&
              memcmp(out, plain, LINE_BYTES) == 0,
          "corrected keyed line decrypted", 3);
    hf_model_clear_faults();

    /* Re-added under key ID 0 the line reads as its ciphertext */
    release(ext);
    check_eq(hf_model_key_info(7), 1 | 1 << 8, "key A count after the release", 7);
    check_eq(add(ext, 1, 0), HF_MODEL_EXT_OK, "add under key ID 0", 4);
    flags = host_read(1, line, out);
    check((flags & HF_EXP_DATA) && memcmp(out, cipher, LINE_BYTES) == 0,
          "key ID 0 read returns the ciphertext", 4);

    /* Re-added under key B the old ciphertext is decrypted under key B */
    release(ext);
    check_eq(add(ext, 1, 8), HF_MODEL_EXT_REFUSED, "add under a key of another owner", 5);
    check_eq(add(ext, 2, 8), HF_MODEL_EXT_OK, "add under key B", 5);
    hf_xts_decrypt_line(kb1, kb2, subch, line, cipher, want);
    flags = host_read(2, line, out);
    check((flags & HF_EXP_DATA) && memcmp(out, want, LINE_BYTES) == 0,
          "re-added extent reads the old ciphertext under the new key", 5);
    check(memcmp(out, plain, LINE_BYTES) != 0, "re-added extent hides the old plaintext", 5);
    flags = host_read(1, line, out);
    check_eq(flags & HF_EXP_STATUS_MASK, HF_MODEL_ST_PERM_ERR, "old owner refused", 5);

    /* A share under key A reads with key A, whichever keys the readers own */
    release(ext);
    check_eq(share(ext, 1 << 3 | 1 << 5, 7), HF_MODEL_EXT_OK, "share under key A", 6);
    for (int h = 3; h <= 5; h += 2) {
        flags = host_read(h, line, out);
        check((flags & HF_EXP_DATA) && memcmp(out, plain, LINE_BYTES) == 0,
              "share read under the extent's key ID", h);
    }
    flags = host_write(3, HF_MODEL_OP_WR, line, FULL_MASK, plain, 0, wdata, wuser);
    check_eq(flags, HF_MODEL_ST_PERM_ERR, "write to a keyed share refused", 6);
    flags = host_read(2, line, out);
    check_eq(flags & HF_EXP_STATUS_MASK, HF_MODEL_ST_PERM_ERR, "host outside the share refused", 6);
    check_eq(hf_model_key_info(7), 1 | 1 << 8 | 1 << 16, "key A count of the share", 6);

    /* Poisoned partial write: merged over the line as received, encrypted, still poisoned */
    release(ext);
    check_eq(add(ext, 1, 7), HF_MODEL_EXT_OK, "add under key A again", 7);
    for (int device = 0; device < 3; device++)
        hf_model_corrupt(subch, line, device, (long long)(next_random() | 0x0101010101010101ull));
    flags = host_read(1, line, out);
    check((flags & HF_EXP_POISON) != 0, "uncorrectable keyed line reads poisoned", 7);
    mask = (long long)(next_random() | 1);
    random_bytes(host_bytes, LINE_BYTES);
    host_write_read(1, HF_MODEL_OP_WR_PTL, line, mask, host_bytes, 0, wdata, wuser, out);
    for (int i = 0; i < LINE_BYTES; i++)
        if ((mask >> i) & 1)
            out[i] = host_bytes[i];
    hf_xts_encrypt_line(ka1, ka2, subch, line, out, cipher);
    bus_word(cipher, 1, want_data, want_user);
    check(memcmp(wdata, want_data, LINE_BYTES) == 0, "poisoned merge data on AXI", 7);
    check(memcmp(wuser, want_user, HF_RS_CHECK_BYTES) == 0, "poisoned merge marking on AXI", 7);
    flags = host_read(1, line, out);
    check((flags & HF_EXP_POISON) != 0, "poisoned merge stays poisoned", 7);
    host_write(1, HF_MODEL_OP_WR, line, FULL_MASK, plain, 0, wdata, wuser);
    flags = host_read(1, line, out);
    check((flags & HF_EXP_DATA) && memcmp(out, plain, LINE_BYTES) == 0,
          "full write clears the poisoned keyed line", 7);

    /* A key command leaves the stored ciphertext alone */
    release(ext);
    check_eq(key_cmd(HF_MODEL_KEY_ERASE, 7, 0, NULL, NULL), 0, "erase of key A", 8);
    check_eq(key_cmd(HF_MODEL_KEY_LOAD, 7, 1, kb1, kb2), 0, "reload of key ID 7 with key B", 8);
    check_eq(add(ext, 1, 7), HF_MODEL_EXT_OK, "add under the reloaded key ID", 8);
    hf_xts_encrypt_line(ka1, ka2, subch, line, plain, cipher);
    hf_xts_decrypt_line(kb1, kb2, subch, line, cipher, want);
    flags = host_read(1, line, out);
    check((flags & HF_EXP_DATA) && memcmp(out, want, LINE_BYTES) == 0,
          "reloaded key ID reads the old ciphertext under the new keys", 8);

    check_eq(hf_model_check_memory(&checked), 0, "memory against the model", 9);
    check_eq(hf_model_follow_errors(), 0, "writes the model cannot account for", 9);
    printf("enc_model: reassignment, key ID 0 reads, shares, partial and poisoned writes %s\n",
           failed == start_failed ? "passed" : "FAILED");
}

int main(int argc, char **argv)
{
    if (argc != 3) {
        fprintf(stderr, "usage: %s IEEE_XTS CASES\n", argv[0]);
        return 2;
    }
    run_disabled();
    run_key_rules();
    run_ieee(argv[1]);
    run_cases(argv[2]);
    run_memory();
    printf("enc_model: %ld passed, %ld failed\n", passed, failed);
    return failed ? 1 : 0;
}
