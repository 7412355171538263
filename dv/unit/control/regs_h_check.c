#include "rkb_regs.h"

#define FIELDS_WORD0 (RKB_EV_MODE_MASK | RKB_EV_LINES_MASK | RKB_EV_DEC4 | RKB_EV_CH128 \
                      | RKB_EV_COMPOUND_MASK | RKB_EV_FIRINGS_MASK | RKB_EV_PATTERN_MASK \
                      | RKB_EV_WINDOW_MASK | RKB_EV_SHIFT_MASK | RKB_EV_CASCADE_REF \
                      | RKB_EV_ENSEMBLE | RKB_EV_RTB)
#define FIELDS_WORD15 (RKB_EV_ANGLE_MASK | RKB_EV_LINE_BASE_MASK | RKB_EV_LINE_STEP_MASK)

/* word 0 fields are disjoint and leave [31:30] reserved */
_Static_assert(FIELDS_WORD0 == 0x3FFFFFFFu, "word 0 fields");
_Static_assert((RKB_EV_LINES_MASK & RKB_EV_FIRINGS_MASK) == 0u, "lines and firings overlap");
_Static_assert(RKB_FIELD(16u, RKB_EV_LINES) == (16u << 2), "lines field");
_Static_assert(RKB_FIELD(255u, RKB_EV_FIRINGS) == RKB_EV_FIRINGS_MASK, "firings field");
_Static_assert(RKB_FIELD(15u, RKB_EV_SHIFT) == RKB_EV_SHIFT_MASK, "shift field");
_Static_assert(RKB_FIELD(2048u, RKB_EV_DEPTH_COUNT) == 0x08000000u, "depth count field");

/* word 15 fields are disjoint and leave [31:29] reserved */
_Static_assert(FIELDS_WORD15 == 0x1FFFFFFFu, "word 15 fields");
_Static_assert((RKB_EV_ANGLE_MASK & RKB_EV_LINE_BASE_MASK) == 0u, "angle and line base overlap");
_Static_assert(RKB_FIELD(255u, RKB_EV_LINE_BASE) == RKB_EV_LINE_BASE_MASK, "line base field");
_Static_assert(RKB_FIELD(31u, RKB_EV_LINE_STEP) == RKB_EV_LINE_STEP_MASK, "line step field");
_Static_assert(RKB_FIELD(32u, RKB_EV_LINE_STEP) == 0u, "line step width");

/* table strides fill their windows */
_Static_assert(RKB_EVENT_WORD(255u, 15u) == 0x7FFCu, "last shadow word");
_Static_assert(RKB_EVENT_ACTIVE_WORD(0u, 0u) == RKB_EVENT_BASE + 0x4000u, "active bank");
_Static_assert(RKB_ELEMENT_X(127u) + 12u == RKB_WINDOW_BASE - 4u, "element window");
_Static_assert(RKB_WINDOW_TAP(3u, 63u) + 4u == RKB_PATTERN_BASE, "window table");
_Static_assert(RKB_PATTERN_STATE(3u, 63u) + 4u == RKB_FIR_BASE, "pattern table");
_Static_assert(RKB_FIR_DEC4(31u) == RKB_FIR_BASE + 4u * (RKB_FIR_WORDS - 1u), "fir table");
_Static_assert(RKB_MAP(127u) == 0x1DFCu, "map table");
_Static_assert(RKB_MAP(127u) + 4u == RKB_LINE_WEIGHT_BASE, "line weight table");
_Static_assert(RKB_LINE_WEIGHT(RKB_LINE_WEIGHT_COUNT - 1u) == 0x1E3Cu, "last line weight");
_Static_assert(RKB_LINE_WEIGHT_ONE == 1u << 15 && RKB_LINE_WEIGHT_ONE <= RKB_LINE_WEIGHT_MASK,
               "line weight one");

/* registers */
_Static_assert(RKB_CASCADE_ERROR_COUNT - RKB_FRAME_COUNT == 8u * 4u, "counter block");
_Static_assert(RKB_PATTERN_ERR(15u) == 0x0FCu, "pattern error block");
_Static_assert(RKB_DEAD_MASK(3u) == 0x06Cu, "dead mask block");
_Static_assert(RKB_INT_GROUP_INVALID == 0x400u && RKB_INT_ALL == 0x7FFu, "interrupt bits");

int main(void)
{
  return 0;
}
