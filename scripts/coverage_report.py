#!/usr/bin/env python3
# Coverage report of the shipped RTL
import argparse
import collections
import re
import sys
from pathlib import Path


def read_points(path):
    points = []
    with open(path, encoding="latin-1") as data:
        for raw in data:
            if not raw.startswith("C '"):
                continue
            body, count = raw.rstrip("\n").rsplit("' ", 1)
            fields = dict(item.split("\x02", 1) for item in body[3:].split("\x01") if item)
            points.append((fields, int(count)))
    return points


def read_list(path):
    files = []
    for line in Path(path).read_text().splitlines():
        entry = line.split("//")[0].strip()
        if entry.endswith(".sv"):
            files.append(entry)
    return files


def line_numbers(fields):
    numbers = set()
    for part in fields.get("S", fields["l"]).split(","):
        first, _, last = part.partition("-")
        numbers.update(range(int(first), int(last or first) + 1))
    return numbers


def function_lines(source, name):
    # Line numbers from the header of a named function to its endfunction
    header = re.compile(r"^\s*function\b.*\b" + re.escape(name) + r"\s*\(")
    for start, line in enumerate(source, 1):
        if header.search(line):
            for end in range(start, len(source) + 1):
                if re.match(r"^\s*endfunction\b", source[end - 1]):
                    return list(range(start, end + 1))
    return []


def returning_items(source, name):
    # Case items of a named function whose statement is a return, label and statement lines
    lines = set()
    body = function_lines(source, name)
    for number in body:
        line = source[number - 1].split("//")[0]
        if re.match(r"^\s*return\b", line) and number - 1 in body \
                and source[number - 2].split("//")[0].rstrip().endswith(":"):
            lines.update((number - 1, number))
        elif re.match(r"^\s*[^\s].*:\s*return\b", line):
            lines.add(number)
    return lines


def read_exclusions(path, shipped):
    # Columns: file, kind, source text or function name, reason. The kinds line, branch and pragma
    # name one line by its text. The kind function takes a whole function, and returns the case
    # items of a function that end in a return, each as line and branch.
    exclusions = []
    faults = []
    kinds = ("line", "branch", "pragma", "function", "returns")
    for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
        if not raw.strip() or raw.startswith("#"):
            continue
        columns = [column.strip() for column in raw.split("\t") if column.strip()]
        if len(columns) != 4 or columns[1] not in kinds:
            faults.append(f"{path}:{number}: needs file, kind, source text and reason")
            continue
        file, kind, text, reason = columns
        if file not in shipped:
            faults.append(f"{path}:{number}: {file} is not shipped")
            continue
        source = Path(file).read_text().splitlines()
        if kind == "function":
            lines = set(function_lines(source, text))
        elif kind == "returns":
            lines = returning_items(source, text)
        else:
            lines = {index for index, line in enumerate(source, 1) if line.strip() == text}
        if not lines:
            faults.append(f"{path}:{number}: {text} not found in {file}")
            continue
        exclusions.append((file, kind, lines, reason))
    return exclusions, faults


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--target", type=float, required=True)
    parser.add_argument("--report", required=True)
    parser.add_argument("merged")
    args = parser.parse_args()

    output = []

    def say(text=""):
        print(text)
        output.append(text)

    faults = []
    shipped = read_list(args.list)
    if not shipped:
        faults.append(f"{args.list} names no source")
    points = read_points(args.merged)
    if not points:
        faults.append(f"{args.merged} holds no coverage point")
    exclusions, exclusion_faults = read_exclusions(args.exclusions, shipped)
    faults += exclusion_faults

    # Require a listed reason for every pragma in the shipped RTL
    for file in shipped:
        for index, line in enumerate(Path(file).read_text().splitlines(), 1):
            if "coverage_off" in line and not any(
                e[0] == file and e[1] == "pragma" and index in e[2] for e in exclusions
            ):
                faults.append(f"{file}:{index}: coverage pragma without a listed reason")

    excluded = collections.defaultdict(set)
    for file, kind, lines, _ in exclusions:
        for name in ("line", "branch") if kind in ("pragma", "function", "returns") else (kind,):
            excluded[(file, name)] |= lines

    # Merge the points of every instance by source position
    line_hit = collections.defaultdict(dict)
    branch_hit = collections.defaultdict(dict)
    cover_hit = collections.defaultdict(dict)
    for fields, count in points:
        file = fields.get("f", "")
        kind = fields.get("t", "")
        if kind == "user":
            name = fields.get("o", fields.get("l"))
            cover_hit[file][name] = cover_hit[file].get(name, False) or count > 0
            continue
        if file not in shipped:
            continue
        for number in line_numbers(fields) - excluded[(file, "line")]:
            line_hit[file][number] = line_hit[file].get(number, False) or count > 0
        # Count case items as branches as well as lines
        is_branch = kind == "branch" or fields.get("o") == "case"
        if is_branch and int(fields["l"]) not in excluded[(file, "branch")]:
            key = (fields["l"], fields.get("n"), fields.get("o"))
            branch_hit[file][key] = branch_hit[file].get(key, False) or count > 0

    # Line and branch coverage per file
    say(f"Line and branch coverage of {args.list}")
    say(f"{'File':<40} {'Lines':>11} {'%':>6} {'Branches':>11} {'%':>6}")
    totals = [0, 0, 0, 0]
    for file in shipped:
        lines = line_hit.get(file, {})
        branches = branch_hit.get(file, {})
        # Verilator puts no point on a continuous assignment or an instance
        if not lines and not branches:
            if re.search(r"^\s*(always\w*|initial|function|task)\b", Path(file).read_text(), re.M):
                faults.append(f"{file}: no coverage data, so no passing run elaborates it")
                say(f"{file:<40} {'no data':>11}")
            else:
                say(f"{file:<40} {'no statement':>11}")
            continue
        counts = [sum(lines.values()), len(lines), sum(branches.values()), len(branches)]
        totals = [a + b for a, b in zip(totals, counts)]
        say(f"{file:<40} {counts[0]:>5}/{counts[1]:<5} {percent(counts[0], counts[1]):>6.1f} "
            f"{counts[2]:>5}/{counts[3]:<5} {percent(counts[2], counts[3]):>6.1f}")
    line_percent = percent(totals[0], totals[1])
    branch_percent = percent(totals[2], totals[3])
    say(f"{'Total':<40} {totals[0]:>5}/{totals[1]:<5} {line_percent:>6.1f} "
        f"{totals[2]:>5}/{totals[3]:<5} {branch_percent:>6.1f}")

    # Exclusions
    say()
    say(f"Exclusions from {args.exclusions}")
    for file, kind, lines, reason in exclusions:
        say(f"  {file}:{','.join(str(n) for n in sorted(lines))} {kind}: {reason}")
    if not exclusions:
        say("  none")

    # Cover points of the checkers and testbenches
    say()
    say("Cover points")
    hit_total = 0
    point_total = 0
    for file in sorted(cover_hit):
        names = cover_hit[file]
        hit = sum(names.values())
        hit_total += hit
        point_total += len(names)
        missed = sorted(name for name, seen in names.items() if not seen)
        say(f"  {file:<38} {hit:>3}/{len(names):<3} hit" + (f", missed: {' '.join(missed)}" if missed else ""))
    say(f"  {'Total':<38} {hit_total:>3}/{point_total:<3} hit, {point_total - hit_total} missed")
    if not point_total:
        faults.append("no cover point was counted")

    # Judge against the target
    say()
    if line_percent < args.target:
        faults.append(f"line coverage {line_percent:.1f}% is under the target of {args.target:g}%")
    if branch_percent < args.target:
        faults.append(f"branch coverage {branch_percent:.1f}% is under the target of {args.target:g}%")
    for fault in faults:
        say(f"coverage: {fault}")
    if not faults:
        say(f"coverage: lines and branches meet the target of {args.target:g}%")
    Path(args.report).write_text("\n".join(output) + "\n")
    return 1 if faults else 0


if __name__ == "__main__":
    sys.exit(main())
