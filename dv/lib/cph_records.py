from dataclasses import dataclass, field

REC_DUMP = 1
REC_MEAS = 2
REC_ACQ = 3
REC_MARK = 4

RECORD_BYTES = 64
MASK32 = (1 << 32) - 1


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


@dataclass
class Record:
    rtype: int
    chan: int
    flags: int
    seq: int
    word: int
    beats: list = field(repr=False, default_factory=list)

    @property
    def rx_time(self):
        return self.beats[1]


@dataclass
class DumpRecord:
    chan: int
    flags: int
    epoch: int
    rx_time: int
    sums: list

    @property
    def applied(self):
        return bool(self.flags & 1)

    @property
    def loop(self):
        return bool(self.flags & 2)

    @property
    def slew(self):
        return bool(self.flags & 4)

    @property
    def first(self):
        return bool(self.flags & 8)

    @property
    def lost(self):
        return bool(self.flags & 16)


@dataclass
class MeasRecord:
    chan: int
    flags: int
    epoch: int
    rx_time: int
    chip: int
    code_frac: int
    carr_cycles: int
    carr_phase: int
    code_fcw: int
    carr_fcw: int
    loop_status: int
    tic_index: int


@dataclass
class TicRecord:
    tic_index: int
    rx_time: int
    pps: bool
    count: int
    residual: int
    mask: int
    skipped: int
    flags: int


@dataclass
class EdgeRecord:
    mark_index: int
    rx_time: int
    cycle: int
    lost: int


@dataclass
class AcqRecord:
    bin_index: int
    bins: int
    capture_start: int
    peak_bin: int
    peak: int
    second_bin: int
    second: int
    bin_fcw: int
    mean: int
    g2_init: int
    flags: int


def split_header(beat0):
    return (beat0 & 0xF, (beat0 >> 4) & 0x3F, (beat0 >> 10) & 0x3F, (beat0 >> 16) & 0xFFFF,
            beat0 >> 32)


def parse(raw):
    """Record from 64 bytes of ring memory, beat 0 at the lowest address."""
    beats = [int.from_bytes(raw[8 * k:8 * k + 8], "little") for k in range(8)]
    rtype, chan, flags, seq, word = split_header(beats[0])
    return Record(rtype, chan, flags, seq, word, beats)


def decode(record):
    beats = record.beats
    if record.rtype == REC_DUMP:
        sums = [[signed(beats[2 + k] & MASK32, 32), signed(beats[2 + k] >> 32, 32)] for k in range(6)]
        return DumpRecord(record.chan, record.flags, record.word, beats[1], sums)
    if record.rtype == REC_MEAS:
        return MeasRecord(record.chan, record.flags, record.word, beats[1],
                          (beats[2] >> 32) & 0xFFFFF, beats[2] & MASK32,
                          signed(beats[3] >> 32, 32), beats[3] & MASK32,
                          beats[4] >> 32, beats[4] & MASK32, beats[5] & MASK32, beats[6] & MASK32)
    if record.rtype == REC_MARK and record.flags & 1:
        return TicRecord(record.word, beats[1], bool((beats[2] >> 40) & 1), (beats[2] >> 32) & 0xFF,
                         signed(beats[2] & MASK32, 32), beats[3] & ((1 << 36) - 1), beats[4],
                         record.flags)
    if record.rtype == REC_MARK:
        return EdgeRecord(record.word, beats[1], beats[2] & 0xFF, beats[3])
    if record.rtype == REC_ACQ:
        return AcqRecord(record.word & 0xFFFF, record.word >> 16, beats[1], (beats[2] >> 32) & 0xFFFF,
                         beats[2] & MASK32, (beats[3] >> 32) & 0xFFFF, beats[3] & MASK32,
                         beats[4] >> 32, beats[4] & MASK32, beats[5] & 0x3FF, record.flags)
    raise ValueError(f"unknown record type {record.rtype} in header {beats[0]:#018x}")


def expected_dump(dump, lost=False):
    """DumpRecord that the model's dump should produce."""
    return DumpRecord(dump.chan, dump.flags | (16 if lost else 0), dump.epoch & MASK32, dump.sample,
                      [list(pair) for pair in dump.sums])


def expected_meas(snap, tic_index, loop_status=0, status_flags=0):
    flags = int(snap.slewing) | int(snap.loop_mode) << 1 | status_flags
    return MeasRecord(snap.chan, flags, snap.epoch & MASK32, snap.sample, snap.chip, snap.code_frac,
                      snap.carr_cycles, snap.carr_phase, snap.code_fcw, snap.carr_fcw & MASK32,
                      loop_status, tic_index)


def encode(rtype, chan, flags, seq, word, beats):
    """64 bytes of a record with the given header fields and beats 1 to 7."""
    beat0 = (rtype & 0xF) | (chan & 0x3F) << 4 | (flags & 0x3F) << 10 | (seq & 0xFFFF) << 16 | (
        word & MASK32) << 32
    words = [beat0] + list(beats)
    return b"".join((w & ((1 << 64) - 1)).to_bytes(8, "little") for w in words)


def encode_dump(dump, seq=0):
    beats = [dump.sample] + [(s[1] & MASK32) << 32 | (s[0] & MASK32) for s in dump.sums]
    return encode(REC_DUMP, dump.chan, dump.flags, seq, dump.epoch, beats)


def encode_meas(snap, tic_index, seq=0, loop_status=0):
    beats = [snap.sample, (snap.chip & 0xFFFFF) << 32 | snap.code_frac,
             (snap.carr_cycles & MASK32) << 32 | snap.carr_phase,
             (snap.code_fcw & MASK32) << 32 | (snap.carr_fcw & MASK32), loop_status, tic_index, 0]
    flags = int(snap.slewing) | int(snap.loop_mode) << 1
    return encode(REC_MEAS, snap.chan, flags, seq, snap.epoch, beats)
