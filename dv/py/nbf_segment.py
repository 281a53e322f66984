"""Focusing delays of a linear array and their bounded-error stair-step tables."""

import math
from dataclasses import dataclass, field

import numpy as np

from nbf_table import MAX_BOUNDARY, MAX_SEGS, MAX_START, TAU_MAX, LineTable

WEIGHT_ONE = 2048
WEIGHT_MAX = 4095


@dataclass
class Geometry:
    """One line of a linear array.

    Lengths are in metres and the angle in degrees. Each parallel beam starts
    from the line origin moved by its offset along the array and runs at the
    line angle. The transmit is a plane wave leaving the line origin at the
    line angle, so the output index n of beam b is the two-way time n / fs
    to the point at range (c n / fs - offset_b sin(angle)) / 2 on the beam.
    """

    nch: int = 64
    pitch: float = 0.30e-3
    sound_speed: float = 1540.0
    sample_rate: float = 48e6
    first: int = 0
    width: int = 64
    origin: float = 0.0
    angle: float = 0.0
    beam_offsets: tuple = (0.0,)
    fnumber: float = 1.5
    length: int = 1024

    @property
    def beams(self):
        return len(self.beam_offsets)

    @property
    def beams_log2(self):
        return {1: 0, 2: 1, 4: 2}[self.beams]

    def element_x(self):
        return (np.arange(self.nch) - (self.nch - 1) / 2) * self.pitch

    def aperture_x(self):
        return self.element_x()[self.first:self.first + self.width]

    def aperture_centre(self):
        return float(self.aperture_x().mean())

    def beam_x(self):
        return self.origin + np.asarray(self.beam_offsets, float)

    def ranges(self):
        """Range along each beam for every output index, shape (beams, length)."""
        sine = math.sin(math.radians(self.angle))
        path = self.sound_speed * np.arange(self.length) / self.sample_rate
        return (path[None, :] - np.asarray(self.beam_offsets, float)[:, None] * sine) / 2

    def start_samples(self):
        """First output at which each channel is inside the F-number aperture, shape (beams, width)."""
        sine = math.sin(math.radians(self.angle))
        lateral = np.abs(self.aperture_x()[None, :] - self.beam_x()[:, None])
        offsets = np.asarray(self.beam_offsets, float)[:, None]
        path = 4 * self.fnumber * lateral + offsets * sine
        first = np.ceil(path * self.sample_rate / self.sound_speed - 1e-9)
        return np.clip(first, 0, MAX_START).astype(np.int64)

    def delays(self):
        """Exact receive delays in samples, before the line offset, shape (beams, width, length)."""
        angle = math.radians(self.angle)
        ranges = self.ranges()
        point_x = self.beam_x()[:, None] + ranges * math.sin(angle)
        point_z = ranges * math.cos(angle)
        dx = point_x[:, None, :] - self.aperture_x()[None, :, None]
        distance = np.hypot(dx, point_z[:, None, :])
        return (distance - ranges[:, None, :]) * self.sample_rate / self.sound_speed

    def arrival_samples(self, point):
        """Echo arrival of a scatterer at (x, z) on every channel of the array, in samples from the trigger."""
        angle = math.radians(self.angle)
        x, z = point
        transmit = (x - self.origin) * math.sin(angle) + z * math.cos(angle)
        receive = np.hypot(x - self.element_x(), z)
        return (transmit + receive) * self.sample_rate / self.sound_speed


def hann_weights(width):
    window = 0.5 * (1 - np.cos(2 * np.pi * (np.arange(width) + 0.5) / width))
    return np.clip(np.round(window * WEIGHT_ONE), 0, WEIGHT_MAX).astype(np.int64)


def tiered_units(geometry, bound):
    """Approximation unit per channel: the bound on the outer third of the half aperture, half and a quarter inside."""
    x = geometry.aperture_x()
    half = geometry.width * geometry.pitch / 2
    distance = np.abs(x - geometry.aperture_centre()) / half
    divisor = np.where(distance > 2 / 3, 1, np.where(distance > 1 / 3, 2, 4))
    return np.clip(bound // divisor, 1, 4).astype(np.int64)


@dataclass
class BeamSegments:
    boundaries: list
    codes: np.ndarray
    tau0: np.ndarray
    violations: int


def segment_beam(ideal, start, unit, direction, bound):
    """Greedy stair-step for one beam.

    ideal holds the delays in sixteenths (width, length). Every segment is
    extended until some channel has no code left that keeps it within bound
    of its rounded ideal delay, and the next boundary goes there. Within a
    segment each channel takes the code whose value stays nearest the ideal
    (smallest largest error). A channel is free until the segment in which
    it starts, where its initial delay is chosen, and holds before that.
    """
    width, length = ideal.shape
    target = np.rint(ideal).astype(np.int64)
    sign = np.where(direction == 1, -1, 1)
    spread = np.arange(-bound, bound + 1)
    count = max(3, len(spread))
    channels = np.arange(width)
    never = start >= length
    first_target = target[channels, np.minimum(start, length - 1)]
    free_options = np.resize(spread, count)[None, :] + first_target[:, None]
    steps = np.resize(np.arange(3), count)

    value = np.clip(first_target, 0, TAU_MAX)
    fixed = never.copy()
    boundaries = []
    codes = []
    violations = 0
    begin = 0
    while True:
        # Candidate values for the segment starting at begin
        moves = steps if begin else np.zeros(count, np.int64)
        fixed_options = value[:, None] + (sign * unit)[:, None] * moves[None, :]
        options = np.where(fixed[:, None], fixed_options, free_options)
        check_from = np.where(fixed, begin, start)
        check_from[never] = length

        # Channels that cannot keep up at begin are reported and checked from the next output
        reachable = (np.abs(options - target[:, begin:begin + 1]) <= bound).any(axis=1)
        late = fixed & ~never & (begin > 0) & ~reachable
        violations += int(late.sum())
        check_from[late] = begin + 1

        # Extend the segment until a channel runs out of options
        alive = np.ones(options.shape, bool)
        end = length
        position = begin
        chunk = 32
        while position < length:
            stop = min(length, position + chunk)
            unchecked = np.arange(position, stop)[None, :] < check_from[:, None]
            ok = np.abs(options[:, :, None] - target[:, None, position:stop]) <= bound
            ok |= unchecked[:, None, :]
            running = np.logical_and.accumulate(ok, axis=2) & alive[:, :, None]
            dead = ~running.any(axis=1)
            if dead.any():
                end = position + int(np.argmax(dead.any(axis=0)))
                if end > position:
                    alive = running[:, :, end - position - 1]
                break
            alive = running[:, :, -1]
            position = stop
            chunk *= 2
        end = max(end, begin + 1)

        # Value nearest the ideal over the segment
        span = ideal[:, begin:end]
        inside = np.arange(begin, end)[None, :] >= np.where(late, begin, check_from)[:, None]
        error = np.abs(options[:, :, None] - span[:, None, :])
        error = np.where(inside[:, None, :], error, 0).max(axis=2)
        error = np.where(alive | late[:, None], error, np.inf)
        pick = np.argmin(error, axis=1)
        chosen = (check_from < end) & ~never
        code_row = np.where(chosen & fixed, steps[pick], 0)
        value = np.where(chosen, options[channels, pick], value)
        fixed |= chosen

        if begin:
            codes.append(code_row)
        if end >= length:
            break
        boundaries.append(end)
        begin = end

    tau0 = np.array(value, np.int64)
    for boundary_codes in codes:
        tau0 -= sign * unit * boundary_codes
    codes = np.array(codes, np.int64).reshape(len(boundaries), width)
    return BeamSegments(boundaries, codes, tau0, violations)


@dataclass
class LineDesign:
    geometry: Geometry
    bound: int
    table: LineTable = None
    offset: int = 0
    delays: np.ndarray = None
    segments: list = field(default_factory=list)
    violations: int = 0
    problems: list = field(default_factory=list)

    @property
    def feasible(self):
        return not self.problems


def design_line(geometry, bound, weights=None):
    """Table for a line with every stair within bound sixteenths of its rounded ideal delay.

    The whole line is moved by a whole number of samples (the offset) so the
    delays land in the legal range. Problems are listed, not raised, so a
    sweep can report a bound that cannot be met, and the table of a design
    with problems must not be used for a real line.
    """
    design = LineDesign(geometry, bound)
    length = geometry.length
    start = geometry.start_samples()
    raw = geometry.delays() * 16
    active = np.arange(length)[None, None, :] >= start[:, :, None]
    if not active.any():
        design.problems.append("no channel is ever active")
        return design

    # Line offset
    low = raw[active].min()
    high = raw[active].max()
    offset = math.ceil((bound + 1 - low) / 16)
    if high + 16 * offset + bound + 1 > TAU_MAX:
        design.problems.append(f"delay span {(high - low) / 16:.1f} samples exceeds the legal range")
    design.offset = offset
    ideal16 = raw + 16 * offset
    design.delays = ideal16 / 16

    # Per-beam stair-steps
    units = tiered_units(geometry, bound)
    if weights is None:
        weights = hann_weights(geometry.width)
    beams = geometry.beams
    results = []
    directions = np.zeros((beams, geometry.width), np.int64)
    for beam in range(beams):
        for channel in range(geometry.width):
            begin = min(start[beam, channel], length - 1)
            directions[beam, channel] = int(ideal16[beam, channel, -1] < ideal16[beam, channel, begin])
        results.append(segment_beam(ideal16[beam], start[beam], units, directions[beam], bound))
    design.segments = results
    design.violations = sum(result.violations for result in results)
    if design.violations:
        design.problems.append(f"{design.violations} channel updates cannot keep up with bound {bound}")

    segs = max(len(result.boundaries) for result in results)
    if segs > MAX_SEGS:
        design.problems.append(f"{segs} segments exceed {MAX_SEGS}")

    # Table with every beam padded to the same segment count, kept past the limit for sweeps
    table = LineTable(
        geometry.beams_log2, geometry.first, geometry.width,
        np.zeros((beams, geometry.width), np.int64),
        np.tile(units, (beams, 1)), directions,
        np.tile(np.asarray(weights, np.int64), (beams, 1)), start,
        np.zeros((beams, segs), np.int64), np.zeros((beams, segs, geometry.width), np.int64))
    for beam, result in enumerate(results):
        table.tau0[beam] = result.tau0
        boundaries, codes = pad_segments(result.boundaries, result.codes, segs, length)
        table.boundaries[beam] = boundaries
        table.codes[beam] = codes
    if table.tau0.min() < 0 or table.tau0.max() > TAU_MAX:
        design.problems.append("initial delay outside the legal range")
    design.table = table
    return design


def pad_segments(boundaries, codes, segs, length):
    """Hold-only boundaries past the line, or in unused outputs when the line is too long."""
    missing = segs - len(boundaries)
    if not missing:
        return np.array(boundaries, np.int64), codes
    last = boundaries[-1] if boundaries else 0
    spare = list(range(max(last + 1, length), MAX_BOUNDARY + 1))[:missing]
    if len(spare) < missing:
        used = set(boundaries)
        inside = [n for n in range(length - 1, 0, -1) if n not in used]
        spare += inside[:missing - len(spare)]
    merged = sorted([(n, row) for n, row in zip(boundaries, codes)]
                    + [(n, np.zeros(codes.shape[1], np.int64)) for n in spare], key=lambda item: item[0])
    return (np.array([n for n, _ in merged], np.int64),
            np.array([row for _, row in merged], np.int64).reshape(segs, codes.shape[1]))
