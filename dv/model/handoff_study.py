#!/usr/bin/env python3
# Frequency handoff study
"""One pilot block's lag-one estimate under an I/Q image, and the phase lock
of a loop that takes the handoff once or re-estimates every frame while
unlocked. Every channel is frame locked from its first symbol and never loses
it, every sum is strong, and the estimate is the angle of the sum in real
arithmetic. A frame is lost when more than 1 % of its payload symbols are
decided wrong. Figures of one run (seed 3660, about 25 s):

Estimate error, 1 dB and 5 degrees of image, 4,000 phases (cycle/symbol):
  27 dB, offset -0.002: span 1..35 mean -5.05e-04 std 2.18e-04, span 1..34 mean -4.89e-06 std 2.38e-04
  27 dB, offset  0.000: span 1..35 mean -4.98e-04 std 2.18e-04, span 1..34 mean -2.95e-06 std 2.32e-04
  27 dB, offset +0.002: span 1..35 mean -4.97e-04 std 2.21e-04, span 1..34 mean +7.28e-07 std 2.41e-04
  no noise (-200 dB), every offset: span 1..35 mean -4.99e-04, span 1..34 below 1e-14, std below 1e-12

16-QAM, 20 dB, 192 channels, frame of first phase lock counted from the handoff frame:
  one handoff:            median 5, 90th and 99th never, never locked 30, 1319 frames lost on 158 channels
  re-estimate, floor 1/8: median 3, 90th 8, 99th 13, max 15, never locked 0, 560 frames lost on 164 channels
  re-estimate, floor 1/4: median 3, 90th 9, 99th 17, max never, never locked 1, 592 frames lost on 164 channels
Seeds 4100 and 4200 gave floor 1/8 maxima of 14 and 14 and floor 1/4 maxima of 17 and 18.

64-QAM, 27 dB, 48 channels, frames lost from the handoff frame on (lost in frames 1, 2, 3):
  no handoff:                  10 on 10 channels (10 0 0)
  one handoff, span 1..35:     48 on 21 channels, most 7 (21 10 8)
  one handoff, span 1..34:     25 on 21 channels, most 3 (21 2 2)
  re-estimate 1/8, span 1..35: 54 on 21 channels, most 8 (21 12 8)
  re-estimate 1/8, span 1..34: 24 on 21 channels, most 2 (21 3 0)
"""
import time

import numpy as np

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

# Shift cap of each rule, None for one handoff only
RULES = {"one handoff": None, "re-estimate, floor 1/8": 3, "re-estimate, floor 1/4": 2}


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

        # Hand off at the first payload symbol, zero under phase lock
        if position == HANDOFF_POSITION and frame:
            if frame == 1:
                gain = np.where(caps >= -1, 1.0, 0.0)
            else:
                gain = np.where(caps < 0, 0.0, 2.0 ** -np.minimum(caps, np.floor(np.log2(min(frame, 15)))))
            found = matches[:, -1] >= FOUND_MATCHES
            estimate = np.where(spans == 35, block_estimate(stripped, 35), block_estimate(stripped, 34))
            handoff = np.where(locked | ~found, 0.0, gain * estimate)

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


if __name__ == "__main__":
    log(f"Estimate error of one pilot block, 1 dB and 5 degrees of image, {BIAS_PHASES} phases (cycle/symbol)")
    image_bias()
    log("16-QAM at 20 dB, hierarchical, e3, 0xEB 0x33, offset within +-0.002, frames after the first handoff")
    lock_frames(192)
    log("64-QAM at 27 dB, e3, 0x26 0x2E, corrector on, 1 dB and 5 degrees of image, no offset")
    image_frames(48)
