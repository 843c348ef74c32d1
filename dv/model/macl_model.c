/* ============================================================================
 * macl_model.c
 * Motala-ACL reference model, first-match rule search
 * ============================================================================ */

#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#include "macl_model.h"

/* ----------------------------------------------------------------------------
 * State
 * ------------------------------------------------------------------------- */
#define NUM_BANKS        2
#define MODULES_PER_BANK 2
#define NUM_CHECKERS     16
#define ADDR_WORDS       4
#define MODE_IPV4        0
#define MODE_IPV6        1

typedef struct {
  uint32_t src_value[ADDR_WORDS];
  uint32_t src_mask[ADDR_WORDS];
  uint32_t dst_value[ADDR_WORDS];
  uint32_t dst_mask[ADDR_WORDS];
  uint32_t sport_value;
  uint32_t sport_mask;
  uint32_t dport_value;
  uint32_t dport_mask;
  uint32_t proto_value;
  uint32_t proto_mask;
  uint32_t sport_use;
  uint32_t sport_checker;
  uint32_t dport_use;
  uint32_t dport_checker;
} macl_fields_t;

typedef struct {
  macl_fields_t fields;
  uint32_t action;
  uint8_t valid;
  uint8_t fields_known;
  uint8_t action_known;
} macl_entry_t;

typedef struct {
  int rules_per_module;
  int num_rules;
  int mode[NUM_BANKS];
  uint32_t shadow[2][NUM_CHECKERS];
  uint32_t active[2][NUM_CHECKERS];
  uint32_t default_action;
  uint32_t staging[MACL_STG_WORDS];
  macl_entry_t *rules;
} macl_state_t;

static macl_state_t *as_state(void *model) { return (macl_state_t *)model; }
static const macl_state_t *as_cstate(const void *model) { return (const macl_state_t *)model; }

/* ----------------------------------------------------------------------------
 * Lifecycle
 * ------------------------------------------------------------------------- */
void macl_model_reset(void *model) {
  macl_state_t *s = as_state(model);
  int i;

  for (i = 0; i < s->num_rules; i++) {
    s->rules[i].valid = 0;
    s->rules[i].fields_known = 0;
    s->rules[i].action_known = 0;
    memset(&s->rules[i].fields, 0, sizeof(macl_fields_t));
    s->rules[i].action = 0;
  }
  for (i = 0; i < NUM_BANKS; i++) s->mode[i] = MODE_IPV4;
  memset(s->shadow, 0, sizeof(s->shadow));
  memset(s->active, 0, sizeof(s->active));
  memset(s->staging, 0, sizeof(s->staging));
  s->default_action = 0;
}

void *macl_model_create(int rules_per_module) {
  macl_state_t *s;

  if (rules_per_module < 2) return NULL;
  s = (macl_state_t *)calloc(1, sizeof(macl_state_t));
  if (s == NULL) return NULL;
  s->rules_per_module = rules_per_module;
  s->num_rules = NUM_BANKS * MODULES_PER_BANK * rules_per_module;
  s->rules = (macl_entry_t *)calloc((size_t)s->num_rules, sizeof(macl_entry_t));
  if (s->rules == NULL) {
    free(s);
    return NULL;
  }
  macl_model_reset(s);
  return s;
}

void *macl_model_copy(const void *model) {
  const macl_state_t *src = as_cstate(model);
  macl_state_t *s;

  if (src == NULL) return NULL;
  s = (macl_state_t *)malloc(sizeof(macl_state_t));
  if (s == NULL) return NULL;
  *s = *src;
  s->rules = (macl_entry_t *)malloc((size_t)src->num_rules * sizeof(macl_entry_t));
  if (s->rules == NULL) {
    free(s);
    return NULL;
  }
  memcpy(s->rules, src->rules, (size_t)src->num_rules * sizeof(macl_entry_t));
  return s;
}

void macl_model_free(void *model) {
  macl_state_t *s = as_state(model);

  if (s == NULL) return;
  free(s->rules);
  free(s);
}

int macl_model_rules_per_module(const void *model) { return as_cstate(model)->rules_per_module; }

/* ----------------------------------------------------------------------------
 * Registers
 * ------------------------------------------------------------------------- */
void macl_model_set_staging(void *model, int word, unsigned int value) {
  if (word < 0 || word >= MACL_STG_WORDS) return;
  as_state(model)->staging[word] = value;
}

unsigned int macl_model_get_staging(const void *model, int word) {
  if (word < 0 || word >= MACL_STG_WORDS) return 0;
  return as_cstate(model)->staging[word];
}

void macl_model_set_shadow(void *model, int dir, int checker, unsigned int bounds) {
  if (dir < 0 || dir > 1 || checker < 0 || checker >= NUM_CHECKERS) return;
  as_state(model)->shadow[dir][checker] = bounds;
}

void macl_model_set_default_action(void *model, unsigned int action) {
  as_state(model)->default_action = action;
}

/* ----------------------------------------------------------------------------
 * Index decoding
 * ------------------------------------------------------------------------- */
static int index_bank(const macl_state_t *s, int index) {
  return index / (MODULES_PER_BANK * s->rules_per_module);
}

static int index_module(const macl_state_t *s, int index) {
  return (index / s->rules_per_module) % MODULES_PER_BANK;
}

static int index_usable(const macl_state_t *s, int index) {
  if (index < 0 || index >= s->num_rules) return 0;
  return !(s->mode[index_bank(s, index)] == MODE_IPV6 && index_module(s, index) == 1);
}

/* ----------------------------------------------------------------------------
 * Rule compilation to canonical fields
 * ------------------------------------------------------------------------- */
/* The fields keep only what the mode compares, so the stored rule equals its
 * readback form. */
static void canonical_fields(const uint32_t *stg, int mode, macl_fields_t *f) {
  int addr_words = (mode == MODE_IPV6) ? ADDR_WORDS : 1;
  uint32_t sel = stg[MACL_STG_CHECKER_SEL];
  int w;

  memset(f, 0, sizeof(*f));

  for (w = 0; w < addr_words; w++) {
    f->src_mask[w] = stg[MACL_STG_SRC_MASK + w];
    f->src_value[w] = stg[MACL_STG_SRC_VALUE + w] & f->src_mask[w];
    f->dst_mask[w] = stg[MACL_STG_DST_MASK + w];
    f->dst_value[w] = stg[MACL_STG_DST_VALUE + w] & f->dst_mask[w];
  }

  f->sport_use = (sel >> 7) & 1u;
  f->dport_use = (sel >> 15) & 1u;
  if (f->sport_use) {
    f->sport_checker = sel & 0xFu;
  } else {
    f->sport_mask = stg[MACL_STG_PORT_MASK] & 0xFFFFu;
    f->sport_value = stg[MACL_STG_PORT_VALUE] & f->sport_mask;
  }
  if (f->dport_use) {
    f->dport_checker = (sel >> 8) & 0xFu;
  } else {
    f->dport_mask = stg[MACL_STG_PORT_MASK] >> 16;
    f->dport_value = (stg[MACL_STG_PORT_VALUE] >> 16) & f->dport_mask;
  }

  f->proto_mask = (stg[MACL_STG_PROTO] >> 8) & 0xFFu;
  f->proto_value = stg[MACL_STG_PROTO] & f->proto_mask;
}

/* ----------------------------------------------------------------------------
 * Commands
 * ------------------------------------------------------------------------- */
int macl_model_doorbell_check(const void *model, unsigned int doorbell) {
  const macl_state_t *s = as_cstate(model);
  int opcode = (int)((doorbell >> MACL_DB_OPCODE_SHIFT) & 0xFu);
  int index = (int)(doorbell & MACL_DB_INDEX_MASK);

  if (opcode < MACL_OP_WRITE_RULE || opcode > MACL_OP_READ_RULE) return MACL_ERR_BAD_OPCODE;

  switch (opcode) {
    case MACL_OP_WRITE_RULE:
    case MACL_OP_DELETE_RULE:
    case MACL_OP_WRITE_ACTION:
    case MACL_OP_READ_RULE:
      if (!index_usable(s, index)) return MACL_ERR_BAD_INDEX;
      break;
    default:
      break;
  }
  return MACL_ERR_NONE;
}

int macl_model_doorbell(void *model, unsigned int doorbell) {
  macl_state_t *s = as_state(model);
  int opcode = (int)((doorbell >> MACL_DB_OPCODE_SHIFT) & 0xFu);
  int index = (int)(doorbell & MACL_DB_INDEX_MASK);
  int bank = (int)((doorbell >> MACL_DB_BANK_SHIFT) & 1u);
  int mode = (int)((doorbell >> MACL_DB_MODE_SHIFT) & 1u);
  int code = macl_model_doorbell_check(model, doorbell);
  macl_entry_t *e;
  int i;

  if (code != MACL_ERR_NONE) return code;

  switch (opcode) {
    case MACL_OP_WRITE_RULE:
      e = &s->rules[index];
      canonical_fields(s->staging, s->mode[index_bank(s, index)], &e->fields);
      e->action = s->staging[MACL_STG_ACTION];
      e->valid = 1;
      e->fields_known = 1;
      e->action_known = 1;
      break;

    case MACL_OP_DELETE_RULE:
      s->rules[index].valid = 0;
      break;

    case MACL_OP_WRITE_ACTION:
      s->rules[index].action = s->staging[MACL_STG_ACTION];
      s->rules[index].action_known = 1;
      break;

    case MACL_OP_COMMIT_CHECKERS:
      memcpy(s->active, s->shadow, sizeof(s->active));
      break;

    case MACL_OP_SET_BANK_MODE:
      s->mode[bank] = mode;
      for (i = bank * MODULES_PER_BANK * s->rules_per_module;
           i < (bank + 1) * MODULES_PER_BANK * s->rules_per_module; i++) {
        s->rules[i].valid = 0;
        s->rules[i].fields_known = 0;
        memset(&s->rules[i].fields, 0, sizeof(macl_fields_t));
      }
      break;

    default:
      break;
  }
  return MACL_ERR_NONE;
}

int macl_model_write_rule(void *model, int index, const svBitVecVal *staging) {
  macl_state_t *s = as_state(model);
  int w;

  for (w = 0; w < MACL_STG_WORDS; w++) s->staging[w] = staging[w];
  return macl_model_doorbell(model, ((unsigned int)MACL_OP_WRITE_RULE << MACL_DB_OPCODE_SHIFT) |
                                        ((unsigned int)index & MACL_DB_INDEX_MASK));
}

/* ----------------------------------------------------------------------------
 * Matching
 * ------------------------------------------------------------------------- */
static int checker_hit(uint32_t bounds, uint32_t port) {
  uint32_t lower = bounds & 0xFFFFu;
  uint32_t upper = bounds >> 16;
  return lower <= port && port <= upper;
}

int macl_model_checker_hits(const void *model, int dir, int port) {
  const macl_state_t *s = as_cstate(model);
  int hits = 0;
  int k;

  if (dir < 0 || dir > 1) return 0;
  for (k = 0; k < NUM_CHECKERS; k++) {
    if (checker_hit(s->active[dir][k], (uint32_t)port & 0xFFFFu)) hits |= 1 << k;
  }
  return hits;
}

static int port_match(const macl_state_t *s, int dir, uint32_t use, uint32_t checker,
                      uint32_t value, uint32_t mask, uint32_t port) {
  if (use) return checker_hit(s->active[dir][checker], port);
  return ((port ^ value) & mask) == 0;
}

static int entry_matches(const macl_state_t *s, const macl_entry_t *e, const svBitVecVal *key,
                         int key_type) {
  const macl_fields_t *f = &e->fields;
  int addr_words = (key_type == MODE_IPV6) ? ADDR_WORDS : 1;
  uint32_t sport = key[8] & 0xFFFFu;
  uint32_t dport = key[8] >> 16;
  uint32_t proto = key[9] & 0xFFu;
  int w;

  for (w = 0; w < addr_words; w++) {
    if (((key[w] ^ f->src_value[w]) & f->src_mask[w]) != 0) return 0;
    if (((key[4 + w] ^ f->dst_value[w]) & f->dst_mask[w]) != 0) return 0;
  }
  if (!port_match(s, 0, f->sport_use, f->sport_checker, f->sport_value, f->sport_mask, sport))
    return 0;
  if (!port_match(s, 1, f->dport_use, f->dport_checker, f->dport_value, f->dport_mask, dport))
    return 0;
  return ((proto ^ f->proto_value) & f->proto_mask) == 0;
}

int macl_model_rule_matches(const void *model, int index, const svBitVecVal *key, int key_type) {
  const macl_state_t *s = as_cstate(model);
  int type = key_type & 1;

  if (!index_usable(s, index)) return 0;
  if (s->mode[index_bank(s, index)] != type) return 0;
  if (!s->rules[index].valid) return 0;
  return entry_matches(s, &s->rules[index], key, type);
}

int macl_model_lookup(const void *model, const svBitVecVal *key, int key_type, int *index,
                      unsigned int *action) {
  const macl_state_t *s = as_cstate(model);
  int type = key_type & 1;
  int i;

  for (i = 0; i < s->num_rules; i++) {
    if (!index_usable(s, i)) continue;
    if (s->mode[index_bank(s, i)] != type) continue;
    if (!s->rules[i].valid) continue;
    if (entry_matches(s, &s->rules[i], key, type)) {
      *index = i;
      *action = s->rules[i].action;
      return 1;
    }
  }
  *index = 0;
  *action = s->default_action;
  return 0;
}

/* ----------------------------------------------------------------------------
 * Readback and accessors
 * ------------------------------------------------------------------------- */
int macl_model_readback(const void *model, int index, svBitVecVal *fields) {
  const macl_state_t *s = as_cstate(model);
  const macl_entry_t *e;
  const macl_fields_t *f;
  int flags = 0;
  int w;

  for (w = 0; w < MACL_STG_WORDS; w++) fields[w] = 0;
  if (index < 0 || index >= s->num_rules) return -1;

  e = &s->rules[index];
  f = &e->fields;
  if (e->valid) flags |= MACL_RB_VALID;
  if (e->action_known) {
    flags |= MACL_RB_ACTION_KNOWN;
    fields[MACL_STG_ACTION] = e->action;
  }
  if (!e->fields_known) return flags;

  flags |= MACL_RB_FIELDS_KNOWN;
  for (w = 0; w < ADDR_WORDS; w++) {
    fields[MACL_STG_SRC_VALUE + w] = f->src_value[w];
    fields[MACL_STG_SRC_MASK + w] = f->src_mask[w];
    fields[MACL_STG_DST_VALUE + w] = f->dst_value[w];
    fields[MACL_STG_DST_MASK + w] = f->dst_mask[w];
  }
  fields[MACL_STG_PORT_VALUE] = f->sport_value | (f->dport_value << 16);
  fields[MACL_STG_PORT_MASK] = f->sport_mask | (f->dport_mask << 16);
  fields[MACL_STG_PROTO] = f->proto_value | (f->proto_mask << 8);
  fields[MACL_STG_CHECKER_SEL] = f->sport_checker | (f->sport_use << 7) |
                                 (f->dport_checker << 8) | (f->dport_use << 15);
  return flags;
}

int macl_model_bank_mode(const void *model, int bank) {
  if (bank < 0 || bank >= NUM_BANKS) return 0;
  return as_cstate(model)->mode[bank];
}

unsigned int macl_model_shadow_bounds(const void *model, int dir, int checker) {
  if (dir < 0 || dir > 1 || checker < 0 || checker >= NUM_CHECKERS) return 0;
  return as_cstate(model)->shadow[dir][checker];
}

unsigned int macl_model_active_bounds(const void *model, int dir, int checker) {
  if (dir < 0 || dir > 1 || checker < 0 || checker >= NUM_CHECKERS) return 0;
  return as_cstate(model)->active[dir][checker];
}

unsigned int macl_model_default_action(const void *model) {
  return as_cstate(model)->default_action;
}
