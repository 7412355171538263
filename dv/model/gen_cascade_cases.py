#!/usr/bin/env python3
import argparse
import dataclasses
import math
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import gen_cases as gc  # noqa: E402
import pulse_echo as pe  # noqa: E402
import rkb_model as rm  # noqa: E402

GENERATOR = "dv/model/gen_cascade_cases.py"
CHIP_DIRS = ("primary", "secondary")
ROLES = (rm.ROLE_PRIMARY, rm.ROLE_SECONDARY)
TRIGGER_SOURCES = (rm.TRIG_SOFTWARE, rm.TRIG_NONE)

# firmware places d_0 of a cascaded event for the smallest tc of either chip, because the
# secondary's frames may enter up to 4 cycles before the primary's
CASCADE_SMALLEST_TC = -6


@dataclasses.dataclass
class Case:
    name: str
    events: list
    phantom: pe.Phantom
    # sampling lag of the secondary's AFE clock behind the primary's, whole core cycles
    lag: int
    # first pulse phase P mod 10 of each firing, in firing order
    phases: list
    probe_z_mm: float = 0.0
    first_pulse: int = 400
    # CHANNEL fine gain of every channel, which lifts the IQ samples above the lane rounding
    channel_gain: float = 1.0
    # TX_REF of every event, in place of the firing reference over both chips
    tx_ref_mm: float = None
    # LINE_WEIGHT words from entry 0 on, the rest at their reset value
    line_weights: tuple = None
    pitch_mm: float = gc.PITCH_MM
    # passes of the frame, and a fixed distance between first pulses in place of the earliest
    # one, each still moved to its phase
    frames: int = 1
    period: int = None
    # a frame that the setup commits before it writes the case's own frame, which is left
    # uncommitted for the testbench and is the only one fired
    first_frame: list = None


def focused(firings, depth_mm, tx_mm=(0.0, 40.0)):
    return rm.EventSpec(
        mode=rm.MODE_FOCUSED, lines=1, dec=4, firings=firings, tx_mm=tx_mm,
        start_mm=depth_mm[0], depth_count=gc.depth_count(depth_mm[0], depth_mm[1], 4),
        fnum=1.5, window=0, cascade_ref=True, angle_tag=0x0123)


def plane(steer_deg, compound, z_mm, lines=16, line_step_mm=2.4, depth_mm=(4.0, 30.0), fnum=1.0):
    return rm.EventSpec(
        mode=rm.MODE_PLANE, lines=lines, dec=4, steer_deg=steer_deg, compound=compound,
        origin_mm=(-(lines - 1) / 2 * line_step_mm, z_mm), origin_step_mm=(line_step_mm, 0.0),
        start_mm=depth_mm[0], depth_count=gc.depth_count(depth_mm[0], depth_mm[1], 4),
        fnum=fnum, window=0, cascade_ref=True, angle_tag=int(round(steer_deg * 16)))


def focused_lines(lines, dec, count, angle_tag, step_mm):
    return rm.EventSpec(
        mode=rm.MODE_FOCUSED, lines=lines, dec=dec, tx_mm=(0.0, 40.0),
        origin_mm=(-(lines - 1) / 2 * step_mm, 0.0), origin_step_mm=(step_mm, 0.0), start_mm=2.0,
        depth_count=count, fnum=1.5, window=0, cascade_ref=True, angle_tag=angle_tag)


def rtb_group(events, lines, step, spacing_mm, focus_mm, depth_mm):
    """Focused RTB events across both chips, event k at image line k step, each focused on
    its middle line and fired by all 256 elements."""
    image_lines = (events - 1) * step + lines
    first_x = -(image_lines - 1) / 2 * spacing_mm
    specs = []
    for k in range(events):
        centre = first_x + (k * step + (lines - 1) / 2) * spacing_mm
        compound = (rm.COMPOUND_FIRST if k == 0 else rm.COMPOUND_LAST if k == events - 1 else
                    rm.COMPOUND_ACCUMULATE)
        specs.append(rm.EventSpec(
            mode=rm.MODE_FOCUSED, lines=lines, dec=4, compound=compound, tx_mm=(centre, focus_mm),
            origin_mm=(centre - (lines - 1) / 2 * spacing_mm, 0.0), origin_step_mm=(spacing_mm, 0.0),
            start_mm=depth_mm[0], depth_count=gc.depth_count(depth_mm[0], depth_mm[1], 4),
            fnum=1.5, window=0, cascade_ref=True, angle_tag=0x0D00 + k, rtb=True,
            line_base=k * step, line_step=step))
    return specs


def cases():
    # the unsteered plane case keeps its probe 5 mm down z, where min P . n is positive
    plane_z = 5.0
    angles = [-6.0, 0.0, 6.0]
    compound = [rm.COMPOUND_FIRST] + [rm.COMPOUND_ACCUMULATE] * (len(angles) - 2) + [rm.COMPOUND_LAST]
    steered = [-10.0, -5.0, 0.0, 5.0, 10.0]
    steered_compound = ([rm.COMPOUND_FIRST] + [rm.COMPOUND_ACCUMULATE] * (len(steered) - 2) +
                        [rm.COMPOUND_LAST])
    points = pe.Phantom.points([(0.0, 40.0, 1.0), (0.0, 15.0, 0.7), (0.0, 55.0, 1.0),
                                (6.0, 30.0, 0.5), (-12.0, 48.0, 0.5)])
    return [
        Case("cascade_point", [focused(4, (2.0, 60.0))], points, lag=1, phases=[1, 8, 5, 2]),
        Case("cascade_plane",
             [plane(a, c, plane_z) for a, c in zip(angles, compound)],
             pe.Phantom.points([(-18.0 + 2.4 * l, plane_z + 8.0 + 5.0 * k + 0.15 * l, 1.0)
                                for l in range(16) for k in range(5)]),
             lag=-1, phases=[0, 7, 3], probe_z_mm=plane_z, channel_gain=2.0),

        # the secondary's frames at the largest accepted skew, so its tc reaches 12 and -6
        Case("cascade_point_late", [focused(4, (2.0, 60.0))], points, lag=4, phases=[1, 8, 5, 2]),
        Case("cascade_point_early", [focused(4, (2.0, 60.0))], points, lag=-4, phases=[1, 8, 5, 2]),

        # probe centred at x = 0 and z = 0, so every steered angle has a negative TX_REF
        Case("cascade_steer",
             [plane(a, c, 0.0) for a, c in zip(steered, steered_compound)],
             pe.Phantom.points([(-18.0 + 2.4 * l, 8.0 + 5.0 * k + 0.15 * l, 1.0)
                                for l in range(16) for k in range(5)]),
             lag=1, phases=[0, 7, 3, 9, 4], channel_gain=2.0),

        # TX_REF of +700 mm holds at 593.7 mm, and with the focus 356 mm deep the firing
        # times of the 41 middle elements of each chip pass 65535 cycles and are held there
        Case("cascade_beyond_ref", [focused(1, (10.0, 50.0), tx_mm=(0.0, 356.0))],
             pe.Phantom.points([(0.0, 20.0, 1.0), (0.0, 35.0, 1.0), (0.0, 48.0, 0.7)]),
             lag=1, phases=[3], channel_gain=2.0, tx_ref_mm=700.0),

        # six RTB events of 8 lines stepping by 2 across both chips, the secondary's frames
        # at the largest accepted skew, with a raised-cosine line weight profile
        Case("cascade_rtb_late", rtb_group(6, 8, 2, 0.3, 14.0, (10.0, 18.0)),
             pe.Phantom.points([(0.15, 14.0, 1.0), (-0.45, 12.0, 0.7), (0.75, 16.5, 0.7)]),
             lag=4, phases=[1, 8, 5, 2, 9, 4], channel_gain=2.0,
             line_weights=tuple(gc.weight_profile(8, 0.5))),

        # a 0.2 mm probe, frame A of four events committed on both chips while they are
        # stopped, and frame B of two events written after it, which the testbench commits
        # with ARM on the primary; six frames of B with first pulses 6,000 cycles apart
        Case("cascade_commit_armed",
             [focused_lines(6, 2, 9, 0x0B00, 0.2), focused_lines(3, 4, 12, 0x0B01, 0.2)],
             pe.Phantom.points([(0.1, 2.12, 1.0), (-0.3, 2.2, 0.7), (0.3, 2.6, 0.8)]),
             lag=1, phases=[3, 8, 1, 6, 9, 4, 2, 7, 0, 5, 3, 8], first_pulse=1900,
             pitch_mm=0.2, frames=6, period=6000, channel_gain=2.0,
             first_frame=[focused_lines(4, 4, 14, 0x0A00, 0.2), focused_lines(3, 4, 10, 0x0A01, 0.2),
                          focused_lines(2, 4, 8, 0x0A02, 0.2), focused_lines(5, 4, 9, 0x0A03, 0.2)]),

        # the same probe with frame A of three events and frame B of five, two frames of B;
        # the testbench also runs B under a FRAME_LEN of 2 or 3 and then takes only the
        # firings of those events from this prediction
        Case("cascade_commit_resync",
             [focused_lines(6, 2, 9, 0x0C10, 0.2), focused_lines(3, 4, 12, 0x0C11, 0.2),
              focused_lines(5, 4, 8, 0x0C12, 0.2), focused_lines(2, 4, 10, 0x0C13, 0.2),
              focused_lines(4, 4, 9, 0x0C14, 0.2)],
             pe.Phantom.points([(0.1, 2.12, 1.0), (-0.3, 2.2, 0.7), (0.3, 2.6, 0.8)]),
             lag=1, phases=[3, 8, 1, 6, 9, 4, 2, 7, 0, 5], first_pulse=1900,
             pitch_mm=0.2, frames=2, period=6000, channel_gain=2.0,
             first_frame=[focused_lines(4, 4, 10, 0x0C00, 0.2), focused_lines(3, 4, 8, 0x0C01, 0.2),
                          focused_lines(2, 4, 9, 0x0C02, 0.2)]),
    ]


def whole_probe(case):
    probe = rm.Probe.linear(rm.CASCADE_ELEMENTS, case.pitch_mm)
    probe.z_mm = np.full(rm.CASCADE_ELEMENTS, case.probe_z_mm)
    return probe


def setup_writes(case, chip, probe, specs, ring_size, first_specs=None):
    setup = rm.Setup()
    part = rm.chip_probe(probe, chip)
    setup.write(rm.REG_SOUND_SCALE, rm.sound_scale(gc.SOUND_C))
    setup.write(rm.REG_NCO_INC, rm.nco_increment(gc.F0))
    setup.write(rm.REG_GROUP_DELAY2, rm.GROUP_DELAY2_RESET)
    setup.write(rm.REG_GROUP_DELAY4, rm.GROUP_DELAY4_RESET)
    setup.probe_load(part)
    setup.write(rm.REG_PROBE_END0_X, rm.mm_word(probe.x_mm[0]))
    setup.write(rm.REG_PROBE_END0_Z, rm.mm_word(probe.z_mm[0]))
    setup.write(rm.REG_PROBE_END1_X, rm.mm_word(probe.x_mm[-1]))
    setup.write(rm.REG_PROBE_END1_Z, rm.mm_word(probe.z_mm[-1]))
    setup.window_load(0, rm.hann_window())
    setup.pattern_load(0, gc.PULSE_STATES)
    setup.fir_load(rm.design_fir(2, gc.F0), rm.design_fir(4, gc.F0))
    if case.channel_gain != 1.0:
        setup.channel_load(np.zeros(rm.NUM_CHANNELS, dtype=np.int64),
                           np.full(rm.NUM_CHANNELS, int(round(16384 * case.channel_gain))))
    if case.line_weights is not None:
        setup.line_weight_load(case.line_weights)
    setup.write(rm.REG_STATE_LENGTH, gc.STATE_LENGTH)
    setup.write(rm.REG_TR_LEAD, gc.TR_LEAD)
    setup.write(rm.REG_TR_LAG, gc.TR_LAG)
    setup.write(rm.REG_TGC_DELAY, gc.TGC_DELAY)
    if first_specs is not None:
        # the role goes first, so that the primary's commit of the first frame reaches the
        # secondary
        setup.ring_setup(gc.RING_BASE, ring_size)
        setup.write(rm.REG_CTRL, TRIGGER_SOURCES[chip] | (ROLES[chip] << 2))
        frame_writes(setup, first_specs)
        if ROLES[chip] == rm.ROLE_PRIMARY:
            setup.seq_commit()
        frame_writes(setup, specs)
        return setup
    frame_writes(setup, specs)
    setup.ring_setup(gc.RING_BASE, ring_size)
    setup.write(rm.REG_CTRL, TRIGGER_SOURCES[chip] | (ROLES[chip] << 2))

    # the secondary's bank swaps on the primary's commit message, and both arm afterwards
    if ROLES[chip] == rm.ROLE_PRIMARY:
        setup.seq_commit()
    return setup


def frame_writes(setup, specs):
    for n, spec in enumerate(specs):
        setup.seq_event(n, spec.words())
    setup.write(rm.REG_FRAME_LEN, len(specs))


def configs(case, probe, specs, ring_size):
    return [rm.Config(setup_writes(case, chip, probe, specs, ring_size).writes) for chip in range(2)]


def schedule(events, case):
    """Firings of one frame on the primary's timeline, each at its planned phase."""
    firings = []
    pulse = None
    phases = iter(case.phases)
    for _ in range(case.frames):
        for ev in events:
            for k in range(ev.firings):
                if pulse is None:
                    earliest = case.first_pulse - rm.CYCLES_PER_FRAME
                else:
                    drained = firings[-1].drained_cycle() + max(0, case.lag)
                    earliest = max(pulse + rm.PREPARE_CYCLES + gc.TRIGGER_MARGIN,
                                   drained + rm.SOFT_TRIGGER_LEAD + gc.TRIGGER_MARGIN)
                if case.period is not None:
                    planned = case.first_pulse + len(firings) * case.period - rm.CYCLES_PER_FRAME
                    if planned < earliest:
                        raise ValueError("%s: firing %d due before the previous one has drained"
                                         % (case.name, len(firings)))
                    earliest = planned
                pulse = rm.CYCLES_PER_FRAME * (earliest // rm.CYCLES_PER_FRAME + 1) + next(phases)
                firings.append(rm.Firing.place(ev, k, pulse))
    return firings


def chip_firings(cfgs, firings, lag):
    """The same firings on each chip, the secondary's tc from its own paired entry."""
    primary = [rm.Firing.place(cfgs[0].events[f.event.index], f.firing, f.pulse) for f in firings]
    secondary = [dataclasses.replace(f, event=cfgs[1].events[f.event.index], tc=f.tc + lag)
                 for f in primary]
    return [primary, secondary]


def build(case):
    probe = whole_probe(case)
    specs = [dataclasses.replace(s) for s in case.events]
    first = None if case.first_frame is None else [dataclasses.replace(s) for s in case.first_frame]
    for spec in specs + (first or []):
        spec.tx_ref_mm = (rm.cascade_reference_mm(probe, spec) if case.tx_ref_mm is None
                          else case.tx_ref_mm)
    ring_size = 4096 * ((case.frames * gc.record_bytes(specs) + 64) // 4096 + 2)

    # d_0 as firmware places it, for the smallest tc of either chip
    for frame in [specs] + ([first] if first else []):
        cfgs = configs(case, probe, frame, ring_size)
        for n, spec in enumerate(frame):
            spec.first_sample = max(rm.first_sample(cfg, cfg.events[n], CASCADE_SMALLEST_TC)
                                    for cfg in cfgs)
    cfgs = configs(case, probe, specs, ring_size)
    firings = schedule(cfgs[0].events, case)
    per_chip = chip_firings(cfgs, firings, case.lag)

    # channel data of all 256 elements, the secondary's sampled lag cycles later
    delay = np.concatenate([np.zeros(rm.NUM_CHANNELS), np.full(rm.NUM_CHANNELS, float(case.lag))])
    sim = pe.PulseEcho(probe.x_mm, probe.z_mm, np.arange(rm.CASCADE_ELEMENTS), c=gc.SOUND_C, f0=gc.F0,
                       lens_delay=probe.lens_delay, sample_delay=delay)
    transmits = []
    for k, fire in enumerate(firings):
        elements, times = [], []
        for chip in range(2):
            tx = rm.transmit_setup(cfgs[chip], per_chip[chip][k].event)
            local = np.nonzero(tx["fires"])[0]
            elements.append(local + rm.NUM_CHANNELS * chip)
            times.append(tx["element_time"][local].astype(np.float64))
        transmits.append(pe.Transmit(fire.pulse, np.concatenate(elements), np.concatenate(times)))
    frame_count = firings[-1].last_frame() + gc.TAIL_FRAMES
    signal = sim.echoes(frame_count, transmits, case.phantom)
    samples, _ = pe.quantize(signal)
    frames = [samples[:, :rm.NUM_CHANNELS], samples[:, rm.NUM_CHANNELS:]]

    # event shift from the unscaled peak of every partial sum of either chip
    records = rm.run_cascade(cfgs, per_chip, frames, exact_only=True, keep_partial=True)
    peak = max(float(np.max(np.abs(np.concatenate([r.exact.real, r.exact.imag]))))
               for chip_records in records for r in chip_records)
    shift = max(0, int(math.ceil(math.log2(peak / gc.OUTPUT_LIMIT)))) if peak > 0 else 0
    for spec in specs + (first or []):
        spec.shift = shift
    setups = [setup_writes(case, chip, probe, specs, ring_size, first) for chip in range(2)]
    cfgs = [rm.Config(s.writes) for s in setups]
    per_chip = chip_firings(cfgs, firings, case.lag)
    records = rm.run_cascade(cfgs, per_chip, frames)

    out_of_window = 0
    window_changes = 0
    for chip in range(2):
        for fire in per_chip[chip]:
            counts = rm.window_counts(rm.geometry(cfgs[chip], fire.event, fire.tc))
            out_of_window += counts[0]
            window_changes += counts[1]
    return dict(setups=setups, cfgs=cfgs, firings=per_chip, frames=frames, records=records,
                shift=shift, out_of_window=out_of_window, window_changes=window_changes)


def error_budgets(result):
    """The error budget of each chip, from one float run of both chips per error source."""
    runs = {tables: rm.run_cascade(result["cfgs"], result["firings"], result["frames"], exact_only=True,
                                   tables=tables) for tables in rm.BUDGET_RUNS}
    return [rm.error_budget(result["records"][chip], {t: r[chip] for t, r in runs.items()})
            for chip in range(2)]


def write_hex(path, words, what):
    lines = ["// generated by %s, %s" % (GENERATOR, what)]
    lines.extend(words)
    path.write_text("\n".join(lines) + "\n")


def write_chip(result, chip, lag, out_dir):
    out_dir.mkdir(parents=True, exist_ok=True)
    cfg = result["cfgs"][chip]
    firings = result["firings"][chip]
    records = result["records"][chip]
    frames = result["frames"][chip]
    writes = result["setups"][chip].writes
    first_event = firings[0].event
    firing_channels = int(np.sum(rm.transmit_setup(cfg, first_event)["firing"] >= 0))
    flags = rm.FLAG_CASCADE_SUM if ROLES[chip] == rm.ROLE_PRIMARY else 0

    meta = [gc.FORMAT_VERSION, frames.shape[0], len(writes), firings[0].pulse, len(records),
            first_event.depth_count, first_event.lines, rm.FRAME_TO_FIFO_LATENCY, firing_channels,
            TRIGGER_SOURCES[chip], len(firings), 0, ROLES[chip], lag if chip else 0]
    meta += [0] * (16 - len(meta))
    frame_words, zero_runs = gc.frame_text(frames)
    meta[11] = int(zero_runs)
    write_hex(out_dir / "meta.hex", [gc.hex32(w) for w in meta], "case parameters")

    setup_words = []
    for addr, data in writes:
        setup_words += [gc.hex32(addr), gc.hex32(data)]
    write_hex(out_dir / "setup.hex", setup_words, "APB address and data pairs")
    write_hex(out_dir / "pulses.hex", [gc.hex32(f.pulse) for f in firings], "first pulse of every firing")
    write_hex(out_dir / "frames.hex", frame_words, "AFE frames")

    firing_words = []
    for ev in cfg.events:
        firing_words += [gc.hex32(t) for t in rm.transmit_setup(cfg, ev)["firing"]]
    write_hex(out_dir / "firing.hex", firing_words, "firing times per event")

    expected, quantized, tolerance, newest, headers = [], [], [], [], []
    for rec in records:
        for value in rec.exact:
            expected += gc.fixed64(value.real) + gc.fixed64(value.imag)
        for i, q in rec.quantized:
            quantized += [gc.hex32(i), gc.hex32(q)]
        for i, q in rec.tolerance:
            tolerance += [gc.hex32(i), gc.hex32(q)]
        newest += [gc.hex32(g) for g in rec.newest_gap]
        ev = rec.event
        headers += [gc.hex32(w) for w in (ev.index, rec.line, rec.firing, rec.flags | flags,
                                          ev.word(15, 16, 0), rec.count, ev.first_sample,
                                          rec.length)]
    write_hex(out_dir / "expected.hex", expected, "float64 line samples")
    write_hex(out_dir / "quantized.hex", quantized, "bit-exact line samples")
    write_hex(out_dir / "tolerance.hex", tolerance, "largest change of each bit-exact sample from delays that may round either way")
    write_hex(out_dir / "newest_tap.hex", newest, "newest live tap below d_j")
    write_hex(out_dir / "records.hex", headers, "record header fields")

    geo = rm.geometry(cfg, firings[0].event, firings[0].tc)
    delays = []
    count = geo.delay.shape[1]
    for line in range(geo.delay.shape[0]):
        for channel in (0, 31, 63, 64, 96, 127):
            for depth in sorted({0, count // 4, count // 2, 3 * count // 4, count - 1}):
                delays += [gc.hex32(w) for w in (line, channel, depth, geo.delay[line, depth, channel])]
    write_hex(out_dir / "delays.hex", delays, "line, channel, depth and D")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("names", nargs="*")
    parser.add_argument("--out", type=pathlib.Path, default=gc.CASES_DIR)
    args = parser.parse_args()
    chosen = [c for c in cases() if not args.names or c.name in args.names]
    unknown = set(args.names) - {c.name for c in chosen}
    if unknown:
        parser.error("unknown case: %s" % ", ".join(sorted(unknown)))
    status = 0
    for case in chosen:
        result = build(case)
        for chip in range(2):
            write_chip(result, chip, case.lag, args.out / case.name / CHIP_DIRS[chip])
        accuracy = [rm.error_db(result["records"][chip]) for chip in range(2)]
        tcs = ["%d/%d" % (p.tc, s.tc) for p, s in zip(*result["firings"])]
        print("%s: %d frames, %d firings (tc %s), %d records per chip, shift %d, "
              "%d live taps out of the window, %d marked taps change their window test, "
              "bit-exact against float %.1f dB primary, %.1f dB secondary" % (
                  case.name, result["frames"][0].shape[0], len(result["firings"][0]), " ".join(tcs),
                  len(result["records"][0]), result["shift"], result["out_of_window"],
                  result["window_changes"], accuracy[0], accuracy[1]))

        # as in the single-chip cases a prediction below the margin is reported and the case
        # is still written, while a live tap outside the window, or one that the other
        # rounding moves across its edge, breaks the placement of d_0 (the cascade testbench
        # expects OOW_COUNT at zero)
        for chip, budget in enumerate(error_budgets(result)):
            gc.print_budget("%s %s" % (case.name, CHIP_DIRS[chip]), budget)
            gc.print_tolerance("%s %s" % (case.name, CHIP_DIRS[chip]),
                               rm.tolerance_summary(result["records"][chip]))

        for chip in range(2):
            if accuracy[chip] < gc.MIN_ACCURACY_DB:
                print("%s: note: bit-exact %s below %.0f dB" % (
                    case.name, CHIP_DIRS[chip], gc.MIN_ACCURACY_DB))
        if result["out_of_window"] != 0 or result["window_changes"] != 0:
            print("%s: live taps out of the window or across its edge" % case.name)
            status = 1
    sys.exit(status)


if __name__ == "__main__":
    main()
