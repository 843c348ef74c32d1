/* ============================================================================
 * macl_sig_index_check.c
 * Second computation of the signature index, table audit
 * ============================================================================ */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "macl_sig_model.h"

/* ----------------------------------------------------------------------------
 * CRCs in the normal bit order
 * ------------------------------------------------------------------------- */
/* The reflected CRC is computed here MSB first with the normal polynomial, on
 * bit-reversed bytes, and the result is bit-reversed at the end. */
static uint32_t table_a[256];
static uint32_t table_b[256];
static uint8_t sbox[256];
static int tables_ready;

static uint8_t reverse8(uint8_t value) {
  uint8_t result = 0;
  for (int i = 0; i < 8; i++) {
    if (value & (1u << i)) result |= (uint8_t)(0x80u >> i);
  }
  return result;
}

static uint32_t reverse32(uint32_t value) {
  return ((uint32_t)reverse8((uint8_t)value) << 24) |
         ((uint32_t)reverse8((uint8_t)(value >> 8)) << 16) |
         ((uint32_t)reverse8((uint8_t)(value >> 16)) << 8) | reverse8((uint8_t)(value >> 24));
}

static void fill_crc_table(uint32_t *table, uint32_t poly) {
  for (uint32_t i = 0; i < 256; i++) {
    uint64_t r = (uint64_t)i << 24;
    for (int bit = 0; bit < 8; bit++) {
      r <<= 1;
      if (r & 0x100000000ull) r ^= 0x100000000ull | poly;
    }
    table[i] = (uint32_t)r;
  }
}

static uint32_t crc_normal(const uint32_t *table, const uint8_t *data, int length) {
  uint32_t crc = 0xFFFFFFFFu;
  for (int i = 0; i < length; i++) {
    crc = (crc << 8) ^ table[((crc >> 24) ^ reverse8(data[i])) & 0xFF];
  }
  return reverse32(crc) ^ 0xFFFFFFFFu;
}

/* ----------------------------------------------------------------------------
 * GF(2^8) and the S-box
 * ------------------------------------------------------------------------- */
static uint8_t gf_mul(uint8_t x, uint8_t y) {
  unsigned int product = 0;
  unsigned int a = x;
  for (int i = 0; i < 8; i++) {
    if (y & (1u << i)) product ^= a << i;
  }
  for (int bit = 14; bit >= 8; bit--) {
    if (product & (1u << bit)) product ^= 0x11Bu << (bit - 8);
  }
  return (uint8_t)product;
}

/* x^254 is the inverse, and 0 maps to 0 */
static uint8_t gf_inverse(uint8_t x) {
  uint8_t result = 1;
  uint8_t base = x;
  unsigned int exponent = 254;
  while (exponent) {
    if (exponent & 1u) result = gf_mul(result, base);
    base = gf_mul(base, base);
    exponent >>= 1;
  }
  return x == 0 ? 0 : result;
}

static uint8_t rotl8(uint8_t value, int shift) {
  return (uint8_t)((value << shift) | (value >> (8 - shift)));
}

static void prepare(void) {
  if (tables_ready) return;
  fill_crc_table(table_a, 0x04C11DB7u);
  fill_crc_table(table_b, 0x1EDC6F41u);
  for (int i = 0; i < 256; i++) {
    uint8_t b = gf_inverse((uint8_t)i);
    sbox[i] = (uint8_t)(b ^ rotl8(b, 1) ^ rotl8(b, 2) ^ rotl8(b, 3) ^ rotl8(b, 4) ^ 0x63);
  }
  tables_ready = 1;
}

static uint32_t mix_check(uint32_t x) {
  static const uint8_t matrix[4][4] = {{2, 3, 1, 1}, {1, 2, 3, 1}, {1, 1, 2, 3}, {3, 1, 1, 2}};
  uint8_t s[4];
  uint32_t result = 0;
  for (int i = 0; i < 4; i++) s[i] = sbox[(uint8_t)(x >> (8 * i))];
  for (int row = 0; row < 4; row++) {
    uint8_t t = 0;
    for (int col = 0; col < 4; col++) t ^= gf_mul(matrix[row][col], s[col]);
    result |= (uint32_t)sbox[t] << (8 * row);
  }
  return result;
}

void macl_sig_check_hash(const uint8_t *key, int key_length, uint64_t seed, uint32_t *crc_a,
                         uint32_t *crc_b, uint32_t *hash_a, uint32_t *hash_b) {
  uint32_t a;
  uint32_t b;
  prepare();
  a = crc_normal(table_a, key, key_length);
  b = crc_normal(table_b, key, key_length);
  if (crc_a) *crc_a = a;
  if (crc_b) *crc_b = b;
  if (hash_a) *hash_a = mix_check(a ^ (uint32_t)(seed & 0xFFFFFFFFull));
  if (hash_b) *hash_b = mix_check(b ^ (uint32_t)(seed >> 32));
}

/* ----------------------------------------------------------------------------
 * Index in 64-bit arithmetic
 * ------------------------------------------------------------------------- */
uint32_t macl_sig_check_index(const uint8_t *key, int key_length, uint64_t seed, int buckets,
                              const uint16_t *pilot, int count) {
  uint32_t hash_a;
  uint32_t hash_b;
  uint64_t bucket;
  uint64_t word;
  uint64_t v;
  macl_sig_check_hash(key, key_length, seed, NULL, NULL, &hash_a, &hash_b);
  bucket = ((uint64_t)hash_a * (uint64_t)buckets) >> 32;
  word = pilot[bucket];
  v = ((uint64_t)(hash_a % 65536u) + (word % 256u) * ((uint64_t)(hash_b % 65536u) | 1u) +
       256u * (word / 256u)) %
      65536u;
  return (uint32_t)((v * (uint64_t)count) / 65536u);
}

/* ----------------------------------------------------------------------------
 * Table audit
 * ------------------------------------------------------------------------- */
#define MAX_REPORTS 10

static int fault(int *faults, int cls, const char *what, int index, int value) {
  if (*faults < MAX_REPORTS) {
    fprintf(stderr, "macl_sig_index_check: ERROR class %d: %s (%d, %d)\n", cls, what, index,
            value);
  }
  return ++*faults;
}

static void check_entry(int cls, const macl_sig_t *sig, int sig_index, int entry_index,
                        int *faults) {
  unsigned int words[MACL_SIG_ENTRY_WORDS];
  unsigned int meta;
  for (int w = 0; w < MACL_SIG_ENTRY_WORDS; w++) words[w] = macl_sig_entry_word(sig, w);
  meta = words[MACL_SIG_ENTRY_WORDS - 1];
  if ((int)((meta >> 16) & 0x3F) != sig->length || (meta >> 22) != 0) {
    fault(faults, cls, "entry length differs from its signature", entry_index, sig_index);
  }
  if ((int)(meta & 0xFFFF) != (sig->id & 0xFFFF)) {
    fault(faults, cls, "entry ID differs from its signature", entry_index, sig_index);
  }
  for (int b = 0; b < MACL_SIG_MODEL_MAX_BYTES; b++) {
    unsigned int stored = (words[b / 4] >> (8 * (b % 4))) & 0xFFu;
    unsigned int expected = b < sig->length ? sig->bytes[sig->length - 1 - b] : 0u;
    if (stored != expected) {
      fault(faults, cls, "entry byte differs from its signature", entry_index, b);
      break;
    }
  }
}

int macl_sig_index_check(int cls, const macl_sig_t *sigs, int count,
                         const macl_sig_table_t *table) {
  int key_length = macl_sig_class_key_length(cls);
  int faults = 0;
  int *seen;

  if (table->count != count) fault(&faults, cls, "table count differs", table->count, count);
  if (count == 0 || table->count != count) return faults;

  seen = (int *)calloc((size_t)count, sizeof(int));

  /* Every signature on its own entry */
  for (int i = 0; i < count; i++) {
    const macl_sig_t *sig = &sigs[i];
    uint32_t index = macl_sig_check_index(sig->bytes + sig->length - key_length, key_length,
                                          table->seed, table->buckets, table->pilot, count);
    if (index >= (uint32_t)count) {
      fault(&faults, cls, "index at or above the count", i, (int)index);
      continue;
    }
    if (table->slot[index] != i) {
      fault(&faults, cls, "signature's index holds another entry", i, (int)index);
      continue;
    }
    seen[index]++;
    check_entry(cls, sig, i, (int)index, &faults);
  }

  /* Every entry below the count written once */
  for (int index = 0; index < count; index++) {
    int slot = table->slot[index];
    if (slot < 0 || slot >= count) fault(&faults, cls, "entry not written", index, slot);
    if (seen[index] != 1) fault(&faults, cls, "entry named by no signature", index, seen[index]);
  }
  for (int index = count; index < table->capacity; index++) {
    if (table->slot[index] != -1) fault(&faults, cls, "entry above the count", index, 0);
  }

  free(seen);
  if (faults > MAX_REPORTS) {
    fprintf(stderr, "macl_sig_index_check: class %d: %d faults in all\n", cls, faults);
  }
  return faults;
}
