# =============================================================================
# cpr_dd_files.py : dedispersion engine stimulus commands and observed log
# =============================================================================

from dataclasses import dataclass, field
from pathlib import Path


@dataclass
class ApbCommand:
    time: int
    write: bool
    address: int
    data: int
    strobe: int
    line: int


@dataclass
class Stimulus:
    apb: list = field(default_factory=list)
    ready: list = field(default_factory=list)     # (time, mode)
    resets: list = field(default_factory=list)
    end: int = None


def read_commands(path):
    """APB commands, candidate pacing and resets of a stimulus file."""
    stim = Stimulus()
    for number, text in enumerate(Path(path).read_text().splitlines(), 1):
        tokens = text.split("#", 1)[0].split()
        if len(tokens) < 2:
            continue
        if not tokens[0].startswith("@"):
            raise ValueError(f"{path} line {number}: not a command")
        time = int(tokens[0][1:], 0)
        kind = tokens[1]
        if kind == "apb_write":
            strobe = 0xF
            for token in tokens[4:]:
                if token.startswith("strb="):
                    strobe = int(token[5:], 16)
            stim.apb.append(ApbCommand(time, True, int(tokens[2], 16) & 0xFFF,
                                       int(tokens[3], 16), strobe, number))
        elif kind == "apb_read":
            stim.apb.append(ApbCommand(time, False, int(tokens[2], 16) & 0xFFF, 0, 0, number))
        elif kind == "ready":
            stim.ready.append((time, tokens[2]))
        elif kind == "reset":
            stim.resets.append((time, int(tokens[2], 0)))
        elif kind == "end":
            stim.end = time
    return stim


@dataclass
class ApbRecord:
    cycle: int
    write: bool
    address: int
    data: int
    error: int
    line: int
    strobe: int = 0xF
    dump: bool = False


@dataclass
class RecordSeen:
    cycle: int
    value: int
    line: int


@dataclass
class ObservedLog:
    inputs: dict = field(default_factory=dict)     # index: (header, last)
    waits: dict = field(default_factory=dict)      # index: [(beats, first, last, kind)]
    records: list = field(default_factory=list)
    apb: list = field(default_factory=list)
    irq: list = field(default_factory=list)
    resets: list = field(default_factory=list)
    violations: list = field(default_factory=list)
    dump: int = None
    end: int = None
    unparsed: list = field(default_factory=list)


def parse_log(path):
    log = ObservedLog()
    for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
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
            elif kind == "wait" and len(words) == 6 and words[5] in ("w", "g", "h"):
                index, beats, first, last = map(int, words[1:5])
                log.waits.setdefault(index, []).append((beats, first, last, words[5]))
            elif kind == "rec" and len(words) == 3 and len(words[2]) == 32:
                log.records.append(RecordSeen(int(words[1]), int(words[2], 16), number))
            elif kind == "apb" and len(words) == 6 and words[2] in ("W", "R"):
                log.apb.append(ApbRecord(int(words[1]), words[2] == "W", int(words[3], 16) & 0xFFF,
                                         int(words[4], 16), int(words[5]), number,
                                         dump=log.dump is not None))
            elif kind == "irq" and len(words) == 3:
                log.irq.append((int(words[1]), int(words[2])))
            elif kind == "reset" and len(words) == 3:
                log.resets.append((int(words[1]), int(words[2])))
            elif kind == "dump" and len(words) == 2:
                log.dump = int(words[1])
            elif kind == "violation" and len(words) >= 2:
                log.violations.append((number, raw.strip()))
            elif kind == "end" and len(words) == 2:
                log.end = int(words[1])
            else:
                raise ValueError("unknown line")
        except ValueError as error:
            log.unparsed.append((number, raw.strip(), str(error)))
    return log


def attach_strobes(stim, log):
    """Strobes of the logged APB writes, from the stimulus commands in order.
    Commands that a reset dropped have no log line and are passed over."""
    commands = stim.apb
    position = 0
    unmatched = []
    for record in log.apb:
        if record.dump:
            continue
        found = None
        for k in range(position, len(commands)):
            command = commands[k]
            if (command.write == record.write and command.address == record.address
                    and (not record.write or command.data == record.data)):
                found = k
                break
        if found is None:
            unmatched.append(record)
            continue
        record.strobe = commands[found].strobe
        position = found + 1
    return unmatched
