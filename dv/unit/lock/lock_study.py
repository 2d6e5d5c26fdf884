#!/usr/bin/env python3
# Lock detector threshold study
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
import float_model as fm  # noqa: E402

# Update rules of the phase detector chapter
ERROR_LIMIT = 31
MEAN_LIMIT = 511
MOMENT_DEFAULT = 4095
ACQUISITION_SHIFT = 8
TRACKING_SHIFT = 6
TICK_PERIOD = 64
LOCK_TICKS = 8
LOSS_TICKS = 3

# Thresholds and angles of the parameters chapter
SETS = {
    "QPSK": {"name": "QPSK", "hierarchical": False, "enter": 819, "mean": 200, "leave": 1434,
             "never": 15.0, "always": 6.0},
    "8PSK": {"name": "8PSK", "hierarchical": False, "enter": 287, "mean": 130, "leave": 389,
             "never": 10.0, "always": 4.0},
    "16QAM full": {"name": "16QAM", "hierarchical": False, "enter": 102, "mean": 130, "leave": 328,
                   "never": 10.0, "always": 4.0},
    "16QAM hierarchical": {"name": "16QAM", "hierarchical": True, "enter": 901, "mean": 100,
                           "leave": 328, "never": 10.0, "always": 2.0},
    "64QAM full": {"name": "64QAM", "hierarchical": False, "enter": 48, "mean": 48, "leave": 102,
                   "never": 6.0, "always": 1.0},
    "64QAM nested": {"name": "64QAM", "hierarchical": True, "enter": 900, "mean": 48, "leave": 102,
                     "never": 6.0, "always": 1.0},
}

LOCK_LIMIT = 2000
HOLD_LENGTH = 4000


def log(text):
    print(text, flush=True)


def acquisition_decision(entry):
    if entry["hierarchical"]:
        return lambda w: fm.decide(w, entry["name"], hierarchical=True)
    return lambda w: fm.decide_full(w, entry["name"])


def error_words(w, decide):
    """e3 error words E on symbols rounded to Q4.12, rounded half up."""
    w = (np.round(w.real * 4096) + 1j * np.round(w.imag * 4096)) / 4096
    d = decide(w)
    d = (np.round(d.real * 4096) + 1j * np.round(d.imag * 4096)) / 4096
    e = fm.detector(w, d, "e3")
    return np.clip(np.floor(e * 128 + 0.5), -512, 511).astype(np.int64)


def floor_shift(value, shift):
    return value >> shift


def run_detector(acquisition, full, entry):
    """Lock state from the default context over rows of error words.
    Returns the first symbol of lock acquired per row, or -1."""
    rows, length = acquisition.shape
    mean = np.zeros(rows, np.int64)
    moment = np.full(rows, MOMENT_DEFAULT, np.int64)
    locked = np.zeros(rows, bool)
    count = np.zeros(rows, np.int64)
    first = np.full(rows, -1)
    for n in range(length):
        word = np.where(locked & entry["hierarchical"], full[:, n], acquisition[:, n])
        e = np.clip(floor_shift(word, 2), -ERROR_LIMIT, ERROR_LIMIT)

        # Judge the old word
        variance = moment - floor_shift(mean * mean, 8)
        quiet = (variance < entry["enter"]) & (np.abs(mean) < entry["mean"])
        loud = variance >= entry["leave"]

        # Move the lock state
        tick = n % TICK_PERIOD == 0
        acquired = ~locked & quiet & tick & (count == LOCK_TICKS - 1)
        lost = locked & loud & tick & (count == LOSS_TICKS - 1)
        step_up = np.where(acquired | lost, 0, count + 1)
        count = np.where(locked, np.where(~loud, 0, np.where(tick, step_up, count)),
                         np.where(~quiet, 0, np.where(tick, step_up, count)))

        # Smooth, slower on the acquisition set
        shift = np.where(entry["hierarchical"] & ~locked, ACQUISITION_SHIFT, TRACKING_SHIFT)
        mean = mean + floor_shift(32 * e - mean + (np.int64(1) << (shift - 1)), shift)
        mean = np.clip(mean, -MEAN_LIMIT, MEAN_LIMIT)
        moment = moment + floor_shift(4 * e * e - moment + 32, TRACKING_SHIFT)
        mean = np.where(acquired | lost, 0, mean)
        moment = np.where(acquired, 0, np.where(lost, MOMENT_DEFAULT, moment))

        first = np.where(acquired & (first < 0), n, first)
        locked = (locked | acquired) & ~lost
    return first


def symmetric_error(name, angle):
    period = 45.0 if name == "8PSK" else 90.0
    folded = angle % period
    return min(folded, period - folded)


# Mean and variance of the error at a held phase error
def statistics_section(seed):
    log("Mean and variance of the clipped e3 error at a held phase error, 40,000 symbols")
    angles = np.arange(0.0, 45.5, 1.0)
    source = fm.NoiseSource(seed)
    for label, entry in SETS.items():
        name = entry["name"]
        decide = acquisition_decision(entry)
        for es_n0_db in (17.0, 20.0, 30.0, 40.0, 60.0):
            _, symbols = fm.random_symbols(source, 40000, name)
            noise = fm.awgn(source, 40000, es_n0_db)
            means = []
            variances = []
            for angle in angles:
                w = symbols * np.exp(1j * np.deg2rad(angle)) + noise
                e = np.clip(fm.detector(w, decide(w), "e3"), -31 / 32, 31 / 32)
                means.append(e.mean())
                variances.append(e.var())
            means = np.array(means)
            variances = np.array(variances)
            beyond = np.array([symmetric_error(name, a) >= entry["never"] for a in angles])
            blind = beyond & (np.abs(means) < entry["mean"] / 1024)
            smallest = (f"{variances[blind].min():.3f} at {angles[blind][np.argmin(variances[blind])]:.0f} deg"
                        if blind.any() else "none")
            at = {a: i for i, a in enumerate(angles)}
            log(f"  {label:18s} {es_n0_db:4.0f} dB  M at 0, {entry['always']:.0f}, {entry['never']:.0f} deg: "
                f"{means[at[0.0]]:6.3f} {means[at[entry['always']]]:6.3f} {means[at[entry['never']]]:6.3f}  "
                f"V at 0 deg {variances[0]:.4f}  smallest V where |M| < T_mean beyond the threshold: "
                f"{smallest}")


# Bit-accurate runs at a held phase error
def held_section(seed, quick):
    snrs = (20.0, 30.0) if quick else (20.0, 25.0, 30.0, 40.0, 60.0)
    runs = 1 if quick else 2
    angles = np.arange(0.0, 45.5, 1.0)
    log(f"Held phase error, {runs} runs of {HOLD_LENGTH} symbols per point, from the default context")
    failures = 0
    source = fm.NoiseSource(seed)
    for label, entry in SETS.items():
        name = entry["name"]
        decide = acquisition_decision(entry)
        acquisition = []
        full = []
        keys = []
        for es_n0_db in snrs:
            for angle in angles:
                for _ in range(runs):
                    _, symbols = fm.random_symbols(source, HOLD_LENGTH, name)
                    w = symbols * np.exp(1j * np.deg2rad(angle)) + fm.awgn(source, HOLD_LENGTH, es_n0_db)
                    acquisition.append(error_words(w, decide))
                    full.append(error_words(w, lambda z: fm.decide_full(z, name)))
                    keys.append((es_n0_db, angle))
        first = run_detector(np.array(acquisition), np.array(full), entry)
        largest = 0.0
        times = []
        for (es_n0_db, angle), start in zip(keys, first):
            error = symmetric_error(name, angle)
            if start >= 0:
                largest = max(largest, error)
            if error >= entry["never"] and start >= 0:
                failures += 1
                log(f"  FAIL {label} {es_n0_db:.0f} dB {angle:.0f} deg: locked at symbol {start}")
            if error <= entry["always"]:
                times.append(start)
                if start < 0 or start > LOCK_LIMIT:
                    failures += 1
                    log(f"  FAIL {label} {es_n0_db:.0f} dB {angle:.0f} deg: lock at {start}")
        log(f"  {label:18s} largest error locked {largest:4.1f} deg, lock time at or below "
            f"{entry['always']:.0f} deg {min(times)} to {max(times)} symbols")
    return failures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--section", choices=("statistics", "held", "all"), default="all")
    parser.add_argument("--seed", type=int, default=27)
    parser.add_argument("--quick", action="store_true")
    args = parser.parse_args()
    failures = 0
    if args.section in ("statistics", "all"):
        statistics_section(args.seed)
    if args.section in ("held", "all"):
        failures = held_section(args.seed + 1, args.quick)
    if failures:
        log(f"FAILED: {failures} held points break the lock angles")
        return 1
    log("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
