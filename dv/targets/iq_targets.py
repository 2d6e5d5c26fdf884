# Accuracy targets of the I/Q imbalance corrector
import argparse
import sys
import time
from collections import namedtuple
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))
import float_model as fm  # noqa: E402
import loop_targets as lt  # noqa: E402
from verdicts import db, finish, verdict  # noqa: E402

SEED = 2032
GAIN_IMBALANCE_DB = 1.0
PHASE_IMBALANCE_DEG = 5.0
POINTS = (("QPSK", 10.0), ("16QAM", 17.0), ("64QAM", 23.0))
BOUND_POINTS = ("QPSK", "16QAM")
DETECTOR = "e1"
RATE = 0
RUNS = 64
START_DEG = 10.0

# Carrier of the imbalanced runs, a residual frequency error of half a
# handoff step and a slow phase walk
FREQ_OFFSET = 1.5e-5
PHASE_NOISE = 1e-8

# Residual image after the convergence frames
CONVERGENCE_FRAMES = 32
RESIDUAL_LIMIT_DB = -35.0

# Phase error and SNR at 64-QAM over the frames after convergence
MEASURE_FRAMES = 16
IMBALANCE_LIMIT_DB = 0.5

# Corrector on against off without imbalance, and the bound of target (b)
ENABLE_LIMIT_DB = 0.1
BOUND_LIMIT_DB = 1.0
SETTLE = 5000

# Convergence study at every rate code
STUDY_SEED = 4178
STUDY_RUNS = 16
STUDY_FRAMES = 320
STUDY_TAIL = 64
RATES = (0, 1, 2, 3)

# Stability of the update at high Es/N0
HIGH_SEED = 4179
HIGH_POINTS = ("QPSK", "16QAM")
HIGH_ES_N0_DB = (30.0, 33.0, 36.0, 40.0)
HIGH_RATES = (0, 3)
HIGH_FRAMES = 96
HIGH_TAIL = 32

# Runs of one point share their symbols and noise and differ in these
Variant = namedtuple("Variant", "imbalanced moving enabled")
CORRECTED = Variant(True, True, True)
PLAIN_OFF = Variant(False, False, False)
PLAIN_ON = Variant(False, False, True)
MOVING_PLAIN_ON = Variant(False, True, True)
UNCORRECTED = Variant(True, True, False)


def log(text):
    print(f"iq: {text}", flush=True)


def frame_rows(source, name, rows, frames):
    _, symbols = fm.frame_symbols(source, rows * frames, name)
    return symbols.reshape(rows, frames * fm.FRAME_LENGTH)


def loop_gains(name, es_n0_db):
    """Gains of target (b), BL*Ts nearest 1e-3 at a damping near 0.707."""
    ke, _ = fm.detector_gain(name, DETECTOR, es_n0_db, count=1000000, seed=21)
    gains = lt.choose_gains(ke, lt.VARIANCE_DAMPING, lt.VARIANCE_DAMPING_RANGE)
    log(f"{name} at {es_n0_db:.0f} dB with {DETECTOR}: Ke {ke:.3f}, alpha 0x{gains['alpha_byte']:02x}, "
        f"beta 0x{gains['beta_byte']:02x}, BL*Ts {gains['bandwidth']:.4e}, damping {gains['damping']:.3f}")
    return gains


def loop_frame(mu, nu, theta, estimate):
    """The pair as the loop sees it in each frame, turned by the mean phase error."""
    rows, count = estimate.shape
    frames = count // fm.FRAME_LENGTH
    turn = np.exp(1j * (theta - estimate))[:, :frames * fm.FRAME_LENGTH]
    turn = np.angle(turn.reshape(rows, frames, fm.FRAME_LENGTH).mean(axis=2))
    return mu[:, None] * np.exp(1j * turn), nu[:, None] * np.exp(1j * turn)


def residuals(mu, nu, theta, result):
    """Residual image per run and frame in the loop's frame."""
    mu_loop, nu_loop = loop_frame(mu, nu, theta, result["estimate"])
    return fm.image_ratio(mu_loop, nu_loop, result["coefficients"][:, :mu_loop.shape[1]])


def mean_db(values):
    """Mean in dB and its two standard errors, from the spread over runs."""
    mean = values.mean()
    spread = 2 * values.std() / np.sqrt(len(values))
    return db(mean), db(1 + spread / mean)


def paired_db(test, reference):
    """Ratio of two means in dB and two standard errors of the run-by-run difference."""
    spread = 2 * np.std(db(test) - db(reference)) / np.sqrt(len(test))
    return db(test.mean() / reference.mean()), spread


# Carriers of one point, every variant on the same symbols and noise
def carriers(index, name, es_n0_db, variants, frames):
    source = fm.NoiseSource(SEED + index)
    symbols = frame_rows(source, name, RUNS, frames)
    phases = np.deg2rad(START_DEG) * (2 * source.uniform(RUNS) - 1)
    mu, nu = fm.imbalance(GAIN_IMBALANCE_DB, PHASE_IMBALANCE_DEG)
    rows = []
    for variant in variants:
        pair = (mu, nu) if variant.imbalanced else (1.0, 0.0)
        received, theta = fm.impaired_carrier(fm.NoiseSource(SEED + 100 + index), symbols, es_n0_db, phases,
                                              FREQ_OFFSET if variant.moving else 0.0,
                                              PHASE_NOISE if variant.moving else 0.0, *pair)
        rows.append((received, theta, np.full(RUNS, pair[0], dtype=complex),
                     np.full(RUNS, pair[1], dtype=complex)))
    return rows


def run_point(index, name, es_n0_db, gains, variants, frames, hierarchical=False):
    """Run every variant of a point in one loop and split the rows again."""
    rows = carriers(index, name, es_n0_db, variants, frames)
    received = np.concatenate([row[0] for row in rows])
    enable = np.concatenate([np.full(RUNS, variant.enabled) for variant in variants])
    started = time.time()
    result = fm.run_corrected_loop(received, name, DETECTOR, gains["alpha"], gains["beta"], enable, RATE,
                                   hierarchical=hierarchical, report=log)
    log(f"  {len(received)} runs of {received.shape[1]} symbols in {time.time() - started:.0f} s")
    split = []
    for number, (_, theta, mu, nu) in enumerate(rows):
        span = slice(number * RUNS, (number + 1) * RUNS)
        split.append({"theta": theta, "mu": mu, "nu": nu,
                      **{key: value[span] for key, value in result.items()}})
    return split


def judge_residual(label, run, limit=RESIDUAL_LIMIT_DB, judged=True):
    ratio = residuals(run["mu"], run["nu"], run["theta"], run)[:, CONVERGENCE_FRAMES - 1]
    value, spread = mean_db(ratio)
    passed = value <= limit
    clamps = int(run["clamped"].sum())
    limited = int(run["limited"].sum())
    steps = int(run["steps"].sum())
    outcome = verdict(passed) if judged else f"{verdict(passed).lower()}, for information"
    log(f"  {label}: residual image after {CONVERGENCE_FRAMES} frames {value:.2f} dB (+{spread:.2f} dB at 2 "
        f"sigma, worst run {db(ratio.max()):.2f} dB), limit {limit:.0f} dB, margin {limit - value:.2f} dB: "
        f"{outcome}")
    log(f"    phase lock in {100 * run['locked'][:, :CONVERGENCE_FRAMES].mean():.1f} % of the symbols, "
        f"{limited} increments at the limit of {fm.IQ_INCREMENT_LIMIT}, {clamps} coefficient clamps, "
        f"{steps} pilot steps")
    return int(judged and not passed)


def window_variance(run, first, last):
    """Phase-error variance per run about its mean over a symbol range."""
    error = fm.wrap(run["theta"] - run["estimate"])[:, first:last]
    return np.var(error, axis=1)


def window_noise(run, first_frame, last_frame):
    return run["noise"][:, first_frame:last_frame].mean(axis=1)


def targets():
    log(f"imbalance {GAIN_IMBALANCE_DB} dB and {PHASE_IMBALANCE_DEG} deg, detector {DETECTOR}, rate code {RATE}, "
        f"{RUNS} runs per case")
    mu, nu = fm.imbalance(GAIN_IMBALANCE_DB, PHASE_IMBALANCE_DEG)
    log(f"mu {mu.real:.6f}{mu.imag:+.6f}j, nu {nu.real:.6f}{nu.imag:+.6f}j, image without correction "
        f"{db(fm.image_ratio(mu, nu, 0.0)):.2f} dB")
    log(f"imbalanced carriers turn by {FREQ_OFFSET:.1e} cycle per symbol with a phase walk of "
        f"{PHASE_NOISE:.0e} rad^2 per symbol, the carriers of the bound check do neither")
    log(f"every figure is a mean over {RUNS} runs with two standard errors from their spread, which must stay "
        f"well inside its margin")
    failures = 0
    convergence_end = CONVERGENCE_FRAMES * fm.FRAME_LENGTH
    for index, (name, es_n0_db) in enumerate(POINTS):
        log(f"{name} at {es_n0_db:.0f} dB")
        gains = loop_gains(name, es_n0_db)
        if name in BOUND_POINTS:
            # Imbalanced with the corrector, then balanced with it off and on
            frames = CONVERGENCE_FRAMES + MEASURE_FRAMES
            imbalanced, plain_off, plain_on = run_point(index, name, es_n0_db, gains,
                                                        (CORRECTED, PLAIN_OFF, PLAIN_ON), frames)
            failures += judge_residual(f"{name} {es_n0_db:.0f} dB", imbalanced)

            # Corrector on against off, and the bound of target (b)
            count = plain_on["estimate"].shape[1]
            on = np.mean(fm.wrap(plain_on["theta"] - plain_on["estimate"])[:, SETTLE:] ** 2, axis=1)
            off = np.mean(fm.wrap(plain_off["theta"] - plain_off["estimate"])[:, SETTLE:] ** 2, axis=1)
            difference, spread = paired_db(on, off)
            passed = abs(difference) <= ENABLE_LIMIT_DB
            failures += not passed
            log(f"  without imbalance, corrector on {on.mean():.4e} rad^2 against off {off.mean():.4e} rad^2 "
                f"({RUNS} runs of {count - SETTLE} symbols after {SETTLE}): {difference:+.4f} dB "
                f"(+-{spread:.4f} dB at 2 sigma), limit +-{ENABLE_LIMIT_DB} dB, margin "
                f"{ENABLE_LIMIT_DB - abs(difference):.3f} dB: {verdict(passed)}")
            bound = lt.BL_TS / 10 ** (es_n0_db / 10)
            to_bound, bound_spread = mean_db(on / bound)
            passed = abs(to_bound) <= BOUND_LIMIT_DB
            failures += not passed
            log(f"  without imbalance, corrector on against the bound BL*Ts/(Es/N0) {bound:.4e} rad^2: "
                f"{to_bound:+.3f} dB (+-{bound_spread:.3f} dB at 2 sigma), limit +-{BOUND_LIMIT_DB} dB, margin "
                f"{BOUND_LIMIT_DB - abs(to_bound):.3f} dB: {verdict(passed)}")
            rms = np.sqrt(np.mean(np.abs(plain_on["coefficients"][:, 4:]) ** 2)) / fm.IQ_UNIT
            log(f"    coefficient of the balanced carrier {rms:.1f} units of 2^-14 rms from frame 4 on, "
                f"for information")
            continue

        # Imbalanced with the corrector, balanced with it, imbalanced without it
        frames = CONVERGENCE_FRAMES + MEASURE_FRAMES
        imbalanced, plain, uncorrected = run_point(index, name, es_n0_db, gains,
                                                   (CORRECTED, MOVING_PLAIN_ON, UNCORRECTED), frames)
        failures += judge_residual(f"{name} {es_n0_db:.0f} dB", imbalanced)
        variances = {label: window_variance(run, convergence_end, frames * fm.FRAME_LENGTH)
                     for label, run in (("imbalanced", imbalanced), ("plain", plain),
                                        ("uncorrected", uncorrected))}
        noise = {label: window_noise(run, CONVERGENCE_FRAMES, frames)
                 for label, run in (("imbalanced", imbalanced), ("plain", plain), ("uncorrected", uncorrected))}
        window = f"frames {CONVERGENCE_FRAMES} to {frames - 1} of {RUNS} runs"
        difference, spread = paired_db(variances["imbalanced"], variances["plain"])
        passed = abs(difference) <= IMBALANCE_LIMIT_DB
        failures += not passed
        log(f"  phase-error variance with imbalance and corrector {variances['imbalanced'].mean():.4e} rad^2 "
            f"against {variances['plain'].mean():.4e} rad^2 without imbalance ({window}): {difference:+.3f} dB "
            f"(+-{spread:.3f} dB at 2 sigma), limit +-{IMBALANCE_LIMIT_DB} dB, margin "
            f"{IMBALANCE_LIMIT_DB - abs(difference):.3f} dB: {verdict(passed)}")
        difference, spread = paired_db(noise["plain"], noise["imbalanced"])
        passed = abs(difference) <= IMBALANCE_LIMIT_DB
        failures += not passed
        log(f"  SNR from the decision error with imbalance and corrector {-db(noise['imbalanced'].mean()):.2f} dB "
            f"against {-db(noise['plain'].mean()):.2f} dB without imbalance: {difference:+.3f} dB "
            f"(+-{spread:.3f} dB at 2 sigma), limit +-{IMBALANCE_LIMIT_DB} dB, margin "
            f"{IMBALANCE_LIMIT_DB - abs(difference):.3f} dB: {verdict(passed)}")
        log(f"    without the corrector: phase-error variance "
            f"{db(variances['uncorrected'].mean() / variances['plain'].mean()):+.2f} dB and SNR "
            f"{db(noise['plain'].mean() / noise['uncorrected'].mean()):+.2f} dB against no imbalance, "
            f"for information")

    # Hierarchical decisions, which reach phase lock at 16-QAM despite the image
    log("16QAM at 17 dB with hierarchical decisions, for information")
    gains = loop_gains("16QAM", 17.0)
    (hierarchical,) = run_point(1, "16QAM", 17.0, gains, (CORRECTED,), CONVERGENCE_FRAMES, hierarchical=True)
    judge_residual("16QAM 17 dB, hierarchical", hierarchical, judged=False)

    return finish(failures, log)


def study():
    mu, nu = fm.imbalance(GAIN_IMBALANCE_DB, PHASE_IMBALANCE_DEG)
    log(f"convergence at every rate code, {STUDY_RUNS} runs of {STUDY_FRAMES} frames per code, imbalance "
        f"{GAIN_IMBALANCE_DB} dB and {PHASE_IMBALANCE_DEG} deg, steady state over the last {STUDY_TAIL} frames")
    for index, (name, es_n0_db) in enumerate(POINTS):
        gains = loop_gains(name, es_n0_db)
        rows = len(RATES) * STUDY_RUNS
        source = fm.NoiseSource(STUDY_SEED + index)
        symbols = frame_rows(source, name, rows, STUDY_FRAMES)
        phases = np.deg2rad(START_DEG) * (2 * source.uniform(rows) - 1)
        received, theta = fm.impaired_carrier(source, symbols, es_n0_db, phases, FREQ_OFFSET, PHASE_NOISE,
                                              mu, nu)
        rates = np.repeat(RATES, STUDY_RUNS)
        for hierarchical in ((False, True) if name != "QPSK" else (False,)):
            log(f"{name} at {es_n0_db:.0f} dB, {'hierarchical' if hierarchical else 'full'} decisions")
            result = fm.run_corrected_loop(received, name, DETECTOR, gains["alpha"], gains["beta"], True, rates,
                                           hierarchical=hierarchical, report=log)
            ratio = residuals(np.full(rows, mu), np.full(rows, nu), theta, result)
            for rate in RATES:
                mean = db(ratio[rates == rate].mean(axis=0))
                above = np.nonzero(mean > RESIDUAL_LIMIT_DB)[0]
                passing = "never" if len(above) and above[-1] == STUDY_FRAMES - 1 else \
                    f"after {above[-1] + 2 if len(above) else 1} frames"
                log(f"  rate code {rate}: at or below {RESIDUAL_LIMIT_DB:.0f} dB {passing}, "
                    f"{mean[7]:.1f}, {mean[15]:.1f}, {mean[31]:.1f} and {mean[63]:.1f} dB after 8, 16, 32 and 64 "
                    f"frames, steady state {db(ratio[rates == rate][:, -STUDY_TAIL:].mean()):.1f} dB, "
                    f"phase lock in {100 * result['locked'][rates == rate].mean():.1f} % of the symbols")


def high():
    mu, nu = fm.imbalance(GAIN_IMBALANCE_DB, PHASE_IMBALANCE_DEG)
    log(f"rate codes {' and '.join(map(str, HIGH_RATES))} at high Es/N0, {STUDY_RUNS} runs of {HIGH_FRAMES} "
        f"frames per code, full decisions, steady state and increments over the last {HIGH_TAIL} frames")
    rates = np.repeat(HIGH_RATES, STUDY_RUNS)
    rows = len(rates)
    for index, name in enumerate(HIGH_POINTS):
        for es_n0_db in HIGH_ES_N0_DB:
            gains = loop_gains(name, es_n0_db)
            source = fm.NoiseSource(HIGH_SEED + index)
            symbols = frame_rows(source, name, rows, HIGH_FRAMES)
            phases = np.deg2rad(START_DEG) * (2 * source.uniform(rows) - 1)
            received, theta = fm.impaired_carrier(source, symbols, es_n0_db, phases, FREQ_OFFSET, PHASE_NOISE,
                                                  mu, nu)
            log(f"{name} at {es_n0_db:.0f} dB")
            result = fm.run_corrected_loop(received, name, DETECTOR, gains["alpha"], gains["beta"], True, rates,
                                           report=log)
            ratio = residuals(np.full(rows, mu), np.full(rows, nu), theta, result)

            # Find the increments at the clamp from the change of w per frame. An unclamped
            # increment is a multiple of 1/32 unit, so the margin only absorbs the rounding of w.
            increments = np.diff(result["coefficients"], axis=1) / fm.IQ_UNIT
            edge = fm.IQ_INCREMENT_LIMIT - 1 / 64
            at_clamp = (np.abs(increments.real) > edge) | (np.abs(increments.imag) > edge)
            for rate in HIGH_RATES:
                chosen = rates == rate
                tail = ratio[chosen][:, -HIGH_TAIL:]
                log(f"  rate code {rate}: {db(ratio[chosen][:, CONVERGENCE_FRAMES - 1].mean()):.1f} dB after "
                    f"{CONVERGENCE_FRAMES} frames, steady state {db(tail.mean()):.1f} dB (worst run "
                    f"{db(tail.mean(axis=1).max()):.1f} dB), increment at the clamp in "
                    f"{100 * at_clamp[chosen][:, -HIGH_TAIL:].mean():.1f} % of the frames, "
                    f"{int(result['limited'][chosen].sum())} increments at the limit over the whole run")


def main():
    parser = argparse.ArgumentParser(description="Accuracy targets of the I/Q imbalance corrector")
    parser.add_argument("step", choices=("check", "study", "high"), nargs="?", default="check")
    args = parser.parse_args()
    if args.step == "study":
        study()
        return 0
    if args.step == "high":
        high()
        return 0
    return targets()


if __name__ == "__main__":
    sys.exit(main())
