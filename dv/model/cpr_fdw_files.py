# =============================================================================
# cpr_fdw_files.py : weighting engine stimulus, log and packet bytes
# =============================================================================

import re
import sys
from dataclasses import dataclass, field
from pathlib import Path

import numpy

sys.path.insert(0, str(Path(__file__).resolve().parent))

from cpr_packet import ones_sum, payload_word  # noqa: E402

MASK32 = 0xFFFFFFFF
RUN_RESET = 0x0102
PAYLOAD_BEATS = {0: 8, 1: 16, 2: 32}
NOISE_KEY = 0x5A5A5A5A


class StimulusError(Exception):
    pass


# -----------------------------------------------------------------------------
# Stimulus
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
class Packet:
    index: int
    source: int
    group: int
    seq: int
    seed: int
    flags: int
    amp: int
    err: str
    err_args: tuple
    header_keep: int
    pause: tuple
    time: int
    run: int
    line: int

    @property
    def size_code(self):
        return self.run & 3

    @property
    def version(self):
        return (self.run >> 8) & 0xFF

    def name(self):
        return (f"packet {self.index} (stimulus line {self.line}, src {self.source} "
                f"grp {self.group} seq {self.seq:#010x})")


ERR_ARITY = {"checksum": 0, "version": 0, "size": 0, "truncate": 1, "oversize": 1, "keep": 2}
PACKET_KEYS = {"src", "grp", "seq", "seed", "flags", "amp", "err", "hkeep", "pause"}


def parse_number(text):
    return int(text, 0)


def parse_hex(text):
    return int(text, 16)


def check_pace(mode):
    parts = mode.split(":")
    if parts == ["full"]:
        return True
    if parts[0] == "rate" and len(parts) == 2:
        return re.fullmatch(r"\d+(\.\d+)?", parts[1]) is not None and float(parts[1]) > 0
    if parts[0] == "gaps" and len(parts) == 3:
        return parts[1].isdigit() and int(parts[1]) < 100 and re.fullmatch(r"(0x)?[0-9a-fA-F]+", parts[2])
    return False


def check_ready(mode):
    parts = mode.split(":")
    if parts in (["on"], ["off"]):
        return True
    if parts[0] == "random" and len(parts) == 3:
        return parts[1].isdigit() and int(parts[1]) <= 100 and parts[2] != ""
    if parts[0] == "pattern" and len(parts) == 2:
        return re.fullmatch(r"[01]+", parts[1]) is not None
    return False


def parse_packet(options, number):
    for key in options:
        if key not in PACKET_KEYS:
            raise StimulusError(f"line {number}: unknown packet field {key}=")
    for key in ("src", "grp", "seq", "seed"):
        if key not in options:
            raise StimulusError(f"line {number}: pkt without {key}=")
    err, err_args = None, ()
    if "err" in options:
        parts = options["err"].split(":")
        err = parts[0]
        if err not in ERR_ARITY or len(parts) - 1 != ERR_ARITY[err]:
            raise StimulusError(f"line {number}: bad err={options['err']}")
        if err == "keep":
            err_args = (parse_number(parts[1]), parse_hex(parts[2]) & MASK32)
        elif parts[1:]:
            err_args = (parse_number(parts[1]),)
    amp = parse_number(options.get("amp", "0"))
    if amp and not 1 <= amp <= 16:
        raise StimulusError(f"line {number}: amp= out of range")
    header_keep = parse_number(options["hkeep"]) if "hkeep" in options else None
    if header_keep is not None and not 0 <= header_keep <= 31:
        raise StimulusError(f"line {number}: hkeep= out of range")
    flags = parse_number(options["flags"]) & 0xFF if "flags" in options else None
    pause = None
    if "pause" in options:
        parts = options["pause"].split(":")
        if len(parts) != 2:
            raise StimulusError(f"line {number}: bad pause={options['pause']}")
        pause = (parse_number(parts[0]), parse_number(parts[1]))
        if pause[1] < 1:
            raise StimulusError(f"line {number}: pause of no cycles")
    return dict(pause=pause, source=parse_number(options["src"]) & 0xF, group=parse_number(options["grp"]) & 0x3F,
                seq=parse_number(options["seq"]) & MASK32, seed=parse_number(options["seed"]) & MASK32,
                flags=flags, amp=amp, err=err, err_args=err_args, header_keep=header_keep)


def parse_stimulus(path):
    commands = []
    packets = []
    run = RUN_RESET
    seen_end = False
    last_time = {}
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            text = raw.split("#", 1)[0].strip()
            if not text:
                continue
            if seen_end:
                raise StimulusError(f"line {number}: command after end")
            match = re.fullmatch(r"@(\d+)\s+(\S+)\s*(.*)", text)
            if not match:
                raise StimulusError(f"line {number}: not a command: {raw.strip()}")
            time, kind = int(match.group(1)), match.group(2)
            words = match.group(3).split()
            args = [word for word in words if "=" not in word]
            options = dict(word.split("=", 1) for word in words if "=" in word)
            arity = {"pkt": 0, "apb_write": 2, "apb_read": 1, "pace": 1, "ready": 1,
                     "reset": 1, "end": 0, "deposit": 2}
            if kind not in arity:
                raise StimulusError(f"line {number}: unknown command {kind}")
            if len(args) != arity[kind]:
                raise StimulusError(f"line {number}: {kind} takes {arity[kind]} arguments")
            if kind not in ("pkt", "apb_write") and options:
                raise StimulusError(f"line {number}: {kind} takes no fields")
            if kind == "apb_write" and set(options) - {"strb"}:
                raise StimulusError(f"line {number}: apb_write takes only strb=")
            bus = {"pkt": "in", "apb_write": "apb", "apb_read": "apb"}.get(kind, kind)
            if time < last_time.get(bus, 0):
                raise StimulusError(f"line {number}: time goes back on its bus")
            last_time[bus] = time
            command = Command(time, kind, args, options, number, text)
            try:
                if kind == "pace" and not check_pace(args[0]):
                    raise StimulusError(f"line {number}: bad pace {args[0]}")
                if kind == "ready" and not check_ready(args[0]):
                    raise StimulusError(f"line {number}: bad ready {args[0]}")
                if kind in ("apb_write", "apb_read"):
                    command.address = parse_hex(args[0]) & 0xFFF
                    command.data = parse_hex(args[1]) & MASK32 if kind == "apb_write" else 0
                    command.strobe = parse_hex(options.get("strb", "f")) & 0xF
                if kind == "deposit" and not (0 <= parse_number(args[0]) < 10
                                              and 0 <= parse_number(args[1]) <= MASK32):
                    raise StimulusError(f"line {number}: bad deposit")
                if kind == "reset":
                    command.cycles = parse_number(args[0])
                    if command.cycles < 1:
                        raise StimulusError(f"line {number}: reset of no cycles")
                    run = RUN_RESET
                if kind == "apb_write" and command.address == 0x004:
                    for byte in range(4):
                        if command.strobe >> byte & 1:
                            mask = 0xFF << (8 * byte)
                            run = (run & ~mask) | (command.data & mask)
                if kind == "pkt":
                    fields = parse_packet(options, number)
                    if run & 3 == 3:
                        raise StimulusError(f"line {number}: packet built with size code 3")
                    packet = Packet(index=len(packets), time=time, run=run & 0xFF03, line=number,
                                    **fields)
                    command.packet = packet
                    packets.append(packet)
            except ValueError as error:
                raise StimulusError(f"line {number}: {error}")
            commands.append(command)
            if kind == "end":
                seen_end = True
    if not seen_end:
        raise StimulusError("no end command")
    return commands, packets


# -----------------------------------------------------------------------------
# Packet bytes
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


def input_header(packet):
    """Header bytes as the source sends them."""
    noise = [noise_byte(packet.seed, k) for k in range(32)]
    header = bytearray(noise)
    version = packet.version
    size = packet.size_code
    if packet.err == "version":
        version = (version + 1) & 0xFF
    if packet.err == "size":
        size = (size + 1) % 3
    header[0] = version
    header[1] = (noise[1] & 0xF0) | packet.source
    header[2] = (noise[2] & 0xC0) | packet.group
    header[3] = (noise[3] & 0xFC) | size
    header[4:8] = packet.seq.to_bytes(4, "big")
    if packet.flags is not None:
        header[8] = packet.flags
    check = header_checksum(header)
    if packet.err == "checksum":
        check ^= 0x0001
    header[10:12] = check.to_bytes(2, "big")
    return bytes(header)


def payload_words(seed, count, amp=0):
    """payload_word(seed, j) for j < count, numpy uint32, amp applied."""
    steps = numpy.arange(count, dtype=numpy.uint32) * numpy.uint32(0x85EBCA77)
    x = numpy.uint32((seed * 0x9E3779B1 + 0x165667B1) & MASK32) + steps
    x ^= x >> numpy.uint32(15)
    x *= numpy.uint32(0x2C1B3C6D)
    x ^= x >> numpy.uint32(12)
    x *= numpy.uint32(0x297A2D39)
    x ^= x >> numpy.uint32(15)
    if amp:
        words = x.astype(numpy.int64)
        mask = (1 << amp) - 1
        sign = 1 << (amp - 1)
        i = (((words & mask) ^ sign) - sign) & 0xFFFF
        q = ((((words >> 16) & mask) ^ sign) - sign) & 0xFFFF
        x = (i | (q << 16)).astype(numpy.uint32)
    return x


def keep_mask_words(mask):
    """Per-lane word masks for a 32-bit tkeep."""
    lanes = []
    for lane in range(8):
        word = 0
        for byte in range(4):
            if mask >> (4 * lane + byte) & 1:
                word |= 0xFF << (8 * byte)
        lanes.append(word)
    return numpy.array(lanes, dtype=numpy.uint32)


@dataclass
class EngineView:
    """What the engine takes from one input packet."""
    header: bytes
    header_ok: bool
    faulty: bool
    words: numpy.ndarray
    beats_sent: int


def engine_view(packet, run):
    """Header and P payload beats as the engine must take them, given RUN at
    the header. Bytes with tkeep low are zero, missing beats are zero."""
    header = bytearray(input_header(packet))
    faulty = False
    if packet.header_keep is not None:
        header[packet.header_keep] = 0
        faulty = True
    version_ok = header[0] == (run >> 8) & 0xFF
    size_ok = (header[3] & 3) == (run & 3) and run & 3 != 3
    header_ok = checksum_ok(header) and version_ok and size_ok
    beats = PAYLOAD_BEATS.get(run & 3, 32)
    sent = PAYLOAD_BEATS[packet.size_code]
    words = numpy.zeros((beats, 8), dtype=numpy.uint32)
    available = payload_words(packet.seed, 8 * sent, packet.amp).reshape(sent, 8)
    if packet.err == "truncate":
        sent = min(sent, packet.err_args[0])
    elif packet.err == "oversize" and packet.err_args[0] > 0:
        faulty = True
    usable = min(sent, beats)
    words[:usable] = available[:usable]
    if packet.err == "truncate" and sent < beats:
        faulty = True
    if packet.err == "keep":
        beat, mask = packet.err_args
        keep = MASK32 & ~mask
        if beat < usable and keep != MASK32:
            words[beat] &= keep_mask_words(keep)
            faulty = True
    return EngineView(bytes(header), header_ok, faulty, words, sent)


# -----------------------------------------------------------------------------
# Observed log
# -----------------------------------------------------------------------------
@dataclass
class OutputRecord:
    first: int
    last: int
    beats: int
    header: bytes
    crc: int
    line: int
    payload: bytes = None

    @property
    def cut(self):
        return self.last == -1

    @property
    def seq(self):
        return int.from_bytes(self.header[4:8], "big")

    @property
    def epoch(self):
        return int.from_bytes(self.header[16:18], "big")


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
    waits: dict = field(default_factory=dict)      # packet: [(beats, first, last, kind)]
    output_gaps: dict = field(default_factory=dict)
    holds: list = field(default_factory=list)
    deposits: list = field(default_factory=list)   # (cycle, counter, value)
    end: int = None
    unparsed: list = field(default_factory=list)


def parse_log(path):
    log = ObservedLog()
    payloads = {}
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            words = raw.split()
            if not words:
                continue
            kind = words[0]
            try:
                if kind == "in" and len(words) == 4:
                    index, header, last = map(int, words[1:])
                    if index in log.inputs:
                        raise ValueError("input packet logged twice")
                    log.inputs[index] = (header, last)
                elif kind == "out" and len(words) == 6:
                    header = bytes.fromhex(words[4])
                    if len(header) != 32 or len(words[5]) != 8:
                        raise ValueError("bad header or CRC")
                    log.outputs.append(OutputRecord(int(words[1]), int(words[2]), int(words[3]),
                                                    header, int(words[5], 16), number))
                elif kind == "wait" and len(words) == 6 and words[5] in ("w", "g", "h"):
                    index, beats, first, last = map(int, words[1:5])
                    log.waits.setdefault(index, []).append((beats, first, last, words[5]))
                elif kind == "outgap" and len(words) == 3:
                    log.output_gaps[int(words[1])] = int(words[2])
                elif kind == "deposit" and len(words) == 4:
                    log.deposits.append((int(words[1]), int(words[2]), int(words[3], 16)))
                elif kind == "hold" and len(words) == 3:
                    log.holds.append((int(words[1]), int(words[2])))
                elif kind == "payload" and len(words) in (2, 3):
                    payloads[int(words[1])] = bytes.fromhex(words[2] if len(words) == 3 else "")
                elif kind == "apb" and len(words) == 6 and words[2] in ("W", "R"):
                    log.apb.append(ApbRecord(int(words[1]), words[2] == "W", int(words[3], 16),
                                             int(words[4], 16), int(words[5]), number))
                elif kind == "irq" and len(words) == 3 and words[2] in ("0", "1"):
                    log.irq.append((int(words[1]), int(words[2])))
                elif kind == "reset" and len(words) == 3:
                    log.resets.append((int(words[1]), int(words[2])))
                elif kind == "violation" and len(words) >= 2:
                    log.violations.append((number, raw.rstrip()))
                elif kind == "end" and len(words) == 2:
                    log.end = int(words[1])
                else:
                    raise ValueError("unknown line")
            except ValueError as error:
                log.unparsed.append((number, raw.rstrip(), str(error)))
    for record in log.outputs:
        record.payload = payloads.pop(record.first, None)
    for first in payloads:
        log.unparsed.append((0, f"payload {first}", "no output packet at that cycle"))
    for runs in log.waits.values():
        runs.sort(key=lambda run: run[1])
    log.irq.sort()
    log.resets.sort()
    return log
