#!/usr/bin/env python3
# Run planted faults against their tests

import argparse
import os
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
WAIVERS = ROOT / "dv" / "mutants" / "waivers.tsv"
EQUIVALENTS = ROOT / "dv" / "mutants" / "equivalent.tsv"
WORK = ROOT / "build" / "mutants"
COLUMNS = ["id", "file", "line", "unit", "class", "operator", "old", "new", "test"]
MAXIMUM_WAIVERS = 2


def read_rows(path, columns):
    if not path.exists():
        return []
    lines = [line for line in path.read_text().splitlines() if line and not line.startswith("#")]
    return [dict(zip(columns, line.split("\t"))) for line in lines[1:]]


# Copy the repository without its build outputs
def copy_repository(target):
    if target.exists():
        shutil.rmtree(target)
    skipped = {ROOT / "build", ROOT / ".git"}
    shutil.copytree(ROOT, target, ignore=lambda folder, names: [
        name for name in names if Path(folder) / name in skipped])


# Replace one line of the copy
def apply(row, copy):
    path = copy / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].split("//")[0].strip() != row["old"]:
        return False
    text = lines[index]
    indent = text[:len(text) - len(text.lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return True


# Run one make target in a copy and judge its results
def run_test(copy, target, limit, jobs):
    log = copy / "mutant.log"
    command = ["make", "-C", str(copy), target, f"TEST_TIMEOUT={limit}", f"JOBS={jobs}"]
    try:
        with log.open("w") as output:
            subprocess.run(command, stdout=output, stderr=subprocess.STDOUT, timeout=limit + 120)
    except subprocess.TimeoutExpired:
        return "timeout", "make did not end in time"
    verdicts = []
    for result in sorted((copy / "build").rglob("result")):
        fields = result.read_text().rstrip("\n").split("\t")
        verdicts.append(fields[0])
    if not verdicts:
        return "error", f"no test result, see {log}"
    if "FAIL" in verdicts:
        return "killed", f"{verdicts.count('FAIL')} of {len(verdicts)} runs fail"
    if "BUILD" in verdicts:
        return "build", "does not build"
    if "TIMEOUT" in verdicts:
        return "timeout", "wall-clock limit"
    if all(verdict == "PASS" for verdict in verdicts):
        return "survived", f"{len(verdicts)} runs pass"
    return "error", f"unknown verdicts {sorted(set(verdicts))}"


def main():
    parser = argparse.ArgumentParser(description="Apply each planted fault to a copy and run its test.")
    parser.add_argument("--units", required=True, help="file listing the units whose rows run")
    parser.add_argument("--ids", nargs="*", help="run only these rows")
    parser.add_argument("--timeout", type=int, default=1800, help="seconds for one test")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    arguments = parser.parse_args()

    # Select the rows of the listed units
    units_file = ROOT / arguments.units
    if not units_file.exists():
        print(f"mutants: {arguments.units} is missing")
        return 1
    units = {line.split("#")[0].strip() for line in units_file.read_text().splitlines()} - {""}
    rows = [row for row in read_rows(TABLE, COLUMNS) if row["unit"] in units]
    if arguments.ids:
        rows = [row for row in rows if row["id"] in arguments.ids]
    if not rows:
        print(f"mutants: no row selected, {arguments.units} lists {len(units)} unit(s)")
        return 1
    waivers = {row["id"]: row["reason"] for row in read_rows(WAIVERS, ["id", "reason"])}
    equivalents = {row["id"]: row["proof"] for row in read_rows(EQUIVALENTS, ["id", "proof"])}
    if len(waivers) > MAXIMUM_WAIVERS:
        print(f"mutants: {WAIVERS.name} waives {len(waivers)} rows, at most {MAXIMUM_WAIVERS} may be")
        return 1
    WORK.mkdir(parents=True, exist_ok=True)

    # Check that each test passes without a fault
    for target in sorted({row["test"] for row in rows}):
        copy = WORK / f"baseline-{target}"
        copy_repository(copy)
        verdict, reason = run_test(copy, target, arguments.timeout, arguments.jobs)
        if verdict != "survived":
            print(f"mutants: baseline {target}: {verdict}, {reason}")
            print(f"mutants: {target} does not pass without a fault, so no row can be judged")
            return 1
        print(f"mutants: baseline {target} passes, {reason}")

    # Apply and run each row
    results = []
    for row in rows:
        copy = WORK / row["id"]
        copy_repository(copy)
        if apply(row, copy):
            verdict, reason = run_test(copy, row["test"], arguments.timeout, arguments.jobs)
        else:
            verdict, reason = "gone", "line no longer holds the old text"
        if verdict == "survived" and row["id"] in equivalents:
            verdict, reason = "equivalent", f"proved by {equivalents[row['id']]}"
        elif verdict == "survived" and row["id"] in waivers:
            verdict, reason = "waived", waivers[row["id"]]
        results.append((row, verdict, reason))
        print(f"mutants: {row['id']:>3} {row['file']}:{row['line']} {row['test']}: {verdict}, {reason}")

    # Write and print the summary
    with (WORK / "results.tsv").open("w") as summary:
        summary.write("id\tfile\tline\ttest\tverdict\treason\n")
        for row, verdict, reason in results:
            summary.write(f"{row['id']}\t{row['file']}\t{row['line']}\t{row['test']}\t{verdict}\t{reason}\n")
    counts = {}
    for _, verdict, _ in results:
        counts[verdict] = counts.get(verdict, 0) + 1
    print("\nVerdict      Rows")
    for verdict in sorted(counts):
        print(f"{verdict:<12} {counts[verdict]}")
    killed = counts.get("killed", 0)
    accepted = killed + counts.get("waived", 0) + counts.get("equivalent", 0)
    print(f"{accepted} passed, {len(results) - accepted} failed")
    return 0 if accepted == len(results) else 1


if __name__ == "__main__":
    sys.exit(main())
