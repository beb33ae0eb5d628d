/* -----------------------------------------------------------------------------
 * htd_regs.h : Hull-TDEC register map for software
 * -----------------------------------------------------------------------------
 */

#ifndef HTD_REGS_H
#define HTD_REGS_H

/* ===========================================================================
 * Register offsets
 * ===========================================================================
 */

#define HTD_ID_OFFSET             0x000u
#define HTD_BUILD_OFFSET          0x004u
#define HTD_DESC_K_OFFSET         0x010u
#define HTD_DESC_F1_OFFSET        0x014u
#define HTD_DESC_F2_OFFSET        0x018u
#define HTD_DESC_CTRL_OFFSET      0x01Cu
#define HTD_DESC_POLY_OFFSET      0x020u
#define HTD_POST_OFFSET           0x024u
#define HTD_NEXT_TAG_OFFSET       0x028u
#define HTD_ABORT_OFFSET          0x02Cu
#define HTD_QUEUE_OFFSET          0x030u
#define HTD_ERROR_OFFSET          0x034u
#define HTD_IRQ_ENABLE_OFFSET     0x038u
#define HTD_IRQ_STATUS_OFFSET     0x03Cu
#define HTD_LAST_STATUS_OFFSET    0x040u
#define HTD_BLOCK_COUNT_OFFSET    0x044u
#define HTD_CYCLE_COUNT_OFFSET    0x048u
#define HTD_SWITCH_IDLE_OFFSET    0x04Cu
#define HTD_STARVED_IDLE_OFFSET   0x050u
#define HTD_DECODE_CYCLES_OFFSET  0x054u

/* ===========================================================================
 * Constants
 * ===========================================================================
 */

#define HTD_ID_VALUE              0x48540100u
#define HTD_QUEUE_DEPTH           4u
#define HTD_K_MIN                 40u
#define HTD_ITER_MAX              8u
#define HTD_SCALE_MAX             16u
#define HTD_CRC24A_POLY           0x864CFBu
#define HTD_CRC24B_POLY           0x800063u

/* field access, for example HTD_FIELD_GET(value, HTD_STATUS_TAG) */
#define HTD_FIELD_GET(value, field) (((value) & field##_MASK) >> field##_SHIFT)
#define HTD_FIELD_SET(value, field) (((value) << field##_SHIFT) & field##_MASK)

/* ===========================================================================
 * Fields
 * ===========================================================================
 */

/* ID */
#define HTD_ID_BLOCK_SHIFT        16u
#define HTD_ID_BLOCK_MASK         0xFFFF0000u
#define HTD_ID_MAJOR_SHIFT        8u
#define HTD_ID_MAJOR_MASK         0x0000FF00u
#define HTD_ID_MINOR_SHIFT        0u
#define HTD_ID_MINOR_MASK         0x000000FFu

/* BUILD */
#define HTD_BUILD_PMAX_SHIFT      0u
#define HTD_BUILD_PMAX_MASK       0x000000FFu
#define HTD_BUILD_LMAX_SHIFT      8u
#define HTD_BUILD_LMAX_MASK       0x000FFF00u
#define HTD_BUILD_TBW_SHIFT       24u
#define HTD_BUILD_TBW_MASK        0x0F000000u
#define HTD_BUILD_CMP_SHIFT       28u
#define HTD_BUILD_CMP_MASK        0x10000000u
#define HTD_BUILD_ES_SHIFT        29u
#define HTD_BUILD_ES_MASK         0x20000000u

/* DESC_K, DESC_F1, DESC_F2 */
#define HTD_DESC_K_SHIFT          0u
#define HTD_DESC_K_MASK           0x00001FFFu
#define HTD_DESC_F1_SHIFT         0u
#define HTD_DESC_F1_MASK          0x00001FFFu
#define HTD_DESC_F2_SHIFT         0u
#define HTD_DESC_F2_MASK          0x00001FFFu

/* DESC_CTRL */
#define HTD_DESC_CTRL_ITER_SHIFT  0u
#define HTD_DESC_CTRL_ITER_MASK   0x0000000Fu
#define HTD_DESC_CTRL_SCALE_SHIFT 8u
#define HTD_DESC_CTRL_SCALE_MASK  0x00001F00u
#define HTD_DESC_CTRL_ESEN_SHIFT  16u
#define HTD_DESC_CTRL_ESEN_MASK   0x00010000u

/* DESC_POLY */
#define HTD_DESC_POLY_SHIFT       0u
#define HTD_DESC_POLY_MASK        0x00FFFFFFu

/* POST */
#define HTD_POST_GO_SHIFT         0u
#define HTD_POST_GO_MASK          0x00000001u

/* NEXT_TAG */
#define HTD_NEXT_TAG_SHIFT        0u
#define HTD_NEXT_TAG_MASK         0x000000FFu

/* ABORT */
#define HTD_ABORT_TAG_SHIFT       0u
#define HTD_ABORT_TAG_MASK        0x000000FFu
#define HTD_ABORT_GO_SHIFT        8u
#define HTD_ABORT_GO_MASK         0x00000100u

/* QUEUE */
#define HTD_QUEUE_LEVEL_SHIFT     0u
#define HTD_QUEUE_LEVEL_MASK      0x00000007u

/* ERROR, write 1 to clear */
#define HTD_ERROR_INVALID_SHIFT   0u
#define HTD_ERROR_INVALID_MASK    0x00000001u
#define HTD_ERROR_FULL_SHIFT      1u
#define HTD_ERROR_FULL_MASK       0x00000002u
#define HTD_ERROR_MISSED_SHIFT    2u
#define HTD_ERROR_MISSED_MASK     0x00000004u
#define HTD_ERROR_FRAMING_SHIFT   3u
#define HTD_ERROR_FRAMING_MASK    0x00000008u
#define HTD_ERROR_DISCARD_SHIFT   4u
#define HTD_ERROR_DISCARD_MASK    0x00000010u
#define HTD_ERROR_ADDRESS_SHIFT   5u
#define HTD_ERROR_ADDRESS_MASK    0x00000020u
#define HTD_ERROR_ALL_MASK        0x0000003Fu

/* IRQ_ENABLE and IRQ_STATUS, status write 1 to clear */
#define HTD_IRQ_DONE_SHIFT        0u
#define HTD_IRQ_DONE_MASK         0x00000001u
#define HTD_IRQ_ERROR_SHIFT       1u
#define HTD_IRQ_ERROR_MASK        0x00000002u
#define HTD_IRQ_ALL_MASK          0x00000003u

/* ===========================================================================
 * Status word, on the output stream and in LAST_STATUS
 * ===========================================================================
 */

#define HTD_STATUS_TAG_SHIFT          0u
#define HTD_STATUS_TAG_MASK           0x000000FFu
#define HTD_STATUS_HALVES_SHIFT       8u
#define HTD_STATUS_HALVES_MASK        0x00001F00u
#define HTD_STATUS_CAUSE_SHIFT        13u
#define HTD_STATUS_CAUSE_MASK         0x00006000u
#define HTD_STATUS_CRC_CHECKED_SHIFT  15u
#define HTD_STATUS_CRC_CHECKED_MASK   0x00008000u
#define HTD_STATUS_CRC_PASS_SHIFT     16u
#define HTD_STATUS_CRC_PASS_MASK      0x00010000u
#define HTD_STATUS_FRAMING_SHIFT      17u
#define HTD_STATUS_FRAMING_MASK       0x00020000u
#define HTD_STATUS_K_SHIFT            18u
#define HTD_STATUS_K_MASK             0x7FFC0000u

#define HTD_CAUSE_LIMIT               0u
#define HTD_CAUSE_EARLY_STOP          1u
#define HTD_CAUSE_ABORT               2u

#endif /* HTD_REGS_H */
