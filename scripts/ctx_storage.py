#!/usr/bin/env python3
# Context store flop and macro count
import argparse
import os
import re
import subprocess
import sys
import tempfile
from pathlib import Path

SOURCES = ["rtl/jd_pkg.sv", "rtl/jd_ram_1r1w.sv", "rtl/jd_ctx_bank.sv", "rtl/jd_ctx_queue.sv",
           "rtl/jd_ctx_slot.sv"]
MACROS = ["fakeregfile_32x46", "fakeregfile_64x64", "fakeregfile_128x64"]
CHANNELS = 64

# Storage of the context store: name, module, parameters as package expressions
STORAGE = [
    ("gain control, gain bank", "jd_ctx_bank", {"WIDTH": "$bits(agc_gain_ctx_t)"}),
    ("gain control, power bank", "jd_ctx_bank", {"WIDTH": "$bits(agc_power_ctx_t)"}),
    ("gain control, gain slot", "jd_ctx_slot",
     {"WIDTH": "$bits(agc_slot_step_t)", "COUNT_WIDTH": "AGC_SLOT_COUNT_WIDTH"}),
    ("timing, NCO bank", "jd_ctx_bank", {"WIDTH": "$bits(timing_nco_ctx_t)"}),
    ("timing, Gardner bank", "jd_ctx_bank", {"WIDTH": "$bits(timing_gardner_ctx_t)"}),
    ("timing, error queue", "jd_ctx_queue",
     {"WIDTH": "TIMING_ERROR_WIDTH", "SLOTS": "ERROR_SLOTS", "COUNT_WIDTH": "SYMBOL_COUNT_WIDTH"}),
    ("derotator bank", "jd_ctx_bank", {"WIDTH": "$bits(derotator_ctx_t)"}),
    ("phase loop, error queue", "jd_ctx_queue",
     {"WIDTH": "LOOP_ERROR_WIDTH", "SLOTS": "ERROR_SLOTS", "COUNT_WIDTH": "SYMBOL_COUNT_WIDTH"}),
    ("derotator, update slot", "jd_ctx_slot",
     {"WIDTH": "$bits(update_value_t)", "COUNT_WIDTH": "UPDATE_SLOT_COUNT_WIDTH"}),
    ("lock detector bank", "jd_ctx_bank", {"WIDTH": "$bits(lock_ctx_t)"}),
    ("frame sync, frame bank", "jd_ctx_bank", {"WIDTH": "$bits(frame_ctx_t)"}),
    ("frame sync, union bank", "jd_ctx_bank", {"WIDTH": "$bits(union_ctx_t)"}),
    ("SNR bank", "jd_ctx_bank", {"WIDTH": "$bits(snr_ctx_t)"}),
    ("hold buffer bank", "jd_ctx_bank", {"WIDTH": "$bits(hold_ctx_t)"}),
]

FLOP_CELL = re.compile(r"^\$_(DFF|DFFE|SDFF|SDFFE|SDFFCE|ALDFF|ALDFFE|DFFSR|DFFSRE|DLATCH)_")


def run_yosys(yosys, script, work):
    result = subprocess.run([yosys, "-q", "-p", script], capture_output=True, text=True,
                            env=dict(os.environ, TMPDIR=work))
    if result.returncode != 0:
        sys.exit(f"ctx_storage: Yosys fails:\n{(result.stdout + result.stderr)[-3000:]}")


# Evaluate every parameter expression in one probe module
def evaluate_parameters(yosys, root, work):
    expressions = []
    for _, _, parameters in STORAGE:
        for expression in parameters.values():
            if expression not in expressions:
                expressions.append(expression)
    probe = Path(work) / "ctx_storage_probe.sv"
    lines = ["module ctx_storage_probe", "  import jd_pkg::*;", "("]
    lines += [f"    output logic [31:0] value_{index}{',' if index + 1 < len(expressions) else ''}"
              for index in range(len(expressions))]
    lines += [");"]
    lines += [f"  assign value_{index} = 32'({text});" for index, text in enumerate(expressions)]
    lines += ["endmodule", ""]
    probe.write_text("\n".join(lines))
    show = " ".join(f"-show value_{index}" for index in range(len(expressions)))
    report = Path(work) / "values.txt"
    run_yosys(yosys, f"read_slang {root / 'rtl/jd_pkg.sv'} {probe} --top ctx_storage_probe; "
              f"hierarchy -top ctx_storage_probe; proc; opt; tee -q -o {report} eval {show}",
              work)
    values = {}
    for match in re.finditer(r"\\value_(\d+) = (\d+)\.", report.read_text()):
        values[expressions[int(match.group(1))]] = int(match.group(2))
    if len(values) != len(expressions):
        sys.exit(f"ctx_storage: {len(expressions) - len(values)} parameters not evaluated")
    return values


# Elaborate one configuration, map its memories and count flops and macros
def count(yosys, root, libraries, module, parameters, work):
    settings = " ".join(f"-G {name}={value}" for name, value in parameters.items())
    sources = " ".join(str(root / source) for source in SOURCES)
    report = Path(work) / "stat.txt"
    run_yosys(yosys, f"read_liberty -lib {libraries}; "
              f"read_slang --ignore-assertions {sources} --top {module} {settings}; "
              f"hierarchy -top {module}; proc; flatten; memory; opt; techmap; opt; "
              f"tee -q -o {report} stat", work)
    flops = 0
    macros = {}
    for line in report.read_text().splitlines():
        fields = line.split()
        if len(fields) != 2 or not fields[0].isdigit():
            continue
        number, cell = int(fields[0]), fields[1]
        if FLOP_CELL.match(cell):
            flops += number
        elif cell in MACROS:
            macros[cell] = macros.get(cell, 0) + number
    return flops, macros


def main():
    parser = argparse.ArgumentParser(description="Count the flops and macros of the context store")
    parser.add_argument("--yosys", default="yosys")
    parser.add_argument("--libraries", required=True, help="folder of the macro Liberty files")
    parser.add_argument("--output", help="table file")
    arguments = parser.parse_args()
    root = Path(__file__).resolve().parent.parent
    libraries = " ".join(str(Path(arguments.libraries) / f"{macro}.lib") for macro in MACROS)
    for macro in MACROS:
        if not (Path(arguments.libraries) / f"{macro}.lib").is_file():
            sys.exit(f"ctx_storage: {macro}.lib is missing in {arguments.libraries}")

    with tempfile.TemporaryDirectory(prefix="ctx_storage_") as work:
        print("ctx_storage: evaluating the package widths")
        values = evaluate_parameters(arguments.yosys, root, work)
        rows = []
        for name, module, expressions in STORAGE:
            parameters = {key: values[text] for key, text in expressions.items()}
            parameters["NUM_CHANNELS"] = CHANNELS
            flops, macros = count(arguments.yosys, root, libraries, module, parameters, work)
            if module == "jd_ctx_queue":
                word = parameters["SLOTS"] * parameters["WIDTH"]
            elif module == "jd_ctx_slot":
                word = parameters["WIDTH"] + parameters["COUNT_WIDTH"]
            else:
                word = parameters["WIDTH"]
            rows.append((name, word, word * CHANNELS, macros, flops))
            print(f"ctx_storage: {name} counted")

    lines = [f"{'Storage':36s} {'Word':>5s} {'Array':>7s} {'Flops':>7s}  Macros"]
    for name, word, array, macros, flops in rows:
        macro_text = ", ".join(f"{number} x {cell}" for cell, number in sorted(macros.items()))
        lines.append(f"{name:36s} {word:5d} {array:7d} {flops:7d}  {macro_text or 'none'}")
    total_macros = {}
    for row in rows:
        for cell, number in row[3].items():
            total_macros[cell] = total_macros.get(cell, 0) + number
    macro_text = ", ".join(f"{number} x {cell}" for cell, number in sorted(total_macros.items()))
    lines.append(f"{'total':36s} {'':5s} {sum(r[2] for r in rows):7d} "
                 f"{sum(r[4] for r in rows):7d}  {macro_text or 'none'}")
    text = "\n".join(lines) + "\n"
    print(text, end="")
    if arguments.output:
        Path(arguments.output).write_text(text)


if __name__ == "__main__":
    main()
