#!/usr/bin/env python3
# Farrow coefficient design and interpolation loss
import argparse
import sys

import numpy as np

ROLLOFF = 0.35
PULSE_SPAN = 8
TAPS = np.array([-1, 0, 1, 2])
FRACTION_STEPS = 64
FREQUENCY_POINTS = 2001
COEFFICIENT_SHIFT = 4
COEFFICIENT_SCALE = 6 * 2**COEFFICIENT_SHIFT
HISTORY_MAX = 511
HORNER_MAX = 2**15 - 1

# Lagrange rows for u, u^2 and u^3, scaled by 6, on X-1, X0, X1, X2
LAGRANGE_ROWS = np.array([
    [-2, -3, 6, -1],
    [3, -6, 3, 0],
    [-1, 3, -3, 1],
])


def raised_cosine(t):
    """Pulse of the plant at time t in symbols, cut at the plant's span."""
    t = np.asarray(t, dtype=float)
    value = np.ones_like(t)
    nonzero = t != 0
    tn = t[nonzero]
    sinc = np.sin(np.pi * tn) / (np.pi * tn)
    denominator = 1.0 - (2.0 * ROLLOFF * tn) ** 2
    singular = np.abs(denominator) < 1e-9
    regular = sinc * np.cos(np.pi * ROLLOFF * tn) / np.where(singular, 1.0, denominator)
    limit = (np.pi / 4) * np.sin(np.pi / (2 * ROLLOFF)) / (np.pi / (2 * ROLLOFF))
    value[nonzero] = np.where(singular, limit, regular)
    value[np.abs(t) > PULSE_SPAN] = 0.0
    return value


def signal_spectrum():
    """Frequency grid in cycles per sample and the normalized power spectrum."""
    frequency = np.linspace(-0.5, 0.5, FREQUENCY_POINTS)
    symbol_frequency = np.abs(2 * frequency)
    low = (1 - ROLLOFF) / 2
    high = (1 + ROLLOFF) / 2
    taper = 0.5 * (1 + np.cos(np.pi / ROLLOFF * (symbol_frequency - low)))
    shape = np.where(symbol_frequency <= low, 1.0, np.where(symbol_frequency >= high, 0.0, taper))
    power = shape**2
    return frequency, power / power.sum()


def fractions():
    return (np.arange(FRACTION_STEPS) + 0.5) / FRACTION_STEPS


def impulse(rows, fraction):
    """Tap weights on X-1..X2 at one fraction; rows are the real u^k rows."""
    weights = np.array([0.0, 1.0, 0.0, 0.0])
    for power, row in enumerate(rows, 1):
        weights = weights + fraction**power * row
    return weights


def spectral_error(rows, fraction, frequency, power):
    response = np.exp(2j * np.pi * np.outer(frequency, TAPS)) @ impulse(rows, fraction)
    return float(np.sum(power * np.abs(response - np.exp(2j * np.pi * frequency * fraction))**2))


def mean_error(rows, frequency, power):
    return float(np.mean([spectral_error(rows, u, frequency, power) for u in fractions()]))


def least_squares(frequency, power):
    """Rows minimizing the interpolation error over the band and the fraction."""
    phasors = np.exp(2j * np.pi * np.outer(frequency, TAPS))
    weight = np.sqrt(power)[:, None]
    blocks = []
    targets = []
    for u in fractions():
        blocks.append(weight * np.concatenate([u**k * phasors for k in (1, 2, 3)], axis=1))
        targets.append(weight[:, 0] * (np.exp(2j * np.pi * frequency * u) - phasors[:, 1]))
    matrix = np.vstack(blocks)
    target = np.concatenate(targets)
    matrix = np.vstack([matrix.real, matrix.imag])
    target = np.concatenate([target.real, target.imag])
    solution = np.linalg.lstsq(matrix, target, rcond=None)[0]
    return solution.reshape(3, 4)


def quantize(rows, frequency, power):
    """Integer rows at 1/96, rounded and then improved one step at a time."""
    integers = np.round(rows * COEFFICIENT_SCALE).astype(int)
    best = mean_error(integers / COEFFICIENT_SCALE, frequency, power)
    improved = True
    while improved:
        improved = False
        for row in range(3):
            for tap in range(4):
                for step in (1, -1):
                    trial = integers.copy()
                    trial[row, tap] += step
                    error = mean_error(trial / COEFFICIENT_SCALE, frequency, power)
                    if error < best - 1e-12:
                        best, integers, improved = error, trial, True
    return integers


def horner_bounds(integers, shift):
    """Largest |B| and |C| of the fixed-point recursion over all inputs."""
    grid = np.linspace(0.0, 1.0, 4097)
    scale = HISTORY_MAX / 2**shift
    square = max(np.abs(integers[1] + u * integers[2]).sum() for u in grid)
    linear = max(np.abs(integers[0] + u * integers[1] + u * u * integers[2]).sum() for u in grid)
    return 2 * square * scale + 2, 2 * linear * scale + 4


def farrow_fixed(points, fraction, integers, shift):
    """Bit-accurate interpolant of one component from X-1..X2 and U."""
    rounding = (1 << shift) >> 1
    v1, v2, v3 = [(int(np.dot(row, points)) + rounding) >> shift for row in integers]
    fraction = int(fraction)
    b = 2 * v2 + ((v3 * fraction) >> 14)
    c = 2 * v1 + ((b * fraction) >> 15)
    z = (c * fraction) >> 12
    y = 16 * int(points[1]) + ((z * 21845 + 65536) >> 17)
    return max(-32768, min(32767, y))


def symbol_errors(rows, es_n0_db, symbols, seed):
    """Strobe error of 64-QAM through the plant pulse at two samples per
    symbol, averaged over 32 sampling phases. Returns the interpolation error
    and the effective SNR in dB."""
    generator = np.random.default_rng(seed)
    levels = np.array([-7, -5, -3, -1, 1, 3, 5, 7])
    data = (generator.choice(levels, symbols) + 1j * generator.choice(levels, symbols)) / np.sqrt(42)
    sigma = np.sqrt(0.5 / 10**(es_n0_db / 10))
    interpolation = []
    total = []
    for offset in np.arange(32) / 64:
        times = np.arange(2 * symbols) / 2 + offset
        samples = np.zeros(2 * symbols, dtype=complex)
        for k in range(symbols):
            low = max(0, int(2 * (k - PULSE_SPAN - offset)))
            high = min(2 * symbols, int(2 * (k + PULSE_SPAN - offset)) + 2)
            samples[low:high] += data[k] * raised_cosine(times[low:high] - k)
        noise = sigma * (generator.standard_normal(2 * symbols)
                         + 1j * generator.standard_normal(2 * symbols))
        kept = np.arange(2 * PULSE_SPAN + 4, symbols - 2 * PULSE_SPAN - 4)
        position = 2 * (kept - offset)
        base = np.floor(position).astype(int)
        fraction = position[0] - base[0]
        weights = impulse(rows, fraction)
        index = base[:, None] + TAPS[None, :]
        clean = samples[index] @ weights
        noisy = (samples[index] + noise[index]) @ weights
        interpolation.append(np.mean(np.abs(clean - data[kept])**2))
        total.append(np.mean(np.abs(noisy - data[kept])**2))
    return 10 * np.log10(np.mean(interpolation)), -10 * np.log10(np.mean(total))


def design():
    frequency, power = signal_spectrum()
    print(f"designing over the raised-cosine band, roll-off {ROLLOFF}, "
          f"{FRACTION_STEPS} fractions")
    real_rows = least_squares(frequency, power)
    integers = quantize(real_rows, frequency, power)
    return frequency, power, real_rows, integers


def report(arguments):
    frequency, power, real_rows, integers = design()
    candidates = [
        ("Lagrange", LAGRANGE_ROWS / 6),
        ("least squares, real", real_rows),
        ("least squares, 1/96", integers / COEFFICIENT_SCALE),
    ]
    print("rows of u, u^2, u^3 on X-1, X0, X1, X2, times 96:")
    for power_index, row in enumerate(integers, 1):
        print(f"  u^{power_index}: " + " ".join(f"{v:5d}" for v in row))
    square, linear = horner_bounds(integers, COEFFICIENT_SHIFT)
    print(f"largest |B| {square:.0f}, largest |C| {linear:.0f} (limit {HORNER_MAX})")
    if max(square, linear) > HORNER_MAX:
        print("B or C can leave 16 bits")
        return 1
    print(f"{'interpolator':24s} {'mean dB':>8s} {'u=1/2 dB':>9s} {'strobe dB':>10s} "
          f"{'SNR dB':>7s} {'loss dB':>8s}")
    for name, rows in candidates:
        mean = 10 * np.log10(mean_error(rows, frequency, power))
        half = 10 * np.log10(spectral_error(rows, 0.5, frequency, power))
        strobe, snr = symbol_errors(rows, arguments.es_n0, arguments.symbols, arguments.seed)
        print(f"{name:24s} {mean:8.2f} {half:9.2f} {strobe:10.2f} {snr:7.2f} "
              f"{arguments.es_n0 - snr:8.2f}", flush=True)
    return 0


def vectors(arguments):
    _, _, _, integers = design()
    generator = np.random.default_rng(arguments.seed)
    with open(arguments.output, "w") as handle:
        for _ in range(arguments.count):
            points = generator.integers(-512, 512, 4)
            fraction = int(generator.integers(0, 32768))
            value = farrow_fixed(points, fraction, integers, COEFFICIENT_SHIFT)
            handle.write(" ".join(str(v) for v in points) + f" {fraction} {value}\n")
    print(f"wrote {arguments.count} vectors to {arguments.output}")
    return 0


def main(argv):
    parser = argparse.ArgumentParser(description="Design the Farrow rows and measure their loss")
    commands = parser.add_subparsers(dest="command", required=True)
    measure = commands.add_parser("report", help="print the rows and the loss table")
    measure.add_argument("--es-n0", type=float, default=26.0)
    measure.add_argument("--symbols", type=int, default=4000)
    measure.add_argument("--seed", type=int, default=1)
    dump = commands.add_parser("vectors", help="write bit-accurate test vectors")
    dump.add_argument("output")
    dump.add_argument("--count", type=int, default=2000)
    dump.add_argument("--seed", type=int, default=5)
    arguments = parser.parse_args(argv)
    if arguments.command == "report":
        return report(arguments)
    return vectors(arguments)


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
