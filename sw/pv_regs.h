/* Paisley-VENC register map */
#ifndef PV_REGS_H
#define PV_REGS_H

#define PV_BLOCK_ID 0x50564E43u

/* Register offsets */
#define PV_REG_ID              0x000u
#define PV_REG_CTRL            0x004u
#define PV_REG_STATUS          0x008u
#define PV_REG_IRQ_STATUS      0x00Cu
#define PV_REG_IRQ_ENABLE      0x010u
#define PV_REG_ROW_CREDIT      0x014u
#define PV_REG_ERROR_INFO      0x018u
#define PV_REG_FRAME_COUNT     0x01Cu
#define PV_REG_PIC_SIZE        0x020u
#define PV_REG_CROP            0x024u
#define PV_REG_CODING          0x028u
#define PV_REG_SEARCH          0x02Cu
#define PV_REG_GOP             0x030u
#define PV_REG_SLICE           0x034u
#define PV_REG_QP              0x038u
#define PV_REG_QP_LIMITS       0x03Cu
#define PV_REG_RC_TARGET       0x040u
#define PV_REG_RC_CPB          0x044u
#define PV_REG_SLOT            0x048u
#define PV_REG_ESCAPE          0x04Cu
#define PV_REG_DEBLOCK         0x050u
#define PV_REG_DEADZONE        0x054u
#define PV_REG_SRC_STRIDE      0x058u
#define PV_REG_REC_BASE0       0x060u
#define PV_REG_REC_BASE1       0x064u
#define PV_REG_REC_BASE2       0x068u
#define PV_REG_RING_BASE       0x070u
#define PV_REG_RING_SIZE       0x074u
#define PV_REG_RING_RDPTR      0x078u
#define PV_REG_RING_WRPTR      0x07Cu
#define PV_REG_RING_NEAR_FULL  0x080u
#define PV_REG_DESC_MAP        0x08Cu
#define PV_REG_DESC_LUMA       0x090u
#define PV_REG_DESC_CHROMA     0x094u
#define PV_REG_DESC_PUSH       0x098u
#define PV_REG_DESC_LEVEL      0x09Cu
#define PV_REG_LAST_FRAME_BITS 0x0A0u
#define PV_REG_ROW_DONE_COUNT  0x0A4u
#define PV_REG_RC_INIT         0x0A8u
#define PV_REG_RC_MB           0x0ACu

/* Reset values */
#define PV_RESET_PIC_SIZE      0x0009000Bu
#define PV_RESET_CODING        0x00002800u
#define PV_RESET_SEARCH        0x002D5D00u
#define PV_RESET_GOP           0x0000001Eu
#define PV_RESET_QP            0x00001C1Cu
#define PV_RESET_QP_LIMITS     0x00003300u
#define PV_RESET_SLOT          0x00000320u
#define PV_RESET_ESCAPE        0x00001518u
#define PV_RESET_DEADZONE      0x00AB0155u
#define PV_RESET_RC_MB         0x0C000000u

/* CTRL */
#define PV_CTRL_ENABLE_SHIFT 0
#define PV_CTRL_ENABLE_MASK  0x00000001u

/* STATUS */
#define PV_STATUS_BUSY_SHIFT       0
#define PV_STATUS_BUSY_MASK        0x00000001u
#define PV_STATUS_DESC_LEVEL_SHIFT 4
#define PV_STATUS_DESC_LEVEL_MASK  0x00000070u

/* IRQ_STATUS and IRQ_ENABLE */
#define PV_IRQ_ROW_DONE        (1u << 0)
#define PV_IRQ_FRAME_DONE      (1u << 1)
#define PV_IRQ_RING_NEAR_FULL  (1u << 2)
#define PV_IRQ_BUS_ERROR       (1u << 3)
#define PV_IRQ_DEADLINE_MISS   (1u << 4)
#define PV_IRQ_CONFIG_ERROR    (1u << 5)
#define PV_IRQ_FRAME_ABANDONED (1u << 6)
#define PV_IRQ_SLOT_OVERRUN    (1u << 7)
#define PV_IRQ_ALL             0x000000FFu

/* ROW_CREDIT */
#define PV_ROW_CREDIT_SHIFT 0
#define PV_ROW_CREDIT_MASK  0x000000FFu

/* ERROR_INFO */
#define PV_ERROR_INFO_MB_IDX_SHIFT 0
#define PV_ERROR_INFO_MB_IDX_MASK  0x00001FFFu
#define PV_ERROR_INFO_CLIENT_SHIFT 13
#define PV_ERROR_INFO_CLIENT_MASK  0x00006000u
#define PV_ERROR_INFO_KIND_SHIFT   16
#define PV_ERROR_INFO_KIND_MASK    0x00030000u
#define PV_ERROR_KIND_SLVERR       1u
#define PV_ERROR_KIND_DECERR       2u
#define PV_ERROR_KIND_LATE         3u
#define PV_ERROR_CLIENT_LUMA       0u
#define PV_ERROR_CLIENT_CHROMA     1u
#define PV_ERROR_CLIENT_SRC        2u
#define PV_ERROR_CLIENT_MAP        3u

/* PIC_SIZE */
#define PV_PIC_SIZE_MB_COLS_SHIFT 0
#define PV_PIC_SIZE_MB_COLS_MASK  0x0000007Fu
#define PV_PIC_SIZE_MB_ROWS_SHIFT 16
#define PV_PIC_SIZE_MB_ROWS_MASK  0x007F0000u

/* CROP, in units of two luma samples */
#define PV_CROP_RIGHT_SHIFT  0
#define PV_CROP_RIGHT_MASK   0x00000007u
#define PV_CROP_BOTTOM_SHIFT 8
#define PV_CROP_BOTTOM_MASK  0x00000700u

/* CODING */
#define PV_CODING_PROFILE_SHIFT          0
#define PV_CODING_PROFILE_MASK           0x00000003u
#define PV_CODING_LEVEL_IDC_SHIFT        8
#define PV_CODING_LEVEL_IDC_MASK         0x0000FF00u
#define PV_CODING_TRANSFORM_8X8_SHIFT    16
#define PV_CODING_TRANSFORM_8X8_MASK     0x00010000u
#define PV_CODING_CHROMA_QP_OFFSET_SHIFT 24
#define PV_CODING_CHROMA_QP_OFFSET_MASK  0x1F000000u
#define PV_PROFILE_BASELINE              0u
#define PV_PROFILE_MAIN                  1u
#define PV_PROFILE_HIGH                  2u

/* SEARCH */
#define PV_SEARCH_NUM_REFS_MINUS1_SHIFT 0
#define PV_SEARCH_NUM_REFS_MINUS1_MASK  0x00000001u
#define PV_SEARCH_X_SHIFT               8
#define PV_SEARCH_X_MASK                0x00007F00u
#define PV_SEARCH_Y_SHIFT               16
#define PV_SEARCH_Y_MASK                0x003F0000u

/* GOP */
#define PV_GOP_IDR_PERIOD_SHIFT   0
#define PV_GOP_IDR_PERIOD_MASK    0x0000FFFFu
#define PV_GOP_REFRESH_EN_SHIFT   16
#define PV_GOP_REFRESH_EN_MASK    0x00010000u
#define PV_GOP_REFRESH_COLS_SHIFT 20
#define PV_GOP_REFRESH_COLS_MASK  0x00F00000u

/* SLICE */
#define PV_SLICE_ROWS_SHIFT 0
#define PV_SLICE_ROWS_MASK  0x0000007Fu

/* QP */
#define PV_QP_I_SHIFT      0
#define PV_QP_I_MASK       0x0000003Fu
#define PV_QP_P_SHIFT      8
#define PV_QP_P_MASK       0x00003F00u
#define PV_QP_RC_CBR_SHIFT 16
#define PV_QP_RC_CBR_MASK  0x00010000u

/* QP_LIMITS */
#define PV_QP_LIMITS_MIN_SHIFT 0
#define PV_QP_LIMITS_MIN_MASK  0x0000003Fu
#define PV_QP_LIMITS_MAX_SHIFT 8
#define PV_QP_LIMITS_MAX_MASK  0x00003F00u

/* SLOT */
#define PV_SLOT_CYCLES_SHIFT 0
#define PV_SLOT_CYCLES_MASK  0x0000FFFFu

/* ESCAPE */
#define PV_ESCAPE_WATERMARK_SHIFT 0
#define PV_ESCAPE_WATERMARK_MASK  0x0000FFFFu
#define PV_ESCAPE_WATERMARK_MAX   5400u

/* DEBLOCK, offsets are signed */
#define PV_DEBLOCK_IDC_SHIFT               0
#define PV_DEBLOCK_IDC_MASK                0x00000003u
#define PV_DEBLOCK_ALPHA_OFFSET_DIV2_SHIFT 8
#define PV_DEBLOCK_ALPHA_OFFSET_DIV2_MASK  0x00000F00u
#define PV_DEBLOCK_BETA_OFFSET_DIV2_SHIFT  16
#define PV_DEBLOCK_BETA_OFFSET_DIV2_MASK   0x000F0000u

/* DEADZONE */
#define PV_DEADZONE_INTRA_SHIFT 0
#define PV_DEADZONE_INTRA_MASK  0x000003FFu
#define PV_DEADZONE_INTER_SHIFT 16
#define PV_DEADZONE_INTER_MASK  0x03FF0000u

/* RC_MB */
#define PV_RC_MB_TARGET_SHIFT     0
#define PV_RC_MB_TARGET_MASK      0x000FFFFFu
#define PV_RC_MB_GAIN_SHIFT_SHIFT 24
#define PV_RC_MB_GAIN_SHIFT_MASK  0x1F000000u

/* SRC_STRIDE */
#define PV_SRC_STRIDE_SHIFT 0
#define PV_SRC_STRIDE_MASK  0x0000FFFFu

/* DESC_PUSH */
#define PV_DESC_PUSH_FORCE_IDR_SHIFT 0
#define PV_DESC_PUSH_FORCE_IDR_MASK  0x00000001u
#define PV_DESC_PUSH_MAP_EN_SHIFT    1
#define PV_DESC_PUSH_MAP_EN_MASK     0x00000002u

/* DESC_LEVEL */
#define PV_DESC_LEVEL_SHIFT 0
#define PV_DESC_LEVEL_MASK  0x00000007u
#define PV_DESC_DEPTH       4u

/* Alignment rules checked at frame start */
#define PV_SRC_ALIGN  128u
#define PV_MAP_ALIGN  128u
#define PV_REC_ALIGN  4096u
#define PV_RING_ALIGN 4096u

/* QP map, one row per macroblock row, one signed byte per macroblock */
#define PV_MAP_ROW_BYTES  128u
#define PV_MAP_OFFSET_MAX 51

/* Field access */
#define PV_FIELD_GET(value, name) (((value) & name##_MASK) >> name##_SHIFT)
#define PV_FIELD_SET(name, field) (((unsigned)(field) << name##_SHIFT) & name##_MASK)

#endif
