#ifndef LBN_REGS_H
#define LBN_REGS_H

/* byte offsets on the APB port, or-ing LBN_REMOTE reaches the far die */
#define LBN_REMOTE                  0x8000u

#define LBN_ID                      0x0000u
#define LBN_ID_VALUE                0x4c424e44u
#define LBN_VERSION                 0x0004u
#define LBN_VERSION_VALUE           0x00010000u

#define LBN_LINK_STATUS             0x0008u
#define LBN_LINK_STATUS_LINK_UP     (1u << 0)
#define LBN_LINK_STATUS_TRAINING    (1u << 1)
#define LBN_LINK_STATUS_WIDTH_X8    (1u << 2)
#define LBN_LINK_STATUS_X8_UPPER    (1u << 3)
#define LBN_LINK_STATUS_SPARE_USED  (1u << 4)
#define LBN_LINK_STATUS_SPARE_FOR_SHIFT 8
#define LBN_LINK_STATUS_SPARE_FOR_MASK  (0x1fu << 8)

#define LBN_LANE_GOOD               0x000cu
#define LBN_LANE_GOOD_MASK          0x1ffffu
#define LBN_RETRAIN_COUNT           0x0010u
#define LBN_RETRAIN_COUNT_MASK      0xffffu

#define LBN_LINK_CTRL               0x0014u
#define LBN_LINK_CTRL_RETRAIN       (1u << 0)
#define LBN_COMMIT                  0x0018u
#define LBN_COMMIT_APPLY            (1u << 0)
#define LBN_COMMIT_STATUS           0x001cu
#define LBN_COMMIT_STATUS_PENDING   (1u << 0)

#define LBN_IRQ_STATUS              0x0020u
#define LBN_IRQ_ENABLE              0x0024u
#define LBN_IRQ_HOST_ERR(h)         (1u << (h))
#define LBN_IRQ_LINK_ERR            (1u << 4)
#define LBN_IRQ_LINK_DOWN           (1u << 5)
#define LBN_IRQ_MASK                0x3fu

#define LBN_FAR_RETRAIN_COUNT       0x0028u
#define LBN_FAR_RETRAIN_COUNT_MASK  0xffffu

#define LBN_LANE_ERR(n)             (0x0040u + 4u * (n))
#define LBN_LANE_ERR_MASK           0xffffu
#define LBN_NUM_LANES               17

#define LBN_CRC_ERR_COUNT           0x00a0u
#define LBN_SEQ_ERR_COUNT           0x00a4u
#define LBN_NAK_SENT_COUNT          0x00a8u
#define LBN_REPLAY_COUNT            0x00acu
#define LBN_RX_REPLAY_COUNT         0x00b0u
#define LBN_DUPLICATE_COUNT         0x00b4u

#define LBN_TRK_LOG_INFO            0x00c0u
#define LBN_TRK_LOG_INFO_HOST_MASK  0x3u
#define LBN_TRK_LOG_INFO_LATE       (1u << 4)
#define LBN_TRK_LOG_INFO_STRAY      (1u << 5)
#define LBN_TRK_LOG_INFO_VALID      (1u << 31)
#define LBN_TRK_LOG_HDR(n)          (0x00c4u + 4u * (n))

#define LBN_STARVE_BOUND            0x0100u
#define LBN_STARVE_BOUND_MASK       0xffffu
#define LBN_MAX_PAYLOAD             0x0104u
#define LBN_MAX_PAYLOAD_MASK        0x7u
#define LBN_ACK_COALESCE            0x0108u
#define LBN_ACK_TIMER               0x010cu
#define LBN_REPLAY_TIMER            0x0110u
#define LBN_CREDIT_REFRESH          0x0114u
#define LBN_CRC_RETRAIN_LIMIT       0x0118u
#define LBN_CRC_RETRAIN_LIMIT_MASK  0xffu
#define LBN_DRAIN_TIME              0x011cu
#define LBN_EXPIRED_LIMIT           0x0120u
#define LBN_EXPIRED_LIMIT_MASK      0x3ffu
/* test mode only, the completion timeout then runs 64 times faster */
#define LBN_TEST_CTRL               0x0124u
#define LBN_TEST_CTRL_TRK_TEST_TIME (1u << 0)
#define LBN_TIMER_MASK              0xffffu

/* per-host block */
#define LBN_NUM_HOSTS               4
#define LBN_HOST_BASE(h)            (0x0400u + 0x0100u * (h))

#define LBN_HOST_STATE(h)           (LBN_HOST_BASE(h) + 0x00u)
#define LBN_HOST_STATE_STATE_MASK   0x3u
#define LBN_HOST_STATE_DOWN         0u
#define LBN_HOST_STATE_UP           1u
#define LBN_HOST_STATE_QUIESCE      2u
#define LBN_HOST_STATE_DRAIN        3u
#define LBN_HOST_STATE_TUNNEL_UP    (1u << 4)
#define LBN_HOST_STATE_ING_ACCEPT   (1u << 5)
#define LBN_HOST_STATE_ING_FLUSH    (1u << 6)
#define LBN_HOST_STATE_EGR_FLUSH    (1u << 7)
#define LBN_HOST_STATE_STOP_CREDITS (1u << 8)
#define LBN_HOST_STATE_HOLD_SHIFT   9
#define LBN_HOST_STATE_HOLD_MASK    (0x7u << 9)
#define LBN_HOST_STATE_STOP_P_CREDITS (1u << 12)

/* setting QUIESCE is refused with PSLVERR unless HOST_STATE reads LBN_HOST_STATE_UP */
#define LBN_HOST_CTRL(h)            (LBN_HOST_BASE(h) + 0x04u)
#define LBN_HOST_CTRL_QUIESCE       (1u << 0)

#define LBN_LATE_BEAT_COUNT(h)      (LBN_HOST_BASE(h) + 0x08u)

#define LBN_MALFORMED_COUNT(h)      (LBN_HOST_BASE(h) + 0x10u)
#define LBN_POISONED_COUNT(h)       (LBN_HOST_BASE(h) + 0x14u)
#define LBN_FIREWALL_COUNT(h)       (LBN_HOST_BASE(h) + 0x18u)
#define LBN_UNSUPPORTED_COUNT(h)    (LBN_HOST_BASE(h) + 0x1cu)
#define LBN_LATE_CPL_COUNT(h)       (LBN_HOST_BASE(h) + 0x20u)
#define LBN_STRAY_CPL_COUNT(h)      (LBN_HOST_BASE(h) + 0x24u)
#define LBN_TIMEOUT_COUNT(h)        (LBN_HOST_BASE(h) + 0x28u)
#define LBN_HOST_COUNT_MASK         0xffffu

#define LBN_ING_LOG_INFO(h)         (LBN_HOST_BASE(h) + 0x2cu)
#define LBN_ING_LOG_INFO_MALFORMED  (1u << 0)
#define LBN_ING_LOG_INFO_POISONED   (1u << 1)
#define LBN_ING_LOG_INFO_FIREWALL   (1u << 2)
#define LBN_ING_LOG_INFO_UNSUPPORTED (1u << 3)
#define LBN_ING_LOG_INFO_VALID      (1u << 31)
#define LBN_ING_LOG_HDR(h, n)       (LBN_HOST_BASE(h) + 0x30u + 4u * (n))

#define LBN_DRR_QUANTUM(h)          (LBN_HOST_BASE(h) + 0x40u)
#define LBN_DRR_QUANTUM_MASK        0xfffu
#define LBN_CPL_TIMEOUT(h)          (LBN_HOST_BASE(h) + 0x44u)
#define LBN_CPL_TIMEOUT_MASK        0x3ffffu

#define LBN_FW_CTRL(h)              (LBN_HOST_BASE(h) + 0x50u)
#define LBN_FW_CTRL_ENABLE          (1u << 0)
#define LBN_FW_CTRL_WINDOW(w)       (1u << (1 + (w)))
#define LBN_FW_RID(h)               (LBN_HOST_BASE(h) + 0x54u)
#define LBN_FW_RID_LO_SHIFT         0
#define LBN_FW_RID_LO_MASK          0xffffu
#define LBN_FW_RID_HI_SHIFT         16
#define LBN_FW_RID_HI_MASK          (0xffffu << 16)
#define LBN_FW_BASE_LO(h, w)        (LBN_HOST_BASE(h) + 0x60u + 0x10u * (w))
#define LBN_FW_BASE_HI(h, w)        (LBN_HOST_BASE(h) + 0x64u + 0x10u * (w))
#define LBN_FW_LIMIT_LO(h, w)       (LBN_HOST_BASE(h) + 0x68u + 0x10u * (w))
#define LBN_FW_LIMIT_HI(h, w)       (LBN_HOST_BASE(h) + 0x6cu + 0x10u * (w))

/* ring partitions, class 0 = P, 1 = NP, 2 = Cpl */
#define LBN_ING_RING(h, c)          (LBN_HOST_BASE(h) + 0x80u + 4u * (c))
#define LBN_EGR_RING(h, c)          (LBN_HOST_BASE(h) + 0x8cu + 4u * (c))
#define LBN_RING_HDR_SHIFT          0
#define LBN_RING_HDR_MASK           0x3ffu
#define LBN_RING_DATA_SHIFT         16
#define LBN_RING_DATA_MASK          (0x7ffu << 16)
#define LBN_RING_HDR_MIN            1u
#define LBN_RING_DATA_MIN           4u
#define LBN_RING_DATA_STEP          4u
/* EGR_RING_CPL only */
#define LBN_EGR_RING_CPL_HDR_MIN    193u
#define LBN_EGR_RING_CPL_DATA_MIN   256u

#endif
