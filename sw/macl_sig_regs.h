/* ============================================================================
 * macl_sig_regs.h
 * Signature matcher register map for software
 * ============================================================================
 */

#ifndef MACL_SIG_REGS_H
#define MACL_SIG_REGS_H

#include <stdint.h>

/* ----------------------------------------------------------------------------
 * Address space and responses
 * ----------------------------------------------------------------------------
 */
#define MACL_SIG_SPACE_BYTES              0x1000u
#define MACL_SIG_RESP_OKAY                0x0u
#define MACL_SIG_RESP_SLVERR              0x2u

/* ----------------------------------------------------------------------------
 * Register offsets
 * ----------------------------------------------------------------------------
 */
#define MACL_SIG_ID_OFFSET                0x000u
#define MACL_SIG_CTRL_OFFSET              0x004u
#define MACL_SIG_STATUS_OFFSET            0x008u
#define MACL_SIG_ERR_STATUS_OFFSET        0x00Cu
#define MACL_SIG_IRQ_ENABLE_OFFSET        0x010u
#define MACL_SIG_PACKETS_OFFSET           0x020u
#define MACL_SIG_MATCHES_OFFSET           0x024u
#define MACL_SIG_FRAMING_OFFSET           0x028u

/* One word per class */
#define MACL_SIG_CAPACITY0_OFFSET         0x030u
#define MACL_SIG_CAPACITY_OFFSET(c)       (MACL_SIG_CAPACITY0_OFFSET + 4u * (uint32_t)(c))
#define MACL_SIG_COUNT0_OFFSET            0x040u
#define MACL_SIG_COUNT_OFFSET(c)          (MACL_SIG_COUNT0_OFFSET + 4u * (uint32_t)(c))

/* Two words per class, seed bits 31:0 then 63:32 */
#define MACL_SIG_SEED0_LO_OFFSET          0x050u
#define MACL_SIG_SEED_LO_OFFSET(c)        (MACL_SIG_SEED0_LO_OFFSET + 8u * (uint32_t)(c))
#define MACL_SIG_SEED_HI_OFFSET(c)        (MACL_SIG_SEED_LO_OFFSET(c) + 4u)

#define MACL_SIG_TBL_CMD_OFFSET           0x080u

/* Staging registers, STAGE_BYTESk holds B[4k+3:4k] with B[4k] in bits 7:0 */
#define MACL_SIG_STAGE_WORDS              8u
#define MACL_SIG_STAGE_BYTES0_OFFSET      0x0A0u
#define MACL_SIG_STAGE_BYTES_OFFSET(k)    (MACL_SIG_STAGE_BYTES0_OFFSET + 4u * (uint32_t)(k))
#define MACL_SIG_STAGE_META_OFFSET        0x0C0u
#define MACL_SIG_STAGE_PILOT_OFFSET       0x0C4u

/* Readback registers, same layout as the staging registers */
#define MACL_SIG_RB_BYTES0_OFFSET         0x0E0u
#define MACL_SIG_RB_BYTES_OFFSET(k)       (MACL_SIG_RB_BYTES0_OFFSET + 4u * (uint32_t)(k))
#define MACL_SIG_RB_META_OFFSET           0x100u
#define MACL_SIG_RB_PILOT_OFFSET          0x104u

/* ----------------------------------------------------------------------------
 * Reset values
 * ----------------------------------------------------------------------------
 */
#define MACL_SIG_ID_VALUE                 0x4D530100u
#define MACL_SIG_CTRL_RESET               0x00000000u
#define MACL_SIG_STATUS_RESET             0x00000001u
#define MACL_SIG_ERR_STATUS_RESET         0x00000000u
#define MACL_SIG_IRQ_ENABLE_RESET         0x00000000u
#define MACL_SIG_COUNT_RESET              0x00000000u
#define MACL_SIG_SEED_RESET               0x00000000u

/* ----------------------------------------------------------------------------
 * Fields, masks in place
 * ----------------------------------------------------------------------------
 */
/* ID */
#define MACL_SIG_ID_VERSION_SHIFT         0u
#define MACL_SIG_ID_VERSION_MASK          0x0000FFFFu
#define MACL_SIG_ID_BLOCK_SHIFT           16u
#define MACL_SIG_ID_BLOCK_MASK            0xFFFF0000u

/* CTRL */
#define MACL_SIG_CTRL_ENABLE_SHIFT        0u
#define MACL_SIG_CTRL_ENABLE_MASK         0x00000001u

/* STATUS */
#define MACL_SIG_STATUS_STOPPED_SHIFT     0u
#define MACL_SIG_STATUS_STOPPED_MASK      0x00000001u

/* ERR_STATUS (write 1 to clear) and IRQ_ENABLE */
#define MACL_SIG_ERR_FRAMING_SHIFT        0u
#define MACL_SIG_ERR_FRAMING_MASK         0x00000001u
#define MACL_SIG_ERR_OVERSIZE_SHIFT       1u
#define MACL_SIG_ERR_OVERSIZE_MASK        0x00000002u
#define MACL_SIG_ERR_BUSY_SHIFT           2u
#define MACL_SIG_ERR_BUSY_MASK            0x00000004u
#define MACL_SIG_ERR_ENTRY_LENGTH_SHIFT   3u
#define MACL_SIG_ERR_ENTRY_LENGTH_MASK    0x00000008u
#define MACL_SIG_ERR_COUNT_RANGE_SHIFT    4u
#define MACL_SIG_ERR_COUNT_RANGE_MASK     0x00000010u
#define MACL_SIG_ERR_INDEX_RANGE_SHIFT    5u
#define MACL_SIG_ERR_INDEX_RANGE_MASK     0x00000020u
#define MACL_SIG_ERR_DECODE_SHIFT         6u
#define MACL_SIG_ERR_DECODE_MASK          0x00000040u
#define MACL_SIG_ERR_ALL_MASK             0x0000007Fu

/* COUNTn */
#define MACL_SIG_COUNT_SHIFT              0u
#define MACL_SIG_COUNT_MASK               0x00000FFFu

/* TBL_CMD, written with all four strobes */
#define MACL_SIG_TBL_CMD_INDEX_SHIFT      0u
#define MACL_SIG_TBL_CMD_INDEX_MASK       0x000007FFu
#define MACL_SIG_TBL_CMD_CLASS_SHIFT      12u
#define MACL_SIG_TBL_CMD_CLASS_MASK       0x00003000u
#define MACL_SIG_TBL_CMD_TABLE_SHIFT      16u
#define MACL_SIG_TBL_CMD_TABLE_MASK       0x00010000u
#define MACL_SIG_TBL_CMD_READ_SHIFT       24u
#define MACL_SIG_TBL_CMD_READ_MASK        0x01000000u

/* STAGE_META and RB_META */
#define MACL_SIG_META_ID_SHIFT            0u
#define MACL_SIG_META_ID_MASK             0x0000FFFFu
#define MACL_SIG_META_LENGTH_SHIFT        16u
#define MACL_SIG_META_LENGTH_MASK         0x003F0000u

/* STAGE_PILOT and RB_PILOT, d0 in bits 7:0 and d1 in bits 15:8 */
#define MACL_SIG_PILOT_SHIFT              0u
#define MACL_SIG_PILOT_MASK               0x0000FFFFu
#define MACL_SIG_PILOT_D0_SHIFT           0u
#define MACL_SIG_PILOT_D0_MASK            0x000000FFu
#define MACL_SIG_PILOT_D1_SHIFT           8u
#define MACL_SIG_PILOT_D1_MASK            0x0000FF00u

/* ----------------------------------------------------------------------------
 * Table selectors
 * ----------------------------------------------------------------------------
 */
#define MACL_SIG_TABLE_PILOT              0u
#define MACL_SIG_TABLE_ENTRY              1u

/* ----------------------------------------------------------------------------
 * Shipped build
 * ----------------------------------------------------------------------------
 */
#define MACL_SIG_BEAT_BYTES               8u
#define MACL_SIG_NUM_CLASSES              3u
#define MACL_SIG_CLASS0_CAPACITY          1024u
#define MACL_SIG_CLASS1_CAPACITY          2048u
#define MACL_SIG_CLASS2_CAPACITY          1024u
#define MACL_SIG_BUCKET_SIGNATURES        4u
#define MACL_SIG_RECORD_DEPTH             32u
#define MACL_SIG_MIN_BYTES                4u
#define MACL_SIG_MAX_BYTES                32u
#define MACL_SIG_MAX_PACKET_BYTES         65535u

/* Key lengths and signature lengths per class */
#define MACL_SIG_CLASS0_KEY_LEN           4u
#define MACL_SIG_CLASS1_KEY_LEN           8u
#define MACL_SIG_CLASS2_KEY_LEN           16u
#define MACL_SIG_CLASS0_MAX_LEN           7u
#define MACL_SIG_CLASS1_MAX_LEN           15u
#define MACL_SIG_CLASS2_MAX_LEN           32u

/* ----------------------------------------------------------------------------
 * Helpers
 * ----------------------------------------------------------------------------
 */
static inline uint32_t macl_sig_field_get(uint32_t value, uint32_t mask, uint32_t shift)
{
    return (value & mask) >> shift;
}

static inline uint32_t macl_sig_field_set(uint32_t value, uint32_t mask, uint32_t shift,
                                          uint32_t field)
{
    return (value & ~mask) | ((field << shift) & mask);
}

static inline uint32_t macl_sig_tbl_cmd(uint32_t read, uint32_t table, uint32_t cls,
                                        uint32_t index)
{
    return ((read << MACL_SIG_TBL_CMD_READ_SHIFT) & MACL_SIG_TBL_CMD_READ_MASK) |
           ((table << MACL_SIG_TBL_CMD_TABLE_SHIFT) & MACL_SIG_TBL_CMD_TABLE_MASK) |
           ((cls << MACL_SIG_TBL_CMD_CLASS_SHIFT) & MACL_SIG_TBL_CMD_CLASS_MASK) |
           ((index << MACL_SIG_TBL_CMD_INDEX_SHIFT) & MACL_SIG_TBL_CMD_INDEX_MASK);
}

static inline uint32_t macl_sig_meta(uint32_t id, uint32_t length)
{
    return ((length << MACL_SIG_META_LENGTH_SHIFT) & MACL_SIG_META_LENGTH_MASK) |
           ((id << MACL_SIG_META_ID_SHIFT) & MACL_SIG_META_ID_MASK);
}

static inline uint32_t macl_sig_pilot(uint32_t d0, uint32_t d1)
{
    return ((d1 << MACL_SIG_PILOT_D1_SHIFT) & MACL_SIG_PILOT_D1_MASK) |
           ((d0 << MACL_SIG_PILOT_D0_SHIFT) & MACL_SIG_PILOT_D0_MASK);
}

/* Class of the shipped build, 0 to 2 */
static inline uint32_t macl_sig_capacity(uint32_t cls)
{
    return cls == 0u ? MACL_SIG_CLASS0_CAPACITY :
           cls == 1u ? MACL_SIG_CLASS1_CAPACITY : MACL_SIG_CLASS2_CAPACITY;
}

static inline uint32_t macl_sig_buckets(uint32_t capacity)
{
    return capacity / MACL_SIG_BUCKET_SIGNATURES;
}

/* Class of any build, 0 to 2 */
static inline uint32_t macl_sig_key_len(uint32_t cls)
{
    return cls == 0u ? MACL_SIG_CLASS0_KEY_LEN :
           cls == 1u ? MACL_SIG_CLASS1_KEY_LEN : MACL_SIG_CLASS2_KEY_LEN;
}

static inline uint32_t macl_sig_max_len(uint32_t cls)
{
    return cls == 0u ? MACL_SIG_CLASS0_MAX_LEN :
           cls == 1u ? MACL_SIG_CLASS1_MAX_LEN : MACL_SIG_CLASS2_MAX_LEN;
}

/* Class of a signature length, or MACL_SIG_NUM_CLASSES when it fits none */
static inline uint32_t macl_sig_class_of_len(uint32_t length)
{
    uint32_t cls;

    for (cls = 0u; cls < MACL_SIG_NUM_CLASSES; cls++) {
        if (length >= macl_sig_key_len(cls) && length <= macl_sig_max_len(cls)) {
            return cls;
        }
    }
    return MACL_SIG_NUM_CLASSES;
}

#endif /* MACL_SIG_REGS_H */
