# Model self-tests
import math
import os
import subprocess
import sys
import tempfile

import numpy as np

import bitexact as bx
import classifier as cl
import float_model as fm

HERE = os.path.dirname(os.path.abspath(__file__))
CORDIC_GAIN = 1.6467602540


def check(condition, text):
    if not condition:
        raise AssertionError(text)


# Constellations and labels
def test_constellations():
    for name in fm.CONSTELLATIONS:
        table = fm.points(name)
        check(abs(np.mean(np.abs(table) ** 2) - 1) < 1e-12, f"{name} energy")
        check(np.all(fm.label_of(table, name) == np.arange(len(table))), f"{name} labels")
    qpsk = fm.points("QPSK")
    check(qpsk[1].real < 0 < qpsk[1].imag and qpsk[2].imag < 0 < qpsk[2].real, "QPSK bits")
    psk = fm.points("8PSK")
    check(abs(np.angle(psk[3]) - 2 * np.pi / 4) < 1e-12, "8PSK label of point 2 is 3")
    qam = fm.points("64QAM") * np.sqrt(42)
    check(np.allclose(qam[[0, 4, 6, 2]].real, [1, 3, 5, 7]), "64-QAM inner and outer bits")
    return "unit energy and Gray labels of the four constellations"


# Hierarchical 16-QAM S-curve
def test_hierarchical_scurve():
    angles = np.deg2rad(np.arange(0.05, 45, 0.01))

    def first_jumps(hierarchical):
        curve = fm.s_curve_noiseless("16QAM", "e3", angles, hierarchical)
        steps = np.abs(np.diff(curve))
        return np.rad2deg(angles[1:][steps > 0.005])

    full = first_jumps(False)
    hier = first_jumps(True)
    check(abs(full[0] - 16.88) < 0.02 and abs(full[1] - 18.43) < 0.02, f"full jumps {full[:2]}")
    check(hier[0] > 26.0, f"hierarchical first jump {hier[0]}")
    return f"full decisions jump at {full[0]:.2f} and {full[1]:.2f} deg, hierarchical at {hier[0]:.2f} deg"


# Nested 64-QAM rings in real arithmetic, written from the parameters chapter
NESTED_RADII = np.sqrt([2, 10, 18, 26, 34, 50, 58, 74, 98])
NESTED_SLOPES = (None, 3 / 4, None, 3 / 4, 1 / 32, 1 / 2, 1 / 32, 1 / 32, None)
NESTED_DIAGONALS = (1, 2, 3, 3, 4, 5, 5, 6, 7)


def nested_reference(w):
    w = np.atleast_1d(np.asarray(w, dtype=complex))
    x = w.real * np.sqrt(42)
    y = w.imag * np.sqrt(42)
    a = np.abs(x)
    b = np.abs(y)
    large = np.maximum(a, b)
    small = np.minimum(a, b)
    eighth = np.pi / 8
    radius = np.maximum.reduce([large, large * np.cos(eighth) + small * np.sin(eighth),
                                (large + small) * np.cos(2 * eighth)])
    limits = (NESTED_RADII[:-1] + NESTED_RADII[1:]) / 2 * (1 + np.cos(eighth / 2)) / 2
    ring = np.sum(radius[:, None] >= limits[None, :], axis=1)
    out = np.zeros(len(w), dtype=complex)
    for k in range(len(w)):
        slope = NESTED_SLOPES[ring[k]]
        if slope is not None and small[k] < slope * large[k]:
            major, minor = NESTED_RADII[ring[k]], 0.0
        else:
            major = minor = NESTED_DIAGONALS[ring[k]]
        i, q = (major, minor) if a[k] >= b[k] else (minor, major)
        out[k] = (np.copysign(i, 1 if x[k] >= 0 else -1)
                  + 1j * np.copysign(q, 1 if y[k] >= 0 else -1)) / np.sqrt(42)
    return out


# Bit-exact decisions against real arithmetic
def test_decisions():
    source = fm.NoiseSource(3)
    names = {bx.MODE_QPSK: "QPSK", bx.MODE_8PSK: "8PSK", bx.MODE_16QAM: "16QAM",
             bx.MODE_64QAM: "64QAM"}
    checked = 0
    for mode, name in names.items():
        w = (source.gaussian(4000) + 1j * source.gaussian(4000)) * 0.8
        exact = fm.decide_full(w, name)
        for value, want in zip(w, exact):
            wi = int(round(value.real * 4096))
            wq = int(round(value.imag * 4096))
            ai, aq = bx.decide(wi, wq, mode, {})
            near = abs(ai / 4096 - want.real) > 1e-3 or abs(aq / 4096 - want.imag) > 1e-3
            if near:
                # Accept a difference only next to a decision boundary
                shifted = fm.decide_full(np.array([value * np.exp(1j * 0.002), value * np.exp(-1j * 0.002),
                                                   value * 1.002, value * 0.998]), name)
                check(np.any(np.abs(shifted - complex(ai, aq) / 4096) < 1e-3),
                      f"{name} decision of {value}: {ai, aq} against {want}")
            checked += 1

    # Hierarchical and nested sets against the real thresholds
    references = {"16QAM": lambda v: fm.decide(v, "16QAM", hierarchical=True),
                  "64QAM": nested_reference}
    for mode, name in ((bx.MODE_16QAM, "16QAM"), (bx.MODE_64QAM, "64QAM")):
        w = (source.gaussian(4000) + 1j * source.gaussian(4000)) * 0.8
        exact = references[name](w)
        for value, want in zip(w, exact):
            wi = int(round(value.real * 4096))
            wq = int(round(value.imag * 4096))
            ai, aq = bx.decide(wi, wq, mode, {}, acquisition=True)
            if abs(ai / 4096 - want.real) > 1e-3 or abs(aq / 4096 - want.imag) > 1e-3:
                nearby = [references[name](np.array([value + complex(dx, dy) * 4e-4]))[0]
                          for dx in (-1, 0, 1) for dy in (-1, 0, 1)]
                check(any(abs(n - complex(ai, aq) / 4096) < 1e-3 for n in nearby),
                      f"{name} acquisition decision of {value}: {ai, aq} against {want}")
            checked += 1
    return f"{checked} decisions agree with real arithmetic"


# Rotation CORDIC against real arithmetic
def test_cordic_rotate():
    source = fm.NoiseSource(4)
    worst = 0.0
    for _ in range(3000):
        i = int(source.integers(1, 28000)[0]) - 14000
        q = int(source.integers(1, 28000)[0]) - 14000
        phase = int(source.integers(1, 1 << 24)[0])
        out = bx.cordic_rotate(i, q, phase)
        want = complex(i, q) * CORDIC_GAIN * np.exp(-2j * np.pi * phase / 2**24)
        error = abs(complex(*out) - want)
        worst = max(worst, error - abs(want) * 1.3e-4)
    check(worst < 2.0, f"rotation error {worst:.2f} LSB beyond the angle residue")
    return f"3000 rotations within {worst:.2f} LSB plus the residual angle"


# Vectoring CORDIC against atan2, on inputs normalized as the estimator does
def test_cordic_vector():
    source = fm.NoiseSource(6)
    worst = 0
    for _ in range(3000):
        x = int(source.integers(1, 32768)[0]) - 16384
        y = int(source.integers(1, 32768)[0]) - 16384
        if max(abs(x), abs(y)) < 8192:
            continue
        angle = bx.cordic_vector(x, y, 16)
        want = (np.arctan2(y, x) / (2 * np.pi)) % 1.0 * 2**20
        error = (angle - want + 2**19) % 2**20 - 2**19
        worst = max(worst, abs(error))
    check(worst < 96, f"vector angle error {worst:.1f} units of 2^-20 cycle")
    return f"angles within {worst:.1f} units of 2^-20 cycle"


# Gain control tables
def test_agc_tables():
    check(bx.EXP_TABLE[0] == 32768 and bx.EXP_TABLE[127] == 65182, "EXP table ends")
    check(bx.LOG_TABLE[0] == 0 and bx.LOG_TABLE[127] == 127, "LOG table ends")
    state = bx.AgcState()
    config = bx.Config()
    out = bx.agc_sample(state, 8192, -8192, 0, config)
    check(out == (1024, -1024, 4096), f"unit gain gives {out}")
    return "tables and the unit gain of the reset configuration"


# Power side of gain control, driven measure by measure
def agc_measures(state, measures, config, lock=1):
    """Run (position, power) measures and return the steps written, as
    (index, step, coarse)."""
    written = []
    for index, (position, power) in enumerate(measures):
        pending = (state.slot_pending, state.slot_step, state.slot_coarse, state.slot_apply)
        state.slot_pending = False
        bx.agc_power(state, power, index % 256, config, lock, position)
        if state.slot_pending:
            written.append((index, state.slot_step, state.slot_coarse))
        else:
            state.slot_pending, state.slot_step, state.slot_coarse, state.slot_apply = pending
    return written


def block_only_steps(measures, config):
    """Steps of a block average that ignores the pilots."""
    code = config.gain_block_code
    steps = []
    total = 0
    count = 0
    for index, (_, power) in enumerate(measures):
        total += min((power + 4) >> 3, 2047)
        count += 1
        if count == 1 << (code + 4):
            k, m = bx.log2_parts(total, 22)
            error = 4 * config.gain_target - (128 * (k - code - 11) + bx.LOG_TABLE[m])
            steps.append((index, min(max((error + 4) >> 3, -32), 31), False))
            total = 0
            count = 0
    return steps


def locked_frames(frames, pilot_power, payload_power, first_pilots=None):
    """Measures of whole locked frames from position 0, pilots 0 to 3 at their own power."""
    measures = []
    for frame in range(frames):
        for position in range(bx.FRAME_LENGTH):
            if position < bx.GAIN_VOTE_PILOTS and first_pilots is not None:
                power = first_pilots[frame][position]
            elif position < bx.PILOT_LENGTH:
                power = pilot_power[frame]
            else:
                power = payload_power[frame]
            measures.append((position, power))
    return measures


def test_agc_pilot_step():
    config = bx.Config()

    # A settled channel, whose pilots never vote, writes the block average's steps
    rng = np.random.default_rng(3)
    measures = [(k % bx.FRAME_LENGTH, int(1024 * rng.uniform(0.6, 1.6))) for k in range(4 * 1476)]
    got = agc_measures(bx.AgcState(), measures, config)
    want = block_only_steps(measures, config)
    check(got == want and len(got) == len(measures) // 64,
          f"settled channel: {len(got)} steps, block average {len(want)}, first {got[:2]} {want[:2]}")

    # Pilots 6.02 dB above the target take the pilot section and one coarse step of one octave
    state = bx.AgcState()
    measures = locked_frames(2, [1024, 4096], [1024, 1024])
    got = agc_measures(state, measures, config)
    pilot = [w for w in got if w[2]]
    check(pilot == [(1476 + 19, -16, True)], f"pilot steps {pilot}")
    inside = [w for w in got if 1476 + 4 <= w[0] < 1476 + 36 and not w[2]]
    check(not inside, f"block steps inside the pilot section {inside}")
    after = [w[0] - 1476 for w in got if w[0] > 1476 + 19]
    check(after and after[0] == 36 + 63, f"first block after the section ends at {after[:1]}")

    # Every level of the pilot step's range, both directions
    for octaves in (-1.5, -1.0, -0.75, 0.75, 1.0, 2.0):
        state = bx.AgcState()
        level = int(round(1024 * 2 ** (2 * octaves)))
        got = agc_measures(state, locked_frames(1, [level], [1024]), config)
        pilot = [w for w in got if w[2]]
        check(len(pilot) == 1 and abs(8 * pilot[0][1] + 128 * octaves) <= 4,
              f"{octaves:+} octave: pilot steps {pilot}")

    # The bank word keeps v in its top bits at positions 0 to 35 and clears it at 35
    state = bx.AgcState()
    for position in range(bx.PILOT_LENGTH):
        bx.agc_power(state, 4096, position, config, 1, position)
        vote = ((state.block_count >> 10) & 1) << 1 | ((state.accumulator >> 21) & 1)
        want = min(position + 1, 3) if position < 35 else 0
        check(vote == want, f"v = {vote} after position {position}, {want} expected")
    check((state.block_count, state.accumulator) == (0, 0), "word after position 35")

    # Two votes of four leave the block running through the pilots
    first = [[4096, 4096, 1024, 1024]]
    measures = locked_frames(1, [1024], [1024], first)
    got = agc_measures(bx.AgcState(), measures, config)
    check(got == block_only_steps(measures, config) and not any(w[2] for w in got),
          f"two votes: {got[:3]}")

    # Three votes and pilots within the dead band write no pilot step
    first = [[4096, 4096, 4096, 1024]]
    measures = locked_frames(1, [1300], [1024], first)
    got = agc_measures(bx.AgcState(), measures, config)
    check(not any(w[2] for w in got) and got[0][0] == 36 + 63,
          f"dead band: {got[:2]}")

    # Freeze takes the section but writes no step
    frozen = bx.Config(mode_word=0x00010621)
    got = agc_measures(bx.AgcState(), locked_frames(1, [4096], [4096]), frozen)
    check(got == [], f"frozen channel wrote {got}")

    # Block code 7 counts 1024 symbols under frame lock and 2048 without it
    long_blocks = bx.Config(gain_word=0x07001000)
    locked = agc_measures(bx.AgcState(), [(36 + k, 1024) for k in range(1024)], long_blocks)
    free = agc_measures(bx.AgcState(), [(0, 1024)] * 2048, long_blocks, lock=0)
    check(locked == [(1023, 0, False)] and free == [(2047, 0, False)],
          f"code 7 blocks end at {locked} locked and {free} free")

    # A free block over 1023 symbols is dropped at the first locked measure, one of 1023 ends
    for held, want in ((1500, []), (1024, []), (1023, [(0, 0, False)])):
        state = bx.AgcState()
        state.block_count, state.accumulator = held, 128 * held
        got = agc_measures(state, [(36, 1024)], long_blocks)
        check(got == want and (state.block_count, state.accumulator) == (0, 0),
              f"free block of {held} at lock: {got}, word {state.block_count} {state.accumulator}")

    # A commit that lowers the block code drops the block in progress without a step
    state = bx.AgcState()
    agc_measures(state, [(36 + k, 1024) for k in range(500)], bx.Config(gain_word=0x06001000))
    got = agc_measures(state, [(536 + k, 1024) for k in range(17)], bx.Config(gain_word=0x00001000))
    check(got == [(16, 0, False)], f"block code lowered in mid-block: {got}")

    # A silent channel raises its gain at every block length
    got = agc_measures(bx.AgcState(), [(0, 0)] * 512, bx.Config(gain_word=0x05001000), lock=0)
    check(got == [(511, 31, False)], f"silent channel at code 5: {got}")

    # Pilots 15 dB above unit energy against a target of +6 dB are measured unclipped
    high = bx.Config(gain_word=0x02401000)
    got = agc_measures(bx.AgcState(), locked_frames(1, [32382], [32382]), high)
    pilot = [w for w in got if w[2]]
    check(pilot == [(19, -24, True)], f"pilots at +15 dB, target +6 dB: {pilot}")

    # The sample side applies a coarse step eight times over, at the count modulo 32
    state = bx.AgcState()
    state.log_gain = 0
    state.slot_pending, state.slot_step, state.slot_coarse = True, -16, True
    state.slot_apply = (40 + bx.GAIN_LEAD_SAMPLES) % 32
    gains = [bx.agc_sample(state, 0, 0, count, config)[2] for count in range(41, 58)]
    check(gains[:-2] == [4096] * 15 and gains[-2:] == [2048, 2048], f"coarse step gains {gains}")
    return ("block steps unchanged without a vote, one coarse step from -1.5 to +2 octaves, v kept "
            "and cleared, dead band, freeze, code 7 under lock, long blocks dropped, silent channel, "
            "unclipped pilots, coarse apply at count mod 32")


# Carrier level stepped at a frame start, through the whole channel
def test_agc_level_step():
    results = []
    for step_db in (6.0, -6.0):
        source = fm.NoiseSource(11)
        start = 700
        _, symbols = fm.frame_symbols(source, 6, "QPSK", start=start)
        samples = fm.waveform(symbols, delay=0.3) + fm.awgn(source, 2 * len(symbols), 30) * np.sqrt(0.5)
        step_symbol = 4 * bx.FRAME_LENGTH - start
        samples[2 * step_symbol:] *= 10 ** (step_db / 20)
        amplitude = 0.125 if step_db > 0 else 0.25
        words = fm.sample_words(samples, amplitude)
        channel = bx.ChannelModel(0)
        config = bx.Config(gain_word=0x02000000 | round(4096 / (amplitude * CORDIC_GAIN)))
        gains = {}
        symbol = 0
        for count, word in enumerate(words):
            _, record = channel.front(int(word), count % 256, config, 0, 0)
            if record is None:
                continue
            symbol += 1
            flags = record["flags"]
            if flags["frame_lock"]:
                frame = round((symbol + start - flags["frame_position"]) / bx.FRAME_LENGTH)
                gains[(frame, flags["frame_position"])] = channel.agc.log_gain

        # The gain at the first payload symbol of the stepped frame follows the step
        before = gains[(3, 1475)]
        after = gains[(4, 36)]
        want = before - 128 * step_db / (20 * np.log10(2))
        check(abs(after - want) <= 8,
              f"{step_db:+} dB: L {before} before, {after} at position 36, {want:.1f} expected")
        results.append(f"{step_db:+.0f} dB: L {before} to {after}")
    return ", ".join(results) + " by payload position 36"


# Clean QPSK carrier through the whole symbol path
def test_channel_clean():
    source = fm.NoiseSource(5)
    start = 700
    labels, symbols = fm.frame_symbols(source, 4, "QPSK", start=start)
    n = np.arange(len(symbols))
    received = symbols * np.exp(1j * (0.7 + 2 * np.pi * 2e-4 * n))
    samples = fm.waveform(received, delay=0.3) + fm.awgn(source, 2 * len(symbols), 30) * np.sqrt(0.5)
    words = fm.sample_words(samples, 0.25)
    channel = bx.ChannelModel(0)
    config = bx.Config()
    records = []
    for count, word in enumerate(words):
        _, record = channel.front(int(word), count % 256, config, 0, 0)
        if record is not None:
            records.append(record)
    starts = [k for k, r in enumerate(records) if r["flags"]["frame_start"]]
    check(len(starts) >= 2, f"frame starts {starts}")

    # Compare decisions from the first payload of the first full locked frame on
    first_frame = fm.PAYLOAD_LENGTH + 36 - start
    agree = 0
    total = 0
    for k in range(starts[0] + 36, len(records)):
        record = records[k]
        frame = (k - starts[0]) // 1476
        index = first_frame + 1476 * (frame + 1) + record["flags"]["frame_position"]
        if index >= len(labels):
            break
        wi, wq = record["symbol"]
        agree += ((wi < 0) | ((wq < 0) << 1)) == labels[index]
        total += 1
    power = np.mean([r["power"] for r in records[-1000:]]) / 1024
    check(agree == total and total > 2000, f"{agree} of {total} labels")
    check(abs(10 * np.log10(power)) < 0.5, f"symbol power {power:.3f}")
    return f"frame lock, {agree} of {total} labels, symbol power {10 * np.log10(power):+.2f} dB"


# Timing recovery on a clean signal with a clock offset
def test_timing():
    source = fm.NoiseSource(8)
    _, symbols = fm.random_symbols(source, 4000, "QPSK")
    times = np.arange(8000) * 0.5 * (1 + 2e-4) - 0.37
    samples = np.zeros(8000, dtype=complex)
    for offset in range(-12, 13):
        index = np.floor(times).astype(int) + offset
        valid = (index >= 0) & (index < len(symbols))
        samples[valid] += symbols[index[valid]] * fm.raised_cosine(times[valid] - index[valid], 0.35)
    state = bx.TimingState()
    config = bx.Config()
    out = []
    for value in samples:
        i = int(round(value.real * 4096 * 0.6))
        q = int(round(value.imag * 4096 * 0.6))
        strobe, _, yi, yq = bx.timing_sample(state, i, q, config)
        if strobe:
            out.append(complex(yi, yq) / (4096 * 0.6))
    tail = np.array(out[-1000:])
    evm = np.mean(np.abs(tail - fm.decide_full(tail, "QPSK")) ** 2)
    check(10 * np.log10(evm) < -25, f"EVM {10 * np.log10(evm):.1f} dB")
    return f"{len(out)} strobes, EVM {10 * np.log10(evm):.1f} dB after lock"


# Noiseless nested S-curve in the signal format: odd, continuous through zero, first step
def test_nested_scurve():
    config = bx.Config(mode_word=0x00000124)
    table = fm.points("64QAM")
    flags = {"frame_lock": 0, "pilot": 0}

    def curve(degrees):
        turned = table * np.exp(1j * np.deg2rad(degrees))
        return sum(bx.phase_error(int(round(v.real * 4096)), int(round(v.imag * 4096)), config,
                                  flags, 0) for v in turned) / 128 / len(table)

    angles = np.round(np.arange(0.02, 30.0, 0.02), 2)
    positive = np.array([curve(t) for t in angles])
    negative = np.array([curve(-t) for t in angles])
    oddness = np.max(np.abs(positive + negative))
    check(oddness < 1 / 128, f"S-curve not odd, worst |S(t) + S(-t)| {oddness:.4f}")
    check(abs(curve(0.0)) < 1 / 128, f"S-curve at zero {curve(0.0):.4f}")
    check(positive[0] > 0 and positive[0] < 0.01, f"S-curve at 0.02 deg {positive[0]:.4f}")
    steps = np.abs(np.diff(positive))
    first = angles[1:][steps > 0.005]
    first_step = first[0] if len(first) else None
    check(first_step is not None and abs(first_step - 18.43) < 0.1,
          f"first step of the nested e3 S-curve at {first_step} deg")
    check(np.all(positive[angles >= 2] > 0), "S-curve not positive from 2 deg")
    return (f"odd within {oddness:.4f}, {positive[0]:.4f} at 0.02 deg, first step at "
            f"{first_step:.2f} deg")


# Lock detector held at a phase error: no lock at or above the threshold angle
LOCK_ANGLES = {("QPSK", False): (15, 6), ("8PSK", False): (10, 4), ("16QAM", False): (10, 4),
               ("16QAM", True): (10, 2), ("64QAM", False): (6, 1), ("64QAM", True): (6, 1)}


def held_lock(name, hierarchical, degrees, es_n0_db, count, seed):
    """First symbol that declares lock with the phase error held, or None."""
    mode = fm.CONSTELLATIONS.index(name) + 1
    config = bx.Config(mode_word=0x00000020 | mode | (int(hierarchical) << 8))
    source = fm.NoiseSource(seed)
    _, symbols = fm.random_symbols(source, count, name)
    received = symbols * np.exp(1j * np.deg2rad(degrees)) + fm.awgn(source, count, es_n0_db)
    lock = bx.LockState()
    flags = {"frame_lock": 0, "pilot": 0}
    for n, value in enumerate(received):
        wi = max(-32768, min(32767, int(round(value.real * 4096))))
        wq = max(-32768, min(32767, int(round(value.imag * 4096))))
        error = bx.phase_error(wi, wq, config, flags, lock.locked)
        if bx.lock_update(lock, error, n % 256, config, flags) == "acquired":
            return n
    return None


def test_lock_thresholds():
    results = []
    for (name, hierarchical), (above, below) in LOCK_ANGLES.items():
        period = 45 if name == "8PSK" else 90
        for es_n0 in (20.0, 30.0):
            for degrees in (above, above + 3, 20, 30, 35, 40, 45):
                folded = abs((degrees + period / 2) % period - period / 2)
                if folded < above:
                    continue
                first = held_lock(name, hierarchical, degrees, es_n0, 4000, 41 + degrees)
                check(first is None, f"{name} hierarchical={hierarchical} locked at {degrees} deg, "
                                     f"{es_n0} dB, symbol {first}")
            for degrees in (0, below):
                first = held_lock(name, hierarchical, degrees, es_n0, 2000, 43 + degrees)
                check(first is not None, f"{name} hierarchical={hierarchical} never locked at "
                                         f"{degrees} deg, {es_n0} dB")
        results.append(f"{name}{' hierarchical' if hierarchical else ''}")
    return f"no lock at or above the threshold angle, lock at or below the lock angle: {', '.join(results)}"


# Band-fitted Farrow interpolator, fixed point against real arithmetic
def test_farrow():
    source = fm.NoiseSource(31)

    # Widths of B and C over every corner of the history and a grid of fractions
    worst_b = 0
    worst_c = 0
    low = -(1 << (bx.HISTORY_WIDTH - 1))
    high = (1 << (bx.HISTORY_WIDTH - 1)) - 1
    corners = [(a, b, c, d) for a in (low, high) for b in (low, high) for c in (low, high)
               for d in (low, high)]
    for history in corners:
        v1, v2, v3 = ((sum(2 * w * x for w, x in zip(row, history)) + 8) >> 4
                      for row in bx.FARROW_WEIGHTS)
        for fraction in range(0, 32768, 64):
            b = 2 * v2 + ((v3 * fraction) >> 14)
            c = 2 * v1 + ((b * fraction) >> 15)
            worst_b = max(worst_b, abs(b))
            worst_c = max(worst_c, abs(c))
    check(worst_b < 32768 and worst_c < 32768, f"|B| up to {worst_b}, |C| up to {worst_c}")

    # Fixed point within a few output LSBs of the real polynomial, exact at u = 0
    history = source.integers(4 * 3000, 2 * (high + 1)).reshape(-1, 4) + low
    fractions = source.integers(3000, 32768)
    worst = 0.0
    for row, fraction in zip(history, fractions):
        fixed = bx.farrow(*[int(x) for x in row], int(fraction))
        real = 32 * fm.farrow(*row.astype(float), fraction / 32768)
        worst = max(worst, abs(fixed - real))
        check(bx.farrow(*[int(x) for x in row], 0) == 32 * int(row[1]), "Y differs from X0 at u = 0")
    check(worst < 8.0, f"fixed point differs by {worst:.2f} LSB, 8 LSB of Y allowed")

    # Error on a raised-cosine signal at half a sample, against cubic Lagrange
    _, symbols = fm.random_symbols(source, 20000, "16QAM")
    samples = fm.waveform(symbols)
    middle = fm.waveform(symbols, delay=-0.25)
    x = [samples[k:len(samples) - 3 + k] for k in range(4)]
    exact = middle[1:len(samples) - 2]
    fitted = fm.farrow(*x, 0.5)
    lagrange = (-x[0] + 9 * x[1] + 9 * x[2] - x[3]) / 16
    keep = slice(200, -200)
    power = np.mean(np.abs(exact[keep]) ** 2)
    fitted_db = 10 * np.log10(np.mean(np.abs(fitted[keep] - exact[keep]) ** 2) / power)
    lagrange_db = 10 * np.log10(np.mean(np.abs(lagrange[keep] - exact[keep]) ** 2) / power)
    check(fitted_db < lagrange_db - 5, f"fitted {fitted_db:.1f} dB, Lagrange {lagrange_db:.1f} dB")
    return (f"|B| <= {worst_b}, |C| <= {worst_c}, fixed point within {worst:.2f} LSB, error at "
            f"u = 1/2 {fitted_db:.1f} dB against {lagrange_db:.1f} dB for Lagrange")


# Timing words and the phase queue word at their limits and rounding points
def floor_word(value, offset, divisor, bits):
    return max(-(1 << (bits - 1)), min((1 << (bits - 1)) - 1, math.floor((value + offset) / divisor)))


def test_loop_words():
    check((bx.HISTORY_WIDTH, bx.GARDNER_WIDTH, bx.TIMING_ERROR_WIDTH, bx.LOOP_ERROR_WIDTH)
          == (9, 7, 7, 9), "word widths")

    # Pin the rounding steps and the clamps
    pinned = {bx.history_word: ((-32768, -256), (-8209, -256), (-8208, -256), (-8207, -256),
                                (-17, -1), (-16, 0), (15, 0), (16, 1), (47, 1), (48, 2),
                                (8143, 254), (8144, 255), (8175, 255), (8176, 255), (32767, 255)),
              bx.gardner_word: ((-32768, -64), (-8257, -64), (-8256, -64), (-65, -1), (-64, 0),
                                (63, 0), (64, 1), (8127, 63), (8128, 63), (32767, 63)),
              bx.timing_error_word: ((-16256, -64), (-4129, -64), (-4128, -64), (-33, -1),
                                     (-32, 0), (31, 0), (32, 1), (4063, 63), (4064, 63),
                                     (16256, 63)),
              bx.loop_error: ((-512, -255), (-256, -255), (-255, -255), (-1, -1), (0, 0),
                              (255, 255), (256, 255), (511, 255))}
    for quantizer, pairs in pinned.items():
        for value, word in pairs:
            got = quantizer(value)
            check(got == word, f"{quantizer.__name__}({value}) = {got}, expected {word}")

    # Sweep every 16-bit sample and interpolant, and every error of two Gardner words
    for value in range(-32768, 32768):
        check(bx.history_word(value) == floor_word(value, 16, 32, 9), f"history word of {value}")
        check(bx.gardner_word(value) == floor_word(value, 64, 128, 7), f"Gardner word of {value}")
    largest = 2 * 64 * 127
    for raw in range(-largest, largest + 1):
        check(bx.timing_error_word(raw) == floor_word(raw, 32, 64, 7), f"timing error of {raw}")

    # The derotator takes only 9-bit queue words
    state = bx.DerotatorState()
    for word in (-256, 255):
        bx.derotator_write_error(state, 0, word)
    for word in (-257, 256, 511):
        try:
            bx.derotator_write_error(state, 0, word)
        except ValueError:
            continue
        raise AssertionError(f"queue word {word} accepted")

    # The phase vectors give E and the queue word, the timing loop takes E with two more bits
    lines = bx.run_unit_vectors("phase", ["0 9000 100 1 2 0 0 0", "0 100 9000 1 2 0 0 0",
                                          "0 3000 2800 1 2 0 0 0"])
    check(lines == ["0 -278 -255", "0 278 255", "0 -6 -6"], f"phase vectors {lines}")
    moves = 0
    source = fm.NoiseSource(51)
    for _ in range(2000):
        r = [int(v) for v in source.integers(6, 1 << 16)]
        config = bx.Config()
        config.timing_alpha = (r[0] % 8, r[1] % 32)
        config.timing_beta = (r[2] % 8, r[3] % 32)
        state = bx.TimingState()
        state.integrator = r[4] % 4096 - 2048
        error = r[5] % 128 - 64
        state.queue[0] = error
        before = (1 << 31) + 16 * state.integrator
        integrator = state.integrator
        strobe, count, _, _ = bx.timing_sample(state, 0, 0, config)
        check(strobe and count == 0, "no strobe at the boundary")
        m_alpha, x_alpha = config.timing_alpha
        m_beta, x_beta = config.timing_beta
        kick = math.floor(m_alpha * error * 2.0 ** (28 - x_alpha))
        kick = (kick + (1 << 31)) % (1 << 32) - (1 << 31)
        want_nco = min(max(before + kick, 1), (1 << 32) - 1)
        want_integrator = integrator + math.floor(m_beta * error * 2.0 ** (24 - x_beta))
        want_integrator = max(-(1 << 20), min((1 << 20) - 1, want_integrator))
        check(state.nco == want_nco, f"NCO {state.nco}, expected {want_nco}")
        check(state.integrator == want_integrator,
              f"integrator {state.integrator}, expected {want_integrator}")
        moves += int(kick != 0)
    check(moves > 1000, f"only {moves} loop updates moved the NCO")
    return (f"history, Gardner and timing error words over their whole input ranges, the queue "
            f"clamp at +-255 and its 9-bit port, phase vectors with the queue word, and 2000 "
            f"timing loop updates of which {moves} moved the NCO")


# Gardner word shift g of the power target, and its steps as the timing chapter lists them
GARDNER_SHIFTS = {-40: 7, -41: 6, -104: 6, -105: 5, 0: 7, -128: 5, -8: 7, -9: 7, 23: 7, 24: 8, 87: 8,
                  88: 9, 127: 9}
GARDNER_STEPS = ((-128, 5), (-104, 6), (-40, 7), (24, 8), (88, 9))


def gain_word_of(target):
    return ((target & 0xFF) << 16) | 0x1000


def test_gardner_level():
    # g from the register's target at both sides of every step, and at every target from the list
    for target, level_shift in GARDNER_SHIFTS.items():
        config = bx.Config(gain_word=gain_word_of(target))
        check(config.gain_target == target, f"target {target} decoded as {config.gain_target}")
        check(bx.gardner_shift(config) == level_shift,
              f"target {target}: g {bx.gardner_shift(config)}, {level_shift} expected")
    for target in range(-128, 128):
        want = max(level for start, level in GARDNER_STEPS if start <= target)
        got = bx.gardner_shift(bx.Config(gain_word=gain_word_of(target)))
        check(got == want, f"target {target}: g {got}, {want} expected")

    # Every interpolant at g = 5 to 9 against sat7(floor((Y + 2^(g-1)) / 2^g))
    for level_shift in (5, 6, 7, 8, 9):
        for value in range(-32768, 32768):
            want = floor_word(value, 1 << (level_shift - 1), 1 << level_shift, 7)
            check(bx.gardner_word(value, level_shift) == want,
                  f"g {level_shift}: Gardner word of {value} is {bx.gardner_word(value, level_shift)}")
    check([bx.gardner_word(v, 5) for v in (-17, -16, 15, 16, 2015, 2016, -2064, -2065)]
          == [-1, 0, 0, 1, 63, 63, -64, -64], "pinned words at g = 5")
    check([bx.gardner_word(v, 9) for v in (-257, -256, 255, 256, 32511, 32512, -32768)]
          == [-1, 0, 0, 1, 63, 63, -64], "pinned words at g = 9")

    # The timing pass stores the words of its own interpolants at the target's g
    source = fm.NoiseSource(54)
    stored = 0
    for target, level_shift in ((0, 7), (-64, 6), (-128, 5), (64, 8), (127, 9)):
        config = bx.Config(gain_word=gain_word_of(target))
        state = bx.TimingState()
        state.integrator = 40000
        amplitude = 4096 * 2 ** (target / 64)
        values = (source.gaussian(3000) + 1j * source.gaussian(3000)) * amplitude * 0.7
        for value in values:
            mid_before = state.mid_valid
            strobe, _, yi, yq = bx.timing_sample(state, int(value.real), int(value.imag), config)
            words = tuple(floor_word(y, 1 << (level_shift - 1), 1 << level_shift, 7) for y in (yi, yq))
            if strobe:
                check(state.strobe_previous == words, f"target {target}: strobe words "
                      f"{state.strobe_previous}, {words} expected")
                stored += 1
            elif state.mid_valid and not mid_before:
                check(state.mid_previous == words, f"target {target}: mid words "
                      f"{state.mid_previous}, {words} expected")
                stored += 1
    check(stored > 5000, f"only {stored} words stored")

    # The timing vectors take the target as an optional last field
    lines = [f"0 {int(v.real)} {int(v.imag)} 27 30 0" for v in
             (source.gaussian(600) + 1j * source.gaussian(600)) * 1500]
    plain = bx.run_unit_vectors("timing", lines)
    low = bx.run_unit_vectors("timing", [line + " -128" for line in lines])
    state = bx.TimingState()
    config = bx.Config(gain_word=gain_word_of(-128))
    config.timing_alpha, config.timing_beta = (1, 7), (1, 16)
    direct = []
    for line in lines:
        _, i, q = (int(v) for v in line.split()[:3])
        strobe, count, yi, yq = bx.timing_sample(state, i, q, config)
        direct.append(f"0 {int(strobe)} {count} {yi} {yq}")
    check(low == direct and low != plain, "timing vectors ignore the target field")
    return (f"g of 5 to 9 at targets {', '.join(str(t) for t in GARDNER_SHIFTS)} and at every target "
            f"against the listed steps, every interpolant's word at g = 5 to 9, {stored} stored words "
            "of the timing pass at targets 0, -64, -128, 64 and 127, and the target field of the "
            "timing vectors")


# History level h of the power target, the rounding of the arriving sample and the scaled interpolant
HISTORY_LEVELS = {-128: 0, -9: 0, 0: 0, 23: 0, 24: 1, 87: 1, 88: 2, 127: 2}
HISTORY_STEPS = ((-128, 0), (24, 1), (88, 2))
HISTORY_PINS = {0: ((-17, -1), (-16, 0), (15, 0), (16, 1), (8143, 254), (8144, 255), (32767, 255),
                    (-8208, -256), (-32768, -256)),
                1: ((-33, -1), (-32, 0), (31, 0), (32, 1), (95, 1), (96, 2), (16287, 254),
                    (16288, 255), (32767, 255), (-16352, -255), (-16353, -256), (-32768, -256)),
                2: ((-65, -1), (-64, 0), (63, 0), (64, 1), (32575, 254), (32576, 255), (32767, 255),
                    (-32576, -254), (-32577, -255), (-32768, -256))}


def spec_interpolant(words, fraction, level):
    """Step 4 of the timing recovery's per-sample operation on X-1, X0, X1 and X2."""
    w_m1, w_0, w_1, w_2 = (2 * x for x in words)
    s1 = -46 * w_m1 - 32 * w_0 + 97 * w_1 - 24 * w_2
    s2 = 68 * w_m1 - 127 * w_0 + 63 * w_1 + w_2
    s3 = -22 * w_m1 + 63 * w_0 - 64 * w_1 + 23 * w_2
    v1, v2, v3 = ((s + 8) >> 4 for s in (s1, s2, s3))
    b = 2 * v2 + ((v3 * fraction) >> 14)
    c = 2 * v1 + ((b * fraction) >> 15)
    z = (c * fraction) >> 12
    return max(-32768, min(32767, 2 ** level * (16 * w_0 + ((z * 21845 + 65536) >> 17))))


def spec_instant(phase, integrator):
    """Steps 2 and 3: the interpolant that a sample computes as (strobe, U), or None for a skip."""
    step = 2 ** 31 + 16 * integrator
    distance = (2 ** 31 - phase % 2 ** 31) % 2 ** 31
    strobe_first = ((phase + distance) % 2 ** 32) >> 31 == 0
    if distance + 2 ** 31 < step:
        return True, distance >> 16 if strobe_first else 32767
    if distance < step:
        return strobe_first, distance >> 16
    return None


def test_history_level():
    # Check h at each step and at every target
    for target, level in HISTORY_LEVELS.items():
        config = bx.Config(gain_word=gain_word_of(target))
        check(bx.history_level(config) == level,
              f"target {target}: h {bx.history_level(config)}, {level} expected")
    for target in range(-128, 128):
        config = bx.Config(gain_word=gain_word_of(target))
        want = max(level for start, level in HISTORY_STEPS if start <= target)
        check(bx.history_level(config) == want == max(0, bx.gardner_shift(config) - 7),
              f"target {target}: h {bx.history_level(config)}, {want} expected")

    # Round every 16-bit sample at h = 0 to 2
    for level, pins in HISTORY_PINS.items():
        for value, word in pins:
            check(bx.history_word(value, level) == word,
                  f"h {level}: word of {value} is {bx.history_word(value, level)}, {word} expected")
        for value in range(-32768, 32768):
            want = floor_word(value, 1 << (4 + level), 1 << (5 + level), 9)
            check(bx.history_word(value, level) == want, f"h {level}: word of {value}")

    # Compare the interpolant with step 4 at every corner and on random words
    source = fm.NoiseSource(57)
    corners = [(a, b, c, d) for a in (-256, 255) for b in (-256, 255) for c in (-256, 255)
               for d in (-256, 255)]
    words = [tuple(int(v) for v in row) for row in source.integers(4 * 4000, 512).reshape(-1, 4) - 256]
    fractions = [int(v) for v in source.integers(4000, 32768)]
    compared = 0
    for level in (0, 1, 2):
        for history, fraction in list(zip(words, fractions)) + [(c, f) for c in corners
                                                               for f in (0, 1, 16384, 32767)]:
            want = spec_interpolant(history, fraction, level)
            got = bx.farrow(*history, fraction, level)
            check(got == want, f"h {level}: Y of {history} at U {fraction} is {got}, {want} expected")
            compared += 1
        check(bx.farrow(100, -37, 5, 255, 0, level) == 2 ** level * 32 * -37,
              f"h {level}: Y differs from 2^h X0 at U = 0")

    # Run timing passes whose target changes from pass to pass. Each stored word keeps the
    # level of the pass that stored it, so the interpolants mix grids.
    targets = list(HISTORY_LEVELS)
    picks = [targets[int(v)] for v in source.integers(3000, len(targets))]
    state = bx.TimingState()
    state.integrator = 30000
    counts = {"strobes": 0, "mids": 0, "saturated": 0}
    amplitudes = [int(v) for v in source.integers(6000, 65536) - 32768]
    for k, target in enumerate(picks):
        config = bx.Config(gain_word=gain_word_of(target))
        level = HISTORY_LEVELS[target]
        scale = 1 if k % 5 else 4
        sample = (amplitudes[2 * k] // scale, amplitudes[2 * k + 1] // scale)
        before = list(state.history)
        instant = spec_instant(state.nco, state.integrator)
        mid_before = state.mid_valid
        strobe, _, y_i, y_q = bx.timing_sample(state, sample[0], sample[1], config)
        arriving = tuple(floor_word(s, 1 << (4 + level), 1 << (5 + level), 9) for s in sample)
        check(state.history == [arriving, before[0], before[1]],
              f"pass {k} at target {target}: history {state.history}, {[arriving] + before[:2]} "
              "expected")
        if instant is None:
            check(not strobe, f"pass {k}: strobe on a skip")
            continue
        wants = [spec_interpolant((before[2][n], before[1][n], before[0][n], arriving[n]),
                                  instant[1], level) for n in (0, 1)]
        if instant[0]:
            check(strobe and [y_i, y_q] == wants,
                  f"pass {k} at target {target}: strobe {strobe}, Y {y_i, y_q}, {wants} expected")
            counts["strobes"] += 1
        else:
            g = bx.gardner_shift(config)
            gardner = tuple(floor_word(y, 1 << (g - 1), 1 << g, 7) for y in wants)
            check(not strobe and state.mid_valid and not mid_before and state.mid_previous == gardner,
                  f"pass {k} at target {target}: mid words {state.mid_previous}, {gardner} expected")
            counts["mids"] += 1
        for y in wants:
            counts["saturated"] += int(y == 32767)
            check(y == 32767 or y % (1 << level) == 0, f"pass {k}: Y {y} at h {level}")
    check(counts["strobes"] > 1000 and counts["mids"] > 1000 and counts["saturated"] > 0,
          f"timing passes {counts}")

    # Check the chapter's range, grid and rounding noise figures
    def level_of(target):
        return bx.history_level(bx.Config(gain_word=gain_word_of(target)))

    def noise_margin_db(target):
        signal = 2 ** (target / 32) / (2 * CORDIC_GAIN ** 2)
        return 10 * math.log10(signal / (2 ** (2 * (level_of(target) - 7)) / 12))

    ranges = {t: 2 ** (1 + level_of(t)) / 2 ** (t / 64) for t in range(-128, 128)}
    grids = {t: 2 ** level_of(t) / 2 ** (t / 64) for t in range(0, 128)}
    check(min(ranges.values()) >= 1.555 and sorted(ranges, key=ranges.get)[:2] in ([23, 87], [87, 23]),
          f"range {min(ranges.values()):.3f} at {sorted(ranges, key=ranges.get)[:2]}")
    check(max(grids.values()) <= 1.545 and sorted(grids, key=grids.get)[-2:] in ([24, 88], [88, 24]),
          f"grid {max(grids.values()):.3f} at {sorted(grids, key=grids.get)[-2:]}")
    margins = [noise_margin_db(t) for t in range(0, 128)]
    check(abs(noise_margin_db(0) - 45.6) < 0.05 and abs(min(margins) - 41.8) < 0.05,
          f"rounding noise {noise_margin_db(0):.2f} dB at 0, {min(margins):.2f} dB at the worst")

    # Clip 8PSK and 64-QAM at a target of 127
    clipped = {}
    for name in ("8PSK", "64QAM"):
        _, symbols = fm.random_symbols(source, 4000, name)
        samples = fm.waveform(symbols) * 4096 * 2 ** (127 / 64) / CORDIC_GAIN
        values = [int(round(v)) for v in np.concatenate((samples.real, samples.imag))[100:-100]]
        for level in (0, 2):
            clipped[(name, level)] = sum(1 for v in values if bx.history_word(v, level) in (-256, 255))
        clipped[(name, "samples")] = len(values)
        check(clipped[(name, 2)] == 0 and clipped[(name, 0)] > 0.05 * len(values),
              f"{name} at target 127: {clipped[(name, 2)]} words clip at h = 2, "
              f"{clipped[(name, 0)]} of {len(values)} at h = 0")

    # Check the target field of the timing vectors
    lines = [f"0 {int(v.real)} {int(v.imag)} 27 30 0" for v in
             (source.gaussian(600) + 1j * source.gaussian(600)) * 9000]
    for target in (24, 127):
        state = bx.TimingState()
        config = bx.Config(gain_word=gain_word_of(target))
        config.timing_alpha, config.timing_beta = (1, 7), (1, 16)
        direct = []
        for line in lines:
            _, i, q = (int(v) for v in line.split()[:3])
            strobe, count, yi, yq = bx.timing_sample(state, i, q, config)
            direct.append(f"0 {int(strobe)} {count} {yi} {yq}")
        vectors = bx.run_unit_vectors("timing", [f"{line} {target}" for line in lines])
        check(vectors == direct and vectors != bx.run_unit_vectors("timing", [f"{line} 23" for line in lines]),
              f"timing vectors at target {target} do not take h")
    return (f"h of 0, 0, 1, 1, 2 and 2 at -128, 23, 24, 87, 88 and 127 and at every target against "
            f"the steps, every arriving sample at h = 0 to 2 with pinned edges, {compared} "
            f"interpolants scaled by 2^h, {counts['strobes']} strobes and {counts['mids']} mid "
            f"interpolants of passes with changing targets ({counts['saturated']} saturated at "
            f"32767), the chapter's range, grid and noise figures, 8PSK and 64-QAM at 127 clipping "
            f"{clipped[('8PSK', 0)]} and {clipped[('64QAM', 0)]} words at h = 0 and none at h = 2, "
            "and the target field of the timing vectors")


# Bit-exact loop against the float loop at symbol rate
def bitexact_loop(received, config):
    state = bx.DerotatorState()
    estimate = np.zeros(len(received))
    for n, value in enumerate(received):
        i = int(round(value.real * 4096 / CORDIC_GAIN))
        q = int(round(value.imag * 4096 / CORDIC_GAIN))
        wi, wq, phase, _ = bx.derotator_symbol(state, n % 256, i, q, config, 0)
        estimate[n] = 2 * np.pi * phase / 2**24
        bx.derotator_write_error(state, n % 256, bx.loop_error(bx.phase_error(wi, wq, config, {})))
    return estimate


def test_loop_agreement():
    config = bx.Config(mode_word=0x00000621, phase_word=0x00002E26)
    alpha = fm.gain_value(0x26) * np.pi / 4
    beta = fm.gain_value(0x2E) * np.pi / 4

    # Acquisition without noise
    source = fm.NoiseSource(9)
    _, symbols = fm.random_symbols(source, 3000, "QPSK")
    received = symbols * np.exp(1j * np.deg2rad(20))
    exact = bitexact_loop(received, config)
    model, _ = fm.run_phase_loop(received, "QPSK", "e3", alpha, beta)
    worst = np.rad2deg(np.max(np.abs(fm.wrap(exact - model))))
    check(worst < 0.5, f"acquisition trajectories differ by {worst:.3f} deg")

    # Tracking at 10 dB with the same noise
    _, symbols = fm.random_symbols(source, 40000, "QPSK")
    received = symbols + fm.awgn(source, 40000, 10.0)
    exact = bitexact_loop(received, config)
    model, _ = fm.run_phase_loop(received, "QPSK", "e3", alpha, beta)
    ratio = 10 * np.log10(np.var(fm.wrap(exact[2000:])) / np.var(fm.wrap(model[2000:])))
    check(abs(ratio) < 0.3, f"tracking variance differs by {ratio:.2f} dB")
    return f"acquisition within {worst:.3f} deg, tracking variance within {ratio:+.2f} dB"


# Comparison script on made-up runs
def test_compare_script():
    with tempfile.TemporaryDirectory(dir=os.path.join(HERE, "..", "..", "build", "model")
                                     if os.path.isdir(os.path.join(HERE, "..", "..", "build", "model"))
                                     else None) as folder:
        with open(os.path.join(folder, "meta.txt"), "w") as handle:
            handle.write("seed=7\nchannels=64\n")
        with open(os.path.join(folder, "expected.log"), "w") as handle:
            handle.write("3 0 0 0000000003e1 015\n3 0 1 000000000000 000\n")

        def run(outputs):
            with open(os.path.join(folder, "outputs.log"), "w") as handle:
                handle.write(outputs)
            result = subprocess.run([sys.executable, os.path.join(HERE, "compare.py"), folder],
                                    capture_output=True, text=True)
            return result.returncode, result.stdout

        code, _ = run("10 03 0000000003e1 015\n14 03 000000000000 000\n")
        check(code == 0, "identical beats must pass")
        code, text = run("10 03 0000000003e2 015\n14 03 000000000000 000\n")
        check(code == 1 and "field llr0" in text, "a changed LLR must fail")
        code, _ = run("10 03 0000000003e1 015\n")
        check(code == 1, "a missing beat must fail")
        code, _ = run("10 03 0000000003e1 015\ngarbage\n")
        check(code == 2, "an unparsed line must fail")

        # Beats lost at a reset are allowed only before the last reset
        with open(os.path.join(folder, "expected.log"), "w") as handle:
            handle.write("reset 100 104\n3 0 0 0000000003e1 015\n3 0 1 000000000000 000\n"
                         "3 1 0 000000000001 000\n")
        code, text = run("10 03 0000000003e1 015\n200 03 000000000001 000\n")
        check(code == 0 and "lost at the reset" in text, "a beat lost at a reset must pass")
        code, _ = run("10 03 0000000003e1 015\n")
        check(code == 1, "a beat missing after the last reset must fail")
    return "pass, field mismatch, missing beat, unparsed line and beats lost at a reset"


# Model run on made-up testbench logs of one clean carrier
def test_run_model():
    source = fm.NoiseSource(12)
    start = 300
    labels, symbols = fm.frame_symbols(source, 3, "QPSK", start=start)
    n = np.arange(len(symbols))
    received = symbols * np.exp(1j * (2.0 + 2 * np.pi * 1e-4 * n))
    samples = fm.waveform(received, delay=0.6) + fm.awgn(source, 2 * len(symbols), 30) * np.sqrt(0.5)
    words = fm.sample_words(samples, 0.3)
    build = os.path.join(HERE, "..", "..", "build", "model")
    with tempfile.TemporaryDirectory(dir=build if os.path.isdir(build) else None) as folder:
        with open(os.path.join(folder, "meta.txt"), "w") as handle:
            handle.write("seed=12\nchannels=64\nreset_cycles=\n")
        last = 100 + 4 * len(words)
        with open(os.path.join(folder, "host.log"), "w") as handle:
            handle.write("20 W 10c4 00000621 0\n30 W 10c0 00000101 0\n")
            handle.write(f"{last + 10} W 10c0 00000000 0\n{last + 2000} R 10c0 00000000 0\n")
        with open(os.path.join(folder, "inputs.log"), "w") as handle:
            for k, word in enumerate(words):
                handle.write(f"{100 + 4 * k} 03 {int(word):08x}\n")
        result = subprocess.run([sys.executable, os.path.join(HERE, "run_model.py"), folder],
                                capture_output=True, text=True)
        check(result.returncode == 0, f"run_model exit {result.returncode}: {result.stdout[-300:]}")
        beats = []
        with open(os.path.join(folder, "expected.log")) as handle:
            for line in handle:
                parts = line.split()
                check(parts[0] != "unpredictable", line)
                if parts[0].isdigit():
                    beats.append((int(parts[3], 16), int(parts[4], 16)))
    starts = [k for k, (_, tuser) in enumerate(beats) if tuser & 1]
    check(len(starts) >= 1, "no frame start beat")
    check(len(beats) == len(words) // 2 + 1 or len(beats) == len(words) // 2,
          f"{len(beats)} beats for {len(words)} samples after the drain")

    # Payload labels of the frame after the first frame start
    first = starts[0]
    offset = 2 * 1476 - start
    agree = 0
    total = 0
    for k in range(first + 36, min(first + 1476, len(beats))):
        index = offset + (k - first)
        if index >= len(labels):
            break
        agree += ((beats[k][0] >> 36) & 0x3F) == labels[index]
        total += 1
    check(total > 1000 and agree == total, f"{agree} of {total} hard labels")
    return f"{len(beats)} beats, {agree} of {total} payload labels of a locked frame"


# Commit rule: unlocked symbols apply 32 samples on, locked ones wait for the frame start
def test_commit_rule():
    import run_model
    source = fm.NoiseSource(12)
    _, symbols = fm.frame_symbols(source, 3, "QPSK", start=300)
    samples = fm.waveform(symbols, delay=0.6) + fm.awgn(source, 2 * len(symbols), 30) * np.sqrt(0.5)
    words = fm.sample_words(samples, 0.3)
    inputs = [(100 + 4 * k, 3, int(word)) for k, word in enumerate(words)]
    early = 100 + 4 * 50
    late = 100 + 4 * 2 * 2000
    host = [(20, "W", 0x10C4, 0x621, 0), (30, "W", 0x10C0, 0x101, 0),
            (early - 10, "W", 0x10C8, 0x2D27, 0), (early, "W", 0x10C0, 0x101, 0),
            (late - 10, "W", 0x10C8, 0x2C27, 0), (late, "W", 0x10C0, 0x101, 0)]
    runner = run_model.Runner(inputs, host, {"reset_cycles": ""})
    runner.run()
    traces = [trace for trace in runner.commits if trace["write"] in (early, late)]
    check(len(traces) == 2 and not runner.blocked, f"traces {traces}, blocked {runner.blocked}")
    unlocked, locked = traces

    # Unlocked: the first symbol at or after the write decides
    cycle, number, flags = unlocked["request"]
    check(flags["frame_lock"] == 0 and early + 1 <= cycle <= early + 1 + 8, f"request {unlocked}")
    check(unlocked["apply"][1] == f"sample {(number + 32) % 256}", f"apply {unlocked}")

    # Locked: the next frame start decides
    cycle, number, flags = locked["request"]
    check(flags["frame_lock"] == 1 and flags["frame_start"] == 1, f"request {locked}")
    check(locked["apply"][1] == f"sample {(number + 32) % 256}", f"apply {locked}")
    check(runner.channels[3].active.phase_alpha == bx.Config(phase_word=0x2C27).phase_alpha,
          "second commit not active")
    return (f"unlocked commit applied by sample {unlocked['apply'][1].split()[1]}, locked commit "
            f"{(locked['request'][0] - late) // 4} samples after its write at a frame start")


# Whole receiver, bit-accurate against real arithmetic on the same samples
def test_receiver_agreement():
    source = fm.NoiseSource(15)
    _, symbols = fm.frame_symbols(source, 3, "QPSK")
    n = np.arange(len(symbols))
    received = symbols * np.exp(1j * (0.3 + 2 * np.pi * 2e-5 * n))
    samples = fm.waveform(received, delay=0.3) + fm.awgn(source, 2 * len(symbols), 15) * np.sqrt(0.5)
    words = fm.sample_words(samples, 0.25)
    values = np.array([complex(bx.to_signed16(int(w) & 0xFFFF), bx.to_signed16(int(w) >> 16))
                       for w in words]) / 32768
    model, _, _ = fm.FloatReceiver("QPSK").run(values)
    channel = bx.ChannelModel(0)
    config = bx.Config()
    exact = []
    for count, word in enumerate(words):
        _, record = channel.front(int(word), count % 256, config, 0, 0)
        if record is not None:
            exact.append(complex(*record["symbol"]) / 4096)
    exact = np.array(exact)

    def variance(symbols_out):
        tail = symbols_out[-2500:]
        return np.var(np.angle(tail**4 * -1) / 4)

    ratio = 10 * np.log10(variance(exact) / variance(model))
    check(abs(len(exact) - len(model)) <= 2, f"symbol counts {len(exact)} and {len(model)}")
    check(abs(ratio) < 0.5, f"phase variance differs by {ratio:.2f} dB")
    return f"{len(exact)} symbols, phase-error variance within {ratio:+.2f} dB"


# Demapper against real max-log
def test_demapper():
    source = fm.NoiseSource(16)
    names = {bx.CONST_QPSK: "QPSK", bx.CONST_8PSK: "8PSK", bx.CONST_16QAM: "16QAM",
             bx.CONST_64QAM: "64QAM"}
    worst = 0.0
    for constellation, name in names.items():
        table = fm.points(name)
        values = (source.gaussian(2000) + 1j * source.gaussian(2000)) * 0.7
        exponents = source.integers(2000, 11) + 5
        mantissas = source.integers(2000, 2048)
        for value, exponent, mantissa in zip(values, exponents, mantissas):
            i = int(np.clip(round(value.real * 2048), -8192, 8191))
            q = int(np.clip(round(value.imag * 2048), -8192, 8191))
            scale = bx.llr_scale_of((int(exponent), int(mantissa)))
            llrs, hard = bx.demap(i, q, constellation, scale)
            distance = np.abs(complex(i, q) / 2048 - table) ** 2
            factor = (scale & 0xFFF) * 2.0 ** (3 - int(exponent)) * 2
            for k in range(fm.BITS[name]):
                ones = [n for n in range(len(table)) if (n >> k) & 1]
                zeros = [n for n in range(len(table)) if not (n >> k) & 1]
                want = np.clip(factor * (distance[ones].min() - distance[zeros].min()), -31, 31)
                worst = max(worst, abs(llrs[k] - want))
            check(hard == int(np.argmin(distance)), f"{name} hard label {hard} at {value}")
            check(all(v == 0 for v in llrs[fm.BITS[name]:]), f"{name} unused LLRs")
    check(worst <= 1.0, f"LLR error {worst:.2f} LSB")
    return f"8000 symbols, LLRs within {worst:.2f} LSB of max-log, hard labels nearest"


# Noise estimate on a known noise power
def test_noise_estimate():
    source = fm.NoiseSource(17)
    config = bx.Config(mode_word=0x00000623)
    flags = {"frame_lock": 1, "pilot": 0, "pilot_label": 0, "frame_start": 0, "first_payload": 0,
             "slip": 0}
    _, symbols = fm.random_symbols(source, 3000, "16QAM")
    noisy = symbols + fm.awgn(source, 3000, 20.0)
    state = bx.OutputState()
    for value in noisy:
        bx.snr_symbol(state, int(round(value.real * 4096)), int(round(value.imag * 4096)), flags, config)
    exponent, mantissa = state.noise
    estimate = (2048 + mantissa) * 2.0 ** (exponent - 26)
    error = 10 * np.log10(estimate / 10 ** -2.0)
    check(abs(error) < 0.5, f"noise estimate off by {error:.2f} dB")
    return f"16-QAM at 20 dB, estimate within {error:+.2f} dB"


# Hierarchical acquisition, lock detector and the switch to full decisions
def test_lock_switch():
    source = fm.NoiseSource(18)
    results = []
    for mode, name, start, es_n0 in ((bx.MODE_16QAM, "16QAM", 25.0, 25.0),
                                     (bx.MODE_64QAM, "64QAM", 15.0, 30.0)):
        config = bx.Config(mode_word=0x00000120 | mode, phase_word=0x0000326A)
        _, symbols = fm.random_symbols(source, 12000, name)
        received = (symbols + fm.awgn(source, 12000, es_n0)) * np.exp(1j * np.deg2rad(start))
        derotator = bx.DerotatorState()
        lock = bx.LockState()
        flags = {"frame_lock": 0, "pilot": 0, "pilot_label": 0}
        first_lock = None
        for n, value in enumerate(received):
            i = int(round(value.real * 4096 / CORDIC_GAIN))
            q = int(round(value.imag * 4096 / CORDIC_GAIN))
            wi, wq, phase, _ = bx.derotator_symbol(derotator, n % 256, i, q, config, 0)
            error = bx.phase_error(wi, wq, config, flags, lock.locked)
            bx.derotator_write_error(derotator, n % 256, bx.loop_error(error))
            event = bx.lock_update(lock, error, n % 256, config, flags)
            check(event != "lost", f"{name} lost lock at symbol {n}")
            if event == "acquired" and first_lock is None:
                first_lock = n
        residual = (start - phase * 360 / 2**24 + 45) % 90 - 45
        check(first_lock is not None and lock.locked, f"{name} never locked")
        check(abs(residual) < 1.0, f"{name} residual phase {residual:.2f} deg")
        results.append(f"{name} locked at symbol {first_lock}, residual {residual:+.2f} deg")
    return ", ".join(results)


# Loop hold leaves the lock detector alone
def test_lock_hold():
    config = bx.Config(mode_word=0x00000123)
    flags = {"frame_lock": 0, "pilot": 0, "pilot_label": 0}
    lock = bx.LockState()
    before = vars(lock).copy()
    for n in range(2000):
        check(bx.lock_update(lock, 0, n % 256, config, flags, loop_hold=1) is None,
              f"event under loop hold at symbol {n}")
    check(vars(lock) == before, f"lock context moved under loop hold: {vars(lock)}")
    for n in range(2000):
        bx.lock_update(lock, 0, n % 256, config, flags)
    check(lock.locked == 1, "quiet symbols without the hold never lock")
    return "2,000 quiet held symbols leave the default context, the same symbols unheld lock"
# Classifier windows and verdicts
def window_words(source, name, es_n0_db=None, phase_deg=0.0, count=cl.WINDOW):
    _, symbols = fm.random_symbols(source, count, name)
    if es_n0_db is not None:
        symbols = symbols + fm.awgn(source, count, es_n0_db)
    symbols = symbols * np.exp(1j * np.deg2rad(phase_deg))
    return (np.round(symbols.real * 4096).astype(np.int64),
            np.round(symbols.imag * 4096).astype(np.int64), symbols)


def test_classifier_clean():
    source = fm.NoiseSource(31)
    for index, name in enumerate(fm.CONSTELLATIONS):
        for phase in (-1.0, 0.0, 1.0):
            words_i, words_q, symbols = window_words(source, name, None, phase)
            winner, _, _ = cl.classify_window(words_i, words_q)
            check(winner == index, f"clean {name} window at {phase} deg won by {winner}")
            check(fm.classify(*fm.classifier_sums(symbols)) == index,
                  f"clean {name} window at {phase} deg lost in real arithmetic")
    return "a clean window of each constellation is won by it, at -1, 0 and +1 degrees"


def test_classifier_decisions():
    source = fm.NoiseSource(32)
    values = (source.uniform(4000) * 12000 - 6000).astype(np.int64)
    values = np.concatenate((values, [0, 1, -1, 1263, 1264, 2527, 2528, 2590, 2591, 3791, 3792]))
    modes = (bx.MODE_QPSK, bx.MODE_8PSK, bx.MODE_16QAM, bx.MODE_64QAM)
    flags = {"frame_lock": 0, "pilot": 0, "pilot_label": 0}
    checked = 0
    for w_i in values[::40]:
        for w_q in values[1::40]:
            for candidate, mode in enumerate(modes):
                got = cl.decision(np.int64(w_i), np.int64(w_q), candidate)
                want = bx.decide(int(w_i), int(w_q), mode, flags)
                check((int(got[0]), int(got[1])) == want,
                      f"candidate {candidate} at ({w_i}, {w_q}): {got} against {want}")
                checked += 1
    return f"{checked} full decisions equal those of the phase detector"


def rank_pair(score, square=1 << 16):
    """Sums of a candidate whose score sum*|sum|/square is close to score."""
    return int(round(np.sqrt(score * square))), square


def test_classifier_margins():
    results = 0
    base = 900.0
    for low in range(cl.CANDIDATES):
        for high in range(low + 1, cl.CANDIDATES):
            # Stay clear of the log table's rounding in the integer rule
            for factor, winner, exact in ((0.98, low, False), (1.02, high, False),
                                          (0.90, low, True), (1.10, high, True)):
                score = base * 2 ** (0.25 * (high - low)) * factor
                sums = [-50] * cl.CANDIDATES
                squares = [4000] * cl.CANDIDATES
                sums[low], squares[low] = rank_pair(base)
                sums[high], squares[high] = rank_pair(score)
                check(fm.classify(np.array(sums, float), np.array(squares, float)) == winner,
                      f"{low} against {high} at {factor} of the margin in real arithmetic")
                if exact:
                    got = cl.verdict(sums, squares)
                    check(got == winner, f"{low} against {high} at {factor} of the margin: {got}")
                results += 1

    # Equal handicapped scores go to the lower order, one step more to the higher
    for low in range(cl.CANDIDATES - 1):
        sums = [-1] * cl.CANDIDATES
        squares = [100] * cl.CANDIDATES
        sums[low], squares[low] = 83, 2 * 3000
        sums[low + 1], squares[low + 1] = 64, 3000
        ranks = cl.ranks(sums, squares)
        check(ranks[low] == ranks[low + 1], f"no tie between {low} and {low + 1}: {ranks}")
        check(cl.verdict(sums, squares) == low, f"tie of {low} and {low + 1} not won by {low}")
        sums[low + 1] = 65
        check(cl.verdict(sums, squares) == low + 1, f"{low + 1} one step above the tie loses")

    # No positive sum gives no winner
    check(cl.verdict([0, -5, -1, -300], [900] * 4) is None, "a window without a positive score won")
    check(fm.classify(np.array([0.0, -5, -1, -300]), np.full(4, 900.0)) == -1,
          "no positive score won in real arithmetic")
    return f"{results} pairs on either side of their margin, ties and ambiguity"


def test_classifier_log():
    worst = 0.0
    for value in range(1, 200000, 7):
        error = abs(cl.log_score(value) / 256 - np.log2(value))
        worst = max(worst, error)
    check(worst < 0.025, f"log2 error {worst:.4f}")
    check(cl.log_score(1) == 0 and cl.log_score(64) == 1536 and cl.log_score(83) == 1632,
          "log2 of 1, 64 and 83")
    words = cl.errors(np.array([30000, -30000, 0]), np.array([30000, 0, 0]))
    check(np.all(np.abs(words) <= cl.ERROR_LIMIT), "error words beyond the clamp")
    return f"log2 within {worst:.4f} of the exact value, errors clamped"


def test_classifier_agreement():
    source = fm.NoiseSource(33)
    frames = 0
    same = 0
    for name, es_n0 in (("QPSK", 10.0), ("8PSK", 14.0), ("16QAM", 17.0), ("64QAM", 23.0)):
        for _ in range(50):
            words_i, words_q, symbols = window_words(source, name, es_n0,
                                                     2.0 * source.gaussian(1)[0])
            winner, _, _ = cl.classify_window(words_i, words_q)
            reference = fm.classify(*fm.classifier_sums(symbols))
            frames += 1
            same += (-1 if winner is None else winner) == reference
    check(same >= frames - 2, f"{frames - same} of {frames} verdicts differ from real arithmetic")
    return f"{same} of {frames} noisy windows called as in real arithmetic"


# Blind channel through the whole channel model
def blind_carrier(mode_word):
    """A blind carrier through the whole channel model, checked as in
    test_blind_channel. Returns the verdicts, the beats and a summary."""
    source = fm.NoiseSource(34)
    sent = ["QPSK", "QPSK", "QPSK", "16QAM", "8PSK", "64QAM", "QPSK", "16QAM"]
    pilots = fm.points("QPSK")[list(fm.PILOT_LABELS)]
    frames = []
    for name in sent:
        _, payload = fm.random_symbols(source, fm.PAYLOAD_LENGTH, name)
        frames.append(np.concatenate((pilots, payload)))
    start = 900
    symbols = np.concatenate(frames)[start:]
    n = np.arange(len(symbols))
    received = symbols * np.exp(1j * (0.4 + 2 * np.pi * 1e-4 * n))
    samples = fm.waveform(received, delay=0.3) + fm.awgn(source, 2 * len(symbols), 30) * np.sqrt(0.5)
    words = fm.sample_words(samples, 0.25)
    channel = bx.ChannelModel(0)
    config = bx.Config(mode_word=mode_word)
    beats = []
    verdicts = []
    starts = 0
    handoff_frame = None
    window = 0
    tracked = 0
    for count, word in enumerate(words):
        handed_off = channel.frame.handed_off
        out, _, record = channel.sample_pass(int(word), count % 256, config, 0, 0)
        beats.extend(out)
        if record is None:
            continue
        flags = record["flags"]
        starts += flags["frame_start"]
        if channel.frame.handed_off and not handed_off:
            handoff_frame = starts
        payload = flags["frame_lock"] and not flags["pilot"]
        position = flags["frame_position"]
        if flags["class_window"]:
            check(record["error"] == 0, f"error {record['error']} in the window")
            check(cl.FIRST_POSITION <= position <= cl.STORE_POSITION, f"window at {position}")
            check(not flags["class_applied"], "window and applied together")
            window += 1
        elif payload:
            tracked += int(record["error"] != 0)
        if record["class_event"] is not None:
            check(position == cl.VERDICT_POSITION, f"verdict at position {position}")
            verdicts.append((starts, record["class_event"]["constellation"]))

    # The first verdict comes in the frame after the one that carried the handoff
    check(handoff_frame is not None, "no frequency handoff")
    check(len(verdicts) >= 4, f"{len(verdicts)} verdicts")
    check(verdicts[0][0] == handoff_frame + 1,
          f"first verdict in frame {verdicts[0][0]}, handoff in frame {handoff_frame}")
    check(window == 130 * len(verdicts), f"{window} window symbols for {len(verdicts)} verdicts")
    check(tracked > 2 * fm.PAYLOAD_LENGTH, f"{tracked} tracked payload symbols")

    # Every verdict, the first included, names the frame it was found in
    first_frame = 1
    for frame, winner in verdicts:
        check(fm.CONSTELLATIONS[winner] == sent[first_frame + frame],
              f"frame {frame} called {fm.CONSTELLATIONS[winner]}, sent {sent[first_frame + frame]}")

    # Every payload beat of a classified frame carries that frame's winner
    called = dict(verdicts)
    frame = 0
    checked = 0
    for _, tuser in beats:
        frame += tuser & 1
        if (tuser >> 5) & 1 and not (tuser >> 1) & 1 and frame in called:
            check((tuser >> 2) & 3 == called[frame], f"beat of frame {frame} in {(tuser >> 2) & 3}")
            checked += 1
    check(checked > 3 * fm.PAYLOAD_LENGTH, f"{checked} payload beats checked")
    summary = (f"{len(verdicts)} frames called as sent from the frame after the handoff, {window} "
               f"window symbols at error 0, {tracked} tracked payload symbols, {checked} payload "
               f"beats in their frame's winner")
    return verdicts, beats, summary


def test_blind_channel():
    return blind_carrier(0x00000620)[2]


# Blind carriers with the other detectors, tracked with e3 until the first winner
def test_blind_detectors():
    results = []
    for code in (0, 1, 3, 4):
        verdicts, beats, _ = blind_carrier(0x00000600 | (code << 4))

        # Every payload beat from the second classified frame on carries phase lock
        frame = 0
        unlocked = 0
        checked = 0
        for _, tuser in beats:
            frame += tuser & 1
            if frame >= verdicts[1][0] and (tuser >> 5) & 1 and not (tuser >> 1) & 1:
                unlocked += int(not (tuser >> 4) & 1)
                checked += 1
        check(checked > 2 * fm.PAYLOAD_LENGTH, f"e{code + 1}: {checked} payload beats checked")
        check(unlocked == 0, f"e{code + 1}: {unlocked} of {checked} payload beats without phase lock")
        results.append(f"e{code + 1} {len(verdicts)} frames")
    return (f"every frame called as sent and phase lock on every payload beat from the second "
            f"classified frame on: {', '.join(results)}")


# Error words of every detector against real arithmetic, with the 1/8 scale of e2, e4 and e5
def test_detector_scale():
    source = fm.NoiseSource(52)
    flags = {"frame_lock": 0, "pilot": 0, "pilot_label": 0}
    compared = 0
    worst = 0.0
    for mode, name in enumerate(fm.CONSTELLATIONS, 1):
        _, symbols = fm.random_symbols(source, 2000, name)
        turns = np.exp(2j * np.pi * source.uniform(2000))
        received = symbols * turns * (0.8 + 0.4 * source.uniform(2000))
        for code, kind in enumerate(fm.DETECTORS):
            config = bx.Config(mode_word=0x00000600 | (code << 4) | mode)
            for value in received:
                wi = int(round(value.real * 4096))
                wq = int(round(value.imag * 4096))
                ai, aq = bx.decide(wi, wq, mode, flags)
                word = bx.phase_error(wi, wq, config, flags)
                if kind == "e5":
                    check(word in (-32, -16, 0, 16, 32), f"e5 word {word}")
                if min(abs(wi), abs(wq), abs(wi - ai), abs(wq - aq)) < 3:
                    continue
                real = fm.detector(np.array(complex(wi, wq) / 4096), np.array(complex(ai, aq) / 4096),
                                   kind) * fm.DETECTOR_SCALE[kind] * 128
                check(abs(word - real) <= 0.5 + 1e-9, f"{name} {kind} ({wi}, {wq}): word {word}, real {real:.3f}")
                worst = max(worst, abs(word - real))
                compared += 1

    # The scaled rows stay within 256 at the corners of the signal range
    corners = (-32768, -32767, -1, 0, 1, 32767)
    for code in (1, 3):
        for mode in range(1, 5):
            config = bx.Config(mode_word=0x00000600 | (code << 4) | mode)
            for wi in corners:
                for wq in corners:
                    word = bx.phase_error(wi, wq, config, flags)
                    check(abs(word) <= 256, f"e{code + 1} mode {mode} ({wi}, {wq}) gives {word}")
    return (f"{compared} words within {worst:.3f} LSB of real arithmetic with e2, e4 and e5 at 1/8, "
            f"e5 on its five values, e2 and e4 within 256 at the corners")


# Every pass of a blind channel forms e3 for e2, e4 and e5, and every pass gives the lock
# detector its e3 word
def test_blind_substitution():
    source = fm.NoiseSource(53)
    words = [(int(v.real), int(v.imag)) for v in
             (source.gaussian(600) + 1j * source.gaussian(600)) * 3000]
    unlocked = {"frame_lock": 0, "pilot": 0, "pilot_label": 0}
    unknown = {"frame_lock": 1, "pilot": 0, "pilot_label": 0, "class_window": 0,
               "class_applied": 0, "class_constellation": 3}
    known = dict(unknown, class_applied=1)
    window = dict(unknown, class_window=1)
    qpsk_e3 = bx.Config(mode_word=0x00000621)
    for code in range(8):
        config = bx.Config(mode_word=0x00000600 | (code << 4))
        qpsk = bx.Config(mode_word=0x00000601 | (code << 4))
        for hierarchical in (0, 1):
            announced = bx.Config(mode_word=0x00000604 | (code << 4) | (hierarchical << 8))
            announced_e3 = bx.Config(mode_word=0x00000624 | (hierarchical << 8))
            blind = bx.Config(mode_word=0x00000600 | (code << 4) | (hierarchical << 8))
            for wi, wq in words:
                reference = bx.phase_error(wi, wq, qpsk_e3, unlocked)
                for flags in (unlocked, unknown):
                    error, error_e3 = bx.blind_words(wi, wq, blind, flags)
                    expected = (reference if code in bx.SCALED_DETECTORS
                                else bx.phase_error(wi, wq, qpsk, unlocked))
                    check(error == expected and error_e3 == reference,
                          f"code {code} ({wi}, {wq}) without a known constellation: "
                          f"{error}, {error_e3} against {expected}, {reference}")
                for locked in (0, 1):
                    error, error_e3 = bx.blind_words(wi, wq, blind, known, locked)
                    expected_e3 = bx.phase_error(wi, wq, announced_e3, unlocked, locked)
                    expected = (expected_e3 if code in bx.SCALED_DETECTORS
                                else bx.phase_error(wi, wq, announced, unlocked, locked))
                    check(error == expected and error_e3 == expected_e3,
                          f"code {code} ({wi}, {wq}) known 64-QAM, hierarchical {hierarchical}, "
                          f"L {locked}: {error}, {error_e3}")

                # An announced channel keeps the scaled rows
                error, error_e3 = bx.blind_words(wi, wq, announced, unlocked, 1)
                check(error == bx.phase_error(wi, wq, announced, unlocked, 1)
                      and error_e3 == bx.phase_error(wi, wq, announced_e3, unlocked, 1),
                      f"code {code} ({wi}, {wq}) announced 64-QAM: {error}, {error_e3}")
                if code in bx.SCALED_DETECTORS:
                    check(abs(error) <= 256, f"code {code} announced word {error}")
                check(bx.blind_words(wi, wq, blind, window) == (0, 0), "nonzero word in the window")
    return ("a blind channel forms e3 for e2, e4 and e5 with the QPSK decision or that of its "
            "known constellation, e1 keeps its row, an announced channel takes the scaled rows, "
            "and the lock word is e3 of the same decision")


# Level D of the 8PSK axis decisions in the e3 row
AXIS_LEVELS = {-8: 1024, -7: 1218, -6: 1448, -5: 1722, -4: 2048, -3: 2435, -2: 2896, -1: 3444, 0: 4096,
               1: 4871, 2: 5793, 3: 6889, 4: 8192, 5: 9742, 6: 11585, 7: 13777, 8: 16384}


def spec_row(code, w_i, w_q, a_i, a_q):
    """Error word of detector code 0 to 4 (e1 to e5) from the table of the detectors."""
    def sign(v):
        return (v > 0) - (v < 0)

    d_i, d_q = w_i - a_i, w_q - a_q
    if code == 0:
        x, shift = a_i * w_q - a_q * w_i, 17
    elif code == 1:
        x, shift = w_i * sign(d_q) - w_q * sign(d_i), 8
    elif code == 2:
        x, shift = sign(w_i) * d_q - sign(w_q) * d_i, 5
    elif code == 3:
        x, shift = a_i * sign(d_q) - a_q * sign(d_i), 8
    else:
        return 16 * (sign(w_i) * sign(d_q) - sign(w_q) * sign(d_i))
    return max(-512, min(511, math.floor((x + (1 << (shift - 1))) / (1 << shift))))


def axis_lock(target, es_n0_db, seed, level_of_e3, count):
    """First symbol at which an 8PSK carrier at the target's amplitude, phase
    error 0, declares lock with its e3 row taken at an axis level, or None."""
    config = bx.Config(mode_word=0x00000622, gain_word=gain_word_of(target))
    source = fm.NoiseSource(seed)
    _, symbols = fm.random_symbols(source, count, "8PSK")
    received = (symbols + fm.awgn(source, count, es_n0_db)) * 2 ** (target / 64)
    lock = bx.LockState()
    flags = {"frame_lock": 0, "pilot": 0}
    for n, value in enumerate(received):
        w_i, w_q = int(round(value.real * 4096)), int(round(value.imag * 4096))
        a_i, a_q = bx.decide(w_i, w_q, bx.MODE_8PSK, flags)
        if a_i == 0 or a_q == 0:
            a_i = (a_i > 0) - (a_i < 0)
            a_q = (a_q > 0) - (a_q < 0)
            a_i, a_q = a_i * level_of_e3, a_q * level_of_e3
        error_e3 = spec_row(2, w_i, w_q, a_i, a_q)
        if level_of_e3 == bx.axis_level(config):
            check(bx.detector_words(w_i, w_q, config, flags, lock.locked)[1] == error_e3,
                  f"target {target}: E3 of ({w_i}, {w_q}) differs from the row at level {level_of_e3}")
        if bx.lock_update(lock, error_e3, n % 256, config, flags) == "acquired":
            return n
    return None


def test_axis_level():
    # D for every k at both rounding edges of the target, against the table and real arithmetic
    for k, level in AXIS_LEVELS.items():
        check(level == math.floor(4096 * 2 ** (k / 4) + 0.5), f"table entry {level} at k = {k}")
        for target in (max(-128, 16 * k - 8), min(127, 16 * k + 7)):
            config = bx.Config(gain_word=gain_word_of(target))
            check(bx.axis_level(config) == level,
                  f"target {target}: D {bx.axis_level(config)}, {level} expected")

    # An 8PSK axis symbol 3 degrees either side of each axis at -6 dB and above unit energy at
    # +6 dB and at a target of 127 (amplitude D): a small E3 of A sin(3 deg) / 32 of the sign of
    # the angle for e3, while e1, e2, e4, e5, the decision and the sign pair keep 4096. Above unit
    # energy the row at 4096 takes the sign of the angle's opposite.
    flags = {"frame_lock": 1, "pilot": 0, "pilot_label": 0}
    symbols = 0
    for target, amplitude in ((-64, 2048), (64, 8192), (127, 16384)):
        for axis in range(4):
            for degrees in (3.0, -3.0):
                angle = np.deg2rad(90 * axis + degrees)
                w_i = int(round(amplitude * np.cos(angle)))
                w_q = int(round(amplitude * np.sin(angle)))
                unit = [(1, 0), (0, 1), (-1, 0), (0, -1)][axis]
                full = (4096 * unit[0], 4096 * unit[1])
                level = (amplitude * unit[0], amplitude * unit[1])
                name = f"({w_i}, {w_q}) at {target}"
                check(bx.decide(w_i, w_q, bx.MODE_8PSK, flags) == full, f"decision of {name}")
                small = amplitude * math.sin(math.radians(degrees)) / 32
                for code in range(8):
                    config = bx.Config(mode_word=0x00000602 | (code << 4), gain_word=gain_word_of(target))
                    error, error_e3 = bx.detector_words(w_i, w_q, config, flags)
                    want_e3 = spec_row(2, w_i, w_q, *level)
                    want = want_e3 if code in (2, 5, 6, 7) else spec_row(code, w_i, w_q, *full)
                    check((error, error_e3) == (want, want_e3),
                          f"code {code} {name}: {error}, {error_e3}, {want}, {want_e3} expected")
                    check(abs(error_e3 - small) <= 1 and error_e3 * degrees > 0,
                          f"{name}: E3 {error_e3}, {small:.2f} expected")
                large = spec_row(2, w_i, w_q, *full)
                check(abs(large) > 60, f"{name}: the row at 4096 gives only {large}")
                if target > 0:
                    check(large * degrees < 0, f"{name}: the row at 4096 gives {large}")
                pair = bx.iq_signs(w_i, w_q, bx.CONST_8PSK)
                e_i = (w_i > full[0]) - (w_i < full[0])
                e_q = (w_q > full[1]) - (w_q < full[1])
                check(pair == (e_i * unit[0] - e_q * unit[1], e_i * unit[1] + e_q * unit[0]),
                      f"sign pair {pair} of {name}")
                symbols += 1

    # Random symbols: the e2 row and every decision but the 8PSK axes keep their magnitudes, and
    # from a target of -8 to 7 nothing changes
    source = fm.NoiseSource(56)
    values = (source.gaussian(1500) + 1j * source.gaussian(1500)) * 2500
    compared = 0
    for mode in (1, 2, 3, 4):
        for hierarchical in (0, 1):
            for target in (-128, -64, -8, 7, 8, 64, 127):
                e2 = bx.Config(mode_word=0x00000610 | mode | (hierarchical << 8), gain_word=gain_word_of(target))
                plain = bx.Config(mode_word=0x00000610 | mode | (hierarchical << 8))
                for value in values:
                    w_i, w_q = int(value.real), int(value.imag)
                    a_i, a_q = bx.decide(w_i, w_q, mode, flags, bx.uses_acquisition_set(e2))
                    level = bx.axis_level(e2)
                    on_axis = mode == bx.MODE_8PSK and (a_i == 0 or a_q == 0)
                    b_i = (level if a_i > 0 else -level if a_i < 0 else 0) if on_axis else a_i
                    b_q = (level if a_q > 0 else -level if a_q < 0 else 0) if on_axis else a_q
                    got = bx.detector_words(w_i, w_q, e2, flags)
                    check(got == (spec_row(1, w_i, w_q, a_i, a_q), spec_row(2, w_i, w_q, b_i, b_q)),
                          f"mode {mode}, hierarchical {hierarchical}, target {target}, ({w_i}, {w_q}): {got}")
                    if -8 <= target <= 7:
                        check(got == bx.detector_words(w_i, w_q, plain, flags), "a change at unit energy")
                    compared += 1

    # A blind pass takes D with 8PSK applied, and the QPSK decision without a class
    applied = {"frame_lock": 1, "pilot": 0, "pilot_label": 0, "class_window": 0, "class_applied": 1,
               "class_constellation": bx.CONST_8PSK}
    unknown = dict(applied, class_applied=0)
    w_i, w_q = 2045, 107
    for code in (1, 2):
        blind = bx.Config(mode_word=0x00000600 | (code << 4), gain_word=gain_word_of(-64))
        want = spec_row(2, w_i, w_q, 2048, 0)
        check(bx.blind_words(w_i, w_q, blind, applied) == (want, want),
              f"blind code {code}, 8PSK applied: {bx.blind_words(w_i, w_q, blind, applied)}, {want} expected")
        want = spec_row(2, w_i, w_q, 2896, 2896)
        check(bx.blind_words(w_i, w_q, blind, unknown) == (want, want),
              f"blind code {code}, no class: {bx.blind_words(w_i, w_q, blind, unknown)}, {want} expected")

    # The phase vectors take the target as an optional last field
    lines = bx.run_unit_vectors("phase", ["0 2045 107 2 2 0 0 0 0 0 -64", "0 2045 107 2 2 0 0 0 0 0",
                                          "0 2045 107 2 1 0 0 0 0 0 -64"])
    check(lines == ["0 3 3", "0 67 67", "0 8 8"], f"phase vectors {lines}")

    # An 8PSK carrier at 20 dB and phase error 0 locks at -3, -6, -9, +3 and +6 dB with D, and
    # not within 4,000 symbols with the e3 row at 4096
    locks = []
    for target in (-32, -64, -96, 32, 64):
        level = bx.axis_level(bx.Config(gain_word=gain_word_of(target)))
        first = axis_lock(target, 20.0, 60 + abs(target), level, 2000)
        check(first is not None, f"target {target}: no lock within 2,000 symbols with D = {level}")
        check(axis_lock(target, 20.0, 60 + abs(target), 4096, 4000) is None, f"target {target}: lock at 4096")
        locks.append(f"{first} at {target}")
    return (f"D of the table at both edges of every k from -8 to 8, {symbols} axis symbols at -6 dB, "
            f"+6 dB and a target of 127 give E3 within one LSB of A sin(3 deg) / 32 on all four axes "
            f"for every code with e1, e2, e4, e5, the decision and the sign pair at 4096, {compared} "
            f"random words with e2 and the other decisions unchanged, the blind path, the phase "
            f"vectors, and 8PSK at 20 dB locks at symbol {', '.join(locks)} with D and never with 4096")


# Lock judged on the e3 word, whatever detector is selected
def test_detector_lock():
    results = []
    for name, mode, es_n0 in (("QPSK", 1, 20.0), ("16QAM", 3, 20.0)):
        source = fm.NoiseSource(54)
        _, symbols = fm.random_symbols(source, 3000, name)
        flags = {"frame_lock": 0, "pilot": 0, "pilot_label": 0}
        for degrees, expect_lock in ((0.0, True), (2.0, True), (20.0, False)):
            received = symbols * np.exp(1j * np.deg2rad(degrees)) + fm.awgn(source, 3000, es_n0)
            firsts = []
            for code in range(5):
                config = bx.Config(mode_word=0x00000600 | (code << 4) | mode)
                lock = bx.LockState()
                first = None
                for n, value in enumerate(received):
                    wi = int(round(value.real * 4096))
                    wq = int(round(value.imag * 4096))
                    _, error_e3 = bx.detector_words(wi, wq, config, flags, lock.locked)
                    if bx.lock_update(lock, error_e3, n % 256, config, flags) == "acquired":
                        first = n if first is None else first
                firsts.append(first)
            check(len(set(firsts)) == 1, f"{name} at {degrees} deg: lock at {firsts} by detector")
            check((firsts[0] is not None) == expect_lock,
                  f"{name} at {degrees} deg: lock at symbol {firsts[0]}")
        results.append(name)

    # Noiseless QPSK, where e1, e2 and e4 would lock at 12 degrees on their own output and e5
    # never at 8
    source = fm.NoiseSource(55)
    _, symbols = fm.random_symbols(source, 2000, "QPSK")
    flags = {"frame_lock": 0, "pilot": 0, "pilot_label": 0}
    for degrees, expect_lock in ((8.0, True), (12.0, False)):
        received = symbols * np.exp(1j * np.deg2rad(degrees))
        for code in range(5):
            config = bx.Config(mode_word=0x00000601 | (code << 4))
            lock = bx.LockState()
            for n, value in enumerate(received):
                wi = int(round(value.real * 4096))
                wq = int(round(value.imag * 4096))
                _, error_e3 = bx.detector_words(wi, wq, config, flags, lock.locked)
                bx.lock_update(lock, error_e3, n % 256, config, flags)
            check(bool(lock.locked) == expect_lock,
                  f"e{code + 1} noiseless QPSK at {degrees} deg: locked {lock.locked}")
    return (f"every detector locks at the same symbol as e3 at 0 and 2 degrees and none at 20 "
            f"degrees: {', '.join(results)} at 20 dB, and without noise every detector locks "
            f"QPSK at 8 degrees and none at 12")


class FakeFrame:
    def __init__(self):
        self.handed_off = False


def class_flags(locked, position):
    return {"frame_lock": int(locked), "frame_position": position}


# Track bank fields of the classifier: armed, kept class fields and the flag table
def test_class_track():
    track = cl.ClassTrack()
    frame = FakeFrame()
    zero = (0, 0)

    # Locked blind frame before the handoff: no window, QPSK not applied
    for position in range(0, 200):
        flags = class_flags(True, position)
        check(cl.frame_pass(track, frame, flags, cl.MODE_BLIND, *zero) is None, "event unarmed")
        check((flags["class_window"], flags["class_applied"]) == (0, 0), f"flags at {position}")
    check(not track.armed, "armed without a handoff")

    # Handoff in mid-frame arms only at the next frame start
    frame.handed_off = True
    flags = class_flags(True, 300)
    cl.frame_pass(track, frame, flags, cl.MODE_BLIND, *zero)
    check(not track.armed and flags["class_window"] == 0, "armed before the frame start")
    cl.frame_pass(track, frame, class_flags(True, 0), cl.MODE_BLIND, *zero)
    check(track.armed, "not armed by the frame start after the handoff")

    # Classified frame of clean 16-QAM symbols
    source = fm.NoiseSource(5)
    w_i, w_q, _ = window_words(source, "16QAM")
    events = []
    seen = {}
    for position in range(1, 200):
        flags = class_flags(True, position)
        k = position - cl.FIRST_POSITION
        value = (int(w_i[k]), int(w_q[k])) if 0 <= k < cl.WINDOW else zero
        event = cl.frame_pass(track, frame, flags, cl.MODE_BLIND, *value)
        if event is not None:
            events.append((position, event))
        seen[position] = (flags["class_window"], flags["class_applied"], flags["class_constellation"])
    check(len(events) == 1 and events[0][0] == cl.VERDICT_POSITION, f"events {events}")
    check(events[0][1]["constellation"] == 2 and not events[0][1]["change"], f"event {events[0]}")
    check(seen[35] == (0, 0, 0) and seen[36] == (1, 0, 0) and seen[165] == (1, 0, 0),
          f"window flags {seen[35]} {seen[36]} {seen[165]}")
    check(seen[166] == (0, 1, 2), f"flags at 166 {seen[166]}")

    # Loss of lock and detection keep the class fields but disarm
    flags = class_flags(False, 0)
    cl.frame_pass(track, frame, flags, cl.MODE_BLIND, *zero)
    check(flags["class_applied"] == 0 and flags["class_constellation"] == 0, f"unlocked {flags}")
    check(not track.armed and track.known and track.constellation == 2, "class fields lost")
    frame.handed_off = False
    flags = class_flags(True, 40)
    cl.frame_pass(track, frame, flags, cl.MODE_BLIND, *zero)
    check((flags["class_window"], flags["class_applied"], flags["class_constellation"]) == (0, 1, 2),
          f"reacquired flags {flags}")

    # Unused modes carry zero flags and keep the fields
    flags = class_flags(True, 40)
    cl.frame_pass(track, frame, flags, 6, *zero)
    check((flags["class_applied"], flags["class_constellation"]) == (0, 0), f"mode 6 flags {flags}")
    check(track.known and track.constellation == 2, "mode 6 changed the fields")

    # An announced mode writes its constellation, even without frame lock
    announced = cl.ClassTrack()
    flags = class_flags(False, 10)
    cl.frame_pass(announced, frame, flags, 4, *zero)
    check(announced.known and announced.constellation == 3, "announced 64-QAM not stored")
    flags = class_flags(True, 40)
    cl.frame_pass(announced, frame, flags, cl.MODE_BLIND, *zero)
    check(flags["class_applied"] == 1 and flags["class_constellation"] == 3,
          f"blind after announced {flags}")
    return ("armed at the frame start after the handoff, window flags at 36 to 165, verdict at "
            "164 applied from 166, class fields kept through loss of lock and unused modes, "
            "announced constellation known")


# Ceiling on the winner's square sum
CEILING_EDGES = ((33279, 33280), (16639, 16640), (16639, 16640), (4927, 4928))
LEVEL_EDGE = (23295, 23296)


def test_classifier_ceiling():
    # Each candidate wins on both sides of its ceiling, and only the lower side confirms it
    check(cl.log_score(LEVEL_EDGE[0]) <= cl.LEVEL_CEILING < cl.log_score(LEVEL_EDGE[1]),
          f"L({LEVEL_EDGE[0]}) and L({LEVEL_EDGE[1]}) against {cl.LEVEL_CEILING}")
    check(cl.log_score(0) == 0, "L(0) is not 0")
    for candidate, (below, above) in enumerate(CEILING_EDGES):
        check(cl.log_score(below) <= cl.CEILINGS[candidate] < cl.log_score(above),
              f"candidate {candidate}: L({below}) and L({above}) against {cl.CEILINGS[candidate]}")
        levels = (None,) if candidate == cl.LEVEL_CANDIDATE else LEVEL_EDGE
        for square, confirmed in ((below, True), (above, False), (65536, False)):
            for level in levels:
                sums = [-100] * cl.CANDIDATES
                squares = [60000] * cl.CANDIDATES
                sums[candidate] = 3000
                squares[candidate] = square
                if level is not None:
                    squares[cl.LEVEL_CANDIDATE] = level
                kept = confirmed and level != LEVEL_EDGE[1]
                check(cl.verdict(sums, squares) == candidate, f"candidate {candidate} lost its score")
                got = cl.confirmed_verdict(sums, squares)
                check(got == (candidate if kept else None),
                      f"candidate {candidate} with Q {square} and 8PSK Q {level}: verdict {got}")

    # An 8PSK square sum of zero passes the level ceiling
    check(cl.confirmed_verdict([3000, -1, -1, -1], [1000, 0, 100, 100]) == 0,
          "a zero 8PSK square sum failed the level ceiling")

    # A tie won by the lower order above its ceiling ends ambiguous, the higher is not taken
    sums = [-1, 83, 64, -1]
    squares = [100, 2 * 3000, 3000, 100]
    ranks = cl.ranks(sums, squares)
    check(ranks[1] == ranks[2] and cl.verdict(sums, squares) == 1, f"no tie won by 8PSK: {ranks}")
    check(cl.below_ceiling(1, squares) and cl.confirmed_verdict(sums, squares) == 1,
          "8PSK under its ceiling not confirmed")
    sums = [-1, 140, 108, -1]
    squares = [100, 20000, 10000, 100]
    ranks = cl.ranks(sums, squares)
    check(ranks[1] == ranks[2] and cl.verdict(sums, squares) == 1, f"no scaled tie: {ranks}")
    check(not cl.below_ceiling(1, squares) and cl.below_ceiling(2, squares),
          f"ceilings of the scaled tie: L {cl.log_score(squares[1])} and {cl.log_score(squares[2])}")
    check(cl.confirmed_verdict(sums, squares) is None, "the runner-up replaced a winner above its ceiling")

    # A window above its ceiling gives an ambiguous event that keeps the stored constellation
    track = cl.ClassTrack()
    track.constellation = 2
    track.known = True
    track.armed = True
    frame = FakeFrame()
    frame.handed_off = True
    source = fm.NoiseSource(4100)
    for _ in range(20):
        noise = source.complex_noise(cl.WINDOW, 1.0)
        w_i = np.clip(np.round(noise.real * 4096), -32768, 32767).astype(np.int64)
        w_q = np.clip(np.round(noise.imag * 4096), -32768, 32767).astype(np.int64)
        sums, squares = cl.window_sums(w_i, w_q)
        best = cl.verdict(sums, squares)
        if best is not None and not cl.below_ceiling(best, squares):
            break
    check(best is not None and not cl.below_ceiling(best, squares),
          "no noise window of seed 4100 has a best candidate above its ceiling")
    events = []
    for position in range(cl.FIRST_POSITION, cl.APPLY_POSITION + 1):
        k = position - cl.FIRST_POSITION
        value = (int(w_i[k]), int(w_q[k])) if k < cl.WINDOW else (0, 0)
        event = cl.frame_pass(track, frame, class_flags(True, position), cl.MODE_BLIND, *value)
        if event is not None:
            events.append(event)
    check(len(events) == 1 and events[0]["ambiguous"] and not events[0]["change"]
          and events[0]["constellation"] == 2, f"noise window event {events}")
    check(track.constellation == 2 and track.known, "an ambiguous verdict changed the class fields")

    # Noise alone at unit power and at the power of a -5 dB payload under a clean gain
    shares = []
    for power, seed in ((1.0, 4100), (1.0 + 10 ** 0.5, 4101)):
        source = fm.NoiseSource(seed)
        noise = source.complex_noise(200 * cl.WINDOW, power).reshape(200, cl.WINDOW)
        w_i = np.clip(np.round(noise.real * 4096), -32768, 32767).astype(np.int64)
        w_q = np.clip(np.round(noise.imag * 4096), -32768, 32767).astype(np.int64)
        sums, squares = cl.window_sums(w_i, w_q)
        verdicts = [cl.confirmed_verdict(sums[:, f], squares[:, f]) for f in range(200)]
        shares.append(sum(v is None for v in verdicts) / 200)
        for f, verdict in enumerate(verdicts):
            if verdict is not None:
                check(cl.below_ceiling(verdict, squares[:, f]), "a confirmed winner above its ceiling")
    return (f"both sides of every ceiling, a tie above the ceiling ends ambiguous, a noise window "
            f"keeps 16-QAM, noise ambiguous in {100 * shares[0]:.1f} % and {100 * shares[1]:.1f} % "
            f"of 200 windows")


# Slip and false-lock correction at the pilot block
def resolved_step(residual_deg, resolution_deg):
    """Step in 22.5-degree units that undoes a residual rotation, from the
    nearest multiple of the resolution, written in real arithmetic."""
    steps = round(residual_deg / resolution_deg)
    return int(steps * resolution_deg / 22.5) % 16


def report_units(step, unit_deg):
    """A step in 22.5-degree units rounded to the nearest report unit, a tie
    away from zero, taken as a signed value in -7..8."""
    signed = step - 16 if step > 8 else step
    units = abs(signed) * 22.5 / unit_deg
    rounded = int(units + 0.5)
    return (rounded if signed >= 0 else -rounded) % int(360 / unit_deg)


def pilot_sum(residual_deg):
    angle = np.deg2rad(residual_deg + 45.0)
    return int(round(4000 * np.cos(angle))), int(round(4000 * np.sin(angle)))


def test_slip_correction():
    modes = {bx.MODE_QPSK: (90.0, 90.0), bx.MODE_8PSK: (45.0, 45.0), bx.MODE_16QAM: (22.5, 90.0),
             bx.MODE_64QAM: (22.5, 90.0), bx.MODE_BLIND: (22.5, 45.0), 6: (90.0, 90.0)}
    checked = 0

    # Resolution and report units in the middle of every sector
    for mode, (resolution, unit) in modes.items():
        for sector in range(32):
            residual = sector * 11.25 + 5.625
            step, report = bx.rotation_step(*pilot_sum(residual), mode)
            want = resolved_step(residual, resolution)
            check(step == want, f"mode {mode} at {residual} degrees: step {step}, {want} expected")
            check(report == report_units(step, unit),
                  f"mode {mode} step {step}: report {report}, {report_units(step, unit)} expected")
            checked += 1

    # Slip or correction against the symmetry of the pass's constellation
    cases = (
        (bx.MODE_QPSK, bx.CONST_QPSK, 90.0, "slip", 1),
        (bx.MODE_16QAM, bx.CONST_16QAM, 90.0, "slip", 1),
        (bx.MODE_64QAM, bx.CONST_64QAM, -90.0, "slip", 3),
        (bx.MODE_8PSK, bx.CONST_8PSK, 90.0, "slip", 2),
        (bx.MODE_8PSK, bx.CONST_8PSK, -45.0, "slip", 7),
        (bx.MODE_BLIND, bx.CONST_QPSK, 90.0, "slip", 2),
        (bx.MODE_BLIND, bx.CONST_8PSK, 45.0, "slip", 1),
        (bx.MODE_BLIND, bx.CONST_16QAM, 180.0, "slip", 4),
        (bx.MODE_16QAM, bx.CONST_16QAM, 22.5, "correction", 0),
        (bx.MODE_16QAM, bx.CONST_16QAM, 45.0, "correction", 0),
        (bx.MODE_64QAM, bx.CONST_64QAM, -22.5, "correction", 0),
        (bx.MODE_BLIND, bx.CONST_QPSK, 45.0, "correction", 0),
        (bx.MODE_BLIND, bx.CONST_QPSK, 22.5, "correction", 0),
        (bx.MODE_BLIND, bx.CONST_8PSK, 22.5, "correction", 0),
        (bx.MODE_BLIND, bx.CONST_64QAM, -45.0, "correction", 0),
        (bx.MODE_QPSK, bx.CONST_QPSK, 22.5, "none", 0),
        (bx.MODE_8PSK, bx.CONST_8PSK, 22.5, "none", 0),
    )
    for mode, constellation, turn, outcome, slip_field in cases:
        for blocks, hold in ((3, 0), (3, 1), (2, 0)):
            config = bx.Config()
            config.mode = mode
            config.freq_blocks_log2 = 0
            state = bx.FrameState()
            state.match_count = 32
            state.blocks = blocks
            state.octant_symmetry = constellation == bx.CONST_8PSK
            state.octant_unit = mode in (bx.MODE_8PSK, bx.MODE_BLIND)
            state.sum_i, state.sum_q = pilot_sum(turn)
            write, slip, correction = bx.frame_pilots(state, bx.PILOT_RESOLVE_LENGTH, 100, 0, 0,
                                                      config, hold, constellation)
            reported = "slip" if slip else "correction" if correction else "none"
            expected = outcome if blocks > 2 else "none"
            label = f"mode {mode}, constellation {constellation}, {turn} degrees, block {blocks}"
            check(reported == expected, f"{label}, hold {hold}: {reported}, {expected} expected")
            check(state.slipped == (expected == "slip"), f"{label}: slipped {state.slipped}")
            if expected == "slip":
                check(state.rotation == slip_field, f"{label}: slip of {state.rotation}")
            check((write is None) == (hold == 1 or outcome == "none"),
                  f"{label}, hold {hold}: step write {write}")
            if write is not None:
                want = 2 * bx.rotation_step(state.sum_i, state.sum_q, mode)[0]
                check(write[0] == want, f"{label}: written step {write[0]}, {want} expected")
            checked += 1

    # A hierarchical or nested channel counts block B + 2 as acquisition, so it reports from B + 3
    for mode, constellation in ((bx.MODE_16QAM, bx.CONST_16QAM), (bx.MODE_64QAM, bx.CONST_64QAM)):
        for blocks_log2, blocks, hierarchical, outcome in (
                (0, 3, 1, "none"), (0, 4, 1, "slip"), (0, 3, 0, "slip"), (1, 4, 1, "none"),
                (1, 5, 1, "slip"), (1, 4, 0, "slip")):
            config = bx.Config()
            config.mode = mode
            config.hierarchical = hierarchical
            config.freq_blocks_log2 = blocks_log2
            state = bx.FrameState()
            state.match_count = 32
            state.blocks = blocks
            state.sum_i, state.sum_q = pilot_sum(90.0)
            write, slip, correction = bx.frame_pilots(state, bx.PILOT_RESOLVE_LENGTH, 100, 0, 0,
                                                      config, 0, constellation)
            reported = "slip" if slip else "correction" if correction else "none"
            label = (f"mode {mode}, hierarchical {hierarchical}, B = {1 << blocks_log2}, "
                     f"block {blocks}")
            check(reported == outcome and write is not None,
                  f"{label}: {reported} with write {write}, {outcome} expected")
            checked += 1

    # A blind channel slips only once its class is known
    for mode, constellation, turn, known, outcome in (
            (bx.MODE_BLIND, bx.CONST_QPSK, 90.0, False, "correction"),
            (bx.MODE_BLIND, bx.CONST_QPSK, -90.0, False, "correction"),
            (bx.MODE_BLIND, bx.CONST_QPSK, 180.0, False, "correction"),
            (bx.MODE_BLIND, bx.CONST_QPSK, 22.5, False, "correction"),
            (bx.MODE_BLIND, bx.CONST_16QAM, 90.0, False, "correction"),
            (bx.MODE_BLIND, bx.CONST_QPSK, -90.0, True, "slip"),
            (bx.MODE_BLIND, bx.CONST_8PSK, -45.0, True, "slip"),
            (bx.MODE_BLIND, bx.CONST_16QAM, 90.0, True, "slip"),
            (bx.MODE_QPSK, bx.CONST_QPSK, -90.0, False, "slip"),
            (bx.MODE_16QAM, bx.CONST_16QAM, 90.0, False, "slip")):
        for blocks, hold in ((3, 0), (3, 1), (2, 0)):
            config = bx.Config()
            config.mode = mode
            config.freq_blocks_log2 = 0
            state = bx.FrameState()
            state.match_count = 32
            state.blocks = blocks
            state.octant_symmetry = constellation == bx.CONST_8PSK
            state.octant_unit = mode in (bx.MODE_8PSK, bx.MODE_BLIND)
            state.sum_i, state.sum_q = pilot_sum(turn)
            write, slip, correction = bx.frame_pilots(state, bx.PILOT_RESOLVE_LENGTH, 100, 0, 0,
                                                      config, hold, constellation, known)
            reported = "slip" if slip else "correction" if correction else "none"
            expected = outcome if blocks > 2 else "none"
            unit = 45.0 if state.octant_unit else 90.0
            want_field = report_units(resolved_step(turn, 22.5 if mode != bx.MODE_QPSK else 90.0),
                                      unit)
            label = (f"mode {mode}, constellation {constellation}, known {known}, {turn} degrees, "
                     f"block {blocks}")
            check(reported == expected, f"{label}, hold {hold}: {reported}, {expected} expected")
            check(state.slipped == (expected == "slip"), f"{label}: slipped {state.slipped}")
            check(state.rotation == want_field, f"{label}: rotation {state.rotation}")
            check((write is None) == (hold == 1), f"{label}, hold {hold}: step write {write}")
            checked += 1

    # A commit within the pilot block resolves with the new mode and classifies with the old one
    for before, after, constellation, outcome, rotation in (
            (bx.MODE_8PSK, bx.MODE_16QAM, bx.CONST_8PSK, "slip", 1),
            (bx.MODE_16QAM, bx.MODE_8PSK, bx.CONST_16QAM, "correction", 1)):
        state = bx.FrameState()
        state.blocks = 3
        first = bx.Config()
        first.mode = before
        first.freq_blocks_log2 = 0
        bx.frame_pilots(state, 0, 100, 0, 0, first, 0, constellation)
        state.match_count = 32
        state.sum_i, state.sum_q = pilot_sum(45.0)
        second = bx.Config()
        second.mode = after
        second.freq_blocks_log2 = 0
        _, slip, correction = bx.frame_pilots(state, bx.PILOT_RESOLVE_LENGTH, 132, 0, 0, second, 0,
                                              bx.CONST_QPSK)
        reported = "slip" if slip else "correction" if correction else "none"
        check(reported == outcome and state.rotation == rotation,
              f"commit from mode {before} to {after}: {reported}, rotation {state.rotation}")
        checked += 1
    return (f"{checked} resolutions and pilot blocks: slips on the symmetry grid, corrections off "
            "it, only corrections on a blind channel without a known class, neither in "
            "acquisition, no step under loop hold, a commit in the block classified with the "
            "frame start's symmetry and unit")


# Frequency handoff at the first pilot 35 with blocks at least B
def fine_units(residual_deg):
    """Nearest multiple of 11.25 degrees that undoes a residual, written in
    real arithmetic, in 11.25-degree units."""
    return int(round(residual_deg / 11.25)) % 32


def test_fine_step():
    checked = 0

    # Written step of a blind pass after a held payload in every sector
    for sector in range(32):
        for offset in (-4.0, 0.0, 4.0):
            residual = sector * 11.25 + offset
            config = bx.Config()
            config.mode = bx.MODE_BLIND
            config.freq_blocks_log2 = 0
            state = bx.FrameState()
            state.match_count = 32
            state.blocks = 3
            state.octant_unit = True
            state.sum_i, state.sum_q = pilot_sum(residual)
            check(bx.fine_sector(state.sum_i, state.sum_q) == (sector + 4) % 32,
                  f"fine sector at {residual} degrees")
            write, _, _ = bx.frame_pilots(state, bx.PILOT_RESOLVE_LENGTH, 100, 0, 0, config, 0,
                                          bx.CONST_16QAM, True, True)
            want = fine_units(residual)
            got = write[0] if write is not None else 0
            check(got == want, f"held, {residual} degrees: step {got}, {want} expected")
            nearest = 8 * round(want / 8)
            if abs(want - nearest) <= 1:
                kh = (nearest // 2) % 16
            else:
                kh = ((want + 1) // 2) % 16
            check(state.rotation == report_units(kh, 45.0),
                  f"held, {residual} degrees: rotation {state.rotation}, kh {kh}")
            checked += 1

    # Sector edges of the fine rounding against the tangent constants
    for degrees, want in ((5.5, 0), (5.75, 1), (16.75, 1), (17.0, 2), (28.0, 2), (28.25, 3),
                          (39.25, 3), (39.5, 4)):
        angle = np.deg2rad(degrees)
        c = bx.fine_sector(int(round(8000 * np.cos(angle))), int(round(8000 * np.sin(angle))))
        check(c == want, f"fine sector at {degrees} degrees: {c}, {want} expected")
        checked += 1
    check(bx.fine_sector(0, 0) == 4, "fine sector of a zero sum")

    # No fine step without a held word, on announced modes, or under loop hold
    for mode, held, hold, turn in ((bx.MODE_BLIND, False, 0, 10.0), (bx.MODE_16QAM, True, 0, 10.0),
                                   (bx.MODE_BLIND, True, 1, 10.0), (bx.MODE_BLIND, True, 0, 3.0),
                                   (bx.MODE_64QAM, True, 0, 95.0)):
        config = bx.Config()
        config.mode = mode
        config.freq_blocks_log2 = 0
        state = bx.FrameState()
        state.match_count = 32
        state.blocks = 3
        state.octant_unit = mode == bx.MODE_BLIND
        state.sum_i, state.sum_q = pilot_sum(turn)
        write, _, _ = bx.frame_pilots(state, bx.PILOT_RESOLVE_LENGTH, 100, 0, 0, config, hold,
                                      bx.CONST_16QAM, True, held)
        if hold or (mode == bx.MODE_BLIND and held and fine_units(turn) == 0):
            check(write is None, f"mode {mode}, held {held}, hold {hold}: step {write}")
        elif mode == bx.MODE_BLIND and held:
            check(write is not None and write[0] == fine_units(turn), f"fine step {write}")
        else:
            want = 2 * bx.rotation_step(state.sum_i, state.sum_q, mode)[0]
            got = write[0] if write is not None else 0
            check(got == want, f"mode {mode}, held {held}, {turn} degrees: step {got}, {want} expected")
        checked += 1

    # After a held payload the block is judged from j: a slip with up to 11.25 degrees of
    # drift stays a slip, a drift alone is nothing, and only a larger remainder is a correction
    for turn, octant, outcome, rotation, fine in (
            (90.0, False, "slip", 2, 8), (95.0, False, "slip", 2, 8), (102.0, False, "slip", 2, 9),
            (-100.0, False, "slip", 6, 23), (180.0, False, "slip", 4, 16),
            (12.0, False, "none", 0, 1), (-8.0, False, "none", 0, 31),
            (120.0, False, "correction", 3, 11), (-20.0, False, "correction", 7, 30),
            (45.0, False, "correction", 1, 4), (45.0, True, "slip", 1, 4),
            (56.0, True, "slip", 1, 5), (25.0, True, "correction", 1, 2)):
        config = bx.Config()
        config.mode = bx.MODE_BLIND
        config.freq_blocks_log2 = 0
        state = bx.FrameState()
        state.match_count = 32
        state.blocks = 3
        state.octant_unit = True
        state.octant_symmetry = octant
        state.sum_i, state.sum_q = pilot_sum(turn)
        constellation = bx.CONST_8PSK if octant else bx.CONST_16QAM
        write, slip, correction = bx.frame_pilots(state, bx.PILOT_RESOLVE_LENGTH, 100, 0, 0, config,
                                                  0, constellation, True, True)
        reported = "slip" if slip else "correction" if correction else "none"
        check(reported == outcome and state.rotation == rotation and write[0] == fine
              and state.slipped == (outcome == "slip"),
              f"held at {turn} degrees, octant {octant}: {reported}, rotation {state.rotation}, "
              f"step {write}, {outcome}, {rotation} and {fine} expected")
        checked += 1

    # The derotator turns by the written step in 11.25-degree units
    for step in (1, 2, 9, 31):
        state = bx.DerotatorState()
        bx.derotator_write_step(state, step, 5)
        config = bx.Config()
        _, _, phase, _ = bx.derotator_symbol(state, 5, 0, 0, config, 1)
        check(phase == (step << 19) % (1 << 24), f"step {step}: phase {phase}")
        checked += 1
    return (f"{checked} pilot blocks, sector edges and steps: the fine step at every 11.25-degree "
            "sector after a held payload, 2k otherwise, the block judged from kh after a held payload, "
            "and the derotator's "
            "step of 2^19")


def run_frame(track, frame, mode, symbols, positions, known_before=None):
    """Frame passes at the given positions. Returns the flags of each pass and
    the events."""
    seen = {}
    events = []
    for position in positions:
        flags = class_flags(True, position)
        k = position - cl.FIRST_POSITION
        value = (int(symbols[0][k]), int(symbols[1][k])) if 0 <= k < cl.WINDOW else (0, 0)
        event = cl.frame_pass(track, frame, flags, mode, *value)
        if event is not None:
            events.append(event)
        seen[position] = flags
    return seen, events


def noise_window(seed, power):
    """A noise window that ends ambiguous and fails the level ceiling."""
    source = fm.NoiseSource(seed)
    for _ in range(20):
        noise = source.complex_noise(cl.WINDOW, power)
        w_i = np.clip(np.round(noise.real * 4096), -32768, 32767).astype(np.int64)
        w_q = np.clip(np.round(noise.imag * 4096), -32768, 32767).astype(np.int64)
        sums, squares = cl.window_sums(w_i, w_q)
        if cl.confirmed_verdict(sums, squares) is None and not cl.level_kept(squares):
            return w_i, w_q
    raise AssertionError(f"no noise window above the level ceiling at seed {seed}")


def test_held_payload():
    frame = FakeFrame()
    frame.handed_off = True
    every = range(0, bx.FRAME_LENGTH)
    noise = noise_window(4100, 1.0 + 10 ** 0.5)
    source = fm.NoiseSource(6)
    clean = window_words(source, "16QAM")[:2]

    # Ambiguous verdict with a known constellation holds the rest of the frame
    track = cl.ClassTrack()
    track.constellation, track.known, track.armed = 2, True, True
    seen, events = run_frame(track, frame, cl.MODE_BLIND, noise, every)
    check(len(events) == 1 and events[0]["ambiguous"], f"noise frame events {events}")
    check(track.held, "verdict.held not written by an ambiguous verdict")
    window = [p for p in every if seen[p]["class_window"]]
    check(window == list(range(cl.FIRST_POSITION, bx.FRAME_LENGTH)), "held window flags")
    applied = [p for p in every if seen[p]["class_applied"]]
    check(applied == list(range(0, cl.FIRST_POSITION)) + list(range(cl.APPLY_POSITION,
                                                                        bx.FRAME_LENGTH)),
          "class_applied of a held frame")
    check(all(seen[p]["class_constellation"] == 2 for p in every), "kept constellation")
    holds = [p + 2 for p in every if seen[p]["timing_hold"]]
    check(holds == list(range(cl.FIRST_POSITION, bx.FRAME_LENGTH)),
          f"timing hold of a held frame from {holds[0]} to {holds[-1]}, {len(holds)} symbols")

    # The next frame: pilots read the held word, the window forgets it
    seen, events = run_frame(track, frame, cl.MODE_BLIND, clean, every)
    check(len(events) == 1 and not events[0]["ambiguous"] and events[0]["constellation"] == 2,
          f"clean frame events {events}")
    check(not track.held, "a winner left verdict.held set")
    check(all(not seen[p]["class_window"] for p in range(cl.APPLY_POSITION, bx.FRAME_LENGTH)),
          "a frame with a winner held its payload")
    holds = [p + 2 for p in every if seen[p]["timing_hold"]]
    check(holds == list(range(cl.FIRST_POSITION, cl.APPLY_POSITION + 1)),
          f"timing hold of a classified frame from {holds[0]} to {holds[-1]}")

    # Two held frames in a row are both held
    for _ in range(2):
        seen, _ = run_frame(track, frame, cl.MODE_BLIND, noise, every)
        check(track.held and seen[bx.FRAME_LENGTH - 1]["class_window"], "second held frame")

    # Loss of frame lock clears the held word
    flags = class_flags(False, 0)
    cl.frame_pass(track, frame, flags, cl.MODE_BLIND, 0, 0)
    check(not track.held and not flags["timing_hold"], "unlocked pass kept verdict.held")

    # An ambiguous window under the level ceiling tracks, one above it holds
    for level, want in ((LEVEL_EDGE[0], False), (LEVEL_EDGE[1], True)):
        track = cl.ClassTrack()
        track.constellation, track.known, track.armed = 2, True, True
        run_frame(track, frame, cl.MODE_BLIND, noise, range(0, cl.VERDICT_POSITION))
        track.window.sums = [-100, -100, 3000, -100]
        track.window.squares = [60000, level, 65536, 60000]
        seen, events = run_frame(track, frame, cl.MODE_BLIND, noise,
                                 range(cl.VERDICT_POSITION, bx.FRAME_LENGTH))
        check(len(events) == 1 and events[0]["ambiguous"] and track.held == want,
              f"ambiguous with 8PSK square sum {level}: held {track.held}")
        check(bool(seen[bx.FRAME_LENGTH - 1]["class_window"]) == want,
              f"8PSK square sum {level}: class_window at the frame end")

    # Acquisition: no hold without a known constellation
    track = cl.ClassTrack()
    track.armed = True
    seen, events = run_frame(track, frame, cl.MODE_BLIND, noise, every)
    check(len(events) == 1 and events[0]["ambiguous"] and not track.held,
          "an ambiguous verdict in acquisition held")
    check(not any(seen[p]["class_window"] for p in range(cl.APPLY_POSITION, bx.FRAME_LENGTH)),
          "acquisition frame held")

    # A held symbol leaves the noise estimate alone, a tracked one moves it
    config = bx.Config()
    config.mode = bx.MODE_BLIND
    for window, moves in ((1, False), (0, True)):
        output = bx.OutputState()
        output.noise = (12, 0)
        flags = {"frame_lock": 1, "pilot": 0, "class_window": window, "class_applied": 1,
                 "class_constellation": 2}
        bx.snr_symbol(output, 3000, -200, flags, config)
        check((output.noise != (12, 0)) == moves, f"class_window {window}: noise {output.noise}")

    # Announced modes neither hold nor write the hold pair, and clear the word at 164
    track = cl.ClassTrack()
    track.constellation, track.known, track.armed, track.held = 2, True, True, True
    seen, events = run_frame(track, frame, 3, noise, range(0, cl.VERDICT_POSITION))
    check(not events and not any(seen[p]["timing_hold"] or seen[p]["class_window"]
                                 for p in seen), "announced frame held")
    check(track.held, "an announced frame wrote the union before position 164")
    run_frame(track, frame, 3, noise, [cl.VERDICT_POSITION])
    check(not track.held, "an announced frame kept the held word past position 164")
    track.held = True
    track.armed = False
    run_frame(track, frame, 3, noise, [cl.VERDICT_POSITION])
    check(track.held, "an unarmed announced frame cleared the union")
    return ("a noise window above the level ceiling after a known 16-QAM holds positions 36 to "
            "1475 with the timing hold one symbol ahead, a winner or a window under the level "
            "ceiling does not hold, two held frames in a row, lock loss, acquisition, and the "
            "clear at 164 of an announced frame, and no noise update on a held symbol")


def test_timing_hold():
    config = bx.Config()
    source = fm.NoiseSource(12)
    words = np.round(source.complex_noise(400, 1.0) * 4000)
    samples = [(int(v.real), int(v.imag)) for v in words]
    free = bx.TimingState()
    held = bx.TimingState()
    errors = {}
    zeroed = 0
    for sample_i, sample_q in samples:
        strobe, count, _, _ = bx.timing_sample(free, sample_i, sample_q, config)
        before = list(held.queue)
        strobe_held, count_held, _, _ = bx.timing_sample(held, sample_i, sample_q, config)
        if strobe_held:
            word = held.queue[count_held % bx.ERROR_SLOTS]
            if held.hold[count_held % 2]:
                check(word == 0, f"symbol {count_held}: held error {word}")
                zeroed += 1

            # Hold every even symbol ahead, as a frame pass would
            held.hold[count_held % 2] = count_held % 2 == 0
        if strobe:
            errors[count] = free.queue[count % bx.ERROR_SLOTS]
    check(zeroed > 50, f"only {zeroed} held symbols")
    check(any(v != 0 for v in errors.values()), "no Gardner error on the free channel")
    return f"{zeroed} held symbols wrote E = 0 into the error queue"


def handoff_block(log2_change, change_block, hold_blocks, frames=10):
    state = bx.FrameState()
    config = bx.Config(mode_word=0x00000620 | (2 << 12))
    handoffs = []
    for block in range(0, frames):
        state.blocks = min(block, 15)
        state.match_count = 35
        state.misses = 0
        if block == change_block:
            config.freq_blocks_log2 = log2_change
        for position in range(bx.PILOT_LENGTH + 1):
            angle = 2 * np.pi * 0.01 * (block * bx.FRAME_LENGTH + position)
            i = int(round(4096 * np.cos(angle + np.pi / 4)))
            q = int(round(4096 * np.sin(angle + np.pi / 4)))
            label = bx.PILOT_QUADRANTS[position] if position < bx.PILOT_LENGTH else 0
            i, q = [(i, q), (-q, i), (-i, -q), (q, -i)][label]
            hold = int(block in hold_blocks)
            result = bx.freq_estimate(state, position, position, i, q, config, hold, 0)
            if result is not None:
                handoffs.append((block, position, result[0]))
    return handoffs


def test_freq_handoff():
    constant = handoff_block(2, -1, ())
    lowered = handoff_block(0, 3, ())
    raised = handoff_block(3, 3, ())
    held = handoff_block(2, -1, (4, 5))
    # The first handoff, then a re-estimate at position 36 of every later block
    for name, handoffs, first in (("B = 4", constant, 4), ("B lowered to 1 in block 3", lowered, 3),
                                  ("B raised to 8 in block 3", raised, 8),
                                  ("held through blocks 4 and 5", held, 6)):
        want = [(block, 36) for block in range(first, 10)]
        check([h[:2] for h in handoffs] == want, f"{name} hands off at {handoffs}, {want} expected")

    # Saturate the 22-bit sum on a long hold
    state = bx.FrameState()
    config = bx.Config(mode_word=0x00000620)
    state.blocks = 1
    state.match_count = 35
    limit = (1 << 21) - 1
    for position in range(bx.PILOT_LENGTH):
        label = bx.PILOT_QUADRANTS[position]
        i, q = [(32767, 32767), (32767, -32768), (-32768, -32768), (-32768, 32767)][label]
        bx.freq_estimate(state, position, position, i, q, config, 1, 0)
    for _ in range(80):
        for position in range(1, bx.PILOT_LENGTH):
            label = bx.PILOT_QUADRANTS[position]
            i, q = [(32767, 32767), (32767, -32768), (-32768, -32768), (-32768, 32767)][label]
            bx.freq_estimate(state, position, position, i, q, config, 1, 0)
    check(max(abs(v) for v in state.freq_sum) == limit, f"sum {state.freq_sum}")
    return ("B = 4 at block 4, lowered to 1 in block 3 at block 3, raised to 8 in block 3 at "
            "block 8, held through blocks 4 and 5 at block 6, each followed by a re-estimate "
            "in every block, sum saturated at 2^21 - 1")


def frame_sync_blocks(frames, config, lead=200, vectors=None):
    """Noise-free pilot blocks through the frame sync and the estimator, with
    the derotator at zero phase. Each frame is a dict with the offset in
    cycles per symbol (offset), a carrier phase in degrees from its start
    (turn), the amplitude (level, 4096 unless given), the pilots turned by
    180 degrees (flipped) and by 90 degrees (quarter) and the lock state L
    that its passes read
    (phase_lock). Frame 0 is the block in which lock is found. Returns, per
    frame, the blocks, misses and lock after pilot 35, the handoff, the step
    write, slip, correction, rotation and slipped of position 32 and the slip
    flag of position 36, with the sum and the decision record as the pass at
    position 36 left them. The
    frame vector of every symbol is added to vectors when it is given."""
    state = bx.FrameState()
    cycles = 0.0
    turn = 0.0
    level = 4096
    symbol = 0
    results = []

    # Feed one symbol at the running phase
    def feed(degrees, phase_lock):
        nonlocal symbol
        angle = np.deg2rad(degrees + turn) + 2 * np.pi * cycles
        i = int(round(level * np.cos(angle)))
        q = int(round(level * np.sin(angle)))
        count = symbol % 256
        symbol += 1
        if vectors is not None:
            vectors.append(f"0 {count} {count} {i} {q} {i} {q} {config.mode} {config.miss_limit} "
                           f"{config.freq_blocks_log2} 0 0 {phase_lock} 0 {config.hierarchical}")
        flags, _, position = bx.frame_track(state, i, q, config)
        pilots = bx.frame_pilots(state, position, count, i, q, config, 0, bx.CONST_QPSK, True)
        state.decision = None
        handoff = bx.freq_estimate(state, position, count, i, q, config, 0, phase_lock)
        return flags, position, pilots, handoff

    # Lead-in of payload before the block that locks
    for _ in range(lead):
        feed(45.0, 0)
    for frame in frames:
        offset = frame.get("offset", 0.0)
        if "turn" in frame:
            turn = frame["turn"]
            cycles = 0.0
        level = frame.get("level", 4096)
        flipped = frame.get("flipped", ())
        quarter = frame.get("quarter", ())
        phase_lock = frame.get("phase_lock", 0)
        result = {"handoff": None, "write": None}
        for k in range(bx.FRAME_LENGTH):
            degrees = 45.0
            if k < bx.PILOT_LENGTH:
                degrees += 90.0 * (bx.PILOT_QUADRANTS[k] + 2 * (k in flipped) + (k in quarter))
            flags, position, pilots, handoff = feed(degrees, phase_lock)
            cycles += offset
            if position == bx.PILOT_RESOLVE_LENGTH:
                result["write"], result["slip"], result["correction"] = pilots
                result["rotation"], result["slipped"] = state.rotation, state.slipped
            if handoff is not None:
                result["handoff"] = handoff
            if k == 35:
                result.update(blocks=state.blocks, misses=state.misses, locked=state.locked)
            if position == bx.PILOT_LENGTH:
                result["slip_flag"] = flags["slip"]
                result["sum"] = state.freq_sum
                result["decision"] = state.decision
        results.append(result)
    return results


def freq_units(cycles_per_symbol):
    return int(round(cycles_per_symbol * 2 ** 32))


def handoff_frames(results):
    return [(k, r["handoff"]) for k, r in enumerate(results) if r["handoff"] is not None]


# Handoff value under phase lock
def test_handoff_lock():
    config = bx.Config(mode_word=0x00000621 | (3 << 9))
    apply = (200 + bx.FRAME_LENGTH + 47) % 256
    later = (200 + 2 * bx.FRAME_LENGTH + 166) % 256
    tolerance = freq_units(0.0005)

    # Block 1 at 0.01 cycle per symbol with L clear and set at its position 36, and the
    # re-estimate of block 2 at half the gain, since the derotator is not modelled here
    for phase_lock in (0, 1):
        frames = [{"offset": 0.01}, {"offset": 0.01, "phase_lock": phase_lock}, {"offset": 0.01}]
        handoffs = handoff_frames(frame_sync_blocks(frames, config))
        check([k for k, _ in handoffs] == [1, 2],
              f"L = {phase_lock}: handoffs {handoffs}, blocks 1 and 2 expected")
        value, count = handoffs[0][1]
        check(count == apply, f"L = {phase_lock}: apply count {count}, {apply} expected")
        if phase_lock:
            check(value == 0, f"L set: handoff {value}, 0 expected")
        else:
            want = freq_units(0.01)
            check(abs(value - want) <= tolerance, f"L clear: handoff {value}, {want} expected")
        value, count = handoffs[1][1]
        want = freq_units(0.005)
        check(count == later and abs(value - want) <= tolerance // 2,
              f"re-estimate {value} at count {count}, {want} at {later} expected")

    # The derotator adds a zero handoff as nothing and 2^20 as 8 * 2^16
    for handoff, added in ((0, 0), (1 << 20, 8 << 16), (-(1 << 20), -(8 << 16))):
        state = bx.DerotatorState()
        state.freq = 300000
        bx.derotator_write_handoff(state, handoff, 47)
        _, _, _, freq = bx.derotator_symbol(state, 47, 2896, 2896, bx.Config(), 0)
        check(freq == 300000 + added, f"handoff {handoff}: integrator {freq}, "
              f"{300000 + added} expected")

    # A phase-locked channel reads L before its pilot 35 and writes a zero store
    source = fm.NoiseSource(5)
    _, symbols = fm.frame_symbols(source, 3, "QPSK", start=700)
    n = np.arange(len(symbols))
    received = symbols * np.exp(1j * (0.7 + 2 * np.pi * 2e-4 * n))
    samples = fm.waveform(received, delay=0.3) + fm.awgn(source, 2 * len(symbols), 30) * np.sqrt(0.5)
    channel = bx.ChannelModel(0)
    config = bx.Config()
    seen = None
    for count, word in enumerate(fm.sample_words(samples, 0.25)):
        locked = channel.lock.locked
        handed_off = channel.frame.handed_off
        _, record = channel.front(int(word), count % 256, config, 0, 0)
        if record is not None and channel.frame.handed_off and not handed_off:
            seen = (locked, channel.derotator.freq_store)
    check(seen is not None, "no handoff on the clean carrier")
    check(seen[0] == 1, f"lock state {seen[0]} before the handoff pass, 1 expected")
    check(seen[1] == 0, f"store {seen[1]}, 0 expected")
    return ("a found block hands off 0.01 cycle per symbol with L clear and 0 with L set, both "
            f"applied at count {apply}, the next block re-estimates at half the gain for count "
            f"{later} (position 166), the derotator adds 0 for a zero store, and a phase-locked "
            "QPSK carrier writes a zero store")


# Missed block or weak sum before the handoff
def test_handoff_restart():
    config = bx.Config(mode_word=0x00000621 | (3 << 9) | (1 << 12))
    missed = tuple(range(1, 18, 2))
    tolerance = freq_units(0.0005)
    want = freq_units(0.01)

    # B = 2: block 2 is missed, so block 3 hands off its own estimate
    frames = [{"offset": -0.03}, {"offset": -0.03}, {"offset": -0.03, "flipped": missed},
              {"offset": 0.01}, {"offset": 0.01}, {}]
    results = frame_sync_blocks(frames, config)
    blocks = [r["blocks"] for r in results[1:]]
    check(blocks == [1, 2, 3, 4, 5], f"blocks {blocks}, 1 to 5 expected")
    check(results[2]["misses"] == 1 and results[2]["locked"] and results[2]["sum"] == (0, 0),
          f"missed block 2: {results[2]}, sum 0 expected")
    handoffs = handoff_frames(results)
    check([k for k, _ in handoffs] == [3, 4, 5],
          f"handoffs {handoffs}, the first at block 3 and re-estimates at 4 and 5 expected")
    check(abs(handoffs[0][1][0] - want) <= tolerance,
          f"handoff {handoffs[0][1][0]}, {want} expected from block 3 alone")
    check(abs(handoffs[1][1][0] - want // 4) <= tolerance // 4 and abs(handoffs[2][1][0]) <= tolerance // 4,
          f"re-estimates {handoffs[1:]}, {want // 4} and 0 expected")

    # B = 1: exactly 18 matches are found, 17 are missed, and a miss after the handoff counts on.
    # Quarter turns keep the found block's sum strong, because the products they spoil cancel.
    config = bx.Config(mode_word=0x00000621 | (3 << 9))
    found = tuple(range(1, 16, 2)) + (35,)
    results = frame_sync_blocks([{}, {"quarter": found}, {}], config)
    handoffs = handoff_frames(results)
    check(results[1]["misses"] == 0 and [k for k, _ in handoffs] == [1, 2],
          f"18 matches: {results[1]}, handoffs {handoffs}, blocks 1 and 2 expected")
    results = frame_sync_blocks([{}, {"flipped": missed}, {}, {"flipped": missed}, {}], config)
    blocks = [r["blocks"] for r in results[1:]]
    handoffs = handoff_frames(results)
    check(blocks == [1, 2, 3, 4], f"B = 1: blocks {blocks}, 1 to 4 expected")
    check([k for k, _ in handoffs] == [2, 3, 4],
          f"17 matches: handoffs {handoffs}, blocks 2 to 4 expected")
    check(results[3]["misses"] == 1 and handoffs[1][1][0] == 0,
          f"missed block 3 after the handoff: {results[3]}, {handoffs[1]}, a zero re-estimate "
          "expected")

    # B = 1: a found block at a quarter of the level sums about 2,100 and is weak
    results = frame_sync_blocks([{}, {"offset": -0.03, "level": 1024}, {"offset": 0.01}], config)
    handoffs = handoff_frames(results)
    check(results[1]["sum"] == (0, 0) and results[1]["misses"] == 0,
          f"weak block 1: {results[1]}, found with sum 0 expected")
    check([k for k, _ in handoffs][:1] == [2] and abs(handoffs[0][1][0] - want) <= tolerance,
          f"weak block 1: handoffs {handoffs}, {want} at block 2 expected")

    # Pilot 35 adds no product, and the pass at 36 judges the sum it read
    state = bx.FrameState()
    state.blocks = 1
    state.freq_previous = (181, 0)
    state.freq_sum = (16384, 0)
    check(bx.freq_estimate(state, 35, 99, 0, -2896, config, 0, 0) is None
          and state.freq_sum == (16384, 0) and state.freq_previous == (181, 0),
          f"pilot 35 changed the sum to {state.freq_sum}")
    checked = weak_limits(config)
    return ("a missed block or a weak sum before the handoff restarts the sum and not the block "
            "count, the next found block hands off its own estimate, 18 matches are found and 17 "
            "missed, pilot 35 adds nothing, and a sum is weak below W in both components as the "
            f"pass at 36 read it: {checked}")


def weak_limits(config):
    """Weak test of the pass at 36 at both sides of W for power targets of
    k = -8, -3, -2, -1, 0, 1 and 8, with the rounding edges of k."""
    # W by hand: 2^(14 + k/2), and floor(23170 * 2^((k - 1)/2)) for odd k
    cases = ((-128, 1024), (-48, 5792), (-32, 8192), (-9, 11585), (-8, 16384), (0, 16384),
             (7, 16384), (8, 23170), (16, 23170), (127, 262144))
    for target, limit in cases:
        for read, strong in (((limit - 1, -(limit - 1)), False), ((-(limit - 1), limit - 1), False),
                             ((limit - 1, 0), False), ((limit, 0), True), ((0, -limit), True),
                             ((-limit, limit - 1), True)):
            state = bx.FrameState()
            state.blocks = 1
            state.freq_previous = (181, 0)
            state.freq_sum = read
            config.gain_target = target
            handoff = bx.freq_estimate(state, 36, 100, 0, -2896, config, 0, 0)
            if strong:
                check(handoff is not None and handoff[1] == 111 and state.freq_sum == read
                      and state.handed_off,
                      f"target {target}, sum {read}: handoff {handoff}, sum {state.freq_sum}")
            else:
                check(handoff is None and state.freq_sum == (0, 0) and not state.handed_off,
                      f"target {target}, sum {read}: handoff {handoff}, sum {state.freq_sum}, "
                      "a restart expected")
    config.gain_target = 0
    return ", ".join(f"{limit} at target {target}" for target, limit in cases)


def vector_angle(x, y):
    """Vectoring CORDIC of the frequency chapter, 16 iterations, as a signed
    angle in units of 2^-20 cycle."""
    angles = [round(math.atan(2.0 ** -i) / (2 * math.pi) * 2 ** 20) for i in range(16)]
    z = 0
    if x < 0:
        x, y, z = -x, -y, 1 << 19
    for i in range(16):
        if y >= 0:
            x, y, z = x + (y >> i), y - (x >> i), z + angles[i]
        else:
            x, y, z = x - (y >> i), y + (x >> i), z - angles[i]
    z %= 1 << 20
    return z - (1 << 20) if z >= 1 << 19 else z


# Rounded terms of the lag-one products
def pilot_word(a, b, quadrant):
    """Q4.12 pilot whose stripped 12-bit value is (a, b): turned back by
    +90 degrees per quadrant and put above the four bits that the strip drops."""
    for _ in range(quadrant):
        a, b = -b, a
    return 16 * a + 15, 16 * b


def term_step(previous, z, position, start=(1000, -1000)):
    """Sum after one product at a position from 1 to 34."""
    state = bx.FrameState()
    state.blocks = 1
    state.freq_previous = previous
    state.freq_sum = start
    i, q = pilot_word(*z, bx.PILOT_QUADRANTS[position])
    check(bx.freq_estimate(state, position, position, i, q, bx.Config(), 0, 0) is None,
          f"position {position} decided")
    check(state.freq_previous == z, f"position {position} stored {state.freq_previous}, {z} expected")
    return state.freq_sum[0] - start[0], state.freq_sum[1] - start[1]


def test_estimator_rounding():
    # re = a and im = b against the previous symbol 1 + 0j, at both sides of every tie
    pinned = {-33: -1, -32: 0, 31: 0, 32: 1, -97: -2, -96: -1, 95: 1, 96: 2, 0: 0, -1: 0}
    for value, term in pinned.items():
        for position in (1, 17, 34):
            got = term_step((1, 0), (value, -value - 1), position)
            want = (term, pinned.get(-value - 1, math.floor((-value - 1 + 32) / 64)))
            check(got == want, f"re {value}, im {-value - 1} at position {position}: terms {got}, {want} expected")

    # Random products against floor(x / 64 + 1/2) of the complex product in real arithmetic
    source = fm.NoiseSource(55)
    values = [int(v) for v in source.integers(5 * 3000, 4095) - 2047]
    for k in range(3000):
        a, b, c, d, position = values[5 * k:5 * k + 5]
        position = 1 + position % 34
        product = complex(a, b) * complex(c, -d)
        want = (math.floor(product.real / 64 + 0.5), math.floor(product.imag / 64 + 0.5))
        got = term_step((c, d), (a, b), position, (0, 0))
        check(got == want, f"z {a, b}, previous {c, d}: terms {got}, {want} expected")
    return ("terms of re and im at -97, -96, -33, -32, -1, 0, 31, 32, 95 and 96 round half up "
            "at positions 1, 17 and 34, and 3,000 random products equal floor(x / 64 + 1/2)")


# Re-estimates after the first handoff
def test_reestimate():
    config = bx.Config(mode_word=0x00000621 | (3 << 9))
    cases = 0

    # Each shift s = min(3, floor(log2(blocks))), floor on negative angles
    for read in ((1000000, 31337), (700000, -23457), (-40000, 3001), (16384, -1)):
        lead = (abs(read[0]) | abs(read[1])).bit_length() - 1
        x, y = (v >> (lead - 13) for v in read) if lead >= 13 else (v << (13 - lead) for v in read)
        angle = vector_angle(x, y)
        for blocks, gain_shift in ((2, 1), (3, 1), (4, 2), (7, 2), (8, 3), (15, 3)):
            state = bx.FrameState()
            state.blocks = blocks
            state.handed_off = True
            state.freq_sum = read
            handoff = bx.freq_estimate(state, 36, 250, 0, 0, config, 0, 0)
            want = (angle >> gain_shift) * 4096
            check(handoff == (want, 124) and state.freq_sum == read,
                  f"sum {read}, blocks {blocks}: {handoff}, ({want}, 124) expected")
            cases += 1

    # Zero under phase lock, after a missed block, on a weak sum and under loop hold
    for phase_lock, misses, read, hold in ((1, 0, (500000, 9000), 0), (0, 1, (500000, 9000), 0),
                                           (0, 0, (16383, -16383), 0), (0, 0, (500000, 9000), 1)):
        state = bx.FrameState()
        state.blocks = 9
        state.misses = misses
        state.handed_off = True
        state.freq_sum = read
        handoff = bx.freq_estimate(state, 36, 10, 0, 0, config, hold, phase_lock)
        check(handoff == (0, 140) and state.freq_sum == read,
              f"L {phase_lock}, misses {misses}, sum {read}, hold {hold}: {handoff}, sum "
              f"{state.freq_sum}, (0, 140) and no restart expected")
        cases += 1

    # Zero for a blind channel whose sum would hand off, while its first handoff carries the angle
    blind = bx.Config(mode_word=0x00000620 | (3 << 9))
    read = (500000, 9000)
    lead = (abs(read[0]) | abs(read[1])).bit_length() - 1
    angle = vector_angle(*(v >> (lead - 13) for v in read))
    for handed_off, blocks, want in ((True, 3, (0, 140)), (False, 1, (angle * 4096, 21))):
        state = bx.FrameState()
        state.blocks = blocks
        state.handed_off = handed_off
        state.freq_sum = read
        handoff = bx.freq_estimate(state, 36, 10, 0, 0, blind, 0, 0)
        check(angle != 0 and handoff == want and state.freq_sum == read and state.handed_off,
              f"blind, handed_off {handed_off}: {handoff}, {want} expected")
        cases += 1

    # Position 0 clears the sum after the handoff, and block 0 decides nothing
    state = bx.FrameState()
    state.blocks = 5
    state.handed_off = True
    state.freq_sum = (123456, -654321)
    bx.freq_estimate(state, 0, 0, 4096, 0, config, 0, 0)
    check(state.freq_sum == (0, 0) and state.freq_previous == (256, 0),
          f"position 0 after the handoff left {state.freq_sum}, {state.freq_previous}")
    state = bx.FrameState()
    state.freq_sum = (0, 0)
    check(bx.freq_estimate(state, 36, 0, 0, 0, config, 0, 0) is None and not state.handed_off,
          "the pass at 36 of block 0 decided")
    return (f"{cases} re-estimates: the angle shifted right by 1 for 2 and 3 blocks, 2 for 4 to "
            "7 and 3 for 8 to 15, zero under phase lock, a miss, a weak sum, a loop hold or on "
            "a blind channel, without a restart, and the sum cleared at every frame start")


# Settled loop at position 36: L, or a quiet word judged with a full set or after four quiet ticks
QUIET = 0
LOUD = 4095


def settle_run(words, offset=2e-3, frames=6, mode_word=0x00000621, phase=0.7, pilots=None):
    """A QPSK carrier at offset cycles per symbol through a channel with zero loop
    gains, so that only handoffs move the integrator. Before every pass at
    position 36 the lock word is set to (S, C, L) of words for its block and to
    the default word (S = 4095, C = 0, L = 0) otherwise, with M = 0. Returns
    per block the store left by its pass at 36, and every apply written and
    consumed as (block, position, value, integrator step). With pilots given,
    it collects there the derotated symbols of positions 0 to 31 per block."""
    source = fm.NoiseSource(7)
    _, symbols = fm.frame_symbols(source, frames, "QPSK", start=700)
    n = np.arange(len(symbols))
    received = symbols * np.exp(1j * (phase + 2 * np.pi * offset * n))
    samples = fm.waveform(received, delay=0.3) + fm.awgn(source, 2 * len(symbols), 50) * np.sqrt(0.5)
    channel = bx.ChannelModel(0)
    config = bx.Config(mode_word=mode_word, phase_word=0)
    stores = {}
    writes = []
    applies = []
    for count, word in enumerate(fm.sample_words(samples, 0.25)):
        frame = channel.frame
        if frame.locked and frame.position == bx.PILOT_LENGTH:
            channel.lock = bx.LockState()
            moment, ticks, locked = words.get(frame.blocks, (LOUD, 0, 0))
            channel.lock.moment = moment
            channel.lock.count = ticks
            channel.lock.locked = locked
        slot = channel.derotator.freq_slot
        freq = channel.derotator.freq
        _, record = channel.front(int(word), count % 256, config, 0, 0)
        if record is None or not record["flags"]["frame_lock"]:
            continue
        position = record["flags"]["frame_position"]
        blocks = channel.frame.blocks
        if pilots is not None and position < bx.PILOT_RESOLVE_LENGTH:
            pilots.setdefault(blocks, []).append(complex(*record["symbol"]))
        if position == bx.PILOT_LENGTH and blocks >= 1:
            stores[blocks] = channel.derotator.freq_store
        if channel.derotator.freq_slot is not None and channel.derotator.freq_slot != slot:
            writes.append((blocks, position, channel.derotator.freq_slot[1]
                           == (record["count"] + 4) % 32))
        if slot is not None and channel.derotator.freq_slot is None:
            applies.append((blocks, position, slot[0], channel.derotator.freq - freq))
    return stores, writes, applies


def test_handoff_settle():
    config = bx.Config(mode_word=0x00000621 | (3 << 9))
    payload = {"frame_lock": 1, "pilot": 0}
    cases = 0

    # A full set settles a quiet word at any C: V = 500 is quiet for QPSK and not for 16-QAM, and
    # a blind window pass, which writes nothing, is judged with the QPSK set
    word = bx.LockState()
    word.moment = 500
    window = {"frame_lock": 1, "pilot": 0, "class_window": 1, "class_applied": 0,
              "class_constellation": bx.CONST_16QAM}
    applied = dict(window, class_window=0, class_applied=1)
    for mode, flags, quiet in ((bx.MODE_QPSK, payload, True), (bx.MODE_16QAM, payload, False),
                               (bx.MODE_BLIND, window, True), (bx.MODE_BLIND, applied, False),
                               (bx.MODE_BLIND, {"frame_lock": 0, "pilot": 0}, True)):
        config.mode = mode
        for ticks in (0, 3, 4):
            word.count = ticks
            check(bx.pass_quiet(word, config, flags) == quiet,
                  f"mode {mode}, flags {flags}: quiet {not quiet}")
            check(bx.pass_settled(word, config, flags) == quiet,
                  f"mode {mode}, flags {flags}, C {ticks}: settled {not quiet}")
            cases += 1

    # A hierarchical 16-QAM or nested 64-QAM payload pass with L clear is judged with the
    # acquisition set (T_enter 901 and 900) and settles only at C of 4 or more, and a
    # hierarchical pilot under frame lock with the full decision's set (T_enter 102) at any C
    for mode_word in (0x00000723, 0x00000724):
        hierarchical = bx.Config(mode_word=mode_word)
        for moment, flags, quiet, full in ((500, payload, True, False),
                                           (500, {"frame_lock": 0, "pilot": 0}, True, False),
                                           (500, {"frame_lock": 1, "pilot": 1}, False, True),
                                           (40, {"frame_lock": 1, "pilot": 1}, True, True)):
            word = bx.LockState()
            word.moment = moment
            for ticks in (0, 3, 4, 7):
                word.count = ticks
                want = quiet and (full or ticks >= 4)
                check(bx.pass_quiet(word, hierarchical, flags) == quiet
                      and bx.pass_settled(word, hierarchical, flags) == want,
                      f"mode word {mode_word:#x}, S {moment}, flags {flags}, C {ticks}: settled "
                      f"{bx.pass_settled(word, hierarchical, flags)}, {want} expected")
                cases += 1
    word = bx.LockState()
    word.mean = -200
    config.mode = bx.MODE_QPSK
    check(not bx.pass_quiet(word, config, payload) and not bx.pass_settled(word, config, payload),
          "|M| = 200 judged quiet")

    # The gate at 36 of an announced channel, first handoff (apply of 47) and re-estimate (apply
    # of 166, 130 symbols after the pass) alike: zero under L or a settled word, that is a quiet
    # word at any C under QPSK and at C of 4 or more under the hierarchical 16-QAM set
    qpsk = bx.Config(mode_word=0x00000621 | (3 << 9))
    hierarchical = bx.Config(mode_word=0x00000723 | (3 << 9))
    for announced, needs_ticks in ((qpsk, False), (hierarchical, True)):
        for handed_off, blocks, apply in ((False, 1, 111), (True, 4, 230)):
            for phase_lock, moment, ticks in ((0, LOUD, 3), (0, LOUD, 4), (0, QUIET, 0), (0, QUIET, 3),
                                              (0, QUIET, 4), (0, QUIET, 7), (1, LOUD, 2), (1, QUIET, 0)):
                word = bx.LockState()
                word.moment = moment
                word.count = ticks
                word.locked = phase_lock
                settled = bx.pass_settled(word, announced, payload)
                if not phase_lock:
                    want = moment == QUIET and (ticks >= 4 or not needs_ticks)
                    check(settled == want, f"mode {announced.mode}, S {moment}, C {ticks}: settled {settled}")
                state = bx.FrameState()
                state.blocks = blocks
                state.handed_off = handed_off
                state.freq_sum = (500000, 90000)
                handoff = bx.freq_estimate(state, 36, 100, 0, 0, announced, 0, phase_lock, settled)
                zero = bool(phase_lock or (moment == QUIET and (ticks >= 4 or not needs_ticks)))
                check(handoff is not None and handoff[1] == apply and (handoff[0] == 0) == zero
                      and state.handed_off and state.freq_sum == (500000, 90000),
                      f"mode {announced.mode}, handed_off {handed_off}, L {phase_lock}, S {moment}, "
                      f"C {ticks}: {handoff}, zero {zero} and apply {apply} expected")
                cases += 1

    # A blind channel's first handoff is zero under L alone, and its re-estimate always
    blind = bx.Config(mode_word=0x00000620 | (3 << 9))
    for handed_off, blocks, apply in ((False, 1, 111), (True, 4, 230)):
        for phase_lock, settled in ((0, 0), (0, 1), (1, 0), (1, 1)):
            state = bx.FrameState()
            state.blocks = blocks
            state.handed_off = handed_off
            state.freq_sum = (500000, 90000)
            handoff = bx.freq_estimate(state, 36, 100, 0, 0, blind, 0, phase_lock, settled)
            zero = bool(phase_lock or handed_off)
            check(handoff is not None and handoff[1] == apply and (handoff[0] == 0) == zero,
                  f"blind, handed_off {handed_off}, L {phase_lock}, settled {settled}: {handoff}, "
                  f"zero {zero} expected")
            cases += 1

    # Through the channel: H = offset * 2^15 from one block, halved at block 2 or 3, each
    # applied at 47 for the first handoff and at 166 for a re-estimate, with a slot write at 43
    # or 162 for the count of four symbols later. A settled first handoff stores zero and leaves
    # block 2 half the offset. Under QPSK a quiet word settles at C = 0 and 3, a loud one with
    # C = 4 does not. Under the hierarchical 16-QAM set a quiet word settles at C = 4 and not
    # at 3. A blind channel takes the whole first handoff from a quiet word at C = 0, zero under
    # L, and no re-estimate.
    full = round(2e-3 * 2 ** 15)
    runs = ((0x00000621, {1: (QUIET, 4, 0)}, {1: 0, 2: full // 2}),
            (0x00000621, {1: (QUIET, 3, 0)}, {1: 0, 2: full // 2}),
            (0x00000621, {1: (QUIET, 0, 0)}, {1: 0, 2: full // 2}),
            (0x00000621, {1: (LOUD, 4, 0)}, {1: full, 2: 0}),
            (0x00000621, {1: (LOUD, 0, 1), 2: (QUIET, 0, 0)}, {1: 0, 2: 0, 3: full // 2}),
            (0x00000621, {1: (LOUD, 0, 1), 2: (LOUD, 3, 0)}, {1: 0, 2: full // 2}),
            (0x00000723, {1: (QUIET, 4, 0)}, {1: 0, 2: full // 2}),
            (0x00000723, {1: (QUIET, 3, 0)}, {1: full, 2: 0}),
            (0x00000723, {1: (LOUD, 0, 1), 2: (QUIET, 3, 0)}, {1: 0, 2: full // 2}),
            (0x00000620, {1: (QUIET, 0, 0)}, {1: full, 2: 0}),
            (0x00000620, {1: (QUIET, 4, 0)}, {1: full, 2: 0}),
            (0x00000620, {1: (LOUD, 0, 1)}, {1: 0, 2: 0, 3: 0}))
    for mode_word, words, want in runs:
        stores, writes, applies = settle_run(words, mode_word=mode_word)
        name = f"mode word {mode_word:#x}, words {words}"
        for block, value in want.items():
            check(abs(stores.get(block, 99999) - value) <= 2,
                  f"{name}: store {stores.get(block)} of block {block}, {value} expected")
        slot_writes = [(block, position) for block, position, lead in writes if lead]
        check(len(slot_writes) == len(writes), f"{name}: slot writes {writes}")
        check(slot_writes[:3] == [(1, 43), (2, 162), (3, 162)],
              f"{name}: slot writes {slot_writes}, 43 of block 1 and 162 after")
        check([a[:2] for a in applies[:3]] == [(1, 47), (2, 166), (3, 166)],
              f"{name}: applies {applies}, 47 of block 1 and 166 after")
        check(all(step == value * 65536 for _, _, value, step in applies),
              f"{name}: integrator steps {applies}")
        check(all(stores[a[0]] == a[2] for a in applies if a[0] in stores),
              f"{name}: applied {applies}, stored {stores}")
        cases += 1
    return (f"{cases} cases: a quiet word is settled at any C under a full set (QPSK, the QPSK "
            "set of a blind pass, the full decision's set on a hierarchical pilot) and only at C "
            "of 4 or more under the hierarchical and nested sets, L or a settled word zeroes an "
            "announced channel's first handoff and re-estimates alike, a blind channel's first "
            "handoff is zero under L alone and its re-estimates always, and through the channel "
            "the first handoff is applied at 47 and each re-estimate at 166")


# Settled on its pilots: pilots_aligned of position 32 and the estimate bound of position 36
PILOT_MODES = {0x00000723: True, 0x00000724: True, 0x00000623: False, 0x00000624: False,
               0x00000721: False, 0x00000722: False, 0x00000720: False, 0x00000725: False,
               0x00000727: False}
PILOT_BOUND = 2047


def residual_sum(residual_deg, radius=6000):
    """Coherent pilot sum of a block turned by the residual, which points at it plus 45 degrees."""
    angle = math.radians(45.0 + residual_deg)
    return int(round(radius * math.cos(angle))), int(round(radius * math.sin(angle)))


def edge_sums():
    """Normalized sums whose angle z is the nearest to the bound inside and outside it, in
    both signs, found with the CORDIC written in this file."""
    angles = {}
    for y in list(range(150, 260)) + list(range(-260, -150)):
        for x in (16383, 16000, 12000):
            angles.setdefault(vector_angle(x, y), (x, y))
    picked = {}
    for sign in (1, -1):
        own = [z for z in angles if z * sign > 0]
        inside = max((z for z in own if abs(z) <= PILOT_BOUND), key=abs)
        outside = min((z for z in own if abs(z) > PILOT_BOUND), key=abs)
        picked[inside] = angles[inside]
        picked[outside] = angles[outside]
    return picked


def pilot_turn(residual_deg, offset):
    """Carrier phase at pilot 0 that puts the mean phase of pilots 0 to 31 at the residual."""
    return residual_deg - 360.0 * offset * 15.5


SENT_PILOTS = fm.points("QPSK")[list(fm.PILOT_LABELS)][:bx.PILOT_RESOLVE_LENGTH]


def block_rotation(symbols):
    """Rotation in degrees of derotated pilots 0 to 31 against the sent ones, in real arithmetic."""
    return math.degrees(np.angle(np.sum(np.array(symbols) * np.conj(SENT_PILOTS))))


def quadrant_turned(rotation_deg):
    """A rotation within 11.25 degrees of a turn by 90, 180 or 270 degrees."""
    turns = round(rotation_deg / 90.0)
    return turns % 4 != 0 and abs(rotation_deg - 90.0 * turns) < 11.25


def step_edge(rotation_deg):
    """Distance in degrees to the nearest edge of a 22.5-degree step, where the windows of
    pilots_aligned and pilots_quadrant end."""
    return abs(rotation_deg % 22.5 - 11.25)


def pilot_flag_kept(name, mode_word):
    """Check that the passes from position 33 on keep a pilot flag of position 32, both ways."""
    cases = 0
    for flag in (False, True):
        state = bx.FrameState()
        state.blocks = 3
        state.match_count = 30
        state.handed_off = True
        setattr(state, name, flag)
        config = bx.Config(mode_word=mode_word)
        for position in (33, 34, 35, 36, 100, 164, 1475):
            bx.frame_pilots(state, position, position, 3000, -2000, config, 0)
            bx.freq_estimate(state, position, position, 3000, -2000, config, 0, 0)
            check(getattr(state, name) == flag,
                  f"position {position} changed {name} from {flag}")
            cases += 1
    return cases


def test_pilot_settle():
    cases = 0

    # Write the flag at 32 over the whole circle, away from the sector edges
    residuals = [r for r in np.arange(-180.0, 180.0, 0.75) if min(abs(r - 11.25), abs(r + 11.25)) > 0.3]
    for residual in residuals:
        aligned = -11.25 < residual < 11.25
        for mode in (bx.MODE_QPSK, bx.MODE_8PSK, bx.MODE_16QAM, bx.MODE_64QAM, bx.MODE_BLIND, 5):
            for matches, held, hold, before in ((18, False, 0, not aligned), (35, False, 1, not aligned),
                                                (17, False, 0, True), (18, True, 0, not aligned)):
                if held and mode != bx.MODE_BLIND:
                    continue
                config = bx.Config(mode_word=0x00000620 | mode)
                state = bx.FrameState()
                state.blocks = 5
                state.match_count = matches
                state.sum_i, state.sum_q = residual_sum(residual)
                state.pilots_aligned = before
                write, _, _ = bx.frame_pilots(state, 32, 100, 0, 0, config, hold, bx.CONST_QPSK,
                                              True, held)
                want = aligned and matches >= bx.FRAME_CONFIRM_THRESHOLD
                check(state.pilots_aligned == want,
                      f"mode {mode}, residual {residual}, {matches} matches, held {held}, hold "
                      f"{hold}: flag {state.pilots_aligned}, {want} expected")
                if mode in (bx.MODE_16QAM, bx.MODE_64QAM, bx.MODE_BLIND) and matches >= 18 and not hold and not held:
                    check(state.pilots_aligned == (write is None),
                          f"mode {mode}, residual {residual}: flag {state.pilots_aligned}, step {write}")
                cases += 1

    # Keep the flag from 33 on
    cases += pilot_flag_kept("pilots_aligned", 0x00000723)

    # Judge every mode, flag and z next to the bound
    for mode_word, uses in PILOT_MODES.items():
        config = bx.Config(mode_word=mode_word)
        for aligned in (False, True):
            for z in (-2049, -2048, -2047, -1, 0, 1, 2047, 2048, 2049):
                want = uses and aligned and abs(z) <= PILOT_BOUND
                check(bx.pilots_settle(config, aligned, z) == want,
                      f"mode word {mode_word:#x}, flag {aligned}, z {z}: {not want}")
                cases += 1

    # Decide at 36 on the sums whose z lies nearest the bound. The CORDIC's angles there are
    # 10 apart (2,044 and 2,054), so only the judgement above sees 2,047 and 2,048.
    sums = edge_sums()
    sums.update({vector_angle(16383, 100): (16383, 100), vector_angle(16383, -3000): (16383, -3000)})
    for mode_word, uses in PILOT_MODES.items():
        config = bx.Config(mode_word=mode_word)
        blind = config.mode == bx.MODE_BLIND
        for z, (x, y) in sums.items():
            for aligned in (False, True):
                for handed_off, blocks, gain_shift, apply in ((False, 1, 0, 111), (True, 2, 1, 230),
                                                              (True, 4, 2, 230), (True, 8, 3, 230)):
                    state = bx.FrameState()
                    state.blocks = blocks
                    state.handed_off = handed_off
                    state.freq_sum = (16 * x, 16 * y)
                    state.pilots_aligned = aligned
                    handoff = bx.freq_estimate(state, 36, 100, 0, 0, config, 0, 0, False)
                    zero = (uses and aligned and abs(z) <= PILOT_BOUND) or (handed_off and blind)
                    want = (0 if zero else (z >> gain_shift) * 4096, apply)
                    check(handoff == want and state.handed_off and state.decision["angle"] == z,
                          f"mode word {mode_word:#x}, z {z}, flag {aligned}, blocks {blocks}, "
                          f"handed_off {handed_off}: {handoff}, {want} expected")
                    cases += 1
    edges = sorted(z for z in sums if 2000 < abs(z) < 3000)

    # Restart after a missed block or a weak sum
    config = bx.Config(mode_word=0x00000723)
    for misses, read in ((1, (16 * 16383, 1600)), (0, (16383, 100))):
        state = bx.FrameState()
        state.blocks = 1
        state.misses = misses
        state.freq_sum = read
        state.pilots_aligned = True
        handoff = bx.freq_estimate(state, 36, 100, 0, 0, config, 0, 0, False)
        check(handoff is None and state.freq_sum == (0, 0) and not state.handed_off,
              f"misses {misses}, sum {read}: {handoff}, a restart expected")
        cases += 1

    # Run whole pilot blocks through the frame sync and the estimator with B = 1. No derotator
    # runs, so each block sees the whole offset, and block 1 hands off first. The tolerance
    # takes the normalized sum's 14 bits, which resolve about 20 units of z.
    tolerance = freq_units(1e-4)
    untrusted = {"quarter": (1, 3, 5, 7, 9, 11, 13, 15), "flipped": (9, 11, 13, 15)}
    runs = (("aligned, turned, aligned", 1e-3, ({}, {}, {}), (0.0, 16.0, -8.0), (True, False, True)),
            ("turned, aligned, turned", 1e-3, ({}, {}, {}), (45.0, 8.0, 90.0), (False, True, False)),
            ("outside the bound", 2.5e-3, ({}, {}, {}), (0.0, -5.0, 5.0), (False, False, False)),
            ("untrusted", 1e-3, (untrusted, {}, {}), (0.0, 0.0, -10.0), (False, True, True)))
    vector_runs = 0
    for mode_word, uses in ((0x00000723, True), (0x00000724, True), (0x00000623, False),
                            (0x00000721, False)):
        config = bx.Config(mode_word=mode_word)
        for name, offset, extras, residuals, settles in runs:
            frames = [{"offset": offset, "turn": 0.0, "level": 16000}]
            frames += [dict(extra, offset=offset, turn=pilot_turn(r, offset), level=16000)
                       for extra, r in zip(extras, residuals)]
            vectors = []
            results = frame_sync_blocks(frames, config, vectors=vectors)
            handoffs = handoff_frames(results)
            check([k for k, _ in handoffs] == [1, 2, 3] and all(r["misses"] == 0 for r in results[1:]),
                  f"{name}, mode word {mode_word:#x}: handoffs {handoffs}")
            if extras[0]:
                check(results[1]["write"] is None and results[1]["rotation"] == 0,
                      f"{name}: the untrusted pass at 32 acted: {results[1]}")
            for (block, (value, _)), settled in zip(handoffs, settles):
                want = 0 if uses and settled else freq_units(offset) >> (block > 1)
                check(abs(value - want) <= tolerance and (value == 0) == (want == 0),
                      f"{name}, mode word {mode_word:#x}, block {block}: {value}, {want} expected")
                cases += 1

            # Repeat through the frame vectors, with and without the hierarchical field
            lines = bx.run_unit_vectors("frame", vectors)
            given = [(int(f[10]), int(f[11])) for f in (line.split() for line in lines) if f[11] != "-1"]
            check(given == [h for _, h in handoffs], f"{name}: frame vectors {given}, {handoffs}")
            plain = bx.run_unit_vectors("frame", [" ".join(v.split()[:14]) for v in vectors])
            first = [int(f[10]) for f in (line.split() for line in plain) if f[11] != "-1"][0]
            check((first == 0) == (handoffs[0][1][0] == 0 and not uses),
                  f"{name}: first handoff {first} without the hierarchical field")
            vector_runs += 1

    # Hand off through the whole channel with a loud lock word. The block's rotation is
    # measured from the derotated pilots in real arithmetic and set by the carrier phase. A
    # hierarchical or nested block 1 turned by a quadrant defers the handoff to block 2.
    channel_runs = []
    for offset in (1.5e-3, 2.5e-3):
        pilots = {}
        settle_run({}, offset=offset, frames=3, phase=0.0, pilots=pilots)
        start = block_rotation(pilots[1])
        points = [(0x00000723, r) for r in (0.0, 7.0, -7.0, 15.0, -15.0, 45.0, 180.0)]
        points += [(0x00000724, r) for r in (0.0, 30.0)]
        if offset < 2e-3:
            points += [(mode_word, 0.0) for mode_word in (0x00000623, 0x00000621, 0x00000620)]
        for mode_word, residual in points:
            pilots = {}
            stores, _, applies = settle_run({}, offset=offset, frames=4, mode_word=mode_word,
                                            phase=math.radians(residual - start), pilots=pilots)
            rotation = block_rotation(pilots[1])
            check(step_edge(rotation) > 1.0, f"rotation {rotation:.2f} too near the edge")
            uses = PILOT_MODES.get(mode_word, False)
            block = 2 if uses and quadrant_turned(rotation) else 1
            if block == 2:
                rotation = block_rotation(pilots[2])
                check(step_edge(rotation) > 1.0, f"block 2 rotation {rotation:.2f} too near the edge")
            zero = uses and abs(rotation) < 11.25 and offset * 2 ** 20 < PILOT_BOUND
            full = round(offset * 2 ** 15)
            store = stores.get(block)
            check(applies and applies[0][:2] == (block, bx.HANDOFF_APPLY_POSITION),
                  f"offset {offset}, mode word {mode_word:#x}: first apply {applies[:1]}, block "
                  f"{block} expected")
            check(store is not None and (store == 0 if zero else abs(store - full) <= full // 8),
                  f"offset {offset}, mode word {mode_word:#x}, rotation {rotation:.2f}: store "
                  f"{store}, {0 if zero else full} expected")
            channel_runs.append(zero)
    check(channel_runs.count(True) >= 4 and channel_runs.count(False) >= 10,
          f"channel runs settled {channel_runs}")
    return (f"{cases} cases: the flag of a trusted pass at 32 within 11.25 degrees in every mode "
            "and equal to a zero step in the 16-QAM, 64-QAM and blind modes, cleared by an "
            "untrusted pass and kept from 33 on, the judgement only for hierarchical 16-QAM and "
            f"nested 64-QAM at z of +-2047 and not +-2048, the pass at 36 at z of {edges} and "
            "at about 1,000 and 29,000 for the first handoff and re-estimates, no handoff from a "
            f"missed or weak block, {vector_runs} runs of whole blocks (with the frame vectors) "
            "where each pass at 36 takes its own block's flag and an untrusted block carries its "
            f"estimate, and {len(channel_runs)} first handoffs through the channel of which "
            f"{channel_runs.count(True)} settled on their pilots")


# Quadrant deferral: pilots_quadrant of position 32 and a first handoff one block later
QUADRANT_SECTORS = (7, 8, 15, 16, 23, 24)
DEFER_MODES = {0x00000723: True, 0x00000724: True, 0x00000623: False, 0x00000624: False,
               0x00000721: False, 0x00000722: False, 0x00000720: False}
SLOW_OFFSET = 2e-4
FAST_OFFSET = 1.6e-3
UNTRUSTED = {"quarter": (1, 3, 5, 7, 9, 11, 13, 15), "flipped": (9, 11, 13, 15)}
MISSED = {"flipped": tuple(range(1, 18, 2))}


def deferral_plans(blocks_needed, turn):
    """Block plans of the deferral runs as (name, [(residual, offset, extras) for blocks 1 to
    B + 2], block B read as quadrant-turned, handoff from block B + 1 alone). Blocks before
    B are aligned and slow, and the blocks from B + 1 on are fast unless the plan says
    otherwise."""
    early = [(3.0, SLOW_OFFSET, {})] * (blocks_needed - 1)
    outside = 2.5e-3
    return (
        ("B turned, B + 1 aligned", early + [(turn + 4.0, SLOW_OFFSET, {}), (-5.0, FAST_OFFSET, {}),
                                             (2.0, FAST_OFFSET, {})], True, False),
        ("B turned, B + 1 aligned outside the bound", [(3.0, outside, {})] * (blocks_needed - 1)
         + [(turn + 4.0, outside, {}), (-5.0, outside, {}), (2.0, outside, {})], True, False),
        ("B turned, B + 1 at 45 degrees", early + [(turn - 6.0, SLOW_OFFSET, {}),
                                                   (45.0, FAST_OFFSET, {}), (2.0, FAST_OFFSET, {})],
         True, False),
        ("B and B + 1 turned", early + [(turn + 4.0, SLOW_OFFSET, {}), (turn - 3.0, FAST_OFFSET, {}),
                                        (2.0, FAST_OFFSET, {})], True, False),
        ("B aligned, B + 1 turned", early + [(-4.0, SLOW_OFFSET, {}), (turn + 4.0, FAST_OFFSET, {}),
                                             (2.0, FAST_OFFSET, {})], False, False),
        ("B untrusted and turned", early + [(turn + 4.0, SLOW_OFFSET, UNTRUSTED),
                                            (-5.0, FAST_OFFSET, {}), (2.0, FAST_OFFSET, {})],
         False, False),
        ("B missed, B + 1 turned", early + [(0.0, SLOW_OFFSET, MISSED), (turn + 4.0, FAST_OFFSET, {}),
                                            (-5.0, FAST_OFFSET, {})], False, True))


def test_quadrant_deferral():
    cases = 0

    # Write both flags at 32 in every sector near its edges and at its centre, in every mode
    quadrant_set = set()
    for r32 in range(32):
        quadrant = r32 in QUADRANT_SECTORS
        aligned = r32 in (0, 31)
        for within in (0.4, 5.625, 10.85):
            for mode in (bx.MODE_QPSK, bx.MODE_8PSK, bx.MODE_16QAM, bx.MODE_64QAM, bx.MODE_BLIND, 5):
                for matches, hold, before in ((18, 0, False), (35, 0, True), (35, 1, not quadrant),
                                              (17, 0, True)):
                    config = bx.Config(mode_word=0x00000720 | mode)
                    state = bx.FrameState()
                    state.blocks = 5
                    state.match_count = matches
                    state.sum_i, state.sum_q = residual_sum(11.25 * r32 + within)
                    state.pilots_quadrant = before
                    state.pilots_aligned = before
                    write, _, _ = bx.frame_pilots(state, 32, 100, 0, 0, config, hold, bx.CONST_QPSK,
                                                  True, False)
                    trusted = matches >= bx.FRAME_CONFIRM_THRESHOLD
                    check(state.pilots_quadrant == (quadrant and trusted)
                          and state.pilots_aligned == (aligned and trusted),
                          f"r32 {r32} + {within} deg, mode {mode}, {matches} matches, hold {hold}: "
                          f"quadrant {state.pilots_quadrant}, aligned {state.pilots_aligned}")
                    if state.pilots_quadrant:
                        quadrant_set.add(r32)
                    if mode in (bx.MODE_16QAM, bx.MODE_64QAM) and trusted and not hold:
                        step = write[0] // 2 if write is not None else 0
                        check((step in (4, 8, 12)) == state.pilots_quadrant,
                              f"r32 {r32}, mode {mode}: step {step}, flag {state.pilots_quadrant}")
                    cases += 1
    check(quadrant_set == set(QUADRANT_SECTORS) and not {6, 9, 25} & quadrant_set,
          f"pilots_quadrant set at r32 {sorted(quadrant_set)}")

    # Keep the flag from 33 on
    cases += pilot_flag_kept("pilots_quadrant", 0x00000724)

    # Decide at 36 for every B, block count, flag pair, miss, weak sum and hold
    strong = (16 * 16383, 16 * 100)
    weak = (16383, 100)
    angle = vector_angle(16383, 100)
    for mode_word, uses in DEFER_MODES.items():
        for log2 in range(4):
            config = bx.Config(mode_word=mode_word | (log2 << 12))
            needed = 1 << log2
            for blocks in range(1, needed + 3):
                for quadrant, aligned in ((False, False), (True, False), (False, True)):
                    for misses, read, hold in ((0, strong, 0), (1, strong, 0), (0, weak, 0),
                                               (0, strong, 1)):
                        state = bx.FrameState()
                        state.blocks = blocks
                        state.misses = misses
                        state.freq_sum = read
                        state.pilots_quadrant = quadrant
                        state.pilots_aligned = aligned
                        handoff = bx.freq_estimate(state, 36, 100, 0, 0, config, hold, 0, False)
                        usable = misses == 0 and read == strong and not hold
                        deferred = uses and quadrant and blocks == needed and usable
                        label = (f"mode word {mode_word:#x}, B {needed}, blocks {blocks}, quadrant "
                                 f"{quadrant}, aligned {aligned}, misses {misses}, sum {read}, hold "
                                 f"{hold}")
                        if blocks >= needed and usable and not deferred:
                            want = (0 if uses and aligned else angle * 4096, 111)
                            check(handoff == want and state.handed_off,
                                  f"{label}: {handoff}, {want} expected")
                        else:
                            kept = read if usable or hold else (0, 0)
                            check(handoff is None and not state.handed_off and state.freq_sum == kept,
                                  f"{label}: {handoff}, sum {state.freq_sum}, {kept} expected")
                        check(state.decision["deferred"] == int(deferred)
                              and state.decision["pilots_quadrant"] == int(quadrant),
                              f"{label}: decision {state.decision}")
                        cases += 1

            # Re-estimate after the handoff whatever the flag
            state = bx.FrameState()
            state.blocks = needed
            state.handed_off = True
            state.freq_sum = strong
            state.pilots_quadrant = True
            handoff = bx.freq_estimate(state, 36, 100, 0, 0, config, 0, 0, False)
            check(handoff is not None and handoff[1] == 230 and not state.decision["deferred"],
                  f"mode word {mode_word:#x}, B {needed}: re-estimate {handoff} after the handoff")
            cases += 1

    # Run whole pilot blocks through the frame sync and the estimator with B = 1 and 2. No
    # derotator runs, so each block keeps its own residual and offset. The deferred handoff
    # spans blocks 1 to B + 1, whose mean offset lies apart from the offset of each block.
    tolerance = freq_units(1e-4)
    block_runs = 0
    vector_runs = 0
    deferred_runs = 0
    for index, (mode_word, uses) in enumerate(DEFER_MODES.items()):
        turns = (90.0, 180.0, 270.0) if uses else ((90.0, 180.0, 270.0)[index % 3],)
        for log2 in (0, 1):
            needed = 1 << log2
            config = bx.Config(mode_word=mode_word | (log2 << 12))
            for turn in turns:
                for name, plan, quadrant, alone in deferral_plans(needed, turn):
                    frames = [{"offset": plan[0][1], "turn": 0.0, "level": 16000}]
                    frames += [dict(extras, offset=offset, turn=pilot_turn(residual, offset),
                                    level=16000) for residual, offset, extras in plan]
                    vectors = [] if turn == turns[0] else None
                    results = frame_sync_blocks(frames, config, vectors=vectors)
                    label = f"{name}, turn {turn}, B {needed}, mode word {mode_word:#x}"
                    handoffs = handoff_frames(results)
                    deferred = uses and quadrant
                    first = needed + 1 if deferred or alone else needed
                    check([k for k, _ in handoffs] == list(range(first, needed + 3)),
                          f"{label}: handoffs {handoffs}, first at block {first} expected")
                    decision = results[needed]["decision"]
                    check(decision["deferred"] == int(deferred)
                          and decision["pilots_quadrant"] == int(quadrant),
                          f"{label}: decision of block B {decision}")

                    # Expect the mean offset of the blocks since block 1, or block B + 1 alone
                    spanned = plan[first - 1:first] if alone else plan[:first]
                    mean = sum(offset for _, offset, _ in spanned) / len(spanned)
                    residual = plan[first - 1][0]
                    zero = uses and abs(residual) < 11.25 and mean * 2 ** 20 < PILOT_BOUND
                    value = handoffs[0][1][0] if handoffs else None
                    check(value is not None and (value == 0) == zero
                          and abs(results[first]["decision"]["angle"] * 4096 - freq_units(mean)) <= tolerance,
                          f"{label}: value {value}, z {results[first]['decision']['angle']}, mean "
                          f"{mean:.2e}, zero {zero}")
                    if not zero:
                        check(abs(value - freq_units(mean)) <= tolerance,
                              f"{label}: value {value}, {freq_units(mean)} expected")
                    block_runs += 1
                    deferred_runs += int(deferred)

                    # Repeat through the frame vectors
                    if vectors is not None:
                        lines = bx.run_unit_vectors("frame", vectors)
                        given = [(int(f[10]), int(f[11])) for f in (line.split() for line in lines)
                                 if f[11] != "-1"]
                        check(given == [h for _, h in handoffs],
                              f"{label}: frame vectors {given}, {handoffs}")
                        vector_runs += 1
                    cases += 1

    # Defer through the whole channel at one cycle per frame, so that block 2 meets the pilots at
    # the phase of block 1 less the frame sync's step. Rotations are measured as above.
    offset = 1.0 / bx.FRAME_LENGTH
    pilots = {}
    settle_run({}, offset=offset, frames=4, phase=0.0, pilots=pilots)
    start = block_rotation(pilots[1])
    channel_runs = []
    points = [(mode_word, r) for mode_word in (0x00000723, 0x00000724) for r in (93.0, 183.0, -87.0, 3.0)]
    points += [(0x00000623, 93.0), (0x00000721, 183.0), (0x00000720, -87.0)]
    for mode_word, residual in points:
        pilots = {}
        stores, _, applies = settle_run({}, offset=offset, frames=4, mode_word=mode_word,
                                        phase=math.radians(residual - start), pilots=pilots)
        rotations = [block_rotation(pilots[block]) for block in (1, 2)]
        check(all(step_edge(r) > 1.0 for r in rotations), f"rotations {rotations} too near an edge")
        uses = DEFER_MODES[mode_word]
        block = 2 if uses and quadrant_turned(rotations[0]) else 1
        zero = uses and abs(rotations[block - 1]) < 11.25
        full = round(offset * 2 ** 15)
        store = stores.get(block)
        label = f"mode word {mode_word:#x}, rotations {rotations[0]:.2f} and {rotations[1]:.2f}"
        check(applies and applies[0][:2] == (block, bx.HANDOFF_APPLY_POSITION),
              f"{label}: first apply {applies[:1]}, block {block} expected")
        check(store is not None and (store == 0 if zero else abs(store - full) <= full // 8),
              f"{label}: store {store}, {0 if zero else full} expected")
        channel_runs.append((block, zero))
    check(channel_runs.count((2, True)) == 6, f"channel runs {channel_runs}")
    return (f"{cases} cases: pilots_quadrant of a trusted pass at 32 exactly at r32 of "
            f"{sorted(quadrant_set)} (not 6, 9 or 25) in every mode and equal to a step of 4, 8 or "
            "12 in the 16-QAM and 64-QAM modes, cleared by an untrusted pass and kept from 33 on, "
            "the pass at 36 of block B deferring only for hierarchical 16-QAM and nested 64-QAM "
            "with the flag, a found block, a strong sum and no hold, at B of 1 to 8, "
            f"{block_runs} runs of whole blocks at B = 1 and 2 ({deferred_runs} deferred, "
            f"{vector_runs} with the frame vectors) with block B turned by 90, 180 and 270 "
            "degrees, the deferred handoff at B + 1 from the mean offset of blocks 1 to B + 1 and "
            "zero when B + 1 is aligned inside the bound, no deferral for a block B that is aligned, "
            "untrusted or after a missed block B, and through the channel at one cycle per frame "
            f"{channel_runs.count((2, True))} zero handoffs from block 2 after a quadrant step")


# Pilot span 1 to 34 under an I/Q image at zero offset
def image_estimate(mu, nu, psi, config):
    """Handoff of one found block of pilots sent as mu s + nu s* at the
    carrier phase psi, in cycles per symbol, and the lag-one bias over the
    spans 1 to 35 and 1 to 34 in real arithmetic."""
    points = []
    for position in range(bx.PILOT_LENGTH):
        symbol = np.exp(1j * np.deg2rad(45 + 90 * bx.PILOT_QUADRANTS[position]))
        points.append((mu * symbol + nu * np.conj(symbol)) * np.exp(1j * np.deg2rad(psi)))
    stripped = [points[p] * np.exp(-1j * np.pi / 2 * bx.PILOT_QUADRANTS[p])
                for p in range(bx.PILOT_LENGTH)]
    products = [stripped[p] * np.conj(stripped[p - 1]) for p in range(1, bx.PILOT_LENGTH)]
    state = bx.FrameState()
    state.blocks = 1
    handoff = None
    for position in range(bx.PILOT_LENGTH + 1):
        point = points[min(position, bx.PILOT_LENGTH - 1)]
        result = bx.freq_estimate(state, position, position, int(round(4096 * point.real)),
                                  int(round(4096 * point.imag)), config, 0, 0)
        handoff = handoff or result
    check(handoff is not None, f"no handoff at {psi} degrees")
    return (handoff[0] / 2 ** 32, np.angle(sum(products)) / (2 * np.pi),
            np.angle(sum(products[:34])) / (2 * np.pi))


def test_image_span():
    config = bx.Config(mode_word=0x00000621 | (3 << 9))
    gain = 10 ** (1 / 20)
    mu = (1 + gain * np.exp(-1j * np.deg2rad(5))) / 2
    nu = (1 - gain * np.exp(1j * np.deg2rad(5))) / 2
    shares = []
    worst_long = 0
    worst_short = 0

    # Take the image's share as the change from the same carrier without it. The 12-bit pilot
    # words of a noiseless carrier round differently with and without the image, which moves a
    # single phase by up to about 5e-5 cycle per symbol, so the bias is judged on the mean
    for psi in np.arange(0, 360, 22.5):
        estimate, long_bias, short_bias = image_estimate(mu, nu, psi, config)
        clean, _, _ = image_estimate(1, 0, psi, config)
        shares.append(estimate - clean)
        worst_long = max(worst_long, abs(long_bias))
        worst_short = max(worst_short, abs(short_bias))
    mean_share = abs(np.mean(shares))
    worst_share = np.max(np.abs(shares))
    check(worst_long > 4e-4, f"span 1 to 35 bias only {worst_long:.2e}")
    check(worst_short < 1e-9, f"span 1 to 34 bias {worst_short:.2e} in real arithmetic")
    check(mean_share < worst_long / 20, f"image bias {mean_share:.2e} of the estimate over 16 phases "
                                        f"against {worst_long:.2e} over the span 1 to 35")
    check(worst_share < worst_long / 5, f"image share {worst_share:.2e} at one phase against "
                                        f"{worst_long:.2e} over the span 1 to 35")
    return (f"1 dB and 5 degrees at zero offset over 16 carrier phases: the image moves the "
            f"estimate by {mean_share:.1e} cycle per symbol on average and {worst_share:.1e} at "
            f"most against a bias of {worst_long:.1e} over the span 1 to 35")


# Lock detector brought to the power target's level
LOCK_R2 = {819: 1158, 1434: 2028, 287: 406, 389: 550, 102: 144, 328: 464, 901: 1274, 48: 68, 900: 1273}
LOCK_R4 = {200: (200, 238, 283, 336), 130: (130, 155, 184, 219), 100: (100, 119, 141, 168),
           48: (48, 57, 68, 81)}
LOCK_SETS = {(bx.MODE_QPSK, 0): (819, 200, 1434), (bx.MODE_8PSK, 0): (287, 130, 389),
             (bx.MODE_16QAM, 0): (102, 130, 328), (bx.MODE_16QAM, 1): (901, 100, 328),
             (bx.MODE_64QAM, 0): (48, 48, 102), (bx.MODE_64QAM, 1): (900, 48, 102),
             (bx.MODE_BLIND, 0): (819, 200, 1434), (6, 0): (819, 200, 1434)}


def lock_levels(target):
    """kL, n and the remainder k = kL + 4n of a power target."""
    k_lock = min(0, (target + 8) >> 4)
    n = (-k_lock) >> 2
    return k_lock, n, k_lock + 4 * n


def scaled_set(thresholds, k):
    """A set of the table scaled by k half octaves through the R2 and R4 tables."""
    enter, mean_limit, leave = thresholds

    def scaled(limit, amount):
        return limit << amount if amount >= 0 else limit >> -amount

    if k % 2 == 0:
        variances = [min(4095, scaled(limit, k // 2)) for limit in (enter, leave)]
    else:
        variances = [min(4095, scaled(LOCK_R2[limit], (k - 1) // 2)) for limit in (enter, leave)]
    return variances[0], min(511, scaled(LOCK_R4[mean_limit][k % 4], k // 4)), variances[1]


def lock_config(mode, target, hierarchical=0):
    config = bx.Config()
    config.mode = mode
    config.hierarchical = hierarchical
    config.gain_target = target
    return config


def lock_clip(error, config):
    """Clipped error e that the model's update takes from E3: from M = 0 the mean moves by
    floor((e + 1) / 2) and from M = -32 by floor(e / 2) + 1, so e is their sum less 1."""
    steps = []
    for mean in (0, -32):
        state = bx.LockState()
        state.mean = mean
        bx.lock_update(state, error, 1, config, {"frame_lock": 1, "pilot": 0})
        steps.append(state.mean - mean)
    return steps[0] + steps[1] - 1


def reference_lock_pass(word, error, count, thresholds, n):
    """Steps 1 to 5 of the lock detector's update for a full decision set, written out."""
    mean, moment, locked, ticks = word
    enter, mean_limit, leave = thresholds
    e = min(31, max(-31, math.floor(error * 2 ** n / 4)))
    variance = moment - math.floor(mean * mean / 256)
    quiet = variance < enter and abs(mean) < mean_limit
    loud = variance >= leave
    tick = count % 64 == 0
    event = None
    if not locked:
        if not quiet:
            ticks = 0
        elif tick and ticks == 7:
            locked, ticks, event = 1, 0, "acquired"
        elif tick:
            ticks += 1
    else:
        if not loud:
            ticks = 0
        elif tick and ticks == 2:
            locked, ticks, event = 0, 0, "lost"
        elif tick:
            ticks += 1
    mean = min(511, max(-511, mean + math.floor((32 * e - mean + 32) / 64)))
    moment = moment + math.floor((4 * e * e - moment + 32) / 64)
    if event == "acquired":
        mean, moment = 0, 0
    elif event == "lost":
        mean, moment = 0, 4095
    return (mean, moment, locked, ticks), event


def test_lock_scaling():
    # Check every set at both rounding edges of every kL against the table scaled by k = kL + 4n,
    # and from a target of -56 up against the rule without n, which scales by kL itself
    checked = 0
    for k_full in range(-8, 9):
        for target in (max(-128, 16 * k_full - 8), min(127, 16 * k_full + 7)):
            k_lock, n, k = lock_levels(target)
            check(-3 <= k <= 0 and n == (0 if k_lock > -4 else 1 if k_lock > -8 else 2),
                  f"target {target}: kL {k_lock}, n {n}, k {k}")
            for (mode, hierarchical), table in LOCK_SETS.items():
                got = bx.lock_thresholds(lock_config(mode, target, hierarchical))
                check(got == scaled_set(table, k),
                      f"mode {mode}, hierarchical {hierarchical}, target {target}: {got}, "
                      f"{scaled_set(table, k)} expected")
                checked += 1
    unchanged = 0
    for target in range(-128, 128):
        k_lock, n, k = lock_levels(target)
        for (mode, hierarchical), table in LOCK_SETS.items():
            got = bx.lock_thresholds(lock_config(mode, target, hierarchical))
            check(got == scaled_set(table, k), f"mode {mode}, target {target}: {got}")
            if target >= -56:
                check(n == 0 and got == scaled_set(table, k_lock),
                      f"mode {mode}, target {target}: {got} differs from the rule without n")
                unchanged += 1

    # Check rows written out by hand at the edges of n
    for mode, hierarchical, target, want in ((bx.MODE_QPSK, 0, -56, (289, 119, 507)),
                                             (bx.MODE_QPSK, 0, -57, (819, 200, 1434)),
                                             (bx.MODE_QPSK, 0, -120, (289, 119, 507)),
                                             (bx.MODE_QPSK, 0, -121, (819, 200, 1434)),
                                             (bx.MODE_QPSK, 0, -128, (819, 200, 1434)),
                                             (bx.MODE_8PSK, 0, -120, (101, 77, 137)),
                                             (bx.MODE_8PSK, 0, -128, (287, 130, 389)),
                                             (bx.MODE_64QAM, 1, -128, (900, 48, 102)),
                                             (bx.MODE_QPSK, 0, 16, (819, 200, 1434)),
                                             (bx.MODE_QPSK, 0, 127, (819, 200, 1434)),
                                             (bx.MODE_64QAM, 1, 120, (900, 48, 102))):
        got = bx.lock_thresholds(lock_config(mode, target, hierarchical))
        check(got == want, f"mode {mode} target {target}: {got}, {want} expected")

    # Check the clip e = min(31, max(-31, floor(E3 2^n / 4))) over every E3, and pinned values
    clipped = 0
    for target, n in ((0, 0), (127, 0), (-56, 0), (-57, 1), (-120, 1), (-121, 2), (-128, 2)):
        config = lock_config(bx.MODE_QPSK, target)
        for error in range(-512, 512):
            want = min(31, max(-31, math.floor(error * 2 ** n / 4)))
            check(lock_clip(error, config) == want,
                  f"target {target}: E3 {error} clipped to {lock_clip(error, config)}, {want} expected")
            clipped += 1
    pinned = {-56: {-1: -1, 3: 0, 4: 1, 127: 31, 128: 31}, -57: {-1: -1, 1: 0, 2: 1, 63: 31, -62: -31},
              -128: {-1: -1, 1: 1, 7: 7, 31: 31, 32: 31, -32: -31}}
    for target, values in pinned.items():
        for error, want in values.items():
            got = lock_clip(error, lock_config(bx.MODE_QPSK, target))
            check(got == want, f"target {target}: E3 {error} clipped to {got}, {want} expected")
    for target in range(-56, 128):
        config = lock_config(bx.MODE_8PSK, target)
        for error in (-512, -5, -4, -1, 0, 3, 4, 127, 511):
            check(lock_clip(error, config) == min(31, max(-31, error >> 2)),
                  f"target {target}: E3 {error} clipped differently from the rule without n")

    # Run whole updates against the rules written out, with lock acquired and lost on the way
    source = fm.NoiseSource(61)
    events = {}
    for mode in (bx.MODE_QPSK, bx.MODE_8PSK):
        for target in (0, -56, -57, -120, -121, -128, 127):
            config = lock_config(mode, target)
            thresholds = scaled_set(LOCK_SETS[(mode, 0)], lock_levels(target)[2])
            n = lock_levels(target)[1]
            state = bx.LockState()
            word = (0, 4095, 0, 0)
            spread = np.repeat([1.0, 8.0, 1.0, 200.0] * 3, 250) * 2.0 ** (-n)
            errors = np.round(source.gaussian(len(spread)) * spread).astype(int)
            for count, error in enumerate(errors):
                event = bx.lock_update(state, int(error), count % 256, config, {"frame_lock": 1, "pilot": 0})
                word, want = reference_lock_pass(word, int(error), count % 256, thresholds, n)
                got = (state.mean, state.moment, state.locked, state.count)
                check(got == word and event == want,
                      f"mode {mode}, target {target}, pass {count}: {got} {event}, {word} {want} expected")
                if event:
                    events[event] = events.get(event, 0) + 1
    check(events.get("acquired", 0) >= 14 and events.get("lost", 0) >= 14, f"events {events}")

    # Lock an 8PSK word at -128 on an error of 0. Its second moment stops at 32, which the table's
    # T_enter of 287 takes as quiet and the rule without n, at 287 / 16 = 17, never did.
    config = lock_config(bx.MODE_8PSK, -128)
    unshifted_enter = scaled_set(LOCK_SETS[(bx.MODE_8PSK, 0)], -8)[0]
    check(unshifted_enter == 17, f"unshifted entry threshold {unshifted_enter}")
    state = bx.LockState()
    lowest = 4095
    acquired = None
    for count in range(1, 3000):
        lowest = min(lowest, state.moment)
        if bx.lock_update(state, 0, count % 256, config, {"frame_lock": 1, "pilot": 0}) == "acquired":
            acquired = count
            break
    check(lowest == 32 and lowest >= unshifted_enter, f"lowest second moment {lowest}")
    check(acquired is not None, "no lock on a word that stops at S = 32")
    word = bx.LockState()
    word.moment = 32
    for target in (-105, -120, -121, -128):
        unshifted_set = scaled_set(LOCK_SETS[(bx.MODE_8PSK, 0)], lock_levels(target)[0])
        check(bx.lock_quiet(word, lock_config(bx.MODE_8PSK, target)) and unshifted_set[0] <= 32,
              f"target {target}: S = 32 not quiet, or quiet under the rule without n {unshifted_set}")

    # Lock an 8PSK carrier at -12 dB and 30 dB, whose words the rule without n never judges quiet
    source = fm.NoiseSource(62)
    _, symbols = fm.random_symbols(source, 3000, "8PSK")
    received = (symbols + fm.awgn(source, 3000, 30.0)) * 2 ** (-128 / 64)
    state = bx.LockState()
    unshifted = (0, 4095, 0, 0)
    unshifted_quiet = 0
    carrier_lock = None
    flags = {"frame_lock": 1, "pilot": 0}
    for count, value in enumerate(received):
        w_i, w_q = int(round(value.real * 4096)), int(round(value.imag * 4096))
        error = bx.detector_words(w_i, w_q, config, flags, state.locked)[1]
        unshifted_quiet += unshifted[1] - math.floor(unshifted[0] ** 2 / 256) < unshifted_enter
        unshifted, _ = reference_lock_pass(unshifted, error, count % 256,
                                           scaled_set(LOCK_SETS[(bx.MODE_8PSK, 0)], -8), 0)
        if bx.lock_update(state, error, count % 256, config, flags) == "acquired" and carrier_lock is None:
            carrier_lock = count
    check(carrier_lock is not None and unshifted_quiet == 0,
          f"8PSK at -128: lock at {carrier_lock}, {unshifted_quiet} quiet passes under the rule without n")

    # The detector takes them: V = 500 is quiet at target 0 and not at k = -2, and V = 1000
    # stays loud at k = 4, where 2^(k/2) would have put T_enter at 3276
    for target, moment, want in ((0, 500, "acquired"), (-32, 500, None), (64, 1000, None)):
        state = bx.LockState()
        state.moment = moment
        state.count = 7
        event = bx.lock_update(state, 0, 64, lock_config(bx.MODE_QPSK, target), {"frame_lock": 1, "pilot": 0})
        check(event == want, f"target {target}, V {moment}: {event}, {want} expected")
    return (f"{checked} threshold sets at both edges of every kL scaled by kL + 4n, every target "
            f"against the rule and {unchanged} sets from -56 up equal to the rule without n, hand "
            f"rows at -56, -57, -120, -121 and -128, {clipped} clipped errors with n of 0 to 2, "
            f"whole updates against the written rules with {events['acquired']} locks and "
            f"{events['lost']} losses, an 8PSK word stopping at S = {lowest} locking at -128 "
            f"(pass {acquired}) and an 8PSK carrier there at pass {carrier_lock}, which the rule "
            "without n never judged quiet")


# Pilot resolution only from a block with enough matches up to position 32
def test_pilot_trust():
    checked = 0

    # Turns resolved from 17, 18 and 32 matches up to position 32
    for mode, turn, matches, write, slip, correction, rotation in (
            (bx.MODE_QPSK, 90.0, 17, None, False, False, 0),
            (bx.MODE_QPSK, 90.0, 18, (8, 104), True, False, 1),
            (bx.MODE_QPSK, 90.0, 32, (8, 104), True, False, 1),
            (bx.MODE_16QAM, 22.5, 17, None, False, False, 0),
            (bx.MODE_16QAM, 22.5, 18, (2, 104), False, True, 0),
            (bx.MODE_BLIND, 90.0, 0, None, False, False, 0)):
        for held in (False, True):
            config = bx.Config()
            config.mode = mode
            config.freq_blocks_log2 = 0
            state = bx.FrameState()
            state.match_count = matches
            state.blocks = 3
            state.rotation = 3
            state.slipped = True
            state.octant_unit = mode in (bx.MODE_8PSK, bx.MODE_BLIND)
            state.sum_i, state.sum_q = pilot_sum(turn)
            result = bx.frame_pilots(state, bx.PILOT_RESOLVE_LENGTH, 100, 0, 0, config, 0,
                                     bx.CONST_QPSK, True, held)
            label = f"mode {mode}, {turn} degrees, {matches} matches, held {held}"
            check(result == (write, slip, correction), f"{label}: {result}")
            check(state.rotation == rotation and state.slipped == slip,
                  f"{label}: rotation {state.rotation}, slipped {state.slipped}")
            checked += 1

    # The corrector's decision of the same pass takes the same count
    enabled = bx.Config(mode_word=0x00100621)
    for matches in (17, 18):
        write, _ = corrector_frame(enabled, matches=matches)
        check((write is not None) == (matches >= bx.FRAME_CONFIRM_THRESHOLD),
              f"{matches} matches: corrector write {write}")
        checked += 1

    # A found block with 17 matches up to 32 does not act, 17 up to 31 and one at 32 does
    config = bx.Config(mode_word=0x00000621 | (3 << 9))
    trusted = tuple(range(1, 14, 2))
    untrusted = trusted + (32,)
    frames = [{}, {}, {}, {"turn": 90.0, "flipped": untrusted}, {"flipped": trusted}, {}]
    results = frame_sync_blocks(frames, config)
    third = results[3]
    check(third["write"] is None and not third["slip"] and not third["correction"]
          and third["rotation"] == 0 and not third["slipped"] and third["misses"] == 0,
          f"17 matches up to 32, 19 in the block: {third}")
    fourth = results[4]
    apply = (200 + 4 * bx.FRAME_LENGTH + 32 + 4) % 256
    check(fourth["write"] == (8, apply) and fourth["slip"] and fourth["rotation"] == 1,
          f"18 matches up to 32: {fourth}, step 8 at {apply} and a slip of 1 expected")
    check(third["slip_flag"] == 0 and fourth["slip_flag"] == 1,
          f"slip flags {third['slip_flag']} and {fourth['slip_flag']}, 0 and 1 expected")
    checked += 2

    # The same blocks of a QPSK carrier turned by 90 degrees through the whole channel model
    source = fm.NoiseSource(7)
    pilots = fm.points("QPSK")[list(fm.PILOT_LABELS)]
    frames = []
    for frame in range(7):
        block = pilots.copy()
        flipped = untrusted if frame == 4 else trusted if frame == 5 else ()
        block[list(flipped)] *= -1
        _, payload = fm.random_symbols(source, fm.PAYLOAD_LENGTH, "QPSK")
        turn = 1j if frame >= 4 else 1
        frames.append(np.concatenate((block, payload)) * turn)
    symbols = np.concatenate(frames)[1000:]
    n = np.arange(len(symbols))
    received = symbols * np.exp(1j * (0.3 + 2 * np.pi * 1e-5 * n))
    samples = fm.waveform(received, delay=0.3) + fm.awgn(source, 2 * len(symbols), 40) * np.sqrt(0.5)
    channel = bx.ChannelModel(0)
    config = bx.Config()
    starts = 0
    resolved = {}

    # Lock comes at the block of frame 1, so frame k is the (k - 1)-th locked frame start
    for count, word in enumerate(fm.sample_words(samples, 0.25)):
        _, record = channel.front(int(word), count % 256, config, 0, 0)
        if record is None or not record["flags"]["frame_lock"]:
            continue
        starts += record["flags"]["frame_start"]
        if record["flags"]["frame_position"] == bx.PILOT_RESOLVE_LENGTH:
            resolved[starts + 1] = (record["step"], record["slip"], record["correction"],
                                    channel.frame.rotation)
    check(resolved.get(4, (0,))[:3] == (None, False, False) and resolved[4][3] == 0,
          f"channel, 17 matches up to 32 in frame 4: {resolved.get(4)}")
    check(resolved.get(5) is not None and resolved[5][0] is not None and resolved[5][0][0] == 8
          and resolved[5][1] and resolved[5][3] == 1,
          f"channel, 18 matches up to 32 in frame 5: {resolved.get(5)}, step 8 and a slip expected")
    checked += 2
    return (f"{checked} resolutions: fewer than 18 matches up to position 32 give no step, "
            "event or slip and a rotation of 0, on every mode and after a held payload, the "
            "count includes the match of position 32 itself, and the corrector's decision "
            "takes the same count")


# Lock detector of a blind channel under and without frame lock
def test_blind_lock():
    config = bx.Config(mode_word=0x00000620)
    qpsk = bx.Config(mode_word=0x00000621)
    payload = {"frame_lock": 1, "pilot": 0, "pilot_label": 0, "class_window": 0,
               "class_applied": 0, "class_constellation": 2}
    blind = bx.LockState()
    reference = bx.LockState()
    events = []
    for n in range(1500):
        error = 20 if n % 2 else -20
        event = bx.blind_lock_update(blind, error, n % 256, config, payload)
        check(event == bx.lock_update(reference, error, n % 256, qpsk, payload),
              f"symbol {n} differs from the QPSK detector")
        events.append(event)
    check(vars(blind) == vars(reference) and blind.locked, "unknown constellation not judged as QPSK")

    # The window leaves the word alone
    before = vars(blind).copy()
    window = dict(payload, class_window=1)
    for n in range(200):
        check(bx.blind_lock_update(blind, 400, n % 256, config, window) is None, "event in window")
        check(bx.blind_error(2896, 0, config, window) == 0, "nonzero error in the window")
    check(vars(blind) == before, "window changed the lock word")

    # Known winner uses its own thresholds
    known = dict(payload, class_applied=1)
    winner = bx.Config(mode_word=0x00000623)
    twin = bx.LockState()
    twin.__dict__.update(vars(blind))
    for n in range(300):
        check(bx.blind_lock_update(blind, 60, n % 256, config, known)
              == bx.lock_update(twin, 60, n % 256, winner, known), f"16-QAM symbol {n}")

    # Without frame lock the default context is written
    unlocked = {"frame_lock": 0, "pilot": 0, "pilot_label": 0}
    bx.blind_lock_update(blind, 0, 0, config, unlocked)
    check(vars(blind) == vars(bx.LockState()), f"unlocked word {vars(blind)}")
    return ("unknown constellation judged with QPSK thresholds and locks, window writes nothing, "
            "known winner with its own, default context without frame lock")


# Loss of lock at the third loud tick in a row
def test_lock_loss():
    config = bx.Config(mode_word=0x00000624)
    flags = {"frame_lock": 0, "pilot": 0, "pilot_label": 0}
    lock = bx.LockState()
    lock.locked = 1
    lock.moment = 4095
    lost = None
    for n in range(1, 400):
        if bx.lock_update(lock, 124, n % 256, config, flags) == "lost":
            lost = n
            break
    check(lost == 3 * bx.LOCK_TICK, f"lost at symbol {lost}, third tick {3 * bx.LOCK_TICK} expected")

    # Five clipped symbols at 64-QAM from a quiet word keep the lock
    lock = bx.LockState()
    lock.locked = 1
    lock.moment = 60
    for n in range(1, 2000):
        error = 124 if 100 <= n < 105 else 0
        check(bx.lock_update(lock, error, n % 256, config, flags) is None, f"event at symbol {n}")

    # The real-arithmetic detector loses at the same tick
    detector = fm.LockDetector(1, "64QAM", False)
    detector.locked[:] = True
    detector.moment[:] = 1.0
    lost_float = None
    for n in range(1, 400):
        _, gone = detector.update(np.array([31 / 32]), n)
        if gone[0]:
            lost_float = n
            break
    check(lost_float == 3 * fm.LockDetector.TICK, f"real-arithmetic loss at symbol {lost_float}")
    return (f"loud word loses the lock at symbol {lost}, the third tick, in both models, and a "
            f"burst of five clipped 64-QAM symbols keeps it")


# Ingress commit record, row by row
def test_commit_record():
    import run_model as rm
    record = rm.CommitRecord()
    check(record.request(1, 40), "request not taken in IDLE")
    check(record.state == rm.RECORD_SCHEDULED and record.count == 40, "not SCHEDULED")
    check(not record.request(1, 50), "second request taken while SCHEDULED")
    check(not record.queue(1, 39), "sample before the apply count applied")
    check(record.queue(1, 42), "late sample within 32 not applied")
    check(record.state == rm.RECORD_WINDOW and record.count == 42, "not WINDOW")

    # Stale and fresh requests inside the window
    check(not record.request(1, 42 - 1 + rm.bx.COMMIT_LEAD_SAMPLES), "stale request taken")
    check(record.state == rm.RECORD_WINDOW, "stale request changed the record")
    for count in range(43, 42 + 32):
        record.queue(0, count)
    check(record.state == rm.RECORD_WINDOW, "window closed early")
    record.queue(0, 42 + 32)
    check(record.state == rm.RECORD_IDLE, "window open after its 32nd sample")
    record.state, record.count = rm.RECORD_WINDOW, 42
    check(record.request(1, 43 + rm.bx.COMMIT_LEAD_SAMPLES), "fresh request refused")
    check(not record.request(0, 200), "request taken with COMMIT clear")

    # COMMIT cleared, a clear and a request in the cycle of an apply
    record.commit_cleared()
    check(record.state == rm.RECORD_IDLE, "SCHEDULED kept with COMMIT clear")
    record.state = rm.RECORD_WINDOW
    record.clear()
    check(record.state == rm.RECORD_IDLE, "clear left the record")
    check(not record.request(1, 10, applied_now=True), "request taken in the cycle of an apply")
    check(record.request(1, 250) and record.queue(1, 250 + 256), "count taken modulo 64")
    return "IDLE, SCHEDULED and WINDOW rows, stale and fresh requests, late samples, clear"


# Register-side copies, restart and W1C timing of EVENT
def test_commit_copies():
    import run_model as rm
    host = [(20, "W", 0x10C4, 0x623, 0), (30, "W", 0x10C0, 0x100, 0),
            (40, "W", 0x1100, 0x001, 0), (50, "W", 0x1104, 0x622, 0), (60, "W", 0x1100, 0x101, 0),
            (70, "W", 0x1104, 0x621, 0), (80, "W", 0x1100, 0x100, 0)]
    runner = rm.Runner([], host, {"reset_cycles": ""})
    runner.run()
    check(runner.channels[3].active.mode == bx.MODE_16QAM, "disabled commit not copied")
    check(runner.channels[4].active.mode == bx.MODE_QPSK, "commit pending at disable not copied")
    applied = [trace["apply"] for trace in runner.commits]
    check(applied == [(30, "copied while disabled"), (80, "copied while disabled")],
          f"copies {applied}")

    # Restart forgets the record
    channel = runner.channels[5]
    channel.record.state, channel.record.count = rm.RECORD_WINDOW, 7
    channel.commit = 1
    channel.restart = 1
    runner.clear(channel, 100)
    check(channel.record.state == rm.RECORD_IDLE and channel.commit == 0, "restart kept the record")

    # Report two cycles before the write cycle or later keeps its bit
    channel = rm.Channel(0)
    verdict = 1000
    channel.class_events = [(verdict, rm.EVENT_AMBIGUITY)]
    cases = ((rm.REPORT_EARLIEST + 2, (rm.EVENT_AMBIGUITY, 0x30), "earliest report at W-2 cleared"),
             (rm.REPORT_EARLIEST + 3, (0, 0x10), "report that may arrive at W-3 decided"),
             (rm.REPORT_LATEST + 2, (0, 0x10), "report that may arrive at W-2 decided"),
             (rm.REPORT_LATEST + 3, (0, 0x30), "latest report at W-3 kept"))
    for distance, expected, text in cases:
        channel.event_clears = [(verdict + distance - rm.W1C_WRITE_CYCLE, 0x3F)]
        check(channel.class_event_bits() == expected, f"{text}: {channel.class_event_bits()}")
    return ("copy on a COMMIT written while disabled and on ENABLE written to 0, restart clears "
            "the record, EVENT kept from W-2 and cleared from W-3")


# I/Q corrector
def rotate_words(sample_i, sample_q, phase, angles):
    """Quadrant, directions and X14, Y14 of the derotator chapter's CORDIC."""
    x = sample_i << 5
    y = sample_q << 5
    quadrant = ((phase >> 22) + ((phase >> 21) & 1)) & 3
    angle = (phase & 0x3FFFFF) - ((phase & 0x200000) << 1)
    x, y = ((x, y), (y, ~x), (~x, ~y), (~y, x))[quadrant]
    directions = []
    for i, step in enumerate(angles):
        d = 1 if angle >= 0 else -1
        directions.append(d)
        x, y, angle = x + d * (y >> i), y - d * (x >> i), angle - d * step
    return quadrant, directions, x, y


def corrector_words(sample_i, sample_q, coeff, quadrant, directions):
    """U_X and U_Y after ten micro-rotations, and the largest magnitude on the way."""
    u_x = (coeff[0] * sample_i + coeff[1] * sample_q) >> 9
    u_y = (coeff[0] * sample_q - coeff[1] * sample_i) >> 9
    u_x, u_y = ((u_x, u_y), (u_y, -u_x), (-u_x, -u_y), (-u_y, u_x))[quadrant]
    largest = max(abs(u_x), abs(u_y))
    for i in range(10):
        d = directions[i]
        u_x, u_y = u_x + d * (u_y >> i), u_y - d * (u_x >> i)
        largest = max(largest, abs(u_x), abs(u_y))
    return u_x, u_y, largest


def round_word(value):
    return min(32767, max(-32768, (value + 16) >> 5))


class ReleaseDerotator:
    """Loop update and rotation of the derotator chapter without a corrector."""

    def __init__(self, angles):
        self.angles = angles
        self.phase = 0
        self.freq = 0
        self.errors = [0] * 4
        self.handoff = None
        self.step = None

    def symbol(self, count, sample_i, sample_q, alpha, beta, hold):
        error = 0 if hold else self.errors[count % 4]
        handoff = 0
        if self.handoff is not None and self.handoff[1] == count % 32:
            handoff, self.handoff = self.handoff[0], None
        step = 0
        if self.step is not None and self.step[1] == count % 8:
            step, self.step = self.step[0], None

        def gain(mantissa, exponent):
            if exponent <= 21:
                return error * mantissa * 2 ** (21 - exponent)
            return (error * mantissa) >> (exponent - 21)

        a = gain(*alpha)
        b = gain(*beta)
        n = self.freq + handoff * 2 ** 16
        total = self.phase * 2 ** 7 + step * 2 ** 19 * 2 ** 7 + a + b + (0 if hold else n)
        self.phase = (total % 2 ** 31) >> 7
        self.freq = min(2 ** 27 - 1, max(-2 ** 27, n + b))
        _, _, x, y = rotate_words(sample_i, sample_q, self.phase, self.angles)
        return round_word(x), round_word(y), self.phase, self.freq


def rotate_angles():
    return [round(np.arctan(2.0 ** -i) * 2 ** 24 / (2 * np.pi)) for i in range(14)]


def test_iq_disabled():
    angles = rotate_angles()
    check(angles == bx.ROTATE_ANGLES, "angle table")
    source = fm.NoiseSource(41)
    model = bx.DerotatorState()
    reference = ReleaseDerotator(angles)

    # Keep IQ_HOLD and IQ_RATE set with IQ_ENABLE clear
    config = bx.Config(mode_word=0x00E00621)
    increments = 0
    for n in range(20000):
        count = n % 256
        r = [int(v) for v in source.integers(12, 1 << 16)]
        error = r[0] % 512 - 256
        bx.derotator_write_error(model, count - 1, error)
        reference.errors[(count - 1) % 4] = error
        if r[1] % 500 == 0:
            freq = (r[2] << 8) - (1 << 23)
            bx.derotator_write_handoff(model, freq, count + 3)
            reference.handoff = (min(2047, max(-2048, (freq + 2 ** 16) >> 17)), (count + 3) % 32)
        if r[1] % 7 == 0:
            bx.derotator_write_step(model, r[3] % 32, count + r[4] % 4 + 1)
            reference.step = (r[3] % 32, (count + r[4] % 4 + 1) % 8)
        elif r[1] % 7 == 1:
            bx.derotator_write_increment(model, (r[3] % 255 - 127, r[5] % 255 - 127),
                                         count + r[4] % 4 + 1)
            reference.step = (0, (count + r[4] % 4 + 1) % 8)
            increments += 1
        if r[1] % 11 == 0:
            model.coeff = (r[6] % 8192 - 4096, r[7] % 8192 - 4096)
        # Gains that keep the integrator off its limits
        config.phase_alpha = ((r[8] >> 5) & 7, 4 + r[8] % 28)
        config.phase_beta = ((r[9] >> 5) & 7, 14 + r[9] % 18)
        hold = int(r[10] % 10 == 0)
        sample_i = r[11] - 32768
        sample_q = r[2] - 32768
        got = bx.derotator_symbol(model, count, sample_i, sample_q, config, hold)
        want = reference.symbol(count, sample_i, sample_q, config.phase_alpha, config.phase_beta,
                                hold)
        check(abs(got[3]) < (1 << 27) - 4, f"symbol {n}: integrator at its limit")
        check(got == want, f"symbol {n}: {got}, release arithmetic {want}")
        check(model.coeff == (0, 0) and not model.clamp, f"symbol {n}: wrote {model.coeff}")

        # The general path with a zero coefficient rounds as the plain rotation
        check(bx.cordic_rotate(sample_i, sample_q, got[2], (0, 0)) == got[:2],
              f"symbol {n}: zero coefficient through the corrector path")

    # A whole blind carrier with IQ_HOLD and IQ_RATE set but not enabled
    _, plain, _ = blind_carrier(0x00000620)
    _, others, _ = blind_carrier(0x00E00620)
    check(plain == others, "IQ_HOLD and IQ_RATE changed the beats of a disabled corrector")
    return (f"20000 symbols with {increments} increment writes and random coefficients equal to the "
            f"release arithmetic and write w = 0, and {len(plain)} beats of a blind carrier are "
            f"unchanged by IQ_HOLD and IQ_RATE")


def test_iq_arithmetic():
    angles = rotate_angles()
    source = fm.NoiseSource(42)
    worst = 0.0
    largest = 0
    vectors = []
    for value in (-32768, 32767):
        for coeff in ((-4096, -4096), (-4096, 4095), (4095, -4096), (4095, 4095)):
            vectors += [(value, value, coeff), (value, -value - 1, coeff)]
    for _ in range(3000):
        r = [int(v) for v in source.integers(5, 1 << 16)]
        vectors.append((r[0] - 32768, r[1] - 32768, (r[2] % 8192 - 4096, r[3] % 8192 - 4096)))
    for k, (sample_i, sample_q, coeff) in enumerate(vectors):
        phase = int(source.integers(1, 1 << 24)[0])
        quadrant, directions, x, y = rotate_words(sample_i, sample_q, phase, angles)
        u_x, u_y, peak = corrector_words(sample_i, sample_q, coeff, quadrant, directions)
        largest = max(largest, peak)
        out = bx.cordic_rotate(sample_i, sample_q, phase, coeff)
        check(out == (round_word(x - u_x), round_word(y + u_y)),
              f"vector {k}: {out} against the written-out corrector")

        # Real arithmetic where the output does not clamp
        z = complex(sample_i, sample_q) * CORDIC_GAIN * np.exp(-2j * np.pi * phase / 2 ** 24)
        w = complex(*coeff) / 2 ** 14
        want = z - w * np.conj(z)
        if max(abs(want.real), abs(want.imag)) < 32000:
            error = abs(complex(*out) - want) - 1.3e-4 * abs(z) - 0.003 * abs(w * z)
            worst = max(worst, error)
    check(largest < 2 ** 20, f"corrector word of {largest} needs more than 21 bits")
    check(worst < 2.0, f"corrected symbol off real arithmetic by {worst:.2f} LSB")
    return (f"{len(vectors)} vectors bit-exact with the written-out corrector and within "
            f"{worst:.2f} LSB of z - w z* beyond the residual angles, corrector words within "
            f"{largest} < 2^20")


def image_pair(gain_db, phase_deg):
    """mu and nu of an image added before the carrier phase, x = mu s + nu s*."""
    g = 10 ** (gain_db / 20)
    phi = np.deg2rad(phase_deg)
    return (1 + g * np.exp(-1j * phi)) / 2, (1 - g * np.exp(1j * phi)) / 2


def imbalanced_words(seed, frames, gain_db, phase_deg, es_n0_db, name="QPSK", start=700,
                     corrupt=None, jump=None):
    """Sample words of a carrier with an I/Q image. corrupt is a frame whose odd
    pilots from 9 on are replaced by random QPSK points, jump a symbol index
    from which the carrier turns by a further 90 degrees."""
    source = fm.NoiseSource(seed)
    _, symbols = fm.frame_symbols(source, frames, name)
    if corrupt is not None:
        positions = np.arange(9, bx.PILOT_LENGTH, 2)
        labels = source.integers(len(positions), 4)
        symbols[corrupt * bx.FRAME_LENGTH + positions] = fm.points("QPSK")[labels]
    symbols = symbols[start:]
    mu, nu = image_pair(gain_db, phase_deg)
    n = np.arange(len(symbols))
    phase = 0.7 + 2 * np.pi * 1e-4 * n
    if jump is not None:
        phase[jump - start:] += np.pi / 2
    received = (mu * symbols + nu * np.conj(symbols)) * np.exp(1j * phase)
    samples = (fm.waveform(received, delay=0.3)
               + fm.awgn(source, 2 * len(symbols), es_n0_db) * np.sqrt(0.5))
    return fm.sample_words(samples, 0.25)


def corrector_frames(words, config, holds=(), start=700):
    """Run a carrier through the channel model. Returns per transmitted frame
    the coefficient at position 36 and the pass at position 32 (increment,
    step, match count), and the channel."""
    channel = bx.ChannelModel(0)
    frames = {}
    symbol = start - 1
    for count, word in enumerate(words):
        hold = int(any(low <= count < high for low, high in holds))
        _, _, record = channel.sample_pass(int(word), count % 256, config, hold, 0)
        if record is None:
            continue
        symbol += 1
        flags = record["flags"]
        if not flags["frame_lock"]:
            continue
        frame = frames.setdefault((symbol - flags["frame_position"]) // bx.FRAME_LENGTH, {})
        if flags["frame_position"] == bx.PILOT_RESOLVE_LENGTH:
            frame["increment"] = record["iq_increment"]
            frame["step"] = record["step"]
            frame["matches"] = channel.frame.match_count
        elif flags["first_payload"]:
            frame["coeff"] = record["iq_coeff"]
            frame["clamp"] = record["iq_clamp"]
    return frames, channel


def test_iq_convergence():
    config = bx.Config(mode_word=0x00100621)

    # No image leaves w near zero, below an image of -46 dB
    words = imbalanced_words(51, 14, 0.0, 0.0, 20)
    frames, _ = corrector_frames(words, config)
    quiet = [abs(complex(*f["coeff"])) / 2 ** 14 for f in frames.values() if "coeff" in f]
    check(len(quiet) >= 12, f"{len(quiet)} locked frames without an image")
    check(max(quiet) <= 0.005, f"|w| reached {max(quiet):.4f} without an image")

    # The pilots hold the loop where mu is real, so the image-free w of the
    # loop's frame, nu' / conj(mu') with mu' = |mu| and nu' = nu exp(-j arg mu),
    # is nu / mu of the transmitter.
    mu, nu = image_pair(1.0, 5.0)
    mu_loop = abs(mu)
    nu_loop = nu * np.exp(-1j * np.angle(mu))
    target = nu_loop / np.conj(mu_loop)
    words = imbalanced_words(52, 18, 1.0, 5.0, 20)
    frames, channel = corrector_frames(words, config)
    written = [f["increment"][0] for _, f in sorted(frames.items()) if f.get("increment")]
    check(len(written) >= 12, f"{len(written)} increments in 18 frames")
    check(written[0] == (-127, -127) and written[1] == (-127, -127),
          f"first increments {written[:2]}, expected both parts at the limit of -127")
    coeffs = [complex(*f["coeff"]) / 2 ** 14 for _, f in sorted(frames.items()) if "coeff" in f]
    settled = np.mean(coeffs[-5:])
    check(abs(settled - target) <= 0.003,
          f"w settled at {settled:.4f}, image-free value {target:.4f}")
    check(channel.slips == 0 and channel.corrections == 0, "the image made the loop slip")
    naive = nu / np.conj(mu)
    return (f"|w| <= {max(quiet):.4f} without an image, and at 1 dB and 5 degrees the first "
            f"increments at -127 and w settled at {settled.real:+.4f}{settled.imag:+.4f}j, "
            f"{abs(settled - target):.4f} from nu/mu = {target.real:+.4f}{target.imag:+.4f}j "
            f"({abs(settled - naive):.4f} from nu/conj(mu) of the transmitter's frame)")


def corrector_frame(config, failing=(), step=None, matches=bx.FRAME_CONFIRM_THRESHOLD,
                    armed=True, symbol=(1000, 1000), state=None):
    """Frame sync passes from position 33 through position 32 of the next
    frame. Returns the write of position 32 and the frame state."""
    state = state or bx.FrameState()
    write = None
    for position in list(range(33, bx.FRAME_LENGTH)) + list(range(0, 33)):
        if position == bx.PILOT_RESOLVE_LENGTH:
            state.match_count = matches
        flags = {"frame_lock": 1, "frame_position": position}
        result = bx.iq_frame_pass(state, flags, 100, config, position in failing, armed, symbol,
                                  bx.CONST_QPSK, step if position == 32 else None)
        if position == bx.PILOT_RESOLVE_LENGTH:
            write = result
        else:
            check(result is None, f"write at position {position}")
    return write, state


def qpsk_pair(y_i, y_q):
    s_i = 1 if y_i >= 0 else -1
    s_q = 1 if y_q >= 0 else -1
    e_i = int(np.sign(y_i - 2896 * s_i))
    e_q = int(np.sign(y_q - 2896 * s_q))
    return e_i * s_i - e_q * s_q, e_i * s_q + e_q * s_i


def test_iq_rules():
    enabled = bx.Config(mode_word=0x00100621)
    summed = bx.FRAME_LENGTH - cl.STORE_POSITION - 1

    # Increment from the sums of positions 166 to 1475, at the limit of 127
    for symbol in ((1000, 1000), (3000, 1000), (-1000, 3000), (2896, -1000)):
        pair = qpsk_pair(*symbol)
        check(bx.iq_signs(*symbol, bx.CONST_QPSK) == pair, f"sign pair of {symbol}")
        for rate in range(4):
            enabled.iq_rate = rate
            write, _ = corrector_frame(enabled, symbol=symbol)
            want = tuple(min(127, max(-127, (summed * value) >> (2 + rate))) for value in pair)
            check(write == (want, 104), f"{symbol} at rate {rate}: {write}, expected {want}")
    enabled.iq_rate = 0

    # Saturating sums
    state = bx.FrameState()
    state.iq_live = True
    state.iq_sum_re = 4094
    state.iq_sum_im = -4094
    flags = {"frame_lock": 1, "frame_position": 500}
    for symbol in ((3000, -1000), (1000, 1000)) * 2:
        bx.iq_frame_pass(state, flags, 0, enabled, False, True, symbol, bx.CONST_QPSK, None)
    check((state.iq_sum_re, state.iq_sum_im) == (4095, -4095),
          f"sums {state.iq_sum_re} {state.iq_sum_im} past the limit")

    # One failing pass anywhere from 33 to 32 of the next frame drops the block
    for position in (33, 100, 163, 164, 165, 166, 900, 1475, 0, 10, 31, 32):
        write, _ = corrector_frame(enabled, failing=(position,))
        check(write is None, f"a failure at position {position} kept the increment")
    write, state = corrector_frame(enabled, failing=(32 + bx.FRAME_LENGTH,))
    check(write is not None and not state.iq_live, "the decision left live set")

    # Spoil flag starts again at 33, and 33 to 35 of a block do not count
    stale = bx.FrameState()
    stale.iq_spoiled = True
    write, _ = corrector_frame(enabled, state=stale)
    check(write is not None, "a spoil flag from before position 33 dropped the block")

    # Missed pilot block, a step, a frame that is not armed
    write, _ = corrector_frame(enabled, matches=bx.FRAME_CONFIRM_THRESHOLD - 1)
    check(write is None, "17 matches through position 32 kept the increment")
    write, _ = corrector_frame(enabled, step=(8, 104))
    check(write is None, "a phase step and an increment from one pass")
    write, _ = corrector_frame(enabled, armed=False)
    check(write is None, "a frame that is not armed wrote an increment")

    # Failure rule, one condition at a time
    def fails(position=500, phase_lock=1, known=True, held=False, loop_hold=0, lock=1, mode=0x621,
              enable=1, hold=0):
        config = bx.Config(mode_word=mode | (enable << 20) | (hold << 21))
        flags = {"frame_lock": lock, "frame_position": position}
        return bx.iq_fails(config, flags, loop_hold, phase_lock, known, held)

    check(not fails(), "a clean pass fails")
    for text, result in (("IQ_ENABLE 0", fails(enable=0)), ("IQ_HOLD", fails(hold=1)),
                         ("loop hold", fails(loop_hold=1)), ("no frame lock", fails(lock=0)),
                         ("no phase lock on hierarchical 16-QAM", fails(phase_lock=0, mode=0x723)),
                         ("no phase lock on nested 64-QAM", fails(phase_lock=0, mode=0x724)),
                         ("blind without a known class", fails(mode=0x620, known=False)),
                         ("held frame at 165", fails(position=165, held=True)),
                         ("held frame at 1475", fails(position=1475, held=True))):
        check(result, f"{text} does not fail")
    for text, result in (("blind with a known class", fails(mode=0x620)),
                         ("announced without a known class", fails(known=False)),
                         ("held word at 164", fails(position=164, held=True)),
                         ("held word at 10", fails(position=10, held=True)),
                         ("no phase lock on QPSK", fails(phase_lock=0)),
                         ("no phase lock on full-decision 16-QAM", fails(phase_lock=0, mode=0x623)),
                         ("no phase lock on a blind channel", fails(phase_lock=0, mode=0x620))):
        check(not result, f"{text} fails")

    # Clamp at the coefficient range, and the disabled and held passes
    cases = (((4090, -4090), (10, -10), (4095, -4096), True),
             ((4000, 0), (95, 0), (4095, 0), False), ((4000, 0), (96, 0), (4095, 0), True),
             ((-3969, 5), (-127, -5), (-4096, 0), False),
             ((-3970, 0), (-127, 127), (-4096, 127), True))
    for start, increment, want, clamped in cases:
        state = bx.DerotatorState()
        state.coeff = start
        bx.derotator_write_increment(state, increment, 5)
        bx.derotator_symbol(state, 5, 100, 100, enabled, 0)
        check((state.coeff, state.clamp) == (want, clamped),
              f"{start} + {increment}: {state.coeff} clamp {state.clamp}")
    held = bx.Config(mode_word=0x00300621)
    state = bx.DerotatorState()
    bx.derotator_write_increment(state, (7, -7), 5)
    bx.derotator_symbol(state, 5, 100, 100, held, 1)
    check(state.coeff == (7, -7), "IQ_HOLD or loop hold stopped a due increment")
    state = bx.DerotatorState()
    state.coeff = (300, 300)
    bx.derotator_write_increment(state, (7, -7), 5)
    bx.derotator_symbol(state, 5, 100, 100, bx.Config(), 0)
    bx.derotator_symbol(state, 13, 100, 100, enabled, 0)
    check(state.coeff == (0, 0) and not state.clamp and state.step_slot is None,
          "a disabled pass kept w or its due increment")
    return (f"increments of {summed} sign pairs at every rate with the limit of 127, saturating "
            f"sums, a failure at any of 12 positions, 17 matches, a step or an unarmed frame "
            f"drops the block, every failure condition, and the clamp at -4096 and 4095")


def test_iq_drops():
    # Transmitted frames: hold in 7, pilots of 10 corrupted, a 90-degree turn in 12
    config = bx.Config(mode_word=0x00100621)
    start = 700
    jump = 12 * bx.FRAME_LENGTH + 600
    hold = 2 * (7 * bx.FRAME_LENGTH + 800 - start)
    words = imbalanced_words(53, 16, 1.0, 5.0, 20, corrupt=10, jump=jump)
    frames, channel = corrector_frames(words, config, holds=((hold, hold + 40),))
    dropped = {8: "loop hold in the payload before", 10: "missed pilot block",
               13: "slip step after a 90-degree turn"}
    for number in range(5, 16):
        frame = frames.get(number, {})
        check("increment" in frame, f"frame {number} has no pass at position 32")
        if number in dropped:
            check(frame["increment"] is None, f"frame {number}: {dropped[number]} kept the sums")
        else:
            check(frame["increment"] is not None, f"frame {number} wrote no increment")
    check(frames[10]["matches"] < bx.FRAME_CONFIRM_THRESHOLD and frames[10]["step"] is None,
          f"corrupted block: {frames[10]['matches']} matches, step {frames[10]['step']}")
    check(frames[13]["step"] is not None and channel.slips == 1,
          f"turned carrier: step {frames[13]['step']}, {channel.slips} slips")
    for number in dropped:
        check(frames[number]["coeff"] == frames[number - 1]["coeff"],
              f"frame {number} changed w without an increment")
    return ("a loop hold, a pilot block with "
            f"{frames[10]['matches']} matches and a slip step each drop their block, and every "
            "other frame from the fifth on writes its increment")


def test_iq_registers():
    import run_model as rm
    words = imbalanced_words(54, 6, 1.0, 5.0, 25, start=300)
    build = os.path.join(HERE, "..", "..", "build", "model")
    with tempfile.TemporaryDirectory(dir=build if os.path.isdir(build) else None) as folder:
        with open(os.path.join(folder, "meta.txt"), "w") as handle:
            handle.write("seed=54\nchannels=64\nreset_cycles=\n")
        last = 100 + 4 * len(words)
        with open(os.path.join(folder, "host.log"), "w") as handle:
            handle.write("20 W 10c4 00500621 0\n30 W 10c0 00000101 0\n")
            handle.write(f"{last + 2000} R 10c0 00000001 0\n")
        with open(os.path.join(folder, "inputs.log"), "w") as handle:
            for k, word in enumerate(words):
                handle.write(f"{100 + 4 * k} 03 {int(word):08x}\n")
        result = subprocess.run([sys.executable, os.path.join(HERE, "run_model.py"), folder,
                                 "--iq-frames", "3"], capture_output=True, text=True)
        check(result.returncode == 0, f"run_model exit {result.returncode}: {result.stdout[-300:]}")
        rows = []
        with open(os.path.join(folder, "iq_frames.log")) as handle:
            for line in handle:
                if not line.startswith("#"):
                    rows.append(line.split())
        status = {}
        with open(os.path.join(folder, "status.log")) as handle:
            for line in handle:
                parts = line.split()
                if len(parts) >= 4 and parts[2] == "3":
                    status[parts[1]] = parts
        check(len(rows) >= 4, f"{len(rows)} frames in iq_frames.log")

        # Each row's w is the last one's plus its increment
        applied = 0
        previous = (0, 0)
        for row in rows:
            check(row[0] == "3" and row[1] == "0", f"row {row}")
            w = (int(row[4]), int(row[5]))
            if row[6] != "-":
                previous = (previous[0] + int(row[6]), previous[1] + int(row[7]))
                applied += 1
            check(w == previous, f"row {row}: w does not follow the increments")
        check(applied >= 2, f"{applied} increments applied")
        word = ((previous[1] & 0xFFFF) << 16) | (previous[0] & 0xFFFF)
        check(status["IQ_COEFF"][0] == "200c" and int(status["IQ_COEFF"][3], 16) == word,
              f"status.log {status['IQ_COEFF']}, last w {previous}")
        check(int(status["EVENT"][4], 16) & rm.EVENT_IQ_CLAMP, "EVENT bit 7 not decided")
        check(not int(status["EVENT"][3], 16) & rm.EVENT_IQ_CLAMP, "EVENT bit 7 without a clamp")

        # Registers read once idle against status.log
        def compare(value):
            with open(os.path.join(folder, "registers.log"), "w") as handle:
                handle.write(f"200c IQ_COEFF 3 {value:08x}\n")
            with open(os.path.join(folder, "outputs.log"), "w") as handle:
                handle.write("10 03 000000000000 000\n")
            return subprocess.run([sys.executable, os.path.join(HERE, "compare.py"), folder],
                                  capture_output=True, text=True).stdout

        check(f"IQ_COEFF of channel 3: read {word:08x}, model {word:08x} under mask ffffffff: ok"
              in compare(word), "compare.py did not accept the model's IQ_COEFF")
        check("MISMATCH" in compare(word ^ 0x10000), "compare.py accepted a wrong IQ_COEFF")

    # A clamp raises EVENT bit 7 with the pass's other reports
    runner = rm.Runner([], [], {})
    channel = runner.channels[5]
    record = {"frame_events": {"lock_acquired": False, "lock_lost": False}, "slip": False,
              "correction": False, "lock_event": None, "class_event": None, "error": 0,
              "iq_clamp": True}
    runner.note_reports(channel, 1000, record)
    value, mask = channel.event_word()
    check(value == rm.EVENT_IQ_CLAMP and mask & rm.EVENT_IQ_CLAMP, f"EVENT {value:02x} {mask:02x}")
    runner.write(2000, 0x1000 + 0x40 * 5 + rm.EVENT_MASK, 0xFFFF)
    check(channel.event_mask == 0xFF, f"EVENT_MASK {channel.event_mask:02x}")

    # A restart clears the coefficient and its status
    model = bx.ChannelModel(3)
    model.derotator.coeff = model.iq_coeff = (-5, 9)
    model.clear()
    check(model.derotator.coeff == (0, 0) and model.iq_coeff_word() == 0, "restart kept w")
    return (f"iq_frames.log with {len(rows)} frames and {applied} increments, IQ_COEFF in "
            f"status.log and compare.py, EVENT bit 7 from a clamp, EVENT_MASK of 8 bits, w cleared "
            f"by a restart")


def test_iq_reads():
    import run_model as rm

    # A read is decided once the passes that may still land carry the settled word
    channel = rm.Channel(2)
    channel.coefficients.append((1000, 0x00100020))
    edge = rm.ISSUE_EARLIEST + rm.REPORT_EDGE["frame"]
    check(channel.coefficient_read(1000 + edge - 1) == (0, 0xFFFFFFFF), "read before the report")
    check(channel.coefficient_read(1000 + edge)[1] == 0, "read while the report may land")
    check(channel.coefficient_read(1000 + edge + rm.QUEUE_WAIT_LIMIT) == (0x00100020, 0xFFFFFFFF),
          "read after the report")
    runner = rm.Runner([], [], {})
    runner.channels[2] = channel
    runner.read(5000, rm.IQ_COEFF_BASE + 8, 0x00100020)
    runner.read(5004, rm.IQ_COEFF_BASE + 8, 0x00100021)
    runner.read(1000 + edge, rm.IQ_COEFF_BASE + 8, 0x12345678)
    check(rm.check_coefficient_reads(runner) == 1, "one wrong IQ_COEFF read expected")
    check(rm.parse_hold_applies("0:1, 3:2") == {0: 1, 3: 2}, "hold_applies pairs")
    for text in ("0", "64:1", "a:1"):
        try:
            rm.parse_hold_applies(text)
        except rm.ModelError:
            continue
        raise AssertionError(f"hold_applies {text!r} accepted")

    # Find the apply passes, then set LOOP_HOLD from two symbols before the first one
    words = imbalanced_words(55, 5, 1.0, 5.0, 25, start=300)
    build = os.path.join(HERE, "..", "..", "build", "model")

    def run(folder, host, expected):
        with open(os.path.join(folder, "meta.txt"), "w") as handle:
            handle.write(f"seed=55\nchannels=64\nreset_cycles=\nhold_applies={expected}\n")
        with open(os.path.join(folder, "host.log"), "w") as handle:
            handle.write("20 W 10c4 00500621 0\n30 W 10c0 00000101 0\n" + host)
        with open(os.path.join(folder, "inputs.log"), "w") as handle:
            for k, word in enumerate(words):
                handle.write(f"{100 + 4 * k} 03 {int(word):08x}\n")
        return subprocess.run([sys.executable, os.path.join(HERE, "run_model.py"), folder,
                               "--iq-frames", "3"], capture_output=True, text=True)

    with tempfile.TemporaryDirectory(dir=build if os.path.isdir(build) else None) as folder:
        result = run(folder, "", "3:0")
        check(result.returncode == 0, f"run_model exit {result.returncode}: {result.stdout[-300:]}")
        applies = []
        with open(os.path.join(folder, "iq_frames.log")) as handle:
            for line in handle:
                parts = line.split()
                if not line.startswith("#") and parts[6] != "-":
                    applies.append(int(parts[3]))
        check(applies, "no increment applied")
        hold = f"{applies[0] - 16} W 10c0 00000103 0\n{applies[0] + 200} W 10c0 00000101 0\n"
        result = run(folder, hold, "3:1")
        check(result.returncode == 0 and "1 increments applied under loop hold, 1 expected: ok"
              in result.stdout, f"run_model exit {result.returncode}: {result.stdout[-300:]}")
        result = run(folder, hold, "3:2")
        check(result.returncode == 1, f"run_model accepted a wrong count, exit {result.returncode}")
    return (f"IQ_COEFF reads decided around a report, a wrong read counted, hold_applies parsed, "
            f"an increment applied under loop hold at cycle {applies[0]} counted")


TESTS = [test_constellations, test_hierarchical_scurve, test_decisions, test_cordic_rotate,
         test_cordic_vector, test_agc_tables, test_agc_pilot_step, test_agc_level_step, test_demapper, test_noise_estimate, test_timing,
         test_channel_clean, test_lock_switch, test_loop_agreement, test_receiver_agreement, test_compare_script,
         test_run_model, test_lock_hold, test_farrow, test_loop_words, test_gardner_level, test_history_level,
         test_commit_rule,
         test_nested_scurve, test_lock_thresholds, test_classifier_clean, test_classifier_decisions,
         test_classifier_margins, test_classifier_agreement, test_classifier_log, test_blind_channel,
         test_class_track, test_freq_handoff, test_handoff_lock, test_handoff_restart, test_estimator_rounding,
         test_reestimate, test_handoff_settle, test_pilot_settle, test_quadrant_deferral,
         test_image_span, test_lock_scaling,
         test_pilot_trust, test_blind_lock, test_lock_loss, test_commit_record,
         test_commit_copies, test_classifier_ceiling, test_slip_correction, test_detector_scale,
         test_blind_substitution, test_axis_level, test_detector_lock, test_blind_detectors, test_fine_step,
         test_held_payload, test_timing_hold, test_iq_disabled, test_iq_arithmetic,
         test_iq_convergence, test_iq_rules, test_iq_drops, test_iq_registers, test_iq_reads]


def main():
    failed = 0
    for test in TESTS:
        name = test.__name__[5:]
        print(f"selftest: {name} ...", flush=True)
        try:
            detail = test()
            print(f"selftest: {name} passed: {detail}", flush=True)
        except Exception as error:
            failed += 1
            print(f"selftest: {name} FAILED: {type(error).__name__}: {error}", flush=True)
    passed = len(TESTS) - failed
    print(f"{passed} passed, {failed} failed")
    print("TEST PASSED" if failed == 0 else "TEST FAILED")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
