#ifndef GFH_REGS_H
#define GFH_REGS_H

/* APB byte addresses */
#define GFH_A_BEAM_DL          0x00000u
#define GFH_A_BEAM_UL          0x10000u
#define GFH_A_REG              0x20000u
#define GFH_A_ID               0x20000u
#define GFH_A_CAR_CFG0         0x20010u
#define GFH_A_CAR_CFG1         0x20014u
#define GFH_A_CAR_CFG(c)       (GFH_A_CAR_CFG0 + 4u * (unsigned)(c))
#define GFH_A_WIN_DL_OPEN      0x20020u
#define GFH_A_WIN_DL_CLOSE     0x20024u
#define GFH_A_WIN_DL_PLAYOUT   0x20028u /* group commit */
#define GFH_A_WIN_UL_OPEN      0x20030u
#define GFH_A_WIN_UL_CLOSE     0x20034u
#define GFH_A_WIN_UL_TXWIN     0x20038u
#define GFH_A_WIN_UL_GUARD     0x2003Cu /* group commit */
#define GFH_A_SHAPER_RATE      0x20040u
#define GFH_A_SHAPER_BUCKET    0x20044u /* group commit */
#define GFH_A_ETH_TYPE         0x20050u
#define GFH_A_ETH_MTU          0x20054u
#define GFH_A_ETH_DA_LO        0x20058u
#define GFH_A_ETH_DA_HI        0x2005Cu
#define GFH_A_ETH_SA_LO        0x20060u
#define GFH_A_ETH_SA_HI        0x20064u /* group commit */
#define GFH_A_BEAM_COMMIT      0x20080u
#define GFH_A_UL_BEAM_COMMIT   0x20084u
#define GFH_A_STATUS           0x20090u
#define GFH_A_IRQ_STATUS       0x20094u
#define GFH_A_IRQ_ENABLE       0x20098u
#define GFH_A_TIME_CYCLE       0x200A0u
#define GFH_A_TIME_POS         0x200A4u
#define GFH_A_COUNTER0         0x20400u
#define GFH_A_COUNTER(i)       (GFH_A_COUNTER0 + 4u * (unsigned)(i))

/* Weight windows: base is GFH_A_BEAM_DL or GFH_A_BEAM_UL */
#define GFH_BEAM_CAR_BIT       15u
#define GFH_BEAM_ID_LSB        5u
#define GFH_BEAM_ANT_LSB       2u
#define GFH_A_BEAM(base, c, id, ant) \
  ((base) | ((unsigned)(c) << GFH_BEAM_CAR_BIT) | ((unsigned)(id) << GFH_BEAM_ID_LSB) | \
   ((unsigned)(ant) << GFH_BEAM_ANT_LSB))

#define GFH_ID_VALUE           0x47464801u

/* CAR_CFG[c] */
#define GFH_CAR_PRB_LSB        0u
#define GFH_CAR_PRB_WIDTH      9u
#define GFH_CAR_LAYERS_LSB     10u
#define GFH_CAR_LAYERS_WIDTH   3u
#define GFH_CAR_ANT_LSB        16u
#define GFH_CAR_ANT_WIDTH      4u
#define GFH_CAR_MANT_LSB       24u
#define GFH_CAR_MANT_WIDTH     5u
#define GFH_CAR_CFG_WORD(prb, layers, ant, mant) \
  (((unsigned)(prb) << GFH_CAR_PRB_LSB) | ((unsigned)(layers) << GFH_CAR_LAYERS_LSB) | \
   ((unsigned)(ant) << GFH_CAR_ANT_LSB) | ((unsigned)(mant) << GFH_CAR_MANT_LSB))

/* ETH_TYPE and ETH_MTU */
#define GFH_ETH_TYPE_LSB       0u
#define GFH_ETH_TYPE_WIDTH     16u
#define GFH_ETH_VLAN_EN_BIT    31u
#define GFH_ETH_MTU_LSB        0u
#define GFH_ETH_MTU_WIDTH      16u
#define GFH_ETH_TCI_LSB        16u
#define GFH_ETH_TCI_WIDTH      16u
#define GFH_MTU_STD            1500u
#define GFH_MTU_JUMBO          9000u

/* STATUS */
#define GFH_STATUS_REASON_LSB   0u
#define GFH_STATUS_REASON_WIDTH 8u
#define GFH_STATUS_LOCKED_BIT   8u
#define GFH_STATUS_DL_PENDING_BIT 9u
#define GFH_STATUS_UL_PENDING_BIT 10u
#define GFH_STATUS_CAR_PENDING_LSB 11u

/* BEAM_COMMIT and UL_BEAM_COMMIT */
#define GFH_COMMIT_SLOT_LSB    0u
#define GFH_COMMIT_SLOT_WIDTH  13u
#define GFH_COMMIT_PENDING_BIT 31u

/* TIME_POS */
#define GFH_TIME_POS_SYM_LSB        0u
#define GFH_TIME_POS_SYM_WIDTH      4u
#define GFH_TIME_POS_SLOT_BIT       12u
#define GFH_TIME_POS_SUBFRAME_LSB   16u
#define GFH_TIME_POS_SUBFRAME_WIDTH 4u
#define GFH_TIME_POS_FRAME_LSB      24u
#define GFH_TIME_POS_FRAME_WIDTH    8u

/* Reset values */
#define GFH_CAR_CFG_RESET      0x09081000u
#define GFH_WIN_DL_OPEN_RESET  125000u
#define GFH_WIN_DL_CLOSE_RESET 40000u
#define GFH_WIN_DL_PLAYOUT_RESET 30000u
#define GFH_WIN_UL_OPEN_RESET  125000u
#define GFH_WIN_UL_CLOSE_RESET 0u
#define GFH_WIN_UL_TXWIN_RESET 55000u
#define GFH_WIN_UL_GUARD_RESET 2000u
#define GFH_SHAPER_RATE_RESET  20000u
#define GFH_SHAPER_BUCKET_RESET 18000u
#define GFH_ETH_TYPE_RESET     0x000088B5u
#define GFH_ETH_MTU_RESET      1500u

/* STATUS reason codes */
#define GFH_RSN_NONE           0u
#define GFH_RSN_RANGE          1u
#define GFH_RSN_ANTENNAS       2u
#define GFH_RSN_DL_LOAD        3u
#define GFH_RSN_DL_OPEN        5u
#define GFH_RSN_DL_LATENCY     6u
#define GFH_RSN_DL_PLAYOUT     7u
#define GFH_RSN_UL_TXWIN       8u
#define GFH_RSN_BUCKET         9u
#define GFH_RSN_RATE_LOW       10u
#define GFH_RSN_RATE_HIGH      11u
#define GFH_RSN_UL_OPEN        12u
#define GFH_RSN_COMMIT_PENDING 13u
#define GFH_RSN_CAR_PENDING    14u

/* IRQ_STATUS and IRQ_ENABLE bit numbers */
#define GFH_IRQ_CFG_REJECT     0u
#define GFH_IRQ_LOCK           1u
#define GFH_IRQ_TIME_STEP      2u
#define GFH_IRQ_DL_LATE_COMMIT 3u
#define GFH_IRQ_UL_LATE_COMMIT 4u
#define GFH_IRQ_COMMIT_ERR     5u
#define GFH_IRQ_UNDERRUN       6u
#define GFH_IRQ_ING_DROP       7u
#define GFH_IRQ_TX_DROP        8u
#define GFH_IRQ_SECT_REJECT    9u
#define GFH_IRQ_CAR_PENDING    10u
#define GFH_IRQ_COUNT          11u

/* Counter indices, read at GFH_A_COUNTER(index) */
#define GFH_NCNT               128u
#define GFH_C_ING_DROP         0u
#define GFH_C_MAC_ERROR        1u
#define GFH_C_NOT_FOR_US       2u
#define GFH_C_CPLANE_DROP      3u
#define GFH_C_UNDERRUN         4u
#define GFH_C_TIME_STEP        5u
#define GFH_C_STEP_DISCARD     6u
#define GFH_C_MALFORMED        7u
#define GFH_C_DL_REJ_SLOT      8u
#define GFH_C_DL_REJ_LATE      9u
#define GFH_C_DL_REJ_OVERLAP   10u
#define GFH_C_DL_REJ_FULL      11u
#define GFH_C_UL_REJ_SLOT      12u
#define GFH_C_UL_REJ_LATE      13u
#define GFH_C_UL_REJ_OVERLAP   14u
#define GFH_C_UL_REJ_FULL      15u
#define GFH_C_RX_FRAMES        16u
#define GFH_C_TX_FRAMES        17u
#define GFH_C_RX_RESET_LOSS    18u
#define GFH_C_TX_RESET_LOSS    19u
#define GFH_C_DL_REJ_RANGE     20u
#define GFH_C_UL_REJ_RANGE     21u
#define GFH_C_UL_CPLANE_DROP   22u
#define GFH_C_UL_SYM_DISCARD   23u

/* Per-stream counters, stream = carrier * 4 + layer */
#define GFH_C_DL_STREAM        32u
#define GFH_CD_MALFORMED       0u
#define GFH_CD_SEQ_GAP_C       1u
#define GFH_CD_SEQ_GAP_U       2u
#define GFH_CD_EARLY           3u
#define GFH_CD_LATE            4u
#define GFH_CD_DUPLICATE       5u
#define GFH_CD_MISSING         6u
#define GFH_CD_UNSCHEDULED     7u
#define GFH_C_DL(stream, offset) (GFH_C_DL_STREAM + 8u * (unsigned)(stream) + (unsigned)(offset))
#define GFH_C_UL_STREAM        96u
#define GFH_CU_MALFORMED       0u
#define GFH_CU_SEQ_GAP_C       1u
#define GFH_CU_TX_DROP_GRANT   2u
#define GFH_CU_TX_DROP_RELEASE 3u
#define GFH_C_UL(stream, offset) (GFH_C_UL_STREAM + 4u * (unsigned)(stream) + (unsigned)(offset))

#endif
