# Classifier confusion matrix on the bit-accurate model
import argparse
import math
import sys

import numpy as np

import analysis
import classifier as cl
import float_model as fm

# Worst correct share over each row's Es/N0 points, from the parameter chapter
CHAPTER_SHARES = {
    ("QPSK", 1.0): 0.9935, ("QPSK", 2.0): 0.9640,
    ("8PSK", 1.0): 1.0000, ("8PSK", 2.0): 0.9905,
    ("16QAM", 1.0): 0.9995, ("16QAM", 2.0): 0.9890,
    ("64QAM", 1.0): 0.9980, ("64QAM", 2.0): 0.9845,
}
CHAPTER_FRAMES = 2000
SIGNAL_UNIT = 4096

# Windows of noise alone, drawn as in the ambiguity study: unit power and the
# power of a QPSK payload at -5 dB under the gain of a clean signal
NOISE_SETS = ((1.0, 4100), (1.0 + 10 ** 0.5, 4101))


def log(text):
    print(text, flush=True)


def draw_windows(name, es_n0_db, jitter_deg, frames, seed):
    """Derotated windows as the study draws them, before the classifier's
    turn: unit-energy points, noise and a residual phase held per frame."""
    source = fm.NoiseSource(seed)
    table = fm.points(name)
    labels = source.integers(frames * cl.WINDOW, len(table)).reshape(frames, cl.WINDOW)
    noise = fm.awgn(source, frames * cl.WINDOW, es_n0_db).reshape(frames, cl.WINDOW)
    residual = np.deg2rad(jitter_deg) * source.gaussian(frames)
    return (table[labels] + noise) * np.exp(1j * residual[:, None])


def noise_windows(frames, power, seed):
    source = fm.NoiseSource(seed)
    return source.complex_noise(frames * cl.WINDOW, power).reshape(frames, cl.WINDOW)


def float_verdicts(windows):
    turned = windows * np.exp(1j * np.deg2rad(fm.CLASS_OFFSET_DEG))
    sums = np.zeros((4, len(windows)))
    squares = np.zeros((4, len(windows)))
    for index, candidate in enumerate(fm.CONSTELLATIONS):
        e = fm.detector(turned, fm.decide_full(turned, candidate), "e3")
        sums[index] = e.sum(axis=1)
        squares[index] = (e * e).sum(axis=1)
    return np.array([fm.classify(sums[:, f], squares[:, f], ceilings=fm.CLASS_CEILINGS)
                     for f in range(len(windows))])


def exact_verdicts(windows):
    words_i = np.clip(np.round(windows.real * SIGNAL_UNIT), -32768, 32767).astype(np.int64)
    words_q = np.clip(np.round(windows.imag * SIGNAL_UNIT), -32768, 32767).astype(np.int64)
    sums, squares = cl.window_sums(words_i, words_q)
    verdicts = []
    for f in range(len(windows)):
        winner = cl.confirmed_verdict(sums[:, f], squares[:, f])
        verdicts.append(-1 if winner is None else winner)
    return np.array(verdicts)


def tolerance(share, frames):
    """Three standard deviations of the difference of two drawn shares."""
    p = min(max(share, 0.002), 0.998)
    return 3 * math.sqrt(p * (1 - p) / frames + p * (1 - p) / CHAPTER_FRAMES)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--frames", type=int, default=2000, help="frames per point")
    args = parser.parse_args()
    log(f"confusion: bit-accurate classifier, {args.frames} frames per point, "
        f"W {cl.WINDOW}, seeds of the classifier study")

    failures = 0
    disagreements = 0
    rows = {}
    for truth, points in analysis.CLASSIFIER_POINTS.items():
        index = fm.CONSTELLATIONS.index(truth)
        for jitter in analysis.JITTERS_DEG:
            for es_n0 in points:
                seed = 1000 + int(es_n0 * 10) + 7 * index
                windows = draw_windows(truth, es_n0, jitter, args.frames, seed)
                exact = exact_verdicts(windows)
                reference = float_verdicts(windows)
                differing = int(np.sum(exact != reference))
                disagreements += differing
                spread = np.bincount(exact + 1, minlength=5) / len(exact)
                share = float(np.mean(exact == index))
                ambiguous = float(np.mean(exact < 0))
                limit = CHAPTER_SHARES[(truth, jitter)]
                low = limit - tolerance(limit, args.frames)
                verdict = "ok" if share >= low else "LOW"
                failures += verdict != "ok"
                row = rows.setdefault((truth, jitter), np.zeros(5))
                row += np.bincount(exact + 1, minlength=5)
                log(f"  {truth:6s} {es_n0:5.1f} dB  {jitter:3.1f} deg  correct {100 * share:6.2f} %  "
                    f"(chapter {100 * limit:6.2f} %, lowest accepted {100 * low:6.2f} %)  "
                    "none/QPSK/8PSK/16QAM/64QAM "
                    + " ".join(f"{100 * v:5.1f}" for v in spread)
                    + f"  {differing} verdicts differ from real arithmetic  {verdict}"
                    + f"  ambiguous {100 * ambiguous:.2f} %")

    # Print the matrix per residual over all points
    for jitter in analysis.JITTERS_DEG:
        log(f"confusion: {jitter:.0f} degree rms, all points, rows sent, columns called "
            "(none QPSK 8PSK 16QAM 64QAM), per cent")
        for truth in analysis.CLASSIFIER_POINTS:
            row = rows[(truth, jitter)]
            log(f"  {truth:6s} " + " ".join(f"{100 * v / row.sum():6.2f}" for v in row))

    # Report the ambiguous share of windows without a constellation, which has no limit
    for power, seed in NOISE_SETS:
        exact = exact_verdicts(noise_windows(args.frames, power, seed))
        log(f"confusion: noise at power {power:.2f}, ambiguous {100 * np.mean(exact < 0):.2f} %")
    total = sum(len(p) for p in analysis.CLASSIFIER_POINTS.values()) * len(analysis.JITTERS_DEG)
    log(f"confusion: {disagreements} of {total * args.frames} verdicts differ from real arithmetic")
    if failures:
        log(f"confusion: {failures} points below the parameter chapter's share")
        log("TEST FAILED")
        return 1
    log("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
