#!/usr/bin/env python3
"""Write the committed delay tables and coefficient sets into dv/tests/cases."""

import argparse
import os
import sys

import numpy as np

import accuracy
import nbf_coef
import nbf_segment
import nbf_table
from nbf_table import TABLE_CRC, TABLE_FORMAT, TAU_MAX

SEED = 7

# Geometric tables, their bound and whether a half table goes with them
GEOMETRIC = [
    ("acc_0", accuracy.BOUND, True),
    ("one_beam_0", 2, True),
    ("two_beam_p10", 2, False),
    ("sub_aperture", 4, False),
    ("reduced_0", 2, True),
    ("reduced_p20", 3, False),
]


def random_table(rng, beams_log2, first, width, segs, length, half=False, clean=True):
    """Random legal table. A half table is made mirror-symmetric first."""
    table = nbf_table.empty_table(beams_log2, first, width, segs)
    beams = table.beams
    lanes = (beams, width)
    table.unit[:] = rng.integers(1, 5, lanes)
    table.direction[:] = rng.integers(0, 2, lanes)
    table.weight[:] = rng.integers(0, 4096, lanes)
    table.start[:] = rng.integers(0, length, lanes)
    # Lanes stepping up start low and lanes stepping down start high, so no delay clamps
    reach = 8 * segs if clean else 0
    low = rng.integers(0, TAU_MAX + 1 - reach, lanes)
    table.tau0[:] = np.where(table.direction == 1, low + reach, low)
    for beam in range(beams):
        inside = min(segs, length - 1)
        points = np.sort(rng.choice(np.arange(1, length), inside, replace=False))
        extra = np.arange(length, length + segs - inside)
        table.boundaries[beam] = np.concatenate([points, extra])
    table.codes[:] = rng.integers(0, 3, table.codes.shape)
    if half:
        table = nbf_table.mirror(table)
    return table


def corrupt(words, index, value):
    changed = list(words)
    changed[index] = value
    changed[-1] = nbf_table.crc32_words(changed[:-1])
    return changed


class Writer:
    def __init__(self, folder):
        self.folder = folder
        self.records = []

    def table(self, name, words, line, expect="good", word=None, **extra):
        nbf_table.write_words(os.path.join(self.folder, name + ".hex"), words)
        beams_log2, half, first, width = line
        fields = [f"file={name}.hex", f"beams_log2={beams_log2}", f"half={int(half)}", f"first={first}",
                  f"width={width}", f"words={len(words)}", f"expect={expect}"]
        if word is not None:
            fields.append(f"word={word}")
        fields += [f"{key}={value}" for key, value in extra.items()]
        self.records.append(" ".join(fields))

    def coefs(self, name, coefs):
        nbf_coef.write_coefs(os.path.join(self.folder, name + ".hex"), coefs)

    def manifest(self):
        with open(os.path.join(self.folder, "manifest.txt"), "w") as handle:
            handle.write("# file, line settings to fetch it with, expected parser result and failing word\n")
            handle.write("\n".join(self.records) + "\n")


def geometric_tables(writer):
    for name, bound, with_half in GEOMETRIC:
        geometry = accuracy.GEOMETRIES[name]()
        design = nbf_segment.design_line(geometry, bound)
        if not design.feasible:
            raise RuntimeError(f"{name}: {'; '.join(design.problems)}")
        line = (geometry.beams_log2, 0, geometry.first, geometry.width)
        segs = max(len(result.boundaries) for result in design.segments)
        info = {"geometry": name, "bound": bound, "offset": design.offset, "length": geometry.length, "segs": segs}
        writer.table(name, nbf_table.encode(design.table), line, **info)
        if with_half:
            if not nbf_table.is_mirror_symmetric(design.table):
                raise RuntimeError(f"{name}: table is not mirror-symmetric")
            half_line = (geometry.beams_log2, 1, geometry.first, geometry.width)
            writer.table(name + "_half", nbf_table.encode(design.table, half=True), half_line, **info)


def synthetic_tables(writer, rng):
    # Random tables, and half tables with the full tables they stand for
    for name, beams_log2, first, width, segs in [
        ("rand_b4_w64", 2, 0, 64, 40),
        ("rand_b2_w32", 1, 16, 32, 25),
        ("rand_b1_w16", 0, 48, 16, 9),
        ("rand_b2_w16", 1, 0, 16, 30),
    ]:
        table = random_table(rng, beams_log2, first, width, segs, 1024)
        writer.table(name, nbf_table.encode(table), (beams_log2, 0, first, width), length=1024)
    for name, beams_log2, first, width, segs in [
        ("half_b4", 2, 0, 64, 33),
        ("half_b2", 1, 4, 48, 17),
        ("half_b1", 0, 10, 40, 21),
        ("half_b1_w16", 0, 0, 16, 12),
    ]:
        table = random_table(rng, beams_log2, first, width, segs, 1024, half=True)
        writer.table(name, nbf_table.encode(table, half=True), (beams_log2, 1, first, width), length=1024)
        writer.table(name + "_full", nbf_table.encode(table), (beams_log2, 0, first, width), length=1024)

    # Sizes and boundary patterns
    table = random_table(rng, 2, 0, 64, 0, 1024)
    writer.table("no_segments", nbf_table.encode(table), (2, 0, 0, 64), length=1024)
    table = random_table(rng, 2, 0, 64, 512, 16384)
    writer.table("largest", nbf_table.encode(table), (2, 0, 0, 64), length=16384)
    table = random_table(rng, 1, 0, 64, 64, 1024)
    table.boundaries[:] = np.arange(1, 65)
    table.codes[:] = 2
    writer.table("consecutive", nbf_table.encode(table), (1, 0, 0, 64), length=1024)
    table = random_table(rng, 0, 0, 64, 512, 16384)
    table.boundaries[0] = np.arange(16383 - 511, 16384)
    writer.table("last_outputs", nbf_table.encode(table), (0, 0, 0, 64), length=16384)

    # Delays driven into both clamps
    table = random_table(rng, 1, 0, 64, 60, 1024)
    table.unit[:] = 4
    table.codes[:] = 2
    table.direction[0] = 1
    table.tau0[0] = rng.integers(0, 200, 64)
    table.direction[1] = 0
    table.tau0[1] = rng.integers(TAU_MAX - 200, TAU_MAX + 1, 64)
    writer.table("clamp", nbf_table.encode(table), (1, 0, 0, 64), length=1024, clamps=1)

    # Code 3 where the parser must ignore it
    table = random_table(rng, 0, 0, 32, 10, 1024)
    writer.table("code3_unused_narrow", nbf_table.encode(table, ignored_code=3), (0, 0, 0, 32), length=1024)
    table = random_table(rng, 0, 0, 64, 10, 1024, half=True)
    writer.table("code3_unused_half", nbf_table.encode(table, half=True, ignored_code=3), (0, 1, 0, 64),
                 length=1024)


def rejected_tables(writer, rng):
    line = (1, 0, 8, 32)
    table = random_table(rng, 1, 8, 32, 6, 1024)
    words = nbf_table.encode(table)
    params = 1
    bounds = params + 32
    codes = bounds + 2

    def header(**change):
        fields = {"beams_log2": 1, "half": 0, "first": 8, "width": 32, "segs": 6, "words": len(words)}
        fields.update(change)
        return nbf_table.header_word(**fields)

    bad = TABLE_FORMAT
    cases = [
        ("bad_crc", words[:5] + [words[5] ^ 1 << 40] + words[6:], TABLE_CRC, len(words) - 1),
        ("bad_crc_upper", words[:-1] + [words[-1] | 1 << 40], TABLE_CRC, len(words) - 1),
        ("bad_tag", corrupt(words, 0, header() ^ 0x1), bad, 0),
        ("bad_beams", corrupt(words, 0, header(beams_log2=2)), bad, 0),
        ("bad_half", corrupt(words, 0, header(half=1)), bad, 0),
        ("bad_first", corrupt(words, 0, header(first=9)), bad, 0),
        ("bad_width", corrupt(words, 0, header(width=30)), bad, 0),
        ("bad_words", corrupt(words, 0, header(words=len(words) + 1)), bad, 0),
        ("bad_tau0", corrupt(words, params + 5, (words[params + 5] & ~0x1FFF) | (TAU_MAX + 1)), bad, params + 5),
        ("bad_unit0", corrupt(words, params + 7, words[params + 7] & ~(0x7 << 16)), bad, params + 7),
        ("bad_unit5", corrupt(words, params + 31, (words[params + 31] & ~(0x7 << 16)) | 5 << 16), bad, params + 31),
        ("bad_boundary_zero", corrupt(words, bounds, words[bounds] & ~0xFFFF), bad, bounds),
        ("bad_boundary_equal", corrupt(words, bounds + 1, (words[bounds + 1] & ~0xFFFF0000) | (words[bounds + 1] & 0xFFFF) << 16),
         bad, bounds + 1),
        ("bad_boundary_decrease", corrupt(words, bounds, (words[bounds] & ~0xFFFF0000 & ~0xFFFF)
                                          | (words[bounds] >> 16 & 0xFFFF) | (words[bounds] & 0xFFFF) << 16), bad, bounds),
        ("bad_code3", corrupt(words, codes + 2, words[codes + 2] | 0x3 << 62), bad, codes + 2),
    ]
    for name, changed, flags, word in cases:
        expect = "TABLE_CRC" if flags == TABLE_CRC else "TABLE_FORMAT"
        writer.table(name, changed, line, expect=expect, word=word)

    # Segment count past the limit with a matching word count
    big = random_table(rng, 0, 0, 16, 513, 16384, clean=False)
    big.tau0[:] = 100
    words = nbf_table.encode(big)
    writer.table("bad_segs", words, (0, 0, 0, 16), expect="TABLE_FORMAT", word=0)

    # The line settings differ from a good table of the default line
    writer.table("bad_line_beams", nbf_table.encode(table), (2, 0, 8, 32), expect="TABLE_FORMAT", word=0)


def generate(folder):
    writer = Writer(folder)
    rng = np.random.default_rng(SEED)
    for name, build in nbf_coef.COEF_SETS.items():
        writer.coefs("coef_" + name, build())
    geometric_tables(writer)
    synthetic_tables(writer, rng)
    rejected_tables(writer, rng)
    writer.manifest()
    return len(writer.records)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default=accuracy.CASES, help="output folder")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    count = generate(args.out)
    print(f"{count} tables and {len(nbf_coef.COEF_SETS)} coefficient sets in {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
