# Detector study for blind channels
import argparse
import os
import sys

import numpy as np

import float_model as fm

OPERATING_POINT = {"QPSK": 10.0, "8PSK": 14.0, "16QAM": 17.0, "64QAM": 23.0}
NAMES = ("QPSK", "8PSK", "16QAM", "64QAM")
SIGN_DETECTORS = ("e2", "e4", "e5")

# Default register gains 0x26 and 0x2E as loop gains in radians
ALPHA = fm.gain_value(0x26) * np.pi / 4
BETA = fm.gain_value(0x2E) * np.pi / 4

# Gain shift of the sign detectors in the design
NORMALISE_SHIFT = 3

PILOTS = 36
COAST_END = 166
RULES = (("QPSK", False), ("8PSK", False), ("16QAM", False), ("64QAM", False),
         ("16QAM", True), ("64QAM", True))


def log(text):
    print(text, flush=True)


def rule_of(name, hierarchical=False):
    return lambda w: fm.decide(w, name, hierarchical)


def rule_name(name, hierarchical):
    if not hierarchical:
        return name
    return "16QAM hierarchical" if name == "16QAM" else "64QAM nested"


def gain(payload, rule, kind, esn0, count=200000, step_deg=0.5):
    """Detector gain Ke per radian on a payload under a decision rule."""
    source = fm.NoiseSource(5)
    _, symbols = fm.random_symbols(source, count, payload)
    noise = fm.awgn(source, count, esn0)
    step = np.deg2rad(step_deg)
    values = []
    for offset in (-step, step):
        w = symbols * np.exp(1j * offset) + noise
        values.append(fm.detector(w, rule(w), kind).mean())
    return (values[1] - values[0]) / (2 * step)


def loop_bandwidth(ke):
    """BL*Ts of the derotator's loop, infinite when it does not settle. The
    error of symbol n turns symbol n+4, which is a delay of 2 in the terms of
    noise_bandwidth."""
    with np.errstate(all="ignore"):
        bandwidth = fm.noise_bandwidth(ALPHA, BETA, ke, delay=fm.LOOP_DELAY - 1, length=100000)
    return bandwidth if np.isfinite(bandwidth) else float("inf")


def shift_of(kind, normalised):
    return NORMALISE_SHIFT if normalised and kind in SIGN_DETECTORS else 0


# Detector gain and loop bandwidth at the default gains
def section_gains(offset):
    log(f"Detector gain Ke and BL*Ts at the default gains, operating points + {offset:.0f} dB")
    for payload, point in OPERATING_POINT.items():
        esn0 = point + offset
        for kind in fm.DETECTORS:
            blind = gain(payload, fm.decide_blind, kind, esn0)
            full = gain(payload, rule_of(payload), kind, esn0)
            text = (f"  {esn0:4.0f} dB {payload:6s} {kind}: QPSK decision {blind:7.3f}, "
                    f"full {full:7.3f}")
            if payload in ("16QAM", "64QAM"):
                text += f", {rule_name(payload, True)} {gain(payload, rule_of(payload, True), kind, esn0):7.3f}"
            for normalised in (False, True):
                scaled = full * 2.0**-shift_of(kind, normalised)
                bandwidth = loop_bandwidth(scaled)
                text += f"; {'design' if normalised else 'before'} Ke {scaled:6.3f} BL*Ts {bandwidth:.2e}"
            log(text)


# Detector gain of every decision rule on every payload
def section_rules():
    log("Detector gain Ke of each decision rule on each payload at its operating point")
    log("  rule                payloads " + " ".join(f"{name:>7s}" for name in NAMES))
    for kind in fm.DETECTORS:
        for name, hierarchical in RULES:
            values = [gain(payload, rule_of(name, hierarchical), kind, esn0, count=100000)
                      for payload, esn0 in OPERATING_POINT.items()]
            log(f"  {kind} {rule_name(name, hierarchical):18s}         "
                + " ".join(f"{value:7.3f}" for value in values))


def closed_loop(payload, esn0, kind, shift, rule, trials, length, seed, coast_from=None,
                phase_noise=1e-6, freq=2e-4):
    """Phase errors (radians) of trials of the loop at the default gains. The
    error is zero from coast_from over the pilots and the window."""
    source = fm.NoiseSource(seed)
    table = fm.points(payload)
    labels = source.integers(trials * length, len(table)).reshape(trials, length)
    noise = fm.awgn(source, trials * length, esn0).reshape(trials, length)
    walk = np.cumsum(np.sqrt(phase_noise) * source.gaussian(trials * length).reshape(trials, length),
                     axis=1)
    offset = 2 * np.pi * freq * (2 * source.uniform(trials) - 1)
    theta = (2 * np.pi * source.uniform(trials)[:, None] + offset[:, None] * np.arange(length)
             + walk)
    received = table[labels] * np.exp(1j * theta) + noise
    start_locked = coast_from is not None
    phase = theta[:, 0].copy() if start_locked else np.zeros(trials)
    integrator = offset.copy() if start_locked else np.zeros(trials)
    queue = np.zeros((fm.LOOP_DELAY + 1, trials))
    errors = np.zeros((trials, length))
    for n in range(length):
        applied = queue[n % (fm.LOOP_DELAY + 1)] * 2.0**-shift
        integrator += BETA * applied
        phase += ALPHA * applied + integrator
        errors[:, n] = theta[:, n] - phase
        w = received[:, n] * np.exp(-1j * phase)
        if start_locked and coast_from <= n < coast_from + COAST_END:
            queue[n % (fm.LOOP_DELAY + 1)] = 0.0
        else:
            queue[n % (fm.LOOP_DELAY + 1)] = fm.detector(w, rule(w), kind)
    return errors


# Phase built up over the pilots and the classification window
def section_coast(offset, trials):
    log(f"Coast over positions 0 to 165 after 3,000 tracked symbols, {trials} trials, "
        f"operating points + {offset:.0f} dB, 1e-6 rad^2 phase noise a symbol")
    settle = 3000
    for payload, point in OPERATING_POINT.items():
        period = np.pi / 4 if payload == "8PSK" else np.pi / 2
        for kind in fm.DETECTORS:
            for normalised in (False, True):
                shift = shift_of(kind, normalised)
                if normalised and shift == 0:
                    continue
                errors = closed_loop(payload, point + offset, kind, shift, rule_of(payload), trials,
                                     settle + COAST_END, 3, coast_from=settle)
                wrapped = np.rad2deg(fm.wrap(errors, period))
                track = wrapped[:, settle - 1000:settle]
                window = wrapped[:, settle + PILOTS:settle + COAST_END]
                end = wrapped[:, settle + COAST_END - 1]
                log(f"  {point + offset:4.0f} dB {payload:6s} {kind} >> {shift}: tracking rms "
                    f"{np.sqrt(np.mean(track**2)):5.2f}, window rms {np.sqrt(np.mean(window**2)):5.2f}, "
                    f"at 165 rms {np.sqrt(np.mean(end**2)):5.2f} largest {np.abs(end).max():5.2f} deg")


# Pull-in from a random phase with one rule for an unknown payload
def section_pullin(offset, trials):
    log(f"Pull-in over 3,000 symbols from a random phase, {trials} trials, operating points + "
        f"{offset:.0f} dB, mean |error| over the last 500 symbols modulo the symmetry")
    length = 3000
    cases = [(kind, kind, "QPSK", False) for kind in fm.DETECTORS]
    cases += [(kind, kind, "64QAM", True) for kind in SIGN_DETECTORS]
    cases += [(kind, "e3", "QPSK", False) for kind in SIGN_DETECTORS]
    for payload, point in OPERATING_POINT.items():
        for kind, used, name, hierarchical in cases:
            shift = NORMALISE_SHIFT if used in SIGN_DETECTORS and hierarchical else 0
            errors = closed_loop(payload, point + offset, used, shift, rule_of(name, hierarchical),
                                 trials, length, 4)
            period = np.pi / 4 if payload == "8PSK" else np.pi / 2
            final = np.abs(np.rad2deg(fm.wrap(errors[:, -500:], period))).mean(axis=1)
            log(f"  {point + offset:4.0f} dB {payload:6s} {kind} as {used} with the "
                f"{rule_name(name, hierarchical)} decision: median {np.median(final):5.2f} deg, "
                f"within 3 deg {np.mean(final < 3) * 100:5.1f} %, beyond 10 deg "
                f"{np.mean(final > 10) * 100:5.1f} %")


# Rest of a frame decided with a constellation other than the payload's
def section_stale(trials):
    log(f"Positions 166 to 1,475 decided with the stored constellation after an ambiguous or "
        f"wrong verdict, from 0 degrees, {trials} trials, locked loop at the default gains")
    cases = (("16QAM", "64QAM", 23.0), ("QPSK", "16QAM", 17.0), ("QPSK", "64QAM", 23.0),
             ("64QAM", "16QAM", 17.0), ("64QAM", "QPSK", 10.0))
    length = fm.PAYLOAD_LENGTH + PILOTS - COAST_END
    for stored, payload, esn0 in cases:
        for kind in fm.DETECTORS:
            errors = closed_loop(payload, esn0, kind, shift_of(kind, True), rule_of(stored), trials,
                                 length, 8, coast_from=length)
            end = np.rad2deg(fm.wrap(errors[:, -1], np.pi / 2))
            log(f"  {payload:6s} at {esn0:4.0f} dB decided as {stored:6s} {kind}: end rms "
                f"{np.sqrt(np.mean(end**2)):5.2f}, largest {np.abs(end).max():5.2f} deg, beyond the "
                f"first 64-QAM step (7.7 deg) {np.mean(np.abs(end) > 7.7) * 100:5.1f} %")


# Frames of a top-level run from the model's symbol trace
def section_run(run_dir):
    trace = os.path.join(run_dir, "symbols.txt")
    rows = np.loadtxt(trace, dtype=np.int64, comments="#", ndmin=2)
    verdicts = [line.split() for line in open(os.path.join(run_dir, "verdicts.log"))
                if not line.startswith("#")]
    quadrant_of_label = np.array([0, 1, 3, 2])
    log(f"Frames of {run_dir}: phase error from the pilots, and from the fourth power over "
        "positions 102 to 165 and 1,176 to 1,475 (eighth power for 8PSK payloads)")
    for channel in sorted(set(rows[:, 0])):
        data = rows[rows[:, 0] == channel]
        symbols = data[:, 8] + 1j * data[:, 9]
        starts = np.where((data[:, 3] == 0) & (data[:, 1] == 1))[0]
        log(f"  channel {channel}")
        for number, start in enumerate(starts):
            if start + fm.PAYLOAD_LENGTH + PILOTS > len(data):
                break
            points = np.exp(1j * np.deg2rad(45 + 90 * quadrant_of_label[data[start:start + PILOTS, 4]]))
            pilot = np.rad2deg(np.angle(np.sum(symbols[start:start + PILOTS] * np.conj(points))))
            window = symbols[start + 102:start + COAST_END]
            tail = symbols[start + 1176:start + 1476]
            payload = data[start + COAST_END:start + 1476]
            decision = NAMES[payload[0, 7]] if payload[0, 6] else "QPSK (none known)"
            order = 8 if decision == "8PSK" else 4
            log(f"    frame {number}: pilots {pilot:7.2f}, window end "
                f"{np.rad2deg(np.angle(-np.sum(window**4))) / 4:6.2f}, payload end "
                f"{np.rad2deg(np.angle((-1 if order == 4 else 1) * np.sum(tail**order))) / order:6.2f} deg, decided {decision}, "
                f"phase lock {payload[:, 11].mean() * 100:5.1f} %")
        calls = ["ambiguous" if v[5] == "1" else NAMES[int(v[4])] for v in verdicts
                 if int(v[0]) == channel]
        log(f"    verdicts: {' '.join(calls)}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("section", choices=("gains", "rules", "coast", "pullin", "stale", "run"))
    parser.add_argument("--offset", type=float, default=0.0, help="Es/N0 above the operating points")
    parser.add_argument("--trials", type=int, default=400)
    parser.add_argument("--run", help="top-level run directory with symbols.txt")
    args = parser.parse_args()
    if args.section == "gains":
        section_gains(args.offset)
    elif args.section == "rules":
        section_rules()
    elif args.section == "coast":
        section_coast(args.offset, args.trials)
    elif args.section == "pullin":
        section_pullin(args.offset, args.trials)
    elif args.section == "stale":
        section_stale(args.trials)
    else:
        if not args.run:
            log("detector_study: FAILED: the run section needs --run")
            return 2
        section_run(args.run)
    return 0


if __name__ == "__main__":
    sys.exit(main())
