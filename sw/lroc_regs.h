/* =============================================================================
 * lroc_regs.h : Leominster-ROC register map for control software
 * ============================================================================= */
#ifndef LROC_REGS_H
#define LROC_REGS_H

/* ---- Configuration registers (triplicated) ------------------------------ */
#define LROC_REG_ID             0x00u
#define LROC_REG_LATENCY        0x01u
#define LROC_REG_WINDOW         0x02u
#define LROC_REG_MODE           0x03u
#define LROC_REG_TIMEOUT        0x04u
#define LROC_REG_HIT_CAP        0x05u
#define LROC_REG_PACK_HOLD      0x06u
#define LROC_REG_LANES          0x07u
#define LROC_REG_COLMASK_LO     0x08u
#define LROC_REG_COLMASK_HI     0x09u
#define LROC_REG_ORBIT          0x0Au
#define LROC_REG_INJ_CTRL       0x0Bu
#define LROC_REG_INJ_DELAY      0x0Cu
#define LROC_REG_INJ_WIDTH      0x0Du
#define LROC_REG_MON_INTERVAL   0x0Eu
#define LROC_REG_DSY_INTERVAL   0x0Fu
#define LROC_REG_PIX_ADDR       0x10u
#define LROC_REG_PIX_DATA       0x11u
#define LROC_REG_PIX_CMD        0x12u
#define LROC_REG_PIX_RDATA      0x13u
#define LROC_REG_LUMI_CTRL      0x14u
#define LROC_REG_MERGE          0x15u

/* ---- Counters and status ------------------------------------------------ */
#define LROC_REG_CNT_FRAMES     0x20u
#define LROC_REG_CNT_LOST       0x21u
#define LROC_REG_CNT_TAGERR     0x22u
#define LROC_REG_CNT_BCERR      0x23u
#define LROC_REG_CNT_DESYNC     0x24u
#define LROC_REG_CNT_BUSY       0x25u
#define LROC_REG_CNT_CORRECT    0x26u
#define LROC_REG_CNT_REQERR     0x27u
#define LROC_REG_CNT_TIMEOUT    0x28u
#define LROC_REG_CNT_STALL      0x29u
#define LROC_REG_CNT_MARKERR    0x2Au
#define LROC_REG_CNT_TRUNC      0x2Bu
#define LROC_REG_CNT_LUMI_EXT   0x2Cu
#define LROC_REG_STATUS         0x30u
#define LROC_REG_EVCNT_LO       0x31u
#define LROC_REG_EVCNT_HI       0x32u
#define LROC_REG_BCNT           0x33u
#define LROC_REG_NEXT_TAG       0x34u
#define LROC_REG_LUMI_STATUS    0x35u
#define LROC_REG_LUMI_NIBBLE    0x36u
#define LROC_REG_CHIP_ID        0x37u
#define LROC_REG_CNT_MRG_HDR    0x38u
#define LROC_REG_CNT_MRG_TYPE   0x39u
#define LROC_REG_CNT_MRG_OWN    0x3Au
#define LROC_REG_CNT_MRG_LOCK   0x3Bu
#define LROC_REG_CNT_MRG_FULL   0x3Cu
#define LROC_REG_CNT_CLEAR      0x3Fu
#define LROC_REG_CNT_LOSS(col)  (0x40u + (unsigned)(col))

/* ---- Field values ------------------------------------------------------- */
#define LROC_CHIP_ID            0x1E01u
#define LROC_LATENCY_MAX        500u
#define LROC_MODE_REQUEST       0x0001u
#define LROC_MODE_TREE          0x0002u
#define LROC_INJ_CTRL_AUTO      0x0001u
#define LROC_INJ_DELAY(coarse, fine) \
  ((((unsigned)(fine) & 0xFu) << 12) | ((unsigned)(coarse) & 0x1FFu))

#define LROC_PIX_ADDR(ccol, rrow, rcol, pix) \
  ((((unsigned)(ccol) & 0x1Fu) << 11) | (((unsigned)(rrow) & 0x7Fu) << 4) | \
   (((unsigned)(rcol) & 0x3u) << 2) | ((unsigned)(pix) & 0x3u))
#define LROC_PIX_DATA(trim, inj, mask) \
  ((((unsigned)(trim) & 0x1Fu) << 2) | (((unsigned)(inj) & 1u) << 1) | ((unsigned)(mask) & 1u))

#define LROC_PIX_CMD_WR_PIXEL   1u
#define LROC_PIX_CMD_WR_CCOL    2u
#define LROC_PIX_CMD_WR_MATRIX  3u
#define LROC_PIX_CMD_RD_PIXEL   4u
#define LROC_PIX_CMD_RD_STAMP   5u

#define LROC_STATUS_LOCKED      0x0001u
#define LROC_STATUS_BUSY        0x0002u
#define LROC_STATUS_DESYNC      0x0004u
#define LROC_STATUS_STAMP_VALID 0x0008u
#define LROC_STATUS_BC_CHECKED  0x0010u
#define LROC_STATUS_TAGS_CHECKED 0x0020u
#define LROC_STATUS_MERGE_LOCKED 0x0040u

#define LROC_CHIP_ID_ID(value)  ((unsigned)((value) & 0xFu))
#define LROC_CHIP_ID_TAGGED     0x0010u
#define LROC_MERGE_FORWARD      0x0001u

#define LROC_CNT_CLEAR_ALL      0x0001u

/* written only by commands addressed to every chip */
#define LROC_REG_IS_LINE(addr) \
  ((unsigned)(addr) == LROC_REG_LATENCY || (unsigned)(addr) == LROC_REG_INJ_CTRL || \
   (unsigned)(addr) == LROC_REG_INJ_DELAY || (unsigned)(addr) == LROC_REG_INJ_WIDTH)

/* nibble of 2^k orbits, k from 4 to 15 */
#define LROC_LUMI_CTRL(enable, k) \
  ((((unsigned)(k) & 0xFu) << 4) | ((unsigned)(enable) & 1u))
#define LROC_LUMI_K_MIN         4u

#define LROC_LUMI_STATUS_COUNTING 0x0001u
#define LROC_LUMI_STATUS_READOUT  0x0002u
#define LROC_LUMI_STATUS_SWEEP    0x0004u

/* ---- Chip addressing (command payload bits 11:8) ------------------------ */
#define LROC_CHIP_ID_ALL          0xFu
#define LROC_CMD_CHIP_ID(id)      (((unsigned)(id) & 0xFu) << 8)
#define LROC_CMD_CHIP_ID_OF(frame) ((unsigned)(((frame) >> 8) & 0xFu))

/* data frame index of each byte of a register access */
#define LROC_DATA_INDEX_HIGH      0u
#define LROC_DATA_INDEX_LOW       1u
#define LROC_DATA_INDEX_ADDR      2u
#define LROC_CMD_DATA(byte, index) \
  ((((unsigned)(byte) & 0xFFu) << 4) | (((unsigned)(index) & 0x3u) << 2))

/* ---- Block types (control blocks, type in payload bits 63:56) ----------- */
#define LROC_BLOCK_TYPE(payload)  ((unsigned)(((payload) >> 56) & 0xFFu))
#define LROC_BT_IDLE              0x1Eu
#define LROC_BT_REGISTER          0x33u
#define LROC_BT_MONITOR           0x4Bu
#define LROC_BT_LUMI_HEADER       0x55u
#define LROC_BT_LUMI_DATA         0x66u
#define LROC_BT_BREAK             0x78u

/* sync headers */
#define LROC_SYNC_DATA            0x1u
#define LROC_SYNC_CTRL            0x2u

/* ---- Tagged data blocks ------------------------------------------------- */
#define LROC_TB_CHIP_ID(payload)  ((unsigned)(((payload) >> 60) & 0xFu))
#define LROC_TB_START(payload)    ((unsigned)(((payload) >> 59) & 1u))
#define LROC_TB_AREA(payload)     ((payload) & 0x07FFFFFFFFFFFFFFull)
#define LROC_TB_AREA_BITS         59u

/* ---- Register blocks ---------------------------------------------------- */
#define LROC_RB_ADDR(payload)     ((unsigned)(((payload) >> 48) & 0xFFu))
#define LROC_RB_DATA(payload)     ((unsigned)(((payload) >> 32) & 0xFFFFu))
#define LROC_RB_CHIP_ID(payload)  ((unsigned)(((payload) >> 28) & 0xFu))

/* ---- Monitoring blocks -------------------------------------------------- */
#define LROC_MB_STATUS(payload)   ((unsigned)(((payload) >> 40) & 0xFFFFu))
#define LROC_MB_BCNT(payload)     ((unsigned)(((payload) >> 28) & 0xFFFu))
#define LROC_MB_ADDR(payload)     ((unsigned)(((payload) >> 20) & 0xFFu))
#define LROC_MB_VALUE(payload)    ((unsigned)(((payload) >> 4) & 0xFFFFu))
#define LROC_MB_CHIP_ID(payload)  ((unsigned)((payload) & 0xFu))

/* ---- Luminosity blocks -------------------------------------------------- */
#define LROC_LH_NIBBLE(payload)   ((unsigned)(((payload) >> 40) & 0xFFFFu))
#define LROC_LH_ORBITS(payload)   ((unsigned long)(((payload) >> 20) & 0xFFFFFu))
#define LROC_LH_BINS(payload)     ((unsigned)(((payload) >> 8) & 0xFFFu))
#define LROC_LH_CHIP_ID(payload)  ((unsigned)(((payload) >> 4) & 0xFu))
#define LROC_LH_FLAGS(payload)    ((unsigned)((payload) & 0xFu))
#define LROC_LFLAG_EXTENDED       0x01u
#define LROC_LFLAG_ORBIT          0x02u
#define LROC_LFLAG_MRESET         0x04u
#define LROC_LFLAG_SATURATED      0x08u

#define LROC_LD_CHIP_ID(payload)  ((unsigned)(((payload) >> 52) & 0xFu))
#define LROC_LD_WORD(payload)     ((unsigned)(((payload) >> 40) & 0x7FFu))
#define LROC_LD_BIN_EVEN(payload) ((unsigned long)(((payload) >> 19) & 0x7FFFFu))
#define LROC_LD_BIN_ODD(payload)  ((unsigned long)((payload) & 0x7FFFFu))
#define LROC_LUMI_BIN_MAX         0x7FFFFul

/* ---- Break blocks ------------------------------------------------------- */
#define LROC_BRK_CHIP_ID(payload) ((unsigned)(((payload) >> 52) & 0xFu))
#define LROC_BRK_CAUSE(payload)   ((unsigned)(((payload) >> 40) & 0x3Fu))
#define LROC_BRK_DROPPED(payload) ((unsigned)((payload) & 0xFFFFu))
#define LROC_BRK_DROPPED_MAX      0xFFFFu
#define LROC_CAUSE_FULL           0x01u
#define LROC_CAUSE_HEADER         0x02u
#define LROC_CAUSE_TYPE           0x04u
#define LROC_CAUSE_OWN_ID         0x08u
#define LROC_CAUSE_UNLOCK         0x10u
#define LROC_CAUSE_ENABLE         0x20u

#endif /* LROC_REGS_H */
