# Lock time after the handoff over the runs of a sweep
import re
import sys

SUMMARY = re.compile(r"handoff summary: channel (\d+) offset (\S+), handoff frame (-?\d+), "
                     r"first phase lock in frame (-?\d+) \((-?\d+) frames after the handoff\), "
                     r"(\d+) frames lost after the handoff")
LOST_LOCK = re.compile(r"ERROR: cycle \d+: channel (\d+): phase lock lost after frame")


def main(run_dirs):
    delays = []
    lost_frames = []
    never = 0
    lost_lock = 0
    failed_runs = 0
    for run_dir in run_dirs:
        try:
            text = open(f"{run_dir}/simulation.log").read()
        except OSError as error:
            print(f"handoff_sweep: FAILED: {error}")
            return 1
        found = SUMMARY.findall(text)
        if not found:
            print(f"handoff_sweep: FAILED: {run_dir} has no channel summary")
            return 1
        for _, _, _, locked, delay, lost in found:
            if int(locked) < 0:
                never += 1
            else:
                delays.append(int(delay))
            lost_frames.append(int(lost))
        lost_lock += len(set(LOST_LOCK.findall(text)))
        failed_runs += int("TEST FAILED" in text)
        print(f"handoff_sweep: {run_dir}: {len(found)} channels")
    delays.sort()
    count = len(delays) + never
    print(f"handoff_sweep: {count} channels in {len(run_dirs)} runs, {never} never locked")
    if delays:
        median = delays[len(delays) // 2]
        tail = delays[min(len(delays) - 1, (9 * len(delays)) // 10)]
        print(f"handoff_sweep: frames from the handoff to phase lock: median {median}, "
              f"90th percentile {tail}, largest {delays[-1]}")
        histogram = {d: delays.count(d) for d in sorted(set(delays))}
        print("handoff_sweep: frames:channels " + " ".join(f"{d}:{n}" for d, n in histogram.items()))
    print(f"handoff_sweep: {sum(lost_frames)} frames lost after the handoff in all, at most "
          f"{max(lost_frames)} on a channel; {lost_lock} channels lost their first phase lock; "
          f"{failed_runs} runs failed a check of their own")
    return 1 if never else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
