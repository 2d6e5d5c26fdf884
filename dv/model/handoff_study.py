#!/usr/bin/env python3
# Frequency handoff study
"""One pilot block's lag-one estimate under an I/Q image, the phase lock of
a loop that takes the handoff once or re-estimates every frame until it is
settled, and one block's estimate in the estimator's own arithmetic at low
power targets. In the loop sections every channel is frame locked from its
first symbol and never loses it, every sum is strong, the estimate is the
angle of the sum in real arithmetic, and a handoff is zero under phase lock
or when the lock word is quiet, under the full decision at any count and
under the hierarchical one after four quiet ticks. A frame is lost when more than
1 % of its payload symbols are decided wrong. Figures of one run (seed 3660,
about 15 s, --section picks one part):

Estimate error, 1 dB and 5 degrees of image, 4,000 phases (cycle/symbol), image:
  27 dB, offset -0.002: span 1..35 mean -5.05e-04 std 2.18e-04, span 1..34 mean -4.89e-06 std 2.38e-04
  27 dB, offset  0.000: span 1..35 mean -4.98e-04 std 2.18e-04, span 1..34 mean -2.95e-06 std 2.32e-04
  27 dB, offset +0.002: span 1..35 mean -4.97e-04 std 2.21e-04, span 1..34 mean +7.28e-07 std 2.41e-04
  no noise (-200 dB), every offset: span 1..35 mean -4.99e-04, span 1..34 below 1e-14, std below 1e-12

16-QAM, 20 dB, 192 channels, frame of first phase lock counted from the handoff frame, lock:
  one handoff:            median 5, 90th and 99th never, never locked 30, 1305 frames lost on 156 channels
  re-estimate, floor 1/8: median 3, 90th 8, 99th 13, max 15, never locked 0, 538 frames lost on 162 channels
  re-estimate, floor 1/4: median 3, 90th 9, 99th 17, max never, never locked 1, 567 frames lost on 162 channels
Seeds 4100 and 4200 gave floor 1/8 maxima of 14 and 14 and floor 1/4 maxima of 17 and 18.

64-QAM, 27 dB, 48 channels, frames lost from the handoff frame on (lost in frames 1, 2, 3), frames:
  no handoff, and every handoff rule and span: 10 on 10 channels (10 0 0)
Every loop here is locked or quiet under the full 64-QAM set at position 36 of
frame 1, so every handoff is zero and the spans make no difference.

One block at 20 dB, zero offset, 3,000 random phases, terms of the products
floored and rounded, mean and standard deviation (cycle/symbol), terms:
  target    0 (  0.0 dB): floor -8.52e-05 5.16e-04, rounded -6.76e-06 5.16e-04
  target  -64 ( -6.0 dB): floor -2.91e-04 5.05e-04, rounded +1.92e-05 5.04e-04
  target  -96 ( -9.0 dB): floor -5.93e-04 5.14e-04, rounded +3.15e-05 5.11e-04
  target -112 (-10.5 dB): floor -8.49e-04 5.29e-04, rounded +2.75e-05 5.17e-04
  target -128 (-12.0 dB): floor -1.23e-03 5.31e-04, rounded +1.67e-05 5.23e-04
The standard error of each mean is at most 9.5e-06.
"""
import argparse
import time

import numpy as np

import bitexact as bx
import float_model as fm

SEED = 3660
BIAS_PHASES = 4000
OFFSETS = (-0.002, 0.0, 0.002)
IMAGE = fm.imbalance(1.0, 5.0)
FRAMES = 20
LOST_SHARE = 0.01
HANDOFF_POSITION = 36
APPLY_POSITION = 47
STEP_POSITION = 32
FOUND_MATCHES = 18
PILOTS = fm.points("QPSK")[list(fm.PILOT_LABELS)]

SETTLED_TICKS = 4

# Shift cap of each rule, None for one handoff only
RULES = {"one handoff": None, "re-estimate, floor 1/8": 3, "re-estimate, floor 1/4": 2}

# One-block estimate in the estimator's arithmetic
TERM_TARGETS = (0, -64, -96, -112, -128)
TERM_BLOCKS = 3000
TERM_ES_N0_DB = 20.0
TERM_CHECKED_BLOCKS = 50
SUM_LIMIT = (1 << 21) - 1


def log(text):
    print(text, flush=True)


def radians(byte):
    return fm.gain_value(byte) * np.pi / 4


# Lag-one estimate of one block, products 1 to span
def block_estimate(stripped, span):
    products = stripped[:, 1:span + 1] * np.conj(stripped[:, :span])
    return np.angle(products.sum(axis=1)) / (2 * np.pi)


def image_bias():
    source = fm.NoiseSource(SEED)
    mu, nu = IMAGE
    for es_n0_db in (27.0, None):
        for offset in OFFSETS:
            phase = 2 * np.pi * source.uniform(BIAS_PHASES)
            received, _ = fm.impaired_carrier(source, np.tile(PILOTS, (BIAS_PHASES, 1)),
                                              200.0 if es_n0_db is None else es_n0_db, phase, offset, 0.0, mu, nu)
            stripped = received * np.conj(PILOTS)
            figures = []
            for span in (35, 34):
                error = block_estimate(stripped, span) - offset
                figures.append(f"span 1..{span}: mean {error.mean():+.2e} std {error.std():.2e}")
            noise = "no noise" if es_n0_db is None else f"{es_n0_db:.0f} dB"
            log(f"  {noise:>8}, offset {offset:+.3f}: " + ", ".join(figures))


# Stripped pilot words z(p) of the estimator from received pilots in signal units
def stripped_words(received):
    words_i = np.clip(np.round(received.real * 4096), -32768, 32767).astype(np.int64)
    words_q = np.clip(np.round(received.imag * 4096), -32768, 32767).astype(np.int64)
    i = words_i >> 4
    q = words_q >> 4
    negative_i = np.minimum(-i, 2047)
    negative_q = np.minimum(-q, 2047)
    quadrant = np.array(bx.PILOT_QUADRANTS)[None, :received.shape[1]]
    a = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [i, q, negative_i], negative_q)
    b = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [q, negative_i, negative_q], i)
    return words_i, words_q, a, b


def lag_one_sums(a, b, rounded):
    """Saturating 22-bit sums of the terms of products 1 to 34, floored or rounded."""
    sum_i = np.zeros(a.shape[0], dtype=np.int64)
    sum_q = np.zeros(a.shape[0], dtype=np.int64)
    offset = 32 if rounded else 0
    for p in range(1, bx.PILOT_LENGTH - 1):
        c, d = a[:, p - 1], b[:, p - 1]
        k1 = c * (a[:, p] + b[:, p])
        k2 = a[:, p] * (-d - c)
        k3 = b[:, p] * (c - d)
        sum_i = np.clip(sum_i + ((k1 - k3 + offset) >> 6), -SUM_LIMIT, SUM_LIMIT)
        sum_q = np.clip(sum_q + ((k1 + k2 + offset) >> 6), -SUM_LIMIT, SUM_LIMIT)
    return sum_i, sum_q


def model_sum(words_i, words_q):
    """Sum that the bit-accurate estimator leaves at pilot 35 of block 1."""
    state = bx.FrameState()
    state.blocks = 1
    config = bx.Config()
    for position in range(bx.PILOT_LENGTH):
        bx.freq_estimate(state, position, position, int(words_i[position]), int(words_q[position]),
                         config, 0, 0)
    return state.freq_sum


def term_bias():
    """Mean and spread of one block's estimate at zero offset for each power
    target, with the terms of the products floored and rounded."""
    source = fm.NoiseSource(SEED + 3)
    spread = 0.0
    log(f"  {'target':>6} {'level dB':>8} {'amplitude':>9}   {'floor mean':>10} {'floor std':>9}   "
        f"{'round mean':>10} {'round std':>9}")
    for target in TERM_TARGETS:
        amplitude = 2.0 ** (target / 64)
        phase = 2 * np.pi * source.uniform(TERM_BLOCKS)
        received, _ = fm.impaired_carrier(source, np.tile(PILOTS, (TERM_BLOCKS, 1)), TERM_ES_N0_DB, phase)
        words_i, words_q, a, b = stripped_words(amplitude * received)
        figures = []
        for rounded in (False, True):
            sum_i, sum_q = lag_one_sums(a, b, rounded)
            if rounded:
                for k in range(TERM_CHECKED_BLOCKS):
                    if model_sum(words_i[k], words_q[k]) != (sum_i[k], sum_q[k]):
                        raise AssertionError(f"target {target}, block {k}: the model's sum differs")
            estimate = np.array([bx.handoff_angle((int(x), int(y))) for x, y in zip(sum_i, sum_q)]) / 2.0 ** 20
            figures.append(f"{estimate.mean():+10.2e} {estimate.std():9.2e}")
        log(f"  {target:6d} {10 * np.log10(amplitude ** 2):8.2f} {amplitude:9.3f}   " + "   ".join(figures))
        spread = max(spread, estimate.std())
    log(f"  standard error of each mean at most {spread / np.sqrt(TERM_BLOCKS):.1e}, "
        f"rounded sums equal to the bit-accurate estimator's on {TERM_CHECKED_BLOCKS} blocks per target")


def settled(lock):
    """Unlocked rows whose word is quiet, judged with a full decision set or
    after at least four quiet ticks under the hierarchical or nested one."""
    spread = lock.moment - lock.mean ** 2
    quiet = (spread < lock.enter) & (np.abs(lock.mean) < lock.mean_limit)
    full = np.full(lock.count.shape, not lock.hierarchical)
    return ~lock.locked & quiet & (full | (lock.count >= SETTLED_TICKS))


# Phase loop of whole frames with the estimator, one carrier per row
def run_handoff(received, sent, name, alpha, beta, hierarchical, spans, caps, corrector=False):
    """Frame lock holds from the first symbol and block 0 is frame 0, so the
    first handoff comes from frame 1 (B = 1). Each row re-estimates with
    shifts up to its cap, hands off once with a cap of -1 and never with -2.
    Returns the lock state per symbol and the payload
    symbol errors per frame."""
    rows, count = received.shape
    kind, scale = fm.loop_detector("e3", name)
    queue = np.zeros((fm.LOOP_DELAY + 1, rows))
    phase = np.zeros(rows)
    freq = np.zeros(rows)
    lock = fm.LockDetector(rows, name, hierarchical)
    iq = fm.IqAdaptation(rows, corrector, 0)
    resolution = np.deg2rad(fm.STEP_RESOLUTION_DEG[name])
    stripped = np.zeros((rows, fm.PILOT_LENGTH), dtype=complex)
    step = np.zeros(rows)
    handoff = np.zeros(rows)
    locked_trace = np.zeros((rows, count), dtype=bool)
    errors = np.zeros((rows, count // fm.FRAME_LENGTH))
    for n in range(count):
        position = n % fm.FRAME_LENGTH
        frame = n // fm.FRAME_LENGTH
        if position == 0 and frame % 5 == 0:
            log(f"    frame {frame} of {count // fm.FRAME_LENGTH}")

        # Update the loop, then add the step and the handoff when due
        if n > fm.LOOP_DELAY:
            applied = queue[n % (fm.LOOP_DELAY + 1)]
            freq += beta * applied
            phase += alpha * applied + freq
        if position == fm.IQ_APPLY_POSITION:
            phase += step
            step[:] = 0
        if position == APPLY_POSITION:
            freq += 2 * np.pi * handoff
            handoff[:] = 0

        # Derotate, correct and detect
        iq.apply(position)
        derotated = received[:, n] * np.exp(-1j * phase)
        corrected = derotated - iq.value() * np.conj(derotated)
        locked = lock.locked.copy()
        locked_trace[:, n] = locked
        if position < fm.PILOT_LENGTH:
            decision = np.full(rows, PILOTS[position])
            queue[n % (fm.LOOP_DELAY + 1)] = 0.0
            stripped[:, position] = corrected * np.conj(PILOTS[position])
        else:
            decision = fm.decide_full(corrected, name)
            in_use = decision
            if hierarchical:
                in_use = np.where(locked, decision, fm.decide(corrected, name, hierarchical=True))
            queue[n % (fm.LOOP_DELAY + 1)] = scale * fm.detector(corrected, in_use, kind)
            errors[:, frame] += np.abs(decision - sent[:, n]) > 1e-6

        # Count the matches, then resolve the pilot step from a trusted block
        if position in (STEP_POSITION, HANDOFF_POSITION):
            matches = np.cumsum(np.abs(np.angle(stripped[:, 1:] * np.conj(stripped[:, :-1]))) < np.pi / 4, axis=1)
        if position == STEP_POSITION and frame:
            total = stripped[:, :STEP_POSITION].sum(axis=1)
            trusted = matches[:, STEP_POSITION - 1] >= FOUND_MATCHES
            step = np.where(trusted, resolution * np.round(np.angle(total) / resolution), 0.0)

        # Hand off at the first payload symbol, zero for a settled loop
        if position == HANDOFF_POSITION and frame:
            if frame == 1:
                gain = np.where(caps >= -1, 1.0, 0.0)
            else:
                gain = np.where(caps < 0, 0.0, 2.0 ** -np.minimum(caps, np.floor(np.log2(min(frame, 15)))))
            found = matches[:, -1] >= FOUND_MATCHES
            estimate = np.where(spans == 35, block_estimate(stripped, 35), block_estimate(stripped, 34))
            handoff = np.where(locked | settled(lock) | ~found, 0.0, gain * estimate)

        # Adapt the corrector, then move the lock state
        gate = locked if hierarchical else np.ones(rows, dtype=bool)
        iq.update(position, corrected, decision, gate, step != 0)
        if position >= fm.PILOT_LENGTH:
            lock.update(fm.detector(corrected, in_use, "e3"), n)
    return locked_trace, errors


def carriers(source, name, channels, es_n0_db, offsets, mu=1.0, nu=0.0):
    _, symbols = fm.frame_symbols(source, channels * FRAMES, name)
    symbols = symbols.reshape(channels, FRAMES * fm.FRAME_LENGTH)
    phases = 2 * np.pi * source.uniform(channels)
    received, _ = fm.impaired_carrier(source, symbols, es_n0_db, phases, offsets, 0.0, mu, nu)
    return received, symbols


def frames_lost(errors):
    """Frames from the first handoff on with more than 1 % payload symbol errors, per channel."""
    return (errors[:, 1:] > LOST_SHARE * fm.PAYLOAD_LENGTH).sum(axis=1)


def describe(lost):
    return f"{lost.sum()} frames lost on {np.count_nonzero(lost)} channels (most {lost.max()})"


def lock_frames(channels):
    source = fm.NoiseSource(SEED + 1)
    offsets = 0.002 * (2 * source.uniform(channels) - 1)
    received, sent = carriers(source, "16QAM", channels, 20.0, offsets)
    rows = len(RULES) * channels
    caps = np.repeat([-1 if cap is None else cap for cap in RULES.values()], channels)
    started = time.time()
    locked, errors = run_handoff(np.tile(received, (len(RULES), 1)), np.tile(sent, (len(RULES), 1)), "16QAM",
                                 radians(0xEB), radians(0x33), True, np.full(rows, 34), caps)
    log(f"  {rows} rows of {FRAMES} frames in {time.time() - started:.0f} s")

    # Take the frame of first phase lock from the first handoff pass on
    first = fm.FRAME_LENGTH + HANDOFF_POSITION
    reached = locked[:, first:].any(axis=1)
    frame = np.where(reached, np.argmax(locked[:, first:], axis=1) + HANDOFF_POSITION, 10 ** 6) // fm.FRAME_LENGTH
    for index, rule in enumerate(RULES):
        part = slice(index * channels, (index + 1) * channels)
        picked = np.percentile(frame[part], (50, 90, 99, 100), method="higher")
        spread = " ".join("never" if value > FRAMES else str(value) for value in picked)
        late = frames_lost(errors[part] * (np.arange(FRAMES)[None, :] > frame[part, None] + 1))
        log(f"  {rule}: lock frame median/90/99/max {spread}, never locked {np.count_nonzero(~reached[part])}, "
            f"unlocked at the end {np.count_nonzero(~locked[part, -1])}")
        log(f"    {describe(frames_lost(errors[part]))}, {late.sum()} of them after the lock frame")


def image_frames(channels):
    source = fm.NoiseSource(SEED + 2)
    received, sent = carriers(source, "64QAM", channels, 27.0, 0.0, *IMAGE)
    variants = (("no handoff", 35, -2), ("one handoff, span 1..35", 35, -1), ("one handoff, span 1..34", 34, -1),
                ("re-estimate 1/8, span 1..35", 35, 3), ("re-estimate 1/8, span 1..34", 34, 3))
    spans = np.repeat([variant[1] for variant in variants], channels)
    caps = np.repeat([variant[2] for variant in variants], channels)
    started = time.time()
    _, errors = run_handoff(np.tile(received, (len(variants), 1)), np.tile(sent, (len(variants), 1)), "64QAM",
                            radians(0x26), radians(0x2E), False, spans, caps, corrector=True)
    log(f"  {len(spans)} rows of {FRAMES} frames in {time.time() - started:.0f} s")
    for index, (label, _, _) in enumerate(variants):
        part = errors[index * channels:(index + 1) * channels]
        rate = part[:, 1:].sum() / (part.shape[0] * (FRAMES - 1) * fm.PAYLOAD_LENGTH)
        by_frame = " ".join(str(value) for value in (part[:, 1:8] > LOST_SHARE * fm.PAYLOAD_LENGTH).sum(axis=0))
        log(f"  {label}: {describe(frames_lost(part))}, symbol error rate {rate:.2e}")
        log(f"    lost in frames 1 to 7: {by_frame}")


SECTIONS = ("image", "lock", "frames", "terms")

if __name__ == "__main__":
    parser = argparse.ArgumentParser()
    parser.add_argument("--section", choices=SECTIONS, action="append",
                        help="run only this section (repeat for more), all by default")
    chosen = parser.parse_args().section or SECTIONS
    if "image" in chosen:
        log(f"Estimate error of one pilot block, 1 dB and 5 degrees of image, {BIAS_PHASES} phases (cycle/symbol)")
        image_bias()
    if "lock" in chosen:
        log("16-QAM at 20 dB, hierarchical, e3, 0xEB 0x33, offset within +-0.002, frames after the first handoff")
        lock_frames(192)
    if "frames" in chosen:
        log("64-QAM at 27 dB, e3, 0x26 0x2E, corrector on, 1 dB and 5 degrees of image, no offset")
        image_frames(48)
    if "terms" in chosen:
        log(f"One-block estimate at {TERM_ES_N0_DB:.0f} dB, zero offset, {TERM_BLOCKS} random phases, "
            "estimator arithmetic (cycle/symbol)")
        term_bias()
