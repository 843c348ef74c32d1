/* ============================================================================
 * macl_sig_hash_ref.c
 * Reference CRC pair and S-box mixing for DPI
 * ============================================================================ */

#include <stdint.h>
#include <string.h>

#include "svdpi.h"

/* Verilator compiles this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif
void macl_sig_hash_ref(const svBitVecVal *key, int length, long long seed, int *crc_a, int *crc_b,
                       int *hash_a, int *hash_b);
int macl_sig_hash_ref_selftest(void);
int macl_sig_sbox_ref(int value);
#ifdef __cplusplus
}
#endif

/* ----------------------------------------------------------------------------
 * CRC, one bit at a time, reflected
 * ---------------------------------------------------------------------------- */
static uint32_t crc_reflected(uint32_t poly, const uint8_t *data, int length)
{
    uint32_t crc = 0xFFFFFFFFu;

    for (int i = 0; i < length; i++) {
        crc ^= data[i];
        for (int bit = 0; bit < 8; bit++)
            crc = (crc & 1u) ? (crc >> 1) ^ poly : crc >> 1;
    }
    return crc ^ 0xFFFFFFFFu;
}

/* ----------------------------------------------------------------------------
 * GF(2^8) modulo 0x11B
 * ---------------------------------------------------------------------------- */
static uint8_t gf_mul(uint8_t a, uint8_t b)
{
    uint8_t product = 0;

    while (b) {
        if (b & 1u)
            product ^= a;
        a = (uint8_t)((a << 1) ^ ((a & 0x80u) ? 0x1Bu : 0u));
        b >>= 1;
    }
    return product;
}

/* a^254 is the inverse of a, and 0 maps to 0 */
static uint8_t gf_inverse(uint8_t a)
{
    uint8_t result = 1;
    uint8_t base = a;
    unsigned exponent = 254;

    while (exponent) {
        if (exponent & 1u)
            result = gf_mul(result, base);
        base = gf_mul(base, base);
        exponent >>= 1;
    }
    return result;
}

/* Affine map bit by bit: b'[i] = b[i] ^ b[i+4] ^ b[i+5] ^ b[i+6] ^ b[i+7] ^ c[i] */
static uint8_t sbox(uint8_t x)
{
    uint8_t b = gf_inverse(x);
    uint8_t out = 0;

    for (int i = 0; i < 8; i++) {
        unsigned bit = (b >> i) ^ (b >> ((i + 4) % 8)) ^ (b >> ((i + 5) % 8)) ^
                       (b >> ((i + 6) % 8)) ^ (b >> ((i + 7) % 8)) ^ (0x63u >> i);
        out |= (uint8_t)((bit & 1u) << i);
    }
    return out;
}

static uint32_t mix(uint32_t x)
{
    uint8_t s[4];
    uint8_t t[4];
    uint32_t h = 0;

    for (int i = 0; i < 4; i++)
        s[i] = sbox((uint8_t)(x >> (8 * i)));
    t[0] = gf_mul(2, s[0]) ^ gf_mul(3, s[1]) ^ s[2] ^ s[3];
    t[1] = s[0] ^ gf_mul(2, s[1]) ^ gf_mul(3, s[2]) ^ s[3];
    t[2] = s[0] ^ s[1] ^ gf_mul(2, s[2]) ^ gf_mul(3, s[3]);
    t[3] = gf_mul(3, s[0]) ^ s[1] ^ s[2] ^ gf_mul(2, s[3]);
    for (int i = 0; i < 4; i++)
        h |= (uint32_t)sbox(t[i]) << (8 * i);
    return h;
}

/* ----------------------------------------------------------------------------
 * DPI entry points
 * ---------------------------------------------------------------------------- */
/* Key byte i, in stream order, sits in bits 8i+7:8i of key */
void macl_sig_hash_ref(const svBitVecVal *key, int length, long long seed, int *crc_a, int *crc_b,
                       int *hash_a, int *hash_b)
{
    uint8_t bytes[16];
    uint32_t a;
    uint32_t b;

    if (length < 0)
        length = 0;
    if (length > 16)
        length = 16;
    for (int i = 0; i < length; i++)
        bytes[i] = (uint8_t)(key[i / 4] >> (8 * (i % 4)));
    a = crc_reflected(0xEDB88320u, bytes, length);
    b = crc_reflected(0x82F63B78u, bytes, length);
    *crc_a = (int)a;
    *crc_b = (int)b;
    *hash_a = (int)mix(a ^ (uint32_t)seed);
    *hash_b = (int)mix(b ^ (uint32_t)((unsigned long long)seed >> 32));
}

int macl_sig_sbox_ref(int value)
{
    return sbox((uint8_t)value);
}

/* Standard check values and a few S-box entries, returns the failures */
int macl_sig_hash_ref_selftest(void)
{
    static const uint8_t check[] = "123456789";
    int failures = 0;

    failures += crc_reflected(0xEDB88320u, check, 9) != 0xCBF43926u;
    failures += crc_reflected(0x82F63B78u, check, 9) != 0xE3069283u;
    failures += sbox(0x00) != 0x63;
    failures += sbox(0x01) != 0x7C;
    failures += sbox(0x53) != 0xED;
    failures += sbox(0xFF) != 0x16;
    return failures;
}
