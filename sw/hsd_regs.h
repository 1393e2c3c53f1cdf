/* ============================================================================
 * hsd_regs.h : register offsets and fields for software
 * ============================================================================
 */

#ifndef HSD_REGS_H
#define HSD_REGS_H

/* ----------------------------------------------------------------------------
 * Address space
 * ----------------------------------------------------------------------------
 */
#define HSD_REMOTE_WINDOW          0x8000u

/* ----------------------------------------------------------------------------
 * Register offsets
 * ----------------------------------------------------------------------------
 */
#define HSD_ID                     0x0000u
#define HSD_VERSION                0x0004u
#define HSD_CTRL                   0x0008u
#define HSD_CRC_BURST              0x000Cu
#define HSD_TIMERS                 0x0010u
#define HSD_SB_CFG                 0x0014u
#define HSD_EYE_CFG                0x0018u
#define HSD_WRR_WEIGHT             0x001Cu
#define HSD_LINK_STATUS            0x0020u
#define HSD_IRQ_STATUS             0x0024u
#define HSD_IRQ_ENABLE             0x0028u
#define HSD_TX_MAP(n)              ((n) < 4u ? 0x0030u + 4u * (n) : 0x0260u + 4u * (n))
#define HSD_RX_MAP(n)              ((n) < 4u ? 0x0040u + 4u * (n) : 0x0270u + 4u * (n))
#define HSD_CRED_AVAIL(cls)        (0x0060u + 4u * (cls))
#define HSD_LANE_STATUS(lane)      ((lane) < 18u ? 0x0100u + 8u * (lane) : 0x0270u + 8u * (lane))
#define HSD_LANE_EYE(lane)         ((lane) < 18u ? 0x0104u + 8u * (lane) : 0x0274u + 8u * (lane))
#define HSD_LANE_MOVE(lane)        ((lane) < 18u ? 0x0190u + 4u * (lane) : 0x0348u + 4u * (lane))
#define HSD_PM_CTRL                0x01E0u
#define HSD_PM_ENTRY               0x01E4u
#define HSD_PM_TIMERS              0x01E8u
#define HSD_PM_STATUS              0x01ECu
#define HSD_FEC_CTRL               0x0208u
#define HSD_FEC_STATUS             0x020Cu
#define HSD_LINK_WIDTH             0x0260u
#define HSD_MODULE_SKEW            0x0264u
#define HSD_FEC_PARITY1            0x0268u

/* Counters, cleared by a read */
#define HSD_CNT_CRC_ERR            0x0080u
#define HSD_CNT_PROTO_ERR          0x0084u
#define HSD_CNT_MARKER_MISS        0x0088u
#define HSD_CNT_NAK_SENT           0x008Cu
#define HSD_CNT_NAK_RCVD           0x0090u
#define HSD_CNT_REPLAY             0x0094u
#define HSD_CNT_REPLAY_TIMEOUT     0x0098u
#define HSD_CNT_RETRAIN            0x009Cu
#define HSD_CNT_TRAIN_FAIL         0x00A0u
#define HSD_CNT_LINK_DOWN          0x00A4u
#define HSD_CNT_SB_CRC_ERR         0x00A8u
#define HSD_CNT_SB_RETRY           0x00ACu
#define HSD_CNT_SB_GIVE_UP         0x00B0u
#define HSD_CNT_AXI_DISCARD        0x00B4u
#define HSD_CNT_MSG_DISCARD        0x00B8u
#define HSD_CNT_STREAM_DISCARD     0x00BCu
#define HSD_CNT_SEL_NAK_SENT       0x00C0u
#define HSD_CNT_SEL_NAK_RCVD       0x00C4u
#define HSD_CNT_RETRANSMIT         0x00C8u
#define HSD_CNT_FALLBACK           0x00CCu
#define HSD_CNT_UNACK_FLITS        0x00D0u
#define HSD_CNT_MSG_TX_DISCARD(c)  (0x00D4u + 4u * (c))
#define HSD_CNT_MSG_RX_DISCARD(c)  (0x00E4u + 4u * (c))
#define HSD_CNT_STREAM_TX_DISCARD  0x00F4u
#define HSD_CNT_STREAM_RX_DISCARD  0x00F8u
#define HSD_CNT_PM_ENTRIES         0x01F0u
#define HSD_CNT_PM_EXITS           0x01F4u
#define HSD_CNT_PM_REFRESHES       0x01F8u
#define HSD_CNT_PM_FALSE_WAKES     0x01FCu
#define HSD_CNT_PM_EXIT_FAILS      0x0200u
#define HSD_CNT_PM_TX_IDLE_CYCLES  0x0204u
#define HSD_CNT_FEC_CORRECTED      0x0210u
#define HSD_CNT_FEC_UNCORRECTABLE  0x0214u
#define HSD_CNT_FEC_LANE(lane)     ((lane) < 18u ? 0x0218u + 4u * (lane) : 0x03B8u + 4u * (lane))

/* ----------------------------------------------------------------------------
 * Identification
 * ----------------------------------------------------------------------------
 */
#define HSD_ID_VALUE               0x48534432u
#define HSD_VERSION_VALUE          0x00010003u
#define HSD_VERSION_MAJOR(v)       (((v) >> 16) & 0xFFFFu)
#define HSD_VERSION_MINOR(v)       ((v) & 0xFFFFu)

/* ----------------------------------------------------------------------------
 * Control fields
 * ----------------------------------------------------------------------------
 */
#define HSD_CTRL_TRAIN_ENABLE      0x00000001u
#define HSD_CTRL_SW_RETRAIN        0x00000002u
#define HSD_CTRL_RETRAIN_LIMIT_SH  4
#define HSD_CTRL_RETRAIN_LIMIT_MSK 0x000000F0u
#define HSD_CTRL_SEL_ENABLE        0x00000100u

#define HSD_CRC_BURST_COUNT_SH     0
#define HSD_CRC_BURST_COUNT_MSK    0x0000000Fu
#define HSD_CRC_BURST_WINDOW_SH    8
#define HSD_CRC_BURST_WINDOW_MSK   0x0000FF00u

#define HSD_TIMERS_REPLAY_SH       0
#define HSD_TIMERS_REPLAY_MSK      0x00000FFFu
#define HSD_TIMERS_NAK_SH          16
#define HSD_TIMERS_NAK_MSK         0x03FF0000u

#define HSD_SB_CFG_TIMEOUT_SH      0
#define HSD_SB_CFG_TIMEOUT_MSK     0x0000FFFFu
#define HSD_SB_CFG_RETRY_SH        16
#define HSD_SB_CFG_RETRY_MSK       0x000F0000u

#define HSD_EYE_CFG_MIN_WIDTH_SH   0
#define HSD_EYE_CFG_MIN_WIDTH_MSK  0x0000007Fu

#define HSD_WRR_AXI_SH             0
#define HSD_WRR_MSG_SH             4
#define HSD_WRR_STREAM_SH          8
#define HSD_WRR_WEIGHT_MSK         0x0000000Fu

/* Low-power idle; exit lengths below 4 are used as 4 */
#define HSD_PM_CTRL_ENABLE         0x00000001u
#define HSD_PM_CTRL_BLOCKS_SH      4
#define HSD_PM_CTRL_BLOCKS_MSK     0x000000F0u
#define HSD_PM_CTRL_EXIT           0x00000100u

#define HSD_PM_ENTRY_TIME_SH       0
#define HSD_PM_ENTRY_TIME_MSK      0x0000FFFFu

#define HSD_PM_TIMERS_REFRESH_SH   0
#define HSD_PM_TIMERS_REFRESH_MSK  0x0000FFFFu
#define HSD_PM_TIMERS_STAY_SH      16
#define HSD_PM_TIMERS_STAY_MSK     0xFFFF0000u

/* Lane FEC; the mismatch limit in use is FEC_LIMIT while REQUEST is set */
#define HSD_FEC_CTRL_REQUEST       0x00000001u
#define HSD_FEC_CTRL_LIMIT_SH      8
#define HSD_FEC_CTRL_LIMIT_MSK     0x00000F00u
#define HSD_FEC_CTRL_FEC_LIMIT_SH  12
#define HSD_FEC_CTRL_FEC_LIMIT_MSK 0x0000F000u

/* ----------------------------------------------------------------------------
 * Status fields
 * ----------------------------------------------------------------------------
 */
#define HSD_LINK_STATE_MSK         0x0000000Fu
#define HSD_LINK_UP                0x00000010u
#define HSD_LINK_TX_HALF           0x00000020u
#define HSD_LINK_RX_HALF           0x00000040u
#define HSD_LINK_RETRAIN_CAUSE(v)  (((v) >> 8) & 0xFu)
#define HSD_LINK_SEL_MODE          0x00001000u

#define HSD_CAUSE_NONE             0u
#define HSD_CAUSE_CRC_BURST        1u
#define HSD_CAUSE_LOST_LOCK        2u
#define HSD_CAUSE_EYE_EDGE         3u
#define HSD_CAUSE_REPLAY_TIMEOUT   4u
#define HSD_CAUSE_NO_FRAMING       5u
#define HSD_CAUSE_SOFTWARE         6u
#define HSD_CAUSE_PARTNER          7u
#define HSD_CAUSE_MOVE_FAIL        8u
#define HSD_CAUSE_IDLE_EXIT        9u

#define HSD_STATE_RESET            0u
#define HSD_STATE_SB_HELLO         1u
#define HSD_STATE_CLK_CHECK        2u
#define HSD_STATE_DLL_TRAIN        3u
#define HSD_STATE_ALIGN            4u
#define HSD_STATE_REPAIR           5u
#define HSD_STATE_PARAM            6u
#define HSD_STATE_ACTIVE           7u
#define HSD_STATE_RETRAIN          8u

/* Lane map: logical lane l is in byte l % 4 of map register l / 4 */
#define HSD_MAP_LANE(v, k)         (((v) >> (8 * (k))) & 0x1Fu)
#define HSD_MAP_MODULE(v, k)       (((v) >> (8 * (k) + 5)) & 0x1u)

#define HSD_CLS_AXI_WR             0u
#define HSD_CLS_AXI_RD             1u
#define HSD_CLS_MSG(c)             (2u + (c))
#define HSD_CLS_STREAM             6u
#define HSD_CRED_AVAIL_MSK         0x00001FFFu

#define HSD_LANE_CLK_GOOD          0x00000001u
#define HSD_LANE_EYE_PASS          0x00000002u
#define HSD_LANE_LOCKED            0x00000004u
#define HSD_LANE_DESKEWED          0x00000008u
#define HSD_LANE_DATA_CODE(v)      (((v) >> 8) & 0x7Fu)
#define HSD_LANE_MON_CODE(v)       (((v) >> 16) & 0x7Fu)

#define HSD_EYE_LO(v)              ((v) & 0x7Fu)
#define HSD_EYE_HI(v)              (((v) >> 8) & 0x7Fu)
#define HSD_EYE_WIDTH(v)           (((v) >> 16) & 0x7Fu)

/* Eye-copy moves, both fields cleared by a read */
#define HSD_LANE_MOVES(v)          ((v) & 0xFFFFu)
#define HSD_LANE_MOVE_FAIL(v)      (((v) >> 16) & 0xFFFFu)

/* Low-power idle status */
#define HSD_PM_TX_STATE(v)         ((v) & 0x7u)
#define HSD_PM_RX_STATE(v)         (((v) >> 4) & 0x7u)
#define HSD_PM_EXIT_CAUSE(v)       (((v) >> 8) & 0x7u)
#define HSD_PM_PARTNER_SUPPORT     0x00001000u
#define HSD_PM_PARTNER_BLOCKS(v)   (((v) >> 16) & 0xFu)
#define HSD_PM_HOLD                0x00100000u
#define HSD_PM_PARTNER_HOLD        0x00200000u
#define HSD_PM_HOLD_URGENT         0x00400000u

#define HSD_PM_TX_ACTIVE           0u
#define HSD_PM_TX_ENTRY            1u
#define HSD_PM_TX_IDLE             2u
#define HSD_PM_TX_EXIT             3u
#define HSD_PM_TX_STAY             4u

#define HSD_PM_RX_ACTIVE           0u
#define HSD_PM_RX_IDLE             1u
#define HSD_PM_RX_WAKE             2u
#define HSD_PM_RX_FRAME            3u

#define HSD_PM_EXIT_NONE           0u
#define HSD_PM_EXIT_CHUNK          1u
#define HSD_PM_EXIT_REPLAY         2u
#define HSD_PM_EXIT_ACK_NAK        3u
#define HSD_PM_EXIT_CREDIT         4u
#define HSD_PM_EXIT_REFRESH        5u
#define HSD_PM_EXIT_SOFTWARE       6u
#define HSD_PM_EXIT_HOLD           7u

/* Lane FEC status; a parity lane of 31 means no FEC in that direction */
#define HSD_FEC_TX_ON              0x00000001u
#define HSD_FEC_RX_ON              0x00000002u
#define HSD_FEC_PARTNER_REQUEST    0x00000004u
#define HSD_FEC_TX_PARITY(v)       (((v) >> 8) & 0x1Fu)
#define HSD_FEC_RX_PARITY(v)       (((v) >> 16) & 0x1Fu)
/* Bonded link; FEC_PARITY1 takes the field macros of FEC_STATUS */
#define HSD_WIDTH_TX_LANES(v)      ((v) & 0x3Fu)
#define HSD_WIDTH_RX_LANES(v)      (((v) >> 8) & 0x3Fu)
#define HSD_WIDTH_TX_MODULES(v)    (((v) >> 16) & 0x3u)
#define HSD_WIDTH_RX_MODULES(v)    (((v) >> 20) & 0x3u)
#define HSD_WIDTH_BUILD_MODULES(v) (((v) >> 24) & 0x3u)
#define HSD_SKEW_WORDS(v)          ((int)((v) & 0x7FFu) - (int)((v) & 0x800u))
#define HSD_SKEW_VALID             0x00010000u
#define HSD_SKEW_APART             0x00020000u

/* ----------------------------------------------------------------------------
 * Interrupts
 * ----------------------------------------------------------------------------
 */
#define HSD_IRQ_LINK_UP            0x00000001u
#define HSD_IRQ_LINK_DOWN          0x00000002u
#define HSD_IRQ_RETRAIN            0x00000004u
#define HSD_IRQ_TRAIN_FAIL         0x00000008u
#define HSD_IRQ_CRC_ERR            0x00000010u
#define HSD_IRQ_SB_GIVE_UP         0x00000020u
#define HSD_IRQ_REPLAY             0x00000040u
#define HSD_IRQ_LANE_FAIL          0x00000080u
#define HSD_IRQ_ALL                0x000000FFu

#endif /* HSD_REGS_H */
