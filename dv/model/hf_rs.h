/* RS(80,64) reference codec */

#ifndef HF_RS_H
#define HF_RS_H

#include <stdint.h>

#define HF_RS_DATA_BYTES 64
#define HF_RS_CHECK_BYTES 16
#define HF_RS_CODE_BYTES 80
#define HF_RS_DEVICE_BYTES 8
#define HF_RS_DEVICES 10
#define HF_RS_POISON_BYTE 0x5a

#ifdef __cplusplus
extern "C" {
#endif

/* Field arithmetic over 0x11D */
uint8_t hf_gf_mul(uint8_t a, uint8_t b);
uint8_t hf_gf_inv(uint8_t a);
uint8_t hf_gf_pow_alpha(int power);

/* Codec on codeword byte order (byte i is the coefficient of x^(79-i)) */
void hf_rs_encode(const uint8_t data[HF_RS_DATA_BYTES], uint8_t check[HF_RS_CHECK_BYTES]);
void hf_rs_remainder(const uint8_t cw[HF_RS_CODE_BYTES], uint8_t rem[HF_RS_CHECK_BYTES]);
void hf_rs_syndromes(const uint8_t cw[HF_RS_CODE_BYTES], uint8_t syn[HF_RS_CHECK_BYTES]);
void hf_rs_syndromes_from_remainder(const uint8_t rem[HF_RS_CHECK_BYTES],
                                    uint8_t syn[HF_RS_CHECK_BYTES]);
int hf_rs_is_poison(const uint8_t rem[HF_RS_CHECK_BYTES]);
void hf_rs_poison(uint8_t cw[HF_RS_CODE_BYTES]);

/* Decode in place, erasure_dev -1 for none; 0 on success, -1 with the word unchanged */
int hf_rs_decode(uint8_t cw[HF_RS_CODE_BYTES], int erasure_dev, int *num_corrected);

/* Line layouts of the corrector */
#define HF_RS_LAYOUT_NORMAL 0
#define HF_RS_LAYOUT_DEGRADED 1
#define HF_RS_LAYOUT_SPARED 2

/*
 * Correct one line as the corrector sees it: data and check as delivered by the fast check, in
 * the given layout. 0 with the corrected data, changed symbols per physical device and the
 * failed-group flag, or -1 with the data unchanged, zero counts and the flag low.
 */
int hf_rs_correct_line(const uint8_t data[HF_RS_DATA_BYTES], const uint8_t check[HF_RS_CHECK_BYTES],
                       int mode, int failed_dev, uint8_t out[HF_RS_DATA_BYTES],
                       int dev_count[HF_RS_DEVICES], int *failed_only);

/* Bus layout: data byte i in wdata[i], check byte j in wuser[j] */
void hf_rs_from_bus(const uint8_t wdata[HF_RS_DATA_BYTES],
                    const uint8_t wuser[HF_RS_CHECK_BYTES], uint8_t cw[HF_RS_CODE_BYTES]);
void hf_rs_to_bus(const uint8_t cw[HF_RS_CODE_BYTES], uint8_t wdata[HF_RS_DATA_BYTES],
                  uint8_t wuser[HF_RS_CHECK_BYTES]);

/* Miscorrection probability of uniformly random garbage, from theory */
double hf_rs_miscorrect_rate(int erased_devices);
double hf_rs_miscorrect_rate_two_devices(void);

#ifdef __cplusplus
}
#endif

#endif
