#!/usr/bin/env python3
"""Bit-exact model of the line datapath, run on a case directory."""

import argparse
import os
import sys

import numpy as np

import nbf_coef
import nbf_table

LAG = 504
GAP = 16
TAU_MAX = nbf_table.TAU_MAX
STUCK_RUN = 256
INTERP_MIN = -16384
INTERP_MAX = 16383
BEAT_MIN = -32768
BEAT_MAX = 32767

FLAG_BITS = {
    "TABLE_CRC": 0, "TABLE_AXI": 1, "TABLE_FORMAT": 2, "TABLE_NOT_READY": 3,
    "MISSING_TRIGGER": 4, "ABORTED": 5, "EMPTY": 6, "TRUNCATED": 7,
    "DELAY_CLAMPED": 8, "OUTPUT_SAT": 9, "NO_CHANNELS": 10, "CHANNEL_SAT": 11,
    "CHANNEL_FAULT": 12,
}
FLAG = {name: 1 << bit for name, bit in FLAG_BITS.items()}
TUSER_SAT = 1 << 1
TUSER_NOCH = 1 << 2


def reciprocal(count):
    """R[k] = floor(65536 / k + 1/2)."""
    return (131072 + count) // (2 * count)


RECIPROCAL = np.array([0] + [reciprocal(count) for count in range(1, 65)], np.int64)


def flag_names(flags):
    return [name for name, bit in FLAG_BITS.items() if flags >> bit & 1] or ["none"]


# Delays


def stair_delays(table, length):
    """Delay of every lane for outputs 0..length-1, shape (beams, width, length), and the clamp mask per lane."""
    beams, width = table.tau0.shape
    sign = np.where(table.direction == 1, -1, 1)
    tau = np.array(table.tau0, np.int64)
    clamped = np.zeros((beams, width), bool)
    delays = np.empty((beams, width, length), np.int64)
    for beam in range(beams):
        current = tau[beam].copy()
        position = 0
        for seg, boundary in enumerate(table.boundaries[beam]):
            if boundary >= length:
                break
            delays[beam, :, position:boundary] = current[:, None]
            stepped = current + sign[beam] * table.unit[beam] * table.codes[beam, seg]
            clamped[beam] |= (stepped < 0) | (stepped > TAU_MAX)
            current = np.clip(stepped, 0, TAU_MAX)
            position = boundary
        delays[beam, :, position:] = current[:, None]
    return delays, clamped


# Ingest


def adc_samples(words):
    """14-bit samples and over-range bits of 16-bit ADC words (rows, channels)."""
    words = np.asarray(words, np.int64)
    raw = words & 0x3FFF
    samples = np.where(raw & 0x2000, raw - 0x4000, raw)
    return samples, (words >> 14) & 1 == 1


def ingest_events(samples, over_range, stuck_run=STUCK_RUN):
    """Saturated and stuck events per write index and channel."""
    saturated = over_range | (samples == -8192) | (samples == 8191)
    stuck = np.zeros(samples.shape, bool)
    if stuck_run:
        run = np.zeros(samples.shape[1], np.int64)
        previous = None
        for index in range(samples.shape[0]):
            row = samples[index]
            if previous is None:
                run[:] = 0
            else:
                run = np.where((row == previous) & ~saturated[index], run + 1, 0)
            stuck[index] = run >= stuck_run
            previous = row
    return saturated, stuck


# Datapath


def run_line(samples, w0, table, coefs, length, out_shift, excluded, delays=None):
    """Data beats of one valid line: beams (length, 4), tuser (length,) and the line flags.

    Lane delays given in sixteenths (beams, width, length) replace the stair-step of the table.
    """
    beams, width = table.tau0.shape
    first = table.first
    if delays is None:
        delays, clamped = stair_delays(table, length)
    else:
        clamped = np.zeros((beams, width), bool)
    flags = FLAG["DELAY_CLAMPED"] if clamped.any() else 0
    outputs = np.zeros((length, 4), np.int64)
    tuser = np.zeros(length, np.int64)
    index = np.arange(length)
    lane_excluded = np.asarray(excluded[first:first + width], bool)

    for beam in range(beams):
        tau = delays[beam]
        base = w0 + index[None, :] + tau // 16
        phase = tau % 16
        channel = first + np.arange(width)[:, None]
        if base.min() - 1 < 0 or base.max() + 2 >= samples.shape[0]:
            raise ValueError("ADC data does not cover the taps of the line")
        acc = np.zeros(tau.shape, np.int64)
        for tap in range(4):
            acc += coefs[phase, tap] * samples[base + tap - 1, channel]
        interp = (acc + 2048) >> 12
        lane_sat = (interp < INTERP_MIN) | (interp > INTERP_MAX)
        interp = np.clip(interp, INTERP_MIN, INTERP_MAX)
        weighted = (interp * table.weight[beam][:, None] + 64) >> 7

        active = index[None, :] >= table.start[beam][:, None]
        included = active & ~lane_excluded[:, None]
        active_count = active.sum(axis=0)
        included_count = included.sum(axis=0)
        total = np.where(included, weighted, 0).sum(axis=0)
        gain = active_count * RECIPROCAL[included_count]
        shift = 20 + out_shift
        beam_out = (total * gain + (1 << (shift - 1))) >> shift
        beam_sat = (beam_out < BEAT_MIN) | (beam_out > BEAT_MAX)
        beam_out = np.clip(beam_out, BEAT_MIN, BEAT_MAX)
        no_channels = (active_count > 0) & (included_count == 0)
        beam_out = np.where(included_count > 0, beam_out, 0)
        beam_sat &= included_count > 0

        sat = (lane_sat & included).any(axis=0) | beam_sat
        tuser |= np.where(sat, TUSER_SAT, 0) | np.where(no_channels, TUSER_NOCH, 0)
        outputs[:, beam] = beam_out

    if (tuser & TUSER_SAT).any():
        flags |= FLAG["OUTPUT_SAT"]
    if (tuser & TUSER_NOCH).any():
        flags |= FLAG["NO_CHANNELS"]
    return outputs, tuser, flags


# Case directories


def read_case(directory):
    settings = {}
    with open(os.path.join(directory, "case.txt")) as handle:
        for line in handle:
            line = line.split("#")[0].strip()
            if line:
                key, value = line.split("=", 1)
                settings[key.strip()] = value.strip()
    case = {
        "nch": int(settings["nch"]),
        "nbeam": int(settings["nbeam"]),
        "beams_log2": int(settings["beams_log2"]),
        "half": int(settings["half"]),
        "first": int(settings["first"]),
        "width": int(settings["width"]),
        "length": int(settings["length"]),
        "out_shift": int(settings["out_shift"]),
        "ch_enable": int(settings["ch_enable"], 16),
        "trig": [int(value) for value in settings["trig"].split(",") if value.strip()],
        "tables": [value.strip() for value in settings["tables"].split(",") if value.strip()],
        "coef": settings["coef"],
        "adc": settings["adc"],
        "stuck_run": int(settings.get("stuck_run", STUCK_RUN)),
    }
    return case


def write_case(directory, case):
    keys = ["nch", "nbeam", "beams_log2", "half", "first", "width", "length", "out_shift"]
    with open(os.path.join(directory, "case.txt"), "w") as handle:
        for key in keys:
            handle.write(f"{key}={case[key]}\n")
        handle.write(f"ch_enable={case['ch_enable']:016x}\n")
        handle.write("trig=" + ",".join(str(value) for value in case["trig"]) + "\n")
        handle.write("tables=" + ",".join(case["tables"]) + "\n")
        handle.write(f"coef={case['coef']}\n")
        handle.write(f"adc={case['adc']}\n")


def write_adc(path, words):
    with open(path, "w") as handle:
        for row in np.asarray(words, np.int64):
            handle.write(" ".join(f"{int(word) & 0xFFFF:04x}" for word in row) + "\n")


def read_adc(path, nch):
    rows = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if not fields:
                continue
            if len(fields) != nch:
                raise ValueError(f"{path}:{number}: {len(fields)} channels, expected {nch}")
            rows.append([int(field, 16) for field in fields])
    return np.array(rows, np.int64).reshape(-1, nch)


def run_case(directory):
    """Beat lines the block produces for a case, when every table arrives in time and the stream never stalls."""
    case = read_case(directory)
    nch = case["nch"]
    words = read_adc(os.path.join(directory, case["adc"]), nch)
    samples, over_range = adc_samples(words)
    saturated, stuck = ingest_events(samples, over_range, case["stuck_run"])
    coefs = nbf_coef.read_coefs(os.path.join(directory, case["coef"]))
    enabled = np.array([(case["ch_enable"] >> channel) & 1 for channel in range(nch)], bool)
    first, width = case["first"], case["width"]
    aperture = slice(first, first + width)
    triggers = case["trig"]
    lines = []
    health_from = 0

    for line_no, w0 in enumerate(triggers):
        length = case["length"]
        flags = 0
        if line_no + 1 < len(triggers) and triggers[line_no + 1] < w0 + length + GAP:
            length = triggers[line_no + 1] - w0 - GAP
            flags |= FLAG["ABORTED"]
        if length <= 0:
            lines.append(f"E {line_no} 0 {flags | FLAG['EMPTY']:04x}")
            continue

        swap = w0 + LAG - GAP
        excluded = ~enabled | stuck[health_from:swap].any(axis=0)
        health_from = swap
        name = case["tables"][line_no % len(case["tables"])]
        try:
            table, _ = nbf_table.decode(nbf_table.read_words(os.path.join(directory, name)),
                                        case["beams_log2"], case["half"], first, width)
        except nbf_table.TableError as error:
            window = slice(w0, swap + 1)
            flags |= error.flags | window_flags(saturated, stuck, window, aperture)
            lines.append(f"E {line_no} 0 {flags:04x}")
            continue

        last = w0 + length - 1 + LAG
        if last >= samples.shape[0]:
            raise ValueError(f"ADC data ends before write index {last}")
        outputs, tuser, line_flags = run_line(samples, w0, table, coefs, length, case["out_shift"], excluded)
        flags |= line_flags | window_flags(saturated, stuck, slice(w0, last + 1), aperture)
        for n in range(length):
            beams = " ".join(str(int(value)) for value in outputs[n])
            lines.append(f"D {line_no} {n} {beams} {int(tuser[n])}")
        lines.append(f"E {line_no} {length} {flags:04x}")
    return lines


def window_flags(saturated, stuck, window, aperture):
    flags = 0
    if saturated[window, aperture].any():
        flags |= FLAG["CHANNEL_SAT"]
    if stuck[window, aperture].any():
        flags |= FLAG["CHANNEL_FAULT"]
    return flags


# Beat files


def parse_beats(path):
    """Data and end-of-line beats of a beat file, keyed by line number.

    Returns {line: {"data": {n: (beams, tuser)}, "end": (delivered, flags)}}
    and raises ValueError on any line it cannot parse.
    """
    result = {}
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            fields = text.split()
            if not fields or fields[0].startswith("#"):
                continue
            try:
                kind = fields[0]
                line = int(fields[1])
                entry = result.setdefault(line, {"data": {}, "end": None})
                if kind == "D" and len(fields) >= 5:
                    n = int(fields[2])
                    beams = tuple(int(value) for value in fields[3:-1])
                    if n in entry["data"]:
                        raise ValueError("repeated output index")
                    entry["data"][n] = (beams, int(fields[-1], 0))
                elif kind == "E" and len(fields) == 4:
                    if entry["end"] is not None:
                        raise ValueError("second end-of-line beat")
                    entry["end"] = (int(fields[2]), int(fields[3], 16))
                else:
                    raise ValueError("unknown beat")
            except (ValueError, IndexError) as error:
                raise ValueError(f"{path}:{number}: {error}: {text.strip()}") from None
    return result


def compare_lines(expected, actual, limit=10):
    """Mismatches between two lists of beat lines, as text."""
    problems = []
    for index in range(max(len(expected), len(actual))):
        left = expected[index] if index < len(expected) else "<missing>"
        right = actual[index] if index < len(actual) else "<missing>"
        if left.split() != right.split():
            problems.append(f"beat {index}: expected '{left}' got '{right}'")
            if len(problems) >= limit:
                break
    return problems


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case", help="case directory")
    parser.add_argument("--out", help="write the expected beats to this file")
    parser.add_argument("--compare", help="beat file to compare with the model, exactly")
    args = parser.parse_args()

    lines = run_case(args.case)
    if args.out:
        with open(args.out, "w") as handle:
            handle.write("\n".join(lines) + "\n")
    if args.compare:
        with open(args.compare) as handle:
            actual = [line.strip() for line in handle if line.strip() and not line.startswith("#")]
        problems = compare_lines(lines, actual)
        for problem in problems:
            print(problem)
        print(f"{args.compare}: {'MISMATCH' if problems else 'MATCH'} ({len(lines)} expected beats)")
        return 1 if problems else 0
    if not args.out:
        print("\n".join(lines))
    return 0


if __name__ == "__main__":
    sys.exit(main())
