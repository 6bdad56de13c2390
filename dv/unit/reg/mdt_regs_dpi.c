/* ============================================================================
 * mdt_regs_dpi.c : register header values for the register testbench
 * ============================================================================
 */

#include <stdint.h>
#include "mdt_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Same order as hdr_expect in tb_reg.sv */
static const uint32_t header_values[] = {
    MDT_ID,                MDT_CMD,               MDT_STATUS,
    MDT_IRQ_STATUS,        MDT_IRQ_ENABLE,        MDT_CFG_LOCK,
    MDT_CFG_MODE,          MDT_CFG_BINS,          MDT_CFG_BINW,
    MDT_CFG_GATE,          MDT_CFG_SHOTS,         MDT_CFG_PERIOD,
    MDT_CFG_TDC_LAT,       MDT_CFG_CH_EN,         MDT_CFG_DITHER_SEED,
    MDT_CFG_SCALE_FWD,     MDT_CFG_SCALE_INV,     MDT_CFG_SCALE_XSP,
    MDT_CFG_FIR_SHIFT,     MDT_CFG_PK_K,          MDT_CFG_PK_SEP,
    MDT_CFG_PK_MIN,        MDT_FIR_COEF(0),       MDT_FIR_COEF(15),
    MDT_RING_BASE,         MDT_RING_SIZE,         MDT_RING_HEAD,
    MDT_RING_TAIL,         MDT_TPL_DATA,          MDT_TPL_INDEX,
    MDT_STAT_DROP,         MDT_STAT_STALL,        MDT_STAT_SAT,
    MDT_STAT_FRAMES,       MDT_STAT_REC_DROP,     MDT_STAT_AXI_ERR,
    MDT_STAT_SHOT_TMO,     MDT_SNAP_DROP,         MDT_SNAP_STALL,
    MDT_SNAP_SAT,          MDT_SNAP_FRAMES,       MDT_SNAP_REC_DROP,
    MDT_SNAP_AXI_ERR,      MDT_SNAP_SHOT_TMO,     MDT_CH_RATE(0),
    MDT_CH_RATE(15),       MDT_CH_OOG(0),         MDT_CH_OOG(15),
    MDT_ID_VALUE,
    MDT_CMD_RUN,           MDT_CMD_STOP,          MDT_CMD_LOAD_TPL,
    MDT_CMD_CLR_STAT,      MDT_STATUS_RUNNING,    MDT_STATUS_SWEEP,
    MDT_STATUS_TPL_VALID,  MDT_STATUS_TPL_JOB,    MDT_STATUS_BUSY,
    MDT_STATUS_BUF0_SHIFT, MDT_STATUS_BUF1_SHIFT, MDT_IRQ_FRAME_DONE,
    MDT_IRQ_TDC_DROP,      MDT_IRQ_SHOT_TMO,      MDT_IRQ_NO_TPL,
    MDT_IRQ_REC_DROP,      MDT_IRQ_AXI_ERR,       MDT_MODE_CODED,
    MDT_MODE_FIRST_PHOTON, MDT_MODE_DITHER,       MDT_RST_CFG_MODE,
    MDT_RST_CFG_BINS,      MDT_RST_CFG_BINW,      MDT_RST_CFG_GATE,
    MDT_RST_CFG_SHOTS,     MDT_RST_CFG_PERIOD,    MDT_RST_CFG_TDC_LAT,
    MDT_RST_CFG_CH_EN,     MDT_RST_CFG_SEED,      MDT_RST_CFG_SCALE_FWD,
    MDT_RST_CFG_SCALE_INV, MDT_RST_CFG_SCALE_XSP, MDT_RST_CFG_FIR_SHIFT,
    MDT_RST_CFG_PK_K,      MDT_RST_CFG_PK_SEP,    MDT_RST_CFG_PK_MIN,
    MDT_SCALE_FWD_AUTO,    MDT_SCALE_FWD_MASK,    MDT_PK_SEP_MAX,
    MDT_PK_MIN_MAX,        MDT_TDC_LAT_MAX,       MDT_RST_RING_SIZE,
    MDT_PERIOD_MIN,        MDT_REC_TYPE_ECHO,     MDT_REC_TYPE_NONE,
    MDT_REC_TYPE_FRAME,    MDT_RFLAG_EDGE,        MDT_RFLAG_HSAT,
    MDT_RFLAG_CLAMP,       MDT_RFLAG_ASAT,        MDT_RFLAG_NOTPL,
    MDT_RFLAG_NOBG,        MDT_FFLAG_CODED,       MDT_FFLAG_FIRST,
    MDT_FFLAG_NOTPL,       MDT_FFLAG_SHOT_TMO,    MDT_FFLAG_REC_DROP,
    MDT_FFLAG_BUF
};

int mdt_header_count(void) {
  return (int)(sizeof(header_values) / sizeof(header_values[0]));
}

uint32_t mdt_header_value(int idx) { return header_values[idx]; }

/* Field decode of one record through the header macros */
int32_t mdt_header_decode(uint64_t w0, uint64_t w1, int field) {
  switch (field) {
    case 0:  return (int32_t)MDT_REC_TYPE(w0);
    case 1:  return (int32_t)MDT_REC_CHAN(w0);
    case 2:  return (int32_t)MDT_REC_INDEX(w0);
    case 3:  return (int32_t)MDT_REC_FLAGS(w0);
    case 4:  return (int32_t)MDT_REC_FRAME(w0);
    case 5:  return (int32_t)MDT_REC_SNR(w0);
    case 6:  return (int32_t)MDT_REC_RANGE(w1);
    case 7:  return MDT_REC_AMP(w1);
    case 8:  return (int32_t)MDT_FREC_FLAGS(w0);
    case 9:  return (int32_t)MDT_FREC_COUNT(w0);
    case 10: return (int32_t)MDT_FREC_FRAME(w0);
    case 11: return (int32_t)MDT_FREC_DROPS(w1);
    case 12: return (int32_t)MDT_FREC_STALL(w1);
    case 13: return (int32_t)MDT_FREC_SAT(w1);
    case 14: return MDT_REC_GAIN(w0);
    default: return -1;
  }
}

#ifdef __cplusplus
}
#endif
