# Campobasso-PR

Campobasso-PR is a four-port 256-bit AXI4-Stream router for the station
beamformer of a low-frequency aperture array. It maps each packet by its source
and channel group to one of 64 reorder streams, holds it in a shared 256 KiB
buffer of IHP SG13G2 SRAM macros, and sends every stream out in sequence order
on the output that a 1,024-entry remap table names. Lost packets are replaced
by zero-filled packets flagged as fills. Software changes the table through an
APB4 slave, and a commit takes effect at a sequence boundary while traffic
flows. The block runs on one 64 MHz clock.

```
  s0..s3 --> cpr_ingress x4 --lookup--> cpr_remap <-- table, commit -- cpr_ctrl <-- APB4
               |      |                    | routes, G, epoch           |
               |      +--commit--> cpr_stream <--release-- cpr_egress x4 --> m0..m3
               | slot, write               |                  | read, free
               +-------------> cpr_buffer <-------------------+        irq <-- cpr_ctrl
```

## Features

- Four AXI4-Stream inputs and outputs, 256-bit beats, one beat per cycle per port.
- 32-byte header with a 16-bit ones'-complement checksum, checked on input and
  rewritten on output with destination node ID, fill flag and table epoch.
- Payloads of 256, 512 or 1,024 bytes, chosen per run.
- 64 reorder streams with 16-packet windows, serial-number compares across the
  2^32 wrap, late and duplicate packets dropped and counted.
- Hole timeout from 1 us to 1 ms, counted in microsecond ticks against a
  1,024-entry record of the station sequence.
- 1,024-entry remap table with active and shadow copies, committed at a
  sequence boundary under traffic, with per-stream attach, detach and move.
- Flush of one stream while the others run.
- 256 one-KiB slots striped over eight single-port banks, with a rotating
  port-to-bank schedule, per-stream and per-output caps and an admission bound.
- Output disable and stall detection, twelve saturating counters and one level
  interrupt.

## Documents

| Document | Contents |
|---|---|
| doc/interface.rst | Interface specification: ports, packet format, sequence rules, registers |
| doc/architecture.rst | Microarchitecture: units, interfaces, pipelines, RAMs, budgets |
| doc/design_review.rst | Design review findings, fixes and covering tests |
| doc/verification.rst | Verification plan, tests and cover points |
| doc/formal.rst | Formal proofs at the small size |
| sw/cpr_regs.h | Register header for software |
| tools/README.rst | Tool versions and the tool that runs each step |

## Build and test

Test command: `make ci`

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full-size, small-size, checker and macro builds |
| `make test` | Unit testbenches and top-level tests against the reference model |
| `make elab` | Synthesis elaboration check for latches, loops, undriven and multiply driven nets |
| `make coverage` | Line and branch coverage of the RTL in Verilator |
| `make formal` | SymbiYosys proofs at the small size |
| `make mutants` | Deliberate one-line RTL faults run against their tests |
| `make synth` | Full-size synthesis at the slow corner (outside CI) |
| `make model` | Murphi models of the stream protocol (outside CI, needs the Debian package rumur) |
| `make one TEST=name` | One test, for example `unit_stream` or `top_target3` |

`make ci` runs lint, test, elab, coverage, formal and mutants. The tools of
each step and their versions are listed in tools/README.rst. Top-level tests
run from a random two-state start of the design. A test that fails and is
listed in dv/tests/known_failures.txt is reported but does not fail the run;
the list is empty at present. A full `make ci` from a clean clone took 36
minutes on an 8-core machine, most of it in the target 4 run (about 13
minutes of simulation and 8 of comparison).

## Measured results

The figures below were measured by the make target named in each row, on the
committed design. Targets are the customer's figures.

| Item | Requirement | Measured | Make target |
|---|---|---|---|
| Target 1, load | 4 inputs at 10 Gb/s of 1,024-byte packets, displaced by up to 3, 20,000 packets per input, no drop or fill | 80,000 packets at 10.000 Gb/s per input, 0 drops, 0 fills | `make test` (target1) |
| Target 2, latency | 32 cycles or fewer, last input beat to first output beat | 24 cycles worst case at 256, 512 and 1,024 bytes | `make test` (target2_256, target2_512, target2_1024) |
| Target 3, fill | decision no earlier than T and within 128 cycles after it | at T = 1, 100 and 1,000 us, no fill before T, arrivals before T held and after T + 128 cycles late; first fill beat at an idle output 33 to 97 cycles after T | `make test` (target3) |
| Target 4, commits | 1,000 random commits and 200 flushes under target 1 load, nothing misrouted, duplicated or unaccounted | 1,001 commits armed (117 late, 55 refused), 200 flushes, 0 misrouted, duplicated or unaccounted; longest commit 7,984 cycles at the 1,000-cycle polling resolution; 5,309 commits per simulated second | `make test` (target4) |
| Stalled output | one output not ready for 50,000 cycles while the others carry target 1 | 0 drops and 0 fills on the other outputs | `make test` (corner_stall) |
| Tests | every test passes | 39 passed, 0 failed (3 unit, 36 top-level) | `make test` |
| Clock | 64 MHz at the slow corner | met by the synthesis estimate, 0.05 ns slack at 15.625 ns (synthesis spends spare time on area) | `make synth` |
| Size | | 374,367 cells, 69,996 registers, 15.24 mm2 including 36 SRAM macros (32 x 1P_1024x64, 3 x 1P_1024x32, 1 x 2P_1024x16) | `make synth` |
| Coverage | 90% of RTL lines and branches | 99.5% of lines (1,476 of 1,483) and 97.7% of branches (3,408 of 3,489), checkers and testbenches excluded, from every test but the full-length target1 and target4 runs | `make coverage` |
| Formal | proofs at 2 ports, 4 streams, windows of 4, 8 slots | 3 passed (free list unbounded, two covers), 1 known failure (stream k-induction undecided) | `make formal` |
| Mutants | 30 one-line faults, at most 2 waived | 28 killed, 2 waived as equivalent | `make mutants` |
| Protocol models | clean | both Murphi models clean, 2,585,812 and 110,824 states | `make model` |

Layout (`make pnr`), equivalence of a netlist and gate-level simulation were
not run; the pnr target is not built yet.

## Known issues

Each line is a failing or unbuilt item, a missed budget or a weakness found
by a probe or by reasoning, with its reason.

1. The k-induction of the stream properties (formal/known_failures.txt) does not decide within its 400 s limit, so release order, drops and epochs of cpr_stream are checked by simulation and its bound checker only.
2. Formal proofs do not cover the fill of a hole within its timeout plus a bound, the whole buffer with its write and read stages, or the remap, ingress, egress and control units (see Campobasso-PR Formal Proofs).
3. Layout, netlist equivalence and gate-level simulation have not been run, so timing and area are synthesis estimates.
4. The ingress takes 6 cycles from last beat to commit at full-rate input behind a packet that waits for its slot, against a unit budget of 4. Target 2 still measures 24 cycles.
5. The egress takes up to 15 cycles from pick to first output beat when the buffer read waits the longest for its bank, against a unit budget of 14.
6. An ingress also lowers tready when four packets are open in it, which only runs of very short malformed packets reach. The interface specification (section 3.2) names only a full staging FIFO.
7. After a release token or a truncated packet the next packet of that input waits up to 7 cycles for its bank, and two such packets in a row can fill the write staging and lower tready for a few cycles.
8. After a 50,000-cycle stall at the reset caps, the streams of the stalled output keep losing packets to the output cap for about 100,000 cycles, because a no-slot drop does not move the force point and each hole waits its timeout (review_r5_stall).
9. Mutants M04 and M06 are waived as equivalent (dv/mutants/waivers.txt). No test measures throughput at a nearly full output FIFO.
10. The testbench's sources never lower tvalid in mid-packet, put a tkeep fault only on payload beats and keep the reserved bits of header bytes 1 to 3 at zero, and no check shows that output tvalid does not depend on tready.
11. The top-level compare does not check OUTPUT_STALL or the output stall cause, checks the discarded counter as a range where no later packet of the stream follows, and leaves counter saturation to the control unit test.
12. A flush whose event meets the arming of a commit that attaches its stream completes at once with the old NE as flush point, where the specification gives B. Nothing is flushed either way.
13. The Murphi protocol model is cut down to fit five minutes (Campobasso-PR Interface Specification, section 20.3).
14. The restructured ingress checksum is shown equal to the original by 4 million simulated vectors, not by a proof.
15. The random start of the simulator (two-state mode) is a trial feature of its present release.
16. The unit testbenches run at full size only. The small build is linted, elaborated and used by the formal proofs.
17. Limits of the specification (section 19): a board that drifts ahead one slice at a time still drags G, a flush of a detaching stream with B far ahead sends B - NE fills, and the first three headers after a pause longer than J are sequence errors.
