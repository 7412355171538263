#!/usr/bin/env python3
import dataclasses
import filecmp
import math
import pathlib
import sys
import tempfile

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import gen_cases as gc  # noqa: E402
import pulse_echo as pe  # noqa: E402
import rkb_model as rm  # noqa: E402

ACCURACY_DB = 70.0
TARGET_DB = 66.0
TABLE_SUM_TOLERANCE_DB = 0.5
GEO_LIMIT = 1 << 25
failures = []


def check(condition, message):
    print("%s: %s" % ("ok" if condition else "FAIL", message))
    if not condition:
        failures.append(message)


def check_tables():
    for name, table in (("mixer", rm.MIXER_TRIG), ("rotation", rm.ROTATION_TRIG)):
        quarter = table.size // 4
        check(table.cos[0] == 32767 and table.sin[quarter] == 32767 and table.cos[2 * quarter] == -32767
              and table.sin[3 * quarter] == -32767, "%s table of %d entries, end points" % (name, table.size))
    check(rm.MIXER_TRIG.size == 4096 and rm.ROTATION_TRIG.size == 4096, "mixer and rotation 4096 steps")
    check(rm.MIXER_TRIG.cos is rm.ROTATION_TRIG.cos and rm.MIXER_TRIG.sin is rm.ROTATION_TRIG.sin,
          "mixer reads the rotation's table")

    # rotation index rnd(word, 26) mod 4096, half a step rounds up and the top wraps to 0
    half = 1 << 25
    words = np.array([0, half - 1, half, 3 * half - 1, 3 * half, (1 << 38) - half - 1, (1 << 38) - half])
    check(list(rm.ROTATION_TRIG.index(words)) == [0, 0, 1, 1, 2, 4095, 0], "rotation index rounding and wrap")
    # mixer index rnd(phi, 20) mod 4096
    half = 1 << 19
    words = np.array([0, half - 1, half, 3 * half - 1, 3 * half, (1 << 32) - half - 1, (1 << 32) - half])
    check(list(rm.MIXER_TRIG.index(words)) == [0, 0, 1, 1, 2, 4095, 0], "mixer index rounding and wrap")

    # each entry within half a step of its phase, and within one LSB of 32767 in magnitude
    for name, table in (("mixer", rm.MIXER_TRIG), ("rotation", rm.ROTATION_TRIG)):
        words = np.arange(0, 1 << table.phase_bits, (1 << table.phase_bits) // 65536, dtype=np.int64)
        index = table.index(words)
        angle = np.angle((table.cos[index] + 1j * table.sin[index]) * np.exp(-2j * np.pi * words / 2.0 ** table.phase_bits))
        magnitude = np.abs(table.cos + 1j * table.sin)
        check(np.max(np.abs(angle)) <= np.pi / table.size + 1 / 32767 and np.max(np.abs(magnitude - 32767)) <= 1,
              "%s table phase error %.2e rad, half step %.2e" % (name, np.max(np.abs(angle)), np.pi / table.size))

    sums = rm.LAGRANGE.sum(axis=1)
    check(np.all(np.abs(sums - 16384) <= 2), "Lagrange rows sum to one within two LSB")
    check(tuple(rm.LAGRANGE[0]) == (0, 16384, 0, 0), "Lagrange row 0 is the centre tap")


def check_fir_default():
    """The reset FIR banks against the specification's properties and against the generator of
    the RTL constant, which implements the same rule on its own, and the model taking them for
    every FIR word that a setup leaves unwritten."""
    sys.path.insert(0, str(gc.REPO / "scripts"))
    import gen_fir_defaults  # noqa: E402

    for dec, delay in ((2, rm.GROUP_DELAY2_RESET), (4, rm.GROUP_DELAY4_RESET)):
        bank = rm.default_fir(dec)
        check(len(bank) == 8 * dec and sum(bank) == 32768 and bank == bank[::-1],
              "dec %d default FIR: %d taps, symmetric, sum %d" % (dec, len(bank), sum(bank)))
        check(bank == gen_fir_defaults.low_pass(dec),
              "dec %d default FIR equals scripts/gen_fir_defaults.py" % dec)

        # sample k is completed by frame dec k + dec - 1, the bank's centre lies (T - 1) / 2 before it
        centre = 64 * ((8 * dec - 1) / 2 - (dec - 1)) / dec
        check(centre == delay, "dec %d default FIR group delay %.1f, GROUP_DELAY reset %d" % (dec, centre, delay))

    cfg = rm.Config([])
    check(list(cfg.fir[2]) + list(cfg.fir[4]) == rm.FIR_DEFAULT, "no FIR write leaves both default banks")
    cfg = rm.Config([(rm.TABLE_FIR + 4 * 20, 0xFFFF)])
    expected = list(rm.FIR_DEFAULT)
    expected[20] = -1
    check(list(cfg.fir[2]) + list(cfg.fir[4]) == expected, "a write to word 20 keeps the other 47 defaults")


def check_tone(cfg, dec):
    frames = 2000
    f_nco = cfg.nco_inc / 2 ** 32 * 42.5e6
    amplitude, theta = 5000.0, 0.7
    n = np.arange(frames)
    tone = amplitude * np.cos(2 * np.pi * f_nco * n / 42.5e6 + theta)
    raw = np.round(tone).astype(np.int64)[None, :]
    samples = frames // dec
    dc_gain = cfg.fir[dec].sum() / 32768
    expected = amplitude / 2 * dc_gain * np.exp(1j * theta)

    exact = rm.demodulate(cfg, rm.ingress(cfg, raw, True), dec, samples, True)[0, 20:]
    y_i, y_q = rm.demodulate(cfg, rm.ingress(cfg, raw, False), dec, samples, False)
    quantized = (y_i + 1j * y_q)[0, 20:]
    for name, iq in (("float", exact), ("bit-exact", quantized)):
        ratio = np.mean(iq) / expected
        magnitude, phase = abs(ratio), np.angle(ratio)
        check(abs(magnitude - 1) < 2e-3 and abs(phase) < 2e-3,
              "dec %d %s tone: magnitude %.5f, phase %.5f rad" % (dec, name, magnitude, phase))


def check_delays(cfg, fire):
    ev = fire.event
    geo = rm.geometry(cfg, ev, fire.tc)
    probe = gc.probe()
    ranges_mm = geo.ranges * gc.spu_mm()
    j = int(np.argmin(np.abs(ranges_mm - 40.0)))
    focus = np.array([0.0, 40.0])

    # the focal point from the programmed positions: every pulse reaches F at 20 R cycles
    elements = np.round(np.stack([probe.x_mm, probe.z_mm], axis=1) * 1024) / 1024
    cycles_per_mm = 1e-3 / gc.SOUND_C * 425e6
    reference = np.max(np.hypot(*(elements - focus).T)) * cycles_per_mm
    point = (geo.origins[0] + geo.ranges[j] * geo.directions[0]) * gc.spu_mm()
    back = np.hypot(*(elements - point).T) * cycles_per_mm
    arrival = reference + np.hypot(*(point - focus)) * cycles_per_mm * np.sign(point[1] - focus[1]) + back
    tau = (arrival - fire.tc) / (10 * ev.dec)
    error = np.abs(geo.delay[0, j, :] / 64 - tau)
    check(error.max() < 1 / 128 + 1e-3, "delays at %.3f mm within 1/128 sample of the geometry (%.5f)"
          % (ranges_mm[j], error.max()))

    # the firing rule against exact distances
    exact = reference - np.hypot(*(elements - focus).T) * cycles_per_mm
    error = np.max(np.abs(geo.firing - exact))
    check(error <= 0.5 + 1e-2, "firing times within half a cycle of the geometry (%.3f)" % error)

    # rotation angle 2 pi f0 tau, with f0 the NCO frequency and tau the quantized delay in seconds
    f0 = cfg.nco_inc * 42.5e6 / 2 ** 32
    seconds = geo.delay / 64 * ev.dec / 42.5e6
    c, s = rm.ROTATION_TRIG.unit(geo.rotation, False)
    error = np.max(np.abs(c + 1j * s - np.exp(2j * np.pi * f0 * seconds)))
    check(error < 1e-6, "float rotation is exp(j 2 pi f0 tau) of the quantized delay (%.1e)" % error)


def check_tx_ref(result):
    """A cascaded plane wave with the negative TX_REF of a 256-element probe steered 10 degrees."""
    writes = [(a, d) for a, d in result["setup"].writes if not rm.TABLE_EVENT <= a < rm.TABLE_EVENT + 64]
    spec = dataclasses.replace(gc.cases()[0].events[0], mode=rm.MODE_PLANE, steer_deg=10.0,
                               cascade_ref=True, tx_ref_mm=-6801 / 1024)
    check(spec.words()[12] == 0xFFFFE56F, "TX_REF -6801 encodes as FFFFE56F")
    cfg = rm.Config(writes + [(rm.TABLE_EVENT + 4 * k, w) for k, w in enumerate(spec.words())])
    tx = rm.transmit_setup(cfg, cfg.events[0])
    reference = cfg.spu(-6801)
    check(tx["reference"] == reference and reference < 0,
          "TX_REF read signed, reference %.4f spu" % tx["reference"])

    # firing times from the signed reference, never below zero
    fires = tx["fires"]
    exact = 20 * (cfg.element @ tx["steer"] - reference)
    expected = np.maximum(np.floor(exact + 0.5), 0).astype(np.int64)
    check(np.array_equal(tx["element_time"][fires], expected[fires]),
          "plane firing times from the negative TX_REF (%d to %d cycles)"
          % (expected[fires].min(), expected[fires].max()))

    # g(TX_REF) beyond the signed 26-bit range holds at the nearer limit, and the firing
    # times from -600 mm lie past 65535 cycles
    for tx_ref_mm, limit, time in ((-600.0, -GEO_LIMIT, 65535), (600.0, GEO_LIMIT - 1, 0)):
        spec = dataclasses.replace(spec, tx_ref_mm=tx_ref_mm)
        cfg = rm.Config(writes + [(rm.TABLE_EVENT + 4 * k, w) for k, w in enumerate(spec.words())])
        tx = rm.transmit_setup(cfg, cfg.events[0])
        exact = 20 * (cfg.element @ tx["steer"] - limit / 4096)
        beyond = np.all(exact[fires] > 65535) if time else np.all(exact[fires] < 0)
        check(tx["reference"] == limit / 4096 and beyond and np.all(tx["element_time"][fires] == time),
              "TX_REF of %+.0f mm held at %d / 4096 spu, every firing time %d" % (tx_ref_mm, limit, time))


def event_config(writes, spec):
    return rm.Config(writes + [(rm.TABLE_EVENT + 4 * k, w) for k, w in enumerate(spec.words())])


def check_held_focus(result):
    """TX_X and TX_Z beyond the conversion range hold at the nearer limit for the firing
    times and d_tx alike."""
    writes = [(a, d) for a, d in result["setup"].writes if not rm.TABLE_EVENT <= a < rm.TABLE_EVENT + 64]
    base = dataclasses.replace(gc.cases()[0].events[0], depth_count=200, start_mm=20.0)
    for focus_mm, beyond_mm in (((600.0, 400.0), (2000.0, 400.0)), ((-600.0, 700.0), (-2000.0, 3000.0)),
                                ((100.0, -700.0), (100.0, -3000.0))):
        near = event_config(writes, dataclasses.replace(base, tx_mm=focus_mm))
        far = event_config(writes, dataclasses.replace(base, tx_mm=beyond_mm))
        tx = rm.transmit_setup(near, near.events[0])
        held = np.array([np.clip(round(v * 1024) * near.sound_scale / 2 ** 18, -GEO_LIMIT, GEO_LIMIT - 1)
                         for v in focus_mm])
        held = np.floor(held + 0.5) / 4096
        fires = tx["fires"]
        distance = np.hypot(*(near.element - held).T)
        expected = np.floor(20 * (distance[fires].max() - distance) + 0.5).astype(np.int64)
        far_tx = rm.transmit_setup(far, far.events[0])
        near_geo = rm.geometry(near, near.events[0], 0)
        far_geo = rm.geometry(far, far.events[0], 0)
        check(np.array_equal(tx["tx"], held) and np.array_equal(tx["element_time"][fires], expected[fires])
              and np.array_equal(far_tx["element_time"], tx["element_time"])
              and np.array_equal(far_geo.delay, near_geo.delay),
              "focus (%+.0f, %+.0f) mm held at (%+.3f, %+.3f) spu, firing times %d to %d cycles and "
              "delays equal to those of (%+.0f, %+.0f) mm" % (
                  focus_mm + tuple(held) + (expected[fires].min(), expected[fires].max()) + beyond_mm))


def check_held_geometry(result):
    """Element positions, probe ends, origins and ranges beyond the conversion range hold at
    the nearer limit, and the delay geometry holds at its bounds."""
    writes = [(a, d) for a, d in result["setup"].writes if not rm.TABLE_EVENT <= a < rm.TABLE_EVENT + 64]
    base = dataclasses.replace(gc.cases()[0].events[0], depth_count=200, start_mm=20.0)
    upper = (GEO_LIMIT - 1) / 4096
    lower = -GEO_LIMIT / 4096

    # element 127 and PROBE_END1 at +700 and +2000 mm, element 0 at -700 mm
    held = []
    for far_mm in (700.0, 2000.0):
        extra = [(rm.TABLE_ELEMENT + 16 * 127, rm.mm_word(far_mm)), (rm.TABLE_ELEMENT, rm.mm_word(-far_mm)),
                 (rm.REG_PROBE_END1_X, rm.mm_word(far_mm))]
        cfg = event_config(writes + extra, dataclasses.replace(base, mode=rm.MODE_PLANE, steer_deg=-0.5))
        held.append((cfg, rm.transmit_setup(cfg, cfg.events[0]), rm.geometry(cfg, cfg.events[0], 0)))
    (cfg, tx, geo), (_, far_tx, far_geo) = held
    check(cfg.element[127, 0] == upper and cfg.element[0, 0] == lower and cfg.probe_end[1, 0] == upper
          and tx["reference"] == cfg.element[127] @ tx["steer"],
          "element positions held at %.6f and %.6f spu, M from the held element 127" % (upper, lower))
    check(np.array_equal(far_tx["element_time"], tx["element_time"]) and np.array_equal(far_geo.delay, geo.delay)
          and np.array_equal(far_geo.gain, geo.gain),
          "firing times, delays and gains of elements at 700 and 2000 mm equal")

    # ORIGIN_X, ORIGIN_Z and START_RANGE beyond the range
    near = event_config(writes, dataclasses.replace(base, mode=rm.MODE_PLANE, origin_mm=(700.0, -700.0),
                                                     start_mm=700.0))
    far = event_config(writes, dataclasses.replace(base, mode=rm.MODE_PLANE, origin_mm=(2000.0, -2000.0),
                                                    start_mm=2000.0))
    near_geo = rm.geometry(near, near.events[0], 0)
    far_geo = rm.geometry(far, far.events[0], 0)
    check(tuple(near_geo.origins[0]) == (upper, lower) and near_geo.ranges[0] == upper
          and np.array_equal(near_geo.delay, far_geo.delay) and np.array_equal(near_geo.gain, far_geo.gain),
          "line origin held at (%.6f, %.6f) spu and START_RANGE at %.6f spu" % (upper, lower, upper))

    # at the largest SOUND_SCALE, origins stepped 32 mm a line from the limit stop at 16384
    # spu, and a DIRECTION_STEP that is not a rotation stops each component at 2
    fast = writes + [(rm.REG_SOUND_SCALE, (1 << 25) - 1)]
    spec = dataclasses.replace(base, mode=rm.MODE_PLANE, lines=16, origin_mm=(700.0, -700.0),
                               origin_step_mm=(31.9, -31.9), direction_deg=45.0)
    cfg = event_config(fast, spec)
    words = spec.words()
    words[9] = rm.pair16(32767, 32767)
    cfg = rm.Config(fast + [(rm.TABLE_EVENT + 4 * k, w) for k, w in enumerate(words)])
    origins, directions = rm.line_geometry(cfg, cfg.events[0])
    step = cfg.spu(rm.mm_word(31.9))
    expected = [min(cfg.spu(rm.mm_word(700.0)) + l * step, rm.ORIGIN_LIMIT - rm.ORIGIN_STEP_UNIT)
                for l in range(16)]
    top = rm.DIRECTION_LIMIT - rm.DIRECTION_UNIT
    check(np.allclose(origins[:, 0], expected, rtol=0, atol=1e-9) and origins[:, 1].min() >= -rm.ORIGIN_LIMIT
          and origins[-1, 1] == -rm.ORIGIN_LIMIT and directions.max() == top
          and directions.min() == -rm.DIRECTION_LIMIT,
          "origins held at %.0f spu from line %d, direction components held at 2 - 2^-30" % (
              rm.ORIGIN_LIMIT, int(np.argmax(origins[:, 0] == expected[-1]))))

    # a focus and an origin at opposite corners put d_tx past 32768 spu, so D at dec 2 and
    # the tap index after the group delay of 208 stop at their bounds
    spec = dataclasses.replace(base, dec=2, tx_mm=(-700.0, -700.0), origin_mm=(700.0, 700.0),
                               direction_deg=45.0, start_mm=700.0, depth_count=64)
    cfg = event_config(fast, spec)
    geo = rm.geometry(cfg, cfg.events[0], 0)
    check(geo.delay.max() == (1 << 21) - 1 and geo.base.max() == 32767 and geo.out_of_window.all(),
          "D held at 2^21 - 1 and the tap index at 32767, every tap set out of the window")

    # a line along x at 5 mm crosses the rays from a focus at 500 mm through two adjacent
    # firing elements 0.3 mm apart, a zone of slope 3300 that rises at the limit from its low end
    spec = dataclasses.replace(base, tx_mm=(0.0, 500.0), aperture=(63, 64), origin_mm=(-10.0, 5.0),
                               direction_deg=90.0, start_mm=0.0, depth_count=300)
    cfg = event_config(writes, spec)
    ev = cfg.events[0]
    tx = rm.transmit_setup(cfg, ev)
    origins, directions = rm.line_geometry(cfg, ev)
    ranges = np.arange(ev.depth_count) * ev.dec / 4
    points = origins[:, None, :] + ranges[None, :, None] * directions[:, None, :]
    d_tx = rm.transmit_distance(cfg, ev, tx, points, origins, directions, ranges)[0]
    focus = tx["tx"]
    ends = [rm.cross(cfg.element[e] - focus, focus - origins[0]) / rm.cross(cfg.element[e] - focus, directions[0])
            for e in (63, 64)]
    low, high = min(ends), max(ends)
    inside = np.nonzero((ranges >= low) & (ranges <= high))[0]
    rel = origins[0] + low * directions[0] - focus
    start = tx["reference"] + np.sign(rel @ directions[0]) * np.hypot(*rel)
    expected = start + rm.ZONE_SLOPE_MAX * (ranges[inside] - low)
    check(len(inside) >= 2 and np.allclose(d_tx[inside], expected, rtol=0, atol=1e-9),
          "focal zone of %.3f spu under a focus at 500 mm rises at the slope limit from its low end" % (high - low))


def line_case(name):
    """Programmed state of one of the held-line cases, without its channel data."""
    case = [c for c in gc.held_line_cases() if c.name == name][0]
    spec = dataclasses.replace(case.events[0])
    cfg = rm.Config(gc.setup_writes(case, gc.probe(case), [spec], 1 << 20).writes)
    ev = cfg.events[0]
    return cfg, ev, rm.transmit_setup(cfg, ev)


def held_transmit(cfg, d_tx):
    return np.clip(d_tx + 2 * cfg.lens, -rm.TRANSMIT_LIMIT, rm.TRANSMIT_LIMIT - rm.TRANSMIT_UNIT)


def check_held_offset():
    """F - o_l beyond its bounds: the sign, the focal zone and the points of its end values
    follow the held offset, while the distance outside the zone stays where it is."""
    cfg, ev, tx = line_case("focus_beyond_offset")
    origins, directions = rm.line_geometry(cfg, ev)
    r0 = cfg.spu(ev.word(10, 32, 0, False))
    ranges = r0 + np.arange(ev.depth_count) * ev.dec / 4
    points = origins[:, None, :] + ranges[None, :, None] * directions[:, None, :]
    d_tx = rm.transmit_distance(cfg, ev, tx, points, origins, directions, ranges)
    focus = tx["tx"]
    fires = np.nonzero(tx["fires"])[0]
    edges = [cfg.element[e] - focus for e in (fires[0], fires[-1])]
    top = rm.ORIGIN_LIMIT - rm.ORIGIN_STEP_UNIT
    beyond = []

    # the sign at range r from r u_l - w, the distance from the point p held
    def outside(p, r, u, offset):
        sign = -1.0 if np.dot(r * u - offset, u) < 0 else 1.0
        held = np.clip(p, -rm.POINT_LIMIT, rm.POINT_LIMIT - rm.POINT_UNIT)
        return tx["reference"] + sign * np.hypot(*(held - focus))

    # the end values from |e - F| = |r u_l - w| without the point hold
    def end(r, u, offset):
        rel = r * u - offset
        return tx["reference"] + (-1.0 if np.dot(rel, u) < 0 else 1.0) * np.hypot(*rel)

    worst = 0.0
    end_error = 0.0
    jumps = []
    for l in range(ev.lines):
        u = directions[l]
        exact = focus - origins[l]
        offset = np.clip(exact, -rm.ORIGIN_LIMIT, top)
        beyond.append(float(offset[0] - exact[0]))
        ends = sorted(rm.cross(e, offset) / rm.cross(e, u) for e in edges)
        low, high = (end(r, u, offset) for r in ends)
        slope = (high - low) / (ends[1] - ends[0])
        for j, r in enumerate(ranges):
            if ends[0] <= r <= ends[1]:
                expected = low + slope * (r - ends[0])
            else:
                expected = outside(points[l, j], r, u, offset)
            worst = max(worst, abs(d_tx[l, j] - expected))

        # the model at the zone ends themselves and just outside them
        edge_ranges = np.array([ends[0] - 1e-6, ends[0], ends[1], ends[1] + 1e-6])
        edge_points = (origins[l] + edge_ranges[:, None] * u)[None]
        at = rm.transmit_distance(cfg, ev, tx, edge_points, origins[l:l + 1], directions[l:l + 1], edge_ranges)[0]
        end_error = max(end_error, abs(at[1] - low), abs(at[2] - high))
        jumps.append(max(abs(at[1] - at[0]), abs(at[3] - at[2])))
    check(beyond[0] == 0 and all(b > 0 for b in beyond[1:]) and worst < 1e-9,
          "F - o_l held by %s spu on lines 0 to 3, d_tx from the held sign and zone within %.1e spu"
          % (", ".join("%.1f" % b for b in beyond), worst))
    check(end_error < 1e-9 and jumps[0] < 1e-3 and all(j > 1.0 for j in jumps[1:]),
          "zone end values at F + r u_l - w within %.1e spu, step in d_tx at the zone ends of lines 0 to 3: %s spu"
          % (end_error, ", ".join("%.3g" % j for j in jumps)))

    # the same lines with the exact offset, to show which delays the hold decides
    held_geo = rm.geometry(cfg, ev, 0)
    saved = rm.focus_offset
    rm.focus_offset = lambda focus_point, origin: focus_point - origin
    try:
        exact_geo = rm.geometry(cfg, ev, 0)
    finally:
        rm.focus_offset = saved
    live = (held_geo.weight != 0) & (exact_geo.weight != 0)
    moved = [int(np.sum(live[l] & (held_geo.delay[l] != exact_geo.delay[l]))) for l in range(ev.lines)]
    check(moved[0] == 0 and all(m > 0 for m in moved[1:]),
          "live taps whose D the held offset decides, lines 0 to 3: %s" % ", ".join(map(str, moved)))

    # far along line 1 the sign turns where r_j - 16384 does, ahead of the exact offset
    u = directions[1]
    far = np.arange(16000.0, 16800.0, 4.0)
    far_points = (origins[1] + far[:, None] * u)[None]
    d_far = rm.transmit_distance(cfg, ev, tx, far_points, origins[1:2], directions[1:2], far)[0]
    held = np.clip(far_points[0], -rm.POINT_LIMIT, rm.POINT_LIMIT - rm.POINT_UNIT)
    sign = np.where(far * np.dot(u, u) + np.dot(np.clip(focus - origins[1], -rm.ORIGIN_LIMIT, top), -u) < 0,
                    -1.0, 1.0)
    expected = tx["reference"] + sign * np.hypot(*(held - focus).T)
    exact_sign = np.where(((far_points[0] - focus) * u).sum(-1) < 0, -1.0, 1.0)
    check(np.allclose(d_far, expected, rtol=0, atol=1e-9) and np.sum(sign != exact_sign) > 0,
          "sign from the held offset beyond r = 16384 spu, %d ranges where the exact offset "
          "gives the other sign" % int(np.sum(sign != exact_sign)))


def zone_end_rule(tx, origin, u, ends, ranges, point_hold):
    """d_tx inside a focal zone of slope below the limit, with the end distances taken with
    or without the point hold."""
    focus = tx["tx"]
    offset = rm.focus_offset(focus, origin)
    values = []
    for r in ends:
        rel = r * u - offset
        if point_hold:
            rel = np.clip(focus + rel, -rm.POINT_LIMIT, rm.POINT_LIMIT - rm.POINT_UNIT) - focus
        distance = min(np.hypot(*rel), rm.ZONE_END_LIMIT)
        values.append(tx["reference"] + (-1.0 if np.dot(r * u - offset, u) < 0 else 1.0) * distance)
    return values[0] + (values[1] - values[0]) / (ends[1] - ends[0]) * (ranges - ends[0]), values


def check_far_zone_end(result):
    """A focused line nearly parallel to the line through F and A puts r_A far behind the
    origin and its end point beyond the point bounds. The zone's end values take |e - F|
    without the point hold, and the zone ends and end distances hold at 2^30 - 2^-24 spu."""
    writes = [(a, d) for a, d in result["setup"].writes if not rm.TABLE_EVENT <= a < rm.TABLE_EVENT + 64]
    spec = rm.EventSpec(mode=rm.MODE_FOCUSED, lines=4, dec=4, tx_mm=(0.0, 20.0), direction_deg=43.66,
                        direction_step_deg=0.05, start_mm=3.0, depth_count=gc.depth_count(3.0, 40.0, 4),
                        fnum=1.0, window=0)
    cfg = event_config(writes, spec)
    ev = cfg.events[0]
    tx = rm.transmit_setup(cfg, ev)
    origins, directions = rm.line_geometry(cfg, ev)
    ranges = cfg.spu(ev.word(10, 32, 0, False)) + np.arange(ev.depth_count) * ev.dec / 4
    points = origins[:, None, :] + ranges[None, :, None] * directions[:, None, :]
    d_tx = rm.transmit_distance(cfg, ev, tx, points, origins, directions, ranges)
    behind = []
    far = []
    worst = 0.0
    moved = []
    for l in range(ev.lines):
        ends = sorted(rm.zone_ends(cfg, tx, origins[l], directions[l]))
        inside = (ranges >= ends[0]) & (ranges <= ends[1])
        behind.append(-ends[0])
        far.append(np.max(np.abs(origins[l] + ends[0] * directions[l])))
        unheld, _ = zone_end_rule(tx, origins[l], directions[l], ends, ranges[inside], False)
        held, _ = zone_end_rule(tx, origins[l], directions[l], ends, ranges[inside], True)
        worst = max(worst, np.max(np.abs(d_tx[l, inside] - unheld)))
        moved.append(np.max(np.abs(held - unheld)))
        if l == 0:
            first_shift = abs(held[0] - unheld[0])
    check(min(behind) > 50000 and min(far) > rm.POINT_LIMIT and worst < 1e-9 and min(moved) > 10,
          "zone ends %s spu behind the origin, d_tx from the unheld end distances within %.1e spu, "
          "%s spu from the held ones" % (", ".join("%.0f" % b for b in behind), worst,
                                         ", ".join("%.1f" % m for m in moved)))
    geo = rm.geometry(cfg, ev, 0)
    live = geo.weight_raw[0] != 0
    check(live[0].any(), "%d live taps at depth 0 of line 0, each D moved by %.0f units from the held rule"
          % (int(live[0].sum()), 64 * 2 / ev.dec * first_shift))

    # a direction 1.5 times the unit vector along F - A, turned by 2^-40 rad, puts r_A and
    # |e - F| past 2^30 spu, where both hold
    fires = np.nonzero(tx["fires"])[0]
    edge = cfg.element[fires[0]] - tx["tx"]
    angle = math.atan2(edge[0], edge[1]) + 2.0 ** -40
    u = 1.5 * np.array([math.sin(angle), math.cos(angle)])
    origin = np.array([[0.0, 0.0]])
    ranges = np.arange(0.0, 400.0, 1.0)
    line = (origin[0] + ranges[:, None] * u)[None]
    exact = rm.cross(edge, tx["tx"]) / rm.cross(edge, u)
    ends = sorted(rm.zone_ends(cfg, tx, origin[0], u))
    d_tx = rm.transmit_distance(cfg, ev, tx, line, origin, u[None], ranges)[0]
    inside = (ranges >= ends[0]) & (ranges <= ends[1])
    expected, values = zone_end_rule(tx, origin[0], u, ends, ranges[inside], False)
    check(exact > 2.0 ** 30 and ends[1] == rm.ZONE_END_LIMIT and inside.all()
          and values[1] == tx["reference"] + rm.ZONE_END_LIMIT
          and np.allclose(d_tx, expected, rtol=0, atol=1e-6),
          "zone end at %.3g spu held at 2^30 - 2^-24, and its distance of %.3g spu likewise"
          % (exact, np.hypot(*(ends[1] * u - tx["tx"]))))


def check_held_plane_start():
    """The plane transmit value at r_0 beyond its bound is held before the steps along the line
    are added, and the sum is held again."""
    cfg, ev, tx = line_case("plane_beyond_start")
    origins, directions = rm.line_geometry(cfg, ev)
    r0 = cfg.spu(ev.word(10, 32, 0, False))
    ranges = r0 + np.arange(ev.depth_count) * ev.dec / 4
    points = origins[:, None, :] + ranges[None, :, None] * directions[:, None, :]
    transmit = held_transmit(cfg, rm.transmit_distance(cfg, ev, tx, points, origins, directions, ranges))
    n = tx["steer"]
    top = rm.TRANSMIT_LIMIT - rm.TRANSMIT_UNIT
    reference = min(cfg.element[e] @ n for e in np.nonzero(tx["fires"])[0])
    start = (origins + r0 * directions) @ n - reference + 2 * cfg.lens
    step = directions @ n * ev.dec / 4
    j = np.arange(ev.depth_count)
    expected = np.clip(np.clip(start, -rm.TRANSMIT_LIMIT, top)[:, None] + j[None, :] * step[:, None],
                       -rm.TRANSMIT_LIMIT, top)
    once = np.clip(start[:, None] + j[None, :] * step[:, None], -rm.TRANSMIT_LIMIT, top)
    check(reference == tx["reference"] and np.all(start > top) and np.all(step < 0)
          and np.allclose(transmit, expected, rtol=0, atol=1e-6) and np.all((once - transmit)[:, 1:] > 0),
          "plane values at r_0 %s spu above the bound, held there and stepped by %s spu a sample, "
          "below a single hold from sample 1 on" % (", ".join("%.1f" % (v - top) for v in start),
                                                    ", ".join("%.3f" % v for v in step)))

    # a value at r_0 below the lower bound on a line that rises leaves the bound at once
    low_tx = dict(tx, reference=-reference)
    rising = -directions[1:]
    low_points = -origins[1:, None, :] + ranges[None, :, None] * rising[:, None, :]
    low = held_transmit(cfg, rm.transmit_distance(cfg, ev, low_tx, low_points, -origins[1:], rising, ranges))
    low_start = (-origins[1] + r0 * rising[0]) @ n + reference + 2 * cfg.lens
    low_step = rising[0] @ n * ev.dec / 4
    check(low_start < -rm.TRANSMIT_LIMIT and low_step > 0
          and np.allclose(low[0], np.clip(-rm.TRANSMIT_LIMIT + j * low_step, -rm.TRANSMIT_LIMIT, top),
                          rtol=0, atol=1e-6),
          "plane value at r_0 %.1f spu below the lower bound rises from it at once" % (-rm.TRANSMIT_LIMIT - low_start))

    # a start inside the bounds leaves d_tx at p . n - M
    plane = gc.plane(0.0, rm.COMPOUND_NONE)
    inside = rm.Config(gc.setup_writes(gc.Case("plane", [plane], None), gc.probe(), [plane], 1 << 20).writes)
    ev = inside.events[0]
    tx = rm.transmit_setup(inside, ev)
    origins, directions = rm.line_geometry(inside, ev)
    ranges = inside.spu(ev.word(10, 32, 0, False)) + np.arange(ev.depth_count) * ev.dec / 4
    points = origins[:, None, :] + ranges[None, :, None] * directions[:, None, :]
    d_tx = rm.transmit_distance(inside, ev, tx, points, origins, directions, ranges)
    check(np.array_equal(d_tx, points @ tx["steer"] - tx["reference"]),
          "plane d_tx with its value at r_0 inside the bounds is p . n - M")


def check_depth_clamp(result):
    """A depth count of 0 is taken as 1 and one above 2048 as 2048 by the receive window, the
    delays and weights, and the record's sample count and length."""
    writes = [(a, d) for a, d in result["setup"].writes if not rm.TABLE_EVENT <= a < rm.TABLE_EVENT + 64]
    base = dataclasses.replace(gc.cases()[0].events[0], dec=2, start_mm=20.0, first_sample=40)
    fire = result["firings"][0]
    for written, taken in ((0, 1), (1, 1), (2048, 2048), (2049, 2048), (4095, 2048)):
        cfg = event_config(writes, dataclasses.replace(base, depth_count=written))
        same = event_config(writes, dataclasses.replace(base, depth_count=taken))
        ev = cfg.events[0]
        geo = rm.geometry(cfg, ev, fire.tc)
        reference = rm.geometry(same, same.events[0], fire.tc)
        firing = rm.Firing.place(ev, 0, fire.pulse)
        record = rm.Record(event=ev, firing=0, line=0, exact=None, quantized=None, newest_gap=None)
        check(((cfg.events[0].words[1] >> 16) & 0xFFF) == written and ev.depth_count == taken
              and geo.delay.shape[1] == taken and np.array_equal(geo.delay, reference.delay)
              and np.array_equal(geo.weight, reference.weight) and np.array_equal(geo.gain, reference.gain)
              and firing.frames_needed() == 2 * (40 + taken)
              and record.count == taken and record.length == 1 + (taken + 7) // 8,
              "depth count %d taken as %d: %d delays, window to frame %d, record of %d samples in %d units"
              % (written, taken, geo.delay.shape[1], firing.last_frame(), record.count, record.length))
    check(gc.record_bytes([dataclasses.replace(base, depth_count=0),
                           dataclasses.replace(base, depth_count=4095)]) == 64 * (2 + 257),
          "ring space of the records of depth counts 0 and 4095: %d bytes" % (64 * (2 + 257)))


def check_group_abort():
    """The group-valid rule: an abort between a group's first and last event, of an event
    outside the group, clears the flag, the last event then writes no records and its lines
    are dropped, and the next group compounds as if nothing had happened. A none event
    between a first and a last event that is not aborted leaves the accumulator alone."""
    case = [c for c in gc.rule_cases() if c.name == "group_abort"][0]
    result = gc.build(case)
    firings = result["firings"]
    compound = [f.event.compound for f in firings]
    lines = [f.event.lines for f in firings]
    check(compound == [rm.COMPOUND_FIRST, rm.COMPOUND_NONE, rm.COMPOUND_LAST, rm.COMPOUND_FIRST,
                       rm.COMPOUND_LAST] and case.aborted == (1,)
          and result["outcome"] == [rm.OUTCOME_WRITTEN, rm.OUTCOME_ABORTED, rm.OUTCOME_GROUP_INVALID,
                                    rm.OUTCOME_WRITTEN, rm.OUTCOME_WRITTEN]
          and result["dropped"] == lines[1] + lines[2] and result["invalid_groups"] == 1,
          "group_abort: first, aborted none, last, first, last give outcomes %s, %d lines dropped"
          % (result["outcome"], result["dropped"]))

    # the second group alone gives the same records
    alone = rm.run(result["cfg"], firings[3:], result["frames"])
    records = result["records"]
    check(len(records) == lines[4] and all(r.event.index == 4 for r in records)
          and all(np.array_equal(r.quantized, a.quantized) for r, a in zip(records, alone)),
          "group_abort: %d records, all of the second group and equal to that group run alone"
          % len(records))

    # without the abort the first group writes the sum of its own two events
    outcome = []
    whole = rm.run(result["cfg"], firings, result["frames"], outcome=outcome)
    pair = rm.run(result["cfg"], [firings[0], firings[2]], result["frames"])
    check(outcome == [rm.OUTCOME_WRITTEN] * 5 and len(whole) == lines[1] + lines[2] + lines[4]
          and all(np.array_equal(r.quantized, p.quantized)
                  for r, p in zip(whole[lines[1]:lines[1] + lines[2]], pair)),
          "group_abort without the abort: the none event between first and last leaves the "
          "accumulator alone")


def check_group_abort_last():
    """An aborted last event writes no records, its lines are dropped and it counts as an
    invalid group, and the next group compounds its own two events only."""
    case = [c for c in gc.rule_cases() if c.name == "group_abort_last"][0]
    result = gc.build(case)
    firings = result["firings"]
    compound = [f.event.compound for f in firings]
    lines = [f.event.lines for f in firings]
    check(compound == [rm.COMPOUND_FIRST, rm.COMPOUND_ACCUMULATE, rm.COMPOUND_LAST, rm.COMPOUND_FIRST,
                       rm.COMPOUND_LAST] and case.aborted == (2,)
          and result["outcome"] == [rm.OUTCOME_WRITTEN, rm.OUTCOME_WRITTEN, rm.OUTCOME_ABORTED,
                                    rm.OUTCOME_WRITTEN, rm.OUTCOME_WRITTEN]
          and result["dropped"] == lines[2] and result["invalid_groups"] == 1,
          "group_abort_last: first, accumulate, aborted last, first, last give outcomes %s, "
          "%d lines dropped, %d invalid groups" % (result["outcome"], result["dropped"],
                                                   result["invalid_groups"]))

    alone = rm.run(result["cfg"], firings[3:], result["frames"])
    records = result["records"]
    check(len(records) == lines[4] and all(r.event.index == 4 for r in records)
          and all(np.array_equal(r.quantized, a.quantized) for r, a in zip(records, alone)),
          "group_abort_last: %d records, all of the second group and equal to that group run alone"
          % len(records))


def check_slot_rules_released():
    """The slot rules of Compounding, run on events with CTRL.rtb clear, give the records and
    outcomes of the single group-valid flag."""
    for name in ("group_abort", "group_abort_last"):
        case = [c for c in gc.rule_cases() if c.name == name][0]
        result = gc.build(case)
        outcome = []
        summary = []
        records = rm.run_slots(result["cfg"], result["firings"], result["frames"], aborted=case.aborted,
                               outcome=outcome, summary=summary)
        same = len(records) == len(result["records"]) and all(
            r.line == s.line and r.flags == s.flags and np.array_equal(r.quantized, s.quantized)
            and np.array_equal(r.exact, s.exact) for r, s in zip(result["records"], records))
        check(same and outcome == result["outcome"]
              and rm.slot_drops(summary) == (result["dropped"], result["invalid_groups"]),
              "%s: slot rules give the records, outcomes, DROP_COUNT and GROUP_INVALID of the group flag"
              % name)


EXAMPLE_ROLES = ["NNFFFFFF", "LLAAAAFF", "LLAAAAFF", "LLAAAAFF", "LLAAAAFF", "LLLLLLNN"]
EXAMPLE_RECORDS = [[0, 1], [2, 3], [4, 5], [6, 7], [8, 9], list(range(10, 18))]
ROLE_LETTERS = {rm.ROLE_NONE: "N", rm.ROLE_FIRST: "F", rm.ROLE_ACCUMULATE: "A", rm.ROLE_LAST: "L"}


def example_events():
    """The six events of 8 lines with LINE_STEP 2 of the example under Retrospective transmit
    beamforming."""
    specs = gc.group([rm.EventSpec(lines=8, rtb=True, line_base=2 * k, line_step=2, depth_count=4)
                      for k in range(6)])
    return [rm.Event.decode(k, spec.words()) for k, spec in enumerate(specs)]


def example_contribution(event, line):
    """A distinct value for every event and line, so that a sum names its contributions."""
    value = float(1 << (4 * event)) * (line + 1)
    return rm.Contribution(np.full(4, value + 0j), np.full((4, 2), int(value), dtype=np.int64),
                           np.zeros((4, 2), dtype=np.int64), np.zeros(4, dtype=np.int64))


def run_example(events, aborted=()):
    buffer = rm.SlotBuffer()
    results = []
    for k, ev in enumerate(events):
        lines = [example_contribution(k, l) for l in range(ev.lines)]
        results.append(buffer.fire(ev, lines, aborted=k in aborted))
    return results


def check_rtb_example():
    """Roles, slots, records and contribution counts of the six-event example, and the outcome
    of an abort in event 2."""
    events = example_events()
    plans = [rm.line_plan(ev) for ev in events]
    roles = ["".join(ROLE_LETTERS[r] for r in plan.roles) for plan in plans]
    slots = [plan.slots for plan in plans]
    check(roles == EXAMPLE_ROLES and slots == [[(2 * k + l) % 16 for l in range(8)] for k in range(6)],
          "RTB example: roles %s and slots (LINE_BASE + l) mod 16" % " ".join(roles))

    results = run_example(events)
    image = [[plans[k].image_lines[l] for l, _ in r.records] for k, r in enumerate(results)]
    check(image == EXAMPLE_RECORDS, "RTB example: records of image lines %s" % image)

    # image line n sums line n - 2k of every event k whose line set covers it
    sums_ok = True
    counts = {}
    for k, result in enumerate(results):
        for l, value in result.records:
            n = plans[k].image_lines[l]
            expected = sum(example_contribution(e, n - 2 * e).exact[0] for e in range(6) if 0 <= n - 2 * e < 8)
            counts[n] = sum(1 for e in range(6) if 0 <= n - 2 * e < 8)
            sums_ok &= bool(np.all(value.exact == expected) and np.all(value.quantized[:, 0] == int(expected.real)))
    expected_counts = {n: 1 if n in (0, 1, 16, 17) else 2 if n in (2, 3, 14, 15) else
                       3 if n in (4, 5, 12, 13) else 4 for n in range(18)}
    check(sums_ok and counts == expected_counts,
          "RTB example: every image line is the sum of its 1 to 4 contributions")
    flags = [[plans[k].compounded[l] for l, _ in r.records] for k, r in enumerate(results)]
    check(flags == [[False, False]] + [[True, True]] * 4 + [[True] * 6 + [False] * 2],
          "RTB example: compounded flag on the lines with an earlier contribution")
    check(all(r.outcome == rm.OUTCOME_WRITTEN and not r.group_invalid and r.dropped_invalid == 0
              for r in results), "RTB example: no line dropped, GROUP_INVALID never set")

    # abort in event 2
    results = run_example(events, aborted=(2,))
    image = [[plans[k].image_lines[l] for l, _ in r.records] for k, r in enumerate(results)]
    dropped = [(r.dropped_invalid, r.dropped_abort) for r in results]
    invalid = [r.group_invalid for r in results]
    check(image == [[0, 1], [2, 3], [], [], [], list(range(12, 18))]
          and dropped == [(0, 0), (0, 0), (0, 2), (2, 0), (2, 0), (2, 0)]
          and invalid == [False, False, True, True, True, True]
          and [r.outcome for r in results] == [rm.OUTCOME_WRITTEN] * 2 + [rm.OUTCOME_ABORTED]
          + [rm.OUTCOME_GROUP_INVALID] * 3,
          "RTB example, abort in event 2: records %s, drops %s, GROUP_INVALID %s" % (image, dropped, invalid))
    recovered = all(np.all(value.exact == sum(example_contribution(e, plans[5].image_lines[l] - 2 * e).exact[0]
                                              for e in range(3, 6) if 0 <= plans[5].image_lines[l] - 2 * e < 8))
                    for l, value in results[5].records)
    check(recovered, "RTB example, abort in event 2: image lines 12 to 17 sum events 3 to 5 only")


def check_rtb_steps():
    """LINE_STEP 0 gives every line the event's role, a step at or above the line count gives
    role none and all lines as records, and with CTRL.rtb clear LINE_BASE and LINE_STEP are zero."""
    zero = rm.line_plan(rm.Event.decode(0, rm.EventSpec(lines=8, rtb=True, compound=rm.COMPOUND_ACCUMULATE,
                                                         line_base=3, line_step=0).words()))
    check(zero.roles == [rm.ROLE_ACCUMULATE] * 8 and zero.records == 0, "LINE_STEP 0: every line accumulates")
    for step in (8, 12):
        for compound in (rm.COMPOUND_FIRST, rm.COMPOUND_ACCUMULATE, rm.COMPOUND_LAST):
            plan = rm.line_plan(rm.Event.decode(0, rm.EventSpec(lines=8, rtb=True, compound=compound,
                                                                 line_step=step).words()))
            check(plan.roles == [rm.ROLE_NONE] * 8 and plan.records == 8,
                  "LINE_STEP %d, compound %d: role none and 8 records" % (step, compound))
    extended = rm.Event.decode(0, rm.EventSpec(lines=8, compound=rm.COMPOUND_ACCUMULATE, angle_tag=-160,
                                               angle_extended=True).words())
    plan = rm.line_plan(extended)
    check(extended.words[15] >> 16 == 0xFFFF and extended.line_base == 0 and extended.line_step == 0
          and plan.slots == list(range(8)) and plan.records == 0,
          "angle tag sign-extended into word 15 with CTRL.rtb clear: LINE_BASE and LINE_STEP read as zero")


def check_rtb_weights():
    """LINE_WEIGHT scales the gain of the lines of an RTB event only, rnd(g x w_l, 15) in the
    bit-exact prediction and g x w_l / 32768 in the float64 reference, with a word above 32768
    taken as 32768."""
    spec = gc.focused(lines=4, line_step_mm=0.3, depth_mm=(10.0, 12.0), tx_mm=(0.0, 11.0))
    weights = [40000, 16384, 9830, 1] + [rm.LINE_WEIGHT_ONE] * 12
    plain = rm.Setup()
    plain.probe_load(rm.Probe.linear())
    plain.write(rm.REG_PROBE_END0_X, rm.mm_word(-19.05))
    plain.write(rm.REG_PROBE_END1_X, rm.mm_word(19.05))
    plain.window_load(0, rm.hann_window())
    plain.write(rm.REG_FRAME_LEN, 1)
    weighted = rm.Setup()
    weighted.writes = list(plain.writes)
    weighted.line_weight_load(weights)
    rtb = dataclasses.replace(spec, rtb=True, line_base=7, line_step=1)
    gains = {}
    for name, setup in (("plain", plain), ("weighted", weighted)):
        for label, event in (("clear", spec), ("rtb", rtb)):
            cfg = event_config(setup.writes, event)
            geo = rm.geometry(cfg, cfg.events[0], 0)
            gains[name, label] = (geo.gain, rm.line_gain(geo, 0, True), geo.gain_exact)
    base = gains["plain", "clear"][0]
    taken = np.minimum(np.array(weights[:4]), rm.LINE_WEIGHT_ONE)[:, None]
    check(np.array_equal(gains["weighted", "clear"][0], base) and gains["weighted", "clear"][2] is None
          and np.array_equal(gains["plain", "rtb"][0], base),
          "LINE_WEIGHT leaves events with CTRL.rtb clear, and the reset table leaves RTB events, unchanged")
    check(np.array_equal(gains["weighted", "rtb"][0], rm.rnd(base * taken, 15))
          and np.allclose(gains["weighted", "rtb"][2], base * taken / 32768.0)
          and np.array_equal(gains["weighted", "rtb"][0][0], base[0]),
          "RTB gain rnd(g x w_l, 15), float g x w_l / 32768, 40000 taken as 32768")


def check_rtb_lateral():
    """The RTB image of rtb_linear is narrower than the single-transmit image of the same firings
    for the points at half and at twice the focal depth."""
    case = [c for c in gc.rtb_cases() if c.name == "rtb_linear"][0]
    result = gc.build(case)
    widths = {}
    envelopes = [np.abs(r.exact) for r in result["records"]]
    for figure, single in gc.single_transmit_widths(result):
        widths[figure.point] = (figure.measure(envelopes), single)
    for point, where in ((0, "half"), (2, "twice")):
        rtb, single = widths.get(point, (None, None))
        check(rtb is not None and single is not None and rtb < single,
              "rtb_linear, point at %s the focal depth: lateral width %s mm with RTB, %s mm single transmit"
              % (where, rtb and "%.3f" % rtb, single and "%.3f" % single))
    accuracy = rm.error_db(result["records"])
    check(accuracy >= TARGET_DB, "rtb_linear: bit-exact against float %.1f dB" % accuracy)


def point_figures(result):
    rec = result["records"][0]
    ranges_mm = rec.geo.ranges * gc.spu_mm()
    wavelength = gc.SOUND_C / gc.F0 * 1e3
    envelope = np.abs(rec.exact)
    near = np.abs(ranges_mm - 40.0) < 3.0
    j = int(np.argmax(np.where(near, envelope, 0)))
    a, b, c = np.log(envelope[j - 1:j + 2])
    peak_mm = ranges_mm[j] + 0.5 * (a - c) / (a - 2 * b + c) * (ranges_mm[1] - ranges_mm[0])
    axial = (peak_mm - 40.0) / wavelength
    check(abs(axial) < 1 / 8, "axial peak error %.4f wavelengths" % axial)

    # lateral profiles near the focus, from one event covering 38 to 42 mm
    fire = result["firings"][0]
    writes = [(a, d) for a, d in result["setup"].writes if not rm.TABLE_EVENT <= a < rm.TABLE_EVENT + 64]

    def near_focus(lines, step_mm):
        spec = dataclasses.replace(gc.cases()[0].events[0], lines=lines, shift=result["shift"],
                                   origin_mm=(-(lines - 1) / 2 * step_mm, 0.0), origin_step_mm=(step_mm, 0.0),
                                   start_mm=38.0, depth_count=gc.depth_count(38.0, 42.0, 4))
        cfg = rm.Config(writes + [(rm.TABLE_EVENT + 4 * k, w) for k, w in enumerate(spec.words())])
        spec.first_sample = rm.first_sample(cfg, cfg.events[0], fire.tc)
        cfg = rm.Config(writes + [(rm.TABLE_EVENT + 4 * k, w) for k, w in enumerate(spec.words())])
        return cfg, rm.Firing.place(cfg.events[0], 0, fire.pulse)

    # receive only: many lines through the case's own firing
    step_mm = 0.04
    cfg, wide = near_focus(31, step_mm)
    image = np.abs(np.stack([r.exact for r in rm.run(cfg, [wide], result["frames"], exact_only=True)]))
    width = half_width(image.max(axis=1), step_mm)
    check(0.1 < width < 1.5, "receive-only lateral -6 dB width %.3f mm (%.2f wavelengths)"
          % (width, width / wavelength))

    # two way: the point moved across one line, a new firing for every position
    cfg, single = near_focus(1, 0.0)
    probe = gc.probe()
    sim = pe.PulseEcho(probe.x_mm, probe.z_mm, probe.channel_map, c=gc.SOUND_C, f0=gc.F0)
    tx = rm.transmit_setup(cfg, single.event)
    elements = np.nonzero(tx["fires"])[0]
    transmit = [pe.Transmit(single.pulse, elements, tx["element_time"][elements].astype(np.float64))]
    frames = single.last_frame() + 1
    offsets = np.arange(-20, 21) * step_mm
    signals = [sim.echoes(frames, transmit, pe.Phantom.points([(x, 40.0, 1.0)])) for x in offsets]
    scale = 0.9 * pe.ADC_MAX / np.max(np.abs(signals[len(offsets) // 2]))
    profile = []
    for signal in signals:
        raw = np.round(signal * scale).astype(np.int64)
        profile.append(np.abs(rm.run(cfg, [single], raw, exact_only=True)[0].exact).max())
    width = half_width(np.array(profile), step_mm)
    check(0.1 < width < 1.0, "two-way lateral -6 dB width %.3f mm (%.2f wavelengths)"
          % (width, width / wavelength))


def check_figure_rules():
    # a Gaussian envelope has its log-parabola peak exactly at its centre
    depth = np.arange(60)
    envelope = np.exp(-0.5 * ((depth - 30.37) / 4.0) ** 2)
    peak = gc.axial_peak(envelope, 20, 40)
    check(abs(peak - 30.37) < 1e-9, "axial peak of a Gaussian envelope at %.6f" % peak)
    check(gc.axial_peak(envelope, 31, 40) is None, "a peak on the window edge is not measured")

    # a triangle of half-height width 5 lines, with the half levels between lines
    lines = np.arange(16)
    profile = np.maximum(0, 1 - np.abs(lines - 7) / 5.0)
    width = gc.lateral_width(profile)
    check(abs(width - 5.0) < 1e-9, "lateral width of a triangle %.6f lines" % width)
    check(gc.lateral_width(profile[:6]) is None, "a profile that stays above half is not measured")


def half_width(profile, step):
    profile = profile / profile.max()
    above = np.nonzero(profile >= 0.5)[0]
    if above[0] == 0 or above[-1] == len(profile) - 1:
        return math.inf

    def crossing(inner, outer):
        return outer + (0.5 - profile[outer]) * (inner - outer) / (profile[inner] - profile[outer])

    return (crossing(above[-1], above[-1] + 1) - crossing(above[0], above[0] - 1)) * step


def check_trig_tables(result):
    """Float outputs with the integer trig tables against exact trigonometry."""
    floors = rm.table_error_db(result["cfg"], result["firings"], result["frames"], result["records"])
    gc.print_budget("focused_point", floors)
    both = floors["tables"]
    check(math.isfinite(both) and both > 0, "trig tables alone %.1f dB below signal" % both)

    # datapath rounding alone, against the float path with the same tables
    rounding = floors["rounding"]
    check(rounding > ACCURACY_DB, "bit-exact and float outputs with the same trig tables agree to %.1f dB"
          % rounding)

    # table error and rounding are uncorrelated, so their powers add
    total = rm.error_db(result["records"])
    expected = -10 * math.log10(10 ** (-both / 10) + 10 ** (-rounding / 10))
    check(abs(total - expected) < TABLE_SUM_TOLERANCE_DB,
          "bit-exact against exact trig %.1f dB, tables and rounding added %.1f dB" % (total, expected))
    check(total >= TARGET_DB, "bit-exact prediction %.1f dB below signal, target %.0f dB" % (total, TARGET_DB))


def check_tolerance(result, name="focused_point"):
    """The tolerance of every sample against the prediction with the marked taps rounded the
    other way, all of them and random halves of them, each tap set with its own window test,
    and the out-of-window count of each trial against the model's count and slack."""
    cfg = result["cfg"]
    fire = result["firings"][0]
    ev = fire.event
    geo = rm.geometry(cfg, ev, fire.tc)
    record = result["records"][0]
    marked = geo.either
    fraction = np.abs(geo.scaled - np.floor(geo.scaled) - 0.5)
    check(marked.any() and np.all(fraction[marked] <= rm.DELAY_EITHER_WAY)
          and np.array_equal(geo.delay, np.floor(geo.scaled + 0.5).astype(np.int64)),
          "%s: %d live taps within %.4f unit of a half-integer are marked"
          % (name, marked.sum(), rm.DELAY_EITHER_WAY))
    check(np.array_equal(marked, (geo.weight_raw != 0) & (fraction <= rm.DELAY_EITHER_WAY)),
          "%s: marked taps include the %d live taps out of the window"
          % (name, int(np.sum(marked & geo.out_of_window))))
    other = np.where(geo.scaled >= geo.delay, geo.delay + 1, geo.delay - 1)
    check(np.all(np.abs(other[marked] - geo.scaled[marked]) <= 0.5 + rm.DELAY_EITHER_WAY),
          "%s: the other rounding lies within one unit of 64 tau" % name)

    samples = ev.first_sample + ev.depth_count
    depth = ev.first_sample + np.arange(ev.depth_count)
    raw = result["frames"][fire.sample0:fire.sample0 + ev.dec * samples].T
    iq = rm.demodulate(cfg, rm.ingress(cfg, raw, False), ev.dec, samples, False)
    oow, slack = rm.window_counts(geo)
    rng = np.random.default_rng(3)
    worst = 0.0
    changed = 0
    counts = []
    for trial in range(5):
        flip = marked if trial == 0 else marked & (rng.random(marked.shape) < 0.5)
        delay = np.where(flip, other, geo.delay)
        base, frac, rotation, phase = rm.tap_fields(cfg, delay, ev.dec)
        outside = rm.outside_window(base, depth)
        moved = dataclasses.replace(geo, base=base, frac=frac, rotation=rotation, phase=phase,
                                    weight=np.where(outside, 0, geo.weight_raw))
        output = rm.beamform(moved, ev.shift, iq, False)[0]
        difference = np.abs(output - record.quantized)
        changed += int(np.count_nonzero(difference))
        worst = max(worst, float(np.max(difference / np.maximum(record.tolerance, 1))))
        if np.any(difference > record.tolerance):
            check(False, "%s: trial %d: a sample moves beyond its tolerance" % (name, trial))
            return
        counts.append(int(np.sum(outside & (geo.weight_raw != 0))))
    check(changed > 0, "%s: other roundings move %d samples, each within its tolerance (at most "
          "%.2f of it)" % (name, changed, worst))
    check(all(abs(c - oow) <= slack for c in counts),
          "%s: out-of-window counts %s within %d plus or minus %d" % (name, counts, oow, slack))
    return slack


def check_regeneration(result):
    committed = gc.CASES_DIR / "focused_point"
    with tempfile.TemporaryDirectory() as tmp:
        out = pathlib.Path(tmp) / "focused_point"
        gc.write_case(result, out)
        names = sorted(p.name for p in out.iterdir())
        if not committed.is_dir():
            check(False, "committed focused_point case is missing")
            return
        match, mismatch, errors = filecmp.cmpfiles(committed, out, names, shallow=False)
        extra = sorted(set(p.name for p in committed.iterdir()) - set(names))
        check(not mismatch and not errors and not extra,
              "regenerated focused_point matches the committed files (%d files%s)"
              % (len(match), "" if not (mismatch or errors or extra) else ", differ: %s"
                 % ", ".join(mismatch + errors + extra)))


def main():
    check_tables()
    check_figure_rules()
    check_fir_default()
    case = gc.cases()[0]
    result = gc.build(case)
    cfg = result["cfg"]
    check_tone(cfg, 4)
    check_tone(cfg, 2)
    check_delays(cfg, result["firings"][0])
    check_tx_ref(result)
    check_held_focus(result)
    check_held_geometry(result)
    check_held_offset()
    check_far_zone_end(result)
    check_held_plane_start()
    check_depth_clamp(result)
    check_group_abort()
    check_group_abort_last()
    check_slot_rules_released()
    check_rtb_example()
    check_rtb_steps()
    check_rtb_weights()
    check_rtb_lateral()
    check_trig_tables(result)
    check_tolerance(result)
    edge = gc.build(dataclasses.replace(case, name="point_window_edge", first_sample_offset=-11))
    check(check_tolerance(edge, "focused_point with d_0 eleven below") > 0,
          "marked taps change their window test with d_0 eleven below")
    point_figures(result)
    check_regeneration(result)
    if failures:
        print("TEST FAILED: %d check(s)" % len(failures))
        sys.exit(1)
    print("TEST PASSED")


if __name__ == "__main__":
    main()
