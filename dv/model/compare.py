# Output comparison against the model
import argparse
import os
import sys

LLR_COUNT = 6
LLR_WIDTH = 6

FIELDS = ([f"llr{k}" for k in range(LLR_COUNT)]
          + ["hard", "reserved", "frame_start", "pilot", "constellation", "phase_lock",
             "frame_lock", "slip"])


class ParseError(Exception):
    pass


def split_fields(tdata, tuser):
    values = {}
    for k in range(LLR_COUNT):
        raw = (tdata >> (LLR_WIDTH * k)) & 0x3F
        values[f"llr{k}"] = raw - 64 if raw & 0x20 else raw
    values["hard"] = (tdata >> 36) & 0x3F
    values["reserved"] = (tdata >> 42) & 0x3F
    values["frame_start"] = tuser & 1
    values["pilot"] = (tuser >> 1) & 1
    values["constellation"] = (tuser >> 2) & 3
    values["phase_lock"] = (tuser >> 4) & 1
    values["frame_lock"] = (tuser >> 5) & 1
    values["slip"] = (tuser >> 6) & 7
    return values


def read_meta(path):
    meta = {}
    if os.path.exists(path):
        with open(path) as handle:
            for number, line in enumerate(handle, 1):
                line = line.strip()
                if not line:
                    continue
                if "=" not in line:
                    raise ParseError(f"{path}:{number}: not key=value: {line}")
                key, value = line.split("=", 1)
                meta[key.strip()] = value.strip()
    return meta


def read_outputs(path):
    """Beats seen at the port: cycle (decimal), tdest, tdata, tuser (hex)."""
    beats = {}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if not text:
                continue
            parts = text.split()
            if len(parts) != 4:
                raise ParseError(f"{path}:{number}: expected 4 fields: {text}")
            try:
                cycle = int(parts[0], 10)
                channel = int(parts[1], 16)
                tdata = int(parts[2], 16)
                tuser = int(parts[3], 16)
            except ValueError as error:
                raise ParseError(f"{path}:{number}: {error}: {text}") from None
            if tdata >> 48 or tuser >> 9 or channel >> 6:
                raise ParseError(f"{path}:{number}: value out of range: {text}")
            beats.setdefault(channel, []).append((cycle, tdata, tuser))
    return beats


def read_expected(path):
    """Model beats: channel epoch index tdata tuser, reset and unpredictable lines."""
    beats = {}
    resets = []
    blocked = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            parts = text.split()
            if parts[0] == "unpredictable":
                blocked.append(text)
                continue
            try:
                if parts[0] == "reset" and len(parts) == 3:
                    resets.append(int(parts[1], 10))
                    continue
                if len(parts) != 5:
                    raise ValueError("expected 5 fields")
                channel = int(parts[0], 10)
                epoch = int(parts[1], 10)
                index = int(parts[2], 10)
                tdata = int(parts[3], 16)
                tuser = int(parts[4], 16)
            except ValueError as error:
                raise ParseError(f"{path}:{number}: {error}: {text}") from None
            expected = beats.setdefault((channel, epoch), [])
            if index != len(expected):
                raise ParseError(f"{path}:{number}: symbol index {index} out of order")
            expected.append((tdata, tuser))
    return beats, resets, blocked


def read_registers(path):
    """Register lines: address name channel value [mask], hex but the channel."""
    values = {}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            parts = text.split()
            if len(parts) not in (4, 5):
                continue
            try:
                key = (parts[1], int(parts[2], 10))
                values[key] = (int(parts[3], 16), int(parts[4], 16) if len(parts) == 5 else 0xFFFFFFFF)
            except ValueError as error:
                raise ParseError(f"{path}:{number}: {error}: {text}") from None
    return values


# Model register names and the testbench reads they are checked against
REGISTER_CHECKS = {"STATUS": "STATUS", "CLASS_COUNT": "CLASS_COUNT", "SNR": "SNR", "FREQ": "FREQ",
                   "EVENT_CLASS": "EVENT", "EVENT": "EVENT", "SYMBOL_COUNT": "SYMBOL_COUNT",
                   "LOCK_COUNT": "LOCK_COUNT", "GAIN": "GAIN",
                   "CORRECTION_COUNT": "CORRECTION_COUNT", "EVENT_MASK": "EVENT_MASK",
                   "IQ_COEFF": "IQ_COEFF"}


def compare_registers(run_dir):
    """Registers the testbench read once idle (registers.log) against the
    model's status.log. Returns the number of differences and the lines to print."""
    path = os.path.join(run_dir, "registers.log")
    if not os.path.exists(path):
        return 0, []
    model = read_registers(os.path.join(run_dir, "status.log"))
    read = read_registers(path)
    lines = []
    wrong = 0
    for (name, channel), (value, _) in sorted(read.items()):
        model_names = [m for m, r in REGISTER_CHECKS.items() if r == name]
        for model_name in model_names:
            if (model_name, channel) not in model:
                wrong += 1
                lines.append(f"register {name} of channel {channel}: read {value:08x}, the model "
                             f"gives no {model_name}")
                continue
            expected, mask = model[(model_name, channel)]
            verdict = "ok" if (value ^ expected) & mask == 0 else "MISMATCH"
            wrong += verdict != "ok"
            lines.append(f"register {name} of channel {channel}: read {value:08x}, model "
                         f"{expected:08x} under mask {mask:08x}: {verdict}")
    return wrong, lines


def split_epochs(seen, resets):
    """Beats seen before a reset's first edge belong to the earlier epoch."""
    split = {}
    for channel, beats in seen.items():
        for beat in beats:
            epoch = sum(1 for low in resets if low <= beat[0])
            split.setdefault((channel, epoch), []).append(beat)
    return split


def compare(expected, seen, last_epoch, seed, max_cases):
    """Bit-exact comparison per channel and epoch. Before a reset, the seen
    beats may stop short of the model's, because a reset loses the passes in
    flight and the egress FIFO."""
    cases = []
    summary = []
    failures = 0
    for channel, epoch in sorted(set(expected) | set(seen)):
        model = expected.get((channel, epoch), [])
        port = seen.get((channel, epoch), [])
        wrong = 0
        for index in range(min(len(model), len(port))):
            want = split_fields(*model[index])
            got = split_fields(port[index][1], port[index][2])
            differing = [name for name in FIELDS if want[name] != got[name]]
            if differing:
                wrong += 1
                for name in differing:
                    cases.append(f"seed {seed}, channel {channel}, symbol {index}, field {name}, "
                                 f"expected {want[name]}, seen {got[name]}")
        short = len(port) < len(model) and epoch == last_epoch
        verdict = "ok"
        if wrong or len(port) > len(model) or short:
            verdict = "MISMATCH"
            failures += 1
        elif len(port) < len(model):
            verdict = f"ok, {len(model) - len(port)} beats lost at the reset"
        summary.append(f"channel {channel:2d} epoch {epoch}: {len(model)} expected, {len(port)} seen, "
                       f"{wrong} beats differ: {verdict}")
    return failures, cases[:max_cases], len(cases), summary


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("run_dir")
    parser.add_argument("--expected", help="model beats, default RUN_DIR/expected.log")
    parser.add_argument("--outputs", help="port beats, default RUN_DIR/outputs.log")
    parser.add_argument("--max-cases", type=int, default=20)
    args = parser.parse_args()
    expected_path = args.expected or os.path.join(args.run_dir, "expected.log")
    outputs_path = args.outputs or os.path.join(args.run_dir, "outputs.log")

    # Read both sides
    print(f"compare: reading {outputs_path} and {expected_path}", flush=True)
    try:
        meta = read_meta(os.path.join(args.run_dir, "meta.txt"))
        seen = read_outputs(outputs_path)
        expected, resets, blocked = read_expected(expected_path)
    except (OSError, ParseError) as error:
        print(f"compare: FAILED: {error}")
        return 2
    seed = meta.get("seed", "unknown")

    # Refuse runs the model could not predict
    for text in blocked:
        print(f"compare: {text}")

    # Compare channel by channel
    failures, cases, total_cases, summary = compare(expected, split_epochs(seen, resets),
                                                    len(resets), seed, args.max_cases)
    for case in cases:
        print(case)
    if total_cases > len(cases):
        print(f"... {total_cases - len(cases)} more field mismatches")
    for line in summary:
        print(line)
    beats = sum(len(v) for v in expected.values())
    try:
        register_failures, register_lines = compare_registers(args.run_dir)
    except (OSError, ParseError) as error:
        print(f"compare: FAILED: {error}")
        return 2
    for line in register_lines:
        print(line)
    if failures or blocked or register_failures:
        print(f"compare: FAILED: {failures} channels differ, {len(blocked)} unpredictable "
              f"sections, {beats} expected beats, {register_failures} registers differ")
        return 1
    if beats == 0:
        print("compare: FAILED: no beats expected and none seen, nothing was compared")
        return 1
    print(f"compare: PASSED: {len(summary)} channels, {beats} beats bit-exact")
    return 0


if __name__ == "__main__":
    sys.exit(main())
