#!/usr/bin/env python3
# One channel of two runs compared
import sys
from pathlib import Path


def beats(run_dir, channel):
    lines = (Path(run_dir) / "outputs.log").read_text().split("\n")
    return [line.split()[1:] for line in lines if line.strip() and int(line.split()[1], 16) == channel]


def main():
    channel = int(sys.argv[1])
    first = beats(sys.argv[2], channel)
    second = beats(sys.argv[3], channel)
    print(f"channel {channel}: {len(first)} beats in {sys.argv[2]}, {len(second)} in {sys.argv[3]}", flush=True)
    failed = False
    if not first:
        print("no beat of the channel to compare")
        failed = True
    for index, (a, b) in enumerate(zip(first, second)):
        if a != b:
            print(f"beat {index} differs: {' '.join(a)} against {' '.join(b)}")
            failed = True
            break
    if len(first) != len(second):
        print("the runs give different numbers of beats")
        failed = True
    print("TEST FAILED" if failed else "TEST PASSED")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
