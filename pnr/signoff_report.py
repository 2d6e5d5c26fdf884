#!/usr/bin/env python3
"""Layout and equivalence sign-off report."""

import argparse
import math
import sys
from pathlib import Path

LAYOUT_KEYS = (
    "setup_slack_WC",
    "hold_slack_WC",
    "setup_slack_BC",
    "hold_slack_BC",
    "ports_without_delays",
    "wiring_faults",
    "route_violations",
)
SLACK_KEYS = LAYOUT_KEYS[:4]
COUNT_KEYS = LAYOUT_KEYS[4:]
# The timer gives a slack of 1e30 or more where no path reaches a check
UNTIMED_SLACK = 1e29
EQUIVALENCE_KEYS = ("equivalence", "equivalence_seconds")


def read_figures(path, keys, faults):
    """Read 'name value' lines, refusing missing files, unknown names and repeats."""
    if not path.is_file():
        faults.append(f"{path} is missing")
        return {}
    figures = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if not words:
            continue
        if len(words) != 2 or words[0] not in keys or words[0] in figures:
            faults.append(f"{path}:{number} cannot be read: {line!r}")
            continue
        figures[words[0]] = words[1]
    for key in keys:
        if key not in figures:
            faults.append(f"{path} has no {key}")
    return figures


def number(figures, key, kind, faults):
    """Convert one figure, counting a bad value as a fault."""
    try:
        return kind(figures[key])
    except (KeyError, ValueError):
        if key in figures:
            faults.append(f"{key} is not a number: {figures[key]!r}")
        return None


def judge(folder):
    """Return the figures of one layout and the faults found in them."""
    faults = []
    layout = read_figures(folder / "signoff.txt", LAYOUT_KEYS, faults)
    row = {"top": folder.name}
    for key in SLACK_KEYS:
        value = number(layout, key, float, faults)
        row[key] = value
        if value is None:
            continue
        if not math.isfinite(value) or abs(value) >= UNTIMED_SLACK:
            faults.append(f"{key} is {layout[key]}, which no timed path gives")
        elif value < 0:
            faults.append(f"{key} is negative ({value:.1f} ps)")
    for key in COUNT_KEYS:
        value = number(layout, key, int, faults)
        row[key] = value
        if value is not None and value != 0:
            faults.append(f"{key} is {value}")
    # Require every proof that the run lists
    steps_file = folder / "equivalence" / "steps.txt"
    steps = steps_file.read_text().split() if steps_file.is_file() else []
    if not steps:
        faults.append(f"{steps_file} is missing or lists no proof")
    proved = 0
    seconds = 0
    for step in steps:
        proof = read_figures(folder / "equivalence" / step / "equivalence.txt",
                             EQUIVALENCE_KEYS, faults)
        seconds += number(proof, "equivalence_seconds", int, faults) or 0
        verdict = proof.get("equivalence")
        if verdict == "proved":
            proved += 1
        elif verdict is not None:
            faults.append(f"the proof of {step} ends as {verdict}")
    row["equivalence"] = f"{proved} of {len(steps)} proved" if steps else None
    row["seconds"] = seconds if steps else None
    return row, faults


def cell(value, width):
    text = "-" if value is None else (f"{value:,.1f}" if isinstance(value, float) else str(value))
    return text.rjust(width)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folders", nargs="+", type=Path, help="layout folders, one a top")
    parser.add_argument("--quiet", action="store_true", help="print one verdict line a top")
    arguments = parser.parse_args()

    # Print the figures of every top
    header = ("Top", "Setup WC", "Hold WC", "Setup BC", "Hold BC", "Bare ports", "Opens",
              "Violations", "Equivalence")
    widths = (22, 9, 8, 9, 8, 10, 6, 10, 26)
    if not arguments.quiet:
        print("\nLayout sign-off (slack in ps, clock uncertainty included)")
        print(" ".join(h.ljust(w) if i == 0 else h.rjust(w)
                       for i, (h, w) in enumerate(zip(header, widths))))
    failed = 0
    for folder in arguments.folders:
        row, faults = judge(folder)
        proof = row["equivalence"] or "-"
        if row["seconds"] is not None:
            proof = f"{proof} {row['seconds']} s"
        values = [row[key] for key in LAYOUT_KEYS] + [proof]
        if arguments.quiet:
            summary = " ".join(f"{key} {cell(row[key], 0)}" for key in LAYOUT_KEYS)
            verdict = "FAIL" if faults else "PASS"
            print(f"{verdict}: {summary} equivalence {proof}"
                  + (f"; {'; '.join(faults)}" if faults else ""))
        else:
            print(row["top"].ljust(widths[0]) + " "
                  + " ".join(cell(v, w) for v, w in zip(values, widths[1:])))
            for fault in faults:
                print(f"    {fault}")
        failed += bool(faults)

    # Give the verdict
    if not arguments.quiet:
        if failed:
            print(f"signoff: {failed} of {len(arguments.folders)} tops fail")
        else:
            print(f"signoff: all {len(arguments.folders)} tops pass")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
