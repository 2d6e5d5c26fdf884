# Bit-accurate constellation classifier
import numpy as np

WINDOW = 128
CANDIDATES = 4
FIRST_POSITION = 36
VERDICT_POSITION = FIRST_POSITION + WINDOW
STORE_POSITION = VERDICT_POSITION + 1
APPLY_POSITION = STORE_POSITION + 1
HELD_LAST_POSITION = 1475
ERROR_LIMIT = 31
HANDICAP = 64

# Ceiling on the log2 square sum of a winner, and on that of the 8PSK
# candidate whatever won, 8 fractional bits
CEILINGS = (3840, 3584, 3584, 3136)
LEVEL_CANDIDATE = 1
LEVEL_CEILING = 3712

# Map the announced modes to their constellations
MODE_BLIND = 0
ANNOUNCED = {1: 0, 2: 1, 3: 2, 4: 3}

# Turn by +6 degrees, Q.12
TURN_COS = 4074
TURN_SIN = 428

# Tabulate the mantissa of the log2 score, 8 fractional bits
LOG_TABLE = [int(256 * np.log2(1 + m / 64) + 0.5) for m in range(64)]

# Place the full decisions in Q4.12
QPSK_LEVEL = 2896
PSK_AXIS = 4096
QAM16_THRESHOLD = 2591
QAM16_LEVELS = (1295, 3886)
QAM64_THRESHOLDS = (1264, 2528, 3792)
QAM64_LEVELS = (632, 1896, 3160, 4424)


def _sign(value):
    return np.where(value < 0, -1, 1)


def _sgn(value):
    return np.sign(value).astype(np.int64)


def turn(symbol_i, symbol_q):
    """Derotated symbol turned by the classifier offset, Q4.12."""
    i = np.asarray(symbol_i, dtype=np.int64)
    q = np.asarray(symbol_q, dtype=np.int64)
    out_i = np.clip((i * TURN_COS - q * TURN_SIN + 2048) >> 12, -32768, 32767)
    out_q = np.clip((i * TURN_SIN + q * TURN_COS + 2048) >> 12, -32768, 32767)
    return out_i, out_q


def decision(w_i, w_q, candidate):
    """Full decision of one candidate in Q4.12."""
    a = np.abs(w_i)
    b = np.abs(w_q)
    s_i = _sign(w_i)
    s_q = _sign(w_q)
    if candidate == 0:
        return s_i * QPSK_LEVEL, s_q * QPSK_LEVEL
    if candidate == 1:
        axis_i = 128 * b < 53 * a
        axis_q = 128 * a < 53 * b
        d_i = np.where(axis_i, s_i * PSK_AXIS, np.where(axis_q, 0, s_i * QPSK_LEVEL))
        d_q = np.where(axis_i, 0, np.where(axis_q, s_q * PSK_AXIS, s_q * QPSK_LEVEL))
        return d_i, d_q
    if candidate == 2:
        return (s_i * np.where(a < QAM16_THRESHOLD, *QAM16_LEVELS),
                s_q * np.where(b < QAM16_THRESHOLD, *QAM16_LEVELS))

    def level(m):
        return np.select([m < t for t in QAM64_THRESHOLDS], QAM64_LEVELS[:3], QAM64_LEVELS[3])
    return s_i * level(a), s_q * level(b)


def errors(symbol_i, symbol_q):
    """Error words of the four e3 detectors for derotated symbols, shape
    (4,) + the symbols' shape."""
    w_i, w_q = turn(symbol_i, symbol_q)
    words = []
    for candidate in range(CANDIDATES):
        a_i, a_q = decision(w_i, w_q, candidate)
        x = _sgn(w_i) * (w_q - a_q) - _sgn(w_q) * (w_i - a_i)
        words.append(np.clip((x + 64) >> 7, -ERROR_LIMIT, ERROR_LIMIT))
    return np.array(words, dtype=np.int64)


def window_sums(symbols_i, symbols_q):
    """Sums of the error words and of their squares over the last axis."""
    e = errors(symbols_i, symbols_q)
    return e.sum(axis=-1), (e * e).sum(axis=-1)


def log_score(value):
    """log2 of a positive integer with 8 fractional bits, from its leading
    one and the six bits below it, and 0 for 0."""
    if value == 0:
        return 0
    lead = value.bit_length() - 1
    mantissa = ((value << 6) >> lead) & 63
    return 256 * lead + LOG_TABLE[mantissa]


def ranks(sums, squares):
    """Handicapped log score R of each eligible candidate, None otherwise."""
    out = []
    for candidate in range(CANDIDATES):
        total = int(sums[candidate])
        if total <= 0:
            out.append(None)
            continue
        out.append(2 * log_score(total) - log_score(int(squares[candidate])) - HANDICAP * candidate)
    return out


def verdict(sums, squares):
    """Best candidate of one window by its score alone (0 QPSK, 1 8PSK,
    2 16-QAM, 3 64-QAM), or None when no sum is positive. The lower order
    wins a tie."""
    best = None
    best_rank = None
    for candidate, rank in enumerate(ranks(sums, squares)):
        if rank is not None and (best_rank is None or rank > best_rank):
            best = candidate
            best_rank = rank
    return best


def below_ceiling(candidate, squares):
    """The candidate's log2 square sum is at or under its ceiling."""
    return log_score(int(squares[candidate])) <= CEILINGS[candidate]


def level_kept(squares):
    """The 8PSK candidate's log2 square sum is at or under the level
    ceiling, so the window is not far weaker than the gain's target."""
    return log_score(int(squares[LEVEL_CANDIDATE])) <= LEVEL_CEILING


def confirmed_verdict(sums, squares):
    """Winner of one window: the best candidate when it lies at or under its
    ceiling and the window passes the level ceiling, else None. A best
    candidate that fails is not replaced by the runner-up."""
    best = verdict(sums, squares)
    if best is None or not below_ceiling(best, squares) or not level_kept(squares):
        return None
    return best


def classify_window(symbols_i, symbols_q):
    sums, squares = window_sums(symbols_i, symbols_q)
    return confirmed_verdict(sums, squares), sums, squares


class ClassifierState:
    """Accumulators of one channel's window."""

    def __init__(self):
        self.count = 0
        self.sums = [0] * CANDIDATES
        self.squares = [0] * CANDIDATES

    def add(self, symbol_i, symbol_q):
        """Accumulate one payload symbol. Returns True when the window is full."""
        e = errors(symbol_i, symbol_q)
        for candidate in range(CANDIDATES):
            word = int(e[candidate])
            self.sums[candidate] += word
            self.squares[candidate] += word * word
        self.count += 1
        return self.count == WINDOW


class ClassTrack:
    """Classifier fields of a channel's track bank and its share of the union."""

    def __init__(self):
        self.constellation = 0
        self.known = False
        self.armed = False
        self.window = ClassifierState()
        self.winner = None
        self.held = False


def window_open(track, flags, mode):
    """A pass of a classified frame, judged on the track word the pass read."""
    return mode == MODE_BLIND and bool(flags["frame_lock"]) and track.armed


def frame_pass(track, frame, flags, mode, symbol_i, symbol_q):
    """Class flags and classifier work of one frame pass. Sets class_window,
    class_applied and class_constellation in flags from the word the pass
    read, and returns the class event of a verdict pass, else None."""
    locked = bool(flags["frame_lock"])
    position = flags["frame_position"]
    classified = window_open(track, flags, mode)

    # Flags from the word the pass read
    flags["class_window"] = 0
    flags["class_applied"] = 0
    flags["class_constellation"] = 0
    if mode in ANNOUNCED and locked:
        flags["class_applied"] = 1
        flags["class_constellation"] = ANNOUNCED[mode]
    elif mode == MODE_BLIND and locked:
        inside = classified and FIRST_POSITION <= position <= STORE_POSITION
        held = classified and position >= APPLY_POSITION and track.held
        flags["class_window"] = int(inside or held)
        flags["class_applied"] = int(track.known and not inside)
        flags["class_constellation"] = track.constellation

    # Timing hold of the symbol two ahead, from the union word the pass read
    ahead = position + 2 if locked else 0
    flags["timing_hold"] = int(classified and (
        FIRST_POSITION <= ahead <= APPLY_POSITION
        or (APPLY_POSITION < ahead <= HELD_LAST_POSITION and track.held)))

    # Window, verdict and store passes
    event = None
    store = False
    if classified:
        if position == FIRST_POSITION:
            track.window = ClassifierState()
        if FIRST_POSITION <= position < VERDICT_POSITION:
            track.window.add(symbol_i, symbol_q)

            # Bit 119 of the sums layout is the sign of the 64-QAM error sum
            track.held = track.window.sums[CANDIDATES - 1] < 0
        elif position == VERDICT_POSITION:
            track.winner = confirmed_verdict(track.window.sums, track.window.squares)
            track.held = (track.winner is None and track.known
                          and not level_kept(track.window.squares))
            kept = track.constellation
            event = {"constellation": kept if track.winner is None else track.winner,
                     "ambiguous": track.winner is None,
                     "change": track.winner is not None and track.known and track.winner != kept,
                     "sums": list(track.window.sums), "squares": list(track.window.squares)}
        elif position == STORE_POSITION:
            store = True
    elif locked and track.armed and mode != MODE_BLIND and position == VERDICT_POSITION:
        # Clear the union so that a held word never outlives its blind frames
        track.held = False

    # Class fields of the track word
    if mode in ANNOUNCED:
        track.constellation = ANNOUNCED[mode]
        track.known = True
    elif store and track.winner is not None:
        track.constellation = track.winner
        track.known = True

    # Arm at a frame start after the handoff, disarm without frame lock
    if not locked:
        track.armed = False

        # Write the differential window over the union
        track.held = False
    elif position == 0:
        track.armed = bool(frame.handed_off)
    return event
