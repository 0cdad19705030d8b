#ifndef CK_ICN_REGS_H
#define CK_ICN_REGS_H

#include <stdint.h>

/* Field helpers */
#define CK_FIELD_GET(reg, name) (((uint32_t)(reg) & name##_MASK) >> name##_SHIFT)
#define CK_FIELD_SET(name, value) (((uint32_t)(value) << name##_SHIFT) & name##_MASK)

/* Global registers */
#define CK_ID                 0x000u
#define CK_ID_VALUE           0x434B0009u

/* ID, block identifier and release (0.9 until release 1.0 is named) */
#define CK_ID_MINOR_SHIFT     0u
#define CK_ID_MINOR_MASK      0x000000FFu
#define CK_ID_MAJOR_SHIFT     8u
#define CK_ID_MAJOR_MASK      0x0000FF00u
#define CK_ID_BLOCK_SHIFT     16u
#define CK_ID_BLOCK_MASK      0xFFFF0000u
#define CK_ID_BLOCK_VALUE     0x434Bu

#define CK_NODE               0x004u
#define CK_RING               0x008u
#define CK_DATELINE           0x00Cu
#define CK_MODE               0x010u
#define CK_EAGER_MAX          0x014u
#define CK_MSG_TIMEOUT        0x018u
#define CK_LINK_ENABLE        0x01Cu
#define CK_LINK_STATUS        0x020u
#define CK_IRQ_STATUS         0x024u
#define CK_IRQ_ENABLE         0x028u
#define CK_SCONN_RESET        0x030u
#define CK_RCONN_RESET        0x034u
#define CK_PWR_IDLE           0x040u
#define CK_PWR_STATUS         0x044u

/* Coordinates, shared by NODE, DATELINE, SCONN_DST and RCONN_SRC */
#define CK_XYZ_X_SHIFT        0u
#define CK_XYZ_X_MASK         0x0000001Fu
#define CK_XYZ_Y_SHIFT        8u
#define CK_XYZ_Y_MASK         0x00001F00u
#define CK_XYZ_Z_SHIFT        16u
#define CK_XYZ_Z_MASK         0x001F0000u

/* RING, each size 1 to 32 */
#define CK_RING_KX_SHIFT      0u
#define CK_RING_KX_MASK       0x0000003Fu
#define CK_RING_KY_SHIFT      8u
#define CK_RING_KY_MASK       0x00003F00u
#define CK_RING_KZ_SHIFT      16u
#define CK_RING_KZ_MASK       0x003F0000u

/* MODE */
#define CK_MODE_ADAPTIVE_EN_SHIFT 0u
#define CK_MODE_ADAPTIVE_EN_MASK  0x00000001u

/* EAGER_MAX, MSG_TIMEOUT, LINK_ENABLE, PWR_IDLE (zero keeps every port on) */
#define CK_EAGER_MAX_BYTES_SHIFT    0u
#define CK_EAGER_MAX_BYTES_MASK     0x001FFFFFu
#define CK_MSG_TIMEOUT_CYCLES_SHIFT 0u
#define CK_MSG_TIMEOUT_CYCLES_MASK  0x00FFFFFFu
#define CK_LINK_ENABLE_SHIFT        0u
#define CK_LINK_ENABLE_MASK         0x0000003Fu
#define CK_PWR_IDLE_CYCLES_SHIFT    0u
#define CK_PWR_IDLE_CYCLES_MASK     0x0000FFFFu

/* LINK_STATUS, three bits per link */
#define CK_LINK_STATUS_STATE_SHIFT(l)  (3u * (l))
#define CK_LINK_STATUS_STATE_MASK(l)   (0x3u << (3u * (l)))
#define CK_LINK_STATUS_FRESH_SHIFT(l)  (3u * (l) + 2u)
#define CK_LINK_STATUS_FRESH_MASK(l)   (0x1u << (3u * (l) + 2u))
#define CK_LINK_STATE_DOWN    0u
#define CK_LINK_STATE_TRAIN   1u
#define CK_LINK_STATE_UP      2u
#define CK_LINK_STATE_LOW     3u

/* PWR_STATUS, four bits per router port */
#define CK_PWR_STATUS_STATE_SHIFT(p)   (4u * (p))
#define CK_PWR_STATUS_STATE_MASK(p)    (0x3u << (4u * (p)))
#define CK_PWR_STATE_ON       0u
#define CK_PWR_STATE_ENTRY    1u
#define CK_PWR_STATE_LOW      2u
#define CK_PWR_STATE_WAKE     3u

/* IRQ_STATUS and IRQ_ENABLE bits */
#define CK_IRQ_PARTNER_RESET  (1u << 0)
#define CK_IRQ_LOST_PACKET    (1u << 1)
#define CK_IRQ_RETRAIN        (1u << 2)
#define CK_IRQ_LOST_WORD      (1u << 3)
#define CK_IRQ_CMD_ERROR      (1u << 4)
#define CK_IRQ_READ_ERROR     (1u << 5)
#define CK_IRQ_TX_TIMEOUT     (1u << 6)
#define CK_IRQ_DROP_PKT       (1u << 7)
#define CK_IRQ_NACK_SENT      (1u << 8)
#define CK_IRQ_WRITE_ERROR    (1u << 9)
#define CK_IRQ_SEQ_GAP        (1u << 10)
#define CK_IRQ_RX_TIMEOUT     (1u << 11)
#define CK_IRQ_WAKE_ERROR     (1u << 12)
#define CK_IRQ_ALL            0x00001FFFu

/* SCONN_RESET and RCONN_RESET */
#define CK_CONN_RESET_CONN_SHIFT 0u
#define CK_CONN_RESET_CONN_MASK  0x0000003Fu

/* Connection tables */
#define CK_NUM_SEND_CONNS     64u
#define CK_NUM_RECV_CONNS     64u
#define CK_SCONN_DST(i)       (0x100u + 8u * (i))
#define CK_SCONN_CFG(i)       (0x104u + 8u * (i))
#define CK_RCONN_SRC(i)       (0x300u + 8u * (i))
#define CK_RCONN_CFG(i)       (0x304u + 8u * (i))

#define CK_CONN_ENABLE_SHIFT  31u
#define CK_CONN_ENABLE_MASK   0x80000000u

#define CK_SCONN_CFG_REMOTE_CONN_SHIFT 0u
#define CK_SCONN_CFG_REMOTE_CONN_MASK  0x0000003Fu
#define CK_SCONN_CFG_WINDOW_SHIFT      8u
#define CK_SCONN_CFG_WINDOW_MASK       0x00001F00u
#define CK_SCONN_CFG_GEN_SHIFT         16u
#define CK_SCONN_CFG_GEN_MASK          0x000F0000u

#define CK_RCONN_CFG_GEN_SHIFT         0u
#define CK_RCONN_CFG_GEN_MASK          0x0000000Fu
#define CK_RCONN_CFG_REMOTE_CONN_SHIFT 8u
#define CK_RCONN_CFG_REMOTE_CONN_MASK  0x00003F00u

/* Counters, read only, a write clears the written bytes */
#define CK_NUM_LINKS          6u
#define CK_NUM_PORTS          8u
#define CK_LINK_CNT(l, k)     (0x800u + 0x20u * (l) + 4u * (k))
#define CK_PORT_CNT(p, k)     (0xA00u + 0x10u * (p) + 4u * (k))
#define CK_NI_CNT(k)          (0xB00u + 4u * (k))
#define CK_PWR_CNT(p, k)      (0xC00u + 0x10u * (p) + 4u * (k))

#define CK_LINK_CNT_CRC_ERROR     0u
#define CK_LINK_CNT_SEQ_ERROR     1u
#define CK_LINK_CNT_REPLAY        2u
#define CK_LINK_CNT_RETRAIN       3u
#define CK_LINK_CNT_LOST_WORD     4u
#define CK_LINK_CNT_PARTNER_RESET 5u
#define CK_LINK_CNT_LOST_PACKET   6u
#define CK_LINK_CNT_FLIT_TX       7u

#define CK_PORT_CNT_FLIT_OUT      0u
#define CK_PORT_CNT_ESCAPE_ENTRY  1u
#define CK_PORT_CNT_STALL         2u

#define CK_NI_CNT_CMD_ERROR       0u
#define CK_NI_CNT_PKT_INJECTED    1u
#define CK_NI_CNT_READ_ERROR      2u
#define CK_NI_CNT_TX_TIMEOUT      3u
#define CK_NI_CNT_PKT_EJECTED     4u
#define CK_NI_CNT_DROP_PKT        5u
#define CK_NI_CNT_NACK_SENT       6u
#define CK_NI_CNT_WRITE_ERROR     7u
#define CK_NI_CNT_SEQ_GAP         8u
#define CK_NI_CNT_RX_TIMEOUT      9u
#define CK_NI_CNT_RTS_RECEIVED    10u
#define CK_NI_CNT_DATA_DROP       11u
#define CK_NI_CNT_CTS_DROP        12u

#define CK_PWR_CNT_LP_ENTRY       0u
#define CK_PWR_CNT_WAKE           1u
#define CK_PWR_CNT_WAKE_ERROR     2u

/* Register access on a memory-mapped base */
#define CK_REG(base, offset) (*(volatile uint32_t *)((uintptr_t)(base) + (offset)))

#endif
