# =============================================================================
# cpr_dd_payload.py : dedispersion engine packet samples and headers
# =============================================================================

import sys
from dataclasses import dataclass, field
from pathlib import Path

import numpy

sys.path.insert(0, str(Path(__file__).resolve().parent))
from cpr_packet import ones_sum, payload_word  # noqa: E402

MASK32 = 0xFFFFFFFF
LANES = 8
BEAT_BYTES = 32
NOISE_KEY = 0x5A5A5A5A
PAYLOAD_BEATS = {0: 8, 1: 16, 2: 32, 3: 32}
SIZE_LOG2 = {0: 3, 1: 4, 2: 5, 3: 5}

RUN_RESET = 0x00000102
LAYOUT_RESET = 0x00000301
RUN_ADDR = 0x004
LAYOUT_ADDR = 0x008

AMP_DEFAULT = 100
AMP_MAX = 32767
PULSE_LIMIT = 65535
SAMPLE_MIN = -32768
SAMPLE_MAX = 32767


# -----------------------------------------------------------------------------
# Samples
# -----------------------------------------------------------------------------
def part(value, amp):
    """16 random bits mapped onto -amp .. amp."""
    return ((value * (2 * amp + 1)) >> 16) - amp


def sample(seed, amp, j):
    """I and Q of payload word j before any pulse."""
    word = payload_word(seed, j)
    return part(word & 0xFFFF, amp), part(word >> 16, amp)


def beat_channel(beat, size_code, inputs_log2, channels_log2):
    """Channel index of payload beat b. A layout that the size does not allow
    takes a shift of 0."""
    shift = max(SIZE_LOG2[size_code] - inputs_log2 - channels_log2, 0)
    return (beat >> shift) & ((1 << channels_log2) - 1)


def beat_input(beat, size_code, inputs_log2):
    shift = max(SIZE_LOG2[size_code] - inputs_log2, 0)
    return beat >> shift


def clip16(value):
    return numpy.clip(value, SAMPLE_MIN, SAMPLE_MAX)


def payload_samples(seed, beats, amp=AMP_DEFAULT, pulse_mask=0, pulse=0, size_code=2,
                    inputs_log2=1, channels_log2=3):
    """I and Q of payload beats 0 .. beats - 1, int64 arrays of shape
    (beats, LANES)."""
    count = beats * LANES
    steps = numpy.arange(count, dtype=numpy.uint32) * numpy.uint32(0x85EBCA77)
    x = numpy.uint32((seed * 0x9E3779B1 + 0x165667B1) & MASK32) + steps
    x ^= x >> numpy.uint32(15)
    x *= numpy.uint32(0x2C1B3C6D)
    x ^= x >> numpy.uint32(12)
    x *= numpy.uint32(0x297A2D39)
    x ^= x >> numpy.uint32(15)
    words = x.astype(numpy.int64)
    i = (((words & 0xFFFF) * (2 * amp + 1)) >> 16) - amp
    q = (((words >> 16) * (2 * amp + 1)) >> 16) - amp
    i = i.reshape(beats, LANES)
    q = q.reshape(beats, LANES)
    if pulse_mask and pulse:
        for beat in range(beats):
            if pulse_mask >> beat_channel(beat, size_code, inputs_log2, channels_log2) & 1:
                i[beat] = clip16(i[beat] + pulse)
                q[beat] = clip16(q[beat] + pulse)
    return i, q


def payload_lanes(i, q):
    """32-bit lane words, I in bits 15:0 and Q in bits 31:16."""
    return ((i & 0xFFFF) | ((q & 0xFFFF) << 16)).astype(numpy.uint32)


# -----------------------------------------------------------------------------
# Header
# -----------------------------------------------------------------------------
def noise_byte(seed, k):
    return (payload_word(seed ^ NOISE_KEY, k // 4) >> (8 * (k % 4))) & 0xFF


def header_checksum(header):
    words = [(header[2 * i] << 8) | header[2 * i + 1] for i in range(16)]
    words[5] = 0
    return (~ones_sum(words)) & 0xFFFF


def checksum_ok(header):
    words = [(header[2 * i] << 8) | header[2 * i + 1] for i in range(16)]
    return ones_sum(words) == 0xFFFF


def header_bytes(packet):
    """Header beat as the source sends it, byte 0 first."""
    noise = [noise_byte(packet.seed, k) for k in range(BEAT_BYTES)]
    header = bytearray(noise)
    version = packet.version
    size = packet.size_code
    if packet.err == "version":
        version = (version + 1) & 0xFF
    if packet.err == "size":
        size = packet.err_args[0] if packet.err_args else (packet.size_code + 1) % 3
    header[0] = version
    header[1] = (noise[1] & 0xF0) | packet.source
    header[2] = (noise[2] & 0xC0) | packet.group
    header[3] = (noise[3] & 0xFC) | size
    header[4:8] = packet.seq.to_bytes(4, "big")
    header[8] = (noise[8] & 0xFE) | packet.fill
    check = header_checksum(header)
    if packet.err == "checksum":
        check ^= 0x0001
    header[10:12] = check.to_bytes(2, "big")
    return bytes(header)


# -----------------------------------------------------------------------------
# Packet command
# -----------------------------------------------------------------------------
@dataclass
class Packet:
    index: int
    time: int
    line: int
    source: int
    group: int
    seq: int
    seed: int
    size_code: int
    version: int
    inputs_log2: int
    channels_log2: int
    amp: int = AMP_DEFAULT
    pulse_mask: int = 0
    pulse: int = 0
    fill: int = 0
    err: str = ""
    err_args: list = field(default_factory=list)
    header_keep: int = -1
    pause_beat: int = -1
    pause_cycles: int = 0

    @property
    def payload_beats(self):
        return PAYLOAD_BEATS[self.size_code]

    @property
    def wire_beats(self):
        """Payload beats on the wire, after the header."""
        if self.err == "truncate":
            return self.err_args[0]
        if self.err == "oversize":
            return self.payload_beats + self.err_args[0]
        return self.payload_beats

    @property
    def map_index(self):
        return (self.source << 6) | self.group

    def header(self):
        return header_bytes(self)

    def samples(self, beats=None):
        """I and Q of the payload beats on the wire, or of the first beats."""
        return payload_samples(self.seed, self.wire_beats if beats is None else beats,
                               self.amp, self.pulse_mask, self.pulse, self.size_code,
                               self.inputs_log2, self.channels_log2)

    def keep(self, beat):
        """tkeep of payload beat b."""
        if self.err == "keep" and beat == self.err_args[0]:
            return MASK32 & ~self.err_args[1]
        return MASK32


ERR_ARGS = {"checksum": (0, 0), "version": (0, 0), "size": (0, 1), "truncate": (1, 1),
            "oversize": (1, 1), "keep": (2, 2)}


def number(text, low, high):
    value = int(text, 0)
    if not low <= value <= high:
        raise ValueError(f"'{text}' is outside {low} .. {high}")
    return value


def parse_packet(tokens, index, time, line, run, layout):
    """A pkt command from its words after the time, given RUN and LAYOUT as
    last written in file order."""
    fields = dict(amp=AMP_DEFAULT)
    seen = set()
    for token in tokens[1:]:
        key, _, value = token.partition("=")
        if key in seen:
            raise ValueError(f"field '{key}' given twice")
        seen.add(key)
        if key == "src":
            fields["source"] = number(value, 0, 15)
        elif key == "grp":
            fields["group"] = number(value, 0, 63)
        elif key == "seq":
            fields["seq"] = number(value, 0, MASK32)
        elif key == "seed":
            fields["seed"] = number(value, 0, MASK32)
        elif key == "amp":
            fields["amp"] = number(value, 0, AMP_MAX)
        elif key == "pulse":
            mask, _, level = value.partition(":")
            fields["pulse_mask"] = number(mask if mask.startswith("0x") else "0x" + mask, 0, 0xFF)
            fields["pulse"] = number(level, -PULSE_LIMIT, PULSE_LIMIT)
        elif key == "fill":
            fields["fill"] = number(value, 0, 1)
        elif key == "hkeep":
            fields["header_keep"] = number(value, 0, 31)
        elif key == "pause":
            beat, _, cycles = value.partition(":")
            fields["pause_beat"] = number(beat, 0, 1024)
            fields["pause_cycles"] = number(cycles, 1, 1_000_000)
        elif key == "err":
            parts = value.split(":")
            if parts[0] not in ERR_ARGS:
                raise ValueError(f"unknown error kind '{parts[0]}'")
            low, high = ERR_ARGS[parts[0]]
            if not low <= len(parts) - 1 <= high:
                raise ValueError(f"'{value}' has the wrong number of arguments")
            fields["err"] = parts[0]
            args = [number(parts[1], 0, 1024)] if len(parts) > 1 else []
            if parts[0] == "size" and args:
                args = [number(parts[1], 0, 3)]
            if parts[0] == "keep":
                args.append(number(parts[2] if parts[2].startswith("0x") else "0x" + parts[2],
                                   1, MASK32))
            fields["err_args"] = args
        else:
            raise ValueError(f"unknown packet field '{key}'")
    for key in ("source", "group", "seq", "seed"):
        if key not in fields:
            raise ValueError("pkt needs src, grp, seq and seed")
    packet = Packet(index=index, time=time, line=line, size_code=run & 3,
                    version=(run >> 8) & 0xFF, inputs_log2=layout & 7,
                    channels_log2=(layout >> 8) & 7, **fields)
    beats = packet.payload_beats
    if packet.err == "truncate" and packet.err_args[0] >= beats:
        raise ValueError(f"truncate:{packet.err_args[0]} needs more than that many payload beats")
    if packet.err == "oversize" and packet.err_args[0] == 0:
        raise ValueError("oversize:0")
    if packet.err == "keep" and packet.err_args[0] >= beats:
        raise ValueError(f"keep:{packet.err_args[0]} is past the payload")
    if packet.pause_beat >= beats:
        raise ValueError(f"pause:{packet.pause_beat} is past the payload")
    return packet


def merge(old, data, strobes):
    for byte in range(4):
        if strobes >> byte & 1:
            old = (old & ~(0xFF << 8 * byte)) | (data & (0xFF << 8 * byte))
    return old


def read_packets(path):
    """Every pkt command of a stimulus file in file order, with the RUN and
    LAYOUT that the testbench builds it with. Commands timed after end are
    returned as well, marked by the caller."""
    run, layout = RUN_RESET, LAYOUT_RESET
    packets = []
    for line_number, text in enumerate(Path(path).read_text().splitlines(), 1):
        tokens = text.split("#", 1)[0].split()
        if len(tokens) < 2:
            continue
        time = int(tokens[0][1:], 0)
        command = tokens[1]
        try:
            if command == "apb_write":
                address = int(tokens[2], 16) & 0xFFF
                data = int(tokens[3], 16)
                strobes = 0xF
                if len(tokens) > 4 and tokens[4].startswith("strb="):
                    strobes = int(tokens[4][5:], 16)
                if address == RUN_ADDR:
                    run = merge(run, data, strobes)
                elif address == LAYOUT_ADDR:
                    layout = merge(layout, data, strobes)
            elif command == "reset":
                run, layout = RUN_RESET, LAYOUT_RESET
            elif command == "pkt":
                packets.append(parse_packet(tokens[1:], len(packets), time, line_number, run,
                                            layout))
        except (ValueError, IndexError) as error:
            raise ValueError(f"{path} line {line_number}: {error}")
    return packets
