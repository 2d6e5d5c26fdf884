# S-curve windows against the floating-point model
import os

import numpy as np

import float_model as fm

NAMES = {1: "QPSK", 2: "8PSK", 3: "16QAM", 4: "64QAM"}

# Fixed allowance for the error word rounding, the decision levels in Q4.12
# and the residual interpolation error, in signal units
ABSOLUTE_TOLERANCE = 0.01
SIGMAS = 4.0
MONTE_CARLO_SYMBOLS = 200000
MONTE_CARLO_SEED = 11


def read_windows(path):
    """Windows written by the testbench: channel detector mode hierarchical
    esn0 offset start_cycle end_cycle sum count."""
    windows = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.split("#", 1)[0].strip()
            if not text:
                continue
            parts = text.split()
            if len(parts) != 10:
                raise ValueError(f"{path}:{number}: expected 10 fields: {text}")
            windows.append({"channel": int(parts[0]), "detector": int(parts[1]),
                            "mode": int(parts[2]), "hierarchical": int(parts[3]),
                            "esn0": float(parts[4]), "offset": float(parts[5]),
                            "start": int(parts[6]), "end": int(parts[7]),
                            "sum": int(parts[8]), "count": int(parts[9])})
    return windows


def model_read(reads, channel, cycle):
    """First SCURVE_SUM read of a channel at or after a cycle."""
    for read in reads:
        if read["channel"] == channel and read["name"] == "SCURVE_SUM" and read["cycle"] >= cycle:
            return read
    return None


def float_curve(mode, detector, hierarchical, esn0, offsets):
    name = NAMES[mode]
    kind = fm.DETECTORS[detector]
    use_hierarchical = bool(hierarchical) and name in ("16QAM", "64QAM")
    mean, variance = fm.s_curve(name, kind, np.deg2rad(offsets), esn0, MONTE_CARLO_SYMBOLS,
                                MONTE_CARLO_SEED, use_hierarchical)

    # Take the error word's scale of e2, e4 and e5
    scale = fm.DETECTOR_SCALE[kind]
    return scale * mean, scale * scale * variance


def check_windows(run_dir, reads, seed, log):
    """Compare every window with the bit-accurate sums and the floating-point
    S-curve. Returns the number of failures."""
    windows = read_windows(os.path.join(run_dir, "scurve.txt"))
    if not windows:
        log("scurve: FAILED: scurve.txt holds no window")
        return 1
    failures = 0
    curves = {}
    for window in windows:
        key = (window["mode"], window["detector"], window["hierarchical"], window["esn0"])
        curves.setdefault(key, set()).add(window["offset"])
    for key, offsets in curves.items():
        offsets = sorted(offsets)
        mean, variance = float_curve(*key, offsets)
        curves[key] = {offset: (mean[i], variance[i]) for i, offset in enumerate(offsets)}

    lines = []
    for window in windows:
        start = model_read(reads, window["channel"], window["start"])
        end = model_read(reads, window["channel"], window["end"])
        if start is None or end is None or not start["comparable"] or not end["comparable"]:
            log(f"scurve: FAILED: channel {window['channel']} offset {window['offset']}: "
                "no comparable SCURVE_SUM read brackets the window")
            failures += 1
            continue

        # Bit-exact sum and count of the window
        model_sum = end["model"] - start["model"]
        model_count = end["model_count"] - start["model_count"]
        payload = model_count - (end["pilots"] - start["pilots"])
        exact = model_sum == window["sum"] and model_count == window["count"]
        if not exact:
            failures += 1
            log(f"scurve: case: seed {seed}, channel {window['channel']}, "
                f"e{window['detector'] + 1}, offset {window['offset']} deg: window sum "
                f"{window['sum']} over {window['count']} reports, model {model_sum} over "
                f"{model_count}")

        # Floating-point mean over the payload, pilots counting zero
        float_mean, float_variance = curves[(window["mode"], window["detector"],
                                             window["hierarchical"], window["esn0"])][window["offset"]]
        count = max(window["count"], 1)
        expected = float_mean * payload / count
        seen = window["sum"] / 128.0 / count
        sigma = np.sqrt(float_variance)
        tolerance = ABSOLUTE_TOLERANCE + SIGMAS * sigma * np.sqrt(1.0 / max(payload, 1)
                                                                  + 1.0 / MONTE_CARLO_SYMBOLS)
        close = abs(seen - expected) <= tolerance
        if not close:
            failures += 1
        lines.append(f"{window['channel']} e{window['detector'] + 1} {fm.CONSTELLATIONS[window['mode'] - 1]}"
                     f"{' hierarchical' if window['hierarchical'] else ''} {window['esn0']:.1f} dB "
                     f"{window['offset']:7.2f} deg: mean {seen:8.5f}, float {expected:8.5f} "
                     f"+- {tolerance:.5f}, {'exact' if exact else 'NOT EXACT'}, "
                     f"{'ok' if close else 'OUTSIDE'}")
    with open(os.path.join(run_dir, "scurve.log"), "w") as handle:
        handle.write("# S-curve windows against the models, written by dv/model/scurve.py\n")
        for line in lines:
            handle.write(line + "\n")
    for line in lines:
        log(f"scurve: {line}")
    log(f"scurve: {len(windows)} windows, {failures} failures")
    return failures
