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
#define GB_TTC_CH_ENABLE         0x018u
#define GB_TTC_VERSION           0x01Cu
#define GB_TTC_DMA_CTRL          0x020u
#define GB_TTC_DMA_STATUS        0x024u

#define GB_TTC_ID_VALUE          0x47425454u
#define GB_TTC_IF_FCW_RST        0x4A800000u
#define GB_TTC_CODE_FCW_RST      0x09973333u
#define GB_TTC_IRQ_ENABLE_MASK   0x00FFFFFFu

/* VERSION fields */
#define GB_TTC_VERSION_MINOR_LSB 0
#define GB_TTC_VERSION_MAJOR_LSB 8
#define GB_TTC_VERSION_VALUE     0x00000102u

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

/* DMA rings, frames of each channel and then measurement records */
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
#define GB_TTC_CH_CNT_RESYNC     0x90u
#define GB_TTC_CH_CNT_TC_CLTU          0x94u
#define GB_TTC_CH_CNT_TC_CB_OK         0x98u
#define GB_TTC_CH_CNT_TC_CB_CORR       0x9Cu
#define GB_TTC_CH_CNT_TC_CB_REJ        0xA0u
#define GB_TTC_CH_CNT_TC_ABANDON       0xA4u
#define GB_TTC_CH_CNT_TC_EMPTY         0xA8u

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
#define GB_TTC_CH_STATUS_TC_DECODE      (1u << 14)
#define GB_TTC_CH_STATUS_TC_INVERT      (1u << 15)

/* sequencer states in CH_STATUS.STATE */
#define GB_TTC_SEQ_IDLE          0u
#define GB_TTC_SEQ_FREQ_ACQ      1u
#define GB_TTC_SEQ_CODE_SEARCH   2u
#define GB_TTC_SEQ_WEAK_SEARCH   3u
#define GB_TTC_SEQ_PULL_IN       4u
#define GB_TTC_SEQ_TRACK         5u
#define GB_TTC_SEQ_HOLDOFF       6u

/* shadowed channel registers, masks and reset values */
#define GB_TTC_CH_SF_MASK        0x0F077FFFu
#define GB_TTC_CH_SF_RST         0x0001000Cu
#define GB_TTC_SF_LSB            0
#define GB_TTC_SF_SYM_PASSES_LSB 16
#define GB_TTC_SF_TC_MODE        24
#define GB_TTC_SF_TC_SEC         25
#define GB_TTC_SF_TC_DERAND      26
#define GB_TTC_SF_TC_START_TOL   27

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
#define GB_TTC_CH_LOOP0_RST      0x30000240u
#define GB_TTC_LOOP0_DLL_GAIN_LSB 0
#define GB_TTC_LOOP0_FLL_GAIN_LSB 12
#define GB_TTC_LOOP0_DUMP_SHIFT_LSB 24
#define GB_TTC_LOOP0_DUMPS_LOG2_LSB 28
#define GB_TTC_LOOP0_FLL_TRACK   (1u << 31)
#define GB_TTC_LOOP_GAIN_MASK    0x00000FFFu
#define GB_TTC_LOOP_GAIN_MANT_W  8
#define GB_TTC_LOOP_GAIN_EXP_W   4

#define GB_TTC_CH_LOOP1_MASK     0xFFFFFFFFu
#define GB_TTC_CH_LOOP1_RST      0x08440880u
#define GB_TTC_LOOP1_PLL_GAIN_P_LSB 0
#define GB_TTC_LOOP1_PLL_GAIN_I_LSB 12
#define GB_TTC_LOOP1_ERR_SHIFT_LSB 24
#define GB_TTC_LOOP1_POWER_AVG_LSB 29

#define GB_TTC_CH_LOOP2_MASK     0xFFFFFFFFu
#define GB_TTC_CH_LOOP2_RST      0x3FB85B6Cu
#define GB_TTC_LOOP2_AID_RATIO_LSB 0
#define GB_TTC_LOOP2_CODE_LOCK_TH_LSB 16
#define GB_TTC_LOOP2_CARR_LOCK_TH_LSB 20
#define GB_TTC_LOOP2_LOCK_IN_LSB 24
#define GB_TTC_LOOP2_LOCK_OUT_LSB 28

#define GB_TTC_CH_TRK_MASK       0x03FF001Fu
#define GB_TTC_CH_TRK_RST        0x0000000Du
#define GB_TTC_TRK_SPACING_LSB   0
#define GB_TTC_TRK_DUMP_LEN_LSB  16

#define GB_TTC_CH_FRAME_MASK     0x3FF777FFu
#define GB_TTC_CH_FRAME_RST      0x20320400u
#define GB_TTC_FRAME_LEN_LSB     0
#define GB_TTC_FRAME_SEARCH_TOL_LSB 12
#define GB_TTC_FRAME_CHECK_TOL_LSB 16
#define GB_TTC_FRAME_FLYWHEEL_LSB 20
#define GB_TTC_FRAME_NODE_WINDOW_LSB 24
#define GB_TTC_FRAME_RESYNC_LSB  26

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

/* upset protection status */
#define GB_TTC_SEU_PARITY                 0x028u
#define GB_TTC_SEU_ILLEGAL                0x02Cu
#define GB_TTC_SEU_ILLEGAL_CNT            0x030u
#define GB_TTC_SEU_BUF_ERR_CNT            0x034u

/* SEU_PARITY fields and parity word groups */
#define GB_TTC_SEU_PARITY_GROUP_LSB       0
#define GB_TTC_SEU_PARITY_GROUP_W         5
#define GB_TTC_SEU_PARITY_WORD_LSB        8
#define GB_TTC_SEU_PARITY_WORD_W          6
#define GB_TTC_SEU_PARITY_FIRST_GROUP_LSB 16
#define GB_TTC_SEU_PARITY_FIRST_GROUP_W   3
#define GB_TTC_SEU_PARITY_FIRST_VALID     31
#define GB_TTC_PAR_GROUP_GLOBAL           0
#define GB_TTC_PAR_GROUP_RINGS            1
#define GB_TTC_PAR_GROUP_CH0              2
#define GB_TTC_PAR_GROUP_CH1              3
#define GB_TTC_PAR_GROUP_TX               4

/* parity word numbers within each group, as listed in the interface document */
#define GB_TTC_PAR_IF_FCW                 0
#define GB_TTC_PAR_CODE_FCW               1
#define GB_TTC_PAR_IRQ_ENABLE             2
#define GB_TTC_PAR_DMA_CTRL               3
#define GB_TTC_PAR_MEAS_CTRL              4
#define GB_TTC_PAR_MEAS_PERIOD            5
#define GB_TTC_PAR_RING_BASE(r)           (3 * (r))
#define GB_TTC_PAR_RING_SIZE(r)           (3 * (r) + 1)
#define GB_TTC_PAR_RING_RPTR(r)           (3 * (r) + 2)
#define GB_TTC_PAR_CH_CTRL                0
#define GB_TTC_PAR_CH_SHADOW(k)           (1 + (k))
#define GB_TTC_PAR_CH_ACTIVE(k)           (12 + (k))
#define GB_TTC_PAR_CH_DIRECT(k)           (23 + (k))
#define GB_TTC_PAR_CH_WEAK_SHADOW(k)      (28 + (k))
#define GB_TTC_PAR_CH_WEAK_ACTIVE(k)      (31 + (k))
#define GB_TTC_PAR_TX_CTRL                0
#define GB_TTC_PAR_TX_SF                  1
#define GB_TTC_PAR_TX_FRAME               2
#define GB_TTC_PAR_TX_SF_ACTIVE           3
#define GB_TTC_PAR_TX_FRAME_ACTIVE        4
#define GB_TTC_PAR_TX_CODE_TAPS           5
#define GB_TTC_PAR_TX_CODE_INIT           6
#define GB_TTC_PAR_TX_AMP                 7
#define GB_TTC_PAR_TX_COH_CTRL            8
#define GB_TTC_PAR_TX_COH_RATIO           9
#define GB_TTC_PAR_TX_COH_CWORD           10
#define GB_TTC_PAR_TX_COH_CNUM            11
#define GB_TTC_PAR_TX_COH_CTRL_ACTIVE     12
#define GB_TTC_PAR_TX_COH_RATIO_ACTIVE    13
#define GB_TTC_PAR_TX_COH_CWORD_ACTIVE    14
#define GB_TTC_PAR_TX_COH_CNUM_ACTIVE     15

/* SEU_ILLEGAL bits, one per checked state machine */
#define GB_TTC_SEU_UNIT_W                 15
#define GB_TTC_SEU_UNIT_SEQ0              0
#define GB_TTC_SEU_UNIT_SEQ1              1
#define GB_TTC_SEU_UNIT_FFT               2
#define GB_TTC_SEU_UNIT_FQA               3
#define GB_TTC_SEU_UNIT_SRCH              4
#define GB_TTC_SEU_UNIT_WEAK              5
#define GB_TTC_SEU_UNIT_LOOP              6
#define GB_TTC_SEU_UNIT_VIT               7
#define GB_TTC_SEU_UNIT_FSY               8
#define GB_TTC_SEU_UNIT_DMA               9
#define GB_TTC_SEU_UNIT_MEAS              10
#define GB_TTC_SEU_UNIT_TX                11
#define GB_TTC_SEU_UNIT_REGS              12
#define GB_TTC_SEU_UNIT_CARRIER           13
#define GB_TTC_SEU_UNIT_TC                14

/* DMA_STATUS upset fields */
#define GB_TTC_DMA_STATUS_RANGE_LSB       8
#define GB_TTC_DMA_STATUS_PARITY_LSB      12
#define GB_TTC_DMA_STATUS_RANGE(r)        (1u << (8 + (r)))
#define GB_TTC_DMA_STATUS_PARITY(r)       (1u << (12 + (r)))

/* frame status bit set by the DMA when the slot's CRC no longer matches */
#define GB_TTC_FRAME_STATUS_BUF_ERROR     9

/* telecommand records: header word 0 mark and status word fields */
#define GB_TTC_REC_HDR_TC                 18
#define GB_TTC_TC_STATUS_CB_LSB           0
#define GB_TTC_TC_STATUS_CB_W             8
#define GB_TTC_TC_STATUS_CHAN             8
#define GB_TTC_TC_STATUS_BUF_ERROR        9
#define GB_TTC_TC_STATUS_INVERT           10
#define GB_TTC_TC_STATUS_LAST             11
#define GB_TTC_TC_STATUS_CAUSE_LSB        12
#define GB_TTC_TC_STATUS_CAUSE_W          3
#define GB_TTC_TC_STATUS_MARK             15
#define GB_TTC_TC_STATUS_CORR_LSB         16
#define GB_TTC_TC_STATUS_CORR_W           8
#define GB_TTC_TC_STATUS_PIECE_LSB        24
#define GB_TTC_TC_STATUS_PIECE_W          4
#define GB_TTC_TC_STATUS_CLTU_LSB         28
#define GB_TTC_TC_STATUS_CLTU_W           4

/* telecommand end causes */
#define GB_TTC_TC_END_NONE                0u
#define GB_TTC_TC_END_TAIL                1u
#define GB_TTC_TC_END_REJECT              2u
#define GB_TTC_TC_END_SYM_LOSS            3u
#define GB_TTC_TC_END_TRACK_LOSS          4u
#define GB_TTC_TC_END_ABORT               5u
#define GB_TTC_TC_END_COMMIT              6u
#define GB_TTC_TC_END_UPSET               7u
#define GB_TTC_TC_PIECE_CB_MAX     146

/* measurement latch */
#define GB_TTC_MEAS_CTRL                  0x080u
#define GB_TTC_MEAS_PERIOD                0x084u
#define GB_TTC_MEAS_TRIG                  0x088u
#define GB_TTC_MEAS_DROP_CNT              0x08Cu
#define GB_TTC_MEAS_SEQ                   0x090u
#define GB_TTC_MEAS_SNAP0                 0x0C0u
#define GB_TTC_MEAS_SNAP16                0x0A0u
#define GB_TTC_MEAS_WORDS                 19
#define GB_TTC_MEAS_REC_W                 608
#define GB_TTC_MEAS_RECORD_BYTES          84
#define GB_TTC_MEAS_CTRL_MASK             0x00000003u
#define GB_TTC_MEAS_CTRL_RST              0x00000000u
#define GB_TTC_MEAS_CTRL_PERIODIC         0
#define GB_TTC_MEAS_CTRL_EXTERNAL         1
#define GB_TTC_MEAS_PERIOD_MASK           0xFFFFFFFFu
#define GB_TTC_MEAS_PERIOD_RST            0x00014000u
#define GB_TTC_MEAS_TRIG_GO               0

/* measurement record payload words and fields */
#define GB_TTC_MREC_TIME_LO               0
#define GB_TTC_MREC_TIME_HI               1
#define GB_TTC_MREC_CH0                   2
#define GB_TTC_MREC_CH_WORDS              5
#define GB_TTC_MREC_TX_PHASE              12
#define GB_TTC_MREC_TX_EPOCH              13
#define GB_TTC_MREC_DROPS                 14
#define GB_TTC_MREC_SEQ                   15
#define GB_TTC_MREC_SRC_PERIODIC          16
#define GB_TTC_MREC_SRC_EXTERNAL          17
#define GB_TTC_MREC_SRC_REGISTER          18
#define GB_TTC_MREC_CARR_PHASE            16
#define GB_TTC_MREC_CARR_WORD             17
#define GB_TTC_MREC_CARR_STATE            18
#define GB_TTC_MREC_CARR_RESIDUE_LSB      0
#define GB_TTC_MREC_CARR_RESIDUE_W        12
#define GB_TTC_MREC_CARR_CH               28
#define GB_TTC_MREC_CARR_PENDING          29
#define GB_TTC_MREC_CARR_FOLLOW           30
#define GB_TTC_MREC_CARR_COH_EN           31
#define GB_TTC_MREC_CH_EPOCH              0
#define GB_TTC_MREC_CH_PHASE              1
#define GB_TTC_MREC_CH_DPH_CYCLES         2
#define GB_TTC_MREC_CH_DPH_FRAC           3
#define GB_TTC_MREC_CH_DOPPLER            4
#define GB_TTC_MREC_PH_CHIP_LSB           0
#define GB_TTC_MREC_PH_FRAC_LSB           16
#define GB_TTC_MREC_PH_STATE_LSB          24
#define GB_TTC_MREC_PH_CODE_LOCK          27
#define GB_TTC_MREC_PH_CARR_LOCK          28
#define GB_TTC_MREC_PH_FRAME_LOCK         29
#define GB_TTC_MREC_PH_SRST               30
#define GB_TTC_MREC_PH_PRESENT            31
#define GB_TTC_MREC_TX_SLAVED             31

/* return link */
#define GB_TTC_TX_CTRL                    0x300u
#define GB_TTC_TX_STATUS                  0x304u
#define GB_TTC_TX_SF                      0x308u
#define GB_TTC_TX_FRAME                   0x30Cu
#define GB_TTC_TX_CODE_TAPS               0x310u
#define GB_TTC_TX_CODE_INIT               0x314u
#define GB_TTC_TX_AMP                     0x318u
#define GB_TTC_TX_FIFO_DATA               0x31Cu
#define GB_TTC_TX_CNT_FRAMES              0x320u
#define GB_TTC_TX_CNT_IDLE                0x324u
#define GB_TTC_TX_CNT_REFUSED             0x328u
#define GB_TTC_TX_CODE_PHASE              0x32Cu
#define GB_TTC_TX_EPOCH                   0x330u
#define GB_TTC_TX_COH_CTRL                0x334u
#define GB_TTC_TX_COH_RATIO               0x338u
#define GB_TTC_TX_COH_CWORD               0x33Cu
#define GB_TTC_TX_COH_CNUM                0x340u
#define GB_TTC_TX_CARR_PHASE              0x344u

#define GB_TTC_TX_CTRL_MASK               0x0000001Bu
#define GB_TTC_TX_CTRL_RST                0x00000000u
#define GB_TTC_TX_CTRL_ENABLE             0
#define GB_TTC_TX_CTRL_SRST               1
#define GB_TTC_TX_CTRL_COMMIT             2
#define GB_TTC_TX_CTRL_SLAVE_EN           3
#define GB_TTC_TX_CTRL_SLAVE_CH           4
#define GB_TTC_TX_STATUS_SLAVED           0
#define GB_TTC_TX_STATUS_STEERING         1
#define GB_TTC_TX_STATUS_IN_RESET         2
#define GB_TTC_TX_STATUS_COMMIT_PENDING   3
#define GB_TTC_TX_STATUS_FRAMES_LSB       4
#define GB_TTC_TX_STATUS_FRAMES_W         2
#define GB_TTC_TX_STATUS_IDLE_FRAME       6
#define GB_TTC_TX_STATUS_COH_FOLLOW       8
#define GB_TTC_TX_STATUS_COH_HOLD         9
#define GB_TTC_TX_STATUS_COH_N_ZERO       10
#define GB_TTC_TX_STATUS_COH_PENDING      11
#define GB_TTC_TX_STATUS_WORDS_LSB        16
#define GB_TTC_TX_STATUS_WORDS_W          9
#define GB_TTC_TX_SF_MASK                 0x00007FFFu
#define GB_TTC_TX_SF_RST                  0x000007FEu
#define GB_TTC_TX_FRAME_MASK              0x000007FFu
#define GB_TTC_TX_FRAME_RST               0x00000400u
#define GB_TTC_TX_CODE_TAPS_MASK          0x03FF03FFu
#define GB_TTC_TX_CODE_TAPS_RST           0x03A60204u
#define GB_TTC_TX_CODE_INIT_MASK          0x03FF03FFu
#define GB_TTC_TX_CODE_INIT_RST           0x015503FFu
#define GB_TTC_TX_AMP_MASK                0x000007FFu
#define GB_TTC_TX_AMP_RST                 0x00000400u
#define GB_TTC_TX_PHASE_CHIP_LSB          0
#define GB_TTC_TX_PHASE_FRAC_LSB          16
#define GB_TTC_TX_PHASE_SLAVED            31
#define GB_TTC_TX_COH_CTRL_MASK           0x00000007u
#define GB_TTC_TX_COH_CTRL_RST            0x00000000u
#define GB_TTC_TX_COH_CTRL_EN             0
#define GB_TTC_TX_COH_CTRL_SIGN           1
#define GB_TTC_TX_COH_CTRL_CH             2
#define GB_TTC_TX_COH_RATIO_MASK          0x0FFF0FFFu
#define GB_TTC_TX_COH_RATIO_RST           0x00DD00F0u
#define GB_TTC_TX_COH_RATIO_M_LSB         0
#define GB_TTC_TX_COH_RATIO_N_LSB         16
#define GB_TTC_TX_COH_RATIO_W             12
#define GB_TTC_TX_COH_CWORD_MASK          0xFFFFFFFFu
#define GB_TTC_TX_COH_CWORD_RST           0x00000000u
#define GB_TTC_TX_COH_CNUM_MASK           0x00000FFFu
#define GB_TTC_TX_COH_CNUM_RST            0x00000000u

/* weak-signal search, per channel, large build only */
#define GB_TTC_CH_WEAK_RESULT             0x5Cu
#define GB_TTC_CH_WEAK0                   0x78u
#define GB_TTC_CH_WEAK1                   0x7Cu
#define GB_TTC_CH_WEAK2                   0x80u
#define GB_TTC_CH_WEAK_PEAK               0x84u
#define GB_TTC_CH_WEAK_MEAN               0x88u
#define GB_TTC_CH_WEAK_SPREAD             0x8Cu
#define GB_TTC_CH_WEAK0_MASK              0xFFFFFFFFu
#define GB_TTC_CH_WEAK0_RST               0x05002080u
#define GB_TTC_WEAK0_PARTS_LSB            0
#define GB_TTC_WEAK0_PARTS_W              8
#define GB_TTC_WEAK0_BITS_LSB             8
#define GB_TTC_WEAK0_BITS_W               8
#define GB_TTC_WEAK0_ALPHA_LSB            16
#define GB_TTC_WEAK0_ALPHA_W              16
#define GB_TTC_CH_WEAK1_MASK              0x0F3F3F3Fu
#define GB_TTC_CH_WEAK1_RST               0x01040000u
#define GB_TTC_WEAK1_BLOCKS_LSB           0
#define GB_TTC_WEAK1_BLOCKS_W             6
#define GB_TTC_WEAK1_BLOCK_START_LSB      8
#define GB_TTC_WEAK1_BLOCK_START_W        6
#define GB_TTC_WEAK1_SUBBANDS_LSB         16
#define GB_TTC_WEAK1_SUBBANDS_W           6
#define GB_TTC_WEAK1_VERIFY_LSB           24
#define GB_TTC_WEAK1_VERIFY_W             4
#define GB_TTC_CH_WEAK2_MASK              0xFFFFFFFFu
#define GB_TTC_CH_WEAK2_RST               0x0099999Au
#define GB_TTC_WEAK_RES_CHIP_LSB          0
#define GB_TTC_WEAK_RES_FRAC_LSB          16
#define GB_TTC_WEAK_RES_BIN_LSB           24
#define GB_TTC_WEAK_RES_BIN_W             7
#define GB_TTC_WEAK_RES_FOUND             31

/* upset and return-link interrupt sources */
#define GB_TTC_IRQ_PARITY                 20
#define GB_TTC_IRQ_ILLEGAL_STATE          21
#define GB_TTC_IRQ_BUF_ERROR              22
#define GB_TTC_IRQ_TX_SLOT_FREE           23

#ifdef __cplusplus
}
#endif

#endif
