# Classifier ambiguity study
import argparse
import sys

import numpy as np

import analysis
import bitexact as bx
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

# Ceiling on log2 of the winner's square sum, per candidate, first draft
CEILINGS = (3840, 3584, 3584, 3136)
CEILING_STEPS = (-64, -32, 0, 32, 64)

# Chosen rule: the same ceilings and a level ceiling on the 8PSK square sum
CHOSEN_CEILINGS = CEILINGS
LEVEL_CANDIDATE = 1
LEVEL_CEILING = 3712
LEVEL_STEPS = (3648, 3680, 3712, 3744, 3776, 3840)
RAISE_STEPS = ((0, 0, 0, 0), (32, 0, 32, 0), (32, 0, 32, 32), (32, 32, 64, 32),
               (64, 64, 128, 64))

# Wider box: gain errors within one gain step, steps inside the window, 3 degrees
GAIN_STEP_DB = 20 * 31 / 128 * np.log10(2)
GAIN_ERRORS_DB = (-GAIN_STEP_DB, -GAIN_STEP_DB / 2, GAIN_STEP_DB / 2, GAIN_STEP_DB)
STEP_SYMBOLS = (32, 64, 96)
WIDE_JITTERS_DEG = (1.0, 2.0, 3.0)
WIDE_SEED = 5000

# Noise relative to the gain, and the gain control after a payload drop
NOISE_LEVELS_DB = tuple(range(-20, 8, 2))
NOISE_LEVEL_SEED = 4300
DROP_SEED = 4400
GAIN_BLOCK = 64
GAIN_LEAD_SYMBOLS = 8
DROP_FRAMES = 2

# Gain control with the pilot step, a frame at a time
L_UNIT_DB = 20 * np.log10(2) / 128
VOTE_PILOTS = 4
PILOT_SUM_FIRST = 4
PILOT_SUM_LAST = 19
PILOT_SUM_COUNT = PILOT_SUM_LAST - PILOT_SUM_FIRST + 1
VOTE_OCTAVES = 1.0
PILOT_DEAD_BAND = 62
IN_FORCE_SYMBOLS = 10
BLOCK_POWER_CLAMP = 2047 / 128
PILOT_POWER_CLAMP = 32767 / 128
PAYLOAD_LEVELS_DB = (-8, -6, -4, -3, -2, -1, 0, 1, 2, 3, 4, 6)
PAYLOAD_PILOT_ES_N0_DB = 10.0
PILOT_FRAMES = 3
PILOT_SEED = 4600

# Gain at the window start after an excursion
RESIDUE_RANGE_DB = (0.3, 0.9)
EXCURSION_RANGE_DB = (4.0, 12.0)
MISSED_STEP_DB = 3.0
RESIDUE_SEED = 5600
WINDOW_BLOCK_END = 63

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
    data["level"] = np.array([log_or_zero(int(q)) for q in squares[LEVEL_CANDIDATE]], dtype=np.int64)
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


def log_or_zero(value):
    """L(x) of the specification, with L(0) = 0."""
    return cl.log_score(value) if value > 0 else 0


def confirmed(data, ceilings=CHOSEN_CEILINGS, level=LEVEL_CEILING):
    """Windows whose winner passes its own ceiling and the level test."""
    ceiling = np.asarray(ceilings)[np.maximum(data["winner"], 0)]
    return (data["winner"] >= 0) & (data["square"] <= ceiling) & (data["level"] <= level)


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


def apply_gain(windows, gain_db):
    """Windows under a gain error in dB, constant or per symbol."""
    return windows * 10 ** (np.asarray(gain_db) / 20)


def step_profile(step_db, at):
    """Gain in dB per window symbol for one gain step at symbol at."""
    profile = np.zeros(cl.WINDOW)
    profile[at:] = step_db
    return profile


def gain_transient(powers, offset, lead=GAIN_LEAD_SYMBOLS):
    """Gain in dB per frame position under the gain control's block rule: at
    the end of every block of GAIN_BLOCK symbols it steps by a quarter of the
    block's power error, at most GAIN_STEP_DB, and the step applies
    GAIN_LEAD_SYMBOLS later. The gain is settled at 0 dB before position 0."""
    length = len(powers)
    gain = np.zeros(length)
    for end in range(length):
        if (end - offset) % GAIN_BLOCK != GAIN_BLOCK - 1:
            continue
        first = max(0, end - GAIN_BLOCK + 1)
        seen = np.concatenate((np.ones(GAIN_BLOCK - (end + 1 - first)),
                               powers[first:end + 1] * 10 ** (gain[first:end + 1] / 10)))
        step = float(np.clip(-10 * np.log10(np.mean(seen)) / 4, -GAIN_STEP_DB, GAIN_STEP_DB))
        gain[min(end + lead, length):] += step
    return gain


def drop_windows(es_n0_db, frames, seed, frame_index):
    """Noise windows after a carrier keeps its pilots and drops its payload,
    the gain settled on the carrier before. Frame 0 is the first frame of
    noise. In later frames the gain starts at the noise level and the pilot
    block at the carrier's level pulls it down again."""
    source = fm.NoiseSource(seed)
    noise_power = 10 ** (-es_n0_db / 10)
    carrier = 1.0 + noise_power
    if frame_index == 0:
        pilot, payload = 1.0, noise_power / carrier
    else:
        pilot, payload = carrier / noise_power, 1.0
    powers = np.concatenate((np.full(cl.FIRST_POSITION, pilot), np.full(cl.WINDOW, payload)))
    offsets = source.integers(frames, GAIN_BLOCK)
    noise = source.complex_noise(frames * cl.WINDOW, payload).reshape(frames, cl.WINDOW)
    gains = np.array([gain_transient(powers, int(o))[cl.FIRST_POSITION:] for o in offsets])
    return apply_gain(noise, gains)


def wide_points(frames):
    """Operating points under gain errors, gain steps and residuals beyond
    the study's box."""
    signals = {}
    for truth, es_n0 in analysis.OPERATING_POINT.items():
        index = fm.CONSTELLATIONS.index(truth)
        for jitter in WIDE_JITTERS_DEG:
            seed = WIDE_SEED + int(es_n0 * 10) + 7 * index + int(jitter * 1000)
            windows = confusion.draw_windows(truth, es_n0, jitter, frames, seed)
            signals[(truth, es_n0, jitter, "nominal")] = measure(windows)
            for error in GAIN_ERRORS_DB:
                signals[(truth, es_n0, jitter, f"gain {error:+.2f} dB")] = measure(apply_gain(windows, error))
            for at in STEP_SYMBOLS:
                for sign in (-1, 1):
                    profile = step_profile(sign * GAIN_STEP_DB, at)
                    signals[(truth, es_n0, jitter, f"step {sign * GAIN_STEP_DB:+.2f} dB at {at}")] = \
                        measure(apply_gain(windows, profile))
    return signals


def empty_rows(frames):
    """Noise at fixed levels relative to the gain, settled unit-power noise
    and the frames after a payload drop."""
    rows = {}
    for level in NOISE_LEVELS_DB:
        windows = noise_windows(frames, 10 ** (level / 10), NOISE_LEVEL_SEED + level + 100)
        rows[f"noise {level:+d} dB"] = measure(windows)
    rows["noise settled"] = measure(settle(noise_windows(frames, 1.0, NOISE_SEED)))
    for truth, es_n0 in analysis.OPERATING_POINT.items():
        for frame_index in range(DROP_FRAMES):
            seed = DROP_SEED + int(es_n0 * 10) + 100 * frame_index
            label = f"drop {truth} {es_n0:.0f} dB frame {frame_index + 1}"
            rows[label] = measure(drop_windows(es_n0, frames, seed, frame_index))
    return rows


def rates(data, truth, rule):
    """Correct and ambiguous shares of one point under one rule."""
    index = fm.CONSTELLATIONS.index(truth)
    if rule == "old":
        survive = data["winner"] >= 0
    elif rule == "ceiling":
        survive = kept(data, "square", CEILINGS)
    else:
        survive = confirmed(data)
    return float(np.mean((data["winner"] == index) & survive)), float(np.mean(~survive))


def rule_sweep(signals, wide, rows):
    """Worst correct call lost in the study box and in the wider box, and the
    confirmed share of the empty rows, for each pair of ceiling raise and
    level ceiling."""
    log("ambiguity: chosen form, raise of the ceilings and level ceiling on L(Q_1)")
    log("  raise               level  lost study  lost wider box (worst point)              "
        "confirmed: worst fixed noise / settled / worst drop")
    for raise_by in RAISE_STEPS:
        ceilings = tuple(c + r for c, r in zip(CEILINGS, raise_by))
        for level in LEVEL_STEPS:
            losses = []
            for group in (signals, wide):
                worst = (0.0, "none")
                for (truth, es_n0, jitter, gain), data in group.items():
                    correct = data["winner"] == fm.CONSTELLATIONS.index(truth)
                    lost = float(np.mean(correct & ~confirmed(data, ceilings, level)))
                    if lost > worst[0]:
                        worst = (lost, f"{truth} {es_n0:.0f} dB {jitter:.0f} deg {gain}")
                losses.append(worst)
            fixed = max(np.mean(confirmed(d, ceilings, level)) for k, d in rows.items() if k.startswith("noise ") and k != "noise settled")
            settled = np.mean(confirmed(rows["noise settled"], ceilings, level))
            drop = max(np.mean(confirmed(d, ceilings, level)) for k, d in rows.items() if k.startswith("drop"))
            log(f"  {str(raise_by):18s}  {level:5d}  {100 * losses[0][0]:5.2f} %    "
                f"{100 * losses[1][0]:5.2f} % ({losses[1][1]:36s})  "
                f"{100 * fixed:5.2f} / {100 * settled:5.2f} / {100 * drop:5.2f} %")


def pilot_frames(es_n0_db, payload_db, frames, seed):
    """Windows of a noise payload at payload_db relative to the carrier's
    level, for PILOT_FRAMES frames in a row, under the gain control with the
    pilot step. The pilots stay QPSK at the carrier's level and Es/N0, and the
    gain is settled on the carrier before the first frame, from a random
    block phase. Returns the windows, the pilot section taken and the gain
    at the first window symbol in dB, one entry per frame."""
    source = fm.NoiseSource(seed)
    qpsk = fm.points("QPSK")
    noise_power = 10 ** (-es_n0_db / 10)
    gain = np.zeros(frames)
    block_count = source.integers(frames, GAIN_BLOCK).astype(np.float64)
    block_sum = block_count.copy()
    votes = np.zeros(frames, dtype=np.int64)
    pilot_sum = np.zeros(frames)
    pending = np.zeros(frames)
    due = np.full(frames, -1, dtype=np.int64)
    results = []
    for frame in range(PILOT_FRAMES):
        # Draw the pilots and the payload of the frame
        labels = source.integers(bx.PILOT_LENGTH * frames, len(qpsk))
        pilots = (qpsk[labels] + fm.awgn(source, bx.PILOT_LENGTH * frames, es_n0_db)) / np.sqrt(1 + noise_power)
        pilots = pilots.reshape(bx.PILOT_LENGTH, frames)
        payload = source.complex_noise(bx.PAYLOAD_LENGTH * frames, 10 ** (payload_db / 10))
        payload = payload.reshape(bx.PAYLOAD_LENGTH, frames)
        symbols = np.concatenate((pilots, payload))
        powers = np.abs(symbols) ** 2
        window_gain = np.zeros((cl.WINDOW, frames))
        section = np.zeros(frames, dtype=bool)

        for position in range(bx.FRAME_LENGTH):
            # Apply a step that is in force from this symbol
            index = frame * bx.FRAME_LENGTH + position
            hit = due == index
            gain[hit] += pending[hit]
            due[hit] = -1
            if cl.FIRST_POSITION <= position < cl.FIRST_POSITION + cl.WINDOW:
                window_gain[position - cl.FIRST_POSITION] = gain
            level = powers[position] * 2 ** (gain / 64)

            # Vote on pilots 0 to 3
            if position < VOTE_PILOTS:
                far = np.abs(np.log2(np.maximum(np.minimum(level, PILOT_POWER_CLAMP), 1e-12))) > VOTE_OCTAVES
                votes = far.astype(np.int64) if position == 0 else np.minimum(votes + far, 3)
            taken = (votes == 3) if VOTE_PILOTS <= position < bx.PILOT_LENGTH else np.zeros(frames, dtype=bool)
            if position == VOTE_PILOTS:
                section = taken.copy()

            # Sum 16 pilots and write the coarse step
            if PILOT_SUM_FIRST <= position <= PILOT_SUM_LAST:
                q = np.minimum(level, PILOT_POWER_CLAMP)
                pilot_sum = np.where(taken, q if position == PILOT_SUM_FIRST else pilot_sum + q, pilot_sum)
            if position == PILOT_SUM_LAST:
                error = -128 * np.log2(np.maximum(pilot_sum / PILOT_SUM_COUNT, 1e-12))
                step = 8 * np.clip(np.floor((error + 8) / 16), -32, 31)
                write = taken & (np.abs(error) > PILOT_DEAD_BAND)
                pending[write] = step[write]
                due[write] = index + IN_FORCE_SYMBOLS
            block_count[taken] = 0
            block_sum[taken] = 0
            if position == bx.PILOT_LENGTH - 1:
                votes[:] = 0

            # Run the block average elsewhere
            block = ~taken
            block_sum[block] += np.minimum(level[block], BLOCK_POWER_CLAMP)
            block_count[block] += 1
            last = block & (block_count == GAIN_BLOCK)
            error = -128 * np.log2(np.maximum(block_sum[last] / GAIN_BLOCK, 1e-12))
            pending[last] = np.clip(np.floor((error + 4) / 8), -32, 31)
            due[last] = index + IN_FORCE_SYMBOLS
            block_count[last] = 0
            block_sum[last] = 0

        # Scale the window by the gain in force at each symbol
        rows = slice(cl.FIRST_POSITION, cl.FIRST_POSITION + cl.WINDOW)
        windows = (symbols[rows] * 2 ** (window_gain / 128)).T
        results.append((windows, section, window_gain[0] * L_UNIT_DB))
    return results


def window_block_step(windows, start_db):
    """Gain in dB per window symbol from start_db at the first window symbol.
    The first block after a pilot section covers window symbols 0 to 63, and
    its step is in force from symbol 73."""
    power = np.mean(np.abs(windows[:, :WINDOW_BLOCK_END + 1]) ** 2, axis=1) * 10 ** (start_db / 10)
    error = -128 * np.log2(power)
    step = np.clip(np.floor((error + 4) / 8), -32, 31) * L_UNIT_DB
    profile = np.repeat(start_db[:, None], cl.WINDOW, axis=1)
    profile[:, WINDOW_BLOCK_END + IN_FORCE_SYMBOLS:] += step[:, None]
    return profile


def voted_excursion_db(es_n0_db, frames, source):
    """Gain error left by the pilot step after a level excursion of 4 to 12
    dB of either sign, from the mean power of 16 QPSK pilots at the carrier's
    Es/N0 and the step's rounding to 8/128 octave."""
    low, high = EXCURSION_RANGE_DB
    size = low + (high - low) * source.uniform(frames)
    excursion = np.where(source.uniform(frames) < 0.5, -size, size)
    qpsk = fm.points("QPSK")
    count = PILOT_SUM_COUNT * frames
    labels = source.integers(count, len(qpsk))
    noise_power = 10 ** (-es_n0_db / 10)
    pilots = (qpsk[labels] + fm.awgn(source, count, es_n0_db)).reshape(frames, PILOT_SUM_COUNT)
    measured = np.mean(np.abs(pilots) ** 2, axis=1) / (1 + noise_power) * 10 ** (excursion / 10)
    error = -128 * np.log2(measured)
    step = 8 * np.clip(np.floor((error + 8) / 16), -32, 31)
    return excursion + step * L_UNIT_DB


def residue_points(frames):
    """Operating points, scaled to unit power, under the gain that the pilot
    step leaves at the window start."""
    signals = {}
    source = fm.NoiseSource(RESIDUE_SEED)
    low, high = RESIDUE_RANGE_DB
    for truth, es_n0 in analysis.OPERATING_POINT.items():
        index = fm.CONSTELLATIONS.index(truth)
        for jitter in WIDE_JITTERS_DEG:
            seed = WIDE_SEED + int(es_n0 * 10) + 7 * index + int(jitter * 1000)
            windows = settle(confusion.draw_windows(truth, es_n0, jitter, frames, seed))
            starts = {
                "settled": np.zeros(frames),
                f"noise before, {low:.1f} to {high:.1f} dB": low + (high - low) * source.uniform(frames),
                f"noise before, {high:.1f} dB": np.full(frames, high),
                "voted excursion": voted_excursion_db(es_n0, frames, source),
            }
            profiles = {label: window_block_step(windows, start) for label, start in starts.items()}

            # Leave a level step that the vote missed to the blocks
            offsets = source.integers(frames, GAIN_BLOCK)
            for sign in (1, -1):
                powers = np.full(cl.FIRST_POSITION + cl.WINDOW, 10 ** (sign * MISSED_STEP_DB / 10))
                gains = np.array([gain_transient(powers, int(o), IN_FORCE_SYMBOLS)[cl.FIRST_POSITION:]
                                  for o in offsets])
                profiles[f"missed step {sign * MISSED_STEP_DB:+.0f} dB"] = gains + sign * MISSED_STEP_DB
            for label, profile in profiles.items():
                signals[(truth, es_n0, jitter, label)] = measure(apply_gain(windows, profile))
    return signals


def report_pilot_step(frames):
    """Noise payloads and carrier windows under the gain control with the
    pilot step."""
    log("ambiguity: noise payloads under the pilot step, pilots at the carrier's level")
    log("  payload                          frame  pilot step  gain at 36 (dB)   "
        "ambiguous  confirmed as QPSK / 8PSK / 16QAM / 64QAM")
    cases = [(f"noise {level:+d} dB, pilots {PAYLOAD_PILOT_ES_N0_DB:.0f} dB", PAYLOAD_PILOT_ES_N0_DB, level)
             for level in PAYLOAD_LEVELS_DB]
    for truth, es_n0 in analysis.OPERATING_POINT.items():
        noise_power = 10 ** (-es_n0 / 10)
        cases.append((f"drop {truth} {es_n0:.0f} dB", es_n0, 10 * np.log10(noise_power / (1 + noise_power))))
    for number, (label, es_n0, level) in enumerate(cases):
        for frame, (windows, section, start) in enumerate(pilot_frames(es_n0, level, frames, PILOT_SEED + number)):
            data = measure(windows)
            survive = confirmed(data)
            spread = [np.mean(survive & (data["winner"] == k)) for k in range(cl.CANDIDATES)]
            log(f"  {label:31s}  {frame + 1:5d}  {100 * np.mean(section):8.2f} %  "
                f"{np.median(start):+6.2f} median  {100 * np.mean(~survive):7.2f} %  "
                + " / ".join(f"{100 * v:5.2f}" for v in spread) + " %")

    log(f"ambiguity: operating points under the gain left by the pilot step, "
        f"residue {RESIDUE_RANGE_DB[0]:.1f} to {RESIDUE_RANGE_DB[1]:.1f} dB after noise")
    log("  point                                           correct: score / chosen   "
        "ambiguous  lost to the ceilings  lost against settled")
    signals = residue_points(frames)
    for (truth, es_n0, jitter, label), data in signals.items():
        index = fm.CONSTELLATIONS.index(truth)
        score, _ = rates(data, truth, "old")
        chosen, ambiguous = rates(data, truth, "chosen")
        settled, _ = rates(signals[(truth, es_n0, jitter, "settled")], truth, "chosen")
        log(f"  {truth:6s} {es_n0:4.1f} dB {jitter:.0f} deg {label:26s}  {100 * score:6.2f} / {100 * chosen:6.2f} %  "
            f"{100 * ambiguous:6.2f} %  {100 * (score - chosen):6.2f} points  {100 * (settled - chosen):6.2f} points")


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

    # Widen the box and draw the noise rows
    wide = wide_points(frames)
    log("ambiguity: drew the wider box")
    rows = empty_rows(frames)
    log("ambiguity: drew the noise rows")
    rule_sweep(signals, wide, rows)

    # Compare the three rules at the operating points and in the wider box
    log(f"ambiguity: chosen rule, ceilings {CHOSEN_CEILINGS}, L(Q_{LEVEL_CANDIDATE}) at most {LEVEL_CEILING}")
    log("  point                                        correct: old / ceiling / chosen    "
        "ambiguous: old / ceiling / chosen")
    for group in (signals, wide):
        for (truth, es_n0, jitter, gain), data in group.items():
            if group is signals and es_n0 != analysis.OPERATING_POINT[truth]:
                continue
            shares = [rates(data, truth, rule) for rule in ("old", "ceiling", "chosen")]
            log(f"  {truth:6s} {es_n0:4.1f} dB {jitter:.0f} deg {gain:24s}  "
                + " / ".join(f"{100 * s[0]:6.2f}" for s in shares) + " %   "
                + " / ".join(f"{100 * s[1]:6.2f}" for s in shares) + " %")
    lost = 0
    for (truth, es_n0, jitter, gain), data in signals.items():
        correct = data["winner"] == fm.CONSTELLATIONS.index(truth)
        lost += int(np.sum(correct & ~confirmed(data)))
    log(f"ambiguity: chosen rule loses {lost} correct windows over the study's "
        f"{len(signals)} point and scaling pairs")
    log("  window                          ambiguous: old / ceiling / chosen   chosen confirmed as "
        "QPSK / 8PSK / 16QAM / 64QAM")
    for label, data in list(empty.items()) + list(rows.items()):
        survive = [data["winner"] >= 0, kept(data, "square", CEILINGS), confirmed(data)]
        spread = [np.mean(survive[2] & (data["winner"] == k)) for k in range(cl.CANDIDATES)]
        log(f"  {label:30s}  " + " / ".join(f"{100 * np.mean(~s):6.2f}" for s in survive) + " %   "
            + " / ".join(f"{100 * v:5.2f}" for v in spread) + " %")

    # Repeat the noise payloads and the operating points with the pilot step
    report_pilot_step(frames)
    log("ambiguity: done")
    return 0


if __name__ == "__main__":
    sys.exit(main())
