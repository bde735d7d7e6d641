#ifndef AG_REGS_H
#define AG_REGS_H

#include <stdint.h>

/* Byte offsets on the APB port. Every register is 32 bits wide. */
#define AG_REG_CTRL             0x000u
#define AG_REG_STATUS           0x004u
#define AG_REG_LANE_TX          0x008u
#define AG_REG_LANE_RX          0x00Cu
#define AG_REG_RTT              0x010u
#define AG_REG_ERR_STATUS       0x014u
#define AG_REG_INT_STATUS       0x018u
#define AG_REG_INT_ENABLE       0x01Cu
#define AG_REG_DET_N            0x020u
#define AG_REG_STREAM_SHARE     0x024u
#define AG_REG_TRAINED_MIN      0x028u
#define AG_REG_AM_INTERVAL      0x030u
#define AG_REG_PATTERN_WORDS    0x034u
#define AG_REG_CRC_THRESH       0x038u
#define AG_REG_MARKER_THRESH    0x03Cu
#define AG_REG_TRAIN_TIMEOUT    0x040u
#define AG_REG_BACKOFF          0x044u
#define AG_REG_COLD_AFTER       0x048u
#define AG_REG_REPLAY_TIMEOUT   0x04Cu
#define AG_REG_NAK_TIMER        0x0F0u
#define AG_REG_WEIGHT0          0x050u
#define AG_REG_WEIGHT1          0x054u
#define AG_REG_CNT_CRC          0x100u
#define AG_REG_CNT_RETRAIN      0x104u
#define AG_REG_CNT_TRAIN_FAIL   0x108u
#define AG_REG_CNT_NAK          0x10Cu
#define AG_REG_CNT_REPLAY       0x110u
#define AG_REG_CNT_TIMEOUT      0x114u
#define AG_REG_CNT_LATE         0x118u
#define AG_REG_CNT_DROPPED      0x11Cu
#define AG_REG_CNT_ABORTED      0x120u
#define AG_REG_CNT_COH_LOST     0x124u
#define AG_REG_CNT_SB_DROP      0x128u
#define AG_REG_CNT_REPLAY_RETRAIN 0x12Cu
#define AG_REG_CNT_MARKER(p)    (0x140u + 4u * (uint32_t)(p))
#define AG_REG_CNT_AXI_SLVERR   0x188u
#define AG_REG_CNT_AXI_WFILL    0x18Cu
#define AG_REG_CNT_AXI_RESP_DROP 0x190u
#define AG_REG_TIME_LO          0x200u
#define AG_REG_TIME_HI          0x204u
#define AG_REG_MBOX_TX_LO       0x210u
#define AG_REG_MBOX_TX_HI       0x214u
#define AG_REG_MBOX_RX_LO       0x218u
#define AG_REG_MBOX_RX_HI       0x21Cu
#define AG_REG_MBOX_STATUS      0x220u
#define AG_REG_HEAD_CREDIT(c)   (0x300u + 16u * (uint32_t)(c))
#define AG_REG_DATA_CREDIT(c)   (0x304u + 16u * (uint32_t)(c))
#define AG_REG_HEAD_ACTIVE(c)   (0x308u + 16u * (uint32_t)(c))
#define AG_REG_DATA_ACTIVE(c)   (0x30Cu + 16u * (uint32_t)(c))
#define AG_REG_POOL             0x390u
#define AG_REG_POOL_ACTIVE      0x394u
#define AG_REG_DATA_USED        0x398u
#define AG_REG_HEAD_MIRROR(c)   (0x400u + 8u * (uint32_t)(c))
#define AG_REG_DATA_MIRROR(c)   (0x404u + 8u * (uint32_t)(c))
#define AG_REG_POOL_MIRROR      0x448u
#define AG_REG_ID               0xFFCu

#define AG_NUM_CLASSES          9u
#define AG_NUM_LANES            18u
#define AG_ID_VALUE             0x41470100u

/* CTRL */
#define AG_CTRL_LINK_EN         (1u << 0)
#define AG_CTRL_RETRAIN         (1u << 1)
#define AG_CTRL_MAX_WIDTH_SHIFT 2u
#define AG_CTRL_MAX_WIDTH_MASK  (3u << 2)
#define AG_CTRL_DET_MODE        (1u << 4)
#define AG_CTRL_TIME_MASTER     (1u << 5)
#define AG_CTRL_SYNC            (1u << 6)
#define AG_CTRL_AXI_EN          (1u << 8)
#define AG_CTRL_STREAM_EN       (1u << 9)
#define AG_CTRL_COH_EN          (1u << 10)
#define AG_CTRL_RESET           0x00000709u

#define AG_WIDTH_X4             0u
#define AG_WIDTH_X8             1u
#define AG_WIDTH_X16            2u

/* STATUS */
#define AG_STATUS_STATE_MASK    0xFu
#define AG_STATUS_WIDTH_SHIFT   4u
#define AG_STATUS_WIDTH_MASK    (3u << 4)
#define AG_STATUS_UP            (1u << 6)
#define AG_STATUS_COLD          (1u << 7)
#define AG_STATUS_REVERSED      (1u << 8)
#define AG_STATUS_CREDIT_PEND   (1u << 9)
#define AG_STATUS_LOCKED        (1u << 10)
#define AG_STATUS_AXI_DOWN      (1u << 11)
#define AG_STATUS_SYNCED        (1u << 12)
#define AG_STATUS_DET_OPEN      (1u << 13)
#define AG_STATUS_RXBUF_SHIFT   16u
#define AG_STATUS_RXBUF_MASK    (0x1FFu << 16)

#define AG_LS_DISABLED          0u
#define AG_LS_RESET             1u
#define AG_LS_REQUEST           2u
#define AG_LS_PATTERN           3u
#define AG_LS_RESULT            4u
#define AG_LS_ALIGN             5u
#define AG_LS_PING              6u
#define AG_LS_LINKUP            7u
#define AG_LS_UP                8u
#define AG_LS_BACKOFF           9u

/* RTT */
#define AG_RTT_FLIT_MASK        0xFFFFu
#define AG_RTT_ONE_WAY_SHIFT    16u

/* ERR_STATUS, write one to clear */
#define AG_ERR_TRAIN_FAIL       (1u << 0)
#define AG_ERR_RXBUF_OVERFLOW   (1u << 1)
#define AG_ERR_SB_DROP          (1u << 2)
#define AG_ERR_STREAM_DROP      (1u << 3)
#define AG_ERR_STREAM_ABORT     (1u << 4)
#define AG_ERR_COH_LOST         (1u << 5)
#define AG_ERR_AXI_ABORT        (1u << 6)
#define AG_ERR_DET_REFUSED      (1u << 7)
#define AG_ERR_DET_MIN          (1u << 8)

/* INT_STATUS (write one to clear) and INT_ENABLE */
#define AG_INT_LINK_UP          (1u << 0)
#define AG_INT_LINK_DOWN        (1u << 1)
#define AG_INT_TRAIN_FAIL       (1u << 2)
#define AG_INT_RETRAIN          (1u << 3)
#define AG_INT_MBOX_RX          (1u << 4)
#define AG_INT_MBOX_TX_DONE     (1u << 5)
#define AG_INT_ERROR            (1u << 6)

/* DET_N and STREAM_SHARE. A refused write keeps the old value and sets AG_ERR_DET_REFUSED. */
#define AG_DET_N_MASK           0x7Fu
#define AG_DET_N_MIN            24u
#define AG_DET_N_MAX            64u
#define AG_STREAM_SHARE_MASK    0x3u

/* PATTERN_WORDS and CRC_THRESH */
#define AG_PATTERN_WORDS_MASK   0xFFFFu
#define AG_PATTERN_ERR_SHIFT    16u
#define AG_CRC_WINDOW_MASK      0xFFFFu
#define AG_CRC_THRESH_SHIFT     16u

/* REPLAY_TIMEOUT */
#define AG_REPLAY_TIMEOUT_MASK  0xFFFFu
#define AG_REPLAY_LIMIT_SHIFT   16u
#define AG_REPLAY_LIMIT_MASK    (0xFFu << 16)

/* WEIGHT0 holds classes 0 to 7, four bits each, WEIGHT1 class 8 */
#define AG_WEIGHT_SHIFT(c)      (4u * ((uint32_t)(c) & 7u))

/* HEAD_CREDIT(c), DATA_CREDIT(c) and POOL hold pending values, the ACTIVE registers what is advertised.
   Counts are 9 bits, 0 to 256. Data fields of classes 0, 2 and 4 read as zero. */
#define AG_CREDIT_RESERVED_MASK 0x1FFu
#define AG_CREDIT_CAP_SHIFT     16u
#define AG_CREDIT_CAP_MASK      (0x1FFu << 16)
#define AG_POOL_HEAD_MASK       0x1FFu
#define AG_POOL_DATA_SHIFT      16u
#define AG_POOL_DATA_MASK       (0x1FFu << 16)
#define AG_DATA_CLASSES         0x1EAu

/* HEAD_MIRROR(c), DATA_MIRROR(c) and POOL_MIRROR show the mirror of the peer's stores, read only */
#define AG_MIRROR_FREE_MASK     0x1FFu
#define AG_MIRROR_SHARED_SHIFT  16u
#define AG_MIRROR_SHARED_MASK   (0x1FFu << 16)
#define AG_POOL_MIRROR_HEAD_MASK  0x1FFu
#define AG_POOL_MIRROR_DATA_SHIFT 16u
#define AG_POOL_MIRROR_DATA_MASK  (0x1FFu << 16)

/* MBOX_STATUS */
#define AG_MBOX_RX_VALID        (1u << 0)
#define AG_MBOX_RX_OVERRUN      (1u << 1)
#define AG_MBOX_TX_BUSY         (1u << 2)
#define AG_MBOX_HI_MASK         0xFFFFFu

/* Reset values of the configuration registers */
#define AG_AM_INTERVAL_RESET    4096u
#define AG_PATTERN_WORDS_RESET  0x00020200u
#define AG_CRC_THRESH_RESET     0x00081000u
#define AG_MARKER_THRESH_RESET  4u
#define AG_TRAIN_TIMEOUT_RESET  20000u
#define AG_BACKOFF_RESET        2000u
#define AG_COLD_AFTER_RESET     3u
#define AG_REPLAY_TIMEOUT_RESET 0x00080400u
#define AG_NAK_TIMER_RESET      256u
#define AG_DET_N_RESET          64u
#define AG_STREAM_SHARE_RESET   2u
#define AG_WEIGHT0_RESET        0x11111111u
#define AG_WEIGHT1_RESET        0x1u
#define AG_HEAD_CREDIT_RESET    0x008C0004u
#define AG_DATA_CREDIT_RESET    0x006C0004u
#define AG_POOL_RESET           0x00E800DCu

#endif
