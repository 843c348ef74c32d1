/* ============================================================================
 * macl_sig_model.c
 * Signature matcher reference model and signature sets
 * ============================================================================ */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "macl_sig_model.h"

/* ----------------------------------------------------------------------------
 * Classes
 * ------------------------------------------------------------------------- */
static const int key_lengths[MACL_SIG_CLASSES] = {4, 8, 16};
static const int min_lengths[MACL_SIG_CLASSES] = {4, 8, 16};
static const int max_lengths[MACL_SIG_CLASSES] = {7, 15, 32};

int macl_sig_class_of_length(int length) {
  for (int cls = 0; cls < MACL_SIG_CLASSES; cls++) {
    if (length >= min_lengths[cls] && length <= max_lengths[cls]) return cls;
  }
  return -1;
}

int macl_sig_class_key_length(int cls) {
  return key_lengths[cls];
}

static int valid_class(int cls) {
  return cls >= 0 && cls < MACL_SIG_CLASSES;
}

/* ----------------------------------------------------------------------------
 * State
 * ------------------------------------------------------------------------- */
#define FILTER_SIZE 65536

typedef struct {
  int beat_bytes;
  int capacity[MACL_SIG_CLASSES];

  /* Working set */
  macl_sig_t set[MACL_SIG_CLASSES][MACL_SIG_MAX_CAP];
  int size[MACL_SIG_CLASSES];
  int rejected;

  /* Tables */
  macl_sig_table_t table[MACL_SIG_CLASSES];

  /* Signatures the hardware holds, chained by their last two bytes */
  macl_sig_t active[MACL_SIG_CLASSES][MACL_SIG_MAX_CAP];
  int active_size[MACL_SIG_CLASSES];
  int filter_first[MACL_SIG_CLASSES][FILTER_SIZE];
  int filter_next[MACL_SIG_CLASSES][MACL_SIG_MAX_CAP];
  int direct;

  /* Packet in progress */
  int in_packet;
  int tag;
  long beats;
  int framing_err;
  int count;
  uint8_t bytes[MACL_SIG_MAX_PACKET + 1];

  /* Expected events */
  macl_sig_event_t *queue;
  int queue_size;
  int queue_head;
  int queue_used;
  unsigned int popped[4];
} macl_sig_state_t;

static macl_sig_state_t *state;

static void clear_tables(void) {
  for (int cls = 0; cls < MACL_SIG_CLASSES; cls++) {
    macl_sig_table_t *table = &state->table[cls];
    memset(table, 0, sizeof(*table));
    table->capacity = state->capacity[cls];
    table->buckets = state->capacity[cls] / 4;
    for (int i = 0; i < MACL_SIG_MAX_CAP; i++) table->slot[i] = -1;
  }
}

static void reset_model(void) {
  state->in_packet = 0;
  state->queue_head = 0;
  state->queue_used = 0;
  for (int cls = 0; cls < MACL_SIG_CLASSES; cls++) {
    state->active_size[cls] = 0;
    for (int i = 0; i < FILTER_SIZE; i++) state->filter_first[cls][i] = -1;
  }
}

static void ensure_state(void) {
  if (state) return;
  state = (macl_sig_state_t *)calloc(1, sizeof(macl_sig_state_t));
  if (!state) {
    fprintf(stderr, "macl_sig_model: out of memory\n");
    exit(1);
  }
  state->beat_bytes = 8;
  state->capacity[0] = 1024;
  state->capacity[1] = 2048;
  state->capacity[2] = 1024;
  clear_tables();
  reset_model();
}

/* ----------------------------------------------------------------------------
 * Build
 * ------------------------------------------------------------------------- */
static int power_of_two(int value) {
  return value > 0 && (value & (value - 1)) == 0;
}

int macl_sig_config(int beat_bytes, int cap0, int cap1, int cap2) {
  int caps[MACL_SIG_CLASSES] = {cap0, cap1, cap2};
  ensure_state();
  if (!power_of_two(beat_bytes) || beat_bytes > MACL_SIG_MAX_BEAT) return MACL_SIG_MODEL_ERR_CONFIG;
  for (int cls = 0; cls < MACL_SIG_CLASSES; cls++) {
    if (!power_of_two(caps[cls]) || caps[cls] < 4 || caps[cls] > MACL_SIG_MAX_CAP) {
      return MACL_SIG_MODEL_ERR_CONFIG;
    }
  }
  state->beat_bytes = beat_bytes;
  for (int cls = 0; cls < MACL_SIG_CLASSES; cls++) {
    state->capacity[cls] = caps[cls];
    state->size[cls] = 0;
  }
  state->rejected = 0;
  memset(state->popped, 0, sizeof(state->popped));
  for (int cls = 0; cls < MACL_SIG_CLASSES; cls++) macl_sig_build_seed_base(cls, 0);
  clear_tables();
  reset_model();
  return 0;
}

int macl_sig_beat_bytes(void) {
  ensure_state();
  return state->beat_bytes;
}

int macl_sig_class_capacity(int cls) {
  ensure_state();
  return valid_class(cls) ? state->capacity[cls] : 0;
}

int macl_sig_class_buckets(int cls) {
  return macl_sig_class_capacity(cls) / 4;
}

int macl_sig_key_length(int cls) {
  return valid_class(cls) ? key_lengths[cls] : 0;
}

int macl_sig_min_length(int cls) {
  return valid_class(cls) ? min_lengths[cls] : 0;
}

int macl_sig_max_length(int cls) {
  return valid_class(cls) ? max_lengths[cls] : 0;
}

/* ----------------------------------------------------------------------------
 * Signature set
 * ------------------------------------------------------------------------- */
void macl_sig_set_clear(void) {
  ensure_state();
  for (int cls = 0; cls < MACL_SIG_CLASSES; cls++) state->size[cls] = 0;
}

void macl_sig_set_clear_class(int cls) {
  ensure_state();
  if (valid_class(cls)) state->size[cls] = 0;
}

static int find_key(int cls, const uint8_t *key) {
  int key_length = key_lengths[cls];
  for (int i = 0; i < state->size[cls]; i++) {
    const macl_sig_t *sig = &state->set[cls][i];
    if (memcmp(sig->bytes + sig->length - key_length, key, (size_t)key_length) == 0) return i;
  }
  return -1;
}

static int add_signature(const uint8_t *bytes, int length, int id, int report) {
  int cls = macl_sig_class_of_length(length);
  int other;
  macl_sig_t *sig;
  if (cls < 0) return MACL_SIG_MODEL_ERR_LENGTH;
  if (state->size[cls] >= state->capacity[cls]) return MACL_SIG_MODEL_ERR_FULL;
  other = find_key(cls, bytes + length - key_lengths[cls]);
  if (other >= 0) {
    state->rejected++;
    if (report) {
      fprintf(stderr,
              "macl_sig_set_add: class %d signature of ID %d refused, its key is that of "
              "signature %d (ID %d)\n",
              cls, id & 0xFFFF, other, state->set[cls][other].id);
    }
    return MACL_SIG_MODEL_ERR_DUPLICATE;
  }
  sig = &state->set[cls][state->size[cls]++];
  memset(sig, 0, sizeof(*sig));
  memcpy(sig->bytes, bytes, (size_t)length);
  sig->length = length;
  sig->id = id & 0xFFFF;
  return cls;
}

int macl_sig_set_add(const int *bytes, int length, int id) {
  uint8_t data[MACL_SIG_MODEL_MAX_BYTES];
  ensure_state();
  if (length < 4 || length > MACL_SIG_MODEL_MAX_BYTES) return MACL_SIG_MODEL_ERR_LENGTH;
  for (int i = 0; i < length; i++) data[i] = (uint8_t)bytes[i];
  return add_signature(data, length, id, 1);
}

int macl_sig_set_size(int cls) {
  ensure_state();
  return valid_class(cls) ? state->size[cls] : 0;
}

const macl_sig_t *macl_sig_set_entry(int cls, int index) {
  ensure_state();
  if (!valid_class(cls) || index < 0 || index >= state->size[cls]) return NULL;
  return &state->set[cls][index];
}

int macl_sig_set_length(int cls, int index) {
  const macl_sig_t *sig = macl_sig_set_entry(cls, index);
  return sig ? sig->length : 0;
}

int macl_sig_set_id(int cls, int index) {
  const macl_sig_t *sig = macl_sig_set_entry(cls, index);
  return sig ? sig->id : 0;
}

int macl_sig_set_byte(int cls, int index, int pos) {
  const macl_sig_t *sig = macl_sig_set_entry(cls, index);
  return sig && pos >= 0 && pos < sig->length ? sig->bytes[pos] : 0;
}

int macl_sig_set_rejected(void) {
  ensure_state();
  return state->rejected;
}

/* ----------------------------------------------------------------------------
 * Generated sets
 * ------------------------------------------------------------------------- */
static uint64_t splitmix64(uint64_t *seed) {
  uint64_t z = (*seed += 0x9E3779B97F4A7C15ull);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

static const char shared_text[] = "GET /static/assets/img/banner/summer-sale/2026/";
static const char base36[] = "0123456789abcdefghijklmnopqrstuvwxyz";

/* Signature k of a structured kind; the key part depends on start + k only */
static void structured(int kind, int cls, uint64_t value, int length, uint8_t *bytes) {
  int key_length = key_lengths[cls];
  uint8_t *key = bytes + length - key_length;
  char text[40];

  for (int i = 0; i < length; i++) bytes[i] = (uint8_t)(0xA0 + i);

  switch (kind) {
    case MACL_SIG_KIND_COUNTER:
      for (int i = 0; i < key_length; i++) {
        int shift = 8 * (key_length - 1 - i);
        key[i] = shift < 64 ? (uint8_t)(value >> shift) : 0;
      }
      break;
    case MACL_SIG_KIND_ASCII:
      if (cls == 0) snprintf(text, sizeof(text), "%04d", (int)(value % 10000));
      if (cls == 1) snprintf(text, sizeof(text), "%08d", (int)(value % 100000000));
      if (cls == 2) snprintf(text, sizeof(text), "/cgi-bin/x%06d", (int)(value % 1000000));
      memcpy(key, text, (size_t)key_length);
      break;
    default:
      memcpy(bytes, shared_text, (size_t)length);
      for (int i = 0; i < 3; i++) {
        uint64_t digit = value;
        for (int j = 0; j < 2 - i; j++) digit /= 36;
        bytes[length - 3 + i] = (uint8_t)base36[digit % 36];
      }
      break;
  }
}

int macl_sig_set_generate(int kind, int cls, int count, long long seed) {
  uint64_t rng = (uint64_t)seed ^ 0x5349474D4F44454Cull;
  uint64_t value = (uint64_t)seed;
  uint8_t *id_used;
  int added = 0;
  int attempts = 0;
  ensure_state();

  if (!valid_class(cls) || kind < 0 || kind >= MACL_SIG_KINDS) return MACL_SIG_MODEL_ERR_ARG;
  if (count < 0) count = state->capacity[cls] - state->size[cls];
  if (count > state->capacity[cls] - state->size[cls]) return MACL_SIG_MODEL_ERR_FULL;
  if (kind == MACL_SIG_KIND_PREFIX) value %= 36 * 36 * 36;

  id_used = (uint8_t *)calloc(65536, 1);
  for (int c = 0; c < MACL_SIG_CLASSES; c++) {
    for (int i = 0; i < state->size[c]; i++) id_used[state->set[c][i].id] = 1;
  }

  while (added < count) {
    uint8_t bytes[MACL_SIG_MODEL_MAX_BYTES];
    int span = max_lengths[cls] - min_lengths[cls] + 1;
    int length = min_lengths[cls] + (int)(splitmix64(&rng) % (uint64_t)span);
    int id;
    int status;

    if (++attempts > 16 * count + 1000) {
      fprintf(stderr, "macl_sig_set_generate: kind %d class %d gave up after %d added\n", kind,
              cls, added);
      break;
    }
    if (kind == MACL_SIG_KIND_RANDOM) {
      for (int i = 0; i < length; i++) bytes[i] = (uint8_t)splitmix64(&rng);
    } else {
      structured(kind, cls, value++, length, bytes);
      if (kind == MACL_SIG_KIND_PREFIX) value %= 36 * 36 * 36;
    }
    do {
      id = (int)(splitmix64(&rng) & 0xFFFF);
    } while (id_used[id]);

    status = add_signature(bytes, length, id, 0);
    if (status >= 0) {
      id_used[id] = 1;
      added++;
    }
  }

  free(id_used);
  return added;
}

/* ----------------------------------------------------------------------------
 * Tables
 * ------------------------------------------------------------------------- */
int macl_sig_build(int cls) {
  macl_sig_table_t *table;
  int faults;
  ensure_state();
  if (!valid_class(cls)) return 1;
  table = &state->table[cls];
  table->capacity = state->capacity[cls];
  table->buckets = state->capacity[cls] / 4;
  if (macl_sig_build_table(cls, state->set[cls], state->size[cls], table) != 0) return 1;

  faults = macl_sig_index_check(cls, state->set[cls], state->size[cls], table);
  if (faults != 0) {
    fprintf(stderr, "macl_sig_build: ERROR class %d tables fail the index check (%d faults)\n",
            cls, faults);
    return 1;
  }
  return 0;
}

int macl_sig_build_all(void) {
  int failed = 0;
  for (int cls = 0; cls < MACL_SIG_CLASSES; cls++) failed |= macl_sig_build(cls) != 0;
  return failed;
}

const macl_sig_table_t *macl_sig_table(int cls) {
  ensure_state();
  return valid_class(cls) ? &state->table[cls] : NULL;
}

int macl_sig_build_seeds(int cls) {
  const macl_sig_table_t *table = macl_sig_table(cls);
  return table ? table->seeds_tried : 0;
}

int macl_sig_table_count(int cls) {
  const macl_sig_table_t *table = macl_sig_table(cls);
  return table ? table->count : 0;
}

long long macl_sig_table_seed(int cls) {
  const macl_sig_table_t *table = macl_sig_table(cls);
  return table ? (long long)table->seed : 0;
}

int macl_sig_table_pilot(int cls, int bucket) {
  const macl_sig_table_t *table = macl_sig_table(cls);
  if (!table || bucket < 0 || bucket >= table->buckets) return 0;
  return table->pilot[bucket];
}

int macl_sig_table_slot(int cls, int index) {
  const macl_sig_table_t *table = macl_sig_table(cls);
  if (!table || index < 0 || index >= table->count) return -1;
  return table->slot[index];
}

unsigned int macl_sig_table_entry_word(int cls, int index, int word) {
  int slot = macl_sig_table_slot(cls, index);
  if (slot < 0 || word < 0 || word >= MACL_SIG_ENTRY_WORDS) return 0;
  return macl_sig_entry_word(&state->set[cls][slot], word);
}

int macl_sig_lookup_index(int cls, const int *bytes, int length) {
  uint8_t key[MACL_SIG_MODEL_MAX_BYTES];
  const macl_sig_table_t *table = macl_sig_table(cls);
  if (!table || length < key_lengths[cls] || length > MACL_SIG_MODEL_MAX_BYTES) return -1;
  for (int i = 0; i < key_lengths[cls]; i++) {
    key[i] = (uint8_t)bytes[length - key_lengths[cls] + i];
  }
  return macl_sig_table_index_of(table, cls, key);
}

/* ----------------------------------------------------------------------------
 * Model
 * ------------------------------------------------------------------------- */
static int filter_key(const uint8_t *last_two) {
  return (last_two[0] << 8) | last_two[1];
}

void macl_sig_model_load(void) {
  ensure_state();
  for (int cls = 0; cls < MACL_SIG_CLASSES; cls++) {
    int size = state->size[cls];
    memcpy(state->active[cls], state->set[cls], sizeof(macl_sig_t) * (size_t)size);
    state->active_size[cls] = size;
    for (int i = 0; i < FILTER_SIZE; i++) state->filter_first[cls][i] = -1;
    for (int i = size - 1; i >= 0; i--) {
      const macl_sig_t *sig = &state->active[cls][i];
      int key = filter_key(sig->bytes + sig->length - 2);
      state->filter_next[cls][i] = state->filter_first[cls][key];
      state->filter_first[cls][key] = i;
    }
  }
}

void macl_sig_model_reset(void) {
  ensure_state();
  reset_model();
}

void macl_sig_model_set_direct(int on) {
  ensure_state();
  state->direct = on != 0;
}

static void push_event(const macl_sig_event_t *event) {
  int tail;
  if (state->queue_used == state->queue_size) {
    int new_size = state->queue_size ? 2 * state->queue_size : 1024;
    macl_sig_event_t *queue = (macl_sig_event_t *)malloc(sizeof(macl_sig_event_t) * new_size);
    for (int i = 0; i < state->queue_used; i++) {
      queue[i] = state->queue[(state->queue_head + i) % state->queue_size];
    }
    free(state->queue);
    state->queue = queue;
    state->queue_size = new_size;
    state->queue_head = 0;
  }
  tail = (state->queue_head + state->queue_used) % state->queue_size;
  state->queue[tail] = *event;
  state->queue_used++;
}

static int signature_ends_at(const macl_sig_t *sig, long end) {
  if (sig->length > end + 1) return 0;
  return memcmp(state->bytes + end - sig->length + 1, sig->bytes, (size_t)sig->length) == 0;
}

static void match_event(int cls, const macl_sig_t *sig, long end) {
  macl_sig_event_t event;
  memset(&event, 0, sizeof(event));
  event.tag = state->tag;
  event.is_match = 1;
  event.cls = cls;
  event.id = sig->id;
  event.offset = (int)end;
  push_event(&event);
  if (state->count < MACL_SIG_MAX_PACKET) state->count++;
}

static void search(long end) {
  for (int cls = 0; cls < MACL_SIG_CLASSES; cls++) {
    if (state->direct) {
      for (int i = 0; i < state->active_size[cls]; i++) {
        const macl_sig_t *sig = &state->active[cls][i];
        if (signature_ends_at(sig, end)) match_event(cls, sig, end);
      }
    } else if (end >= 1) {
      int i = state->filter_first[cls][filter_key(state->bytes + end - 1)];
      for (; i >= 0; i = state->filter_next[cls][i]) {
        const macl_sig_t *sig = &state->active[cls][i];
        if (signature_ends_at(sig, end)) match_event(cls, sig, end);
      }
    }
  }
}

void macl_sig_model_beat(long long data, int keep, int last, int tag) {
  int lanes;
  int full;
  int bad;
  long base;
  ensure_state();
  lanes = state->beat_bytes;
  full = (1 << lanes) - 1;
  keep &= full;

  if (!state->in_packet) {
    state->in_packet = 1;
    state->tag = tag & 0xFFFF;
    state->beats = 0;
    state->framing_err = 0;
    state->count = 0;
  }

  bad = last ? (keep & (keep + 1)) != 0 : keep != full;
  if (bad) state->framing_err = 1;

  base = state->beats * lanes;
  for (int i = 0; i < lanes; i++) {
    long offset = base + i;
    if (offset <= MACL_SIG_MAX_PACKET) {
      state->bytes[offset] = (uint8_t)((unsigned long long)data >> (8 * i));
    }
  }

  if (!state->framing_err) {
    for (int i = 0; i < lanes; i++) {
      long end = base + i;
      if (((keep >> i) & 1) && end <= MACL_SIG_MAX_PACKET - 1) search(end);
    }
  }

  if (last) {
    macl_sig_event_t event;
    long length = base;
    for (int i = lanes - 1; i >= 0; i--) {
      if ((keep >> i) & 1) {
        length += i + 1;
        break;
      }
    }
    memset(&event, 0, sizeof(event));
    event.tag = state->tag;
    event.is_end = 1;
    event.length = length > MACL_SIG_MAX_PACKET ? MACL_SIG_MAX_PACKET : (int)length;
    event.count = state->count;
    event.framing_err = state->framing_err;
    event.oversize = length > MACL_SIG_MAX_PACKET;
    push_event(&event);
    state->in_packet = 0;
  } else {
    state->beats++;
  }
}

int macl_sig_model_in_packet(void) {
  ensure_state();
  return state->in_packet;
}

int macl_sig_model_pending(void) {
  ensure_state();
  return state->queue_used;
}

int macl_sig_model_pop(int *tag, int *is_match, int *is_end, int *cls, int *id, int *offset,
                       int *length, int *count, int *framing_err, int *oversize) {
  macl_sig_event_t event;
  ensure_state();
  memset(&event, 0, sizeof(event));
  if (state->queue_used > 0) {
    event = state->queue[state->queue_head];
    state->queue_head = (state->queue_head + 1) % state->queue_size;
    state->queue_used--;
    if (event.is_end) {
      state->popped[MACL_SIG_STAT_PACKETS]++;
      if (event.framing_err) state->popped[MACL_SIG_STAT_FRAMING]++;
      if (event.oversize) state->popped[MACL_SIG_STAT_OVERSIZE]++;
    } else {
      state->popped[MACL_SIG_STAT_MATCHES]++;
    }
  }
  *tag = event.tag;
  *is_match = event.is_match;
  *is_end = event.is_end;
  *cls = event.cls;
  *id = event.id;
  *offset = event.offset;
  *length = event.length;
  *count = event.count;
  *framing_err = event.framing_err;
  *oversize = event.oversize;
  return event.is_match || event.is_end;
}

int macl_sig_model_popped(int which) {
  ensure_state();
  if (which < 0 || which > 3) return 0;
  return (int)state->popped[which];
}
