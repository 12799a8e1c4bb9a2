/* Budgie-BDM register map: byte offsets from the block's base address. */
#ifndef BDG_REGS_H
#define BDG_REGS_H

/* Global registers */
#define BDG_ID                  0x0000u
#define BDG_CTRL                0x0004u
#define BDG_STATUS              0x0008u
#define BDG_IRQ_STATUS          0x000Cu
#define BDG_IRQ_ENABLE          0x0010u
#define BDG_PAGE0_INFLIGHT      0x0014u
#define BDG_PAGE1_INFLIGHT      0x0018u
#define BDG_TIME_LO             0x0020u
#define BDG_TIME_HI             0x0024u
#define BDG_PPS_LOAD_LO         0x0028u
#define BDG_PPS_LOAD_HI         0x002Cu
#define BDG_PPS_CTRL            0x0030u
#define BDG_PPS_LAST_LO         0x0034u
#define BDG_PPS_LAST_HI         0x0038u
#define BDG_PRE_POLY            0x0040u
#define BDG_PRE_SEED            0x0044u
#define BDG_UW_LO               0x0048u
#define BDG_UW_HI               0x004Cu
#define BDG_DERAND_POLY         0x0050u
#define BDG_DERAND_SEED         0x0054u
#define BDG_DEC_CTRL            0x0058u
#define BDG_SCHED_PROD          0x0060u
#define BDG_SCHED_CONS          0x0064u

#define BDG_ID_VALUE            0xBD600100u

/* Counters, read only */
#define BDG_CNT_OPENED          0x0080u
#define BDG_CNT_MISSED          0x0084u
#define BDG_CNT_DETECTED        0x0088u
#define BDG_CNT_FRAMES          0x008Cu
#define BDG_CNT_CRC_FAIL        0x0090u
#define BDG_CNT_PARITY_FAIL     0x0094u
#define BDG_CNT_OVERRUN         0x0098u
#define BDG_CNT_DROPPED         0x009Cu
#define BDG_CNT_STATUS          0x00A0u

/* DMA rings */
#define BDG_FR_BASE_LO          0x0100u
#define BDG_FR_BASE_HI          0x0104u
#define BDG_FR_SIZE             0x0108u
#define BDG_FR_TAIL             0x010Cu
#define BDG_FR_HEAD             0x0110u
#define BDG_ST_BASE_LO          0x0120u
#define BDG_ST_BASE_HI          0x0124u
#define BDG_ST_SIZE             0x0128u
#define BDG_ST_TAIL             0x012Cu
#define BDG_ST_HEAD             0x0130u
#define BDG_DMA_ERR             0x0140u
#define BDG_DMA_ERR_ADDR_LO     0x0144u
#define BDG_DMA_ERR_ADDR_HI     0x0148u

/* Combiner */
#define BDG_CMB_CTRL            0x0200u
#define BDG_CMB_DREF            0x0204u
#define BDG_CMB_WIN_DELAY       0x0208u
#define BDG_CMB_BLOCK           0x020Cu
#define BDG_CMB_PHASE_KP        0x0210u
#define BDG_CMB_PHASE_KI        0x0214u
#define BDG_CMB_DELAY_K         0x0218u
#define BDG_CMB_FREQ_K          0x021Cu
#define BDG_CMB_LOCK            0x0220u
#define BDG_CMB_LOCK_COUNT      0x0224u
#define BDG_CMB_WEIGHTS         0x0228u
#define BDG_CMB_TAU0            0x0230u
#define BDG_CMB_TAU_RATE        0x0234u
#define BDG_CMB_THETA0          0x0238u
#define BDG_CMB_FRINGE          0x023Cu
#define BDG_CMB_T0_LO           0x0240u
#define BDG_CMB_T0_HI           0x0244u
#define BDG_CMB_STATUS          0x0260u
#define BDG_CMB_TAU             0x0264u
#define BDG_CMB_THETA           0x0268u
#define BDG_CMB_FREQ_CORR       0x026Cu
#define BDG_CMB_R0_I            0x0270u  /* the read copies R0_Q, POWER_A, POWER_B, BLOCKS */
#define BDG_CMB_R0_Q            0x0274u
#define BDG_CMB_POWER_A         0x0278u
#define BDG_CMB_POWER_B         0x027Cu
#define BDG_CMB_BLOCKS          0x0280u

#define BDG_RING_BASE_MASK      0xFFFFF000u
#define BDG_RING_BASE_HI_MASK   0x000000FFu
#define BDG_RING_SIZE_MASK      0xFFFFF000u
#define BDG_RING_TAIL_MASK      0xFFFFFFF0u

/* CTRL */
#define BDG_CTRL_RX_ENABLE      (1u << 0)
#define BDG_CTRL_DMA_ENABLE     (1u << 1)
#define BDG_CTRL_PAGE           (1u << 4)
#define BDG_CTRL_RX_RESET       (1u << 8)
#define BDG_CTRL_DMA_RESET      (1u << 9)

/* STATUS */
#define BDG_STATUS_WINDOW_OPEN  (1u << 0)
#define BDG_STATUS_HEAD_BUSY    (1u << 1)
#define BDG_STATUS_DESC_PENDING (1u << 2)
#define BDG_STATUS_RX_RESET     (1u << 8)
#define BDG_STATUS_DMA_RESET    (1u << 9)
#define BDG_STATUS_DMA_HALTED   (1u << 10)
#define BDG_STATUS_SCHED_COUNT_SHIFT 16
#define BDG_STATUS_SCHED_COUNT_MASK  (0x1Fu << 16)

/* CMB_CTRL, CMB_STATUS and the combiner setting fields */
#define BDG_CMB_CTRL_ENABLE         (1u << 0)
#define BDG_CMB_CTRL_MODEL_LOAD     (1u << 8)
#define BDG_CMB_STATUS_ALIGNED      (1u << 0)
#define BDG_CMB_STATUS_LOCKED       (1u << 1)
#define BDG_CMB_STATUS_LOAD_PENDING (1u << 8)
#define BDG_CMB_DREF_MASK           0x0000FFFFu
#define BDG_CMB_WIN_DELAY_MASK      0x00FFFFFFu
#define BDG_CMB_BLOCK_KS_SHIFT      0
#define BDG_CMB_BLOCK_KS_MASK       0x0000000Fu
#define BDG_CMB_BLOCK_KB_SHIFT      8
#define BDG_CMB_BLOCK_KB_MASK       0x00000F00u
#define BDG_CMB_LOCK_MAG_SHIFT      0
#define BDG_CMB_LOCK_MAG_MASK       0x0000FFFFu
#define BDG_CMB_LOCK_PHASE_SHIFT    16
#define BDG_CMB_LOCK_PHASE_MASK     0xFFFF0000u
#define BDG_CMB_LOCK_COUNT_SHIFT    0
#define BDG_CMB_LOCK_COUNT_MASK     0x000000FFu
#define BDG_CMB_UNLOCK_COUNT_SHIFT  8
#define BDG_CMB_UNLOCK_COUNT_MASK   0x0000FF00u
#define BDG_CMB_WEIGHT_A_SHIFT      0
#define BDG_CMB_WEIGHT_A_MASK       0x0000FFFFu
#define BDG_CMB_WEIGHT_B_SHIFT      16
#define BDG_CMB_WEIGHT_B_MASK       0xFFFF0000u
#define BDG_CMB_WEIGHT_ONE          32768u

/* Interrupt bits of IRQ_STATUS and IRQ_ENABLE */
#define BDG_IRQ_STATUS_REC      (1u << 0)
#define BDG_IRQ_FRAME_REC       (1u << 1)
#define BDG_IRQ_MISSED          (1u << 2)
#define BDG_IRQ_OVERRUN         (1u << 3)
#define BDG_IRQ_DMA_ERROR       (1u << 4)
#define BDG_IRQ_SCHED_EMPTY     (1u << 5)
#define BDG_IRQ_PPS             (1u << 6)
#define BDG_IRQ_RX_RESET_DONE   (1u << 7)
#define BDG_IRQ_DMA_RESET_DONE  (1u << 8)
#define BDG_IRQ_WIN_CUT         (1u << 9)
#define BDG_IRQ_CMB_ALIGN_ERR   (1u << 10)
#define BDG_IRQ_CMB_DELAY_ERR   (1u << 11)
#define BDG_IRQ_CMB_LOCK        (1u << 12)
#define BDG_IRQ_CMB_UNLOCK      (1u << 13)
#define BDG_IRQ_CMB_FALLBACK    (1u << 14)
#define BDG_IRQ_ALL             0x7FFFu

/* PPS_CTRL */
#define BDG_PPS_CTRL_ARM        (1u << 0)
#define BDG_PPS_LATENCY         4u

/* PRE_POLY, PRE_SEED */
#define BDG_PRE_MASK            0x00FFFFFFu

/* DEC_CTRL */
#define BDG_DEC_ITER_CAP_SHIFT  0
#define BDG_DEC_ITER_CAP_MASK   0x0000003Fu
#define BDG_DEC_NORM_SHIFT      8
#define BDG_DEC_NORM_MASK       0x00000F00u

/* Schedule indices */
#define BDG_SCHED_INDEX_MASK    0x1Fu
#define BDG_SCHED_ENTRIES       16u

/* DMA_ERR */
#define BDG_DMA_ERR_RESP_SHIFT  0
#define BDG_DMA_ERR_RESP_MASK   0x00000003u
#define BDG_DMA_ERR_RING        (1u << 4)
#define BDG_DMA_ERR_HALTED      (1u << 8)

/* Schedule entry i */
#define BDG_SCHED_BASE          0x0400u
#define BDG_SCHED_STRIDE        32u
#define BDG_SCHED(i)            (BDG_SCHED_BASE + (i) * BDG_SCHED_STRIDE)
#define BDG_SCHED_START_LO      0x00u
#define BDG_SCHED_START_HI      0x04u
#define BDG_SCHED_LENGTH        0x08u
#define BDG_SCHED_DOPPLER       0x0Cu
#define BDG_SCHED_DOPPLER_RATE  0x10u
#define BDG_SCHED_MODE          0x14u
#define BDG_SCHED_MODE_MASK     0x3u
#define BDG_SCHED_MIN_LENGTH    4u
#define BDG_SCHED_MIN_LEAD      8u

/* Profile p */
#define BDG_PROF_BASE           0x0800u
#define BDG_PROF_STRIDE         256u
#define BDG_PROF(p)             (BDG_PROF_BASE + (p) * BDG_PROF_STRIDE)
#define BDG_PROF_FE_CIC         0x00u
#define BDG_PROF_FE_CIC_GAIN    0x04u
#define BDG_PROF_FE_AGC         0x08u
#define BDG_PROF_SAMPLE_PERIOD  0x0Cu
#define BDG_PROF_GROUP_DELAY    0x10u
#define BDG_PROF_ACQ_GEOM       0x14u
#define BDG_PROF_ACQ_WIN        0x18u
#define BDG_PROF_ACQ_ALPHA      0x1Cu
#define BDG_PROF_ACQ_FREQ_SCALE 0x20u
#define BDG_PROF_TIM_KP         0x24u
#define BDG_PROF_TIM_KI         0x28u
#define BDG_PROF_PLL_PRE_K1     0x2Cu
#define BDG_PROF_PLL_PRE_K2     0x30u
#define BDG_PROF_PLL_PRE_K3     0x34u
#define BDG_PROF_PLL_TRK_K1     0x38u
#define BDG_PROF_PLL_TRK_K2     0x3Cu
#define BDG_PROF_PLL_TRK_K3     0x40u
#define BDG_PROF_PLL_MODE       0x44u
#define BDG_PROF_DMP            0x48u
#define BDG_PROF_CARRIER        0x4Cu
#define BDG_PROF_CMB            0x50u
#define BDG_PROF_FIR_TAP(k)     (0x80u + 4u * (k))
#define BDG_PROF_FIR_TAPS       17u

#define BDG_FE_CIC_RATIO_SHIFT      0
#define BDG_FE_CIC_RATIO_MASK       0x00000FFFu
#define BDG_FE_CIC_SHIFT_SHIFT      16
#define BDG_FE_CIC_SHIFT_MASK       0x003F0000u
#define BDG_FE_HB_ENABLE            (1u << 24)
#define BDG_FE_CIC_GAIN_MASK        0x0000FFFFu
#define BDG_FE_AGC_TARGET_SHIFT     0
#define BDG_FE_AGC_TARGET_MASK      0x00000FFFu
#define BDG_FE_AGC_SHIFT_SHIFT      16
#define BDG_FE_AGC_SHIFT_MASK       0x000F0000u
#define BDG_FE_AGC_HOLD             (1u << 24)
#define BDG_GROUP_DELAY_MASK        0x00FFFFFFu
#define BDG_ACQ_PREAMBLE_SHIFT      0
#define BDG_ACQ_PREAMBLE_MASK       0x00003FFFu
#define BDG_ACQ_SEG_LEN_SHIFT       16
#define BDG_ACQ_SEG_LEN_MASK        0x007F0000u
#define BDG_ACQ_FFT_LOG2_SHIFT      24
#define BDG_ACQ_FFT_LOG2_MASK       0x0F000000u
#define BDG_ACQ_WIN_SYM_SHIFT       0
#define BDG_ACQ_WIN_SYM_MASK        0x000007FFu
#define BDG_ACQ_BIN_LIMIT_SHIFT     16
#define BDG_ACQ_BIN_LIMIT_MASK      0x03FF0000u
#define BDG_ACQ_ALPHA_MASK          0x0000FFFFu
#define BDG_GAIN_MANT_SHIFT         0
#define BDG_GAIN_MANT_MASK          0x0000FFFFu
#define BDG_GAIN_SHIFT_SHIFT        16
#define BDG_GAIN_SHIFT_MASK         0x003F0000u
#define BDG_PLL_DD_MODE             (1u << 0)
#define BDG_PLL_LOCK_THRESHOLD_SHIFT 8
#define BDG_PLL_LOCK_THRESHOLD_MASK 0x0000FF00u
#define BDG_DMP_M2M4_LOG2_SHIFT     0
#define BDG_DMP_M2M4_LOG2_MASK      0x0000000Fu
#define BDG_DMP_LLR_SCALE_SHIFT     8
#define BDG_DMP_LLR_SCALE_MASK      0x0000FF00u
#define BDG_CARRIER_PM              (1u << 0)
#define BDG_CARRIER_SC_CYCLES_SHIFT 8
#define BDG_CARRIER_SC_CYCLES_MASK  0x00001F00u
#define BDG_CARRIER_SC_CYCLES_MIN   1u
#define BDG_CARRIER_SC_CYCLES_MAX   16u
#define BDG_PM_CHIPS_MAX            8192u
#define BDG_PM_WIN_PER_SC_CYCLE     8u  /* a PM window needs win_sym >= 8 N chips */
#define BDG_CMB_SOURCE_SHIFT        0
#define BDG_CMB_SOURCE_MASK         0x00000003u
#define BDG_CMB_SOURCE_A            0u
#define BDG_CMB_SOURCE_B            1u
#define BDG_CMB_SOURCE_SUM          2u  /* 3 is invalid: entries using the profile end as config errors */
#define BDG_CMB_FREQ_SCALE_SHIFT    16
#define BDG_CMB_FREQ_SCALE_MASK     0xFFFF0000u
#define BDG_FIR_TAP_MASK            0x0003FFFFu

/* Modcod table: page p, entry i, word w */
#define BDG_MODCOD_BASE         0x1000u
#define BDG_MODCOD_PAGE_STRIDE  0x400u
#define BDG_MODCOD_STRIDE       16u
#define BDG_MODCOD(p, i, w)     (BDG_MODCOD_BASE + (p) * BDG_MODCOD_PAGE_STRIDE + \
                                 (i) * BDG_MODCOD_STRIDE + 4u * (w))

#define BDG_MC0_VALID               (1u << 0)
#define BDG_MC0_QPSK                (1u << 1)
#define BDG_MC0_CODEWORDS_SHIFT     2
#define BDG_MC0_CODEWORDS_MASK      0x000000FCu
#define BDG_MC0_LIFT_M_SHIFT        8
#define BDG_MC0_LIFT_M_MASK         0x00001F00u
#define BDG_MC0_ROWS_SHIFT          16
#define BDG_MC0_ROWS_MASK           0x001F0000u
#define BDG_MC0_COLS_SHIFT          24
#define BDG_MC0_COLS_MASK           0x3F000000u
#define BDG_MC1_CODE_BASE_SHIFT     0
#define BDG_MC1_CODE_BASE_MASK      0x000007FFu
#define BDG_MC1_CODE_LEN_SHIFT      16
#define BDG_MC1_CODE_LEN_MASK       0x0FFF0000u
#define BDG_MC3_PUNCT_HI_SHIFT      0
#define BDG_MC3_PUNCT_HI_MASK       0x0000FFFFu
#define BDG_MC3_INFO_COLS_SHIFT     16
#define BDG_MC3_INFO_COLS_MASK      0x003F0000u

/* Code table: circulant i */
#define BDG_CODE_BASE           0x4000u
#define BDG_CODE(i)             (BDG_CODE_BASE + 4u * (i))
#define BDG_CODE_DEPTH          2048u
#define BDG_CIRC_SHIFT_MOD_SHIFT    0
#define BDG_CIRC_SHIFT_MOD_MASK     0x0000000Fu
#define BDG_CIRC_SHIFT_DIV_SHIFT    8
#define BDG_CIRC_SHIFT_DIV_MASK     0x00003F00u
#define BDG_CIRC_COL_SHIFT          16
#define BDG_CIRC_COL_MASK           0x003F0000u
#define BDG_CIRC_LAYER_END          (1u << 31)

/* Record headers in the rings: byte offsets of the 32-bit words and their fields */
#define BDG_REC_TYPE_FRAME          0xF5u
#define BDG_REC_TYPE_STATUS         0x5Au
#define BDG_REC_ID                  0x00u
#define BDG_REC_ID_BURST_SHIFT      0
#define BDG_REC_ID_BURST_MASK       0x000000FFu
#define BDG_REC_ID_ENTRY_SHIFT      8
#define BDG_REC_ID_ENTRY_MASK       0x00000F00u
#define BDG_REC_ID_PROFILE_SHIFT    12
#define BDG_REC_ID_PROFILE_MASK     0x00003000u
#define BDG_REC_ID_PAGE             (1u << 14)
#define BDG_REC_ID_MODCOD_SHIFT     16
#define BDG_REC_ID_MODCOD_MASK      0x003F0000u
#define BDG_REC_ID_TYPE_SHIFT       24
#define BDG_REC_ID_TYPE_MASK        0xFF000000u

#define BDG_FRAME_REC_INFO              0x04u
#define BDG_FRAME_REC_CW_INDEX_SHIFT    0
#define BDG_FRAME_REC_CW_INDEX_MASK     0x0000003Fu
#define BDG_FRAME_REC_CODEWORDS_SHIFT   6
#define BDG_FRAME_REC_CODEWORDS_MASK    0x00000FC0u
#define BDG_FRAME_REC_CRC_OK            (1u << 12)
#define BDG_FRAME_REC_PARITY_OK         (1u << 13)
#define BDG_FRAME_REC_TRUNCATED         (1u << 14)
#define BDG_FRAME_REC_OVERRUN           (1u << 15)
#define BDG_FRAME_REC_ITERATIONS_SHIFT  16
#define BDG_FRAME_REC_ITERATIONS_MASK   0x003F0000u
#define BDG_FRAME_REC_SIZES             0x08u
#define BDG_FRAME_REC_PAYLOAD_BYTES_SHIFT 0
#define BDG_FRAME_REC_PAYLOAD_BYTES_MASK  0x0000FFFFu
#define BDG_FRAME_REC_RECORD_BYTES_SHIFT  16
#define BDG_FRAME_REC_RECORD_BYTES_MASK   0xFFFF0000u
#define BDG_FRAME_REC_SEQUENCE          0x0Cu
#define BDG_FRAME_REC_CRC_RECEIVED      0x10u
#define BDG_FRAME_REC_CRC_COMPUTED      0x14u
#define BDG_FRAME_REC_ARRIVAL_LO        0x18u
#define BDG_FRAME_REC_ARRIVAL_HI        0x1Cu
#define BDG_FRAME_REC_BLOCK             0x20u

#define BDG_STATUS_REC_INFO             0x04u
#define BDG_STATUS_REC_MISSED           (1u << 0)
#define BDG_STATUS_REC_CONFIG_ERROR     (1u << 1)
#define BDG_STATUS_REC_WINDOW_CUT       (1u << 2)
#define BDG_STATUS_REC_OVERRUN          (1u << 3)
#define BDG_STATUS_REC_NO_DETECTION     (1u << 4)
#define BDG_STATUS_REC_EMPTY_ENTRY      (1u << 5)
#define BDG_STATUS_REC_TRUNCATED        (1u << 6)
#define BDG_STATUS_REC_SLIP             (1u << 7)
#define BDG_STATUS_REC_DETECT           (1u << 8)
#define BDG_STATUS_REC_LOCKED           (1u << 9)
#define BDG_STATUS_REC_FRAMES_SHIFT     10
#define BDG_STATUS_REC_FRAMES_MASK      0x0000FC00u
#define BDG_STATUS_REC_FRAMES_CRC_OK_SHIFT 16
#define BDG_STATUS_REC_FRAMES_CRC_OK_MASK  0x003F0000u
#define BDG_STATUS_REC_FRAMES_PARITY_OK_SHIFT 22
#define BDG_STATUS_REC_FRAMES_PARITY_OK_MASK  0x0FC00000u
#define BDG_STATUS_REC_PM_QPSK         (1u << 28)
#define BDG_STATUS_REC_CARRIER_PM      (1u << 29)
#define BDG_STATUS_REC_CMB_WORDS       (1u << 30)
#define BDG_STATUS_REC_SEQ_MARGIN       0x08u
#define BDG_STATUS_REC_SEQUENCE_SHIFT   0
#define BDG_STATUS_REC_SEQUENCE_MASK    0x0000FFFFu
#define BDG_STATUS_REC_MARGIN_SHIFT     16
#define BDG_STATUS_REC_MARGIN_MASK      0xFFFF0000u
#define BDG_STATUS_REC_DROPPED          0x0Cu
#define BDG_STATUS_REC_WIN_TIME_LO      0x10u
#define BDG_STATUS_REC_WIN_TIME_HI      0x14u
#define BDG_STATUS_REC_ARRIVAL_OFFSET   0x18u
#define BDG_STATUS_REC_PEAK             0x1Cu
#define BDG_STATUS_REC_NOISE            0x20u
#define BDG_STATUS_REC_PEAK_POS         0x24u
#define BDG_STATUS_REC_PEAK_BIN_SHIFT   0
#define BDG_STATUS_REC_PEAK_BIN_MASK    0x000003FFu
#define BDG_STATUS_REC_PEAK_HYP_SHIFT   10
#define BDG_STATUS_REC_PEAK_HYP_MASK    0x001FFC00u
#define BDG_STATUS_REC_SLIPS_SHIFT      24
#define BDG_STATUS_REC_SLIPS_MASK       0xFF000000u
#define BDG_STATUS_REC_INDEX            0x28u
#define BDG_STATUS_REC_INDEX_SHIFT      0
#define BDG_STATUS_REC_INDEX_MASK       0x0001FFFFu
#define BDG_STATUS_REC_INDEX_FRAC_SHIFT 24
#define BDG_STATUS_REC_INDEX_FRAC_MASK  0xFF000000u
#define BDG_STATUS_REC_FREQUENCY        0x2Cu
#define BDG_STATUS_REC_PHASE_AMPLITUDE  0x30u
#define BDG_STATUS_REC_SNR              0x34u
#define BDG_STATUS_REC_CARRIER_FREQ     0x38u
#define BDG_STATUS_REC_TIMING_RATE      0x3Cu

/* Status record combiner words, present when BDG_STATUS_REC_CMB_WORDS is set */
#define BDG_STATUS_REC_BYTES            64u
#define BDG_STATUS_REC_CMB_BYTES        80u
#define BDG_STATUS_REC_CMB_FLAGS        0x40u
#define BDG_STATUS_REC_CMB_SOURCE_SHIFT 0
#define BDG_STATUS_REC_CMB_SOURCE_MASK  0x00000003u
#define BDG_STATUS_REC_CMB_SOURCE_A     0u
#define BDG_STATUS_REC_CMB_SOURCE_B     1u
#define BDG_STATUS_REC_CMB_SOURCE_SUM   2u
#define BDG_STATUS_REC_CMB_LOCKED       (1u << 2)
#define BDG_STATUS_REC_CMB_FALLBACK     (1u << 3)
#define BDG_STATUS_REC_CMB_ALIGN_ERROR  (1u << 4)
#define BDG_STATUS_REC_CMB_DELAY_ERROR  (1u << 5)
#define BDG_STATUS_REC_CMB_ALIGNED      (1u << 6)
#define BDG_STATUS_REC_CMB_TAU          0x44u
#define BDG_STATUS_REC_CMB_THETA        0x48u

#endif
