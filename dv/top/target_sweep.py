# Decisions and phase lock per mode and power target over the runs of a sweep
import re
import sys

SUMMARY = re.compile(r"target summary: channel (\d+) (\S+) target (-?\d+) offset \S+, "
                     r"frame lock in frame (-?\d+), (\d+) frames judged from frame (-?\d+), "
                     r"(\d+) wrong, (\d+) unmatched, first phase lock in frame (-?\d+)")
CHANNEL_ERROR = re.compile(r"ERROR: cycle \d+: channel (\d+)[ :]")


def main(run_dirs):
    groups = {}
    compared = 0
    for run_dir in run_dirs:
        try:
            text = open(f"{run_dir}/simulation.log").read()
        except OSError as error:
            print(f"target_sweep: FAILED: {error}")
            return 1
        found = SUMMARY.findall(text)
        if not found:
            print(f"target_sweep: FAILED: {run_dir} has no channel summary")
            return 1
        if "further ones are counted only" in text:
            print(f"target_sweep: FAILED: {run_dir} shows only part of its errors")
            return 1
        compared += int("compare: PASSED" in text)
        failed = set(int(c) for c in CHANNEL_ERROR.findall(text))

        # Judge each channel by its summary and by any error that names it
        for channel, mode, target, locked, judged, first, wrong, unmatched, phase in found:
            right = int(wrong) == 0 and int(unmatched) == 0 and int(channel) not in failed
            delay = int(phase) - int(locked) if int(phase) >= 0 else None
            groups.setdefault((mode, int(target)), []).append((right, delay))
        print(f"target_sweep: {run_dir}: {len(found)} channels, "
              f"{len(failed)} with errors of their own")

    # Print one line per mode and target
    wrong_channels = 0
    for (mode, target), channels in sorted(groups.items()):
        right = sum(1 for r, _ in channels if r)
        wrong_channels += len(channels) - right
        delays = sorted(d for _, d in channels if d is not None)
        never = len(channels) - len(delays)
        if delays:
            lock = (f"first phase lock {delays[len(delays) // 2]} frames after frame lock at the "
                    f"median, {delays[0]} to {delays[-1]}, {never} never")
        else:
            lock = "no phase lock on any of them"
        print(f"target_sweep: {mode} target {target}: {right} of {len(channels)} channels decided "
              f"every frame right from the third; {lock}")
    print(f"target_sweep: {compared} of {len(run_dirs)} runs bit-exact with the model, "
          f"{wrong_channels} channels with a frame decided wrong")
    return 1 if wrong_channels or compared != len(run_dirs) else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
