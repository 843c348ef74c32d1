/* ============================================================================
 * macl_regs.h
 * Motala-ACL register map for software
 * ============================================================================
 */

#ifndef MACL_REGS_H
#define MACL_REGS_H

#include <stdint.h>

/* ----------------------------------------------------------------------------
 * Address space and responses
 * ----------------------------------------------------------------------------
 */
#define MACL_SPACE_BYTES           0x1000u
#define MACL_RESP_OKAY             0x0u
#define MACL_RESP_SLVERR           0x2u

/* ----------------------------------------------------------------------------
 * Register offsets
 * ----------------------------------------------------------------------------
 */
#define MACL_ID_OFFSET             0x000u
#define MACL_CONFIG_OFFSET         0x004u
#define MACL_CTRL_OFFSET           0x008u
#define MACL_STATUS_OFFSET         0x00Cu
#define MACL_ERROR_OFFSET          0x010u
#define MACL_ERROR_CODE_OFFSET     0x014u
#define MACL_IRQ_STATUS_OFFSET     0x018u
#define MACL_IRQ_ENABLE_OFFSET     0x01Cu
#define MACL_DEFAULT_ACTION_OFFSET 0x020u
#define MACL_DOORBELL_OFFSET       0x024u
#define MACL_RB_CTRL_OFFSET        0x028u
#define MACL_RB_STATUS_OFFSET      0x02Cu

/* Staging registers, word k of an address holds bits 32k+31:32k */
#define MACL_ADDR_WORDS            4u
#define MACL_SRC_VALUE0_OFFSET     0x100u
#define MACL_SRC_MASK0_OFFSET      0x110u
#define MACL_DST_VALUE0_OFFSET     0x120u
#define MACL_DST_MASK0_OFFSET      0x130u
#define MACL_SRC_VALUE_OFFSET(k)   (MACL_SRC_VALUE0_OFFSET + 4u * (uint32_t)(k))
#define MACL_SRC_MASK_OFFSET(k)    (MACL_SRC_MASK0_OFFSET + 4u * (uint32_t)(k))
#define MACL_DST_VALUE_OFFSET(k)   (MACL_DST_VALUE0_OFFSET + 4u * (uint32_t)(k))
#define MACL_DST_MASK_OFFSET(k)    (MACL_DST_MASK0_OFFSET + 4u * (uint32_t)(k))
#define MACL_PORT_VALUE_OFFSET     0x140u
#define MACL_PORT_MASK_OFFSET      0x144u
#define MACL_PROTO_OFFSET          0x148u
#define MACL_CHECKER_SEL_OFFSET    0x14Cu
#define MACL_ACTION_OFFSET         0x150u

/* Readback registers, staging layout at staging offset + 0x80 */
#define MACL_RB_DELTA              0x080u
#define MACL_RB_SRC_VALUE0_OFFSET  0x180u
#define MACL_RB_SRC_MASK0_OFFSET   0x190u
#define MACL_RB_DST_VALUE0_OFFSET  0x1A0u
#define MACL_RB_DST_MASK0_OFFSET   0x1B0u
#define MACL_RB_SRC_VALUE_OFFSET(k) (MACL_RB_SRC_VALUE0_OFFSET + 4u * (uint32_t)(k))
#define MACL_RB_SRC_MASK_OFFSET(k)  (MACL_RB_SRC_MASK0_OFFSET + 4u * (uint32_t)(k))
#define MACL_RB_DST_VALUE_OFFSET(k) (MACL_RB_DST_VALUE0_OFFSET + 4u * (uint32_t)(k))
#define MACL_RB_DST_MASK_OFFSET(k)  (MACL_RB_DST_MASK0_OFFSET + 4u * (uint32_t)(k))
#define MACL_RB_PORT_VALUE_OFFSET  0x1C0u
#define MACL_RB_PORT_MASK_OFFSET   0x1C4u
#define MACL_RB_PROTO_OFFSET       0x1C8u
#define MACL_RB_CHECKER_SEL_OFFSET 0x1CCu
#define MACL_RB_ACTION_OFFSET      0x1D0u

/* Range checkers, one word per checker */
#define MACL_NUM_CHECKERS          16u
#define MACL_SRC_SHADOW0_OFFSET    0x200u
#define MACL_DST_SHADOW0_OFFSET    0x240u
#define MACL_SRC_ACTIVE0_OFFSET    0x280u
#define MACL_DST_ACTIVE0_OFFSET    0x2C0u
#define MACL_SRC_SHADOW_OFFSET(k)  (MACL_SRC_SHADOW0_OFFSET + 4u * (uint32_t)(k))
#define MACL_DST_SHADOW_OFFSET(k)  (MACL_DST_SHADOW0_OFFSET + 4u * (uint32_t)(k))
#define MACL_SRC_ACTIVE_OFFSET(k)  (MACL_SRC_ACTIVE0_OFFSET + 4u * (uint32_t)(k))
#define MACL_DST_ACTIVE_OFFSET(k)  (MACL_DST_ACTIVE0_OFFSET + 4u * (uint32_t)(k))

/* ----------------------------------------------------------------------------
 * Reset values
 * ----------------------------------------------------------------------------
 */
#define MACL_ID_VALUE              0x4D41434Cu
#define MACL_CTRL_RESET            0x00000001u
#define MACL_ERROR_RESET           0x00000000u
#define MACL_ERROR_CODE_RESET      0x00000000u
#define MACL_IRQ_STATUS_RESET      0x00000000u
#define MACL_IRQ_ENABLE_RESET      0x00000000u
#define MACL_DEFAULT_ACTION_RESET  0x00000000u
#define MACL_RB_STATUS_RESET       0x00000000u

/* ----------------------------------------------------------------------------
 * Fields, masks in place
 * ----------------------------------------------------------------------------
 */
/* CONFIG */
#define MACL_CONFIG_LOG2_RULES_SHIFT      0u
#define MACL_CONFIG_LOG2_RULES_MASK       0x0000000Fu
#define MACL_CONFIG_V4_STRIDES_SHIFT      4u
#define MACL_CONFIG_V4_STRIDES_MASK       0x00000FF0u
#define MACL_CONFIG_V6_STRIDES_SHIFT      12u
#define MACL_CONFIG_V6_STRIDES_MASK       0x000FF000u
#define MACL_CONFIG_QUEUE_DEPTH_SHIFT     20u
#define MACL_CONFIG_QUEUE_DEPTH_MASK      0x00F00000u
#define MACL_CONFIG_BUBBLE_SPACING_SHIFT  24u
#define MACL_CONFIG_BUBBLE_SPACING_MASK   0xFF000000u

/* CTRL */
#define MACL_CTRL_INTAKE_EN_SHIFT         0u
#define MACL_CTRL_INTAKE_EN_MASK          0x00000001u

/* STATUS */
#define MACL_STATUS_QUEUE_LEVEL_SHIFT     0u
#define MACL_STATUS_QUEUE_LEVEL_MASK      0x00000007u
#define MACL_STATUS_BUSY_SHIFT            3u
#define MACL_STATUS_BUSY_MASK             0x00000008u
#define MACL_STATUS_INIT_DONE_SHIFT       4u
#define MACL_STATUS_INIT_DONE_MASK        0x00000010u
#define MACL_STATUS_RB_STATE_SHIFT        5u
#define MACL_STATUS_RB_STATE_MASK         0x00000060u
#define MACL_STATUS_BANK0_MODE_SHIFT      8u
#define MACL_STATUS_BANK0_MODE_MASK       0x00000100u
#define MACL_STATUS_BANK1_MODE_SHIFT      9u
#define MACL_STATUS_BANK1_MODE_MASK       0x00000200u
#define MACL_STATUS_BANK_MODE_SHIFT(b)    (8u + (uint32_t)(b))
#define MACL_STATUS_BANK_MODE_MASK(b)     (1u << MACL_STATUS_BANK_MODE_SHIFT(b))

/* ERROR, write 1 to clear */
#define MACL_ERROR_QUEUE_FULL_SHIFT       0u
#define MACL_ERROR_QUEUE_FULL_MASK        0x00000001u
#define MACL_ERROR_READBACK_BUSY_SHIFT    1u
#define MACL_ERROR_READBACK_BUSY_MASK     0x00000002u
#define MACL_ERROR_BAD_INDEX_SHIFT        2u
#define MACL_ERROR_BAD_INDEX_MASK         0x00000004u
#define MACL_ERROR_BAD_OPCODE_SHIFT       3u
#define MACL_ERROR_BAD_OPCODE_MASK        0x00000008u
#define MACL_ERROR_ALL_MASK               0x0000000Fu

/* ERROR_CODE */
#define MACL_ERROR_CODE_CODE_SHIFT        0u
#define MACL_ERROR_CODE_CODE_MASK         0x00000007u

/* IRQ_STATUS (write 1 to clear) and IRQ_ENABLE */
#define MACL_IRQ_RB_DONE_SHIFT            0u
#define MACL_IRQ_RB_DONE_MASK             0x00000001u
#define MACL_IRQ_CMD_ERROR_SHIFT          1u
#define MACL_IRQ_CMD_ERROR_MASK           0x00000002u
#define MACL_IRQ_QUEUE_EMPTY_SHIFT        2u
#define MACL_IRQ_QUEUE_EMPTY_MASK         0x00000004u
#define MACL_IRQ_ALL_MASK                 0x00000007u

/* DOORBELL, the whole word acts */
#define MACL_DOORBELL_INDEX_SHIFT         0u
#define MACL_DOORBELL_INDEX_MASK          0x00000FFFu
#define MACL_DOORBELL_BANK_SHIFT          16u
#define MACL_DOORBELL_BANK_MASK           0x00010000u
#define MACL_DOORBELL_MODE_SHIFT          20u
#define MACL_DOORBELL_MODE_MASK           0x00100000u
#define MACL_DOORBELL_OPCODE_SHIFT        24u
#define MACL_DOORBELL_OPCODE_MASK         0x0F000000u

/* RB_CTRL */
#define MACL_RB_CTRL_RELEASE_SHIFT        0u
#define MACL_RB_CTRL_RELEASE_MASK         0x00000001u

/* RB_STATUS */
#define MACL_RB_STATUS_STATE_SHIFT        0u
#define MACL_RB_STATUS_STATE_MASK         0x00000003u
#define MACL_RB_STATUS_RULE_VALID_SHIFT   2u
#define MACL_RB_STATUS_RULE_VALID_MASK    0x00000004u
#define MACL_RB_STATUS_MODE_SHIFT         3u
#define MACL_RB_STATUS_MODE_MASK          0x00000008u
#define MACL_RB_STATUS_INDEX_SHIFT        16u
#define MACL_RB_STATUS_INDEX_MASK         0x0FFF0000u

/* PORT_VALUE and PORT_MASK (also RB_PORT_VALUE and RB_PORT_MASK) */
#define MACL_PORT_SRC_SHIFT               0u
#define MACL_PORT_SRC_MASK                0x0000FFFFu
#define MACL_PORT_DST_SHIFT               16u
#define MACL_PORT_DST_MASK                0xFFFF0000u

/* PROTO */
#define MACL_PROTO_VALUE_SHIFT            0u
#define MACL_PROTO_VALUE_MASK             0x000000FFu
#define MACL_PROTO_MASK_SHIFT             8u
#define MACL_PROTO_MASK_MASK              0x0000FF00u

/* CHECKER_SEL */
#define MACL_CHECKER_SEL_SPORT_CHECKER_SHIFT 0u
#define MACL_CHECKER_SEL_SPORT_CHECKER_MASK  0x0000000Fu
#define MACL_CHECKER_SEL_SPORT_USE_SHIFT     7u
#define MACL_CHECKER_SEL_SPORT_USE_MASK      0x00000080u
#define MACL_CHECKER_SEL_DPORT_CHECKER_SHIFT 8u
#define MACL_CHECKER_SEL_DPORT_CHECKER_MASK  0x00000F00u
#define MACL_CHECKER_SEL_DPORT_USE_SHIFT     15u
#define MACL_CHECKER_SEL_DPORT_USE_MASK      0x00008000u

/* Checker bounds words (shadow and active) */
#define MACL_BOUNDS_LOWER_SHIFT           0u
#define MACL_BOUNDS_LOWER_MASK            0x0000FFFFu
#define MACL_BOUNDS_UPPER_SHIFT           16u
#define MACL_BOUNDS_UPPER_MASK            0xFFFF0000u

/* ----------------------------------------------------------------------------
 * Commands, error codes, readback states and modes
 * ----------------------------------------------------------------------------
 */
#define MACL_OP_WRITE_RULE                1u
#define MACL_OP_DELETE_RULE               2u
#define MACL_OP_WRITE_ACTION              3u
#define MACL_OP_COMMIT_CHECKERS           4u
#define MACL_OP_SET_BANK_MODE             5u
#define MACL_OP_READ_RULE                 6u

#define MACL_ERR_NONE                     0u
#define MACL_ERR_QUEUE_FULL               1u
#define MACL_ERR_READBACK_BUSY            2u
#define MACL_ERR_BAD_INDEX                3u
#define MACL_ERR_BAD_OPCODE               4u

#define MACL_RB_IDLE                      0u
#define MACL_RB_BUSY                      1u
#define MACL_RB_DONE                      2u
#define MACL_RB_SUPERSEDED                3u

#define MACL_MODE_IPV4                    0u
#define MACL_MODE_IPV6                    1u

/* Shipped build */
#define MACL_NUM_BANKS                    2u
#define MACL_MODULES_PER_BANK             2u
#define MACL_RULES_PER_MODULE             1024u
#define MACL_NUM_RULES                    4096u
#define MACL_QUEUE_DEPTH                  4u

/* ----------------------------------------------------------------------------
 * Helpers
 * ----------------------------------------------------------------------------
 */
static inline uint32_t macl_field_get(uint32_t value, uint32_t mask, uint32_t shift)
{
    return (value & mask) >> shift;
}

static inline uint32_t macl_field_set(uint32_t value, uint32_t mask, uint32_t shift,
                                      uint32_t field)
{
    return (value & ~mask) | ((field << shift) & mask);
}

static inline uint32_t macl_doorbell(uint32_t opcode, uint32_t index, uint32_t bank,
                                     uint32_t mode)
{
    return ((opcode << MACL_DOORBELL_OPCODE_SHIFT) & MACL_DOORBELL_OPCODE_MASK) |
           ((mode << MACL_DOORBELL_MODE_SHIFT) & MACL_DOORBELL_MODE_MASK) |
           ((bank << MACL_DOORBELL_BANK_SHIFT) & MACL_DOORBELL_BANK_MASK) |
           ((index << MACL_DOORBELL_INDEX_SHIFT) & MACL_DOORBELL_INDEX_MASK);
}

/* Rule index {bank, module, row} for R = 2^log2_rules rules per module */
static inline uint32_t macl_rule_index(uint32_t bank, uint32_t module, uint32_t row,
                                       uint32_t log2_rules)
{
    return (bank << (log2_rules + 1u)) | (module << log2_rules) |
           (row & ((1u << log2_rules) - 1u));
}

static inline uint32_t macl_bounds(uint32_t lower, uint32_t upper)
{
    return ((upper << MACL_BOUNDS_UPPER_SHIFT) & MACL_BOUNDS_UPPER_MASK) |
           ((lower << MACL_BOUNDS_LOWER_SHIFT) & MACL_BOUNDS_LOWER_MASK);
}

static inline uint32_t macl_ports(uint32_t sport, uint32_t dport)
{
    return ((dport << MACL_PORT_DST_SHIFT) & MACL_PORT_DST_MASK) |
           ((sport << MACL_PORT_SRC_SHIFT) & MACL_PORT_SRC_MASK);
}

static inline uint32_t macl_proto(uint32_t value, uint32_t mask)
{
    return ((mask << MACL_PROTO_MASK_SHIFT) & MACL_PROTO_MASK_MASK) |
           ((value << MACL_PROTO_VALUE_SHIFT) & MACL_PROTO_VALUE_MASK);
}

static inline uint32_t macl_checker_sel(uint32_t sport_use, uint32_t sport_checker,
                                        uint32_t dport_use, uint32_t dport_checker)
{
    return ((dport_use << MACL_CHECKER_SEL_DPORT_USE_SHIFT) & MACL_CHECKER_SEL_DPORT_USE_MASK) |
           ((dport_checker << MACL_CHECKER_SEL_DPORT_CHECKER_SHIFT) &
            MACL_CHECKER_SEL_DPORT_CHECKER_MASK) |
           ((sport_use << MACL_CHECKER_SEL_SPORT_USE_SHIFT) & MACL_CHECKER_SEL_SPORT_USE_MASK) |
           ((sport_checker << MACL_CHECKER_SEL_SPORT_CHECKER_SHIFT) &
            MACL_CHECKER_SEL_SPORT_CHECKER_MASK);
}

/* ERROR bit of a doorbell error code, 0 for MACL_ERR_NONE */
static inline uint32_t macl_error_bit(uint32_t code)
{
    return (code >= MACL_ERR_QUEUE_FULL && code <= MACL_ERR_BAD_OPCODE) ? (1u << (code - 1u)) : 0u;
}

static inline uint32_t macl_config_rules_per_module(uint32_t config)
{
    return 1u << macl_field_get(config, MACL_CONFIG_LOG2_RULES_MASK, MACL_CONFIG_LOG2_RULES_SHIFT);
}

#endif /* MACL_REGS_H */
