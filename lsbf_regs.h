/* Landshut-BF register map */

#ifndef LSBF_REGS_H
#define LSBF_REGS_H

/* Windows */
#define LSBF_GLB_BASE 0x0000u
#define LSBF_BEAM_BASE 0x0100u
#define LSBF_BEAM_STRIDE 0x0040u
#define LSBF_ELEM_BASE 0x0800u
#define LSBF_ELEM_STRIDE 0x0040u
#define LSBF_COEF_BASE 0x4000u
#define LSBF_COEF_BANK_STRIDE 0x2000u
#define LSBF_COEF_BEAM_STRIDE 0x0800u
#define LSBF_COEF_ELEM_STRIDE 0x0040u
#define LSBF_COEF_TAP_STRIDE 0x0008u
#define LSBF_COEF_Q_OFFSET 0x0004u

/* Window addresses */
#define LSBF_BEAM_REG(b, off) (LSBF_BEAM_BASE + LSBF_BEAM_STRIDE * (unsigned)(b) + (off))
#define LSBF_ELEM_REG(e, off) (LSBF_ELEM_BASE + LSBF_ELEM_STRIDE * (unsigned)(e) + (off))
#define LSBF_COEF_I(n, b, e, k)                                                  \
    (LSBF_COEF_BASE + LSBF_COEF_BANK_STRIDE * (unsigned)(n) +                    \
     LSBF_COEF_BEAM_STRIDE * (unsigned)(b) + LSBF_COEF_ELEM_STRIDE * (unsigned)(e) + \
     LSBF_COEF_TAP_STRIDE * (unsigned)(k))
#define LSBF_COEF_Q(n, b, e, k) (LSBF_COEF_I(n, b, e, k) + LSBF_COEF_Q_OFFSET)

/* Bus responses */
#define LSBF_RESP_OKAY 0u
#define LSBF_RESP_SLVERR 2u

/* Global registers */
#define LSBF_ID 0x000u               /* RO */
#define LSBF_VERSION 0x004u          /* RO */
#define LSBF_CAP0 0x008u             /* HwInit */
#define LSBF_CAP1 0x00Cu             /* HwInit */
#define LSBF_CTRL 0x010u             /* RW */
#define LSBF_RESET 0x014u            /* RWAC */
#define LSBF_CMD 0x018u              /* RWAC */
#define LSBF_INT_STAT 0x020u         /* RW1C */
#define LSBF_INT_STAT_EN 0x024u      /* RW */
#define LSBF_INT_SIG_EN 0x028u       /* RW */
#define LSBF_INT_FORCE 0x02Cu        /* RWAC, reads 0 */
#define LSBF_TS_NOW_LO 0x030u        /* RO, latches TS_NOW_HI */
#define LSBF_TS_NOW_HI 0x034u        /* RO */
#define LSBF_TS_LOAD_LO 0x038u       /* RW */
#define LSBF_TS_LOAD_HI 0x03Cu       /* RW */
#define LSBF_FRAME_LEN 0x040u        /* RW */
#define LSBF_FRAME_NEXT_LO 0x044u    /* RO */
#define LSBF_FRAME_NEXT_HI 0x048u    /* RO */
#define LSBF_ELEM_EN 0x04Cu          /* RW */
#define LSBF_CMD_TS_LO 0x050u        /* RW */
#define LSBF_CMD_TS_HI 0x054u        /* RW */
#define LSBF_CMD_ARG0 0x058u         /* RW */
#define LSBF_CMD_ARG1 0x05Cu         /* RW */
#define LSBF_CMD_CTRL 0x060u         /* RW */
#define LSBF_CMD_PUSH 0x064u         /* RWAC */
#define LSBF_SEQ_STATUS 0x068u       /* RO */
#define LSBF_LATE_TS_LO 0x06Cu       /* RO */
#define LSBF_LATE_TS_HI 0x070u       /* RO */
#define LSBF_LATE_CMD 0x074u         /* RO */
#define LSBF_LAST_INS_NOW_LO 0x078u  /* RO */
#define LSBF_LAST_INS_NOW_HI 0x07Cu  /* RO */
#define LSBF_LAST_INS_T_LO 0x080u    /* RO */
#define LSBF_LAST_INS_T_HI 0x084u    /* RO */
#define LSBF_CANCEL_CNT 0x088u       /* RO */
#define LSBF_SHADOW_CTRL 0x08Cu      /* RWAC, reads 0 */
#define LSBF_SHADOW_STATE 0x090u     /* RO */
#define LSBF_BEAM_MAP 0x094u         /* RO */

/* Per-beam registers, offsets from LSBF_BEAM_REG(b, 0) */
#define LSBF_NCO_FREQ 0x00u     /* RO */
#define LSBF_NCO_RATE 0x04u     /* RO */
#define LSBF_NCO_PHASE 0x08u    /* RO */
#define LSBF_BEAM_CFG 0x0Cu     /* RW */
#define LSBF_SHIFT0 0x10u       /* RW, shadow rule */
#define LSBF_SHIFT1 0x14u       /* RW, shadow rule */
#define LSBF_OUT_SAT_CNT 0x18u  /* RO */

/* Per-element registers, offsets from LSBF_ELEM_REG(e, 0) */
#define LSBF_DC 0x00u        /* RW */
#define LSBF_GAIN_I 0x04u    /* RW */
#define LSBF_GAIN_Q 0x08u    /* RW */
#define LSBF_SKEW 0x0Cu      /* RW, 0 to 8 */
#define LSBF_FS_CNT 0x10u    /* RO */
#define LSBF_SAT_CNT 0x14u   /* RO */
#define LSBF_MISS_CNT 0x18u  /* RO */
#define LSBF_TX_CAL_I 0x1Cu  /* RW */
#define LSBF_TX_CAL_Q 0x20u  /* RW */

/* Fixed values */
#define LSBF_ID_VALUE 0x4C534246u
#define LSBF_VERSION_VALUE 0x00010000u

/* CAP0 */
#define LSBF_CAP0_N_ELEM_SHIFT 0
#define LSBF_CAP0_N_ELEM_MASK 0x0000003Fu
#define LSBF_CAP0_N_BEAM_SHIFT 8
#define LSBF_CAP0_N_BEAM_MASK 0x00000700u
#define LSBF_CAP0_N_TAP_SHIFT 12
#define LSBF_CAP0_N_TAP_MASK 0x00007000u
#define LSBF_CAP0_N_MAST_SHIFT 16
#define LSBF_CAP0_N_MAST_MASK 0x01FF0000u

/* CAP1 */
#define LSBF_CAP1_L_RX_SHIFT 0
#define LSBF_CAP1_L_RX_MASK 0x000000FFu
#define LSBF_CAP1_L_TX_SHIFT 8
#define LSBF_CAP1_L_TX_MASK 0x0000FF00u
#define LSBF_CAP1_D_MIN_SHIFT 16
#define LSBF_CAP1_D_MIN_MASK 0x00FF0000u
#define LSBF_CAP1_A_SHIFT 24
#define LSBF_CAP1_A_MASK 0xFF000000u

/* CTRL */
#define LSBF_CTRL_TX_EN_SHIFT 1
#define LSBF_CTRL_TX_EN_MASK 0x00000002u
#define LSBF_CTRL_AUTO_SHIFT 2
#define LSBF_CTRL_AUTO_MASK 0x00000004u

/* RESET */
#define LSBF_RESET_RX_SHIFT 0
#define LSBF_RESET_RX_MASK 0x00000001u
#define LSBF_RESET_TX_SHIFT 1
#define LSBF_RESET_TX_MASK 0x00000002u
#define LSBF_RESET_CTL_SHIFT 2
#define LSBF_RESET_CTL_MASK 0x00000004u

/* CMD */
#define LSBF_CMD_TS_LOAD_ARM_SHIFT 0
#define LSBF_CMD_TS_LOAD_ARM_MASK 0x00000001u
#define LSBF_CMD_CNT_CLR_SHIFT 1
#define LSBF_CMD_CNT_CLR_MASK 0x00000002u

/* INT_STAT, INT_STAT_EN, INT_SIG_EN and INT_FORCE */
#define LSBF_INT_LATE (1u << 0)
#define LSBF_INT_QFULL (1u << 1)
#define LSBF_INT_CANCEL (1u << 2)
#define LSBF_INT_SWAP_REFUSED (1u << 3)
#define LSBF_INT_CMD_INVALID (1u << 4)
#define LSBF_INT_TS_LOADED (1u << 5)
#define LSBF_INT_RX_SAT (1u << 6)
#define LSBF_INT_TX_UNDERFLOW (1u << 7)
#define LSBF_INT_TRAIN_SKIP (1u << 8)
#define LSBF_INT_SLOT_CONFLICT (1u << 9)
#define LSBF_INT_WEAK_TRAIN (1u << 10)
#define LSBF_INT_FALLBACK (1u << 11)
#define LSBF_INT_NAV_STALE (1u << 12)
#define LSBF_INT_NAV_ALARM (1u << 13)
#define LSBF_INT_HO_DEFER (1u << 14)
#define LSBF_INT_NAV_REJECT (1u << 15)
#define LSBF_INT_HO_DONE (1u << 16)
#define LSBF_INT_WEIGHTS_READY (1u << 17)
#define LSBF_INT_DEFER_ALARM (1u << 18)
#define LSBF_INT_VEL_ALARM (1u << 19)
#define LSBF_INT_SWAP_DONE (1u << 20)
#define LSBF_INT_ALL 0x001FFFFFu

/* CMD_CTRL */
#define LSBF_CMD_CTRL_KIND_SHIFT 0
#define LSBF_CMD_CTRL_KIND_MASK 0x00000003u
#define LSBF_CMD_CTRL_BEAM_SHIFT 4
#define LSBF_CMD_CTRL_BEAM_MASK 0x00000030u
#define LSBF_CMD_CTRL_IMMEDIATE_SHIFT 8
#define LSBF_CMD_CTRL_IMMEDIATE_MASK 0x00000100u

/* Command kinds */
#define LSBF_KIND_SWAP 0u
#define LSBF_KIND_NCO 1u
#define LSBF_KIND_MAP 2u

/* CMD_PUSH */
#define LSBF_CMD_PUSH_PUSH_SHIFT 0
#define LSBF_CMD_PUSH_PUSH_MASK 0x00000001u

/* SEQ_STATUS */
#define LSBF_SEQ_STATUS_COUNT_SHIFT 0
#define LSBF_SEQ_STATUS_COUNT_MASK 0x0000001Fu
#define LSBF_SEQ_STATUS_REFUSED_SHIFT 8
#define LSBF_SEQ_STATUS_REFUSED_MASK 0x00000100u
#define LSBF_SEQ_STATUS_REASON_SHIFT 9
#define LSBF_SEQ_STATUS_REASON_MASK 0x00000E00u

/* Refusal reasons */
#define LSBF_REASON_NONE 0u
#define LSBF_REASON_LATE 1u
#define LSBF_REASON_FULL 2u
#define LSBF_REASON_SWAP 3u
#define LSBF_REASON_INVALID 4u
#define LSBF_REASON_STALE 5u

/* LATE_CMD */
#define LSBF_LATE_CMD_KIND_SHIFT 0
#define LSBF_LATE_CMD_KIND_MASK 0x00000003u
#define LSBF_LATE_CMD_BEAM_SHIFT 4
#define LSBF_LATE_CMD_BEAM_MASK 0x00000030u
#define LSBF_LATE_CMD_IMMEDIATE_SHIFT 8
#define LSBF_LATE_CMD_IMMEDIATE_MASK 0x00000100u
#define LSBF_LATE_CMD_SRC_SHIFT 16
#define LSBF_LATE_CMD_SRC_MASK 0x00030000u

/* Command sources */
#define LSBF_SRC_SW 0u
#define LSBF_SRC_HO 1u
#define LSBF_SRC_TRK 2u

/* CANCEL_CNT */
#define LSBF_CANCEL_CNT_SHIFT 0
#define LSBF_CANCEL_CNT_MASK 0x0000FFFFu

/* SHADOW_CTRL, one bit per beam */
#define LSBF_SHADOW_CTRL_READY_SHIFT 0
#define LSBF_SHADOW_CTRL_READY_MASK 0x0000000Fu
#define LSBF_SHADOW_CTRL_DISCARD_SHIFT 8
#define LSBF_SHADOW_CTRL_DISCARD_MASK 0x00000F00u

/* SHADOW_STATE, two bits per beam and one master select per beam */
#define LSBF_SHADOW_STATE_SHIFT(b) (2u * (unsigned)(b))
#define LSBF_SHADOW_STATE_MASK(b) (0x3u << LSBF_SHADOW_STATE_SHIFT(b))
#define LSBF_SHADOW_MASTER_SHIFT(b) (16u + (unsigned)(b))
#define LSBF_SHADOW_MASTER_MASK(b) (0x1u << LSBF_SHADOW_MASTER_SHIFT(b))

/* Shadow states */
#define LSBF_SHADOW_FREE 0u
#define LSBF_SHADOW_READY 1u
#define LSBF_SHADOW_QUEUED 2u
#define LSBF_SHADOW_GUARD 3u

/* BEAM_MAP, and the map word of a beam-map change */
#define LSBF_MAP_RX_SHIFT(p) (2u * (unsigned)(p))
#define LSBF_MAP_RX_MASK(p) (0x3u << LSBF_MAP_RX_SHIFT(p))
#define LSBF_MAP_RX_EN_SHIFT(p) (8u + (unsigned)(p))
#define LSBF_MAP_RX_EN_MASK(p) (0x1u << LSBF_MAP_RX_EN_SHIFT(p))
#define LSBF_MAP_TX_SHIFT(p) (16u + 2u * (unsigned)(p))
#define LSBF_MAP_TX_MASK(p) (0x3u << LSBF_MAP_TX_SHIFT(p))
#define LSBF_MAP_TX_EN_SHIFT(p) (24u + (unsigned)(p))
#define LSBF_MAP_TX_EN_MASK(p) (0x1u << LSBF_MAP_TX_EN_SHIFT(p))
#define LSBF_MAP_RESET 0x0FE40FE4u

/* BEAM_CFG */
#define LSBF_BEAM_CFG_TX_CONJ_SHIFT 0
#define LSBF_BEAM_CFG_TX_CONJ_MASK 0x00000001u
#define LSBF_BEAM_CFG_AUTO_SHIFT 1
#define LSBF_BEAM_CFG_AUTO_MASK 0x00000002u
#define LSBF_BEAM_CFG_TRAIN_SLOT_SHIFT 4
#define LSBF_BEAM_CFG_TRAIN_SLOT_MASK 0x00000030u
#define LSBF_BEAM_CFG_MAST_IDX_SHIFT 8
#define LSBF_BEAM_CFG_MAST_IDX_MASK 0x0000FF00u

/* SHIFT0 and SHIFT1 */
#define LSBF_SHIFT_SHIFT 0
#define LSBF_SHIFT_MASK 0x0000001Fu

/* OUT_SAT_CNT, FS_CNT, SAT_CNT and MISS_CNT */
#define LSBF_CNT_SHIFT 0
#define LSBF_CNT_MASK 0x0000FFFFu

/* DC */
#define LSBF_DC_I_SHIFT 0
#define LSBF_DC_I_MASK 0x0000FFFFu
#define LSBF_DC_Q_SHIFT 16
#define LSBF_DC_Q_MASK 0xFFFF0000u

/* GAIN_I, GAIN_Q, TX_CAL_I and TX_CAL_Q, 16 fraction bits */
#define LSBF_GAIN_SHIFT 0
#define LSBF_GAIN_MASK 0x0003FFFFu
#define LSBF_GAIN_UNITY 0x00010000u

/* SKEW */
#define LSBF_SKEW_SHIFT 0
#define LSBF_SKEW_MASK 0x0000000Fu
#define LSBF_SKEW_MAX 8u

/* Coefficient words */
#define LSBF_COEF_SHIFT 0
#define LSBF_COEF_MASK 0x0003FFFFu

#endif /* LSBF_REGS_H */
