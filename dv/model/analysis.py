# Detector and classifier analysis
import argparse
import sys

import numpy as np

import bitexact as bx
import float_model as fm

OPERATING_POINT = {"QPSK": 10.0, "8PSK": 14.0, "16QAM": 17.0, "64QAM": 23.0}

# Classifier operating points, from each constellation's own point up to 30 dB
CLASSIFIER_POINTS = {
    "QPSK": (10.0, 14.0, 20.0, 25.0, 30.0),
    "8PSK": (14.0, 17.0, 20.0, 25.0, 30.0),
    "16QAM": (17.0, 18.5, 20.0, 25.0, 30.0),
    "64QAM": (23.0, 24.0, 25.0, 27.5, 30.0),
}

# Residual loop phase error held over one window, rms
JITTERS_DEG = (1.0, 2.0)

FINE_STEP_DEG = 0.01
JUMP_LEVEL = 0.005


def log(text):
    print(text, flush=True)


# Noiseless S-curve discontinuities
def discontinuities(name, kind, hierarchical=False, decide=None):
    angles = np.deg2rad(np.arange(0.05, 45.0, FINE_STEP_DEG))
    table = fm.points(name)
    w = table[None, :] * np.exp(1j * angles)[:, None]
    d = decide(w) if decide else fm.decide(w, name, hierarchical)
    curve = fm.detector(w, d, kind).mean(axis=1)
    steps = np.diff(curve)
    jumps = np.where(np.abs(steps) > JUMP_LEVEL)[0]
    return np.rad2deg(angles[jumps + 1]), steps[jumps], curve


def first_jump(name, kind, hierarchical=False, decide=None):
    where, _, _ = discontinuities(name, kind, hierarchical, decide)
    return float(where[0]) if len(where) else 45.0


# S-curves of e1 to e5 under full decisions
def scurve_table(count):
    log("S-curves of e1 to e5 under full decisions")
    rows = []
    for name in fm.CONSTELLATIONS:
        for kind in fm.DETECTORS:
            jump = first_jump(name, kind)
            ke, variance = fm.detector_gain(name, kind, OPERATING_POINT[name], count=count)
            rows.append((name, kind, jump, OPERATING_POINT[name], ke, np.sqrt(variance) / ke))
            log(f"  {name:6s} {kind}  first jump {jump:6.2f} deg  Ke {ke:6.3f}  "
                f"sigma/Ke {np.sqrt(variance) / ke:6.3f} rad at {OPERATING_POINT[name]:.0f} dB")
    return rows


# Noiseless S-curves as a table
def write_curves(path):
    angles = np.arange(-45.0, 45.01, 0.25)
    columns = []
    names = []
    for name in fm.CONSTELLATIONS:
        for kind in fm.DETECTORS:
            columns.append(fm.s_curve_noiseless(name, kind, np.deg2rad(angles)))
            names.append(f"{name}_{kind}")
    for name in ("16QAM", "64QAM"):
        columns.append(fm.s_curve_noiseless(name, "e3", np.deg2rad(angles), hierarchical=True))
        names.append(f"{name}_e3_hierarchical")
    with open(path, "w") as handle:
        handle.write("angle_deg," + ",".join(names) + "\n")
        for row, angle in enumerate(angles):
            handle.write(f"{angle:.2f}," + ",".join(f"{column[row]:.6f}" for column in columns) + "\n")
    log(f"S-curves written to {path}")


# Hierarchical 16-QAM against full decisions
def hier16_table():
    log("16-QAM S-curve discontinuities, e3")
    full, full_steps, _ = discontinuities("16QAM", "e3")
    hier, hier_steps, _ = discontinuities("16QAM", "e3", hierarchical=True)
    log(f"  full decisions:         {np.round(full[:4], 2)}")
    log(f"  hierarchical decisions: {np.round(hier[:4], 2)}")
    return full[:4], hier[:4]


# Acquisition trials for one decision rule
def lock_trials(name, decide, es_n0_db, trials, seed, bl_ts=1e-3, damping=1 / np.sqrt(2),
                threshold_deg=5.0, kind="e3"):
    length = int(4 / bl_ts)
    source = fm.NoiseSource(seed)
    ke, _ = fm.detector_gain(name, kind, es_n0_db, count=200000, seed=seed + 1)
    alpha, beta = fm.loop_gains(bl_ts, damping, ke)
    table = fm.points(name)
    labels = source.integers(trials * length, len(table)).reshape(trials, length)
    noise = fm.awgn(source, trials * length, es_n0_db).reshape(trials, length)
    theta = 2 * np.pi * source.uniform(trials)
    received = table[labels] * np.exp(1j * theta)[:, None] + noise

    # Run the loop over every trial at once
    estimate = np.zeros((trials, length))
    history = np.zeros((fm.LOOP_DELAY + 1, trials))
    phase = np.zeros(trials)
    freq = np.zeros(trials)
    for n in range(length):
        estimate[:, n] = phase
        w = received[:, n] * np.exp(-1j * phase)
        history[n % (fm.LOOP_DELAY + 1)] = fm.detector(w, decide(w), kind)
        if n >= fm.LOOP_DELAY:
            applied = history[(n - fm.LOOP_DELAY) % (fm.LOOP_DELAY + 1)]
            freq += beta * applied
            phase += alpha * applied + freq

    # Find the last symbol outside the lock window
    error = fm.wrap(theta[:, None] - estimate, np.pi / 2)
    outside = np.abs(error) >= np.deg2rad(threshold_deg)
    last = np.where(outside.any(axis=1), length - np.argmax(outside[:, ::-1], axis=1), 0)
    return last, int(2 / bl_ts)


# Nested 64-QAM rings and sectors
def nested_params(thin, wide, position):
    slopes = (0.0, wide, 0.0, wide, thin, 0.5, thin, thin, 0.0)
    return {"axis_slopes": slopes, "ring_position": position}


def scurve_figures(decide, symbols, noise, angles):
    noisy = symbols[None, :] * np.exp(1j * angles)[:, None] + noise[None, :]
    curve = fm.detector(noisy, decide(noisy), "e3").mean(axis=1)
    ke = curve[0] / angles[0]
    at_zero = fm.detector(symbols + noise, decide(symbols + noise), "e3")
    table = fm.points("64QAM")
    fine = np.deg2rad(np.arange(2.0, 42.0, 0.01))
    w = table[None, :] * np.exp(1j * fine)[:, None]
    noiseless = fm.detector(w, decide(w), "e3").mean(axis=1)
    return (first_jump("64QAM", "e3", decide=decide), noiseless.min() / ke, curve.min() / ke,
            at_zero.std() / ke)


def hier64_study(trials, quick):
    log("64-QAM nested rings and sectors, e3, S-curves at 25 dB")
    source = fm.NoiseSource(3)
    _, symbols = fm.random_symbols(source, 8000, "64QAM")
    noise = fm.awgn(source, 8000, 25.0)
    angles = np.deg2rad(np.arange(2.0, 42.5, 0.5))

    candidates = [("full", lambda w: fm.decide_full(w, "64QAM"))]
    candidates.append(("no thin or wide sectors",
                       lambda w: fm.decide_hier64(w, nested_params(0.0, 0.0, 0.5))))
    thins = (1 / 16,) if quick else (1 / 8, 1 / 16, 1 / 32)
    wides = (7 / 8,) if quick else (3 / 4, 7 / 8, 15 / 16)
    positions = (0.5,) if quick else (0.4, 0.5, 0.6)
    for thin in thins:
        for wide in wides:
            for position in positions:
                params = nested_params(thin, wide, position)
                label = f"thin {thin:.4f} wide {wide:.4f} ring {position:.1f}"
                candidates.append((label, lambda w, p=params: fm.decide_hier64(w, p)))

    rows = []
    for label, decide in candidates:
        jump, floor_noiseless, floor, noise_ratio = scurve_figures(decide, symbols, noise, angles)
        rows.append((label, jump, floor_noiseless, floor, noise_ratio))
        log(f"  {label:38s} first jump {jump:5.2f} deg  min S/Ke noiseless {floor_noiseless:6.3f}  "
            f"at 25 dB {floor:6.3f} rad  sigma/Ke {noise_ratio:5.3f} rad")

    # Keep the widest first jump, then the strongest restoring force, then the least self-noise
    nested = [row for row in rows if row[0].startswith("thin") and row[2] > 0]
    best = max(nested, key=lambda row: (round(row[1], 1), round(row[3], 3), -row[4]))
    log(f"Chosen nested shape: {best[0]}")
    return rows, best


# Acquisition of 64-QAM from a uniformly random phase
def acquisition64(trials, quick):
    log(f"64-QAM acquisition, e3, {trials} trials, lock within 5 degrees by 2/(BL*Ts)")
    rules = (("full", lambda w: fm.decide_full(w, "64QAM")), ("nested", fm.decide_hier64))
    points = ((25.0, 1 / np.sqrt(2)),) if quick else ((20.0, 1 / np.sqrt(2)), (25.0, 1 / np.sqrt(2)),
                                                       (30.0, 1 / np.sqrt(2)), (25.0, 1.25))
    results = []
    for es_n0_db, damping in points:
        for label, decide in rules:
            last, limit = lock_trials("64QAM", decide, es_n0_db, trials, seed=11, damping=damping)
            locked = float(np.mean(last <= limit))
            results.append((label, es_n0_db, damping, locked, float(np.median(last)),
                            float(np.percentile(last, 95))))
            log(f"  {label:6s} {es_n0_db:4.1f} dB  damping {damping:5.3f}  locked {100 * locked:5.1f} %  "
                f"median {np.median(last):5.0f}  95th percentile {np.percentile(last, 95):5.0f} symbols")
    return results


# Classifier confusion matrix
def classifier_scores(name, es_n0_db, offset_deg, width, frames, seed, jitter_deg=1.0):
    source = fm.NoiseSource(seed)
    table = fm.points(name)
    labels = source.integers(frames * width, len(table)).reshape(frames, width)
    noise = fm.awgn(source, frames * width, es_n0_db).reshape(frames, width)
    residual = np.deg2rad(jitter_deg) * source.gaussian(frames)
    w = (table[labels] + noise) * np.exp(1j * (residual[:, None] + np.deg2rad(offset_deg)))
    sums = np.zeros((4, frames, width))
    squares = np.zeros((4, frames, width))
    for index, candidate in enumerate(fm.CONSTELLATIONS):
        e = fm.detector(w, fm.decide_full(w, candidate), "e3")
        sums[index] = np.cumsum(e, axis=1)
        squares[index] = np.cumsum(e * e, axis=1)
    return sums, squares


def classify(sums, squares, margin):
    """Winner by the largest handicapped log score, ties to the lower order."""
    score = sums * np.abs(sums) / np.maximum(squares, 1e-30)
    with np.errstate(divide="ignore"):
        ranked = np.where(score > 0, np.log2(np.maximum(score, 1e-300)), -np.inf)
    ranked = ranked - margin * np.arange(4)[:, None]
    winner = np.argmax(ranked, axis=0)
    winner = np.where(np.isneginf(ranked.max(axis=0)), -1, winner)
    return winner


def classifier_study(frames, quick):
    log("Classifier confusion study, e3 bank, residual phase error of 1 and 2 degrees rms")
    offsets = (4.0, 5.0) if quick else (3.0, 4.0, 5.0, 6.0)
    widths = (64, 128) if quick else (32, 64, 96, 128)
    margins = (0.0, 0.25, 0.5, 0.75, 1.0, 1.5)
    best = None
    table = {}
    for offset in offsets:
        data = {}
        for truth, points in CLASSIFIER_POINTS.items():
            for es_n0 in points:
                for jitter in JITTERS_DEG:
                    seed = 1000 + int(es_n0 * 10) + 7 * fm.CONSTELLATIONS.index(truth)
                    data[(truth, es_n0, jitter)] = classifier_scores(truth, es_n0, offset, 128,
                                                                     frames, seed, jitter)
        for width in widths:
            for margin in margins:
                worst = 1.0
                rates = {}
                for (truth, es_n0, jitter), (sums, squares) in data.items():
                    winner = classify(sums[:, :, width - 1], squares[:, :, width - 1], margin)
                    rate = np.mean(winner == fm.CONSTELLATIONS.index(truth))
                    spread = np.bincount(winner + 1, minlength=5) / len(winner)
                    rates[(truth, es_n0, jitter)] = (rate, spread)
                    worst = min(worst, rate)
                table[(offset, width, margin)] = (worst, rates)
                log(f"  offset {offset:3.1f} deg  W {width:3d}  margin {margin:4.2f}  "
                    f"worst correct {100 * worst:6.2f} %")
                key = (worst, -width, -abs(offset - 5.0))
                if best is None or key > best[0]:
                    best = (key, (offset, width, margin))
    return best[1], table


# False lock points of the full decision
def crossings(angles, curve):
    """Angles where a curve changes sign, upward (stable for the loop) or
    downward."""
    found = []
    for index in range(len(angles) - 1):
        if (curve[index] < 0) != (curve[index + 1] < 0):
            kind = "stable" if curve[index + 1] > curve[index] else "falls"
            found.append((kind, (angles[index] + angles[index + 1]) / 2))
    return found


def bitexact_scurve(mode, angles, es_n0_db, count, seed):
    """Mean error word of the bit-accurate phase detector, locked and under
    full decisions, over random points turned by each angle."""
    name = {bx.MODE_16QAM: "16QAM", bx.MODE_64QAM: "64QAM"}[mode]
    config = bx.Config()
    config.mode = mode
    config.hierarchical = 0
    flags = {"frame_lock": 1, "pilot": 0}
    source = fm.NoiseSource(seed)
    symbols = fm.points(name)[source.integers(count, len(fm.points(name)))]
    noise = fm.awgn(source, count, es_n0_db)
    means = []
    for angle in angles:
        turned = symbols * np.exp(1j * np.deg2rad(angle)) + noise
        words_i = np.round(turned.real * 4096).astype(int)
        words_q = np.round(turned.imag * 4096).astype(int)
        means.append(np.mean([bx.phase_error(int(i), int(q), config, flags, 1)
                              for i, q in zip(words_i, words_q)]))
    return np.array(means)


def false_lock_table(count, bitexact_count):
    log("16-QAM e3 under full decisions, sign changes of the S-curve from 10 to 45 degrees")
    angles = np.arange(10.0, 45.0, 0.05)
    curve = fm.s_curve_noiseless("16QAM", "e3", np.deg2rad(angles))
    log("  noiseless: " + ", ".join(f"{kind} at {angle:.2f}" for kind, angle in crossings(angles, curve)))
    angles = np.arange(18.0, 30.0, 0.1)
    for es_n0 in (40.0, 35.0, 32.0):
        curve, _ = fm.s_curve("16QAM", "e3", np.deg2rad(angles), es_n0, count, 11)
        found = crossings(angles, curve)
        log(f"  {es_n0:.0f} dB: " + (", ".join(f"{kind} at {angle:.2f}" for kind, angle in found)
                                     or f"no sign change, smallest mean {curve.min():+.4f}"))
    angles = np.arange(19.0, 27.0, 0.1)
    curve = bitexact_scurve(bx.MODE_16QAM, angles, 40.0, bitexact_count, 12)
    log("  bit-accurate detector, 40 dB: "
        + ", ".join(f"{kind} at {angle:.2f}" for kind, angle in crossings(angles, curve)))


# Unstable zeros of the QPSK decision that a blind channel tracks with before its first winner
def hangup_table(count):
    log("QPSK decision of a blind channel at 20 dB, sign changes of the S-curve from -4 to 49 degrees")
    angles = np.arange(-4.25, 49.0, 0.5)
    for name in ("QPSK", "8PSK", "16QAM", "64QAM"):
        source = fm.NoiseSource(13)
        _, symbols = fm.random_symbols(source, count, name)
        noise = fm.awgn(source, count, 20.0)
        received = [symbols * np.exp(1j * np.deg2rad(angle)) + noise for angle in angles]
        for kind in ("e1", "e2", "e3", "e4", "e5"):
            curve = np.array([fm.detector(w, fm.decide_blind(w), kind).mean() for w in received])
            found = crossings(angles, curve)
            log(f"  {name:6s} {kind}: " + ", ".join(f"{sense} at {angle:.2f}" for sense, angle in found))


# Register gains for BL*Ts = 1e-3
def gains_table():
    log("Loop gain bytes for BL*Ts 1e-3, damping 0.707")
    for name, kind, es_n0_db in (("QPSK", "e1", 10.0), ("16QAM", "e1", 17.0), ("QPSK", "e3", 10.0),
                                 ("16QAM", "e3", 20.0)):
        ke, _ = fm.detector_gain(name, kind, es_n0_db, count=400000)
        alpha, beta = fm.loop_gains(1e-3, 1 / np.sqrt(2), ke)
        alpha_byte, alpha = fm.register_gain(alpha)
        beta_byte, beta = fm.register_gain(beta)
        log(f"  {name:6s} {kind} {es_n0_db:4.1f} dB  Ke {ke:.3f}  alpha 0x{alpha_byte:02X}  "
            f"beta 0x{beta_byte:02X}  BL*Ts {fm.noise_bandwidth(alpha, beta, ke):.3e}")


# Spread of the lag-one pilot frequency estimate over one to eight blocks, with offsets spread
# over the estimator's range and a random phase in every block
def estimator_table(trials):
    log("Lag-one pilot frequency estimate, standard deviation in cycles per symbol")
    rng = np.random.default_rng(5)
    positions = np.arange(36)
    for es_n0_db in (10.0, 20.0):
        sigma = np.sqrt(0.5 / 10 ** (es_n0_db / 10))
        offsets = rng.uniform(-0.05, 0.05, trials)
        spreads = []
        for blocks in (1, 2, 4, 8):
            total = np.zeros(trials, complex)
            for _ in range(blocks):
                phase = 2 * np.pi * (offsets[:, None] * positions + rng.uniform(0, 1, (trials, 1)))
                noise = rng.standard_normal((trials, 36)) + 1j * rng.standard_normal((trials, 36))
                pilots = np.exp(1j * phase) + sigma * noise
                total += np.sum(pilots[:, 1:] * np.conj(pilots[:, :-1]), axis=1)
            error = np.angle(total) / (2 * np.pi) - offsets
            spreads.append(f"{blocks} blocks {np.std(error):.2e}")
        log(f"  {es_n0_db:4.1f} dB: " + ", ".join(spreads))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--quick", action="store_true")
    parser.add_argument("--curves", help="also write the noiseless S-curves to this CSV file")
    parser.add_argument("--section",
                        choices=("scurve", "hier16", "hier64", "acquisition64", "classifier", "gains",
                                 "falselock", "hangup", "estimator", "all"),
                        default="all")
    args = parser.parse_args()
    count = 40000 if args.quick else 400000
    trials = 100 if args.quick else 400
    frames = 300 if args.quick else 2000

    if args.section in ("scurve", "all"):
        scurve_table(count)
        if args.curves:
            write_curves(args.curves)
    if args.section in ("hier16", "all"):
        full, hier = hier16_table()
        if not (abs(full[0] - 16.88) < 0.05 and abs(full[1] - 18.43) < 0.05 and hier[0] > 20.0):
            log("FAILED: 16-QAM discontinuities differ from the thesis figures")
            return 1
    if args.section in ("hier64", "all"):
        _, best = hier64_study(trials, args.quick)
        if best[1] < 2 * 7.7:
            log("FAILED: the nested decision does not move the first discontinuity outward")
            return 1
    if args.section in ("acquisition64", "all"):
        acquisition64(200 if args.quick else 1000, args.quick)
    if args.section in ("gains", "all"):
        gains_table()
    if args.section in ("falselock", "all"):
        false_lock_table(count // 4, 4000)
    if args.section in ("hangup", "all"):
        hangup_table(count // 4)
    if args.section in ("estimator", "all"):
        estimator_table(trials * 50)
    if args.section in ("classifier", "all"):
        choice, table = classifier_study(frames, args.quick)
        worst, rates = table[choice]
        offset, width, margin = choice
        log(f"Chosen classifier: offset {offset} deg, W {width}, margin {margin} "
            f"(log2), worst correct {100 * worst:.2f} %")
        log("  truth   Es/N0  jitter  correct   none QPSK 8PSK 16QAM 64QAM")
        for (truth, es_n0, jitter), (rate, spread) in rates.items():
            log(f"  {truth:6s} {es_n0:5.1f}  {jitter:5.1f}  {100 * rate:7.2f}   "
                + " ".join(f"{100 * value:5.1f}" for value in spread))
    return 0


if __name__ == "__main__":
    sys.exit(main())
