/* Buffer manager control registers: offsets, fields and codes */
#ifndef CS_BM_REGS_H
#define CS_BM_REGS_H

/* Register offsets */
#define CS_BM_REG_ID                0x000u
#define CS_BM_REG_SIZES             0x004u
#define CS_BM_REG_CELLS             0x008u
#define CS_BM_REG_STATUS            0x00Cu
#define CS_BM_REG_IRQ_STATUS        0x010u
#define CS_BM_REG_IRQ_ENABLE        0x014u
#define CS_BM_REG_INPUT_ENABLE      0x018u
#define CS_BM_REG_CMD               0x01Cu
#define CS_BM_REG_CMD_STATUS        0x020u
#define CS_BM_REG_SHARED_SIZE       0x024u
#define CS_BM_REG_POOL_USE          0x028u
#define CS_BM_REG_FROZEN_LO         0x02Cu
#define CS_BM_REG_FROZEN_HI         0x030u
#define CS_BM_REG_LOG_LEVEL         0x034u
#define CS_BM_REG_LOG_DROPPED       0x038u
#define CS_BM_REG_LOG_INFO          0x040u
#define CS_BM_REG_LOG_DATA          0x044u
#define CS_BM_REG_LOG_POP           0x048u
#define CS_BM_REG_SBE_LINK          0x050u
#define CS_BM_REG_SBE_PKT           0x054u
#define CS_BM_REG_SBE_FREE          0x058u
#define CS_BM_REG_DBE_LINK          0x05Cu
#define CS_BM_REG_DBE_PKT           0x060u
#define CS_BM_REG_DBE_FREE          0x064u
#define CS_BM_REG_LOST_CELLS        0x068u

/* Staged configuration set; the active set reads back at CS_BM_REG_ACTIVE(offset) */
#define CS_BM_REG_T_H               0x100u
#define CS_BM_REG_T_H_N             0x104u
#define CS_BM_REG_HYST_POOL         0x108u
#define CS_BM_REG_HYST_INPUT        0x10Cu
#define CS_BM_REG_HEADROOM_MIN      0x110u
#define CS_BM_REG_PAUSE_QUANTA      0x114u
#define CS_BM_REG_REFRESH_NS        0x118u
#define CS_BM_REG_INPUT_MODE(i)     (0x120u + 4u * (unsigned)(i))
#define CS_BM_REG_PORT_QUANTUM(p)   (0x140u + 4u * (unsigned)(p))
#define CS_BM_REG_MIN(k)            (0x200u + 4u * (unsigned)(k))
#define CS_BM_REG_HEADROOM(k)       (0x300u + 4u * (unsigned)(k))
#define CS_BM_REG_CREDITS(k)        (0x400u + 4u * (unsigned)(k))
#define CS_BM_REG_XOFF(k)           (0x500u + 4u * (unsigned)(k))
#define CS_BM_REG_XON(k)            (0x600u + 4u * (unsigned)(k))
#define CS_BM_REG_ACTIVE(offset)    ((offset) + 0x800u)

/* Statistics and occupancy */
#define CS_BM_REG_ADMITTED(k)       (0x1000u + 4u * (unsigned)(k))
#define CS_BM_REG_DROPPED(k)        (0x1100u + 4u * (unsigned)(k))
#define CS_BM_REG_XOFF_COUNT(k)     (0x1200u + 4u * (unsigned)(k))
#define CS_BM_REG_HEADROOM_PEAK(k)  (0x1300u + 4u * (unsigned)(k))
#define CS_BM_REG_OCCUPANCY(k)      (0x1400u + 4u * (unsigned)(k))
#define CS_BM_REG_SHARED_USE(k)     (0x1500u + 4u * (unsigned)(k))
#define CS_BM_REG_HEADROOM_USE(k)   (0x1600u + 4u * (unsigned)(k))
#define CS_BM_REG_QUEUE_CELLS(q)    (0x1700u + 4u * (unsigned)(q))
#define CS_BM_REG_QUEUE_PACKETS(q)  (0x1800u + 4u * (unsigned)(q))
#define CS_BM_REG_INPUT_SHARED(i)   (0x1900u + 4u * (unsigned)(i))
#define CS_BM_REG_HEADROOM_OVF(i)   (0x1940u + 4u * (unsigned)(i))
#define CS_BM_REG_CREDIT_VIOL(i)    (0x1980u + 4u * (unsigned)(i))
#define CS_BM_REG_MALFORMED(i)      (0x19C0u + 4u * (unsigned)(i))
#define CS_BM_REG_DISABLED_DROPS(i) (0x1A00u + 4u * (unsigned)(i))

/* Table indices: k of an input and priority, q of a port and priority */
#define CS_BM_INDEX(i, p)           (8u * (unsigned)(i) + (unsigned)(p))
#define CS_BM_QUEUE(port, p)        (8u * (unsigned)(port) + (unsigned)(p))

#define CS_BM_ID_VALUE              0x43420100u

/* SIZES */
#define CS_BM_SIZES_INPUTS_SHIFT    0
#define CS_BM_SIZES_INPUTS_MASK     0x000000FFu
#define CS_BM_SIZES_PORTS_SHIFT     8
#define CS_BM_SIZES_PORTS_MASK      0x0000FF00u
#define CS_BM_SIZES_PRIOS_SHIFT     16
#define CS_BM_SIZES_PRIOS_MASK      0x00FF0000u

/* CELLS */
#define CS_BM_CELLS_CELLS_SHIFT     0
#define CS_BM_CELLS_CELLS_MASK      0x0000FFFFu
#define CS_BM_CELLS_FREE_DELAY_SHIFT 16
#define CS_BM_CELLS_FREE_DELAY_MASK 0x00FF0000u

/* STATUS */
#define CS_BM_STATUS_INIT_DONE      (1u << 0)
#define CS_BM_STATUS_CMD_BUSY       (1u << 1)
#define CS_BM_STATUS_LOG_NOT_EMPTY  (1u << 2)
#define CS_BM_STATUS_FROZEN         (1u << 3)

/* IRQ_STATUS (write 1 to clear) and IRQ_ENABLE */
#define CS_BM_IRQ_LOGGED            (1u << 0)
#define CS_BM_IRQ_LOG_DROPPED       (1u << 1)
#define CS_BM_IRQ_FROZEN            (1u << 2)
#define CS_BM_IRQ_ALL               0x7u

/* INPUT_ENABLE, one bit per input */
#define CS_BM_INPUT_ENABLE_MASK     0xFFu

/* CMD */
#define CS_BM_CMD_CODE_MASK         0x000000FFu

/* CMD_STATUS */
#define CS_BM_CMD_STATUS_CODE_SHIFT 0
#define CS_BM_CMD_STATUS_CODE_MASK  0x000000FFu
#define CS_BM_CMD_STATUS_BUSY       (1u << 8)
#define CS_BM_CMD_STATUS_CHECKS_SHIFT 16
#define CS_BM_CMD_STATUS_CHECKS_MASK  0x003F0000u

/* CONFIG_APPLY checks, bits of CMD_STATUS */
#define CS_BM_CHECK_POOLS           (1u << 16)
#define CS_BM_CHECK_CREDITS         (1u << 17)
#define CS_BM_CHECK_XON             (1u << 18)
#define CS_BM_CHECK_HEADROOM        (1u << 19)
#define CS_BM_CHECK_THRESHOLD       (1u << 20)
#define CS_BM_CHECK_BUSY            (1u << 21)

/* Counts of cells: SHARED_SIZE, POOL_USE, the staged and active counts, the
   occupancy and queue tables */
#define CS_BM_COUNT_MASK            0x00003FFFu

/* PAUSE_QUANTA and PORT_QUANTUM */
#define CS_BM_PAUSE_QUANTA_MASK     0x0000FFFFu
#define CS_BM_PORT_QUANTUM_MASK     0x000000FFu

/* INPUT_MODE */
#define CS_BM_INPUT_MODE_CREDIT     (1u << 0)
#define CS_BM_INPUT_MODE_LOSSLESS_SHIFT 8
#define CS_BM_INPUT_MODE_LOSSLESS_MASK  0x0000FF00u

/* LOG_INFO */
#define CS_BM_LOG_INFO_VALID        (1u << 31)
#define CS_BM_LOG_INFO_CODE_SHIFT   24
#define CS_BM_LOG_INFO_CODE_MASK    0x0F000000u
#define CS_BM_LOG_INFO_KIND_SHIFT   20
#define CS_BM_LOG_INFO_KIND_MASK    0x00700000u
#define CS_BM_LOG_INFO_WHERE_SHIFT  16
#define CS_BM_LOG_INFO_WHERE_MASK   0x00070000u
#define CS_BM_LOG_INFO_PRIO_SHIFT   12
#define CS_BM_LOG_INFO_PRIO_MASK    0x00007000u

/* LOG_DATA */
#define CS_BM_LOG_DATA_ADDR_SHIFT   0
#define CS_BM_LOG_DATA_ADDR_MASK    0x00001FFFu
#define CS_BM_LOG_DATA_LOST_SHIFT   16
#define CS_BM_LOG_DATA_LOST_MASK    0x3FFF0000u

/* Commands */
#define CS_BM_CMD_CONFIG_APPLY      1u
#define CS_BM_CMD_SOFT_RESET        2u

/* Command status */
#define CS_BM_BST_OK                0u
#define CS_BM_BST_POOLS             1u
#define CS_BM_BST_CREDITS           2u
#define CS_BM_BST_XON               3u
#define CS_BM_BST_HEADROOM          4u
#define CS_BM_BST_THRESHOLD         5u
#define CS_BM_BST_BUSY              6u
#define CS_BM_BST_BAD_CMD           7u

/* Error codes of LOG_INFO */
#define CS_BM_BERR_HEADROOM         1u
#define CS_BM_BERR_CREDIT           2u
#define CS_BM_BERR_MALFORMED        3u
#define CS_BM_BERR_LINK_DBE         4u
#define CS_BM_BERR_PKT_DBE          5u
#define CS_BM_BERR_FREE_DBE         6u

/* Malformed kinds of LOG_INFO */
#define CS_BM_MAL_NO_SOP            1u
#define CS_BM_MAL_SOP_INSIDE        2u
#define CS_BM_MAL_CUT               3u
#define CS_BM_MAL_LONG              4u
#define CS_BM_MAL_LENGTH            5u
#define CS_BM_MAL_INDEX             6u
#define CS_BM_MAL_STALL             7u

#endif
