/* Berehynia-LL link registers */

#ifndef BRY_REGS_H
#define BRY_REGS_H

/* Register offsets */
#define BRY_CTRL                    0x000u
#define BRY_STATUS                  0x004u
#define BRY_RETRAIN_THRESH          0x010u
#define BRY_RETRAIN_LIMIT           0x014u
#define BRY_RECOVER_FLITS           0x018u
#define BRY_TRAIN_TIMEOUT           0x01Cu
#define BRY_ALIGN_TIMEOUT           0x020u
#define BRY_SILENCE_TIMEOUT         0x024u
#define BRY_REPLAY_TIMEOUT          0x028u
#define BRY_NAK_HOLDOFF             0x02Cu
#define BRY_RESP_WEIGHT             0x030u
#define BRY_ERR_CNT                 0x040u
#define BRY_CNT_CORRECTED           0x044u
#define BRY_CNT_BAD_FLIT            0x048u
#define BRY_CNT_NAK_TX              0x04Cu
#define BRY_CNT_NAK_RX              0x050u
#define BRY_CNT_RESEND              0x054u
#define BRY_CNT_FULL_RESEND         0x058u
#define BRY_CNT_RETRAIN             0x05Cu
#define BRY_CNT_LINK_FAIL           0x060u
#define BRY_CNT_PEER_RESET          0x064u
#define BRY_CNT_PROTO_ERR           0x068u
#define BRY_CNT_ILLEGAL_BURST       0x06Cu

/* CTRL */
#define BRY_CTRL_TRAIN_EN_SHIFT     0u
#define BRY_CTRL_TRAIN_EN_MASK      0x00000001u

/* STATUS */
#define BRY_STATUS_LINK_UP_SHIFT    0u
#define BRY_STATUS_LINK_UP_MASK     0x00000001u
#define BRY_STATUS_FAILED_SHIFT     1u
#define BRY_STATUS_FAILED_MASK      0x00000002u
#define BRY_STATUS_LSM_STATE_SHIFT  2u
#define BRY_STATUS_LSM_STATE_MASK   0x0000001Cu
#define BRY_STATUS_HS_STATE_SHIFT   5u
#define BRY_STATUS_HS_STATE_MASK    0x00000060u
#define BRY_STATUS_EVER_UP_SHIFT    7u
#define BRY_STATUS_EVER_UP_MASK     0x00000080u

/* STATUS.LSM_STATE values */
#define BRY_LSM_DISABLED            0u
#define BRY_LSM_TRAIN               1u
#define BRY_LSM_ALIGN               2u
#define BRY_LSM_UP                  3u
#define BRY_LSM_FAILED              4u

/* STATUS.HS_STATE values */
#define BRY_HS_FRESH                0u
#define BRY_HS_SYNC                 1u
#define BRY_HS_RUN                  2u

/* Settings fields, all at bit 0 */
#define BRY_RETRAIN_THRESH_MASK     0x000000FFu
#define BRY_RETRAIN_LIMIT_MASK      0x000000FFu
#define BRY_RECOVER_FLITS_MASK      0x0000FFFFu
#define BRY_TRAIN_TIMEOUT_MASK      0x000FFFFFu
#define BRY_ALIGN_TIMEOUT_MASK      0x0000FFFFu
#define BRY_SILENCE_TIMEOUT_MASK    0x0000FFFFu
#define BRY_REPLAY_TIMEOUT_MASK     0x0000FFFFu
#define BRY_NAK_HOLDOFF_MASK        0x00000FFFu
#define BRY_RESP_WEIGHT_MASK        0x0000000Fu

/* Reset values */
#define BRY_CTRL_RESET              0x00000000u
#define BRY_STATUS_RESET            0x00000000u
#define BRY_RETRAIN_THRESH_RESET    4u
#define BRY_RETRAIN_LIMIT_RESET     3u
#define BRY_RECOVER_FLITS_RESET     64u
#define BRY_TRAIN_TIMEOUT_RESET     32768u
#define BRY_ALIGN_TIMEOUT_RESET     2048u
#define BRY_SILENCE_TIMEOUT_RESET   4096u
#define BRY_REPLAY_TIMEOUT_RESET    1024u
#define BRY_NAK_HOLDOFF_RESET       256u
#define BRY_RESP_WEIGHT_RESET       4u
#define BRY_ERR_CNT_RESET           0u
#define BRY_CNT_CORRECTED_RESET     0u
#define BRY_CNT_BAD_FLIT_RESET      0u
#define BRY_CNT_NAK_TX_RESET        0u
#define BRY_CNT_NAK_RX_RESET        0u
#define BRY_CNT_RESEND_RESET        0u
#define BRY_CNT_FULL_RESEND_RESET   0u
#define BRY_CNT_RETRAIN_RESET       0u
#define BRY_CNT_LINK_FAIL_RESET     0u
#define BRY_CNT_PEER_RESET_RESET    0u
#define BRY_CNT_PROTO_ERR_RESET     0u
#define BRY_CNT_ILLEGAL_BURST_RESET 0u

#endif
