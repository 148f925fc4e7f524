# Campobasso-PR

Campobasso-PR holds three blocks for the station beamformer of a
low-frequency aperture array, each usable alone and each on one 64 MHz clock
in IHP SG13G2: a four-port stream router, a fractional-delay and
phase-weighting engine, and a dedispersion and transient-search engine.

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

The dedispersion engine (cpr_dd_top) takes the channelized voltages of one
beam in the router's packet format on one 256-bit AXI4-Stream input, detects
their power into a filterbank of 256 channels by time slices, dedisperses it
for 64 trial dispersion measures, filters each trial's series with boxcars of
1 to 32 slices and sends every event above a threshold as a 128-bit candidate
record on one AXI4-Stream output. It never holds its input back. Its context
map, gains and slopes are committed at a sequence boundary as the other
blocks' tables are.

```
  s --> cpr_dd_ingress --lookup--> cpr_dd_tables <-- access, commit -- cpr_dd_ctrl <-- APB4
          | channel powers           | gains          | slopes               |
          v                          v                v                      +--> irq
        cpr_dd_bins --writes, clears--> cpr_dd_store <--reads-- cpr_dd_sweep
          | window, walker ----------------------------------------> | sums per trial
                                                                     v
                              m <-- cpr_dd_report <-- cpr_dd_search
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
  port-to-bank schedule and per-stream and per-output caps. A packet whose
  stream or output is at its cap is refused a slot at once, and only a packet
  that finds the buffer full waits, within an admission bound, so a stalled
  output never holds the inputs.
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

### Dedispersion engine

- One AXI4-Stream input with tready high whenever out of reset, and one
  128-bit AXI4-Stream candidate output with tvalid a register output.
- The router's 32-byte header, checked for checksum, version and size, and
  payloads of A inputs by C channels by T time samples (T at least 8, A T at
  least 32) at every payload size.
- Power I^2 + Q^2 summed per channel over a packet's inputs and samples, with
  a programmed shift and 32-bit saturation.
- Malformed packets (header faults, truncated, oversized, partial tkeep, a
  stopped input) dropped whole and counted once, and every other class of
  packet counted once: unmapped, sequence error, late, duplicate, fill and
  disabled.
- A window of four open bins with verdicts in arrival order, closing by the
  expected packet count or by window pressure, missing packets counted and
  incomplete bins flagged, and jumps of any length within the jump limit.
- Running means per channel with priming and restart, per-channel gains and a
  16-bit normalized filterbank in a ring of 512 bins in 32 SRAM macros, with
  slot clears at a bin's first write or in free cycles after its close.
- Dedispersion over 64 trials with delays from per-channel slopes, rounded
  and clamped at KLIM, an exact 24-bit sum per trial and two result buffers,
  with skips counted when the sweep falls a ring behind.
- Boxcars of 1 to 32 bins, per-width scaling to a figure, the best width,
  a threshold, runs with RUN_MAX, and records with peak output, trial,
  width, figure, boxcar sum, run length, epoch and flags.
- Context map, gains with restart bits and slopes in active and shadow
  copies, committed at a sequence boundary with a map swap after the
  boundary's bin closes and a slope swap after its output, early completion
  at a re-base or disable, and copy-back of written entries.
- Twenty saturating counters, fourteen interrupt causes and one level
  interrupt.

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
| doc/dd_interface.rst | Dedispersion engine interface specification: ports, arithmetic, bins, commits, search, records, registers |
| doc/dd_architecture.rst | Dedispersion engine microarchitecture: pipelines, budgets, stores, checkers |
| doc/dd_design_review.rst | Dedispersion engine design review findings, fixes and covering tests |
| doc/dd_verification.rst | Dedispersion engine verification plan: reference model, compare, tests, coverage |
| dv/tb/dd_tb.rst | Dedispersion engine top-level testbench, stimulus commands and observed log |
| sw/cpr_dd_regs.h | Dedispersion engine register header for software |
| tools/README.rst | Tool versions and the tool that runs each step |

## Build and test

Test command: `make ci`

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every build of the three blocks (full size, small size, checkers, macros) |
| `make test` | Unit testbenches and top-level tests of the three blocks against their reference models |
| `make elab` | Synthesis elaboration check of the three blocks for latches, loops, undriven and multiply driven nets |
| `make coverage` | Line and branch coverage of the RTL of the three blocks in Verilator |
| `make formal` | SymbiYosys proofs of the router and the weighting engine at small sizes, all but the three longest, which make release runs |
| `make mutants` | Deliberate one-line RTL faults of the three blocks run against their tests |
| `make synth` | Full-size synthesis of the router at the slow corner with clock gating, figures per unit (outside CI) |
| `make synth-fdw`, `make synth-dd` | Synthesis of the weighting engine or the dedispersion engine at the slow corner, figures per unit (outside CI) |
| `make power` | Power of the routed router from simulated activity of a target 1 window and an idle window (outside CI) |
| `make pnr` | Synthesis, then placement and routing of the whole block by the OpenROAD flow for IHP SG13G2, and the report check (outside CI) |
| `make eq` | Equivalence of the synthesized netlist, or of `EQ_NETLIST` with `EQ_HINTS`, with the RTL (outside CI) |
| `make gls` | One top-level test (`GLS_TEST`, smoke by default) on the synthesized netlist from unknown values (outside CI) |
| `make model` | Murphi models of the router's stream protocol and pipeline, the weighting engine's commit protocol and tables pipeline, and the dedispersion engine's bin ring and commit (outside CI, installs the Debian package rumur when it is missing) |
| `make release` | Full-length runs of the target figures (target1, target4, fdw_load, fdw_commits, dd_load, dd_commits and the dedispersion engine's throughput runs dd_throughput_S_C) and the longest proofs (core_move, core_move_reach, core_slots), before each release (outside CI) |
| `make pnr-fdw`, `eq-fdw`, `gls-fdw`, `power-fdw` | Layout, equivalence, gate-level simulation and power of the weighting engine, as the router's targets above (outside CI) |
| `make one TEST=name` | One test, for example `unit_stream`, `top_target3`, `fdw_smoke` or `dd_smoke` |
| `make fdw-lint`, `fdw-elab`, `fdw-test`, `fdw-coverage` | The weighting engine's share of the targets above |
| `make dd-lint`, `dd-elab`, `dd-test`, `dd-coverage` | The dedispersion engine's share of the targets above |

`make ci` runs one make with a job server of `JOBS` slots, the number of
processors by default, and every unit of work of every check is one of its
targets: each test, each coverage build and coverage run, each proof and each
mutant, besides lint and elab. No script starts jobs of its own, a
simulation holds two slots because the simulator builds the design on a
second thread beside the simulating one, and a proof or a Verilator build
holds one, so no more jobs run than the machine has processors. The longest
units start first. Each check prints its summary when its last unit ends,
and every one runs to the end. A block's make include joins make ci by
adding to the variables described at the top of the Makefile.

Every simulation stops at a wall-clock limit (`TEST_WALL`, 1,800 s) and every
proof at its own limit in formal/run.sh, three times or more its longest time
measured in make ci on 8 and on 2 processors, and a run that reaches its limit
fails. The limits stop hung runs only. The full-length target runs and the
longest proofs leave make ci for make release, and make ci runs shorter forms
of the same scenarios against their predicted lists (target1_short,
target4_short, fdw_load_short, fdw_commits_short, dd_load_short,
dd_commits_short and dd_throughput_short). The tools of each step and their
versions are listed in tools/README.rst. Top-level tests run from a random
two-state start of the design. A test that fails and is listed in
dv/tests/known_failures.txt with its reason is reported but does not fail the
run. The router's reference model uses NumPy for payload checksums when it is
installed, and runs without it. The engines' reference models need NumPy, and
.ci/run installs it when it is missing.

The duration of .ci/run from clean clones with an empty HOME was measured as
below. The budget is 25 minutes on 8 processors and 90 minutes on 2. Runs 7,
9 and 10 had the machine to themselves, and the others shared it with other
work, whose load is given. With the dedispersion engine in make ci, the
8-processor budget was met in runs 6 to 9 (24.3, 23.1, 23.8 and 24.1
minutes), and the 2-processor budget in run 10 (75.2 minutes).

| Run | Design | Processors | Wall time | Result | Load beside it |
|---|---|---|---|---|---|
| 1 | before the dedispersion engine joined make ci | 8 | 25.0 minutes | exit 0 | other simulations, load average 12 to 20 |
| 2 | before the dedispersion engine joined make ci | 2 (taskset -c 0,1) | 68.0 minutes | exit 0 | other simulations on the other cores, load average 6 to 12 |
| 3 | the same, with the engine's mutants enabled | 8 | 29.0 minutes | exit 2, the engine's 22 mutants without a result because the clone lacked its make include | load average about 17 |
| 4 | with the dedispersion engine | 8, at a lower scheduling priority | stopped after 45 minutes | six proofs had reached their limits of then (300 and 500 s), which are now at least three times the times measured here | run 5 beside it |
| 5 | with the dedispersion engine | 2 (taskset -c 0,1) | stopped after 59.7 minutes | 7 of 107 tests, 25 of 25 proofs, 6 coverage builds and 0 of 91 mutants done, so it would not have finished within 90 minutes | runs 4 and 6 beside it |
| 6 | with the dedispersion engine and the proof limits of today | 8 | 24.3 minutes | exit 0: lint, elab, 107 tests, 24 proofs and the known failure, the three coverage reports and 91 mutants passed | run 5 beside it for its first 14 minutes |
| 7 | with the dedispersion engine, before the slot refusal at a cap | 8 | 23.1 minutes | exit 0: every check of run 6 passed again | none, load average 1.2 at its start |
| 8 | with the slot refusal at a cap and the router's and weighting engine's new tests, before the dedispersion engine's two new tests | 8 | 23.8 minutes | exit 0: lint, elab, 112 tests, 24 proofs and the known failure, the three coverage reports and 91 mutants passed | one simulation at a time beside it, load average 3 to 7 |
| 9 | the committed design | 8 | 24.1 minutes | exit 0: lint, elab, 114 tests, 24 proofs and the known failure, the three coverage reports and 91 mutants passed | none, load average 0.3 at its start |
| 10 | the committed design | 2 (taskset -c 0,1) | 75.2 minutes | exit 0: every check of run 9 passed again | none, the other processors idle |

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
| Stalled output | one output not ready for 50,000 cycles while the others carry target 1 | 0 drops and 0 fills on the other three outputs during and after the stall, and every input taking each packet at its scheduled time, with every register at its reset value (corner_stall_reset) and with ADMIT at 64 (corner_stall, review_r5_stall, review_r5_stall_gaps) | `make test` |
| Recovery after the stall | the stalled output back to no drops within the bound t_rec of the Interface Specification, section 7.4 | last drop 67,110 cycles after the output was ready again against t_rec = 78,333 at the reset settings (corner_stall_reset); 69,060 against 78,333 (review_r5_stall, and review_r5_stall_gaps with mid-packet input gaps) and 68,520 against 78,200 (corner_stall) at ADMIT 64; every condition of the bound measured and met, drops stopped in all four | `make test` |
| Output throughput | a beat in every ready cycle while a packet has waited 16 cycles (Interface Specification, section 3.3) | 0 lost cycles at 256, 512 and 1,024 bytes with tready low one cycle in three and one in 32 | `make test` (throughput) |
| Tests | every test passes | 114 passed, 0 failed, no known failures: the router's 3 unit and 42 top-level tests, the weighting engine's 34 top-level tests, tables unit test, weight path unit test and accuracy test, and the dedispersion engine's 29 top-level tests, two unit tests and detection test | `make test` |
| Coverage | 90% of RTL lines and branches | 99.5% of lines (1,501 of 1,508) and 97.8% of branches (3,496 of 3,573), checkers and testbenches excluded, from every test of make test | `make coverage` |
| Formal | proofs at 2 ports, 4 streams, windows of 4, 8 slots | make ci: 13 passed, 0 failed, 1 known failure (stream_prove, the k-induction of cpr_stream, undecided at its 400 s limit): free list unbounded (k-induction), the refusal of a request at a cap included; late and duplicate drops bounded to 20 cycles, consecutive output to 27, epoch atomicity to 21, fill bound to 27 in the core and epoch harnesses, stream unit to 10; reach and cover runs show the first fill beat at the output, two consecutive headers of the watched stream and both refused-mark events inside the proved depths. make release: slot conservation bounded to 18 cycles (715 s beside other work) and epoch atomicity across a move to 22 (276 s), with a header after a move reached inside that depth, 3 passed. Two-beat payloads at the small build (Campobasso-PR Formal Proofs, section 2) | `make formal`, `make release` |
| Mutants | 30 one-line faults, at most 2 waived | 30 rows: 28 killed, 2 waived (M04 and M06, neither proven equivalent) | `make mutants` |
| Clock, synthesis | 64 MHz at the slow corner | met by the synthesis estimate, 0.004 ns slack at 15.625 ns | `make synth` |
| Size, synthesis | | 272,729 cells, 71,078 registers (64,114 of them behind 8,267 clock gates), 14.54 mm2 including 36 SRAM macros (32 x 1P_1024x64, 3 x 1P_1024x32, 1 x 2P_1024x16) | `make synth` |
| Layout | every net routed, no router DRC violation, no negative setup or hold slack at the slow and fast corners at 64 MHz, and no slew, capacitance or fanout limit violation | whole block: 0 unrouted nets, 0 router DRC violations; setup slack +1.885 ns slow and +4.468 ns fast, hold slack +0.311 ns slow and +0.135 ns fast; 0 max slew, 0 max capacitance and 0 max fanout violations at each corner | `make pnr` |
| Layout size | | 349,572 standard cells and 36 SRAM macros on a 4,740 x 4,740 um die, 68.8% utilisation, 6.15 mm2 of cells and 9.02 mm2 of macros | `make pnr` |
| Power under load | | 150.3 mW at the slow corner (102.7 internal, 47.0 switching, 0.61 leakage) and 247.7 mW at the fast corner, from 4,096 cycles of target 1 on the routed netlist | `make power` |
| Power at idle | | 37.3 mW at the slow corner and 59.3 mW at the fast corner with clocks running and no traffic, from the same window of an idle run | `make power` |
| Equivalence | routed netlist equal to the RTL | synthesized and routed netlists proved equal to the RTL (SRAM macros compared at their pins) | `make eq` |
| Gate-level | the netlist passes a top-level test and leaves reset with every control output known from X | smoke passes on the synthesized and routed netlists with every control output known after reset | `make gls` |
| Protocol models | clean | stream protocol 1,871,651 states (120 s) and stream pipeline 363,662 states (57 s), both clean with the no-slot commit and the refused mark | `make model` |

Synthesis keeps the units as modules, and the figures per unit are listed
below (`make synth`, and `make power` for the power columns, in mW).

| Unit | Cells | Registers | Gated registers | Clock gates | Area (mm2) | Load, slow | Idle, slow | Load, fast | Idle, fast |
|---|---|---|---|---|---|---|---|---|---|
| cpr_ingress x4 | 47,379 | 19,504 | 18,920 | 2,468 | 1.276 | 11.27 | 2.83 | 17.23 | 4.16 |
| cpr_remap | 18,662 | 5,203 | 4,060 | 544 | 0.665 | 1.82 | 1.75 | 2.69 | 2.59 |
| cpr_stream | 54,269 | 7,098 | 4,445 | 558 | 1.095 | 3.79 | 3.41 | 5.71 | 5.10 |
| cpr_buffer (32 SRAM macros) | 66,106 | 16,599 | 15,230 | 1,966 | 9.780 | 90.77 | 3.53 | 153.37 | 4.94 |
| cpr_egress x4 | 81,868 | 22,120 | 21,308 | 2,708 | 1.658 | 13.34 | 3.29 | 20.44 | 4.81 |
| cpr_ctrl | 3,461 | 554 | 151 | 23 | 0.054 | 0.46 | 0.46 | 0.70 | 0.69 |
| top level and clock tree | 984 | 0 | 0 | 0 | 0.008 | 28.84 | 22.07 | 47.60 | 36.95 |
| Total | 272,729 | 71,078 | 64,114 | 8,267 | 14.54 | 150.29 | 37.34 | 247.73 | 59.26 |

The whole block was laid out at full size, so no reduced size or unit was
laid out on its own. In the layout of the committed netlist the final global
routes have no slew or capacitance violation and no SRAM input is over 80%
of the macro's slew limit, so neither the repeated limit repair nor the SRAM
input buffers change it (make pnr). The power figures were measured on this
layout.

### Weighting engine

| Item | Requirement | Measured | Make target |
|---|---|---|---|
| Throughput | one beat per cycle in and out with back-to-back packets of every size and layout and the output ready | 0 lost input cycles and 0 lost output cycles within back-to-back bursts of every size and legal layout, the first packet of each burst included | `make test` (fdw_throughput) |
| Load | 20,000 packets of 1,024 bytes at 10 Gb/s with random gaps and tready patterns, nothing lost, every sample exact | 20,000 packets at 10.000 Gb/s, 20,000 exact, 0 lost, with mid-packet tvalid gaps and spells of random tready (fdw_load); 2,000 packets of the same scenario in make ci, all exact (fdw_load_short) | `make release` (fdw_load), `make test` (fdw_load_short) |
| Latency | header beat in to header beat out within 32 cycles at an idle output | 24 cycles at 256, 512 and 1,024 bytes, the header waiting for its first payload beat's weight | `make test` (fdw_latency) |
| Arithmetic | output bit-exact, weight within 2 LSB of its 18-bit parts | every output packet of every test equal to the reference model; worst errors against exact evaluation over 40,000 random models and 24,576 table corners: delay 2.212e-16 s (bound 2^-52 s), phase 2.365e-7 turn (bound 2.387e-7), weight 1.52 LSB (bound 2) | `make test` (fdw_accuracy, unit_fdw_weight) |
| Commits | 1,000 random commits under the load, every packet weighted and tagged by the epoch of its sequence, stale packets dropped and counted, none lost or repeated | 1,001 commits accepted, 1,001 epochs seen at the output, 1,001 stale drops counted, 26,819 of 26,819 packets exact (fdw_commits); 101 commits and 2,751 of 2,751 packets exact in make ci (fdw_commits_short) | `make release` (fdw_commits), `make test` (fdw_commits_short) |
| Tests | every test passes | 34 top-level tests, the tables unit test (1,640,331 checks), the weight path unit test and the accuracy test pass, counted in the router's Tests row | `make test` |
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

### Dedispersion engine

| Item | Requirement | Measured | Make target |
|---|---|---|---|
| Throughput | full beat rate with back-to-back packets of every size and allowed layout over 256 channels for 2,000 bins at KLIM = 480, tready never low, nothing dropped or skipped | 20 of the 37 legal layouts run for 2,000 bins each at KLIM = 480 (1,024-byte packets with C = 1, 2 and 4, and 512-byte packets with C = 1, every A), 7,424,000 packets, 0 input stalls, 0 packets lost, 0 skipped outputs and every record equal to the reference model (dd_throughput_2_0, 2_1, 2_2 and 1_0); the other five release runs, the remaining 17 layouts, were stopped before their end and have no figure; every size and legal layout for 24 bins at KLIM = 16 in make ci, 0 input stalls and 0 skipped outputs (dd_throughput_short) | `make release` (dd_throughput_S_C), `make test` (dd_throughput_short) |
| Load | 20,000 packets of 1,024 bytes at 10 Gb/s (A = 2, T = 16, 32 packets a bin) with random tvalid gaps and candidate tready, injected pulses, every record exact | 20,000 packets, every record equal to the reference model (dd_load, 98,202 checks); a shorter form of the same scenario in make ci (dd_load_short) | `make release` (dd_load), `make test` (dd_load_short) |
| Latency | a record within 2,048 cycles after the bin that makes its run's ending output due has closed, sweep idle and port ready | 1,056 cycles worst over 496 records, counted from the edge at which the reference model's output was first due (dd_latency) | `make test` |
| Detection | pulses at matched S/N 12 found at their trial, width and time, and no record at threshold 8 in 100,000 outputs of noise, in the model | 384 of 384 pulses over trials 0 to 63 and widths 1 to 32 found at trial +-1, width level +-1 and peak within the width; 0 records in 100,000 outputs of noise; the RTL matches the model bit for bit in every top-level test (dd_detection) | `make test` |
| Commits | 1,000 random commits under the load with THRESH at its minimum, each epoch applied exactly at its boundary, no packet lost or counted twice | 1,000 commit commands under the load, every record and counter equal to the reference model (dd_commits, 2,155,518 checks); a shorter form in make ci (dd_commits_short) | `make release` (dd_commits), `make test` (dd_commits_short) |
| Tests | every test passes | 32 tests pass, counted in the router's Tests row: 29 top-level tests, the tables unit test (1,464,098 checks), the sweep and store unit test (54,222 checks) and the detection test | `make test` |
| Coverage | 90% of RTL lines and branches | 97.6% of lines (1,777 of 1,820) and 95.9% of branches (1,270 of 1,324), checkers, testbenches and the shared RAM wrapper excluded, from every top-level test and the sweep's unit test | `make coverage` (dd-coverage) |
| Mutants | 30 one-line faults, at most 2 waived | 30 rows (M63 to M92): 27 killed, M69 and M87 proved equivalent by eqy, M84 waived | `make mutants` |
| Protocol model | clean | bin ring, sweep and commit model 8,246,177 states (185 s), clean; its counterexample, a packet looked up before a re-base that started the new time base with H unset, is fixed in the specification and tested only with the packet still in the ingress (dd_rebase_commit) | `make model` |
| Clock, synthesis | 64 MHz at the slow corner | met by the synthesis estimate, 0.20 ns slack at 15.625 ns | `make synth-dd` |
| Size, synthesis | | 211,443 cells, 37,805 registers (34,062 of them behind 4,323 clock gates), 12.86 mm2 including 45 SRAM macros (32 x 1P_4096x16, 2 x 1P_1024x16, 2 x 1P_256x32, 9 x 1P_256x64) | `make synth-dd` |

The engine's figures per unit are listed below (`make synth-dd`).

| Unit | Cells | Registers | Gated registers | Clock gates | SRAM macros | Area (mm2) |
|---|---|---|---|---|---|---|
| cpr_dd_ingress | 16,744 | 1,722 | 1,674 | 213 | 0 | 0.232 |
| cpr_dd_tables | 63,353 | 10,608 | 10,523 | 1,322 | 4 | 1.276 |
| cpr_dd_bins | 66,579 | 7,773 | 4,994 | 644 | 5 | 1.380 |
| cpr_dd_store | 1,511 | 513 | 512 | 64 | 32 | 8.280 |
| cpr_dd_sweep | 35,779 | 10,186 | 9,456 | 1,210 | 0 | 0.761 |
| cpr_dd_search | 12,662 | 1,905 | 1,873 | 238 | 4 | 0.573 |
| cpr_dd_report | 8,664 | 4,113 | 4,096 | 512 | 0 | 0.256 |
| cpr_dd_ctrl | 5,931 | 985 | 934 | 120 | 0 | 0.098 |
| top level | 220 | 0 | 0 | 0 | 0 | 0.002 |
| Total | 211,443 | 37,805 | 34,062 | 4,323 | 45 | 12.86 |

The engine has been synthesized and timed at the slow corner only. Its
layout, equivalence, gate-level simulation, power and formal proofs have not
been run, so it is not yet released. Every figure of this table was measured
on the committed design.

## Known issues

Each line is a failing or unbuilt item, a missed budget or a weakness found
by a probe or by reasoning, with its reason.

### make ci

1. make ci was measured once on 2 processors with the dedispersion engine in it (run 10, 75.2 minutes), and on 8 processors twice on the committed design or the one before its last two tests (runs 8 and 9), against the three runs on 8 processors and one on 2 that the measurement calls for. The 8-processor runs are within 1.2 minutes of the 25-minute budget.

### Router

1. The expected list is not predicted for the full target4 run of make release, because the model's slot bound does not settle there: once the commit windows widen late in the run, each packet that may lose its slot leaves a hole that raises the counts of later requests, and every round flags more packets (Campobasso-PR Verification Plan, section 4). target4 is checked by the scoreboard alone, and target4_short runs the same scenario in make ci with 61 commits against its predicted list.
2. In corner_stall_reset the four inputs carry the same mix of streams, so an input held for a slot would fall behind with the others and G with it. Such a hold is caught by the test's checks of the input lag (one packet time) and of the hold inside a packet, and would not show as drops at the healthy outputs. The lag limit is a reading of target 1's 10 Gb/s, and the grant window (8 cycles) and hold slack (8 cycles) of the model are figures of the microarchitecture rather than of the specification. The hold is checked only on inputs without gaps (corner_stall_reset, review_r5_stall and admission_full), because the log has no per-cycle trace of the inputs.
3. The drop classification of the stall tests assumes that a release runs at most 2 packets and 32 cycles ahead of its output beats. This holds for real packets, but behind queued fills a release can run up to 18 packets ahead (Interface Specification, section 7.4), so a drop classified as an overrun at its commit is not surely one. The scoreboard's window of 3 packets and 40 ready cycles has the same gap, and the model's bound of 40 cycles from release to header may be too tight for a fill queued behind others (found by reasoning, not checked).
4. The predicted list is wide where slot pressure decides the outcome: open entries are 15,710 of 16,000 in load_256_full, 715 of 960 in admission, 2,174 of 3,074 in malformed_mix, 821 of 2,502 in flush_meets_arm, 2,773 of 14,464 in corner_stall and 2,822 of 19,200 in each of review_r5_stall and review_r5_stall_gaps (4,376, 3,214 and 927 before refused positions were predicted). The scoreboard checks accounting, order and counters in these tests as well.
5. No top-level test meets a refused mark with a commit, a move, a flush or the 2^32 wrap, and target4 has no slot refusals. The stream unit test covers each of these meetings. How soon a refused head leaves is checked at the top level only against its timeout (corner_refused), and in the stream checker against the release pipeline.
6. Two of the five core properties do not reach their events inside the proved depth (Campobasso-PR Formal Proofs, section 2): slot conservation is proved to 18 cycles and a full slot lap is not reached by cycle 21, and late and duplicate packets never emitted is proved to 20 cycles while the tagged packet reaches the output at cycle 24. Consecutive output (27 cycles), epoch atomicity across a move (22 cycles, from an abstracted start) and the fill bound (27 cycles) reach theirs. The core proofs use two-beat payloads of the small build.
7. stream_prove, the k-induction of cpr_stream, does not decide at its 400 s limit and is listed in formal/known_failures.txt. The best figure is abc pdr proving 97 of 347 assertions in 900 s. There is no unbounded proof above the free list.
8. core_move, core_move_reach and core_slots run in make release only, because core_move alone took up to 1,470 s on a loaded machine. make ci runs the other router proofs.
9. Fast-corner hold slack is +0.135 ns, from u_core.u_remap/access_entry_q[9] to A_DIN[9] of the table SRAM of copy 1, 0.065 ns short of the flow's 0.2 ns repair margin (make pnr). The buffers at the slowest SRAM inputs are placed by a script after the final global route, which names the macro's slew limit of 0.595 ns itself, because it cannot read it from the Liberty.
10. KLayout DRC of the merged GDS ran only on a 400 x 400 um window at an SRAM pin edge. Its markers are all at the window border, in cells that the window cuts, or off-grid Metal1 pins inside the SRAM macro's own layout. A run of the whole block did not get past the density rules in 12 minutes. LVS was not run.
11. The power runs start from unknown values, and 2,303 nets under load and 122,152 at idle never toggle to a known value. They are counted as static.
12. The layout constraints take the port delays from the clock pin of the register that drives irq, and fail when irq is not driven by exactly one register.
13. The equivalence check compares the SRAM macros at their pins. A planted fault deep in a counter was still undecided after about 14 minutes, so how deep a fault it finds within its budget is not characterised.
14. The kit's Liberty marks the clock gate cell sg13g2_lgcp_1 as don't-use, so synthesis names it explicitly and the layout keeps it.
15. Mutants M04 and M06 are waived without a proof (dv/mutants/waivers.txt). M04 is not equivalent: it changes the order in which streams of one output leave under some tready patterns, which the specification leaves free, and costs no output cycle. An equivalence run for M06 on the small core did not finish.
16. No top-level test meets a flush and a commit arm in the same cycle, because the APB master completes one command before the next. The stream unit test flush_meets_arm covers that cycle.
17. OUTPUT_STALL and the stall cause are checked only where the ports decide them. The check allows OUTPUT_STALL to lag the condition by up to 8 cycles, where the Interface Specification (section 12) gives one cycle on both edges, and the cause's two-cycle lag is not checked. Counter saturation is left to the control unit test.
18. The ingress takes 6 cycles from last beat to commit at full-rate input behind a packet that waits for its slot, against a unit budget of 4, and the egress up to 15 cycles from pick to first output beat, against 14. Target 2 still measures 24 cycles.
19. After a release token or a truncated packet the next packet of that input waits up to 7 cycles for its bank, and two such packets in a row can fill the write staging and lower tready for a few cycles.
20. The self-test of the tready independence check (a loopback model with a combinational path) was run once and is not kept in the repository.
21. The Murphi protocol models are cut down to fit five minutes (Campobasso-PR Interface Specification, section 20.3). Only input 0 of the stream protocol model is disturbed, and the pipeline model takes the refused mark from the specification, not from the stream RTL.
22. The restructured ingress checksum is shown equal to the original by 4 million simulated vectors, not by a proof.
23. The random start of the simulator (two-state mode) is a trial feature of its present release.
24. The unit testbenches run at full size only. The small build is linted, elaborated and used by the formal proofs.
25. Limits of the specification (section 19): a board that drifts ahead one slice at a time still drags G, a flush of a detaching stream with B far ahead sends B - NE fills, the first three headers after a pause longer than J are sequence errors, and a copy of a packet refused a slot that is sent again later is dropped as a duplicate.
26. The refused bitmap of cpr_stream (1,024 bits) is not behind clock gates, because each bit loads on its own.
27. The synthesis estimate meets 64 MHz with 0.004 ns to spare, on a path from rst_n to the dirty-entry pick of the remap table (make synth). The layout meets the clock with +1.885 ns at the slow corner.
28. The refusal of a slot request at a cap is proved for the free list alone. The ingress side (the refused request ends its admission, counts one no slot and never writes) is checked by the bound checkers in simulation, and the core proofs drive admission bounds of 0 to 63 cycles, below the least value that the register accepts, because their harness sets the configuration directly (Campobasso-PR Formal Proofs, section 7.1).
29. reset_one_cycle resets the block in mid-packet and with a commit armed, but not while a commit retires or copies back, nor during the table clear. The end of the table clear is checked within 1,024 +/- 32 cycles, not to the edge.
30. The compare reports the next APB transfer as missing when a reset lands while APB transfers wait behind a table clear, seen with a variant of reset_midtraffic that is not in the test list. The test stimuli avoid that case.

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
19. The compare does not check irq in the cycle before a reset or at the first two edges after it, only that irq is low during the reset. fdw_reset_one_cycle resets a lightly loaded engine (one source), and resets under full load are covered by fdw_reset_traffic, whose resets last 10 and 6 cycles.

### Dedispersion engine

1. The engine has no layout, equivalence check, gate-level simulation, power figure or formal proof yet, so it is not released. Its small build (16 channels, 4 trials, a 16-bin ring, widths to 4) lints and elaborates and is ready for the proofs.
2. The synthesis estimate meets 64 MHz with 0.20 ns to spare, and several paths are near it: the APB path from a table operation to pslverr, the normalization's rounding shift, the missing-packet sum of a window push and the delay of a push in the bins, and the channel sum of the ingress. Pipelining for each is proposed in the Dedispersion Engine Microarchitecture, and none is applied. The 192-pin result buffer net of the sweep is left to layout to buffer.
3. The unit testbenches of the tables and of the sweep hold models written by the designers of those units, not by the verification side. Both are also covered by the top-level tests against the reference model. The tables' unit testbench is left out of the coverage runs, because its Verilator build took more than 25 minutes.
4. The bound checkers are left out of the coverage builds, because Verilator evaluates $stable and $past at the first clock tick against random start values, where the store's read-latency check fails. They run in every make test run.
5. The compare decides outcomes that the specification leaves to timing (skips, restart points, commits that race a lookup) by searching up to 128 orders of the racing events. A log that needs more is reported as a failure, never as a pass. Counters read during a run are checked within windows of 4 or 64 cycles and exactly only in the final dump, and the interrupt line and IRQ_STATUS are only partly checked.
6. The record latency is counted from the earliest edge at which the reference model finds the output due, which is at or after the closing of its last bin, so the figure is an upper bound. It is bounded against the target only in dd_latency.
7. The search takes 520 cycles for the 64 trials of a pass, against the sweep's 512-cycle pass, so back-to-back passes with no stolen write cycle slow the sweep by 8 cycles each.
8. The sweep merges events that the search cannot tell apart in its event queue, and the queue's bound of 12 entries is argued, asserted by its checker, and not proved. The tests rarely queue two events.
9. The running means are kept eight channels to a RAM row, so that one read and one write serve a packet, which costs five 256 x 64 macros instead of one. A channel that is not primed reads back a mean of 0.
10. cpr_fifo, cpr_table_copy and cpr_dd_header_check repeat the weighting engine's cpr_fdw_fifo, cpr_fdw_tables_copy and cpr_fdw_header_check line for line, so that the engine builds without the weighting engine's RTL. The weighting engine moves onto the shared modules at its next release, when its sign-off is rerun.
11. Mutant M84 is waived without a proof (dv/mutants/waivers.txt): it changes which slope entries are cleared in each cycle of the clear after reset, which leaves every entry at zero before any read.
12. The run of mutant M72 writes about 440 MB of assertion messages into its log.
13. The Murphi model is cut down to fit five minutes (Dedispersion Engine Interface Specification, section 15.3): one packet a bin, a ring of 4 slots, 2 open bins, KLIM of 1, 7 headers and 2 commits a run, and no values, search or copy-back.
14. A checker assertion of the bins (a_skip_floor_advances) failed once in dd_reset_traffic on an earlier version of the bins, at the first edge after a one-cycle reset with a commit armed. The property excludes the edge after a reset, so no history of it crosses a reset, and it did not fire in one- and two-cycle resets right after an armed commit (dd_reset_one_cycle). Its cause was not found.
15. Five of the nine throughput runs of make release (dd_throughput_0_0, 0_1, 1_1, 1_2 and 2_3, 17 of the 37 layouts) were stopped before their end, so the full-length throughput target is measured on 20 layouts. The compare of a full-length throughput run takes 20 to 35 minutes in the reference model.
16. The reference model judges a packet when it enters the verdict queue, 6 edges after its last beat, and counts every saturated or clipped value of a taken packet at that edge. The engine judges it at the 8th edge when the queue is empty, and a restart at one of the C + 2 edges after the verdict, the 9th to the (C + 10)th after the last beat, ends the packet's normalization (Dedispersion Engine Interface Specification, sections 5.2 and 8.5). No test aims a restart at that window with clipped values, and the model would report a false mismatch of the saturated counter there that no order of the racing events removes.
17. An unnamed read-latency assertion of the store checker fires at the first clock edge from some random start states (seeds 2, 4, 5 and 9 of any test), because the store has no reset and the checker's history starts random. make ci runs seed 1. The checker sees no reset in the store's scope.
18. Legal packets in one bin cover the same channels or none (an entry's base is a multiple of C, and LAYOUT is locked while enabled), so the written bits of a packet's upper channels cannot be seen at the ports, and dd_duplicate_channels checks them only through duplicates of whole packets.
19. The compare takes every record of a time base that a reset ends as lost, however early it was due, and checks STATUS.cleared, the irq line and eight of the fourteen interrupt causes only at the final dump or not at all.
20. Because the model judges two edges early, a restart at the 7th or 8th edge after a last beat is explained only by the compare's search of racing orders, which a stimulus without the race mark does not start. The search accepts a verdict up to 64 edges after the hand-over, so no test checks the verdict edge exactly. A verdict that the engine holds more than 64 edges past its hand-over, and that a restart then overtakes, would be reported as a false mismatch.
21. No test places a re-base or a falling enable at the 6th to the 8th edge after a last beat, where the packet waits in the bins, so the bins' counting of those packets as disabled at a restart is not reached by the top-level tests. The re-bases of dd_rebase_commit come 4 or 5 edges after a last beat, where the ingress counts the packet as disabled.
22. The one-cycle resets of dd_reset_one_cycle that follow traffic are placed from the hand-over edge, 6 edges after a last beat. The reset meant for the edge after the verdict that closes bin B - 1 falls on the edge before that verdict, so the packet is forgotten and bin B - 1 does not close, and no test resets the engine just after a close that swaps the maps. The offsets 0 to 8 and 0 to 4 run from two edges before a verdict to six and two edges after it.
23. The verdict at the 8th edge after the last beat of a packet that finds the queue empty (Dedispersion Engine Interface Specification, section 5.2) also needs the normalizer idle and one of the bins' four write entries free. The normalizer is idle because packets come at least P + 1 edges apart and C is at most P / 4. That an entry is free is argued from that spacing, the store writes of a packet and the skip floor claimed at its verdict, for which a slot clear waits, and is neither proved, asserted nor checked by a test.
24. The model looks up a header at the edge that takes it, while the engine looks up at the 2nd edge after it, so a restart at the header edge or the edge after it leaves the packet in the new time base (Dedispersion Engine Interface Specification, section 5.2). For a re-base, only the compare's search of racing orders explains this, and a stimulus without the race mark does not start it. For a falling enable no order explains it, because the engine sets H from the packet and judges it disabled at its verdict, while the compare expects H unset. Probes at the ports showed both cases, and no test places a restart there.
25. The compare's windows accept a count or a cause at the edge of its event as well as at the edges of the Dedispersion Engine Interface Specification, section 11.1, except for the disabled count of the next item, and no test places a read, a counter clear or a W1C where those edges decide the outcome. The edges of section 11.1 were measured by probes at the ports, which are not kept, for P = 8, 16 and 32 with the verdict queue empty. No edge was measured behind a waiting packet, and the early commit and discarded counts of a falling enable were bounded to the restart edge or the next.
26. A packet looked up in the old time base (Dedispersion Engine Interface Specification, section 5.2) and ending at or after the restart is counted as disabled at the edge after its last beat, while the model judges it at its hand-over, 5 edges later. A read of the disabled counter completing 2 to 5 edges after such a last beat, or a later read after a clear of it completing 1 to 5 edges after it, is reported as a false mismatch. Probes showed it, and no test reads or clears the counter there.
27. Two window pushes of more than eight bins judged exactly two edges apart lose the missing count of the first push's never-opened bins, because the second restarts the bins' shared multiplier before the first push's second part is added. This was found by reading the RTL and was not run. Verdicts come that close only when the first push is a fill and the next packet already waits in the verdict queue, and no probe of the verdict timing has produced a waiting packet.
28. The run drains on quiet ports, so a stimulus with THRESH at its maximum and outputs still due at its end can reach the final dump while the sweep is still working. The compare then reports NEXT_OUTPUT as a mismatch. A probe with about 30 outputs left showed it.
