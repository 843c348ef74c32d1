/* ============================================================================
 * macl_regs_dpi.c
 * Register header offsets and encoders for the testbench
 * ============================================================================
 */

#include <string.h>

#include "macl_regs.h"

/* Verilator builds this file as C++, and the imports are C symbols */
#ifdef __cplusplus
extern "C" {
#endif

/* ----------------------------------------------------------------------------
 * Name tables
 * ----------------------------------------------------------------------------
 */
typedef struct {
    const char *name;
    uint32_t    value;
} macl_entry_t;

typedef struct {
    const char *name;
    uint32_t    mask;
    uint32_t    shift;
} macl_field_t;

/* Plain registers */
static const macl_entry_t offsets[] = {
    {"ID",             MACL_ID_OFFSET},
    {"CONFIG",         MACL_CONFIG_OFFSET},
    {"CTRL",           MACL_CTRL_OFFSET},
    {"STATUS",         MACL_STATUS_OFFSET},
    {"ERROR",          MACL_ERROR_OFFSET},
    {"ERROR_CODE",     MACL_ERROR_CODE_OFFSET},
    {"IRQ_STATUS",     MACL_IRQ_STATUS_OFFSET},
    {"IRQ_ENABLE",     MACL_IRQ_ENABLE_OFFSET},
    {"DEFAULT_ACTION", MACL_DEFAULT_ACTION_OFFSET},
    {"DOORBELL",       MACL_DOORBELL_OFFSET},
    {"RB_CTRL",        MACL_RB_CTRL_OFFSET},
    {"RB_STATUS",      MACL_RB_STATUS_OFFSET},
    {"PORT_VALUE",     MACL_PORT_VALUE_OFFSET},
    {"PORT_MASK",      MACL_PORT_MASK_OFFSET},
    {"PROTO",          MACL_PROTO_OFFSET},
    {"CHECKER_SEL",    MACL_CHECKER_SEL_OFFSET},
    {"ACTION",         MACL_ACTION_OFFSET},
    {"RB_PORT_VALUE",  MACL_RB_PORT_VALUE_OFFSET},
    {"RB_PORT_MASK",   MACL_RB_PORT_MASK_OFFSET},
    {"RB_PROTO",       MACL_RB_PROTO_OFFSET},
    {"RB_CHECKER_SEL", MACL_RB_CHECKER_SEL_OFFSET},
    {"RB_ACTION",      MACL_RB_ACTION_OFFSET},
};

/* Fields, named REGISTER.FIELD */
static const macl_field_t fields[] = {
    {"CONFIG.LOG2_RULES",         MACL_CONFIG_LOG2_RULES_MASK,          MACL_CONFIG_LOG2_RULES_SHIFT},
    {"CONFIG.V4_STRIDES",         MACL_CONFIG_V4_STRIDES_MASK,          MACL_CONFIG_V4_STRIDES_SHIFT},
    {"CONFIG.V6_STRIDES",         MACL_CONFIG_V6_STRIDES_MASK,          MACL_CONFIG_V6_STRIDES_SHIFT},
    {"CONFIG.QUEUE_DEPTH",        MACL_CONFIG_QUEUE_DEPTH_MASK,         MACL_CONFIG_QUEUE_DEPTH_SHIFT},
    {"CONFIG.BUBBLE_SPACING",     MACL_CONFIG_BUBBLE_SPACING_MASK,      MACL_CONFIG_BUBBLE_SPACING_SHIFT},
    {"CTRL.INTAKE_EN",            MACL_CTRL_INTAKE_EN_MASK,             MACL_CTRL_INTAKE_EN_SHIFT},
    {"STATUS.QUEUE_LEVEL",        MACL_STATUS_QUEUE_LEVEL_MASK,         MACL_STATUS_QUEUE_LEVEL_SHIFT},
    {"STATUS.BUSY",               MACL_STATUS_BUSY_MASK,                MACL_STATUS_BUSY_SHIFT},
    {"STATUS.INIT_DONE",          MACL_STATUS_INIT_DONE_MASK,           MACL_STATUS_INIT_DONE_SHIFT},
    {"STATUS.RB_STATE",           MACL_STATUS_RB_STATE_MASK,            MACL_STATUS_RB_STATE_SHIFT},
    {"STATUS.BANK0_MODE",         MACL_STATUS_BANK0_MODE_MASK,          MACL_STATUS_BANK0_MODE_SHIFT},
    {"STATUS.BANK1_MODE",         MACL_STATUS_BANK1_MODE_MASK,          MACL_STATUS_BANK1_MODE_SHIFT},
    {"ERROR.QUEUE_FULL",          MACL_ERROR_QUEUE_FULL_MASK,           MACL_ERROR_QUEUE_FULL_SHIFT},
    {"ERROR.READBACK_BUSY",       MACL_ERROR_READBACK_BUSY_MASK,        MACL_ERROR_READBACK_BUSY_SHIFT},
    {"ERROR.BAD_INDEX",           MACL_ERROR_BAD_INDEX_MASK,            MACL_ERROR_BAD_INDEX_SHIFT},
    {"ERROR.BAD_OPCODE",          MACL_ERROR_BAD_OPCODE_MASK,           MACL_ERROR_BAD_OPCODE_SHIFT},
    {"ERROR_CODE.CODE",           MACL_ERROR_CODE_CODE_MASK,            MACL_ERROR_CODE_CODE_SHIFT},
    {"IRQ.RB_DONE",               MACL_IRQ_RB_DONE_MASK,                MACL_IRQ_RB_DONE_SHIFT},
    {"IRQ.CMD_ERROR",             MACL_IRQ_CMD_ERROR_MASK,              MACL_IRQ_CMD_ERROR_SHIFT},
    {"IRQ.QUEUE_EMPTY",           MACL_IRQ_QUEUE_EMPTY_MASK,            MACL_IRQ_QUEUE_EMPTY_SHIFT},
    {"DOORBELL.INDEX",            MACL_DOORBELL_INDEX_MASK,             MACL_DOORBELL_INDEX_SHIFT},
    {"DOORBELL.BANK",             MACL_DOORBELL_BANK_MASK,              MACL_DOORBELL_BANK_SHIFT},
    {"DOORBELL.MODE",             MACL_DOORBELL_MODE_MASK,              MACL_DOORBELL_MODE_SHIFT},
    {"DOORBELL.OPCODE",           MACL_DOORBELL_OPCODE_MASK,            MACL_DOORBELL_OPCODE_SHIFT},
    {"RB_CTRL.RELEASE",           MACL_RB_CTRL_RELEASE_MASK,            MACL_RB_CTRL_RELEASE_SHIFT},
    {"RB_STATUS.STATE",           MACL_RB_STATUS_STATE_MASK,            MACL_RB_STATUS_STATE_SHIFT},
    {"RB_STATUS.RULE_VALID",      MACL_RB_STATUS_RULE_VALID_MASK,       MACL_RB_STATUS_RULE_VALID_SHIFT},
    {"RB_STATUS.MODE",            MACL_RB_STATUS_MODE_MASK,             MACL_RB_STATUS_MODE_SHIFT},
    {"RB_STATUS.INDEX",           MACL_RB_STATUS_INDEX_MASK,            MACL_RB_STATUS_INDEX_SHIFT},
    {"PORT.SRC",                  MACL_PORT_SRC_MASK,                   MACL_PORT_SRC_SHIFT},
    {"PORT.DST",                  MACL_PORT_DST_MASK,                   MACL_PORT_DST_SHIFT},
    {"PROTO.VALUE",               MACL_PROTO_VALUE_MASK,                MACL_PROTO_VALUE_SHIFT},
    {"PROTO.MASK",                MACL_PROTO_MASK_MASK,                 MACL_PROTO_MASK_SHIFT},
    {"CHECKER_SEL.SPORT_CHECKER", MACL_CHECKER_SEL_SPORT_CHECKER_MASK,  MACL_CHECKER_SEL_SPORT_CHECKER_SHIFT},
    {"CHECKER_SEL.SPORT_USE",     MACL_CHECKER_SEL_SPORT_USE_MASK,      MACL_CHECKER_SEL_SPORT_USE_SHIFT},
    {"CHECKER_SEL.DPORT_CHECKER", MACL_CHECKER_SEL_DPORT_CHECKER_MASK,  MACL_CHECKER_SEL_DPORT_CHECKER_SHIFT},
    {"CHECKER_SEL.DPORT_USE",     MACL_CHECKER_SEL_DPORT_USE_MASK,      MACL_CHECKER_SEL_DPORT_USE_SHIFT},
    {"BOUNDS.LOWER",              MACL_BOUNDS_LOWER_MASK,               MACL_BOUNDS_LOWER_SHIFT},
    {"BOUNDS.UPPER",              MACL_BOUNDS_UPPER_MASK,               MACL_BOUNDS_UPPER_SHIFT},
};

/* Constants */
static const macl_entry_t constants[] = {
    {"SPACE_BYTES",         MACL_SPACE_BYTES},
    {"RESP_OKAY",           MACL_RESP_OKAY},
    {"RESP_SLVERR",         MACL_RESP_SLVERR},
    {"ID_VALUE",            MACL_ID_VALUE},
    {"CTRL_RESET",          MACL_CTRL_RESET},
    {"ERROR_RESET",         MACL_ERROR_RESET},
    {"ERROR_CODE_RESET",    MACL_ERROR_CODE_RESET},
    {"IRQ_STATUS_RESET",    MACL_IRQ_STATUS_RESET},
    {"IRQ_ENABLE_RESET",    MACL_IRQ_ENABLE_RESET},
    {"DEFAULT_ACTION_RESET", MACL_DEFAULT_ACTION_RESET},
    {"RB_STATUS_RESET",     MACL_RB_STATUS_RESET},
    {"ERROR_ALL",           MACL_ERROR_ALL_MASK},
    {"IRQ_ALL",             MACL_IRQ_ALL_MASK},
    {"ADDR_WORDS",          MACL_ADDR_WORDS},
    {"NUM_CHECKERS",        MACL_NUM_CHECKERS},
    {"RB_DELTA",            MACL_RB_DELTA},
    {"OP_WRITE_RULE",       MACL_OP_WRITE_RULE},
    {"OP_DELETE_RULE",      MACL_OP_DELETE_RULE},
    {"OP_WRITE_ACTION",     MACL_OP_WRITE_ACTION},
    {"OP_COMMIT_CHECKERS",  MACL_OP_COMMIT_CHECKERS},
    {"OP_SET_BANK_MODE",    MACL_OP_SET_BANK_MODE},
    {"OP_READ_RULE",        MACL_OP_READ_RULE},
    {"ERR_NONE",            MACL_ERR_NONE},
    {"ERR_QUEUE_FULL",      MACL_ERR_QUEUE_FULL},
    {"ERR_READBACK_BUSY",   MACL_ERR_READBACK_BUSY},
    {"ERR_BAD_INDEX",       MACL_ERR_BAD_INDEX},
    {"ERR_BAD_OPCODE",      MACL_ERR_BAD_OPCODE},
    {"RB_IDLE",             MACL_RB_IDLE},
    {"RB_BUSY",             MACL_RB_BUSY},
    {"RB_DONE",             MACL_RB_DONE},
    {"RB_SUPERSEDED",       MACL_RB_SUPERSEDED},
    {"MODE_IPV4",           MACL_MODE_IPV4},
    {"MODE_IPV6",           MACL_MODE_IPV6},
    {"NUM_BANKS",           MACL_NUM_BANKS},
    {"MODULES_PER_BANK",    MACL_MODULES_PER_BANK},
    {"RULES_PER_MODULE",    MACL_RULES_PER_MODULE},
    {"NUM_RULES",           MACL_NUM_RULES},
    {"QUEUE_DEPTH",         MACL_QUEUE_DEPTH},
};

#define MACL_COUNT(table) ((int)(sizeof(table) / sizeof((table)[0])))

static int find_entry(const macl_entry_t *table, int count, const char *name)
{
    for (int i = 0; i < count; i++) {
        if (strcmp(table[i].name, name) == 0) return i;
    }
    return -1;
}

/* ----------------------------------------------------------------------------
 * Exports
 * ----------------------------------------------------------------------------
 */
/* Byte offset of a register, -1 when the header has no such name. Indexed
 * registers take k (address word or checker number). */
int macl_regs_offset(const char *name, int k)
{
    int i;

    if (strcmp(name, "SRC_VALUE") == 0) return (int)MACL_SRC_VALUE_OFFSET(k);
    if (strcmp(name, "SRC_MASK") == 0) return (int)MACL_SRC_MASK_OFFSET(k);
    if (strcmp(name, "DST_VALUE") == 0) return (int)MACL_DST_VALUE_OFFSET(k);
    if (strcmp(name, "DST_MASK") == 0) return (int)MACL_DST_MASK_OFFSET(k);
    if (strcmp(name, "RB_SRC_VALUE") == 0) return (int)MACL_RB_SRC_VALUE_OFFSET(k);
    if (strcmp(name, "RB_SRC_MASK") == 0) return (int)MACL_RB_SRC_MASK_OFFSET(k);
    if (strcmp(name, "RB_DST_VALUE") == 0) return (int)MACL_RB_DST_VALUE_OFFSET(k);
    if (strcmp(name, "RB_DST_MASK") == 0) return (int)MACL_RB_DST_MASK_OFFSET(k);
    if (strcmp(name, "SRC_SHADOW") == 0) return (int)MACL_SRC_SHADOW_OFFSET(k);
    if (strcmp(name, "DST_SHADOW") == 0) return (int)MACL_DST_SHADOW_OFFSET(k);
    if (strcmp(name, "SRC_ACTIVE") == 0) return (int)MACL_SRC_ACTIVE_OFFSET(k);
    if (strcmp(name, "DST_ACTIVE") == 0) return (int)MACL_DST_ACTIVE_OFFSET(k);

    i = find_entry(offsets, MACL_COUNT(offsets), name);
    return (i < 0) ? -1 : (int)offsets[i].value;
}

/* Mask in place of REGISTER.FIELD, 0 when unknown */
unsigned int macl_regs_field_mask(const char *name)
{
    for (int i = 0; i < MACL_COUNT(fields); i++) {
        if (strcmp(fields[i].name, name) == 0) return fields[i].mask;
    }
    return 0u;
}

int macl_regs_field_shift(const char *name)
{
    for (int i = 0; i < MACL_COUNT(fields); i++) {
        if (strcmp(fields[i].name, name) == 0) return (int)fields[i].shift;
    }
    return -1;
}

/* Named constant; found is 0 when the header has no such name */
unsigned int macl_regs_constant(const char *name, int *found)
{
    int i;

    i = find_entry(constants, MACL_COUNT(constants), name);
    *found = (i >= 0);
    return (i < 0) ? 0u : constants[i].value;
}

unsigned int macl_regs_doorbell(int opcode, int index, int bank, int mode)
{
    return macl_doorbell((uint32_t)opcode, (uint32_t)index, (uint32_t)bank, (uint32_t)mode);
}

unsigned int macl_regs_ports(int sport, int dport)
{
    return macl_ports((uint32_t)sport, (uint32_t)dport);
}

unsigned int macl_regs_proto(int value, int mask)
{
    return macl_proto((uint32_t)value, (uint32_t)mask);
}

unsigned int macl_regs_checker_sel(int sport_use, int sport_checker, int dport_use,
                                   int dport_checker)
{
    return macl_checker_sel((uint32_t)sport_use, (uint32_t)sport_checker, (uint32_t)dport_use,
                            (uint32_t)dport_checker);
}

unsigned int macl_regs_bounds(int lower, int upper)
{
    return macl_bounds((uint32_t)lower, (uint32_t)upper);
}

unsigned int macl_regs_error_bit(int code)
{
    return macl_error_bit((uint32_t)code);
}

int macl_regs_rule_index(int bank, int module, int row, int log2_rules)
{
    return (int)macl_rule_index((uint32_t)bank, (uint32_t)module, (uint32_t)row,
                                (uint32_t)log2_rules);
}

#ifdef __cplusplus
}
#endif
