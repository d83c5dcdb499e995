#ifndef ATD_REGS_H
#define ATD_REGS_H

#include <stdint.h>

/* register offsets in bytes */
#define ATD_ID_OFFSET            0x000u
#define ATD_CONFIG_OFFSET        0x004u
#define ATD_STATUS_OFFSET        0x008u
#define ATD_IRQ_STATUS_OFFSET    0x00Cu
#define ATD_IRQ_ENABLE_OFFSET    0x010u
#define ATD_ABORT_OFFSET         0x014u
#define ATD_STRAY_COUNT_OFFSET   0x018u
#define ATD_TAG_RELEASE_OFFSET   0x01Cu
#define ATD_DESC0_OFFSET         0x020u
#define ATD_DESC1_OFFSET         0x024u
#define ATD_DESC2_OFFSET         0x028u
#define ATD_DESC3_OFFSET         0x02Cu
#define ATD_DESC4_OFFSET         0x030u
#define ATD_DESC5_OFFSET         0x034u
#define ATD_PUSH_OFFSET          0x040u
#define ATD_CPL0_OFFSET          0x050u
#define ATD_CPL1_OFFSET          0x054u
#define ATD_CPL_POP_OFFSET       0x058u
#define ATD_TBL_OPEN_OFFSET      0x060u
#define ATD_TBL_DATA_OFFSET      0x064u
#define ATD_TBL_STATUS_OFFSET    0x068u
#define ATD_TBL_LEN0_OFFSET      0x06Cu
#define ATD_TBL_LEN1_OFFSET      0x070u
#define ATD_VERSION_OFFSET       0x074u

#define ATD_DESC_WORDS           6u
#define ATD_TAG_RELEASE_TAG_MASK 0xFFu
#define ATD_ABORT_TAG_MASK       0xFFu

/* identifier */
#define ATD_ID_VALUE             0x41544443u

/* VERSION */
#define ATD_VERSION_VALUE               0x00010000u
#define ATD_VERSION_MINOR_SHIFT         0u
#define ATD_VERSION_MINOR_MASK          0xFFFFu
#define ATD_VERSION_MAJOR_SHIFT         16u
#define ATD_VERSION_MAJOR_MASK          0xFFFFu

/* CONFIG */
#define ATD_CONFIG_ENGINES_SHIFT        0u
#define ATD_CONFIG_ENGINES_MASK         0xFu
#define ATD_CONFIG_WINDOW_LEN_SHIFT     4u
#define ATD_CONFIG_WINDOW_LEN_MASK      0x7Fu
#define ATD_CONFIG_LLR_WIDTH_SHIFT      11u
#define ATD_CONFIG_LLR_WIDTH_MASK       0xFu
#define ATD_CONFIG_LOG2_MAX_LEN_SHIFT   15u
#define ATD_CONFIG_LOG2_MAX_LEN_MASK    0x1Fu

/* STATUS */
#define ATD_STATUS_QUEUED_SHIFT         0u
#define ATD_STATUS_QUEUED_MASK          0x1Fu
#define ATD_STATUS_CPL_COUNT_SHIFT      5u
#define ATD_STATUS_CPL_COUNT_MASK       0x1Fu
#define ATD_STATUS_UNFINISHED_SHIFT     10u
#define ATD_STATUS_UNFINISHED_MASK      0x1u

/* IRQ_STATUS and IRQ_ENABLE bits */
#define ATD_IRQ_CPL                     (1u << 0)
#define ATD_IRQ_STRAY                   (1u << 1)
#define ATD_IRQ_TBL_DONE                (1u << 2)
#define ATD_IRQ_ALL                     0x7u

/* DESC0 */
#define ATD_DESC0_BLOCK_LEN_SHIFT       0u
#define ATD_DESC0_BLOCK_LEN_MASK        0x7FFFu
#define ATD_DESC0_TERMINATED_SHIFT      15u
#define ATD_DESC0_TERMINATED_MASK       0x1u
#define ATD_DESC0_G0_SHIFT              16u
#define ATD_DESC0_G0_MASK               0x1Fu
#define ATD_DESC0_G1_SHIFT              21u
#define ATD_DESC0_G1_MASK               0x1Fu
#define ATD_DESC0_TABLE_SEL_SHIFT       26u
#define ATD_DESC0_TABLE_SEL_MASK        0x1u
#define ATD_DESC0_ITER_CAP_SHIFT        27u
#define ATD_DESC0_ITER_CAP_MASK         0xFu
#define ATD_DESC0_ALGORITHM_SHIFT       31u
#define ATD_DESC0_ALGORITHM_MASK        0x1u

/* DESC1 */
#define ATD_DESC1_EXT_SCALE_SHIFT       0u
#define ATD_DESC1_EXT_SCALE_MASK        0x1Fu
#define ATD_DESC1_RESCALE_SHIFT         5u
#define ATD_DESC1_RESCALE_MASK          0x7u
#define ATD_DESC1_SOFT_EN_SHIFT         8u
#define ATD_DESC1_SOFT_EN_MASK          0x1u
#define ATD_DESC1_STAB_EN_SHIFT         9u
#define ATD_DESC1_STAB_EN_MASK          0x1u
#define ATD_DESC1_CRC_EN_SHIFT          10u
#define ATD_DESC1_CRC_EN_MASK           0x1u
#define ATD_DESC1_CRC_DEGREE_SHIFT      11u
#define ATD_DESC1_CRC_DEGREE_MASK       0x3Fu
#define ATD_DESC1_PUNCT_PERIOD_M1_SHIFT 17u
#define ATD_DESC1_PUNCT_PERIOD_M1_MASK  0xFu
#define ATD_DESC1_TAG_SHIFT             24u
#define ATD_DESC1_TAG_MASK              0xFFu

/* DESC3 holds keep mask bits 47:32 */
#define ATD_DESC3_PUNCT_MASK_HI_SHIFT   0u
#define ATD_DESC3_PUNCT_MASK_HI_MASK    0xFFFFu

/* CPL0 */
#define ATD_CPL0_TAG_SHIFT              0u
#define ATD_CPL0_TAG_MASK               0xFFu
#define ATD_CPL0_RESULT_SHIFT           8u
#define ATD_CPL0_RESULT_MASK            0x7u
#define ATD_CPL0_LENGTH_ERROR_SHIFT     11u
#define ATD_CPL0_LENGTH_ERROR_MASK      0x1u
#define ATD_CPL0_HALVES_SHIFT           12u
#define ATD_CPL0_HALVES_MASK            0x1Fu
#define ATD_CPL0_CONVERGED_SHIFT        17u
#define ATD_CPL0_CONVERGED_MASK         0x1u
#define ATD_CPL0_CRC_PASS_SHIFT         18u
#define ATD_CPL0_CRC_PASS_MASK          0x1u

/* CPL1 */
#define ATD_CPL1_SATURATED_SHIFT        0u
#define ATD_CPL1_SATURATED_MASK         0xFFFFu
#define ATD_CPL1_ERASED_SHIFT           16u
#define ATD_CPL1_ERASED_MASK            0xFFFFu

/* result codes */
#define ATD_RESULT_CONVERGED            0u
#define ATD_RESULT_CAP_REACHED          1u
#define ATD_RESULT_ABORTED              2u
#define ATD_RESULT_CONFIG_ERROR         3u
#define ATD_RESULT_TABLE_ERROR          4u

/* TBL_OPEN */
#define ATD_TBL_OPEN_TABLE_SHIFT        0u
#define ATD_TBL_OPEN_TABLE_MASK         0x1u
#define ATD_TBL_OPEN_LENGTH_SHIFT       16u
#define ATD_TBL_OPEN_LENGTH_MASK        0x7FFFu

/* TBL_DATA carries entries 2i and 2i+1 */
#define ATD_TBL_DATA_EVEN_SHIFT         0u
#define ATD_TBL_DATA_EVEN_MASK          0xFFFFu
#define ATD_TBL_DATA_ODD_SHIFT          16u
#define ATD_TBL_DATA_ODD_MASK           0xFFFFu

/* TBL_STATUS, one bit per table in each field */
#define ATD_TBL_STATUS_VALID_SHIFT      0u
#define ATD_TBL_STATUS_LOADING_SHIFT    2u
#define ATD_TBL_STATUS_LOCKED_SHIFT     4u
#define ATD_TBL_STATUS_ERROR_SHIFT      6u
#define ATD_TBL_STATUS_FIELD_MASK       0x3u

/* TBL_LEN0 and TBL_LEN1 */
#define ATD_TBL_LEN_MASK                0x7FFFu

/* limits */
#define ATD_MIN_BLOCK_LEN               40u
#define ATD_DESC_QUEUE_DEPTH            16u
#define ATD_CPL_QUEUE_DEPTH             16u
#define ATD_EXT_SCALE_ONE               16u

/* field helpers */
#define ATD_FIELD_GET(value, name) (((value) >> name##_SHIFT) & name##_MASK)
#define ATD_FIELD_PREP(value, name) (((uint32_t)(value) & name##_MASK) << name##_SHIFT)

#endif
