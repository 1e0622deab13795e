/* Register table for the pv_ctl testbench */
#include <stdio.h>
#include "pv_regs.h"

enum { RO = 0, RW = 1, W1C = 2, WO = 3 };

struct reg {
  unsigned offset;
  int access;
  unsigned reset;
  unsigned writable;
};

static const struct reg regs[] = {
  {PV_REG_ID, RO, PV_BLOCK_ID, 0},
  {PV_REG_CTRL, RW, 0, PV_CTRL_ENABLE_MASK},
  {PV_REG_STATUS, RO, 0, 0},
  {PV_REG_IRQ_STATUS, W1C, 0, PV_IRQ_ALL},
  {PV_REG_IRQ_ENABLE, RW, 0, PV_IRQ_ALL},
  {PV_REG_ROW_CREDIT, RW, 0, PV_ROW_CREDIT_MASK},
  {PV_REG_ERROR_INFO, RO, 0, 0},
  {PV_REG_FRAME_COUNT, RO, 0, 0},
  {PV_REG_PIC_SIZE, RW, PV_RESET_PIC_SIZE, PV_PIC_SIZE_MB_COLS_MASK | PV_PIC_SIZE_MB_ROWS_MASK},
  {PV_REG_CROP, RW, 0, PV_CROP_RIGHT_MASK | PV_CROP_BOTTOM_MASK},
  {PV_REG_CODING, RW, PV_RESET_CODING,
   PV_CODING_PROFILE_MASK | PV_CODING_LEVEL_IDC_MASK | PV_CODING_TRANSFORM_8X8_MASK |
       PV_CODING_CHROMA_QP_OFFSET_MASK},
  {PV_REG_SEARCH, RW, PV_RESET_SEARCH,
   PV_SEARCH_NUM_REFS_MINUS1_MASK | PV_SEARCH_X_MASK | PV_SEARCH_Y_MASK},
  {PV_REG_GOP, RW, PV_RESET_GOP,
   PV_GOP_IDR_PERIOD_MASK | PV_GOP_REFRESH_EN_MASK | PV_GOP_REFRESH_COLS_MASK},
  {PV_REG_SLICE, RW, 0, PV_SLICE_ROWS_MASK},
  {PV_REG_QP, RW, PV_RESET_QP, PV_QP_I_MASK | PV_QP_P_MASK | PV_QP_RC_CBR_MASK},
  {PV_REG_QP_LIMITS, RW, PV_RESET_QP_LIMITS, PV_QP_LIMITS_MIN_MASK | PV_QP_LIMITS_MAX_MASK},
  {PV_REG_RC_TARGET, RW, 0, 0xFFFFFFFFu},
  {PV_REG_RC_CPB, RW, 0, 0xFFFFFFFFu},
  {PV_REG_SLOT, RW, PV_RESET_SLOT, PV_SLOT_CYCLES_MASK},
  {PV_REG_ESCAPE, RW, PV_RESET_ESCAPE, PV_ESCAPE_WATERMARK_MASK},
  {PV_REG_DEBLOCK, RW, 0,
   PV_DEBLOCK_IDC_MASK | PV_DEBLOCK_ALPHA_OFFSET_DIV2_MASK | PV_DEBLOCK_BETA_OFFSET_DIV2_MASK},
  {PV_REG_DEADZONE, RW, PV_RESET_DEADZONE, PV_DEADZONE_INTRA_MASK | PV_DEADZONE_INTER_MASK},
  {PV_REG_SRC_STRIDE, RW, 0, PV_SRC_STRIDE_MASK},
  {PV_REG_REC_BASE0, RW, 0, 0xFFFFFFFFu},
  {PV_REG_REC_BASE1, RW, 0, 0xFFFFFFFFu},
  {PV_REG_REC_BASE2, RW, 0, 0xFFFFFFFFu},
  {PV_REG_RING_BASE, RW, 0, 0xFFFFFFFFu},
  {PV_REG_RING_SIZE, RW, 0, 0xFFFFFFFFu},
  {PV_REG_RING_RDPTR, RW, 0, 0xFFFFFFFFu},
  {PV_REG_RING_WRPTR, RO, 0, 0},
  {PV_REG_RING_NEAR_FULL, RW, 0, 0xFFFFFFFFu},
  {PV_REG_DESC_LUMA, RW, 0, 0xFFFFFFFFu},
  {PV_REG_DESC_CHROMA, RW, 0, 0xFFFFFFFFu},
  {PV_REG_DESC_PUSH, WO, 0, 0},
  {PV_REG_DESC_LEVEL, RO, 0, 0},
  {PV_REG_LAST_FRAME_BITS, RO, 0, 0},
  {PV_REG_ROW_DONE_COUNT, RO, 0, 0},
  {PV_REG_RC_INIT, RW, 0, 0xFFFFFFFFu},
  {PV_REG_RC_MB, RW, PV_RESET_RC_MB, PV_RC_MB_TARGET_MASK | PV_RC_MB_GAIN_SHIFT_MASK},
};

int main(int argc, char **argv) {
  FILE *out = fopen(argc > 1 ? argv[1] : "regs.txt", "w");
  if (!out) return 1;
  for (unsigned i = 0; i < sizeof regs / sizeof regs[0]; i++) {
    fprintf(out, "%03x %d %08x %08x\n", regs[i].offset, regs[i].access, regs[i].reset,
            regs[i].writable);
  }
  fclose(out);
  printf("regs_dump: %u registers written\n", (unsigned)(sizeof regs / sizeof regs[0]));
  return 0;
}
