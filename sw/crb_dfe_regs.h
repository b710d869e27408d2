#ifndef CRB_DFE_REGS_H
#define CRB_DFE_REGS_H

/* APB register map of Crabapple-DFE, byte addresses, 32-bit registers */

#define CRB_ID_VALUE                0x43524244u
#define CRB_VERSION_VALUE           0x00010000u

/* global */
#define CRB_ID                      0x0000u
#define CRB_VERSION                 0x0004u
#define CRB_CONFIG                  0x0008u
#define CRB_CTRL                    0x0010u
#define CRB_OBS_CTRL                0x0014u
#define CRB_STATUS                  0x0018u
#define CRB_IRQ_STATUS              0x0020u
#define CRB_IRQ_ENABLE              0x0024u

#define CRB_CONFIG_CHAINS_SHIFT     0
#define CRB_CONFIG_CARRIERS_SHIFT   4
#define CRB_CONFIG_STAGES_SHIFT     8
#define CRB_CONFIG_GENERATORS_SHIFT 12
#define CRB_CONFIG_BRANCHES_SHIFT   16
#define CRB_CONFIG_FIELD_MASK       0xfu
#define CRB_CONFIG_BRANCHES_MASK    0xffu

#define CRB_CTRL_CHAIN_RESET(c)     (1u << (c))

#define CRB_OBS_CTRL_CHAIN_SEL_MASK 0x3u

#define CRB_STATUS_STARTED          (1u << 0)

/* external register blocks, 4 KiB each; 2, 3, 6 and 7 answer pslverr */
#define CRB_EXT_BLOCK_BASE(k)       (0x8000u + 0x1000u * (k))
#define CRB_EXT_ADAPT_BASE          0x8000u
#define CRB_EXT_ADAPT_COEF_BASE     0x9000u
#define CRB_EXT_STATS_BASE          0xc000u
#define CRB_EXT_PROTECT_BASE        0xd000u

#define CRB_IRQ_CHAIN(c)            (1u << (c))
#define CRB_IRQ_STROBE_ERR          (1u << 8)
#define CRB_IRQ_BLOCK(k)            (1u << (16 + (k)))

/* per chain */
#define CRB_CHAIN_BASE(c)           (0x1000u + 0x1000u * (c))

#define CRB_CH_CTRL                 0x000u
#define CRB_CH_STATUS               0x004u
#define CRB_CH_IRQ_STATUS           0x008u
#define CRB_CH_IRQ_ENABLE           0x00cu
#define CRB_CH_PLAN_ARM             0x010u
#define CRB_CH_SWAP                 0x014u

#define CRB_CH_CTRL_DPD_BYPASS      (1u << 0)

#define CRB_CH_STATUS_PLAN_ARMED    (1u << 0)
#define CRB_CH_STATUS_PLAN_LOCK     (1u << 1)
#define CRB_CH_STATUS_SWAP_PENDING  (1u << 2)
#define CRB_CH_STATUS_LUT_BANK      (1u << 3)
#define CRB_CH_STATUS_PULSE_BANK    (1u << 4)
#define CRB_CH_STATUS_PULSE_DRAIN   (1u << 5)
#define CRB_CH_STATUS_IN_RESET      (1u << 6)
#define CRB_CH_STATUS_RUNNING       (1u << 7)
#define CRB_CH_STATUS_LUT_SW_OWN    (1u << 8)

#define CRB_CH_IRQ_UNDERFLOW(k)     (1u << (k))
#define CRB_CH_IRQ_DAC_DROP         (1u << 4)
#define CRB_CH_IRQ_COMB_SAT         (1u << 5)
#define CRB_CH_IRQ_CFR_SAT          (1u << 6)
#define CRB_CH_IRQ_PEAK_DROP        (1u << 7)
#define CRB_CH_IRQ_DPD_SAT          (1u << 8)
#define CRB_CH_IRQ_OUT_SAT          (1u << 9)
#define CRB_CH_IRQ_PLAN_DONE        (1u << 10)
#define CRB_CH_IRQ_SWAP_DONE        (1u << 11)

#define CRB_CH_PLAN_ARM_ARM         (1u << 0)
#define CRB_CH_SWAP_REQUEST         (1u << 0)

/* carrier plan shadow, carrier k */
#define CRB_CH_CAR_CTRL(k)          (0x040u + 0x10u * (k))
#define CRB_CH_CAR_FREQ(k)          (0x044u + 0x10u * (k))
#define CRB_CH_CAR_PHASE(k)         (0x048u + 0x10u * (k))

#define CRB_CAR_CTRL_ENABLE         (1u << 0)
#define CRB_CAR_CTRL_GAIN_SHIFT     16
#define CRB_CAR_CTRL_GAIN_MASK      0xffffu
#define CRB_CAR_GAIN_UNITY          0x4000u

/* crest factor reduction, stage s */
#define CRB_CH_CFR_THRESH(s)        (0x080u + 0x10u * (s))
#define CRB_CH_CFR_CTRL(s)          (0x084u + 0x10u * (s))

#define CRB_CFR_THRESH_MASK         0xffffu
#define CRB_CFR_CTRL_WINDOW_MASK    0x1fu
#define CRB_CFR_CTRL_BYPASS         (1u << 8)
#define CRB_CFR_WINDOW_MIN          2u
#define CRB_CFR_WINDOW_MAX          16u

/* predistortion branch settings: shadow set and active set, branch b */
#define CRB_CH_DPD_TAP(b)           (0x0c0u + 0x4u * (b))
#define CRB_CH_DPD_TAP_ACTIVE(b)    (0x100u + 0x4u * (b))

/* fields of CRB_CH_DPD_TAP, CRB_CH_DPD_TAP_ACTIVE and CRB_ADAPT_TAP */
#define CRB_DPD_TAP_MEM_SHIFT       0
#define CRB_DPD_TAP_MEM_MASK        0x3u
#define CRB_DPD_TAP_LAG_SHIFT       4
#define CRB_DPD_TAP_LAG_MASK        0x7u
#define CRB_DPD_TAP_SOURCE_SHIFT    8
#define CRB_DPD_TAP_SOURCE_MASK     0x3u
#define CRB_DPD_TAP_INDEX_SHIFT     12
#define CRB_DPD_TAP_INDEX_MASK      0x3u

#define CRB_DPD_SOURCE_U            0u
#define CRB_DPD_SOURCE_A            1u
#define CRB_DPD_SOURCE_B            2u

#define CRB_DPD_INDEX_U             0u
#define CRB_DPD_INDEX_A             1u
#define CRB_DPD_INDEX_B             2u
#define CRB_DPD_INDEX_JOINT         3u

/* output conditioner */
#define CRB_CH_OC_DELAY             0x140u
#define CRB_CH_OC_GAIN              0x144u
#define CRB_CH_OC_IQ_I              0x148u
#define CRB_CH_OC_IQ_Q              0x14cu
#define CRB_CH_OC_DC                0x150u
#define CRB_CH_OC_RAMP              0x154u

#define CRB_OC_DELAY_INT_SHIFT      0
#define CRB_OC_DELAY_INT_MASK       0x1fu
#define CRB_OC_DELAY_FRAC_SHIFT     8
#define CRB_OC_DELAY_FRAC_MASK      0x3fu
#define CRB_OC_RAMP_LOG2_MASK       0xfu
#define CRB_OC_RAMP_LOG2_MAX        10u
#define CRB_OC_COEF_MASK            0xffffu
#define CRB_OC_IQ_FROM_I_SHIFT      0   /* IQ_I: ii, IQ_Q: qi */
#define CRB_OC_IQ_FROM_Q_SHIFT      16  /* IQ_I: iq, IQ_Q: qq */
#define CRB_OC_DC_I_SHIFT           0
#define CRB_OC_DC_Q_SHIFT           16
#define CRB_OC_UNITY                0x4000u

/* counters, 32-bit saturating, any write clears */
#define CRB_CH_CNT_UNDERFLOW(k)     (0x180u + 0x4u * (k))
#define CRB_CH_CNT_COMB_SAT         0x190u
#define CRB_CH_CNT_DPD_SAT          0x194u
#define CRB_CH_CNT_OUT_SAT          0x198u
#define CRB_CH_CNT_DAC_DROP         0x19cu
#define CRB_CH_CNT_CFR_SAT(s)       (0x1a0u + 0x10u * (s))
#define CRB_CH_CNT_PEAK_DET(s)      (0x1a4u + 0x10u * (s))
#define CRB_CH_CNT_PEAK_DROP(s)     (0x1a8u + 0x10u * (s))
#define CRB_CH_CNT_CFR_CLIP(s)      (0x1acu + 0x10u * (s))

/* peak drop log */
#define CRB_CH_DROPLOG_STATUS       0x200u
#define CRB_CH_DROPLOG_INDEX(e)     (0x240u + 0x8u * (e))
#define CRB_CH_DROPLOG_INFO(e)      (0x244u + 0x8u * (e))

#define CRB_DROPLOG_COUNT_MASK      0x1fu
#define CRB_DROPLOG_OVERFLOW        (1u << 8)
#define CRB_DROPLOG_DEPTH           16u
#define CRB_DROPLOG_INFO_MAG_MASK   0xffffu
#define CRB_DROPLOG_INFO_STAGE_SHIFT 16
#define CRB_DROPLOG_INFO_STAGE_MASK 0x3u

/* AXI4 memory map, byte addresses */
#define CRB_MEM_LUT_BASE            0x00000u
#define CRB_MEM_LUT_CHAIN(c)        (0x00000u + 0x4000u * (c))
#define CRB_MEM_LUT_BRANCH(c, b)    (CRB_MEM_LUT_CHAIN(c) + 0x400u * (b))
#define CRB_MEM_PULSE_BASE          0x10000u
#define CRB_MEM_PULSE_CHAIN(c)      (0x10000u + 0x800u * (c))
#define CRB_MEM_PULSE_STAGE(c, s)   (CRB_MEM_PULSE_CHAIN(c) + 0x200u * (s))
#define CRB_MEM_TX_CAPTURE_BASE     0x20000u
#define CRB_MEM_OBS_CAPTURE_BASE    0x30000u
#define CRB_MEM_CAPTURE_SAMPLE(n)   (4u * (n))

/* adaptation engine, blocks 0x8000 and 0x9000 */
/* block 0x8000, offsets from CRB_EXT_ADAPT_BASE */
#define CRB_ADAPT_CTRL              0x000u
#define CRB_ADAPT_ENABLE            0x004u
#define CRB_ADAPT_START             0x008u
#define CRB_ADAPT_STATUS            0x00cu
#define CRB_ADAPT_IRQ_STATUS        0x010u
#define CRB_ADAPT_IRQ_ENABLE        0x014u
#define CRB_ADAPT_HOLDOFF           0x020u
#define CRB_ADAPT_LEAD_IN           0x024u
#define CRB_ADAPT_OBS_DELAY         0x028u
#define CRB_ADAPT_CLIP              0x02cu
#define CRB_ADAPT_TX_POWER_MIN      0x030u
#define CRB_ADAPT_OBS_POWER_MIN     0x034u
#define CRB_ADAPT_PEAK_MIN          0x038u
#define CRB_ADAPT_RHO               0x03cu
#define CRB_ADAPT_SAT_LIMIT         0x040u
#define CRB_ADAPT_LEAD_IN_TIMEOUT   0x044u
#define CRB_ADAPT_LAMBDA            0x050u
#define CRB_ADAPT_DAMP_FLOOR        0x054u
#define CRB_ADAPT_DIAG_FLOOR        0x058u
#define CRB_ADAPT_CROSS_FLOOR       0x05cu
#define CRB_ADAPT_EPSILON           0x060u
#define CRB_ADAPT_LAST_RESULT       0x080u
#define CRB_ADAPT_LAST_CAPTURE      0x084u
#define CRB_ADAPT_LAST_TX_POWER     0x088u
#define CRB_ADAPT_LAST_OBS_POWER    0x08cu
#define CRB_ADAPT_LAST_OBS_PEAK     0x090u
#define CRB_ADAPT_LAST_ALIGN        0x094u
#define CRB_ADAPT_LAST_GAIN_I       0x098u
#define CRB_ADAPT_LAST_GAIN_Q       0x09cu
#define CRB_ADAPT_LAST_V_PEAK       0x0a0u
#define CRB_ADAPT_LAST_ILL          0x0a4u
#define CRB_ADAPT_LAST_SAT          0x0a8u
#define CRB_ADAPT_LAST_CLOCKS       0x0acu
#define CRB_ADAPT_CNT_DONE(c)       (0x100u + 0x40u * (c))
#define CRB_ADAPT_CNT_REJECT(c, r)  (0x104u + 0x40u * (c) + 0x4u * (r))

#define CRB_ADAPT_CTRL_MODE_MASK    0x3u
#define CRB_ADAPT_MODE_CONTINUOUS   0u
#define CRB_ADAPT_MODE_SINGLE       1u
#define CRB_ADAPT_MODE_CAPTURE      2u
#define CRB_ADAPT_CTRL_CHECK_OFF    (1u << 4)
#define CRB_ADAPT_CTRL_OBS_OVERRIDE (1u << 5)
#define CRB_ADAPT_CTRL_RESET        (1u << 8)

#define CRB_ADAPT_ENABLE_CHAIN(c)   (1u << (c))

#define CRB_ADAPT_START_START       (1u << 0)
#define CRB_ADAPT_START_CHAIN_SHIFT 4
#define CRB_ADAPT_START_CHAIN_MASK  0x3u
#define CRB_ADAPT_START_RELEASE     (1u << 8)

#define CRB_ADAPT_STATUS_STATE_MASK 0xfu
#define CRB_ADAPT_STATUS_CHAIN_SHIFT 4
#define CRB_ADAPT_STATUS_CHAIN_MASK 0x3u
#define CRB_ADAPT_STATUS_IN_RESET   (1u << 8)
#define CRB_ADAPT_STATUS_BUFFERS    (1u << 9)
#define CRB_ADAPT_STATUS_SW_OWN(c)  (1u << (16 + (c)))

/* sequencer states, CRB_ADAPT_STATUS.STATE */
#define CRB_ADAPT_STATE_IDLE        0u
#define CRB_ADAPT_STATE_SETTLE      1u
#define CRB_ADAPT_STATE_LEAD_IN     2u
#define CRB_ADAPT_STATE_CAPTURE     3u
#define CRB_ADAPT_STATE_ALIGN       4u
#define CRB_ADAPT_STATE_ACCUM       5u
#define CRB_ADAPT_STATE_SOLVE       6u
#define CRB_ADAPT_STATE_SYNTH_WAIT  7u
#define CRB_ADAPT_STATE_SYNTH       8u
#define CRB_ADAPT_STATE_SWAP        9u
#define CRB_ADAPT_STATE_HOLD        10u
#define CRB_ADAPT_STATE_CHECK       11u
#define CRB_ADAPT_STATE_END         12u
#define CRB_ADAPT_STATE_DRAIN       13u

#define CRB_ADAPT_IRQ_DONE          (1u << 0)
#define CRB_ADAPT_IRQ_REJECT        (1u << 1)
#define CRB_ADAPT_IRQ_ILL           (1u << 2)
#define CRB_ADAPT_IRQ_CAPTURED      (1u << 3)

#define CRB_ADAPT_CLIP_LEVEL_MASK   0x7fffu
#define CRB_ADAPT_CLIP_LIMIT_SHIFT  16
#define CRB_ADAPT_CLIP_LIMIT_MASK   0x7fffu
#define CRB_ADAPT_SAT_LIMIT_MASK    0xfffu
#define CRB_ADAPT_LEAD_IN_TIMEOUT_MASK 0xffffffu
#define CRB_ADAPT_LEAD_IN_TIMEOUT_RESET 0x00400000u

/* rejection reasons, index r of CRB_ADAPT_CNT_REJECT and LAST_RESULT.REASON */
#define CRB_ADAPT_REASON_UPLINK     0u
#define CRB_ADAPT_REASON_SWITCH     1u
#define CRB_ADAPT_REASON_GAP        2u
#define CRB_ADAPT_REASON_CLIP       3u
#define CRB_ADAPT_REASON_LOW_POWER  4u
#define CRB_ADAPT_REASON_LOW_PEAK   5u
#define CRB_ADAPT_REASON_GATE       6u
#define CRB_ADAPT_REASON_ALIGN      7u
#define CRB_ADAPT_REASON_ILL        8u
#define CRB_ADAPT_REASON_OVERFLOW   9u
#define CRB_ADAPT_NUM_REASONS       10u

#define CRB_ADAPT_RESULT_CHAIN_MASK 0x3u
#define CRB_ADAPT_RESULT_SWAPPED    (1u << 4)
#define CRB_ADAPT_RESULT_REJECTED   (1u << 5)
#define CRB_ADAPT_RESULT_REASON_SHIFT 8
#define CRB_ADAPT_RESULT_REASON_MASK 0xfu

#define CRB_ADAPT_CAPTURE_CLIP_MASK 0x7fffu
#define CRB_ADAPT_CAPTURE_UPLINK    (1u << 16)
#define CRB_ADAPT_CAPTURE_SWITCH    (1u << 17)
#define CRB_ADAPT_CAPTURE_GAP       (1u << 18)
#define CRB_ADAPT_CAPTURE_GATE      (1u << 19)

#define CRB_ADAPT_ALIGN_LAG_MASK    0xffu
#define CRB_ADAPT_ALIGN_FRAC_SHIFT  8
#define CRB_ADAPT_ALIGN_FRAC_MASK   0x3fu
#define CRB_ADAPT_ALIGN_GAIN_SAT    (1u << 16)
#define CRB_ADAPT_ALIGN_QUALITY_LOW (1u << 17)
#define CRB_ADAPT_ALIGN_LAG_EDGE    (1u << 18)

#define CRB_ADAPT_ILL_PIVOT         (1u << 0)
#define CRB_ADAPT_ILL_NO_CROSS      (1u << 1)
#define CRB_ADAPT_ILL_NO_SIGNAL     (1u << 2)
#define CRB_ADAPT_ILL_ZERO          (1u << 3)

/* block 0x9000, offsets from CRB_EXT_ADAPT_COEF_BASE */
#define CRB_ADAPT_BASIS(j)          (0x000u + 0x4u * (j))
#define CRB_ADAPT_TAP(b)            (0x080u + 0x4u * (b))
#define CRB_ADAPT_COEF_RE(j)        (0x100u + 0x8u * (j))
#define CRB_ADAPT_COEF_IM(j)        (0x104u + 0x8u * (j))
#define CRB_ADAPT_BASIS_ENTRIES     24u

#define CRB_ADAPT_BASIS_BRANCH_MASK 0xfu
#define CRB_ADAPT_BASIS_POWER_SHIFT 4
#define CRB_ADAPT_BASIS_POWER_MASK  0x7u
#define CRB_ADAPT_BASIS_USED        (1u << 8)

/* statistics, block 0xc000 */
#define CRB_STATS_BASE              0xc000u

#define CRB_STATS_CTRL              0x000u
#define CRB_STATS_LENGTH            0x004u
#define CRB_STATS_CMD               0x008u
#define CRB_STATS_STATUS            0x00cu
#define CRB_STATS_IRQ_STATUS        0x010u
#define CRB_STATS_IRQ_ENABLE        0x014u
#define CRB_STATS_SAMPLES           0x020u
#define CRB_STATS_POWER_LO          0x024u
#define CRB_STATS_POWER_HI          0x028u
#define CRB_STATS_PEAK              0x02cu
#define CRB_STATS_THRESH(j)         (0x040u + 0x4u * (j))
#define CRB_STATS_CCDF(j)           (0x080u + 0x4u * (j))

#define CRB_STATS_CTRL_CHAIN_SHIFT  0
#define CRB_STATS_CTRL_CHAIN_MASK   0x3u
#define CRB_STATS_CTRL_TAP_SHIFT    4
#define CRB_STATS_CTRL_TAP_MASK     0x3u
#define CRB_STATS_TAP_CFR_IN        0u
#define CRB_STATS_TAP_CFR_OUT       1u
#define CRB_STATS_TAP_DPD_OUT       2u
#define CRB_STATS_CTRL_DL_ONLY      (1u << 8)
#define CRB_STATS_LENGTH_MAX        0x7fffffffu
#define CRB_STATS_CMD_START         (1u << 0)
#define CRB_STATS_CMD_ABORT         (1u << 1)
#define CRB_STATS_STATUS_BUSY       (1u << 0)
#define CRB_STATS_IRQ_DONE          (1u << 0)
#define CRB_STATS_THRESHOLDS        16u

/* counters, 32-bit saturating, any write clears; chain c, stage s, carrier k */
#define CRB_STATS_PEAK_DET(c, s)    (0x100u + 0x40u * (c) + 0x10u * (s))
#define CRB_STATS_PEAK_ALLOC(c, s)  (0x104u + 0x40u * (c) + 0x10u * (s))
#define CRB_STATS_PEAK_DROP(c, s)   (0x108u + 0x40u * (c) + 0x10u * (s))
#define CRB_STATS_SAT_GAIN(c, k)    (0x200u + 0x40u * (c) + 0x10u * (k))
#define CRB_STATS_SAT_HALFBAND(c, k) (0x204u + 0x40u * (c) + 0x10u * (k))
#define CRB_STATS_SAT_INTERP(c, k)  (0x208u + 0x40u * (c) + 0x10u * (k))

/* protection, block 0xd000 */
#define CRB_PROT_BASE               0xd000u

#define CRB_PROT_ALARM              0x000u
#define CRB_PROT_IRQ_ENABLE         0x004u
#define CRB_PROT_CH_CTRL(c)         (0x040u + 0x20u * (c))
#define CRB_PROT_CH_POWER_LIMIT(c)  (0x044u + 0x20u * (c))
#define CRB_PROT_CH_RATIO_LIMIT(c)  (0x048u + 0x20u * (c))
#define CRB_PROT_CH_FLOOR(c)        (0x04cu + 0x20u * (c))
#define CRB_PROT_CH_OUT_POWER(c)    (0x050u + 0x20u * (c))
#define CRB_PROT_CH_IN_POWER(c)     (0x054u + 0x20u * (c))

#define CRB_PROT_ALARM_POWER(c)     (1u << (c))
#define CRB_PROT_ALARM_RATIO(c)     (1u << (8 + (c)))
#define CRB_PROT_CTRL_POWER_EN      (1u << 0)
#define CRB_PROT_CTRL_RATIO_EN      (1u << 1)
#define CRB_PROT_CTRL_WINDOW_SHIFT  8
#define CRB_PROT_CTRL_WINDOW_MASK   0xfu
#define CRB_PROT_WINDOW_LOG2_MIN    6u
#define CRB_PROT_WINDOW_LOG2_MAX    12u
#define CRB_PROT_RATIO_MASK         0xffffu
#define CRB_PROT_RATIO_UNITY        0x1000u  /* Q4.12 */

#endif
