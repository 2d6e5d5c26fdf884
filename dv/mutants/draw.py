#!/usr/bin/env python3
# Draw lines for planted faults

import argparse
import hashlib
import random
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
COLUMNS = ["id", "file", "line", "unit", "class", "operator", "old", "new", "test"]
HEADER = (
    "# Deliberate test bugs. Each row is applied by dv/mutants/run.py to a copy of the\n"
    "# repository under build/mutants/<id>/, never to the product. Rows are only added.\n"
)

SKIPPED_STARTS = (
    "module", "endmodule", "import", "input", "output", "inout", "logic", "wire",
    "reg", "localparam", "parameter", "typedef", "function", "endfunction", "task",
    "endtask", "generate", "endgenerate", "genvar", "always", "begin", "end",
    "$error", "$fatal", "$warning", "$info", "$display",
    "else", "default:", "case", "unique", "priority", "endcase", "`", ")", "(",
    "assert", "assume", "cover", "property", "endproperty", "package", "endpackage",
    "int ", "integer", "bit ", "byte", "shortint", "longint", "automatic", "static",
)
CONTROL_NAMES = re.compile(
    r"valid|ready|enable|_en\b|write|read|state|lock|count|mode|restart|drain|clear|pending"
    r"|full|empty|stall|grant|request|start|done|busy", re.I)
CONDITION = re.compile(r"\bif\s*\(|\?|==|!=|&&|\|\||^\s*[\w'.]+\s*:")
ASSIGNED = re.compile(r"^\s*(?:assign\s+)?([\w.\[\]]+)\s*(?:<=|=)(?!=)")
RESET_BRANCH = re.compile(r"\bif\s*\(\s*!\s*\w*rst\w*\s*\)")
CONSTANT = re.compile(r"(\d+)'([dh])([0-9a-fA-F_]+)|(?<![\w'$])(\d+)(?![\w'])")


# Find the matching parenthesis
def closing(text, start):
    depth = 0
    for index in range(start, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return index
    return -1


# Operators in a fixed order
def invert_condition(code, previous):
    match = re.search(r"\bif\s*\(", code)
    if not match:
        return None
    end = closing(code, match.end() - 1)
    if end < 0:
        return None
    condition = code[match.end():end]
    return code[:match.end()] + "!(" + condition + ")" + code[end:]


def swap_equality(code, previous):
    match = re.search(r"(?<![=!<>])(==|!=)(?!=)", code)
    if not match:
        return None
    swapped = "!=" if match.group(1) == "==" else "=="
    return code[:match.start()] + swapped + code[match.end():]


def swap_logic(code, previous):
    match = re.search(r"&&|\|\|", code)
    if not match:
        return None
    swapped = "||" if match.group(0) == "&&" else "&&"
    return code[:match.start()] + swapped + code[match.end():]


def add_to_subtract(code, previous):
    match = re.search(r" ([+-]) ", code)
    if not match:
        return None
    swapped = "-" if match.group(1) == "+" else "+"
    return code[:match.start()] + " " + swapped + " " + code[match.end():]


def off_by_one(code, previous):
    for match in CONSTANT.finditer(code):
        inside_select = code[:match.start()].count("[") > code[:match.start()].count("]")
        if inside_select:
            continue
        if match.group(1):
            base = 10 if match.group(2) == "d" else 16
            value = int(match.group(3).replace("_", ""), base) + 1
            digits = str(value) if base == 10 else format(value, "x")
            if value >= 1 << int(match.group(1)):
                continue
            text = f"{match.group(1)}'{match.group(2)}{digits}"
        else:
            text = str(int(match.group(4)) + 1)
        return code[:match.start()] + text + code[match.end():]
    return None


def stuck_enable(code, previous):
    match = re.search(r"\bif\s*\(", code)
    if match:
        end = closing(code, match.end() - 1)
        condition = code[match.end():end] if end > 0 else ""
        if end > 0 and CONTROL_NAMES.search(condition) and "rst" not in condition:
            return code[:match.end()] + "1'b1" + code[end:]
        return None
    assigned = ASSIGNED.match(code)
    if assigned and re.search(r"enable|valid", assigned.group(1)) and code.rstrip().endswith(";"):
        operator_end = code.index("=", assigned.end() - 1) + 1
        return code[:operator_end] + " 1'b1;"
    return None


def swap_mux_arms(code, previous):
    if code.count("?") != 1 or code.count(":") != 1:
        return None
    match = re.search(r"\?\s*([^:;]+?)\s*:\s*([^;]+?)\s*;", code)
    if not match:
        return None
    return code[:match.start()] + f"? {match.group(2)} : {match.group(1)};" + code[match.end():]


def drop_reset_value(code, previous):
    if not RESET_BRANCH.search(previous) or "<=" not in code or not code.rstrip().endswith(";"):
        return None
    indent = code[:len(code) - len(code.lstrip())]
    return indent + ";"


OPERATORS = [
    ("invert-condition", invert_condition),
    ("swap-equality", swap_equality),
    ("swap-logic", swap_logic),
    ("add-to-subtract", add_to_subtract),
    ("off-by-one", off_by_one),
    ("stuck-enable", stuck_enable),
    ("swap-mux-arms", swap_mux_arms),
    ("drop-reset-value", drop_reset_value),
]


# Read the shipped file list
def shipped_files(file_list):
    files = []
    for word in file_list.read_text().split():
        if word.startswith("//") or word.startswith("#"):
            continue
        if word.endswith(".f"):
            files += shipped_files(ROOT / word)
        elif word.endswith(".sv") or word.endswith(".v"):
            files.append(word)
    return files


# Classify a line as control or datapath
def line_class(code):
    assigned = ASSIGNED.match(code)
    name = assigned.group(1) if assigned else ""
    if CONDITION.search(code) or (CONTROL_NAMES.search(name) and "data" not in name):
        return "control"
    return "datapath"


# List mutable lines of one file
def candidates(path, unit, seed):
    rows = []
    lines = (ROOT / path).read_text().splitlines()
    in_block_comment = False
    for number, text in enumerate(lines, start=1):
        code = text.split("//")[0].rstrip()
        if in_block_comment:
            in_block_comment = "*/" not in code
            continue
        if "/*" in code:
            in_block_comment = "*/" not in code.split("/*", 1)[1]
            continue
        stripped = code.strip()
        has_condition = re.search(r"\bif\s*\(", stripped) is not None
        # Skip enumeration items, whose changed value usually repeats another
        if re.fullmatch(r"[A-Z][A-Z0-9_]*\s*=\s*[^;]*,?", stripped):
            continue
        if not stripped or stripped.startswith(SKIPPED_STARTS) and not has_condition:
            continue
        previous = lines[number - 2].split("//")[0] if number > 1 else ""
        applicable = []
        for name, operator in OPERATORS:
            mutated = operator(code, previous)
            if mutated is not None and mutated.strip() != stripped:
                applicable.append((name, mutated))
        if not applicable:
            continue
        name, mutated = random.Random(f"{seed}:{path}:{number}").choice(applicable)
        rows.append({
            "file": path, "line": str(number), "unit": unit, "class": line_class(code),
            "operator": name, "old": stripped, "new": mutated.strip(),
        })
    return rows


# Draw lines with shuf from a seeded byte stream
def shuffle_draw(rows, count, seed, source):
    if count <= 0 or not rows:
        return []
    keys = [f"{row['file']}:{row['line']}" for row in rows]
    drawn = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"],
        input="\n".join(keys) + "\n", capture_output=True, text=True, check=True,
    ).stdout.split()
    by_key = dict(zip(keys, rows))
    return [by_key[key] for key in drawn]


def read_table():
    if not TABLE.exists():
        return []
    lines = [line for line in TABLE.read_text().splitlines() if line and not line.startswith("#")]
    return [dict(zip(COLUMNS, line.split("\t"))) for line in lines[1:]]


def main():
    parser = argparse.ArgumentParser(description="Draw one-line faults from the shipped RTL.")
    parser.add_argument("--units", nargs="+", required=True, help="units, as file prefixes after jd_")
    parser.add_argument("--count", type=int, required=True, help="lines to draw over all units")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--test", help="make target that must catch the faults")
    parser.add_argument("--file-list", default="rtl/jd_demod_top.f")
    parser.add_argument("--class", dest="line_class", choices=["control", "datapath"],
                        help="draw from one class only, to refill a row that left the table")
    arguments = parser.parse_args()

    # Collect candidate lines of the named units
    shipped = shipped_files(ROOT / arguments.file_list)
    existing = read_table()
    taken = {(row["file"], row["line"]) for row in existing}
    pool = []
    for unit in arguments.units:
        files = [f for f in shipped if re.fullmatch(rf"jd_{re.escape(unit)}(_\w+)?\.sv", Path(f).name)]
        if not files:
            sys.exit(f"draw: no shipped file for unit {unit}")
        for path in files:
            pool += [row for row in candidates(path, unit, arguments.seed)
                     if (row["file"], row["line"]) not in taken]
    control = [row for row in pool if row["class"] == "control"]
    datapath = [row for row in pool if row["class"] == "datapath"]
    print(f"draw: {len(control)} control and {len(datapath)} datapath lines to draw from")

    # Draw half from each class
    source = ROOT / "build" / "mutants" / "random_source"
    source.parent.mkdir(parents=True, exist_ok=True)
    stream = b"".join(hashlib.sha256(f"{arguments.seed}:{block}".encode()).digest()
                      for block in range(1 << 15))
    source.write_bytes(stream)
    if arguments.line_class == "control":
        datapath = []
    elif arguments.line_class == "datapath":
        control = []
    control_count = min((arguments.count + 1) // 2, len(control))
    datapath_count = min(arguments.count - control_count, len(datapath))
    control_count = min(arguments.count - datapath_count, len(control))
    if control_count != (arguments.count + 1) // 2 and not arguments.line_class:
        print(f"draw: {control_count} control and {datapath_count} datapath lines, "
              "because one class has too few lines")
    drawn = shuffle_draw(control, control_count, arguments.seed, source)
    drawn += shuffle_draw(datapath, datapath_count, arguments.seed, source)
    if len(drawn) < arguments.count:
        print(f"draw: only {len(drawn)} of {arguments.count} lines could be drawn")

    # Append the rows
    next_id = max([int(row["id"]) for row in existing] + [0]) + 1
    new_table = not TABLE.exists()
    with TABLE.open("a") as table:
        if new_table:
            table.write(HEADER + "\t".join(COLUMNS) + "\n")
        for row in drawn:
            unit = row["unit"]
            row["id"] = str(next_id)
            row["test"] = arguments.test or (
                f"unit-{unit}" if (ROOT / "dv" / "unit" / unit).is_dir() else "test-top")
            table.write("\t".join(row[column] for column in COLUMNS) + "\n")
            print(f"draw: {next_id} {row['file']}:{row['line']} {row['class']} {row['operator']}")
            next_id += 1
    return 0 if len(drawn) == arguments.count else 1


if __name__ == "__main__":
    sys.exit(main())
