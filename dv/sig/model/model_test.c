/* ============================================================================
 * model_test.c
 * Self-test of the signature model, builder and index check
 * ============================================================================ */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <time.h>

#include "macl_sig_model.h"
#include "macl_sig_regs.h"

static int failures;
static int checks;

#define CHECK(cond, ...)                          \
  do {                                            \
    checks++;                                     \
    if (!(cond)) {                                \
      failures++;                                 \
      printf("FAIL %s:%d: ", __FILE__, __LINE__); \
      printf(__VA_ARGS__);                        \
      printf("\n");                               \
    }                                             \
  } while (0)

static double now(void) {
  struct timespec ts;
  clock_gettime(CLOCK_MONOTONIC, &ts);
  return (double)ts.tv_sec + 1e-9 * (double)ts.tv_nsec;
}

static uint64_t rng_state = 0x4D41434C53494754ull;

static uint64_t draw(void) {
  uint64_t z = (rng_state += 0x9E3779B97F4A7C15ull);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

/* ----------------------------------------------------------------------------
 * Hash vectors
 * ------------------------------------------------------------------------- */
typedef struct {
  const char *key;
  uint64_t seed;
  uint32_t crc_a;
  uint32_t crc_b;
  uint32_t hash_a;
  uint32_t hash_b;
} vector_t;

static const vector_t vectors[] = {
  {"abcd", 0, 0xED82CD11u, 0x92C80A31u, 0xEE8EEC97u, 0x1AF44D14u},
  {"abcd", 0x0123456789ABCDEFull, 0xED82CD11u, 0x92C80A31u, 0x90297431u, 0x6FEC58B9u},
  {"GET /cgi", 0, 0xAA85C52Bu, 0xAB9BABDEu, 0xDA5DC2C3u, 0x2AA11787u},
  {"0123456789abcdef", 0xFEDCBA9876543210ull, 0x68C4F033u, 0x42D3119Eu, 0x1FFCAEC7u,
   0xA82F207Fu},
};

typedef void (*hash_fn)(const uint8_t *, int, uint64_t, uint32_t *, uint32_t *, uint32_t *,
                        uint32_t *);

static void test_vectors(const char *name, hash_fn hash) {
  uint32_t crc_a;
  uint32_t crc_b;
  uint32_t hash_a;
  uint32_t hash_b;

  hash((const uint8_t *)"123456789", 9, 0, &crc_a, &crc_b, NULL, NULL);
  CHECK(crc_a == 0xCBF43926u, "%s crcA of 123456789 is %08X", name, crc_a);
  CHECK(crc_b == 0xE3069283u, "%s crcB of 123456789 is %08X", name, crc_b);

  for (size_t v = 0; v < sizeof(vectors) / sizeof(vectors[0]); v++) {
    const vector_t *t = &vectors[v];
    hash((const uint8_t *)t->key, (int)strlen(t->key), t->seed, &crc_a, &crc_b, &hash_a, &hash_b);
    CHECK(crc_a == t->crc_a && crc_b == t->crc_b && hash_a == t->hash_a && hash_b == t->hash_b,
          "%s vector %s: %08X %08X %08X %08X", name, t->key, crc_a, crc_b, hash_a, hash_b);
  }
}

static void test_hash(void) {
  macl_sig_table_t table;
  uint16_t pilots[256];
  int mismatches = 0;

  test_vectors("builder", macl_sig_hash);
  test_vectors("check", macl_sig_check_hash);

  /* Index example: abcd, seed 0, 256 buckets, n 1000, pilot 0x0102 */
  memset(&table, 0, sizeof(table));
  table.capacity = 1024;
  table.buckets = 256;
  table.count = 1000;
  table.pilot[238] = 0x0102;
  memset(pilots, 0, sizeof(pilots));
  pilots[238] = 0x0102;
  CHECK(macl_sig_table_index_of(&table, 0, (const uint8_t *)"abcd") == 530,
        "builder index of abcd is %d", macl_sig_table_index_of(&table, 0, (const uint8_t *)"abcd"));
  CHECK(macl_sig_check_index((const uint8_t *)"abcd", 4, 0, 256, pilots, 1000) == 530,
        "check index of abcd is %u",
        macl_sig_check_index((const uint8_t *)"abcd", 4, 0, 256, pilots, 1000));
  table.pilot[238] = 0;
  CHECK(macl_sig_table_index_of(&table, 0, (const uint8_t *)"abcd") != 530,
        "index of abcd ignores its bucket's pilot");

  /* Both computations over random keys, seeds, pilots and counts */
  for (int trial = 0; trial < 200000; trial++) {
    uint8_t key[16];
    int cls = (int)(draw() % 3);
    int key_length = macl_sig_class_key_length(cls);
    uint64_t seed = trial < 1000 ? 0 : draw();
    uint32_t h[4];
    uint32_t g[4];
    int builder_index;
    uint32_t check_index;
    for (int i = 0; i < key_length; i++) key[i] = (uint8_t)draw();
    macl_sig_hash(key, key_length, seed, &h[0], &h[1], &h[2], &h[3]);
    macl_sig_check_hash(key, key_length, seed, &g[0], &g[1], &g[2], &g[3]);
    memset(&table, 0, sizeof(table));
    table.capacity = 2048;
    table.buckets = 1 << (draw() % 10);
    table.count = 1 + (int)(draw() % 2048);
    table.seed = seed;
    for (int b = 0; b < table.buckets; b++) table.pilot[b] = (uint16_t)draw();
    builder_index = macl_sig_table_index_of(&table, cls, key);
    check_index = macl_sig_check_index(key, key_length, seed, table.buckets, table.pilot,
                                       table.count);
    if (memcmp(h, g, sizeof(h)) != 0 || builder_index != (int)check_index ||
        builder_index >= table.count) {
      mismatches++;
    }
  }
  CHECK(mismatches == 0, "the two hash and index computations differ on %d keys", mismatches);
}

/* ----------------------------------------------------------------------------
 * Signature sets
 * ------------------------------------------------------------------------- */
static void add_text(const char *text, int id, int expected) {
  int bytes[64];
  int length = (int)strlen(text);
  int status;
  for (int i = 0; i < length; i++) bytes[i] = (unsigned char)text[i];
  status = macl_sig_set_add(bytes, length, id);
  CHECK(status == expected, "add %s returned %d, expected %d", text, status, expected);
}

static void test_set_rules(void) {
  int bytes[32];
  int rejected;
  macl_sig_table_t table;
  macl_sig_t sigs[5];

  macl_sig_config(8, 1024, 2048, 1024);
  add_text("abcd", 1, 0);
  add_text("xabcd", 2, MACL_SIG_MODEL_ERR_DUPLICATE);
  add_text("abc", 3, MACL_SIG_MODEL_ERR_LENGTH);
  add_text("0123456789abcdef0123456789abcdefX", 4, MACL_SIG_MODEL_ERR_LENGTH);
  add_text("zzzabcd", 5, MACL_SIG_MODEL_ERR_DUPLICATE);
  add_text("zzzabcde", 6, 1);
  add_text("yzzzabcde", 7, MACL_SIG_MODEL_ERR_DUPLICATE);
  add_text("0123456789abcdef", 8, 2);
  add_text("X0123456789abcdef", 9, MACL_SIG_MODEL_ERR_DUPLICATE);
  add_text("X0123456789abcdeg", 10, 2);
  CHECK(macl_sig_set_size(0) == 1 && macl_sig_set_size(1) == 1 && macl_sig_set_size(2) == 2,
        "set sizes %d %d %d", macl_sig_set_size(0), macl_sig_set_size(1), macl_sig_set_size(2));
  CHECK(macl_sig_set_rejected() == 4, "rejected %d", macl_sig_set_rejected());

  /* Full class */
  macl_sig_config(2, 4, 4, 4);
  CHECK(macl_sig_set_generate(MACL_SIG_KIND_RANDOM, 0, -1, 1) == 4, "formal fill");
  for (int i = 0; i < 32; i++) bytes[i] = 0x41 + i;
  CHECK(macl_sig_set_add(bytes, 5, 99) == MACL_SIG_MODEL_ERR_FULL, "add to a full class");
  CHECK(macl_sig_set_generate(MACL_SIG_KIND_RANDOM, 0, 1, 2) == MACL_SIG_MODEL_ERR_FULL,
        "generate into a full class");
  CHECK(macl_sig_config(3, 4, 4, 4) == MACL_SIG_MODEL_ERR_CONFIG, "beat width 3 taken");
  CHECK(macl_sig_config(8, 4, 4096, 4) == MACL_SIG_MODEL_ERR_CONFIG, "capacity 4096 taken");

  /* Generated structured keys are unique, so regenerating them is refused */
  macl_sig_config(8, 1024, 2048, 1024);
  CHECK(macl_sig_set_generate(MACL_SIG_KIND_ASCII, 0, 100, 0) == 100, "ascii 100");
  rejected = macl_sig_set_rejected();
  CHECK(macl_sig_set_generate(MACL_SIG_KIND_ASCII, 0, 10, 50) == 10, "ascii 10 more");
  CHECK(macl_sig_set_rejected() == rejected + 50, "ascii overlap rejected %d",
        macl_sig_set_rejected() - rejected);

  /* The builder refuses more signatures than its capacity */
  memset(&table, 0, sizeof(table));
  memset(sigs, 0, sizeof(sigs));
  table.capacity = 4;
  table.buckets = 1;
  for (int i = 0; i < 5; i++) {
    sigs[i].length = 4;
    sigs[i].bytes[3] = (uint8_t)i;
  }
  printf("expected error follows\n");
  fflush(stdout);
  CHECK(macl_sig_build_table(0, sigs, 5, &table) != 0, "build above capacity passed");
}

/* ----------------------------------------------------------------------------
 * Builds at full and 70 % load
 * ------------------------------------------------------------------------- */
static const char *kind_names[MACL_SIG_KINDS] = {"random", "counter", "ascii", "prefix"};

static int check_set_shape(int cls) {
  int lengths[33] = {0};
  int span = macl_sig_max_length(cls) - macl_sig_min_length(cls) + 1;
  int seen = 0;
  for (int i = 0; i < macl_sig_set_size(cls); i++) lengths[macl_sig_set_length(cls, i)]++;
  for (int l = macl_sig_min_length(cls); l <= macl_sig_max_length(cls); l++) seen += lengths[l] > 0;
  return seen == span;
}

static void test_builds(int beat_bytes, int cap0, int cap1, int cap2) {
  static const int loads[2] = {100, 70};
  int pilots = 0;
  int pilots_high = 0;
  printf("build %d-byte beats, capacities %d %d %d\n", beat_bytes, cap0, cap1, cap2);
  printf("  %-8s %-5s %21s %21s %21s %8s\n", "kind", "load", "class 0 n/seeds/ms",
         "class 1 n/seeds/ms", "class 2 n/seeds/ms", "rejected");
  for (int kind = 0; kind < MACL_SIG_KINDS; kind++) {
    for (int l = 0; l < 2; l++) {
      char cells[3][32];
      macl_sig_config(beat_bytes, cap0, cap1, cap2);
      for (int cls = 0; cls < 3; cls++) {
        int count = macl_sig_class_capacity(cls) * loads[l] / 100;
        int added = macl_sig_set_generate(kind, cls, count, 1000 * kind + 10 * l + cls);
        CHECK(added == count, "%s class %d generated %d of %d", kind_names[kind], cls, added,
              count);
        if (count >= 64) {
          CHECK(check_set_shape(cls), "%s class %d lengths not spread", kind_names[kind], cls);
        }
      }
      for (int cls = 0; cls < 3; cls++) {
        double start = now();
        int status = macl_sig_build(cls);
        double ms = 1000.0 * (now() - start);
        CHECK(status == 0, "%s load %d class %d build failed", kind_names[kind], loads[l], cls);
        CHECK(macl_sig_table_count(cls) == macl_sig_set_size(cls), "count differs");
        snprintf(cells[cls], sizeof(cells[cls]), "%d/%d/%.1f", macl_sig_set_size(cls),
                 macl_sig_build_seeds(cls), ms);
        for (int b = 0; b < macl_sig_class_buckets(cls); b++) {
          pilots_high += macl_sig_table_pilot(cls, b) >= 256;
          pilots++;
        }
      }
      printf("  %-8s %3d %% %21s %21s %21s %8d\n", kind_names[kind], loads[l], cells[0], cells[1],
             cells[2], macl_sig_set_rejected());
    }
  }
  printf("  pilots with d1 above 0: %d of %d\n", pilots_high, pilots);
  if (pilots >= 1000) CHECK(pilots_high > pilots / 2, "pilots mostly below 256");
}

/* Seed retry and the loud failure, with the pilot search cut short */
static void test_retry(void) {
  int retried = 0;
  macl_sig_build_pilot_limit(1);
  for (int set = 0; set < 8; set++) {
    macl_sig_config(2, 4, 4, 4);
    for (int cls = 0; cls < 3; cls++) macl_sig_set_generate(MACL_SIG_KIND_RANDOM, cls, -1, set);
    for (int cls = 0; cls < 3; cls++) {
      if (macl_sig_build(cls) == 0) {
        retried += macl_sig_build_seeds(cls) > 1;
      } else {
        CHECK(macl_sig_build_seeds(cls) == MACL_SIG_MAX_SEEDS, "gave up after %d seeds",
              macl_sig_build_seeds(cls));
      }
    }
  }
  CHECK(retried > 0, "no build needed a second seed");
  printf("with one pilot per bucket, %d formal builds succeeded after a retry\n", retried);

  macl_sig_config(8, 1024, 2048, 1024);
  macl_sig_set_generate(MACL_SIG_KIND_RANDOM, 1, -1, 3);
  printf("expected error follows\n");
  fflush(stdout);
  CHECK(macl_sig_build(1) != 0, "full class 1 built with one pilot per bucket");
  CHECK(macl_sig_build_seeds(1) == MACL_SIG_MAX_SEEDS && macl_sig_table_count(1) == 0,
        "failed build left seeds %d count %d", macl_sig_build_seeds(1), macl_sig_table_count(1));
  macl_sig_build_pilot_limit(0);
  CHECK(macl_sig_build(1) == 0, "full class 1 build after the limit is lifted");
}

/* Builds that start from a chosen seed per class */
static void test_seed_base(void) {
  static const long long bases[MACL_SIG_CLASSES] = {0x0123456789ABCDEFll, 0x7EDCBA9876543211ll,
                                                    0x00000000FFFFFFFFll};
  int bytes[MACL_SIG_MODEL_MAX_BYTES];
  int missed = 0;
  macl_sig_config(8, 1024, 2048, 1024);
  for (int cls = 0; cls < MACL_SIG_CLASSES; cls++) {
    macl_sig_build_seed_base(cls, bases[cls]);
    CHECK(macl_sig_build_seed_base_of(cls) == bases[cls], "class %d seed base not kept", cls);
  }

  /* n = 0 takes the base as well */
  CHECK(macl_sig_build(2) == 0 && macl_sig_table_seed(2) == bases[2],
        "empty class 2 built with seed %llx", (unsigned long long)macl_sig_table_seed(2));

  for (int cls = 0; cls < MACL_SIG_CLASSES; cls++) {
    macl_sig_set_generate(MACL_SIG_KIND_RANDOM, cls, -1, 40 + cls);
    CHECK(macl_sig_build(cls) == 0, "class %d build from a seed base", cls);
    CHECK(macl_sig_build_seeds(cls) > 1 || macl_sig_table_seed(cls) == bases[cls],
          "class %d: first attempt used seed %llx", cls,
          (unsigned long long)macl_sig_table_seed(cls));
    CHECK(macl_sig_table_seed(cls) != 0, "class %d built with seed 0", cls);
    for (int i = 0; i < macl_sig_set_size(cls); i++) {
      int length = macl_sig_set_length(cls, i);
      for (int p = 0; p < length; p++) bytes[p] = macl_sig_set_byte(cls, i, p);
      missed += macl_sig_table_slot(cls, macl_sig_lookup_index(cls, bytes, length)) != i;
    }
  }
  CHECK(missed == 0, "%d signatures not found through tables built from seed bases", missed);

  macl_sig_config(8, 1024, 2048, 1024);
  for (int cls = 0; cls < MACL_SIG_CLASSES; cls++) {
    CHECK(macl_sig_build_seed_base_of(cls) == 0, "class %d seed base kept over a configuration",
          cls);
  }
}

/* The index check finds tables that are wrong */
static void test_check_faults(void) {
  macl_sig_table_t table;
  const macl_sig_t *sigs;
  int count;
  int swap;
  macl_sig_config(8, 1024, 2048, 1024);
  macl_sig_set_generate(MACL_SIG_KIND_PREFIX, 0, -1, 9);
  CHECK(macl_sig_build(0) == 0, "prefix build");
  sigs = macl_sig_set_entry(0, 0);
  count = macl_sig_set_size(0);
  printf("expected errors follow\n");
  fflush(stdout);

  table = *macl_sig_table(0);
  CHECK(macl_sig_index_check(0, sigs, count, &table) == 0, "built table fails the check");
  swap = table.slot[10];
  table.slot[10] = table.slot[11];
  table.slot[11] = swap;
  CHECK(macl_sig_index_check(0, sigs, count, &table) == 4, "swapped entries pass the check");

  table = *macl_sig_table(0);
  table.slot[count - 1] = -1;
  CHECK(macl_sig_index_check(0, sigs, count, &table) >= 2, "missing entry passes the check");

  table = *macl_sig_table(0);
  table.seed ^= 1u << 20;
  CHECK(macl_sig_index_check(0, sigs, count, &table) > count / 2, "other seed passes the check");

  table = *macl_sig_table(0);
  table.pilot[5] ^= 0x0100;
  CHECK(macl_sig_index_check(0, sigs, count, &table) > 0, "changed pilot passes the check");

  table = *macl_sig_table(0);
  table.count = count - 1;
  CHECK(macl_sig_index_check(0, sigs, count, &table) > 0, "short count passes the check");
}

/* Seeds tried over ten sets of every kind and load; set 0 of the structured
 * kinds starts its counters at 0 ("0000" to "1023" in class 0) */
static void test_statistics(void) {
  static const int loads[2] = {100, 70};
  printf("seeds tried over sets 0 to 9, shipped build\n");
  printf("  %-8s %-5s %16s %16s %16s %9s\n", "kind", "load", "class 0 max/mean",
         "class 1 max/mean", "class 2 max/mean", "max ms");
  for (int kind = 0; kind < MACL_SIG_KINDS; kind++) {
    for (int l = 0; l < 2; l++) {
      int max_seeds[3] = {0, 0, 0};
      int sum_seeds[3] = {0, 0, 0};
      double max_ms = 0;
      for (int set = 0; set < 10; set++) {
        macl_sig_config(8, 1024, 2048, 1024);
        for (int cls = 0; cls < 3; cls++) {
          int count = macl_sig_class_capacity(cls) * loads[l] / 100;
          double start;
          double ms;
          CHECK(macl_sig_set_generate(kind, cls, count, 1237 * set) == count, "generate");
          start = now();
          CHECK(macl_sig_build(cls) == 0, "%s set %d class %d build failed", kind_names[kind], set,
                cls);
          ms = 1000.0 * (now() - start);
          if (ms > max_ms) max_ms = ms;
          sum_seeds[cls] += macl_sig_build_seeds(cls);
          if (macl_sig_build_seeds(cls) > max_seeds[cls]) max_seeds[cls] = macl_sig_build_seeds(cls);
        }
      }
      printf("  %-8s %3d %% %12d/%.1f %12d/%.1f %12d/%.1f %9.1f\n", kind_names[kind], loads[l],
             max_seeds[0], sum_seeds[0] / 10.0, max_seeds[1], sum_seeds[1] / 10.0, max_seeds[2],
             sum_seeds[2] / 10.0, max_ms);
    }
  }
}

/* Every index of the built tables is written and every signature found */
static void test_table_words(void) {
  int bytes[32];
  macl_sig_config(8, 1024, 2048, 1024);
  for (int cls = 0; cls < 3; cls++) macl_sig_set_generate(MACL_SIG_KIND_RANDOM, cls, -1, 77);
  CHECK(macl_sig_build_all() == 0, "random build");
  for (int cls = 0; cls < 3; cls++) {
    int bad = 0;
    for (int i = 0; i < macl_sig_set_size(cls); i++) {
      int length = macl_sig_set_length(cls, i);
      int index;
      unsigned int meta;
      for (int p = 0; p < length; p++) bytes[p] = macl_sig_set_byte(cls, i, p);
      index = macl_sig_lookup_index(cls, bytes, length);
      meta = macl_sig_table_entry_word(cls, index, 8);
      if (macl_sig_table_slot(cls, index) != i || (int)(meta & 0xFFFF) != macl_sig_set_id(cls, i) ||
          (int)(meta >> 16) != length) {
        bad++;
      }
      /* B[0] is the last byte */
      if ((int)(macl_sig_table_entry_word(cls, index, 0) & 0xFF) != bytes[length - 1]) bad++;
    }
    CHECK(bad == 0, "class %d: %d signatures not on their entry words", cls, bad);
  }
}

/* ----------------------------------------------------------------------------
 * Hand-made packets
 * ------------------------------------------------------------------------- */
static int tag_counter = 0x100;

/* Feeds a packet of length bytes in beats; keeps and framing come from the
 * caller through bad_beat (a beat index whose keep loses bit 1) */
static void feed(const uint8_t *data, long length, int tag, long bad_beat) {
  int lanes = macl_sig_beat_bytes();
  long beats = length / lanes + 1;
  if (length % lanes == 0 && length > 0) beats = length / lanes;
  for (long b = 0; b < beats; b++) {
    unsigned long long word = 0;
    int keep = 0;
    int last = b == beats - 1;
    for (int i = 0; i < lanes; i++) {
      long offset = b * lanes + i;
      if (offset < length) {
        word |= (unsigned long long)data[offset] << (8 * i);
        keep |= 1 << i;
      }
    }
    if (b == bad_beat) keep &= ~2;
    macl_sig_model_beat((long long)word, keep, last, b == 0 ? tag : tag + 1);
  }
}

static int pop_event(macl_sig_event_t *e) {
  return macl_sig_model_pop(&e->tag, &e->is_match, &e->is_end, &e->cls, &e->id, &e->offset,
                            &e->length, &e->count, &e->framing_err, &e->oversize);
}

/* Every field of the next event against the expected one */
static void expect_event(const char *kind, const macl_sig_event_t *want) {
  macl_sig_event_t got;
  int found = pop_event(&got);
  CHECK(found && memcmp(&got, want, sizeof(got)) == 0,
        "expected %s tag %x class %d id %d offset %d length %d count %d framing %d oversize %d, "
        "got found %d tag %x match %d end %d class %d id %d offset %d length %d count %d "
        "framing %d oversize %d",
        kind, want->tag, want->cls, want->id, want->offset, want->length, want->count,
        want->framing_err, want->oversize, found, got.tag, got.is_match, got.is_end, got.cls,
        got.id, got.offset, got.length, got.count, got.framing_err, got.oversize);
}

static void expect_match(int tag, int cls, int id, int offset) {
  macl_sig_event_t want = {.tag = tag, .is_match = 1, .cls = cls, .id = id, .offset = offset};
  expect_event("match", &want);
}

static void expect_end(int tag, int length, int count, int framing_err, int oversize) {
  macl_sig_event_t want = {.tag = tag,
                           .is_end = 1,
                           .length = length,
                           .count = count,
                           .framing_err = framing_err,
                           .oversize = oversize};
  expect_event("end", &want);
}

static void expect_empty(void) {
  CHECK(macl_sig_model_pending() == 0, "%d events left", macl_sig_model_pending());
}

static void put(uint8_t *data, long offset, const char *text) {
  memcpy(data + offset, text, strlen(text));
}

static uint8_t packet[70000];

/* Clears the packet buffer to dots and returns the next tag */
static int blank_packet(void) {
  memset(packet, '.', sizeof(packet));
  return tag_counter++;
}

static void hand_set(int beat_bytes) {
  macl_sig_config(beat_bytes, 1024, 2048, 1024);
  add_text("WXYZ", 10, 0);
  add_text("CDEF", 11, 0);
  add_text("89ABCDEF", 12, 1);
  add_text("0123456789ABCDEF", 13, 2);
  add_text("qrstuvwxyz-qrstuvwxyz-qrstuvwxyz", 14, 2);
  add_text("aaaa", 15, 0);
  add_text("aaaaaaaa", 16, 1);
  add_text("aaaaaaaaaaaaaaaa", 17, 2);
  add_text("Hello", 18, 0);
  add_text("Kworld", 19, 0);
  add_text("DEF!", 20, 0);
  CHECK(macl_sig_build_all() == 0, "hand set build");
  macl_sig_model_load();
}

static void test_packets(int direct) {
  int tag;
  long count;
  hand_set(8);
  macl_sig_model_set_direct(direct);

  /* 4-byte signature at offset 3, tag from the first beat */
  tag = blank_packet();
  put(packet, 3, "WXYZ");
  feed(packet, 16, tag, -1);
  expect_match(tag, 0, 10, 6);
  expect_end(tag, 16, 1, 0, 0);
  expect_empty();

  /* Class 0 and 1 suffixes of a class-2 signature, spanning two beats */
  tag = blank_packet();
  put(packet, 2, "0123456789ABCDEF");
  feed(packet, 20, tag, -1);
  expect_match(tag, 0, 11, 17);
  expect_match(tag, 1, 12, 17);
  expect_match(tag, 2, 13, 17);
  expect_end(tag, 20, 3, 0, 0);
  expect_empty();

  /* First possible offsets; last byte of the packet */
  tag = blank_packet();
  put(packet, 0, "qrstuvwxyz-qrstuvwxyz-qrstuvwxyz");
  put(packet, 32, "Hello");
  feed(packet, 37, tag, -1);
  expect_match(tag, 2, 14, 31);
  expect_match(tag, 0, 18, 36);
  expect_end(tag, 37, 2, 0, 0);
  tag = blank_packet();
  put(packet, 0, "WXYZ");
  feed(packet, 4, tag, -1);
  expect_match(tag, 0, 10, 3);
  expect_end(tag, 4, 1, 0, 0);
  expect_empty();

  /* Near misses: one byte differs at each end, and one byte short */
  tag = blank_packet();
  put(packet, 0, "WXYz Xorld .ello 0123456789ABCDEf");
  put(packet, 40, "1123456789ABCDE");
  feed(packet, 56, tag, -1);
  expect_end(tag, 56, 0, 0, 0);
  expect_empty();

  /* Framing error in beat 1: the match of beat 0 stays, later ones go */
  tag = blank_packet();
  put(packet, 1, "WXYZ");
  put(packet, 9, "WXYZ");
  put(packet, 17, "WXYZ");
  feed(packet, 24, tag, 1);
  expect_match(tag, 0, 10, 4);
  expect_end(tag, 24, 1, 1, 0);
  expect_empty();

  /* Last beat with a gap in its keep: no match in it, length to the highest bit */
  tag = blank_packet();
  put(packet, 0, "WXYZ");
  put(packet, 8, "WXYZ");
  macl_sig_model_beat(0x2E2E2E2E5A595857ll, 0xFF, 0, tag);
  macl_sig_model_beat(0x2E2E2E2E5A595857ll, 0x2F, 1, tag);
  expect_match(tag, 0, 10, 3);
  expect_end(tag, 14, 1, 1, 0);
  expect_empty();

  /* Empty packet, one-byte packet, a packet ending in an empty beat */
  tag = tag_counter++;
  macl_sig_model_beat(0x5A5958575A595857ll, 0x00, 1, tag);
  expect_end(tag, 0, 0, 0, 0);
  tag = tag_counter++;
  macl_sig_model_beat(0x5A5958575A595857ll, 0x01, 1, tag);
  expect_end(tag, 1, 0, 0, 0);
  tag = tag_counter++;
  macl_sig_model_beat(0x5A5958575A595857ll, 0xFF, 0, tag);
  macl_sig_model_beat(0x5A5958575A595857ll, 0x00, 1, tag);
  expect_match(tag, 0, 10, 3);
  expect_match(tag, 0, 10, 7);
  expect_end(tag, 8, 2, 0, 0);
  expect_empty();

  /* A non-last beat with no keep at all is a framing error */
  tag = tag_counter++;
  macl_sig_model_beat(0x5A5958575A595857ll, 0x00, 0, tag);
  macl_sig_model_beat(0x5A5958575A595857ll, 0xFF, 1, tag);
  expect_end(tag, 16, 0, 1, 0);
  expect_empty();

  /* No match across the packet boundary */
  tag = blank_packet();
  put(packet, 6, "WX");
  feed(packet, 8, tag, -1);
  memset(packet, '.', sizeof(packet));
  put(packet, 0, "YZ");
  feed(packet, 8, tag + 5, -1);
  expect_end(tag, 8, 0, 0, 0);
  expect_end(tag + 5, 8, 0, 0, 0);
  expect_empty();

  /* 65,536 bytes: matches end at offsets 3 and 65,534, not at 65,535 */
  tag = blank_packet();
  put(packet, 0, "WXYZ");
  put(packet, 65519, "0123456789ABCDEF!");
  feed(packet, 65536, tag, -1);
  expect_match(tag, 0, 10, 3);
  expect_match(tag, 0, 11, 65534);
  expect_match(tag, 1, 12, 65534);
  expect_match(tag, 2, 13, 65534);
  expect_end(tag, 65535, 4, 0, 1);
  expect_empty();
  tag = blank_packet();
  put(packet, 65526, "WXYZ");
  put(packet, 65530, "Kworld");
  feed(packet, 65537, tag, -1);
  expect_match(tag, 0, 10, 65529);
  expect_end(tag, 65535, 1, 0, 1);
  expect_empty();

  /* 65,535 bytes: the last byte matches, no oversize */
  tag = blank_packet();
  put(packet, 65531, "WXYZ");
  feed(packet, 65535, tag, -1);
  expect_match(tag, 0, 10, 65534);
  expect_end(tag, 65535, 1, 0, 0);
  expect_empty();

  /* Matches at every offset of every class; the count saturates */
  memset(packet, 'a', sizeof(packet));
  tag = tag_counter++;
  feed(packet, 65535, tag, -1);
  count = 0;
  for (long end = 0; end < 65535; end++) {
    if (end >= 3) expect_match(tag, 0, 15, (int)end), count++;
    if (end >= 7) expect_match(tag, 1, 16, (int)end), count++;
    if (end >= 15) expect_match(tag, 2, 17, (int)end), count++;
    if (failures > 20) return;
  }
  CHECK(count == 65532 + 65528 + 65520, "every-offset count %ld", count);
  expect_end(tag, 65535, 65535, 0, 0);
  expect_empty();

  /* Reset drops the queue, the packet and every class */
  memset(packet, '.', sizeof(packet));
  put(packet, 3, "WXYZ");
  feed(packet, 8, 1, -1);
  macl_sig_model_beat(0x5A59585700000000ll, 0xFF, 0, 2);
  macl_sig_model_reset();
  CHECK(macl_sig_model_pending() == 0 && macl_sig_model_in_packet() == 0, "reset kept state");
  macl_sig_model_beat(0x5A59585700000000ll, 0xFF, 1, 3);
  expect_end(3, 8, 0, 0, 0);
  macl_sig_model_load();
  macl_sig_model_beat(0x5A59585700000000ll, 0xFF, 1, 4);
  expect_match(4, 0, 10, 7);
  expect_end(4, 8, 1, 0, 0);
  expect_empty();
  macl_sig_model_set_direct(0);
}

/* Two-byte beats of the formal build */
static void test_formal_beats(void) {
  int tag;
  hand_set(2);
  tag = blank_packet();
  put(packet, 3, "WXYZ");
  feed(packet, 9, tag, -1);
  expect_match(tag, 0, 10, 6);
  expect_end(tag, 9, 1, 0, 0);

  /* Keep 2 on a last beat is not contiguous from byte 0 */
  tag = tag_counter++;
  macl_sig_model_beat(0x5857, 0x3, 0, tag);
  macl_sig_model_beat(0x5A59, 0x2, 1, tag);
  expect_end(tag, 4, 0, 1, 0);

  /* Keep bits above the beat width are ignored */
  tag = tag_counter++;
  macl_sig_model_beat(0x5857, 0xF3, 0, tag);
  macl_sig_model_beat(0x5A59, 0x3, 1, tag);
  expect_match(tag, 0, 10, 3);
  expect_end(tag, 4, 1, 0, 0);
  expect_empty();
  CHECK(macl_sig_model_popped(MACL_SIG_STAT_PACKETS) == 3 &&
            macl_sig_model_popped(MACL_SIG_STAT_MATCHES) == 2 &&
            macl_sig_model_popped(MACL_SIG_STAT_FRAMING) == 1 &&
            macl_sig_model_popped(MACL_SIG_STAT_OVERSIZE) == 0,
        "popped counts %d %d %d %d", macl_sig_model_popped(0), macl_sig_model_popped(1),
        macl_sig_model_popped(2), macl_sig_model_popped(3));
}

/* ----------------------------------------------------------------------------
 * Random packets against the hash lookup path
 * ------------------------------------------------------------------------- */
/* The lookup that the hardware makes: per end offset and class, the one
 * candidate that the tables name, compared under its length */
static void test_lookup_path(int kind, uint64_t seed) {
  int packets = 300;
  int matches = 0;
  int total = 0;
  int mismatches = 0;
  macl_sig_config(8, 1024, 2048, 1024);
  for (int cls = 0; cls < 3; cls++) macl_sig_set_generate(kind, cls, -1, (long long)seed + cls);
  CHECK(macl_sig_build_all() == 0, "lookup-path build");
  macl_sig_model_load();

  for (int p = 0; p < packets; p++) {
    long length = (long)(draw() % 600);
    int tag = (int)(draw() & 0xFFFF);
    int direct = p % 10 == 0;
    /* Mostly signature text with random and near-miss bytes between */
    for (long i = 0; i < length;) {
      int cls = (int)(draw() % 3);
      int index = (int)(draw() % (uint64_t)macl_sig_set_size(cls));
      int sig_length = macl_sig_set_length(cls, index);
      if (draw() % 4 == 0) {
        packet[i++] = (uint8_t)draw();
        continue;
      }
      for (int j = 0; j < sig_length && i < length; j++) {
        packet[i++] = (uint8_t)macl_sig_set_byte(cls, index, j);
      }
      if (draw() % 5 == 0 && i > 0) packet[i - 1 - (long)(draw() % 3)] ^= 1;
    }
    macl_sig_model_set_direct(direct);
    feed(packet, length, tag, -1);

    for (long end = 0; end < length; end++) {
      for (int cls = 0; cls < 3; cls++) {
        int window[32];
        int span = end + 1 < 32 ? (int)end + 1 : 32;
        int key_length = macl_sig_key_length(cls);
        int index;
        int slot;
        const macl_sig_t *sig;
        if (span < key_length) continue;
        for (int j = 0; j < span; j++) window[j] = packet[end - span + 1 + j];
        index = macl_sig_lookup_index(cls, window, span);
        slot = macl_sig_table_slot(cls, index);
        sig = macl_sig_set_entry(cls, slot);
        if (sig && sig->length <= span &&
            memcmp(packet + end - sig->length + 1, sig->bytes, (size_t)sig->length) == 0) {
          macl_sig_event_t got;
          pop_event(&got);
          matches++;
          if (!(got.is_match == 1 && got.cls == cls && got.id == sig->id && got.offset == end &&
                got.tag == tag)) {
            mismatches++;
          }
        }
      }
    }
    if (macl_sig_model_pending() != 1) mismatches++;
    expect_end(tag, (int)length, matches, 0, 0);
    total += matches;
    while (macl_sig_model_pending() > 0) {
      macl_sig_event_t left;
      pop_event(&left);
    }
    matches = 0;
  }
  macl_sig_model_set_direct(0);
  printf("lookup path, %s set: %d packets, %d matches\n", kind_names[kind], packets, total);
  CHECK(total > 10 * packets, "%s: only %d matches", kind_names[kind], total);
  CHECK(mismatches == 0, "%s: model and hash lookup path differ in %d places",
        kind_names[kind], mismatches);
}

// Register header against the model's own class table and the specification
static void test_header(void) {
  CHECK(macl_sig_config(8, (int)macl_sig_capacity(0), (int)macl_sig_capacity(1),
                        (int)macl_sig_capacity(2)) == 0,
        "shipped capacities of the header refused");
  for (uint32_t cls = 0; cls < MACL_SIG_NUM_CLASSES; cls++) {
    CHECK(macl_sig_class_capacity((int)cls) == (int)macl_sig_capacity(cls),
          "class %u capacity differs from the header", cls);
    CHECK(macl_sig_class_buckets((int)cls) == (int)macl_sig_buckets(macl_sig_capacity(cls)),
          "class %u buckets differ from the header", cls);
    CHECK(macl_sig_class_key_length((int)cls) == (int)macl_sig_key_len(cls),
          "class %u key length differs from the header", cls);
    CHECK(macl_sig_class_of_len(macl_sig_key_len(cls)) == cls &&
            macl_sig_class_of_len(macl_sig_max_len(cls)) == cls,
          "class %u length range of the header", cls);
  }
  CHECK(macl_sig_class_of_len(MACL_SIG_MIN_BYTES - 1u) == MACL_SIG_NUM_CLASSES &&
          macl_sig_class_of_len(MACL_SIG_MAX_BYTES + 1u) == MACL_SIG_NUM_CLASSES,
        "lengths outside every class");
  CHECK(MACL_SIG_CAPACITY_OFFSET(2) == 0x038u, "CAPACITY2 offset");
}

int main(void) {
  double start = now();

  test_header();
  test_hash();
  test_set_rules();
  test_table_words();
  test_retry();
  test_seed_base();
  test_check_faults();
  test_builds(8, 1024, 2048, 1024);
  test_builds(2, 4, 4, 4);
  test_statistics();
  test_packets(0);
  test_packets(1);
  test_formal_beats();
  for (int kind = 0; kind < MACL_SIG_KINDS; kind++) test_lookup_path(kind, 500 + kind);

  printf("%d checks, %d failed, %.1f s\n", checks, failures, now() - start);
  if (failures) {
    printf("TEST FAILED\n");
    return 1;
  }
  printf("TEST PASSED\n");
  return 0;
}
