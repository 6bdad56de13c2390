/* ============================================================================
 * mdt_regs.h : Meerschaum-DTOF registers, fields and record layout
 * ============================================================================
 */

#ifndef MDT_REGS_H
#define MDT_REGS_H

#include <stdint.h>

/* ----------------------------------------------------------------------------
 * Register offsets (bytes from the APB base)
 * ------------------------------------------------------------------------- */
#define MDT_ID                0x000u
#define MDT_CMD               0x004u
#define MDT_STATUS            0x008u
#define MDT_IRQ_STATUS        0x00Cu
#define MDT_IRQ_ENABLE        0x010u
#define MDT_CFG_LOCK          0x014u
#define MDT_CFG_MODE          0x020u
#define MDT_CFG_BINS          0x024u
#define MDT_CFG_BINW          0x028u
#define MDT_CFG_GATE          0x02Cu
#define MDT_CFG_SHOTS         0x030u
#define MDT_CFG_PERIOD        0x034u
#define MDT_CFG_TDC_LAT       0x038u
#define MDT_CFG_CH_EN         0x03Cu
#define MDT_CFG_DITHER_SEED   0x040u
#define MDT_CFG_SCALE_FWD     0x044u
#define MDT_CFG_SCALE_INV     0x048u
#define MDT_CFG_SCALE_XSP     0x04Cu
#define MDT_CFG_FIR_SHIFT     0x050u
#define MDT_CFG_PK_K          0x054u
#define MDT_CFG_PK_SEP        0x058u
#define MDT_CFG_PK_MIN        0x05Cu
#define MDT_FIR_COEF(j)       (0x080u + 4u * (uint32_t)(j))
#define MDT_RING_BASE         0x100u
#define MDT_RING_SIZE         0x104u
#define MDT_RING_HEAD         0x108u
#define MDT_RING_TAIL         0x10Cu
#define MDT_TPL_DATA          0x110u
#define MDT_TPL_INDEX         0x114u
#define MDT_STAT_DROP         0x180u
#define MDT_STAT_STALL        0x184u
#define MDT_STAT_SAT          0x188u
#define MDT_STAT_FRAMES       0x18Cu
#define MDT_STAT_REC_DROP     0x190u
#define MDT_STAT_AXI_ERR      0x194u
#define MDT_STAT_SHOT_TMO     0x198u
#define MDT_SNAP_DROP         0x1A0u
#define MDT_SNAP_STALL        0x1A4u
#define MDT_SNAP_SAT          0x1A8u
#define MDT_SNAP_FRAMES       0x1ACu
#define MDT_SNAP_REC_DROP     0x1B0u
#define MDT_SNAP_AXI_ERR      0x1B4u
#define MDT_SNAP_SHOT_TMO     0x1B8u
#define MDT_CH_RATE(c)        (0x200u + 4u * (uint32_t)(c))
#define MDT_CH_OOG(c)         (0x240u + 4u * (uint32_t)(c))

#define MDT_ID_VALUE          0x4D445401u
#define MDT_NUM_CHANNELS      16u
#define MDT_NUM_TAPS          16u
#define MDT_TPL_LEN           256u

/* ----------------------------------------------------------------------------
 * CMD bits
 * ------------------------------------------------------------------------- */
#define MDT_CMD_RUN           (1u << 0)
#define MDT_CMD_STOP          (1u << 1)
#define MDT_CMD_LOAD_TPL      (1u << 2)
#define MDT_CMD_CLR_STAT      (1u << 3)

/* ----------------------------------------------------------------------------
 * STATUS fields
 * ------------------------------------------------------------------------- */
#define MDT_STATUS_RUNNING    (1u << 0)
#define MDT_STATUS_SWEEP      (1u << 1)
#define MDT_STATUS_TPL_VALID  (1u << 2)
#define MDT_STATUS_TPL_JOB    (1u << 3)
#define MDT_STATUS_BUSY       (1u << 4)
#define MDT_STATUS_BUF0_SHIFT 8u
#define MDT_STATUS_BUF1_SHIFT 12u
#define MDT_STATUS_BUF_MASK   0x7u
#define MDT_STATUS_BUF(s, b)  (((s) >> ((b) ? MDT_STATUS_BUF1_SHIFT : MDT_STATUS_BUF0_SHIFT)) \
                               & MDT_STATUS_BUF_MASK)

#define MDT_BUF_FREE          0u
#define MDT_BUF_ACQ           1u
#define MDT_BUF_DRAIN         2u
#define MDT_BUF_READY         3u
#define MDT_BUF_PROC          4u

/* ----------------------------------------------------------------------------
 * IRQ_STATUS and IRQ_ENABLE bits
 * ------------------------------------------------------------------------- */
#define MDT_IRQ_FRAME_DONE    (1u << 0)
#define MDT_IRQ_TDC_DROP      (1u << 1)
#define MDT_IRQ_SHOT_TMO      (1u << 2)
#define MDT_IRQ_NO_TPL        (1u << 3)
#define MDT_IRQ_REC_DROP      (1u << 4)
#define MDT_IRQ_AXI_ERR       (1u << 5)
#define MDT_IRQ_ALL           0x3Fu

/* ----------------------------------------------------------------------------
 * CFG_MODE bits
 * ------------------------------------------------------------------------- */
#define MDT_MODE_CODED        (1u << 0)
#define MDT_MODE_FIRST_PHOTON (1u << 1)
#define MDT_MODE_DITHER       (1u << 2)

/* ----------------------------------------------------------------------------
 * CFG_SCALE_FWD fields
 * ------------------------------------------------------------------------- */
#define MDT_SCALE_FWD_MASK    0x7FFu
#define MDT_SCALE_FWD_AUTO    (1u << 11)

/* ----------------------------------------------------------------------------
 * Reset values and limits
 * ------------------------------------------------------------------------- */
#define MDT_RST_CFG_MODE      0u
#define MDT_RST_CFG_BINS      2048u
#define MDT_RST_CFG_BINW      1u
#define MDT_RST_CFG_GATE      0u
#define MDT_RST_CFG_SHOTS     400u
#define MDT_RST_CFG_PERIOD    1000u
#define MDT_RST_CFG_TDC_LAT   16u
#define MDT_RST_CFG_CH_EN     0xFFFFu
#define MDT_RST_CFG_SEED      0xACE1u
#define MDT_RST_CFG_SCALE_FWD 0xDFFu
#define MDT_RST_CFG_SCALE_INV 0x180u
#define MDT_RST_CFG_SCALE_XSP 11u
#define MDT_RST_CFG_FIR_SHIFT 8u
#define MDT_RST_CFG_PK_K      0x50u
#define MDT_RST_CFG_PK_SEP    4u
#define MDT_RST_CFG_PK_MIN    3u
#define MDT_RST_FIR_COEF      0u
#define MDT_RST_RING_SIZE     4096u

#define MDT_SHOTS_MAX         4095u
#define MDT_TDC_LAT_MAX       184u
#define MDT_PK_SEP_MIN        1u
#define MDT_PK_SEP_MAX        63u
#define MDT_PK_MIN_MAX        255u
#define MDT_PERIOD_MIN        32u
#define MDT_RING_SIZE_MIN     2u
#define MDT_RING_SIZE_MAX     65535u

/* ----------------------------------------------------------------------------
 * Records: 16 bytes, read as two little-endian 64-bit words
 * ------------------------------------------------------------------------- */
#define MDT_REC_BYTES         16u

#define MDT_REC_TYPE_ECHO     0x1u
#define MDT_REC_TYPE_NONE     0x2u
#define MDT_REC_TYPE_FRAME    0xFu

#define MDT_FIELD(w, lsb, n)  ((uint32_t)(((w) >> (lsb)) & ((1ull << (n)) - 1u)))

/* Echo and no-echo records, w0 = bits 63:0, w1 = bits 127:64 */
#define MDT_REC_TYPE(w0)      MDT_FIELD(w0, 0, 4)
#define MDT_REC_CHAN(w0)      MDT_FIELD(w0, 4, 4)
#define MDT_REC_INDEX(w0)     MDT_FIELD(w0, 8, 2)
#define MDT_REC_FLAGS(w0)     MDT_FIELD(w0, 12, 8)
#define MDT_REC_GAIN(w0)      ((int32_t)(MDT_FIELD(w0, 20, 8) << 24) >> 24)
#define MDT_REC_FRAME(w0)     MDT_FIELD(w0, 32, 16)
#define MDT_REC_SNR(w0)       MDT_FIELD(w0, 48, 16)
#define MDT_REC_RANGE(w1)     MDT_FIELD(w1, 0, 19)
#define MDT_REC_AMP(w1)       ((int32_t)(MDT_FIELD(w1, 32, 18) << 14) >> 14)

#define MDT_RFLAG_EDGE        (1u << 0)
#define MDT_RFLAG_HSAT        (1u << 1)
#define MDT_RFLAG_CLAMP       (1u << 2)
#define MDT_RFLAG_ASAT        (1u << 3)
#define MDT_RFLAG_NOTPL       (1u << 4)
#define MDT_RFLAG_NOBG        (1u << 5)

/* Frame record */
#define MDT_FREC_FLAGS(w0)    MDT_FIELD(w0, 8, 8)
#define MDT_FREC_COUNT(w0)    MDT_FIELD(w0, 16, 7)
#define MDT_FREC_FRAME(w0)    MDT_FIELD(w0, 32, 16)
#define MDT_FREC_DROPS(w1)    MDT_FIELD(w1, 0, 16)
#define MDT_FREC_STALL(w1)    MDT_FIELD(w1, 16, 16)
#define MDT_FREC_SAT(w1)      MDT_FIELD(w1, 32, 16)

#define MDT_FFLAG_CODED       (1u << 0)
#define MDT_FFLAG_FIRST       (1u << 1)
#define MDT_FFLAG_NOTPL       (1u << 2)
#define MDT_FFLAG_SHOT_TMO    (1u << 3)
#define MDT_FFLAG_REC_DROP    (1u << 4)
#define MDT_FFLAG_BUF         (1u << 5)

#endif /* MDT_REGS_H */
