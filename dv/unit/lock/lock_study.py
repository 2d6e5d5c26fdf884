#!/usr/bin/env python3
# Lock detector threshold study
"""Float study of the variance-based lock detector.

The detector arithmetic below is the bit-accurate rule of the phase detector
chapter. The channel, the decisions and the loop are floating point. Run with
no argument for every section, or name one with --section.
"""

import argparse
import math

import numpy as np

# Detector arithmetic
ERROR_SCALE = 128
LOCK_ERROR_LIMIT = 31
SMOOTHING_SHIFT = 6
MEAN_SHIFT = 4
MOMENT_SHIFT = 2
MOMENT_DEFAULT = 4095
SQUARE_SHIFT = 2 * MEAN_SHIFT - MOMENT_SHIFT
MOMENT_UNIT = 4096.0
LOCK_TICK_SHIFT = 5
LOCK_TICKS = 8
UNLOCK_COUNT = 16

# Thresholds in units of 2^-12, per constellation
THRESHOLDS = {
    "QPSK": {"enter_full": 819, "enter_hier": 819, "exit": 1434},
    "8PSK": {"enter_full": 287, "enter_hier": 287, "exit": 389},
    "16QAM": {"enter_full": 164, "enter_hier": 901, "exit": 328},
    "64QAM": {"enter_full": 61, "enter_hier": 942, "exit": 102},
}

ORDER = {"QPSK": 4, "8PSK": 8, "16QAM": 16, "64QAM": 64}


def points(name):
    if name == "8PSK":
        return np.exp(2j * np.pi * np.arange(8) / 8)
    side = int(math.isqrt(ORDER[name]))
    levels = np.arange(-(side - 1), side, 2)
    grid = (levels[:, None] + 1j * levels[None, :]).ravel()
    return grid / np.sqrt(np.mean(np.abs(grid) ** 2))


def full_decision(w, name):
    if name == "8PSK":
        return np.exp(1j * np.pi / 4 * np.round(np.angle(w) / (np.pi / 4)))
    side = int(math.isqrt(ORDER[name]))
    unit = 1.0 / math.sqrt(2.0 * (ORDER[name] - 1) / 3.0)

    def axis(x):
        index = np.clip(np.floor(np.abs(x) / (2 * unit)), 0, side // 2 - 1)
        return np.where(x < 0, -1.0, 1.0) * (2 * index + 1) * unit

    return axis(w.real) + 1j * axis(w.imag)


def signed(w, i, q):
    return np.where(w.real < 0, -i, i) + 1j * np.where(w.imag < 0, -q, q)


def hierarchical_16(w):
    unit = 1.0 / math.sqrt(10.0)
    a = np.abs(w.real) / unit
    b = np.abs(w.imag) / unit
    r1 = (a < 2) & (b < 2)
    r2 = ((a >= 3.3) & (b < 2)) | ((a < 2) & (b >= 3.3))
    r3 = (a >= 2) & (a < 3.3) & (b < 2.23)
    r4 = ((a < 2) & (b >= 2) & (b < 3.3)) | ((a >= 2) & (a < 2.23) & (b >= 2.23) & (b < 3.3))
    regions = [r1, r2 & ~r1, r3 & ~(r1 | r2), r4 & ~(r1 | r2 | r3)]
    i = np.select(regions, [1.0, 2.0, math.sqrt(10.0), 0.0], 3.0)
    q = np.select(regions, [1.0, 2.0, 0.0, math.sqrt(10.0)], 3.0)
    return signed(w, i * unit, q * unit)


def nested_64(w):
    unit = 1.0 / math.sqrt(42.0)
    a = np.abs(w.real) / unit
    b = np.abs(w.imag) / unit
    inner = (a < 4) & (b < 4)
    outer = (a >= 4) & (b >= 4)
    centre = np.where(inner, 2.0, 6.0)
    refine = (np.abs(np.abs(a - centre) - 1.0) < 0.5) & (np.abs(np.abs(b - centre) - 1.0) < 0.5)
    i = np.where(refine, centre + np.sign(a - centre), centre)
    q = np.where(refine, centre + np.sign(b - centre), centre)
    corner = ~(inner | outer) & ((a >= 7) | (b >= 7))
    axis_i = ~(inner | outer | corner) & (a >= 4)
    axis_q = ~(inner | outer | corner) & (b >= 4)
    i = np.select([corner, axis_i, axis_q], [4.0, 2 * math.sqrt(10.0), 0.0], i)
    q = np.select([corner, axis_i, axis_q], [4.0, 0.0, 2 * math.sqrt(10.0)], q)
    return signed(w, i * unit, q * unit)


def decision(w, name, hierarchical):
    if hierarchical and name == "16QAM":
        return hierarchical_16(w)
    if hierarchical and name == "64QAM":
        return nested_64(w)
    return full_decision(w, name)


def e3(w, a):
    d = w - a
    return np.sign(w.real) * d.imag - np.sign(w.imag) * d.real


def error_word(e):
    return np.clip(np.floor(e * ERROR_SCALE + 0.5), -512, 511).astype(np.int64)


class LockDetector:
    """Bit-accurate lock state of a batch of channels."""

    def __init__(self, count, name, hierarchical, restart=True):
        self.restart = restart
        self.mean = np.zeros(count, np.int64)
        self.moment = np.full(count, MOMENT_DEFAULT, np.int64)
        self.locked = np.zeros(count, bool)
        self.count = np.zeros(count, np.int64)
        self.enter = THRESHOLDS[name]["enter_hier" if hierarchical else "enter_full"]
        self.exit = THRESHOLDS[name]["exit"]

    def variance(self):
        return self.moment - ((self.mean * self.mean) >> SQUARE_SHIFT)

    def update(self, word, symbol):
        # Judge the statistics of the previous symbol
        variance = self.variance()
        quiet = variance < self.enter
        loud = variance >= self.exit
        tick = (symbol % (1 << LOCK_TICK_SHIFT)) == 0
        lost = self.locked & loud & (self.count == UNLOCK_COUNT - 1)
        acquired = ~self.locked & quiet & tick & (self.count == LOCK_TICKS - 1)
        count = np.where(self.locked, np.where(loud, self.count + 1, 0),
                         np.where(quiet, self.count + tick, 0))
        count = np.where(lost | acquired, 0, count)
        self.locked = (self.locked & ~lost) | acquired
        self.count = count

        # Smooth the clipped error and its square
        e = np.clip(word >> 2, -LOCK_ERROR_LIMIT, LOCK_ERROR_LIMIT)
        target_mean = e << MEAN_SHIFT
        target_moment = (e * e) << MOMENT_SHIFT
        half = 1 << (SMOOTHING_SHIFT - 1)
        self.mean = self.mean + ((target_mean - self.mean + half) >> SMOOTHING_SHIFT)
        self.moment = self.moment + ((target_moment - self.moment + half) >> SMOOTHING_SHIFT)

        # Restart the averages under the new decision set
        if self.restart:
            self.mean = np.where(acquired | lost, 0, self.mean)
            self.moment = np.where(acquired, 0, np.where(lost, MOMENT_DEFAULT, self.moment))
        return acquired, lost


def noise(rng, shape, snr_db):
    sigma = math.sqrt(10 ** (-snr_db / 10) / 2)
    return sigma * (rng.standard_normal(shape) + 1j * rng.standard_normal(shape))


def open_loop_variance(rng, name, hierarchical, snr_db, degrees, trials=400, symbols=1500):
    """Percentiles of the detector's variance at a fixed phase error."""
    constellation = points(name)
    detector = LockDetector(trials, name, hierarchical, restart=False)
    samples = []
    for symbol in range(symbols):
        sent = constellation[rng.integers(constellation.size, size=trials)]
        w = sent * np.exp(1j * np.deg2rad(degrees)) + noise(rng, trials, snr_db)
        detector.update(error_word(e3(w, decision(w, name, hierarchical))), symbol)
        if symbol >= 500:
            samples.append(detector.variance())
    values = np.concatenate(samples) / MOMENT_UNIT
    return np.percentile(values, [0.1, 50.0, 99.9])


def loop_gains(slope):
    # BL.Ts = 1e-3, damping 0.707
    damping = 0.707
    natural = 2 * 1e-3 / (damping + 1 / (4 * damping))
    return 2 * damping * natural / slope, natural * natural / slope


def detector_slope(name):
    constellation = points(name)
    small = np.deg2rad(0.5)
    w = constellation * np.exp(1j * small)
    return np.mean(e3(w, full_decision(w, name))) / small


class Loop:
    """Second-order loop with the three-symbol delay of the derotator."""

    def __init__(self, rng, trials, name, hierarchical, snr_db, offset=1e-4):
        self.rng = rng
        self.name = name
        self.hierarchical = hierarchical
        self.snr_db = snr_db
        self.trials = trials
        self.constellation = points(name)
        self.alpha, self.beta = loop_gains(detector_slope(name))
        self.carrier = rng.uniform(-np.pi, np.pi, trials)
        self.step = 2 * np.pi * offset
        self.estimate = np.zeros(trials)
        self.integrator = np.zeros(trials)
        self.delayed = [np.zeros(trials) for _ in range(4)]
        self.detector = LockDetector(trials, name, hierarchical)
        self.symbol = 0
        self.symmetry = np.pi / 4 if name == "8PSK" else np.pi / 2

    def error(self):
        residual = self.carrier - self.estimate
        return (residual + self.symmetry / 2) % self.symmetry - self.symmetry / 2

    def run(self, snr_db=None):
        snr = self.snr_db if snr_db is None else snr_db
        sent = self.constellation[self.rng.integers(self.constellation.size, size=self.trials)]
        w = sent * np.exp(1j * (self.carrier - self.estimate)) + noise(self.rng, self.trials, snr)
        locked = self.detector.locked.copy()
        use_hier = self.hierarchical & ~locked
        a = np.where(use_hier, decision(w, self.name, True), decision(w, self.name, False))
        word = error_word(e3(w, a))
        acquired, lost = self.detector.update(word, self.symbol)
        e = self.delayed.pop(0)
        self.delayed.append(word / ERROR_SCALE)
        self.integrator += self.beta * e
        self.estimate += self.alpha * e + self.integrator
        self.carrier += self.step
        self.symbol += 1
        return acquired, lost


def section_variance(rng):
    print("Variance estimate, percentiles 0.1 / 50 / 99.9 (signal units squared)")
    cases = [("QPSK", False, [6, 10, 20, 30]), ("8PSK", False, [12, 14, 20, 30]),
             ("16QAM", True, [14, 17, 20, 25, 30]), ("16QAM", False, [14, 17, 20, 25, 30]),
             ("64QAM", True, [20, 23, 25, 30]), ("64QAM", False, [20, 23, 25, 30])]
    for name, hierarchical, snrs in cases:
        label = "hierarchical" if hierarchical else "full"
        for snr in snrs:
            row = []
            for degrees in (0, 10, 20, 30, 45):
                if name == "8PSK" and degrees == 45:
                    degrees = 22.5
                low, middle, high = open_loop_variance(rng, name, hierarchical, snr, degrees)
                row.append(f"{degrees:4.1f}: {low:.3f}/{middle:.3f}/{high:.3f}")
            print(f"  {name:6s} {label:12s} {snr:3d} dB  " + "  ".join(row))


def section_loop(rng, trials):
    print("Closed loop, random initial phase, BL.Ts = 1e-3, 1e-4 cycle per symbol offset")
    cases = [("QPSK", False, [6, 10, 20]), ("8PSK", False, [14, 20]),
             ("16QAM", True, [14, 17, 20, 30]), ("64QAM", True, [20, 25, 30])]
    for name, hierarchical, snrs in cases:
        for snr in snrs:
            loop = Loop(rng, trials, name, hierarchical, snr)
            lock_time = np.full(trials, -1)
            error_at_lock = np.zeros(trials)
            for _ in range(6000):
                acquired, _ = loop.run()
                first = acquired & (lock_time < 0)
                lock_time[first] = loop.symbol
                error_at_lock[first] = np.rad2deg(np.abs(loop.error()[first]))
            declared = lock_time >= 0
            false_locks = np.sum(declared & (error_at_lock > 10.0))

            # Hold locked channels and count false losses
            losses = np.zeros(trials, bool)
            for _ in range(10000):
                _, lost = loop.run()
                losses |= lost
            held = loop.detector.locked
            astray = np.sum(held & (np.rad2deg(np.abs(loop.error())) > 5.0))

            # Turn the carrier by 45 degrees and time the loss
            turn = np.pi / 8 if name == "8PSK" else np.pi / 4
            loop.carrier += turn
            lost_time = np.full(trials, -1)
            start = loop.symbol
            for _ in range(1000):
                _, lost = loop.run()
                lost_time[lost & (lost_time < 0)] = loop.symbol - start
            jump = held & (lost_time >= 0)

            # Wait for lock again, then bury the signal in noise for 300 symbols
            for _ in range(8000):
                loop.run()
            relocked = loop.detector.locked.copy()
            burst = np.zeros(trials, bool)
            for _ in range(300):
                _, lost = loop.run(snr_db=0.0)
                burst |= lost
            times = lock_time[declared]
            delays = lost_time[jump]
            print(f"  {name:6s} {snr:3d} dB: lock declared in {declared.sum()}/{trials}, "
                  f"median {np.median(times) if times.size else -1:.0f}, "
                  f"95th {np.percentile(times, 95) if times.size else -1:.0f} symbols, "
                  f"above 10 deg at lock {false_locks}; false losses {np.sum(losses)} "
                  f"in 10,000 symbols; locked beyond 5 deg after them {astray}; "
                  f"{turn * 180 / np.pi:.1f} deg jump lost in "
                  f"{jump.sum()}/{held.sum()}, median {np.median(delays) if delays.size else -1:.0f} "
                  f"symbols; noise burst lost in {np.sum(burst & relocked)}/{relocked.sum()}")


def section_losses(rng, trials):
    print("Losses of 64-QAM at 20 dB over 16,000 symbols")
    loop = Loop(rng, trials, "64QAM", True, 20)
    error_at_lock = np.zeros(trials)
    lock_time = np.full(trials, -1)
    records = []
    for _ in range(16000):
        acquired, lost = loop.run()
        error = np.rad2deg(np.abs(loop.error()))
        error_at_lock[acquired] = error[acquired]
        lock_time[acquired] = loop.symbol
        for trial in np.flatnonzero(lost):
            records.append((loop.symbol - lock_time[trial], error_at_lock[trial], error[trial]))
    records = np.array(records).reshape(-1, 3)
    print(f"  {len(records)} losses")
    if len(records):
        print(f"  symbols since the lock: median {np.median(records[:, 0]):.0f}; "
              f"error when locked: median {np.median(records[:, 1]):.1f} deg, "
              f"above 7.7 deg in {np.mean(records[:, 1] > 7.7) * 100:.0f} %; "
              f"error at the loss: median {np.median(records[:, 2]):.1f} deg")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--section", choices=["variance", "loop", "losses"])
    parser.add_argument("--trials", type=int, default=200)
    parser.add_argument("--seed", type=int, default=27)
    arguments = parser.parse_args()
    rng = np.random.default_rng(arguments.seed)
    if arguments.section in (None, "variance"):
        section_variance(rng)
    if arguments.section in (None, "loop"):
        section_loop(rng, arguments.trials)
    if arguments.section in (None, "losses"):
        section_losses(rng, arguments.trials)


if __name__ == "__main__":
    main()
