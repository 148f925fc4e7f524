# =============================================================================
# cpr_packet.py : packet bytes, checksum and file parsers
# =============================================================================

import re
import struct
import zlib
from dataclasses import dataclass, field

MASK32 = 0xFFFFFFFF
SIZE_BYTES = {0: 256, 1: 512, 2: 1024}
BEAT_BYTES = 32

# -----------------------------------------------------------------------------
# Serial arithmetic
# -----------------------------------------------------------------------------
def signed32(value):
    value &= MASK32
    return value - (1 << 32) if value & 0x80000000 else value


def unwrap(seq, reference):
    """Unbounded integer for a 32-bit sequence, nearest to reference."""
    return reference + signed32(seq - reference)


# -----------------------------------------------------------------------------
# Payload and header
# -----------------------------------------------------------------------------
def payload_word(seed, index):
    x = (seed * 0x9E3779B1 + index * 0x85EBCA77 + 0x165667B1) & MASK32
    x ^= x >> 15
    x = (x * 0x2C1B3C6D) & MASK32
    x ^= x >> 12
    x = (x * 0x297A2D39) & MASK32
    x ^= x >> 15
    return x


def payload_bytes(seed, size_code):
    # payload_word unrolled over j, which dominates the run time of the model
    count = SIZE_BYTES[size_code] // 4
    words = []
    x0 = (seed * 0x9E3779B1 + 0x165667B1) & MASK32
    for _ in range(count):
        x = x0 ^ (x0 >> 15)
        x = (x * 0x2C1B3C6D) & MASK32
        x ^= x >> 12
        x = (x * 0x297A2D39) & MASK32
        words.append(x ^ (x >> 15))
        x0 = (x0 + 0x85EBCA77) & MASK32
    return struct.pack(f"<{count}I", *words)


_crc_cache = {}


def payload_crc(seed, size_code):
    key = (seed, size_code)
    if key not in _crc_cache:
        _crc_cache[key] = zlib.crc32(payload_bytes(seed, size_code)) & MASK32
    return _crc_cache[key]


def precompute_crcs(keys):
    """Payload CRCs of many packets, in bulk when numpy is present."""
    keys = [key for key in set(keys) if key not in _crc_cache]
    try:
        import numpy
    except ImportError:
        numpy = None
    if numpy is None or len(keys) < 256:
        for key in keys:
            payload_crc(*key)
        return
    seeds_of_size = {}
    for seed, size_code in keys:
        seeds_of_size.setdefault(size_code, []).append(seed)
    for size_code, seeds in seeds_of_size.items():
        # payload_word over a block of packets at once, in wrapping uint32
        count = SIZE_BYTES[size_code] // 4
        steps = numpy.arange(count, dtype=numpy.uint32) * numpy.uint32(0x85EBCA77)
        for start in range(0, len(seeds), 4096):
            block = seeds[start:start + 4096]
            bases = numpy.array([seed & MASK32 for seed in block], dtype=numpy.uint32)
            x = (bases * numpy.uint32(0x9E3779B1) + numpy.uint32(0x165667B1))[:, None] + steps
            x ^= x >> 15
            x *= numpy.uint32(0x2C1B3C6D)
            x ^= x >> 12
            x *= numpy.uint32(0x297A2D39)
            x ^= x >> 15
            data = memoryview(x.astype("<u4", copy=False).tobytes())
            length = 4 * count
            for index, seed in enumerate(block):
                row = data[index * length:(index + 1) * length]
                _crc_cache[(seed, size_code)] = zlib.crc32(row) & MASK32


def fill_crc(size_code):
    return zlib.crc32(bytes(SIZE_BYTES[size_code])) & MASK32


def ones_sum(words):
    total = 0
    for word in words:
        total += word
        total = (total & 0xFFFF) + (total >> 16)
    return total


def header_words(header):
    return [(header[2 * i] << 8) | header[2 * i + 1] for i in range(16)]


def output_header(version, source, group, size_code, seq, user_flags, fill, dest, epoch):
    header = bytearray(32)
    header[0] = version & 0xFF
    header[1] = source & 0x0F
    header[2] = group & 0x3F
    header[3] = size_code & 0x3
    header[4:8] = (seq & MASK32).to_bytes(4, "big")
    header[8] = ((user_flags & 0x7F) << 1) | int(bool(fill))
    header[12:14] = (dest & 0xFFFF).to_bytes(2, "big")
    header[14:16] = (epoch & 0xFFFF).to_bytes(2, "big")
    words = header_words(header)
    words[5] = 0
    check = (~ones_sum(words)) & 0xFFFF
    header[10:12] = check.to_bytes(2, "big")
    return bytes(header)


HEADER_FIELDS = [
    ("version", 0, 1), ("source", 1, 1), ("group", 2, 1), ("size", 3, 1),
    ("sequence", 4, 4), ("flags", 8, 1), ("byte 9", 9, 1), ("checksum", 10, 2),
    ("destination", 12, 2), ("epoch", 14, 2), ("reserved", 16, 16),
]


def header_diff(expected, seen):
    parts = []
    for name, start, length in HEADER_FIELDS:
        a = expected[start:start + length]
        b = seen[start:start + length]
        if a != b:
            parts.append(f"{name} expected {a.hex()} seen {b.hex()}")
    return ", ".join(parts)


# -----------------------------------------------------------------------------
# Stimulus file
# -----------------------------------------------------------------------------
@dataclass
class Command:
    time: int
    kind: str
    args: list
    options: dict
    line: int
    text: str


@dataclass
class InputPacket:
    index: int
    port: int
    source: int
    group: int
    seq: int
    flags: int
    seed: int
    err: str
    err_arg: int
    time: int
    size_code: int
    version: int
    line: int
    # Reserved bits of header bytes 1 to 3 (byte 1 in bits 23:16)
    reserved: int = 0
    # tkeep bit cleared on the header beat
    header_keep: int = None
    # Filled from the observed log
    header_cycle: int = None
    last_cycle: int = None
    cut: bool = False
    # Filled by the model
    fate: dict = field(default_factory=dict)

    @property
    def header_fault(self):
        return self.err in ("checksum", "version", "size")

    @property
    def framing_fault(self):
        return self.err in ("truncate", "oversize", "keep") or self.header_keep is not None

    def crc(self):
        return payload_crc(self.seed, self.size_code)

    def name(self):
        return (f"packet {self.index} (line {self.line}, input {self.port}, src {self.source} "
                f"grp {self.group} seq {self.seq:#x})")


class StimulusError(Exception):
    pass


COMMAND_ARGS = {
    "apb_write": 2, "apb_read": 1, "pkt": 1, "pace": 2, "ready": 2,
    "reset": 1, "end": 0, "check_counters": 0,
}

ERR_KINDS = ("checksum", "version", "size", "truncate", "oversize", "keep", "fillbit")
ERR_WITH_ARG = {"truncate": 1024, "oversize": 1024, "keep": 1024}
PACKET_FIELDS = ("src", "grp", "seq", "flags", "seed", "err", "hkeep", "rsv")
RESERVED_MASK = 0xF0C0FC


def check_pace(mode):
    """pace full | rate:GBPS | gaps:PCT:SEED"""
    parts = mode.split(":")
    if parts == ["full"]:
        return True
    if parts[0] == "rate" and len(parts) == 2:
        return re.fullmatch(r"\d+(\.\d{0,3})?", parts[1]) is not None and float(parts[1]) > 0
    if parts[0] == "gaps" and len(parts) == 3:
        return parts[1].isdigit() and int(parts[1]) < 100 and parts[2] != ""
    return False


def check_ready(mode):
    """ready on | off | random:PCT:SEED | pattern:BITS"""
    parts = mode.split(":")
    if parts in (["on"], ["off"]):
        return True
    if parts[0] == "random" and len(parts) == 3:
        return parts[1].isdigit() and int(parts[1]) <= 100 and parts[2] != ""
    if parts[0] == "pattern" and len(parts) == 2:
        return re.fullmatch(r"[01]{1,32}", parts[1]) is not None
    return False


def parse_int(text):
    return int(text, 0)


def parse_stimulus(path):
    """Commands in file order, and the packets with the run size and version
    that the testbench uses to build them (last RUN write in file order)."""
    commands = []
    packets = []
    run_value = 0x0102
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            text = raw.split("#", 1)[0].strip()
            if not text:
                continue
            match = re.match(r"@(\d+)\s+(\S+)\s*(.*)$", text)
            if not match:
                raise StimulusError(f"line {number}: not a command: {raw.strip()}")
            time = int(match.group(1))
            kind = match.group(2)
            rest = match.group(3).split()
            if kind not in COMMAND_ARGS:
                raise StimulusError(f"line {number}: unknown command {kind}")
            args = [word for word in rest if "=" not in word]
            options = dict(word.split("=", 1) for word in rest if "=" in word)
            if len(args) != COMMAND_ARGS[kind]:
                raise StimulusError(f"line {number}: {kind} takes {COMMAND_ARGS[kind]} arguments")
            command = Command(time, kind, args, options, number, text)
            if kind == "pace" and not check_pace(args[1]):
                raise StimulusError(f"line {number}: bad pace {args[1]}")
            if kind == "ready" and not check_ready(args[1]):
                raise StimulusError(f"line {number}: bad ready mode {args[1]}")
            commands.append(command)
            if kind == "apb_write" and int(args[0], 16) == 0x004:
                strobe = int(options.get("strb", "f"), 16)
                data = int(args[1], 16)
                for byte in range(4):
                    if strobe >> byte & 1:
                        mask = 0xFF << (8 * byte)
                        run_value = (run_value & ~mask) | (data & mask)
            elif kind == "reset":
                run_value = 0x0102
            elif kind == "pkt":
                err, err_arg = None, 0
                if "err" in options:
                    err, _, arg = options["err"].partition(":")
                    if err not in ERR_KINDS:
                        raise StimulusError(f"line {number}: unknown err kind {err}")
                    if (err in ERR_WITH_ARG) != bool(arg):
                        raise StimulusError(f"line {number}: err={options['err']} has the wrong "
                                            "number of arguments")
                    err_arg = parse_int(arg) if arg else 0
                    if err_arg > ERR_WITH_ARG.get(err, 0):
                        raise StimulusError(f"line {number}: err={options['err']} out of range")
                for key in options:
                    if key not in PACKET_FIELDS:
                        raise StimulusError(f"line {number}: unknown packet field {key}=")
                for key in ("src", "grp", "seq", "flags", "seed"):
                    if key not in options:
                        raise StimulusError(f"line {number}: pkt without {key}=")
                header_keep = parse_int(options["hkeep"]) if "hkeep" in options else None
                if header_keep is not None and not 0 <= header_keep <= 31:
                    raise StimulusError(f"line {number}: hkeep={options['hkeep']} out of range")
                reserved = parse_int(options.get("rsv", "0"))
                if reserved & ~RESERVED_MASK:
                    raise StimulusError(f"line {number}: rsv={options['rsv']} sets bits outside "
                                        f"{RESERVED_MASK:06x}")
                size_code = run_value & 0x3
                if size_code == 3:
                    size_code = 2
                packet = InputPacket(
                    index=len(packets), port=int(args[0]), source=parse_int(options["src"]),
                    group=parse_int(options["grp"]), seq=parse_int(options["seq"]) & MASK32,
                    flags=parse_int(options["flags"]) & 0x7F, seed=parse_int(options["seed"]),
                    err=err, err_arg=err_arg, time=time, size_code=size_code,
                    version=(run_value >> 8) & 0xFF, line=number, reserved=reserved,
                    header_keep=header_keep)
                packets.append(packet)
                command.options["index"] = packet.index
    return commands, packets


# -----------------------------------------------------------------------------
# Observed log
# -----------------------------------------------------------------------------
@dataclass
class OutputPacket:
    port: int
    first: int
    last: int
    beats: int
    header: bytes
    crc: int
    line: int
    cut: bool = False   # ended by a reset before its last beat

    def __post_init__(self):
        # Header fields, read often by the model
        header = self.header
        self.seq = int.from_bytes(header[4:8], "big")
        self.fill = header[8] & 1
        self.user_flags = header[8] >> 1
        self.source = header[1] & 0x0F
        self.group = header[2] & 0x3F
        self.epoch = int.from_bytes(header[14:16], "big")
        self.dest = int.from_bytes(header[12:14], "big")

    def name(self):
        return (f"output {self.port} packet at cycle {self.first} (log line {self.line}, "
                f"src {self.source} grp {self.group} seq {self.seq:#x} epoch {self.epoch}"
                f"{' fill' if self.fill else ''})")


@dataclass
class ApbRecord:
    cycle: int
    write: bool
    address: int
    data: int
    error: int
    line: int


@dataclass
class ObservedLog:
    inputs: dict = field(default_factory=dict)
    outputs: list = field(default_factory=list)
    apb: list = field(default_factory=list)
    irq: list = field(default_factory=list)
    resets: list = field(default_factory=list)
    violations: list = field(default_factory=list)
    end: int = None
    unparsed: list = field(default_factory=list)


def parse_log(path):
    log = ObservedLog()
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            words = raw.split()
            if not words:
                continue
            try:
                kind = words[0]
                if kind == "in" and len(words) == 5:
                    port, index, header, last = map(int, words[1:])
                    if index in log.inputs:
                        log.unparsed.append((number, raw.rstrip(), "input packet logged twice"))
                    log.inputs[index] = (port, header, last, number)
                elif kind == "out" and len(words) == 7:
                    header = bytes.fromhex(words[5])
                    if len(header) != 32:
                        raise ValueError("header is not 32 bytes")
                    first, last, beats = int(words[2]), int(words[3]), int(words[4])
                    cut = last == -1
                    if cut:
                        last = first + beats - 1
                    log.outputs.append(OutputPacket(
                        int(words[1]), first, last, beats, header, int(words[6], 16), number, cut))
                elif kind == "apb" and len(words) == 6 and words[2] in ("W", "R"):
                    log.apb.append(ApbRecord(int(words[1]), words[2] == "W", int(words[3], 16),
                                             int(words[4], 16), int(words[5]), number))
                elif kind == "irq" and len(words) == 3:
                    log.irq.append((int(words[1]), int(words[2])))
                elif kind == "reset" and len(words) == 3:
                    log.resets.append((int(words[1]), int(words[2])))
                elif kind == "violation" and len(words) >= 2:
                    log.violations.append((number, raw.rstrip()))
                elif kind == "end" and len(words) == 2:
                    log.end = int(words[1])
                elif kind.startswith("#"):
                    continue
                else:
                    raise ValueError("unknown line")
            except ValueError as error:
                log.unparsed.append((number, raw.rstrip(), str(error)))
    return log
