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
- Clock gates on every register enable of eight or more bits, so wide data
  registers are clocked only when they load.

This is release 1.0 of the block.

## Documents

| Document | Contents |
|---|---|
| doc/interface.rst | Interface specification: ports, packet format, sequence rules, registers |
| doc/architecture.rst | Microarchitecture: units, interfaces, pipelines, FIFO depths, power, layout |
| doc/design_review.rst | Design review findings, fixes and covering tests |
| doc/verification.rst | Verification plan: reference model, scoreboard, tests and cover points |
| doc/formal.rst | Formal proofs at the small size |
| dv/tb/README.rst | Top-level testbench, stimulus commands and observed log |
| dv/gls/README.rst | Gate-level simulation of the netlist |
| sw/cpr_regs.h | Register header for software |
| tools/README.rst | Tool versions and the tool that runs each step |

## Build and test

Test command: `make ci`

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full-size, small-size, checker and macro builds |
| `make test` | Unit testbenches and top-level tests against the reference model and the scoreboard |
| `make elab` | Synthesis elaboration check for latches, loops, undriven and multiply driven nets |
| `make coverage` | Line and branch coverage of the RTL in Verilator |
| `make formal` | SymbiYosys proofs at the small size |
| `make mutants` | Deliberate one-line RTL faults run against their tests |
| `make synth` | Full-size synthesis at the slow corner with clock gating, figures per unit (outside CI) |
| `make pnr` | Synthesis, then placement and routing of the whole block by the OpenROAD flow for IHP SG13G2, and the report check (outside CI) |
| `make eq` | Equivalence of the synthesized netlist, or of `EQ_NETLIST` with `EQ_HINTS`, with the RTL (outside CI) |
| `make gls` | One top-level test (`GLS_TEST`, smoke by default) on the synthesized netlist from unknown values (outside CI) |
| `make model` | Murphi models of the stream protocol (outside CI, needs the Debian package rumur) |
| `make one TEST=name` | One test, for example `unit_stream` or `top_target3` |

`make ci` runs lint and elab, then test, coverage, formal and mutants side by
side on one make job server (`JOBS`, the number of processors by default),
with the longest tests started first. The tools of each step and their
versions are listed in tools/README.rst. Top-level tests run from a random
two-state start of the design. A test that fails and is listed in
dv/tests/known_failures.txt with its reason is reported but does not fail the
run. The reference model uses NumPy for payload checksums when it is
installed, and runs without it.

The duration of a full run from a clean clone was measured as below. The
8-core run shared the machine with one other single-threaded job.

| Machine | Command | Wall time |
|---|---|---|
| 8 cores | `.ci/run` (`make ci`, JOBS=8) | 17 minutes (exit 0, 86 minutes of processor time) |
| 2 cores | `taskset -c 0,1 .ci/run` (`make ci`, JOBS=2) | 42 minutes (exit 0, 83 minutes of processor time) |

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
| Output throughput | a beat in every ready cycle while a packet has waited 16 cycles (Interface Specification, section 3.3) | 0 lost cycles at 256, 512 and 1,024 bytes with tready low one cycle in three and one in 32 | `make test` (throughput) |
| Tests | every test passes | 42 passed, 0 failed, 1 known failure (review_r5_stall_gaps); 3 unit and 40 top-level tests | `make test` |
| Coverage | 90% of RTL lines and branches | 99.5% of lines (1,482 of 1,489) and 97.9% of branches (3,426 of 3,499), checkers and testbenches excluded, from every test but the full-length target1 and target4 runs | `make coverage` |
| Formal | proofs at 2 ports, 4 streams, windows of 4, 8 slots | 10 passed, 0 failed: free list unbounded (k-induction); core slot conservation bounded to 19 cycles, consecutive output to 26, late and duplicate drops to 24, epoch atomicity to 21, fill decision within T x TICK + 8 cycles of t_due to 20, stream unit to 10; three cover runs reach their cover points (Campobasso-PR Formal Proofs, section 2) | `make formal` |
| Mutants | 30 one-line faults, at most 2 waived | 28 killed, 2 waived (M04 and M06, neither proven equivalent) | `make mutants` |
| Clock, synthesis | 64 MHz at the slow corner | met by the synthesis estimate, 0.02 ns slack at 15.625 ns | `make synth` |
| Size, synthesis | | 264,424 cells, 70,049 registers (64,094 of them behind 8,264 clock gates), 14.42 mm2 including 36 SRAM macros (32 x 1P_1024x64, 3 x 1P_1024x32, 1 x 2P_1024x16) | `make synth` |
| Layout | every net routed, no router DRC violation, no negative setup or hold slack at the slow and fast corners at 64 MHz | whole block: 0 unrouted nets, 0 router DRC violations; setup slack +0.695 ns slow and +4.110 ns fast, hold slack +0.261 ns slow and +0.125 ns fast | `make pnr` |
| Layout size | | 343,447 standard cells and 36 SRAM macros on a 4,740 x 4,740 um die, 68.9% utilisation, 6.18 mm2 of cells and 9.02 mm2 of macros | `make pnr` |
| Power | | 71.6 mW at the slow corner (47.7 internal, 23.3 switching, 0.58 leakage) and 113.0 mW at the fast corner, at the flow's default activity | `make pnr` |
| Equivalence | routed netlist equal to the RTL | synthesized and routed netlists proved equal to the RTL (SRAM macros compared at their pins) | `make eq` |
| Gate-level | the netlist passes a top-level test and leaves reset with every control output known from X | smoke, target2_256, truncated_slot and output_disable pass on the synthesized netlist, smoke on the routed one, with every control output known after reset | `make gls` |
| Protocol models | clean | both Murphi models clean, 2,585,812 and 110,824 states | `make model` |

Synthesis keeps the units as modules, and the figures per unit are listed
below (`make synth`).

| Unit | Cells | Registers | Gated registers | Clock gates | Area (mm2) |
|---|---|---|---|---|---|
| cpr_ingress x4 | 47,317 | 19,500 | 18,920 | 2,468 | 1.276 |
| cpr_remap | 18,521 | 5,203 | 4,060 | 544 | 0.664 |
| cpr_stream | 46,457 | 6,073 | 4,446 | 558 | 0.983 |
| cpr_buffer (32 SRAM macros) | 65,767 | 16,599 | 15,230 | 1,966 | 9.780 |
| cpr_egress x4 | 81,885 | 22,120 | 21,308 | 2,708 | 1.656 |
| cpr_ctrl | 3,478 | 554 | 130 | 20 | 0.054 |
| top level | 999 | 0 | 0 | 0 | 0.008 |
| Total | 264,424 | 70,049 | 64,094 | 8,264 | 14.42 |

The whole block was laid out at full size, so no reduced size or unit was
laid out on its own. The layout's DRC and LVS in KLayout were not run, and
the power figures carry no simulated activity.

## Known issues

Each line is a failing or unbuilt item, a missed budget or a weakness found
by a probe or by reasoning, with its reason.

1. The expected list is not predicted for the full target4 run, because the model's slot bound does not settle there: once the commit windows widen late in the run, each packet that may lose its slot leaves a hole that raises the counts of later requests, and every round flags more packets (Campobasso-PR Verification Plan, section 4). target4 is checked by the scoreboard alone, and target4_short runs the same scenario with 60 commits against its predicted list.
2. review_r5_stall_gaps fails and is listed in dv/tests/known_failures.txt. With mid-packet gaps on the inputs, 13 packets of the stalled output are dropped as late or overrun in the last fifth of the run after the 50,000-cycle stall, where the exactly paced review_r5_stall recovers. Whether each drop is due by the specification's timeout has not been analysed.
3. The predicted list is wide where slot pressure decides the outcome: open entries are 15,710 of 16,000 in load_256_full, 927 of 960 in admission, 2,197 of 3,074 in malformed_mix, 821 of 2,502 in flush_meets_arm, 3,214 of 14,464 in corner_stall and 4,376 of 19,200 in each stall recovery run. The scoreboard checks accounting, order and counters in these tests as well.
4. Every formal proof above one unit is bounded (Campobasso-PR Formal Proofs, sections 7 and 8). Slot conservation at 19 cycles does not reach a release that carries a slot or the reads and frees after it, the drop proof at 24 cycles reaches the release of the tagged packet but not its output, the order proof at 26 cycles does not reach a second header at an output, epoch atomicity at 21 cycles checks only headers after the first re-base, and the fill bound is proved for the earliest t_due at TICK 2 and T 1 only, without the first fill beat at the wire.
5. No unbounded proof above the free list: abc pdr on core slot conservation and the k-induction of the stream unit did not decide, so release order, fill identity and release epochs of cpr_stream are checked by simulation and the bound checkers.
6. The core harnesses start with every stream attached and the table fixed, or with ingress, buffer and control cut, so attach, detach, move and re-base under traffic are left to simulation. sby fails to convert an abc trace of the epoch harness, so a counterexample there would show as an error without a trace.
7. The layout has 321 maximum-capacitance violations, all on SRAM data outputs (worst 0.18 pF against the macro's 0.06 pF limit), because the macro placer puts some macro outputs far from their registers. They are outside the pass criteria of make pnr and are reported by its report script.
8. Input ports drive deep logic through hold buffers, because their delays are given against the ideal clock while the clock tree takes about 3 ns. The worst setup path starts at an input (+0.695 ns at the slow corner), and fast-corner hold slack (+0.125 ns) is below the flow's 0.2 ns repair margin.
9. KLayout DRC and LVS of the merged GDS were not run, so the layout is checked by the router's DRC and by equivalence of the routed netlist only.
10. The equivalence check compares the SRAM macros at their pins. A planted fault deep in a counter was still undecided after about 14 minutes, so how deep a fault it finds within its budget is not characterised.
11. The kit's Liberty marks the clock gate cell sg13g2_lgcp_1 as don't-use, so synthesis names it explicitly and the layout keeps it.
12. Mutants M04 and M06 are waived without a proof (dv/mutants/waivers.txt). M04 is not equivalent: it changes the order in which streams of one output leave under some tready patterns, which the specification leaves free, and costs no output cycle. An equivalence run for M06 on the small core did not finish.
13. No top-level test meets a flush and a commit arm in the same cycle, because the APB master completes one command before the next. The stream unit test flush_meets_arm covers that cycle.
14. OUTPUT_STALL and the stall cause are checked only where the ports decide them, and OUTPUT_STALL may lag the condition by up to 8 cycles in the check. Counter saturation is left to the control unit test.
15. The ingress takes 6 cycles from last beat to commit at full-rate input behind a packet that waits for its slot, against a unit budget of 4, and the egress up to 15 cycles from pick to first output beat, against 14. Target 2 still measures 24 cycles.
16. After a release token or a truncated packet the next packet of that input waits up to 7 cycles for its bank, and two such packets in a row can fill the write staging and lower tready for a few cycles.
17. After a 50,000-cycle stall at the reset caps, the streams of the stalled output keep losing packets to the output cap for about 100,000 cycles, because a no-slot drop does not move the force point and each hole waits its timeout (review_r5_stall).
18. The self-test of the tready independence check (a loopback model with a combinational path) was run once and is not kept in the repository.
19. The Murphi protocol model is cut down to fit five minutes (Campobasso-PR Interface Specification, section 20.3).
20. The restructured ingress checksum is shown equal to the original by 4 million simulated vectors, not by a proof.
21. The random start of the simulator (two-state mode) is a trial feature of its present release.
22. The unit testbenches run at full size only. The small build is linted, elaborated and used by the formal proofs.
23. Limits of the specification (section 19): a board that drifts ahead one slice at a time still drags G, a flush of a detaching stream with B far ahead sends B - NE fills, and the first three headers after a pause longer than J are sequence errors.
