#ifndef VX_TPC_REGS_H
#define VX_TPC_REGS_H

/* register offsets, in bytes from the APB base */
#define VX_TPC_ID                 0x000u
#define VX_TPC_CONFIG             0x004u
#define VX_TPC_DEC_DESC0          0x010u
#define VX_TPC_DEC_DESC1          0x014u
#define VX_TPC_DEC_DESC2          0x018u
#define VX_TPC_DEC_DESC3          0x01Cu
#define VX_TPC_DEC_DESC4          0x020u
#define VX_TPC_DEC_PUSH           0x024u
#define VX_TPC_ENC_DESC0          0x030u
#define VX_TPC_ENC_DESC1          0x034u
#define VX_TPC_ENC_PUSH           0x038u
#define VX_TPC_QUEUE_LEVEL        0x040u
#define VX_TPC_ERROR              0x044u
#define VX_TPC_ENC_FRAMING_TAG    0x048u
#define VX_TPC_IRQ_STATUS         0x050u
#define VX_TPC_IRQ_ENABLE         0x054u
#define VX_TPC_STAT_DEC_BLOCKS    0x060u
#define VX_TPC_STAT_DEC_FAILED    0x064u
#define VX_TPC_STAT_ENC_BLOCKS    0x068u
#define VX_TPC_STAT_HALF_ITERS    0x06Cu
#define VX_TPC_STAT_CORRECTED     0x070u
#define VX_TPC_STAT_DEC_FRAMING   0x074u
#define VX_TPC_STAT_ENABLE_LO     0x078u
#define VX_TPC_STAT_ENABLE_HI     0x07Cu
#define VX_TPC_STAT_RETURNED      0x080u
#define VX_TPC_STAT_HINTED        0x084u
#define VX_TPC_DEC_ROW_MAP0       0x0C0u
#define VX_TPC_DEC_ROW_MAP(w)     (VX_TPC_DEC_ROW_MAP0 + 4u * (unsigned)(w))
#define VX_TPC_DEC_ROW_MAP_WORDS  8u
#define VX_TPC_LAST_STATUS0       0x100u
#define VX_TPC_LAST_STATUS(w)     (VX_TPC_LAST_STATUS0 + 4u * (unsigned)(w))
#define VX_TPC_LAST_STATUS_WORDS  24u

#define VX_TPC_ID_VALUE           0x56580105u

/* ID */
#define VX_TPC_ID_CODE_SHIFT              16u
#define VX_TPC_ID_CODE_MASK               0xFFFF0000u
#define VX_TPC_ID_MAJOR_SHIFT             8u
#define VX_TPC_ID_MAJOR_MASK              0x0000FF00u
#define VX_TPC_ID_MINOR_SHIFT             0u
#define VX_TPC_ID_MINOR_MASK              0x000000FFu

/* CONFIG */
#define VX_TPC_CONFIG_ENGINES_SHIFT       0u
#define VX_TPC_CONFIG_ENGINES_MASK        0x000000FFu
#define VX_TPC_CONFIG_QUEUE_DEPTH_SHIFT   8u
#define VX_TPC_CONFIG_QUEUE_DEPTH_MASK    0x00000F00u

/* code field values */
#define VX_TPC_CODE_64_57         0u
#define VX_TPC_CODE_128_120       1u
#define VX_TPC_CODE_256_239       2u

/* depth code field values, the code field plus one, 0 for a 2D block */
#define VX_TPC_DEPTH_NONE         0u
#define VX_TPC_DEPTH_64_57        1u
#define VX_TPC_DEPTH_128_120      2u
#define VX_TPC_DEPTH_256_239      3u
#define VX_TPC_DEPTH_CODE(code)   ((unsigned)(code) + 1u)

/* shortening fields count units of eight positions, up to n/16 of the parent code */
#define VX_TPC_SHORT_UNIT         8u
#define VX_TPC_SHORT_MAX(code)    (4u << (unsigned)(code))

/* positions of a 3D block, n_r' n_c' n_d' */
#define VX_TPC_MAX_POSITIONS      65536u

/* DEC_DESC0 */
#define VX_TPC_DEC_DESC0_ROW_CODE_SHIFT        0u
#define VX_TPC_DEC_DESC0_ROW_CODE_MASK         0x00000003u
#define VX_TPC_DEC_DESC0_COL_CODE_SHIFT        2u
#define VX_TPC_DEC_DESC0_COL_CODE_MASK         0x0000000Cu
#define VX_TPC_DEC_DESC0_MAX_HALF_ITERS_SHIFT  4u
#define VX_TPC_DEC_DESC0_MAX_HALF_ITERS_MASK   0x000000F0u
#define VX_TPC_DEC_DESC0_P_SHIFT               8u
#define VX_TPC_DEC_DESC0_P_MASK                0x00000700u
#define VX_TPC_DEC_DESC0_REDUCED_P_SHIFT       12u
#define VX_TPC_DEC_DESC0_REDUCED_P_MASK        0x00007000u
#define VX_TPC_DEC_DESC0_EARLY_TERM_EN_SHIFT   16u
#define VX_TPC_DEC_DESC0_EARLY_TERM_EN_MASK    0x00010000u
#define VX_TPC_DEC_DESC0_SKIP_EN_SHIFT         17u
#define VX_TPC_DEC_DESC0_SKIP_EN_MASK          0x00020000u
#define VX_TPC_DEC_DESC0_REDUCE_EN_SHIFT       18u
#define VX_TPC_DEC_DESC0_REDUCE_EN_MASK        0x00040000u
#define VX_TPC_DEC_DESC0_RETURN_EN_SHIFT       19u
#define VX_TPC_DEC_DESC0_RETURN_EN_MASK        0x00080000u
#define VX_TPC_DEC_DESC0_ROW_SHORT_SHIFT       20u
#define VX_TPC_DEC_DESC0_ROW_SHORT_MASK        0x01F00000u
#define VX_TPC_DEC_DESC0_COL_SHORT_SHIFT       25u
#define VX_TPC_DEC_DESC0_COL_SHORT_MASK        0x3E000000u
#define VX_TPC_DEC_DESC0_HINT_EN_SHIFT         30u
#define VX_TPC_DEC_DESC0_HINT_EN_MASK          0x40000000u
#define VX_TPC_DEC_DESC0_ROW_ONLY_SHIFT        31u
#define VX_TPC_DEC_DESC0_ROW_ONLY_MASK         0x80000000u

/* DEC_DESC1 and ENC_DESC1 */
#define VX_TPC_DESC1_STRIDE_SHIFT              0u
#define VX_TPC_DESC1_STRIDE_MASK               0x000000FFu
#define VX_TPC_DESC1_OFFSET_SHIFT              8u
#define VX_TPC_DESC1_OFFSET_MASK               0x0000FF00u
#define VX_TPC_DESC1_TAG_SHIFT                 16u
#define VX_TPC_DESC1_TAG_MASK                  0xFFFF0000u

/* DEC_DESC2 */
#define VX_TPC_DEC_DESC2_REDUCE_THRESHOLD_SHIFT  0u
#define VX_TPC_DEC_DESC2_REDUCE_THRESHOLD_MASK   0x000003FFu
#define VX_TPC_DEC_DESC2_DEPTH_SHORT_SHIFT       10u
#define VX_TPC_DEC_DESC2_DEPTH_SHORT_MASK        0x00007C00u
#define VX_TPC_DEC_DESC2_SKIP_THRESHOLD_SHIFT    16u
#define VX_TPC_DEC_DESC2_SKIP_THRESHOLD_MASK     0x001F0000u
#define VX_TPC_DEC_DESC2_TRACKS_MINUS_ONE_SHIFT  24u
#define VX_TPC_DEC_DESC2_TRACKS_MINUS_ONE_MASK   0x1F000000u
#define VX_TPC_DEC_DESC2_DEPTH_CODE_SHIFT        30u
#define VX_TPC_DEC_DESC2_DEPTH_CODE_MASK         0xC0000000u

/* DEC_DESC3 (alpha) and DEC_DESC4 (beta), one 4-bit entry per half-iteration */
#define VX_TPC_SCALE_SHIFT(h)     (4u * (unsigned)(h))
#define VX_TPC_SCALE_MASK(h)      (0xFu << VX_TPC_SCALE_SHIFT(h))

/* DEC_ROW_MAP0..7: shortened row r is listed by bit r mod 32 of word r div 32 */
#define VX_TPC_DEC_ROW_MAP_WORD(r)             ((unsigned)(r) / 32u)
#define VX_TPC_DEC_ROW_MAP_BIT(r)              (1u << ((unsigned)(r) % 32u))

/* ENC_DESC0 */
#define VX_TPC_ENC_DESC0_ROW_CODE_SHIFT        0u
#define VX_TPC_ENC_DESC0_ROW_CODE_MASK         0x00000003u
#define VX_TPC_ENC_DESC0_COL_CODE_SHIFT        2u
#define VX_TPC_ENC_DESC0_COL_CODE_MASK         0x0000000Cu
#define VX_TPC_ENC_DESC0_DEPTH_SHORT_SHIFT     10u
#define VX_TPC_ENC_DESC0_DEPTH_SHORT_MASK      0x00007C00u
#define VX_TPC_ENC_DESC0_ROW_SHORT_SHIFT       20u
#define VX_TPC_ENC_DESC0_ROW_SHORT_MASK        0x01F00000u
#define VX_TPC_ENC_DESC0_COL_SHORT_SHIFT       25u
#define VX_TPC_ENC_DESC0_COL_SHORT_MASK        0x3E000000u
#define VX_TPC_ENC_DESC0_DEPTH_CODE_SHIFT      30u
#define VX_TPC_ENC_DESC0_DEPTH_CODE_MASK       0xC0000000u

/* QUEUE_LEVEL */
#define VX_TPC_QUEUE_LEVEL_DEC_SHIFT           0u
#define VX_TPC_QUEUE_LEVEL_DEC_MASK            0x00000007u
#define VX_TPC_QUEUE_LEVEL_ENC_SHIFT           8u
#define VX_TPC_QUEUE_LEVEL_ENC_MASK            0x00000700u

/* ERROR, write one to clear */
#define VX_TPC_ERROR_DEC_FULL                  0x00000001u
#define VX_TPC_ERROR_DEC_INVALID               0x00000002u
#define VX_TPC_ERROR_ENC_FULL                  0x00000004u
#define VX_TPC_ERROR_ENC_INVALID               0x00000008u
#define VX_TPC_ERROR_ENC_FRAMING               0x00000010u

/* ENC_FRAMING_TAG */
#define VX_TPC_ENC_FRAMING_TAG_SHIFT           0u
#define VX_TPC_ENC_FRAMING_TAG_MASK            0x0000FFFFu

/* IRQ_STATUS (write one to clear) and IRQ_ENABLE */
#define VX_TPC_IRQ_DEC_DONE                    0x00000001u
#define VX_TPC_IRQ_DEC_FAIL                    0x00000002u
#define VX_TPC_IRQ_ENC_DONE                    0x00000004u
#define VX_TPC_IRQ_ERROR                       0x00000008u

/* last status record: word 2w holds bits 31:0 of status beat w, word 2w+1 bits 63:32 */
#define VX_TPC_STATUS0_TAG_SHIFT               0u
#define VX_TPC_STATUS0_TAG_MASK                0x0000FFFFu
#define VX_TPC_STATUS0_HALF_ITERS_SHIFT        16u
#define VX_TPC_STATUS0_HALF_ITERS_MASK         0x000F0000u
#define VX_TPC_STATUS0_SUCCESS_SHIFT           20u
#define VX_TPC_STATUS0_SUCCESS_MASK            0x00100000u
#define VX_TPC_STATUS0_ERASURE_OVERLOAD_SHIFT  21u
#define VX_TPC_STATUS0_ERASURE_OVERLOAD_MASK   0x00200000u
#define VX_TPC_STATUS0_FRAMING_ERROR_SHIFT     22u
#define VX_TPC_STATUS0_FRAMING_ERROR_MASK      0x00400000u
#define VX_TPC_STATUS0_RETURN_FRAME_SHIFT      23u
#define VX_TPC_STATUS0_RETURN_FRAME_MASK       0x00800000u
#define VX_TPC_STATUS0_HINT_FRAMING_SHIFT      24u
#define VX_TPC_STATUS0_HINT_FRAMING_MASK       0x01000000u
#define VX_TPC_STATUS0_HINT_MISMATCH_SHIFT     25u
#define VX_TPC_STATUS0_HINT_MISMATCH_MASK      0x02000000u
#define VX_TPC_STATUS0_ROW_ONLY_SHIFT          26u
#define VX_TPC_STATUS0_ROW_ONLY_MASK           0x04000000u
#define VX_TPC_STATUS0_ROWS_VALID_SHIFT        27u
#define VX_TPC_STATUS0_ROWS_VALID_MASK         0x08000000u
#define VX_TPC_STATUS0_DEPTH_SHIFT             28u
#define VX_TPC_STATUS0_DEPTH_MASK              0x10000000u
#define VX_TPC_STATUS1_CORRECTED_SHIFT         0u
#define VX_TPC_STATUS1_CORRECTED_MASK          0x0001FFFFu
#define VX_TPC_STATUS2_ERASURE_COUNT_SHIFT     0u
#define VX_TPC_STATUS2_ERASURE_COUNT_MASK      0x0001FFFFu
#define VX_TPC_STATUS2_FAIL_DEPTH_SHIFT        20u
#define VX_TPC_STATUS2_FAIL_DEPTH_MASK         0xFFF00000u
#define VX_TPC_STATUS3_FAIL_ROWS_SHIFT         0u
#define VX_TPC_STATUS3_FAIL_ROWS_MASK          0x00000FFFu
#define VX_TPC_STATUS3_FAIL_COLS_SHIFT         16u
#define VX_TPC_STATUS3_FAIL_COLS_MASK          0x0FFF0000u
#define VX_TPC_STATUS4_ENABLE_COUNT_SHIFT      0u
#define VX_TPC_STATUS4_ENABLE_COUNT_MASK       0xFFFFFFFFu
#define VX_TPC_STATUS5_HINTED_SHIFT            0u
#define VX_TPC_STATUS5_HINTED_MASK             0x0001FFFFu
/* failing row r is bit r mod 32 of word 6 + r div 32, failing column c of word 14 + c div 32 */
#define VX_TPC_STATUS_ROW_MAP_WORD(r)          (6u + (unsigned)(r) / 32u)
#define VX_TPC_STATUS_COL_MAP_WORD(c)          (14u + (unsigned)(c) / 32u)
/* failing plane z of a 3D block is bit z mod 32 of word 22 + z div 32 */
#define VX_TPC_STATUS_PLANE_MAP_WORD(z)        (22u + (unsigned)(z) / 32u)
#define VX_TPC_STATUS_MAP_BIT(i)               (1u << ((unsigned)(i) % 32u))

#endif
