#!/usr/bin/env python3
"""Self-checks of the table, coefficient, segmentation and datapath models."""

import os
import sys
import tempfile
import traceback

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import accuracy  # noqa: E402
import gen_cases  # noqa: E402
import nbf_coef  # noqa: E402
import nbf_ref  # noqa: E402
import nbf_segment  # noqa: E402
import nbf_table  # noqa: E402
from nbf_table import TABLE_CRC, TABLE_FORMAT  # noqa: E402


def expect_error(words, flags, word, **line):
    try:
        nbf_table.decode(words, **line)
    except nbf_table.TableError as error:
        assert (error.flags, error.word) == (flags, word), f"got {error}, flags {error.flags}"
        return
    raise AssertionError("table accepted")


def bitwise_crc32(data):
    crc = 0xFFFFFFFF
    for byte in data:
        crc ^= byte
        for _ in range(8):
            crc = (crc >> 1) ^ (0xEDB88320 if crc & 1 else 0)
    return crc ^ 0xFFFFFFFF


def small_table(beams_log2=0, width=16, segs=0):
    table = nbf_table.empty_table(beams_log2, 0, width, segs)
    table.tau0[:] = 0
    table.unit[:] = 1
    table.weight[:] = 2048
    return table


# CRC


def test_crc_known_vectors():
    assert nbf_table.crc32_words([]) == 0
    assert bitwise_crc32(b"123456789") == 0xCBF43926
    word = int.from_bytes(b"12345678", "little")
    assert nbf_table.crc32_words([word]) == 0x9AE0DAAF
    rng = np.random.default_rng(1)
    words = [int(value) for value in rng.integers(0, 1 << 63, 37)]
    assert nbf_table.crc32_words(words) == bitwise_crc32(nbf_table.words_to_bytes(words))


# Encoding


def test_header_and_parameter_fields():
    table = small_table(1, 32, 5)
    table.boundaries[:] = [3, 9, 10, 200, 16383]
    table.tau0[1, 7] = 7695
    table.unit[1, 7] = 4
    table.direction[1, 7] = 1
    table.weight[1, 7] = 4095
    table.start[1, 7] = 16383
    table.codes[1, 4, 31] = 2
    words = nbf_table.encode(table)
    assert len(words) == 2 + 2 * (32 + 2 + 10)
    assert words[0] == 0x4246 | 1 << 16 | 32 << 26 | 5 << 33 | len(words) << 43
    assert words[1 + 44 + 7] == 7695 | 4 << 16 | 1 << 19 | 4095 << 20 | 16383 << 32
    assert words[1 + 44 + 32] == 3 | 9 << 16 | 10 << 32 | 200 << 48
    assert words[1 + 44 + 33] == 16383
    assert words[1 + 44 + 34 + 8] == 2 << 62
    assert words[-1] == nbf_table.crc32_words(words[:-1])


def test_round_trips():
    rng = np.random.default_rng(2)
    for beams_log2 in range(3):
        for width in (16, 34, 64):
            for segs in (0, 1, 5, 64):
                table = gen_cases.random_table(rng, beams_log2, 64 - width, width, segs, 4096)
                decoded, half = nbf_table.decode(nbf_table.encode(table), beams_log2, 0, 64 - width, width)
                assert not half and decoded.equals(table)


def test_half_tables_expand_to_full():
    rng = np.random.default_rng(3)
    for beams_log2 in range(3):
        for width in (16, 40, 64):
            table = gen_cases.random_table(rng, beams_log2, 0, width, 11, 2048, half=True)
            half_words = nbf_table.encode(table, half=True)
            full_words = nbf_table.encode(table)
            assert len(half_words) < len(full_words)
            from_half, is_half = nbf_table.decode(half_words, beams_log2, 1, 0, width)
            from_full, _ = nbf_table.decode(full_words, beams_log2, 0, 0, width)
            assert is_half and from_half.equals(from_full) and from_full.equals(table)


def test_mirror_rule():
    table = small_table(2, 16, 2)
    table.tau0[0] = np.arange(16)
    table.tau0[1] = 100 + np.arange(16)
    table.boundaries[0] = [5, 6]
    table.boundaries[1] = [7, 9]
    table.codes[1, 1, 2] = 2
    full = nbf_table.mirror(table)
    assert full.tau0[3, 0] == 15 and full.tau0[3, 15] == 0
    assert full.tau0[2, 4] == 111
    assert list(full.boundaries[2]) == [7, 9] and full.codes[2, 1, 13] == 2
    single = small_table(0, 16)
    single.tau0[0] = np.arange(16)
    assert list(nbf_table.mirror(single).tau0[0, :8]) == list(range(15, 7, -1))


# Parser checks


def test_parser_checks_on_committed_tables():
    records = accuracy.read_manifest(os.path.join(accuracy.CASES, "manifest.txt"))
    expects = {record["expect"] for record in records}
    assert {"good", "TABLE_CRC", "TABLE_FORMAT"} <= expects
    for record in records:
        words = nbf_table.read_words(os.path.join(accuracy.CASES, record["file"]))
        line = {key: int(record[key]) for key in ("beams_log2", "half", "first", "width")}
        assert len(words) == int(record["words"]), record["file"]
        if record["expect"] == "good":
            table, _ = nbf_table.decode(words, **line)
            assert table.segs == int(record.get("segs", table.segs))
        else:
            flags = TABLE_CRC if record["expect"] == "TABLE_CRC" else TABLE_FORMAT
            expect_error(words, flags, int(record["word"]), **line)


def test_parser_checks_one_by_one():
    rng = np.random.default_rng(4)
    table = gen_cases.random_table(rng, 0, 0, 16, 5, 512)
    words = nbf_table.encode(table)
    line = {"beams_log2": 0, "half": 0, "first": 0, "width": 16}
    nbf_table.decode(words, **line)

    def patched(index, value):
        return gen_cases.corrupt(words, index, value)

    expect_error(patched(0, words[0] ^ 1 << 15), TABLE_FORMAT, 0, **line)
    expect_error(words, TABLE_FORMAT, 0, **dict(line, beams_log2=1))
    expect_error(words, TABLE_FORMAT, 0, **dict(line, half=1))
    expect_error(words, TABLE_FORMAT, 0, **dict(line, first=2))
    expect_error(words, TABLE_FORMAT, 0, **dict(line, width=18))
    expect_error(patched(0, words[0] + (1 << 43)), TABLE_FORMAT, 0, **line)
    expect_error(patched(0, words[0] | 3 << 16), TABLE_FORMAT, 0)
    expect_error(patched(3, words[3] & ~0x1FFF | 7696), TABLE_FORMAT, 3, **line)
    nbf_table.decode(patched(3, words[3] & ~0x1FFF | 7695), **line)
    expect_error(patched(4, words[4] & ~(7 << 16)), TABLE_FORMAT, 4, **line)
    expect_error(patched(5, words[5] | 7 << 16), TABLE_FORMAT, 5, **line)
    expect_error(patched(17, words[17] & ~(0x3FFF << 16) | (words[17] & 0x3FFF) << 16), TABLE_FORMAT, 17, **line)
    expect_error(patched(18, 0), TABLE_FORMAT, 18, **line)
    expect_error(patched(19 + 4, words[23] | 3 << 30), TABLE_FORMAT, 23, **line)
    expect_error(words[:-1] + [words[-1] ^ 1], TABLE_CRC, len(words) - 1, **line)
    expect_error(words[:2] + [words[2] ^ 1 << 50] + words[3:], TABLE_CRC, len(words) - 1, **line)

    # Codes of channels outside the stored set are ignored
    nbf_table.decode(patched(19 + 5, words[24] | 3 << 62), **line)
    try:
        nbf_table.decode(words[:10], **line)
        raise AssertionError("short table accepted")
    except nbf_table.TableIncomplete:
        pass


def test_first_failing_word_wins():
    rng = np.random.default_rng(5)
    table = gen_cases.random_table(rng, 0, 0, 16, 4, 512)
    words = nbf_table.encode(table)
    words[7] |= 0x1FFF
    words[18] = 0
    words[-1] = nbf_table.crc32_words(words[:-1])
    expect_error(words, TABLE_FORMAT, 7)


# Coefficients


def test_coefficient_sets():
    ls = nbf_coef.least_squares_set()
    lagrange = nbf_coef.lagrange_set()
    assert (ls.sum(axis=1) == 4096).all() and (lagrange.sum(axis=1) == 4096).all()
    assert list(ls[0]) == [0, 4096, 0, 0]
    assert list(lagrange[8]) == [-256, 2304, 2304, -256]
    assert list(lagrange[4]) == [-224, 3360, 1120, -160]
    assert nbf_coef.response_error(ls) < nbf_coef.response_error(lagrange) < 0.01
    gain = np.abs(nbf_coef.max_gain_set()).sum(axis=1) / 4096
    assert np.allclose(gain, 1.275, atol=0.002)
    assert (np.abs(nbf_coef.overdrive_set()).sum(axis=1) > 2 * 4096).all()
    with tempfile.TemporaryDirectory() as folder:
        path = os.path.join(folder, "coef.hex")
        nbf_coef.write_coefs(path, ls)
        with open(path) as handle:
            lines = handle.read().split()
        assert len(lines) == 64 and lines[32] == f"{ls[8, 0] & 0xFFFF:04x}" and lines[32].startswith("f")
        assert np.array_equal(nbf_coef.read_coefs(path), ls)


# Bit-exact model


def test_reciprocal_table():
    assert list(nbf_ref.RECIPROCAL[1:8]) == [65536, 32768, 21845, 16384, 13107, 10923, 9362]
    assert nbf_ref.RECIPROCAL[12] == 5461 and nbf_ref.RECIPROCAL[64] == 1024


def test_stair_rule():
    table = small_table(0, 16, 4)
    table.tau0[0] = 100
    table.unit[0] = 2
    table.boundaries[0] = [3, 5, 6, 20]
    table.codes[0, :, 0] = [1, 2, 0, 2]
    table.codes[0, :, 1] = [1, 2, 0, 2]
    table.direction[0, 1] = 1
    table.tau0[0, 2] = 3
    table.unit[0, 2] = 4
    table.direction[0, 2] = 1
    table.codes[0, 1, 2] = 1
    delays, clamped = nbf_ref.stair_delays(table, 10)
    assert list(delays[0, 0]) == [100, 100, 100, 102, 102, 106, 106, 106, 106, 106]
    assert list(delays[0, 1]) == [100, 100, 100, 98, 98, 94, 94, 94, 94, 94]
    assert list(delays[0, 2]) == [3] * 5 + [0] * 5
    assert list(np.flatnonzero(clamped[0])) == [2]
    table.tau0[0, 2] = 4
    assert not nbf_ref.stair_delays(table, 10)[1].any()


def datapath(samples, coefs, table, length=4, shift=0, excluded=None):
    """Model of a line triggered at write index 8 over sample rows (64, 16)."""
    excluded = np.zeros(16, bool) if excluded is None else excluded
    return nbf_ref.run_line(samples, 8, table, coefs, length, shift, excluded)


def test_interpolation_rounding():
    coefs = np.zeros((16, 4), np.int64)
    coefs[:, 1] = 2048
    coefs[:, 2] = 2048
    table = small_table(0, 16)
    values = np.zeros((64, 16), np.int64)
    values[8:, 0] = 3
    values[9:, 0] = 4
    values[8:, 1] = -3
    values[9:, 1] = -4
    outputs, tuser, flags = datapath(values, coefs, table, length=1)
    # Lanes 0 and 1 give 3.5 -> 4 and -3.5 -> -3, each a = 16 y, the gain is 65536 / 16 per lane
    assert outputs[0, 0] == 4 - 3 and tuser[0] == 0 and flags == 0


def test_gain_and_shift():
    table = small_table(0, 16)
    values = np.full((64, 16), 5, np.int64)
    identity = nbf_coef.identity_set()
    assert datapath(values, identity, table)[0][0, 0] == 80
    assert datapath(values, identity, table, shift=4)[0][0, 0] == 5
    assert datapath(values, identity, table, shift=5)[0][0, 0] == 3
    values[:, 0] = -5
    assert datapath(values, identity, table, shift=5)[0][0, 0] == 2


def test_apodization_rounding():
    table = small_table(0, 16)
    table.weight[0] = 0
    table.weight[0, 0] = 65
    table.start[0, 1:] = 100
    values = np.zeros((64, 16), np.int64)
    values[:, 0] = -1
    # a = (-65 + 64) >> 7 = -1 and one active lane gives -1 * 65536 / 2^20 -> 0 after rounding
    outputs = datapath(values, nbf_coef.identity_set(), table)[0]
    assert outputs[0, 0] == 0
    values[:, 0] = -1000
    # a = (-65000 + 64) >> 7 = -508, beam = (-508 * 65536 + 2^19) >> 20 = -31.75 -> -32
    assert datapath(values, nbf_coef.identity_set(), table)[0][0, 0] == -32


def test_exclusion_and_flags():
    table = small_table(1, 16)
    table.start[1, 8:] = 2
    values = np.full((64, 16), 100, np.int64)
    identity = nbf_coef.identity_set()
    excluded = np.zeros(16, bool)
    excluded[:4] = True
    outputs, tuser, flags = datapath(values, identity, table, excluded=excluded)
    # NA = 16, NI = 12: S = 12 * 1600, g = 16 * 5461
    assert outputs[0, 0] == (12 * 1600 * 16 * 5461 + (1 << 19)) >> 20 == 1600
    # Beam 1 at n = 0 has NA = 8 and NI = 4
    assert outputs[0, 1] == (4 * 1600 * 8 * 16384 + (1 << 19)) >> 20 == 800
    assert list(outputs[0, 2:]) == [0, 0] and flags == 0
    excluded[:] = True
    outputs, tuser, flags = datapath(values, identity, table, excluded=excluded)
    assert (outputs == 0).all() and tuser[0] == nbf_ref.TUSER_NOCH and flags == nbf_ref.FLAG["NO_CHANNELS"]
    table.start[:] = 50
    outputs, tuser, flags = datapath(values, identity, table, excluded=excluded)
    assert (outputs == 0).all() and (tuser == 0).all() and flags == 0


def test_saturation():
    table = small_table(0, 16)
    values = np.zeros((64, 16), np.int64)
    values[::2] = 4000
    values[1::2] = -4000
    outputs, tuser, flags = datapath(values, nbf_coef.overdrive_set(), table, length=2)
    assert (tuser == nbf_ref.TUSER_SAT).all() and flags == nbf_ref.FLAG["OUTPUT_SAT"]
    assert list(outputs[:, 0]) == [-32768, 32767]
    outputs, tuser, flags = datapath(values, nbf_coef.overdrive_set(), table, length=2, shift=5)
    assert list(outputs[:, 0]) == [-8192, 8192] and (tuser == nbf_ref.TUSER_SAT).all()
    values[:] = 8000
    outputs, tuser, flags = datapath(values, nbf_coef.identity_set(), table, length=1)
    assert outputs[0, 0] == 32767 and tuser[0] == nbf_ref.TUSER_SAT
    outputs, tuser, flags = datapath(-values, nbf_coef.identity_set(), table, length=1)
    assert outputs[0, 0] == -32768 and flags == nbf_ref.FLAG["OUTPUT_SAT"]
    outputs, tuser, flags = datapath(values, nbf_coef.identity_set(), table, length=1, shift=2)
    assert outputs[0, 0] == 32000 and flags == 0


def test_taps_follow_delay():
    table = small_table(0, 16, 1)
    table.tau0[0] = 16 * 3 + 5
    table.boundaries[0] = [2]
    table.codes[0, 0] = 2
    table.unit[0] = 4
    coefs = np.zeros((16, 4), np.int64)
    for phase in range(16):
        coefs[phase] = [phase, 16 * phase, 256, 4096 - 256 - 17 * phase]
    values = np.tile(np.arange(64)[:, None] * 3, (1, 16))
    outputs = datapath(values, coefs, table, length=3)[0]
    for n, tau in [(0, 53), (1, 53), (2, 61)]:
        k = 8 + n + tau // 16
        taps = 3 * np.arange(k - 1, k + 3)
        y = (int((coefs[tau % 16] * taps).sum()) + 2048) >> 12
        assert outputs[n, 0] == 16 * y, (n, outputs[n, 0], y)


def test_case_directory_with_stuck_channel():
    rng = np.random.default_rng(6)
    length = 40
    trigger = 600
    rows = trigger + length + nbf_ref.LAG + 8
    samples = rng.integers(-300, 300, (rows, 16))
    samples[:, 3] = 77
    samples[trigger + 200, 5] = 8191
    table = gen_cases.random_table(rng, 0, 0, 16, 3, length)
    table.start[:] = 0
    with tempfile.TemporaryDirectory() as folder:
        nbf_table.write_words(os.path.join(folder, "t.hex"), nbf_table.encode(table))
        nbf_coef.write_coefs(os.path.join(folder, "c.hex"), nbf_coef.lagrange_set())
        nbf_ref.write_adc(os.path.join(folder, "a.hex"), samples & 0x3FFF)
        nbf_ref.write_case(folder, {
            "nch": 16, "nbeam": 2, "beams_log2": 0, "half": 0, "first": 0, "width": 16,
            "length": length, "out_shift": 2, "ch_enable": 0xFFFFFFFFFFFFFFFF, "trig": [trigger],
            "tables": ["t.hex"], "coef": "c.hex", "adc": "a.hex"})
        lines = nbf_ref.run_case(folder)
    assert len(lines) == length + 1
    assert lines[-1] == f"E 0 {length} {nbf_ref.FLAG['CHANNEL_SAT'] | nbf_ref.FLAG['CHANNEL_FAULT']:04x}"
    excluded = np.zeros(16, bool)
    excluded[3] = True
    outputs, tuser, _ = nbf_ref.run_line(samples, trigger, table, nbf_coef.lagrange_set(), length, 2, excluded)
    assert lines[7] == "D 0 7 " + " ".join(str(value) for value in outputs[7]) + f" {tuser[7]}"


def test_aborted_and_empty_lines():
    rng = np.random.default_rng(7)
    samples = rng.integers(-300, 300, (3000, 16))
    table = gen_cases.random_table(rng, 0, 0, 16, 3, 100)
    with tempfile.TemporaryDirectory() as folder:
        nbf_table.write_words(os.path.join(folder, "t.hex"), nbf_table.encode(table))
        nbf_coef.write_coefs(os.path.join(folder, "c.hex"), nbf_coef.identity_set())
        nbf_ref.write_adc(os.path.join(folder, "a.hex"), samples & 0x3FFF)
        nbf_ref.write_case(folder, {
            "nch": 16, "nbeam": 2, "beams_log2": 0, "half": 0, "first": 0, "width": 16,
            "length": 100, "out_shift": 4, "ch_enable": 0xFFFFFFFFFFFFFFFF, "trig": [600, 650, 660, 661, 1000],
            "tables": ["t.hex"], "coef": "c.hex", "adc": "a.hex"})
        lines = nbf_ref.run_case(folder)
    ends = [line for line in lines if line.startswith("E")]
    aborted = nbf_ref.FLAG["ABORTED"]
    empty = nbf_ref.FLAG["EMPTY"] | aborted
    assert ends == [f"E 0 34 {aborted:04x}", f"E 1 0 {empty:04x}", f"E 2 0 {empty:04x}",
                    "E 3 100 0000", "E 4 100 0000"]
    assert len(lines) == 34 + 100 + 100 + 5


# Segmentation


def test_segmentation_keeps_the_bound():
    for name, bound in [("reduced_p20", 2), ("sub_aperture", 3)]:
        geometry = accuracy.GEOMETRIES[name]()
        design = nbf_segment.design_line(geometry, bound)
        assert design.feasible, design.problems
        table, _ = nbf_table.decode(nbf_table.encode(design.table))
        worst, _, clamped = accuracy.delay_error(table, geometry, design.offset)
        assert worst <= bound / 16 + 1 / 32 + 1e-9 and not clamped
        assert table.codes.max() <= 2 and (np.diff(table.boundaries, axis=1) > 0).all()

        # A single wrong step has to show up in the check
        table.tau0[0, 0] += 2 * bound + 2
        assert accuracy.delay_error(table, geometry, design.offset)[0] > bound / 16 + 1 / 32


def test_segmentation_reports_limits():
    geometry = accuracy.GEOMETRIES["reduced_0"]()
    design = nbf_segment.design_line(geometry, 0)
    assert not design.feasible
    wide = accuracy.line_geometry(0.0, nch=64, beam_offsets=(0.0,), pitch=3e-3, fnumber=0.0, length=200)
    assert not nbf_segment.design_line(wide, 2).feasible


def test_units_are_tiered():
    geometry = accuracy.line_geometry(0.0)
    units = nbf_segment.tiered_units(geometry, 4)
    assert units[0] == 4 and units[63] == 4 and units[16] == 2 and units[31] == 1 and units[32] == 1


# Generated files


def test_committed_cases_are_current():
    with tempfile.TemporaryDirectory() as folder:
        gen_cases.generate(folder)
        # Case folders written by hand for the testbench sit beside the generated files
        kept = {name for name in os.listdir(accuracy.CASES)
                if name != "README.md" and not os.path.isdir(os.path.join(accuracy.CASES, name))}
        assert kept == set(os.listdir(folder)), "file list differs, run gen_cases.py"
        for name in sorted(os.listdir(folder)):
            with open(os.path.join(folder, name)) as fresh, open(os.path.join(accuracy.CASES, name)) as kept:
                assert fresh.read() == kept.read(), f"{name} differs, run gen_cases.py"


def test_beat_parser():
    with tempfile.TemporaryDirectory() as folder:
        path = os.path.join(folder, "beats.txt")
        with open(path, "w") as handle:
            handle.write("D 0 0 1 -2 3 -4 0\nD 0 1 5 6 7 8 2\nE 0 2 0000\n")
        beats = nbf_ref.parse_beats(path)
        assert beats[0]["data"][1] == ((5, 6, 7, 8), 2) and beats[0]["end"] == (2, 0)
        output = accuracy.collect_line(beats, 2, 4)
        assert output[0, 3] == -4
        for bad in ["D 0 x 1 2 3 4 0\n", "E 0 2\n", "Q 0 1\n", "D 0 0 1 2 3 4 0\nD 0 0 1 2 3 4 0\n"]:
            with open(path, "w") as handle:
                handle.write(bad)
            try:
                nbf_ref.parse_beats(path)
                raise AssertionError(f"parsed {bad!r}")
            except ValueError:
                pass
        for text in ["D 0 0 1 2 3 4 0\nE 0 1 0100\n", "D 0 0 1 2 3 4 0\n", "D 0 1 1 2 3 4 0\nE 0 1 0000\n"]:
            with open(path, "w") as handle:
                handle.write(text)
            try:
                accuracy.collect_line(nbf_ref.parse_beats(path), 1, 4)
                raise AssertionError(f"scored {text!r}")
            except ValueError:
                pass


def main():
    tests = [(name, value) for name, value in sorted(globals().items())
             if name.startswith("test_") and callable(value)]
    failed = 0
    for name, test in tests:
        try:
            test()
            print(f"PASS {name}")
        except Exception:
            failed += 1
            print(f"FAIL {name}")
            traceback.print_exc()
    print(f"{len(tests) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
