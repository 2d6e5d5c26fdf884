#!/usr/bin/env python3
# Classifier windows and their expected results
import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
import classifier as cl  # noqa: E402
import float_model as fm  # noqa: E402

NAMES = fm.CONSTELLATIONS
OPERATING = {"QPSK": 10.0, "8PSK": 14.0, "16QAM": 17.0, "64QAM": 23.0}

# Residual phase of a window, up to the classifier's own offset on either side
RESIDUALS_DEG = (-6.0, -3.0, -1.0, 0.0, 1.0, 3.0, 6.0)

# First square sums that fail the ceilings of the classifier chapter
QUIET_BOUNDS = (33280, 16640, 16640, 4928)
LEVEL_CANDIDATE = 1
LEVEL_BOUND = 23296

# Distance from a bound that counts as next to it
NEAR_SQUARES = 400

# Log table, handicap and log ceilings of the classifier chapter
LOG_TABLE = [int(np.floor(256 * np.log2(1 + m / 64) + 0.5)) for m in range(64)]
HANDICAP = 64
LOG_CEILINGS = (3840, 3584, 3584, 3136)
LOG_LEVEL_CEILING = 3712

# Windows tried per pool of symbols in the table sweep
SWEEP_DRAWS = 400


def words(symbols):
    return (np.clip(np.round(symbols.real * 4096), -32768, 32767).astype(np.int64),
            np.clip(np.round(symbols.imag * 4096), -32768, 32767).astype(np.int64))


def draw(source, name, es_n0_db, residual_deg, count=cl.WINDOW):
    _, symbols = fm.random_symbols(source, count, name)
    if es_n0_db is not None:
        symbols = symbols + fm.awgn(source, count, es_n0_db)
    return symbols * np.exp(1j * np.deg2rad(residual_deg))


def confirmed(winner, squares):
    """Winner of the score if it passes both ceilings, else None."""
    if winner is None:
        return None
    if int(squares[winner]) >= QUIET_BOUNDS[winner] or int(squares[LEVEL_CANDIDATE]) >= LEVEL_BOUND:
        return None
    return winner


def frame_lines(symbols_i, symbols_q, kept, known, label):
    """Vector lines of one window: the frame line, then one line a symbol."""
    e = cl.errors(symbols_i, symbols_q)
    sums = e.sum(axis=1)
    squares = (e * e).sum(axis=1)
    winner = confirmed(cl.verdict(sums, squares), squares)
    constellation = kept if winner is None else winner
    ambiguous = int(winner is None)
    change = int(winner is not None and known == 1 and winner != kept)
    lines = [f"# {label}",
             f"F {kept} {known} {-1 if winner is None else winner} {constellation} {ambiguous} {change} "
             + " ".join(str(int(v)) for v in sums) + " " + " ".join(str(int(v)) for v in squares)]
    for n in range(cl.WINDOW):
        lines.append(f"S {int(symbols_i[n])} {int(symbols_q[n])} "
                     + " ".join(str(int(e[k, n])) for k in range(cl.CANDIDATES)))
    return lines, winner, cl.ranks(sums, squares)


def table_log(value, table):
    """L(x) of the classifier chapter with the given table, L(0) = 0."""
    if value == 0:
        return 0
    lead = value.bit_length() - 1
    return 256 * lead + table[((value << 6) >> lead) & 63]


def table_mantissa(value):
    """Table entry that L(x) reads, None for 0."""
    if value == 0:
        return None
    return ((value << 6) >> (value.bit_length() - 1)) & 63


def table_verdict(sums, squares, table):
    """Confirmed winner by the score and both ceilings with the given table,
    None without one."""
    best = None
    best_rank = None
    for k in range(cl.CANDIDATES):
        if sums[k] <= 0:
            continue
        rank = 2 * table_log(sums[k], table) - table_log(squares[k], table) - HANDICAP * k
        if best_rank is None or rank > best_rank:
            best, best_rank = k, rank
    if best is None:
        return None
    if (table_log(squares[best], table) > LOG_CEILINGS[best]
            or table_log(squares[LEVEL_CANDIDATE], table) > LOG_LEVEL_CEILING):
        return None
    return best


def table_turns(sums, squares):
    """Table entries and steps (+1 or -1) that change the window's verdict."""
    sums = [int(v) for v in sums]
    squares = [int(v) for v in squares]
    expected = table_verdict(sums, squares, LOG_TABLE)
    entries = {table_mantissa(v) for v in sums + squares if v > 0}
    turns = set()
    for m in entries:
        for step in (1, -1):
            table = list(LOG_TABLE)
            table[m] += step
            if table_verdict(sums, squares, table) != expected:
                turns.add((m, step))
    return turns


def table_windows(source):
    """Windows whose verdict changes when one entry of the log table is one
    higher or one lower, for every entry and both steps. Each window mixes
    two constellations, or one at two levels, drawn from a pool of symbols
    near the share where their scores meet."""
    wanted = {(m, step) for m in range(64) for step in (1, -1)}
    found = []
    covered = set()
    for pool in range(4000):
        if covered == wanted:
            break
        low = int(source.integers(1, cl.CANDIDATES)[0])
        high = int(source.integers(1, cl.CANDIDATES)[0])
        es_n0 = 6.0 + 30.0 * source.uniform(1)[0]
        phase = 8.0 * (source.uniform(1)[0] - 0.5)
        level = 0.7 + 0.6 * source.uniform(2)
        first = level[0] * draw(source, NAMES[high], es_n0, phase, 4 * cl.WINDOW)
        second = level[1] * draw(source, NAMES[low], es_n0, phase, 4 * cl.WINDOW)
        pool_i, pool_q = words(np.concatenate([first, second]))
        e = cl.errors(pool_i, pool_q)
        for _ in range(SWEEP_DRAWS):
            count = int(source.integers(1, cl.WINDOW + 1)[0])
            pick = np.concatenate([source.integers(count, 4 * cl.WINDOW), 4 * cl.WINDOW
                                   + source.integers(cl.WINDOW - count, 4 * cl.WINDOW)])
            window = e[:, pick]
            turns = table_turns(window.sum(axis=1), (window * window).sum(axis=1))
            if turns - covered:
                covered |= turns
                found.append((pool_i[pick], pool_q[pick], turns))
    # Keep the fewest windows that still cover every turn, largest first
    kept = []
    left = set(covered)
    while left:
        best = max(found, key=lambda window: len(window[2] & left))
        kept.append((best[0], best[1], sorted(best[2] & left)))
        left -= best[2]
    return kept, sorted(wanted - covered)


def ceiling_windows(source, candidate):
    """Windows whose score winner is the candidate, with its own square sum
    and the 8PSK square sum each just under and just over its bound. The
    candidate's constellation is drawn at a random level and Es/N0 until
    every case is found."""
    wanted = ["own under", "own over"] + ([] if candidate == LEVEL_CANDIDATE else ["level under", "level over"])
    found = {}
    for _ in range(200000):
        if len(found) == len(wanted):
            break
        level = 0.5 + 1.0 * source.uniform(1)[0]
        es_n0 = 4.0 + 26.0 * source.uniform(1)[0]
        phase = 4.0 * (source.uniform(1)[0] - 0.5)
        symbols_i, symbols_q = words(level * draw(source, NAMES[candidate], es_n0, phase))
        e = cl.errors(symbols_i, symbols_q)
        squares = (e * e).sum(axis=1)
        if cl.verdict(e.sum(axis=1), squares) != candidate:
            continue
        own = int(squares[candidate]) - QUIET_BOUNDS[candidate]
        level_gap = int(squares[LEVEL_CANDIDATE]) - LEVEL_BOUND
        cases = []
        if -NEAR_SQUARES <= own < 0 and level_gap < 0:
            cases.append("own under")
        if 0 <= own < NEAR_SQUARES and level_gap < 0:
            cases.append("own over")
        if candidate != LEVEL_CANDIDATE and own < 0:
            if -NEAR_SQUARES <= level_gap < 0:
                cases.append("level under")
            if 0 <= level_gap < NEAR_SQUARES:
                cases.append("level over")
        for case in cases:
            found.setdefault(case, (symbols_i, symbols_q))
    return found, wanted


def margin_windows(source, low, high, wanted):
    """Windows mixing two constellations whose handicapped scores of low and
    high differ by exactly each of the wanted amounts, high minus low."""
    found = {}
    for _ in range(200000):
        if len(found) == len(wanted):
            break
        share = source.uniform(1)[0]
        phase = 6.0 * (source.uniform(1)[0] - 0.5)
        es_n0 = 12.0 + 20.0 * source.uniform(1)[0]
        first = draw(source, NAMES[high], es_n0, phase)
        second = draw(source, NAMES[low], es_n0, phase)
        mix = np.where(source.uniform(cl.WINDOW) < share, first, second)
        symbols_i, symbols_q = words(mix)
        e = cl.errors(symbols_i, symbols_q)
        ranks = cl.ranks(e.sum(axis=1), (e * e).sum(axis=1))
        if ranks[low] is None or ranks[high] is None:
            continue
        others = [r for k, r in enumerate(ranks) if k not in (low, high) and r is not None]
        if others and max(others) >= min(ranks[low], ranks[high]):
            continue
        difference = ranks[high] - ranks[low]
        if difference in wanted and difference not in found:
            found[difference] = (symbols_i, symbols_q)
    return found


def main(argv):
    parser = argparse.ArgumentParser()
    parser.add_argument("output", nargs="?", default=str(Path(__file__).with_name("vectors.txt")))
    parser.add_argument("--seed", type=int, default=71)
    args = parser.parse_args(argv)
    source = fm.NoiseSource(args.seed)
    lines = ["# Classifier unit vectors, written by dv/unit/classifier/make_vectors.py from "
             "dv/model/classifier.py",
             "# F kept known winner constellation ambiguous change E0 E1 E2 E3 Q0 Q1 Q2 Q3",
             "# S I Q e0 e1 e2 e3"]
    frames = 0
    winners = np.zeros(5, dtype=int)

    def add(symbols_i, symbols_q, label):
        nonlocal frames
        kept = int(source.integers(1, 4)[0])
        known = int(source.integers(1, 2)[0])
        out, winner, _ = frame_lines(symbols_i, symbols_q, kept, known, label)
        # The model's verdict must follow the chapter's table and ceilings
        e = cl.errors(symbols_i, symbols_q)
        if table_verdict([int(v) for v in e.sum(axis=1)], [int(v) for v in (e * e).sum(axis=1)],
                         LOG_TABLE) != winner:
            raise SystemExit(f"make_vectors: FAILED: model and classifier chapter differ on {label}")
        lines.extend(out)
        winners[-1 if winner is None else winner] += 1
        frames += 1

    # Every candidate at its operating point, high Es/N0 and without noise, at each residual
    for name in NAMES:
        for es_n0 in (OPERATING[name], 30.0, None):
            for residual in RESIDUALS_DEG:
                add(*words(draw(source, name, es_n0, residual)),
                    f"{name} at {es_n0} dB, residual {residual} deg")
    print(f"make_vectors: {frames} windows of every candidate", flush=True)

    # Scores on either side of every margin and on it
    for low in range(cl.CANDIDATES):
        for high in range(low + 1, cl.CANDIDATES):
            found = margin_windows(source, low, high, (-1, 0, 1))
            if len(found) != 3:
                print(f"make_vectors: FAILED: margin windows of {low} and {high}: {sorted(found)}")
                return 1
            for difference, (symbols_i, symbols_q) in sorted(found.items()):
                add(symbols_i, symbols_q, f"candidates {low} and {high}, R difference {difference}")
    print(f"make_vectors: {frames} windows with the margin windows", flush=True)

    # Both sides of every ceiling and of the level ceiling
    for candidate in range(cl.CANDIDATES):
        found, wanted = ceiling_windows(source, candidate)
        if len(found) != len(wanted):
            print(f"make_vectors: FAILED: ceiling windows of {candidate}: {sorted(found)}")
            return 1
        for case in wanted:
            add(*found[case], f"{NAMES[candidate]} winner, {case} its bound")
    print(f"make_vectors: {frames} windows with the ceiling windows", flush=True)

    # Noise under, at and over the gain's target
    for power_db in (-20.0, -10.0, -4.0, 0.0, 0.0, 0.0, 6.0):
        noise = source.complex_noise(cl.WINDOW, 10 ** (power_db / 10))
        add(*words(noise), f"noise at {power_db:+.0f} dB")

    # No positive sum: turned back past the offset, noise only, all zero
    for residual in (-10.0, -15.0, -20.0):
        for name in NAMES:
            add(*words(draw(source, name, 25.0, residual)), f"{name} turned {residual} deg")
    for _ in range(4):
        noise = fm.awgn(source, cl.WINDOW, -10.0)
        add(*words(noise), "noise only")
    zero = np.zeros(cl.WINDOW, dtype=np.int64)
    add(zero, zero, "all zero")

    # Words at the ends of the range
    for name in NAMES:
        big = draw(source, name, 20.0, 2.0) * 7.5
        add(*words(big), f"{name} at 7.5 times unit amplitude")
    edge = np.array([32767, -32768] * (cl.WINDOW // 2), dtype=np.int64)
    add(edge, edge[::-1].copy(), "full-scale words")

    # Random mixtures
    for _ in range(16):
        name = NAMES[int(source.integers(1, 4)[0])]
        symbols = draw(source, name, 8.0 + 25.0 * source.uniform(1)[0],
                       16.0 * (source.uniform(1)[0] - 0.5))
        add(*words(symbols), f"random {name}")

    # A verdict that turns on each entry of the log table, one higher and one lower
    found, missing = table_windows(source)
    if missing:
        print(f"make_vectors: FAILED: no window turns on log table entries {missing}")
        return 1
    for symbols_i, symbols_q, turns in found:
        add(symbols_i, symbols_q, "log table, verdict turns on "
            + ", ".join(f"T[{m}]{step:+d}" for m, step in turns))
    print(f"make_vectors: {frames} windows with the log table sweep", flush=True)

    Path(args.output).write_text("\n".join(lines) + "\n")
    print(f"make_vectors: {frames} windows written to {args.output}, winners QPSK {winners[0]}, "
          f"8PSK {winners[1]}, 16-QAM {winners[2]}, 64-QAM {winners[3]}, none {winners[4]}")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
