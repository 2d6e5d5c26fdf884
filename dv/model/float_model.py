# Floating-point loop model
import numpy as np

CONSTELLATIONS = ("QPSK", "8PSK", "16QAM", "64QAM")
BITS = {"QPSK": 2, "8PSK": 3, "16QAM": 4, "64QAM": 6}
DETECTORS = ("e1", "e2", "e3", "e4", "e5")
LOOP_DELAY = 3

# Hierarchical 16-QAM parameters of the thesis, section 3.7.1.1
MDD16 = {"alpha": 0.7, "zeta": 2.0, "alpha2": 0.23, "alpha3": 0.23}

# Nested 64-QAM rings and axis sectors, chosen by analysis.py
MDD64 = {"axis_slopes": (0.0, 3 / 4, 0.0, 3 / 4, 1 / 32, 1 / 2, 1 / 32, 1 / 32, 0.0),
         "ring_position": 0.5}
RINGS64 = np.sqrt([2.0, 10.0, 18.0, 26.0, 34.0, 50.0, 58.0, 74.0, 98.0])
BLOCK_LEVELS64 = (1.0, 2.0, 3.0, 3.0, 4.0, 5.0, 5.0, 6.0, 7.0)


# Seedable noise source
class NoiseSource:
    """Reproducible stream built on the raw PCG64 output only.

    Gaussian values come from Box-Muller on 53-bit uniforms, so the
    sequence does not depend on NumPy's own distribution code.
    """

    def __init__(self, seed):
        self.bits = np.random.PCG64(seed)

    def uniform(self, count):
        raw = self.bits.random_raw(count).astype(np.uint64)
        return ((raw >> np.uint64(11)).astype(np.float64) + 0.5) / 2.0**53

    def integers(self, count, limit):
        raw = self.bits.random_raw(count).astype(np.uint64)
        return (raw % np.uint64(limit)).astype(np.int64)

    def gaussian(self, count):
        pairs = (count + 1) // 2
        u1 = self.uniform(pairs)
        u2 = self.uniform(pairs)
        radius = np.sqrt(-2.0 * np.log(u1))
        values = np.concatenate((radius * np.cos(2 * np.pi * u2), radius * np.sin(2 * np.pi * u2)))
        return values[:count]

    def complex_noise(self, count, variance):
        scale = np.sqrt(variance / 2.0)
        return scale * (self.gaussian(count) + 1j * self.gaussian(count))


# Constellation points indexed by label
def points(name):
    if name == "QPSK":
        labels = np.arange(4)
        return ((1 - 2 * (labels & 1)) + 1j * (1 - 2 * ((labels >> 1) & 1))) / np.sqrt(2)
    if name == "8PSK":
        table = np.zeros(8, dtype=complex)
        for n in range(8):
            table[n ^ (n >> 1)] = np.exp(1j * n * np.pi / 4)
        return table
    if name == "16QAM":
        table = np.zeros(16, dtype=complex)
        for label in range(16):
            i = (1 - 2 * (label & 1)) * (3 if label & 2 else 1)
            q = (1 - 2 * ((label >> 2) & 1)) * (3 if label & 8 else 1)
            table[label] = (i + 1j * q) / np.sqrt(10)
        return table
    if name == "64QAM":
        magnitude = {0: 1, 1: 3, 3: 5, 2: 7}
        table = np.zeros(64, dtype=complex)
        for label in range(64):
            i = (1 - 2 * (label & 1)) * magnitude[((label >> 1) & 1) * 2 + ((label >> 2) & 1)]
            q = (1 - 2 * ((label >> 3) & 1)) * magnitude[((label >> 4) & 1) * 2 + ((label >> 5) & 1)]
            table[label] = (i + 1j * q) / np.sqrt(42)
        return table
    raise ValueError(name)


SCALE = {"QPSK": np.sqrt(2), "8PSK": 1.0, "16QAM": np.sqrt(10), "64QAM": np.sqrt(42)}


def _sgn(x):
    return np.where(x < 0, -1.0, 1.0)


def _slice_odd(x, top):
    level = 2 * np.floor(x / 2) + 1
    return np.clip(level, -top, top)


# Full decisions
def decide_full(w, name):
    w = np.asarray(w, dtype=complex)
    if name == "QPSK":
        return (_sgn(w.real) + 1j * _sgn(w.imag)) / np.sqrt(2)
    if name == "8PSK":
        sector = np.round(np.angle(w) / (np.pi / 4))
        return np.exp(1j * sector * np.pi / 4)
    top = 3 if name == "16QAM" else 7
    s = SCALE[name]
    return (_slice_odd(w.real * s, top) + 1j * _slice_odd(w.imag * s, top)) / s


def label_of(decision, name):
    table = points(name)
    return np.argmin(np.abs(decision[..., None] - table[None, :]), axis=-1)


def _mdd16_levels(a, b, p):
    """Magnitudes of the thesis decision (3.53) and (3.54) in units of 1."""
    t = 4 - p["alpha"]
    z = 2 - p["zeta"]
    a2 = p["alpha2"]
    a3 = p["alpha3"]
    root10 = np.sqrt(10)

    # Select the in-phase level
    di = np.zeros_like(a)
    c1 = (a < 2) & (b < 2)
    c2 = ((a >= t) & (z <= b) & (b < 2)) | ((z <= a) & (a < 2) & (b >= t))
    c3 = (((a >= t) & (2 <= b) & (b < 2 + a2)) | ((a >= 2 + a3) & (2 + a2 <= b) & (b < t))
          | ((a >= 2) & (b >= t)))
    c4 = ((a >= t) & (b <= z)) | ((2 <= a) & (a < t) & (b <= 2 + a2))
    di = np.select([c1, c2, c3, c4], [1.0, 2.0, 3.0, root10], 0.0)

    # Select the quadrature level
    q1 = (b < 2) & (a < 2)
    q2 = ((b >= t) & (z <= a) & (a < 2)) | ((z <= b) & (b < 2) & (a >= t))
    q3 = (((b >= t) & (2 <= a) & (a < 2 + a3)) | ((b >= 2 + a2) & (2 + a3 <= a) & (a < t))
          | ((b >= 2) & (a >= t)))
    q4 = (((2 + a2 <= b) & (b < t) & (a <= 2 + a3)) | ((b >= t) & (a <= z))
          | ((2 <= b) & (b < 2 + a2) & (a <= 2)))
    dq = np.select([q1, q2, q3, q4], [1.0, 2.0, 3.0, root10], 0.0)
    return di, dq


def decide_hier16(w, params=MDD16):
    w = np.asarray(w, dtype=complex)
    s = np.sqrt(10)
    x = w.real * s
    y = w.imag * s
    di, dq = _mdd16_levels(np.abs(x), np.abs(y), params)
    return (_sgn(x) * di + 1j * _sgn(y) * dq) / s


def radius_estimate(a, b):
    """Largest projection on the directions 0, 22.5 and 45 degrees from the
    larger axis, within 1 % below the true radius."""
    large = np.maximum(a, b)
    small = np.minimum(a, b)
    return np.maximum.reduce([large, np.cos(np.pi / 8) * large + np.sin(np.pi / 8) * small,
                              (large + small) * np.sqrt(0.5)])


def ring_limits64(params=MDD64):
    inner = RINGS64[:-1]
    step = RINGS64[1:] - RINGS64[:-1]
    return (inner + params["ring_position"] * step) * (1 + np.cos(np.pi / 16)) / 2


def decide_hier64(w, params=MDD64):
    """Nested decision. The radius picks one of the nine rings of 64-QAM. In
    a sector next to the nearer axis, given by its slope, the decision lies on
    that axis at the ring radius, elsewhere on the diagonal at the mean of the
    ring point's two magnitudes."""
    w = np.asarray(w, dtype=complex)
    s = np.sqrt(42)
    x = w.real * s
    y = w.imag * s
    a = np.abs(x)
    b = np.abs(y)
    large = np.maximum(a, b)
    small = np.minimum(a, b)

    # Pick the ring, then the sector within it
    ring = np.searchsorted(ring_limits64(params), radius_estimate(a, b), side="right")
    slope = np.asarray(params["axis_slopes"])[ring]
    axis = small < slope * large
    block = np.asarray(BLOCK_LEVELS64)[ring]
    on_large = np.where(axis, RINGS64[ring], block)
    on_small = np.where(axis, 0.0, block)

    # Put the larger magnitude on the larger component, I on a tie
    swap = b > a
    di = np.where(swap, on_small, on_large)
    dq = np.where(swap, on_large, on_small)
    return (_sgn(x) * di + 1j * _sgn(y) * dq) / s


def decide_blind(w):
    w = np.asarray(w, dtype=complex)
    return (_sgn(w.real) + 1j * _sgn(w.imag)) / np.sqrt(2)


def decide(w, name, hierarchical=False):
    if hierarchical and name == "16QAM":
        return decide_hier16(w)
    if hierarchical and name == "64QAM":
        return decide_hier64(w)
    if name == "BLIND":
        return decide_blind(w)
    return decide_full(w, name)


# Lock detector thresholds per decision set: variance to enter, mean to enter, variance to leave
LOCK_THRESHOLDS = {
    ("QPSK", False): (819 / 4096, 200 / 1024, 1434 / 4096),
    ("8PSK", False): (287 / 4096, 130 / 1024, 389 / 4096),
    ("16QAM", False): (102 / 4096, 130 / 1024, 328 / 4096),
    ("16QAM", True): (901 / 4096, 100 / 1024, 328 / 4096),
    ("64QAM", False): (48 / 4096, 48 / 1024, 102 / 4096),
    ("64QAM", True): (900 / 4096, 48 / 1024, 102 / 4096),
}


class LockDetector:
    """Mean and variance lock detector in real arithmetic, one state per row.
    The mean of the hierarchical or nested error is averaged over 256 symbols,
    every other average over 64."""

    TICK = 64
    LOCK_TICKS = 8
    LOSS_TICKS = 3
    MEAN_LIMIT = 511 / 1024

    def __init__(self, rows, name, hierarchical):
        self.hierarchical = hierarchical and name in ("16QAM", "64QAM")
        self.enter, self.mean_limit, self.leave = LOCK_THRESHOLDS[(name, self.hierarchical)]
        self.mean = np.zeros(rows)
        self.moment = np.full(rows, 4095 / 4096)
        self.locked = np.zeros(rows, dtype=bool)
        self.count = np.zeros(rows, dtype=np.int64)

    def update(self, error, index):
        """Judge the old averages, then fold in the error of symbol index.
        Returns the masks of lock acquired and lock lost."""
        spread = self.moment - self.mean**2
        quiet = (spread < self.enter) & (np.abs(self.mean) < self.mean_limit)
        loud = spread >= self.leave
        tick = index % self.TICK == 0
        locked = self.locked
        acquired = ~locked & quiet & tick & (self.count == self.LOCK_TICKS - 1)
        lost = locked & loud & tick & (self.count == self.LOSS_TICKS - 1)
        step_up = np.where(acquired | lost, 0, self.count + 1)
        self.count = np.where(locked, np.where(~loud, 0, np.where(tick, step_up, self.count)),
                              np.where(~quiet, 0, np.where(tick, step_up, self.count)))

        # Smooth the clipped error, slower on the acquisition decision
        clipped = np.clip(error, -31 / 32, 31 / 32)
        rate = np.where(self.hierarchical & ~locked, 1 / 256, 1 / 64)
        self.mean = np.clip(self.mean + (clipped - self.mean) * rate, -self.MEAN_LIMIT, self.MEAN_LIMIT)
        self.moment = self.moment + (clipped**2 - self.moment) / 64
        self.mean = np.where(acquired | lost, 0.0, self.mean)
        self.moment = np.where(acquired, 0.0, np.where(lost, 4095 / 4096, self.moment))
        self.locked = (locked | acquired) & ~lost
        return acquired, lost


# Detectors of the thesis, table 3.1
def detector(w, d, kind):
    wi, wq = w.real, w.imag
    di, dq = d.real, d.imag
    if kind == "e1":
        return di * wq - dq * wi
    if kind == "e2":
        return wi * _sgn(wq - dq) - wq * _sgn(wi - di)
    if kind == "e3":
        return _sgn(wi) * (wq - dq) - _sgn(wq) * (wi - di)
    if kind == "e4":
        return di * _sgn(wq - dq) - dq * _sgn(wi - di)
    if kind == "e5":
        return _sgn(wi) * _sgn(wq - dq) - _sgn(wq) * _sgn(wi - di)
    raise ValueError(kind)


# Scale of each detector in the error word. The rows built on sgn of the decision difference
# are scaled by 1/8, so that the register gains suit every detector.
DETECTOR_SCALE = {"e1": 1.0, "e2": 0.125, "e3": 1.0, "e4": 0.125, "e5": 0.125}


def loop_detector(kind, name):
    """Detector in use and its scale in the error word. A blind channel
    without a known constellation forms e3 in place of e2, e4 and e5."""
    if name == "BLIND" and DETECTOR_SCALE[kind] != 1.0:
        return "e3", 1.0
    return kind, DETECTOR_SCALE[kind]


# Loop gains from the thesis, equation (2.58)
def loop_gains(bl_ts, damping, ke):
    k = damping + 1 / (4 * damping)
    alpha = 4 * damping / k * bl_ts / ke
    beta = 4 / k**2 * bl_ts**2 / ke
    return alpha, beta


def noise_bandwidth(alpha, beta, ke, delay=LOOP_DELAY, length=200000):
    """BL*Ts of the linearized loop with its delay, from the impulse response."""
    phase = 0.0
    freq = 0.0
    queue = [0.0] * (delay + 1)
    response = np.zeros(length)
    for k in range(length):
        response[k] = phase
        error = -ke * phase + (1.0 if k == 0 else 0.0)
        queue.append(error)
        applied = queue.pop(0)
        freq += beta * applied
        phase += alpha * applied + freq
    gain = response.sum()
    return float(np.sum(response**2) / (2 * gain**2))


def gain_byte(value):
    """Nearest gain byte to a plain gain: mantissa [7:5] times 2^-exponent[4:0]."""
    best = None
    for mantissa in range(1, 8):
        for exponent in range(32):
            candidate = mantissa * 2.0**-exponent
            error = abs(np.log(candidate / value))
            if best is None or error < best[0]:
                best = (error, (mantissa << 5) | exponent, candidate)
    return best[1], best[2]


def gain_value(byte):
    return ((byte >> 5) & 7) * 2.0 ** -(byte & 31)


# The derotator turns a register gain g and a detector output e into
# g * e / 8 cycle, so a loop gain in radians is g * pi / 4.
def register_gain(loop_gain):
    """Register byte nearest to a loop gain in radians, and the loop gain it gives."""
    byte, value = gain_byte(loop_gain * 4 / np.pi)
    return byte, value * np.pi / 4


# Symbols and channel
def random_symbols(source, count, name):
    table = points(name)
    labels = source.integers(count, len(table))
    return labels, table[labels]


def awgn(source, count, es_n0_db):
    return source.complex_noise(count, 10 ** (-es_n0_db / 10))


def wrap(phase, period=2 * np.pi):
    return (phase + period / 2) % period - period / 2


# Symbol-rate phase loop
def run_phase_loop(received, name, kind="e3", alpha=0.0, beta=0.0, hierarchical=False,
                   delay=LOOP_DELAY, initial_freq=0.0):
    """Second-order decision-directed loop with the error of symbol n applied
    in the update of symbol n+delay+1. Returns the phase estimate per symbol
    and the detector outputs."""
    count = len(received)
    estimate = np.zeros(count)
    errors = np.zeros(count)
    phase = 0.0
    freq = initial_freq
    for n in range(count):
        estimate[n] = phase
        w = received[n] * np.exp(-1j * phase)
        d = decide(w, name, hierarchical)
        errors[n] = detector(np.array(w), np.array(d), kind)
        applied = errors[n - delay] if n >= delay else 0.0
        freq += beta * applied
        phase += alpha * applied + freq
    return estimate, errors


# Monte Carlo S-curve and detector gain
def s_curve(name, kind, offsets, es_n0_db=None, count=20000, seed=1, hierarchical=False):
    source = NoiseSource(seed)
    _, symbols = random_symbols(source, count, name)
    noise = awgn(source, count, es_n0_db) if es_n0_db is not None else 0.0
    mean = np.zeros(len(offsets))
    variance = np.zeros(len(offsets))
    for index, offset in enumerate(offsets):
        w = symbols * np.exp(1j * offset) + noise
        e = detector(w, decide(w, name, hierarchical), kind)
        mean[index] = e.mean()
        variance[index] = e.var()
    return mean, variance


def s_curve_noiseless(name, kind, offsets, hierarchical=False):
    table = points(name)
    w = table[None, :] * np.exp(1j * np.asarray(offsets))[:, None]
    e = detector(w, decide(w, name, hierarchical), kind)
    return e.mean(axis=1)


def detector_gain(name, kind, es_n0_db, count=400000, seed=7, hierarchical=False, step_deg=1.0):
    step = np.deg2rad(step_deg)
    mean, variance = s_curve(name, kind, [-step, 0.0, step], es_n0_db, count, seed, hierarchical)
    return (mean[2] - mean[0]) / (2 * step), variance[1]


# Farrow interpolator, cubic with weights fitted to the signal band
FARROW_WEIGHTS = np.array([[-46, -32, 97, -24], [68, -127, 63, 1], [-22, 63, -64, 23]]) / 96


def farrow(x0, x1, x2, x3, mu):
    """Interpolant between x1 and x2 at fraction mu, from x0..x3 oldest first."""
    c1, c2, c3 = (w[0] * x0 + w[1] * x1 + w[2] * x2 + w[3] * x3 for w in FARROW_WEIGHTS)
    return ((c3 * mu + c2) * mu + c1) * mu + x1


# Receiver of one carrier in real arithmetic
class FloatReceiver:
    """Gain control, timing recovery and the phase loop in real arithmetic,
    with the structure and the register gains of the bit-accurate model.
    Frame sync, the frequency estimator and the phase steps are left out, so
    give it carriers with a small frequency offset. Pilot decisions are used
    where pilot labels are passed in per symbol. The detector outputs are in
    the units of the error word, so e2, e4 and e5 give 1/8 of their value."""

    def __init__(self, name, kind="e3", phase_gains=(0x26, 0x2E), timing_gains=(0x27, 0x30),
                 hierarchical=False, gain_block=64, log_gain=0.0):
        self.name = name
        self.kind = kind
        self.hierarchical = hierarchical
        self.phase_alpha = gain_value(phase_gains[0])
        self.phase_beta = gain_value(phase_gains[1])
        self.timing_alpha = gain_value(timing_gains[0])
        self.timing_beta = gain_value(timing_gains[1])
        self.gain_block = gain_block
        self.log_gain = log_gain

    def run(self, samples, pilot_labels=None):
        """Samples as Q1.15 values divided by 32768. Returns the derotated
        symbols, the phase estimate in radians and the detector outputs."""
        qpsk = points("QPSK")
        kind, scale = loop_detector(self.kind, self.name)
        nco = 0.0
        integrator = 0.0
        history = [0j, 0j, 0j]
        strobe_previous = 0j
        mid_previous = 0j
        mid_valid = False
        timing_queue = [0.0] * (LOOP_DELAY + 1)
        phase_queue = [0.0] * (LOOP_DELAY + 1)
        phase = 0.0
        freq = 0.0
        power_sum = 0.0
        power_count = 0
        symbols = []
        estimates = []
        errors = []
        for value in samples:
            x2 = value * 8 * 2.0 ** self.log_gain
            xm1, x0, x1 = history[2], history[1], history[0]
            history = [x2, x1, x0]

            # Find the instants of this sample
            step = 0.5 + integrator
            residue = nco % 0.5
            distance = (0.5 - residue) % 0.5
            first = distance < step
            second = distance + 0.5 < step
            first_is_strobe = int(round((nco + distance) / 0.5)) % 2 == 0
            advanced = (nco + step) % 1.0
            strobe = first and (first_is_strobe or second)
            mid = first and not first_is_strobe and not second
            fraction = distance / 0.5 if (not second or first_is_strobe) else 32767 / 32768
            if not (strobe or mid):
                nco = advanced
                continue
            interpolant = farrow(xm1, x0, x1, x2, fraction)
            if mid:
                mid_previous = interpolant
                mid_valid = True
                nco = advanced
                continue

            # Timing loop update and the Gardner error
            n = len(symbols)
            slot = n % (LOOP_DELAY + 1)
            old = timing_queue[slot] if n > LOOP_DELAY else 0.0
            advanced = min(max(advanced + self.timing_alpha * old, 2.0**-32), 1 - 2.0**-32)
            integrator += self.timing_beta * old
            error = 0.0
            if mid_valid:
                error = (mid_previous.real * (interpolant.real - strobe_previous.real)
                         + mid_previous.imag * (interpolant.imag - strobe_previous.imag))
            timing_queue[slot] = error
            strobe_previous = interpolant
            mid_valid = False
            nco = advanced

            # Phase loop update, then derotation and the detector
            old = phase_queue[slot] if n > LOOP_DELAY else 0.0
            freq += self.phase_beta * old / 8
            phase = (phase + freq + self.phase_alpha * old / 8) % 1.0
            w = interpolant * np.exp(-2j * np.pi * phase)
            if pilot_labels is not None and pilot_labels[n] is not None:
                d = qpsk[pilot_labels[n]]
            else:
                d = decide(np.array(w), self.name, self.hierarchical)
            e = scale * float(detector(np.array(w), np.array(d), kind))
            phase_queue[slot] = e
            symbols.append(w)
            estimates.append(2 * np.pi * phase)
            errors.append(e)

            # Gain control, a quarter of the log correction per block
            power_sum += abs(w) ** 2
            power_count += 1
            if power_count == self.gain_block:
                self.log_gain -= np.log2(max(power_sum / power_count, 1e-12)) / 8
                power_sum = 0.0
                power_count = 0
        return np.array(symbols), np.array(estimates), np.array(errors)


# Transmitted frames at two samples per symbol
PILOT_LABELS = (0, 3, 0, 2, 3, 0, 3, 1, 3, 0, 0, 0, 3, 1, 3, 3, 1, 2,
                3, 0, 3, 3, 0, 1, 3, 1, 1, 0, 1, 0, 1, 1, 3, 2, 0, 2)
PAYLOAD_LENGTH = 1440


def frame_symbols(source, frames, name, start=0):
    """Labels and points of whole frames, pilots first, starting at frame position start."""
    pilots = points("QPSK")[list(PILOT_LABELS)]
    table = points(name)
    symbol_list = []
    label_list = []
    for _ in range(frames):
        labels = source.integers(PAYLOAD_LENGTH, len(table))
        symbol_list.append(np.concatenate((pilots, table[labels])))
        label_list.append(np.concatenate((np.array(PILOT_LABELS), labels)))
    return np.concatenate(label_list)[start:], np.concatenate(symbol_list)[start:]


def raised_cosine(t, rolloff):
    t = np.asarray(t, dtype=float)
    pulse = np.sinc(t)
    denominator = 1 - (2 * rolloff * t) ** 2
    near = np.abs(denominator) < 1e-9
    safe = np.where(near, 1.0, denominator)
    return np.where(near, np.pi / 4 * np.sinc(1 / (2 * rolloff)), pulse * np.cos(np.pi * rolloff * t) / safe)


def waveform(symbols, rolloff=0.35, delay=0.0, span=12, samples_per_symbol=2):
    """Samples at t = k / samples_per_symbol - delay symbols, raised-cosine pulse."""
    count = len(symbols) * samples_per_symbol
    times = np.arange(count) / samples_per_symbol - delay
    out = np.zeros(count, dtype=complex)
    for offset in range(-span, span + 1):
        index = np.floor(times).astype(int) + offset
        valid = (index >= 0) & (index < len(symbols))
        out[valid] += symbols[index[valid]] * raised_cosine(times[valid] - index[valid], rolloff)
    return out


def sample_words(samples, amplitude):
    """Q1.15 words with I in [15:0] and Q in [31:16]."""
    i = np.clip(np.round(samples.real * amplitude * 32768), -32768, 32767).astype(np.int64)
    q = np.clip(np.round(samples.imag * amplitude * 32768), -32768, 32767).astype(np.int64)
    return ((q & 0xFFFF) << 16) | (i & 0xFFFF)


# Constellation classifier in real arithmetic
CLASS_OFFSET_DEG = 6.0
CLASS_WINDOW = 128
CLASS_MARGIN = 0.25

# Ceilings on the winner's mean squared e3 error and on that of the 8PSK
# candidate, signal units squared, equal to the integer tests on the square sum
CLASS_CEILINGS = (33280 / 2 ** 17, 16640 / 2 ** 17, 16640 / 2 ** 17, 4928 / 2 ** 17)
CLASS_LEVEL_CEILING = 23296 / 2 ** 17


def classifier_sums(window):
    """Sums of e3 and of its square per candidate over a window of derotated
    symbols, after the turn by the classifier offset."""
    turned = np.asarray(window, dtype=complex) * np.exp(1j * np.deg2rad(CLASS_OFFSET_DEG))
    sums = np.zeros(len(CONSTELLATIONS))
    squares = np.zeros(len(CONSTELLATIONS))
    for index, candidate in enumerate(CONSTELLATIONS):
        e = detector(turned, decide_full(turned, candidate), "e3")
        sums[index] = np.sum(e)
        squares[index] = np.sum(e * e)
    return sums, squares


def classify(sums, squares, margin=CLASS_MARGIN, ceilings=None):
    """Index of the winning candidate, or -1 when no score is positive. The
    largest log2 score less the margin per order step wins, the lower order on
    a tie. With ceilings, a winner whose mean squared error over the window
    reaches its ceiling, or a window whose 8PSK error reaches the level
    ceiling, gives -1 as well."""
    best = -1
    best_rank = None
    for index in range(len(sums)):
        if sums[index] <= 0 or squares[index] <= 0:
            continue
        rank = np.log2(sums[index] * sums[index] / squares[index]) - margin * index
        if best_rank is None or rank > best_rank:
            best = index
            best_rank = rank
    if ceilings is not None and best >= 0 and (squares[best] / CLASS_WINDOW >= ceilings[best]
                                               or squares[1] / CLASS_WINDOW >= CLASS_LEVEL_CEILING):
        return -1
    return best


# Transmitter I/Q imbalance
def imbalance(gain_db, phase_deg):
    """Pair (mu, nu) of x = mu*s + nu*conj(s) for a Q branch gain_db above the
    I branch whose carrier is skewed by phase_deg. The pair is scaled so that x
    keeps the power of s, as a settled gain control leaves it."""
    gain = 10 ** (gain_db / 20)
    skew = np.deg2rad(phase_deg)
    mu = (1 + gain * np.exp(-1j * skew)) / 2
    nu = (1 - gain * np.exp(1j * skew)) / 2
    scale = np.sqrt(abs(mu) ** 2 + abs(nu) ** 2)
    return mu / scale, nu / scale


def image_ratio(mu, nu, coefficient):
    """Power of the image over that of the symbol after y = z - w*conj(z)."""
    return (np.abs(nu - coefficient * np.conj(mu)) ** 2
            / np.abs(mu - coefficient * np.conj(nu)) ** 2)


def impaired_carrier(source, symbols, es_n0_db, phase=0.0, freq=0.0, phase_noise=0.0, mu=1.0, nu=0.0):
    """Received symbols, one carrier per row. The imbalance acts on the
    symbols before the carrier phase, which starts at phase, turns by freq
    cycles per symbol and walks with Gaussian steps of variance phase_noise
    rad^2 per symbol. Returns the received symbols and the carrier phase."""
    symbols = np.atleast_2d(symbols)
    rows, count = symbols.shape
    mu, nu, phase, freq, phase_noise = (np.asarray(value).reshape(-1, 1) for value in (mu, nu, phase, freq,
                                                                                       phase_noise))

    # Turn the carrier, then add the noise
    theta = phase + 2 * np.pi * freq * np.arange(count)[None, :]
    if np.any(phase_noise > 0):
        steps = source.gaussian(rows * count).reshape(rows, count)
        theta = theta + np.cumsum(steps * np.sqrt(phase_noise), axis=1)
    theta = np.broadcast_to(theta, (rows, count))
    noise = awgn(source, rows * count, es_n0_db).reshape(rows, count)
    return (mu * symbols + nu * np.conj(symbols)) * np.exp(1j * theta) + noise, theta


# I/Q imbalance corrector, positions within the frame and coefficient units
PILOT_LENGTH = len(PILOT_LABELS)
FRAME_LENGTH = PILOT_LENGTH + PAYLOAD_LENGTH
IQ_UNIT = 2.0 ** -14
IQ_RATE_BASE_SHIFT = 2
IQ_INCREMENT_LIMIT = 127
IQ_COEFF_LIMITS = (-4096, 4095)
IQ_SUM_LIMIT = 4095
IQ_SPOIL_FIRST = 33
IQ_ARM_POSITION = 164
IQ_SUM_FIRST = 166
IQ_DECISION_POSITION = 32
IQ_APPLY_POSITION = PILOT_LENGTH

# Resolution of the pilot step at position 32, applied at the first payload symbol
STEP_RESOLUTION_DEG = {"QPSK": 90.0, "8PSK": 45.0, "16QAM": 22.5, "64QAM": 22.5}


def iq_sign_pair(corrected, decision):
    """Sign pair of the decision error against the decision, sgn(0) = 0."""
    error = corrected - decision
    error_i, error_q = np.sign(error.real), np.sign(error.imag)
    decision_i, decision_q = np.sign(decision.real), np.sign(decision.imag)
    return error_i * decision_i - error_q * decision_q, error_i * decision_q + error_q * decision_i


class IqAdaptation:
    """Coefficient and frame field of the corrector, one state per row, in
    real arithmetic. The coefficient is kept in units of 2^-14 and the
    increment is the sum times the adaptation gain, without rounding."""

    def __init__(self, rows, enable, rate):
        self.enable = np.broadcast_to(np.asarray(enable, dtype=bool), (rows,)).copy()
        self.gain = 2.0 ** -(IQ_RATE_BASE_SHIFT + np.broadcast_to(np.asarray(rate), (rows,)))
        self.coefficient = np.zeros(rows, dtype=complex)
        self.increment = np.zeros(rows, dtype=complex)
        self.pending = np.zeros(rows, dtype=bool)
        self.spoiled = np.zeros(rows, dtype=bool)
        self.live = np.zeros(rows, dtype=bool)
        self.sums = np.zeros(rows, dtype=complex)
        self.clamped = np.zeros(rows, dtype=np.int64)
        self.limited = np.zeros(rows, dtype=np.int64)

    def value(self):
        return self.coefficient * IQ_UNIT

    def apply(self, position):
        """Add a pending increment at the first payload symbol."""
        if position != IQ_APPLY_POSITION:
            return
        moved = self.coefficient + np.where(self.pending, self.increment, 0)
        low, high = IQ_COEFF_LIMITS
        clamped = ((moved.real < low) | (moved.real > high) | (moved.imag < low) | (moved.imag > high))
        self.clamped += clamped & self.pending
        self.coefficient = np.clip(moved.real, low, high) + 1j * np.clip(moved.imag, low, high)
        self.coefficient = np.where(self.enable, self.coefficient, 0)
        self.pending[:] = False

    def update(self, position, corrected, decision, locked, stepped):
        """Move the frame field with the sign pair of one symbol. A row fails
        when its corrector is off or, where the lock gates it, its phase loop
        is not locked, and the decision pass writes no increment where the
        pilots wrote a step."""
        fail = ~self.enable | ~locked
        if IQ_SPOIL_FIRST <= position < IQ_ARM_POSITION:
            self.spoiled = fail if position == IQ_SPOIL_FIRST else self.spoiled | fail
        elif position == IQ_ARM_POSITION:
            self.live = ~self.spoiled & ~fail
            self.sums[:] = 0
        elif position == IQ_DECISION_POSITION:
            taken = self.live & ~fail & ~stepped
            step = self.sums * self.gain
            limit = IQ_INCREMENT_LIMIT
            self.limited += taken & ((np.abs(step.real) > limit) | (np.abs(step.imag) > limit))
            self.increment = np.where(taken, np.clip(step.real, -limit, limit)
                                      + 1j * np.clip(step.imag, -limit, limit), 0)
            self.pending = taken
            self.live[:] = False
        elif position > IQ_ARM_POSITION or position < IQ_DECISION_POSITION:
            self.live &= ~fail
            if position >= IQ_SUM_FIRST:
                pair_re, pair_im = iq_sign_pair(corrected, decision)
                sums = self.sums + np.where(self.live, pair_re + 1j * pair_im, 0)
                self.sums = (np.clip(sums.real, -IQ_SUM_LIMIT, IQ_SUM_LIMIT)
                             + 1j * np.clip(sums.imag, -IQ_SUM_LIMIT, IQ_SUM_LIMIT))


def run_corrected_loop(received, name, kind, alpha, beta, enable, rate=0, hierarchical=False, report=None):
    """Phase loop of whole frames with the corrector, one carrier per row,
    starting at frame position 0 under frame lock. The loop and the lock
    detector coast over the pilots, whose known decision serves the squared
    error and the pilot step. Pilots 0 to 31 are summed against their
    decision, and the angle of the sum, rounded to the step resolution of
    name, turns the phase at the first payload symbol. The payload takes the full decision of name, or with
    hierarchical the hierarchical or nested one until the lock detector
    locks, and the lock detector watches e3 of the decision in use. The sign
    pair and the squared error always use the full decision. Returns the
    phase estimate per symbol, and per frame the coefficient in force at its
    last symbol, the mean squared decision error and the share of locked
    symbols, and the number of pilot steps per row."""
    rows, count = received.shape
    frames = -(-count // FRAME_LENGTH)
    pilots = points("QPSK")[list(PILOT_LABELS)]
    kind, scale = loop_detector(kind, name)
    estimate = np.zeros((rows, count))
    coefficients = np.zeros((rows, frames), dtype=complex)
    noise = np.zeros((rows, frames))
    locked_share = np.zeros((rows, frames))
    queue = np.zeros((LOOP_DELAY + 1, rows))
    phase = np.zeros(rows)
    freq = np.zeros(rows)
    lock = LockDetector(rows, name, hierarchical)
    corrector = IqAdaptation(rows, enable, rate)
    resolution = np.deg2rad(STEP_RESOLUTION_DEG[name])
    pilot_sum = np.zeros(rows, dtype=complex)
    step = np.zeros(rows)
    steps = np.zeros(rows, dtype=np.int64)
    for n in range(count):
        position = n % FRAME_LENGTH
        frame = n // FRAME_LENGTH
        if report and position == 0 and frame and frame % 8 == 0:
            report(f"  frame {frame} of {frames}")

        # Update the loop with the error of symbol n-4
        if n > LOOP_DELAY:
            applied = queue[n % (LOOP_DELAY + 1)]
            freq += beta * applied
            phase += alpha * applied + freq
        if position == IQ_APPLY_POSITION:
            phase += step
        estimate[:, n] = phase

        # Derotate and correct
        corrector.apply(position)
        derotated = received[:, n] * np.exp(-1j * phase)
        corrected = derotated - corrector.value() * np.conj(derotated)

        # Decide with the lock state that this symbol read, then detect
        locked = lock.locked.copy()
        if position < PILOT_LENGTH:
            decision = np.full(rows, pilots[position])
            queue[n % (LOOP_DELAY + 1)] = 0.0
        else:
            decision = decide_full(corrected, name)
            in_use = decision
            if lock.hierarchical and not locked.all():
                in_use = np.where(locked, decision, decide(corrected, name, hierarchical=True))
            queue[n % (LOOP_DELAY + 1)] = scale * detector(corrected, in_use, kind)
        noise[:, frame] += np.abs(corrected - decision) ** 2
        locked_share[:, frame] += locked

        # Resolve the pilot step
        if position == 0:
            pilot_sum = np.zeros(rows, dtype=complex)
        if position < IQ_DECISION_POSITION:
            pilot_sum = pilot_sum + corrected * np.conj(decision)
        if position == IQ_DECISION_POSITION:
            step = resolution * np.round(np.angle(pilot_sum) / resolution)
            steps += step != 0

        # Adapt, then move the lock state. Only a hierarchical or nested channel
        # waits for phase lock, because only its decisions depend on it.
        gate = locked if lock.hierarchical else np.ones_like(locked)
        corrector.update(position, corrected, decision, gate, step != 0)
        if position >= PILOT_LENGTH:
            lock.update(detector(corrected, in_use, "e3"), n)
        if position == FRAME_LENGTH - 1 or n == count - 1:
            coefficients[:, frame] = corrector.value()
    lengths = np.minimum(FRAME_LENGTH, count - FRAME_LENGTH * np.arange(frames))
    return {"estimate": estimate, "coefficients": coefficients, "noise": noise / lengths,
            "locked": locked_share / lengths, "clamped": corrector.clamped, "limited": corrector.limited,
            "steps": steps}
