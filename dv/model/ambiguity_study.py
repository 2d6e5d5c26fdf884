# Classifier ambiguity study
import argparse
import sys

import numpy as np

import analysis
import classifier as cl
import confusion
import float_model as fm

# Windows without an identifiable constellation
LOW_JITTER_DEG = 2.0
LOW_LEVELS_DB = (-5.0, 0.0, 5.0)
NOISE_SEED = 4100
LOW_SEED = 4200

# Floors swept on the winner's statistics, units of 1/256 log2
RANK_FLOORS = (0, 128, 256, 384, 512, 640, 768)
SUM_FLOORS = (1024, 1280, 1536, 1792, 2048)
MARGIN_FLOORS = (16, 32, 64, 128, 256)

# Ceiling on log2 of the winner's square sum, per candidate
CEILINGS = (3840, 3584, 3584, 3136)
CEILING_STEPS = (-64, -32, 0, 32, 64)

NO_VALUE = -(1 << 20)


def log(text):
    print(text, flush=True)


def noise_windows(frames, power, seed):
    """Complex Gaussian windows of the given mean power."""
    source = fm.NoiseSource(seed)
    return source.complex_noise(frames * cl.WINDOW, power).reshape(frames, cl.WINDOW)


def settle(windows):
    """Scale the windows to unit mean power, as a settled gain control does."""
    return windows / np.sqrt(np.mean(np.abs(windows) ** 2))


def measure(windows):
    """Present verdict of every window with the winner's rank R, log sum
    L(E), log square sum L(Q) and margin over the next eligible rank."""
    words_i = np.clip(np.round(windows.real * confusion.SIGNAL_UNIT), -32768, 32767).astype(np.int64)
    words_q = np.clip(np.round(windows.imag * confusion.SIGNAL_UNIT), -32768, 32767).astype(np.int64)
    sums, squares = cl.window_sums(words_i, words_q)
    frames = sums.shape[1]
    data = {name: np.full(frames, NO_VALUE, dtype=np.int64) for name in ("rank", "sum", "square", "margin")}
    data["winner"] = np.full(frames, -1, dtype=np.int64)
    for f in range(frames):
        winner = cl.verdict(sums[:, f], squares[:, f])
        if winner is None:
            continue
        ranks = cl.ranks(sums[:, f], squares[:, f])
        others = [r for k, r in enumerate(ranks) if r is not None and k != winner]
        data["winner"][f] = winner
        data["rank"][f] = ranks[winner]
        data["sum"][f] = cl.log_score(int(sums[winner, f]))
        data["square"][f] = cl.log_score(int(squares[winner, f]))
        data["margin"][f] = ranks[winner] - max(others) if others else -NO_VALUE
    return data


def kept(data, rule, value):
    """Windows whose winner survives the rule."""
    if rule == "square":
        ceiling = np.asarray(value)[np.maximum(data["winner"], 0)]
        return (data["winner"] >= 0) & (data["square"] <= ceiling)
    return (data["winner"] >= 0) & (data[rule] >= value)


def sweep(signals, empty, rule, values):
    """Worst loss of correct verdicts and the ambiguous share of every empty
    set for each setting of one rule."""
    log(f"ambiguity: {rule} rule")
    log("  setting                   worst correct lost         ambiguous: "
        + " / ".join(empty))
    for value in values:
        worst = (0.0, "none")
        for (truth, es_n0, jitter, gain), data in signals.items():
            correct = data["winner"] == fm.CONSTELLATIONS.index(truth)
            lost = float(np.mean(correct & ~kept(data, rule, value)))
            if lost > worst[0]:
                worst = (lost, f"{truth} {es_n0:.1f} dB {jitter:.0f} deg {gain}")
        shares = " / ".join(f"{100 * np.mean(~kept(data, rule, value)):5.1f}" for data in empty.values())
        log(f"  {str(value):24s}  {100 * worst[0]:5.2f} % ({worst[1]:24s})  {shares}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--frames", type=int, default=2000, help="windows per point")
    args = parser.parse_args()
    frames = args.frames
    log(f"ambiguity: bit-accurate classifier, {frames} windows per point, W {cl.WINDOW}")

    # Draw the study points, gain held and settled
    signals = {}
    for truth, points in analysis.CLASSIFIER_POINTS.items():
        index = fm.CONSTELLATIONS.index(truth)
        for jitter in analysis.JITTERS_DEG:
            for es_n0 in points:
                seed = 1000 + int(es_n0 * 10) + 7 * index
                windows = confusion.draw_windows(truth, es_n0, jitter, frames, seed)
                signals[(truth, es_n0, jitter, "held")] = measure(windows)
                signals[(truth, es_n0, jitter, "settled")] = measure(settle(windows))
        log(f"ambiguity: drew the {truth} points")

    # Draw noise and low-level QPSK windows
    empty = {}
    empty["noise 1"] = measure(noise_windows(frames, 1.0, NOISE_SEED))
    empty["noise 4.16"] = measure(noise_windows(frames, 1.0 + 10 ** 0.5, NOISE_SEED + 1))
    for level in LOW_LEVELS_DB:
        windows = confusion.draw_windows("QPSK", level, LOW_JITTER_DEG, frames, LOW_SEED + int(level * 10))
        empty[f"{level:+.0f} dB held"] = measure(windows)
        empty[f"{level:+.0f} dB settled"] = measure(settle(windows))
    log("ambiguity: drew the noise-only and low-level windows")

    # Show the winner's statistics on correct and empty windows
    log("ambiguity: winner statistics, 1/256 log2, minimum / 1 % / median / 99 % / maximum")
    for (truth, es_n0, jitter, gain), data in signals.items():
        if es_n0 != analysis.OPERATING_POINT[truth] or jitter != max(analysis.JITTERS_DEG):
            continue
        correct = data["winner"] == fm.CONSTELLATIONS.index(truth)
        for name in ("rank", "sum", "square", "margin"):
            values = np.percentile(data[name][correct], (0, 1, 50, 99, 100))
            log(f"  {truth:6s} {es_n0:4.1f} dB {jitter:.0f} deg {gain:7s} correct  {name:6s} "
                + " / ".join(f"{v:7.0f}" for v in values))
    for label, data in empty.items():
        won = data["winner"] >= 0
        for name in ("rank", "sum", "square"):
            values = np.percentile(data[name][won], (0, 1, 50, 99, 100))
            log(f"  {label:22s} with a winner  {name:6s} " + " / ".join(f"{v:7.0f}" for v in values))

    # Find the largest square sum of a correct window per candidate
    for index, truth in enumerate(fm.CONSTELLATIONS):
        worst, key = max((int(data["square"][data["winner"] == index].max()), key)
                         for key, data in signals.items() if key[0] == truth)
        log(f"ambiguity: {truth} correct windows, largest L(Q) {worst} at {key[1]:.1f} dB "
            f"{key[2]:.0f} deg {key[3]}, ceiling {CEILINGS[index]}")

    # Sweep every rule
    sweep(signals, empty, "rank", RANK_FLOORS)
    sweep(signals, empty, "sum", SUM_FLOORS)
    sweep(signals, empty, "margin", MARGIN_FLOORS)
    sweep(signals, empty, "square", [tuple(c + step for c in CEILINGS) for step in CEILING_STEPS])

    # Detail the chosen ceilings per point
    log(f"ambiguity: chosen rule, ambiguous when L(Q) of the winner exceeds {CEILINGS}")
    log("  point                              correct    ambiguous  wrong     present correct, ambiguous")
    for (truth, es_n0, jitter, gain), data in signals.items():
        index = fm.CONSTELLATIONS.index(truth)
        survive = kept(data, "square", CEILINGS)
        correct = float(np.mean((data["winner"] == index) & survive))
        ambiguous = float(np.mean(~survive))
        wrong = float(np.mean((data["winner"] != index) & survive))
        log(f"  {truth:6s} {es_n0:5.1f} dB {jitter:.0f} deg {gain:7s}  {100 * correct:7.2f} %  "
            f"{100 * ambiguous:6.2f} %  {100 * wrong:6.2f} %  "
            f"{100 * np.mean(data['winner'] == index):7.2f} %  {100 * np.mean(data['winner'] < 0):6.2f} %")
    for label, data in empty.items():
        won = data["winner"] >= 0
        headroom = data["square"][won] - np.asarray(CEILINGS)[data["winner"][won]]
        log(f"  {label:22s} ambiguous {100 * np.mean(~kept(data, 'square', CEILINGS)):6.2f} %  "
            f"present {100 * np.mean(data['winner'] < 0):6.2f} %  "
            f"least L(Q) over the ceiling {int(headroom.min()):5d}")
    log("ambiguity: done")
    return 0


if __name__ == "__main__":
    sys.exit(main())
