/* Constance-CC control registers: offsets, fields and codes */
#ifndef CS_REGS_H
#define CS_REGS_H

/* Register offsets */
#define CS_REG_ID               0x000u
#define CS_REG_STATUS           0x004u
#define CS_REG_IRQ_STATUS       0x008u
#define CS_REG_IRQ_ENABLE       0x00Cu
#define CS_REG_MARK_EN          0x010u
#define CS_REG_STAMP_EN         0x014u
#define CS_REG_CMD_ARG0         0x020u
#define CS_REG_CMD_ARG1         0x024u
#define CS_REG_CMD_RATE_LO      0x028u
#define CS_REG_CMD_RATE_HI      0x02Cu
#define CS_REG_CMD              0x030u
#define CS_REG_CMD_STATUS       0x034u
#define CS_REG_RES_R_LO         0x040u
#define CS_REG_RES_R_HI         0x044u
#define CS_REG_RES_ECE          0x048u
#define CS_REG_RES_AGE_FB_LO    0x04Cu
#define CS_REG_RES_AGE_FB_HI    0x050u
#define CS_REG_RES_AGE_LOC_LO   0x054u
#define CS_REG_RES_AGE_LOC_HI   0x058u
#define CS_REG_RES_AGE_CAP_LO   0x05Cu
#define CS_REG_RES_AGE_CAP_HI   0x060u
#define CS_REG_RES_AGE_CTRL_LO  0x064u
#define CS_REG_RES_AGE_CTRL_HI  0x068u
#define CS_REG_ERR_INFO         0x070u
#define CS_REG_ERR_INDEX        0x074u
#define CS_REG_ERR_T_LO         0x078u
#define CS_REG_ERR_T_HI         0x07Cu
#define CS_REG_LOG_DROPPED      0x080u
#define CS_REG_LOG_LEVEL        0x084u
#define CS_REG_SBE_SEND         0x090u
#define CS_REG_SBE_FLOW         0x094u
#define CS_REG_SBE_RECV         0x098u
#define CS_REG_DBE_SEND         0x09Cu
#define CS_REG_DBE_FLOW         0x0A0u
#define CS_REG_DBE_RECV         0x0A4u
#define CS_REG_HOLD_S           0x0A8u
#define CS_REG_HOLD_R           0x0ACu
#define CS_REG_HOLD_E           0x0B0u

/* Staged parameter set; the active set reads back at CS_REG_ACTIVE(offset) */
#define CS_REG_STAGED_BASE      0x200u
#define CS_REG_ACTIVE_BASE      0x300u
#define CS_REG_ACTIVE(offset)   ((offset) + 0x100u)

/* Error counter of source s and cause c */
#define CS_REG_ERR_COUNT_BASE   0x400u
#define CS_REG_ERR_COUNT(s, c)  (CS_REG_ERR_COUNT_BASE + 4u * (16u * (unsigned)(s) + (unsigned)(c)))

#define CS_ID_VALUE             0x43430100u

/* STATUS */
#define CS_STATUS_INIT_DONE     (1u << 0)
#define CS_STATUS_CMD_BUSY      (1u << 1)
#define CS_STATUS_PARAM_LOAD    (1u << 2)
#define CS_STATUS_LOG_NOT_EMPTY (1u << 3)
#define CS_STATUS_LOG_OVERFLOW  (1u << 4)
#define CS_STATUS_DBE_SEEN      (1u << 5)
#define CS_STATUS_CMD_OVERRUN   (1u << 6)
#define CS_STATUS_SCRUB_STARVED_S (1u << 7)
#define CS_STATUS_SCRUB_STARVED_R (1u << 8)

/* IRQ_STATUS (write 1 to clear) and IRQ_ENABLE */
#define CS_IRQ_LOG_NOT_EMPTY    (1u << 0)
#define CS_IRQ_LOG_DROPPED      (1u << 1)
#define CS_IRQ_DBE              (1u << 2)
#define CS_IRQ_ALL              0x7u

/* MARK_EN and STAMP_EN, one bit per port */
#define CS_PORT_EN_MASK         0xFFu

/* CMD_ARG0 */
#define CS_CMD_ARG0_CTX_SHIFT   0
#define CS_CMD_ARG0_CTX_MASK    0x00000FFFu
#define CS_CMD_ARG0_PORT_SHIFT  16
#define CS_CMD_ARG0_PORT_MASK   0x00070000u
#define CS_CMD_ARG0_MODE_SHIFT  20
#define CS_CMD_ARG0_MODE_MASK   0x00300000u

/* CMD_ARG1 */
#define CS_CMD_ARG1_FLOW_SHIFT  0
#define CS_CMD_ARG1_FLOW_MASK   0x00003FFFu

/* CMD_RATE_HI holds rate bits 37:32 */
#define CS_CMD_RATE_HI_MASK     0x0000003Fu

/* CMD */
#define CS_CMD_CODE_MASK        0x0000000Fu

/* CMD_STATUS */
#define CS_CMD_STATUS_CODE_SHIFT        0
#define CS_CMD_STATUS_CODE_MASK         0x0000000Fu
#define CS_CMD_STATUS_BUSY              (1u << 8)
#define CS_CMD_STATUS_VIOLATIONS_SHIFT  16
#define CS_CMD_STATUS_VIOLATIONS_MASK   0xFFFF0000u

/* PARAM_LOAD violations, bits of CMD_STATUS */
#define CS_PARAM_V_GAP_HORIZON      (1u << 16)
#define CS_PARAM_V_FLOOR_WINDOW     (1u << 17)
#define CS_PARAM_V_TIME_ORDER       (1u << 18)
#define CS_PARAM_V_FLOOR_SEED       (1u << 19)
#define CS_PARAM_V_FLOOR_CEILING    (1u << 20)
#define CS_PARAM_V_FLOOR_CLAMP      (1u << 21)
#define CS_PARAM_V_RATE_CLAMP       (1u << 22)
#define CS_PARAM_V_Q_SHIFT          (1u << 24)
#define CS_PARAM_V_CTRL_INTERVAL    (1u << 25)
#define CS_PARAM_V_WINDOWS          (1u << 26)
#define CS_PARAM_V_RATES            (1u << 27)
#define CS_PARAM_V_M_SHIFT          (1u << 28)
#define CS_PARAM_V_TIME_CONSTANTS   (1u << 29)
#define CS_PARAM_V_COUNTS           (1u << 30)

/* RES_R_HI holds r bits 53:32 (r is 38.16 B/s) */
#define CS_RES_R_HI_MASK            0x003FFFFFu

/* RES_ECE */
#define CS_RES_ECE_TX_SHIFT         0
#define CS_RES_ECE_TX_MASK          0x00001FFFu
#define CS_RES_ECE_RX_SHIFT         16
#define CS_RES_ECE_RX_MASK          0x1FFF0000u
#define CS_RES_ECE_REGIME_SHIFT     30
#define CS_RES_ECE_REGIME_MASK      0xC0000000u

/* ERR_INFO and ERR_INDEX */
#define CS_ERR_INFO_CAUSE_SHIFT     0
#define CS_ERR_INFO_CAUSE_MASK      0x0000000Fu
#define CS_ERR_INFO_SOURCE_SHIFT    4
#define CS_ERR_INFO_SOURCE_MASK     0x00000070u
#define CS_ERR_INFO_REPEAT_SHIFT    8
#define CS_ERR_INFO_REPEAT_MASK     0x00FFFF00u
#define CS_ERR_INFO_VALID           (1u << 31)
#define CS_ERR_INDEX_MASK           0x00003FFFu

/* Parameter registers, staged offsets. A value wider than 32 bits takes two
   registers, low word first. */
#define CS_REG_P_SHIFTS             0x200u
#define CS_REG_P_B_TARGET           0x204u
#define CS_REG_P_W_INIT             0x208u
#define CS_REG_P_W_MIN              0x210u
#define CS_REG_P_W_MAX              0x218u
#define CS_REG_P_A_DEF              0x220u
#define CS_REG_P_R_MIN_DEF          0x228u
#define CS_REG_P_R_SEED             0x230u
#define CS_REG_P_R_MAX              0x238u
#define CS_REG_P_R_MIN_CEIL         0x240u
#define CS_REG_P_T_SS               0x248u
#define CS_REG_P_T_PROBE            0x250u
#define CS_REG_P_CTRL_INTERVAL      0x258u
#define CS_REG_P_IDLE_CAP           0x25Cu
#define CS_REG_P_FB_FLOOR           0x260u
#define CS_REG_P_BUCKET             0x268u
#define CS_REG_P_FOLD_SPACING       0x26Cu
#define CS_REG_P_EST_PKTS           0x270u
#define CS_REG_P_EST_STALE          0x274u
#define CS_REG_P_MTU                0x27Cu

/* P_SHIFTS */
#define CS_P_SHIFTS_Q_SHIFT_SHIFT   0
#define CS_P_SHIFTS_Q_SHIFT_MASK    0x0000000Fu
#define CS_P_SHIFTS_M_SHIFT_SHIFT   8
#define CS_P_SHIFTS_M_SHIFT_MASK    0x00000F00u
#define CS_P_SHIFTS_GAP_SHIFT_SHIFT 16
#define CS_P_SHIFTS_GAP_SHIFT_MASK  0x00070000u

/* Field widths of the other parameters, in bits */
#define CS_P_B_TARGET_BITS          20
#define CS_P_W_BITS                 33
#define CS_P_RATE_BITS              38
#define CS_P_T_SS_BITS              36
#define CS_P_T_PROBE_BITS           36
#define CS_P_FB_FLOOR_BITS          36
#define CS_P_EST_PKTS_BITS          8
#define CS_P_EST_STALE_BITS         36
#define CS_P_MTU_BITS               16

/* Commands */
#define CS_CMD_CTX_OPEN             1u
#define CS_CMD_CTX_CLOSE            2u
#define CS_CMD_FLOW_JOIN            3u
#define CS_CMD_PARAM_LOAD           4u
#define CS_CMD_CTX_READ             5u
#define CS_CMD_ERR_POP              6u

/* Command status */
#define CS_CST_OK                   0u
#define CS_CST_BAD_CMD              1u
#define CS_CST_BAD_INDEX            2u
#define CS_CST_BAD_MODE             3u
#define CS_CST_PARAM                4u
#define CS_CST_EMPTY                5u
#define CS_CST_NOT_OPEN             6u

/* Modes of CTX_OPEN */
#define CS_MODE_NOP                 0u
#define CS_MODE_MBECN               1u
#define CS_MODE_FIXED               2u

/* Regimes of CTX_READ */
#define CS_REGIME_CLOSED            0u
#define CS_REGIME_SLOW_START        1u
#define CS_REGIME_AVOIDANCE         2u
#define CS_REGIME_UNPACED           3u

/* Error causes */
#define CS_ERR_REGRESS              1u
#define CS_ERR_CLOSED               2u
#define CS_ERR_UNBOUND              3u
#define CS_ERR_ECE_RANGE            4u
#define CS_ERR_RANGE                5u
#define CS_ERR_SBE                  6u
#define CS_ERR_DBE                  7u

/* Error sources */
#define CS_SRC_SEND                 0u
#define CS_SRC_FB                   1u
#define CS_SRC_RX                   2u
#define CS_SRC_EGRESS               3u
#define CS_SRC_SLANE                4u
#define CS_SRC_RLANE                5u
#define CS_NUM_SOURCES              6u

/* send_rsp status */
#define CS_ST_OK                    0u
#define CS_ST_CLOSED                1u
#define CS_ST_UNBOUND               2u
#define CS_ST_REGRESS               3u
#define CS_ST_RANGE                 4u

#endif /* CS_REGS_H */
