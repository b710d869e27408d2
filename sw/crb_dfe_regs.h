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

#define CRB_RESERVED_BASE           0x8000u  /* to 0xffff, answers pslverr */

#define CRB_IRQ_CHAIN(c)            (1u << (c))
#define CRB_IRQ_STROBE_ERR          (1u << 8)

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

/* predistortion branch delays: shadow set and active set, branch b */
#define CRB_CH_DPD_TAP(b)           (0x0c0u + 0x4u * (b))
#define CRB_CH_DPD_TAP_ACTIVE(b)    (0x100u + 0x4u * (b))

#define CRB_DPD_TAP_MEM_SHIFT       0
#define CRB_DPD_TAP_MEM_MASK        0x3u
#define CRB_DPD_TAP_LAG_SHIFT       4
#define CRB_DPD_TAP_LAG_MASK        0x7u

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

#endif
