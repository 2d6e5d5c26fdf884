#!/usr/bin/env python3
# Channel runs against a fresh channel model
import argparse
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))
import bitexact as bx  # noqa: E402

# A window with fewer beats than this says too little about the restart
MIN_BEATS = 100


class CheckError(Exception):
    pass


def read_rows(path, width):
    rows = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if not words or words[0].startswith("#"):
            continue
        if len(words) != width:
            raise CheckError(f"{path}:{number}: expected {width} fields: {line}")
        rows.append(words)
    return rows


def read_runs(path):
    """One line a window: channel, hold and resume cycles (decimal), CFG_MODE,
    CFG_PHASE_LOOP, CFG_TIMING_LOOP and CFG_GAIN in force (hex), and the initial
    gains that the window must tell apart from its own (hex, comma separated, or -)."""
    runs = []
    for words in read_rows(path, 8):
        try:
            channel, hold, resume = (int(w, 10) for w in words[:3])
            mode, phase, timing, gain = (int(w, 16) for w in words[3:7])
            others = [] if words[7] == "-" else [int(w, 16) for w in words[7].split(",")]
        except ValueError as error:
            raise CheckError(f"{path}: {error}: {' '.join(words)}") from None
        if not 0 <= channel < bx.NUM_CHANNELS or resume < hold:
            raise CheckError(f"{path}: bad window {' '.join(words)}")
        runs.append({"channel": channel, "hold": hold, "resume": resume,
                     "words": (mode, phase, timing, gain), "others": others})
    return runs


def read_meta(path):
    meta = {}
    for line in path.read_text().splitlines():
        if "=" in line:
            key, value = line.split("=", 1)
            meta[key.strip()] = value.strip()
    return meta


def fresh_beats(channel, samples, words):
    """Beats of a channel model built anew and fed the window's samples."""
    model = bx.ChannelModel(channel)
    config = bx.Config(*words)
    beats = []
    count = 0
    for word in samples:
        produced, _, _ = model.sample_pass(word, count, config, 0, 0)
        beats.extend(produced)
        count = (count + 1) % 256
    return beats


def first_difference(one, other):
    for index, (a, b) in enumerate(zip(one, other)):
        if a != b:
            return index
    return None if len(one) == len(other) else min(len(one), len(other))


def check_run(run, end, inputs, outputs):
    channel = run["channel"]
    label = f"channel {channel} from cycle {run['resume']}"
    lines = []

    # Require the channel's samples held back until the resume
    early = [c for c, d, _ in inputs if d == channel and run["hold"] <= c < run["resume"]]
    if early:
        return [f"{label}: sample at cycle {early[0]} while held back"], 1

    # Run the window's samples through a new model
    samples = [w for c, d, w in inputs if d == channel and run["resume"] <= c < end]
    expected = fresh_beats(channel, samples, run["words"])
    seen = [(t, u) for c, d, t, u in outputs if d == channel and c >= run["resume"]]
    if len(expected) < MIN_BEATS:
        return [f"{label}: {len(expected)} beats from {len(samples)} samples, "
                f"{MIN_BEATS} needed to judge"], 1

    # Compare beat by beat, and allow no further beat within the window
    failures = 0
    index = first_difference(expected, seen[:len(expected)])
    if index is not None:
        failures += 1
        if index < len(seen):
            lines.append(f"{label}: beat {index} is {seen[index][0]:012x} {seen[index][1]:03x}, "
                         f"a fresh model gives {expected[index][0]:012x} {expected[index][1]:03x}")
        else:
            lines.append(f"{label}: {len(seen)} beats seen, a fresh model gives {len(expected)}")
    extra = [c for c, d, _, _ in outputs if d == channel and c >= run["resume"]][len(expected):]
    if extra and extra[0] < end:
        failures += 1
        lines.append(f"{label}: {len(extra)} beats past the fresh model's {len(expected)}, "
                     f"the first at cycle {extra[0]}")

    # Show that each other initial gain gives other beats
    mode, phase, timing, gain = run["words"]
    for initial in run["others"]:
        other = fresh_beats(channel, samples, (mode, phase, timing, (gain & ~0xFFFF) | initial))
        split = first_difference(expected, other)
        if split is None:
            failures += 1
            lines.append(f"{label}: initial gain {initial:04x} gives the same beats as "
                         f"{gain & 0xFFFF:04x}, so the window cannot tell them apart")
        else:
            lines.append(f"{label}: initial gain {initial:04x} would differ from beat {split}")
    verdict = "MISMATCH" if failures else "ok"
    lines.append(f"{label}: {len(samples)} samples, {len(expected)} beats, initial gain "
                 f"{gain & 0xFFFF:04x}: {verdict}")
    return lines, failures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("run_dir")
    args = parser.parse_args()
    run_dir = Path(args.run_dir)
    print(f"check_fresh: reading {run_dir}", flush=True)
    try:
        runs = read_runs(run_dir / "fresh.txt")
        meta = read_meta(run_dir / "meta.txt")
        inputs = [(int(c, 10), int(d, 16), int(w, 16))
                  for c, d, w in read_rows(run_dir / "inputs.log", 3)]
        outputs = [(int(c, 10), int(d, 16), int(t, 16), int(u, 16))
                   for c, d, t, u in read_rows(run_dir / "outputs.log", 4)]
        resets = [int(x) for x in meta.get("reset_cycles", "").split(",") if x.strip()]
    except (OSError, ValueError, CheckError) as error:
        print(f"check_fresh: FAILED: {error}")
        return 2
    if not runs:
        print("check_fresh: FAILED: fresh.txt lists no window")
        return 1

    # End each window at the channel's next hold or the next reset
    failures = 0
    for run in runs:
        ends = [r["hold"] for r in runs if r["channel"] == run["channel"] and r["hold"] > run["resume"]]
        ends += [low for low in resets[0::2] if low > run["resume"]]
        end = min(ends, default=1 << 62)
        lines, failed = check_run(run, end, inputs, outputs)
        for line in lines:
            print(f"check_fresh: {line}", flush=True)
        failures += failed
    if failures:
        print(f"check_fresh: FAILED: {failures} of {len(runs)} windows differ from a fresh model")
        return 1
    print(f"check_fresh: PASSED: {len(runs)} windows equal to a fresh model")
    return 0


if __name__ == "__main__":
    sys.exit(main())
