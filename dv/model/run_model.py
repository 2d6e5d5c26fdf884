# Model run from the testbench logs
import argparse
import bisect
import os
import sys

import bitexact as bx
import scurve

CTRL = 0x00
CFG_MODE = 0x04
CFG_PHASE_LOOP = 0x08
CFG_TIMING_LOOP = 0x0C
CFG_GAIN = 0x10
SCURVE_SUM = 0x14
SCURVE_COUNT = 0x18
CFG_RESET = {CFG_MODE: 0x00000621, CFG_PHASE_LOOP: 0x00002E26, CFG_TIMING_LOOP: 0x00003027,
             CFG_GAIN: 0x02001000}
CFG_MASK = {CFG_MODE: 0x00F13F77, CFG_PHASE_LOOP: 0x0000FFFF, CFG_TIMING_LOOP: 0x0000FFFF,
            CFG_GAIN: 0x07FFFFFF}
STATUS = 0x20
CLASS_COUNT = 0x1C
LOCK_COUNT = 0x34
EVENT = 0x38
EVENT_FRAME_ACQUIRED = 0x01
EVENT_FRAME_LOST = 0x02
EVENT_PHASE_LOST = 0x04
EVENT_SLIP = 0x08
EVENT_CHANGE = 0x10
EVENT_AMBIGUITY = 0x20
EVENT_CORRECTION = 0x40
EVENT_IQ_CLAMP = 0x80
EVENT_BITS = 0xFF
EVENT_MASK = 0x3C

# CORRECTION_COUNT of channel c is a global register at 0x100 + 4c
CORRECTION_BASE = 0x100

# IQ_COEFF of channel c is read-only at 0x2000 + 4c
IQ_COEFF_BASE = 0x2000
IQ_COEFF_END = IQ_COEFF_BASE + 4 * bx.NUM_CHANNELS

# A write logged at cycle c is in force from cycle c + 2, and a sample logged
# at cycle c is looked up in cycle c + 1, so the sample sees the write when
# its own logged cycle is at least c + 1.
WRITE_TO_SAMPLE = 1

# A class event reaches the registers within these bounds of the handshake of
# the verdict's sample (issue after 3, the update written at the end of the
# 63rd cycle after issue), the upper one allowing for a full ingress queue.
REPORT_EARLIEST = 65
REPORT_LATEST = REPORT_EARLIEST + 160

# A W1C write logged at cycle c has its write cycle at c + 1. A report
# arriving two cycles before the write cycle or later keeps its bit.
W1C_WRITE_CYCLE = 1
W1C_KEEPS = -2

# Issue cycle of a sample that meets an empty queue and a free channel
ISSUE_EARLIEST = 3
MIN_SPACING = 4

# Edge at which a report changes the registers, counted from the issue cycle
# of its pass. Every report of a pass is applied by one update, which reads
# the status word when the pass retires, 61 cycles after issue, and writes it
# at the end of the 63rd. A read logged at cycle r has its read cycle at
# r + 1, so it sees the changes at edges up to r. A W1C write logged at cycle
# h has its write cycle at h + 2 and clears at edge h + 1, and a report whose
# change falls on that edge or later keeps its bit.
REPORT_EDGE = {"frame": 63, "lock": 63, "class": 63}
W1C_CLEAR_EDGE = 1

# A phase detector report is added to the S-curve registers by an update that
# reads the sum in one cycle and writes it at the end of another, both counted
# from the issue cycle. LOOP_HOLD written from 0 to 1 with write cycle W,
# logged at W - 2, makes both read zero from W on, and drops the error of an
# update whose read cycle is before W.
SCURVE_READ_CYCLE = 61
SCURVE_WRITE_EDGE = 63
SCURVE_CLEAR_CYCLE = 2

# Without the issue cycle, a report's edge is known only up to the wait of a
# full ingress queue.
QUEUE_WAIT_LIMIT = 160

# A phase detector report reaches SCURVE_SUM well within this many cycles of
# the sample's handshake, including the wait of a full ingress queue.
SCURVE_QUIET = 256


class ModelError(Exception):
    pass


# Ingress commit record, one per channel
RECORD_IDLE, RECORD_SCHEDULED, RECORD_WINDOW = range(3)
RECORD_MODULO = 64


def record_negative(distance):
    return bool(distance % RECORD_MODULO & (RECORD_MODULO >> 1))


class CommitRecord:
    """State and 6-bit count of the ingress commit record."""

    def __init__(self):
        self.state = RECORD_IDLE
        self.count = 0

    def clear(self):
        self.state = RECORD_IDLE
        self.count = 0

    def applies(self, commit, sample_count):
        """A sample queued with COMMIT reading 1 applies in SCHEDULED once its
        count is not before the request's."""
        return (bool(commit) and self.state == RECORD_SCHEDULED
                and not record_negative(sample_count - self.count))

    def queue(self, commit, sample_count):
        """Update for a queued sample. Returns True when the sample applies."""
        if self.applies(commit, sample_count):
            self.state = RECORD_WINDOW
            self.count = sample_count % RECORD_MODULO
            return True
        if self.state == RECORD_WINDOW and record_negative(sample_count - self.count):
            self.state = RECORD_IDLE
        return False

    def stale(self, apply_count):
        pass_count = apply_count - bx.COMMIT_LEAD_SAMPLES
        return self.state == RECORD_WINDOW and record_negative(pass_count - self.count)

    def request(self, commit, apply_count, applied_now=False):
        """Take a request if COMMIT reads 1, none is scheduled, no sample
        applies in the cycle and the request is not stale."""
        if (not commit or self.state == RECORD_SCHEDULED or applied_now
                or self.stale(apply_count)):
            return False
        self.state = RECORD_SCHEDULED
        self.count = apply_count % RECORD_MODULO
        return True

    def commit_cleared(self):
        """COMMIT reads 0 in SCHEDULED, after a copy by the registers."""
        if self.state == RECORD_SCHEDULED:
            self.state = RECORD_IDLE


def log(text):
    print(text, flush=True)


def read_lines(path, fields, kinds):
    rows = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if not text:
                continue
            parts = text.split()
            if len(parts) not in fields:
                raise ModelError(f"{path}:{number}: cannot parse: {text}")
            try:
                rows.append(kinds(parts))
            except ValueError as error:
                raise ModelError(f"{path}:{number}: {error}: {text}") from None
    return rows


def read_inputs(path):
    return read_lines(path, (3,), lambda p: (int(p[0], 10), int(p[1], 16), int(p[2], 16)))


def read_host(path):
    def parse(p):
        if p[1] not in ("W", "R"):
            raise ValueError("kind is not W or R")
        return int(p[0], 10), p[1], int(p[2], 16), int(p[3], 16), int(p[4], 16)
    return read_lines(path, (5,), parse)


def read_meta(path):
    meta = {}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if not text:
                continue
            if "=" not in text:
                raise ModelError(f"{path}:{number}: not key=value: {text}")
            key, value = text.split("=", 1)
            meta[key.strip()] = value.strip()
    return meta


class Channel:
    def __init__(self, number):
        self.number = number
        self.model = bx.ChannelModel(number)
        self.reset_registers()

    def reset_registers(self):
        self.enable = 0
        self.loop_hold = 0
        self.commit = 0
        self.restart = 0
        self.drain = 0
        self.shadow = dict(CFG_RESET)
        self.active = bx.Config()
        self.sample_count = 0
        self.record = CommitRecord()
        self.restart_cycle = -1
        self.drain_cycle = -1
        self.shadow_written = []
        self.commit_trace = None
        self.lock_changes = []
        self.last_frame_lock = 0
        self.beats = []
        self.scurve_sum = 0
        self.scurve_count = 0
        self.scurve_known = True
        self.scurve_pilots = 0
        self.last_sample = -SCURVE_QUIET
        self.class_events = []
        self.event_clears = []
        self.event_mask = 0
        self.reports = []
        self.w1c_edges = []
        self.scurve_reports = []
        self.scurve_clears = []
        self.coefficients = [(None, 0)]

    def note_coefficient_word(self, cycle):
        """Keep the sample cycle of every pass that changes the IQ_COEFF readback."""
        word = self.model.iq_coeff_word()
        if word != self.coefficients[-1][1]:
            self.coefficients.append((cycle, word))

    def coefficient_read(self, cycle):
        """IQ_COEFF seen by a read logged at a cycle, and the mask of the bits
        the logs decide. A pass reports its coefficient at the edge 63 cycles
        after its issue, which follows its sample by 3 cycles or by up to a
        full ingress queue more."""
        earliest = ISSUE_EARLIEST + REPORT_EDGE["frame"]
        latest = earliest + QUEUE_WAIT_LIMIT
        settled = 0
        pending = set()
        for sample, word in self.coefficients:
            if sample is None or sample + latest <= cycle:
                settled = word
            elif sample + earliest <= cycle:
                pending.add(word)
        return settled, 0 if pending - {settled} else 0xFFFFFFFF

    def class_event_bits(self):
        """EVENT bits 4 and 5 once idle, and the mask of the bits the logs
        decide. The model knows a verdict's arrival only within the report
        bounds, so a W1C write near it leaves the bit undecided."""
        value = 0
        unknown = 0
        for cycle, bits in self.class_events:
            for bit in (EVENT_CHANGE, EVENT_AMBIGUITY):
                if not bits & bit:
                    continue
                keeps = [w + W1C_WRITE_CYCLE + W1C_KEEPS for w, data in self.event_clears
                         if data & bit]
                if any(cycle + REPORT_LATEST < first for first in keeps):
                    continue
                if any(cycle + REPORT_EARLIEST < first for first in keeps):
                    unknown |= bit
                else:
                    value |= bit
        mask = (EVENT_CHANGE | EVENT_AMBIGUITY) & ~(unknown & ~value)
        return value, mask

    def add_report(self, low, high, events=0, slips=0, losses=0, changes=0, ambiguous=0,
                   corrections=0):
        """A status report whose register change falls between two edges."""
        self.reports.append((low, high, events, slips, losses, changes, ambiguous, corrections))

    def event_word(self, edge=None):
        """EVENT after an edge (after every report when None), and the mask
        of the bits that the logs decide."""
        value = 0
        undecided = 0
        for low, high, events, *_ in self.reports:
            if edge is not None and low > edge:
                continue
            for bit in range(EVENT_BITS.bit_length()):
                if not events >> bit & 1:
                    continue
                clears = [w for w, data in self.w1c_edges
                          if data >> bit & 1 and (edge is None or w <= edge)]
                counted = edge is None or high <= edge
                if any(w > high for w in clears):
                    continue
                if counted and not any(w > low for w in clears):
                    value |= 1 << bit
                else:
                    undecided |= 1 << bit
        return value, EVENT_BITS & ~(undecided & ~value)

    def counts(self, edge=None):
        """Slips, frame lock losses, changes, ambiguous verdicts and false-lock
        corrections counted by an edge, and whether the logs decide them."""
        totals = [0, 0, 0, 0, 0]
        decided = True
        for low, high, _, *steps in self.reports:
            if edge is None or high <= edge:
                totals = [t + s for t, s in zip(totals, steps)]
            elif low <= edge and any(steps):
                decided = False
        return [min(t, 0xFFFF) for t in totals], decided

    def scurve_words(self, edge):
        """SCURVE_SUM and SCURVE_COUNT seen by a read in the cycle after an
        edge, or None where the logs do not decide them."""
        clears = [c for c in self.scurve_clears if c <= edge + 1]
        last = clears[-1] if clears else None
        total = 0
        count = 0
        for read_low, read_high, write_low, write_high, error in self.scurve_reports:
            if write_low > edge:
                continue
            if write_high > edge:
                return None
            if last is not None:
                if read_high < last:
                    continue
                if read_low < last:
                    return None
            total += error
            count += 1
        return total & 0xFFFFFFFF, count & 0xFFFFFFFF

    def shadow_config(self):
        return bx.Config(self.shadow[CFG_MODE], self.shadow[CFG_PHASE_LOOP],
                         self.shadow[CFG_TIMING_LOOP], self.shadow[CFG_GAIN])

    def note_flags(self, cycle, flags):
        """Keep the cycles of the samples whose symbol changes the frame lock flag."""
        if flags["frame_lock"] != self.last_frame_lock:
            self.lock_changes.append((cycle, flags["frame_lock"]))
            self.last_frame_lock = flags["frame_lock"]


def issue_cycles(inputs, resets):
    """Issue cycle of every sample by its handshake cycle, from the queue
    rules of the ingress: the oldest queued sample whose channel was not
    issued in the previous three cycles, from the third cycle after its
    handshake on. It takes every logged sample as queued, no drain pass and
    free credits, which holds for a run with a ready sink and no discards."""
    issue = {}
    lows = sorted(low for low, _ in resets)
    queue = []
    last = {}
    cycle = None
    position = 0
    while position < len(inputs) or queue:
        if not queue:
            cycle = max(cycle or 0, inputs[position][0] + ISSUE_EARLIEST)
        while position < len(inputs) and inputs[position][0] + ISSUE_EARLIEST <= cycle:
            queue.append((inputs[position][0], inputs[position][1]))
            position += 1

        # A reset between two cycles loses the queue
        epoch = bisect.bisect_right(lows, cycle)
        if queue and bisect.bisect_right(lows, queue[0][0]) != epoch:
            queue = [entry for entry in queue if bisect.bisect_right(lows, entry[0]) == epoch]
            last = {}
            continue
        for index, (handshake, channel) in enumerate(queue):
            if cycle - last.get(channel, -MIN_SPACING) >= MIN_SPACING:
                issue[handshake] = cycle
                last[channel] = cycle
                del queue[index]
                break
        cycle += 1
    return issue


class Runner:
    def __init__(self, inputs, host, meta):
        self.inputs = inputs
        self.host = host
        self.meta = meta
        self.channels = [Channel(c) for c in range(bx.NUM_CHANNELS)]
        self.blocked = []
        self.commits = []
        self.scurve_reads = []
        self.epoch = 0
        self.expected = []
        self.verdicts = []
        self.trace = None
        self.iq_channels = set()
        self.iq_frames = []
        self.counters = {"INPUT_COUNT": 0, "DISCARD_COUNT": 0, "OUTPUT_COUNT": 0}
        resets = [int(x) for x in meta.get("reset_cycles", "").split(",") if x.strip()]
        if len(resets) % 2:
            raise ModelError("meta.txt: reset_cycles has an odd number of edges")
        self.resets = list(zip(resets[0::2], resets[1::2]))

        # Issue cycles are exact only where the run declares a ready sink
        self.exact = meta.get("status_reads") == "exact"
        self.epoch_exact = self.exact
        self.issue = {}
        if self.exact:
            self.issue = issue_cycles([row for row in inputs if row[1] < bx.NUM_CHANNELS],
                                      self.resets)
        self.status_reads = []
        self.coefficient_reads = []
        self.hold_applies = [0] * bx.NUM_CHANNELS
        self.hold_applies_expected = parse_hold_applies(meta.get("hold_applies", ""))

    def block(self, channel, reason):
        text = f"unpredictable {channel.number} {len(channel.beats)} epoch {self.epoch}: {reason}"
        if text not in self.blocked:
            self.blocked.append(text)

    # Register writes
    def write(self, cycle, address, data):
        if address >= 0x2000 or address < 0x1000:
            return
        channel = self.channels[(address - 0x1000) >> 6]
        offset = address & 0x3F
        if offset == EVENT:
            channel.event_clears.append((cycle, data))
            channel.w1c_edges.append((cycle + W1C_CLEAR_EDGE, data & EVENT_BITS))
            return
        if offset == EVENT_MASK:
            channel.event_mask = data & EVENT_BITS
            return
        if offset in CFG_RESET:
            channel.shadow[offset] = data & CFG_MASK[offset]
            channel.shadow_written.append(cycle)
            return
        if offset != CTRL:
            return
        enable = data & 1
        was_draining = channel.drain
        if channel.enable and not enable:
            channel.drain = 1
            channel.restart = 1
        channel.enable = enable
        hold = (data >> 1) & 1
        if hold and not channel.loop_hold:
            # A report of a pass still in flight may land on either side of the clear
            channel.scurve_sum = 0
            channel.scurve_count = 0
            channel.scurve_pilots = 0
            channel.scurve_known = channel.last_sample + SCURVE_QUIET <= cycle
            channel.scurve_clears.append(cycle + SCURVE_CLEAR_CYCLE)
        channel.loop_hold = hold
        if data & (1 << 9):
            channel.restart = 1
        if data & (1 << 10):
            channel.drain = 1
        if data & (1 << 8) and not channel.commit:
            channel.commit = 1
            channel.commit_trace = {"channel": channel.number, "write": cycle, "request": None,
                                    "apply": None}
            self.commits.append(channel.commit_trace)
        if channel.drain and not was_draining:
            self.run_drain(channel, cycle)
        if channel.commit:
            self.try_commit_now(channel, cycle)

    def try_commit_now(self, channel, cycle):
        """Register-side copy while the channel is disabled."""
        if not channel.enable:
            channel.active = channel.shadow_config()
            self.finish_commit(channel, cycle, "copied while disabled")

    def finish_commit(self, channel, cycle, how):
        channel.commit = 0
        channel.record.commit_cleared()
        if channel.commit_trace is not None:
            channel.commit_trace["apply"] = (cycle, how)
            channel.commit_trace = None

    def run_drain(self, channel, cycle):
        self.epoch_exact = False
        config = channel.active
        for _ in range(bx.HOLD_DEPTH):
            beat = channel.model.drain_pass(config)
            if beat is not None:
                self.emit(channel, beat)
        channel.drain_cycle = cycle

    def read(self, cycle, address, data):
        """A read of CTRL that shows RESTART or DRAIN clear proves that the
        clear or the drain has completed. A read of the S-curve registers is
        compared once the channel has been quiet long enough, and a read of
        LOCK_COUNT, CLASS_COUNT, EVENT or CORRECTION_COUNT wherever the logs
        decide it."""
        if 0x1000 <= address < 0x2000 and (address & 0x3F) in (LOCK_COUNT, CLASS_COUNT, EVENT):
            self.predict_read(cycle, self.channels[(address - 0x1000) >> 6], address & 0x3F, data)
        if CORRECTION_BASE <= address < CORRECTION_BASE + 4 * bx.NUM_CHANNELS and address % 4 == 0:
            self.predict_read(cycle, self.channels[(address - CORRECTION_BASE) >> 2],
                              CORRECTION_BASE, data)
        if 0x1000 <= address < 0x2000 and (address & 0x3F) in (SCURVE_SUM, SCURVE_COUNT):
            channel = self.channels[(address - 0x1000) >> 6]
            offset = address & 0x3F
            model = channel.scurve_sum if offset == SCURVE_SUM else channel.scurve_count
            name = "SCURVE_SUM" if offset == SCURVE_SUM else "SCURVE_COUNT"
            comparable = channel.scurve_known and channel.last_sample + SCURVE_QUIET <= cycle
            words = channel.scurve_words(cycle)
            self.status_reads.append({"cycle": cycle, "channel": channel.number, "name": name,
                                      "seen": data,
                                      "expected": 0 if words is None else words[offset == SCURVE_COUNT],
                                      "mask": 0 if words is None else 0xFFFFFFFF})
            self.scurve_reads.append({"cycle": cycle, "channel": channel.number, "name": name,
                                      "seen": data, "model": channel.scurve_sum,
                                      "model_count": channel.scurve_count,
                                      "pilots": channel.scurve_pilots,
                                      "expected": model & 0xFFFFFFFF, "comparable": comparable})
        if IQ_COEFF_BASE <= address < IQ_COEFF_END and address % 4 == 0:
            channel = self.channels[(address - IQ_COEFF_BASE) >> 2]
            expected, mask = channel.coefficient_read(cycle)
            self.coefficient_reads.append({"cycle": cycle, "channel": channel.number,
                                           "name": "IQ_COEFF", "seen": data, "expected": expected,
                                           "mask": mask})
        if 0x1000 <= address < 0x2000 and (address & 0x3F) == CTRL:
            channel = self.channels[(address - 0x1000) >> 6]
            if channel.drain and not (data >> 10) & 1:
                channel.drain = 0
            if channel.restart and not (data >> 9) & 1 and not channel.drain:
                self.clear(channel, cycle)

    def predict_read(self, cycle, channel, offset, data):
        """Register value that a read logged at a cycle must return."""
        (slips, losses, changes, ambiguous, corrections), decided = channel.counts(cycle)
        if offset == CORRECTION_BASE:
            expected, mask = corrections, 0xFFFFFFFF if decided else 0
            name = "CORRECTION_COUNT"
        elif offset == EVENT:
            expected, mask = channel.event_word(cycle)
            name = "EVENT"
        elif offset == LOCK_COUNT:
            expected, mask = losses << 16 | slips, 0xFFFFFFFF if decided else 0
            name = "LOCK_COUNT"
        else:
            expected, mask = ambiguous << 16 | changes, 0xFFFFFFFF if decided else 0
            name = "CLASS_COUNT"
        self.status_reads.append({"cycle": cycle, "channel": channel.number, "name": name,
                                  "seen": data, "expected": expected, "mask": mask})

    def clear(self, channel, cycle):
        if channel.commit:
            if any(written > channel.restart_cycle for written in channel.shadow_written):
                self.block(channel, "shadow written between restart and clear")
            channel.active = channel.shadow_config()
            self.finish_commit(channel, cycle, "copied at the clear")
        channel.model.clear()
        channel.restart = 0
        channel.sample_count = 0
        channel.record.clear()
        channel.last_frame_lock = 0

    # Samples
    def sample(self, cycle, tdest, data):
        self.counters["INPUT_COUNT"] += 1
        if tdest >= bx.NUM_CHANNELS:
            self.counters["DISCARD_COUNT"] += 1
            return
        channel = self.channels[tdest]
        if channel.drain or channel.restart:
            # A drain takes at least HOLD_DEPTH spaced passes, and the clear
            # follows it, so only samples inside that span are surely dropped.
            surely = channel.drain and cycle + 1 < channel.drain_cycle + 2 + 4 * bx.HOLD_DEPTH
            if not surely:
                self.block(channel, f"sample at cycle {cycle} while a drain or restart may "
                                    f"have completed, hold samples until CTRL reads them clear")
            self.counters["DISCARD_COUNT"] += 1
            self.epoch_exact = False
            return
        if not channel.enable:
            self.counters["DISCARD_COUNT"] += 1
            self.epoch_exact = False
            return
        channel.last_sample = cycle
        config = channel.active
        commit_pending = channel.commit
        applied_now = channel.record.queue(channel.commit, channel.sample_count)
        if applied_now:
            # The applying sample carries the shadow and clears the request
            config = channel.shadow_config()
            channel.active = config
            commit_pending = 0
            self.finish_commit(channel, cycle, f"sample {channel.sample_count}")
        beats, apply_count, record = channel.model.sample_pass(data, channel.sample_count, config,
                                                               channel.loop_hold, commit_pending)
        if record is not None:
            if self.trace is not None:
                trace_symbol(self.trace, channel.number, record)
            self.note_reports(channel, cycle, record)
            channel.note_flags(cycle, record["flags"])
            if record["class_event"] is not None:
                self.note_verdict(channel, cycle, record["class_event"])
            if channel.number in self.iq_channels and record["flags"]["first_payload"]:
                self.note_coefficient(channel, cycle, record)
            channel.note_coefficient_word(cycle)
            if channel.loop_hold and channel.model.derotator.applied is not None:
                self.hold_applies[channel.number] += 1
            if channel.loop_hold:
                channel.scurve_sum += record["error"]
                channel.scurve_count += 1
                flags = record["flags"]
                channel.scurve_pilots += int(bool(flags["frame_lock"] and flags["pilot"]))

        # Take the request of a symbol that sees the commit unlocked or at a frame start
        if apply_count is not None and channel.record.request(channel.commit, apply_count,
                                                              applied_now):
            if channel.commit_trace is not None:
                channel.commit_trace["request"] = (cycle, channel.sample_count, record["flags"])
        channel.sample_count = (channel.sample_count + 1) % 256
        for beat in beats:
            self.emit(channel, beat)

    def note_reports(self, channel, cycle, record):
        """Keep the event and counter reports of a symbol pass with the edges
        at which they can change the registers."""
        issue = self.issue.get(cycle) if self.epoch_exact else None
        if issue is None:
            issue_range = (cycle + ISSUE_EARLIEST, cycle + ISSUE_EARLIEST + QUEUE_WAIT_LIMIT)
        else:
            issue_range = (issue, issue)

        def edges(kind):
            return issue_range[0] + REPORT_EDGE[kind], issue_range[1] + REPORT_EDGE[kind]

        if channel.loop_hold:
            channel.scurve_reports.append((issue_range[0] + SCURVE_READ_CYCLE,
                                           issue_range[1] + SCURVE_READ_CYCLE,
                                           issue_range[0] + SCURVE_WRITE_EDGE,
                                           issue_range[1] + SCURVE_WRITE_EDGE, record["error"]))
        events = record["frame_events"]
        bits = ((EVENT_FRAME_ACQUIRED if events["lock_acquired"] else 0)
                | (EVENT_FRAME_LOST if events["lock_lost"] else 0)
                | (EVENT_SLIP if record["slip"] else 0)
                | (EVENT_CORRECTION if record["correction"] else 0)
                | (EVENT_IQ_CLAMP if record["iq_clamp"] else 0))
        if bits:
            channel.add_report(*edges("frame"), events=bits, slips=int(bool(record["slip"])),
                               losses=int(events["lock_lost"]),
                               corrections=int(bool(record["correction"])))
        if record["lock_event"] == "lost":
            channel.add_report(*edges("lock"), events=EVENT_PHASE_LOST)
        verdict = record["class_event"]
        if verdict is not None:
            bits = ((EVENT_CHANGE if verdict["change"] else 0)
                    | (EVENT_AMBIGUITY if verdict["ambiguous"] else 0))
            channel.add_report(*edges("class"), events=bits, changes=int(bool(verdict["change"])),
                               ambiguous=int(bool(verdict["ambiguous"])))

    def note_verdict(self, channel, cycle, event):
        bits = (EVENT_CHANGE if event["change"] else 0) | (EVENT_AMBIGUITY if event["ambiguous"] else 0)
        channel.class_events.append((cycle, bits))
        self.verdicts.append((channel.number, self.epoch, channel.model.symbol_total - 1, cycle, event))

    def note_coefficient(self, channel, cycle, record):
        applied = channel.model.derotator.applied
        self.iq_frames.append((channel.number, self.epoch, channel.model.symbol_total - 1, cycle,
                               record["iq_coeff"], applied, record["iq_clamp"]))

    def emit(self, channel, beat):
        tdata, tuser = beat
        self.expected.append((channel.number, self.epoch, len(channel.beats), tdata, tuser))
        channel.beats.append(beat)
        self.counters["OUTPUT_COUNT"] += 1

    def reset(self):
        self.epoch += 1
        self.epoch_exact = self.exact
        for channel in self.channels:
            channel.model = bx.ChannelModel(channel.number)
            channel.reset_registers()
        self.counters = {"INPUT_COUNT": 0, "DISCARD_COUNT": 0, "OUTPUT_COUNT": 0}

    def run(self):
        events = []
        for cycle, kind, address, data, response in self.host:
            if kind == "W":
                events.append((cycle + WRITE_TO_SAMPLE, 0, "W", address, data, cycle))
            else:
                events.append((cycle + 2, 0, "R", address, data, cycle))
        for cycle, tdest, data in self.inputs:
            events.append((cycle, 1, "S", tdest, data, cycle))
        for low, high in self.resets:
            events.append((low, -1, "X", 0, 0, low))
        events.sort(key=lambda e: (e[0], e[1]))
        for _, _, kind, first, second, cycle in events:
            if kind == "X":
                self.reset()
            elif kind == "W":
                if first < 0x2000 and first >= 0x1000 and (first & 0x3F) == CTRL and second & (1 << 9):
                    self.channels[(first - 0x1000) >> 6].restart_cycle = cycle
                self.write(cycle, first, second)
            elif kind == "R":
                self.read(cycle, first, second)
            else:
                self.sample(cycle, first, second)
        for channel in self.channels:
            if channel.restart:
                self.block(channel, "restart never seen complete in host.log")


def parse_hold_applies(text):
    """Increments that a run expects applied under loop hold, as CHANNEL:COUNT
    pairs separated by commas."""
    expected = {}
    for pair in text.split(","):
        if not pair.strip():
            continue
        try:
            channel, count = (int(part, 10) for part in pair.split(":"))
        except ValueError:
            raise ModelError(f"meta.txt: hold_applies: cannot parse {pair!r}") from None
        if not 0 <= channel < bx.NUM_CHANNELS:
            raise ModelError(f"meta.txt: hold_applies: no channel {channel}")
        expected[channel] = count
    return expected


def check_hold_applies(runner):
    """Count the coefficient increments that a pass with loop hold set applied
    against the run's expectation."""
    failures = 0
    for channel, count in sorted(runner.hold_applies_expected.items()):
        applied = runner.hold_applies[channel]
        verdict = "ok" if applied == count else "FAILED"
        failures += applied != count
        log(f"run_model: channel {channel}: {applied} increments applied under loop hold, "
            f"{count} expected: {verdict}")
    return failures


def compare_masked_reads(reads):
    """Compare register reads under the mask of the bits the logs decide, and
    return the counts of reads compared and of reads that differ."""
    failures = 0
    checked = 0
    for read in reads:
        if read["mask"] == 0:
            continue
        checked += 1
        if (read["seen"] ^ read["expected"]) & read["mask"]:
            failures += 1
            if failures <= 30:
                log(f"run_model: case: channel {read['channel']}, {read['name']} read at cycle "
                    f"{read['cycle']}: expected {read['expected']:08x} under mask "
                    f"{read['mask']:08x}, seen {read['seen']:08x}")
    return checked, failures


def check_coefficient_reads(runner):
    """Compare every IQ_COEFF read whose value the logs decide."""
    checked, failures = compare_masked_reads(runner.coefficient_reads)
    if runner.coefficient_reads:
        log(f"run_model: {checked} of {len(runner.coefficient_reads)} IQ_COEFF reads compared, "
            f"{failures} differ")
    return failures


def report_commits(runner, run_dir):
    """Write where every commit fell against the channel's frame lock changes."""
    with open(os.path.join(run_dir, "commits.log"), "w") as handle:
        handle.write("# channel write_cycle nearest_lock_change distance request_sample "
                     "request_lock request_start applied_by, written by dv/model/run_model.py\n")
        for trace in runner.commits:
            channel = runner.channels[trace["channel"]]
            nearest = min(channel.lock_changes, key=lambda change: abs(change[0] - trace["write"]),
                          default=None)
            distance = "-" if nearest is None else trace["write"] - nearest[0]
            change = "-" if nearest is None else f"{nearest[0]}:{nearest[1]}"
            request = trace["request"]
            if request is None:
                seen = "- - -"
            else:
                seen = f"{request[1]} {request[2]['frame_lock']} {request[2]['frame_start']}"
            applied = "pending" if trace["apply"] is None else trace["apply"][1].replace(" ", "_")
            handle.write(f"{trace['channel']} {trace['write']} {change} {distance} {seen} "
                         f"{applied}\n")
    if runner.commits:
        log(f"run_model: {len(runner.commits)} commits traced in commits.log")


def check_scurve_reads(runner):
    """Compare the S-curve register reads that the model can predict."""
    failures = 0
    checked = 0
    for read in runner.scurve_reads:
        if not read["comparable"]:
            continue
        checked += 1
        if read["seen"] != read["expected"]:
            failures += 1
            log(f"run_model: case: channel {read['channel']}, {read['name']} read at cycle "
                f"{read['cycle']}: expected {read['expected']:08x}, seen {read['seen']:08x}")
    if runner.scurve_reads:
        log(f"run_model: {checked} of {len(runner.scurve_reads)} S-curve register reads "
            f"compared, {failures} differ")
    return failures


def check_status_reads(runner):
    """Compare the LOCK_COUNT, CLASS_COUNT, EVENT and S-curve reads of a run
    whose issue cycles are exact, under the mask of the bits the logs decide."""
    if not runner.exact:
        return 0
    checked, failures = compare_masked_reads(runner.status_reads)
    log(f"run_model: {checked} of {len(runner.status_reads)} LOCK_COUNT, CLASS_COUNT, EVENT, "
        f"CORRECTION_COUNT and S-curve reads compared, {failures} differ")
    if checked == 0:
        log("run_model: FAILED: the run declares exact status reads, but none was compared")
        return 1
    return failures


def report_boundaries(runner):
    """Count the host writes that fall within two cycles of the rule's
    boundary, which tells how closely a run met its updates."""
    if not runner.exact:
        return
    w1c = 0
    holds = 0
    for channel in runner.channels:
        for edge, data in channel.w1c_edges:
            w1c += any(abs(low - edge) <= 2 for low, high, events, *_ in channel.reports
                       if low == high and events & data)
        for clear in channel.scurve_clears:
            holds += any(abs(read_low - clear) <= 2
                         for read_low, read_high, *_ in channel.scurve_reports
                         if read_low == read_high)
    same = 0
    for read in runner.status_reads:
        channel = runner.channels[read["channel"]]
        writes = [low for low, high, events, *steps in channel.reports if low == high]
        if read["name"].startswith("SCURVE"):
            writes = [low for _, _, low, high, _ in channel.scurve_reports if low == high]
        same += read["cycle"] + 1 in writes
    log(f"run_model: {w1c} W1C writes of EVENT and {holds} LOOP_HOLD clears within two cycles "
        f"of an update, {same} reads in the write cycle of an update")

    # Group the slip and frame lock loss updates of all channels into bursts
    for name, bit in (("slip", EVENT_SLIP), ("frame lock loss", EVENT_FRAME_LOST)):
        edges = sorted(low for channel in runner.channels
                       for low, high, events, *_ in channel.reports if events & bit)
        bursts = []
        for edge in edges:
            if bursts and edge - bursts[-1][1] <= QUEUE_WAIT_LIMIT:
                bursts[-1] = (bursts[-1][0], edge, bursts[-1][2] + 1)
            else:
                bursts.append((edge, edge, 1))
        for first, last, count in bursts:
            log(f"run_model: {count} {name} updates in cycles {first} to {last}")


def write_outputs(runner, run_dir):
    with open(os.path.join(run_dir, "expected.log"), "w") as handle:
        handle.write("# expected beats: channel epoch index tdata tuser, written by dv/model/run_model.py\n")
        for low, high in runner.resets:
            handle.write(f"reset {low} {high}\n")
        for text in runner.blocked:
            handle.write(text + "\n")
        for channel, epoch, index, tdata, tuser in runner.expected:
            handle.write(f"{channel} {epoch} {index} {tdata:012x} {tuser:03x}\n")
    with open(os.path.join(run_dir, "status.log"), "w") as handle:
        handle.write("# register values expected once the run is idle: name value, or address name "
                     "channel value, written by dv/model/run_model.py\n")
        for name, value in runner.counters.items():
            handle.write(f"{name} {value & 0xFFFFFFFF:08x}\n")
        for channel in runner.channels:
            model = channel.model
            base = 0x1000 + 0x40 * channel.number
            handle.write(f"{base + 0x30:04x} SYMBOL_COUNT {channel.number} "
                         f"{model.symbol_total & 0xFFFFFFFF:08x}\n")
            handle.write(f"{base + 0x34:04x} LOCK_COUNT {channel.number} "
                         f"{(min(model.lock_losses, 0xFFFF) << 16) | min(model.slips, 0xFFFF):08x}\n")
            status = model.status_word(channel.enable, channel.commit, channel.restart, channel.drain)
            handle.write(f"{base + 0x20:04x} STATUS {channel.number} {status:08x}\n")
            handle.write(f"{base + 0x24:04x} SNR {channel.number} {model.snr_report:08x}\n")
            handle.write(f"{base + 0x28:04x} FREQ {channel.number} {model.freq & 0xFFFFFFFF:08x}\n")
            handle.write(f"{base + 0x2c:04x} GAIN {channel.number} {model.gain:08x}\n")
            handle.write(f"{base + 0x1c:04x} CLASS_COUNT {channel.number} {model.class_count():08x}\n")
            handle.write(f"{CORRECTION_BASE + 4 * channel.number:04x} CORRECTION_COUNT "
                         f"{channel.number} {min(model.corrections, 0xFFFF):08x}\n")
            handle.write(f"{base + EVENT_MASK:04x} EVENT_MASK {channel.number} "
                         f"{channel.event_mask:08x}\n")
            value, mask = channel.class_event_bits()
            handle.write(f"{base + EVENT:04x} EVENT_CLASS {channel.number} {value:08x} {mask:08x}\n")
            value, mask = channel.event_word()
            handle.write(f"{base + EVENT:04x} EVENT {channel.number} {value:08x} {mask:08x}\n")
            handle.write(f"{IQ_COEFF_BASE + 4 * channel.number:04x} IQ_COEFF {channel.number} "
                         f"{model.iq_coeff_word():08x}\n")
    with open(os.path.join(run_dir, "verdicts.log"), "w") as handle:
        handle.write("# classifier verdicts: channel epoch symbol cycle constellation ambiguous change "
                     "E0..E3 Q0..Q3, written by dv/model/run_model.py\n")
        for number, epoch, symbol, cycle, event in runner.verdicts:
            handle.write(f"{number} {epoch} {symbol} {cycle} {event['constellation']} "
                         f"{int(event['ambiguous'])} {int(event['change'])} "
                         + " ".join(str(v) for v in event["sums"] + event["squares"]) + "\n")


def write_coefficients(runner, run_dir):
    """Coefficient of each traced channel at the first payload symbol of every frame."""
    with open(os.path.join(run_dir, "iq_frames.log"), "w") as handle:
        handle.write("# corrector coefficient at frame position 36: channel epoch symbol cycle "
                     "w_i w_q increment_i increment_q clamp, w and the increment in units of "
                     "2^-14, written by dv/model/run_model.py\n")
        for number, epoch, symbol, cycle, coeff, applied, clamped in runner.iq_frames:
            increment = "- -" if applied is None else f"{applied[0]} {applied[1]}"
            handle.write(f"{number} {epoch} {symbol} {cycle} {coeff[0]} {coeff[1]} {increment} "
                         f"{int(clamped)}\n")
    log(f"run_model: {len(runner.iq_frames)} frames of channels "
        f"{', '.join(str(c) for c in sorted(runner.iq_channels))} in iq_frames.log")


def trace_symbol(handle, channel, record):
    """One line per derotated symbol for the detector study."""
    flags = record["flags"]
    handle.write(f"{channel} {int(bool(flags['frame_lock']))} {int(bool(flags['pilot']))} "
                 f"{flags['frame_position']} {flags['pilot_label']} {int(bool(flags.get('class_window')))} "
                 f"{int(bool(flags.get('class_applied')))} {flags.get('class_constellation', 0)} "
                 f"{record['symbol'][0]} {record['symbol'][1]} {record['error']} {int(record['phase_lock'])}\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("run_dir")
    parser.add_argument("--trace", help="write every derotated symbol with its flags to this file")
    parser.add_argument("--iq-frames", type=int, action="append", default=[], metavar="CHANNEL",
                        help="write the corrector coefficient of this channel at every frame to "
                             "iq_frames.log, repeat for more channels")
    args = parser.parse_args()
    for number in args.iq_frames:
        if not 0 <= number < bx.NUM_CHANNELS:
            parser.error(f"--iq-frames {number}: no such channel")
    log(f"run_model: reading {args.run_dir}")
    try:
        meta = read_meta(os.path.join(args.run_dir, "meta.txt"))
        inputs = read_inputs(os.path.join(args.run_dir, "inputs.log"))
        host = read_host(os.path.join(args.run_dir, "host.log"))
        log(f"run_model: {len(inputs)} samples, {len(host)} host transactions, "
            f"{len(meta.get('reset_cycles', '').split(',')) // 2} resets")
        runner = Runner(inputs, host, meta)
        runner.iq_channels = set(args.iq_frames)
        if args.trace:
            runner.trace = open(args.trace, "w")
            runner.trace.write("# channel frame_lock pilot position pilot_label class_window "
                               "class_applied class_constellation symbol_i symbol_q error phase_lock\n")
        runner.run()
        if runner.trace is not None:
            runner.trace.close()
    except (OSError, ModelError, NotImplementedError) as error:
        log(f"run_model: FAILED: {error}")
        return 2
    write_outputs(runner, args.run_dir)
    if runner.iq_channels:
        write_coefficients(runner, args.run_dir)
    for text in runner.blocked:
        log(f"run_model: {text}")
    report_commits(runner, args.run_dir)
    failures = check_scurve_reads(runner)
    failures += check_status_reads(runner)
    failures += check_coefficient_reads(runner)
    failures += check_hold_applies(runner)
    report_boundaries(runner)
    for channel in runner.channels:
        counted, _ = channel.counts()
        model = channel.model
        if counted != [min(model.slips, 0xFFFF), min(model.lock_losses, 0xFFFF),
                       min(model.class_changes, 0xFFFF), min(model.class_ambiguous, 0xFFFF),
                       min(model.corrections, 0xFFFF)]:
            log(f"run_model: FAILED: channel {channel.number}: the reports count "
                f"{' '.join(str(v) for v in counted)}, the channel model disagrees")
            failures += 1
    if os.path.exists(os.path.join(args.run_dir, "scurve.txt")):
        try:
            failures += scurve.check_windows(args.run_dir, runner.scurve_reads,
                                             meta.get("seed", "?"), log)
        except (OSError, ValueError) as error:
            log(f"run_model: FAILED: {error}")
            return 2
    log(f"run_model: {len(runner.expected)} beats expected, {len(runner.blocked)} unpredictable "
        f"sections, written to expected.log and status.log")
    if runner.blocked:
        log("run_model: the comparison will fail on the unpredictable sections")
    if failures:
        log(f"run_model: FAILED: {failures} register reads, S-curve windows or loop hold applies "
            f"differ from the model")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
