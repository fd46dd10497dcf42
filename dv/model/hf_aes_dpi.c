/* AES and XTS model calls for testbenches */

#include <stdint.h>

#include "hf_aes.h"
#include "svdpi.h"

/* Verilator compiles this file as C++, so keep the DPI names unmangled */
#ifdef __cplusplus
extern "C" {
#endif

/* Byte k of a packed vector is bits [8k+7:8k] */
static void unpack(const svBitVecVal *bits, uint8_t *bytes, int count)
{
    for (int k = 0; k < count; k++)
        bytes[k] = (uint8_t)(bits[k / 4] >> (8 * (k % 4)));
}

static void pack(const uint8_t *bytes, svBitVecVal *bits, int count)
{
    for (int w = 0; w < count / 4; w++)
        bits[w] = 0;
    for (int k = 0; k < count; k++)
        bits[k / 4] |= (svBitVecVal)bytes[k] << (8 * (k % 4));
}

void hf_model_aes_encrypt(const svBitVecVal *key, const svBitVecVal *in, svBitVecVal *out)
{
    uint8_t key_bytes[HF_AES_KEY_BYTES], in_bytes[HF_AES_BLOCK_BYTES], out_bytes[HF_AES_BLOCK_BYTES];
    unpack(key, key_bytes, HF_AES_KEY_BYTES);
    unpack(in, in_bytes, HF_AES_BLOCK_BYTES);
    hf_aes_encrypt(key_bytes, in_bytes, out_bytes);
    pack(out_bytes, out, HF_AES_BLOCK_BYTES);
}

void hf_model_aes_decrypt(const svBitVecVal *key, const svBitVecVal *in, svBitVecVal *out)
{
    uint8_t key_bytes[HF_AES_KEY_BYTES], in_bytes[HF_AES_BLOCK_BYTES], out_bytes[HF_AES_BLOCK_BYTES];
    unpack(key, key_bytes, HF_AES_KEY_BYTES);
    unpack(in, in_bytes, HF_AES_BLOCK_BYTES);
    hf_aes_decrypt(key_bytes, in_bytes, out_bytes);
    pack(out_bytes, out, HF_AES_BLOCK_BYTES);
}

void hf_model_aes_last_key(const svBitVecVal *key, svBitVecVal *last)
{
    uint8_t key_bytes[HF_AES_KEY_BYTES], last_bytes[HF_AES_KEY_BYTES];
    unpack(key, key_bytes, HF_AES_KEY_BYTES);
    hf_aes_last_round_key(key_bytes, last_bytes);
    pack(last_bytes, last, HF_AES_KEY_BYTES);
}

void hf_model_aes_decrypt_last(const svBitVecVal *last, const svBitVecVal *in, svBitVecVal *out)
{
    uint8_t last_bytes[HF_AES_KEY_BYTES], in_bytes[HF_AES_BLOCK_BYTES], out_bytes[HF_AES_BLOCK_BYTES];
    unpack(last, last_bytes, HF_AES_KEY_BYTES);
    unpack(in, in_bytes, HF_AES_BLOCK_BYTES);
    hf_aes_decrypt_last(last_bytes, in_bytes, out_bytes);
    pack(out_bytes, out, HF_AES_BLOCK_BYTES);
}

void hf_model_xts_tweak(const svBitVecVal *key2, int subch, long long line, svBitVecVal *tweak)
{
    uint8_t key_bytes[HF_AES_KEY_BYTES], tweak_bytes[HF_AES_BLOCK_BYTES];
    unpack(key2, key_bytes, HF_AES_KEY_BYTES);
    hf_xts_tweak(key_bytes, subch, (uint32_t)line, tweak_bytes);
    pack(tweak_bytes, tweak, HF_AES_BLOCK_BYTES);
}

void hf_model_xts_mul_alpha(const svBitVecVal *in, svBitVecVal *out)
{
    uint8_t bytes[HF_AES_BLOCK_BYTES];
    unpack(in, bytes, HF_AES_BLOCK_BYTES);
    hf_xts_mul_alpha(bytes);
    pack(bytes, out, HF_AES_BLOCK_BYTES);
}

void hf_model_xts_encrypt(const svBitVecVal *key1, const svBitVecVal *key2, int subch, long long line,
                          const svBitVecVal *in, svBitVecVal *out)
{
    uint8_t key1_bytes[HF_AES_KEY_BYTES], key2_bytes[HF_AES_KEY_BYTES];
    uint8_t in_bytes[HF_XTS_LINE_BYTES], out_bytes[HF_XTS_LINE_BYTES];
    unpack(key1, key1_bytes, HF_AES_KEY_BYTES);
    unpack(key2, key2_bytes, HF_AES_KEY_BYTES);
    unpack(in, in_bytes, HF_XTS_LINE_BYTES);
    hf_xts_encrypt_line(key1_bytes, key2_bytes, subch, (uint32_t)line, in_bytes, out_bytes);
    pack(out_bytes, out, HF_XTS_LINE_BYTES);
}

void hf_model_xts_decrypt(const svBitVecVal *key1, const svBitVecVal *key2, int subch, long long line,
                          const svBitVecVal *in, svBitVecVal *out)
{
    uint8_t key1_bytes[HF_AES_KEY_BYTES], key2_bytes[HF_AES_KEY_BYTES];
    uint8_t in_bytes[HF_XTS_LINE_BYTES], out_bytes[HF_XTS_LINE_BYTES];
    unpack(key1, key1_bytes, HF_AES_KEY_BYTES);
    unpack(key2, key2_bytes, HF_AES_KEY_BYTES);
    unpack(in, in_bytes, HF_XTS_LINE_BYTES);
    hf_xts_decrypt_line(key1_bytes, key2_bytes, subch, (uint32_t)line, in_bytes, out_bytes);
    pack(out_bytes, out, HF_XTS_LINE_BYTES);
}

/* One line from its first tweak T0 = AES-Enc(K2, tweak input), for data units longer than a line */
void hf_model_xts_decrypt_t0(const svBitVecVal *key1, const svBitVecVal *t0, const svBitVecVal *in,
                             svBitVecVal *out)
{
    uint8_t key1_bytes[HF_AES_KEY_BYTES], tweak[HF_AES_BLOCK_BYTES];
    uint8_t in_bytes[HF_XTS_LINE_BYTES], out_bytes[HF_XTS_LINE_BYTES];
    uint8_t block[HF_AES_BLOCK_BYTES], plain[HF_AES_BLOCK_BYTES];
    unpack(key1, key1_bytes, HF_AES_KEY_BYTES);
    unpack(t0, tweak, HF_AES_BLOCK_BYTES);
    unpack(in, in_bytes, HF_XTS_LINE_BYTES);
    for (int j = 0; j < HF_XTS_LINE_BLOCKS; j++) {
        for (int k = 0; k < HF_AES_BLOCK_BYTES; k++)
            block[k] = in_bytes[HF_AES_BLOCK_BYTES * j + k] ^ tweak[k];
        hf_aes_decrypt(key1_bytes, block, plain);
        for (int k = 0; k < HF_AES_BLOCK_BYTES; k++)
            out_bytes[HF_AES_BLOCK_BYTES * j + k] = plain[k] ^ tweak[k];
        hf_xts_mul_alpha(tweak);
    }
    pack(out_bytes, out, HF_XTS_LINE_BYTES);
}

#ifdef __cplusplus
}
#endif
