#!/usr/bin/env python3
# Pilot sequence search
import argparse

import numpy as np

PILOT_LENGTH = 36
DIFF_LENGTH = PILOT_LENGTH - 1


def quadrant(labels):
    # Map label b1*2+b0 to the quadrant index m
    labels = np.asarray(labels)
    return (labels >> 1) * 2 + ((labels >> 1) ^ (labels & 1))


def label_from_quadrant(m):
    m = np.asarray(m) % 4
    b1 = m >> 1
    b0 = (m & 1) ^ b1
    return b1 * 2 + b0


def differential(labels):
    m = quadrant(labels)
    return (m[1:] - m[:-1]) % 4


def score(diff):
    d = 1j ** diff
    sidelobe = 0.0
    matches = 0
    for shift in range(1, DIFF_LENGTH):
        corr = np.sum(d[shift:] * np.conj(d[:-shift]))
        sidelobe = max(sidelobe, abs(corr))
        matches = max(matches, int(np.sum(diff[shift:] == diff[:-shift])))
    return sidelobe, matches


def search(seed, trials, climbs):
    rng = np.random.default_rng(seed)
    best = None
    for trial in range(trials):
        diff = rng.integers(0, 4, DIFF_LENGTH)
        current = score(diff)
        # Improve by single-symbol changes until no change helps
        for _ in range(climbs):
            improved = False
            for k in rng.permutation(DIFF_LENGTH):
                for value in range(4):
                    if value == diff[k]:
                        continue
                    candidate = diff.copy()
                    candidate[k] = value
                    result = score(candidate)
                    if result < current:
                        diff, current, improved = candidate, result, True
            if not improved:
                break
        if best is None or current < best[0]:
            best = (current, diff.copy())
            print(f"trial {trial}: sidelobe {current[0]:.3f} matches {current[1]}", flush=True)
    return best


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1476)
    parser.add_argument("--trials", type=int, default=60)
    parser.add_argument("--climbs", type=int, default=20)
    args = parser.parse_args()

    (sidelobe, matches), diff = search(args.seed, args.trials, args.climbs)

    # Start the block at quadrant 0 (label 0) and integrate the differences
    m = np.concatenate(([0], np.cumsum(diff))) % 4
    labels = label_from_quadrant(m)
    assert np.array_equal(differential(labels), diff)

    print(f"peak differential sidelobe {sidelobe:.3f} of {DIFF_LENGTH}")
    print(f"peak shifted hard matches {matches} of {DIFF_LENGTH}")
    print("differences " + "".join(str(v) for v in diff))
    print("labels " + "".join(str(v) for v in labels))


if __name__ == "__main__":
    main()
