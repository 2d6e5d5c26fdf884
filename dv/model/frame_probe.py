# Frame probe of a top-level run
import argparse
import cmath
import math
import os
import sys

import bitexact as bx
import run_model as rm

NAMES = ("QPSK", "8PSK", "16QAM", "64QAM")


def log(text):
    print(text, flush=True)


def read_symbols(path):
    """Transmitted symbols of symbols.log: frame, position, constellation, label and point."""
    sent = {}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            parts = line.split()
            if len(parts) != 8:
                raise rm.ModelError(f"{path}:{number}: cannot parse: {line.strip()}")
            sent.setdefault(int(parts[0]), []).append(
                (int(parts[2]), int(parts[3]), int(parts[4]), int(parts[5]),
                 complex(float(parts[6]), float(parts[7]))))
    return sent


def run_model(run_dir, channels):
    """Run the model on the logs of a run and keep every symbol and beat of the channels."""
    records = {c: [] for c in channels}
    beats = {c: [] for c in channels}
    original = bx.ChannelModel.sample_pass

    # Wrap the channel pass to keep its record beside the gain and loop state
    def sample_pass(self, word, sample_count, config, loop_hold, commit_pending):
        handed_off = self.frame.handed_off
        out, apply_count, record = original(self, word, sample_count, config, loop_hold,
                                            commit_pending)
        if self.channel not in records:
            return out, apply_count, record
        if record is not None:
            flags = record["flags"]
            pilot_power = min((record["power"] + 4) >> 3, 32767)
            records[self.channel].append({
                "start": flags["frame_start"], "lock": flags["frame_lock"],
                "position": flags["frame_position"], "index": self.symbol_total - 1,
                "applied": bool(flags.get("class_applied")),
                "class": flags.get("class_constellation", 0),
                "symbol": complex(*record["symbol"]) / 4096.0,
                "phase_lock": record["phase_lock"], "log_gain": self.agc.log_gain,
                "freq": self.derotator.freq, "timing": self.timing.integrator,
                "event": record["class_event"], "step": record["step"],
                "vote": bx.agc_pilot_vote(pilot_power, config),
                "blocks": self.frame.blocks, "handed_off": handed_off,
                "mode": config.mode, "hierarchical": config.hierarchical,
                "loop_hold": loop_hold, "decision": record["decision"],
                "handoff": record["handoff"]})
        for tdata, tuser in out:
            beats[self.channel].append((tdata >> 36, tuser))
        return out, apply_count, record

    bx.ChannelModel.sample_pass = sample_pass
    try:
        meta = rm.read_meta(os.path.join(run_dir, "meta.txt"))
        inputs = rm.read_inputs(os.path.join(run_dir, "inputs.log"))
        host = rm.read_host(os.path.join(run_dir, "host.log"))
        log(f"frame_probe: running the model on {len(inputs)} samples of {run_dir}")
        rm.Runner(inputs, host, meta).run()
    finally:
        bx.ChannelModel.sample_pass = original
    return records, beats


def match_frames(records, beats, sent):
    """Pair every locked frame start with the transmitted frame whose payload labels it
    matches best, near the symbol shift of the last frame that matched."""
    starts = [t for t, symbol in enumerate(sent) if symbol[1] == 0]
    frames = []
    shift = None
    for r0, record in enumerate(records):
        if not (record["start"] and record["lock"]) or r0 + bx.FRAME_LENGTH > len(beats):
            continue
        labels = [beats[r0 + i][0] for i in range(bx.FRAME_LENGTH)]
        near = starts if shift is None else [t for t in starts if abs(t - r0 - shift) <= 8]
        best = None
        for t0 in near:
            if t0 + bx.FRAME_LENGTH > len(sent):
                continue
            errors = sum(1 for i in range(bx.PILOT_LENGTH, bx.FRAME_LENGTH)
                         if sent[t0 + i][3] != labels[i])
            if best is None or errors < best[1]:
                best = (t0, errors)
        if best is None:
            continue
        if best[1] <= bx.FRAME_LENGTH // 4:
            shift = best[0] - r0
        frames.append((r0, best[0], best[1]))
    return frames


def span_stats(records, beats, sent, r0, t0, first, last):
    """Mean and rms phase error, level and MER against the transmitted points, payload
    label errors and symbols without phase lock over frame positions first to last - 1."""
    product = 0j
    energy = 0.0
    phases = []
    errors = 0
    unlocked = 0
    for i in range(first, last):
        received = records[r0 + i]["symbol"]
        point = sent[t0 + i][4]
        product += received * point.conjugate()
        energy += abs(point) ** 2
        if received != 0 and point != 0:
            phases.append(cmath.phase(received / point))
        if i >= bx.PILOT_LENGTH and beats[r0 + i][0] != sent[t0 + i][3]:
            errors += 1
        unlocked += int(not records[r0 + i]["phase_lock"])
    scale = product / energy
    residual = sum(abs(records[r0 + i]["symbol"] - scale * sent[t0 + i][4]) ** 2
                   for i in range(first, last))
    mean = cmath.phase(product)
    spread = math.sqrt(sum(((p - mean + math.pi) % (2 * math.pi) - math.pi) ** 2
                           for p in phases) / max(len(phases), 1))
    return {"phase": math.degrees(mean), "rms": math.degrees(spread),
            "level": 20 * math.log10(max(abs(scale), 1e-9)),
            "mer": 10 * math.log10(max(abs(scale) ** 2 * energy, 1e-12) / max(residual, 1e-12)),
            "errors": errors, "unlocked": unlocked}


def show_frame(records, beats, sent, r0, t0, span, before):
    """Print a frame span by span with the loop state at the first symbol of each span."""
    for first in range(-before, bx.FRAME_LENGTH, span):
        last = min(first + span, bx.FRAME_LENGTH)
        stats = span_stats(records, beats, sent, r0, t0, first, last)
        record = records[r0 + first]
        known = NAMES[record["class"]] if record["applied"] else "-"
        log(f"  {first:5d} to {last - 1:4d}: {stats['errors']:3d} errors, {stats['unlocked']:3d} "
            f"unlocked, phase {stats['phase']:+7.2f} rms {stats['rms']:5.2f} deg, level "
            f"{stats['level']:+6.2f} dB, MER {stats['mer']:5.2f} dB, L {record['log_gain']:4d}, "
            f"freq {record['freq']:9d}, timing {record['timing']:7d}, class {known}")
    votes = [records[r0 + i]["vote"] for i in range(bx.GAIN_VOTE_PILOTS)]
    log(f"  gain votes of pilots 0 to {bx.GAIN_VOTE_PILOTS - 1}: {votes}")
    for i in range(bx.FRAME_LENGTH):
        record = records[r0 + i]
        if record["step"] is not None:
            log(f"  phase step at {i}: {record['step'][0]} units of 11.25 deg")
        if record["event"] is not None:
            event = record["event"]
            log(f"  verdict at {i}: {NAMES[event['constellation']]}, ambiguous "
                f"{int(event['ambiguous'])}, change {int(event['change'])}, sums {event['sums']}, "
                f"squares {event['squares']}")


def show_handoffs(records, channel):
    """One line per locked pass at position 36 with the judgements it read and its handoff."""
    log(f"handoffs of channel {channel}: symbol, block, mode, hierarchical, kind, L, settled, "
        "pilots_aligned, pilots_quadrant, on pilots, z, value, apply count, loop hold")
    totals = {"handoffs": 0, "zero": 0, "pilots alone": 0, "deferred": 0}
    for record in records:
        if not record["lock"] or record["position"] != bx.PILOT_LENGTH:
            continue
        decision = record["decision"]
        head = (f"  {record['index']:8d} block {record['blocks']:2d} mode {record['mode']} "
                f"hier {record['hierarchical']}")
        if decision is None:
            log(f"{head} no decision in block 0")
            continue
        handoff = record["handoff"]
        if decision["deferred"]:
            kind = "deferred"
        elif handoff is None:
            kind = "none"
        else:
            kind = "re-estimate" if record["handed_off"] else "first"
        value, apply_count = handoff if handoff is not None else ("-", "-")
        log(f"{head} {kind:11s} L {decision['phase_lock']} settled {decision['settled']} "
            f"pilots_aligned {decision['pilots_aligned']} "
            f"pilots_quadrant {decision['pilots_quadrant']} on_pilots {decision['on_pilots']} "
            f"z {decision['angle']:+6d} value {value} apply {apply_count} hold {record['loop_hold']}")
        totals["deferred"] += decision["deferred"]
        if handoff is None:
            continue

        # Count the zero handoffs that the pilots' judgement alone decided, where the value
        # without it would have rounded to a step H that is not zero
        totals["handoffs"] += 1
        totals["zero"] += int(value == 0)
        gain_shift = min(3, record["blocks"].bit_length() - 1) if record["handed_off"] else 0
        store = bx.DerotatorState()
        bx.derotator_write_store(store, (decision["angle"] >> gain_shift) * (1 << 12))
        carried = (decision["found"] and not decision["weak"] and not record["loop_hold"]
                   and store.freq_store != 0
                   and not (record["handed_off"] and record["mode"] == bx.MODE_BLIND))
        alone = decision["on_pilots"] and not decision["phase_lock"] and not decision["settled"]
        totals["pilots alone"] += int(bool(carried and alone))
    log(f"channel {channel}: {totals['handoffs']} handoffs, {totals['zero']} zero, "
        f"{totals['pilots alone']} zeroed by the pilots alone with H not zero, "
        f"{totals['deferred']} deferred for the quadrant")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("run_dir", help="a top-level run made with RUN_ARGS=+symbols")
    parser.add_argument("--channel", type=int, action="append", required=True)
    parser.add_argument("--frames", default="", help="FIRST:LAST transmitted frames to show")
    parser.add_argument("--span", type=int, default=64, help="symbols per line of a shown frame")
    parser.add_argument("--before", type=int, default=0,
                        help="symbols of the previous frame to show, at the frame's own shift")
    parser.add_argument("--handoffs", action="store_true",
                        help="print every pass at position 36 with its judgements and handoff, "
                             "which needs no symbols.log")
    args = parser.parse_args()
    low, high = (int(x) for x in args.frames.split(":")) if args.frames else (1, 0)
    if args.handoffs:
        try:
            records, _ = run_model(args.run_dir, args.channel)
        except (OSError, rm.ModelError) as error:
            log(f"frame_probe: FAILED: {error}")
            return 2
        for channel in args.channel:
            show_handoffs(records[channel], channel)
        return 0
    try:
        sent = read_symbols(os.path.join(args.run_dir, "symbols.log"))
        records, beats = run_model(args.run_dir, args.channel)
    except (OSError, rm.ModelError) as error:
        log(f"frame_probe: FAILED: {error}")
        return 2
    for channel in args.channel:
        if channel not in sent:
            log(f"frame_probe: FAILED: channel {channel} has no transmitted symbols")
            return 2
        for r0, t0, errors in match_frames(records[channel], beats[channel], sent[channel]):
            frame = sent[channel][t0][0]
            payload = NAMES[sent[channel][t0 + bx.PILOT_LENGTH][2]]
            reported = NAMES[(beats[channel][r0 + bx.FRAME_LENGTH - 1][1] >> 2) & 3]
            matched = "matched" if errors <= bx.FRAME_LENGTH // 4 else "unmatched, nearest"
            stats = span_stats(records[channel], beats[channel], sent[channel], r0, t0,
                               bx.PILOT_LENGTH, bx.FRAME_LENGTH)
            log(f"frame: channel {channel} {matched} frame {frame} sent {payload} reported "
                f"{reported} errors {errors} unlocked {stats['unlocked']} phase "
                f"{stats['phase']:+.2f} rms {stats['rms']:.2f} MER {stats['mer']:.2f}")
            if low <= frame <= high:
                show_frame(records[channel], beats[channel], sent[channel], r0, t0, args.span,
                           args.before)
    return 0


if __name__ == "__main__":
    sys.exit(main())
