/* ============================================================================
 * macl_sig_builder.c
 * Minimal perfect hash table builder for the signature matcher
 * ============================================================================ */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "macl_sig_model.h"

/* ----------------------------------------------------------------------------
 * Hash
 * ------------------------------------------------------------------------- */
static const uint8_t aes_sbox[256] = {
  0x63, 0x7c, 0x77, 0x7b, 0xf2, 0x6b, 0x6f, 0xc5, 0x30, 0x01, 0x67, 0x2b, 0xfe, 0xd7, 0xab, 0x76,
  0xca, 0x82, 0xc9, 0x7d, 0xfa, 0x59, 0x47, 0xf0, 0xad, 0xd4, 0xa2, 0xaf, 0x9c, 0xa4, 0x72, 0xc0,
  0xb7, 0xfd, 0x93, 0x26, 0x36, 0x3f, 0xf7, 0xcc, 0x34, 0xa5, 0xe5, 0xf1, 0x71, 0xd8, 0x31, 0x15,
  0x04, 0xc7, 0x23, 0xc3, 0x18, 0x96, 0x05, 0x9a, 0x07, 0x12, 0x80, 0xe2, 0xeb, 0x27, 0xb2, 0x75,
  0x09, 0x83, 0x2c, 0x1a, 0x1b, 0x6e, 0x5a, 0xa0, 0x52, 0x3b, 0xd6, 0xb3, 0x29, 0xe3, 0x2f, 0x84,
  0x53, 0xd1, 0x00, 0xed, 0x20, 0xfc, 0xb1, 0x5b, 0x6a, 0xcb, 0xbe, 0x39, 0x4a, 0x4c, 0x58, 0xcf,
  0xd0, 0xef, 0xaa, 0xfb, 0x43, 0x4d, 0x33, 0x85, 0x45, 0xf9, 0x02, 0x7f, 0x50, 0x3c, 0x9f, 0xa8,
  0x51, 0xa3, 0x40, 0x8f, 0x92, 0x9d, 0x38, 0xf5, 0xbc, 0xb6, 0xda, 0x21, 0x10, 0xff, 0xf3, 0xd2,
  0xcd, 0x0c, 0x13, 0xec, 0x5f, 0x97, 0x44, 0x17, 0xc4, 0xa7, 0x7e, 0x3d, 0x64, 0x5d, 0x19, 0x73,
  0x60, 0x81, 0x4f, 0xdc, 0x22, 0x2a, 0x90, 0x88, 0x46, 0xee, 0xb8, 0x14, 0xde, 0x5e, 0x0b, 0xdb,
  0xe0, 0x32, 0x3a, 0x0a, 0x49, 0x06, 0x24, 0x5c, 0xc2, 0xd3, 0xac, 0x62, 0x91, 0x95, 0xe4, 0x79,
  0xe7, 0xc8, 0x37, 0x6d, 0x8d, 0xd5, 0x4e, 0xa9, 0x6c, 0x56, 0xf4, 0xea, 0x65, 0x7a, 0xae, 0x08,
  0xba, 0x78, 0x25, 0x2e, 0x1c, 0xa6, 0xb4, 0xc6, 0xe8, 0xdd, 0x74, 0x1f, 0x4b, 0xbd, 0x8b, 0x8a,
  0x70, 0x3e, 0xb5, 0x66, 0x48, 0x03, 0xf6, 0x0e, 0x61, 0x35, 0x57, 0xb9, 0x86, 0xc1, 0x1d, 0x9e,
  0xe1, 0xf8, 0x98, 0x11, 0x69, 0xd9, 0x8e, 0x94, 0x9b, 0x1e, 0x87, 0xe9, 0xce, 0x55, 0x28, 0xdf,
  0x8c, 0xa1, 0x89, 0x0d, 0xbf, 0xe6, 0x42, 0x68, 0x41, 0x99, 0x2d, 0x0f, 0xb0, 0x54, 0xbb, 0x16};

static uint32_t crc_bitwise(const uint8_t *data, int length, uint32_t reflected_poly) {
  uint32_t crc = 0xFFFFFFFFu;
  for (int i = 0; i < length; i++) {
    crc ^= data[i];
    for (int bit = 0; bit < 8; bit++) {
      crc = (crc & 1u) ? (crc >> 1) ^ reflected_poly : crc >> 1;
    }
  }
  return crc ^ 0xFFFFFFFFu;
}

static uint8_t xtime(uint8_t value) {
  return (uint8_t)((value << 1) ^ ((value & 0x80) ? 0x1B : 0x00));
}

static uint32_t mix(uint32_t x) {
  uint8_t s[4];
  uint8_t t[4];
  uint32_t h = 0;

  for (int i = 0; i < 4; i++) s[i] = aes_sbox[(x >> (8 * i)) & 0xFF];

  /* 3 s = 2 s ^ s */
  t[0] = (uint8_t)(xtime(s[0]) ^ xtime(s[1]) ^ s[1] ^ s[2] ^ s[3]);
  t[1] = (uint8_t)(s[0] ^ xtime(s[1]) ^ xtime(s[2]) ^ s[2] ^ s[3]);
  t[2] = (uint8_t)(s[0] ^ s[1] ^ xtime(s[2]) ^ xtime(s[3]) ^ s[3]);
  t[3] = (uint8_t)(xtime(s[0]) ^ s[0] ^ s[1] ^ s[2] ^ xtime(s[3]));

  for (int i = 0; i < 4; i++) h |= (uint32_t)aes_sbox[t[i]] << (8 * i);
  return h;
}

void macl_sig_hash(const uint8_t *key, int key_length, uint64_t seed, uint32_t *crc_a,
                   uint32_t *crc_b, uint32_t *hash_a, uint32_t *hash_b) {
  uint32_t a = crc_bitwise(key, key_length, 0xEDB88320u);
  uint32_t b = crc_bitwise(key, key_length, 0x82F63B78u);
  if (crc_a) *crc_a = a;
  if (crc_b) *crc_b = b;
  if (hash_a) *hash_a = mix(a ^ (uint32_t)seed);
  if (hash_b) *hash_b = mix(b ^ (uint32_t)(seed >> 32));
}

/* ----------------------------------------------------------------------------
 * Seeds
 * ------------------------------------------------------------------------- */
/* First seed of each class, XORed into every attempt */
static uint64_t seed_base[MACL_SIG_CLASSES];

void macl_sig_build_seed_base(int cls, long long seed) {
  if (cls >= 0 && cls < MACL_SIG_CLASSES) seed_base[cls] = (uint64_t)seed;
}

long long macl_sig_build_seed_base_of(int cls) {
  return cls >= 0 && cls < MACL_SIG_CLASSES ? (long long)seed_base[cls] : 0;
}

/* The first attempt uses seed 0, later ones a splitmix64 sequence */
static uint64_t build_seed(int attempt) {
  uint64_t state = 0x9E3779B97F4A7C15ull * (uint64_t)attempt;
  uint64_t z;
  if (attempt == 0) return 0;
  z = state + 0x6A09E667F3BCC909ull;
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

/* ----------------------------------------------------------------------------
 * Placement
 * ------------------------------------------------------------------------- */
typedef struct {
  uint32_t bucket;
  uint16_t f1;
  uint16_t f2;
} key_hash_t;

static int log2_int(int value) {
  int bits = 0;
  while ((1 << bits) < value) bits++;
  return bits;
}

static uint32_t bucket_of(uint32_t hash_a, int buckets) {
  int bits = log2_int(buckets);
  return bits == 0 ? 0 : hash_a >> (32 - bits);
}

/* Every bucket starts its search at its own point, so that built pilots use
 * both displacement bytes and not only the small values. */
static uint32_t search_start(uint64_t seed, int bucket) {
  uint64_t z = seed + 0x9E3779B97F4A7C15ull * (uint64_t)(bucket + 1);
  z = (z ^ (z >> 33)) * 0xFF51AFD7ED558CCDull;
  z = (z ^ (z >> 33)) * 0xC4CEB9FE1A85EC53ull;
  return (uint32_t)(z >> 48);
}

static int pilot_limit = MACL_SIG_PILOTS;

void macl_sig_build_pilot_limit(int limit) {
  pilot_limit = limit < 1 || limit > MACL_SIG_PILOTS ? MACL_SIG_PILOTS : limit;
}

static int place(const key_hash_t *hashes, const int *members, int size, int count,
                 uint32_t start, const uint8_t *used, int *slots) {
  for (int step = 0; step < pilot_limit; step++) {
    uint32_t pilot = (start + (uint32_t)step) & 0xFFFFu;
    uint32_t d0 = pilot & 0xFF;
    uint32_t d1 = pilot >> 8;
    int j;
    for (j = 0; j < size; j++) {
      const key_hash_t *h = &hashes[members[j]];
      uint32_t v = (h->f1 + d0 * h->f2 + 256u * d1) & 0xFFFFu;
      int index = (int)((v * (uint32_t)count) >> 16);
      int k;
      if (used[index]) break;
      for (k = 0; k < j; k++) {
        if (slots[k] == index) break;
      }
      if (k < j) break;
      slots[j] = index;
    }
    if (j == size) return (int)pilot;
  }
  return -1;
}

static int attempt_build(int cls, const macl_sig_t *sigs, int count, uint64_t seed,
                         macl_sig_table_t *table, key_hash_t *hashes, int *order, int *first,
                         int *next, int *bucket_size) {
  int key_length = macl_sig_class_key_length(cls);
  int buckets = table->buckets;
  uint8_t used[MACL_SIG_MAX_CAP];
  int members[MACL_SIG_MAX_CAP];
  int slots[MACL_SIG_MAX_CAP];

  memset(used, 0, sizeof(used));
  for (int b = 0; b < buckets; b++) {
    first[b] = -1;
    bucket_size[b] = 0;
    table->pilot[b] = 0;
  }
  for (int i = 0; i < table->capacity; i++) table->slot[i] = -1;

  /* Hashes, bucket lists in set order */
  for (int i = count - 1; i >= 0; i--) {
    uint32_t hash_a;
    uint32_t hash_b;
    const macl_sig_t *sig = &sigs[i];
    macl_sig_hash(sig->bytes + sig->length - key_length, key_length, seed, NULL, NULL, &hash_a,
                  &hash_b);
    hashes[i].bucket = bucket_of(hash_a, buckets);
    hashes[i].f1 = (uint16_t)hash_a;
    hashes[i].f2 = (uint16_t)(hash_b | 1u);
    next[i] = first[hashes[i].bucket];
    first[hashes[i].bucket] = i;
    bucket_size[hashes[i].bucket]++;
  }

  /* Largest first, lower bucket first among equals */
  for (int b = 0; b < buckets; b++) order[b] = b;
  for (int i = 1; i < buckets; i++) {
    int b = order[i];
    int j = i - 1;
    while (j >= 0 && bucket_size[order[j]] < bucket_size[b]) {
      order[j + 1] = order[j];
      j--;
    }
    order[j + 1] = b;
  }

  for (int i = 0; i < buckets; i++) {
    int b = order[i];
    int size = 0;
    int pilot;
    if (bucket_size[b] == 0) break;
    for (int m = first[b]; m >= 0; m = next[m]) members[size++] = m;
    pilot = place(hashes, members, size, count, search_start(seed, b), used, slots);
    if (pilot < 0) return -1;
    table->pilot[b] = (uint16_t)pilot;
    for (int j = 0; j < size; j++) {
      used[slots[j]] = 1;
      table->slot[slots[j]] = members[j];
    }
  }
  return 0;
}

int macl_sig_build_table(int cls, const macl_sig_t *sigs, int count, macl_sig_table_t *table) {
  key_hash_t *hashes;
  int *order;
  int *first;
  int *next;
  int *bucket_size;
  int status = -1;
  uint64_t base = cls >= 0 && cls < MACL_SIG_CLASSES ? seed_base[cls] : 0;

  table->count = count;
  table->seed = base;
  table->seeds_tried = 0;
  for (int b = 0; b < table->buckets; b++) table->pilot[b] = 0;
  for (int i = 0; i < table->capacity; i++) table->slot[i] = -1;
  if (count < 0 || count > table->capacity) {
    fprintf(stderr, "macl_sig_build: class %d count %d outside 0 to %d\n", cls, count,
            table->capacity);
    table->count = 0;
    return 1;
  }
  if (count == 0) return 0;

  hashes = (key_hash_t *)malloc(sizeof(key_hash_t) * (size_t)count);
  next = (int *)malloc(sizeof(int) * (size_t)count);
  order = (int *)malloc(sizeof(int) * (size_t)table->buckets);
  first = (int *)malloc(sizeof(int) * (size_t)table->buckets);
  bucket_size = (int *)malloc(sizeof(int) * (size_t)table->buckets);

  for (int attempt = 0; attempt < MACL_SIG_MAX_SEEDS; attempt++) {
    uint64_t seed = build_seed(attempt) ^ base;
    table->seeds_tried = attempt + 1;
    if (attempt_build(cls, sigs, count, seed, table, hashes, order, first, next, bucket_size) ==
        0) {
      table->seed = seed;
      status = 0;
      break;
    }
  }

  free(hashes);
  free(next);
  free(order);
  free(first);
  free(bucket_size);

  if (status != 0) {
    fprintf(stderr,
            "macl_sig_build: ERROR class %d with %d signatures found no pilot for a bucket "
            "within %d seeds\n",
            cls, count, MACL_SIG_MAX_SEEDS);
    for (int b = 0; b < table->buckets; b++) table->pilot[b] = 0;
    for (int i = 0; i < table->capacity; i++) table->slot[i] = -1;
    table->count = 0;
    return 1;
  }
  return 0;
}

/* ----------------------------------------------------------------------------
 * Lookup through the built tables
 * ------------------------------------------------------------------------- */
int macl_sig_table_index_of(const macl_sig_table_t *table, int cls, const uint8_t *key) {
  uint32_t hash_a;
  uint32_t hash_b;
  uint32_t pilot;
  uint32_t v;
  if (table->count == 0) return -1;
  macl_sig_hash(key, macl_sig_class_key_length(cls), table->seed, NULL, NULL, &hash_a, &hash_b);
  pilot = table->pilot[bucket_of(hash_a, table->buckets)];
  v = ((hash_a & 0xFFFFu) + (pilot & 0xFFu) * ((hash_b & 0xFFFFu) | 1u) + 256u * (pilot >> 8)) &
      0xFFFFu;
  return (int)((v * (uint32_t)table->count) >> 16);
}

/* ----------------------------------------------------------------------------
 * Register words of an entry
 * ------------------------------------------------------------------------- */
unsigned int macl_sig_entry_word(const macl_sig_t *sig, int word) {
  unsigned int value = 0;
  if (word == MACL_SIG_ENTRY_WORDS - 1) {
    return ((unsigned int)sig->length << 16) | ((unsigned int)sig->id & 0xFFFFu);
  }
  for (int k = 0; k < 4; k++) {
    int i = 4 * word + k;
    if (i < sig->length) value |= (unsigned int)sig->bytes[sig->length - 1 - i] << (8 * k);
  }
  return value;
}
