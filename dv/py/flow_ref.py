"""Bit-true model of the I/Q and color-flow processor datapath, its frames and its output beats."""

import dataclasses
import math

import numpy as np

# Block constants
NBEAM = 4
MAX_BEATS = 16384
MAX_LENGTH = 512
NUM_COEFS = 64
PHASE_BITS = 24
SAMPLE_MIN = -(1 << 15)
SAMPLE_MAX = (1 << 15) - 1

# Register offsets
REG = {
    "CTRL": 0x008, "STATUS": 0x00C, "BEAMS": 0x010, "DECIMATION": 0x014, "DEMOD_FREQ": 0x018,
    "IQ_LINES": 0x01C, "PACKETS": 0x020, "ENSEMBLE": 0x024, "WALL_TAPS": 0x028, "WALL_COEF": 0x02C,
    "FLOW_START": 0x030, "FLOW_LENGTH": 0x034, "RANGE_AVG": 0x038, "FLOW_THRESHOLD": 0x03C,
    "INVALID_MASK": 0x040, "FRAME_ORIGIN": 0x044, "COEF": 0x100,
}
CTRL_ENABLE = 1 << 0
CTRL_COMMIT = 1 << 1
CTRL_CHECK_NUMBERS = 1 << 2

# Output stream
TUSER_EOL = 1 << 0
TUSER_KIND = 1 << 1
KIND_IQ = 0
KIND_FLOW = 1

# Block flags of an end-of-line beat
FLAG_NAMES = ("LINE_GAP", "LONG_LINE", "IQ_SAT", "FLOW_SAT", "MEMBER_INVALID", "SHORT_MEMBER", "PACKET_DAMAGED")
FLAG = {name: 1 << bit for bit, name in enumerate(FLAG_NAMES)}

# Mixer table
SIN_TURN = 4096
SIN_QUARTER = SIN_TURN // 4
SIN_TABLE = np.array([math.floor(32767 * math.sin(2 * math.pi * u / SIN_TURN) + 0.5)
                      for u in range(SIN_QUARTER + 1)], np.int64)

# Sums and estimator
R0_MAX = (1 << 40) - 1
R1_MIN = -(1 << 39)
R1_MAX = (1 << 39) - 1
NORM_BIT = 21
CORDIC_ITERS = 14
ANGLE_BITS = 20
ATAN = np.array([math.floor(math.atan(2.0 ** -i) / (2 * math.pi) * 2 ** ANGLE_BITS + 0.5)
                 for i in range(CORDIC_ITERS)], np.int64)
LOG_FRAC = np.array([math.floor(256 * math.log2(1 + f / 64) + 0.5) for f in range(64)], np.int64)
CORDIC_GAIN_LOG = math.floor(256 * math.log2(1.6467602540) + 0.5)


def flag_names(flags):
    return [name for bit, name in enumerate(FLAG_NAMES) if flags >> bit & 1]


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


# Settings


@dataclasses.dataclass
class Settings:
    """One committed set, with the reset values of the registers."""

    beams: int = NBEAM
    decimation: int = 4
    demod_freq: int = 0
    iq_lines: int = 1
    packets: int = 0
    ensemble: int = 8
    wall_taps: int = 2
    wall_coef: tuple = (1, -1, 0)
    flow_start: int = 0
    flow_length: int = 256
    range_avg: int = 1
    flow_threshold: int = 0
    invalid_mask: int = 0x20DF
    frame_origin: int = 0
    coefs: tuple = (0,) * NUM_COEFS

    @property
    def frame(self):
        return self.iq_lines + self.packets * self.ensemble

    def problems(self):
        """Commit rules that this set breaks."""
        rules = [
            (self.beams in (1, 2, 4) and self.beams <= NBEAM, "BEAMS"),
            (self.decimation in (2, 4, 8), "DECIMATION"),
            (2 <= self.ensemble <= 16 and self.ensemble >= self.wall_taps + 1, "ENSEMBLE"),
            (self.wall_taps in (1, 2, 3), "WALL_TAPS"),
            (all(-4 <= c <= 3 for c in self.wall_coef), "WALL_COEF range"),
            (sum(abs(c) for c in self.wall_coef[:self.wall_taps]) <= 4, "WALL_COEF sum"),
            (1 <= self.flow_length <= MAX_LENGTH, "FLOW_LENGTH"),
            (self.flow_start + self.flow_length <= 8192, "FLOW_START + FLOW_LENGTH"),
            (self.range_avg in (1, 2, 4, 8), "RANGE_AVG"),
            (self.frame >= 1, "frame length"),
            (len(self.coefs) == NUM_COEFS and all(SAMPLE_MIN <= c <= SAMPLE_MAX for c in self.coefs), "COEF"),
        ]
        return [name for good, name in rules if not good]

    def register_writes(self):
        """Shadow register writes as (offset, value), the FIR bank entries in use included."""
        coef = sum((c & 7) << (4 * k) for k, c in enumerate(self.wall_coef))
        writes = [
            (REG["BEAMS"], self.beams), (REG["DECIMATION"], self.decimation),
            (REG["DEMOD_FREQ"], self.demod_freq), (REG["IQ_LINES"], self.iq_lines),
            (REG["PACKETS"], self.packets), (REG["ENSEMBLE"], self.ensemble),
            (REG["WALL_TAPS"], self.wall_taps), (REG["WALL_COEF"], coef),
            (REG["FLOW_START"], self.flow_start), (REG["FLOW_LENGTH"], self.flow_length),
            (REG["RANGE_AVG"], self.range_avg), (REG["FLOW_THRESHOLD"], self.flow_threshold),
            (REG["INVALID_MASK"], self.invalid_mask), (REG["FRAME_ORIGIN"], self.frame_origin),
        ]
        writes += [(REG["COEF"] + 4 * k, self.coefs[k] & 0xFFFF) for k in range(8 * self.decimation)]
        return writes


# Mixer and decimator


def sincos(phase):
    """Table sine and cosine of 24-bit phases, scale 32767."""
    index = ((phase + 2048) % (1 << PHASE_BITS)) >> 12
    quadrant = index >> 10
    r = index & (SIN_QUARTER - 1)
    rising = SIN_TABLE[r]
    falling = SIN_TABLE[SIN_QUARTER - r]
    sin = np.choose(quadrant, [rising, falling, -rising, -falling])
    cos = np.choose(quadrant, [falling, -rising, -falling, rising])
    return sin, cos


def mix(x, demod_freq):
    """I and Q of the input samples x (L,) or (L, B)."""
    x = np.asarray(x, np.int64)
    phase = (np.arange(x.shape[0], dtype=np.int64) * demod_freq) % (1 << PHASE_BITS)
    sin, cos = sincos(phase)
    if x.ndim == 2:
        sin, cos = sin[:, None], cos[:, None]
    i = (x * cos + (1 << 14)) >> 15
    q = (-(x * sin) + (1 << 14)) >> 15
    return i, q


def decimate(v, coefs, decimation):
    """Low-pass and keep every D-th output of one component (L,), with its saturation flag."""
    taps = np.asarray(coefs[:8 * decimation], np.int64)
    length = len(v)
    count = -(-length // decimation)
    if count == 0:
        return np.zeros(0, np.int64), False
    full = np.convolve(np.asarray(v, np.int64), taps)
    acc = full[np.arange(count) * decimation + 4 * decimation - 1]
    out = (acc + (1 << 14)) >> 15
    saturated = bool(((out < SAMPLE_MIN) | (out > SAMPLE_MAX)).any())
    return np.clip(out, SAMPLE_MIN, SAMPLE_MAX), saturated


def iq_process(samples, settings):
    """Decimated I and Q (M, B) of one line's samples (L, >= B), with the line's IQ_SAT."""
    beams = settings.beams
    x = np.asarray(samples, np.int64)[:MAX_BEATS, :beams]
    i, q = mix(x, settings.demod_freq)
    columns_i, columns_q, saturated = [], [], False
    for beam in range(beams):
        out_i, sat_i = decimate(i[:, beam], settings.coefs, settings.decimation)
        out_q, sat_q = decimate(q[:, beam], settings.coefs, settings.decimation)
        columns_i.append(out_i)
        columns_q.append(out_q)
        saturated |= sat_i or sat_q
    count = -(-x.shape[0] // settings.decimation)
    out_i = np.stack(columns_i, axis=1) if beams else np.zeros((count, 0), np.int64)
    out_q = np.stack(columns_q, axis=1) if beams else np.zeros((count, 0), np.int64)
    return out_i, out_q, saturated


# Ensemble sums


class Packet:
    """Ensemble memory of one open packet, one entry per depth and beam."""

    def __init__(self, beams):
        shape = (MAX_LENGTH, beams)
        self.x1 = np.zeros(shape + (2,), np.int64)
        self.x2 = np.zeros(shape + (2,), np.int64)
        self.y1 = np.zeros(shape + (2,), np.int64)
        self.r0 = np.zeros(shape, np.int64)
        self.r1 = np.zeros(shape + (2,), np.int64)
        self.sat = np.zeros(shape, bool)
        self.processed = 0
        self.limit = MAX_LENGTH
        self.first_member = 0
        self.line_no = 0
        self.up_flags = 0
        self.flags = 0

    def update(self, x, settings):
        """Member k = processed with decimated window samples x (C, B, 2)."""
        k = self.processed
        covered = x.shape[0]
        window = slice(0, covered)
        if k == 0:
            for field in (self.x1, self.x2, self.y1, self.r0, self.r1, self.sat):
                field[window] = 0
        taps = settings.wall_taps
        c = [settings.wall_coef[t] if t < taps else 0 for t in range(3)]
        x1, x2, y1 = self.x1[window], self.x2[window], self.y1[window]
        y = c[0] * x + c[1] * x1 + c[2] * x2
        if k >= taps - 1:
            r0 = self.r0[window] + (y ** 2).sum(axis=-1)
            self.sat[window] |= r0 > R0_MAX
            self.r0[window] = np.minimum(r0, R0_MAX)
        if k >= taps:
            re = self.r1[window][..., 0] + y[..., 0] * y1[..., 0] + y[..., 1] * y1[..., 1]
            im = self.r1[window][..., 1] + y[..., 1] * y1[..., 0] - y[..., 0] * y1[..., 1]
            r1 = np.stack([re, im], axis=-1)
            self.sat[window] |= ((r1 < R1_MIN) | (r1 > R1_MAX)).any(axis=-1)
            self.r1[window] = np.clip(r1, R1_MIN, R1_MAX)
        self.x2[window] = x1
        self.x1[window] = x
        self.y1[window] = y
        self.processed += 1
        self.limit = min(self.limit, covered)


# Estimator


def log2_fixed(v):
    """LOG(v), unsigned 8.8, of non-negative integers."""
    v = np.asarray(v, np.int64)
    out = np.zeros(v.shape, np.int64)
    for index, value in np.ndenumerate(v):
        value = int(value)
        if value <= 0:
            continue
        e = value.bit_length() - 1
        f = (value >> (e - 6)) & 63 if e >= 6 else (value << (6 - e)) & 63
        out[index] = 256 * e + int(LOG_FRAC[f])
    return out


def leading_one(v):
    return np.array([int(value).bit_length() - 1 for value in np.ravel(v)], np.int64).reshape(np.shape(v))


def cordic(re, im):
    """Phase in 2^-16 turn, final X and the normalizing shift s of the sums (re, im), all nonzero."""
    a = np.maximum(np.abs(re), np.abs(im))
    s = leading_one(a) - NORM_BIT
    right = np.maximum(s, 0)
    left = np.maximum(-s, 0)
    x0 = (re >> right) << left
    y0 = (im >> right) << left
    negative = x0 < 0
    x = np.where(negative, -x0, x0)
    y = np.where(negative, -y0, y0)
    z = np.where(negative, 1 << (ANGLE_BITS - 1), 0)
    for i in range(CORDIC_ITERS):
        up = y >= 0
        x, y, z = (np.where(up, x + (y >> i), x - (y >> i)),
                   np.where(up, y - (x >> i), y + (x >> i)),
                   np.where(up, z + ATAN[i], z - ATAN[i]))
    z = (z + 8) % (1 << ANGLE_BITS)
    phase = z >> 4
    phase = np.where(phase >= 1 << 15, phase - (1 << 16), phase)
    return phase, x, s


def range_sum(values, width):
    """Sum over depths j - W + 1 .. j along axis 0, depths below 0 counting as zero."""
    total = np.zeros_like(values)
    for back in range(width):
        total[back:] += values[:values.shape[0] - back]
    return total


def estimate(r0, r1, sat, settings):
    """Flow data fields of the final sums r0 (K, B), r1 (K, B, 2), sat (K, B)."""
    width = settings.range_avg
    w = width.bit_length() - 1
    a0 = range_sum(r0, width)
    a1 = range_sum(r1, width)
    flags = range_sum(sat.astype(np.int64), width) > 0
    log_r0 = np.maximum(0, log2_fixed(a0) - 256 * w) & 0xFFFF
    phase = np.zeros(a0.shape, np.int64)
    log_r1 = np.zeros(a0.shape, np.int64)
    nonzero = np.maximum(np.abs(a1[..., 0]), np.abs(a1[..., 1])) > 0
    if nonzero.any():
        p, x, s = cordic(a1[..., 0][nonzero], a1[..., 1][nonzero])
        phase[nonzero] = p
        log_r1[nonzero] = np.maximum(0, log2_fixed(x) - CORDIC_GAIN_LOG + 256 * s - 256 * w) & 0xFFFF
    below = log_r0 < settings.flow_threshold
    return {"phase": phase, "log_r0": log_r0, "log_r1": log_r1, "below": below, "sat": flags,
            "a0": a0, "a1": a1}


# Output lines


@dataclasses.dataclass
class OutputLine:
    kind: int
    data: list
    line_no: int
    up_flags: int
    flags: int

    def eol(self):
        return (self.line_no & 0xFFFF) | (len(self.data) & 0xFFFF) << 16 | (self.up_flags & 0xFFFF) << 32 \
            | (self.flags & 0xFFFF) << 48

    def beats(self):
        """(tuser, tlast, tdata) of every beat."""
        kind = TUSER_KIND if self.kind == KIND_FLOW else 0
        out = [(kind, 0, int(word)) for word in self.data]
        out.append((kind | TUSER_EOL, 1, self.eol()))
        return out


def iq_words(out_i, out_q, beams):
    """I/Q data beats, output by output, beam pairs (0, 1) then (2, 3)."""
    mask = 0xFFFF
    words = []
    for m in range(out_i.shape[0]):
        for e in range(0, beams, 2):
            word = int(out_i[m, e]) & mask | (int(out_q[m, e]) & mask) << 16
            if e + 1 < beams:
                word |= (int(out_i[m, e + 1]) & mask) << 32 | (int(out_q[m, e + 1]) & mask) << 48
            words.append(word)
    return words


def flow_words(fields):
    """Flow data beats, depth by depth, beam 0 first."""
    words = []
    depths, beams = fields["phase"].shape
    for j in range(depths):
        for b in range(beams):
            words.append(int(fields["phase"][j, b]) & 0xFFFF | int(fields["log_r0"][j, b]) << 16
                         | int(fields["log_r1"][j, b]) << 32 | int(fields["below"][j, b]) << 48
                         | int(fields["sat"][j, b]) << 49)
    return words


class Block:
    """Frame and packet behaviour for clean input, numbers unchecked, from position 0 after every enable."""

    def __init__(self):
        self.settings = Settings()
        self.position = 0
        self.packet = None
        self.packet_index = None
        self.lost_packets = 0
        self.estimates = []

    def commit(self, settings):
        problems = settings.problems()
        if problems:
            raise ValueError("commit rejected: " + ", ".join(problems))
        self.settings = dataclasses.replace(settings)

    def enable(self):
        self.position = 0
        self.packet = None

    def disable(self):
        if self.packet is not None:
            self.lost_packets += 1
        self.packet = None

    def line(self, samples, line_no, up_flags=0):
        """Output lines of one input line of samples (L, NBEAM)."""
        s = self.settings
        samples = np.asarray(samples, np.int64)
        flags = FLAG["LONG_LINE"] if samples.shape[0] > MAX_BEATS else 0
        out_i, out_q, saturated = iq_process(samples, s)
        flags |= FLAG["IQ_SAT"] if saturated else 0
        position = self.position
        self.position = (position + 1) % s.frame
        if position < s.iq_lines:
            return [OutputLine(KIND_IQ, iq_words(out_i, out_q, s.beams), line_no, up_flags, flags)]

        member = (position - s.iq_lines) % s.ensemble
        index = (position - s.iq_lines) // s.ensemble
        if self.packet is not None and self.packet_index != index:
            self.disable()
        if self.packet is None:
            self.packet = Packet(s.beams)
            self.packet_index = index
            self.packet.first_member = member
        packet = self.packet
        covered = min(s.flow_length, max(0, out_i.shape[0] - s.flow_start))
        window = slice(s.flow_start, s.flow_start + covered)
        x = np.stack([out_i[window], out_q[window]], axis=-1)
        packet.update(x, s)
        packet.line_no = line_no
        packet.up_flags |= up_flags
        packet.flags |= flags
        if up_flags & s.invalid_mask:
            packet.flags |= FLAG["MEMBER_INVALID"]
        if member != s.ensemble - 1:
            return []

        self.packet = None
        depths = packet.limit
        fields = estimate(packet.r0[:depths], packet.r1[:depths], packet.sat[:depths], s)
        self.estimates.append(fields)
        flags = packet.flags
        flags |= FLAG["SHORT_MEMBER"] if depths < s.flow_length else 0
        flags |= FLAG["PACKET_DAMAGED"] if packet.first_member or packet.processed < s.ensemble else 0
        flags |= FLAG["FLOW_SAT"] if fields["sat"].any() else 0
        return [OutputLine(KIND_FLOW, flow_words(fields), packet.line_no, packet.up_flags, flags)]


# Stream files


def stim_lines(settings_writes=(), ctrl=None):
    lines = [f"W {offset:03X} {value:08X}" for offset, value in settings_writes]
    if ctrl is not None:
        lines.append(f"W {REG['CTRL']:03X} {ctrl:08X}")
    return lines


def input_beats(samples, line_no, up_flags=0):
    """D and E items of one input line, samples (L, NBEAM)."""
    lanes = (np.asarray(samples, np.int64) & 0xFFFF).astype(np.uint64)
    words = lanes[:, 0] | lanes[:, 1] << np.uint64(16) | lanes[:, 2] << np.uint64(32) | lanes[:, 3] << np.uint64(48)
    items = [f"D {int(word):016X}" for word in words]
    items.append(f"E {(line_no & 0xFFFF) | (up_flags & 0xFFFF) << 32:016X}")
    return items


def format_beats(lines):
    return [f"{user:02x} {last} {data:016x}" for line in lines for user, last, data in line.beats()]


def parse_dump(path):
    """Output lines of a dump, each (kind, [tdata of data beats], eol tdata); raises ValueError."""
    lines = []
    data = []
    kind = None
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            fields = text.split()
            if not fields:
                continue
            if len(fields) != 3:
                raise ValueError(f"{path}:{number}: expected 3 fields, got {text.strip()!r}")
            user, last, word = int(fields[0], 16), int(fields[1]), int(fields[2], 16)
            if user & ~(TUSER_EOL | TUSER_KIND):
                raise ValueError(f"{path}:{number}: tuser {user:02x} has reserved bits")
            beat_kind = KIND_FLOW if user & TUSER_KIND else KIND_IQ
            if kind is not None and beat_kind != kind:
                raise ValueError(f"{path}:{number}: kind changes inside a line")
            kind = beat_kind
            end = bool(user & TUSER_EOL)
            if end != bool(last):
                raise ValueError(f"{path}:{number}: tlast {last} with tuser {user:02x}")
            if end:
                lines.append((kind, data, word))
                data, kind = [], None
            else:
                data.append(word)
    if data:
        raise ValueError(f"{path}: {len(data)} data beats after the last end-of-line beat")
    return lines


def unpack_iq(words, beams):
    """Decimated I and Q (M, B) of an I/Q line's data beats."""
    per_output = -(-beams // 2)
    if len(words) % per_output:
        raise ValueError(f"{len(words)} data beats are not a whole number of outputs of {beams} beams")
    array = np.array(words, np.uint64).reshape(-1, per_output)
    out_i = np.zeros((array.shape[0], beams), np.int64)
    out_q = np.zeros((array.shape[0], beams), np.int64)
    for b in range(beams):
        word = array[:, b // 2] >> np.uint64(32 * (b % 2))
        out_i[:, b] = (word & np.uint64(0xFFFF)).astype(np.int64)
        out_q[:, b] = (word >> np.uint64(16) & np.uint64(0xFFFF)).astype(np.int64)
    out_i = np.where(out_i >= 1 << 15, out_i - (1 << 16), out_i)
    out_q = np.where(out_q >= 1 << 15, out_q - (1 << 16), out_q)
    return out_i, out_q


def unpack_flow(words, beams):
    """Flow fields (K, B) of a flow line's data beats."""
    if len(words) % beams:
        raise ValueError(f"{len(words)} data beats are not a whole number of depths of {beams} beams")
    array = np.array(words, np.uint64).reshape(-1, beams)
    field = lambda shift, bits: (array >> np.uint64(shift) & np.uint64((1 << bits) - 1)).astype(np.int64)
    phase = field(0, 16)
    return {"phase": np.where(phase >= 1 << 15, phase - (1 << 16), phase), "log_r0": field(16, 16),
            "log_r1": field(32, 16), "below": field(48, 1).astype(bool), "sat": field(49, 1).astype(bool),
            "reserved": field(50, 14)}
