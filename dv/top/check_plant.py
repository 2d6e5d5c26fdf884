#!/usr/bin/env python3
# Plant self-test check
import math
import sys
from pathlib import Path

import numpy as np

PILOT_LENGTH = 36
FRAME_LENGTH = 1476
PULSE_SPAN = 8
BITS = {0: 2, 1: 3, 2: 4, 3: 6}
failures = []


def check(condition, text):
    print(("ok    " if condition else "FAIL  ") + text, flush=True)
    if not condition:
        failures.append(text)


def gray_point(constellation, label):
    # QPSK and QAM levels follow the sign, outer and inner label bits
    if constellation == 0:
        return complex(-1 if label & 1 else 1, -1 if label & 2 else 1) / math.sqrt(2)
    if constellation == 1:
        for n in range(8):
            if n ^ (n >> 1) == label:
                return complex(math.cos(n * math.pi / 4), math.sin(n * math.pi / 4))
    if constellation == 2:
        i = (3 if label & 2 else 1) * (-1 if label & 1 else 1)
        q = (3 if label & 8 else 1) * (-1 if label & 4 else 1)
        return complex(i, q) / math.sqrt(10)
    levels = {(0, 0): 1, (0, 1): 3, (1, 1): 5, (1, 0): 7}
    i = levels[((label >> 1) & 1, (label >> 2) & 1)] * (-1 if label & 1 else 1)
    q = levels[((label >> 4) & 1, (label >> 5) & 1)] * (-1 if label & 8 else 1)
    return complex(i, q) / math.sqrt(42)


def raised_cosine(t, rolloff):
    t = np.asarray(t, dtype=float)
    out = np.sinc(t) * np.cos(np.pi * rolloff * t)
    denominator = 1.0 - (2.0 * rolloff * t) ** 2
    singular = np.abs(denominator) < 1e-9
    safe = np.where(singular, 1.0, denominator)
    return np.where(singular, np.pi / 4 * np.sinc(1 / (2 * rolloff)), out / safe)


def imbalance(setting):
    # The Q branch of the modulator has gain g and leads by phi
    g = 10 ** (setting["iq_gain"] / 20)
    turn = g * np.exp(1j * math.radians(setting["iq_phase"]))
    return (1 + turn) / 2, (1 - turn) / 2


def read_settings(run_dir):
    settings = {}
    for line in (run_dir / "settings.log").read_text().split("\n"):
        words = line.split()
        if not words:
            continue
        channel = int(words[0])
        settings[channel] = dict(
            kind=words[1], rate=float(words[2]), esn0=float(words[3]), freq=float(words[4]),
            phase=float(words[5]), phase_noise=float(words[6]), timing=float(words[7]),
            ppm=float(words[8]), rolloff=float(words[9]), amplitude=float(words[10]),
            frame_offset=int(words[11]), noise_off=int(words[12]), iq_gain=float(words[13]),
            iq_phase=float(words[14]), sequence=words[15] if len(words) > 15 else "")
    return settings


def main():
    run_dir = Path(sys.argv[1])
    pilot_file = Path(sys.argv[2])
    pilots = [int(x, 16) & 3 for x in pilot_file.read_text().split()]
    settings = read_settings(run_dir)
    symbols = {}
    for line in (run_dir / "symbols.log").read_text().split("\n"):
        words = line.split()
        if words:
            symbols.setdefault(int(words[0]), []).append(
                (int(words[1]), int(words[2]), int(words[3]), int(words[4]), int(words[5]),
                 complex(float(words[6]), float(words[7]))))
    samples = {}
    for line in (run_dir / "samples.log").read_text().split("\n"):
        words = line.split()
        if words:
            samples.setdefault(int(words[0]), []).append((int(words[1]), int(words[4]), int(words[5])))
    print(f"plant check: {len(symbols)} carriers with symbol records in {run_dir}", flush=True)

    # Constellations, labels and frame layout
    for channel, records in sorted(symbols.items()):
        setting = settings[channel]
        sequence = [int(c) for c in setting["sequence"]]
        bad_point = bad_frame = bad_pilot = 0
        energy = {}
        for index, frame, position, constellation, label, point in records:
            if position != (index + setting["frame_offset"]) % FRAME_LENGTH or \
               frame != (index + setting["frame_offset"]) // FRAME_LENGTH:
                bad_frame += 1
            if position < PILOT_LENGTH:
                if constellation != 0 or label != pilots[position]:
                    bad_pilot += 1
            elif constellation != sequence[frame % len(sequence)]:
                bad_frame += 1
            if abs(point - gray_point(constellation, label)) > 1e-6 or label >= 1 << BITS[constellation]:
                bad_point += 1
            if position >= PILOT_LENGTH:
                energy.setdefault(constellation, []).append(abs(point) ** 2)
        check(bad_point == 0, f"channel {channel}: every point is the Gray point of its label ({bad_point} wrong)")
        check(bad_frame == 0, f"channel {channel}: frame positions and constellation sequence ({bad_frame} wrong)")
        check(bad_pilot == 0, f"channel {channel}: pilot block holds the pilot sequence ({bad_pilot} wrong)")
        for constellation, values in sorted(energy.items()):
            mean = float(np.mean(values))
            tolerance = 4.0 * float(np.std(values)) / math.sqrt(len(values)) + 1e-3
            check(abs(mean - 1.0) < tolerance, f"channel {channel}: constellation {constellation} payload energy {mean:.3f}")

    # Waveform, offsets and noise against an independent synthesis
    for channel, records in sorted(samples.items()):
        setting = settings[channel]
        points = np.array([r[5] for r in symbols[channel]])
        slips = [700, 2300] if setting["kind"] == "slip" else []
        index = np.array([s[0] for s in samples[channel]])
        seen = np.array([complex(s[1], s[2]) for s in samples[channel]]) / 32768.0 / setting["amplitude"]
        t = PULSE_SPAN + setting["timing"] + index * 0.5 * (1 + setting["ppm"] * 1e-6)
        clean = np.zeros(len(t), dtype=complex)
        for k in range(len(points)):
            near = np.abs(t - k) < PULSE_SPAN
            clean[near] += points[k] * raised_cosine(t[near] - k, setting["rolloff"])
        phase = setting["phase"] + 2 * np.pi * setting["freq"] * t
        for slip in slips:
            phase = phase + np.where(t >= slip, np.pi / 2, 0.0)
        mu, nu = imbalance(setting)
        modulated = mu * clean + nu * np.conj(clean)
        expected = modulated * np.exp(1j * phase)
        settled = t > 2 * PULSE_SPAN
        if setting["iq_gain"] != 0.0 or setting["iq_phase"] != 0.0:
            # Fit both terms to the samples turned back by the carrier phase
            turned = seen[settled] * np.exp(-1j * phase[settled])
            basis = np.stack([clean[settled], np.conj(clean[settled])], axis=1)
            (mu_seen, nu_seen), *_ = np.linalg.lstsq(basis, turned, rcond=None)
            image_db = 10 * math.log10(abs(nu_seen) ** 2 / abs(mu_seen) ** 2)
            check(abs(mu_seen - mu) < 2e-3 and abs(nu_seen - nu) < 2e-3,
                  f"channel {channel}: modulator terms mu {mu_seen:.4f} and nu {nu_seen:.4f}, set "
                  f"{mu:.4f} and {nu:.4f} ({setting['iq_gain']} dB, {setting['iq_phase']} degrees, "
                  f"image at {image_db:.2f} dB)")
        if setting["noise_off"] and setting["phase_noise"] == 0.0:
            error = np.max(np.abs(seen[settled] - expected[settled]))
            check(error < 2e-3, f"channel {channel}: samples match the independent synthesis "
                  f"(largest error {error:.2e}, df*Ts {setting['freq']}, {setting['ppm']} ppm)")
        elif setting["noise_off"]:
            drift = np.angle(seen[settled] * np.conj(expected[settled]))
            steps = np.diff(np.unwrap(drift))
            measured = float(np.var(steps)) * 2.0
            check(abs(measured / setting["phase_noise"] - 1) < 0.25,
                  f"channel {channel}: phase noise {measured:.2e} rad^2 a symbol, set {setting['phase_noise']:.2e}")
        else:
            noise = seen[settled] - expected[settled]
            esn0 = 10 * math.log10(1.0 / float(np.mean(np.abs(noise) ** 2)))
            check(abs(esn0 - setting["esn0"]) < 0.3, f"channel {channel}: Es/N0 {esn0:.2f} dB, set {setting['esn0']}")
            check(abs(float(np.mean(noise.real))) < 0.02 and abs(float(np.mean(noise.imag))) < 0.02,
                  f"channel {channel}: noise has zero mean")
        if slips:
            unslipped = clean * np.exp(1j * (setting["phase"] + 2 * np.pi * setting["freq"] * t))
            late = t > slips[0] + PULSE_SPAN
            turned = np.angle(np.sum(seen[late] * np.conj(unslipped[late])))
            check(abs(turned - np.pi / 2) < 0.05, f"channel {channel}: forced slip turns the carrier by {math.degrees(turned):.1f} degrees")

    # Schedule: spacing, bursts, jitter and rates
    beats = [line.split() for line in (run_dir / "inputs.log").read_text().split("\n") if line.strip()]
    channels = np.array([int(b[1], 16) for b in beats])
    total = len(channels)
    for channel, setting in sorted(settings.items()):
        where = np.flatnonzero(channels == channel)
        if len(where) < 3:
            check(False, f"channel {channel}: only {len(where)} beats in the schedule")
            continue
        gaps = np.diff(where)
        share = len(where) / total * 400.0
        if setting["kind"] == "jitter":
            # An idle slot of the source can shorten a gap counted in beats
            threes = int(np.sum(gaps == 3))
            fives = int(np.sum(gaps == 5))
            check(threes + fives >= 0.8 * len(gaps) and threes > 0 and fives > 0,
                  f"channel {channel}: jittered gaps, {threes} of 3 and {fives} of 5 transfers in {len(gaps)}")
        elif setting["kind"] == "burst":
            check(int(np.sum(gaps == 1)) >= len(gaps) // 2, f"channel {channel}: bursts of back-to-back samples")
        else:
            check(int(gaps.min()) >= 4, f"channel {channel}: samples at least four transfers apart (least {gaps.min()})")
        check(abs(share - setting["rate"]) < max(0.05 * setting["rate"], 0.3),
              f"channel {channel}: {share:.2f} Msample/s of the stream, set {setting['rate']:.2f}")

    print(f"{len(failures)} checks failed", flush=True)
    print("TEST FAILED" if failures else "TEST PASSED")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
