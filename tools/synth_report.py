#!/usr/bin/env python3
# Synthesis figures and targets

import argparse
import re
import sys
from pathlib import Path

PERIOD_PS = 2500
MULTIPLIER_LIMIT = 24
MULTIPLIER_WIDTH_LIMIT = 16
CONTEXT_BITS_LIMIT = 640
PER_CHANNEL_FLOPS_LIMIT = 8192
REGISTER_CELL = re.compile(r"^\s*((?:ASYNC_)?DFF\w*_ASAP7\w*)\s+\\?(\S+)\s*\(", re.MULTILINE)
NEAR_SLACK_PS = 100
PATHS_SHOWN = 5


class Missing(Exception):
    pass


def read(path):
    if not path.is_file():
        raise Missing(f"{path} is missing")
    return path.read_text()


def find(pattern, text, where):
    match = re.search(pattern, text, re.MULTILINE)
    if not match:
        raise Missing(f"{where} has no line that matches '{pattern}'")
    return match


# Read the figures of one synthesis run
def read_synthesis(folder):
    log = read(folder / "synth.log")
    headline = find(r"\[FLOW-040\] (\d+) cells, (\d+) of them registers, area ([\d.]+); "
                    r"the clock of (\d+) ps is (met|missed) (?:with|by) (-?\d+) ps", log,
                    folder / "synth.log")
    spare = re.search(r"\[FLOW-041\].*?some (\d+) ps to spare", log)
    slack = int(headline.group(6))
    if headline.group(5) == "missed":
        slack = -abs(slack)

    # Count the macros in the flat cell report
    cells = read(folder / "cells.txt")
    find(r"^\s*\d+\s+[\d.]+\s+cells$", cells, folder / "cells.txt")
    macros = {}
    for count, name in re.findall(r"^\s*(\d+)\s+[\d.]+\s+(fake\w+)$", cells, re.MULTILINE):
        macros[name] = macros.get(name, 0) + int(count)

    # List the latest paths of the layout estimate
    estimate = read(folder / "estimate.txt")
    paths = []
    blocks = re.split(r"^(?=Path from )", estimate, flags=re.MULTILINE)
    for block in blocks:
        head = re.match(r"Path from (\S+) to (\S+): starts at [\d.]+, arrives at [\d.]+, "
                        r"is needed at [\d.]+, slack (-?[\d.]+)", block)
        if head:
            rows = re.findall(r"^\s+[\d.]+\s+[\d.]+\s+[\d.]+\s+\d+\s+\S+ \(", block, re.MULTILINE)
            levels = max(len(rows) - 1, 0)
            paths.append((float(head.group(3)), head.group(1), head.group(2), levels))
    if not paths:
        raise Missing(f"{folder / 'estimate.txt'} lists no path")
    paths.sort()

    # Read the slack before repair
    results = read(folder / "results.txt")
    raw = find(r"^worst slack (\S+)", results, folder / "results.txt").group(1)

    return {
        "cells": int(headline.group(1)),
        "registers": int(headline.group(2)),
        "area": float(headline.group(3)),
        "period": int(headline.group(4)),
        "slack": slack,
        "spare": int(spare.group(1)) if spare else None,
        "raw_slack": raw,
        "macros": macros,
        "paths": paths,
    }


# Read the multipliers of Yosys stat and their cells
def read_multipliers(folder):
    stat = read(folder / "multipliers_stat.txt")
    find(r"^\s*\d+\s+cells$", stat, folder / "multipliers_stat.txt")
    stat_count = sum(int(n) for n in re.findall(r"^\s*(\d+)\s+\$mul_\d+$", stat, re.MULTILINE))
    dump = read(folder / "multipliers.txt")
    multipliers = []
    current_source = "unknown"
    for line in dump.splitlines():
        line = line.strip()
        source = re.match(r'attribute \\src "([^"|]+)', line)
        if source:
            current_source = source.group(1)
        if re.match(r"cell \$mul ", line):
            multipliers.append({"source": current_source})
            current_source = "unknown"
        width = re.match(r"parameter \\(A|B)_WIDTH (\d+)", line)
        if width and multipliers:
            multipliers[-1][width.group(1)] = int(width.group(2))
    for entry in multipliers:
        if "A" not in entry or "B" not in entry:
            raise Missing(f"{folder / 'multipliers.txt'} has a multiplier without widths")
        file_name = entry["source"].split(":")[0]
        entry["module"] = Path(file_name).stem if file_name != "unknown" else "unknown"
        entry["line"] = entry["source"].split(":")[1].split(".")[0] if ":" in entry["source"] else "?"
    if stat_count != len(multipliers):
        raise Missing(f"Yosys stat counts {stat_count} multipliers but its dump lists {len(multipliers)}")
    return multipliers


# Count the registers of the per-channel flop arrays named in the design's list
def read_per_channel_flops(folder, top, list_path, registers):
    listing = []
    for number, line in enumerate(read(list_path).splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if len(fields) != 2:
            raise Missing(f"{list_path}:{number} is not a pattern and a reason separated by a tab")
        listing.append((re.compile(fields[0]), fields[0], fields[1]))
    names = [match.group(2) for match in REGISTER_CELL.finditer(read(folder / f"{top}.v"))]
    if len(names) != registers:
        raise Missing(f"{folder / (top + '.v')} holds {len(names)} registers, the log {registers}")
    counts = {pattern: 0 for _, pattern, _ in listing}
    for name in names:
        for expression, pattern, _ in listing:
            if expression.search(name):
                counts[pattern] += 1
                break
    stale = [pattern for pattern, count in counts.items() if count == 0]
    if stale:
        raise Missing(f"{list_path} names arrays that the netlist lacks: {', '.join(stale)}")
    return [(pattern, reason, counts[pattern]) for _, pattern, reason in listing]


def read_context_bits(path):
    text = read(path)
    return int(find(r"context_bits = (\d+)", text, path).group(1))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--whole", action="store_true")
    parser.add_argument("--per-channel", type=Path)
    parser.add_argument("folder", type=Path)
    parser.add_argument("tops", nargs="+")
    arguments = parser.parse_args()

    lines = []
    failures = []

    def say(text=""):
        lines.append(text)
        print(text)

    # Collect every section first
    figures = {}
    try:
        for top in arguments.tops:
            figures[top] = read_synthesis(arguments.folder / top / "synthesis")
            figures[top]["multipliers"] = read_multipliers(arguments.folder / top / "multipliers")
        context_bits = read_context_bits(arguments.folder / "context_bits.txt")
        per_channel = None
        if arguments.per_channel:
            top = arguments.tops[0]
            per_channel = read_per_channel_flops(arguments.folder / top / "synthesis", top,
                                                 arguments.per_channel, figures[top]["registers"])
    except Missing as error:
        print(f"synth: report section missing: {error}")
        return 1

    scope = "whole design" if arguments.whole else "unit tops"
    say(f"Synthesis at the ASAP7 slow corner (SS, RVT), {scope}, clock {PERIOD_PS} ps")
    say()
    say(f"{'Top':<20} {'Cells':>8} {'Registers':>9} {'Area um2':>10} {'Slack ps':>8} "
        f"{'Spare ps':>8} {'Raw ps':>9} {'Mults':>5}")
    for top, item in figures.items():
        spare = str(item["spare"]) if item["spare"] is not None else "none"
        say(f"{top:<20} {item['cells']:>8} {item['registers']:>9} {item['area']:>10.1f} "
            f"{item['slack']:>8} {spare:>8} {float(item['raw_slack']):>9.1f} "
            f"{len(item['multipliers']):>5}")
        if item["period"] != PERIOD_PS:
            failures.append(f"{top} was built for {item['period']} ps, not {PERIOD_PS} ps")
        if item["slack"] < 0:
            failures.append(f"{top} misses the clock by {-item['slack']} ps")
    say()
    say("Slack is the layout estimate of synthesis, which spends spare time on area.")
    say("Spare is its guess of the slack of a build for speed (none: the clock is not loose).")
    say("Raw is the worst slack of the netlist by ideal clocks and fan-out wires, before repair.")

    # List the macros
    say()
    say("Macros")
    for top, item in figures.items():
        used = ", ".join(f"{count} {name}" for name, count in sorted(item["macros"].items()))
        say(f"  {top}: {used or 'none'}")

    # List the latest paths
    say()
    say("Latest paths (layout estimate; levels are cells after the start)")
    for top, item in figures.items():
        for slack, start, end, levels in item["paths"][:PATHS_SHOWN]:
            mark = "  near" if slack < NEAR_SLACK_PS else ""
            say(f"  {top}: {slack:8.1f} ps {levels:3d} levels {start} -> {end}{mark}")

    # List every multiplier
    say()
    total = 0
    say("Multipliers (Yosys stat after width reduction)")
    for top, item in figures.items():
        for entry in item["multipliers"]:
            say(f"  {top}: {entry['A']}x{entry['B']} in {entry['module']} line {entry['line']}")
            if max(entry["A"], entry["B"]) > MULTIPLIER_WIDTH_LIMIT:
                failures.append(f"{top}: the {entry['A']}x{entry['B']} multiplier in "
                                f"{entry['module']} line {entry['line']} is wider than "
                                f"{MULTIPLIER_WIDTH_LIMIT}x{MULTIPLIER_WIDTH_LIMIT}")
        total += len(item["multipliers"])
    if arguments.whole:
        say(f"  total {total} of at most {MULTIPLIER_LIMIT}")
        if total > MULTIPLIER_LIMIT:
            failures.append(f"{total} multipliers exceed the limit of {MULTIPLIER_LIMIT}")
    else:
        say(f"  sum over the unit tops {total}; the limit of {MULTIPLIER_LIMIT} holds for the "
            f"whole design, which these runs do not measure")

    # Compare the context width
    say()
    over = context_bits - CONTEXT_BITS_LIMIT
    verdict = f"missed by {over}" if over > 0 else "met"
    say(f"Context bits per channel: {context_bits} of at most {CONTEXT_BITS_LIMIT}, {verdict}")
    if over > 0:
        failures.append(f"{context_bits} context bits per channel exceed {CONTEXT_BITS_LIMIT}")

    # Count the per-channel flop arrays
    if per_channel is not None:
        say()
        say("Per-channel flop arrays outside the RAM macros")
        for pattern, reason, count in per_channel:
            say(f"  {count:>6}  {pattern}  ({reason})")
        total = sum(count for _, _, count in per_channel)
        say(f"  total {total} of at most {PER_CHANNEL_FLOPS_LIMIT}")
        if total > PER_CHANNEL_FLOPS_LIMIT:
            failures.append(f"{total} per-channel flops exceed {PER_CHANNEL_FLOPS_LIMIT}")

    say()
    for failure in failures:
        say(f"synth: target missed: {failure}")
    if not failures:
        say("synth: every target is met")
    (arguments.folder / "report.txt").write_text("\n".join(lines) + "\n")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
