/* ============================================================================
 * macl_model.h
 * Motala-ACL transaction-level reference model
 * ============================================================================
 *
 * The model holds the state that lookups see: rules with their actions and
 * valid bits, bank modes, shadow and active checker bounds, the default
 * action and the staging registers. A lookup is a linear first-match search
 * over the rule list in index order.
 *
 * Every state is a handle, so a testbench can keep several of them, for
 * example one per prefix of a command sequence. In SystemVerilog a handle is
 * a chandle. Functions that only read a state take it as const.
 *
 * Packed SystemVerilog vectors are passed as svBitVecVal arrays with bit 0 in
 * the least significant bit of word 0. Two layouts are used.
 *
 *   Key (320 bits, 10 words): the key layout of the interface specification,
 *   source address in words 0 to 3, destination address in words 4 to 7,
 *   source port in word 8 [15:0], destination port in word 8 [31:16],
 *   protocol in word 9 [7:0].
 *
 *   Staging (672 bits, 21 words): word k is the staging register at offset
 *   0x100 + 4k, that is SRC_VALUE0..3, SRC_MASK0..3, DST_VALUE0..3,
 *   DST_MASK0..3, PORT_VALUE, PORT_MASK, PROTO, CHECKER_SEL and ACTION.
 *
 * SystemVerilog imports (see macl_model_pkg.sv):
 *
 *   chandle macl_model_create(int rules_per_module)
 *   chandle macl_model_copy(chandle model)
 *   void    macl_model_free(chandle model)
 *   void    macl_model_reset(chandle model)
 *   int     macl_model_rules_per_module(chandle model)
 *
 *   void    macl_model_set_staging(chandle model, int word, int unsigned value)
 *   int unsigned macl_model_get_staging(chandle model, int word)
 *   void    macl_model_set_shadow(chandle model, int dir, int checker,
 *                                 int unsigned bounds)
 *   void    macl_model_set_default_action(chandle model, int unsigned action)
 *   int     macl_model_doorbell_check(chandle model, int unsigned doorbell)
 *   int     macl_model_doorbell(chandle model, int unsigned doorbell)
 *   int     macl_model_write_rule(chandle model, int index,
 *                                 bit [671:0] staging)
 *
 *   int     macl_model_lookup(chandle model, bit [319:0] key, int key_type,
 *                             output int index, output int unsigned action)
 *   int     macl_model_rule_matches(chandle model, int index,
 *                                   bit [319:0] key, int key_type)
 *   int     macl_model_readback(chandle model, int index,
 *                               output bit [671:0] fields)
 *
 *   int     macl_model_bank_mode(chandle model, int bank)
 *   int unsigned macl_model_shadow_bounds(chandle model, int dir, int checker)
 *   int unsigned macl_model_active_bounds(chandle model, int dir, int checker)
 *   int unsigned macl_model_default_action(chandle model)
 *   int     macl_model_checker_hits(chandle model, int dir, int port)
 *
 * Semantics
 *
 *   create        State after reset for 4 x rules_per_module indices.
 *   reset         Every rule invalid with unknown fields and action, both
 *                 banks IPv4, shadow and active bounds 0, default action 0,
 *                 staging registers 0.
 *   set_staging   Staging register write (whole word). Words outside 0..20
 *                 are ignored.
 *   set_shadow    Shadow bound write. dir 0 source, 1 destination. bounds
 *                 [15:0] lower, [31:16] upper.
 *   doorbell_check
 *                 Error code of a DOORBELL word as Table 6 defines it from
 *                 the state alone (0, BAD_INDEX 3 or BAD_OPCODE 4). QUEUE_FULL
 *                 and READBACK_BUSY depend on timing and are left to the
 *                 caller. The state is not changed.
 *   doorbell      Same check, then the command's effect at commit when the
 *                 code is 0. Write rule takes the staging registers as they
 *                 stand. Read rule changes nothing. Returns the code.
 *   write_rule    Loads the staging words, then rings Write rule for index.
 *   lookup        Returns hit (0 or 1). On a hit, index and action of the
 *                 lowest valid matching rule of a bank whose mode equals
 *                 key_type (0 IPv4, 1 IPv6). On a miss, index 0 and the
 *                 default action.
 *   rule_matches  1 when the rule at index is valid, lives in a bank of the
 *                 key's mode, and matches the key.
 *   readback      Fields of index in the readback layout (staging layout,
 *                 canonical form, action in word 20). Returns flags: bit 0
 *                 RULE_VALID, bit 1 match fields known, bit 2 action known.
 *                 Unknown fields read 0. A negative value means the index is
 *                 out of range.
 *   checker_hits  16-bit hit vector of the active checkers of dir for port.
 */

#ifndef MACL_MODEL_H
#define MACL_MODEL_H

#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Doorbell fields and opcodes */
#define MACL_DB_INDEX_MASK   0xFFFu
#define MACL_DB_BANK_SHIFT   16
#define MACL_DB_MODE_SHIFT   20
#define MACL_DB_OPCODE_SHIFT 24

#define MACL_OP_WRITE_RULE      1
#define MACL_OP_DELETE_RULE     2
#define MACL_OP_WRITE_ACTION    3
#define MACL_OP_COMMIT_CHECKERS 4
#define MACL_OP_SET_BANK_MODE   5
#define MACL_OP_READ_RULE       6

#define MACL_ERR_NONE          0
#define MACL_ERR_QUEUE_FULL    1
#define MACL_ERR_READBACK_BUSY 2
#define MACL_ERR_BAD_INDEX     3
#define MACL_ERR_BAD_OPCODE    4

/* Staging word indices */
#define MACL_STG_SRC_VALUE   0
#define MACL_STG_SRC_MASK    4
#define MACL_STG_DST_VALUE   8
#define MACL_STG_DST_MASK    12
#define MACL_STG_PORT_VALUE  16
#define MACL_STG_PORT_MASK   17
#define MACL_STG_PROTO       18
#define MACL_STG_CHECKER_SEL 19
#define MACL_STG_ACTION      20
#define MACL_STG_WORDS       21

/* Readback flags */
#define MACL_RB_VALID        1
#define MACL_RB_FIELDS_KNOWN 2
#define MACL_RB_ACTION_KNOWN 4

void *macl_model_create(int rules_per_module);
void *macl_model_copy(const void *model);
void macl_model_free(void *model);
void macl_model_reset(void *model);
int macl_model_rules_per_module(const void *model);

void macl_model_set_staging(void *model, int word, unsigned int value);
unsigned int macl_model_get_staging(const void *model, int word);
void macl_model_set_shadow(void *model, int dir, int checker, unsigned int bounds);
void macl_model_set_default_action(void *model, unsigned int action);
int macl_model_doorbell_check(const void *model, unsigned int doorbell);
int macl_model_doorbell(void *model, unsigned int doorbell);
int macl_model_write_rule(void *model, int index, const svBitVecVal *staging);

int macl_model_lookup(const void *model, const svBitVecVal *key, int key_type, int *index,
                      unsigned int *action);
int macl_model_rule_matches(const void *model, int index, const svBitVecVal *key, int key_type);
int macl_model_readback(const void *model, int index, svBitVecVal *fields);

int macl_model_bank_mode(const void *model, int bank);
unsigned int macl_model_shadow_bounds(const void *model, int dir, int checker);
unsigned int macl_model_active_bounds(const void *model, int dir, int checker);
unsigned int macl_model_default_action(const void *model);
int macl_model_checker_hits(const void *model, int dir, int port);

#ifdef __cplusplus
}
#endif

#endif
