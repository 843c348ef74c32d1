/* ============================================================================
 * macl_sig_model.h
 * Signature matcher reference model and table builder
 * ============================================================================
 *
 * One state per process, shared by the SystemVerilog imports of
 * macl_sig_model_pkg.sv and the offline self-test. It holds four things:
 *
 *   Build       beat width and class capacities of the build under test.
 *   Set         the working signature list, per class, in the order the
 *               signatures were added.
 *   Tables      per class the seed, one pilot per bucket and one entry per
 *               index, built from the set by macl_sig_build.
 *   Model       the signatures the hardware holds (a copy of the set made by
 *               macl_sig_model_load), the packet in progress and the queue of
 *               expected events.
 *
 * The model is a direct search: at every end offset in order, for every class
 * in order and every loaded signature of the class in set order, the bytes
 * are compared. By default the candidates of a class are narrowed to the
 * signatures whose last two bytes equal the payload's, which finds the same
 * matches; macl_sig_model_set_direct(1) compares every signature.
 *
 * A testbench links macl_sig_model.c, macl_sig_builder.c and
 * macl_sig_index_check.c (SIG_MODEL_SRCS in model.mk). The files compile as C
 * and as C++.
 *
 * ----------------------------------------------------------------------------
 * Build
 * ----------------------------------------------------------------------------
 *   int  macl_sig_config(int beat_bytes, int cap0, int cap1, int cap2)
 *        Selects the build and clears the set, the tables and the model.
 *        beat_bytes is 1, 2, 4 or 8; each capacity a power of two from 4 to
 *        2,048. Returns 0, or MACL_SIG_MODEL_ERR_CONFIG with nothing changed. The
 *        state starts in the shipped build (8, 1024, 2048, 1024).
 *   int  macl_sig_beat_bytes()
 *   int  macl_sig_class_capacity(int cls)  C of the class
 *   int  macl_sig_class_buckets(int cls)   C / 4
 *   int  macl_sig_key_length(int cls)      4, 8, 16
 *   int  macl_sig_min_length(int cls)      4, 8, 16
 *   int  macl_sig_max_length(int cls)      7, 15, 32
 *
 * ----------------------------------------------------------------------------
 * Signature set
 * ----------------------------------------------------------------------------
 *   void macl_sig_set_clear()              every class empty
 *   void macl_sig_set_clear_class(int cls)
 *   int  macl_sig_set_add(int bytes[32], int length, int id)
 *        Appends signature s[0..length-1] = bytes[0..length-1] (stream order,
 *        low 8 bits of each int) with the 16-bit id. The class follows from
 *        the length. Returns the class, or a negative code:
 *          MACL_SIG_MODEL_ERR_LENGTH     length outside 4 to 32
 *          MACL_SIG_MODEL_ERR_FULL       the class holds its capacity
 *          MACL_SIG_MODEL_ERR_DUPLICATE  a signature of the class has the
 *                                        same key (last L bytes); reported on
 *                                        stderr, counted by
 *                                        macl_sig_set_rejected
 *   int  macl_sig_set_generate(int kind, int cls, int count, longint seed)
 *        Appends count signatures of the kind to the class (count < 0 fills
 *        the class to capacity). Lengths are spread over the class's range
 *        and IDs are drawn so that no two signatures of the set share one.
 *        A drawn signature whose key is taken is rejected (counted) and
 *        drawn again, or for the structured kinds skipped. The seed draws
 *        lengths, IDs and random bytes, and for the structured kinds it is
 *        also the counter's first value, so seed 0 gives the keys "0000" to
 *        "1023" in a full ASCII class 0. Kinds:
 *          MACL_SIG_KIND_RANDOM   random bytes
 *          MACL_SIG_KIND_COUNTER  key is a big-endian counter of L bytes
 *                                 (the upper 8 bytes 0 in class 2) after a
 *                                 fixed prefix
 *          MACL_SIG_KIND_ASCII    key is "%04d" (class 0), "%08d" (class 1)
 *                                 or "/cgi-bin/x%06d" (class 2) of the
 *                                 counter, after a fixed prefix
 *          MACL_SIG_KIND_PREFIX   every signature of the class is a prefix
 *                                 of one long fixed string up to its last
 *                                 three bytes, which count in base 36
 *        Returns the number added, or a negative code (MACL_SIG_MODEL_ERR_ARG
 *        for a bad kind or class, MACL_SIG_MODEL_ERR_FULL when the class has
 *        no room for count).
 *   int  macl_sig_set_size(int cls)
 *   int  macl_sig_set_length(int cls, int index)
 *   int  macl_sig_set_id(int cls, int index)
 *   int  macl_sig_set_byte(int cls, int index, int pos)   s[pos]
 *   int  macl_sig_set_rejected()           duplicate keys refused so far
 *
 * ----------------------------------------------------------------------------
 * Tables
 * ----------------------------------------------------------------------------
 *   int  macl_sig_build(int cls)
 *        Builds the class's tables from its set: n = set size, seeds from a
 *        fixed sequence (0 first), buckets largest first, all 65,536 pilots
 *        of a bucket in order from a start point drawn from seed and bucket.
 *        Every successful build is checked by the independent index check.
 *        Returns 0, or nonzero after a message on stderr when no seed of
 *        MACL_SIG_MAX_SEEDS works or the check fails. A class with n = 0
 *        builds at once with seed 0 and every pilot 0.
 *   int  macl_sig_build_all()              every class, 0 when all built
 *   void macl_sig_build_seed_base(int cls, longint seed)
 *        First seed of the class's later builds: the first attempt uses it
 *        and every retry uses the fixed sequence XORed with it, and a class
 *        with n = 0 takes it as well. macl_sig_config sets every class back
 *        to 0, which gives the sequence above.
 *   longint macl_sig_build_seed_base_of(int cls)
 *   int  macl_sig_build_seeds(int cls)     seeds tried by the last build
 *   int  macl_sig_table_count(int cls)     n of the last build (COUNTn)
 *   longint macl_sig_table_seed(int cls)   SEEDn_HI:SEEDn_LO
 *   int  macl_sig_table_pilot(int cls, int bucket)     STAGE_PILOT word
 *   int  macl_sig_table_entry_word(int cls, int index, int word)
 *        Register words of the entry at index: word 0 to 7 are STAGE_BYTES0
 *        to STAGE_BYTES7 (B[4k] in bits 7:0, B[i] = s[len-1-i], bytes from
 *        len up written 0), word 8 is STAGE_META (ID in 15:0, length in
 *        21:16). Returns 0 outside the built table.
 *        The tables name signatures of the set, so a change to the set
 *        calls for a new build before they are read again.
 *   int  macl_sig_table_slot(int cls, int index)
 *        Set index of the signature stored at the entry, -1 if none.
 *   int  macl_sig_lookup_index(int cls, int bytes[32], int length)
 *        Entry index that the built tables name for the key formed by the
 *        last L of bytes[0..length-1] (length >= L), -1 when n = 0 or the
 *        length is short. Any key yields an index, in the set or not.
 *
 * ----------------------------------------------------------------------------
 * Model
 * ----------------------------------------------------------------------------
 *   void macl_sig_model_load()
 *        The hardware now holds the working set: the model matches against
 *        a copy of it until the next load or reset. Call it when the bench
 *        sets ENABLE after loading the tables.
 *   void macl_sig_model_reset()
 *        Block reset: no packet in progress, the queue empty, and no class
 *        loaded (every count 0). The set and the tables are kept.
 *   void macl_sig_model_set_direct(int on)
 *        1 compares every loaded signature at every offset (slow), 0 (the
 *        default) narrows by the last two bytes first.
 *   void macl_sig_model_beat(longint data, int keep, int last, int tag)
 *        One accepted beat: byte i in data bits 8i+7:8i, keep bit i for byte
 *        i, for i below the beat width. The tag is used on the first beat of
 *        a packet. Match events of the beat and, on the last beat, the end
 *        event are appended to the queue.
 *   int  macl_sig_model_in_packet()        1 between first and last beat
 *   int  macl_sig_model_pending()          events in the queue
 *   int  macl_sig_model_pop(output int tag, is_match, is_end, cls, id,
 *                           offset, length, count, framing_err, oversize)
 *        Removes the oldest expected event into the fields of the event
 *        format (fields that do not apply are 0). Returns 1, or 0 with every
 *        field 0 when the queue is empty.
 *   int  macl_sig_model_popped(int which)
 *        Events popped since configuration, 32-bit wrapping: which 0 end
 *        events, 1 match events, 2 end events with framing_err, 3 end
 *        events with oversize.
 */

#ifndef MACL_SIG_MODEL_H
#define MACL_SIG_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define MACL_SIG_CLASSES             3
#define MACL_SIG_MODEL_MAX_BYTES     32
#define MACL_SIG_MAX_CAP             2048
#define MACL_SIG_MAX_BEAT            8
#define MACL_SIG_MAX_SEEDS           64
#define MACL_SIG_PILOTS              65536
#define MACL_SIG_MAX_PACKET          65535
#define MACL_SIG_ENTRY_WORDS         9

#define MACL_SIG_KIND_RANDOM         0
#define MACL_SIG_KIND_COUNTER        1
#define MACL_SIG_KIND_ASCII          2
#define MACL_SIG_KIND_PREFIX         3
#define MACL_SIG_KINDS               4

#define MACL_SIG_MODEL_ERR_LENGTH    (-1)
#define MACL_SIG_MODEL_ERR_FULL      (-2)
#define MACL_SIG_MODEL_ERR_DUPLICATE (-3)
#define MACL_SIG_MODEL_ERR_ARG       (-4)
#define MACL_SIG_MODEL_ERR_CONFIG    (-5)

#define MACL_SIG_STAT_PACKETS        0
#define MACL_SIG_STAT_MATCHES        1
#define MACL_SIG_STAT_FRAMING        2
#define MACL_SIG_STAT_OVERSIZE       3

/* Build */
int macl_sig_config(int beat_bytes, int cap0, int cap1, int cap2);
int macl_sig_beat_bytes(void);
int macl_sig_class_capacity(int cls);
int macl_sig_class_buckets(int cls);
int macl_sig_key_length(int cls);
int macl_sig_min_length(int cls);
int macl_sig_max_length(int cls);

/* Signature set */
void macl_sig_set_clear(void);
void macl_sig_set_clear_class(int cls);
int macl_sig_set_add(const int *bytes, int length, int id);
int macl_sig_set_generate(int kind, int cls, int count, long long seed);
int macl_sig_set_size(int cls);
int macl_sig_set_length(int cls, int index);
int macl_sig_set_id(int cls, int index);
int macl_sig_set_byte(int cls, int index, int pos);
int macl_sig_set_rejected(void);

/* Tables */
int macl_sig_build(int cls);
int macl_sig_build_all(void);
void macl_sig_build_seed_base(int cls, long long seed);
long long macl_sig_build_seed_base_of(int cls);
int macl_sig_build_seeds(int cls);
int macl_sig_table_count(int cls);
long long macl_sig_table_seed(int cls);
int macl_sig_table_pilot(int cls, int bucket);
unsigned int macl_sig_table_entry_word(int cls, int index, int word);
int macl_sig_table_slot(int cls, int index);
int macl_sig_lookup_index(int cls, const int *bytes, int length);

/* Model */
void macl_sig_model_load(void);
void macl_sig_model_reset(void);
void macl_sig_model_set_direct(int on);
void macl_sig_model_beat(long long data, int keep, int last, int tag);
int macl_sig_model_in_packet(void);
int macl_sig_model_pending(void);
int macl_sig_model_pop(int *tag, int *is_match, int *is_end, int *cls, int *id, int *offset,
                       int *length, int *count, int *framing_err, int *oversize);
int macl_sig_model_popped(int which);

/* ----------------------------------------------------------------------------
 * C only: hash, builder internals and the independent check
 * ------------------------------------------------------------------------- */
typedef struct {
  uint8_t bytes[MACL_SIG_MODEL_MAX_BYTES];
  int length;
  int id;
} macl_sig_t;

/* One expected event, in the field order of macl_sig_model_pop */
typedef struct {
  int tag;
  int is_match;
  int is_end;
  int cls;
  int id;
  int offset;
  int length;
  int count;
  int framing_err;
  int oversize;
} macl_sig_event_t;

typedef struct {
  int capacity;
  int buckets;
  int count;
  int seeds_tried;
  uint64_t seed;
  uint16_t pilot[MACL_SIG_MAX_CAP / 4];
  int slot[MACL_SIG_MAX_CAP];
} macl_sig_table_t;

/* Builder hash: bitwise CRCs, literal S-box */
void macl_sig_hash(const uint8_t *key, int key_length, uint64_t seed, uint32_t *crc_a,
                   uint32_t *crc_b, uint32_t *hash_a, uint32_t *hash_b);

/* Builds one class into table; returns 0 or nonzero with a message */
int macl_sig_build_table(int cls, const macl_sig_t *sigs, int count, macl_sig_table_t *table);
/* Pilots tried per bucket, for tests of the seed retry (65,536 by default) */
void macl_sig_build_pilot_limit(int limit);
int macl_sig_table_index_of(const macl_sig_table_t *table, int cls, const uint8_t *key);
unsigned int macl_sig_entry_word(const macl_sig_t *sig, int word);

/* Independent hash: bytewise table CRCs, S-box from the GF(2^8) inverse */
void macl_sig_check_hash(const uint8_t *key, int key_length, uint64_t seed, uint32_t *crc_a,
                         uint32_t *crc_b, uint32_t *hash_a, uint32_t *hash_b);
uint32_t macl_sig_check_index(const uint8_t *key, int key_length, uint64_t seed, int buckets,
                              const uint16_t *pilot, int count);

/* Checks that every signature lands on its own entry and every entry below
 * the count is written; returns the number of faults, each reported */
int macl_sig_index_check(int cls, const macl_sig_t *sigs, int count,
                         const macl_sig_table_t *table);

int macl_sig_class_of_length(int length);
int macl_sig_class_key_length(int cls);
const macl_sig_t *macl_sig_set_entry(int cls, int index);
const macl_sig_table_t *macl_sig_table(int cls);

#ifdef __cplusplus
}
#endif

#endif
