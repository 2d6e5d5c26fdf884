#!/usr/bin/env python3
# Coverage report of the shipped RTL
import argparse
import collections
import fnmatch
import re
import sys
from pathlib import Path


def read_points(path, faults):
    points = []
    with open(path, encoding="latin-1") as data:
        for number, raw in enumerate(data, 1):
            line = raw.rstrip("\n")
            if line.startswith("# SystemC::Coverage") or not line.strip():
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)", line)
            fields = None
            if match:
                try:
                    fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
                except ValueError:
                    fields = None
            if fields is None or "t" not in fields and "h" not in fields and "f" not in fields:
                faults.append(f"{path}:{number}: unparsed coverage line")
                continue
            points.append((fields, int(match.group(2))))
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


def read_ignored(path):
    # Columns: covergroup and cross, bin pattern over the crossed bins, reason
    ignored = []
    faults = []
    for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
        if not raw.strip() or raw.startswith("#"):
            continue
        columns = [column.strip() for column in raw.split("\t") if column.strip()]
        if len(columns) != 3 or columns[0].count(".") != 1:
            faults.append(f"{path}:{number}: needs covergroup.cross, bin pattern and reason")
            continue
        ignored.append({"cross": columns[0], "pattern": columns[1], "reason": columns[2], "used": 0})
    return ignored, faults


def read_known_missed(path):
    # Columns: covergroup.coverpoint.bin and the reason it is not hit yet
    known = {}
    faults = []
    if not path:
        return known, faults
    for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
        if not raw.strip() or raw.startswith("#"):
            continue
        columns = [column.strip() for column in raw.split("\t") if column.strip()]
        if len(columns) != 2 or columns[0].count(".") != 2:
            faults.append(f"{path}:{number}: needs covergroup.coverpoint.bin and reason")
            continue
        known[columns[0]] = {"reason": columns[1], "used": False}
    return known, faults


def defined_covergroups(folder):
    names = {}
    for file in sorted(Path(folder).rglob("*.sv*")):
        for line in file.read_text(encoding="latin-1").splitlines():
            match = re.match(r"\s*covergroup\s+(\w+)", line)
            if match:
                names[match.group(1)] = str(file)
    return names


def covergroup_bins(points, ignored, faults):
    # Sum each bin over instances and runs, keyed by covergroup, coverpoint or cross, and bin
    bins = collections.OrderedDict()
    for fields, count in points:
        if fields.get("t") != "covergroup":
            continue
        path = fields.get("h", "")
        parts = path.split(".")
        if len(parts) < 3:
            faults.append(f"covergroup point without a group, point and bin: {path}")
            continue
        group, point, name = parts[0], parts[1], ".".join(parts[2:])
        key = (group, point, name)
        if key not in bins:
            kind = fields.get("bin_type", "")
            reason = ""
            if kind in ("ignore", "illegal"):
                reason = f"{kind}_bins of the covergroup"
            elif fields.get("cross") == "1":
                crossed = fields.get("Cb", "")
                for entry in ignored:
                    if entry["cross"] == f"{group}.{point}" and fnmatch.fnmatchcase(crossed, entry["pattern"]):
                        entry["used"] += 1
                        kind = "ignore"
                        reason = entry["reason"]
                        break
            bins[key] = {"count": 0, "kind": kind, "reason": reason, "file": fields.get("f", "")}
        bins[key]["count"] += count
    return bins


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--target", type=float, required=True)
    parser.add_argument("--report", required=True)
    parser.add_argument("--ignored", required=True)
    parser.add_argument("--known-missed", default="", help="bins that are known not to be hit yet, with reasons")
    parser.add_argument("--testbenches", required=True)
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
    points = read_points(args.merged, faults)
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

    # Cover properties of the checkers
    say()
    say("Cover properties of the checkers, reported only")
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

    # Covergroup bins of the test plan
    ignored, ignored_faults = read_ignored(args.ignored)
    faults += ignored_faults
    bins = covergroup_bins(points, ignored, faults)
    known, known_faults = read_known_missed(args.known_missed)
    faults += known_faults
    known_total = 0
    for entry in ignored:
        if not entry["used"]:
            faults.append(f"{args.ignored}: {entry['cross']} {entry['pattern']} matches no bin")
    say()
    say("Covergroup bins (hits summed over every passing run)")
    groups = collections.OrderedDict()
    for (group, point, name), value in sorted(bins.items()):
        groups.setdefault(group, []).append((point, name, value))
    required_total = 0
    required_hit = 0
    for group, entries in groups.items():
        required = [e for e in entries if not e[2]["kind"]]
        hit = [e for e in required if e[2]["count"] > 0]
        required_total += len(required)
        required_hit += len(hit)
        say(f"  {group}: {len(hit)} of {len(required)} bins hit")
        for point, name, value in entries:
            if value["kind"]:
                state = "ignored" if value["kind"] == "ignore" else value["kind"]
                say(f"    {point}.{name:<40} {value['count']:>10}  {state}: {value['reason']}")
            else:
                entry = known.get(f"{group}.{point}.{name}")
                if entry:
                    entry["used"] = True
                if entry and not value["count"]:
                    known_total += 1
                    say(f"    {point}.{name:<40} {value['count']:>10}  MISSED, known: {entry['reason']}")
                    continue
                say(f"    {point}.{name:<40} {value['count']:>10}" + ("" if value["count"] else "  MISSED"))
                if not value["count"]:
                    faults.append(f"{group}.{point}.{name} is not hit")
                elif entry:
                    faults.append(f"{group}.{point}.{name} is hit, so it leaves {args.known_missed}")
        if not any(e[2]["count"] > 0 for e in entries):
            faults.append(f"{group} is defined but no passing run samples it")
        # An ignored cross bin that is hit shows a sampling fault or a case thought impossible
        for point, name, value in entries:
            if value["kind"] == "ignore" and value["count"] and value["reason"] != "ignore_bins of the covergroup":
                faults.append(f"{group}.{point}.{name} is listed as ignored but was hit {value['count']} times")
    for group, file in defined_covergroups(args.testbenches).items():
        if group not in groups:
            faults.append(f"{group} of {file} has no coverage data, so no passing run builds it")
    for name, entry in known.items():
        if not entry["used"]:
            faults.append(f"{args.known_missed}: {name} matches no bin")
    say(f"  Total: {required_hit} of {required_total} bins hit, {required_total - required_hit} missed, "
        f"{known_total} of them known")
    if not required_total:
        faults.append("no covergroup bin was counted")

    # Judge against the target
    say()
    if line_percent < args.target:
        faults.append(f"line coverage {line_percent:.1f}% is under the target of {args.target:g}%")
    if branch_percent < args.target:
        faults.append(f"branch coverage {branch_percent:.1f}% is under the target of {args.target:g}%")
    for fault in faults:
        say(f"coverage: {fault}")
    if not faults:
        say(f"coverage: lines and branches meet the target of {args.target:g}%, every covergroup bin is hit"
            + (f" except {known_total} known misses" if known_total else ""))
    Path(args.report).write_text("\n".join(output) + "\n")
    return 1 if faults else 0


if __name__ == "__main__":
    sys.exit(main())
