#!/usr/bin/env python3
# One channel of two runs compared
import argparse
import sys
from pathlib import Path


def beats(run_dir, channel):
    lines = (Path(run_dir) / "outputs.log").read_text().split("\n")
    return [line.split()[1:] for line in lines if line.strip() and int(line.split()[1], 16) == channel]


def registers(run_dir, channel):
    """Registers read once idle, name and value, as the run logged them."""
    path = Path(run_dir) / "registers.log"
    values = {}
    for line in path.read_text().split("\n"):
        words = line.split()
        if not words or words[0].startswith("#"):
            continue
        if len(words) < 4:
            raise ValueError(f"{path}: cannot read the line '{line}'")
        if int(words[2]) == channel:
            values[words[1]] = words[3]
    return values


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("channel", type=int)
    parser.add_argument("first")
    parser.add_argument("second")
    parser.add_argument("--registers", action="store_true",
                        help="also compare the channel's registers read once idle")
    args = parser.parse_args()
    channel = args.channel
    first = beats(args.first, channel)
    second = beats(args.second, channel)
    print(f"channel {channel}: {len(first)} beats in {args.first}, {len(second)} in {args.second}", flush=True)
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

    # Compare the registers of the channel where asked
    if args.registers:
        try:
            first_values = registers(args.first, channel)
            second_values = registers(args.second, channel)
        except (OSError, ValueError) as error:
            print(f"cannot compare the registers: {error}")
            first_values = second_values = {}
            failed = True
        if not first_values and not failed:
            print("no register of the channel to compare")
            failed = True
        for name in sorted(set(first_values) | set(second_values)):
            a = first_values.get(name, "missing")
            b = second_values.get(name, "missing")
            print(f"register {name}: {a} against {b}{'' if a == b else ', DIFFERENT'}")
            failed |= a != b
    print("TEST FAILED" if failed else "TEST PASSED")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
