# Accuracy targets of the floating-point model
import argparse
import sys

import numpy as np

import float_model as fm

BL_TS = 1e-3
DAMPING = 1 / np.sqrt(2)
VARIANCE_LIMIT_DB = 1.0
LOCK_SHARE = 0.95
LOCK_TRIALS = 1000
LOCK_ES_N0_DB = 20.0
LOCK_THRESHOLD_DEG = 5.0

# Operating points of the variance target, from the thesis section 2.5
VARIANCE_POINTS = (("QPSK", 10.0), ("16QAM", 17.0))


def log(text):
    print(text, flush=True)


def batch_loop(received, name, kind, alpha, beta, hierarchical=False):
    """Loop over independent rows, returning the estimate per symbol."""
    trials, count = received.shape
    estimate = np.zeros((trials, count))
    history = np.zeros((fm.LOOP_DELAY + 1, trials))
    phase = np.zeros(trials)
    freq = np.zeros(trials)
    for n in range(count):
        estimate[:, n] = phase
        w = received[:, n] * np.exp(-1j * phase)
        history[n % (fm.LOOP_DELAY + 1)] = fm.detector(w, fm.decide(w, name, hierarchical), kind)
        if n >= fm.LOOP_DELAY:
            applied = history[(n - fm.LOOP_DELAY) % (fm.LOOP_DELAY + 1)]
            freq += beta * applied
            phase += alpha * applied + freq
    return estimate


def steady_variance(name, es_n0_db, kind, alpha, beta, seed, rows, length, settle):
    source = fm.NoiseSource(seed)
    table = fm.points(name)
    labels = source.integers(rows * length, len(table)).reshape(rows, length)
    noise = fm.awgn(source, rows * length, es_n0_db).reshape(rows, length)
    received = table[labels] + noise
    estimate = batch_loop(received, name, kind, alpha, beta)
    error = fm.wrap(-estimate[:, settle:], np.pi / 2)
    return float(np.mean(error**2))


# Target (b), float half
def variance_target(kind, rows, length, quantized, checked):
    failures = 0
    for name, es_n0_db in VARIANCE_POINTS:
        ke, _ = fm.detector_gain(name, kind, es_n0_db, count=1000000, seed=21)
        alpha, beta = fm.loop_gains(BL_TS, DAMPING, ke)
        label = "exact gains"
        if quantized:
            alpha_byte, alpha = fm.register_gain(alpha)
            beta_byte, beta = fm.register_gain(beta)
            label = f"register gains 0x{alpha_byte:02x} 0x{beta_byte:02x}"
        bl_actual = fm.noise_bandwidth(alpha, beta, ke)
        variance = steady_variance(name, es_n0_db, kind, alpha, beta, 100 + int(es_n0_db),
                                   rows, length, int(10 / BL_TS))
        bound = BL_TS / 10 ** (es_n0_db / 10)
        ratio = 10 * np.log10(variance / bound)
        verdict = "PASS" if abs(ratio) <= VARIANCE_LIMIT_DB else "FAIL"
        if quantized or not checked:
            verdict = "INFO, " + verdict
        elif verdict == "FAIL":
            failures += 1
        log(f"  (b) {name:5s} {es_n0_db:4.1f} dB {kind} {label}: Ke {ke:.3f}, loop BL*Ts "
            f"{bl_actual:.3e}, variance {variance:.3e} rad^2, bound {bound:.3e}, "
            f"ratio {ratio:+.2f} dB, limit +-{VARIANCE_LIMIT_DB} dB: {verdict}")
    return failures


# Target (c), float half
def lock_target(trials, design_hierarchical, kind="e3", seed=2024, quantized=False):
    """The loop gains are set for BL*Ts from the detector gain of full or of
    hierarchical decisions at the same Es/N0."""
    name = "16QAM"
    length = int(4 / BL_TS)
    limit = int(2 / BL_TS)
    ke, _ = fm.detector_gain(name, kind, LOCK_ES_N0_DB, count=1000000, seed=22,
                             hierarchical=design_hierarchical)
    alpha, beta = fm.loop_gains(BL_TS, DAMPING, ke)
    gains = "exact gains"
    if quantized:
        alpha_byte, alpha = fm.register_gain(alpha)
        beta_byte, beta = fm.register_gain(beta)
        gains = f"register gains 0x{alpha_byte:02x} 0x{beta_byte:02x}"
    source = fm.NoiseSource(seed)
    last = np.zeros(0, dtype=int)
    thetas = np.zeros(0)
    block = 250
    for start in range(0, trials, block):
        rows = min(block, trials - start)
        table = fm.points(name)
        labels = source.integers(rows * length, len(table)).reshape(rows, length)
        noise = fm.awgn(source, rows * length, LOCK_ES_N0_DB).reshape(rows, length)
        theta = 2 * np.pi * source.uniform(rows)
        estimate = batch_loop(table[labels] * np.exp(1j * theta)[:, None] + noise, name, kind,
                              alpha, beta, hierarchical=True)
        error = fm.wrap(theta[:, None] - estimate, np.pi / 2)
        outside = np.abs(error) >= np.deg2rad(LOCK_THRESHOLD_DEG)
        rows_last = np.where(outside.any(axis=1), length - np.argmax(outside[:, ::-1], axis=1), 0)
        last = np.concatenate((last, rows_last))
        thetas = np.concatenate((thetas, theta))
        log(f"  (c) trials {start + rows}/{trials} run")
    share = float(np.mean(last <= limit))
    verdict = "PASS" if share >= LOCK_SHARE else "FAIL"
    design = "hierarchical" if design_hierarchical else "full"
    shown = verdict if not (design_hierarchical or quantized) else "INFO, " + verdict
    log(f"  (c) 16QAM {LOCK_ES_N0_DB:.0f} dB {kind} hierarchical, {gains} from Ke {ke:.3f} of {design} decisions: "
        f"{100 * share:.1f} % locked within {limit} symbols (median {np.median(last):.0f}, "
        f"95th percentile {np.percentile(last, 95):.0f}), target {100 * LOCK_SHARE:.0f} %: {shown}")
    return 0 if verdict == "PASS" else 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--quick", action="store_true", help="fewer symbols and trials")
    args = parser.parse_args()
    rows = 8 if args.quick else 32
    length = 60000 if args.quick else 110000
    trials = 200 if args.quick else LOCK_TRIALS

    log(f"Float model targets at BL*Ts {BL_TS}, damping {DAMPING:.3f}, loop delay {fm.LOOP_DELAY}")
    if args.quick:
        log("  quick run: fewer symbols and trials than the targets ask for")
    failures = 0
    log("Target (b): steady-state phase-error variance against BL*Ts/(Es/N0)")
    failures += variance_target("e1", rows, length, quantized=False, checked=True)
    variance_target("e3", rows, length, quantized=False, checked=False)
    variance_target("e1", rows, length, quantized=True, checked=False)
    log("Target (c): 16-QAM lock time from a uniformly random phase")
    failures += lock_target(trials, design_hierarchical=False)
    lock_target(trials, design_hierarchical=True)
    lock_target(trials, design_hierarchical=False, quantized=True)
    if args.quick:
        log("TARGETS INCOMPLETE: quick run")
        return 1
    log("TARGETS PASSED" if failures == 0 else f"TARGETS FAILED: {failures} missed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
