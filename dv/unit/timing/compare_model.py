#!/usr/bin/env python3
# Timing recovery against the bit-accurate model
import argparse
import sys
from collections import defaultdict, deque
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
import bitexact  # noqa: E402

# The design counts symbols modulo 64, the model modulo 256
SYMBOL_COUNT_MODULUS = 64


def gain_byte(mantissa, exponent):
    return f"{(mantissa << 5) | exponent:02x}"


def read_dump(path):
    """Split the dump into model input lines and observed outputs."""
    epoch = defaultdict(int)
    inputs = []
    observed = defaultdict(deque)
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        fields = line.split()
        if not fields:
            continue
        kind = fields[0]
        values = [int(v) for v in fields[1:]]
        if kind == "I":
            channel, drain, sample_i, sample_q, alpha_m, alpha_x, beta_m, beta_x = values[:8]
            hold = values[8] if len(values) > 8 else 0
            target = values[9] if len(values) > 9 else 0
            if not drain:
                key = channel + bitexact.NUM_CHANNELS * epoch[channel]
                inputs.append(f"{key} {sample_i} {sample_q} {gain_byte(alpha_m, alpha_x)} "
                              f"{gain_byte(beta_m, beta_x)} {hold} {target}")
        elif kind == "O":
            channel, drain, strobe, count, symbol_i, symbol_q = values
            observed[channel].append((drain, strobe, count, symbol_i, symbol_q))
        elif kind == "C":
            epoch[values[0]] += 1
        else:
            raise ValueError(f"line {number}: cannot parse {line!r}")
    return inputs, observed


def main(argv):
    parser = argparse.ArgumentParser(description="Compare a timing dump with bitexact.py")
    parser.add_argument("dump", help="file written by tb_timing with +dump=FILE")
    args = parser.parse_args(argv)

    print(f"reading {args.dump}")
    try:
        inputs, observed = read_dump(args.dump)
    except (OSError, ValueError) as error:
        print(f"TEST FAILED: {error}")
        return 2
    print(f"running the model on {len(inputs)} sample passes")
    expected = defaultdict(deque)
    for line in bitexact.run_unit_vectors("timing", inputs):
        key, strobe, count, symbol_i, symbol_q = (int(v) for v in line.split())
        expected[key % bitexact.NUM_CHANNELS].append(
            (strobe, count % SYMBOL_COUNT_MODULUS, symbol_i, symbol_q))

    # Compare pass by pass, skipping drain passes
    compared = 0
    differences = 0
    for channel, outputs in sorted(observed.items()):
        for drain, strobe, count, symbol_i, symbol_q in outputs:
            if drain:
                continue
            if not expected[channel]:
                differences += 1
                print(f"channel {channel}: output without a model pass")
                continue
            model = expected[channel].popleft()
            got = (strobe, count, symbol_i, symbol_q)
            # The symbol field is only defined with a strobe
            if not strobe:
                model = model[:2]
                got = got[:2]
            if got != model:
                differences += 1
                if differences <= 10:
                    print(f"channel {channel} pass {compared}: RTL {got}, model {model}")
            compared += 1
    left = sum(len(queue) for queue in expected.values())
    print(f"{compared} passes compared, {differences} differences, {left} model passes left")
    if differences or left or compared == 0:
        print("TEST FAILED")
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
