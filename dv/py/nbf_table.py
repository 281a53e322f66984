"""Delay table encoder, decoder and parser checks."""

import zlib
from dataclasses import dataclass

import numpy as np

TAG = 0x4246
NCH = 64
TAU_MAX = 7695
MAX_SEGS = 512
MAX_BOUNDARY = 16383
MAX_START = 16383
MASK64 = (1 << 64) - 1

TABLE_CRC = 1 << 0
TABLE_AXI = 1 << 1
TABLE_FORMAT = 1 << 2


@dataclass
class LineTable:
    """Delay table of one line, every beam and channel of the aperture spelt out.

    Lane arrays have shape (beams, width), boundaries (beams, segs) and codes
    (beams, segs, width), all integer.
    """

    beams_log2: int
    first: int
    width: int
    tau0: np.ndarray
    unit: np.ndarray
    direction: np.ndarray
    weight: np.ndarray
    start: np.ndarray
    boundaries: np.ndarray
    codes: np.ndarray

    @property
    def beams(self):
        return 1 << self.beams_log2

    @property
    def segs(self):
        return self.boundaries.shape[1]

    def copy(self):
        return LineTable(self.beams_log2, self.first, self.width,
                         *(np.array(getattr(self, name)) for name in LANE_FIELDS),
                         np.array(self.boundaries), np.array(self.codes))

    def equals(self, other):
        if (self.beams_log2, self.first, self.width) != (other.beams_log2, other.first, other.width):
            return False
        names = LANE_FIELDS + ("boundaries", "codes")
        return all(np.array_equal(getattr(self, name), getattr(other, name)) for name in names)


LANE_FIELDS = ("tau0", "unit", "direction", "weight", "start")


def empty_table(beams_log2, first, width, segs):
    beams = 1 << beams_log2
    lanes = (beams, width)
    return LineTable(beams_log2, first, width,
                     np.zeros(lanes, np.int64), np.ones(lanes, np.int64),
                     np.zeros(lanes, np.int64), np.zeros(lanes, np.int64),
                     np.zeros(lanes, np.int64),
                     np.zeros((beams, segs), np.int64),
                     np.zeros((beams, segs, width), np.int64))


def crc32_words(words):
    return zlib.crc32(words_to_bytes(words)) & 0xFFFFFFFF


def words_to_bytes(words):
    return b"".join(int(word).to_bytes(8, "little") for word in words)


def stored_shape(beams_log2, half, width):
    """Stored beams and the stored aperture-relative channels."""
    beams = 1 << beams_log2
    if not half:
        return beams, range(width)
    if beams >= 2:
        return beams // 2, range(width)
    return 1, range(width // 2, width)


def table_words(beams_log2, half, width, segs):
    stored_beams, channels = stored_shape(beams_log2, half, width)
    return 2 + stored_beams * (len(channels) + (segs + 3) // 4 + 2 * segs)


def header_word(beams_log2, half, first, width, segs, words):
    return (TAG | beams_log2 << 16 | int(half) << 18 | first << 20 | width << 26
            | segs << 33 | words << 43)


def param_word(tau0, unit, direction, weight, start):
    return (int(tau0) | int(unit) << 16 | int(direction) << 19 | int(weight) << 20
            | int(start) << 32)


def mirror(table):
    """Full table that a half table of this one stands for."""
    full = table.copy()
    beams, width = table.beams, table.width
    if beams >= 2:
        for beam in range(beams // 2, beams):
            source = beams - 1 - beam
            for name in LANE_FIELDS:
                getattr(full, name)[beam] = getattr(table, name)[source][::-1]
            full.boundaries[beam] = table.boundaries[source]
            full.codes[beam] = table.codes[source][:, ::-1]
    else:
        low = slice(0, width // 2)
        high = slice(width - 1, width // 2 - 1, -1)
        for name in LANE_FIELDS:
            getattr(full, name)[0, low] = getattr(table, name)[0, high]
        full.codes[0][:, low] = table.codes[0][:, high]
    return full


def is_mirror_symmetric(table):
    return table.equals(mirror(table))


def encode(table, half=False, ignored_code=0, crc_fix=None):
    """Table words, CRC last.

    ignored_code fills the code fields of channels that are not stored, which
    the parser must ignore. crc_fix, when given, replaces the CRC word.
    """
    beams_log2, width, segs = table.beams_log2, table.width, table.segs
    stored_beams, channels = stored_shape(beams_log2, half, width)
    total = table_words(beams_log2, half, width, segs)
    words = [header_word(beams_log2, half, table.first, width, segs, total)]
    stored = np.zeros(NCH, bool)
    stored[list(channels)] = True

    for beam in range(stored_beams):
        for channel in channels:
            words.append(param_word(*(getattr(table, name)[beam, channel] for name in LANE_FIELDS)))

        for index in range(0, segs, 4):
            word = 0
            for slot, boundary in enumerate(table.boundaries[beam, index:index + 4]):
                word |= int(boundary) << (16 * slot)
            words.append(word)

        for seg in range(segs):
            value = 0
            for channel in range(NCH):
                code = int(table.codes[beam, seg, channel]) if stored[channel] else ignored_code
                value |= code << (2 * channel)
            words.append(value & MASK64)
            words.append(value >> 64)

    words.append(crc32_words(words) if crc_fix is None else crc_fix)
    assert len(words) == total
    return words


class TableError(Exception):
    """A table the block rejects: word index of the failing beat and line flags."""

    def __init__(self, word, flags, reason):
        super().__init__(f"word {word}: {reason}")
        self.word = word
        self.flags = flags
        self.reason = reason


class TableIncomplete(Exception):
    pass


def decode(words, beams_log2=None, half=None, first=None, width=None):
    """Parse a table word by word as the block does and expand a half table.

    The line settings are compared when given. Returns (table, half) or raises
    TableError at the first failing word, or TableIncomplete when the words
    end before the header's word count.
    """
    if not words:
        raise TableIncomplete("no header")
    words = [int(word) & MASK64 for word in words]
    header = words[0]
    fields = {
        "tag": header & 0xFFFF,
        "beams_log2": (header >> 16) & 0x3,
        "half": (header >> 18) & 0x1,
        "first": (header >> 20) & 0x3F,
        "width": (header >> 26) & 0x7F,
        "segs": (header >> 33) & 0x3FF,
        "words": (header >> 43) & 0x1FFF,
    }
    expected = {"beams_log2": beams_log2, "half": half, "first": first, "width": width}

    # Header
    if fields["tag"] != TAG:
        raise TableError(0, TABLE_FORMAT, f"tag {fields['tag']:#06x}")
    for name, value in expected.items():
        if value is not None and fields[name] != int(value):
            raise TableError(0, TABLE_FORMAT, f"{name} {fields[name]} against line {int(value)}")
    if fields["beams_log2"] > 2:
        raise TableError(0, TABLE_FORMAT, "beam count field 3")
    if fields["segs"] > MAX_SEGS:
        raise TableError(0, TABLE_FORMAT, f"{fields['segs']} segments")
    size = table_words(fields["beams_log2"], fields["half"], fields["width"], fields["segs"])
    if fields["words"] != size:
        raise TableError(0, TABLE_FORMAT, f"word count {fields['words']} against {size}")
    if len(words) < size:
        raise TableIncomplete(f"{len(words)} of {size} words")

    table_half = bool(fields["half"])
    table = empty_table(fields["beams_log2"], fields["first"], fields["width"], fields["segs"])
    stored_beams, channels = stored_shape(fields["beams_log2"], table_half, fields["width"])
    segs = fields["segs"]
    index = 1

    for beam in range(stored_beams):
        # Parameter words
        for channel in channels:
            word = words[index]
            tau0 = word & 0x1FFF
            unit = (word >> 16) & 0x7
            if tau0 > TAU_MAX:
                raise TableError(index, TABLE_FORMAT, f"initial delay {tau0}")
            if not 1 <= unit <= 4:
                raise TableError(index, TABLE_FORMAT, f"unit {unit}")
            table.tau0[beam, channel] = tau0
            table.unit[beam, channel] = unit
            table.direction[beam, channel] = (word >> 19) & 0x1
            table.weight[beam, channel] = (word >> 20) & 0xFFF
            table.start[beam, channel] = (word >> 32) & 0x3FFF
            index += 1

        # Boundary words
        previous = 0
        for seg in range(segs):
            word_index = index + seg // 4
            boundary = (words[word_index] >> (16 * (seg % 4))) & 0x3FFF
            if boundary <= previous:
                raise TableError(word_index, TABLE_FORMAT, f"boundary {seg} is {boundary} after {previous}")
            table.boundaries[beam, seg] = boundary
            previous = boundary
        index += (segs + 3) // 4

        # Code words
        for seg in range(segs):
            for part in range(2):
                word = words[index]
                for slot in range(32):
                    channel = 32 * part + slot
                    if channel not in channels:
                        continue
                    code = (word >> (2 * slot)) & 0x3
                    if code == 3:
                        raise TableError(index, TABLE_FORMAT, f"code 3 on segment {seg} channel {channel}")
                    table.codes[beam, seg, channel] = code
                index += 1

    crc = crc32_words(words[:index])
    if words[index] != crc:
        raise TableError(index, TABLE_CRC, f"CRC {words[index]:#x} against {crc:#010x}")

    if table_half:
        table = mirror(table)
    return table, table_half


def write_words(path, words):
    with open(path, "w") as handle:
        for word in words:
            handle.write(f"{int(word) & MASK64:016x}\n")


def read_words(path):
    with open(path) as handle:
        return [int(line.split()[0], 16) for line in handle if line.strip() and not line.startswith(("#", "//"))]
