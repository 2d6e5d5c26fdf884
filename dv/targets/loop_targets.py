# Accuracy targets (b) and (c) on the closed carrier loop
import argparse
import sys
from pathlib import Path

import numpy as np
from scipy.signal import lfilter

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))
import float_model as fm  # noqa: E402
from verdicts import db, finish, verdict  # noqa: E402

BL_TS = 1e-3
LOOP_DELAY = 3
CORDIC_GAIN = 1.6467602540
SIGNAL_ONE = 4096
CHANNELS = 64
SPACING = 4
# The design keeps the symbol count of a pass modulo 64
COUNT_MODULUS = 64
BURST_ROUNDS = 16
DETECTOR_CODE = {"e1": 0, "e2": 1, "e3": 2, "e4": 3, "e5": 4}
MODE_CODE = {"QPSK": 1, "16QAM": 3}
KIND_IDLE, KIND_SYMBOL, KIND_CLEAR = 0, 1, 2
GAIN_KEYS = ("alpha_byte", "beta_byte", "alpha", "beta", "bandwidth", "damping", "ke")
SEED = 2031

# Target (b)
VARIANCE_POINTS = (("QPSK", 10.0), ("16QAM", 17.0))
VARIANCE_DETECTORS = ("e1", "e3")
VARIANCE_JUDGED = "e1"
VARIANCE_DAMPING = 1 / np.sqrt(2)
VARIANCE_DAMPING_RANGE = (0.6, 0.85)
VARIANCE_CHANNELS = 6
VARIANCE_MODEL_ROWS = 60
VARIANCE_SETTLE = 5000
VARIANCE_START_DEG = 10.0
VARIANCE_MAGNITUDE = 0.5
RTL_LIMIT_DB = 0.5
BOUND_LIMIT_DB = 1.0

# Target (c)
LOCK_DETECTOR = "e3"
LOCK_DAMPING = 1.25
LOCK_DAMPING_RANGE = (1.1, 1.4)
# Each case runs its own trials: the gains of the measurement, and the gain equation at damping 0.707
# with each gain rounded to its nearest byte, as the loop gain table of the parameters chapter does
LOCK_CASES = (("damped", LOCK_DAMPING, LOCK_DAMPING_RANGE), ("standard", 1 / np.sqrt(2), None))
LOCK_TRIALS = 1000
LOCK_ES_N0_DB = 20.0
LOCK_LENGTH = 4000
LOCK_LIMIT = int(2 / BL_TS)
LOCK_TOLERANCE_DEG = 5.0
LOCK_MAGNITUDE = 0.1
LOCK_SHARE = 0.95
LOCK_CLEAR_ROUND = 5
LOCK_PERIOD = LOCK_LENGTH + LOCK_CLEAR_ROUND + 3
LOCK_SENSITIVITY_DEG = (7.5, 10.0)

# Damping study on trials of their own
STUDY_SEED = 4177
STUDY_TRIALS = 500
STUDY_BANDWIDTH = (0.9e-3, 1.1e-3)
STUDY_DAMPING = (0.6, 2.2)

def log(text):
    print(f"targets: {text}", flush=True)


# Linear model of the loop
def noise_bandwidth(alpha, beta, ke, length=40000):
    """BL*Ts of the loop with its delay, one half of the squared impulse response."""
    numerator = np.zeros(LOOP_DELAY + 3)
    numerator[LOOP_DELAY + 1] = ke * (alpha + beta)
    numerator[LOOP_DELAY + 2] = -ke * alpha
    denominator = numerator.copy()
    denominator[:3] += (1.0, -2.0, 1.0)
    impulse = np.zeros(length)
    impulse[0] = 1.0
    response = lfilter(numerator, denominator, impulse)
    return float(0.5 * np.sum(response**2) / np.sum(response) ** 2)


def register_candidates(value):
    """Gain bytes within a factor 1.6 of a gain, with their loop gain in radians."""
    found = []
    for mantissa in range(1, 8):
        for exponent in range(32):
            gain = mantissa * 2.0**-exponent * np.pi / 4
            if abs(np.log(gain / value)) < np.log(1.6):
                found.append(((mantissa << 5) | exponent, gain))
    return found


def nearest_gains(ke, target_damping):
    """Gain bytes nearest in ratio to each gain of the equation."""
    alpha, beta = fm.loop_gains(BL_TS, target_damping, ke)
    alpha_byte, alpha_gain = min(register_candidates(alpha), key=lambda entry: abs(np.log(entry[1] / alpha)))
    beta_byte, beta_gain = min(register_candidates(beta), key=lambda entry: abs(np.log(entry[1] / beta)))
    bandwidth = noise_bandwidth(alpha_gain, beta_gain, ke)
    return {"score": abs(np.log(bandwidth / BL_TS)), "alpha_byte": alpha_byte, "beta_byte": beta_byte,
            "alpha": alpha_gain, "beta": beta_gain, "bandwidth": bandwidth,
            "damping": alpha_gain * ke / (2 * np.sqrt(beta_gain * ke)), "ke": ke}


def choose_gains(ke, target_damping, damping_range):
    """Gain bytes whose loop lies nearest BL*Ts = 1e-3 with a damping in range,
    or without a range the bytes nearest the gains of the equation."""
    if damping_range is None:
        return nearest_gains(ke, target_damping)
    alpha, beta = fm.loop_gains(BL_TS, target_damping, ke)
    best = None
    for alpha_byte, alpha_gain in register_candidates(alpha):
        for beta_byte, beta_gain in register_candidates(beta):
            damping = alpha_gain * ke / (2 * np.sqrt(beta_gain * ke))
            if not damping_range[0] <= damping <= damping_range[1]:
                continue
            bandwidth = noise_bandwidth(alpha_gain, beta_gain, ke)
            score = abs(np.log(bandwidth / BL_TS))
            if best is None or score < best["score"]:
                best = {"score": score, "alpha_byte": alpha_byte, "beta_byte": beta_byte,
                        "alpha": alpha_gain, "beta": beta_gain, "bandwidth": bandwidth,
                        "damping": damping, "ke": ke}
    return best


def config_word(name, detector, gains, hierarchical):
    return ((int(hierarchical) << 22) | (MODE_CODE[name] << 19) | (DETECTOR_CODE[detector] << 16)
            | (gains["alpha_byte"] << 8) | gains["beta_byte"])


# Received symbols as signal words
def received_words(source, name, count, es_n0_db, theta):
    table = fm.points(name)
    labels = source.integers(count, len(table))
    noise = fm.awgn(source, count, es_n0_db)
    received = table[labels] * np.exp(1j * theta) + noise
    scaled = received * SIGNAL_ONE / CORDIC_GAIN
    i = np.clip(np.round(scaled.real), -32768, 32767).astype(np.int64)
    q = np.clip(np.round(scaled.imag), -32768, 32767).astype(np.int64)
    return ((q & 0xFFFF) << 16) | (i & 0xFFFF)


def word_to_complex(words):
    words = np.asarray(words, dtype=np.int64)
    i = ((words & 0xFFFF) ^ 0x8000) - 0x8000
    q = (((words >> 16) & 0xFFFF) ^ 0x8000) - 0x8000
    return i + 1j * q


def hex_columns(values, digits):
    """Fixed-width lowercase hex of non-negative integers as a byte matrix."""
    table = np.frombuffer(b"0123456789abcdef", dtype=np.uint8)
    values = np.asarray(values, dtype=np.int64)
    shifts = 4 * np.arange(digits - 1, -1, -1)
    return table[(values[:, None] >> shifts[None, :]) & 15]


def parse_hex(columns):
    hexadecimal = ((columns >= ord("0")) & (columns <= ord("9"))) | ((columns >= ord("a")) & (columns <= ord("f")))
    if not hexadecimal.all():
        raise ValueError("a response field is not hexadecimal")
    digits = columns.astype(np.int64)
    digits = np.where(digits >= ord("a"), digits - ord("a") + 10, digits - ord("0"))
    weights = 16 ** np.arange(columns.shape[1] - 1, -1, -1, dtype=np.int64)
    return digits @ weights


def issue_order(rounds):
    """Flat (round, channel) indices in issue order. Groups of four channels
    take turns, each for a burst of rounds at the four-cycle spacing."""
    index = np.arange(rounds * CHANNELS).reshape(rounds // BURST_ROUNDS, BURST_ROUNDS,
                                                 CHANNELS // SPACING, SPACING)
    return index.transpose(0, 2, 1, 3).ravel()


# Stimulus, one line a cycle
def generate(folder):
    folder.mkdir(parents=True, exist_ok=True)
    source = fm.NoiseSource(SEED)

    # Set the loop gains from the detector gain of each case
    gains = {}
    cases = [(name, es_n0_db, detector, VARIANCE_DAMPING, VARIANCE_DAMPING_RANGE)
             for name, es_n0_db in VARIANCE_POINTS for detector in VARIANCE_DETECTORS]
    trials = LOCK_TRIALS * len(LOCK_CASES)
    for label, damping, damping_range in LOCK_CASES:
        cases.append(("16QAM", LOCK_ES_N0_DB, LOCK_DETECTOR, damping, damping_range, label))
    for name, es_n0_db, detector, damping, damping_range, *label in cases:
        ke, _ = fm.detector_gain(name, detector, es_n0_db, count=1000000, seed=21)
        chosen = choose_gains(ke, damping, damping_range)
        gains[(name, es_n0_db, detector, *label)] = chosen
        log(f"gains for {name} at {es_n0_db:.0f} dB with {detector} {''.join(label)}: Ke {ke:.3f}, alpha "
            f"0x{chosen['alpha_byte']:02x} ({chosen['alpha']:.3e} rad), beta 0x{chosen['beta_byte']:02x} "
            f"({chosen['beta']:.3e} rad), damping {chosen['damping']:.3f}, BL*Ts {chosen['bandwidth']:.4e}")

    # Lay out the lock trials on the remaining channels
    lock_channels = CHANNELS - len(VARIANCE_POINTS) * len(VARIANCE_DETECTORS) * VARIANCE_CHANNELS
    periods = -(-trials // lock_channels)
    rounds = -(-periods * LOCK_PERIOD // BURST_ROUNDS) * BURST_ROUNDS
    kind = np.zeros((rounds, CHANNELS), dtype=np.int64)
    count = np.zeros((rounds, CHANNELS), dtype=np.int64)
    config = np.zeros((rounds, CHANNELS), dtype=np.int64)
    words = np.zeros((rounds, CHANNELS), dtype=np.int64)
    log(f"{rounds} symbols per channel on {CHANNELS} channels, {trials} lock trials on {lock_channels} "
        f"channels")

    # Fill the variance channels, one long run each
    variance = {}
    channel = 0
    for name, es_n0_db in VARIANCE_POINTS:
        for detector in VARIANCE_DETECTORS:
            chosen = gains[(name, es_n0_db, detector)]
            thetas = np.deg2rad(VARIANCE_START_DEG) * (2 * source.uniform(VARIANCE_CHANNELS) - 1)
            rows = []
            for theta in thetas:
                rows.append(received_words(source, name, rounds, es_n0_db, theta))
                kind[:, channel] = KIND_SYMBOL
                count[:, channel] = np.arange(rounds) % 256
                config[:, channel] = config_word(name, detector, chosen, False)
                words[:, channel] = rows[-1]
                channel += 1
            variance[f"{name}_{detector}"] = {"words": np.array(rows), "thetas": thetas,
                                              "first": channel - VARIANCE_CHANNELS}

    # Fill the lock channels, a channel clear after every trial
    lock_words = np.zeros((trials, LOCK_LENGTH), dtype=np.int64)
    lock_thetas = 2 * np.pi * source.uniform(trials)
    lock_place = np.zeros((trials, 2), dtype=np.int64)
    for trial in range(trials):
        label = LOCK_CASES[trial // LOCK_TRIALS][0]
        chosen = gains[("16QAM", LOCK_ES_N0_DB, LOCK_DETECTOR, label)]
        lane = channel + trial % lock_channels
        start = (trial // lock_channels) * LOCK_PERIOD
        lock_words[trial] = received_words(source, "16QAM", LOCK_LENGTH, LOCK_ES_N0_DB, lock_thetas[trial])
        span = slice(start, start + LOCK_LENGTH)
        kind[span, lane] = KIND_SYMBOL
        count[span, lane] = np.arange(LOCK_LENGTH) % 256
        config[span, lane] = config_word("16QAM", LOCK_DETECTOR, chosen, True)
        words[span, lane] = lock_words[trial]
        kind[start + LOCK_LENGTH + LOCK_CLEAR_ROUND, lane] = KIND_CLEAR
        lock_place[trial] = (lane, start)

    # Write the stimulus as fixed-width hex lines in issue order
    order = issue_order(rounds)
    lines = rounds * CHANNELS
    space = np.full((lines, 1), ord(" "), dtype=np.uint8)
    newline = np.full((lines, 1), ord("\n"), dtype=np.uint8)
    body = np.hstack((hex_columns(kind.ravel()[order], 1), space, hex_columns(order % CHANNELS, 2), space,
                      hex_columns(count.ravel()[order], 2), space, hex_columns(config.ravel()[order], 6),
                      space, hex_columns(words.ravel()[order], 8), newline))
    symbols = int(np.count_nonzero(kind == KIND_SYMBOL))
    # Replace the files whole, because other runs may be reading them
    staged = folder / "stimulus.txt.part"
    with open(staged, "wb") as handle:
        handle.write(f"{lines} {symbols}\n".encode())
        handle.write(body.tobytes())
    np.savez(folder / "stimulus.part.npz", rounds=rounds, kind=kind, count=count,
             lock_words=lock_words, lock_thetas=lock_thetas, lock_place=lock_place,
             **{f"words_{name}": variance[name]["words"] for name in variance},
             **{f"thetas_{name}": variance[name]["thetas"] for name in variance},
             **{f"first_{name}": variance[name]["first"] for name in variance},
             **{"gains_" + "_".join([name, str(int(es)), detector, *label]):
                np.array([gains[(name, es, detector, *label)][key] for key in GAIN_KEYS])
                for name, es, detector, *label in gains})
    (folder / "stimulus.part.npz").replace(folder / "stimulus.npz")
    staged.replace(folder / "stimulus.txt")
    log(f"wrote {lines} cycles and {symbols} symbol passes to {folder / 'stimulus.txt'}")


# Floating-point loop on the same received symbols
def model_loop(received, name, detectors, alpha, beta, hierarchical, switch=True):
    """Phase estimate per symbol, and the lock state that chose each decision.
    Detectors and gains may be given per row. Without the switch, hierarchical
    decisions are kept to the end."""
    rows, length = received.shape
    detectors = np.broadcast_to(np.asarray(detectors), (rows,))
    kinds = {kind: detectors == kind for kind in np.unique(detectors)}
    estimate = np.zeros((rows, length))
    locked_trace = np.zeros((rows, length), dtype=bool)
    queue = np.zeros((LOOP_DELAY + 1, rows))
    phase = np.zeros(rows)
    freq = np.zeros(rows)
    lock = fm.LockDetector(rows, name, hierarchical)
    locked = np.zeros(rows, dtype=bool)
    for n in range(length):
        if n and n % 20000 == 0:
            log(f"  {n} of {length} symbols")

        # Update the loop with the error of symbol n-4
        if n > LOOP_DELAY:
            applied = queue[n % (LOOP_DELAY + 1)]
            freq += beta * applied
            phase += alpha * applied + freq
        estimate[:, n] = phase
        w = received[:, n] * np.exp(-1j * phase)

        # Decide with the lock state, then detect
        if hierarchical:
            decision = np.where(locked, fm.decide_full(w, name), fm.decide(w, name, hierarchical=True))
        else:
            decision = fm.decide_full(w, name)
        if len(kinds) == 1:
            error = fm.detector(w, decision, detectors[0])
        else:
            error = np.zeros(rows)
            for kind, rows_of_kind in kinds.items():
                error[rows_of_kind] = fm.detector(w[rows_of_kind], decision[rows_of_kind], kind)
        queue[n % (LOOP_DELAY + 1)] = error
        locked_trace[:, n] = locked
        if not hierarchical:
            continue

        # Move the lock state on the old averages, and keep the decisions without the switch
        lock.update(error, n)
        if switch:
            locked = lock.locked.copy()
    return estimate, locked_trace


def gains_of(stimulus, name, es_n0_db, detector, label=None):
    key = "_".join([name, str(int(es_n0_db)), detector] + ([label] if label else []))
    return dict(zip(GAIN_KEYS, stimulus[f"gains_{key}"]))


def row_variances(thetas, estimate, magnitude):
    """Mean squared phase error of each run after settling, modulo a quarter turn."""
    error = fm.wrap(thetas[:, None] - estimate[:, VARIANCE_SETTLE:], np.pi / 2)
    keep = magnitude[:, VARIANCE_SETTLE:] >= VARIANCE_MAGNITUDE
    if not keep.any(axis=1).all():
        raise ValueError(f"a run has no symbol after {VARIANCE_SETTLE} symbols of settling")
    return np.array([np.mean(row[kept] ** 2) for row, kept in zip(error, keep)])


def model(folder):
    stimulus = np.load(folder / "stimulus.npz")
    results = {}
    rounds = int(stimulus["rounds"])

    # Variance points on the testbench's noise and on further rows, every detector in one loop
    for name, es_n0_db in VARIANCE_POINTS:
        source = fm.NoiseSource(SEED + 1 + int(es_n0_db))
        thetas = np.deg2rad(VARIANCE_START_DEG) * (2 * source.uniform(VARIANCE_MODEL_ROWS) - 1)
        extra = np.array([word_to_complex(received_words(source, name, rounds, es_n0_db, theta))
                          for theta in thetas]) * CORDIC_GAIN / SIGNAL_ONE
        blocks, detectors, alphas, betas, block_thetas = [], [], [], [], []
        for detector in VARIANCE_DETECTORS:
            gains = gains_of(stimulus, name, es_n0_db, detector)
            common = word_to_complex(stimulus[f"words_{name}_{detector}"]) * CORDIC_GAIN / SIGNAL_ONE
            blocks += [common, extra]
            block_thetas += [stimulus[f"thetas_{name}_{detector}"], thetas]
            rows = len(common) + len(extra)
            detectors += [detector] * rows
            alphas += [gains["alpha"]] * rows
            betas += [gains["beta"]] * rows
        log(f"model of {name} at {es_n0_db:.0f} dB with {', '.join(VARIANCE_DETECTORS)}, each on "
            f"{VARIANCE_CHANNELS} common and {len(extra)} further rows")
        received = np.vstack(blocks)
        estimate, _ = model_loop(received, name, detectors, np.array(alphas), np.array(betas), False)
        variances = row_variances(np.concatenate(block_thetas), estimate, np.abs(received))
        first = 0
        for detector in VARIANCE_DETECTORS:
            span = slice(first, first + VARIANCE_CHANNELS + len(extra))
            results[f"estimate_{name}_{detector}"] = estimate[first:first + VARIANCE_CHANNELS]
            results[f"bound_rows_{name}_{detector}"] = variances[span]
            first = span.stop

    # Lock trials on the testbench's noise, each case with its own gains
    received = word_to_complex(stimulus["lock_words"]) * CORDIC_GAIN / SIGNAL_ONE
    alphas = np.zeros(len(received))
    betas = np.zeros(len(received))
    for index, (label, _, _) in enumerate(LOCK_CASES):
        gains = gains_of(stimulus, "16QAM", LOCK_ES_N0_DB, LOCK_DETECTOR, label)
        alphas[index * LOCK_TRIALS:(index + 1) * LOCK_TRIALS] = gains["alpha"]
        betas[index * LOCK_TRIALS:(index + 1) * LOCK_TRIALS] = gains["beta"]
    log(f"model of {len(received)} lock trials of 16QAM at {LOCK_ES_N0_DB:.0f} dB")
    estimate, _ = model_loop(received, "16QAM", LOCK_DETECTOR, alphas, betas, True)
    results["estimate_lock"] = estimate
    log("model of the same lock trials with hierarchical decisions to the end")
    estimate, _ = model_loop(received, "16QAM", LOCK_DETECTOR, alphas, betas, True, switch=False)
    results["estimate_hierarchical"] = estimate
    np.savez(folder / "model.npz", **results)
    log(f"wrote {folder / 'model.npz'}")


# Lock share against damping in the floating-point loop
def lock_share(thetas, received, estimate, limit=LOCK_LIMIT):
    error = fm.wrap(thetas[:, None] - estimate, np.pi / 2)
    outside = (np.abs(error) >= np.deg2rad(LOCK_TOLERANCE_DEG)) & (np.abs(received) >= LOCK_MAGNITUDE)
    times = np.where(outside.any(axis=1), received.shape[1] - np.argmax(outside[:, ::-1], axis=1), 0)
    return np.mean(times <= limit), np.median(times)


def study():
    ke, _ = fm.detector_gain("16QAM", LOCK_DETECTOR, LOCK_ES_N0_DB, count=1000000, seed=21)
    source = fm.NoiseSource(STUDY_SEED)
    thetas = 2 * np.pi * source.uniform(STUDY_TRIALS)
    received = np.array([word_to_complex(received_words(source, "16QAM", LOCK_LENGTH, LOCK_ES_N0_DB, theta))
                         for theta in thetas]) * CORDIC_GAIN / SIGNAL_ONE

    # List the distinct loops near the bandwidth
    pairs = {}
    bytes_all = [(mantissa << 5) | exponent for mantissa in range(1, 8) for exponent in range(32)]
    for alpha_byte in bytes_all:
        alpha = fm.gain_value(alpha_byte) * np.pi / 4
        if not 0.5e-3 < alpha * ke < 4.5e-3:
            continue
        for beta_byte in bytes_all:
            beta = fm.gain_value(beta_byte) * np.pi / 4
            damping = alpha * ke / (2 * np.sqrt(beta * ke))
            if not STUDY_DAMPING[0] <= damping <= STUDY_DAMPING[1]:
                continue
            bandwidth = noise_bandwidth(alpha, beta, ke)
            if STUDY_BANDWIDTH[0] <= bandwidth <= STUDY_BANDWIDTH[1]:
                pairs.setdefault((round(alpha, 12), round(beta, 15)),
                                 (damping, alpha_byte, beta_byte, alpha, beta, bandwidth))
    log(f"{len(pairs)} gain pairs with BL*Ts in {STUDY_BANDWIDTH} and damping in {STUDY_DAMPING}, "
        f"{STUDY_TRIALS} trials of 16QAM at {LOCK_ES_N0_DB:.0f} dB with {LOCK_DETECTOR}, Ke {ke:.3f}")

    # Run every pair with and without the switch to full decisions
    for damping, alpha_byte, beta_byte, alpha, beta, bandwidth in sorted(pairs.values()):
        shares = []
        for switch in (True, False):
            estimate, _ = model_loop(received, "16QAM", LOCK_DETECTOR, alpha, beta, True, switch=switch)
            shares.append(lock_share(thetas, received, estimate))
        log(f"  alpha 0x{alpha_byte:02x} beta 0x{beta_byte:02x}, BL*Ts {bandwidth:.4e}, damping {damping:.3f}: "
            f"{100 * shares[0][0]:.1f} % locked (median {shares[0][1]:.0f}), without the switch "
            f"{100 * shares[1][0]:.1f} % (median {shares[1][1]:.0f})")


# Lock share against the mean threshold of the hierarchical 16-QAM lock detector
def study_switch():
    source = fm.NoiseSource(STUDY_SEED)
    trials = 400
    thetas = 2 * np.pi * source.uniform(trials)
    received = np.array([word_to_complex(received_words(source, "16QAM", LOCK_LENGTH, LOCK_ES_N0_DB, theta))
                         for theta in thetas]) * CORDIC_GAIN / SIGNAL_ONE
    enter, chosen, leave = fm.LOCK_THRESHOLDS[("16QAM", True)]
    log(f"{trials} trials of 16QAM at {LOCK_ES_N0_DB:.0f} dB with {LOCK_DETECTOR}, lock within {LOCK_LIMIT} "
        f"symbols, against the mean threshold of the hierarchical lock detector")
    for mean_limit in (160 / 1024, chosen):
        fm.LOCK_THRESHOLDS[("16QAM", True)] = (enter, mean_limit, leave)
        for alpha_byte, beta_byte in ((0xAB, 0x32), (0x6A, 0xF5), (0xEB, 0x33)):
            alpha = fm.gain_value(alpha_byte) * np.pi / 4
            beta = fm.gain_value(beta_byte) * np.pi / 4
            estimate, _ = model_loop(received, "16QAM", LOCK_DETECTOR, alpha, beta, True)
            share, median = lock_share(thetas, received, estimate)
            log(f"  mean threshold {round(mean_limit * 1024)}, alpha 0x{alpha_byte:02x} beta 0x{beta_byte:02x}: "
                f"{100 * share:.1f} % locked (median {median:.0f})")
    fm.LOCK_THRESHOLDS[("16QAM", True)] = (enter, chosen, leave)


# Response of the testbench, one line per symbol
def read_response(path, kind, counts):
    raw = np.fromfile(path, dtype=np.uint8)
    width = 21
    if raw.size % width:
        raise ValueError(f"{path} is not made of {width}-byte lines")
    lines = raw.reshape(-1, width)
    if np.any(lines[:, -1] != ord("\n")) or np.any(lines[:, [2, 5, 14, 16]] != ord(" ")):
        raise ValueError(f"{path} has a line that does not parse")
    channel = parse_hex(lines[:, 0:2])
    count = parse_hex(lines[:, 3:5])
    symbol = word_to_complex(parse_hex(lines[:, 6:14]))
    lock = parse_hex(lines[:, 15:16])

    # Place each line at its round, in issue order per channel
    order = issue_order(kind.shape[0])
    issued = order[kind.ravel()[order] == KIND_SYMBOL]
    expected_rounds, expected_channels = issued // CHANNELS, issued % CHANNELS
    if len(channel) != len(expected_channels):
        raise ValueError(f"{path} holds {len(channel)} symbols, {len(expected_channels)} were issued")
    expected_counts = counts[expected_rounds, expected_channels] % COUNT_MODULUS
    if np.any(channel != expected_channels) or np.any(count % COUNT_MODULUS != expected_counts):
        raise ValueError(f"{path} is out of issue order")
    rotated = np.zeros(kind.shape, dtype=complex)
    locked = np.zeros(kind.shape, dtype=bool)
    rotated[expected_rounds, expected_channels] = symbol
    locked[expected_rounds, expected_channels] = lock == 1
    return rotated, locked


def rtl_phase(rotated, words):
    """Phase of the derotator from the rotated symbol against the symbol fed in."""
    fed = word_to_complex(words)
    return -np.angle(rotated * np.conj(fed)), np.abs(fed) * CORDIC_GAIN / SIGNAL_ONE


def judge_lock(stimulus, results, rotated, locked, index, label):
    """Verdict of target (c) on one case of lock trials, 1 on a miss."""
    log(f"target (c), 16QAM at {LOCK_ES_N0_DB:.0f} dB, hierarchical decisions, {LOCK_DETECTOR}, "
        f"{label} gains, lock = phase error within {LOCK_TOLERANCE_DEG} deg of a quarter turn to the "
        f"end of {LOCK_LENGTH} symbols")
    gains = gains_of(stimulus, "16QAM", LOCK_ES_N0_DB, LOCK_DETECTOR, label)
    trials = slice(index * LOCK_TRIALS, (index + 1) * LOCK_TRIALS)
    place = stimulus["lock_place"][trials]
    thetas = stimulus["lock_thetas"][trials]
    rows = np.arange(LOCK_LENGTH)[None, :] + place[:, 1:2]
    lanes = np.broadcast_to(place[:, 0:1], rows.shape)
    phase, magnitude = rtl_phase(rotated[rows, lanes], stimulus["lock_words"][trials])
    rtl_flag = locked[rows, lanes]
    keep = magnitude >= LOCK_MAGNITUDE
    tolerance = np.deg2rad(LOCK_TOLERANCE_DEG)

    def lock_times(estimate, tolerance=tolerance):
        error = fm.wrap(thetas[:, None] - estimate, np.pi / 2)
        outside = (np.abs(error) >= tolerance) & keep
        return np.where(outside.any(axis=1), LOCK_LENGTH - np.argmax(outside[:, ::-1], axis=1), 0)

    rtl_times = lock_times(phase)
    model_times = lock_times(results["estimate_lock"][trials])
    rtl_share = np.mean(rtl_times <= LOCK_LIMIT)
    model_share = np.mean(model_times <= LOCK_LIMIT)
    kept_times = lock_times(results["estimate_hierarchical"][trials])
    kept_share = np.mean(kept_times <= LOCK_LIMIT)
    flag_times = np.where(rtl_flag[:, -1], LOCK_LENGTH - np.argmax(~rtl_flag[:, ::-1], axis=1), LOCK_LENGTH + 1)
    flag_share = np.mean(flag_times <= LOCK_LIMIT)
    agree = np.mean((rtl_times <= LOCK_LIMIT) == (model_times <= LOCK_LIMIT))
    outcome = verdict(rtl_share >= LOCK_SHARE)
    log(f"  alpha 0x{int(gains['alpha_byte']):02x} beta 0x{int(gains['beta_byte']):02x}, Ke {gains['ke']:.3f} "
        f"of full decisions, linear BL*Ts {gains['bandwidth']:.4e}, damping {gains['damping']:.3f}")
    log(f"  design: {100 * rtl_share:.1f} % of {LOCK_TRIALS} trials locked within {LOCK_LIMIT} symbols "
        f"(median {np.median(rtl_times):.0f}, 95th percentile {np.percentile(rtl_times, 95):.0f}), "
        f"target {100 * LOCK_SHARE:.0f} %: {outcome}")
    log(f"  model on the same noise: {100 * model_share:.1f} % (median {np.median(model_times):.0f}), "
        f"same verdict in {100 * agree:.1f} % of trials")
    log(f"  model without the switch to full decisions: {100 * kept_share:.1f} % "
        f"(median {np.median(kept_times):.0f}), for information")
    for degrees in LOCK_SENSITIVITY_DEG:
        wider = lock_times(phase, np.deg2rad(degrees))
        log(f"  design with a {degrees} deg tolerance: {100 * np.mean(wider <= LOCK_LIMIT):.1f} % "
            f"(median {np.median(wider):.0f}), for information")
    log(f"  design lock flag set by symbol {LOCK_LIMIT} and held to the end: {100 * flag_share:.1f} % "
        f"(median {np.median(flag_times):.0f}), for information")
    return int(outcome == "FAIL")


def check(folder, response, part):
    stimulus = np.load(folder / "stimulus.npz")
    results = np.load(folder / "model.npz")
    kind = stimulus["kind"]
    rotated, locked = read_response(response, kind, stimulus["count"])
    failures = 0
    log(f"read {np.count_nonzero(kind == KIND_SYMBOL)} rotated symbols from the testbench")

    # Target (b): variance against the model and the bound
    variance_points = VARIANCE_POINTS if part == "main" else ()
    if part == "main":
        log(f"target (b), steady-state phase-error variance, full decisions, the bound judged with "
            f"{VARIANCE_JUDGED} only")
    for name, es_n0_db in variance_points:
        for detector in VARIANCE_DETECTORS:
            case = f"{name}_{detector}"
            gains = gains_of(stimulus, name, es_n0_db, detector)
            first = int(stimulus[f"first_{case}"])
            words = stimulus[f"words_{case}"]
            thetas = stimulus[f"thetas_{case}"]
            phase, magnitude = rtl_phase(rotated[:, first:first + VARIANCE_CHANNELS].T, words)
            model_common = results[f"estimate_{case}"]
            keep = magnitude[:, VARIANCE_SETTLE:] >= VARIANCE_MAGNITUDE
            rtl_rows = row_variances(thetas, phase, magnitude)
            model_rows = row_variances(thetas, model_common, magnitude)
            rtl_variance = rtl_rows.mean()
            model_variance = model_rows.mean()
            difference = db(rtl_variance / model_variance)
            spread = 2 * np.std(db(rtl_rows) - db(model_rows)) / np.sqrt(VARIANCE_CHANNELS)

            # Model on every row against the bound
            all_rows = results[f"bound_rows_{case}"]
            model_all = all_rows.mean()
            bound = BL_TS / 10 ** (es_n0_db / 10)
            to_bound = db(model_all / bound)
            bound_spread = db(1 + 2 * np.std(all_rows) / np.sqrt(len(all_rows)) / model_all)

            track = fm.wrap(phase - model_common, np.pi / 2)[:, VARIANCE_SETTLE:][keep]
            track_rms = np.rad2deg(np.sqrt(np.mean(track**2)))

            rtl_verdict = verdict(abs(difference) <= RTL_LIMIT_DB)
            bound_verdict = verdict(abs(to_bound) <= BOUND_LIMIT_DB)
            failures += rtl_verdict == "FAIL"
            if detector == VARIANCE_JUDGED:
                failures += bound_verdict == "FAIL"
            else:
                bound_verdict = f"{bound_verdict.lower()}, for comparison only"
            log(f"  {name} {es_n0_db:.0f} dB, {detector}, alpha 0x{int(gains['alpha_byte']):02x} beta "
                f"0x{int(gains['beta_byte']):02x}, Ke {gains['ke']:.3f}, linear BL*Ts "
                f"{gains['bandwidth']:.4e}, damping {gains['damping']:.3f}")
            log(f"    design {rtl_variance:.4e} rad^2, model on the same noise {model_variance:.4e} rad^2 "
                f"({VARIANCE_CHANNELS} runs of {keep.shape[1]} symbols after {VARIANCE_SETTLE}), phase of "
                f"the design {track_rms:.4f} deg rms from the model")
            log(f"    design against model {difference:+.3f} dB (+-{spread:.3f} dB at 2 sigma), "
                f"limit +-{RTL_LIMIT_DB} dB: {rtl_verdict}")
            log(f"    model on {len(all_rows)} runs {model_all:.4e} rad^2, bound BL*Ts/(Es/N0) {bound:.4e} "
                f"rad^2, {to_bound:+.3f} dB (+-{bound_spread:.3f} dB at 2 sigma), limit "
                f"+-{BOUND_LIMIT_DB} dB: {bound_verdict}")

    # Target (c): lock time from a uniformly random phase
    for index, (label, _, _) in enumerate(LOCK_CASES):
        if (index == 0) == (part == "main"):
            failures += judge_lock(stimulus, results, rotated, locked, index, label)

    return finish(failures, log)


def main():
    parser = argparse.ArgumentParser(description="Accuracy targets (b) and (c)")
    parser.add_argument("step", choices=("generate", "model", "check", "study", "study-switch"))
    parser.add_argument("--folder", default="build/targets", type=Path)
    parser.add_argument("--response", default="build/test/unit/targets/1/response.txt", type=Path)
    parser.add_argument("--part", choices=("main", "damping"), default="main",
                        help="judge targets (b) and (c) at the measurement gains, or (c) at damping 0.707")
    args = parser.parse_args()
    if args.step == "generate":
        generate(args.folder)
    elif args.step == "model":
        model(args.folder)
    elif args.step == "study":
        study()
    elif args.step == "study-switch":
        study_switch()
    else:
        try:
            return check(args.folder, args.response, args.part)
        except (OSError, ValueError, KeyError) as problem:
            log(f"cannot check: {problem}")
            print("TEST FAILED", flush=True)
            return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
