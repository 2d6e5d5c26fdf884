# Bit-accurate constellation classifier
import numpy as np

WINDOW = 128
CANDIDATES = 4
MARGIN_QUARTERS = 1

# Turn by +6 degrees, Q1.14
TURN_COS = 16294
TURN_SIN = 1713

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
    out_i = (i * TURN_COS - q * TURN_SIN + (1 << 13)) >> 14
    out_q = (i * TURN_SIN + q * TURN_COS + (1 << 13)) >> 14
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
        words.append(np.clip((x + 16) >> 5, -512, 511))
    return np.array(words, dtype=np.int64)


def window_sums(symbols_i, symbols_q):
    """Sums of the error words and of their squares over the last axis."""
    e = errors(symbols_i, symbols_q)
    return e.sum(axis=-1), (e * e).sum(axis=-1)


def beats(rank_high, rank_low, steps):
    """True when candidate high, steps orders above candidate low, wins:
    log2(S_high) - log2(S_low) > MARGIN_QUARTERS * steps / 4, with
    S = sum * |sum| / squares and both sums positive."""
    sum_high, square_high = rank_high
    sum_low, square_low = rank_low
    left = (sum_high * sum_high * square_low) ** 4
    right = (sum_low * sum_low * square_high) ** 4 * (1 << (MARGIN_QUARTERS * steps))
    return left > right


def verdict(sums, squares):
    """Winner of one window (0 QPSK, 1 8PSK, 2 16-QAM, 3 64-QAM) or None when
    no score is positive."""
    best = None
    for candidate in range(CANDIDATES):
        total = int(sums[candidate])
        square = int(squares[candidate])
        if total <= 0 or square <= 0:
            continue
        if best is None or beats((total, square), (int(sums[best]), int(squares[best])),
                                 candidate - best):
            best = candidate
    return best


def classify_window(symbols_i, symbols_q):
    sums, squares = window_sums(symbols_i, symbols_q)
    return verdict(sums, squares), sums, squares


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
