# Bit-accurate channel model
import math

import classifier as cl

NUM_CHANNELS = 64
LOOP_DELAY = 3
ERROR_SLOTS = LOOP_DELAY + 1
HOLD_DEPTH = 143
PILOT_LENGTH = 36
PAYLOAD_LENGTH = 1440
FRAME_LENGTH = PILOT_LENGTH + PAYLOAD_LENGTH
GAIN_LEAD_SAMPLES = 16
GAIN_APPLY_RANGE = 32
GAIN_LOCKED_CODE_LIMIT = 6
GAIN_VOTE_PILOTS = 4
GAIN_PILOT_END = 19
GAIN_PILOT_DEAD_BAND = 62
COMMIT_LEAD_SAMPLES = 32
HANDOFF_APPLY_POSITION = 47
REESTIMATE_APPLY_POSITION = 166
UPDATE_LEAD_SYMBOLS = 4
STEP_LEAD_SYMBOLS = 4
PILOT_RESOLVE_LENGTH = 32
FRAME_DETECT_THRESHOLD = 24
FRAME_CONFIRM_THRESHOLD = 18
FREQ_WEAK_ODD = 23170
PILOT_SETTLE_LIMIT = 2048

MODE_BLIND, MODE_QPSK, MODE_8PSK, MODE_16QAM, MODE_64QAM = range(5)
CONST_QPSK, CONST_8PSK, CONST_16QAM, CONST_64QAM = range(4)

PILOT_LABELS = [0, 3, 0, 2, 3, 0, 3, 1, 3, 0, 0, 0, 3, 1, 3, 3, 1, 2,
                3, 0, 3, 3, 0, 1, 3, 1, 1, 0, 1, 0, 1, 1, 3, 2, 0, 2]
QUADRANT_OF_LABEL = (0, 1, 3, 2)
PILOT_QUADRANTS = [QUADRANT_OF_LABEL[label] for label in PILOT_LABELS]
PILOT_DIFFERENTIAL = [(PILOT_QUADRANTS[k + 1] - PILOT_QUADRANTS[k]) % 4 for k in range(35)]


# Integer arithmetic
def clamp(value, low, high):
    return low if value < low else high if value > high else value


def sat(value, bits):
    return clamp(value, -(1 << (bits - 1)), (1 << (bits - 1)) - 1)


def wrap_signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def shift(value, amount):
    return value << amount if amount >= 0 else value >> -amount


def to_signed16(raw):
    return wrap_signed(raw, 16)


def sgn(value):
    return (value > 0) - (value < 0)


# Channel configuration, decoded from the register words
class Config:
    def __init__(self, mode_word=0x00000621, phase_word=0x00002E26, timing_word=0x00003027,
                 gain_word=0x02001000):
        self.mode = mode_word & 7
        self.detector = (mode_word >> 4) & 7
        self.hierarchical = (mode_word >> 8) & 1
        self.miss_limit = (mode_word >> 9) & 7
        self.freq_blocks_log2 = (mode_word >> 12) & 3
        self.gain_freeze = (mode_word >> 16) & 1
        self.iq_enable = (mode_word >> 20) & 1
        self.iq_hold = (mode_word >> 21) & 1
        self.iq_rate = (mode_word >> 22) & 3
        self.phase_alpha = self._gain(phase_word & 0xFF)
        self.phase_beta = self._gain((phase_word >> 8) & 0xFF)
        self.timing_alpha = self._gain(timing_word & 0xFF)
        self.timing_beta = self._gain((timing_word >> 8) & 0xFF)
        self.gain_initial = gain_word & 0xFFFF
        self.gain_target = wrap_signed((gain_word >> 16) & 0xFF, 8)
        self.gain_block_code = (gain_word >> 24) & 7

    @staticmethod
    def _gain(byte):
        return ((byte >> 5) & 7, byte & 31)


# Gain control tables and logarithm
LOG_TABLE = [math.floor(128 * math.log2(1 + m / 128) + 0.5) for m in range(128)]
EXP_TABLE = [math.floor(32768 * 2 ** (f / 128) + 0.5) for f in range(128)]


def log2_parts(value, width):
    k = value.bit_length() - 1
    m = ((value << (width - 1 - k)) >> (width - 8)) % 128
    return k, m


class AgcState:
    def __init__(self):
        self.log_gain = None
        self.slot_pending = False
        self.slot_step = 0
        self.slot_coarse = False
        self.slot_apply = 0
        self.block_count = 0
        self.accumulator = 0


def agc_default_log_gain(config):
    if config.gain_initial == 0:
        return -512
    k, m = log2_parts(config.gain_initial, 16)
    return clamp(128 * (k - 12) + LOG_TABLE[m], -512, 511)


def agc_sample(state, sample_i, sample_q, sample_count, config):
    """Sample side of gain control. Returns the gained sample and the gain A."""
    log_gain = state.log_gain if state.log_gain is not None else agc_default_log_gain(config)

    # Apply a due step, a pilot step in units of 8
    if state.slot_pending and state.slot_apply == sample_count % GAIN_APPLY_RANGE:
        state.slot_pending = False
        if not config.gain_freeze:
            increment = 8 * state.slot_step if state.slot_coarse else state.slot_step
            log_gain = clamp(log_gain + increment, -512, 511)
    state.log_gain = log_gain

    # Convert to a linear gain and scale
    fraction = log_gain % 128
    octave = log_gain >> 7
    gain = EXP_TABLE[fraction] >> (3 - octave)
    half = gain >> 1
    out_i = clamp((sample_i * half + 8192) >> 14, -32768, 32767)
    out_q = clamp((sample_q * half + 8192) >> 14, -32768, 32767)
    return out_i, out_q, gain


def agc_pilot_vote(pilot, config):
    """1 when a single pilot's power, with the wide clamp, lies more than 3 dB from the target."""
    if pilot == 0:
        log_power = -896
    else:
        k, m = log2_parts(pilot, 15)
        log_power = 128 * (k - 7) + LOG_TABLE[m]
    return int(abs(4 * config.gain_target - log_power) > 128)


def agc_write_step(state, step, coarse, sample_count):
    state.slot_step = step
    state.slot_coarse = coarse
    state.slot_apply = (sample_count + GAIN_LEAD_SAMPLES) % GAIN_APPLY_RANGE
    state.slot_pending = True


def agc_block(state, count, total, rounded, length_code, sample_count, config):
    """Block update of one measure. Returns the new (count, sum). A block that
    already holds N symbols was started with a longer N and is dropped."""
    total += rounded
    length = 1 << (length_code + 4)
    if count >= length:
        return 0, 0
    if count < length - 1:
        return count + 1, total
    if not config.gain_freeze:
        if total == 0:
            log_power = 128 * (-length_code - 11)
        else:
            k, m = log2_parts(total, 22)
            log_power = 128 * (k - length_code - 11) + LOG_TABLE[m]
        error = 4 * config.gain_target - log_power
        agc_write_step(state, clamp((error + 4) >> 3, -32, 31), False, sample_count)
    return 0, 0


def agc_power(state, power, sample_count, config, frame_lock=0, frame_position=0):
    """Power side of gain control for one derotated strobe, with the pilot state
    v held in the top bits of the power bank word at frame positions 0 to 35."""
    rounded = min((power + 4) >> 3, 2047)
    pilot = min((power + 4) >> 3, 32767)
    if not frame_lock:
        state.block_count, state.accumulator = agc_block(
            state, state.block_count, state.accumulator, rounded, config.gain_block_code,
            sample_count, config)
        return
    length_code = min(config.gain_block_code, GAIN_LOCKED_CODE_LIMIT)
    if frame_position >= PILOT_LENGTH:
        state.block_count, state.accumulator = agc_block(
            state, state.block_count, state.accumulator, rounded, length_code, sample_count,
            config)
        return

    # Split the word into the block and the pilot state
    vote = ((state.block_count >> 10) & 1) << 1 | ((state.accumulator >> 21) & 1)
    count = state.block_count & 0x3FF
    total = state.accumulator & 0x1FFFFF
    if frame_position < GAIN_VOTE_PILOTS:
        count, total = agc_block(state, count, total, rounded, length_code, sample_count, config)
        tally = agc_pilot_vote(pilot, config)
        vote = tally if frame_position == 0 else min(vote + tally, 3)
    elif vote != 3:
        count, total = agc_block(state, count, total, rounded, length_code, sample_count, config)
        vote = 0
    elif frame_position == GAIN_VOTE_PILOTS:
        count, total = 1, pilot
    elif frame_position < GAIN_PILOT_END:
        count, total = count + 1, total + pilot
    elif frame_position == GAIN_PILOT_END:
        total += pilot
        if not config.gain_freeze:
            if total == 0:
                log_power = -1408
            else:
                k, m = log2_parts(total, 22)
                log_power = 128 * (k - 11) + LOG_TABLE[m]
            error = 4 * config.gain_target - log_power
            if abs(error) > GAIN_PILOT_DEAD_BAND:
                agc_write_step(state, clamp((error + 8) >> 4, -32, 31), True, sample_count)
        count, total = 0, 0
    else:
        count, total = 0, 0
        if frame_position == PILOT_LENGTH - 1:
            vote = 0
    state.block_count = ((vote >> 1) << 10) | count
    state.accumulator = ((vote & 1) << 21) | total


# Timing recovery
class TimingState:
    def __init__(self):
        self.nco = 0
        self.integrator = 0
        self.symbol_count = 0
        self.history = [(0, 0), (0, 0), (0, 0)]
        self.strobe_previous = (0, 0)
        self.mid_previous = (0, 0)
        self.mid_valid = False
        self.queue = [None] * ERROR_SLOTS
        self.hold = [False, False]


# Word widths: history Q2.7, Gardner word Q2.5, error E / 16 symbol
HISTORY_WIDTH = 9
GARDNER_WIDTH = 7
TIMING_ERROR_WIDTH = 7

# Weights of X-1, X0, X1 and X2 in 96 times c1, c2 and c3
FARROW_WEIGHTS = ((-46, -32, 97, -24), (68, -127, 63, 1), (-22, 63, -64, 23))


def history_word(value, level=0):
    return sat((value + (1 << (4 + level))) >> (5 + level), HISTORY_WIDTH)


def gardner_shift(config):
    """Shift g of the Gardner words, one bit of amplitude per two half octaves
    of power either side of unit energy: 5 up to a target of -105, 6 up to
    -41, 7 up to 23, 8 up to 87 and 9 above."""
    return 7 + ((power_step(config) + 2) >> 2)


def history_level(config):
    """History level h, the Gardner steps above unit energy only: 0 up to a
    target of 23, 1 up to 87 and 2 above."""
    return max(0, gardner_shift(config) - 7)


def gardner_word(value, level_shift=7):
    return sat((value + (1 << (level_shift - 1))) >> level_shift, GARDNER_WIDTH)


def timing_error_word(raw):
    return sat((raw + 32) >> 6, TIMING_ERROR_WIDTH)


def farrow(x_m1, x_0, x_1, x_2, fraction, level=0):
    """Interpolant Y in Q4.12 from four history words of level h. The
    arithmetic is written for Q2.8 samples, so each word enters doubled, and
    the result is scaled back by 2^h before it saturates."""
    x_m1, x_0, x_1, x_2 = 2 * x_m1, 2 * x_0, 2 * x_1, 2 * x_2
    v1, v2, v3 = ((w[0] * x_m1 + w[1] * x_0 + w[2] * x_1 + w[3] * x_2 + 8) >> 4
                  for w in FARROW_WEIGHTS)
    b = 2 * v2 + ((v3 * fraction) >> 14)
    c = 2 * v1 + ((b * fraction) >> 15)
    z = (c * fraction) >> 12
    return sat((16 * x_0 + ((z * 21845 + 65536) >> 17)) << level, 16)


def timing_sample(state, sample_i, sample_q, config):
    """One non-drain pass. Returns (strobe, symbol_count, symbol_i, symbol_q)."""
    level = history_level(config)
    x2 = (history_word(sample_i, level), history_word(sample_q, level))
    x1, x0, xm1 = state.history

    # Find the instants of this sample
    step = (1 << 31) + 16 * state.integrator
    phase = state.nco
    advanced = (phase + step) % (1 << 32)
    residue = phase % (1 << 31)
    distance = ((1 << 31) - residue) % (1 << 31)
    first = distance < step
    second = distance + (1 << 31) < step
    first_is_strobe = (((phase + distance) % (1 << 32)) >> 31) == 0

    strobe = False
    mid = False
    fraction = 0
    if first and second:
        strobe = True
        fraction = distance >> 16 if first_is_strobe else 32767
    elif first:
        strobe = first_is_strobe
        mid = not first_is_strobe
        fraction = distance >> 16

    # Interpolate
    symbol = (0, 0)
    if strobe or mid:
        symbol = (farrow(xm1[0], x0[0], x1[0], x2[0], fraction, level),
                  farrow(xm1[1], x0[1], x1[1], x2[1], fraction, level))
    level_shift = gardner_shift(config)
    if mid:
        state.mid_previous = (gardner_word(symbol[0], level_shift),
                              gardner_word(symbol[1], level_shift))
        state.mid_valid = True

    count = state.symbol_count
    if strobe:
        # Loop update from the error of symbol n-4
        slot = count % ERROR_SLOTS
        old = state.queue[slot] if state.queue[slot] is not None else 0
        m_alpha, x_alpha = config.timing_alpha
        m_beta, x_beta = config.timing_beta
        kick = wrap_signed(shift(m_alpha * old, 28 - x_alpha), 32)
        advanced = clamp(advanced + kick, 1, (1 << 32) - 1)
        state.integrator = sat(state.integrator + shift(m_beta * old, 24 - x_beta), 21)

        # Gardner error of this symbol
        now = (gardner_word(symbol[0], level_shift), gardner_word(symbol[1], level_shift))
        error = 0
        if state.mid_valid:
            previous = state.strobe_previous
            middle = state.mid_previous
            raw = middle[0] * (now[0] - previous[0]) + middle[1] * (now[1] - previous[1])
            error = timing_error_word(raw)

        # Coast where the frame sync held this symbol two symbols ago
        if state.hold[count % 2]:
            error = 0
        state.queue[slot] = error
        state.strobe_previous = now
        state.mid_valid = False
        state.symbol_count = (count + 1) % 256

    state.nco = advanced
    state.history = [x2, x1, x0]
    return strobe, count, symbol[0], symbol[1]


# Derotator and phase loop
ROTATE_ANGLES = [2097152, 1238021, 654136, 332050, 166669, 83416, 41718,
                 20860, 10430, 5215, 2608, 1304, 652, 326]


# I/Q corrector, coefficient and increments in units of 2^-14
IQ_COEFF_MIN = -4096
IQ_COEFF_MAX = 4095
IQ_INCREMENT_LIMIT = 127
IQ_SUM_LIMIT = 4095
IQ_RATE_BASE_SHIFT = 2
IQ_PRODUCT_SHIFT = 9
IQ_CORDIC_STEPS = 10


class DerotatorState:
    def __init__(self):
        self.phase = 0
        self.freq = 0
        self.coeff = (0, 0)
        self.queue = [None] * ERROR_SLOTS
        self.freq_store = 0
        self.freq_slot = None
        self.step_slot = None
        self.applied = None
        self.clamp = False


FREQ_FRAC_BITS = 7
FREQ_LIMIT = 1 << 27
LOOP_ERROR_WIDTH = 9
LOOP_ERROR_LIMIT = 255


def loop_increment(error, gain):
    mantissa, exponent = gain
    if exponent <= 21:
        return error * mantissa * (1 << (21 - exponent))
    return (error * mantissa) >> (exponent - 21)


def cordic_rotate(sample_i, sample_q, phase, coeff=None):
    """Turn (I, Q) by -phase and scale by the CORDIC gain. With a coefficient
    w the corrector subtracts w times the conjugate of the turned symbol."""
    x = sample_i * 32
    y = sample_q * 32
    quadrant = ((phase >> 22) + ((phase >> 21) & 1)) % 4
    angle = wrap_signed(phase & ((1 << 22) - 1), 22)
    if quadrant == 1:
        x, y = y, -x - 1
    elif quadrant == 2:
        x, y = -x - 1, -y - 1
    elif quadrant == 3:
        x, y = -y - 1, x
    if coeff is None:
        for i, step in enumerate(ROTATE_ANGLES):
            d = 1 if angle >= 0 else -1
            x, y, angle = x + d * (y >> i), y - d * (x >> i), angle - d * step
        return clamp((x + 16) >> 5, -32768, 32767), clamp((y + 16) >> 5, -32768, 32767)

    # Form conj(w) times the symbol and pre-rotate it with exact negation
    w_i, w_q = coeff
    u_x = (w_i * sample_i + w_q * sample_q) >> IQ_PRODUCT_SHIFT
    u_y = (w_i * sample_q - w_q * sample_i) >> IQ_PRODUCT_SHIFT
    if quadrant == 1:
        u_x, u_y = u_y, -u_x
    elif quadrant == 2:
        u_x, u_y = -u_x, -u_y
    elif quadrant == 3:
        u_x, u_y = -u_y, u_x

    # Follow the main directions for the first ten micro-rotations
    for i, step in enumerate(ROTATE_ANGLES):
        d = 1 if angle >= 0 else -1
        if i < IQ_CORDIC_STEPS:
            u_x, u_y = u_x + d * (u_y >> i), u_y - d * (u_x >> i)
        x, y, angle = x + d * (y >> i), y - d * (x >> i), angle - d * step

    # Subtract the conjugate inside the rounding
    return (clamp((x - u_x + 16) >> 5, -32768, 32767),
            clamp((y + u_y + 16) >> 5, -32768, 32767))


def derotator_symbol(state, count, symbol_i, symbol_q, config, loop_hold):
    """Loop update and rotation of symbol n. Returns the rotated symbol, P1 and
    F1. The coefficient that the pass used and wrote stays in the state with
    the increment it applied and its clamp event."""
    slot = count % ERROR_SLOTS
    error = state.queue[slot] if state.queue[slot] is not None else 0
    handoff = 0
    if state.freq_slot is not None and state.freq_slot[1] == count % 32:
        handoff = state.freq_slot[0]
        state.freq_slot = None
    step = 0
    increment = None
    if state.step_slot is not None and state.step_slot[1] == count % 8:
        step, _, increment = state.step_slot
        state.step_slot = None
    if loop_hold:
        error = 0

    # Coefficient of the pass, zero while the corrector is disabled
    coeff = (0, 0)
    clamped = False
    state.applied = None
    if config.iq_enable:
        coeff = state.coeff
        if increment is not None:
            state.applied = increment
            sum_i = coeff[0] + increment[0]
            sum_q = coeff[1] + increment[1]
            coeff = (clamp(sum_i, IQ_COEFF_MIN, IQ_COEFF_MAX),
                     clamp(sum_q, IQ_COEFF_MIN, IQ_COEFF_MAX))
            clamped = coeff != (sum_i, sum_q)
    state.coeff = coeff
    state.clamp = clamped

    a = loop_increment(error, config.phase_alpha)
    b = loop_increment(error, config.phase_beta)
    n = state.freq + handoff * (1 << 16)
    total = state.phase * (1 << FREQ_FRAC_BITS) + step * (1 << 26) + a + b
    if not loop_hold:
        total += n
    total %= 1 << 31
    state.phase = total >> FREQ_FRAC_BITS
    state.freq = clamp(n + b, -FREQ_LIMIT, FREQ_LIMIT - 1)
    out_i, out_q = cordic_rotate(symbol_i, symbol_q, state.phase,
                                 None if coeff == (0, 0) else coeff)
    return out_i, out_q, state.phase, state.freq


def derotator_write_error(state, count, error):
    """Write a queue word, which the phase detector has clamped to 9 bits."""
    if not -(1 << (LOOP_ERROR_WIDTH - 1)) <= error < 1 << (LOOP_ERROR_WIDTH - 1):
        raise ValueError(f"error queue word {error} does not fit {LOOP_ERROR_WIDTH} bits")
    state.queue[count % ERROR_SLOTS] = error


def derotator_write_handoff(state, freq, apply_count):
    derotator_write_store(state, freq)
    derotator_write_apply(state, apply_count)


def derotator_write_store(state, freq):
    state.freq_store = clamp((freq + (1 << 16)) >> 17, -2048, 2047)


def derotator_write_apply(state, apply_count):
    state.freq_slot = (state.freq_store, apply_count % 32)


def derotator_write_step(state, step, apply_count):
    state.step_slot = (step, apply_count % 8, None)


def derotator_write_increment(state, increment, apply_count):
    state.step_slot = (0, apply_count % 8, increment)


# Phase detector
QPSK_LEVEL = 2896
QAM64_THRESHOLDS = (1264, 2528, 3792)
QAM64_LEVELS = (632, 1896, 3160, 4424)


def _qam_component(value, mode):
    magnitude = abs(value)
    sign = -1 if value < 0 else 1
    if mode == MODE_16QAM:
        return sign * (1295 if magnitude < 2591 else 3886)
    for index, threshold in enumerate(QAM64_THRESHOLDS):
        if magnitude < threshold:
            return sign * QAM64_LEVELS[index]
    return sign * QAM64_LEVELS[3]


def hierarchical_magnitudes(a, b):
    if a < 2591 and b < 2591:
        return 1295, 1295
    if (a >= 4274 and b < 2591) or (a < 2591 and b >= 4274):
        return 2591, 2591
    if 2591 <= a < 4274 and b < 2888:
        return 4096, 0
    if (a < 2591 and 2591 <= b < 4274) or (2591 <= a < 2888 and 2888 <= b < 4274):
        return 0, 4096
    return 3886, 3886


# Nested 64-QAM rings: limit to the next ring, axis sector test as (S factor, L factor),
# axis magnitude, diagonal magnitude
NESTED_RINGS = ((1432, None, 0, 632), (2318, (4, 3), 1999, 1264), (2924, None, 0, 1896),
                (3421, (4, 3), 3223, 1896), (4038, (32, 1), 3685, 2528),
                (4597, (2, 1), 4469, 3160), (5076, (32, 1), 4813, 3160),
                (5791, (32, 1), 5437, 3792), (None, None, 0, 4424))


def nested_magnitudes(a, b):
    large = max(a, b)
    small = min(a, b)
    radius = max(512 * large, 473 * large + 196 * small, 362 * large + 362 * small)
    ring = sum(1 for limit, _, _, _ in NESTED_RINGS if limit is not None and radius >= 512 * limit)
    _, sector, axis, diagonal = NESTED_RINGS[ring]
    if sector is not None and sector[0] * small < sector[1] * large:
        large_side, small_side = axis, 0
    else:
        large_side, small_side = diagonal, diagonal
    return (large_side, small_side) if a >= b else (small_side, large_side)


def uses_acquisition_set(config):
    return bool(config.hierarchical) and config.mode in (MODE_16QAM, MODE_64QAM)


def decide(w_i, w_q, mode, flags, acquisition=False):
    """Decision (aI, aQ) in Q4.12 for the mode, the frame flags and whether
    the hierarchical or nested set applies."""
    if flags.get("frame_lock") and flags.get("pilot"):
        # Take the point at 45 + 90 m degrees
        quadrant = QUADRANT_OF_LABEL[flags["pilot_label"]]
        return (-QPSK_LEVEL if quadrant in (1, 2) else QPSK_LEVEL,
                -QPSK_LEVEL if quadrant in (2, 3) else QPSK_LEVEL)
    sign_i = -1 if w_i < 0 else 1
    sign_q = -1 if w_q < 0 else 1
    if mode in (MODE_BLIND, MODE_QPSK):
        return sign_i * QPSK_LEVEL, sign_q * QPSK_LEVEL
    if acquisition and mode in (MODE_16QAM, MODE_64QAM):
        rule = hierarchical_magnitudes if mode == MODE_16QAM else nested_magnitudes
        m_i, m_q = rule(abs(w_i), abs(w_q))
        return sign_i * m_i, sign_q * m_q
    if mode == MODE_8PSK:
        a = abs(w_i)
        b = abs(w_q)
        if 128 * b < 53 * a:
            return sign_i * 4096, 0
        if 128 * a < 53 * b:
            return 0, sign_q * 4096
        return sign_i * QPSK_LEVEL, sign_q * QPSK_LEVEL
    return _qam_component(w_i, mode), _qam_component(w_q, mode)


# Detector codes: e1 to e5 are 0 to 4, and codes 5 to 7 select e3
DETECTOR_E3 = 2
SCALED_DETECTORS = (1, 3, 4)


def detector_row(detector, w_i, w_q, a_i, a_q):
    """Error word E of one detector row for a symbol and its decision. The
    rows of e2, e4 and e5 are scaled by 1/8."""
    d_i = w_i - a_i
    d_q = w_q - a_q
    if detector == 0:
        x = a_i * w_q - a_q * w_i
        return clamp((x + (1 << 16)) >> 17, -512, 511)
    if detector == 1:
        x = w_i * sgn(d_q) - w_q * sgn(d_i)
        return clamp((x + (1 << 7)) >> 8, -512, 511)
    if detector == 3:
        x = a_i * sgn(d_q) - a_q * sgn(d_i)
        return clamp((x + (1 << 7)) >> 8, -512, 511)
    if detector == 4:
        return (sgn(w_i) * sgn(d_q) - sgn(w_q) * sgn(d_i)) * 16
    x = sgn(w_i) * d_q - sgn(w_q) * d_i
    return clamp((x + (1 << 4)) >> 5, -512, 511)


def axis_level(config):
    """Level D = floor(4096 * 2^(k/4) + 1/2) of the 8PSK axis decisions in
    the e3 difference, 4096 from a target of -8 to 7, 1024 at -128 and 16384
    from 120 up."""
    k = power_step(config)
    return round_root(1 << (12 + (k >> 2)), k & 3, 4)


def e3_decision(a_i, a_q, mode, config):
    """Decision of the e3 row. An 8PSK decision on an axis takes the level D
    of the power target, every other decision keeps its magnitudes."""
    if mode != MODE_8PSK or (a_i != 0 and a_q != 0):
        return a_i, a_q
    level = axis_level(config)
    return sgn(a_i) * level, sgn(a_q) * level


def detector_words(w_i, w_q, config, flags, locked=0, blind=None):
    """Error word E of the detector in use and the e3 word E3 of the same
    symbol and decision, which the lock detector takes. Every pass of a blind
    channel (blind is None: the configured mode is blind) forms e3 in place
    of e2, e4 and e5, with the decision of its decision mode. The e3 row, E
    included when e3 is in use, takes its 8PSK axis decisions at the level D."""
    if flags.get("frame_lock") and flags.get("pilot"):
        return 0, 0
    if blind is None:
        blind = config.mode == MODE_BLIND
    mode = config.mode if config.mode <= MODE_64QAM else MODE_QPSK
    acquisition = uses_acquisition_set(config) and not locked
    a_i, a_q = decide(w_i, w_q, mode, flags, acquisition)
    detector = config.detector if config.detector <= 4 else DETECTOR_E3
    if blind and detector in SCALED_DETECTORS:
        detector = DETECTOR_E3
    e3 = detector_row(DETECTOR_E3, w_i, w_q, *e3_decision(a_i, a_q, mode, config))
    if detector == DETECTOR_E3:
        return e3, e3
    return detector_row(detector, w_i, w_q, a_i, a_q), e3


def loop_error(error):
    """Queue word of an error word E, clamped symmetrically to 9 bits."""
    return clamp(error, -LOOP_ERROR_LIMIT, LOOP_ERROR_LIMIT)


def phase_error(w_i, w_q, config, flags, locked=0, blind=None):
    """Error word E of the selected detector, with the decision that the
    lock state chooses."""
    return detector_words(w_i, w_q, config, flags, locked, blind)[0]


def winner_config(config, flags):
    """Configuration of a blind pass under frame lock, as if its known
    constellation, or QPSK while none is known, were announced."""
    winner = Config()
    winner.__dict__.update(config.__dict__)
    if flags.get("class_applied"):
        winner.mode = flags["class_constellation"] + MODE_QPSK
    else:
        winner.mode = MODE_QPSK
    return winner


def blind_coasts(config, flags):
    return (config.mode == MODE_BLIND and bool(flags.get("frame_lock")) and not flags.get("pilot")
            and bool(flags.get("class_window")))


def blind_words(w_i, w_q, config, flags, locked=0):
    """E and E3 of any pass: a blind channel coasts over the classification
    window, decides with its known constellation elsewhere and with QPSK
    while none is known, and forms e3 in place of e2, e4 and e5."""
    if config.mode != MODE_BLIND or not flags.get("frame_lock") or flags.get("pilot"):
        return detector_words(w_i, w_q, config, flags, locked)
    if blind_coasts(config, flags):
        return 0, 0
    return detector_words(w_i, w_q, winner_config(config, flags), flags, locked, True)


def blind_error(w_i, w_q, config, flags, locked=0):
    return blind_words(w_i, w_q, config, flags, locked)[0]


def blind_lock_update(state, error, count, config, flags, loop_hold=0):
    """Lock detector of a blind channel on the e3 word: the default context
    without frame lock, nothing over the window, and otherwise the thresholds
    of the known constellation or of QPSK."""
    if config.mode != MODE_BLIND or not flags.get("frame_lock") or flags.get("pilot"):
        return lock_update(state, error, count, config, flags, loop_hold)
    if blind_coasts(config, flags):
        return None
    return lock_update(state, error, count, winner_config(config, flags), flags, loop_hold)


# Lock detector thresholds (enter, mean, leave), and those of the acquisition sets
LOCK_THRESHOLDS = {MODE_QPSK: (819, 200, 1434), MODE_8PSK: (287, 130, 389),
                   MODE_16QAM: (102, 130, 328), MODE_64QAM: (48, 48, 102)}
ACQUISITION_THRESHOLDS = {MODE_16QAM: (901, 100, 328), MODE_64QAM: (900, 48, 102)}
LOCK_TICK = 64
LOSS_TICKS = 3
LOCK_VARIANCE_MAX = 4095
LOCK_MEAN_MAX = 511


def power_step(config):
    """Half octaves k of the power target, rounded with ties up, -8 to 8."""
    return (config.gain_target + 8) >> 4


def lock_power_step(config):
    """kL of the lock detector, which scales only downward."""
    return min(0, power_step(config))


def lock_error_shift(config):
    """Whole octaves n of amplitude by which the lock detector takes the e3
    word larger, 0 from a target of -56 up, 1 from -120 to -57 and 2 below."""
    return (-lock_power_step(config)) >> 2


def lock_threshold_step(config):
    """Half octaves k = kL + 4n, -3 to 0, by which the thresholds scale."""
    return lock_power_step(config) + 4 * lock_error_shift(config)


def round_root(value, power, root):
    """floor(value * 2^(power/root) + 1/2) for value >= 0, exact."""
    # The largest n with (2n - 1)^root <= 2^root value^root 2^power
    target = (2 * value) ** root << power
    low, high = 0, 4 * value + 2
    while low < high:
        middle = (low + high + 1) // 2
        if middle ** root <= target:
            low = middle
        else:
            high = middle - 1
    return (low + 1) // 2


def lock_thresholds(config):
    """T_enter, T_mean and T_leave of the pass's decision set, scaled to the
    power target below unit energy: the variances by 2^(k/2) and the mean
    by 2^(k/4), with k = kL + 4n since the error is taken 2^n larger."""
    if uses_acquisition_set(config):
        enter, mean_limit, leave = ACQUISITION_THRESHOLDS[config.mode]
    else:
        enter, mean_limit, leave = LOCK_THRESHOLDS.get(config.mode, LOCK_THRESHOLDS[MODE_QPSK])
    k = lock_threshold_step(config)

    def variance(limit):
        if k % 2 == 0:
            return min(LOCK_VARIANCE_MAX, shift(limit, k // 2))
        return min(LOCK_VARIANCE_MAX, shift(round_root(limit, 1, 2), (k - 1) // 2))

    mean_limit = min(LOCK_MEAN_MAX, shift(round_root(mean_limit, k & 3, 4), k >> 2))
    return variance(enter), mean_limit, variance(leave)


class LockState:
    def __init__(self):
        self.mean = 0
        self.moment = 4095
        self.locked = 0
        self.count = 0


def lock_quiet(state, config):
    """Judgement of the word as read: V < T_enter and |M| < T_mean."""
    enter, mean_limit, _ = lock_thresholds(config)
    variance = state.moment - (state.mean * state.mean >> 8)
    return variance < enter and abs(state.mean) < mean_limit


def judging_config(config, flags):
    """Configuration whose thresholds a symbol pass judges its word with,
    whether or not it writes the word: a blind pass under frame lock takes
    those of its applied constellation or of QPSK, and a pilot under frame
    lock, which takes the pilot decision, those of the constellation's full
    decision."""
    if config.mode == MODE_BLIND and flags.get("frame_lock") and not flags.get("pilot"):
        return winner_config(config, flags)
    if flags.get("frame_lock") and flags.get("pilot") and uses_acquisition_set(config):
        full = Config()
        full.__dict__.update(config.__dict__)
        full.hierarchical = 0
        return full
    return config


def pass_quiet(state, config, flags):
    return lock_quiet(state, judging_config(config, flags))


SETTLED_TICKS = 4


def pass_settled(state, config, flags):
    """Settled judgement of a symbol pass: the word it read is quiet by
    pass_quiet, and either the pass judged it with a full decision set or its
    count C holds at least four quiet ticks. The hierarchical and nested sets
    are the only ones that are not full, and they apply while L is clear."""
    judged = judging_config(config, flags)
    if not lock_quiet(state, judged):
        return False
    full = not uses_acquisition_set(judged) or bool(state.locked)
    return full or state.count >= SETTLED_TICKS


def lock_update(state, error, count, config, flags, loop_hold=0):
    """Update of one symbol pass after its e3 word E3, whatever detector is
    selected. Returns 'acquired', 'lost' or None."""
    if (flags["frame_lock"] and flags["pilot"]) or loop_hold:
        return None
    if config.mode == MODE_BLIND:
        state.__init__()
        return None
    acquisition = uses_acquisition_set(config)
    _, _, leave = lock_thresholds(config)
    shift_mean = 8 if acquisition and not state.locked else 6

    # Judge the old word
    clipped = min(31, max(-31, (error << lock_error_shift(config)) >> 2))
    variance = state.moment - (state.mean * state.mean >> 8)
    quiet = lock_quiet(state, config)
    loud = variance >= leave
    tick = count % LOCK_TICK == 0
    event = None
    if not state.locked:
        if not quiet:
            state.count = 0
        elif tick and state.count == 7:
            state.locked = 1
            state.count = 0
            event = "acquired"
        elif tick:
            state.count += 1
    else:
        if not loud:
            state.count = 0
        elif tick and state.count == LOSS_TICKS - 1:
            state.locked = 0
            state.count = 0
            event = "lost"
        elif tick:
            state.count += 1

    # Smooth, and restart the averages at a change of decision set
    state.mean = clamp(state.mean + ((32 * clipped - state.mean + (1 << (shift_mean - 1)))
                                     >> shift_mean), -511, 511)
    state.moment = state.moment + ((4 * clipped * clipped - state.moment + 32) >> 6)
    if event == "acquired":
        state.mean = 0
        state.moment = 0
    elif event == "lost":
        state.mean = 0
        state.moment = 4095
    return event


# Vectoring CORDIC of the frequency estimator and the frame sync
VECTOR_ANGLES = [131072, 77376, 40884, 20753, 10417, 5213, 2607, 1304,
                 652, 326, 163, 81, 41, 20, 10, 5]


def cordic_vector(x, y, iterations):
    """Angle of (x, y) in units of 2^-20 cycle, 20 bits wrapping."""
    x = wrap_signed(x, 18)
    y = wrap_signed(y, 18)
    z = 0
    if x < 0:
        x, y, z = wrap_signed(-x, 18), wrap_signed(-y, 18), 1 << 19
    for i in range(iterations):
        if y >= 0:
            x, y, z = x + (y >> i), y - (x >> i), z + VECTOR_ANGLES[i]
        else:
            x, y, z = x - (y >> i), y + (x >> i), z - VECTOR_ANGLES[i]
        x = wrap_signed(x, 18)
        y = wrap_signed(y, 18)
    return z % (1 << 20)


# Frame sync and frequency estimator
def _negate_sat(value, bits):
    return sat(-value, bits)


def strip_pilot(value_i, value_q, quadrant, bits):
    if quadrant == 0:
        return value_i, value_q
    if quadrant == 1:
        return value_q, _negate_sat(value_i, bits)
    if quadrant == 2:
        return _negate_sat(value_i, bits), _negate_sat(value_q, bits)
    return _negate_sat(value_q, bits), value_i


class FrameState:
    def __init__(self):
        self.position = 0
        self.locked = False
        self.misses = 0
        self.blocks = 0
        self.match_count = 0
        self.angle = 0
        self.sum_i = 0
        self.sum_q = 0
        self.rotation = 0
        self.slipped = False
        self.octant_symmetry = False
        self.octant_unit = False
        self.pilots_aligned = False
        self.pilots_quadrant = False
        self.window = [0] * 35
        self.freq_previous = (0, 0)
        self.freq_sum = (0, 0)
        self.handed_off = False
        self.decision = None
        self.iq_live = False
        self.iq_sum_re = 0
        self.iq_sum_im = 0
        self.iq_spoiled = False


def frame_track(state, symbol_i, symbol_q, config):
    """Track update of one frame pass from the timing symbol. Returns the
    flags of the pass and the status events."""
    angle = cordic_vector(symbol_i, symbol_q, 6) >> 12
    delta = (angle - state.angle) % 256
    label = ((delta + 32) % 256) >> 6
    state.angle = angle
    events = {"lock_acquired": False, "lock_lost": False}
    flags = {"frame_lock": 0, "frame_start": 0, "pilot": 0, "first_payload": 0,
             "pilot_label": 0, "frame_position": 0, "slip": 0}

    if not state.locked:
        state.window = state.window[1:] + [label]
        matches = sum(1 for k in range(35) if state.window[k] == PILOT_DIFFERENTIAL[k])
        if state.position == 35 and matches >= FRAME_DETECT_THRESHOLD:
            state.locked = True
            state.position = 36
            state.misses = 0
            state.blocks = 0
            state.match_count = 0
            state.handed_off = False
            events["lock_acquired"] = True
        else:
            state.position = min(state.position + 1, 35)
        return flags, events, None

    p = state.position
    flags.update(frame_lock=1, frame_start=int(p == 0), pilot=int(p < PILOT_LENGTH),
                 first_payload=int(p == PILOT_LENGTH), frame_position=p,
                 pilot_label=PILOT_LABELS[p] if p < PILOT_LENGTH else 0,
                 slip=state.rotation if p == PILOT_LENGTH and state.slipped and state.blocks != 0
                 else 0)
    if p == 0:
        state.match_count = 0
        state.blocks = min(state.blocks + 1, 15)
    elif p < PILOT_LENGTH and label == PILOT_DIFFERENTIAL[p - 1]:
        state.match_count += 1
    state.position = (p + 1) % FRAME_LENGTH
    if p == 35:
        if state.match_count >= FRAME_CONFIRM_THRESHOLD:
            state.misses = 0
        else:
            state.misses = min(state.misses + 1, 7)
            limit = config.miss_limit if config.miss_limit else 1
            if state.misses >= limit:
                state.locked = False
                state.position = 0
                events["lock_lost"] = True
    return flags, events, p


def frame_sector(sum_i, sum_q):
    ax = abs(sum_i)
    ay = abs(sum_q)
    limits = (51, 106, 171)
    if ay <= ax:
        s8 = sum(1 for c in limits if 256 * ay >= c * ax)
    else:
        s8 = 7 - sum(1 for c in limits if 256 * ax >= c * ay)
    if sum_i >= 0 and sum_q >= 0:
        return s8
    if sum_i < 0 and sum_q >= 0:
        return 15 - s8
    if sum_i < 0:
        return 16 + s8
    return 31 - s8


def fine_sector(sum_i, sum_q):
    """Sector of the pilot sum rounded to the nearest 11.25 degrees, 0 to 31."""
    ax = abs(sum_i)
    ay = abs(sum_q)
    limits = (25, 78, 137, 210)
    if ay <= ax:
        c8 = sum(1 for c in limits if 256 * ay >= c * ax)
    else:
        c8 = 8 - sum(1 for c in limits if 256 * ax >= c * ay)
    if sum_i >= 0 and sum_q >= 0:
        return c8
    if sum_i < 0 and sum_q >= 0:
        return 16 - c8
    if sum_i < 0:
        return 16 + c8
    return (32 - c8) % 32


def pilots_aligned(sum_i, sum_q):
    """The coherent pilot sum lies within 11.25 degrees of the right rotation
    (r32 of 0 or 31), so the block needs no phase step."""
    return (frame_sector(sum_i, sum_q) - 4) % 32 in (0, 31)


def pilots_quadrant(sum_i, sum_q):
    """The coherent pilot sum lies within 11.25 degrees of a rotation by 90, 180
    or 270 degrees (r32 of 7, 8, 15, 16, 23 or 24)."""
    return (frame_sector(sum_i, sum_q) - 4) % 32 in (7, 8, 15, 16, 23, 24)


def rotation_step(sum_i, sum_q, mode, octant_unit=None):
    """Step in 22.5-degree units at the mode's resolution and its value in
    report units, rounded to the nearest unit with a tie away from zero. The
    report unit is 45 degrees with octant_unit and 90 degrees without, and
    follows the mode when it is not given."""
    r32 = (frame_sector(sum_i, sum_q) - 4) % 32
    if mode == MODE_8PSK:
        step = 2 * (((r32 + 2) >> 2) % 8)
    elif mode in (MODE_16QAM, MODE_64QAM, MODE_BLIND):
        step = ((r32 + 1) >> 1) % 16
    else:
        step = 4 * (((r32 + 4) >> 3) % 4)
    if octant_unit is None:
        octant_unit = mode in (MODE_8PSK, MODE_BLIND)
    return step, report_of(step, octant_unit)


def report_of(step, octant_unit):
    """A step in 22.5-degree units in report units, a tie away from zero."""
    unit_log2 = 1 if octant_unit else 2
    negative = int(step >= 9)
    return ((step + (1 << (unit_log2 - 1)) - negative) >> unit_log2) % (1 << (4 - unit_log2))


def held_step(written, symmetry):
    """Step kh that judges a block after a held payload from the fine step j:
    a slip of the nearest symmetry multiple when j lies within one unit of it,
    else a correction."""
    unit = 2 * symmetry
    nearest = unit * ((written + unit // 2) // unit)
    if -1 <= written - nearest <= 1:
        return (nearest % 32) // 2
    return ((written + 1) >> 1) % 16


def symmetry_step(constellation):
    """Symmetry angle of a constellation in 22.5-degree units."""
    return 2 if constellation == CONST_8PSK else 4


def frame_pilots(state, position, count, rotated_i, rotated_q, config, loop_hold,
                 constellation=CONST_QPSK, class_known=True, held=False):
    """Pilot sum, quadrant resolution, slip and false-lock correction of a
    locked frame pass. The constellation is the one the pass carries in its
    class flag, and class_known is the class_known track field that the pass
    read. The frame start keeps the symmetry and report unit of its own
    configuration, so the block is classified with the configuration that the
    previous frame was demapped with. held is verdict.held of the union word
    that the pass read. At position 32 match_count holds the matches of
    positions 1 to 32, the pass's own included. Returns a phase step write
    (step in 11.25-degree units, apply_count) or None, the slip flag and the
    correction flag."""
    if position is None or position >= PILOT_RESOLVE_LENGTH + 1:
        return None, False, False
    if position == 0:
        state.octant_symmetry = constellation == CONST_8PSK
        state.octant_unit = config.mode in (MODE_8PSK, MODE_BLIND)
    if position < PILOT_RESOLVE_LENGTH:
        term = strip_pilot(rotated_i >> 6, rotated_q >> 6, PILOT_QUADRANTS[position], 10)
        if position == 0:
            state.sum_i, state.sum_q = term
        else:
            state.sum_i = clamp(state.sum_i + term[0], -8191, 8191)
            state.sum_q = clamp(state.sum_q + term[1], -8191, 8191)
        return None, False, False

    # Resolve as a zero step from a block without enough matches
    if state.match_count < FRAME_CONFIRM_THRESHOLD:
        state.rotation = 0
        state.slipped = False
        state.pilots_aligned = False
        state.pilots_quadrant = False
        return None, False, False

    # Judge the pilots for the estimator, in every mode
    state.pilots_aligned = pilots_aligned(state.sum_i, state.sum_q)
    state.pilots_quadrant = pilots_quadrant(state.sum_i, state.sum_q)

    # Resolve the rotation at position 32, after a held payload from the fine step
    step, report = rotation_step(state.sum_i, state.sum_q, config.mode, state.octant_unit)
    symmetry = symmetry_step(CONST_8PSK if state.octant_symmetry else CONST_QPSK)
    fine = config.mode == MODE_BLIND and held
    if fine:
        written = (fine_sector(state.sum_i, state.sum_q) - 4) % 32
        step = held_step(written, symmetry)
        report = report_of(step, state.octant_unit)
    else:
        written = 2 * step
    state.rotation = report
    slip = False
    correction = False
    # A channel that can defer its first handoff counts block B+2 as acquisition too
    blocks_needed = (1 << config.freq_blocks_log2) + 1 + int(uses_acquisition_set(config))

    # A blind channel without a winner or an announced constellation since its
    # restart has no symmetry to slip on, so each of its steps is a correction
    class_unknown = config.mode == MODE_BLIND and not class_known
    if state.blocks > blocks_needed and step != 0:
        if step % symmetry == 0 and not class_unknown:
            slip = True
        else:
            correction = True
    state.slipped = slip
    write = None
    if written != 0 and not loop_hold:
        write = (written, (count + STEP_LEAD_SYMBOLS) % 256)
    return write, slip, correction


def weak_limit(config):
    """Weak limit W = 2^(14 + k/2) of the estimator's sum."""
    k = power_step(config)
    if k % 2 == 0:
        return shift(1 << 14, k // 2)
    return shift(FREQ_WEAK_ODD, (k - 1) // 2)


def handoff_angle(freq_sum, gain_shift=0):
    """Normalized sum through the vectoring CORDIC, shifted right by
    gain_shift, in units of 2^-20 cycle per symbol."""
    sum_i, sum_q = freq_sum
    largest = abs(sum_i) | abs(sum_q)
    if largest == 0:
        return 0
    lead = largest.bit_length() - 1
    sum_i = shift(sum_i, 13 - lead)
    sum_q = shift(sum_q, 13 - lead)
    return wrap_signed(cordic_vector(sum_i, sum_q, 16), 20) >> gain_shift


def freq_estimate(state, position, count, rotated_i, rotated_q, config, loop_hold, phase_lock,
                  settled=False):
    """Lag-one estimator over the pilots 1 to 34 of each block, with its
    decision at the first payload symbol. phase_lock is the lock state L that
    the pass read and settled the lock detector's settled judgement of that
    word. The block that ended at pilot 35 was found when misses is 0, and
    the sum that the pass at 36 read is weak when both components lie under
    the weak limit. Returns the handoff freq (2^-32 cycle per symbol) and the apply
    count of the position that adds it (47 for the first handoff, 166 for a
    re-estimate), or None."""
    if position is None or position > PILOT_LENGTH or state.blocks < 1:
        return None
    if position == PILOT_LENGTH:
        return freq_decision(state, count, config, loop_hold, phase_lock, settled)
    if position == PILOT_LENGTH - 1:
        return None
    z = strip_pilot(rotated_i >> 4, rotated_q >> 4, PILOT_QUADRANTS[position], 12)
    if position == 0:
        if state.blocks == 1 or state.handed_off:
            state.freq_sum = (0, 0)
        state.freq_previous = z
        return None
    a, b = z
    c, d = state.freq_previous
    k1 = c * (a + b)
    k2 = a * (-d - c)
    k3 = b * (c - d)
    real = k1 - k3
    imag = k1 + k2
    limit = (1 << 21) - 1
    state.freq_sum = (clamp(state.freq_sum[0] + ((real + 32) >> 6), -limit, limit),
                      clamp(state.freq_sum[1] + ((imag + 32) >> 6), -limit, limit))
    state.freq_previous = z
    return None


def pilots_settle(config, aligned, angle):
    """Settled on its pilots: an announced hierarchical 16-QAM or nested
    64-QAM channel whose pass read pilots_aligned set and whose estimate z
    lies in -2047 to 2047 (under 2^-9 cycle per symbol)."""
    return uses_acquisition_set(config) and bool(aligned) and abs(angle) < PILOT_SETTLE_LIMIT


def quadrant_defers(state, config):
    """Quadrant deferral: an announced hierarchical 16-QAM or nested 64-QAM
    channel whose pass at 36 of block B read pilots_quadrant set sums on over
    block B + 1 before its first handoff."""
    return (uses_acquisition_set(config) and not state.handed_off and state.pilots_quadrant
            and state.blocks == 1 << config.freq_blocks_log2)


def freq_decision(state, count, config, loop_hold, phase_lock, settled):
    """First handoff, restart or re-estimate of the pass at position 36.
    phase_lock is L and settled the settled judgement of the lock word the
    pass read. Either makes the handoff of an announced channel zero, first
    or later, and L alone a blind channel's first handoff. A hierarchical or
    nested channel is also settled on its pilots, and its first handoff waits
    one block when block B needs a quadrant step. The pass leaves its angle z
    and judgements in state.decision."""
    limit = weak_limit(config)
    weak = abs(state.freq_sum[0]) < limit and abs(state.freq_sum[1]) < limit
    found = state.misses == 0
    angle = handoff_angle(state.freq_sum)
    on_pilots = pilots_settle(config, state.pilots_aligned, angle)
    deferred = quadrant_defers(state, config) and found and not weak and not loop_hold
    state.decision = {"phase_lock": int(bool(phase_lock)), "settled": int(bool(settled)),
                      "pilots_aligned": int(state.pilots_aligned),
                      "pilots_quadrant": int(state.pilots_quadrant), "angle": angle,
                      "on_pilots": int(on_pilots), "found": int(found), "weak": int(weak),
                      "deferred": int(deferred)}

    # Ignore a blind channel's settled judgement. Its lock detector judges with the QPSK
    # thresholds until its first winner, so a quiet word does not show a loop that pulled in.
    blind = config.mode == MODE_BLIND
    settled = bool(phase_lock or (settled and not blind) or on_pilots)

    # Re-estimate one block with a gain that falls as the blocks since lock grow, never on a
    # blind channel
    if state.handed_off:
        apply_count = (count + REESTIMATE_APPLY_POSITION - PILOT_LENGTH) % 256
        if settled or not found or weak or loop_hold or blind:
            return 0, apply_count
        gain_shift = min(3, state.blocks.bit_length() - 1)
        return (angle >> gain_shift) * (1 << 12), apply_count

    # First handoff
    apply_count = (count + HANDOFF_APPLY_POSITION - PILOT_LENGTH) % 256
    if (state.blocks >= 1 << config.freq_blocks_log2 and found and not weak and not loop_hold
            and not deferred):
        state.handed_off = True
        if settled:
            return 0, apply_count
        return angle * (1 << 12), apply_count

    # Restart the sum after a missed block or a weak sum
    if not found or weak:
        state.freq_sum = (0, 0)
    return None


# I/Q corrector adaptation in the frame sync
def iq_signs(y_i, y_q, constellation):
    """Sign pair (a_re, a_im) of the error y - s against the full decision s
    of a constellation."""
    a_i, a_q = decide(y_i, y_q, constellation + MODE_QPSK, {})
    e_i = sgn(y_i - a_i)
    e_q = sgn(y_q - a_q)
    s_i = sgn(a_i)
    s_q = sgn(a_q)
    return e_i * s_i - e_q * s_q, e_i * s_q + e_q * s_i


def iq_fails(config, flags, loop_hold, phase_lock, class_known, held):
    """A pass that must not adapt the coefficient. phase_lock is L as the pass
    read it, class_known and held the track and union bits it read."""
    if not config.iq_enable or config.iq_hold or loop_hold or not flags["frame_lock"]:
        return True
    if (not phase_lock and uses_acquisition_set(config)) or (config.mode == MODE_BLIND
                                                             and not class_known):
        return True
    return flags["frame_position"] >= cl.STORE_POSITION and bool(held)


def iq_frame_pass(state, flags, count, config, failed, armed, symbol, constellation, step):
    """Union field, spoil flag and decision of one frame pass. armed is the
    track bit the pass read, symbol the corrected symbol and step the phase
    step write of the pass. Returns an increment write ((inc_i, inc_q),
    apply_count) or None."""
    if not flags["frame_lock"]:
        # The differential window writes the union with the field clear
        state.iq_live = False
        state.iq_spoiled = False
        return None
    position = flags["frame_position"]

    # Spoil flag over the window
    if PILOT_RESOLVE_LENGTH < position < cl.VERDICT_POSITION:
        first = position == PILOT_RESOLVE_LENGTH + 1
        state.iq_spoiled = failed or (state.iq_spoiled and not first)
        return None

    # Start the sums with the verdict word of an armed frame
    if position == cl.VERDICT_POSITION:
        if armed:
            state.iq_live = not state.iq_spoiled and not failed
            state.iq_sum_re = 0
            state.iq_sum_im = 0
        return None

    # Decide at position 32 and drop the sums
    if position == PILOT_RESOLVE_LENGTH:
        write = None
        if (state.iq_live and not failed and state.match_count >= FRAME_CONFIRM_THRESHOLD
                and step is None):
            shift = IQ_RATE_BASE_SHIFT + config.iq_rate
            increment = (clamp(state.iq_sum_re >> shift, -IQ_INCREMENT_LIMIT, IQ_INCREMENT_LIMIT),
                         clamp(state.iq_sum_im >> shift, -IQ_INCREMENT_LIMIT, IQ_INCREMENT_LIMIT))
            write = (increment, (count + STEP_LEAD_SYMBOLS) % 256)
        state.iq_live = False
        return write

    # Accumulate from position 166 on, keep live through the pilots
    if state.iq_live:
        if failed:
            state.iq_live = False
        elif position > cl.STORE_POSITION:
            pair_re, pair_im = iq_signs(symbol[0], symbol[1], constellation)
            state.iq_sum_re = clamp(state.iq_sum_re + pair_re, -IQ_SUM_LIMIT, IQ_SUM_LIMIT)
            state.iq_sum_im = clamp(state.iq_sum_im + pair_im, -IQ_SUM_LIMIT, IQ_SUM_LIMIT)
    return None


# Whole channel, one pass at a time
class ChannelModel:
    """Per-channel transaction model. Every accepted, non-discarded sample is
    one pass, and a drain request is one drain pass."""

    def __init__(self, channel):
        self.channel = channel
        self.clear()
        self.symbol_total = 0
        self.slips = 0
        self.corrections = 0
        self.lock_losses = 0
        self.class_changes = 0
        self.class_ambiguous = 0
        self.iq_clamps = 0

    def clear(self):
        self.agc = AgcState()
        self.timing = TimingState()
        self.derotator = DerotatorState()
        self.frame = FrameState()
        self.output = OutputState()
        self.lock = LockState()
        self.gain = 0
        self.freq = 0
        self.snr_report = 0
        self.beat_phase_lock = 0
        self.classes = cl.ClassTrack()
        self.verdict = 0
        self.winner_found = False
        self.iq_coeff = (0, 0)

    def sample_pass(self, word, sample_count, config, loop_hold, commit_pending):
        """Returns (beats, commit_apply_count or None, record)."""
        commit_apply, record = self.front(word, sample_count, config, loop_hold, commit_pending)
        if record is None:
            return [], None, None
        rotated_i, rotated_q = record["symbol"]
        beats = output_symbol(self.output, rotated_i, rotated_q, record["flags"], config,
                              record["phase_lock"])
        noise = self.output.noise if self.output.noise is not None else (12, 0)
        self.snr_report = (llr_scale_of(noise) << 16) | (noise[0] << 11) | noise[1]
        for _, tuser in beats:
            self.beat_phase_lock = (tuser >> 4) & 1
        return beats, commit_apply, record

    def status_word(self, enable, commit, restart, drain):
        """STATUS register once the channel is idle."""
        verdict = (self.verdict << 12) | (int(self.winner_found) << 14)
        return (enable | (int(self.frame.locked) << 1) | (self.beat_phase_lock << 2)
                | (self.output.current << 3) | (self.frame.rotation << 5) | (commit << 8)
                | (restart << 9) | (drain << 10) | (int(self.output.fill == HOLD_DEPTH) << 11)
                | verdict)

    def front(self, word, sample_count, config, loop_hold, commit_pending):
        """Sample and symbol sections of one pass. Returns (commit_apply_count
        or None, record of the symbol or None)."""
        sample_i = to_signed16(word & 0xFFFF)
        sample_q = to_signed16((word >> 16) & 0xFFFF)
        gained_i, gained_q, self.gain = agc_sample(self.agc, sample_i, sample_q, sample_count, config)
        strobe, count, symbol_i, symbol_q = timing_sample(self.timing, gained_i, gained_q, config)
        if not strobe:
            return None, None
        self.symbol_total += 1

        # Frame position from the timing symbol
        flags, events, position = frame_track(self.frame, symbol_i, symbol_q, config)
        commit_apply = None
        if commit_pending and (flags["frame_start"] or not flags["frame_lock"]):
            commit_apply = (sample_count + COMMIT_LEAD_SAMPLES) % 256
        if events["lock_lost"]:
            self.lock_losses += 1

        # Derotate, then the units that take the derotated symbol
        rotated_i, rotated_q, _, self.freq = derotator_symbol(self.derotator, count, symbol_i,
                                                              symbol_q, config, loop_hold)
        self.iq_coeff = self.derotator.coeff
        self.iq_clamps += int(self.derotator.clamp)
        constellation = self.pass_constellation(config)
        known = self.classes.known
        held = self.classes.held
        step, slip, correction = frame_pilots(self.frame, position, count, rotated_i, rotated_q,
                                              config, loop_hold, constellation, known, held)
        if step is not None:
            derotator_write_step(self.derotator, step[0], step[1])

        # Corrector sums and increment, from the track, union and lock words the pass read
        failed = iq_fails(config, flags, loop_hold, self.lock.locked, known, held)
        increment = iq_frame_pass(self.frame, flags, count, config, failed, self.classes.armed,
                                  (rotated_i, rotated_q), constellation, step)
        if increment is not None:
            derotator_write_increment(self.derotator, increment[0], increment[1])
        self.slips += int(slip)
        self.corrections += int(correction)
        armed = self.classes.armed
        handed_off = self.frame.handed_off
        class_event = cl.frame_pass(self.classes, self.frame, flags, config.mode,
                                    rotated_i, rotated_q)
        self.timing.hold[count % 2] = bool(flags["timing_hold"])
        if class_event is not None:
            self.note_verdict(class_event)

        # Handoff into the store at 36, and its apply written at 43 or 162
        settled = pass_settled(self.lock, config, flags)
        self.frame.decision = None
        handoff = freq_estimate(self.frame, position, count, rotated_i, rotated_q, config, loop_hold,
                                self.lock.locked, settled)
        if handoff is not None:
            derotator_write_store(self.derotator, handoff[0])
        first = position == HANDOFF_APPLY_POSITION - UPDATE_LEAD_SYMBOLS and handed_off and not armed
        later = position == REESTIMATE_APPLY_POSITION - UPDATE_LEAD_SYMBOLS and armed
        if first or later:
            derotator_write_apply(self.derotator, count + UPDATE_LEAD_SYMBOLS)
        phase_lock = self.lock.locked
        error, error_e3 = blind_words(rotated_i, rotated_q, config, flags, phase_lock)
        derotator_write_error(self.derotator, count, loop_error(error))
        lock_event = blind_lock_update(self.lock, error_e3, count, config, flags, loop_hold)

        # Power for gain control and the output section
        power = min((rotated_i * rotated_i + rotated_q * rotated_q) >> 14, (1 << 18) - 1)
        agc_power(self.agc, power, sample_count, config, flags["frame_lock"],
                  flags["frame_position"])
        record = {"count": count, "symbol": (rotated_i, rotated_q), "flags": flags, "error": error,
                  "timing_symbol": (symbol_i, symbol_q), "power": power, "phase_lock": phase_lock,
                  "class_event": class_event, "lock_event": lock_event, "frame_events": events,
                  "slip": slip, "correction": correction, "step": step, "iq_coeff": self.iq_coeff,
                  "iq_clamp": self.derotator.clamp, "iq_increment": increment,
                  "decision": self.frame.decision, "handoff": handoff}
        return commit_apply, record

    def pass_constellation(self, config):
        """Constellation of a locked pass's class flag, taken before the pass
        updates the track word: the announced one, a blind channel's kept
        winner, or QPSK for the unused codes."""
        if config.mode in cl.ANNOUNCED:
            return cl.ANNOUNCED[config.mode]
        if config.mode == MODE_BLIND:
            return self.classes.constellation
        return CONST_QPSK

    def note_verdict(self, event):
        self.verdict = event["constellation"]
        self.winner_found |= not event["ambiguous"]
        if event["change"]:
            self.class_changes += 1
        if event["ambiguous"]:
            self.class_ambiguous += 1

    def iq_coeff_word(self):
        """IQ_COEFF: the real part in [15:0] and the imaginary part in [31:16]."""
        return ((self.iq_coeff[1] & 0xFFFF) << 16) | (self.iq_coeff[0] & 0xFFFF)

    def class_count(self):
        return (min(self.class_ambiguous, 0xFFFF) << 16) | min(self.class_changes, 0xFFFF)

    def drain_pass(self, config):
        beat = output_drain(self.output, config)
        if beat is not None:
            self.beat_phase_lock = (beat[1] >> 4) & 1
        return beat


# Output section: SNR, hold buffer and demapper
HOLD_SLOTS = HOLD_DEPTH + 1
SCALE_ROM = [(2**24 + (2048 + 8 * j + 4)) // (2 * (2048 + 8 * j + 4)) for j in range(256)]
MODE_CONSTELLATION = {MODE_QPSK: CONST_QPSK, MODE_8PSK: CONST_8PSK, MODE_16QAM: CONST_16QAM,
                      MODE_64QAM: CONST_64QAM}
DEMAP_U = {CONST_QPSK: 46336, CONST_8PSK: 65536, CONST_16QAM: 20736, CONST_64QAM: 10112}
DEMAP_W = {CONST_QPSK: 370728, CONST_8PSK: 0, CONST_16QAM: 165794, CONST_64QAM: 80899}


class OutputState:
    def __init__(self):
        self.noise = None
        self.fill = 0
        self.write_slot = 0
        self.parity = 0
        self.current = CONST_QPSK
        self.previous = CONST_QPSK
        self.slip = 0
        self.hold_valid = False
        self.slots = [None] * HOLD_SLOTS


def noise_point(w_i, w_q, constellation, flags):
    """Decision point of the noise estimate: signs, levels and unit c."""
    a = abs(w_i)
    b = abs(w_q)
    s_i = -1 if w_i < 0 else 1
    s_q = -1 if w_q < 0 else 1
    if flags["pilot"]:
        label = flags["pilot_label"]
        return (-1 if label & 1 else 1), (-1 if label & 2 else 1), 1, 1, 2896
    if constellation == CONST_QPSK:
        return s_i, s_q, 1, 1, 2896
    if constellation == CONST_16QAM:
        return s_i, s_q, 3 if a >= 2591 else 1, 3 if b >= 2591 else 1, 1295
    if constellation == CONST_64QAM:
        def level(v):
            return 1 if v <= 1264 else 3 if v <= 2528 else 5 if v <= 3792 else 7
        return s_i, s_q, level(a), level(b), 632
    if 256 * b < 106 * a:
        return s_i, s_q, 1, 0, 4096
    if 256 * a < 106 * b:
        return s_i, s_q, 0, 1, 4096
    return s_i, s_q, 1, 1, 2896


def noise_update(noise, error):
    exponent, mantissa = noise
    value = (2048 + mantissa) << exponent
    value = value + ((error - value + 64) >> 7)
    if value < 2048:
        return 0, 0
    exponent = value.bit_length() - 1 - 11
    mantissa = value if exponent == 0 else ((value >> (exponent - 1)) + 1) >> 1
    if mantissa == 4096:
        exponent += 1
        mantissa = 2048
    if exponent > 15:
        return 15, 2047
    return exponent, mantissa - 2048


def llr_scale_of(noise):
    exponent, mantissa = noise
    return (exponent << 12) | SCALE_ROM[mantissa >> 3]


def snr_symbol(state, w_i, w_q, flags, config):
    """Noise update of a symbol pass. Returns the constellation and the LLR scale."""
    constellation = MODE_CONSTELLATION.get(config.mode, CONST_QPSK)
    known = config.mode in MODE_CONSTELLATION
    if config.mode == MODE_BLIND and "class_applied" in flags:
        constellation = flags["class_constellation"]
        known = bool(flags["class_applied"])
    noise = state.noise if state.noise is not None else (12, 0)
    if flags["frame_lock"] and (flags["pilot"] or (known and not flags.get("class_window"))):
        s_i, s_q, l_i, l_q, c = noise_point(w_i, w_q, constellation, flags)
        square = w_i * w_i + w_q * w_q
        q = s_i * l_i * w_i + s_q * l_q * w_q
        x = square - 2 * c * q + c * c * (l_i * l_i + l_q * l_q)
        error = min(4 * x, 4095 * 2**15)
        noise = noise_update(noise, error)
        state.noise = noise
    return constellation, llr_scale_of(noise)


def _round_llr(value, exponent):
    return clamp((value + (1 << (15 + exponent))) >> (16 + exponent), -31, 31)


def demap(i, q, constellation, scale):
    """LLRs and hard label of one held symbol in Q3.11."""
    r = scale & 0xFFF
    exponent = (scale >> 12) & 0xF
    m = (r * DEMAP_U[constellation]) >> 13
    z_i = i * m
    z_q = q * m
    llrs = [0] * 6
    hard = 0
    if constellation == CONST_8PSK:
        x = 256 * z_i
        y = 256 * z_q
        c1 = ((z_i + z_q) * 46341) >> 8
        c3 = ((z_q - z_i) * 46341) >> 8
        projection = (x, c1, y, c3, -x, -c1, -y, -c3)
        for k in range(3):
            zero = max(projection[n] for n in range(8) if not ((n ^ (n >> 1)) >> k) & 1)
            one = max(projection[n] for n in range(8) if ((n ^ (n >> 1)) >> k) & 1)
            v = zero - one
            llrs[k] = clamp((v + (1 << (16 + exponent))) >> (17 + exponent), -31, 31)
            hard |= int(v < 0) << k
        return llrs, hard

    t = m * DEMAP_W[constellation]
    bits = []
    for coordinate, z in ((i, z_i), (q, z_q)):
        j = abs(coordinate)
        b = 256 * abs(z)
        negative = coordinate < 0
        if constellation == CONST_QPSK:
            sign_v = b
        elif constellation == CONST_16QAM:
            sign_v = b if j < 1296 else 2 * b - 2 * t
        elif j < 633:
            sign_v = b
        elif j < 1265:
            sign_v = 2 * b - 2 * t
        elif j < 1897:
            sign_v = 3 * b - 6 * t
        else:
            sign_v = 4 * b - 12 * t
        sign_llr = _round_llr(sign_v, exponent)
        entries = [(-sign_llr if negative else sign_llr, int(negative))]
        if constellation == CONST_16QAM:
            entries.append((_round_llr(2 * t - b, exponent), int(j >= 1296)))
        elif constellation == CONST_64QAM:
            outer = 6 * t - 2 * b if j < 633 else 4 * t - b if j < 1897 else 10 * t - 2 * b
            inner = 2 * t - b if j < 1265 else b - 6 * t
            entries.append((_round_llr(outer, exponent), int(j >= 1265)))
            entries.append((_round_llr(inner, exponent), int(633 <= j < 1897)))
        bits.append(entries)
    placed = bits[0] + bits[1]
    for k, (llr, bit) in enumerate(placed):
        llrs[k] = llr
        hard |= bit << k
    return llrs, hard


def beat_of(entry, constellation, slip, scale, channel_bits=6):
    if entry["pilot"]:
        constellation = CONST_QPSK
    llrs, hard = demap(entry["i"], entry["q"], constellation, scale)
    tdata = 0
    for k, llr in enumerate(llrs):
        tdata |= (llr & 0x3F) << (6 * k)
    tdata |= hard << 36
    tuser = (entry["frame_start"] | (entry["pilot"] << 1) | (constellation << 2)
             | (entry["phase_lock"] << 4) | (entry["frame_lock"] << 5)
             | ((slip if entry["frame_start"] else 0) << 6))
    return tdata, tuser


def output_symbol(state, rotated_i, rotated_q, flags, config, phase_lock=0):
    """SNR update and hold buffer of a symbol pass. Returns the beats (zero or one)."""
    constellation, scale = snr_symbol(state, rotated_i, rotated_q, flags, config)

    # New hold context
    if flags["frame_start"]:
        state.parity ^= 1
        state.previous = state.current
        state.slip = 0
    elif flags["first_payload"]:
        state.slip = flags["slip"]
    state.current = constellation
    state.hold_valid = True

    # Write the entry, then read the oldest when full
    state.slots[state.write_slot] = {
        "i": clamp((rotated_i + 1) >> 1, -8192, 8191), "q": clamp((rotated_q + 1) >> 1, -8192, 8191),
        "frame_start": flags["frame_start"], "pilot": flags["pilot"], "frame_lock": flags["frame_lock"],
        "phase_lock": phase_lock, "parity": state.parity}
    beats = []
    if state.fill == HOLD_DEPTH:
        entry = state.slots[(state.write_slot + 1) % HOLD_SLOTS]
        used = state.current if entry["parity"] == state.parity else state.previous
        beats.append(beat_of(entry, used, state.slip, scale))
    else:
        state.fill += 1
    state.write_slot = (state.write_slot + 1) % HOLD_SLOTS
    return beats


def output_drain(state, config):
    """A drain pass reads the oldest held symbol, if any."""
    if state.fill == 0:
        return None
    entry = state.slots[(state.write_slot - state.fill) % HOLD_SLOTS]
    state.fill -= 1
    scale = llr_scale_of(state.noise if state.noise is not None else (12, 0))
    used = state.current if entry["parity"] == state.parity else state.previous
    return beat_of(entry, used, state.slip, scale)


# Unit vectors from dumped files
def _gain_pair(byte_text):
    byte = int(byte_text, 16)
    return (byte >> 5) & 7, byte & 31


def held_pattern(count):
    """Hold of a symbol count in the timing unit test's hold pattern."""
    return (count // 5) % 3 == 0


def run_unit_vectors(unit, lines):
    """Expected outputs of one unit for dumped input lines. Each line is one
    pass, fields separated by blanks, integers in decimal and gain bytes in
    hex. Channels keep separate state.

    timing:    channel sample_i sample_q alpha_byte beta_byte [hold_pattern [gain_target]]
               -> channel strobe symbol_count symbol_i symbol_q
               (with hold_pattern 1, each strobe of symbol n writes the hold
               pair entry n mod 2 with held_pattern(n + 2), as a frame pass
               would, and gain_target sets the Gardner word shift)
    derotator: S channel count i q alpha_byte beta_byte loop_hold [iq_enable]
               -> channel count out_i out_q phase freq [w_i w_q clamp]
               E channel count loop_error | F channel freq apply_count |
               T channel step apply_count |
               I channel inc_i inc_q apply_count (writes, no output)
    phase:     channel w_i w_q mode detector frame_lock pilot pilot_label
               [hierarchical [phase_lock [gain_target]]]
               -> channel error loop_error
    frame:     channel count sample_count symbol_i symbol_q rotated_i rotated_q
               mode miss_limit freq_blocks_log2 loop_hold commit_pending
               [phase_lock [settled [hierarchical]]]
               -> channel lock start pilot first position label slip
                  step apply handoff apply commit_apply
    """
    states = {}
    announced = set()
    out = []
    for line in lines:
        fields = line.split()
        if not fields or fields[0].startswith("#"):
            continue
        if unit == "timing":
            channel, sample_i, sample_q = (int(v) for v in fields[:3])
            config = Config()
            config.timing_alpha = _gain_pair(fields[3])
            config.timing_beta = _gain_pair(fields[4])
            if len(fields) > 6:
                config.gain_target = int(fields[6])
            state = states.setdefault(channel, TimingState())
            strobe, count, yi, yq = timing_sample(state, sample_i, sample_q, config)
            if strobe and len(fields) > 5 and int(fields[5]):
                state.hold[count % 2] = held_pattern((count + 2) % 256)
            out.append(f"{channel} {int(strobe)} {count} {yi} {yq}")
        elif unit == "derotator":
            kind = fields[0]
            channel = int(fields[1])
            state = states.setdefault(channel, DerotatorState())
            if kind == "E":
                derotator_write_error(state, int(fields[2]), int(fields[3]))
            elif kind == "F":
                derotator_write_handoff(state, int(fields[2]), int(fields[3]))
            elif kind == "T":
                derotator_write_step(state, int(fields[2]), int(fields[3]))
            elif kind == "I":
                derotator_write_increment(state, (int(fields[2]), int(fields[3])), int(fields[4]))
            else:
                count, sample_i, sample_q = (int(v) for v in fields[2:5])
                config = Config()
                config.phase_alpha = _gain_pair(fields[5])
                config.phase_beta = _gain_pair(fields[6])
                corrector = len(fields) > 8
                config.iq_enable = int(fields[8]) if corrector else 0
                oi, oq, phase, freq = derotator_symbol(state, count, sample_i, sample_q, config,
                                                       int(fields[7]))
                line = f"{channel} {count} {oi} {oq} {phase} {freq}"
                if corrector:
                    line += f" {state.coeff[0]} {state.coeff[1]} {int(state.clamp)}"
                out.append(line)
        elif unit == "phase":
            channel, w_i, w_q, mode, detector, lock, pilot, label = (int(v) for v in fields[:8])
            config = Config()
            config.mode = mode
            config.detector = detector
            config.hierarchical = int(fields[8]) if len(fields) > 8 else 0
            locked = int(fields[9]) if len(fields) > 9 else 0
            config.gain_target = int(fields[10]) if len(fields) > 10 else 0
            flags = {"frame_lock": lock, "pilot": pilot, "pilot_label": label}
            error = phase_error(w_i, w_q, config, flags, locked)
            out.append(f"{channel} {error} {loop_error(error)}")
        elif unit == "frame":
            values = [int(v) for v in fields[:15]]
            channel, count, sample_count, si, sq, ri, rq = values[:7]
            config = Config()
            config.mode, config.miss_limit, config.freq_blocks_log2 = values[7:10]
            hold, commit_pending = values[10:12]
            phase_lock = values[12] if len(values) > 12 else 0
            settled = values[13] if len(values) > 13 else 0
            config.hierarchical = values[14] if len(values) > 14 else 0
            state = states.setdefault(channel, FrameState())
            flags, _, position = frame_track(state, si, sq, config)
            constellation = MODE_CONSTELLATION.get(config.mode, CONST_QPSK)

            # Only an announced pass makes the class known, because no classifier runs here
            step, _, _ = frame_pilots(state, position, count, ri, rq, config, hold, constellation,
                                      channel in announced)
            if config.mode in MODE_CONSTELLATION:
                announced.add(channel)
            handoff = freq_estimate(state, position, count, ri, rq, config, hold, phase_lock, settled)
            commit = (sample_count + COMMIT_LEAD_SAMPLES) % 256 if flags["frame_start"] and commit_pending else -1
            step = step or (0, -1)
            handoff = handoff or (0, -1)
            out.append(f"{channel} {flags['frame_lock']} {flags['frame_start']} {flags['pilot']} "
                       f"{flags['first_payload']} {flags['frame_position']} {flags['pilot_label']} "
                       f"{flags['slip']} {step[0]} {step[1]} {handoff[0]} {handoff[1]} {commit}")
        else:
            raise ValueError(f"unknown unit {unit}")
    return out


def main(arguments):
    if len(arguments) != 3:
        print("usage: bitexact.py timing|derotator|phase|frame INPUT OUTPUT")
        return 2
    unit, source, target = arguments
    with open(source) as handle:
        lines = handle.readlines()
    print(f"bitexact: {unit} vectors from {source}", flush=True)
    out = run_unit_vectors(unit, lines)
    with open(target, "w") as handle:
        handle.write("\n".join(out) + ("\n" if out else ""))
    print(f"bitexact: {len(out)} expected lines written to {target}", flush=True)
    return 0


if __name__ == "__main__":
    import sys
    sys.exit(main(sys.argv[1:]))
