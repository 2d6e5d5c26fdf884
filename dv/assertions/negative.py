#!/usr/bin/env python3
# Run the negative assertion tests in both simulators

import argparse
import re
import shutil
import subprocess
import sys
import threading
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "assertions" / "negative.tsv"
WORK = ROOT / "build" / "assertions"
COLUMNS = ["id", "file", "old", "new", "test", "property"]
TOKEN = "NEGATIVE_FAULT"
SIMULATORS = ["simulator", "verilator"]
print_lock = threading.Lock()


def report(text):
    with print_lock:
        print(text, flush=True)


def read_rows():
    lines = [line for line in TABLE.read_text().splitlines() if line and not line.startswith("#")]
    rows = [dict(zip(COLUMNS, line.split("\t"))) for line in lines[1:]]
    for row in rows:
        if len(row) != len(COLUMNS):
            sys.exit(f"negative: row {row.get('id')} does not have {len(COLUMNS)} columns")
    return rows


# Split a test into its suite, name, seed and plusargs
def parse_test(text):
    words = text.split()
    parts = words[0].split("/")
    return {"suite": parts[0], "name": parts[1], "seed": parts[2] if len(parts) > 2 else "1",
            "args": " ".join(words[1:])}


def group_of(row):
    test = parse_test(row["test"])
    return "top" if test["suite"] == "top" else test["name"]


# Make targets of one test in one simulator, with the build that a run may reuse
def targets(test, simulator):
    if test["suite"] == "top":
        if simulator == "simulator":
            return None, f"build/top/{test['name']}/result", f"build/top/{test['name']}/simulation.log"
        return ("build/top-verilator/build.log", f"build/top-verilator/{test['name']}/result",
                f"build/top-verilator/{test['name']}/simulation.log")
    base = f"unit/{test['name']}"
    if simulator == "simulator":
        folder = f"build/test/{base}/{test['seed']}"
        return None, f"{folder}/result", f"{folder}/simulation.log"
    folder = f"build/verilator/{base}/{test['seed']}"
    return f"build/verilator/{base}/build.log", f"{folder}/result", f"{folder}/simulation.log"


# Copy the repository and plant every fault of the group behind its own plusarg
def prepare(group, rows, simulator):
    copy = WORK / f"{group}.{simulator}"
    if copy.exists():
        shutil.rmtree(copy)
    skipped = {ROOT / "build", ROOT / ".git"}
    shutil.copytree(ROOT, copy, ignore=lambda folder, names: [
        name for name in names if Path(folder) / name in skipped])
    problems = {}
    for row in rows:
        path = copy / row["file"]
        text = path.read_text() if path.exists() else ""
        original = (ROOT / row["file"]).read_text() if (ROOT / row["file"]).exists() else ""
        if original.count(row["old"]) != 1:
            problems[row["id"]] = f"old text found {original.count(row['old'])} times"
            continue
        if text.count(row["old"]) != 1:
            problems[row["id"]] = "old text taken by another fault of the group"
            continue
        new = row["new"].replace(TOKEN, f'($test$plusargs("negative_{row["id"]}") != 0)')
        path.write_text(text.replace(row["old"], new))
    return copy, problems


def make(copy, arguments, limit):
    command = ["make", "-C", str(copy), f"TEST_TIMEOUT={limit}", "JOBS=1"] + arguments
    with (copy / "make.log").open("a") as output:
        subprocess.run(command, stdout=output, stderr=subprocess.STDOUT)


# Run one test in one simulator and return its verdict and log
def run(copy, test, simulator, plusargs, label, limit, built):
    build, result, log = targets(test, simulator)
    arguments = []
    if build is not None:
        if build not in built:
            report(f"build    {copy.name}")
            make(copy, [build], limit)
            built.add(build)
        arguments += ["-o", build]
    keep_going = " $(VERILATOR_KEEP_GOING)" if simulator == "verilator" else ""
    run_args = " ".join(part for part in [plusargs, test["args"]] if part) + keep_going
    result_path = copy / result
    result_path.unlink(missing_ok=True)
    make(copy, arguments + [result, f"RUN_ARGS={run_args}"], limit)
    verdict = result_path.read_text().split("\t")[0] if result_path.exists() else "MISSING"
    log_path = copy / log
    keep = WORK / "logs" / f"{label}.{simulator}.log"
    keep.parent.mkdir(parents=True, exist_ok=True)
    text = log_path.read_text(errors="replace") if log_path.exists() else ""
    keep.write_text(text)
    return verdict, text, keep


def fired(text, name):
    return re.search(rf"\.{re.escape(name)}(?![A-Za-z0-9_])", text) is not None


# Run a group in one simulator: a clean run of each test, then every fault
def run_group(group, rows, copy, problems, simulator, limit, results):
    built = set()
    tests = sorted({row["test"] for row in rows})
    clean = {}
    for test_text in tests:
        test = parse_test(test_text)
        label = f"clean.{group}.{re.sub(r'[^A-Za-z0-9]+', '_', test_text).strip('_')}"
        verdict, text, keep = run(copy, test, simulator, "", label, limit, built)
        names = [name for row in rows if row["test"] == test_text for name in row["property"].split()]
        early = sorted({name for name in names if fired(text, name)})
        clean[test_text] = verdict == "PASS" and not early
        state = "PASS" if clean[test_text] else "FAIL"
        report(f"{state:8} clean {test_text:40} {simulator:9} {verdict}"
               + (f", fires {' '.join(early)}" if early else "") + f"  {keep.relative_to(ROOT)}")
    for row in rows:
        if row["id"] in problems:
            results[(row["id"], simulator)] = ("FAIL", problems[row["id"]])
            report(f"FAIL     {row['id']:40} {simulator:9} {problems[row['id']]}")
            continue
        test = parse_test(row["test"])
        verdict, text, keep = run(copy, test, simulator, f"+negative_{row['id']}", row["id"],
                                  limit, built)
        if verdict in ("BUILD", "TIMEOUT", "MISSING"):
            outcome = ("FAIL", f"{verdict.lower()}, not judged")
        elif not clean[row["test"]]:
            outcome = ("FAIL", "clean run of the test fails")
        else:
            silent = [name for name in row["property"].split() if not fired(text, name)]
            if silent:
                outcome = ("FAIL", f"{' '.join(silent)} does not fire, test {verdict}")
            else:
                outcome = ("PASS", f"{row['property']} fires, test {verdict}")
        results[(row["id"], simulator)] = outcome
        report(f"{outcome[0]:8} {row['id']:40} {simulator:9} {outcome[1]}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--only", nargs="*", help="row ids to run")
    parser.add_argument("--simulators", nargs="*", default=SIMULATORS, choices=SIMULATORS)
    parser.add_argument("--limit", type=int, default=600, help="wall-clock limit of one run")
    options = parser.parse_args()

    rows = read_rows()
    if options.only:
        rows = [row for row in rows if row["id"] in options.only]
    if not rows:
        sys.exit("negative: no row to run")
    groups = {}
    for row in rows:
        groups.setdefault(group_of(row), []).append(row)

    report(f"negative: {len(rows)} faults in {len(groups)} copies, {' and '.join(options.simulators)}")
    results = {}
    prepared = {(group, simulator): prepare(group, members, simulator)
                for group, members in groups.items() for simulator in options.simulators}
    with ThreadPoolExecutor(max_workers=len(prepared)) as pool:
        jobs = [pool.submit(run_group, group, members, *prepared[(group, simulator)],
                            simulator, options.limit, results)
                for group, members in groups.items() for simulator in options.simulators]
        for job in jobs:
            job.result()

    summary = WORK / "summary.tsv"
    failures = 0
    with summary.open("w") as output:
        output.write("id\tproperty\t" + "\t".join(options.simulators) + "\n")
        for row in rows:
            cells = [results.get((row["id"], s), ("FAIL", "not run")) for s in options.simulators]
            failures += sum(cell[0] != "PASS" for cell in cells)
            output.write(f"{row['id']}\t{row['property']}\t"
                         + "\t".join(f"{cell[0]} {cell[1]}" for cell in cells) + "\n")
    passed = len(rows) * len(options.simulators) - failures
    report(f"negative: {passed} of {len(rows) * len(options.simulators)} runs show their "
           f"assertion, summary in {summary.relative_to(ROOT)}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
