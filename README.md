# Campobasso-PR

Campobasso-PR holds two blocks for the station beamformer of a low-frequency
aperture array, each usable alone and each on one 64 MHz clock in IHP SG13G2:
a four-port stream router and a fractional-delay and phase-weighting engine.

The router (cpr_top) is a four-port 256-bit AXI4-Stream router. It maps each
packet by its source and channel group to one of 64 reorder streams, holds it
in a shared 256 KiB buffer of IHP SG13G2 SRAM macros, and sends every stream
out in sequence order on the output that a 1,024-entry remap table names. Lost
packets are replaced by zero-filled packets flagged as fills. Software changes
the table through an APB4 slave, and a commit takes effect at a sequence
boundary while traffic flows.

```
  s0..s3 --> cpr_ingress x4 --lookup--> cpr_remap <-- table, commit -- cpr_ctrl <-- APB4
               |      |                    | routes, G, epoch           |
               |      +--commit--> cpr_stream <--release-- cpr_egress x4 --> m0..m3
               | slot, write               |                  | read, free
               +-------------> cpr_buffer <-------------------+        irq <-- cpr_ctrl
```

The weighting engine (cpr_fdw_top) takes packets in the router's output
format on one 256-bit AXI4-Stream input, multiplies every complex sample by a
per-antenna weight that holds a delay, a phase offset and a gain, and sends
the packet out on one 256-bit AXI4-Stream output. The delay of each antenna
follows a linear model in the time slice, so software loads a model now and
then and the engine tracks it. The context map and the antenna model are
committed at a sequence boundary as the router's table is.

```
  s --> cpr_fdw_ingress --lookup--> cpr_fdw_tables <-- access, commit -- cpr_fdw_ctrl <-- APB4
          |        | descriptor        | model entry                          |
          |        +----------> cpr_fdw_phase --> cpr_fdw_rotor               +--> irq
          | data FIFO                                  | weight FIFO
          +--------------> cpr_fdw_lanes <-------------+
                                 |
                            cpr_fdw_egress --> m
```

## Features

### Router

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
- A packet refused a slot is still classified by its stream, so its overrun
  moves the force point and a stalled output catches up.

This is release 1.0 of the router with the changes above.

### Weighting engine

- One AXI4-Stream input and output, 256-bit beats, one beat per cycle in and
  out with back-to-back packets of every size and layout.
- The router's 32-byte header, checked on input and rewritten on output with a
  weighted flag, the weight epoch and a new checksum.
- Payloads of A antennas by C channels by T time samples (T at least 8), eight
  16-bit complex samples per beat.
- Delay tau0 + tau1 (n - n0) per antenna over the serial sequence difference,
  in units of 2^-52 s, saturated at about 1.95 ms with a range error.
- Phase theta + frac(f tau) with f = F0 + c DF in units of 2^-10 Hz, a
  quarter-wave table with first-order correction, and 18-bit weights within 2
  LSB of exact evaluation.
- Output y = x w scaled by 2^-SHIFT with rounding half to even and 16-bit
  saturation, every step bit-exact to the specification.
- Context map of 1,024 entries and antenna model of 256 entries, active and
  shadow copies in SRAM macros, commits, late and re-base commits, retirement
  by lag or idle time, stale packets dropped, copy-back of written entries.
- Framing repair (truncated, oversized, partial tkeep), sequence error,
  unmapped and stale drops, ten saturating counters and one level interrupt.

## Documents

| Document | Contents |
|---|---|
| doc/interface.rst | Router interface specification: ports, packet format, sequence rules, registers |
| doc/architecture.rst | Router microarchitecture: units, interfaces, pipelines, FIFO depths, power, layout |
| doc/design_review.rst | Router design review findings, fixes and covering tests |
| doc/verification.rst | Router verification plan: reference model, scoreboard, tests and cover points |
| doc/formal.rst | Formal proofs of the router at the small size |
| dv/tb/README.rst | Router top-level testbench, stimulus commands and observed log |
| dv/gls/README.rst | Gate-level simulation and activity recording of the router netlist |
| sw/cpr_regs.h | Router register header for software |
| doc/fdw_interface.rst | Engine interface specification: ports, arithmetic, tables, commits, registers |
| doc/fdw_architecture.rst | Engine microarchitecture: pipelines, latencies, stores, timing |
| doc/fdw_design_review.rst | Engine design review findings, fixes and covering tests |
| doc/fdw_verification.rst | Engine verification plan: reference model, tests, accuracy, cover points |
| dv/tb/fdw_tb.rst | Engine top-level testbench, stimulus commands and observed log |
| sw/cpr_fdw_regs.h | Engine register header for software |
| tools/README.rst | Tool versions and the tool that runs each step |

## Build and test

Test command: `make ci`

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every build of both blocks (full size, small size, checkers, macros) |
| `make test` | Unit testbenches and top-level tests of both blocks against their reference models |
| `make elab` | Synthesis elaboration check of both blocks for latches, loops, undriven and multiply driven nets |
| `make coverage` | Line and branch coverage of the RTL of both blocks in Verilator |
| `make formal` | SymbiYosys proofs at the small size |
| `make mutants` | Deliberate one-line RTL faults of both blocks run against their tests |
| `make synth` | Full-size synthesis of the router at the slow corner with clock gating, figures per unit (outside CI) |
| `make synth-fdw` | Synthesis of the engine at the slow corner, figures per unit (outside CI) |
| `make power` | Power of the routed router from simulated activity of a target 1 window and an idle window (outside CI) |
| `make pnr` | Synthesis, then placement and routing of the whole block by the OpenROAD flow for IHP SG13G2, and the report check (outside CI) |
| `make eq` | Equivalence of the synthesized netlist, or of `EQ_NETLIST` with `EQ_HINTS`, with the RTL (outside CI) |
| `make gls` | One top-level test (`GLS_TEST`, smoke by default) on the synthesized netlist from unknown values (outside CI) |
| `make model` | Murphi models of the stream protocol (outside CI, needs the Debian package rumur) |
| `make one TEST=name` | One test, for example `unit_stream`, `top_target3` or `fdw_smoke` |
| `make fdw-lint`, `fdw-elab`, `fdw-test`, `fdw-coverage` | The engine's share of the targets above |

`make ci` runs lint, elab, test, coverage, formal and mutants side by side on
one make job server (`JOBS`, the number of processors by default), with the
longest tests started first and the proofs and mutants at a lower scheduling
priority. The tools of each step and their
versions are listed in tools/README.rst. Top-level tests run from a random
two-state start of the design. A test that fails and is listed in
dv/tests/known_failures.txt with its reason is reported but does not fail the
run. The router's reference model uses NumPy for payload checksums when it is
installed, and runs without it. The engine's reference model needs NumPy, and
.ci/run installs it when it is missing.

The duration of a full run from a clean clone was measured as below, with
the machine otherwise idle.

| Machine | Command | Wall time |
|---|---|---|
| 8 cores | `.ci/run` (`make ci`, JOBS=8) | 29.5 minutes (exit 0) |
| 2 cores | `taskset -c 0,1 .ci/run` (`make ci`, JOBS=2) | not measured for this version |

## Measured results

The figures below were measured by the make target named in each row, on the
committed design. Targets are the customer's figures.

### Router

| Item | Requirement | Measured | Make target |
|---|---|---|---|
| Target 1, load | 4 inputs at 10 Gb/s of 1,024-byte packets, displaced by up to 3, 20,000 packets per input, no drop or fill | 80,000 packets at 10.000 Gb/s per input, 0 drops, 0 fills | `make test` (target1) |
| Target 2, latency | 32 cycles or fewer, last input beat to first output beat | 24 cycles worst case at 256, 512 and 1,024 bytes | `make test` (target2_256, target2_512, target2_1024) |
| Target 3, fill | decision no earlier than T and within 128 cycles after it | at T = 1, 100 and 1,000 us, no fill before T, arrivals before T held and after T + 128 cycles late; first fill beat at an idle output 33 to 97 cycles after T | `make test` (target3) |
| Target 4, commits | 1,000 random commits and 200 flushes under target 1 load, nothing misrouted, duplicated or unaccounted | 1,001 commits armed (117 late, 55 refused), 200 flushes, 0 misrouted, duplicated or unaccounted; longest commit 7,984 cycles at the 1,000-cycle polling resolution; 5,309 commits per simulated second | `make test` (target4) |
| Stalled output | one output not ready for 50,000 cycles while the others carry target 1 | 0 drops and 0 fills on the other outputs | `make test` (corner_stall, review_r5_stall, review_r5_stall_gaps) |
| Recovery after the stall | the stalled output back to no drops (Interface Specification, section 7.4) | last drop 92,201 cycles after the output was ready again (review_r5_stall), 112,855 with mid-packet input gaps (review_r5_stall_gaps) and 166,477 at an output cap of 64 (corner_stall); drops stopped in all three, every drop classified against the specification's rules | `make test` |
| Output throughput | a beat in every ready cycle while a packet has waited 16 cycles (Interface Specification, section 3.3) | 0 lost cycles at 256, 512 and 1,024 bytes with tready low one cycle in three and one in 32 | `make test` (throughput) |
| Tests | every test passes | 69 passed, 0 failed, no known failures: the router's 3 unit and 40 top-level tests, and the engine's 24 top-level tests, weight path unit test and accuracy test | `make test` |
| Coverage | 90% of RTL lines and branches | 99.5% of lines (1,495 of 1,502) and 97.8% of branches (3,480 of 3,557), checkers and testbenches excluded, from every test but the full-length target1 and target4 runs | `make coverage` |
| Formal | proofs at 2 ports, 4 streams, windows of 4, 8 slots | 16 passed, 0 failed, 1 known failure (stream_prove, the k-induction of cpr_stream, undecided at its 400 s limit): free list unbounded (k-induction); core slot conservation bounded to 18 cycles, late and duplicate drops to 20, consecutive output to 27, epoch atomicity to 21 and across a move to 22, fill bound to 27, stream unit to 10; reach and cover runs show the first fill beat at the output, a header after a move and two consecutive headers of the watched stream inside the proved depths; two-beat payloads at the small build (Campobasso-PR Formal Proofs, section 2) | `make formal` |
| Mutants | 30 one-line faults, at most 2 waived | 28 killed, 2 waived (M04 and M06, neither proven equivalent) | `make mutants` |
| Clock, synthesis | 64 MHz at the slow corner | met by the synthesis estimate, 0.07 ns slack at 15.625 ns | `make synth` |
| Size, synthesis | | 264,879 cells, 70,054 registers (64,115 of them behind 8,267 clock gates), 14.42 mm2 including 36 SRAM macros (32 x 1P_1024x64, 3 x 1P_1024x32, 1 x 2P_1024x16) | `make synth` |
| Layout | every net routed, no router DRC violation, no negative setup or hold slack at the slow and fast corners at 64 MHz, and no slew, capacitance or fanout limit violation | whole block: 0 unrouted nets, 0 router DRC violations; setup slack +1.613 ns slow and +4.329 ns fast, hold slack +0.265 ns slow and +0.091 ns fast; 0 max slew, 0 max capacitance and 0 max fanout violations at each corner | `make pnr` |
| Layout size | | 334,584 standard cells and 36 SRAM macros on a 4,740 x 4,740 um die, 68.2% utilisation, 6.02 mm2 of cells and 9.02 mm2 of macros | `make pnr` |
| Power under load | | 146.7 mW at the slow corner (100.8 internal, 45.2 switching, 0.61 leakage) and 242.1 mW at the fast corner, from 4,096 cycles of target 1 on the routed netlist | `make power` |
| Power at idle | | 34.1 mW at the slow corner and 54.2 mW at the fast corner with clocks running and no traffic, from the same window of an idle run | `make power` |
| Equivalence | routed netlist equal to the RTL | synthesized and routed netlists proved equal to the RTL (SRAM macros compared at their pins) | `make eq` |
| Gate-level | the netlist passes a top-level test and leaves reset with every control output known from X | smoke passes on the routed netlist with every control output known after reset | `make gls` |
| Protocol models | clean | both Murphi models clean, 2,585,812 and 110,824 states, run before the no-slot commit was added and not run since | `make model` |

Synthesis keeps the units as modules, and the figures per unit are listed
below (`make synth`, and `make power` for the power columns, in mW).

| Unit | Cells | Registers | Gated registers | Clock gates | Area (mm2) | Load, slow | Idle, slow | Load, fast | Idle, fast |
|---|---|---|---|---|---|---|---|---|---|
| cpr_ingress x4 | 47,404 | 19,504 | 18,920 | 2,468 | 1.277 | 11.49 | 2.83 | 17.57 | 4.16 |
| cpr_remap | 18,630 | 5,203 | 4,060 | 544 | 0.665 | 1.82 | 1.75 | 2.70 | 2.59 |
| cpr_stream | 46,469 | 6,074 | 4,446 | 558 | 0.984 | 2.61 | 2.28 | 3.93 | 3.41 |
| cpr_buffer (32 SRAM macros) | 65,975 | 16,599 | 15,230 | 1,966 | 9.780 | 90.42 | 3.53 | 152.88 | 4.94 |
| cpr_egress x4 | 81,950 | 22,120 | 21,308 | 2,708 | 1.657 | 12.98 | 3.28 | 19.88 | 4.80 |
| cpr_ctrl | 3,470 | 554 | 151 | 23 | 0.054 | 0.46 | 0.46 | 0.69 | 0.69 |
| top level and clock tree | 981 | 0 | 0 | 0 | 0.008 | 26.86 | 19.97 | 44.48 | 33.62 |
| Total | 264,879 | 70,054 | 64,115 | 8,267 | 14.42 | 146.65 | 34.09 | 242.14 | 54.22 |

The whole block was laid out at full size, so no reduced size or unit was
laid out on its own. The layout passed make pnr on the committed router RTL
after two failed attempts (routing congestion, then 47 slew and capacitance
violations in the macro channels).

### Weighting engine

| Item | Requirement | Measured | Make target |
|---|---|---|---|
| Throughput | one beat per cycle in and out with back-to-back packets of every size and layout and the output ready | 0 lost input cycles and 0 lost output cycles within back-to-back bursts of every size and legal layout; the first packet of a burst sends its header up to 13 cycles before its first payload beat while the weight path fills | `make test` (fdw_throughput) |
| Load | 20,000 packets of 1,024 bytes at 10 Gb/s with random gaps and tready patterns, nothing lost, every sample exact | 20,000 packets at 10.000 Gb/s, 20,000 exact, 0 lost, with mid-packet tvalid gaps and spells of random tready | `make test` (fdw_load) |
| Latency | header beat in to header beat out within 32 cycles at an idle output | 11 cycles at 256, 512 and 1,024 bytes | `make test` (fdw_latency) |
| Arithmetic | output bit-exact, weight within 2 LSB of its 18-bit parts | every output packet of every test equal to the reference model; worst errors against exact evaluation over 40,000 random models and 24,576 table corners: delay 2.212e-16 s (bound 2^-52 s), phase 2.365e-7 turn (bound 2.387e-7), weight 1.52 LSB (bound 2) | `make test` (fdw_accuracy, unit_fdw_weight) |
| Commits | 1,000 random commits under the load, every packet weighted and tagged by the epoch of its sequence, stale packets dropped and counted, none lost or repeated | 1,001 commits accepted, 1,001 epochs seen at the output, 1,001 stale drops counted, 26,819 of 26,819 packets exact | `make test` (fdw_commits) |
| Tests | every test passes | 24 top-level tests, the weight path unit test and the accuracy test pass, counted in the router's Tests row | `make test` |
| Coverage | 90% of RTL lines and branches | 99.6% of lines (794 of 797) and 98.1% of branches (627 of 639), the generated quarter-wave table and the shared RAM wrapper excluded | `make coverage` (fdw-coverage) |
| Mutants | 30 one-line faults, at most 2 waived | 31 rows: 28 killed, M51 proved equivalent by eqy, 2 waived (M42 and M43); M44 left the table because it does not build | `make mutants` |
| Clock, synthesis | 64 MHz at the slow corner | met by the synthesis estimate, 0.31 ns slack at 15.625 ns | `make synth-fdw` |
| Size, synthesis | | 127,340 cells, 17,178 registers (16,966 of them behind 2,182 clock gates), 3.01 mm2 including 8 SRAM macros (2 x 1P_1024x64, 6 x 1P_256x64) | `make synth-fdw` |

The engine's figures per unit are listed below (`make synth-fdw`).

| Unit | Cells | Registers | Gated registers | Clock gates | Area (mm2) |
|---|---|---|---|---|---|
| cpr_fdw_ingress | 19,836 | 9,806 | 9,760 | 1,245 | 0.606 |
| cpr_fdw_tables (8 SRAM macros) | 16,328 | 2,013 | 1,945 | 250 | 1.315 |
| cpr_fdw_phase | 12,903 | 824 | 799 | 105 | 0.159 |
| cpr_fdw_rotor | 23,084 | 1,503 | 1,463 | 201 | 0.269 |
| cpr_fdw_lanes | 49,151 | 1,823 | 1,815 | 229 | 0.555 |
| cpr_fdw_egress | 2,416 | 516 | 514 | 66 | 0.044 |
| cpr_fdw_ctrl | 3,517 | 693 | 670 | 86 | 0.063 |
| top level | 105 | 0 | 0 | 0 | 0.001 |
| Total | 127,340 | 17,178 | 16,966 | 2,182 | 3.01 |

The engine has not been laid out, proved equal to its netlist or simulated at
gate level, and it has no formal proofs yet (see the known issues).

## Known issues

Each line is a failing or unbuilt item, a missed budget or a weakness found
by a probe or by reasoning, with its reason.

### Router

1. The expected list is not predicted for the full target4 run, because the model's slot bound does not settle there: once the commit windows widen late in the run, each packet that may lose its slot leaves a hole that raises the counts of later requests, and every round flags more packets (Campobasso-PR Verification Plan, section 4). target4 is checked by the scoreboard alone, and target4_short runs the same scenario with 60 commits against its predicted list.
2. Recovery behind a stalled output has no bound under target 1's load. The bound of the Interface Specification, section 7.4 (68,997 cycles after a 50,000-cycle stall) needs every packet after a stream's last overrun to get a slot, which takes 224 slots at the stalled output beside about 192 at the others, more than the 256 of the buffer. A position refused a slot stays a hole until its timeout or until the force point passes it, and at LAG 4 with T = 100 us (the reset values) the stalled output did not recover within 276,000 cycles and lost 38% of its packets (runs of the review_r5_stall scenario outside the test list). The tests recover at LAG 8: last drop 92,201, 112,855 and 166,477 cycles after ready. Filling a refused position as soon as its stream reaches it recovered within the bound in a trial, but it fills a position before its timeout and is not built.
3. The recovery bound's check in the stall tests never runs, because no test has caps and a load for which the bound applies. The recovery checks assume that a release runs at most 3 packets and 40 cycles ahead of its header, a figure of the microarchitecture rather than of the specification.
4. The predicted list is wide where slot pressure decides the outcome: open entries are 15,710 of 16,000 in load_256_full, 927 of 960 in admission, 2,197 of 3,074 in malformed_mix, 821 of 2,502 in flush_meets_arm, 3,214 of 14,464 in corner_stall and 4,376 of 19,200 in each stall recovery run, and every drop after a stall. The scoreboard checks accounting, order and counters in these tests as well.
5. Two of the five core properties do not reach their events inside the proved depth (Campobasso-PR Formal Proofs, section 2): slot conservation is proved to 18 cycles and a full slot lap is not reached by cycle 21, and late and duplicate packets never emitted is proved to 20 cycles while the tagged packet reaches the output at cycle 24. Consecutive output (27 cycles), epoch atomicity across a move (22 cycles, from an abstracted start) and the fill bound (27 cycles) reach theirs. The core proofs use two-beat payloads of the small build.
6. stream_prove, the k-induction of cpr_stream, does not decide at its 400 s limit and is listed in formal/known_failures.txt. The best figure is abc pdr proving 97 of 347 assertions in 900 s. There is no unbounded proof above the free list.
7. The proofs have wall-clock limits (2,400 s for the epoch harness, 2,500 s for any proof). core_move took 1,195 s in make ci on 8 cores and reached the former limit of 1,400 s at depth 20 on a machine loaded well beyond make ci's own jobs, so on a 2-core machine a limit may be reached where the 8-core run passes.
8. Fast-corner hold slack is +0.091 ns, at an SRAM data input of the station record in cpr_stream, 0.109 ns short of the flow's 0.2 ns repair margin (make pnr).
9. KLayout DRC of the merged GDS ran only on a 400 x 400 um window at an SRAM pin edge. Its markers are all at the window border, in cells that the window cuts, or off-grid Metal1 pins inside the SRAM macro's own layout. A run of the whole block did not get past the density rules in 12 minutes. LVS was not run.
10. The power runs start from unknown values, and 2,285 nets under load and 121,918 at idle never toggle to a known value. They are counted as static.
11. The layout constraints take the port delays from the clock pin of the register that drives irq, and fail when irq is not driven by exactly one register.
12. The equivalence check compares the SRAM macros at their pins. A planted fault deep in a counter was still undecided after about 14 minutes, so how deep a fault it finds within its budget is not characterised.
13. The kit's Liberty marks the clock gate cell sg13g2_lgcp_1 as don't-use, so synthesis names it explicitly and the layout keeps it.
14. Mutants M04 and M06 are waived without a proof (dv/mutants/waivers.txt). M04 is not equivalent: it changes the order in which streams of one output leave under some tready patterns, which the specification leaves free, and costs no output cycle. An equivalence run for M06 on the small core did not finish.
15. No top-level test meets a flush and a commit arm in the same cycle, because the APB master completes one command before the next. The stream unit test flush_meets_arm covers that cycle.
16. OUTPUT_STALL and the stall cause are checked only where the ports decide them, and OUTPUT_STALL may lag the condition by up to 8 cycles in the check. Counter saturation is left to the control unit test.
17. The ingress takes 6 cycles from last beat to commit at full-rate input behind a packet that waits for its slot, against a unit budget of 4, and the egress up to 15 cycles from pick to first output beat, against 14. Target 2 still measures 24 cycles.
18. After a release token or a truncated packet the next packet of that input waits up to 7 cycles for its bank, and two such packets in a row can fill the write staging and lower tready for a few cycles.
19. The self-test of the tready independence check (a loopback model with a combinational path) was run once and is not kept in the repository.
20. The Murphi protocol models are cut down to fit five minutes (Campobasso-PR Interface Specification, section 20.3), and they were not rerun after the no-slot commit was added, because rumur is not installed on this machine.
21. The restructured ingress checksum is shown equal to the original by 4 million simulated vectors, not by a proof.
22. The random start of the simulator (two-state mode) is a trial feature of its present release.
23. The unit testbenches run at full size only. The small build is linted, elaborated and used by the formal proofs.
24. Limits of the specification (section 19): a board that drifts ahead one slice at a time still drags G, a flush of a detaching stream with B far ahead sends B - NE fills, and the first three headers after a pause longer than J are sequence errors.

### Weighting engine

1. The engine has no formal proofs. Epoch atomicity with a packet stalled across a retirement, beat conservation and the latency bound at a small build are not written, and the engine's share of make formal is empty.
2. The engine has not been laid out, proved equal to its netlist or simulated at gate level. It is synthesized and timed at the slow corner only (make synth-fdw, 0.31 ns of slack by the synthesis estimate).
3. The commit and copy-back protocol of the engine has no Murphi model.
4. The input must complete every packet that it starts (Weighting Engine Interface Specification, section 7.4). A packet whose input stops in mid-payload stays in flight and holds the swap of a commit until it ends or the engine is reset. No watchdog is built.
5. The reference model bounds when a packet's last beat has left from the performance figures of the specification (36 + P cycles after its last input beat), not from a rule of it. To stay inside that bound, fdw_load and fdw_commits drive random tready in spells of 400 and 200 cycles between ready spells.
6. Not checked by any test: an event and a write clear of its cause or counter in one cycle, counter saturation, the tready rule for truncated packets (section 3.2), and a re-base on the edge of a lookup that retires the commit. The edge at which busy clears cannot be placed from the stimulus, so a command on exactly that edge is only bracketed.
7. The model reads the specification so that an idle count that reached IDLE before a commit is armed retires that commit at the first edge after the arm at which the other conditions hold. Every test's first commit relies on this reading.
8. The unit tests of the tables, control, ingress and egress that were used during design are not kept. The weight path has its unit testbench (unit_fdw_weight), and the other units are tested at the top level.
9. The first packet of a burst sends its header up to 13 cycles before its first payload beat, while the weight path fills, so tvalid is low inside that packet. The specification allows this.
10. At the weight path's latency limit of 22 cycles the input credit leaves a margin of two FIFO entries. The weight path takes 13 cycles today.
11. A table read of the active copy that spans a swap returns the copy that was active when its RAM read was issued, and STATUS.busy clears one edge before the commit done cause is set. The specification does not fix either.
12. Mutants M42 and M43 are waived without a proof (dv/mutants/waivers.txt): M42 only changes the wait states of a table read, and M43 changes a reset value that is never read. M51 is proved equivalent by eqy (dv/mutants/equivalent.txt).
13. The range flag of the weight path unit test is checked for presence only where packets are sent one at a time. In back-to-back runs only its absence without a range error is checked.
14. The engine's testbench repeats parts of the router's bus models and stimulus reader (the sink's protocol checks, the source's pacing and the stimulus parser), and the engine's control unit repeats the router's register write merging, rather than sharing one module or function. The RAM wrapper also repeats one macro instance for each macro size.
15. make ci took 29.5 minutes of its 30-minute budget on 8 cores. The longest run is target4, about 26 minutes with its compare, and core_move took 1,427 s at a lower priority. The 2-core duration against CI's 120-minute limit was not measured for this version.
