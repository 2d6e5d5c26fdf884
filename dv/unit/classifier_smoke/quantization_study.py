# Classifier word-width study
import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import analysis  # noqa: E402
import float_model as fm  # noqa: E402

POINTS = (("QPSK", 10.0), ("QPSK", 30.0), ("8PSK", 14.0), ("16QAM", 17.0), ("16QAM", 30.0),
          ("64QAM", 23.0), ("64QAM", 30.0))
WINDOW = 128
OFFSET_DEG = 6.0
MARGIN = 0.25


def log(text):
    print(text, flush=True)


# Fixed-point log2 with a leading-one index and a six-bit mantissa table
def table_log(values):
    values = values.astype(np.int64)
    exponent = np.floor(np.log2(np.maximum(values, 1))).astype(np.int64)
    mantissa = ((values << 6) >> exponent) & 63
    table = np.floor(256 * np.log2(1 + np.arange(64) / 64) + 0.5).astype(np.int64)
    return 256 * exponent + table[mantissa]


def classify_table(sums, squares):
    score = 2 * table_log(np.abs(sums)) - table_log(np.maximum(squares, 1))
    score = score - 64 * np.arange(4)[:, None]
    score = np.where(sums > 0, score, np.iinfo(np.int64).min)
    winner = np.argmax(score, axis=0)
    return np.where((sums > 0).any(axis=0), winner, -1)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--frames", type=int, default=1000)
    args = parser.parse_args()
    log(f"Correct share in % over {args.frames} frames: floating point, errors rounded to 1/32 "
        "and clamped to 31/32, and the same with the log table")
    for name, es_n0 in POINTS:
        for jitter in analysis.JITTERS_DEG:
            source = fm.NoiseSource(5 + int(es_n0))
            table = fm.points(name)
            labels = source.integers(args.frames * WINDOW, len(table)).reshape(args.frames, WINDOW)
            noise = fm.awgn(source, args.frames * WINDOW, es_n0).reshape(args.frames, WINDOW)
            residual = np.deg2rad(jitter) * source.gaussian(args.frames)
            w = (table[labels] + noise) * np.exp(1j * (residual[:, None] + np.deg2rad(OFFSET_DEG)))
            w = np.round(w * 4096) / 4096
            truth = fm.CONSTELLATIONS.index(name)

            sums = np.zeros((4, args.frames))
            squares = np.zeros((4, args.frames))
            quantized_sums = np.zeros((4, args.frames), dtype=np.int64)
            quantized_squares = np.zeros((4, args.frames), dtype=np.int64)
            for k, candidate in enumerate(fm.CONSTELLATIONS):
                e = fm.detector(w, fm.decide_full(w, candidate), "e3")
                sums[k] = e.sum(axis=1)
                squares[k] = (e * e).sum(axis=1)
                q = np.clip(np.floor(e * 32 + 0.5), -31, 31).astype(np.int64)
                quantized_sums[k] = q.sum(axis=1)
                quantized_squares[k] = (q * q).sum(axis=1)

            shares = (
                np.mean(analysis.classify(sums, squares, MARGIN) == truth),
                np.mean(analysis.classify(quantized_sums.astype(float),
                                          quantized_squares.astype(float), MARGIN) == truth),
                np.mean(classify_table(quantized_sums, quantized_squares) == truth),
            )
            log(f"  {name:6s} {es_n0:5.1f} dB  {jitter:3.1f} deg rms  "
                + "  ".join(f"{100 * share:6.2f}" for share in shares))
    return 0


if __name__ == "__main__":
    sys.exit(main())
