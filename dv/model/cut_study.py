#!/usr/bin/env python3
# Timing word cut study
import argparse
import multiprocessing
import sys

import numpy as np

import bitexact as bx
import float_model as fm

# Operating points and runs per point
POINTS = (("QPSK", 10.0, 12), ("8PSK", 14.0, 12), ("16QAM", 17.0, 12), ("64QAM", 23.0, 24),
          ("64QAM", 26.0, 24))
SYMBOLS = 60000
SETTLE_SYMBOLS = 4000
SEED = 7100
CORDIC_GAIN = 1.6467602540
LAG_SEARCH = 24
LAG_BLOCK = 2000
SANITY_MARGIN_DB = 1.5
ERROR_LIMIT_DB = 0.01
ERROR_SHARE = 1 / 3

# Release 1.0 shifted its 9-bit error by 26 - x and 22 - x. Raising both
# exponents by two gives those shifts through the model's own loop update.
RELEASE_GAIN_OFFSET = 2


def log(text):
    print(text, flush=True)


# Release 1.0 words: history Q2.8, Gardner word Q2.6, error E / 64 symbol
def release_history_word(value, level=0):
    # Release 1.0 had no history level, and the study runs at a target of 0
    return bx.sat((value + 8) >> 4, 10)


def release_gardner_word(value, level_shift=7):
    # Release 1.0 had no level shift, and the study runs at a target of 0
    return bx.sat((value + 32) >> 6, 8)


def release_timing_error_word(raw):
    return bx.sat((raw + 32) >> 6, 9)


def release_farrow(x_m1, x_0, x_1, x_2, fraction, level=0):
    v1, v2, v3 = ((w[0] * x_m1 + w[1] * x_0 + w[2] * x_1 + w[3] * x_2 + 8) >> 4
                  for w in bx.FARROW_WEIGHTS)
    b = 2 * v2 + ((v3 * fraction) >> 14)
    c = 2 * v1 + ((b * fraction) >> 15)
    z = (c * fraction) >> 12
    return bx.sat(16 * x_0 + ((z * 21845 + 65536) >> 17), 16)


CURRENT_HISTORY = {"history_word": bx.history_word, "farrow": bx.farrow}
RELEASE_HISTORY = {"history_word": release_history_word, "farrow": release_farrow}
CURRENT_LOOP = {"gardner_word": bx.gardner_word, "timing_error_word": bx.timing_error_word}
RELEASE_LOOP = {"gardner_word": release_gardner_word, "timing_error_word": release_timing_error_word}

# Word sets: release history words, release Gardner and error words
WORD_SETS = {"release": (True, True), "history cut": (False, True), "current": (False, False)}


def use_words(release_history, release_loop):
    """Set the model's timing words and return the configuration for them."""
    for name, function in (RELEASE_HISTORY if release_history else CURRENT_HISTORY).items():
        setattr(bx, name, function)
    for name, function in (RELEASE_LOOP if release_loop else CURRENT_LOOP).items():
        setattr(bx, name, function)
    config = bx.Config()
    if release_loop:
        m_alpha, x_alpha = config.timing_alpha
        m_beta, x_beta = config.timing_beta
        config.timing_alpha = (m_alpha, x_alpha + RELEASE_GAIN_OFFSET)
        config.timing_beta = (m_beta, x_beta + RELEASE_GAIN_OFFSET)
    return config


def check_release_farrow():
    """The release interpolator on doubled words must be the model's own."""
    generator = np.random.default_rng(SEED)
    for _ in range(5000):
        words = [int(v) for v in generator.integers(-256, 256, 4)]
        fraction = int(generator.integers(0, 32768))
        if release_farrow(*[2 * w for w in words], fraction) != CURRENT_HISTORY["farrow"](*words, fraction):
            return False
    return True


# Carrier at the timing input
def carrier(name, es_n0, seed):
    """Sent symbols and the Q4.12 samples that a settled gain control gives
    the timing recovery, with the plant's pulse and white noise at the sample
    rate, at a random timing offset."""
    source = fm.NoiseSource(seed)

    # Draw the symbols, the offset and the noise
    _, symbols = fm.random_symbols(source, SYMBOLS, name)
    delay = float(source.uniform(1)[0])
    samples = fm.waveform(symbols, delay=delay) + fm.awgn(source, 2 * SYMBOLS, es_n0)

    # Scale to the level of a settled gain control
    scale = 4096 / CORDIC_GAIN
    words_i = np.clip(np.round(samples.real * scale), -32768, 32767).astype(np.int64)
    words_q = np.clip(np.round(samples.imag * scale), -32768, 32767).astype(np.int64)
    return symbols, delay, words_i.tolist(), words_q.tolist()


def strobes(words_i, words_q, word_set):
    config = use_words(*WORD_SETS[word_set])
    state = bx.TimingState()
    out = []
    for sample_i, sample_q in zip(words_i, words_q):
        strobe, _, symbol_i, symbol_q = bx.timing_sample(state, sample_i, sample_q, config)
        if strobe:
            out.append(complex(symbol_i, symbol_q))
    use_words(False, False)
    return np.array(out)


def best_lag(received, symbols, first):
    block = received[first:first + LAG_BLOCK]
    scores = []
    for lag in range(-LAG_SEARCH, LAG_SEARCH + 1):
        start = first + lag
        if start < 0 or start + LAG_BLOCK > len(symbols):
            scores.append(0.0)
            continue
        scores.append(abs(np.vdot(symbols[start:start + LAG_BLOCK], block)))
    return int(np.argmax(scores)) - LAG_SEARCH


def mer(received, symbols):
    """Symbol MER in dB of the strobes after the settling, against the sent
    symbols, with the complex gain fitted. None on a slip."""
    # Align at both ends
    last = min(len(received), len(symbols) - LAG_SEARCH) - LAG_BLOCK
    lag = best_lag(received, symbols, SETTLE_SYMBOLS)
    if best_lag(received, symbols, last) != lag:
        return None

    # Fit the gain and measure
    kept = received[SETTLE_SYMBOLS:last + LAG_BLOCK]
    sent = symbols[SETTLE_SYMBOLS + lag:last + LAG_BLOCK + lag]
    gain = np.vdot(sent, kept) / np.vdot(sent, sent).real
    error = kept / gain - sent
    return 10 * np.log10(np.vdot(sent, sent).real / np.vdot(error, error).real)


def run(task):
    name, es_n0, seed = task
    symbols, delay, words_i, words_q = carrier(name, es_n0, seed)
    figures = {word_set: mer(strobes(words_i, words_q, word_set), symbols) for word_set in WORD_SETS}
    return seed, delay, figures


def summary(values):
    values = np.array(values)
    return values.mean(), values.std(ddof=1) / np.sqrt(len(values)), values.max()


def main(argv):
    parser = argparse.ArgumentParser(description="Symbol MER of the release 1.0 and current timing words")
    parser.add_argument("--jobs", type=int, default=2, help="worker processes")
    parser.add_argument("--scale", type=float, default=1.0, help="multiplies the runs of every point")
    arguments = parser.parse_args(argv)

    # Check the release interpolator
    if not check_release_farrow():
        log("cut_study: FAILED: the release interpolator differs from the model's on doubled words")
        return 2
    log(f"cut_study: timing recovery of the bit-accurate model, {SYMBOLS} symbols a run, "
        f"MER from symbol {SETTLE_SYMBOLS}, {arguments.jobs} jobs")

    # Run every point
    failed = False
    rows = []
    with multiprocessing.Pool(arguments.jobs) as pool:
        for index, (name, es_n0, runs) in enumerate(POINTS):
            runs = max(2, round(runs * arguments.scale))
            tasks = [(name, es_n0, SEED + 1000 * index + k) for k in range(runs)]
            total = []
            history = []
            for seed, delay, figures in pool.imap(run, tasks):
                if None in figures.values():
                    log(f"  {name} {es_n0:.0f} dB seed {seed}: FAILED: the strobes slipped a symbol")
                    failed = True
                    continue
                if min(figures.values()) < es_n0 - SANITY_MARGIN_DB:
                    log(f"  {name} {es_n0:.0f} dB seed {seed}: FAILED: MER "
                        f"{min(figures.values()):.2f} dB, the loop did not settle")
                    failed = True
                total.append(figures["release"] - figures["current"])
                history.append(figures["release"] - figures["history cut"])
                log(f"  {name} {es_n0:.0f} dB seed {seed} offset {delay:.3f}: release "
                    f"{figures['release']:.3f} dB, current {figures['current']:.3f} dB, loss "
                    f"{total[-1]:+.4f} dB, of it history {history[-1]:+.4f} dB")
            if len(total) < 2:
                log(f"cut_study: FAILED: {name} {es_n0:.0f} dB has fewer than two runs")
                failed = True
                continue
            mean, error, largest = summary(total)
            history_mean, history_error, _ = summary(history)
            rows.append((name, es_n0, len(total), mean, error, largest, history_mean, history_error))
            log(f"cut_study: {name} {es_n0:.0f} dB, {len(total)} runs: loss {mean:+.4f} dB "
                f"(standard error {error:.4f} dB), largest {largest:+.4f} dB, history "
                f"{history_mean:+.4f} dB ({history_error:.4f} dB)")
            if error > max(ERROR_SHARE * abs(mean), ERROR_LIMIT_DB):
                log(f"cut_study: FAILED: the standard error of {name} {es_n0:.0f} dB is too large")
                failed = True

    # Print the table
    log("MER loss of the current timing words against release 1.0, dB")
    log(f"{'point':14s} {'runs':>5s} {'mean':>7s} {'std error':>10s} {'largest':>8s} "
        f"{'history':>8s} {'std error':>10s}")
    for name, es_n0, runs, mean, error, largest, history_mean, history_error in rows:
        log(f"{name + f' {es_n0:.0f} dB':14s} {runs:5d} {mean:+7.3f} {error:10.3f} {largest:+8.3f} "
            f"{history_mean:+8.3f} {history_error:10.3f}")
    log("cut_study: FAILED" if failed else "cut_study: PASSED")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
