#!/usr/bin/env python3
import argparse
import dataclasses
import math
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import pulse_echo as pe  # noqa: E402
import rkb_model as rm  # noqa: E402

GENERATOR = "dv/model/gen_cases.py"
REPO = pathlib.Path(__file__).resolve().parents[2]
CASES_DIR = REPO / "dv" / "tests" / "cases"
FORMAT_VERSION = 1

SOUND_C = 1540.0
F0 = 5e6
PITCH_MM = 0.3
RING_BASE = 0x01_0001_0000
STATE_LENGTH = 42
TR_LEAD = 10
TR_LAG = 20
TGC_DELAY = 100
PULSE_STATES = [1, 2, 1, 2, 3]
TRIGGER_MARGIN = 50
TAIL_FRAMES = 16
OUTPUT_LIMIT = 0.75 * 2 ** 23
PLAIN_FRAMES_LIMIT = 4 << 20
ZERO_RUN = 1 << 31
MIN_RUN = 4
MIN_ACCURACY_DB = 69.0
CORE_HZ = 425e6

# figures measured on the output, in both the testbench and here
FIGURE_AXIAL = 1
FIGURE_LATERAL = 2
FIGURE_WORDS = 8
AXIAL_WINDOW_MM = 1.0
AXIAL_LINE_MM = 0.25

# cause of an abort in firings.hex
ABORT_NONE = 0
ABORT_FRAME_RATE = 1
ABORT_AFE_RESET = 2


@dataclasses.dataclass
class Case:
    name: str
    events: list
    phantom: pe.Phantom
    first_pulse: int = 403
    pulse_step: int = 3
    noise_lsb: float = 0.0
    offsets: np.ndarray = None
    sensitivity: np.ndarray = None
    seed: int = 1
    probe: rm.Probe = None
    measure: tuple = ()
    first_sample_offset: int = 0
    sound_c: float = SOUND_C
    f0: float = F0
    gain: float = 1.0
    group_delay4: int = rm.GROUP_DELAY4_RESET
    shift: int = None
    clip: bool = False
    reset_demod: bool = False
    lateral: bool = True
    windows: dict = dataclasses.field(default_factory=dict)
    patterns: dict = dataclasses.field(default_factory=dict)
    aborted: tuple = ()     # firings aborted by the testbench after their first slot
    abort_causes: tuple = ()    # ABORT_AFE_RESET or ABORT_FRAME_RATE of each aborted firing
    line_weights: tuple = None
    fill: float = 0.9       # largest channel sample as a fraction of the ADC range
    lateral_in_speckle: bool = False    # measure lateral widths with scatterers around the point


def spu_mm(c=SOUND_C):
    return c / 21.25e6 * 1e3


def depth_count(start_mm, end_mm, dec):
    return int(math.floor((end_mm - start_mm) / (spu_mm() * dec / 4) + 1e-9)) + 1


def focused(lines=1, line_step_mm=0.0, dec=4, depth_mm=(2.0, 80.0), angle_tag=0, centre_mm=0.0,
            tx_mm=(0.0, 40.0), fnum=1.5, **extra):
    return rm.EventSpec(
        mode=rm.MODE_FOCUSED, lines=lines, dec=dec, tx_mm=tx_mm,
        origin_mm=(centre_mm - (lines - 1) / 2 * line_step_mm, 0.0), origin_step_mm=(line_step_mm, 0.0),
        start_mm=depth_mm[0], depth_count=depth_count(depth_mm[0], depth_mm[1], dec),
        fnum=fnum, window=0, angle_tag=angle_tag, **extra)


def plane(steer_deg, compound, lines=16, line_step_mm=1.2, depth_mm=(2.0, 16.0), centre_mm=0.0):
    return rm.EventSpec(
        mode=rm.MODE_PLANE, lines=lines, dec=4, steer_deg=steer_deg, compound=compound,
        origin_mm=(centre_mm - (lines - 1) / 2 * line_step_mm, 0.0), origin_step_mm=(line_step_mm, 0.0),
        start_mm=depth_mm[0], depth_count=depth_count(depth_mm[0], depth_mm[1], 4),
        fnum=1.5, window=0, angle_tag=int(round(steer_deg * 16)))


def group(events):
    """Compounding flags of a group, first to last."""
    for n, spec in enumerate(events):
        spec.compound = (rm.COMPOUND_FIRST if n == 0 else
                         rm.COMPOUND_LAST if n == len(events) - 1 else rm.COMPOUND_ACCUMULATE)
    return events


def diverging(source_mm, compound, lines=16, line_step_mm=0.1, depth_mm=(16.0, 24.0), centre_mm=0.0):
    return rm.EventSpec(
        mode=rm.MODE_DIVERGING, lines=lines, dec=4, tx_mm=source_mm, compound=compound,
        origin_mm=(centre_mm - (lines - 1) / 2 * line_step_mm, 0.0), origin_step_mm=(line_step_mm, 0.0),
        start_mm=depth_mm[0], depth_count=depth_count(depth_mm[0], depth_mm[1], 4),
        fnum=1.5, window=0, angle_tag=int(round(source_mm[0] * 16)))


def sector(direction_deg, lines, step_deg, origin_mm, depth_mm, focus_mm, aperture=(0, rm.NUM_CHANNELS - 1),
           surface_mm=0.0, directivity_cos=0.0):
    """Lines fanning out of one origin, focused along the middle line at range focus_mm."""
    first_deg = direction_deg - (lines - 1) / 2 * step_deg
    u = (math.sin(math.radians(direction_deg)), math.cos(math.radians(direction_deg)))
    return rm.EventSpec(
        mode=rm.MODE_FOCUSED, lines=lines, dec=4,
        tx_mm=(origin_mm[0] + focus_mm * u[0], origin_mm[1] + focus_mm * u[1]),
        origin_mm=origin_mm, direction_deg=first_deg, direction_step_deg=step_deg,
        start_mm=depth_mm[0], depth_count=depth_count(depth_mm[0], depth_mm[1], 4), surface_mm=surface_mm,
        fnum=1.5, window=0, aperture=aperture, directivity_cos=directivity_cos,
        angle_tag=int(round(direction_deg * 16)))


def point_phantom():
    return pe.Phantom.points([(0.0, 40.0, 1.0), (0.0, 15.0, 0.7), (0.0, 65.0, 1.0),
                              (2.0, 30.0, 0.5), (-3.0, 52.0, 0.5)])


def cases():
    plane_events = []
    for n, angle in enumerate(range(-10, 11, 2)):
        compound = rm.COMPOUND_FIRST if n == 0 else rm.COMPOUND_LAST if angle == 10 else rm.COMPOUND_ACCUMULATE
        plane_events.append(plane(float(angle), compound))
    rng = np.random.default_rng(7)
    speckle = Case("focused_speckle", [focused(angle_tag=0x0123)],
                   pe.Phantom.speckle(1500, (-4.0, 4.0), (5.0, 75.0), seed=11), first_pulse=407,
                   noise_lsb=1.0, offsets=rng.integers(-40, 41, rm.NUM_CHANNELS),
                   sensitivity=rng.uniform(0.9, 1.1, rm.NUM_CHANNELS))
    return [
        Case("focused_point", [focused(angle_tag=0x0123)], point_phantom(), first_pulse=403,
             measure=(0, 1, 2)),
        speckle,
        Case("focused_mla8", [focused(lines=8, line_step_mm=PITCH_MM / 2, angle_tag=0x0008)],
             pe.Phantom.points([(0.0, 40.0, 1.0), (0.3, 25.0, 0.7), (-0.4, 60.0, 0.7)]),
             first_pulse=409, measure=(0, 1, 2)),
        Case("plane_compound", plane_events,
             pe.Phantom.points([(-9.0 + 1.2 * l, 4.0 + 0.75 * l, 1.0) for l in range(16)]),
             first_pulse=401, measure=tuple(range(16))),
        Case("ensemble",
             [focused(lines=4, line_step_mm=PITCH_MM, depth_mm=(20.0, 45.0), firings=12, ensemble=True)],
             dataclasses.replace(pe.Phantom.points([(0.0, 32.0, 1.0), (0.5, 40.0, 0.5)]),
                                 velocity_mm_s=(0.0, 100.0)),
             first_pulse=405, measure=(0, 1)),
        Case("dec2_point", [focused(dec=2, depth_mm=(2.0, 60.0), angle_tag=0x0002)],
             pe.Phantom.points([(0.0, 40.0, 1.0), (0.0, 20.0, 0.7), (1.5, 50.0, 0.5)]),
             first_pulse=400, measure=(0, 1)),
    ] + model_cases() + window_cases(speckle) + table_cases() + far_focus_cases() + held_word_cases() + \
        held_line_cases() + rule_cases() + rtb_cases() + near_field_cases()


def near_field_cases():
    """A point at 9 mm inside 40 weaker scatterers within 3 mm across and 1.5 mm in depth,
    at a third of the ADC range with 3 LSB of noise. 16 lines 0.2 mm apart at dec 4 and
    F-number 2 focused on the point, so that about 15 channels are live there. The lateral
    width is measured across the speckle because the point stands 10 dB above it."""
    speckle = pe.Phantom.speckle(40, (-3.0, 3.0), (7.5, 10.5), seed=37)
    phantom = pe.Phantom(np.concatenate(([0.0], speckle.x_mm)), np.concatenate(([9.0], speckle.z_mm)),
                         np.concatenate(([1.0], 0.3 * speckle.amplitude)))
    event = focused(lines=16, line_step_mm=0.2, depth_mm=(7.0, 11.0), tx_mm=(0.0, 9.0), fnum=2.0)
    return [
        Case("near_speckle_3m5", [dataclasses.replace(event, angle_tag=0x0E35)], phantom, first_pulse=404,
             noise_lsb=3.0, fill=2700 / pe.ADC_MAX, f0=3.5e6, measure=(0,), lateral_in_speckle=True),
        Case("near_speckle_5m", [dataclasses.replace(event, angle_tag=0x0E50)], phantom, first_pulse=407,
             noise_lsb=3.0, fill=2700 / pe.ADC_MAX, f0=5e6, measure=(0,), lateral_in_speckle=True),
    ]


def element_span(centre_mm, elements, probe_def=None):
    """First and last of the elements transmit elements nearest centre_mm on a linear probe."""
    x = (probe_def or rm.Probe.linear(rm.NUM_CHANNELS, PITCH_MM)).x_mm
    first = int(np.argmin(np.abs(x - centre_mm + (elements - 1) / 2 * PITCH_MM)))
    first = min(max(first, 0), rm.NUM_CHANNELS - elements)
    return first, first + elements - 1


def rtb_linear_group(events, lines, step, spacing_mm, focus_mm, elements, depth_mm, dec=4, base=0, tag=0x0100,
                     fnum=2.5):
    """Focused RTB events of a linear probe whose line sets step across an image centred at x = 0.
    Event k starts at image line base + k step, fires the elements centred on its lines and
    focuses at focus_mm on its middle line."""
    image_lines = (events - 1) * step + lines
    first_x = -(image_lines - 1) / 2 * spacing_mm
    specs = []
    for k in range(events):
        centre = first_x + (k * step + (lines - 1) / 2) * spacing_mm
        specs.append(focused(lines=lines, line_step_mm=spacing_mm, dec=dec, depth_mm=depth_mm,
                             angle_tag=tag + k, centre_mm=centre, tx_mm=(centre, focus_mm),
                             aperture=element_span(centre, elements), rtb=True, fnum=fnum,
                             line_base=(base + k * step) % rm.IMAGE_LINES, line_step=step))
    return group(specs)


def rtb_sector_group(events, lines, step, step_deg, origin_mm, focus_mm, depth_mm, aperture, surface_mm=0.0,
                     tag=0x0200):
    """Focused RTB events whose lines fan out of one origin, image line n at the angle
    (n - (image lines - 1) / 2) step_deg. aperture gives the transmit elements of a direction."""
    image_lines = (events - 1) * step + lines
    specs = []
    for k in range(events):
        direction = (k * step + (lines - 1) / 2 - (image_lines - 1) / 2) * step_deg
        spec = sector(direction, lines, step_deg, origin_mm, depth_mm, focus_mm, aperture=aperture(direction),
                      surface_mm=surface_mm)
        specs.append(dataclasses.replace(spec, angle_tag=tag + k, rtb=True, line_base=k * step, line_step=step))
    return group(specs)


def weight_profile(lines, edge):
    """LINE_WEIGHT words of a raised-cosine profile across the lines, edge at the outer lines."""
    middle = (lines - 1) / 2
    return [int(round(32768 * (edge + (1 - edge) * 0.5 * (1 + math.cos(math.pi * (l - middle) / (middle + 1))))))
            for l in range(lines)]


def rtb_cases():
    """Retrospective transmit beamforming. rtb_linear steps 16 events of 8 lines by one line of
    0.5 mm on a linear probe, each firing the 24 elements centred on its lines, focused at 12 mm
    on its middle line, with points at half, one and twice the focal depth on the middle image
    line. The receive F-number of 2.5 leaves the transmit beam a visible share of the lateral
    width, which RTB narrows away from the focus."""
    linear = rtb_linear_group(16, 8, 1, 0.5, 12.0, 24, (4.0, 26.0))
    return [
        Case("rtb_linear", linear,
             pe.Phantom.points([(0.0, 6.0, 1.0), (0.0, 12.0, 1.0), (0.0, 24.0, 1.0), (1.2, 18.0, 0.5)]),
             first_pulse=405, measure=(0, 1, 2)),
    ] + rtb_geometry_cases() + rtb_rule_cases()


def rtb_geometry_cases():
    """rtb_speckle is a shorter rtb_linear on speckle, with channel offsets, sensitivities and
    noise. rtb_dec4_16 steps 6 events of 16 lines at dec 4 by 2 lines of 0.25 mm, with a
    raised-cosine LINE_WEIGHT profile whose entry 8 is written as 40000 and taken as 32768.
    rtb_dec2 steps 6 events of 8 lines at dec 2 by 2 lines. rtb_phased fans 6 events of 8
    lines 1 degree apart by 2 lines on a phased array, focused at 30 mm with the whole
    aperture. rtb_convex does the same on a convex probe of 40 mm radius with 0.5 degree
    between lines and 40 elements facing each event's middle line. rtb_base_wrap starts
    8 events of 8 lines at LINE_BASE 250, so that the image lines pass 255 and the slots wrap."""
    rng = np.random.default_rng(29)
    weights = weight_profile(16, 0.3)
    weights[8] = 40000
    radius = 40.0
    convex_def = convex_probe(radius)
    facing = np.degrees(np.arctan2(convex_def.x_mm, convex_def.z_mm + radius))

    def convex_aperture(direction):
        centre = int(np.argmin(np.abs(facing - direction)))
        first = min(max(centre - 20, 0), rm.NUM_CHANNELS - 40)
        return first, first + 39

    # points on image lines, which lie half a line step either side of the middle direction
    phased_points = [(r * math.sin(math.radians(a)), r * math.cos(math.radians(a)), level)
                     for r, a, level in ((30.0, 0.5, 1.0), (30.0, 3.5, 1.0), (38.0, -0.5, 0.7))]
    convex_points = [(r * math.sin(math.radians(a)), r * math.cos(math.radians(a)) - radius, level)
                     for r, a, level in ((radius + 25.0, 0.25, 1.0), (radius + 31.0, 1.75, 0.7))]
    return [
        Case("rtb_speckle", rtb_linear_group(10, 8, 1, 0.5, 12.0, 24, (9.0, 15.0), tag=0x0180),
             pe.Phantom.speckle(800, (-4.5, 4.5), (8.0, 16.0), seed=31), first_pulse=402, noise_lsb=1.0, gain=3.0,
             offsets=rng.integers(-40, 41, rm.NUM_CHANNELS), sensitivity=rng.uniform(0.9, 1.1, rm.NUM_CHANNELS)),
        Case("rtb_dec4_16", rtb_linear_group(6, 16, 2, 0.25, 14.0, 32, (10.0, 18.0), tag=0x0300),
             pe.Phantom.points([(0.0, 14.0, 1.0), (0.6, 11.0, 0.7), (-0.9, 16.5, 0.7)]), first_pulse=406,
             measure=(0, 1, 2), line_weights=weights),
        Case("rtb_dec2", rtb_linear_group(6, 8, 2, 0.3, 12.0, 24, (9.0, 15.0), dec=2, tag=0x0400),
             pe.Phantom.points([(0.0, 12.0, 1.0), (0.3, 10.0, 0.7)]), first_pulse=403, measure=(0, 1)),
        Case("rtb_phased", rtb_sector_group(6, 8, 2, 1.0, (0.0, 0.0), 30.0, (25.0, 42.0),
                                            lambda direction: (0, rm.NUM_CHANNELS - 1), tag=0x0500),
             pe.Phantom.points(phased_points), first_pulse=407, probe=phased_probe(), measure=(0, 1, 2), gain=3.0),
        Case("rtb_convex", rtb_sector_group(6, 8, 2, 0.5, (0.0, -radius), radius + 30.0,
                                            (radius + 20.0, radius + 36.0), convex_aperture, surface_mm=radius,
                                            tag=0x0600),
             pe.Phantom.points(convex_points), first_pulse=404, probe=convex_def, measure=(0, 1), gain=3.0),
        Case("rtb_base_wrap", rtb_linear_group(8, 8, 1, 0.3, 12.0, 24, (10.0, 14.0), base=250, tag=0x0700),
             pe.Phantom.points([(0.0, 12.0, 1.0), (-0.9, 11.0, 0.7)]), first_pulse=401, measure=(0, 1)),
    ]


def rtb_rule_cases():
    """rtb_steps runs three groups of focused events with the rtb bit set: three at LINE_STEP 0,
    which compound every line as the compound field says, three at LINE_STEP 8, equal to the line
    count, and two at LINE_STEP 12, which write all their lines as plain multi-line events.
    rtb_mixed is an RTB group of 6 events of 8 lines at LINE_STEP 2 and line weights 0.3 at the
    edges, with a 4-line ensemble of 3 firings between its events 2 and 3, followed by the 11
    plane waves of plane_compound whose angle tags are written sign-extended over word 15.
    rtb_abort_rate and rtb_abort_afe run an RTB group of 8 events of 8 lines at LINE_STEP 2
    whose event 3 is aborted by a frame-rate error or an AFE reset. rtb_skip leaves word 0 of
    entry 3 of a 6-event RTB group unwritten, so that preparation skips it."""
    steps = []
    for count, step, tag in ((3, 0, 0x0800), (3, 8, 0x0810), (2, 12, 0x0820)):
        events = rtb_linear_group(count, 8, step, 0.3, 12.0, 24, (10.0, 14.0), tag=tag)
        if step == 0:
            events = [dataclasses.replace(e, tx_mm=(x, 12.0), aperture=element_span(x, 24))
                      for e, x in zip(events, (-1.5, 0.0, 1.5))]
        steps += events
    steps_points = pe.Phantom.points([(0.0, 12.0, 1.0), (-1.5, 10.8, 0.7)])

    edge = weight_profile(8, 0.3)
    mixed = rtb_linear_group(6, 8, 2, 0.3, 12.0, 24, (10.0, 14.0), tag=0x0900)
    ensemble_event = focused(lines=4, line_step_mm=PITCH_MM, depth_mm=(10.0, 14.0), tx_mm=(0.0, 12.0),
                             firings=3, ensemble=True, angle_tag=0x0910, aperture=element_span(0.0, 24),
                             fnum=2.5)
    planes = [dataclasses.replace(plane(float(angle), 0, line_step_mm=0.3, depth_mm=(9.0, 15.0)),
                                  angle_extended=True)
              for angle in range(-10, 11, 2)]
    mixed = mixed[:3] + [ensemble_event] + mixed[3:] + group(planes)
    mixed_points = pe.Phantom.points([(0.0, 12.0, 1.0), (-1.5, 10.8, 0.7), (1.2, 13.6, 1.0), (-1.0, 13.8, 0.8),
                                      (2.1, 9.4, 0.8)])

    abort_group = rtb_linear_group(8, 8, 2, 0.3, 12.0, 24, (10.0, 14.0), tag=0x0A00)
    abort_points = pe.Phantom.points([(0.0, 12.0, 1.0), (1.5, 10.8, 0.7)])
    skip = rtb_linear_group(6, 8, 2, 0.3, 12.0, 24, (10.0, 14.0), tag=0x0B00)
    skip[3] = dataclasses.replace(skip[3], lines=0)
    return [
        Case("rtb_steps", steps, steps_points, first_pulse=402, measure=(0, 1), gain=3.0),
        Case("rtb_mixed", mixed, mixed_points, first_pulse=408, measure=(0, 1), gain=3.0,
             line_weights=edge + [rm.LINE_WEIGHT_ONE] * 8),
        Case("rtb_abort_rate", abort_group, abort_points, first_pulse=403, aborted=(3,),
             abort_causes=(ABORT_FRAME_RATE,), measure=(0, 1), gain=3.0),
        Case("rtb_abort_afe", [dataclasses.replace(e) for e in abort_group], abort_points, first_pulse=405,
             aborted=(3,), abort_causes=(ABORT_AFE_RESET,), measure=(0, 1), gain=3.0),
        Case("rtb_skip", skip, pe.Phantom.points([(0.0, 12.0, 1.0), (0.9, 10.6, 0.7)]), first_pulse=406,
             measure=(0, 1), gain=3.0),
    ]


def rule_cases():
    """Event rules with no effect on the beamformed data of a plain case. depth_clamp writes a
    depth count of 0, taken as one sample at 40 mm, and one of 4095, taken as 2048 samples at
    dec 2 from 2 to 76.2 mm. group_abort runs a plane-wave group of a first and a last event
    with a focused none event between them, which the testbench aborts in the middle of its
    receive window, so that the last event finds the group invalid. A second group of the
    same two plane waves follows and writes its records. group_abort_last runs a group of a
    first, an accumulate and a last plane wave whose last event the testbench aborts, then
    a group of the first and last plane waves that writes its records."""
    counted = dataclasses.replace(focused(dec=2, depth_mm=(40.0, 40.0), angle_tag=0x0C00), depth_count=0)
    clamped = dataclasses.replace(focused(dec=2, depth_mm=(2.0, 40.0), angle_tag=0x0C01), depth_count=4095)
    group_points = pe.Phantom.points([(0.0, 10.0, 1.0), (-0.4, 8.5, 0.5), (0.5, 11.5, 0.5)])
    between = focused(lines=2, line_step_mm=PITCH_MM, depth_mm=(5.0, 25.0), tx_mm=(0.0, 15.0),
                      angle_tag=0x0C10)
    first = plane(-6.0, rm.COMPOUND_FIRST, lines=4, line_step_mm=PITCH_MM, depth_mm=(7.0, 13.0))
    last = plane(6.0, rm.COMPOUND_LAST, lines=4, line_step_mm=PITCH_MM, depth_mm=(7.0, 13.0))
    middle = plane(0.0, rm.COMPOUND_ACCUMULATE, lines=4, line_step_mm=PITCH_MM, depth_mm=(7.0, 13.0))
    return [
        Case("depth_clamp", [counted, clamped], point_phantom(), first_pulse=403),
        Case("group_abort", [first, between, last, dataclasses.replace(first), dataclasses.replace(last)],
             group_points, first_pulse=406, aborted=(1,), measure=(0,), gain=3.0),
        Case("group_abort_last",
             [first, middle, dataclasses.replace(last), dataclasses.replace(first), dataclasses.replace(last)],
             group_points, first_pulse=404, aborted=(2,), measure=(0,), gain=3.0),
    ]


def table_cases():
    """Register and table functions that the other cases leave at one setting. remap takes a
    permuted channel map, a lens delay, window 1, pattern 2, another speed of sound, another
    centre frequency and a dec-4 group delay off its reset value. compound_sat is compound32
    at three times the channel gain and shift 0, so that the accumulator saturates around
    the points. ch64_lines is 16 lines at dec 2 on the 64 channels of the left half of the
    probe, and tone1 and tone15 place a point at the ends of the NCO range. fir_default writes
    neither the FIR table nor NCO_INC and the group delays, so that a dec-4 and a dec-2 event
    run on the reset filters at 5 MHz."""
    rng = np.random.default_rng(23)
    remap_probe = rm.Probe.linear(rm.NUM_CHANNELS, PITCH_MM)
    remap_probe.channel_map = rng.permutation(rm.NUM_CHANNELS)
    remap_probe.lens_delay = 800
    remap_event = dataclasses.replace(focused(depth_mm=(20.0, 60.0), angle_tag=0x0E0A), window=1,
                                      pattern=2)
    hamming = [int(round(32767 * (0.54 - 0.46 * math.cos(2 * math.pi * k / 63)))) for k in range(64)]
    saturating = [c for c in model_cases() if c.name == "compound32"][0]
    half_x = -(rm.NUM_CHANNELS / 2 - 1) / 2 * PITCH_MM
    return [
        Case("remap", [remap_event], pe.Phantom.points([(0.0, 40.0, 1.0), (1.0, 30.0, 0.7)]),
             first_pulse=404, probe=remap_probe, measure=(0, 1), sound_c=1480.0, f0=3.5e6,
             windows={1: hamming}, patterns={2: [2, 2, 1, 1, 0, 2, 3]},
             group_delay4=rm.GROUP_DELAY4_RESET + 40),
        dataclasses.replace(saturating, name="compound_sat", gain=3.0, shift=0, clip=True, measure=()),
        Case("ch64_lines",
             [focused(lines=16, line_step_mm=0.1, dec=2, depth_mm=(36.0, 44.0), centre_mm=half_x,
                      tx_mm=(half_x, 40.0), ch128=False, angle_tag=0x0640)],
             pe.Phantom.points([(half_x, 40.0, 1.0)]), first_pulse=403, measure=(0,)),
        Case("tone1", [focused(depth_mm=(20.0, 60.0), angle_tag=0x0001)],
             pe.Phantom.points([(0.0, 40.0, 1.0)]), first_pulse=405, measure=(0,), f0=1e6),
        Case("tone15", [focused(dec=2, depth_mm=(30.0, 50.0), angle_tag=0x000F)],
             pe.Phantom.points([(0.0, 40.0, 1.0)]), first_pulse=406, measure=(0,), f0=15e6),
        Case("fir_default",
             [focused(depth_mm=(20.0, 60.0), angle_tag=0x0F04),
              focused(dec=2, depth_mm=(30.0, 50.0), angle_tag=0x0F02)],
             pe.Phantom.points([(0.0, 40.0, 1.0), (1.0, 30.0, 0.7)]), first_pulse=402, measure=(0,),
             reset_demod=True),
    ]


def far_focus_cases():
    """Focus words beyond the conversion range, held at 593.7 mm. focus_beyond_x steers the
    wave down and to the right from TX_X +600 mm, and focus_beyond_xz down and to the left
    from TX_X -600 mm and TX_Z +700 mm. The lines sit 14 mm off the axis on the side the
    wave reaches, and run from inside the focal zone (to 21.6 and 32.0 mm) past its end.
    A channel gain of 3.0 lifts the unfocused echoes above the lane rounding."""
    return [
        Case("focus_beyond_x",
             [focused(lines=8, line_step_mm=0.25, depth_mm=(5.0, 25.0), centre_mm=14.0,
                      tx_mm=(600.0, 400.0), angle_tag=0x0B01)],
             pe.Phantom.points([(14.0, 10.0, 1.0), (14.2, 18.0, 1.0)]), first_pulse=402,
             measure=(0, 1), gain=3.0),
        Case("focus_beyond_xz",
             [focused(lines=8, line_step_mm=0.25, depth_mm=(5.0, 36.0), centre_mm=-14.0,
                      tx_mm=(-600.0, 700.0), angle_tag=0x0B02)],
             pe.Phantom.points([(-14.0, 10.0, 1.0), (-14.2, 22.0, 1.0)]), first_pulse=408,
             measure=(0, 1), gain=3.0),
    ]


def held_limit_mm(sign):
    """A converted word held at the nearer limit, in mm at the cases' speed of sound."""
    limit = (1 << (rm.GEO_HELD_BITS - 1)) - (1 if sign > 0 else 0)
    return sign * limit / 4096 * spu_mm()


def held_word_cases():
    """Geometry words beyond the conversion range, each held at its limit by the model.
    diverging_beyond_z has its virtual source at TX_Z -700 mm, held at -593.7 mm, a nearly
    plane wave. focus_beyond_ref is a single-role focused event with the cascade reference
    set and TX_REF +700 mm, held at 593.7 mm, and a focus 356 mm deep, so that the firing
    times of the middle elements pass 65535 cycles and are held there. element_beyond puts
    element 127 (and with it PROBE_END1) at x = +700 mm, held at 593.7 mm. It fires first in
    a plane wave steered by -0.5 degree and so sets M for every other element, while its
    own channel has no weight. origin_beyond starts its lines at ORIGIN_X +700 mm, held at
    593.7 mm, and runs them back across the probe along -x at a depth of 20 mm."""
    far_probe = rm.Probe.linear(rm.NUM_CHANNELS, PITCH_MM)
    far_probe.x_mm = far_probe.x_mm.copy()
    far_probe.x_mm[-1] = 700.0
    origin_x = held_limit_mm(1)
    return [
        Case("diverging_beyond_z",
             [diverging((0.0, -700.0), rm.COMPOUND_NONE, lines=8, line_step_mm=0.25, depth_mm=(5.0, 25.0))],
             pe.Phantom.points([(0.0, 12.0, 1.0), (0.4, 20.0, 0.7)]), first_pulse=403, measure=(0, 1)),
        Case("focus_beyond_ref",
             [focused(depth_mm=(10.0, 50.0), tx_mm=(0.0, 356.0), cascade_ref=True, tx_ref_mm=700.0,
                      angle_tag=0x0B03)],
             pe.Phantom.points([(0.0, 20.0, 1.0), (0.0, 35.0, 1.0), (0.0, 48.0, 0.7)]), first_pulse=405,
             measure=(0, 1, 2), gain=2.0),
        Case("element_beyond",
             [dataclasses.replace(plane(-0.5, rm.COMPOUND_NONE, lines=8, line_step_mm=0.25,
                                        depth_mm=(5.0, 25.0)), angle_tag=0x0B04)],
             pe.Phantom.points([(0.0, 12.0, 1.0), (0.4, 20.0, 0.7)]), first_pulse=401,
             probe=far_probe, measure=(0, 1)),
        Case("origin_beyond",
             [rm.EventSpec(mode=rm.MODE_PLANE, lines=4, dec=4, origin_mm=(700.0, 20.0),
                           origin_step_mm=(0.0, 0.25), direction_deg=-90.0, start_mm=origin_x - 8.0,
                           depth_count=depth_count(0.0, 16.0, 4), fnum=1.5, window=0, angle_tag=0x0B05)],
             pe.Phantom.points([(0.0, 20.25, 1.0), (3.0, 20.5, 0.7), (-4.0, 20.0, 0.7)]), first_pulse=409,
             measure=(0, 1, 2)),
    ]


def held_line_cases():
    """Line quantities beyond their bounds, held by the rules of Two-way delay. focus_beyond_offset
    has its focus at TX_X -700 mm and TX_Z +700 mm and its lines start at ORIGIN_X +700 mm,
    all held at 593.7 mm. The x step of 8 mm puts F - o_l of lines 1 to 3 at 8, 16 and 24 mm
    beyond its bound, and the focal zone, which follows the held offset, moves along those
    lines by the same distances. The lines run back along -x across the probe at depths of
    20 to 20.75 mm. The point of line 1 lies in both zones, and those of lines 2 and 3 in
    the zone of the exact offset only. The lines are stepped along their own direction, so
    no lateral width is measured across them. plane_beyond_start moves element 0 to (-700,
    -700) mm and takes the STEER word (32767, 32767), so that element 0 fires first and sets
    M. With ORIGIN_X and ORIGIN_Z at +700 mm and LENS_DELAY at 1 us, the plane transmit
    value at r_0 of line 0 lies 41.5 spu above its bound, and that of line 1, 8 mm further
    out in x and z, 262 spu above it. Both lines run back toward the probe along the
    diagonal, so their transmit distance falls from the held value at once. The firing times
    of the other elements are held at 65535 cycles. Element 0 faces away from the lines and
    has no weight, and points about 1.48 m out on the diagonal echo into the taps."""
    origin_x = held_limit_mm(1)
    corner_probe = rm.Probe.linear(rm.NUM_CHANNELS, PITCH_MM)
    corner_probe.x_mm = corner_probe.x_mm.copy()
    corner_probe.z_mm = corner_probe.z_mm.copy()
    corner_probe.normal_z = corner_probe.normal_z.copy()
    corner_probe.x_mm[0] = -700.0
    corner_probe.z_mm[0] = -700.0
    corner_probe.normal_z[0] = -1.0
    corner_probe.lens_delay = 16000
    return [
        Case("focus_beyond_offset",
             [rm.EventSpec(mode=rm.MODE_FOCUSED, lines=4, dec=4, tx_mm=(-700.0, 700.0), origin_mm=(700.0, 20.0),
                           origin_step_mm=(8.0, 0.25), direction_deg=-90.0, start_mm=origin_x - 4.0,
                           depth_count=depth_count(0.0, 48.0, 4), fnum=1.5, window=0, angle_tag=0x0B06)],
             pe.Phantom.points([(-10.0, 20.0, 0.7), (-4.0, 20.25, 1.0), (-24.0, 20.5, 1.0), (-16.0, 20.75, 0.7)]),
             first_pulse=406, measure=(0, 1, 2, 3), lateral=False),
        Case("plane_beyond_start",
             [rm.EventSpec(mode=rm.MODE_PLANE, lines=2, dec=4, steer_q15=(32767, 32767),
                           origin_mm=(700.0, 700.0), origin_step_mm=(8.0, 8.0), direction_deg=-135.0,
                           start_mm=0.0, depth_count=200, fnum=0.25, window=0, angle_tag=0x0B07)],
             pe.Phantom.points([(1048.0, 1048.0, 1.0), (1045.0, 1045.0, 0.7), (1042.0, 1042.0, 0.5)]),
             first_pulse=402, probe=corner_probe),
    ]


def window_cases(speckle):
    """The speckle firing with d_0 below the firmware placement, so that live taps whose D may
    round either way sit on the newest edge of the window. Two below puts channels 0 and 127
    at depth 832 on the edge with D (the other D leaves the window), sixteen below puts
    channels 32 and 95 at depth 720 just outside it (the other D enters)."""
    return [dataclasses.replace(speckle, name="window_edge", first_sample_offset=-2),
            dataclasses.replace(speckle, name="window_cut", first_sample_offset=-16)]


def convex_probe(radius_mm=40.0, pitch_mm=0.5):
    angle = (np.arange(rm.NUM_CHANNELS) - (rm.NUM_CHANNELS - 1) / 2) * pitch_mm / radius_mm
    return rm.Probe(x_mm=radius_mm * np.sin(angle), z_mm=radius_mm * (np.cos(angle) - 1),
                    normal_x=np.sin(angle), normal_z=np.cos(angle),
                    dead=np.zeros(rm.NUM_CHANNELS, dtype=bool), channel_map=np.arange(rm.NUM_CHANNELS))


def phased_probe(pitch_mm=SOUND_C / F0 * 1e3 / 2):
    return rm.Probe.linear(rm.NUM_CHANNELS, pitch_mm)


def dead_probe(first, last):
    probe_def = rm.Probe.linear(rm.NUM_CHANNELS, PITCH_MM)
    probe_def.dead[first:last + 1] = True
    return probe_def


def model_cases():
    edge_x = -(rm.NUM_CHANNELS - 1) / 2 * PITCH_MM
    steer = math.radians(30.0)
    radius = 40.0
    convex = [sector(angle, 5, 0.4, (0.0, -radius), (radius + 25.0, radius + 35.0), radius + 30.0,
                     aperture=aperture, surface_mm=radius)
              for angle, aperture in ((-45.0, (0, 47)), (0.0, (40, 87)), (45.0, (80, 127)))]
    convex_points = [(math.sin(math.radians(a)) * (radius + 30.0), math.cos(math.radians(a)) * (radius + 30.0) - radius, 1.0)
                     for a in (-45.0, 0.0, 45.0)]
    phased = [sector(angle, 7, 0.5, (0.0, 0.0), (35.0, 45.0), 40.0) for angle in (-45.0, 0.0, 45.0)]
    phased_points = [(40.0 * math.sin(math.radians(a)), 40.0 * math.cos(math.radians(a)), 1.0) for a in (-45.0, 0.0, 45.0)]
    compound = group([plane(angle - 15.5, 0, line_step_mm=0.1, depth_mm=(7.0, 13.0)) for angle in range(32)])
    return [
        Case("focused_lines",
             [focused(lines=16, line_step_mm=0.1, depth_mm=(36.0, 44.0), angle_tag=0x0010),
              focused(lines=8, line_step_mm=0.2, dec=2, depth_mm=(36.0, 44.0), angle_tag=0x0008)],
             pe.Phantom.points([(0.0, 40.0, 1.0)]), first_pulse=402, measure=(0,)),
        Case("ensemble_lines",
             [focused(lines=16, line_step_mm=0.1, depth_mm=(28.0, 36.0), firings=4, ensemble=True,
                      angle_tag=0x0E10)],
             dataclasses.replace(pe.Phantom.points([(0.0, 32.0, 1.0)]), velocity_mm_s=(0.0, 100.0)),
             first_pulse=401, measure=(0,)),
        Case("edge_clip",
             [focused(lines=16, line_step_mm=0.25, depth_mm=(3.0, 12.0), centre_mm=edge_x,
                      tx_mm=(edge_x, 8.0), aperture=(0, 31), angle_tag=0x0E01)],
             pe.Phantom.points([(edge_x, 6.0, 1.0), (edge_x, 10.0, 1.0)]), first_pulse=404, measure=(0, 1)),
        Case("dead_centre",
             [focused(lines=8, line_step_mm=0.15, depth_mm=(34.0, 46.0), angle_tag=0x0D01)],
             pe.Phantom.points([(0.0, 40.0, 1.0)]), first_pulse=406, probe=dead_probe(56, 71), measure=(0,)),
        Case("steered_cutoff",
             [rm.EventSpec(mode=rm.MODE_FOCUSED, lines=8, dec=4,
                           tx_mm=(30.0 * math.sin(steer), 30.0 * math.cos(steer)),
                           origin_mm=(-0.7, 0.0), origin_step_mm=(0.2, 0.0), direction_deg=30.0,
                           start_mm=24.0, depth_count=depth_count(24.0, 36.0, 4), fnum=1.5,
                           directivity_cos=0.8, angle_tag=30 * 16)],
             pe.Phantom.points([(30.0 * math.sin(steer), 30.0 * math.cos(steer), 1.0)]),
             first_pulse=408, measure=(0,)),
        Case("convex_sector", convex, pe.Phantom.points(convex_points), first_pulse=401,
             probe=convex_probe(radius), measure=(0, 1, 2)),
        Case("phased_sector", phased, pe.Phantom.points(phased_points), first_pulse=403,
             probe=phased_probe(), measure=(0, 1, 2)),
        Case("diverging_compound",
             group([diverging((x, -10.0), 0) for x in (-6.0, 0.0, 6.0)]),
             pe.Phantom.points([(0.0, 20.0, 1.0), (0.6, 22.5, 0.5)]), first_pulse=405, measure=(0,)),
        Case("focal_zone",
             [focused(lines=8, line_step_mm=0.25, depth_mm=(22.0, 42.0), centre_mm=2.0, tx_mm=(0.0, 30.0),
                      aperture=(32, 95), angle_tag=0x0F01)],
             pe.Phantom.points([(2.0, 30.0, 1.0), (2.0, 40.0, 1.0)]), first_pulse=407, measure=(0, 1)),
        Case("compound32", compound,
             pe.Phantom.points([(0.0, 10.0, 1.0), (-1.5, 7.5, 0.3), (1.0, 12.5, 0.3)]),
             first_pulse=409, measure=(0,)),
        Case("phase_sweep", [focused(depth_mm=(36.0, 44.0), firings=10, angle_tag=0x0A01)],
             pe.Phantom.points([(0.0, 40.0, 1.0)]), first_pulse=400, pulse_step=1, measure=(0,)),
    ]


def probe(case=None):
    if case is not None and case.probe is not None:
        return case.probe
    return rm.Probe.linear(rm.NUM_CHANNELS, PITCH_MM)


def setup_writes(case, probe_def, specs, ring_size):
    setup = rm.Setup()
    setup.write(rm.REG_SOUND_SCALE, rm.sound_scale(case.sound_c))
    if case.reset_demod:
        if rm.nco_increment(case.f0) != rm.NCO_INC_RESET or case.group_delay4 != rm.GROUP_DELAY4_RESET:
            raise ValueError("%s: the reset demodulator setting is for %.1f MHz" % (case.name, F0 / 1e6))
    else:
        setup.write(rm.REG_NCO_INC, rm.nco_increment(case.f0))
        setup.write(rm.REG_GROUP_DELAY2, rm.GROUP_DELAY2_RESET)
        setup.write(rm.REG_GROUP_DELAY4, case.group_delay4)
    setup.probe_load(probe_def)
    setup.write(rm.REG_PROBE_END0_X, rm.mm_word(probe_def.x_mm[0]))
    setup.write(rm.REG_PROBE_END0_Z, rm.mm_word(probe_def.z_mm[0]))
    setup.write(rm.REG_PROBE_END1_X, rm.mm_word(probe_def.x_mm[-1]))
    setup.write(rm.REG_PROBE_END1_Z, rm.mm_word(probe_def.z_mm[-1]))
    setup.window_load(0, rm.hann_window())
    for window, taps in case.windows.items():
        setup.window_load(window, taps)
    setup.pattern_load(0, PULSE_STATES)
    for pattern, states in case.patterns.items():
        setup.pattern_load(pattern, states)
    if not case.reset_demod:
        setup.fir_load(rm.design_fir(2, case.f0), rm.design_fir(4, case.f0))
    if case.offsets is not None or case.gain != 1.0:
        offsets = np.zeros(rm.NUM_CHANNELS, dtype=np.int64) if case.offsets is None else case.offsets
        sensitivity = np.ones(rm.NUM_CHANNELS) if case.sensitivity is None else case.sensitivity
        gains = np.round(16384 * case.gain / sensitivity).astype(np.int64)
        setup.channel_load(offsets, gains)
    setup.write(rm.REG_STATE_LENGTH, STATE_LENGTH)
    setup.write(rm.REG_TR_LEAD, TR_LEAD)
    setup.write(rm.REG_TR_LAG, TR_LAG)
    setup.write(rm.REG_TGC_DELAY, TGC_DELAY)
    if case.line_weights is not None:
        setup.line_weight_load(case.line_weights)
    for n, spec in enumerate(specs):
        setup.seq_event(n, spec.words(), write_ctrl=spec.lines != 0)
    setup.write(rm.REG_FRAME_LEN, len(specs))
    setup.ring_setup(RING_BASE, ring_size)
    setup.seq_commit()
    setup.trig_arm(rm.TRIG_SOFTWARE)
    return setup


def schedule(events, first_pulse, pulse_step):
    """Firings of one frame of the sequence with their first pulses."""
    firings = []
    pulse = first_pulse
    for ev in events:
        if ev.lines == 0:
            continue
        for k in range(ev.firings):
            fire = rm.Firing.place(ev, k, pulse)
            firings.append(fire)
            earliest = max(pulse + rm.PREPARE_CYCLES + TRIGGER_MARGIN,
                           fire.drained_cycle() + rm.SOFT_TRIGGER_LEAD + TRIGGER_MARGIN)
            pulse = rm.CYCLES_PER_FRAME * (earliest // rm.CYCLES_PER_FRAME + 1) + (pulse + pulse_step) % 10
    return firings


def record_bytes(specs):
    total = 0
    for spec in specs:
        if spec.rtb and spec.lines:
            plan = rm.line_plan(rm.Event.decode(0, spec.words()))
            total += spec.firings * plan.records * 64 * (1 + (rm.clamp_depth_count(spec.depth_count) + 7) // 8)
        elif spec.compound in (rm.COMPOUND_NONE, rm.COMPOUND_LAST):
            total += spec.firings * spec.lines * 64 * (1 + (rm.clamp_depth_count(spec.depth_count) + 7) // 8)
    return total


def build(case):
    probe_def = probe(case)
    specs = [dataclasses.replace(s) for s in case.events]
    ring_size = 4096 * ((record_bytes(specs) + 64) // 4096 + 2)

    # provisional placement with the earliest sample time
    cfg = rm.Config(setup_writes(case, probe_def, specs, ring_size).writes)
    for n, spec in enumerate(specs):
        if spec.lines:
            spec.first_sample = rm.first_sample(cfg, cfg.events[n], -2)
    cfg = rm.Config(setup_writes(case, probe_def, specs, ring_size).writes)
    firings = schedule(cfg.events, case.first_pulse, case.pulse_step)

    # channel data
    sim = pe.PulseEcho(probe_def.x_mm, probe_def.z_mm, probe_def.channel_map, c=case.sound_c,
                       f0=case.f0, lens_delay=probe_def.lens_delay)
    transmits = []
    for fire in firings:
        tx = rm.transmit_setup(cfg, fire.event)
        elements = np.nonzero(tx["fires"])[0]
        transmits.append(pe.Transmit(fire.pulse, elements, tx["element_time"][elements].astype(np.float64)))
    frame_count = firings[-1].last_frame() + TAIL_FRAMES
    signal = sim.echoes(frame_count, transmits, case.phantom)
    frames, _ = pe.quantize(signal, fill=case.fill, offsets=case.offsets, sensitivity=case.sensitivity,
                            noise_lsb=case.noise_lsb, seed=case.seed)

    # final placement with the case's own sample times
    for n, spec in enumerate(specs):
        if not spec.lines:
            continue
        tc = min(f.tc for f in firings if f.event.index == n)
        spec.first_sample = rm.first_sample(cfg, cfg.events[n], tc) + case.first_sample_offset
    cfg = rm.Config(setup_writes(case, probe_def, specs, ring_size).writes)
    firings = [rm.Firing.place(cfg.events[f.event.index], f.firing, f.pulse) for f in firings]

    # event shift from the unscaled peak of every partial compounding sum
    records = rm.run(cfg, firings, frames, exact_only=True, keep_partial=True, aborted=case.aborted)
    peak = max(float(np.max(np.abs(np.concatenate([r.exact.real, r.exact.imag])))) for r in records)
    shift = max(0, int(math.ceil(math.log2(peak / OUTPUT_LIMIT)))) if peak > 0 else 0
    if case.shift is not None:
        shift = case.shift
    for spec in specs:
        spec.shift = shift
    setup = setup_writes(case, probe_def, specs, ring_size)
    cfg = rm.Config(setup.writes)
    firings = [rm.Firing.place(cfg.events[f.event.index], f.firing, f.pulse) for f in firings]
    window = []
    saturated = []
    outcome = []
    if is_slot_case(cfg):
        summary = []
        records = rm.run_slots(cfg, firings, frames, window=window, saturated=saturated, clip=case.clip,
                               aborted=case.aborted, outcome=outcome, summary=summary)
        dropped, invalid = rm.slot_drops(summary)
    else:
        summary = None
        records = rm.run(cfg, firings, frames, window=window, saturated=saturated, clip=case.clip,
                         aborted=case.aborted, outcome=outcome)
        dropped, invalid = rm.dropped_lines(firings, outcome), rm.invalid_groups(firings, outcome)
    result = dict(setup=setup, cfg=cfg, firings=firings, frames=frames, records=records, shift=shift,
                  accumulator_peak=peak / 2 ** shift, out_of_window=sum(w[0] for w in window),
                  window_changes=sum(w[1] for w in window), saturated=sum(saturated), case=case,
                  outcome=outcome, dropped=dropped, invalid_groups=invalid, summary=summary)
    result["figures"] = image_figures(case, result) if summary is not None else figures(case, result)
    return result


def is_slot_case(cfg):
    """A case with an RTB event or a skipped entry, which the slot rules predict and which
    writes firings.hex."""
    return any(ev.rtb or ev.lines == 0 for ev in cfg.events)


def axial_peak(envelope, low, high):
    """Peak position in depth samples, parabolic on the log envelope, None at the window edge."""
    j = low + int(np.argmax(envelope[low:high + 1]))
    if j == low or j == high:
        return None
    a, b, c = envelope[j - 1:j + 2]
    if min(a, b, c) <= 0:
        return float(j)
    a, b, c = math.log(a), math.log(b), math.log(c)
    curvature = a - 2 * b + c
    return j + (0.5 * (a - c) / curvature if curvature < 0 else 0.0)


def lateral_width(profile):
    """-6 dB width in line steps around the largest line, None if it does not fall to half both ways."""
    profile = np.asarray(profile, dtype=np.float64)
    top = int(np.argmax(profile))
    if profile[top] <= 0:
        return None
    level = profile / profile[top]
    left = top
    while left >= 0 and level[left] >= 0.5:
        left -= 1
    right = top
    while right < len(level) and level[right] >= 0.5:
        right += 1
    if left < 0 or right >= len(level):
        return None
    low = left + (0.5 - level[left]) / (level[left + 1] - level[left])
    high = right - (0.5 - level[right]) / (level[right - 1] - level[right])
    return high - low


@dataclasses.dataclass
class Figure:
    kind: int
    point: int
    first_record: int
    records: int
    low: int
    high: int
    step: float     # wavelengths per depth sample (axial) or mm per line (lateral)

    def measure(self, envelopes):
        """The figure on a list of record envelopes: peak in wavelengths or width in mm."""
        if self.kind == FIGURE_AXIAL:
            peak = axial_peak(envelopes[self.first_record], self.low, self.high)
            return None if peak is None else peak * self.step
        profile = [np.max(envelopes[r][self.low:self.high + 1])
                   for r in range(self.first_record, self.first_record + self.records)]
        width = lateral_width(profile)
        return None if width is None else width * self.step

    def words(self):
        return [self.kind, self.point, self.first_record, self.records, self.low, self.high,
                int(round(self.step * 65536)), 0]


def crowded(case, point, xs, zs, origins, directions, along):
    """Another scatterer near the point's range and across the lines would widen the profile."""
    middle = len(origins) // 2
    u = directions[middle] / np.hypot(*directions[middle])
    half_span = np.hypot(*(origins[-1] - origins[0])) / 2
    for other in range(len(xs)):
        if other == point:
            continue
        rel = np.array([xs[other], zs[other]]) - origins[middle]
        if abs(rel @ u - along) < 2 * AXIAL_WINDOW_MM and abs(rm.cross(u, rel)) < half_span + 2 * AXIAL_WINDOW_MM:
            return True
    return False


def figures(case, result):
    """Axial peaks on the line nearest each measured point, and lateral widths across the lines."""
    records = result["records"]
    pulses = {(f.event.index, f.firing): f.pulse for f in result["firings"]}
    wavelength = case.sound_c / case.f0 * 1e3
    envelopes = [np.abs(r.exact) for r in records]
    chosen = []
    start = 0
    while start < len(records):
        first = records[start]
        stop = start
        while (stop < len(records) and records[stop].event.index == first.event.index
               and records[stop].firing == first.firing):
            stop += 1
        geo = first.geo
        origins = geo.origins * spu_mm(case.sound_c)
        directions = geo.directions
        length = np.hypot(directions[:, 0], directions[:, 1])
        ranges = geo.ranges * spu_mm(case.sound_c)
        xs, zs = case.phantom.at(pulses[(first.event.index, first.firing)] / CORE_HZ)
        for point in case.measure:
            rel = np.array([xs[point], zs[point]]) - origins
            along = (rel * directions).sum(1) / length ** 2
            offset = np.abs(rm.cross(directions, rel)) / length
            line = int(np.argmin(offset))
            depth = np.nonzero(np.abs(ranges - along[line]) <= AXIAL_WINDOW_MM)[0]
            if offset[line] > AXIAL_LINE_MM or len(depth) == 0:
                continue
            low, high = int(depth[0]), int(depth[-1])
            step = (ranges[1] - ranges[0]) * length[line] / wavelength
            axial = Figure(FIGURE_AXIAL, point, start + line, 1, low, high, step)
            if axial.measure(envelopes) is None:
                raise ValueError("%s: point %d has no axial peak inside its window" % (case.name, point))
            chosen.append(axial)
            lines = stop - start
            if lines < 3 or not case.lateral or (
                    not case.lateral_in_speckle and crowded(case, point, xs, zs, origins, directions, along[line])):
                continue
            ends = origins[[0, -1]] + along[line] * directions[[0, -1]]
            spacing = float(np.hypot(*(ends[1] - ends[0]))) / (lines - 1)
            lateral = Figure(FIGURE_LATERAL, point, start, lines, low, high, spacing)
            if lateral.measure(envelopes) is not None:
                chosen.append(lateral)
        start = stop
    return chosen


def hex32(value):
    return "%08X" % (int(value) & 0xFFFFFFFF)


def write_hex(path, words, what):
    lines = ["// generated by %s, %s" % (GENERATOR, what)]
    lines.extend(words)
    path.write_text("\n".join(lines) + "\n")


def fixed64(value):
    word = int(np.round(value * 65536)) & 0xFFFFFFFFFFFFFFFF
    return [hex32(word >> 32), hex32(word)]


def frame_text(frames):
    """Sample words, with runs of zeros folded into one word when the plain file is large."""
    codes = frames.reshape(-1) & 0x3FFF
    plain = ["%X" % v for v in codes]
    if sum(len(w) + 1 for w in plain) <= PLAIN_FRAMES_LIMIT:
        return plain, False
    words = []
    run = 0
    for word in plain + ["end"]:
        if word == "0":
            run += 1
            continue
        if run >= MIN_RUN:
            words.append("%X" % (ZERO_RUN | run))
        else:
            words.extend(["0"] * run)
        run = 0
        words.append(word)
    return words[:-1], True


def write_case(result, out_dir):
    out_dir.mkdir(parents=True, exist_ok=True)
    cfg = result["cfg"]
    firings = result["firings"]
    records = result["records"]
    frames = result["frames"]
    writes = result["setup"].writes
    first_event = firings[0].event
    firing_channels = int(np.sum(rm.transmit_setup(cfg, first_event)["firing"] >= 0))

    meta = [FORMAT_VERSION, frames.shape[0], len(writes), firings[0].pulse, len(records),
            first_event.depth_count, first_event.lines, rm.FRAME_TO_FIFO_LATENCY, firing_channels,
            rm.TRIG_SOFTWARE, len(firings), 0, len(result["figures"]),
            int(round(result["accumulator_peak"])), result["out_of_window"], result["window_changes"]]
    meta += [0] * (16 - len(meta))
    frame_words, zero_runs = frame_text(frames)
    meta[11] = int(zero_runs)
    if result["case"].clip:
        meta.append(result["saturated"])
    write_hex(out_dir / "meta.hex", [hex32(w) for w in meta], "case parameters")

    setup_words = []
    for addr, data in writes:
        setup_words += [hex32(addr), hex32(data)]
    write_hex(out_dir / "setup.hex", setup_words, "APB address and data pairs")

    write_hex(out_dir / "pulses.hex", [hex32(f.pulse) for f in firings], "first pulse of every firing")

    write_hex(out_dir / "frames.hex", frame_words, "AFE frames")

    firing_words = []
    for ev in cfg.events:
        firing_words += [hex32(t) for t in rm.transmit_setup(cfg, ev)["firing"]]
    write_hex(out_dir / "firing.hex", firing_words, "firing times per event")

    expected, quantized, tolerance, newest, headers = [], [], [], [], []
    for rec in records:
        for value in rec.exact:
            expected += fixed64(value.real) + fixed64(value.imag)
        for i, q in rec.quantized:
            quantized += [hex32(i), hex32(q)]
        for i, q in rec.tolerance:
            tolerance += [hex32(i), hex32(q)]
        newest += [hex32(g) for g in rec.newest_gap]
        ev = rec.event
        headers += [hex32(w) for w in (ev.index, rec.line, rec.firing, rec.flags, ev.word(15, 16, 0),
                                       rec.count, ev.first_sample, rec.length)]
    write_hex(out_dir / "expected.hex", expected, "float64 line samples")
    write_hex(out_dir / "quantized.hex", quantized, "bit-exact line samples")
    write_hex(out_dir / "tolerance.hex", tolerance, "largest change of each bit-exact sample from delays that may round either way")
    write_hex(out_dir / "newest_tap.hex", newest, "newest live tap below d_j")
    write_hex(out_dir / "records.hex", headers, "record header fields")

    figure_words = []
    for figure in result["figures"]:
        figure_words += [hex32(w) for w in figure.words()]
    write_hex(out_dir / "figures.hex", figure_words, "axial and lateral figures to measure")

    if result["case"].aborted or result["dropped"] or result["invalid_groups"]:
        words = [result["dropped"], result["invalid_groups"], len(result["case"].aborted)] + result["outcome"]
        write_hex(out_dir / "aborts.hex", [hex32(w) for w in words],
                  "DROP_COUNT, GROUP_INVALID events, aborted firings, then the outcome of every firing "
                  "(0 written, 1 aborted, 2 group invalid)")
    if result["summary"] is not None:
        write_hex(out_dir / "firings.hex", [hex32(w) for w in firing_summary_words(result)],
                  "DROP_COUNT, GROUP_INVALID firings, aborted firings, REJECT_COUNT per frame, firings, "
                  "three zeros, then per firing event, firing, outcome (0 written, 1 aborted, 2 group "
                  "invalid), abort cause (0 none, 1 frame-rate error, 2 AFE reset), records written, "
                  "lines dropped for a clear slot bit, lines dropped by the abort, GROUP_INVALID set")

    geo = rm.geometry(cfg, firings[0].event, firings[0].tc)
    delays = []
    count = geo.delay.shape[1]
    for line in range(geo.delay.shape[0]):
        for channel in (0, 31, 63, 64, 96, 127):
            for depth in sorted({0, count // 4, count // 2, 3 * count // 4, count - 1}):
                delays += [hex32(line), hex32(channel), hex32(depth), hex32(geo.delay[line, depth, channel])]
    write_hex(out_dir / "delays.hex", delays, "line, channel, depth and D")


def firing_summary_words(result):
    case = result["case"]
    skipped = sum(1 for ev in result["cfg"].events if ev.lines == 0)
    words = [result["dropped"], result["invalid_groups"], len(case.aborted), skipped,
             len(result["firings"]), 0, 0, 0]
    for position, (fire, done) in enumerate(zip(result["firings"], result["summary"])):
        cause = ABORT_NONE
        if position in case.aborted:
            causes = case.abort_causes or (ABORT_FRAME_RATE,) * len(case.aborted)
            cause = causes[case.aborted.index(position)]
        words += [fire.event.index, fire.firing, done.outcome, cause, len(done.records),
                  done.dropped_invalid, done.dropped_abort, int(done.group_invalid)]
    return words


def image_runs(records):
    """Runs of records on consecutive image lines of one depth grid."""
    runs = []
    start = 0
    for r in range(1, len(records) + 1):
        if r < len(records):
            before, after = records[r - 1], records[r]
            if (after.line == (before.line + 1) % rm.IMAGE_LINES and after.count == before.count
                    and np.array_equal(after.geo.ranges, before.geo.ranges)):
                continue
        runs.append((start, r))
        start = r
    return runs


def image_figures(case, result):
    """Axial peaks on the image line nearest each measured point, and lateral widths across
    each run of image lines, where the lines come from several events."""
    records = result["records"]
    wavelength = case.sound_c / case.f0 * 1e3
    envelopes = [np.abs(r.exact) for r in records]
    xs, zs = case.phantom.at(result["firings"][0].pulse / CORE_HZ)
    chosen = []
    for start, stop in image_runs(records):
        run = records[start:stop]
        origins = np.array([r.geo.origins[r.source_line] for r in run]) * spu_mm(case.sound_c)
        directions = np.array([r.geo.directions[r.source_line] for r in run])
        length = np.hypot(directions[:, 0], directions[:, 1])
        ranges = run[0].geo.ranges * spu_mm(case.sound_c)
        for point in case.measure:
            rel = np.array([xs[point], zs[point]]) - origins
            along = (rel * directions).sum(1) / length ** 2
            offset = np.abs(rm.cross(directions, rel)) / length
            line = int(np.argmin(offset))
            depth = np.nonzero(np.abs(ranges - along[line]) <= AXIAL_WINDOW_MM)[0]
            if offset[line] > AXIAL_LINE_MM or len(depth) == 0:
                continue
            low, high = int(depth[0]), int(depth[-1])
            step = (ranges[1] - ranges[0]) * length[line] / wavelength
            axial = Figure(FIGURE_AXIAL, point, start + line, 1, low, high, step)
            if axial.measure(envelopes) is None:
                raise ValueError("%s: point %d has no axial peak inside its window" % (case.name, point))
            chosen.append(axial)
            lines = stop - start
            if lines < 3 or not case.lateral or (
                    not case.lateral_in_speckle and crowded(case, point, xs, zs, origins, directions, along[line])):
                continue
            ends = origins[[0, -1]] + along[line] * directions[[0, -1]]
            spacing = float(np.hypot(*(ends[1] - ends[0]))) / (lines - 1)
            lateral = Figure(FIGURE_LATERAL, point, start, lines, low, high, spacing)
            if lateral.measure(envelopes) is not None:
                chosen.append(lateral)
    return chosen


def single_transmit(result):
    """Float image of the same firings with CTRL.rtb and the compound field clear, each image line
    taken from the event whose middle line is nearest to it, as envelopes by image line."""
    cfg = result["cfg"]
    firings = []
    centre = {}
    for fire in result["firings"]:
        ev = fire.event
        words = list(ev.words)
        words[0] &= ~((1 << rm.CTRL_RTB_BIT) | (3 << 9))
        plain = rm.Event.decode(ev.index, words)
        firings.append(rm.Firing.place(plain, fire.firing, fire.pulse))
        centre[ev.index] = ev
    envelopes = {}
    distance = {}
    for rec in rm.run(cfg, firings, result["frames"], exact_only=True):
        ev = centre[rec.event.index]
        image = (ev.line_base + rec.line) % rm.IMAGE_LINES
        away = abs(rec.line - (ev.lines - 1) / 2)
        if image not in distance or away < distance[image]:
            distance[image] = away
            envelopes[image] = np.abs(rec.exact)
    return envelopes


def single_transmit_widths(result):
    """Lateral width of every lateral figure on the single-transmit image, None where the
    profile does not fall to half both ways."""
    envelopes = single_transmit(result)
    records = result["records"]
    widths = []
    for figure in result["figures"]:
        if figure.kind != FIGURE_LATERAL:
            continue
        lines = [records[r].line for r in range(figure.first_record, figure.first_record + figure.records)]
        width = lateral_width([np.max(envelopes[line][figure.low:figure.high + 1]) for line in lines])
        widths.append((figure, None if width is None else width * figure.step))
    return widths


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("names", nargs="*")
    parser.add_argument("--out", type=pathlib.Path, default=CASES_DIR)
    args = parser.parse_args()
    chosen = [c for c in cases() if not args.names or c.name in args.names]
    unknown = set(args.names) - {c.name for c in chosen}
    if unknown:
        parser.error("unknown case: %s" % ", ".join(sorted(unknown)))
    for case in chosen:
        result = build(case)
        write_case(result, args.out / case.name)
        accuracy = rm.error_db(result["records"])
        print("%s: %d frames, %d firings, %d records, shift %d, accumulator peak %.0f of %d, "
              "bit-exact against float %.1f dB" % (
                  case.name, result["frames"].shape[0], len(result["firings"]), len(result["records"]),
                  result["shift"], result["accumulator_peak"], 2 ** 23 - 1, accuracy))
        budget = rm.table_error_db(result["cfg"], result["firings"], result["frames"], result["records"],
                                   case.clip, case.aborted)
        print_budget(case.name, budget)
        print_tolerance(case.name, rm.tolerance_summary(result["records"]))
        print("%s: %d live taps out of the window, %d marked taps change their window test, "
              "%d saturating slots" % (case.name, result["out_of_window"], result["window_changes"],
                                       result["saturated"]))
        if result["summary"] is not None:
            print_slots(case, result)
        elif case.aborted:
            print("%s: firings %s aborted, outcomes %s, %d lines dropped, %d invalid groups" % (
                case.name, ", ".join(map(str, case.aborted)), " ".join(map(str, result["outcome"])),
                result["dropped"], result["invalid_groups"]))
        print_figures(case, result)
        if any(ev.rtb for ev in result["cfg"].events):
            for figure, width in single_transmit_widths(result):
                print("%s: point %d lateral width on the single-transmit image %s" % (
                    case.name, figure.point, "beyond the lines" if width is None else "%.4f mm" % width))

        # below this margin even an exact implementation comes close to the target, which is
        # reported but does not stop the case from being written
        if accuracy < MIN_ACCURACY_DB:
            print("%s: note: bit-exact prediction below %.0f dB" % (case.name, MIN_ACCURACY_DB))


def print_slots(case, result):
    for fire, done in zip(result["firings"], result["summary"]):
        lines = [r.line for r in result["records"] if r.event.index == fire.event.index and r.firing == fire.firing]
        print("%s: event %d firing %d: outcome %d, image lines %s, %d dropped for a clear slot bit, "
              "%d by the abort%s" % (case.name, fire.event.index, fire.firing, done.outcome,
                                      " ".join(map(str, lines)) or "none", done.dropped_invalid,
                                      done.dropped_abort, ", GROUP_INVALID" if done.group_invalid else ""))
    print("%s: %d records, DROP_COUNT %d, %d firings set GROUP_INVALID" % (
        case.name, len(result["records"]), result["dropped"], result["invalid_groups"]))


def print_budget(name, budget):
    print("%s: error budget against float64, each source alone: mixer table %.1f dB, rotation table "
          "%.1f dB, delay quantization %.1f dB, datapath rounding %.1f dB; both tables %.1f dB; "
          "bit-exact total %.1f dB" % (name, budget["mixer"], budget["rotation"], budget["delay"],
                                      budget["rounding"], budget["tables"], budget["total"]))


def print_tolerance(name, summary):
    print("%s: %d live taps may round either way, %d of %d samples with a tolerance, largest %d LSB" % (
        name, summary["taps"], summary["samples"], summary["total"], summary["largest"]))


def print_figures(case, result):
    """Each figure on the float reference and on the bit-exact prediction."""
    records = result["records"]
    exact = [np.abs(r.exact) for r in records]
    quantized = [np.abs(r.quantized[:, 0] + 1j * r.quantized[:, 1]) for r in records]
    for figure in result["figures"]:
        reference = figure.measure(exact)
        predicted = figure.measure(quantized)
        if figure.kind == FIGURE_AXIAL:
            print("%s: point %d record %d axial peak %.4f wavelengths, bit-exact %+.4f" % (
                case.name, figure.point, figure.first_record, reference,
                math.nan if predicted is None else predicted - reference))
        else:
            print("%s: point %d records %d to %d lateral width %.4f mm, bit-exact %+.2f %%" % (
                case.name, figure.point, figure.first_record, figure.first_record + figure.records - 1,
                reference, math.nan if predicted is None else 100 * (predicted / reference - 1)))


if __name__ == "__main__":
    main()
