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
- A packet refused a slot marks its position refused, and the position
  leaves as a fill as soon as its stream reaches it, so an output that was
  stalled recovers within the bound of the specification at the reset
  settings.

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
- An input stop limit (INPUT_STOP, 256 cycles at reset) completes a packet
  whose input stops in mid-payload as a truncated one and discards its late
  tail, so a lost link never holds a commit's swap.
- Gap-free output: a packet whose input beats came without gaps leaves with
  tvalid held from header to tlast while tready is high.

## Documents

| Document | Contents |
|---|---|
| doc/interface.rst | Router interface specification: ports, packet format, sequence rules, registers |
| doc/architecture.rst | Router microarchitecture: units, interfaces, pipelines, FIFO depths, power, layout |
| doc/design_review.rst | Router design review findings, fixes and covering tests |
| doc/verification.rst | Router verification plan: reference model, scoreboard, tests and cover points |
| doc/formal.rst | Formal proofs of both blocks at small sizes |
| dv/tb/README.rst | Router top-level testbench, stimulus commands and observed log |
| dv/gls/README.rst | Gate-level simulation and activity recording of both netlists |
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
| `make formal` | SymbiYosys proofs of both blocks at small sizes, all but the three longest, which make release runs |
| `make mutants` | Deliberate one-line RTL faults of both blocks run against their tests |
| `make synth` | Full-size synthesis of the router at the slow corner with clock gating, figures per unit (outside CI) |
| `make synth-fdw` | Synthesis of the engine at the slow corner, figures per unit (outside CI) |
| `make power` | Power of the routed router from simulated activity of a target 1 window and an idle window (outside CI) |
| `make pnr` | Synthesis, then placement and routing of the whole block by the OpenROAD flow for IHP SG13G2, and the report check (outside CI) |
| `make eq` | Equivalence of the synthesized netlist, or of `EQ_NETLIST` with `EQ_HINTS`, with the RTL (outside CI) |
| `make gls` | One top-level test (`GLS_TEST`, smoke by default) on the synthesized netlist from unknown values (outside CI) |
| `make model` | Murphi models of the router's stream protocol and pipeline and of the engine's commit protocol and tables pipeline (outside CI, installs the Debian package rumur when it is missing) |
| `make release` | Full-length runs of the target figures (target1, target4, fdw_load, fdw_commits) and the longest proofs (core_move, core_move_reach, core_slots), before each release (outside CI) |
| `make pnr-fdw`, `eq-fdw`, `gls-fdw`, `power-fdw` | Layout, equivalence, gate-level simulation and power of the engine, as the router's targets above (outside CI) |
| `make one TEST=name` | One test, for example `unit_stream`, `top_target3` or `fdw_smoke` |
| `make fdw-lint`, `fdw-elab`, `fdw-test`, `fdw-coverage` | The engine's share of the targets above |

`make ci` runs lint, elab, test, coverage, formal and mutants side by side on
one make job server (`JOBS`, the number of processors by default), with the
longest tests started first and the proofs and mutants at a lower scheduling
priority. Every simulation stops at a wall-clock limit (`TEST_WALL`, 1,800 s)
and every proof at its own limit in formal/run.sh, sized at about three
times its time on a loaded 2-core machine, and a run that reaches its limit
fails. The full-length target runs and the longest proofs leave make ci for
make release, and make ci runs shorter forms of the same scenarios against
their predicted lists (target1_short, target4_short, fdw_load_short and
fdw_commits_short). The tools of each step and their
versions are listed in tools/README.rst. Top-level tests run from a random
two-state start of the design. A test that fails and is listed in
dv/tests/known_failures.txt with its reason is reported but does not fail the
run. The router's reference model uses NumPy for payload checksums when it is
installed, and runs without it. The engine's reference model needs NumPy, and
.ci/run installs it when it is missing.

The duration of a full run from a clean clone was measured as below. The
budget is 25 minutes on 8 cores and 90 minutes on 2 cores.

| Machine | Command | Wall time |
|---|---|---|
| 8 cores | `.ci/run` (`make ci`, JOBS=8) | 11.3 minutes (exit 0) |
| 2 cores | `taskset -c 0,1 .ci/run` (`make ci`, JOBS=2) | 29.6 minutes (exit 0) |
| 6 cores | `taskset -c 2-7 make release JOBS=3` | 15.2 minutes (exit 0), outside CI |

The 2-core run shared the machine with the release run on the other six
cores for its first 15 minutes, and the 8-core run had the machine to itself.

## Measured results

The figures below were measured by the make target named in each row, on the
committed design. Targets are the customer's figures.

### Router

| Item | Requirement | Measured | Make target |
|---|---|---|---|
| Target 1, load | 4 inputs at 10 Gb/s of 1,024-byte packets, displaced by up to 3, 20,000 packets per input, no drop or fill | 80,000 packets at 10.000 Gb/s per input, 0 drops, 0 fills (target1); the same load with 2,000 packets per input against its predicted list in make ci, 0 drops, 0 fills (target1_short) | `make release` (target1), `make test` (target1_short) |
| Target 2, latency | 32 cycles or fewer, last input beat to first output beat | 24 cycles worst case at 256, 512 and 1,024 bytes | `make test` (target2_256, target2_512, target2_1024) |
| Target 3, fill | decision no earlier than T and within 128 cycles after it | at T = 1, 100 and 1,000 us, no fill before T, arrivals before T held and after T + 128 cycles late; first fill beat at an idle output 33 to 97 cycles after T | `make test` (target3) |
| Target 4, commits | 1,000 random commits and 200 flushes under target 1 load, nothing misrouted, duplicated or unaccounted | 1,001 commits armed (117 late, 55 refused), 200 flushes, 0 misrouted, duplicated or unaccounted; longest commit 7,984 cycles at the 1,000-cycle polling resolution; 5,309 commits per simulated second (target4); 61 commits of the same scenario against its predicted list in make ci, 0 misrouted, duplicated or unaccounted (target4_short) | `make release` (target4), `make test` (target4_short) |
| Stalled output | one output not ready for 50,000 cycles while the others carry target 1 | 0 drops and 0 fills on the other three outputs during and after the stall, at the reset LAG, timeout and caps | `make test` (corner_stall, review_r5_stall, review_r5_stall_gaps) |
| Recovery after the stall | the stalled output back to no drops within the bound t_rec of the Interface Specification, section 7.4 | last drop 68,412 cycles after the output was ready again against t_rec = 78,333 (review_r5_stall, and review_r5_stall_gaps with mid-packet input gaps), 68,574 against 78,200 (corner_stall), with every condition of the bound measured and met, at the reset LAG (4), timeout (100 us) and caps and an admission bound of 64 cycles; drops stopped in all three | `make test` |
| Output throughput | a beat in every ready cycle while a packet has waited 16 cycles (Interface Specification, section 3.3) | 0 lost cycles at 256, 512 and 1,024 bytes with tready low one cycle in three and one in 32 | `make test` (throughput) |
| Tests | every test passes | 77 passed, 0 failed, no known failures: the router's 3 unit and 39 top-level tests, and the engine's 32 top-level tests, tables unit test, weight path unit test and accuracy test | `make test` |
| Coverage | 90% of RTL lines and branches | 99.5% of lines (1,500 of 1,507) and 97.8% of branches (3,494 of 3,571), checkers and testbenches excluded, from every test of make test | `make coverage` |
| Formal | proofs at 2 ports, 4 streams, windows of 4, 8 slots | make ci: 13 passed, 0 failed, 1 known failure (stream_prove, the k-induction of cpr_stream, undecided at its 400 s limit): free list unbounded (k-induction); late and duplicate drops bounded to 20 cycles, consecutive output to 27, epoch atomicity to 21, fill bound to 27 in the core and epoch harnesses, stream unit to 10; reach and cover runs show the first fill beat at the output, two consecutive headers of the watched stream and both refused-mark events inside the proved depths. make release: slot conservation bounded to 18 cycles (99 s) and epoch atomicity across a move to 22 (276 s), with a header after a move reached inside that depth, 3 passed. Two-beat payloads at the small build (Campobasso-PR Formal Proofs, section 2) | `make formal`, `make release` |
| Mutants | 30 one-line faults, at most 2 waived | 30 rows: 28 killed, 2 waived (M04 and M06, neither proven equivalent) | `make mutants` |
| Clock, synthesis | 64 MHz at the slow corner | met by the synthesis estimate, 0.04 ns slack at 15.625 ns | `make synth` |
| Size, synthesis | | 272,896 cells, 71,078 registers (64,114 of them behind 8,267 clock gates), 14.54 mm2 including 36 SRAM macros (32 x 1P_1024x64, 3 x 1P_1024x32, 1 x 2P_1024x16) | `make synth` |
| Layout | every net routed, no router DRC violation, no negative setup or hold slack at the slow and fast corners at 64 MHz, and no slew, capacitance or fanout limit violation | whole block: 0 unrouted nets, 0 router DRC violations; setup slack +1.791 ns slow and +4.436 ns fast, hold slack +0.247 ns slow and +0.107 ns fast; 0 max slew, 0 max capacitance and 0 max fanout violations at each corner | `make pnr` |
| Layout size | | 350,241 standard cells and 36 SRAM macros on a 4,740 x 4,740 um die, 68.7% utilisation, 6.15 mm2 of cells and 9.02 mm2 of macros | `make pnr` |
| Power under load | | 149.3 mW at the slow corner (103.0 internal, 45.7 switching, 0.61 leakage) and 246.1 mW at the fast corner, from 4,096 cycles of target 1 on the routed netlist | `make power` |
| Power at idle | | 37.6 mW at the slow corner and 59.7 mW at the fast corner with clocks running and no traffic, from the same window of an idle run | `make power` |
| Equivalence | routed netlist equal to the RTL | synthesized and routed netlists proved equal to the RTL (SRAM macros compared at their pins) | `make eq` |
| Gate-level | the netlist passes a top-level test and leaves reset with every control output known from X | smoke passes on the synthesized and routed netlists with every control output known after reset | `make gls` |
| Protocol models | clean | stream protocol 1,871,651 states (120 s) and stream pipeline 363,662 states (57 s), both clean with the no-slot commit and the refused mark | `make model` |

Synthesis keeps the units as modules, and the figures per unit are listed
below (`make synth`, and `make power` for the power columns, in mW).

| Unit | Cells | Registers | Gated registers | Clock gates | Area (mm2) | Load, slow | Idle, slow | Load, fast | Idle, fast |
|---|---|---|---|---|---|---|---|---|---|
| cpr_ingress x4 | 47,425 | 19,504 | 18,920 | 2,468 | 1.277 | 13.33 | 2.84 | 20.31 | 4.16 |
| cpr_remap | 18,736 | 5,203 | 4,060 | 544 | 0.666 | 1.82 | 1.76 | 2.69 | 2.59 |
| cpr_stream | 54,173 | 7,098 | 4,445 | 558 | 1.096 | 3.75 | 3.41 | 5.63 | 5.10 |
| cpr_buffer (32 SRAM macros) | 66,230 | 16,599 | 15,230 | 1,966 | 9.782 | 89.49 | 3.58 | 151.43 | 5.01 |
| cpr_egress x4 | 81,817 | 22,120 | 21,308 | 2,708 | 1.656 | 12.39 | 3.28 | 19.00 | 4.80 |
| cpr_ctrl | 3,524 | 554 | 151 | 23 | 0.054 | 0.46 | 0.46 | 0.70 | 0.70 |
| top level and clock tree | 991 | 0 | 0 | 0 | 0.008 | 28.01 | 22.30 | 46.37 | 37.34 |
| Total | 272,896 | 71,078 | 64,114 | 8,267 | 14.54 | 149.25 | 37.64 | 246.12 | 59.70 |

The whole block was laid out at full size, so no reduced size or unit was
laid out on its own. With the refused bitmap in cpr_stream the layout first
missed the slew limit at 6 nets and the capacitance limit at 11. A repair
margin of 20% and a repeat of the repair on the final global routes left one
slew violation at an SRAM data input, and a buffer at every SRAM input whose
estimated slew after global routing exceeds 80% of the macro's limit at the
slow corner (three pins, all in bank 2) clears it (make pnr). The power
figures were measured on this layout.

### Weighting engine

| Item | Requirement | Measured | Make target |
|---|---|---|---|
| Throughput | one beat per cycle in and out with back-to-back packets of every size and layout and the output ready | 0 lost input cycles and 0 lost output cycles within back-to-back bursts of every size and legal layout, the first packet of each burst included | `make test` (fdw_throughput) |
| Load | 20,000 packets of 1,024 bytes at 10 Gb/s with random gaps and tready patterns, nothing lost, every sample exact | 20,000 packets at 10.000 Gb/s, 20,000 exact, 0 lost, with mid-packet tvalid gaps and spells of random tready (fdw_load); 2,000 packets of the same scenario in make ci, all exact (fdw_load_short) | `make release` (fdw_load), `make test` (fdw_load_short) |
| Latency | header beat in to header beat out within 32 cycles at an idle output | 24 cycles at 256, 512 and 1,024 bytes, the header waiting for its first payload beat's weight | `make test` (fdw_latency) |
| Arithmetic | output bit-exact, weight within 2 LSB of its 18-bit parts | every output packet of every test equal to the reference model; worst errors against exact evaluation over 40,000 random models and 24,576 table corners: delay 2.212e-16 s (bound 2^-52 s), phase 2.365e-7 turn (bound 2.387e-7), weight 1.52 LSB (bound 2) | `make test` (fdw_accuracy, unit_fdw_weight) |
| Commits | 1,000 random commits under the load, every packet weighted and tagged by the epoch of its sequence, stale packets dropped and counted, none lost or repeated | 1,001 commits accepted, 1,001 epochs seen at the output, 1,001 stale drops counted, 26,819 of 26,819 packets exact (fdw_commits); 101 commits and 2,751 of 2,751 packets exact in make ci (fdw_commits_short) | `make release` (fdw_commits), `make test` (fdw_commits_short) |
| Tests | every test passes | 32 top-level tests, the tables unit test (1,640,331 checks), the weight path unit test and the accuracy test pass, counted in the router's Tests row | `make test` |
| Coverage | 90% of RTL lines and branches | 99.3% of lines (827 of 833) and 98.5% of branches (639 of 649), the generated quarter-wave table and the shared RAM wrapper excluded | `make coverage` (fdw-coverage) |
| Mutants | 30 one-line faults, at most 2 waived | 31 rows: 28 killed, M51 proved equivalent by eqy, 2 waived (M42 and M43); M44 left the table because it does not build | `make mutants` |
| Formal | proofs at a small build (16 map entries, 4 model entries, two-beat payloads) | 11 passed, 0 failed: epoch atomicity bounded to 21 cycles; order, framing, input stop and packet balance to 24; header bound (15 cycles at the shortened weight path), stop completion, tready, retirement, swap and copy-back bounds to 24; eight reach runs show their events inside the proved depths (Campobasso-PR Formal Proofs, section 9) | `make formal` |
| Protocol models | clean | commit protocol 2,200,184 states (52 s) and tables pipeline 2,849,837 states (72 s), both clean; the one gap they found, a header before a boundary that a re-base forgot, is now stated in the specification and tested (fdw_rebase_forget) | `make model` |
| Clock, synthesis | 64 MHz at the slow corner | met by the synthesis estimate, 0.21 ns slack at 15.625 ns | `make synth-fdw` |
| Size, synthesis | | 127,220 cells, 17,217 registers (17,001 of them behind 2,186 clock gates), 3.01 mm2 including 8 SRAM macros (2 x 1P_1024x64, 6 x 1P_256x64) | `make synth-fdw` |
| Layout | as for the router | whole block: 0 unrouted nets, 0 router DRC violations; setup slack +2.120 ns slow and +4.548 ns fast, hold slack +0.465 ns slow and +0.205 ns fast; 0 max slew, 0 max capacitance and 0 max fanout violations at each corner | `make pnr-fdw` |
| Layout size | | 145,948 standard cells and 8 SRAM macros on a 2,600 x 2,600 um die, 48.8% utilisation, 2.11 mm2 of cells and 1.09 mm2 of macros | `make pnr-fdw` |
| Power under load | | 30.8 mW at the slow corner (17.8 internal, 12.8 switching, 0.19 leakage) and 49.0 mW at the fast corner, from 4,096 cycles of fdw_load (2,497 beats in, 2,501 out) on the routed netlist | `make power-fdw` |
| Power at idle | | 6.9 mW at the slow corner and 11.4 mW at the fast corner with the clock running and no traffic, from the same window of an idle run | `make power-fdw` |
| Equivalence | routed netlist equal to the RTL | synthesized netlist proved equal to the RTL and routed netlist to the synthesized one (SRAM macros compared at their pins) | `make eq-fdw` |
| Gate-level | the netlist passes a top-level test and leaves reset with every control output known from X | fdw_smoke passes on the synthesized and routed netlists, 0 unknown control outputs in 7,641 cycles after reset | `make gls-fdw` |

The engine's figures per unit are listed below (`make synth-fdw`, and
`make power-fdw` for the power columns, in mW).

| Unit | Cells | Registers | Gated registers | Clock gates | Area (mm2) | Load, slow | Idle, slow | Load, fast | Idle, fast |
|---|---|---|---|---|---|---|---|---|---|
| cpr_fdw_ingress | 19,974 | 9,824 | 9,776 | 1,247 | 0.609 | 6.82 | 1.09 | 10.47 | 1.59 |
| cpr_fdw_tables (8 SRAM macros) | 16,153 | 2,013 | 1,945 | 250 | 1.313 | 0.82 | 0.36 | 1.20 | 0.51 |
| cpr_fdw_phase | 12,862 | 824 | 799 | 105 | 0.158 | 1.80 | 0.12 | 2.83 | 0.17 |
| cpr_fdw_rotor | 22,873 | 1,503 | 1,463 | 201 | 0.267 | 2.13 | 0.22 | 3.32 | 0.32 |
| cpr_fdw_lanes | 49,244 | 1,823 | 1,815 | 229 | 0.555 | 11.35 | 0.22 | 17.92 | 0.30 |
| cpr_fdw_egress | 2,428 | 518 | 516 | 66 | 0.044 | 1.16 | 0.06 | 1.82 | 0.08 |
| cpr_fdw_ctrl | 3,591 | 712 | 687 | 88 | 0.064 | 0.11 | 0.10 | 0.16 | 0.15 |
| top level and clock tree | 95 | 0 | 0 | 0 | 0.001 | 6.58 | 4.73 | 11.30 | 8.30 |
| Total | 127,220 | 17,217 | 17,001 | 2,186 | 3.01 | 30.76 | 6.91 | 49.01 | 11.42 |

The engine was laid out whole, because the flow takes it at full size, and no
reduced size or unit was laid out on its own. Its fast-corner hold reaches
the flow's 0.2 ns repair margin with a repair margin of 0.3 ns, the second
attempt, because routing took back up to 0.05 ns of a 0.2 ns repair
(Weighting Engine Microarchitecture, section 7). It has no timing
exception.

This is release 1.0 of the engine. Every feature above is built, every
figure of this table was measured on the committed design, and no known
data corruption or hang remains. The open items are listed in the known
issues.

## Known issues

Each line is a failing or unbuilt item, a missed budget or a weakness found
by a probe or by reasoning, with its reason.

### Router

1. The expected list is not predicted for the full target4 run of make release, because the model's slot bound does not settle there: once the commit windows widen late in the run, each packet that may lose its slot leaves a hole that raises the counts of later requests, and every round flags more packets (Campobasso-PR Verification Plan, section 4). target4 is checked by the scoreboard alone, and target4_short runs the same scenario in make ci with 61 commits against its predicted list.
2. The stall tests run with an admission bound of 64 cycles rather than the reset value of 1,024, because at 1,024 no packet of the load is refused a slot after the output is ready, and refused positions would take no part in the recovery. A run at the reset admission bound had its last drop 64,843 cycles after ready (Interface Specification, section 7.4) and is not in the test list.
3. The drop classification of the stall tests assumes that a release runs at most 2 packets and 32 cycles ahead of its output beats, a figure of the microarchitecture rather than of the specification.
4. The predicted list is wide where slot pressure decides the outcome: open entries are 15,710 of 16,000 in load_256_full, 715 of 960 in admission, 2,174 of 3,074 in malformed_mix, 821 of 2,502 in flush_meets_arm, 2,773 of 14,464 in corner_stall and 2,822 of 19,200 in each of review_r5_stall and review_r5_stall_gaps (4,376, 3,214 and 927 before refused positions were predicted). The scoreboard checks accounting, order and counters in these tests as well.
5. No top-level test meets a refused mark with a commit, a move, a flush or the 2^32 wrap, and target4 has no slot refusals. The stream unit test covers each of these meetings. How soon a refused head leaves is checked at the top level only against its timeout (corner_refused), and in the stream checker against the release pipeline.
6. Two of the five core properties do not reach their events inside the proved depth (Campobasso-PR Formal Proofs, section 2): slot conservation is proved to 18 cycles and a full slot lap is not reached by cycle 21, and late and duplicate packets never emitted is proved to 20 cycles while the tagged packet reaches the output at cycle 24. Consecutive output (27 cycles), epoch atomicity across a move (22 cycles, from an abstracted start) and the fill bound (27 cycles) reach theirs. The core proofs use two-beat payloads of the small build.
7. stream_prove, the k-induction of cpr_stream, does not decide at its 400 s limit and is listed in formal/known_failures.txt. The best figure is abc pdr proving 97 of 347 assertions in 900 s. There is no unbounded proof above the free list.
8. core_move, core_move_reach and core_slots run in make release only, because core_move alone took up to 1,470 s on a loaded machine. make ci runs the other router proofs.
9. Fast-corner hold slack is +0.107 ns, from the output register of egress 1 to m1_axis_tdata[162], 0.093 ns short of the flow's 0.2 ns repair margin (make pnr). The buffers at the slowest SRAM inputs are placed by a script after the final global route, which names the macro's slew limit of 0.595 ns itself, because it cannot read it from the Liberty.
10. KLayout DRC of the merged GDS ran only on a 400 x 400 um window at an SRAM pin edge. Its markers are all at the window border, in cells that the window cuts, or off-grid Metal1 pins inside the SRAM macro's own layout. A run of the whole block did not get past the density rules in 12 minutes. LVS was not run.
11. The power runs start from unknown values, and 2,301 nets under load and 121,878 at idle never toggle to a known value. They are counted as static.
12. The layout constraints take the port delays from the clock pin of the register that drives irq, and fail when irq is not driven by exactly one register.
13. The equivalence check compares the SRAM macros at their pins. A planted fault deep in a counter was still undecided after about 14 minutes, so how deep a fault it finds within its budget is not characterised.
14. The kit's Liberty marks the clock gate cell sg13g2_lgcp_1 as don't-use, so synthesis names it explicitly and the layout keeps it.
15. Mutants M04 and M06 are waived without a proof (dv/mutants/waivers.txt). M04 is not equivalent: it changes the order in which streams of one output leave under some tready patterns, which the specification leaves free, and costs no output cycle. An equivalence run for M06 on the small core did not finish.
16. No top-level test meets a flush and a commit arm in the same cycle, because the APB master completes one command before the next. The stream unit test flush_meets_arm covers that cycle.
17. OUTPUT_STALL and the stall cause are checked only where the ports decide them, and OUTPUT_STALL may lag the condition by up to 8 cycles in the check. Counter saturation is left to the control unit test.
18. The ingress takes 6 cycles from last beat to commit at full-rate input behind a packet that waits for its slot, against a unit budget of 4, and the egress up to 15 cycles from pick to first output beat, against 14. Target 2 still measures 24 cycles.
19. After a release token or a truncated packet the next packet of that input waits up to 7 cycles for its bank, and two such packets in a row can fill the write staging and lower tready for a few cycles.
20. The self-test of the tready independence check (a loopback model with a combinational path) was run once and is not kept in the repository.
21. The Murphi protocol models are cut down to fit five minutes (Campobasso-PR Interface Specification, section 20.3). Only input 0 of the stream protocol model is disturbed, and the pipeline model takes the refused mark from the specification, not from the stream RTL.
22. The restructured ingress checksum is shown equal to the original by 4 million simulated vectors, not by a proof.
23. The random start of the simulator (two-state mode) is a trial feature of its present release.
24. The unit testbenches run at full size only. The small build is linted, elaborated and used by the formal proofs.
25. Limits of the specification (section 19): a board that drifts ahead one slice at a time still drags G, a flush of a detaching stream with B far ahead sends B - NE fills, the first three headers after a pause longer than J are sequence errors, and a copy of a packet refused a slot that is sent again later is dropped as a duplicate.
26. The refused bitmap of cpr_stream (1,024 bits) is not behind clock gates, because each bit loads on its own.

### Weighting engine

1. The engine's proofs are bounded (21 and 24 cycles) at a small build with a shortened weight path, abstracted table contents and no control unit (Campobasso-PR Formal Proofs, section 9). tready never falls while a packet is open within the depth, so the rule that a stalled output never trips the input stop limit is checked only in simulation (fdw_stall_retire, fdw_apb_rules, fdw_reset_traffic). Limits above 15 cycles and the wait count's saturation are not proved. The bound checkers assume the full size, so the small build is not simulated.
2. With INPUT_STOP = 0 a packet whose input stops in mid-payload holds a commit's swap until its input ends or the engine is reset. A stopped link keeps the locked registers closed until the tail's tlast or a reset, and a tail after a reset counts as a malformed packet. Neither case has a test.
3. The Murphi models of the engine are cut down to fit five minutes: they start with the shadow already written, and each run has one table operation, 3 headers and 2 commands (Weighting Engine Interface Specification, section 12.3).
4. The reference model bounds when a packet's last beat has left from the performance figures of the specification (36 + P cycles after its last input beat), not from a rule of it. To stay inside that bound, fdw_load and fdw_commits drive random tready in spells of 400 and 200 cycles between ready spells.
5. The reference model allows counter and cause updates up to 6 edges after their event, because the specification gives no bound. An event against a clear of its cause or counter is tested at the top level only for the sequence error (fdw_clear_race).
6. Checked by the tables unit test only, not at the top level: a re-base on the edge of a lookup that retires the commit, and the exact edge of an idle retirement at the arm (fdw_idle_arm checks it within four edges). A command on the edge at which STATUS.busy clears is refused by the control unit, and only its bound checker checks that, when a run lands there. An active table read across a swap is accepted as either copy near the swap (fdw_read_swap).
7. The refusal of a table write or shadow read that starts in the cycle of the commit done pulse is reached by no test. The fault it fixes was shown by a sweep that is not kept.
8. fdw_count_limit deposits counter values into the registers at the path given in the Weighting Engine Microarchitecture, so renaming that hierarchy breaks the testbench build.
9. unit_fdw_tables does not check the edge at which R is forgotten (the ports show it only after the sequence wraps), nor idle-count saturation at 2^24 - 1. The unit tests of the control, ingress and egress units that were used during design are not kept, and those units are tested at the top level.
10. At the weight path's latency limit of 22 cycles the input credit leaves a margin of two FIFO entries. The weight path takes 13 cycles today.
11. m_axis_tvalid of a waiting header passes two gates from the lanes' output register, so it is not a single register output.
12. Mutants M42 and M43 are waived without a proof (dv/mutants/waivers.txt): M42 only changes the wait states of a table read, and M43 changes a reset value that is never read. M51 is proved equivalent by eqy (dv/mutants/equivalent.txt).
13. The range flag of the weight path unit test is checked for presence only where packets are sent one at a time. In back-to-back runs only its absence without a range error is checked.
14. The two testbench top modules still repeat their plusarg and clock set-up.
15. The engine's power runs start from unknown values, and 1,083 nets under load and 107,554 at idle never toggle to a known value. They are counted as static.
16. The engine's routed netlist is proved equal to its RTL in two steps, through the synthesized netlist that the layout started from. A single step from the RTL to the routed netlist was undecided at its budget of 3,600 s.
17. The engine's gate-level and power runs use a copy of the testbench without the counter deposits, so counter saturation is not run at gate level.
18. KLayout DRC and LVS of the engine's GDS were not run.
