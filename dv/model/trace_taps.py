#!/usr/bin/env python3
"""Compare the lane words of a testbench tap dump with the model's words of the same taps.

Run the top testbench with +tap_dump=<file> (and +ring_dump=<file> for the output check),
then: trace_taps.py <case dir> <tap dump> [--ring <ring dump>].
"""
import argparse
import collections
import copy
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import rkb_model as rm  # noqa: E402

NUM_LANES = 64
GEN_WORD_OFFSET = 20
ZERO_RUN = 1 << 31


# case files
def hex_words(path):
    words = []
    for line in pathlib.Path(path).read_text().splitlines():
        line = line.split("//")[0].strip()
        if line:
            words.extend(int(w, 16) for w in line.split())
    return words


def load_frames(path, count):
    codes = []
    for word in hex_words(path):
        if word & ZERO_RUN:
            codes.extend([0] * (word & ~ZERO_RUN))
        else:
            codes.append(word)
    raw = np.array(codes, dtype=np.int64).reshape(count, rm.NUM_CHANNELS)
    return np.where(raw >= 1 << 13, raw - (1 << 14), raw)


class Case:
    def __init__(self, folder, frames=True):
        folder = pathlib.Path(folder)
        self.meta = hex_words(folder / "meta.hex")
        pairs = hex_words(folder / "setup.hex")
        self.cfg = rm.Config(list(zip(pairs[0::2], pairs[1::2])))
        pulses = hex_words(folder / "pulses.hex")
        self.firings = []
        for ev in self.cfg.events:
            if ev.lines == 0:
                continue
            for k in range(ev.firings):
                self.firings.append(rm.Firing.place(ev, k, pulses[len(self.firings)]))

        # firings that the testbench aborts, from the per-firing outcomes
        self.aborted = ()
        if (folder / "aborts.hex").exists():
            outcomes = hex_words(folder / "aborts.hex")[3:]
            self.aborted = tuple(k for k, outcome in enumerate(outcomes) if outcome == rm.OUTCOME_ABORTED)
        self.slot_rules = bool(self.aborted) or any(ev.rtb or ev.lines == 0 for ev in self.cfg.events)
        self.frames = load_frames(folder / "frames.hex", self.meta[1]) if frames else None
        headers = hex_words(folder / "records.hex")
        self.records = [headers[8 * r:8 * r + 8] for r in range(self.meta[4])]
        quantized = hex_words(folder / "quantized.hex")
        self.quantized = []
        at = 0
        for header in self.records:
            count = header[5]
            words = np.array(quantized[at:at + 2 * count], dtype=np.int64).reshape(count, 2)
            self.quantized.append(np.where(words >= 1 << 31, words - (1 << 32), words))
            at += 2 * count


# testbench dump
class Dump:
    def __init__(self, path):
        self.kinds = {}
        self.words = collections.defaultdict(list)
        self.slots = collections.defaultdict(dict)
        self.tc = collections.defaultdict(list)
        self.fires = collections.defaultdict(list)
        self.lane_ports = []
        self.taps = collections.defaultdict(dict)
        with open(path) as handle:
            for line in handle:
                field = line.split()
                if not field:
                    continue
                kind = field[0]
                if kind == "I":
                    self.kinds[int(field[1])] = (field[2], field[3])
                elif kind == "W":
                    self.words[int(field[1])].append((int(field[2]), int(field[3], 16), field[4:]))
                elif kind == "S":
                    values = [int(v) for v in field[2:]]
                    self.slots[int(field[1])][values[0]] = dict(
                        sample=values[1], depth=values[2], event=values[3], firing=values[4],
                        lines=values[5], ch128=values[6], dec4=values[7], beam=values[8],
                        drop=values[9], first=values[10])
                elif kind == "T":
                    self.tc[int(field[1])].append((int(field[2]), int(field[3])))
                elif kind == "F":
                    self.fires[int(field[1])].append(int(field[2]))
                elif kind == "X":
                    self.taps[int(field[1])][int(field[2])] = field[3:]
                elif kind == "L":
                    self.lane_ports.append(field[1:])

    def ids(self, kind):
        return sorted(i for i, (k, _) in self.kinds.items() if k == kind)


def decode_tag(tag):
    return dict(valid=(tag >> 11) & 1, line=(tag >> 7) & 15, phase=(tag >> 6) & 1,
                line_last=(tag >> 5) & 1, cycle=tag & 31)


def decode_lane(text):
    word = int(text[:9], 16)
    weight = int(text[9:], 16)
    base = (word >> 18) & 0xFFFF
    return dict(live=(word >> 35) & 1, oow=(word >> 34) & 1,
                base=base - (1 << 16) if base >> 15 else base,
                frac=(word >> 12) & 63, phase=word & 4095, weight=weight)


# model side
def exact_delay(cfg, ev, tc):
    """64 tau, the transmit distance and the focal zone mask of every tap, as the model has them."""
    tx = rm.transmit_setup(cfg, ev)
    origins, directions = rm.line_geometry(cfg, ev)
    r0 = cfg.spu(ev.word(10, 32, 0, False))
    ranges = r0 + np.arange(ev.depth_count) * ev.dec / 4
    points = origins[:, None, :] + ranges[None, :, None] * directions[:, None, :]
    d_tx = rm.transmit_distance(cfg, ev, tx, points, origins, directions, ranges)
    pos = cfg.element[cfg.channel_map]
    rel = points[:, :, None, :] - pos[None, None, :, :]
    d_rx = np.hypot(rel[..., 0], rel[..., 1])
    tau = (d_tx[..., None] + d_rx + 2 * cfg.lens) * 2 / ev.dec - tc / (10 * ev.dec)
    zone = np.zeros((ev.lines, ev.depth_count), dtype=bool)
    ends = [None] * ev.lines
    if ev.mode == rm.MODE_FOCUSED:
        for l in range(ev.lines):
            found = rm.zone_ends(cfg, tx, origins[l], directions[l])
            if found is None:
                continue
            ends[l] = (min(found), max(found))
            zone[l] = (ranges >= ends[l][0]) & (ranges <= ends[l][1])
    return dict(tau64=64 * tau, d_tx=d_tx, ranges=ranges, zone=zone, zone_ends=ends,
                reference=tx["reference"])


class FiringTrace:
    """The RTL words of one firing laid out as the model's (lines, depths, channels) arrays."""

    def __init__(self, case, fire):
        self.fire = fire
        ev = fire.event
        self.geo = rm.geometry(case.cfg, ev, fire.tc)
        self.exact = exact_delay(case.cfg, ev, fire.tc)
        shape = self.geo.delay.shape
        self.seen = np.zeros(shape, dtype=bool)
        self.lane = np.full(shape, -1, dtype=np.int64)
        self.base = np.zeros(shape, dtype=np.int64)
        self.frac = np.zeros(shape, dtype=np.int64)
        self.phase = np.zeros(shape, dtype=np.int64)
        self.weight = np.zeros(shape, dtype=np.int64)
        self.live = np.zeros(shape, dtype=np.int64)
        self.oow = np.zeros(shape, dtype=np.int64)
        self.repeats = 0


class Chip:
    """One block of the run: its case files and the probes inside it."""

    def __init__(self, name, case, dump):
        self.name = name
        self.case = case

        def own(kind):
            ids = [i for i in dump.ids(kind) if name is None or "u_%s." % name in dump.kinds[i][1]]
            return ids

        self.seq = own("sequencer")[0]
        self.array = own("array")[0]
        self.lanes = {i: lane_index(dump.kinds[i][1]) for i in own("lane")}
        self.traces = {}
        self.diffs = {}


def collect(chip, dump, offset):
    """RTL words per firing, keyed by the sequencer's event and firing numbers."""
    case = chip.case
    array = chip.array
    slots = dump.slots[chip.seq]
    model = {(f.event.index, f.firing): f for f in case.firings}
    traces = {}
    unmatched = 0
    for cycle, tag_word, lanes in dump.words[array]:
        tag = decode_tag(tag_word)
        launch = cycle - offset - tag["cycle"]
        slot = slots.get(launch)
        if slot is None:
            unmatched += 1
            continue
        key = (slot["event"], slot["firing"])
        if key not in traces:
            traces[key] = FiringTrace(case, model[key])
        trace = traces[key]
        ev = trace.fire.event
        depth = slot["depth"]
        if depth >= ev.depth_count or tag["line"] >= ev.lines:
            unmatched += 1
            continue
        for lane, text in enumerate(lanes):
            channel = lane + NUM_LANES * tag["phase"]
            word = decode_lane(text)
            at = (tag["line"], depth, channel)
            if trace.seen[at]:
                trace.repeats += 1
            trace.seen[at] = True
            trace.lane[at] = lane
            for name in ("base", "frac", "phase", "weight", "live", "oow"):
                getattr(trace, name)[at] = word[name]
    return traces, unmatched


def lane_index(name):
    return int(name.split("g_lane[")[1].split("]")[0])


def check_lanes(chip, dump, offset):
    """The ports of every lane against the array words of its cycle."""
    traces = chip.traces
    ports = [f for f in dump.lane_ports if int(f[0]) in chip.lanes]
    if not ports:
        return
    array = chip.array
    slots = dump.slots[chip.seq]
    cycles = {}
    for cycle, tag_word, _ in dump.words[array]:
        tag = decode_tag(tag_word)
        slot = slots.get(cycle - offset - tag["cycle"])
        if slot is not None:
            cycles[cycle] = (slot, tag)
    lanes = chip.lanes
    first_word = min(cycles)
    lag = min(int(f[1]) for f in ports) - first_word
    counts = collections.Counter()
    for field in ports:
        lane = lanes[int(field[0])]
        found = cycles.get(int(field[1]) - lag)
        if found is None:
            counts["no array word"] += 1
            continue
        slot, tag = found
        key = (slot["event"], slot["firing"])
        trace = traces[key]
        at = (tag["line"], slot["depth"], lane + NUM_LANES * tag["phase"])
        live, oow, frac, phase, weight = (int(v) for v in field[2:7])
        counts["lane words"] += 1
        for name, value in (("live", live), ("oow", oow), ("frac", frac), ("phase", phase),
                            ("weight", weight)):
            if getattr(trace, name)[at] != value:
                counts["lane %s differs from array" % name] += 1
    print("lane ports, %d cycles after the array words: %s" % (lag, dict(counts)))


def check_taps(chip, dump, offset, base_offset):
    """Buffer taps at the array input against the model IQ at the RTL tap index."""
    case = chip.case
    traces = chip.traces
    array = chip.array
    if not dump.taps[array] or case.frames is None:
        return
    slots = dump.slots[chip.seq]
    iq = {}
    results = {}
    for lag in range(4):
        counts = collections.Counter()
        for cycle, tag_word, _ in dump.words[array]:
            tag = decode_tag(tag_word)
            slot = slots.get(cycle - offset - tag["cycle"])
            taps = dump.taps[array].get(cycle + lag)
            if slot is None or taps is None:
                continue
            key = (slot["event"], slot["firing"])
            trace = traces[key]
            if key not in iq:
                fire = trace.fire
                ev = fire.event
                samples = ev.first_sample + ev.depth_count
                raw = case.frames[fire.sample0:fire.sample0 + ev.dec * samples].T
                iq[key] = rm.demodulate(case.cfg, rm.ingress(case.cfg, raw, False), ev.dec,
                                        samples, False)
            y_i, y_q = iq[key]
            for lane in range(NUM_LANES):
                at = (tag["line"], slot["depth"], lane + NUM_LANES * tag["phase"])
                if trace.weight[at] == 0 or trace.oow[at]:
                    continue
                value = int(taps[lane], 16)
                counts["live tap sets"] += 1
                for t in range(4):
                    word = (value >> (32 * t)) & 0xFFFFFFFF
                    index = trace.base[at] + base_offset - 1 + t
                    want = (0, 0)
                    if 0 <= index < y_i.shape[1]:
                        want = (int(y_i[at[2], index]), int(y_q[at[2], index]))
                    if (rm.signed(word >> 16, 16), rm.signed(word, 16)) != want:
                        counts["taps differing from model IQ"] += 1
            if lag and counts["taps differing from model IQ"] > 1000:
                break
        results[lag] = counts
    lag = min(results, key=lambda k: results[k]["taps differing from model IQ"])
    print("buffer taps, %d cycles after the words: %s" % (lag, dict(results[lag])))


def rtl_delay(trace, group_delay, base_offset):
    return 64 * (trace.base + base_offset) + trace.frac - group_delay


def choose_base_offset(trace, group_delay):
    """The tap index the base word carries, i (offset 1) or i + 1 (offset 0)."""
    best = None
    for base_offset in (1, 0, 2):
        agree = np.mean(rtl_delay(trace, group_delay, base_offset)[trace.seen] == trace.geo.delay[trace.seen])
        if best is None or agree > best[1]:
            best = (base_offset, agree)
    return best


def compare(case, trace, base_offset):
    """Masks of the taps whose words differ from the model's."""
    ev = trace.fire.event
    geo = trace.geo
    group = case.cfg.group_delay[ev.dec]
    delay = rtl_delay(trace, group, base_offset)
    rtl_weight = np.where(trace.oow != 0, 0, trace.weight)
    return dict(
        delay=trace.seen & (delay != geo.delay),
        phase=trace.seen & (trace.phase != geo.phase),
        weight=trace.seen & (rtl_weight != geo.weight),
        oow=trace.seen & (trace.oow != geo.out_of_window.astype(np.int64)),
        phase_vs_own_delay=trace.seen & (trace.phase != rm.ROTATION_TRIG.index(
            rm.rotation_phase(case.cfg, delay, ev.dec))),
        rtl_delay=delay, rtl_weight=rtl_weight)


def rtl_geometry(case, traces, fire, base_offset):
    """The model's geometry of a firing with the RTL words in place of its own."""
    ev = fire.event
    trace = traces.get((ev.index, fire.firing))
    if trace is None:
        raise ValueError("no RTL words for event %d firing %d" % (ev.index, fire.firing))
    geo = copy.copy(trace.geo)
    group = case.cfg.group_delay[ev.dec]
    delay = np.where(trace.seen, rtl_delay(trace, group, base_offset), geo.delay)
    geo.base = (delay + group >> 6) - 1
    geo.frac = (delay + group) & 63
    geo.phase = np.where(trace.seen, trace.phase, geo.phase)
    geo.weight = np.where(trace.seen, np.where(trace.oow != 0, 0, trace.weight), geo.weight)
    return geo


def firing_iq(case, fire):
    ev = fire.event
    samples = ev.first_sample + ev.depth_count
    raw = case.frames[fire.sample0:fire.sample0 + ev.dec * samples].T
    return rm.demodulate(case.cfg, rm.ingress(case.cfg, raw, False), ev.dec, samples, False)


def rebeamform_cascade(chips, base_offset):
    """Bit-exact records of both chips with the RTL words, compounded like the model."""
    if chips[0].case.slot_rules:
        return rebeamform_cascade_slots(chips, base_offset)
    records = ([], [])
    sources = ([], [])
    group = []
    accumulator = [None, None]
    primary, secondary = chips
    for fire_p, fire_s in zip(primary.case.firings, secondary.case.firings):
        ev = fire_p.event
        group.append((ev.index, fire_p.firing))
        sums = []
        gains = []
        for chip, fire in ((primary, fire_p), (secondary, fire_s)):
            geo = rtl_geometry(chip.case, chip.traces, fire, base_offset)
            iq = firing_iq(chip.case, fire)
            sums.append(np.stack([rm.raw_line_sum(geo, l, iq, False) for l in range(ev.lines)]))
            gains.append(geo.gain)
        for k, total in enumerate((sums[0] + sums[1], sums[1])):
            quantized = np.stack([rm.scale_sum(total[l], gains[k][l], ev.shift, False)
                                  for l in range(ev.lines)])
            if ev.compound in (rm.COMPOUND_ACCUMULATE, rm.COMPOUND_LAST):
                quantized = rm.sat(accumulator[k] + quantized, 24)
            if ev.compound in (rm.COMPOUND_FIRST, rm.COMPOUND_ACCUMULATE):
                accumulator[k] = quantized
                continue
            accumulator[k] = None
            records[k].extend(quantized[l] for l in range(ev.lines))
            sources[k].extend([list(group)] * ev.lines)
        if ev.compound not in (rm.COMPOUND_FIRST, rm.COMPOUND_ACCUMULATE):
            group = []
    return records, sources


def rebeamform_cascade_slots(chips, base_offset):
    """rebeamform_cascade by the slot rules of each chip, a firing aborted on one chip being
    aborted on both."""
    records = ([], [])
    sources = ([], [])
    buffers = (rm.SlotBuffer(), rm.SlotBuffer())
    feeds = ([[] for _ in range(rm.SLOTS)], [[] for _ in range(rm.SLOTS)])
    primary, secondary = chips
    aborted = set(primary.case.aborted) | set(secondary.case.aborted)
    for position, (fire_p, fire_s) in enumerate(zip(primary.case.firings, secondary.case.firings)):
        ev = fire_p.event
        plan = rm.line_plan(ev)
        key = (ev.index, fire_p.firing)
        if position in aborted:
            for buffer in buffers:
                buffer.fire(ev, None, aborted=True)
            continue
        sums = []
        gains = []
        for chip, fire in ((primary, fire_p), (secondary, fire_s)):
            geo = rtl_geometry(chip.case, chip.traces, fire, base_offset)
            iq = firing_iq(chip.case, fire)
            sums.append(np.stack([rm.raw_line_sum(geo, l, iq, False) for l in range(ev.lines)]))
            gains.append(geo.gain)
        count = ev.depth_count
        for k, total in enumerate((sums[0] + sums[1], sums[1])):
            lines = [rm.Contribution(np.zeros(count, dtype=np.complex128),
                                     rm.scale_sum(total[l], gains[k][l], ev.shift, False),
                                     np.zeros((count, 2), dtype=np.int64), np.zeros(count, dtype=np.int64))
                     for l in range(ev.lines)]
            result = buffers[k].fire(ev, lines)
            line_feeds = [feeds[k][plan.slots[l]] + [key]
                          if plan.roles[l] in (rm.ROLE_ACCUMULATE, rm.ROLE_LAST) else [key]
                          for l in range(ev.lines)]
            for l, value in result.records:
                records[k].append(value.quantized)
                sources[k].append(line_feeds[l])
            if plan.later:
                for l in range(ev.lines):
                    feeds[k][plan.slots[l]] = line_feeds[l]
    return records, sources


def rebeamform_slots(case, traces, base_offset):
    """rebeamform by the slot rules, for a case with RTB events, skipped entries or aborts."""
    records = []
    sources = []
    buffer = rm.SlotBuffer()
    feeds = [[] for _ in range(rm.SLOTS)]
    for position, fire in enumerate(case.firings):
        ev = fire.event
        plan = rm.line_plan(ev)
        key = (ev.index, fire.firing)
        if position in case.aborted:
            buffer.fire(ev, None, aborted=True)
            continue
        geo = rtl_geometry(case, traces, fire, base_offset)
        quantized = rm.beamform(geo, ev.shift, firing_iq(case, fire), False)
        count = ev.depth_count
        lines = [rm.Contribution(np.zeros(count, dtype=np.complex128), quantized[l],
                                 np.zeros((count, 2), dtype=np.int64), np.zeros(count, dtype=np.int64))
                 for l in range(ev.lines)]
        result = buffer.fire(ev, lines)
        line_feeds = [feeds[plan.slots[l]] + [key] if plan.roles[l] in (rm.ROLE_ACCUMULATE, rm.ROLE_LAST)
                      else [key] for l in range(ev.lines)]
        for l, value in result.records:
            records.append(value.quantized)
            sources.append(line_feeds[l])
        if plan.later:
            for l in range(ev.lines):
                feeds[plan.slots[l]] = line_feeds[l]
    return records, sources


def rebeamform(case, traces, base_offset):
    """Bit-exact records with the RTL words in place of the model's, compounded like the model."""
    if case.slot_rules:
        return rebeamform_slots(case, traces, base_offset)
    records = []
    sources = []
    group = []
    accumulator = None
    for fire in case.firings:
        ev = fire.event
        group.append((ev.index, fire.firing))
        geo = rtl_geometry(case, traces, fire, base_offset)
        quantized = rm.beamform(geo, ev.shift, firing_iq(case, fire), False)
        if ev.compound in (rm.COMPOUND_ACCUMULATE, rm.COMPOUND_LAST):
            quantized = rm.sat(accumulator + quantized, 24)
        if ev.compound in (rm.COMPOUND_FIRST, rm.COMPOUND_ACCUMULATE):
            accumulator = quantized
            continue
        accumulator = None
        records.extend(quantized[l] for l in range(ev.lines))
        sources.extend([list(group)] * ev.lines)
        group = []
    return records, sources


def load_ring(path, case):
    out = [np.zeros((h[5], 2), dtype=np.int64) for h in case.records]
    for line in pathlib.Path(path).read_text().splitlines():
        record, sample, i, q = (int(v) for v in line.split())
        if record < len(out):
            out[record][sample] = (i, q)
    return out


def tap_line(case, trace, at, diff, base_offset):
    line, depth, channel = at
    geo = trace.geo
    tau64 = trace.exact["tau64"][at]
    rtl_d = diff["rtl_delay"][at]
    marks = "".join(k[0].upper() for k in ("delay", "phase", "weight", "oow") if diff[k][at])
    zone = "zone" if trace.exact["zone"][line, depth] else "    "
    return ("    ch %3d lane %2d %s %-3s D rtl %6d model %6d 64tau %10.4f (rtl %+.4f model %+.4f) "
            "frac %2d/%2d k %4d/%4d w %5d/%5d raw %5d live %d oow %d/%d" % (
                channel, trace.lane[at], zone, marks, rtl_d, geo.delay[at], tau64, rtl_d - tau64,
                geo.delay[at] - tau64, trace.frac[at], geo.frac[at], trace.phase[at], geo.phase[at],
                diff["rtl_weight"][at], geo.weight[at], geo.weight_raw[at], trace.live[at],
                trace.oow[at], int(geo.out_of_window[at])))


def report_firings(chip, dump, offset, base_offset):
    case = chip.case
    label = "" if chip.name is None else chip.name + " "
    chip.traces, unmatched = collect(chip, dump, offset)
    print("%sfirings traced: %d of %d, words without a slot: %d" % (
        label, len(chip.traces), len(case.firings), unmatched))
    firsts = {}
    for launch, slot in sorted(dump.slots[chip.seq].items()):
        firsts.setdefault((slot["event"], slot["firing"]), launch)
    at_slot = []
    for key in sorted(firsts, key=firsts.get):
        changes = [t for cycle, t in dump.tc[chip.seq] if cycle <= firsts[key]]
        at_slot.append(changes[-1] if changes else None)
    print("%stc at the first slot of each firing: rtl %s, model %s" % (
        label, at_slot, [f.tc for f in case.firings]))
    for key in sorted(chip.traces):
        trace = chip.traces[key]
        ev = trace.fire.event
        if base_offset is None:
            base_offset, agree = choose_base_offset(trace, case.cfg.group_delay[ev.dec])
            print("base word is floor(P_r / 64) - %d (D agrees on %.4f %% of taps)" % (
                base_offset, 100 * agree))
        diff = compare(case, trace, base_offset)
        chip.diffs[key] = diff
        delay = diff["rtl_delay"]
        far = trace.seen & (np.abs(delay - trace.exact["tau64"]) > 1.0)
        print("%sevent %d firing %d tc %d: %d of %d taps seen (%d repeated), differ: D %d, k %d, "
              "w %d, oow %d, k against own D %d, D beyond one unit of 64 tau %d" % (
                  label, ev.index, trace.fire.firing, trace.fire.tc, trace.seen.sum(), trace.seen.size,
                  trace.repeats, diff["delay"].sum(), diff["phase"].sum(), diff["weight"].sum(),
                  diff["oow"].sum(), diff["phase_vs_own_delay"].sum(), far.sum()))
        tie = np.abs(trace.exact["tau64"] - np.floor(trace.exact["tau64"]) - 0.5)[diff["delay"]]
        if tie.size:
            print("    differing D: 64 tau within %.5f of a half-integer (largest), %d taps with "
                  "|rtl D - model D| > 1" % (
                      tie.max(), (np.abs(delay - trace.geo.delay)[diff["delay"]] > 1).sum()))
        err = (delay - trace.exact["tau64"])[trace.seen]
        model_err = (trace.geo.delay - trace.exact["tau64"])[trace.seen]
        print("    rtl D - 64 tau from %.4f to %.4f, model from %.4f to %.4f" % (
            err.min(), err.max(), model_err.min(), model_err.max()))
        for l, ends in enumerate(trace.exact["zone_ends"]):
            if ends is not None and trace.exact["zone"][l].any():
                depths = np.nonzero(trace.exact["zone"][l])[0]
                print("    line %d zone r %.4f to %.4f spu, depths %d to %d" % (
                    l, ends[0], ends[1], depths[0], depths[-1]))
    return base_offset


def print_taps(chips, keys, line, depth, base_offset):
    """The differing words of the given firings behind output sample (line, depth)."""
    for chip in chips:
        label = "" if chip.name is None else chip.name + " "
        for key in keys:
            trace = chip.traces[key]
            diff = chip.diffs[key]

            # the record carries the image line of an RTB event
            own = (line - trace.fire.event.line_base) % rm.IMAGE_LINES
            mask = (diff["delay"] | diff["phase"] | diff["weight"] | diff["oow"])[own, depth]
            for c in np.nonzero(mask)[0]:
                if diff["weight"][own, depth, c] or trace.geo.weight[own, depth, c] != 0:
                    print("  %sevent %d" % (label, key[0]) +
                          tap_line(chip.case, trace, (own, depth, c), diff, base_offset))


def record_lines(case):
    """Line of every record, in record order."""
    return [header[1] for header in case.records]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("case", type=pathlib.Path,
                        help="case folder, or a cascade case with primary and secondary folders")
    parser.add_argument("dump", type=pathlib.Path)
    parser.add_argument("--ring", type=pathlib.Path, help="ring dump of the same run (+ring_dump)")
    parser.add_argument("--rebuild", action="store_true",
                        help="rebuild the output with the rtl words (implied by --ring and for cascades)")
    parser.add_argument("--offset", type=int, default=GEN_WORD_OFFSET,
                        help="cycles from the slot launch to the words of lane cycle 0")
    parser.add_argument("--all-taps", action="store_true",
                        help="list every differing tap, not only those of differing samples")
    args = parser.parse_args()

    cascade = (args.case / "primary").is_dir()
    dump = Dump(args.dump)
    rebuild = args.rebuild or args.ring is not None or cascade
    if cascade:
        chips = []
        for name in ("primary", "secondary"):
            case = Case(args.case / name, frames=rebuild)
            lag = rm.signed(case.meta[13], 32) if name == "secondary" else 0
            case.firings = [rm.Firing(event=f.event, firing=f.firing, pulse=f.pulse,
                                      sample0=f.sample0, tc=f.tc + lag) for f in case.firings]
            chips.append(Chip(name, case, dump))
    else:
        chips = [Chip(None, Case(args.case, frames=rebuild), dump)]

    base_offset = None
    for chip in chips:
        base_offset = report_firings(chip, dump, args.offset, base_offset)
        check_lanes(chip, dump, args.offset)
        check_taps(chip, dump, args.offset, base_offset)

    # differing output samples and the taps behind them
    if rebuild:
        if cascade:
            rebuilt, sources = rebeamform_cascade(chips, base_offset)
        else:
            records, feeds = rebeamform(chips[0].case, chips[0].traces, base_offset)
            rebuilt, sources = (records,), (feeds,)
        ring = load_ring(args.ring, chips[0].case) if args.ring is not None and not cascade else None
        for k, records in enumerate(rebuilt):
            # the primary's sum holds both chips' channels, the secondary's its own
            case = chips[k].case
            label = "" if chips[k].name is None else chips[k].name + " "
            counts = collections.Counter()
            for r, (again, model, line) in enumerate(zip(records, case.quantized, record_lines(case))):
                rtl = ring[r] if ring is not None else again
                for j in np.nonzero((rtl != model).any(axis=1) | (again != model).any(axis=1))[0]:
                    counts["differ"] += 1
                    counts["reproduced" if (rtl[j] == again[j]).all() else "not reproduced"] += 1
                    print("%srecord %d line %d depth %d: rtl %s model %s (%d LSB), model with rtl words %s" % (
                        label, r, line, j, tuple(int(v) for v in rtl[j]), tuple(int(v) for v in model[j]),
                        np.abs(rtl[j] - model[j]).max(), tuple(int(v) for v in again[j])))
                    print_taps(chips if k == 0 else chips[1:], sources[k][r], line, j, base_offset)
            source = "in the ring" if ring is not None else "predicted with the rtl words"
            print("%ssamples differing from the prediction (%s): %d, reproduced by the model with the "
                  "rtl words %d, not reproduced %d" % (label, source, counts["differ"],
                                                       counts["reproduced"], counts["not reproduced"]))

    if args.all_taps:
        for chip in chips:
            label = "" if chip.name is None else chip.name + " "
            for key, trace in sorted(chip.traces.items()):
                diff = chip.diffs[key]
                mask = diff["delay"] | diff["phase"] | diff["weight"] | diff["oow"]
                for at in zip(*np.nonzero(mask)):
                    print("%sevent %d firing %d line %d depth %d" % (label, key[0], key[1], at[0], at[1]) +
                          tap_line(chip.case, trace, at, diff, base_offset))


if __name__ == "__main__":
    main()
