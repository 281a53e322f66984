#!/usr/bin/env python3
"""Accuracy of the I/Q and color-flow processor: I/Q PRD and flow estimate errors against double precision."""

import argparse
import dataclasses
import json
import math
import os
import sys

import numpy as np

import flow_ref

# Scenario
SAMPLE_RATE = 48e6
CENTRE = 4e6
HALF_BAND = 2e6
SOUND_SPEED = 1540.0
DEMOD_FREQ = round(CENTRE / SAMPLE_RATE * 2 ** flow_ref.PHASE_BITS)
FULL_SCALE = 32767
FIRST_LINE = 0xFFF0
SEED = 23

# I/Q lines, beams 0 and 2 carry tones and beams 1 and 3 echoes
IQ_LENGTH = 4096
IQ_DECIMATIONS = (2, 4, 8)
TONES = ((4.5e6, 0.3), (3.2e6, 1.9))
ECHO_PEAK = 0.5 * FULL_SCALE
ECHO_POINTS = ((6e-3, 0.3), (12e-3, 1.0), (19e-3, 0.5), (27e-3, 0.15), (36e-3, 0.7), (45e-3, 0.25),
               (55e-3, 0.4))
ECHO_RANDOM_POINTS = 5
ECHO_NOISE = 3.0

# Flow lines
FLOW_DECIMATION = 4
FLOW_LENGTH_IN = 1280
FLOW_START = 16
FLOW_DEPTHS = 288
ENSEMBLES = (8, 16)
WALL_FILTERS = {1: (1, 0, 0), 2: (1, -1, 0), 3: (1, -2, 1)}
RANGE_AVERAGES = (1, 4)
TISSUE_RMS = 3000.0
BLOOD_LEVEL = 10 ** (-30 / 20)
SCATTER_DENSITY = 0.5
FLOW_NOISE = 4.0
TISSUE_DRIFT = (0.004, -0.006, 0.002, 0.008)
# Vessel lumens in input samples and peak Doppler phase per member in turns, per beam
VESSELS = (
    ((240, 560, 0.47), (760, 1040, -0.25)),
    ((200, 480, 0.20), (700, 1100, -0.48)),
    ((300, 620, 0.49), (800, 1000, -0.49)),
    ((150, 400, 0.10), (640, 1080, -0.35)),
)
PULSE_REACH = 96

# Targets
IQ_PRD_LIMIT = 0.1
PHASE_LIMIT = 2.0 ** -10
LOG_LIMIT = 1.0 / 16
POWER_FLOOR = 2.0 ** -20
FULL_SCALE_POWER = 2.0 ** 30
NYQUIST_NEAR = 0.45

# Slack between the sessions of the stimulus, in cycles
SETTLE = 600
COMMIT_WAIT = 16
ENABLE_WAIT = 40


def pulse(t):
    """Echo with a raised-cosine spectrum from 2 to 6 MHz, t in seconds, peak 1."""
    x = 2 * HALF_BAND * t
    envelope = np.sinc(x) + 0.5 * np.sinc(x + 1) + 0.5 * np.sinc(x - 1)
    return envelope * np.cos(2 * np.pi * CENTRE * t)


def lowpass_set(decimation, taps_per_decim=8, stop_weight=20.0):
    """Least-squares linear-phase low-pass of 8D taps, unit DC gain in 2^-15, as 64 bank entries.

    The pass band is the echo band after demodulation (+-2 MHz). The stop band starts where the first
    alias of that band lands, or at the image of the other sideband around twice the centre frequency
    when that comes first.
    """
    taps = taps_per_decim * decimation
    band = HALF_BAND / SAMPLE_RATE
    stop = min(1 / decimation - band, 2 * CENTRE / SAMPLE_RATE - band)
    grid = np.linspace(0, 0.5, 4096)
    passing = grid <= band
    stopping = grid >= stop
    frequencies = np.concatenate([grid[passing], grid[stopping]])
    weights = np.concatenate([np.ones(passing.sum()), np.full(stopping.sum(), math.sqrt(stop_weight))])
    wanted = np.concatenate([np.ones(passing.sum()), np.zeros(stopping.sum())])
    half = taps // 2
    basis = 2 * np.cos(2 * np.pi * frequencies[:, None] * (np.arange(half)[None, :] + 0.5))
    solution, *_ = np.linalg.lstsq(basis * weights[:, None], wanted * weights, rcond=None)
    h = np.concatenate([solution[::-1], solution])
    quantized = np.rint(h / h.sum() * 32768).astype(np.int64)

    # Restore the exact DC gain on the centre pair, which keeps the taps symmetric
    quantized[half - 1:half + 1] += (32768 - quantized.sum()) // 2
    if quantized.sum() != 32768 or np.abs(quantized).max() > flow_ref.SAMPLE_MAX:
        raise RuntimeError(f"low-pass for D={decimation} cannot be quantized")
    coefs = np.zeros(flow_ref.NUM_COEFS, np.int64)
    coefs[:taps] = quantized
    return tuple(int(value) for value in coefs)


def response(coefs, decimation, frequencies):
    taps = np.array(coefs[:8 * decimation], float) / 32768
    n = np.arange(len(taps))
    return np.abs(np.exp(-2j * np.pi * np.outer(frequencies, n)) @ taps)


# Input lines


def tone_line(frequency, phase):
    n = np.arange(IQ_LENGTH)
    return np.rint(FULL_SCALE * np.cos(2 * np.pi * frequency / SAMPLE_RATE * n + phase))


def render(positions, amplitudes, length):
    """RF of point echoes at fractional sample positions."""
    rf = np.zeros(length)
    offsets = np.arange(-PULSE_REACH, PULSE_REACH + 1)
    base = np.floor(positions).astype(np.int64)
    index = base[:, None] + offsets[None, :]
    values = amplitudes[:, None] * pulse((index - positions[:, None]) / SAMPLE_RATE)
    inside = (index >= 0) & (index < length)
    np.add.at(rf, index[inside], values[inside])
    return rf


def echo_line(points, rng):
    positions = np.array([depth * 2 / SOUND_SPEED * SAMPLE_RATE for depth, _ in points])
    amplitudes = np.array([amplitude for _, amplitude in points])
    rf = render(positions, amplitudes, IQ_LENGTH)
    rf *= ECHO_PEAK / np.abs(rf).max()
    return np.rint(rf + rng.normal(0, ECHO_NOISE, IQ_LENGTH))


def iq_samples(rng):
    """Input samples (L, 4) of the I/Q line: tone, echo, tone, random echo."""
    random_points = [(depth, 10 ** (level / 20)) for depth, level in
                     zip(rng.uniform(5e-3, 60e-3, ECHO_RANDOM_POINTS), rng.uniform(-20, 0, ECHO_RANDOM_POINTS))]
    columns = [tone_line(*TONES[0]), echo_line(ECHO_POINTS, rng), tone_line(*TONES[1]),
               echo_line(random_points, rng)]
    samples = np.stack(columns, axis=1)
    if np.abs(samples).max() > FULL_SCALE:
        raise RuntimeError("I/Q scenario clips")
    return samples.astype(np.int64)


def flow_members(rng, members):
    """Input samples (members, L, 4) of moving tissue and blood with noise."""
    length = FLOW_LENGTH_IN
    lines = np.zeros((members, length, flow_ref.NBEAM))
    shift_per_turn = SAMPLE_RATE / CENTRE
    for beam in range(flow_ref.NBEAM):
        count = int(SCATTER_DENSITY * (length + 2 * PULSE_REACH))
        tissue = rng.uniform(-PULSE_REACH, length + PULSE_REACH, count)
        lumen = np.zeros(count, bool)
        for start, end, _ in VESSELS[beam]:
            lumen |= (tissue >= start) & (tissue < end)
        tissue = tissue[~lumen]
        tissue_amplitude = rng.normal(0, 1, tissue.size)
        tissue_step = -TISSUE_DRIFT[beam] * shift_per_turn

        # Blood keeps its speed, set by its depth at the first member, and is seen inside the lumen only
        blood, blood_amplitude, blood_step, bounds = [], [], [], []
        for start, end, peak in VESSELS[beam]:
            margin = 0.6 * members * shift_per_turn
            points = rng.uniform(start - margin, end + margin, int(SCATTER_DENSITY * (end - start + 2 * margin)))
            radius = np.clip((points - (start + end) / 2) / ((end - start) / 2), -1, 1)
            blood.append(points)
            blood_amplitude.append(rng.normal(0, BLOOD_LEVEL, points.size))
            blood_step.append(-peak * (1 - radius ** 2) * shift_per_turn)
            bounds.append(np.stack([np.full(points.size, start), np.full(points.size, end)]))
        blood = np.concatenate(blood)
        blood_amplitude = np.concatenate(blood_amplitude)
        blood_step = np.concatenate(blood_step)
        bounds = np.concatenate(bounds, axis=1)
        for k in range(members):
            where = blood + k * blood_step
            seen = (where >= bounds[0]) & (where < bounds[1])
            positions = np.concatenate([tissue + k * tissue_step, where[seen]])
            amplitudes = np.concatenate([tissue_amplitude, blood_amplitude[seen]])
            lines[k, :, beam] = render(positions, amplitudes, length)

    # Scale to the tissue level, then noise of its own in every member
    tissue_rms = np.sqrt(np.mean(lines[0] ** 2))
    lines *= TISSUE_RMS / tissue_rms
    lines += rng.normal(0, FLOW_NOISE, lines.shape)
    lines = np.rint(lines)
    if np.abs(lines).max() > FULL_SCALE:
        raise RuntimeError("flow scenario clips")
    return lines.astype(np.int64)


# Sessions


@dataclasses.dataclass
class Session:
    name: str
    settings: flow_ref.Settings
    lines: list
    kind: str


def iq_sessions(samples):
    sessions = []
    for decimation in IQ_DECIMATIONS:
        settings = flow_ref.Settings(beams=4, decimation=decimation, demod_freq=DEMOD_FREQ, iq_lines=1,
                                     packets=0, coefs=lowpass_set(decimation))
        sessions.append(Session(f"iq_d{decimation}", settings, [samples], "iq"))
    return sessions


def flow_threshold(ensemble, taps):
    terms = ensemble - taps + 1
    return round(256 * math.log2(POWER_FLOOR * FULL_SCALE_POWER * terms))


def flow_sessions(members):
    sessions = []
    for ensemble in ENSEMBLES:
        for taps, coef in WALL_FILTERS.items():
            for width in RANGE_AVERAGES:
                settings = flow_ref.Settings(
                    beams=4, decimation=FLOW_DECIMATION, demod_freq=DEMOD_FREQ, iq_lines=ensemble, packets=1,
                    ensemble=ensemble, wall_taps=taps, wall_coef=coef, flow_start=FLOW_START,
                    flow_length=FLOW_DEPTHS, range_avg=width, flow_threshold=flow_threshold(ensemble, taps),
                    coefs=lowpass_set(FLOW_DECIMATION))
                # Every member is sent twice, first as an I/Q line so its decimated samples can be seen
                lines = [members[k] for k in range(ensemble)] * 2
                sessions.append(Session(f"flow_e{ensemble}_t{taps}_w{width}", settings, lines, "flow"))
    return sessions


def build_stimulus(sessions):
    """Stimulus items and the model's output lines, one list per session."""
    block = flow_ref.Block()
    ctrl = flow_ref.REG["CTRL"]
    number = FIRST_LINE
    items = ["# alignment line, discarded after reset", f"E {(number - 1) & 0xFFFF:016X}", f"I {ENABLE_WAIT}"]
    expected = []
    for session in sessions:
        problems = session.settings.problems()
        if problems:
            raise RuntimeError(f"{session.name}: illegal settings {problems}")
        items += [f"# {session.name}", f"W {ctrl:03X} 00000000", f"I {SETTLE}", f"R {ctrl + 4:03X}"]
        items += flow_ref.stim_lines(session.settings.register_writes(), flow_ref.CTRL_COMMIT)
        items += [f"I {COMMIT_WAIT}", f"R {ctrl + 4:03X}", f"W {ctrl:03X} {flow_ref.CTRL_ENABLE:08X}",
                  f"I {ENABLE_WAIT}"]
        block.commit(session.settings)
        block.enable()
        outputs = []
        for samples in session.lines:
            items += flow_ref.input_beats(samples, number)
            outputs += block.line(samples, number)
            number = (number + 1) & 0xFFFF
        block.disable()
        expected.append(outputs)
    items += [f"W {ctrl:03X} 00000000", f"I {SETTLE}", f"R {ctrl + 4:03X}"]
    return items, expected


# Double-precision references


def iq_reference(samples, settings):
    """Mixer and filter in double precision, complex outputs (M, B)."""
    length = samples.shape[0]
    phase = (np.arange(length, dtype=np.int64) * settings.demod_freq % (1 << flow_ref.PHASE_BITS))
    rotation = np.exp(-2j * np.pi * phase / 2.0 ** flow_ref.PHASE_BITS)
    base = samples[:, :settings.beams] * rotation[:, None]
    decimation = settings.decimation
    taps = np.array(settings.coefs[:8 * decimation], float) / 2 ** 15
    count = -(-length // decimation)
    picks = np.arange(count) * decimation + 4 * decimation - 1
    columns = [np.convolve(base[:, b], taps)[picks] for b in range(settings.beams)]
    return np.stack(columns, axis=1)


def kasai_reference(members, settings):
    """Range-averaged R0 and R1 in double precision from decimated members (E, C, B) complex."""
    taps = settings.wall_taps
    coef = settings.wall_coef
    y = np.zeros(members.shape, complex)
    for t in range(taps):
        y[t:] += coef[t] * members[:members.shape[0] - t]
    r0 = (np.abs(y[taps - 1:]) ** 2).sum(axis=0)
    r1 = (y[taps:] * np.conj(y[taps - 1:-1])).sum(axis=0)
    width = settings.range_avg
    a0 = np.zeros_like(r0)
    a1 = np.zeros_like(r1)
    for back in range(width):
        a0[back:] += r0[:r0.shape[0] - back]
        a1[back:] += r1[:r1.shape[0] - back]
    return a0, a1


def prd(output, reference):
    return 100 * math.sqrt((np.abs(output - reference) ** 2).sum() / (np.abs(reference) ** 2).sum())


# Commands


def prepare(args):
    root = os.path.abspath(args.build)
    os.makedirs(root, exist_ok=True)
    rng = np.random.default_rng(SEED)
    samples = iq_samples(rng)
    members = flow_members(rng, max(ENSEMBLES))
    sessions = iq_sessions(samples) + flow_sessions(members)
    items, expected = build_stimulus(sessions)
    with open(os.path.join(root, "flow.stim"), "w") as handle:
        handle.write("\n".join(items) + "\n")
    with open(os.path.join(root, "model.dump"), "w") as handle:
        for outputs in expected:
            handle.writelines(line + "\n" for line in flow_ref.format_beats(outputs))
    manifest = [{"name": session.name, "kind": session.kind, "settings": dataclasses.asdict(session.settings),
                 "lines": [[line.kind, line.line_no, len(line.data)] for line in outputs]}
                for session, outputs in zip(sessions, expected)]
    with open(os.path.join(root, "sessions.json"), "w") as handle:
        json.dump(manifest, handle)
    np.savez(os.path.join(root, "inputs.npz"), iq=samples)

    beats = sum(len(line.data) + 1 for outputs in expected for line in outputs)
    inputs = sum(len(item) > 0 and item[0] in "DE" for item in items)
    print(f"prepared {len(sessions)} sessions, {inputs} input beats, {beats} output beats in {root}")
    for decimation in IQ_DECIMATIONS:
        coefs = lowpass_set(decimation)
        band = response(coefs, decimation, np.linspace(0, HALF_BAND / SAMPLE_RATE, 64))
        stop_edge = min(1 / decimation, 2 * CENTRE / SAMPLE_RATE) - HALF_BAND / SAMPLE_RATE
        stop = response(coefs, decimation, np.linspace(stop_edge, 0.5, 512))
        print(f"low-pass D={decimation}: {8 * decimation} taps, pass ripple {20 * np.log10(band.max() / band.min()):.2f}"
              f" dB, stop band from {stop_edge * SAMPLE_RATE / 1e6:.1f} MHz at {20 * np.log10(stop.max()):.1f} dB")
    return 0


class Failure(Exception):
    pass


def split_sessions(lines, manifest):
    """Output lines of the dump, grouped by session after checking kinds, numbers, counts and flags."""
    wanted = sum(len(session["lines"]) for session in manifest)
    if len(lines) != wanted:
        raise Failure(f"dump has {len(lines)} output lines, expected {wanted}")
    groups = []
    position = 0
    for session in manifest:
        group = []
        for kind, line_no, count in session["lines"]:
            got_kind, data, eol = lines[position]
            where = f"{session['name']} output line {len(group)} (input line {line_no})"
            if got_kind != kind:
                raise Failure(f"{where}: kind {got_kind}, expected {kind}")
            if eol & 0xFFFF != line_no:
                raise Failure(f"{where}: line number {eol & 0xFFFF}")
            if eol >> 16 & 0xFFFF != len(data) or len(data) != count:
                raise Failure(f"{where}: {len(data)} data beats, end-of-line count {eol >> 16 & 0xFFFF},"
                              f" expected {count}")
            if eol >> 32:
                flags = eol >> 48
                raise Failure(f"{where}: upstream flags {eol >> 32 & 0xFFFF:04x}, block flags {flags:04x}"
                              f" ({' '.join(flow_ref.flag_names(flags))})")
            group.append(lines[position])
            position += 1
        groups.append(group)
    return groups


def verdict(good):
    return "PASS" if good else "FAIL"


def score_iq(session, group, samples):
    """PRD of tones and echoes of one I/Q session."""
    settings = flow_ref.Settings(**{key: tuple(value) if isinstance(value, list) else value
                                    for key, value in session["settings"].items()})
    out_i, out_q = flow_ref.unpack_iq(group[0][1], settings.beams)
    output = out_i + 1j * out_q
    reference = iq_reference(samples, settings)
    if output.shape != reference.shape:
        raise Failure(f"{session['name']}: {output.shape[0]} outputs, expected {reference.shape[0]}")
    results = []
    for label, beams in (("tone", [0, 2]), ("echo", [1, 3])):
        value = prd(output[:, beams], reference[:, beams])
        results.append((f"I/Q PRD {label:<4} D={settings.decimation}", value))
    return results


def score_flow(session, group):
    """Errors of one flow session's estimates against double precision, on the qualifying depths."""
    settings = flow_ref.Settings(**{key: tuple(value) if isinstance(value, list) else value
                                    for key, value in session["settings"].items()})
    ensemble = settings.ensemble
    beams = settings.beams
    window = slice(settings.flow_start, settings.flow_start + settings.flow_length)
    members = []
    for _, data, _ in group[:ensemble]:
        out_i, out_q = flow_ref.unpack_iq(data, beams)
        members.append((out_i + 1j * out_q)[window])
    members = np.array(members)
    fields = flow_ref.unpack_flow(group[ensemble][1], beams)
    if fields["phase"].shape != members.shape[1:]:
        raise Failure(f"{session['name']}: flow line of {fields['phase'].shape[0]} depths,"
                      f" expected {members.shape[1]}")
    if fields["reserved"].any():
        raise Failure(f"{session['name']}: flow data beats with bits 63:50 set")
    a0, a1 = kasai_reference(members, settings)
    width = settings.range_avg
    power = a0 / (width * (ensemble - settings.wall_taps + 1)) / FULL_SCALE_POWER
    phase_ref = np.angle(a1) / (2 * np.pi)
    phase_error = np.abs((fields["phase"] / 2.0 ** 16 - phase_ref + 0.5) % 1.0 - 0.5)
    with np.errstate(divide="ignore"):
        r0_error = np.abs(fields["log_r0"] / 256 - np.log2(a0 / width))
        r1_error = np.abs(fields["log_r1"] / 256 - np.log2(np.abs(a1) / width))
    picked = power > POWER_FLOOR
    return {
        "count": int(picked.sum()), "total": picked.size,
        "phase": float(phase_error[picked].max()) if picked.any() else math.nan,
        "log_r0": float(r0_error[picked].max()) if picked.any() else math.nan,
        "log_r1": float(r1_error[picked].max()) if picked.any() else math.nan,
        "near_nyquist": int((picked & (np.abs(phase_ref) > NYQUIST_NEAR)).sum()),
        "slow": int((picked & (np.abs(phase_ref) < 0.25)).sum()),
    }


def bit_exact(lines, path):
    """Data beats that differ from the bit-true model, as information."""
    try:
        model = flow_ref.parse_dump(path)
    except (OSError, ValueError) as error:
        return f"model dump unreadable: {error}"
    differ = 0
    total = 0
    for (_, data, eol), (_, model_data, model_eol) in zip(lines, model):
        total += len(model_data) + 1
        differ += sum(a != b for a, b in zip(data, model_data)) + abs(len(data) - len(model_data))
        differ += eol != model_eol
    return f"{differ} of {total} output beats differ from the bit-true model"


def score(args):
    root = os.path.abspath(args.build)
    dump = args.dump or os.path.join(root, "rtl.dump")
    try:
        with open(os.path.join(root, "sessions.json")) as handle:
            manifest = json.load(handle)
        samples = np.load(os.path.join(root, "inputs.npz"))["iq"]
        lines = flow_ref.parse_dump(dump)
        groups = split_sessions(lines, manifest)
    except (OSError, ValueError, KeyError, Failure) as error:
        print(f"FAIL cannot score {dump}: {error}")
        return 1

    failures = 0
    print(f"scoring {dump}")
    print(f"info: {bit_exact(lines, os.path.join(root, 'model.dump'))}")
    try:
        for session, group in zip(manifest, groups):
            if session["kind"] != "iq":
                continue
            for label, value in score_iq(session, group, samples):
                good = value <= IQ_PRD_LIMIT
                failures += not good
                print(f"{label:<22} {value:8.4f} %      target <= {IQ_PRD_LIMIT} %        {verdict(good)}")
        flow = {}
        for session, group in zip(manifest, groups):
            if session["kind"] == "flow":
                flow[session["name"]] = score_flow(session, group)
    except (ValueError, Failure) as error:
        print(f"FAIL cannot score {dump}: {error}")
        return 1

    for name, result in flow.items():
        covered = result["count"] > 0 and result["near_nyquist"] > 0 and result["slow"] > 0
        failures += not covered
        print(f"{name:<16} estimates above 2^-20 of full scale {result['count']:4d} of {result['total']},"
              f" {result['near_nyquist']} beyond {NYQUIST_NEAR} turn, {result['slow']} below 0.25 turn"
              f"  {verdict(covered)}")
        for label, limit, text in (("phase", PHASE_LIMIT, "2^-10 turn"), ("log_r0", LOG_LIMIT, "1/16"),
                                   ("log_r1", LOG_LIMIT, "1/16")):
            value = result[label]
            good = covered and value <= limit
            failures += not good
            unit = "turn" if label == "phase" else "    "
            print(f"{name:<16} {label:<6} error {value:10.7f} {unit}  target <= {text:<10} {verdict(good)}")
    if failures:
        print(f"{failures} figures missed their targets")
        return 1
    print("every figure met its target")
    return 0


def model(args):
    """The bit-true model's beats in place of the RTL's."""
    root = os.path.abspath(args.build)
    source = os.path.join(root, "model.dump")
    if not os.path.exists(source):
        print(f"FAIL {source} missing, run prepare first")
        return 1
    args.dump = source
    return score(args)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    prepare_cmd = commands.add_parser("prepare", help="write the stimulus, the model beats and the scenario")
    prepare_cmd.add_argument("build", help="build folder")
    score_cmd = commands.add_parser("score", help="figures of the dumped output beats")
    score_cmd.add_argument("build", help="build folder given to prepare")
    score_cmd.add_argument("--dump", help="dump file (default rtl.dump in the build folder)")
    model_cmd = commands.add_parser("model", help="figures of the bit-true model's own beats")
    model_cmd.add_argument("build", help="build folder given to prepare")
    args = parser.parse_args()
    return {"prepare": prepare, "score": score, "model": model}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
