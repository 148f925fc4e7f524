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


def _crc_job(key):
    return key, zlib.crc32(payload_bytes(*key)) & MASK32


def precompute_crcs(keys, workers=None):
    """Payload CRCs of many packets, in parallel when there are many."""
    keys = [key for key in set(keys) if key not in _crc_cache]
    if len(keys) < 4000:
        for key in keys:
            payload_crc(*key)
        return
    import multiprocessing
    with multiprocessing.Pool(workers) as pool:
        for key, value in pool.imap_unordered(_crc_job, keys, chunksize=512):
            _crc_cache[key] = value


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
        return self.err in ("truncate", "oversize", "keep")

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
                    err_arg = int(arg) if arg else 0
                for key in ("src", "grp", "seq", "flags", "seed"):
                    if key not in options:
                        raise StimulusError(f"line {number}: pkt without {key}=")
                size_code = run_value & 0x3
                if size_code == 3:
                    size_code = 2
                packet = InputPacket(
                    index=len(packets), port=int(args[0]), source=parse_int(options["src"]),
                    group=parse_int(options["grp"]), seq=parse_int(options["seq"]) & MASK32,
                    flags=parse_int(options["flags"]) & 0x7F, seed=parse_int(options["seed"]),
                    err=err, err_arg=err_arg, time=time, size_code=size_code,
                    version=(run_value >> 8) & 0xFF, line=number)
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

    @property
    def seq(self):
        return int.from_bytes(self.header[4:8], "big")

    @property
    def fill(self):
        return self.header[8] & 1

    @property
    def user_flags(self):
        return self.header[8] >> 1

    @property
    def source(self):
        return self.header[1] & 0x0F

    @property
    def group(self):
        return self.header[2] & 0x3F

    @property
    def epoch(self):
        return int.from_bytes(self.header[14:16], "big")

    @property
    def dest(self):
        return int.from_bytes(self.header[12:14], "big")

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
                    port, index, header, last = (int(w) for w in words[1:])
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
