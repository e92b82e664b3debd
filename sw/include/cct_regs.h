#ifndef CCT_REGS_H
#define CCT_REGS_H

/* Register offsets */
#define CCT_REG_ID                0x0000u
#define CCT_REG_BUILD             0x0004u
#define CCT_REG_CTRL              0x0008u
#define CCT_REG_STATUS            0x000Cu
#define CCT_REG_LANE_ENABLE       0x0010u
#define CCT_REG_SEED_THR          0x0020u
#define CCT_REG_NBR_THR           0x0024u
#define CCT_REG_PU_CUT            0x0028u
#define CCT_REG_JET_THR           0x002Cu
#define CCT_REG_HT_THR            0x0030u
#define CCT_REG_BCID_STEP         0x0034u
#define CCT_REG_ORBIT_LEN         0x0038u
#define CCT_REG_LANE_SKEW(k)      (0x0080u + 4u * (unsigned)(k))
#define CCT_REG_CNT_EVENTS        0x0100u
#define CCT_REG_CNT_DROPPED       0x0108u
#define CCT_REG_CNT_UNCONVERGED   0x0110u
#define CCT_REG_CNT_SEED_OVERFLOW 0x0118u
#define CCT_REG_CNT_FAR_DROP      0x0120u
#define CCT_REG_CNT_RESYNC        0x0128u
#define CCT_REG_CNT_CLUSTERS      0x0130u
#define CCT_REG_CNT_JETS          0x0138u
#define CCT_REG_CNT_LANE_ERR(k)   (0x0200u + 8u * (unsigned)(k))
#define CCT_REG_SPY_CTRL          0x0300u
#define CCT_REG_SPY_STATUS        0x0304u
#define CCT_REG_SPY_MATCH         0x0308u
#define CCT_REG_SPY_EVENT         0x030Cu
#define CCT_REG_CAL(r, s)         (0x1000u + 4u * (16u * (unsigned)(r) + (unsigned)(s)))
#define CCT_REG_MASK_LO(p)        (0x2000u + 8u * (unsigned)(p))
#define CCT_REG_MASK_HI(p)        (0x2004u + 8u * (unsigned)(p))

/* Counters are 64 bits, low word at the offset and high word 4 bytes above */
#define CCT_CNT_HIGH_WORD         0x0004u

/* Sizes */
#define CCT_NUM_PHI               72u
#define CCT_NUM_SEGMENTS          16u
#define CCT_ID_VALUE              0x43435401u

/* Access responses */
#define CCT_RESP_OKAY             0u
#define CCT_RESP_SLVERR           2u

/* BUILD */
#define CCT_BUILD_NE_SHIFT        0u
#define CCT_BUILD_NE_MASK         0x000000FFu
#define CCT_BUILD_NL_SHIFT        8u
#define CCT_BUILD_NL_MASK         0x00000F00u
#define CCT_BUILD_LATENCY_SHIFT   16u
#define CCT_BUILD_LATENCY_MASK    0xFFFF0000u

/* CTRL, write one to act */
#define CCT_CTRL_COMMIT_SHIFT     0u
#define CCT_CTRL_COMMIT_MASK      0x00000001u
#define CCT_CTRL_RESYNC_SHIFT     1u
#define CCT_CTRL_RESYNC_MASK      0x00000002u
#define CCT_CTRL_SNAPSHOT_SHIFT   2u
#define CCT_CTRL_SNAPSHOT_MASK    0x00000004u

/* STATUS */
#define CCT_STATUS_LOCKED_SHIFT         0u
#define CCT_STATUS_LOCKED_MASK          0x00000001u
#define CCT_STATUS_COMMIT_PENDING_SHIFT 1u
#define CCT_STATUS_COMMIT_PENDING_MASK  0x00000002u
#define CCT_STATUS_RESYNC_ACTIVE_SHIFT  2u
#define CCT_STATUS_RESYNC_ACTIVE_MASK   0x00000004u
#define CCT_STATUS_EVER_LOCKED_SHIFT    3u
#define CCT_STATUS_EVER_LOCKED_MASK     0x00000008u
#define CCT_STATUS_PHASE_SHIFT          8u
#define CCT_STATUS_PHASE_MASK           0x00007F00u

/* Settings */
#define CCT_SEED_THR_MASK         0x00001FFFu
#define CCT_NBR_THR_MASK          0x00001FFFu
#define CCT_PU_CUT_MASK           0x00001FFFu
#define CCT_JET_THR_MASK          0x0000FFFFu
#define CCT_HT_THR_MASK           0x0000FFFFu
#define CCT_BCID_STEP_MASK        0x00000FFFu
#define CCT_ORBIT_LEN_MASK        0x00000FFFu

/* LANE_SKEW */
#define CCT_LANE_SKEW_MASK        0x0000001Fu

/* CAL, identity is gain 0x100 and offset 0 */
#define CCT_CAL_GAIN_SHIFT        0u
#define CCT_CAL_GAIN_MASK         0x0000FFFFu
#define CCT_CAL_OFFSET_SHIFT      16u
#define CCT_CAL_OFFSET_MASK       0xFFFF0000u
#define CCT_CAL_GAIN_FRAC_BITS    8u
#define CCT_CAL_SEGMENT_SHIFT     9u
#define CCT_CAL_IDENTITY          0x00000100u

/* SPY_CTRL, write one to act, one command per write */
#define CCT_SPY_CTRL_ARM_MASK             0x00000001u
#define CCT_SPY_CTRL_DISARM_MASK          0x00000002u
#define CCT_SPY_CTRL_READ_IN_MASK         0x00000004u
#define CCT_SPY_CTRL_READ_OUT_MASK        0x00000008u

/* SPY_STATUS */
#define CCT_SPY_STATUS_ARMED_MASK         0x00000001u
#define CCT_SPY_STATUS_TRIGGERED_MASK     0x00000002u
#define CCT_SPY_STATUS_IN_CAPTURED_MASK   0x00000004u
#define CCT_SPY_STATUS_OUT_CAPTURED_MASK  0x00000008u
#define CCT_SPY_STATUS_OUT_DROPPED_MASK   0x00000010u
#define CCT_SPY_STATUS_READING_MASK       0x00000020u
#define CCT_SPY_STATUS_READ_SEL_MASK      0x00000040u

/* SPY_MATCH */
#define CCT_SPY_MATCH_BCID_SHIFT          0u
#define CCT_SPY_MATCH_BCID_MASK           0x00000FFFu
#define CCT_SPY_MATCH_ENABLE_MASK         0x00010000u

/* SPY_EVENT */
#define CCT_SPY_EVENT_NUMBER_SHIFT        0u
#define CCT_SPY_EVENT_NUMBER_MASK         0x0000FFFFu
#define CCT_SPY_EVENT_BCID_SHIFT          16u
#define CCT_SPY_EVENT_BCID_MASK           0x0FFF0000u

/* Spy packets: a descriptor word, then the buffer */
#define CCT_SPY_IN_WORDS(nl)              (1u + 74u * (unsigned)(nl))
#define CCT_SPY_OUT_WORDS                 81u
#define CCT_SPY_MARKER_SHIFT              56u
#define CCT_SPY_MARKER_IN                 0x5Au
#define CCT_SPY_MARKER_OUT                0x5Bu
#define CCT_SPY_DESC_FAIL_SHIFT           28u
#define CCT_SPY_DESC_HEADER_SHIFT         38u

/* MASK_LO holds eta 0 to 31 and MASK_HI eta 32 and up */
#define CCT_MASK_HI_FIRST_ETA     32u

#endif
