/* RS(80,64) codec unit test */

#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "hf_rs.h"

#define LINE_MAX_CHARS 1024
#define SINGLE_DEVICE_TRIALS 20000
#define ERASURE_TRIALS 500
#define SCATTERED_TRIALS 5000
#define RATE_TRIALS 500000
#define TAIL_LIMIT 1e-6

static long passed;
static long failed;
static uint64_t rng_state = 0x9e3779b97f4a7c15ull;

static void check(int ok, const char *what, long index)
{
    if (ok) {
        passed++;
        return;
    }
    failed++;
    if (failed <= 20)
        printf("rs: FAIL %s (case %ld)\n", what, index);
}

/* Draw from splitmix64 */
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

static uint8_t random_byte(void)
{
    return (uint8_t)next_random();
}

static uint8_t nonzero_byte(void)
{
    return (uint8_t)(1 + below(255));
}

static void random_codeword(uint8_t cw[HF_RS_CODE_BYTES])
{
    for (int i = 0; i < HF_RS_DATA_BYTES; i++)
        cw[i] = random_byte();
    hf_rs_encode(cw, cw + HF_RS_DATA_BYTES);
}

static void garble_device(uint8_t cw[HF_RS_CODE_BYTES], int device)
{
    for (int i = 0; i < HF_RS_DEVICE_BYTES; i++)
        cw[HF_RS_DEVICE_BYTES * device + i] = random_byte();
}

/* Flip count distinct symbols outside the skipped device */
static void flip_symbols(uint8_t cw[HF_RS_CODE_BYTES], int count, int skip_device)
{
    uint8_t hit[HF_RS_CODE_BYTES];
    memset(hit, 0, sizeof hit);
    while (count > 0) {
        int i = below(HF_RS_CODE_BYTES);
        if (hit[i] || i / HF_RS_DEVICE_BYTES == skip_device)
            continue;
        hit[i] = 1;
        cw[i] ^= nonzero_byte();
        count--;
    }
}

static int differing(const uint8_t *a, const uint8_t *b, int length)
{
    int count = 0;
    for (int i = 0; i < length; i++)
        count += a[i] != b[i];
    return count;
}

static int all_zero(const uint8_t *bytes, int length)
{
    for (int i = 0; i < length; i++)
        if (bytes[i])
            return 0;
    return 1;
}

static int is_codeword(const uint8_t cw[HF_RS_CODE_BYTES])
{
    uint8_t rem[HF_RS_CHECK_BYTES];
    hf_rs_remainder(cw, rem);
    return all_zero(rem, HF_RS_CHECK_BYTES);
}

/* Parse a bus field printed MSB first, so the last two digits are byte 0 */
static int parse_bus(const char *text, uint8_t *bytes, int count)
{
    if ((int)strlen(text) != 2 * count)
        return -1;
    for (int k = 0; k < count; k++) {
        unsigned value;
        char pair[3] = {text[2 * k], text[2 * k + 1], 0};
        char *end;
        value = (unsigned)strtoul(pair, &end, 16);
        if (*end != 0)
            return -1;
        bytes[count - 1 - k] = (uint8_t)value;
    }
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

static void run_check_vectors(const char *path)
{
    FILE *file = fopen(path, "r");
    char line[LINE_MAX_CHARS];
    long index = 0;
    long poisoned = 0;
    long dirty = 0;

    printf("rs: check vectors from %s\n", path);
    if (!file) {
        check(0, "cannot open check vector file", 0);
        return;
    }
    while (fgets(line, sizeof line, file)) {
        char *fields[4];
        uint8_t wdata[HF_RS_DATA_BYTES];
        uint8_t wuser[HF_RS_CHECK_BYTES];
        uint8_t expected[HF_RS_CHECK_BYTES];
        uint8_t cw[HF_RS_CODE_BYTES];
        uint8_t rem[HF_RS_CHECK_BYTES];
        uint8_t check_bytes[HF_RS_CHECK_BYTES];
        uint8_t syn[HF_RS_CHECK_BYTES];
        uint8_t syn_rem[HF_RS_CHECK_BYTES];

        if (line[0] == '#' || line[0] == '\n')
            continue;
        index++;
        if (split(line, fields, 4) != 3 || parse_bus(fields[0], wdata, HF_RS_DATA_BYTES) ||
            parse_bus(fields[1], wuser, HF_RS_CHECK_BYTES) ||
            parse_bus(fields[2], expected, HF_RS_CHECK_BYTES)) {
            check(0, "malformed check vector", index);
            continue;
        }
        hf_rs_from_bus(wdata, wuser, cw);

        /* Compare the remainder by division and by re-encoding */
        hf_rs_remainder(cw, rem);
        check(memcmp(rem, expected, sizeof rem) == 0, "remainder by division", index);
        hf_rs_encode(wdata, check_bytes);
        for (int j = 0; j < HF_RS_CHECK_BYTES; j++)
            check_bytes[j] ^= wuser[j];
        check(memcmp(check_bytes, expected, sizeof rem) == 0, "remainder by re-encoding", index);

        /* Compare syndromes from the word and from the remainder */
        hf_rs_syndromes(cw, syn);
        hf_rs_syndromes_from_remainder(expected, syn_rem);
        check(memcmp(syn, syn_rem, sizeof syn) == 0, "syndromes of word and remainder", index);
        check(all_zero(syn, HF_RS_CHECK_BYTES) == all_zero(expected, HF_RS_CHECK_BYTES),
              "syndromes nonzero exactly when remainder nonzero", index);

        poisoned += hf_rs_is_poison(expected);
        dirty += !all_zero(expected, HF_RS_CHECK_BYTES);
    }
    fclose(file);
    printf("rs:   %ld vectors, %ld with nonzero remainder, %ld poisoned\n", index, dirty, poisoned);
    check(index > 0 && poisoned > 0, "check vector file has vectors and poisoned lines", index);
}

static void run_decode_vectors(const char *path)
{
    FILE *file = fopen(path, "r");
    char line[LINE_MAX_CHARS];
    long index = 0;
    long expected_fail = 0;
    long decoded = 0;
    long miscorrect_detected = 0;
    long miscorrect_same = 0;

    printf("rs: decode vectors from %s\n", path);
    if (!file) {
        check(0, "cannot open decode vector file", 0);
        return;
    }
    while (fgets(line, sizeof line, file)) {
        char *fields[7];
        uint8_t wdata[HF_RS_DATA_BYTES];
        uint8_t wuser[HF_RS_CHECK_BYTES];
        uint8_t received[HF_RS_CODE_BYTES];
        uint8_t expected[HF_RS_CODE_BYTES];
        uint8_t cw[HF_RS_CODE_BYTES];
        int erasure_dev = -1;
        int corrected = 0;
        int count;
        int expect_fail;
        int miscorrect;

        if (line[0] == '#' || line[0] == '\n')
            continue;
        index++;
        count = split(line, fields, 7);
        if (count < 5 || count > 6 || parse_bus(fields[0], wdata, HF_RS_DATA_BYTES) ||
            parse_bus(fields[1], wuser, HF_RS_CHECK_BYTES)) {
            check(0, "malformed decode vector", index);
            continue;
        }
        hf_rs_from_bus(wdata, wuser, received);
        if (strcmp(fields[2], "-") != 0)
            erasure_dev = atoi(fields[2]);
        expect_fail = strcmp(fields[3], "FAIL") == 0;
        miscorrect = count == 6 && strcmp(fields[5], "MISCORRECT") == 0;
        if (count == 6 && !miscorrect) {
            check(0, "unknown decode vector tag", index);
            continue;
        }
        if (!expect_fail) {
            if (parse_bus(fields[3], wdata, HF_RS_DATA_BYTES) ||
                parse_bus(fields[4], wuser, HF_RS_CHECK_BYTES)) {
                check(0, "malformed expected word", index);
                continue;
            }
            hf_rs_from_bus(wdata, wuser, expected);
        }

        /* Decode and compare with the reference outcome */
        memcpy(cw, received, sizeof cw);
        int status = hf_rs_decode(cw, erasure_dev, &corrected);
        if (expect_fail) {
            check(status == -1, "reference failure must fail", index);
            check(memcmp(cw, received, sizeof cw) == 0, "failed decode leaves the word alone",
                  index);
            expected_fail++;
        } else if (miscorrect && status == -1) {
            check(memcmp(cw, received, sizeof cw) == 0, "failed decode leaves the word alone",
                  index);
            miscorrect_detected++;
        } else {
            check(status == 0 && memcmp(cw, expected, sizeof cw) == 0,
                  "decoded word matches reference", index);
            check(is_codeword(cw), "decoded word is a codeword", index);
            check(corrected == differing(cw, received, HF_RS_CODE_BYTES),
                  "corrected count matches changed bytes", index);
            if (miscorrect)
                miscorrect_same++;
            else
                decoded++;
        }
    }
    fclose(file);
    printf("rs:   %ld vectors: %ld decoded, %ld failed as expected, "
           "%ld miscorrections reproduced, %ld miscorrections detected instead\n",
           index, decoded, expected_fail, miscorrect_same, miscorrect_detected);
    check(index > 0 && expected_fail > 0 && miscorrect_same + miscorrect_detected > 0,
          "decode vector file has every outcome", index);
}

/* Check the line-level decode of every layout against the corrector vectors */
static void run_corrector_vectors(const char *path)
{
    FILE *file = fopen(path, "r");
    char line[LINE_MAX_CHARS];
    long index = 0;
    long decoded = 0;
    long expected_fail = 0;
    long by_layout[3] = {0, 0, 0};

    printf("rs: corrector vectors from %s\n", path);
    if (!file) {
        check(0, "cannot open corrector vector file", 0);
        return;
    }
    while (fgets(line, sizeof line, file)) {
        char *fields[8];
        uint8_t data[HF_RS_DATA_BYTES];
        uint8_t check_bytes[HF_RS_CHECK_BYTES];
        uint8_t expected[HF_RS_DATA_BYTES];
        uint8_t out[HF_RS_DATA_BYTES];
        int count[HF_RS_DEVICES];
        int failed_only;
        int mode;

        if (line[0] == '#' || line[0] == '\n')
            continue;
        index++;
        if (split(line, fields, 8) != 7 || strlen(fields[0]) != 1 || strlen(fields[5]) != 10 ||
            parse_bus(fields[2], data, HF_RS_DATA_BYTES) ||
            parse_bus(fields[3], check_bytes, HF_RS_CHECK_BYTES)) {
            check(0, "malformed corrector vector", index);
            continue;
        }
        mode = fields[0][0] == 'N' ? HF_RS_LAYOUT_NORMAL
               : fields[0][0] == 'D' ? HF_RS_LAYOUT_DEGRADED
                                     : HF_RS_LAYOUT_SPARED;
        by_layout[mode]++;
        int expect_fail = strcmp(fields[4], "FAIL") == 0;
        if (expect_fail)
            memcpy(expected, data, sizeof expected);
        else if (parse_bus(fields[4], expected, HF_RS_DATA_BYTES)) {
            check(0, "malformed corrector vector output", index);
            continue;
        }

        /* Decode and compare data, counts and the failed-group flag */
        int status = hf_rs_correct_line(data, check_bytes, mode, atoi(fields[1]), out, count,
                                        &failed_only);
        int same = (status != 0) == expect_fail && memcmp(out, expected, sizeof out) == 0 &&
                   failed_only == atoi(fields[6]);
        for (int d = 0; d < HF_RS_DEVICES; d++)
            same &= count[d] == fields[5][d] - '0';
        check(same, "corrector vector", index);
        if (expect_fail)
            expected_fail++;
        else
            decoded++;
    }
    fclose(file);
    printf("rs:   %ld vectors (%ld normal, %ld degraded, %ld spared): %ld decoded, %ld failed\n",
           index, by_layout[0], by_layout[1], by_layout[2], decoded, expected_fail);
    check(index > 0 && expected_fail > 0 && by_layout[2] > 0,
          "corrector vector file has every layout and outcome", index);
}

static void expect_correction(const uint8_t original[HF_RS_CODE_BYTES],
                              const uint8_t received[HF_RS_CODE_BYTES], int erasure_dev,
                              const char *what, long index)
{
    uint8_t cw[HF_RS_CODE_BYTES];
    int corrected = -1;
    memcpy(cw, received, sizeof cw);
    int status = hf_rs_decode(cw, erasure_dev, &corrected);
    check(status == 0 && memcmp(cw, original, sizeof cw) == 0 &&
              corrected == differing(original, received, HF_RS_CODE_BYTES),
          what, index);
}

static void run_random_corrections(void)
{
    uint8_t original[HF_RS_CODE_BYTES];
    uint8_t received[HF_RS_CODE_BYTES];

    printf("rs: %d random single-device patterns, errors only\n", SINGLE_DEVICE_TRIALS);
    for (long n = 0; n < SINGLE_DEVICE_TRIALS; n++) {
        random_codeword(original);
        memcpy(received, original, sizeof received);
        garble_device(received, below(HF_RS_DEVICES));
        expect_correction(original, received, -1, "single-device correction", n);
    }

    printf("rs: %d random patterns of 1 to 8 scattered symbols\n", SCATTERED_TRIALS);
    for (long n = 0; n < SCATTERED_TRIALS; n++) {
        random_codeword(original);
        memcpy(received, original, sizeof received);
        flip_symbols(received, 1 + below(8), -1);
        expect_correction(original, received, -1, "scattered correction", n);
    }

    printf("rs: %d erasure patterns per device and extra error count\n", ERASURE_TRIALS);
    for (int device = 0; device < HF_RS_DEVICES; device++) {
        for (int extra = 0; extra <= 4; extra++) {
            for (long n = 0; n < ERASURE_TRIALS; n++) {
                random_codeword(original);
                memcpy(received, original, sizeof received);
                if (n % 8)
                    garble_device(received, device);
                flip_symbols(received, extra, device);
                expect_correction(original, received, device, "erasure correction",
                                  (long)device * 10000 + extra * 1000 + n);
            }
        }
    }

    /* Keep the poison mark uncorrectable in every layout */
    printf("rs: poisoned line in every erasure mode\n");
    for (int device = -1; device < HF_RS_DEVICES; device++) {
        uint8_t rem[HF_RS_CHECK_BYTES];
        random_codeword(original);
        hf_rs_poison(original);
        hf_rs_remainder(original, rem);
        check(hf_rs_is_poison(rem), "poisoned remainder equals the mark", device);
        memcpy(received, original, sizeof received);
        check(hf_rs_decode(received, device, NULL) == -1, "poisoned line does not decode",
              device);
    }
}

/* Sum Poisson probabilities of the observed count or beyond on each side */
static void poisson_tails(double mean, long observed, double *lower, double *upper)
{
    double below_sum = 0.0;
    double total = 0.0;
    long limit = observed + 10 + (long)(mean + 20.0 * sqrt(mean + 1.0));
    for (long i = 0; i <= limit; i++) {
        double p = mean > 0.0 ? exp(-mean + (double)i * log(mean) - lgamma((double)i + 1.0))
                              : (i == 0);
        total += p;
        if (i <= observed)
            below_sum += p;
    }
    double at = mean > 0.0 ? exp(-mean + (double)observed * log(mean) -
                                 lgamma((double)observed + 1.0))
                           : (observed == 0);
    *lower = below_sum;
    *upper = total - below_sum + at;
}

static void run_rate(int failed_device_mode)
{
    uint8_t original[HF_RS_CODE_BYTES];
    uint8_t received[HF_RS_CODE_BYTES];
    long miscorrected = 0;
    long corrected = 0;
    long detected = 0;
    double theory = failed_device_mode ? hf_rs_miscorrect_rate(1)
                                       : hf_rs_miscorrect_rate_two_devices();

    printf("rs: %d random two-device errors, %s\n", RATE_TRIALS,
           failed_device_mode ? "one device failed and erased" : "errors only");
    for (long n = 0; n < RATE_TRIALS; n++) {
        int first = below(HF_RS_DEVICES);
        int second = (first + 1 + below(HF_RS_DEVICES - 1)) % HF_RS_DEVICES;
        random_codeword(original);
        memcpy(received, original, sizeof received);
        garble_device(received, first);
        garble_device(received, second);
        int status = hf_rs_decode(received, failed_device_mode ? first : -1, NULL);
        if (status != 0)
            detected++;
        else if (memcmp(received, original, sizeof received) == 0)
            corrected++;
        else
            miscorrected++;
        if (status == 0 && !is_codeword(received))
            check(0, "decoded word is a codeword", n);
    }

    double mean = theory * RATE_TRIALS;
    double lower;
    double upper;
    poisson_tails(mean, miscorrected, &lower, &upper);
    printf("rs:   theory %.4e, measured %.4e (%ld of %d), expected count %.3f\n", theory,
           (double)miscorrected / RATE_TRIALS, miscorrected, RATE_TRIALS, mean);
    printf("rs:   %ld detected, %ld corrected by chance, tail probabilities %.3g below, %.3g "
           "above\n",
           detected, corrected, lower, upper);
    check(lower > TAIL_LIMIT && upper > TAIL_LIMIT, "miscorrection rate agrees with theory",
          failed_device_mode);
}

int main(int argc, char **argv)
{
    if (argc != 4) {
        fprintf(stderr, "usage: %s ecc_vectors.txt ecc_decode_vectors.txt corr_vectors.txt\n",
                argv[0]);
        return 2;
    }

    run_check_vectors(argv[1]);
    run_decode_vectors(argv[2]);
    run_corrector_vectors(argv[3]);
    run_random_corrections();
    run_rate(0);
    run_rate(1);

    printf("rs: %ld passed, %ld failed\n", passed, failed);
    return failed ? 1 : 0;
}
