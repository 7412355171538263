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


def spu_mm():
    return SOUND_C / 21.25e6 * 1e3


def depth_count(start_mm, end_mm, dec):
    return int(math.floor((end_mm - start_mm) / (spu_mm() * dec / 4) + 1e-9)) + 1


def focused(lines=1, line_step_mm=0.0, dec=4, depth_mm=(2.0, 80.0), angle_tag=0, **extra):
    return rm.EventSpec(
        mode=rm.MODE_FOCUSED, lines=lines, dec=dec, tx_mm=(0.0, 40.0),
        origin_mm=(-(lines - 1) / 2 * line_step_mm, 0.0), origin_step_mm=(line_step_mm, 0.0),
        start_mm=depth_mm[0], depth_count=depth_count(depth_mm[0], depth_mm[1], dec),
        fnum=1.5, window=0, angle_tag=angle_tag, **extra)


def plane(steer_deg, compound, lines=16, line_step_mm=1.2, depth_mm=(2.0, 16.0)):
    return rm.EventSpec(
        mode=rm.MODE_PLANE, lines=lines, dec=4, steer_deg=steer_deg, compound=compound,
        origin_mm=(-(lines - 1) / 2 * line_step_mm, 0.0), origin_step_mm=(line_step_mm, 0.0),
        start_mm=depth_mm[0], depth_count=depth_count(depth_mm[0], depth_mm[1], 4),
        fnum=1.5, window=0, angle_tag=int(round(steer_deg * 16)))


def point_phantom():
    return pe.Phantom.points([(0.0, 40.0, 1.0), (0.0, 15.0, 0.7), (0.0, 65.0, 1.0),
                              (2.0, 30.0, 0.5), (-3.0, 52.0, 0.5)])


def cases():
    plane_events = []
    for n, angle in enumerate(range(-10, 11, 2)):
        compound = rm.COMPOUND_FIRST if n == 0 else rm.COMPOUND_LAST if angle == 10 else rm.COMPOUND_ACCUMULATE
        plane_events.append(plane(float(angle), compound))
    rng = np.random.default_rng(7)
    return [
        Case("focused_point", [focused(angle_tag=0x0123)], point_phantom(), first_pulse=403),
        Case("focused_speckle", [focused(angle_tag=0x0123)],
             pe.Phantom.speckle(1500, (-4.0, 4.0), (5.0, 75.0), seed=11), first_pulse=407,
             noise_lsb=1.0, offsets=rng.integers(-40, 41, rm.NUM_CHANNELS),
             sensitivity=rng.uniform(0.9, 1.1, rm.NUM_CHANNELS)),
        Case("focused_mla8", [focused(lines=8, line_step_mm=PITCH_MM / 2, angle_tag=0x0008)],
             pe.Phantom.points([(0.0, 40.0, 1.0), (0.3, 25.0, 0.7), (-0.4, 60.0, 0.7)]),
             first_pulse=409),
        Case("plane_compound", plane_events,
             pe.Phantom.points([(-9.0 + 1.2 * l, 4.0 + 0.75 * l, 1.0) for l in range(16)]),
             first_pulse=401),
        Case("ensemble",
             [focused(lines=4, line_step_mm=PITCH_MM, depth_mm=(20.0, 45.0), firings=12, ensemble=True)],
             dataclasses.replace(pe.Phantom.points([(0.0, 32.0, 1.0), (0.5, 40.0, 0.5)]),
                                 velocity_mm_s=(0.0, 100.0)),
             first_pulse=405),
        Case("dec2_point", [focused(dec=2, depth_mm=(2.0, 60.0), angle_tag=0x0002)],
             pe.Phantom.points([(0.0, 40.0, 1.0), (0.0, 20.0, 0.7), (1.5, 50.0, 0.5)]),
             first_pulse=400),
    ]


def probe():
    return rm.Probe.linear(rm.NUM_CHANNELS, PITCH_MM)


def setup_writes(case, probe_def, specs, ring_size):
    setup = rm.Setup()
    setup.write(rm.REG_SOUND_SCALE, rm.sound_scale(SOUND_C))
    setup.write(rm.REG_NCO_INC, rm.nco_increment(F0))
    setup.write(rm.REG_GROUP_DELAY2, rm.GROUP_DELAY2_RESET)
    setup.write(rm.REG_GROUP_DELAY4, rm.GROUP_DELAY4_RESET)
    setup.probe_load(probe_def)
    setup.write(rm.REG_PROBE_END0_X, rm.mm_word(probe_def.x_mm[0]))
    setup.write(rm.REG_PROBE_END0_Z, rm.mm_word(probe_def.z_mm[0]))
    setup.write(rm.REG_PROBE_END1_X, rm.mm_word(probe_def.x_mm[-1]))
    setup.write(rm.REG_PROBE_END1_Z, rm.mm_word(probe_def.z_mm[-1]))
    setup.window_load(0, rm.hann_window())
    setup.pattern_load(0, PULSE_STATES)
    setup.fir_load(rm.design_fir(2, F0), rm.design_fir(4, F0))
    if case.offsets is not None:
        gains = np.round(16384 / case.sensitivity).astype(np.int64)
        setup.channel_load(case.offsets, gains)
    setup.write(rm.REG_STATE_LENGTH, STATE_LENGTH)
    setup.write(rm.REG_TR_LEAD, TR_LEAD)
    setup.write(rm.REG_TR_LAG, TR_LAG)
    setup.write(rm.REG_TGC_DELAY, TGC_DELAY)
    for n, spec in enumerate(specs):
        setup.seq_event(n, spec.words())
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
        if spec.compound in (rm.COMPOUND_NONE, rm.COMPOUND_LAST):
            total += spec.firings * spec.lines * 64 * (1 + (spec.depth_count + 7) // 8)
    return total


def build(case):
    probe_def = probe()
    specs = [dataclasses.replace(s) for s in case.events]
    ring_size = 4096 * ((record_bytes(specs) + 64) // 4096 + 2)

    # provisional placement with the earliest sample time
    cfg = rm.Config(setup_writes(case, probe_def, specs, ring_size).writes)
    for n, spec in enumerate(specs):
        spec.first_sample = rm.first_sample(cfg, cfg.events[n], -2)
    cfg = rm.Config(setup_writes(case, probe_def, specs, ring_size).writes)
    firings = schedule(cfg.events, case.first_pulse, case.pulse_step)

    # channel data
    sim = pe.PulseEcho(probe_def.x_mm, probe_def.z_mm, probe_def.channel_map, c=SOUND_C, f0=F0,
                       lens_delay=probe_def.lens_delay)
    transmits = []
    for fire in firings:
        tx = rm.transmit_setup(cfg, fire.event)
        elements = np.nonzero(tx["fires"])[0]
        transmits.append(pe.Transmit(fire.pulse, elements, tx["element_time"][elements].astype(np.float64)))
    frame_count = firings[-1].last_frame() + TAIL_FRAMES
    signal = sim.echoes(frame_count, transmits, case.phantom)
    frames, _ = pe.quantize(signal, offsets=case.offsets, sensitivity=case.sensitivity,
                            noise_lsb=case.noise_lsb, seed=case.seed)

    # final placement with the case's own sample times
    for n, spec in enumerate(specs):
        tc = min(f.tc for f in firings if f.event.index == n)
        spec.first_sample = rm.first_sample(cfg, cfg.events[n], tc)
    cfg = rm.Config(setup_writes(case, probe_def, specs, ring_size).writes)
    firings = [rm.Firing.place(cfg.events[f.event.index], f.firing, f.pulse) for f in firings]

    # event shift from the unscaled peak of every partial compounding sum
    records = rm.run(cfg, firings, frames, exact_only=True, keep_partial=True)
    peak = max(float(np.max(np.abs(np.concatenate([r.exact.real, r.exact.imag])))) for r in records)
    shift = max(0, int(math.ceil(math.log2(peak / OUTPUT_LIMIT)))) if peak > 0 else 0
    for spec in specs:
        spec.shift = shift
    setup = setup_writes(case, probe_def, specs, ring_size)
    cfg = rm.Config(setup.writes)
    firings = [rm.Firing.place(cfg.events[f.event.index], f.firing, f.pulse) for f in firings]
    records = rm.run(cfg, firings, frames)
    return dict(setup=setup, cfg=cfg, firings=firings, frames=frames, records=records, shift=shift)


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
            rm.TRIG_SOFTWARE, len(firings), 0]
    meta += [0] * (16 - len(meta))
    frame_words, zero_runs = frame_text(frames)
    meta[11] = int(zero_runs)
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

    expected, quantized, newest, headers = [], [], [], []
    for rec in records:
        for value in rec.exact:
            expected += fixed64(value.real) + fixed64(value.imag)
        for i, q in rec.quantized:
            quantized += [hex32(i), hex32(q)]
        newest += [hex32(g) for g in rec.newest_gap]
        ev = rec.event
        headers += [hex32(w) for w in (ev.index, rec.line, rec.firing, ev.flags, ev.word(15, 16, 0),
                                       rec.count, ev.first_sample, rec.length)]
    write_hex(out_dir / "expected.hex", expected, "float64 line samples")
    write_hex(out_dir / "quantized.hex", quantized, "bit-exact line samples")
    write_hex(out_dir / "newest_tap.hex", newest, "newest live tap below d_j")
    write_hex(out_dir / "records.hex", headers, "record header fields")

    geo = rm.geometry(cfg, firings[0].event, firings[0].tc)
    delays = []
    count = geo.delay.shape[1]
    for line in range(geo.delay.shape[0]):
        for channel in (0, 31, 63, 64, 96, 127):
            for depth in sorted({0, count // 4, count // 2, 3 * count // 4, count - 1}):
                delays += [hex32(line), hex32(channel), hex32(depth), hex32(geo.delay[line, depth, channel])]
    write_hex(out_dir / "delays.hex", delays, "line, channel, depth and D")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("names", nargs="*")
    parser.add_argument("--out", type=pathlib.Path, default=CASES_DIR)
    args = parser.parse_args()
    chosen = [c for c in cases() if not args.names or c.name in args.names]
    unknown = set(args.names) - {c.name for c in chosen}
    if unknown:
        parser.error("unknown case: %s" % ", ".join(sorted(unknown)))
    status = 0
    for case in chosen:
        result = build(case)
        write_case(result, args.out / case.name)
        accuracy = rm.error_db(result["records"])
        print("%s: %d frames, %d firings, %d records, shift %d, bit-exact against float %.1f dB" % (
            case.name, result["frames"].shape[0], len(result["firings"]), len(result["records"]),
            result["shift"], accuracy))

        # a case is only useful if an exact implementation meets the accuracy target with margin
        if accuracy < MIN_ACCURACY_DB:
            print("%s: bit-exact prediction below %.0f dB" % (case.name, MIN_ACCURACY_DB))
            status = 1
    sys.exit(status)


if __name__ == "__main__":
    main()
