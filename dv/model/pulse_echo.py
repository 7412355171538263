import math
from concurrent.futures import ProcessPoolExecutor
from dataclasses import dataclass

import numpy as np

CORE_HZ = 425e6
FRAME_CYCLES = 10
ADC_MAX = 8191
PARTS = 16
PARALLEL_SCATTERERS = 200


@dataclass
class Phantom:
    x_mm: np.ndarray
    z_mm: np.ndarray
    amplitude: np.ndarray
    velocity_mm_s: tuple = (0.0, 0.0)

    @staticmethod
    def points(points):
        points = np.asarray(points, dtype=np.float64)
        return Phantom(points[:, 0], points[:, 1], points[:, 2])

    @staticmethod
    def speckle(count, x_range, z_range, seed):
        rng = np.random.default_rng(seed)
        return Phantom(rng.uniform(*x_range, count), rng.uniform(*z_range, count),
                       rng.standard_normal(count))

    def at(self, seconds):
        return (self.x_mm + self.velocity_mm_s[0] * seconds,
                self.z_mm + self.velocity_mm_s[1] * seconds)


@dataclass
class Transmit:
    """One firing: first pulse P (core cycles from c0) and per-element firing times."""
    pulse: int
    elements: np.ndarray
    times: np.ndarray


class PulseEcho:
    def __init__(self, x_mm, z_mm, channel_map, c=1540.0, f0=5e6, bandwidth=0.6, lens_delay=0,
                 sample_delay=None):
        self.x_mm = np.asarray(x_mm, dtype=np.float64)
        self.z_mm = np.asarray(z_mm, dtype=np.float64)
        self.channel_map = np.asarray(channel_map)
        # per-channel lag of the sampling edges in core cycles, for a second chip's AFE clock
        if sample_delay is None:
            sample_delay = np.zeros(len(self.channel_map))
        self.sample_delay = np.asarray(sample_delay, dtype=np.float64)
        self.c = c
        self.f0 = f0
        self.sigma = 1.0 / (2 * math.pi * bandwidth * f0 / (2 * math.sqrt(2 * math.log(2))))
        self.lens_cycles = lens_delay / 16 * 1e-9 * CORE_HZ
        self.half_frames = int(math.ceil(4.5 * self.sigma * CORE_HZ / FRAME_CYCLES)) + 1

    def pulse(self, seconds):
        return np.exp(-0.5 * (seconds / self.sigma) ** 2) * np.cos(2 * math.pi * self.f0 * seconds)

    def echoes(self, frames, transmits, phantom):
        """Channel data (frames, channels) in arbitrary units, time in nominal core cycles.

        Large phantoms are split into a fixed number of parts summed in order, so the result
        does not depend on the number of worker processes.
        """
        count = len(phantom.amplitude)
        if count < PARALLEL_SCATTERERS:
            return self.echoes_part(frames, transmits, phantom, 0, count)
        bounds = np.linspace(0, count, PARTS + 1).astype(int)
        with ProcessPoolExecutor() as pool:
            parts = pool.map(self.echoes_part, [frames] * PARTS, [transmits] * PARTS,
                             [phantom] * PARTS, bounds[:-1], bounds[1:])
            total = np.zeros((frames, len(self.channel_map)))
            for part in parts:
                total += part
        return total

    def echoes_part(self, frames, transmits, phantom, first, last, chunk=48):
        channels = len(self.channel_map)
        signal = np.zeros(frames * channels)
        rx_x = self.x_mm[self.channel_map]
        rx_z = self.z_mm[self.channel_map]
        cycles_per_mm = 1e-3 / self.c * CORE_HZ
        offsets = np.arange(-self.half_frames, self.half_frames + 1)
        channel = np.arange(channels)

        for tx in transmits:
            seconds = tx.pulse / CORE_HZ
            sx, sz = phantom.at(seconds)
            tx_x = self.x_mm[tx.elements]
            tx_z = self.z_mm[tx.elements]
            for start in range(first, last, chunk):
                stop = min(start + chunk, last)
                px = sx[start:stop, None]
                pz = sz[start:stop, None]
                amp = phantom.amplitude[start:stop]
                path_tx = np.hypot(px - tx_x, pz - tx_z) * cycles_per_mm + tx.times
                path_rx = np.hypot(px - rx_x, pz - rx_z) * cycles_per_mm
                arrival = tx.pulse + path_tx[:, :, None] + path_rx[:, None, :] + 2 * self.lens_cycles
                arrival = arrival - self.sample_delay

                # frame f is sampled 10 f - 0.5 cycles after c0
                centre = np.floor((arrival + 0.5) / FRAME_CYCLES).astype(np.int64)
                weight = np.broadcast_to(amp[:, None, None], arrival.shape)
                flat_channel = np.broadcast_to(channel, arrival.shape)
                for k in offsets:
                    frame = centre + k
                    ok = (frame >= 0) & (frame < frames)
                    t = (FRAME_CYCLES * frame - 0.5 - arrival) / CORE_HZ
                    value = weight * self.pulse(t)
                    index = frame * channels + flat_channel
                    signal += np.bincount(index[ok], weights=value[ok], minlength=frames * channels)
        return signal.reshape(frames, channels)


def quantize(signal, fill=0.9, offsets=None, sensitivity=None, noise_lsb=0.0, seed=1):
    """14-bit samples with the peak at fill x full scale, plus AFE offsets and noise."""
    channels = signal.shape[1]
    offsets = np.zeros(channels, dtype=np.int64) if offsets is None else np.asarray(offsets, dtype=np.int64)
    sensitivity = np.ones(channels) if sensitivity is None else np.asarray(sensitivity)
    shaped = signal * sensitivity[None, :]
    scale = fill * (ADC_MAX - np.max(np.abs(offsets))) / np.max(np.abs(shaped))
    shaped = shaped * scale
    if noise_lsb > 0:
        shaped = shaped + np.random.default_rng(seed).standard_normal(shaped.shape) * noise_lsb
    raw = np.round(shaped).astype(np.int64) + offsets[None, :]
    if np.max(np.abs(raw)) > ADC_MAX:
        raise ValueError("channel data clips")
    return raw, scale
