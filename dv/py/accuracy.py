#!/usr/bin/env python3
"""Beamforming accuracy scenario, PRD scoring and the delay-table accuracy check."""

import argparse
import json
import math
import os
import sys
import time

import numpy as np

import nbf_coef
import nbf_ref
import nbf_segment
import nbf_table

HERE = os.path.dirname(os.path.abspath(__file__))
CASES = os.path.normpath(os.path.join(HERE, "..", "tests", "cases"))

# Scenario
PITCH = 0.30e-3
ARRAY = {"nch": 64, "pitch": PITCH, "sound_speed": 1540.0, "sample_rate": 48e6}
ANGLES = {"m20": -20.0, "0": 0.0, "p20": 20.0}
AXIS_LINES = {"axis_m20": -20.0, "axis_p20": 20.0}
GEOMETRY_NAMES = {-20.0: "acc_m20", 0.0: "acc_0", 20.0: "acc_p20"}
BEAM_OFFSETS = tuple(float(value) for value in (np.arange(4) - 1.5) * PITCH / 4)
FNUMBER = 1.5
LENGTH = 6400
SCATTERERS = [(x, z) for z in (10e-3, 30e-3, 60e-3, 100e-3) for x in (0.0, 5e-3)]
PULSE_CENTRE = 4e6
PULSE_HALF_BAND = 2e6
TONE_COUNT = 4
TONE_AMPLITUDE = 1.5
FULL_SCALE = 8191
ADC_PEAK = 0.9 * FULL_SCALE
BEAT_HEADROOM = 0.8 * nbf_ref.BEAT_MAX
TRIGGER = 4000
TAIL = nbf_ref.LAG + 32
SEED = 17
PRD_LIMIT = 1.0
BOUND = 3


def line_geometry(angle, **changes):
    settings = dict(ARRAY, angle=angle, beam_offsets=BEAM_OFFSETS, fnumber=FNUMBER, length=LENGTH)
    settings.update(changes)
    return nbf_segment.Geometry(**settings)


# Named geometries of the committed tables, so their delays can be checked
GEOMETRIES = {
    "acc_m20": lambda: line_geometry(-20.0),
    "acc_0": lambda: line_geometry(0.0),
    "acc_p20": lambda: line_geometry(20.0),
    "one_beam_0": lambda: line_geometry(0.0, beam_offsets=(0.0,), length=2048),
    "two_beam_p10": lambda: line_geometry(10.0, beam_offsets=(-PITCH / 4, PITCH / 4), length=3000),
    "sub_aperture": lambda: line_geometry(-15.0, first=8, width=32, origin=-3 * PITCH, length=4000),
    "reduced_0": lambda: line_geometry(0.0, nch=16, width=16, beam_offsets=(-PITCH / 4, PITCH / 4), length=1500),
    "reduced_p20": lambda: line_geometry(20.0, nch=16, width=16, beam_offsets=(0.0,), length=1500),
}


# Echo model


def scatterers(angle, along_line):
    """Scatterer positions, turned with the line for the diagnostic lines."""
    if not along_line:
        return SCATTERERS
    turn = math.radians(angle)
    return [(x * math.cos(turn) + z * math.sin(turn), -x * math.sin(turn) + z * math.cos(turn)) for x, z in SCATTERERS]


def line_settings():
    """Name, angle, scatterers and seed of every accuracy line."""
    lines = [(name, angle, scatterers(angle, False)) for name, angle in ANGLES.items()]
    lines += [(name, angle, scatterers(angle, True)) for name, angle in AXIS_LINES.items()]
    return [(name, angle, points, SEED + index) for index, (name, angle, points) in enumerate(lines)]


def pulse(t):
    """Echo pulse with a raised-cosine spectrum from 2 to 6 MHz, t in seconds, peak 1."""
    x = 2 * PULSE_HALF_BAND * t
    envelope = np.sinc(x) + 0.5 * np.sinc(x + 1) + 0.5 * np.sinc(x - 1)
    return envelope * np.cos(2 * np.pi * PULSE_CENTRE * t)


class EchoModel:
    """Continuous echo of every channel in ADC units, times in samples after the trigger."""

    def __init__(self, geometry, points, gain, seed):
        self.geometry = geometry
        self.gain = gain
        self.arrivals = np.array([geometry.arrival_samples(point) for point in points])
        # Quiet in-band tones on every channel keep the stuck detector from firing between echoes
        rng = np.random.default_rng(seed)
        shape = (geometry.nch, TONE_COUNT)
        self.tone_frequency = rng.uniform(2.5e6, 5.5e6, shape) / geometry.sample_rate
        self.tone_phase = rng.uniform(0, 2 * np.pi, shape)

    def echo(self, channels, times):
        """Scatterer echoes only, channels (k,) with times (k, m)."""
        fs = self.geometry.sample_rate
        total = np.zeros(times.shape)
        for arrivals in self.arrivals:
            total += pulse((times - arrivals[channels][:, None]) / fs)
        return total

    def tones(self, channels, times):
        total = np.zeros(times.shape)
        for tone in range(TONE_COUNT):
            frequency = self.tone_frequency[channels, tone][:, None]
            phase = self.tone_phase[channels, tone][:, None]
            total += TONE_AMPLITUDE * np.sin(2 * np.pi * frequency * times + phase)
        return total

    def signal(self, channels, times):
        return self.gain * self.echo(channels, times) + self.tones(channels, times)


def adc_rows(model, rows, trigger):
    geometry = model.geometry
    channels = np.arange(geometry.nch)
    times = np.arange(rows)[None, :] - trigger + np.zeros((geometry.nch, 1))
    values = np.rint(model.signal(channels, times)).T
    if np.abs(values).max() >= FULL_SCALE:
        raise RuntimeError("echo gain clips the ADC")

    # Bit 14 is the over-range flag, so negative samples are cut to 14 bits
    return values.astype(np.int64) & 0x3FFF


def echo_peak(geometry, points, rows, trigger):
    model = EchoModel(geometry, points, 1.0, SEED)
    channels = np.arange(geometry.nch)
    times = np.arange(rows)[None, :] - trigger + np.zeros((geometry.nch, 1))
    return np.abs(model.echo(channels, times)).max()


def reference_beams(model, design, table):
    """Double-precision delay-and-sum with exact delays and the table apodization, in ADC units."""
    geometry = design.geometry
    length = geometry.length
    index = np.arange(length)
    channels = geometry.first + np.arange(geometry.width)
    beams = np.zeros((length, geometry.beams))
    for beam in range(geometry.beams):
        times = index[None, :] + design.delays[beam]
        values = model.signal(channels, times)
        active = index[None, :] >= table.start[beam][:, None]
        weights = table.weight[beam][:, None] / nbf_segment.WEIGHT_ONE
        beams[:, beam] = np.where(active, values * weights, 0).sum(axis=0)
    return beams


def prd(output, reference):
    return 100 * math.sqrt(((output - reference) ** 2).sum() / (reference ** 2).sum())


# Scenario lines


def scenario_gain():
    rows = TRIGGER + LENGTH + TAIL
    peak = max(echo_peak(line_geometry(angle), points, rows, TRIGGER) for _, angle, points, _ in line_settings())
    return ADC_PEAK / peak


def model_prd(design, model, samples, coefs, exact=False):
    """PRD of the bit-exact model on a design, also past the segment limit.

    With exact set every lane runs at its exact delay rounded to a sixteenth
    instead of the stair-step, which gives the floor that no table can beat.
    """
    table = design.table
    reference = reference_beams(model, design, table)
    shift = out_shift_for(reference)
    excluded = np.zeros(model.geometry.nch, bool)
    delays = np.rint(design.delays * 16).astype(np.int64) if exact else None
    outputs, _, flags = nbf_ref.run_line(samples, TRIGGER, table, coefs, design.geometry.length, shift, excluded,
                                         delays)
    beams = design.geometry.beams
    return prd(outputs[:, :beams] * 2.0 ** shift, reference), flags


def out_shift_for(reference):
    return max(0, math.ceil(math.log2(np.abs(reference).max() / BEAT_HEADROOM)))


def command_segments(args):
    bounds = [int(value) for value in args.bounds.split(",")]
    coefs = nbf_coef.least_squares_set()
    rows = TRIGGER + LENGTH + TAIL
    lines = line_settings() if args.prd else [line for line in line_settings() if line[0] in ANGLES]
    gain = scenario_gain() if args.prd else None
    print(f"{'bound':>5} {'line':>9} {'segments per beam':>22} {'offset':>6}" + ("  PRD %" if args.prd else ""))
    models = {}
    if args.prd:
        for name, angle, points, seed in lines:
            model = EchoModel(line_geometry(angle), points, gain, seed)
            models[name] = (model, nbf_ref.adc_samples(adc_rows(model, rows, TRIGGER))[0])
            design = nbf_segment.design_line(model.geometry, bounds[0])
            floor, _ = model_prd(design, model, samples=models[name][1], coefs=coefs, exact=True)
            print(f"{'exact':>5} {name:>9} {'-':>22} {design.offset:>6}  {floor:6.3f}", flush=True)
    for bound in bounds:
        started = time.time()
        designs = {}
        for name, angle, points, seed in lines:
            geometry = line_geometry(angle)
            if angle not in designs:
                designs[angle] = nbf_segment.design_line(geometry, bound)
            design = designs[angle]
            counts = ",".join(str(len(result.boundaries)) for result in design.segments)
            text = f"{bound:>5} {name:>9} {counts:>22} {design.offset:>6}"
            if args.prd:
                model, samples = models[name]
                value, flags = model_prd(design, model, samples, coefs)
                text += f"  {value:6.3f}" + (f" flags {flags:04x}" if flags else "")
            if design.problems:
                text += "  (" + "; ".join(design.problems) + ")"
            print(text, flush=True)
        print(f"      bound {bound}: {time.time() - started:.1f} s", file=sys.stderr)
    return 0


def command_prepare(args):
    root = os.path.join(args.build, "accuracy")
    os.makedirs(root, exist_ok=True)
    gain = scenario_gain()
    coefs = nbf_coef.least_squares_set()
    rows = TRIGGER + LENGTH + TAIL
    status = 0
    cases = []
    designs = {}
    for name, angle, points, seed in line_settings():
        geometry = line_geometry(angle)
        if angle not in designs:
            designs[angle] = nbf_segment.design_line(geometry, args.bound)
        design = designs[angle]
        if not design.feasible:
            print(f"line {name}: bound {args.bound} not met: {'; '.join(design.problems)}")
            status = 1
            continue
        model = EchoModel(geometry, points, gain, seed)
        words = adc_rows(model, rows, TRIGGER)
        reference = reference_beams(model, design, design.table)
        shift = out_shift_for(reference)
        variants = [(f"acc_{name}", False)]
        if nbf_table.is_mirror_symmetric(design.table):
            variants.append((f"acc_{name}_half", True))
        for case_name, half in variants:
            directory = os.path.join(root, case_name)
            os.makedirs(directory, exist_ok=True)
            table_words = nbf_table.encode(design.table, half=half)
            nbf_table.write_words(os.path.join(directory, "table.hex"), table_words)
            nbf_coef.write_coefs(os.path.join(directory, "coef.hex"), coefs)
            nbf_ref.write_adc(os.path.join(directory, "adc.hex"), words)
            nbf_ref.write_case(directory, {
                "nch": geometry.nch, "nbeam": 4, "beams_log2": geometry.beams_log2, "half": int(half),
                "first": geometry.first, "width": geometry.width, "length": geometry.length,
                "out_shift": shift, "ch_enable": (1 << geometry.nch) - 1, "trig": [TRIGGER],
                "tables": ["table.hex"], "coef": "coef.hex", "adc": "adc.hex"})
            np.savez(os.path.join(directory, "reference.npz"), beams=reference, out_shift=shift)
            with open(os.path.join(directory, "line.json"), "w") as handle:
                json.dump({"geometry": GEOMETRY_NAMES[angle], "bound": args.bound, "offset": design.offset,
                           "segments": [len(result.boundaries) for result in design.segments],
                           "words": len(table_words), "gain": gain}, handle, indent=1)
            if args.model:
                lines = nbf_ref.run_case(directory)
                with open(os.path.join(directory, "model.txt"), "w") as handle:
                    handle.write("\n".join(lines) + "\n")
            cases.append(case_name)
            print(f"{case_name}: {len(table_words)} words, segments "
                  f"{','.join(str(len(result.boundaries)) for result in design.segments)}, out_shift {shift}")
    with open(os.path.join(root, "cases.txt"), "w") as handle:
        handle.write("\n".join(cases) + "\n")
    return status


def command_score(args):
    root = os.path.join(args.build, "accuracy")
    try:
        with open(os.path.join(root, "cases.txt")) as handle:
            names = [line.strip() for line in handle if line.strip()]
    except OSError as error:
        print(f"FAIL cannot read the case list: {error}")
        return 1
    if len(names) < len(ANGLES):
        print(f"FAIL only {len(names)} accuracy cases were prepared")
        return 1

    failures = 0
    print(f"{'case':<14} {'PRD %':>7} {'worst beam %':>13}  verdict")
    for name in names:
        directory = os.path.join(root, name)
        try:
            reference = np.load(os.path.join(directory, "reference.npz"))
            beams = nbf_ref.parse_beats(os.path.join(directory, args.beats))
            output = collect_line(beams, LENGTH, reference["beams"].shape[1])
        except (OSError, ValueError, KeyError) as error:
            print(f"{name:<14} {'-':>7} {'-':>13}  FAIL {error}")
            failures += 1
            continue
        scale = 2.0 ** int(reference["out_shift"])
        expected = reference["beams"]
        total = prd(output * scale, expected)
        per_beam = max(prd(output[:, beam] * scale, expected[:, beam]) for beam in range(expected.shape[1]))
        verdict = "PASS" if total <= PRD_LIMIT else "FAIL"
        failures += verdict == "FAIL"
        print(f"{name:<14} {total:7.3f} {per_beam:13.3f}  {verdict}")
    print(f"{len(names) - failures} passed, {failures} failed (limit {PRD_LIMIT}% per line)")
    return 1 if failures else 0


def collect_line(beats, length, beams):
    if set(beats) != {0}:
        raise ValueError(f"expected line 0 only, got lines {sorted(beats)}")
    entry = beats[0]
    if entry["end"] is None:
        raise ValueError("no end-of-line beat")
    delivered, flags = entry["end"]
    if flags:
        raise ValueError(f"line flags {flags:04x} ({' '.join(nbf_ref.flag_names(flags))})")
    if delivered != length or sorted(entry["data"]) != list(range(length)):
        raise ValueError(f"{len(entry['data'])} data beats, {delivered} delivered, expected {length}")
    output = np.array([entry["data"][n][0][:beams] for n in range(length)], float)
    if output.shape != (length, beams):
        raise ValueError("data beats carry too few beams")
    return output


# Delay accuracy


def delay_entries(build):
    entries = []
    manifest = os.path.join(CASES, "manifest.txt")
    if os.path.exists(manifest):
        for record in read_manifest(manifest):
            if record.get("geometry"):
                entries.append((os.path.join(CASES, record["file"]), record["geometry"],
                                int(record["bound"]), int(record["offset"])))
    root = os.path.join(build, "accuracy") if build else None
    if root and os.path.isdir(root):
        for name in sorted(os.listdir(root)):
            info = os.path.join(root, name, "line.json")
            if os.path.exists(info):
                with open(info) as handle:
                    line = json.load(handle)
                entries.append((os.path.join(root, name, "table.hex"), line["geometry"],
                                line["bound"], line["offset"]))
    return entries


def read_manifest(path):
    records = []
    with open(path) as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            record = {}
            for field in line.split():
                key, _, value = field.partition("=")
                record[key] = value
            records.append(record)
    return records


def delay_error(table, geometry, offset):
    """Largest stair-step error in samples from each channel's start on, where it falls, and any clamp."""
    stair, clamped = nbf_ref.stair_delays(table, geometry.length)
    exact = geometry.delays() + offset
    active = np.arange(geometry.length)[None, None, :] >= table.start[:, :, None]
    error = np.where(active, np.abs(stair / 16 - exact), 0)
    where = np.unravel_index(np.argmax(error), error.shape)
    return float(error[where]), tuple(int(index) for index in where), bool(clamped.any())


def command_delays(args):
    entries = delay_entries(args.build)
    if not entries:
        print("FAIL no geometric tables found")
        return 1
    failures = 0
    worst_case = None
    print(f"{'table':<40} {'bound':>5} {'worst':>8} {'limit':>8}  at (beam, channel, n)")
    for path, name, bound, offset in entries:
        geometry = GEOMETRIES[name]()
        label = os.path.relpath(path, os.path.join(HERE, "..", ".."))
        try:
            table, _ = nbf_table.decode(nbf_table.read_words(path))
        except (OSError, ValueError, nbf_table.TableError, nbf_table.TableIncomplete) as error:
            print(f"{label:<40} FAIL {error}")
            failures += 1
            continue
        worst, where, clamped = delay_error(table, geometry, offset)
        limit = bound / 16 + 1 / 32
        problems = []
        if worst > limit + 1e-9:
            problems.append("over the bound")
        if clamped:
            problems.append("clamped")
        if not np.array_equal(table.start, geometry.start_samples()):
            problems.append("start samples differ from the geometry")
        failures += bool(problems)
        print(f"{label:<40} {bound:>5} {worst:8.5f} {limit:8.5f}  {where}"
              + ("  FAIL " + ", ".join(problems) if problems else ""))
        if worst_case is None or worst - limit > worst_case[0]:
            worst_case = (worst - limit, label, worst, limit, where)
    _, label, worst, limit, where = worst_case
    print(f"worst case: {label} at {where}, {worst:.5f} samples against {limit:.5f}")
    print(f"{len(entries) - failures} passed, {failures} failed")
    return 1 if failures else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    segments = commands.add_parser("segments", help="segment counts of the scenario lines per bound")
    segments.add_argument("--bounds", default="1,2,3,4,6,8", help="bounds in sixteenths of a sample")
    segments.add_argument("--prd", action="store_true", help="add the PRD of the bit-exact model")
    prepare = commands.add_parser("prepare", help="write the accuracy cases with their echo data")
    prepare.add_argument("build", help="build folder")
    prepare.add_argument("--bound", type=int, default=BOUND, help="delay bound in sixteenths of a sample")
    prepare.add_argument("--model", action="store_true", help="also write the bit-exact model beats (model.txt)")
    score = commands.add_parser("score", help="PRD of the output beats of every accuracy case")
    score.add_argument("build", help="build folder given to prepare")
    score.add_argument("--beats", default="rtl.txt", help="beat file name inside each case directory")
    delays = commands.add_parser("delays", help="stair-step delays of the geometric tables against exact delays")
    delays.add_argument("--build", help="also check the accuracy tables prepared in this build folder")
    args = parser.parse_args()
    return {"segments": command_segments, "prepare": command_prepare,
            "score": command_score, "delays": command_delays}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
