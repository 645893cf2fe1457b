/* Goatsbeard-TTC register map as software sees it */
#ifndef GB_TTC_REGS_H
#define GB_TTC_REGS_H

#ifdef __cplusplus
extern "C" {
#endif

/* global block */
#define GB_TTC_ID                0x000u
#define GB_TTC_BUILD             0x004u
#define GB_TTC_IF_FCW            0x008u
#define GB_TTC_CODE_FCW          0x00Cu
#define GB_TTC_IRQ_STATUS        0x010u
#define GB_TTC_IRQ_ENABLE        0x014u
#define GB_TTC_DMA_CTRL          0x020u
#define GB_TTC_DMA_STATUS        0x024u

#define GB_TTC_ID_VALUE          0x47425454u
#define GB_TTC_IF_FCW_RST        0x4A800000u
#define GB_TTC_CODE_FCW_RST      0x09973333u
#define GB_TTC_IRQ_ENABLE_MASK   0x00FFFFFFu

/* BUILD fields */
#define GB_TTC_BUILD_NCH_LSB     0
#define GB_TTC_BUILD_NCH_MASK    0x00000003u
#define GB_TTC_BUILD_WEAK_EN     (1u << 4)
#define GB_TTC_BUILD_REV_LSB     8
#define GB_TTC_BUILD_REV_MASK    0x0000FF00u
#define GB_TTC_BUILD_REVISION    1u
#define GB_TTC_BUILD_LARGE       0x00000112u
#define GB_TTC_BUILD_SMALL       0x00000101u

/* DMA control and status */
#define GB_TTC_DMA_CTRL_ENABLE   (1u << 0)
#define GB_TTC_DMA_CTRL_STOP     (1u << 1)
#define GB_TTC_DMA_CTRL_MASK     0x00000003u
#define GB_TTC_DMA_STATUS_IDLE   (1u << 0)
#define GB_TTC_DMA_STATUS_HALT_LSB 4
#define GB_TTC_DMA_STATUS_HALT(r) (1u << (4 + (r)))

/* DMA rings: channel 0 frames, channel 1 frames, measurement records */
#define GB_TTC_RING_CH0          0u
#define GB_TTC_RING_CH1          1u
#define GB_TTC_RING_MEAS         2u
#define GB_TTC_RING_COUNT        3u
#define GB_TTC_RING_BASE0        0x040u
#define GB_TTC_RING_STRIDE       0x010u
#define GB_TTC_RING_BASE_OFS     0x0u
#define GB_TTC_RING_SIZE_OFS     0x4u
#define GB_TTC_RING_WPTR_OFS     0x8u
#define GB_TTC_RING_RPTR_OFS     0xCu
#define GB_TTC_RING_BASE(r)      (GB_TTC_RING_BASE0 + (r) * GB_TTC_RING_STRIDE + GB_TTC_RING_BASE_OFS)
#define GB_TTC_RING_SIZE(r)      (GB_TTC_RING_BASE0 + (r) * GB_TTC_RING_STRIDE + GB_TTC_RING_SIZE_OFS)
#define GB_TTC_RING_WPTR(r)      (GB_TTC_RING_BASE0 + (r) * GB_TTC_RING_STRIDE + GB_TTC_RING_WPTR_OFS)
#define GB_TTC_RING_RPTR(r)      (GB_TTC_RING_BASE0 + (r) * GB_TTC_RING_STRIDE + GB_TTC_RING_RPTR_OFS)
#define GB_TTC_RING_DROP0        0x070u
#define GB_TTC_RING_DROP(r)      (GB_TTC_RING_DROP0 + (r) * 4u)

/* interrupt sources, eight per channel then global ones */
#define GB_TTC_IRQ_W             24
#define GB_TTC_IRQ_CH_STRIDE     8
#define GB_TTC_IRQ_FRAME         0
#define GB_TTC_IRQ_TRACK         1
#define GB_TTC_IRQ_LOCK_LOSS     2
#define GB_TTC_IRQ_SEARCH_FAIL   3
#define GB_TTC_IRQ_HOLDOFF       4
#define GB_TTC_IRQ_DROP          5
#define GB_TTC_IRQ_RING_ERROR    6
#define GB_TTC_IRQ_SRST_DONE     7
#define GB_TTC_IRQ_MEAS          16
#define GB_TTC_IRQ_MEAS_RING_ERROR 17
#define GB_TTC_IRQ_MEAS_DROP     18
#define GB_TTC_IRQ_DMA_IDLE      19
#define GB_TTC_IRQ_CH(c, src)    (1u << ((c) * GB_TTC_IRQ_CH_STRIDE + (src)))

/* channel blocks */
#define GB_TTC_CH_BASE0          0x100u
#define GB_TTC_CH_STRIDE         0x100u
#define GB_TTC_CH(c, ofs)        (GB_TTC_CH_BASE0 + (c) * GB_TTC_CH_STRIDE + (ofs))

#define GB_TTC_CH_CTRL           0x00u
#define GB_TTC_CH_STATUS         0x04u
#define GB_TTC_CH_SF             0x08u
#define GB_TTC_CH_SRCH           0x0Cu
#define GB_TTC_CH_THETA          0x10u
#define GB_TTC_CH_SRCH_CODE      0x14u
#define GB_TTC_CH_CODE_TAPS      0x18u
#define GB_TTC_CH_CODE_INIT      0x1Cu
#define GB_TTC_CH_FLL            0x20u
#define GB_TTC_CH_LOOP0          0x24u
#define GB_TTC_CH_LOOP1          0x28u
#define GB_TTC_CH_LOOP2          0x2Cu
#define GB_TTC_CH_AGC            0x30u
#define GB_TTC_CH_TRK            0x34u
#define GB_TTC_CH_LIMITS         0x38u
#define GB_TTC_CH_FRAME          0x3Cu
#define GB_TTC_CH_AOS            0x40u
#define GB_TTC_CH_DOPPLER        0x44u
#define GB_TTC_CH_CODE_RATE      0x48u
#define GB_TTC_CH_CODE_PHASE     0x4Cu
#define GB_TTC_CH_SRCH_RESULT    0x50u
#define GB_TTC_CH_DOP_CENTRE     0x54u
#define GB_TTC_CH_AGC_GAIN       0x58u
#define GB_TTC_CH_CNT_FRAMES     0x60u
#define GB_TTC_CH_CNT_CRC_FAIL   0x64u
#define GB_TTC_CH_CNT_HDR_FAIL   0x68u
#define GB_TTC_CH_CNT_DROP_SLOT  0x6Cu
#define GB_TTC_CH_CNT_DROP_LOCK  0x70u
#define GB_TTC_CH_CNT_DROP_FAIL  0x74u

/* CH_CTRL fields */
#define GB_TTC_CH_CTRL_ENABLE          (1u << 0)
#define GB_TTC_CH_CTRL_SRST            (1u << 1)
#define GB_TTC_CH_CTRL_COMMIT          (1u << 2)
#define GB_TTC_CH_CTRL_ACQ_SEL_LSB     4
#define GB_TTC_CH_CTRL_ACQ_SEL_MASK    0x00000030u
#define GB_TTC_CH_CTRL_WEAK_FALLBACK   (1u << 6)
#define GB_TTC_CH_CTRL_DELIVER_FAILED  (1u << 7)
#define GB_TTC_CH_CTRL_MASK            0x000000F3u
#define GB_TTC_CH_CTRL_RST             0x00000000u
#define GB_TTC_ACQ_SEL_LAST            0u
#define GB_TTC_ACQ_SEL_NSEG            1u
#define GB_TTC_ACQ_SEL_WEAK            2u

/* CH_STATUS fields */
#define GB_TTC_CH_STATUS_STATE_LSB      0
#define GB_TTC_CH_STATUS_STATE_MASK     0x00000007u
#define GB_TTC_CH_STATUS_SRST_ACK       (1u << 4)
#define GB_TTC_CH_STATUS_FREQ_LOCK      (1u << 5)
#define GB_TTC_CH_STATUS_CODE_LOCK      (1u << 6)
#define GB_TTC_CH_STATUS_CARR_LOCK      (1u << 7)
#define GB_TTC_CH_STATUS_COMMIT_PENDING (1u << 8)
#define GB_TTC_CH_STATUS_SEARCH_FAIL    (1u << 9)
#define GB_TTC_CH_STATUS_SYM_LOCK       (1u << 10)
#define GB_TTC_CH_STATUS_FRAME_LOCK     (1u << 11)
#define GB_TTC_CH_STATUS_POLARITY       (1u << 12)
#define GB_TTC_CH_STATUS_NODE_LOCK      (1u << 13)

/* sequencer states in CH_STATUS.STATE */
#define GB_TTC_SEQ_IDLE          0u
#define GB_TTC_SEQ_FREQ_ACQ      1u
#define GB_TTC_SEQ_CODE_SEARCH   2u
#define GB_TTC_SEQ_WEAK_SEARCH   3u
#define GB_TTC_SEQ_PULL_IN       4u
#define GB_TTC_SEQ_TRACK         5u
#define GB_TTC_SEQ_HOLDOFF       6u

/* shadowed channel registers, masks and reset values */
#define GB_TTC_CH_SF_MASK        0x00007FFFu
#define GB_TTC_CH_SF_RST         0x0000000Cu

#define GB_TTC_CH_SRCH_MASK      0x00FFFF37u
#define GB_TTC_CH_SRCH_RST       0x00082325u
#define GB_TTC_SRCH_NLOG2_LSB    0
#define GB_TTC_SRCH_KLOG2_LSB    4
#define GB_TTC_SRCH_DWELLS_LSB   8
#define GB_TTC_SRCH_ACCEPT_LSB   12
#define GB_TTC_SRCH_PASSES_LSB   16

#define GB_TTC_CH_THETA_MASK     0x0000FFFFu
#define GB_TTC_CH_THETA_RST      0x00004CCDu

#define GB_TTC_CH_SRCH_CODE_MASK 0x000003FFu
#define GB_TTC_CH_SRCH_CODE_RST  0x00000000u

#define GB_TTC_CH_FLL_MASK       0xFFFFFFFFu
#define GB_TTC_CH_FLL_RST        0x28083CC0u
#define GB_TTC_FLL_WEIGHT_LSB    0
#define GB_TTC_FLL_PEAK_LOG2_LSB 9
#define GB_TTC_FLL_LOCK_COUNT_LSB 12
#define GB_TTC_FLL_LOCK_BOUND_LSB 16
#define GB_TTC_FLL_UPDATE_LIMIT_LSB 24

#define GB_TTC_CH_LOOP0_MASK     0xFFFFFFFFu
#define GB_TTC_CH_LOOP0_RST      0x30440240u
#define GB_TTC_LOOP0_DLL_GAIN_LSB 0
#define GB_TTC_LOOP0_FLL_GAIN_LSB 12
#define GB_TTC_LOOP0_DUMP_SHIFT_LSB 24
#define GB_TTC_LOOP0_DUMPS_LOG2_LSB 28
#define GB_TTC_LOOP0_FLL_TRACK   (1u << 31)
#define GB_TTC_LOOP_GAIN_MASK    0x00000FFFu
#define GB_TTC_LOOP_GAIN_MANT_W  8
#define GB_TTC_LOOP_GAIN_EXP_W   4

#define GB_TTC_CH_LOOP1_MASK     0x1FFFFFFFu
#define GB_TTC_CH_LOOP1_RST      0x08440880u
#define GB_TTC_LOOP1_PLL_GAIN_P_LSB 0
#define GB_TTC_LOOP1_PLL_GAIN_I_LSB 12
#define GB_TTC_LOOP1_ERR_SHIFT_LSB 24

#define GB_TTC_CH_LOOP2_MASK     0xFFFFFFFFu
#define GB_TTC_CH_LOOP2_RST      0x73C85B6Cu
#define GB_TTC_LOOP2_AID_RATIO_LSB 0
#define GB_TTC_LOOP2_CODE_LOCK_TH_LSB 16
#define GB_TTC_LOOP2_CARR_LOCK_TH_LSB 20
#define GB_TTC_LOOP2_LOCK_IN_LSB 24
#define GB_TTC_LOOP2_LOCK_OUT_LSB 28

#define GB_TTC_CH_TRK_MASK       0x03FF001Fu
#define GB_TTC_CH_TRK_RST        0x0000000Du
#define GB_TTC_TRK_SPACING_LSB   0
#define GB_TTC_TRK_DUMP_LEN_LSB  16

#define GB_TTC_CH_FRAME_MASK     0x00F777FFu
#define GB_TTC_CH_FRAME_RST      0x00320400u
#define GB_TTC_FRAME_LEN_LSB     0
#define GB_TTC_FRAME_SEARCH_TOL_LSB 12
#define GB_TTC_FRAME_CHECK_TOL_LSB 16
#define GB_TTC_FRAME_FLYWHEEL_LSB 20

#define GB_TTC_CH_AOS_MASK       0x0001FF03u
#define GB_TTC_CH_AOS_RST        0x00000001u
#define GB_TTC_AOS_TFVN_LSB      0
#define GB_TTC_AOS_SCID_LSB      8
#define GB_TTC_AOS_CHECK_EN      (1u << 16)

/* channel registers written at once */
#define GB_TTC_CH_CODE_TAPS_MASK 0x03FF03FFu
#define GB_TTC_CH_CODE_TAPS_RST  0x03A60204u
#define GB_TTC_CH_CODE_INIT_MASK 0x03FF03FFu
#define GB_TTC_CH_CODE_INIT_RST  0x03FF03FFu
#define GB_TTC_CODE_G1_LSB       0
#define GB_TTC_CODE_G2_LSB       16

#define GB_TTC_CH_AGC_MASK       0x0FFF0F3Fu
#define GB_TTC_CH_AGC_RST        0x01000008u
#define GB_TTC_AGC_WINDOW_LSB    0
#define GB_TTC_AGC_FREEZE        (1u << 4)
#define GB_TTC_AGC_MANUAL        (1u << 5)
#define GB_TTC_AGC_TARGET_LSB    8
#define GB_TTC_AGC_GAIN_LSB      16

#define GB_TTC_CH_LIMITS_MASK    0xFFFFFFFFu
#define GB_TTC_CH_LIMITS_RST     0x10104010u

#define GB_TTC_LIMIT_PULL_IN_LSB 0
#define GB_TTC_LIMIT_HOLDOFF_LSB 8
#define GB_TTC_LIMIT_SEARCHES_LSB 16
#define GB_TTC_LIMIT_WEAK_LSB    24

#define GB_TTC_CH_DOP_CENTRE_MASK 0xFFFFFFFFu
#define GB_TTC_CH_DOP_CENTRE_RST 0x00000000u

#ifdef __cplusplus
}
#endif

#endif
