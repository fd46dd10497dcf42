/* RS(80,64) reference codec */

#include "hf_rs.h"

#include <math.h>
#include <string.h>

#define GF_POLY 0x11d
#define NSYM HF_RS_CHECK_BYTES
#define NCODE HF_RS_CODE_BYTES

static uint8_t gf_exp[512];
static uint8_t gf_log[256];
static uint8_t gen_poly[NSYM + 1];
static int tables_ready;

static uint8_t mul(uint8_t a, uint8_t b)
{
    if (a == 0 || b == 0)
        return 0;
    return gf_exp[gf_log[a] + gf_log[b]];
}

static uint8_t inverse(uint8_t a)
{
    return a ? gf_exp[255 - gf_log[a]] : 0;
}

static void setup(void)
{
    if (tables_ready)
        return;

    /* Build log and antilog tables */
    unsigned value = 1;
    for (int i = 0; i < 255; i++) {
        gf_exp[i] = (uint8_t)value;
        gf_log[value] = (uint8_t)i;
        value <<= 1;
        if (value & 0x100)
            value ^= GF_POLY;
    }
    for (int i = 255; i < 512; i++)
        gf_exp[i] = gf_exp[i - 255];

    /* Multiply out g(x) = (x - a^0)...(x - a^15), highest degree first */
    memset(gen_poly, 0, sizeof gen_poly);
    gen_poly[0] = 1;
    for (int j = 0; j < NSYM; j++) {
        uint8_t root = gf_exp[j];
        for (int i = j + 1; i > 0; i--)
            gen_poly[i] ^= mul(gen_poly[i - 1], root);
    }
    tables_ready = 1;
}

uint8_t hf_gf_mul(uint8_t a, uint8_t b)
{
    setup();
    return mul(a, b);
}

uint8_t hf_gf_inv(uint8_t a)
{
    setup();
    return inverse(a);
}

uint8_t hf_gf_pow_alpha(int power)
{
    setup();
    power %= 255;
    if (power < 0)
        power += 255;
    return gf_exp[power];
}

void hf_rs_encode(const uint8_t data[HF_RS_DATA_BYTES], uint8_t check[HF_RS_CHECK_BYTES])
{
    setup();

    /* Shift data through the division register */
    uint8_t reg[NSYM];
    memset(reg, 0, sizeof reg);
    for (int i = 0; i < HF_RS_DATA_BYTES; i++) {
        uint8_t feedback = data[i] ^ reg[0];
        for (int j = 0; j < NSYM - 1; j++)
            reg[j] = reg[j + 1] ^ mul(feedback, gen_poly[j + 1]);
        reg[NSYM - 1] = mul(feedback, gen_poly[NSYM]);
    }
    memcpy(check, reg, NSYM);
}

void hf_rs_remainder(const uint8_t cw[HF_RS_CODE_BYTES], uint8_t rem[HF_RS_CHECK_BYTES])
{
    setup();

    /* Long division of the whole received polynomial by g(x) */
    uint8_t work[NCODE];
    memcpy(work, cw, NCODE);
    for (int i = 0; i < HF_RS_DATA_BYTES; i++) {
        uint8_t lead = work[i];
        if (lead == 0)
            continue;
        for (int j = 0; j <= NSYM; j++)
            work[i + j] ^= mul(lead, gen_poly[j]);
    }
    memcpy(rem, work + HF_RS_DATA_BYTES, NSYM);
}

void hf_rs_syndromes(const uint8_t cw[HF_RS_CODE_BYTES], uint8_t syn[HF_RS_CHECK_BYTES])
{
    setup();
    for (int j = 0; j < NSYM; j++) {
        uint8_t acc = 0;
        for (int i = 0; i < NCODE; i++)
            acc = mul(acc, gf_exp[j]) ^ cw[i];
        syn[j] = acc;
    }
}

void hf_rs_syndromes_from_remainder(const uint8_t rem[HF_RS_CHECK_BYTES],
                                    uint8_t syn[HF_RS_CHECK_BYTES])
{
    setup();
    for (int j = 0; j < NSYM; j++) {
        uint8_t acc = 0;
        for (int i = 0; i < NSYM; i++)
            acc = mul(acc, gf_exp[j]) ^ rem[i];
        syn[j] = acc;
    }
}

int hf_rs_is_poison(const uint8_t rem[HF_RS_CHECK_BYTES])
{
    for (int j = 0; j < NSYM; j++)
        if (rem[j] != HF_RS_POISON_BYTE)
            return 0;
    return 1;
}

void hf_rs_poison(uint8_t cw[HF_RS_CODE_BYTES])
{
    for (int j = 0; j < NSYM; j++)
        cw[HF_RS_DATA_BYTES + j] ^= HF_RS_POISON_BYTE;
}

/* Evaluate a polynomial stored lowest degree first */
static uint8_t poly_eval(const uint8_t *poly, int degree, uint8_t x)
{
    uint8_t acc = 0;
    for (int i = degree; i >= 0; i--)
        acc = mul(acc, x) ^ poly[i];
    return acc;
}

int hf_rs_decode(uint8_t cw[HF_RS_CODE_BYTES], int erasure_dev, int *num_corrected)
{
    uint8_t syn[NSYM];
    uint8_t lambda[2 * NSYM + 1];
    uint8_t prev[2 * NSYM + 1];
    uint8_t omega[NSYM];
    int locator[NSYM];
    int erasures = 0;
    int length;
    int roots = 0;

    setup();
    if (num_corrected)
        *num_corrected = 0;
    if (erasure_dev < -1 || erasure_dev >= HF_RS_DEVICES)
        return -1;

    hf_rs_syndromes(cw, syn);
    int clean = 1;
    for (int j = 0; j < NSYM; j++)
        if (syn[j])
            clean = 0;
    if (clean)
        return 0;

    /* Start from the erasure locator, the product of (1 + X x) over the device */
    memset(lambda, 0, sizeof lambda);
    lambda[0] = 1;
    if (erasure_dev >= 0) {
        for (int i = HF_RS_DEVICE_BYTES * erasure_dev; i < HF_RS_DEVICE_BYTES * (erasure_dev + 1); i++) {
            uint8_t position = gf_exp[NCODE - 1 - i];
            erasures++;
            for (int k = erasures; k > 0; k--)
                lambda[k] ^= mul(lambda[k - 1], position);
        }
    }
    memset(prev, 0, sizeof prev);
    memcpy(prev, lambda, sizeof lambda);
    length = erasures;

    /* Run Berlekamp-Massey over the syndromes left after the erasures */
    for (int r = erasures; r < NSYM; r++) {
        uint8_t delta = 0;
        for (int i = 0; i <= length && i <= r; i++)
            delta ^= mul(lambda[i], syn[r - i]);

        /* Shift the correction polynomial */
        memmove(prev + 1, prev, 2 * NSYM);
        prev[0] = 0;
        if (delta == 0)
            continue;

        uint8_t next[2 * NSYM + 1];
        for (int i = 0; i <= 2 * NSYM; i++)
            next[i] = lambda[i] ^ mul(delta, prev[i]);
        if (2 * length <= r + erasures) {
            uint8_t scale = inverse(delta);
            for (int i = 0; i <= 2 * NSYM; i++)
                prev[i] = mul(lambda[i], scale);
            length = r + 1 + erasures - length;
        }
        memcpy(lambda, next, sizeof lambda);
    }
    if (2 * length - erasures > NSYM)
        return -1;

    /* Search the 80 stored positions only */
    for (int i = 0; i < NCODE; i++) {
        if (poly_eval(lambda, length, gf_exp[255 - (NCODE - 1 - i)]) == 0) {
            if (roots == NSYM)
                return -1;
            locator[roots++] = i;
        }
    }
    if (roots != length)
        return -1;

    /* Form the evaluator S(x) Lambda(x) mod x^16 */
    for (int k = 0; k < NSYM; k++) {
        uint8_t acc = 0;
        for (int i = 0; i <= k && i <= length; i++)
            acc ^= mul(lambda[i], syn[k - i]);
        omega[k] = acc;
    }

    /*
     * Forney with first root 0 gives e = X Omega(1/X) / Lambda'(1/X). All values are found
     * before any byte changes so that a failure leaves the word untouched.
     */
    uint8_t value[NSYM];
    for (int k = 0; k < roots; k++) {
        int power = NCODE - 1 - locator[k];
        uint8_t x_inv = gf_exp[255 - power];
        uint8_t derivative = 0;
        for (int i = 1; i <= length; i += 2)
            derivative ^= mul(lambda[i], gf_exp[(gf_log[x_inv] * (i - 1)) % 255]);
        if (derivative == 0)
            return -1;
        uint8_t numerator = mul(gf_exp[power], poly_eval(omega, NSYM - 1, x_inv));
        value[k] = mul(numerator, inverse(derivative));
    }

    /* Apply the errata values */
    for (int k = 0; k < roots; k++) {
        cw[locator[k]] ^= value[k];
        if (value[k] && num_corrected)
            (*num_corrected)++;
    }
    return 0;
}

int hf_rs_correct_line(const uint8_t data[HF_RS_DATA_BYTES], const uint8_t check[HF_RS_CHECK_BYTES],
                       int mode, int failed_dev, uint8_t out[HF_RS_DATA_BYTES],
                       int dev_count[HF_RS_DEVICES], int *failed_only)
{
    uint8_t cw[HF_RS_CODE_BYTES];
    int erased = -1;

    memcpy(out, data, HF_RS_DATA_BYTES);
    memset(dev_count, 0, sizeof(int) * HF_RS_DEVICES);
    *failed_only = 0;
    if (mode == HF_RS_LAYOUT_DEGRADED)
        erased = failed_dev;
    else if (mode == HF_RS_LAYOUT_SPARED)
        erased = HF_RS_DEVICES - 1;
    else if (mode != HF_RS_LAYOUT_NORMAL)
        return -1;

    hf_rs_from_bus(data, check, cw);
    if (hf_rs_decode(cw, erased, NULL) != 0)
        return -1;

    /* Attribute every changed symbol to the physical device that stored it */
    int outside = 0;
    int changed = 0;
    for (int i = 0; i < HF_RS_CODE_BYTES; i++) {
        int group = i / HF_RS_DEVICE_BYTES;
        int device = group;
        if (i < HF_RS_DATA_BYTES ? cw[i] == data[i] : cw[i] == check[i - HF_RS_DATA_BYTES])
            continue;
        changed++;
        if (group != erased)
            outside++;
        if (mode == HF_RS_LAYOUT_SPARED) {
            if (group == HF_RS_DEVICES - 1)
                device = -1;
            else if (group == failed_dev)
                device = HF_RS_DEVICES - 1;
        }
        if (device >= 0)
            dev_count[device]++;
    }
    memcpy(out, cw, HF_RS_DATA_BYTES);
    *failed_only = mode != HF_RS_LAYOUT_NORMAL && changed > 0 && outside == 0;
    return 0;
}

void hf_rs_from_bus(const uint8_t wdata[HF_RS_DATA_BYTES],
                    const uint8_t wuser[HF_RS_CHECK_BYTES], uint8_t cw[HF_RS_CODE_BYTES])
{
    memcpy(cw, wdata, HF_RS_DATA_BYTES);
    memcpy(cw + HF_RS_DATA_BYTES, wuser, HF_RS_CHECK_BYTES);
}

void hf_rs_to_bus(const uint8_t cw[HF_RS_CODE_BYTES], uint8_t wdata[HF_RS_DATA_BYTES],
                  uint8_t wuser[HF_RS_CHECK_BYTES])
{
    memcpy(wdata, cw, HF_RS_DATA_BYTES);
    memcpy(wuser, cw + HF_RS_DATA_BYTES, HF_RS_CHECK_BYTES);
}

/* Words of length n within Hamming distance t of a point, sum C(n,i) 255^i */
static double ball_volume(int n, int t)
{
    double total = 0.0;
    double term = 1.0;
    for (int i = 0; i <= t; i++) {
        total += term;
        term = term * (double)(n - i) / (double)(i + 1) * 255.0;
    }
    return total;
}

/*
 * With e erased devices the decoder has r = 16 - 8e check symbols left, corrects
 * t = r/2 errors over n = 80 - 8e positions and is a bounded-distance decoder.
 * Garbage fills the r symbols of the other bad devices uniformly. Any r columns of
 * the parity-check matrix are independent, so the syndrome left after the
 * erasures is uniform over 256^r values, and each pattern of weight t or less on
 * the n positions owns exactly one of them. The word decodes to the wrong
 * codeword when the syndrome is one of these but the garbage itself has weight
 * above t:
 *
 *     P = (V(n, t) - V(r, t)) / 256^r,  V(m, t) = sum_{i<=t} C(m, i) 255^i
 *
 * The shortened length enters through n = 80 - 8e rather than 255.
 */
double hf_rs_miscorrect_rate(int erased_devices)
{
    int check = NSYM - HF_RS_DEVICE_BYTES * erased_devices;
    int positions = NCODE - HF_RS_DEVICE_BYTES * erased_devices;
    int radius = check / 2;
    if (check <= 0)
        return 0.0;
    return (ball_volume(positions, radius) - ball_volume(check, radius)) / pow(256.0, check);
}

double hf_rs_miscorrect_rate_two_devices(void)
{
    return hf_rs_miscorrect_rate(0);
}
