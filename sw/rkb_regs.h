#ifndef RKB_REGS_H
#define RKB_REGS_H

/* register offsets, bytes from the APB base */
#define RKB_ID                    0x000u
#define RKB_VERSION               0x004u
#define RKB_CTRL                  0x008u
#define RKB_CMD                   0x00Cu
#define RKB_STATUS                0x010u
#define RKB_FRAME_LEN             0x014u
#define RKB_FRAME_LEN_ACTIVE      0x018u
#define RKB_PRF_PERIOD            0x020u
#define RKB_TR_LEAD               0x024u
#define RKB_TR_LAG                0x028u
#define RKB_TGC_DELAY             0x02Cu
#define RKB_STATE_LENGTH          0x030u
#define RKB_SOUND_SCALE           0x034u
#define RKB_LENS_DELAY            0x038u
#define RKB_NCO_INC               0x03Cu
#define RKB_GROUP_DELAY2          0x040u
#define RKB_GROUP_DELAY4          0x044u
#define RKB_TEST_PATTERN          0x048u
#define RKB_GAIN_MAX              0x04Cu
#define RKB_PROBE_END0_X          0x050u
#define RKB_PROBE_END0_Z          0x054u
#define RKB_PROBE_END1_X          0x058u
#define RKB_PROBE_END1_Z          0x05Cu
#define RKB_DEAD_MASK(w)          (0x060u + 4u * (unsigned)(w))
#define RKB_RING_BASE_LO          0x070u
#define RKB_RING_BASE_HI          0x074u
#define RKB_RING_SIZE             0x078u
#define RKB_RING_WRITE            0x07Cu
#define RKB_RING_READ             0x080u
#define RKB_INT_STATUS            0x084u
#define RKB_INT_ENABLE            0x088u
#define RKB_SEQUENCE              0x08Cu
#define RKB_FRAME_COUNT           0x090u
#define RKB_DROP_COUNT            0x094u
#define RKB_OVERFLOW_COUNT        0x098u
#define RKB_REJECT_COUNT          0x09Cu
#define RKB_MISSED_TRIG_COUNT     0x0A0u
#define RKB_OOW_COUNT             0x0A4u
#define RKB_SAT_COUNT             0x0A8u
#define RKB_AFE_ERROR_COUNT       0x0ACu
#define RKB_CASCADE_ERROR_COUNT   0x0B0u
#define RKB_PATTERN_ERR(k)        (0x0C0u + 4u * (unsigned)(k))

#define RKB_DEAD_MASK_WORDS       4u
#define RKB_AFE_LANES             16u

/* identification */
#define RKB_ID_VALUE              0x524B4246u
#define RKB_VERSION_VALUE         0x00010000u

/* reset values */
#define RKB_PRF_PERIOD_RESET      42500u
#define RKB_STATE_LENGTH_RESET    1u
#define RKB_SOUND_SCALE_RESET     14468987u
#define RKB_NCO_INC_RESET         505290270u
#define RKB_GROUP_DELAY2_RESET    208u
#define RKB_GROUP_DELAY4_RESET    200u
#define RKB_GAIN_MAX_RESET        65535u

/* CTRL */
#define RKB_CTRL_TRIG_SHIFT       0u
#define RKB_CTRL_TRIG_MASK        0x00000003u
#define RKB_CTRL_ROLE_SHIFT       2u
#define RKB_CTRL_ROLE_MASK        0x0000000Cu

#define RKB_TRIG_EXTERNAL         0u
#define RKB_TRIG_TIMER            1u
#define RKB_TRIG_SOFTWARE         2u
#define RKB_TRIG_NONE             3u

#define RKB_ROLE_SINGLE           0u
#define RKB_ROLE_PRIMARY          1u
#define RKB_ROLE_SECONDARY        2u

/* CMD, write only */
#define RKB_CMD_ARM               (1u << 0)
#define RKB_CMD_STOP              (1u << 1)
#define RKB_CMD_COMMIT            (1u << 2)
#define RKB_CMD_SOFT_TRIGGER      (1u << 3)
#define RKB_CMD_RING_REARM        (1u << 4)

/* STATUS */
#define RKB_STATUS_RUNNING        (1u << 0)
#define RKB_STATUS_COMMIT_PENDING (1u << 1)
#define RKB_STATUS_ACTIVE_BANK    (1u << 2)
#define RKB_STATUS_IN_FLIGHT      (1u << 3)
#define RKB_STATUS_DMA_STOPPED    (1u << 4)
#define RKB_STATUS_DMA_BUSY       (1u << 5)
#define RKB_STATUS_EVENT_SHIFT    8u
#define RKB_STATUS_EVENT_MASK     0x0000FF00u
#define RKB_STATUS_FIRING_SHIFT   16u
#define RKB_STATUS_FIRING_MASK    0x00FF0000u

/* register fields */
#define RKB_FRAME_LEN_MASK        0x000001FFu
#define RKB_FRAME_LEN_MAX         256u
#define RKB_TR_LEAD_MASK          0x0000003Fu
#define RKB_TR_LAG_MASK           0x0000FFFFu
#define RKB_TGC_DELAY_MASK        0x0000FFFFu
#define RKB_STATE_LENGTH_MASK     0x000000FFu
#define RKB_SOUND_SCALE_MASK      0x01FFFFFFu
#define RKB_LENS_DELAY_MASK       0x0000FFFFu
#define RKB_GROUP_DELAY_MASK      0x00000FFFu
#define RKB_TEST_PATTERN_MASK     0x00000003u
#define RKB_GAIN_MAX_MASK         0x0000FFFFu
#define RKB_RING_BASE_LO_MASK     0xFFFFF000u
#define RKB_RING_BASE_HI_MASK     0x000000FFu
#define RKB_RING_SIZE_MASK        0xFFFFF000u
#define RKB_RING_READ_MASK        0xFFFFFFC0u
#define RKB_PATTERN_ERR_MASK      0x0000FFFFu

#define RKB_PATTERN_OFF           0u
#define RKB_PATTERN_RAMP          1u
#define RKB_PATTERN_PRBS          2u

/* interrupt bits, INT_STATUS and INT_ENABLE */
#define RKB_INT_FRAME_DONE        (1u << 0)
#define RKB_INT_EVENT_DONE        (1u << 1)
#define RKB_INT_DROP              (1u << 2)
#define RKB_INT_OVERFLOW          (1u << 3)
#define RKB_INT_AXI_ERROR         (1u << 4)
#define RKB_INT_AFE_ERROR         (1u << 5)
#define RKB_INT_CASCADE_ERROR     (1u << 6)
#define RKB_INT_ARM_REFUSED       (1u << 7)
#define RKB_INT_MISSED_TRIGGER    (1u << 8)
#define RKB_INT_COMMIT_DONE       (1u << 9)
#define RKB_INT_GROUP_INVALID     (1u << 10)
#define RKB_INT_ALL               0x000007FFu

/* tables, base and stride in bytes */
#define RKB_ELEMENT_BASE          0x0800u
#define RKB_ELEMENT_STRIDE        16u
#define RKB_ELEMENT_COUNT         128u
#define RKB_ELEMENT_X(e)          (RKB_ELEMENT_BASE + RKB_ELEMENT_STRIDE * (unsigned)(e))
#define RKB_ELEMENT_Z(e)          (RKB_ELEMENT_X(e) + 4u)
#define RKB_ELEMENT_NORMAL(e)     (RKB_ELEMENT_X(e) + 8u)
#define RKB_NORMAL_X_MASK         0x0000FFFFu
#define RKB_NORMAL_Z_SHIFT        16u

#define RKB_WINDOW_BASE           0x1000u
#define RKB_WINDOW_STRIDE         256u
#define RKB_WINDOW_COUNT          4u
#define RKB_WINDOW_TAPS           64u
#define RKB_WINDOW_TAP(w, k)      (RKB_WINDOW_BASE + RKB_WINDOW_STRIDE * (unsigned)(w) \
                                   + 4u * (unsigned)(k))
#define RKB_WINDOW_WEIGHT_MASK    0x0000FFFFu

#define RKB_PATTERN_BASE          0x1400u
#define RKB_PATTERN_STRIDE        256u
#define RKB_PATTERN_COUNT         4u
#define RKB_PATTERN_STATES        64u
#define RKB_PATTERN_STATE(p, s)   (RKB_PATTERN_BASE + RKB_PATTERN_STRIDE * (unsigned)(p) \
                                   + 4u * (unsigned)(s))
#define RKB_STATE_ZERO            0u
#define RKB_STATE_POSITIVE        1u
#define RKB_STATE_NEGATIVE        2u
#define RKB_STATE_END             3u

#define RKB_FIR_BASE              0x1800u
#define RKB_FIR_WORDS             48u
#define RKB_FIR_DEC2(t)           (RKB_FIR_BASE + 4u * (unsigned)(t))
#define RKB_FIR_DEC4(t)           (RKB_FIR_BASE + 4u * (16u + (unsigned)(t)))
#define RKB_FIR_DEC2_TAPS         16u
#define RKB_FIR_DEC4_TAPS         32u

#define RKB_CHANNEL_BASE          0x1900u
#define RKB_CHANNEL_COUNT         128u
#define RKB_CHANNEL(c)            (RKB_CHANNEL_BASE + 4u * (unsigned)(c))
#define RKB_CHANNEL_OFFSET_MASK   0x00003FFFu
#define RKB_CHANNEL_GAIN_SHIFT    16u
#define RKB_CHANNEL_GAIN_MASK     0xFFFF0000u
#define RKB_CHANNEL_GAIN_ONE      16384u

#define RKB_MAP_BASE              0x1C00u
#define RKB_MAP(c)                (RKB_MAP_BASE + 4u * (unsigned)(c))
#define RKB_MAP_ELEMENT_MASK      0x0000007Fu

#define RKB_LINE_WEIGHT_BASE      0x1E00u
#define RKB_LINE_WEIGHT_COUNT     16u
#define RKB_LINE_WEIGHT(l)        (RKB_LINE_WEIGHT_BASE + 4u * (unsigned)(l))
#define RKB_LINE_WEIGHT_MASK      0x0000FFFFu
#define RKB_LINE_WEIGHT_ONE       32768u

#define RKB_EVENT_BASE            0x4000u
#define RKB_EVENT_ACTIVE_BASE     0x8000u
#define RKB_EVENT_STRIDE          64u
#define RKB_EVENT_COUNT           256u
#define RKB_EVENT_WORDS           16u
#define RKB_EVENT_WORD(n, k)      (RKB_EVENT_BASE + RKB_EVENT_STRIDE * (unsigned)(n) \
                                   + 4u * (unsigned)(k))
#define RKB_EVENT_ACTIVE_WORD(n, k) (RKB_EVENT_ACTIVE_BASE + RKB_EVENT_STRIDE * (unsigned)(n) \
                                     + 4u * (unsigned)(k))

/* event entry word numbers */
#define RKB_EV_CTRL               0u
#define RKB_EV_TIMING             1u
#define RKB_EV_TX_X               2u
#define RKB_EV_TX_Z               3u
#define RKB_EV_STEER              4u
#define RKB_EV_ORIGIN_X           5u
#define RKB_EV_ORIGIN_Z           6u
#define RKB_EV_ORIGIN_STEP        7u
#define RKB_EV_DIRECTION          8u
#define RKB_EV_DIRECTION_STEP     9u
#define RKB_EV_START_RANGE        10u
#define RKB_EV_SURFACE_RANGE      11u
#define RKB_EV_TX_REF             12u
#define RKB_EV_APERTURE           13u
#define RKB_EV_DIRECTIVITY        14u
#define RKB_EV_ANGLE              15u

/* word 0, CTRL */
#define RKB_EV_MODE_SHIFT         0u
#define RKB_EV_MODE_MASK          0x00000003u
#define RKB_EV_LINES_SHIFT        2u
#define RKB_EV_LINES_MASK         0x0000007Cu
#define RKB_EV_DEC4               (1u << 7)
#define RKB_EV_CH128              (1u << 8)
#define RKB_EV_COMPOUND_SHIFT     9u
#define RKB_EV_COMPOUND_MASK      0x00000600u
#define RKB_EV_FIRINGS_SHIFT      11u
#define RKB_EV_FIRINGS_MASK       0x0007F800u
#define RKB_EV_PATTERN_SHIFT      19u
#define RKB_EV_PATTERN_MASK       0x00180000u
#define RKB_EV_WINDOW_SHIFT       21u
#define RKB_EV_WINDOW_MASK        0x00600000u
#define RKB_EV_SHIFT_SHIFT        23u
#define RKB_EV_SHIFT_MASK         0x07800000u
#define RKB_EV_CASCADE_REF        (1u << 27)
#define RKB_EV_ENSEMBLE           (1u << 28)
#define RKB_EV_RTB                (1u << 29)

#define RKB_MODE_FOCUSED          0u
#define RKB_MODE_PLANE            1u
#define RKB_MODE_DIVERGING        2u

#define RKB_COMPOUND_NONE         0u
#define RKB_COMPOUND_FIRST        1u
#define RKB_COMPOUND_ACCUMULATE   2u
#define RKB_COMPOUND_LAST         3u

#define RKB_EV_MAX_LINES          16u

/* word 1, TIMING */
#define RKB_EV_FIRST_SAMPLE_SHIFT 0u
#define RKB_EV_FIRST_SAMPLE_MASK  0x0000FFFFu
#define RKB_EV_DEPTH_COUNT_SHIFT  16u
#define RKB_EV_DEPTH_COUNT_MASK   0x0FFF0000u
#define RKB_EV_MAX_DEPTHS         2048u

/* words 4, 8 and 9, cos in the low half and sin in the high half */
#define RKB_EV_COS_MASK           0x0000FFFFu
#define RKB_EV_SIN_SHIFT          16u
#define RKB_EV_SIN_MASK           0xFFFF0000u

/* word 7, ORIGIN_STEP */
#define RKB_EV_STEP_Z_MASK        0x0000FFFFu
#define RKB_EV_STEP_X_SHIFT       16u
#define RKB_EV_STEP_X_MASK        0xFFFF0000u

/* word 13, APERTURE */
#define RKB_EV_FNUM_SHIFT         0u
#define RKB_EV_FNUM_MASK          0x000000FFu
#define RKB_EV_TX_FIRST_SHIFT     8u
#define RKB_EV_TX_FIRST_MASK      0x00007F00u
#define RKB_EV_TX_LAST_SHIFT      16u
#define RKB_EV_TX_LAST_MASK       0x007F0000u

/* words 14 and 15 */
#define RKB_EV_CUTOFF_MASK        0x0000FFFFu
#define RKB_EV_ANGLE_MASK         0x0000FFFFu
#define RKB_EV_LINE_BASE_SHIFT    16u
#define RKB_EV_LINE_BASE_MASK     0x00FF0000u
#define RKB_EV_LINE_STEP_SHIFT    24u
#define RKB_EV_LINE_STEP_MASK     0x1F000000u

/* field helper, mask and shift pairs above */
#define RKB_FIELD(value, name)    (((unsigned)(value) << name##_SHIFT) & name##_MASK)

#endif
