#!/usr/bin/env python3
"""Arithmetic of the I/Q and color-flow processor in NumPy, for clean frames.

gen writes a stimulus file in the testbench's format and the output beats it
must give, expect computes the beats of an existing stimulus file and compare
checks a dump against them. Only clean traffic is covered: one alignment line,
settings, ENABLE, then lines with consecutive numbers.
"""
import argparse
import math
import sys

import numpy as np

REG = {
    "CTRL": 0x008, "BEAMS": 0x010, "DECIMATION": 0x014, "DEMOD_FREQ": 0x018,
    "IQ_LINES": 0x01C, "PACKETS": 0x020, "ENSEMBLE": 0x024, "WALL_TAPS": 0x028,
    "WALL_COEF": 0x02C, "FLOW_START": 0x030, "FLOW_LENGTH": 0x034,
    "RANGE_AVG": 0x038, "FLOW_THRESHOLD": 0x03C, "INVALID_MASK": 0x040,
    "FRAME_ORIGIN": 0x044,
}
NAME = {v: k for k, v in REG.items()}
RESET = {
    "BEAMS": 4, "DECIMATION": 4, "DEMOD_FREQ": 0, "IQ_LINES": 1, "PACKETS": 0,
    "ENSEMBLE": 8, "WALL_TAPS": 2, "WALL_COEF": 0x071, "FLOW_START": 0,
    "FLOW_LENGTH": 256, "RANGE_AVG": 1, "FLOW_THRESHOLD": 0, "INVALID_MASK": 0x20DF,
    "FRAME_ORIGIN": 0,
}
MAX_BEATS = 16384

# Tables
SINE = [math.floor(32767 * math.sin(2 * math.pi * u / 4096) + 0.5) for u in range(1025)]
GFRAC = [math.floor(256 * math.log2(1 + f / 64) + 0.5) for f in range(64)]
ATAN = [math.floor(math.atan(2.0 ** -i) / (2 * math.pi) * 2 ** 20 + 0.5) for i in range(14)]
CORDIC_GAIN = math.floor(256 * math.log2(1.6467602540) + 0.5)


def s16(v):
    v &= 0xFFFF
    return v - 0x10000 if v & 0x8000 else v


def s3(v):
    v &= 7
    return v - 8 if v & 4 else v


def mix(x, demod):
    """x: int64 array of one beam's samples. Returns I, Q arrays."""
    n = np.arange(len(x), dtype=np.int64)
    phi = (n * demod) % (1 << 24)
    t = ((phi + 2048) % (1 << 24)) >> 12
    q = t >> 10
    r = t & 1023
    table = np.array(SINE, dtype=np.int64)
    sr = table[r]
    sc = table[1024 - r]
    sin = np.select([q == 0, q == 1, q == 2, q == 3], [sr, sc, -sr, -sc])
    cos = np.select([q == 0, q == 1, q == 2, q == 3], [sc, -sr, -sc, sr])
    i_out = (x * cos + (1 << 14)) >> 15
    q_out = (-(x * sin) + (1 << 14)) >> 15
    return i_out, q_out


def decimate(v, h, d):
    """v: mixed samples, h: 8d taps. Returns outputs and the saturation flag."""
    length = len(v)
    m_count = -(-length // d)
    taps = 8 * d
    padded = np.concatenate([np.zeros(taps, dtype=np.int64), v, np.zeros(taps, dtype=np.int64)])
    out = np.zeros(m_count, dtype=np.int64)
    hk = np.array(h[:taps], dtype=np.int64)
    for m in range(m_count):
        top = m * d + 4 * d - 1
        idx = top - np.arange(taps) + taps
        out[m] = int(np.dot(hk, padded[idx]))
    out = (out + (1 << 14)) >> 15
    sat = bool(np.any(out > 32767) or np.any(out < -32768))
    return np.clip(out, -32768, 32767), sat


def log_fix(v):
    v = int(v)
    if v == 0:
        return 0
    e = v.bit_length() - 1
    f = (v >> (e - 6)) % 64 if e >= 6 else (v << (6 - e)) % 64
    return 256 * e + GFRAC[f]


def estimate(a0, a1re, a1im, w_log2):
    log_r0 = max(0, log_fix(a0) - 256 * w_log2)
    a = max(abs(a1re), abs(a1im))
    if a == 0:
        return 0, log_r0, 0
    e = a.bit_length() - 1
    s = e - 21
    if s > 0:
        x0, y0 = a1re >> s, a1im >> s
    else:
        x0, y0 = a1re << -s, a1im << -s
    if x0 < 0:
        x, y, z = -x0, -y0, 1 << 19
    else:
        x, y, z = x0, y0, 0
    for i in range(14):
        if y >= 0:
            x, y, z = x + (y >> i), y - (x >> i), z + ATAN[i]
        else:
            x, y, z = x - (y >> i), y + (x >> i), z - ATAN[i]
        z %= 1 << 20
    phase = (((z + 8) % (1 << 20)) >> 4) & 0xFFFF
    log_r1 = max(0, log_fix(x) - CORDIC_GAIN + 256 * s - 256 * w_log2) & 0xFFFF
    return phase, log_r0 & 0xFFFF, log_r1


class Frame:
    """Committed settings and the outputs of clean lines."""

    def __init__(self, regs, coef):
        self.beams = regs["BEAMS"]
        self.decim = regs["DECIMATION"]
        self.demod = regs["DEMOD_FREQ"]
        self.iq_lines = regs["IQ_LINES"]
        self.packets = regs["PACKETS"]
        self.ensemble = regs["ENSEMBLE"]
        self.taps = regs["WALL_TAPS"]
        cw = regs["WALL_COEF"]
        self.c = [s3(cw) if self.taps > 0 else 0, s3(cw >> 4) if self.taps > 1 else 0,
                  s3(cw >> 8) if self.taps > 2 else 0]
        self.start = regs["FLOW_START"]
        self.length = regs["FLOW_LENGTH"]
        self.w_log2 = {1: 0, 2: 1, 4: 2, 8: 3}[regs["RANGE_AVG"]]
        self.threshold = regs["FLOW_THRESHOLD"]
        self.mask = regs["INVALID_MASK"]
        self.origin = regs["FRAME_ORIGIN"]
        self.coef = [s16(c) for c in coef]
        self.size = self.iq_lines + self.packets * self.ensemble

    def decimated(self, samples):
        """samples: list of beats (lists of beam values). Returns per beam I, Q and sat."""
        used = samples[:MAX_BEATS]
        outs = []
        sat = False
        for b in range(self.beams):
            x = np.array([beat[b] for beat in used], dtype=np.int64)
            i_mix, q_mix = mix(x, self.demod)
            i_out, si = decimate(i_mix, self.coef, self.decim)
            q_out, sq = decimate(q_mix, self.coef, self.decim)
            sat = sat or si or sq
            outs.append((i_out, q_out))
        return outs, sat


def iq_beats(frame, outs):
    beats = []
    m_count = len(outs[0][0]) if outs else 0
    for m in range(m_count):
        for e in range(0, frame.beams, 2):
            word = (int(outs[e][0][m]) & 0xFFFF) | (int(outs[e][1][m]) & 0xFFFF) << 16
            if e + 1 < frame.beams:
                word |= (int(outs[e + 1][0][m]) & 0xFFFF) << 32
                word |= (int(outs[e + 1][1][m]) & 0xFFFF) << 48
            beats.append(word)
    return beats


def flow_line(frame, members):
    """members: decimated outputs of each member of a full packet, in order."""
    depth_counts = []
    for outs in members:
        m_count = len(outs[0][0])
        depth_counts.append(min(frame.length, max(0, m_count - frame.start)))
    k_depths = min(depth_counts)
    beats_by_beam = []
    for b in range(frame.beams):
        r0 = [0] * k_depths
        r1re = [0] * k_depths
        r1im = [0] * k_depths
        for j in range(k_depths):
            x1 = x2 = y1 = (0, 0)
            for k, outs in enumerate(members):
                x = (int(outs[b][0][frame.start + j]), int(outs[b][1][frame.start + j]))
                y = tuple(frame.c[0] * x[p] + frame.c[1] * x1[p] + frame.c[2] * x2[p] for p in (0, 1))
                if k >= frame.taps - 1:
                    r0[j] += y[0] ** 2 + y[1] ** 2
                if k >= frame.taps:
                    r1re[j] += y[0] * y1[0] + y[1] * y1[1]
                    r1im[j] += y[1] * y1[0] - y[0] * y1[1]
                x2, x1, y1 = x1, x, y
        est = []
        width = 1 << frame.w_log2
        for j in range(k_depths):
            lo = max(0, j - width + 1)
            phase, lr0, lr1 = estimate(sum(r0[lo:j + 1]), sum(r1re[lo:j + 1]),
                                       sum(r1im[lo:j + 1]), frame.w_log2)
            below = 1 if lr0 < frame.threshold else 0
            est.append(phase | lr0 << 16 | lr1 << 32 | below << 48)
        beats_by_beam.append(est)
    beats = []
    for j in range(k_depths):
        for b in range(frame.beams):
            beats.append(beats_by_beam[b][j])
    return beats, k_depths


def expect(stim_lines, nbeam):
    """Output beats of clean stimulus, as (tuser, tlast, tdata) tuples."""
    shadow = dict(RESET)
    shadow["BEAMS"] = nbeam
    coef = [0] * 64
    frame = Frame(shadow, coef)
    enable = False
    check = True
    aligned = False
    last_no = None
    position = None
    samples = []
    packet = []
    packet_flags = 0
    out = []
    for raw in stim_lines:
        item = raw.split()
        if not item or item[0].startswith("#"):
            continue
        kind = item[0]
        if kind == "W":
            addr, data = int(item[1], 16), int(item[2], 16)
            if 0x100 <= addr < 0x200:
                coef[(addr - 0x100) // 4] = data & 0xFFFF
            elif addr == REG["CTRL"]:
                if data & 2:
                    frame = Frame(shadow, coef)
                if (data & 1) and not enable:
                    position = None
                enable = bool(data & 1)
                check = bool(data & 4)
            elif addr in NAME:
                shadow[NAME[addr]] = data
        elif kind == "D":
            word = int(item[1], 16)
            samples.append([s16(word >> (16 * b)) for b in range(4)])
        elif kind == "E":
            word = int(item[1], 16)
            number = word & 0xFFFF
            flags = (word >> 32) & 0xFFFF
            if not aligned or not enable:
                aligned = True
                last_no = number
                samples = []
                continue
            if position is None:
                position = ((last_no + 1 - frame.origin) % 65536) % frame.size if check else 0
            if check and number != (last_no + 1) % 65536:
                raise ValueError(f"line {number} follows {last_no}: only clean traffic is covered")
            outs, sat = frame.decimated(samples)
            if len(samples) > MAX_BEATS:
                raise ValueError("long lines are not covered")
            block = 4 if sat else 0
            if position < frame.iq_lines:
                beats = iq_beats(frame, outs)
                for word_out in beats:
                    out.append((0x00, 0, word_out))
                status = number | len(beats) << 16 | flags << 32 | block << 48
                out.append((0x01, 1, status))
            else:
                member = (position - frame.iq_lines) % frame.ensemble
                if member == 0:
                    packet = []
                    packet_flags = 0
                    packet_up = 0
                elif len(packet) != member:
                    raise ValueError("a packet entered after its first member is not covered")
                packet.append(outs)
                packet_flags |= block
                packet_up |= flags
                if flags & frame.mask:
                    packet_flags |= 1 << 4
                if member == frame.ensemble - 1:
                    beats, k_depths = flow_line(frame, packet)
                    fsat = 0
                    if k_depths < frame.length:
                        packet_flags |= 1 << 5
                    for word_out in beats:
                        out.append((0x02, 0, word_out))
                    status = number | len(beats) << 16 | packet_up << 32 | (packet_flags | fsat) << 48
                    out.append((0x03, 1, status))
            position = (position + 1) % frame.size
            last_no = number
            samples = []
    return out


def write_dump(path, beats):
    with open(path, "w") as f:
        for user, last, data in beats:
            f.write(f"{user:02x} {last} {data:016x}\n")


def read_dump(path):
    with open(path) as f:
        return [tuple(line.split()) for line in f if line.strip()]


def gen(seed, nbeam, kind):
    rng = np.random.default_rng(seed)
    beams = int(rng.choice([b for b in (1, 2, 4) if b <= nbeam]))
    decim = int(rng.choice([2, 4, 8]))
    taps = int(rng.integers(1, 4))
    while True:
        c = [int(v) for v in rng.integers(-4, 4, size=3)]
        if sum(abs(v) for v in c[:taps]) <= 4 and any(c[:taps]):
            break
    ensemble = int(rng.integers(taps + 1, 17)) if kind != "iq" else 8
    iq_lines = int(rng.integers(1, 4)) if kind != "flow" else 0
    packets = int(rng.integers(1, 3)) if kind != "iq" else 0
    length = int(rng.integers(1, 80))
    start = int(rng.integers(0, 40))
    regs = {
        "BEAMS": beams, "DECIMATION": decim, "DEMOD_FREQ": int(rng.integers(0, 1 << 24)),
        "IQ_LINES": iq_lines, "PACKETS": packets, "ENSEMBLE": ensemble, "WALL_TAPS": taps,
        "WALL_COEF": (c[0] & 7) | (c[1] & 7) << 4 | (c[2] & 7) << 8, "FLOW_START": start,
        "FLOW_LENGTH": length, "RANGE_AVG": int(rng.choice([1, 2, 4, 8])),
        "FLOW_THRESHOLD": int(rng.integers(0, 12000)), "INVALID_MASK": 0x20DF,
        "FRAME_ORIGIN": 0,
    }
    size = iq_lines + packets * ensemble
    first = int(rng.integers(0, 65536))
    # The origin is a whole number of frames before the first line, without a wrap
    back = int(rng.integers(0, (first + 1) // size + 1))
    regs["FRAME_ORIGIN"] = (first + 1 - size * back) % 65536
    # A low-pass filter with a random scale, large enough to saturate now and then
    taps_fir = 8 * decim
    n = np.arange(taps_fir) - (taps_fir - 1) / 2
    window = 0.54 - 0.46 * np.cos(2 * np.pi * np.arange(taps_fir) / (taps_fir - 1))
    proto = np.sinc(n / decim) * window
    scale = float(rng.uniform(0.3, 1.6)) * 32767 / np.sum(np.abs(proto))
    coef = [int(np.clip(np.round(v * scale), -32768, 32767)) & 0xFFFF for v in proto]
    coef += [int(rng.integers(0, 65536)) for _ in range(64 - taps_fir)]
    lines = []
    lines.append(f"E {first:016x}")
    for name, value in regs.items():
        lines.append(f"W {REG[name]:03x} {value:08x}")
    for k, value in enumerate(coef):
        lines.append(f"W {0x100 + 4 * k:03x} {value:08x}")
    lines.append("W 008 00000006")
    lines.append("W 008 00000005")
    lines.append("I 40")
    count = size * int(rng.integers(1, 3))
    amp = int(rng.choice([200, 3000, 32767]))
    for k in range(count):
        number = (first + 1 + k) % 65536
        beats = int(rng.integers(0, 4 * decim * (start + length) // 3 + 20))
        if rng.random() < 0.95:
            beats = max(beats, decim * (start + length))
        t = np.arange(beats)
        phase0 = rng.uniform(0, 2 * np.pi)
        freq = rng.uniform(0, 0.5)
        for i in range(beats):
            word = 0
            for b in range(4):
                v = amp * math.cos(2 * math.pi * freq * t[i] + phase0 + b) + rng.normal(0, amp / 8)
                v = int(np.clip(round(v), -32768, 32767))
                word |= (v & 0xFFFF) << (16 * b)
            lines.append(f"D {word:016x}")
        flags = 0
        lines.append(f"E {number | flags << 32:016x}")
        if rng.random() < 0.3:
            lines.append(f"I {int(rng.integers(1, 50))}")
    return lines


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="cmd", required=True)
    g = sub.add_parser("gen")
    g.add_argument("--seed", type=int, required=True)
    g.add_argument("--nbeam", type=int, default=4)
    g.add_argument("--kind", choices=["iq", "flow", "mixed"], default="mixed")
    g.add_argument("stim")
    g.add_argument("dump")
    e = sub.add_parser("expect")
    e.add_argument("--nbeam", type=int, default=4)
    e.add_argument("stim")
    e.add_argument("dump")
    c = sub.add_parser("compare")
    c.add_argument("expected")
    c.add_argument("seen")
    args = parser.parse_args()
    if args.cmd == "gen":
        lines = gen(args.seed, args.nbeam, args.kind)
        with open(args.stim, "w") as f:
            f.write("\n".join(lines) + "\n")
        beats = expect(lines, args.nbeam)
        write_dump(args.dump, beats)
        print(f"{args.stim}: {len(lines)} items, {len(beats)} output beats")
    elif args.cmd == "expect":
        with open(args.stim) as f:
            beats = expect(f.read().splitlines(), args.nbeam)
        write_dump(args.dump, beats)
    else:
        a, b = read_dump(args.expected), read_dump(args.seen)
        bad = 0
        for k in range(max(len(a), len(b))):
            if k >= len(a) or k >= len(b) or a[k] != b[k]:
                bad += 1
                if bad <= 10:
                    print(f"beat {k}: expected {a[k] if k < len(a) else '-'}, seen {b[k] if k < len(b) else '-'}")
        print(f"{len(a)} expected, {len(b)} seen, {bad} differ")
        sys.exit(1 if bad else 0)


if __name__ == "__main__":
    main()
