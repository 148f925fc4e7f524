==========================================================
Campobasso-PR Dedispersion Engine Verification Plan
==========================================================

1 Flow
======

The dedispersion engine (cpr_dd_top) is verified at its ports. A stimulus
file of timed commands is driven into the engine by the top-level testbench,
which writes an observed log of the packets taken, the input waits, the
records, the APB transfers and the interrupt changes, and ends with a dump
of the counters and state registers. A Python transaction-level reference
model reads the same stimulus, replays the packets at the cycles that the log
gives for their headers and last beats, and predicts the class of every
packet, every dedispersed sum and every record, the answer of every APB
access and the final counters. The compare checks the log against the
prediction. The model is written from the Campobasso-PR Dedispersion Engine
Interface Specification. It sees the design only through the log and never
reads the RTL.

A test passes when the simulator ends without a violation line or a failed
assertion of the bound checkers, the log has no unparsed line, it ends with
an end line and a dump, and the compare reports no failed check. The compare
prints one line per failure, notes for the races it resolved, and last the
count of checks passed and failed, from which the result of the test is
taken.

1.1 Files
---------

The verification files of the engine are listed below.

==================================  ========================================================
File                                Contents
==================================  ========================================================
dv/model/cpr_dd_arith.py            detection, normalization, delays and figures,
                                    bit-exact, in NumPy integers
dv/model/cpr_dd_payload.py          packet headers, payload samples and pulses, stimulus
                                    packet parser
dv/model/cpr_dd_search.py           boxcars, runs, records and the record format
dv/model/cpr_dd_model.py            reference model of the engine, with timing windows
dv/model/cpr_dd_files.py            stimulus command and observed log parsers
dv/model/cpr_dd_compare.py          compare of a log against the model
dv/model/cpr_dd_stim.py             stimulus generator, one named test each, fixed seeds
dv/model/cpr_dd_detection.py        detection test of the search, in the model alone
dv/tb/tb_dd_top.sv                  top-level testbench, with the files of dv/tb/dd_tb.f
dv/unit/dd_tables                   tables unit testbench and its model
dv/unit/dd_sweep                    sweep unit testbench and its model
dv/protocol/cpr_dd_ring.m           protocol model of the bin ring, sweep and commit
==================================  ========================================================

The testbench, its bus models, the stimulus format and the log format are
described in the Campobasso-PR Dedispersion Engine Testbench document. A test
runs dv/tests/cases/NAME.stim when that file exists and otherwise writes its
stimulus with ``python3 dv/model/cpr_dd_stim.py NAME --out FILE``. No engine
test has a hand-written file at present. Every run starts the engine from a
random two-state state, so state that is not reset is exercised.

1.2 Inputs of the model
-----------------------

The model takes these times from the log, all of them port handshakes: the
edge at which each header was taken, the edge of each packet's last beat on
the wire (or the cut by a reset), the waiting runs of each open packet, the
completion edge and pslverr of each APB transfer, the resets, and the edges
at which records were taken. Everything else is predicted. Logged APB
transfers are paired in order with the APB commands of the stimulus, and a
transfer that matches no command fails the test. The pslverr of a commit
command decides whether the model takes it as refused, because the end of
the previous commit lies in a window (section 2.3). The model checks the
pslverr of every other write whose answer does not rest on such a window.

2 Reference Model
=================

2.1 Arithmetic
--------------

The functions below implement sections 6, 8.3, 9.2 and 10.1 of the
specification with integers in and integers out. The detection test uses the
same functions.

=========================================================  ===================================
Function                                                   Result
=========================================================  ===================================
``packet_powers(words, beats_log2, a, c, pshift)``         channel powers and saturated flags
``normalize(power, mean, primed, gain, restart, ...)``     x, new mean, clipped flags
``delays(slopes, d0, trials, klim)``                       k(d, c) and the clamped flags
``figures(boxcars, scales)``                               F_w of every width
``Search.apply_pass``, ``apply_skip``, ``apply_restart``   records of one event
=========================================================  ===================================

The sums of an output are formed from the model's own ring of 512 slots, so a
slot cleared too early or read for the wrong bin shows as a wrong sum. Most
tests set THRESH to its minimum and RUN_MAX to 1, so that every output gives
one record for each trial and every dedispersed sum reaches the compare
through the boxcar of width 1.

2.2 Packets and verdicts
------------------------

The model rebuilds each packet from its stimulus line, with the payload rule
of the testbench written a second time in cpr_dd_payload.py. A header taken
while the engine is disabled is disabled. Otherwise its checks use the RUN
value in force, and a header that passes is looked up at the edge it was
taken, with the steps of section 7.2, including step 5. The class of a
packet that passes the ingress is decided by its verdict, which the model
makes at its hand-over edge, six edges after the last beat. The engine
judges it at the 8th edge after the last beat when the verdict queue is
empty, and later when it is not (section 5.2), so the model's verdicts come
two edges early. A packet looked up before a restart that comes before its
verdict in the model is disabled.

The verdict follows section 8.1 in order. The model keeps the open bins,
closes bins by EXPECT and by the window push, counts missing packets,
normalizes into its ring, and makes outputs due as bins close. An output
whose slots newer bins had taken by the edge it became due is marked forced
and must be skipped.

2.3 Timing windows
------------------

The specification fixes the order of events but leaves several internal
times free. The model gives every such event a window of edges, and an
outcome is taken as sure only when the whole window lies on one side of the
edge that depends on it. The windows are listed below.

================================  ==============================================================
Time                              Window
================================  ==============================================================
lookup of a header                its effect on H within 4 edges of the header (LOOKUP_SLACK)
verdict of a packet               its hand-over edge to 64 edges later (VERDICT_SLACK), for
                                  the two edges to the verdict and the verdict queue
counter and cause events          the event's window plus 4 edges (EVENT_SLACK)
saturated values                  the verdict window plus 16 edges
map swap                          the verdict that meets its conditions plus VERDICT_SLACK
slope swap                        from the edge that makes output B - 1 due, without end
commit done                       after the later swap, up to 64 + 4 (Dm + Dg + Ds) edges and
                                  16 more (COPY_SLACK) after the end of the later swap window
clear after reset                 1,024 edges
================================  ==============================================================

A counter read is checked against the least and the most count that the
windows allow at the read's edge, from its last clear on.

2.4 Rules where the specification leaves timing free
----------------------------------------------------

The compare applies the rules below. Each takes from the log only what the
specification leaves to timing, and checks everything else exactly.

- Commit arm against a lookup. When a header was taken within LOOKUP_SLACK
  edges before a commit command, the arm may see H before or after its
  lookup, which gives up to two boundaries (or an immediate commit). The
  compare takes the boundary that the epochs of the records allow, the first
  output of the new epoch at or after B and the last of the old one before
  it. When the records do not decide, the test fails.
- Packets near a restart or a commit. A header or a verdict that falls
  within the window of a re-base, a CONTROL write or a commit is a race. The
  model takes the events in log order. A race is only noted when every other
  check passes, because that order then explains the log, and is a failure
  otherwise.
- Search settings. A THRESH, RUN_MAX or SCALE write that falls between the
  edge at which an output became due and the record seen for it may apply to
  that output or not. The compare takes the oldest settings that give the
  records seen, and later outputs may not go back to older settings.
- Skips in minimum mode. With THRESH at its minimum and RUN_MAX 1, the
  compare finds each finished output by its records. An output with no
  records was skipped, which is allowed only when a bin W or more after it
  had been opened or had closed before the next record seen (section 9.3).
  A forced output must be skipped and must not appear.
- Skips outside minimum mode. Only forced outputs may be skipped. Every
  other output must give its records, so a test outside minimum mode must
  keep the sweep ahead of the ring.
- Restart cut. At a restart, the outputs finished before it are those whose
  records, followed by the records of the restart, equal the records seen.
  The compare tries every cut within the last 64 due outputs and takes the
  longest that fits. The discarded outputs count is then checked against
  the range from the longest to the shortest fitting cut.
- Record drops. While the candidate tready is not always high, a predicted
  record may be missing from the log, unless the log holds a different
  record for the same output and trial at that place. The record drop
  counter is checked against the range that this allows.
- Reset. Records made before a reset may be lost with the FIFO, and a
  packet cut by a reset is not counted.

2.5 Registers and counters
--------------------------

Register reads are checked as listed below.

=================================================  ===============================================
Register                                           Check
=================================================  ===============================================
settings, CONTROL, COMMIT_SEQ, IRQ_ENABLE,         exact
TABLE_INDEX, ID, unlisted addresses
HIGHEST, BOUNDARY, NEWEST, EXPECT, TABLE_DATA      exact, when no packet event came in the 200
                                                   cycles before and no verdict is pending,
                                                   otherwise not checked
STATUS                                             h_valid, refused, late, early and running,
                                                   under the same quiet rule
counters 0 to 10, 15 to 18                         within the range of their event windows
counters 11 to 14 and 19 (sweep and records)       at the final dump only, against the tallies
                                                   of the search compare
NEXT_OUTPUT                                        at the final dump only
IRQ_STATUS, also in the final dump                 malformed, unmapped, sequence error, late,
                                                   duplicate and missing causes, set when an
                                                   event surely came after the last reset or
                                                   W1C of the bit, clear when none can have
                                                   come, from the windows of their counters
=================================================  ===============================================

The final dump checks every counter, STATUS with its epoch, busy and armed
equal to the model's armed state, cleared set, and HIGHEST, BOUNDARY,
NEWEST, NEXT_OUTPUT and EXPECT exactly. The counter identity of section 11.1
is not checked on its own. Each class counter is checked against the model.

3 Tests
=======

The engine's tests are listed below with what each checks beyond the record
compare, the APB answers and the final dump, which every test checks, and
the sections of the specification that each serves. The stimulus of each
test is given in detail in the Campobasso-PR Dedispersion Engine Testbench,
section 7.

=====================  ====================================================  ====================
Test                   Checks                                                Serves
=====================  ====================================================  ====================
dd_smoke               four map entries, 30 bins with pulses at KLIM 8       6, 8, 9, 10
dd_layouts             every size and legal layout after a disable, and the  4.3, 6, 12.4
                       illegal RUN and LAYOUT writes refused
dd_throughput_short    every size and layout at full beat rate over the      3.2, 9.2, 14
                       whole band, tready never low (testbench check)
dd_load_short          2,000 packets of 1,024 bytes at 10 Gb/s with gaps,    6 to 10
                       candidate backpressure and pulses, every record
                       exact
dd_commits_short       60 commits of gains, slopes, restart bits and map     2, 7, 8.3
                       entries under that load, boundaries behind and
                       ahead of the bin being sent
dd_commit_phases       commits before the first packet, ahead of H, late,    7.3, 7.4, 7.5, 12.3
                       refused while busy, across a re-base and a
                       disable, commit and re-base in one write, reads of
                       both copies and of a mean (DD3, DD9, DD11)
dd_rebase_commit       re-bases 4 or 5 edges after a last beat, with the     5.2, 7.4, 7.5 (DD7)
                       packet still in the ingress, each followed at once
                       by a commit while H is unset, in one write or two,
                       new gains and slopes in the shadow
dd_latency             bins one at a time with the sweep idle, THRESH 0,     10.2, 14
                       RUN_MAX 4
dd_random_1 to 3       random phases of size, layout, KLIM, THRESH,          all
                       RUN_MAX, MEAN_RATE, INPUT_STOP, gains and slopes,
                       with faults, fills, pulses, sequence steps, tready
                       modes and commits
dd_wrap                a run across 2^32 from an origin 100 bins before it,  1.1, 9.1 (DD5)
                       and a commit after the wrap
dd_clamp               delays past KLIM with D0 = 40, then D0 = 0xFFF with   9.2, 11
                       KLIM = 0, clamp counts and flags
dd_backpressure        candidate tready off, in spells, random and in a      3.3, 10.4
                       pattern, FIFO full and record drops
dd_overload            1,400 bins of one packet each, faster than the        8.4, 9.3 (DD12)
                       sweep, outputs skipped before their slots are reused
dd_pass_over           pairs of jumps with 256-byte packets back to back,    8.4, 9.3 (DD6)
                       the second while empty bins of the first still wait
                       for their slot clear, so closed bins are passed over
                       while the sweep lags
dd_run_max             runs ended by a miss, by RUN_MAX 3, 255 and 1, a      10.2, 12.4
                       refused RUN_MAX of 0, and runs cut by a re-base
dd_thresh_min          THRESH at its minimum with RUN_MAX 1 and scales       10.1, 10.2
                       from 0 to 0xFFFF, changed while running
dd_reset_traffic       reset in mid-packet and during an armed commit, APB   13
                       accesses and commands in the first cycle after it
dd_reset_one_cycle     rst_n low for one edge in mid-packet with a commit    13, 7.4, 9.3
                       armed, one edge before the verdict that would close
                       bin B - 1, one edge after a bin's close with records
                       waiting, during a pass, during the clear with a
                       table write waiting, at each edge from two before
                       to six after a verdict while outputs are skipped,
                       and from two edges before to two after the verdict
                       of the jump that passes closed bins over, each
                       followed by an APB read and a packet in the first
                       cycle, a command that waits for the clear, and
                       traffic with records
dd_unmapped            packets during the clear, invalid, misaligned and     7.1, 7.2, 8.2
                       out-of-band entries, bins closed by the push
dd_malformed           every error kind, input stops short of, at and past   5.1, 5.3
                       INPUT_STOP, INPUT_STOP 0 and changed during a packet
dd_late_dup_fill       late, duplicate and fill packets, bins of fills       8.1, 8.2 (DD1)
                       only, incomplete bins, a packet ahead of the window
dd_duplicate_channels  duplicates for C = 1, 2, 4 and 8, each counted once,  4.3, 7.2, 8.1, 8.2
                       writing nothing and leaving its bin's count: a copy
                       of one entry straight after it, a copy that would
                       complete the bin, copies of a fill and a fill as a
                       copy, copies in the newer open bin, a bin closed by
                       the push, then two entries on one base and a
                       misaligned entry across the upper half of a packet,
                       which is unmapped
dd_saturation          clipped powers and values, PSHIFT and NSHIFT 0 and    6, 8.3, 11
                       31, MEAN_RATE 0
dd_seq_error           headers past J and behind -K, at both limits, the     7.2 (DD2)
                       extremes of the distance, a refused JUMP of 0
dd_jumps               jumps of 1 to 65,535 bins with 256-byte packets back  8.1, 8.4, 9.3
                       to back, across W (DD4, DD6)
dd_apb_rules           reset values, unlisted addresses, strobes, refused    11, 12
                       values, locks, table operation refusals, counter
                       clears, causes and W1C
=====================  ====================================================  ====================

The full-length runs of the targets are listed in dv/tests/release_tests.txt
and run under make release: dd_throughput_S_C for every size code S and
channel count C at KLIM 480 over 2,000 bins, dd_load with 20,000 packets,
and dd_commits with 1,000 commits.

3.1 Tables unit test
--------------------

The test unit_dd_tables drives cpr_dd_tables alone (dv/unit/dd_tables). The
testbench stands in for the ingress, the bins, the sweep and the control
unit, and a cycle-level model in SystemVerilog (tb_dd_tables_model_pkg)
predicts the answers of the unit at every edge from what was driven before
it. The bound checker of the tables is compiled in. Background traffic sends lookups 9 to 14 cycles
apart, with a few far-ahead headers, and releases each accepted packet
later. The copy-back has no fixed length, so its end is checked against the
bound of section 7.4 from the later swap.

The cases are listed below.

===========================  =============================================================
Case                         Content
===========================  =============================================================
clear                        lookups and table operations during the clear
command_during_clear         a command held until the clear has finished
first_commit                 first load and a commit while H is unset
arm_meets_lookup             a commit on the edge of a lookup with N equal to and one past
                             its header
releases_meet_lookup         releases of the ingress and the bins on the edge of a lookup
far_headers                  far-ahead and far-behind headers, then a commit that
                             completes within its bound (DD2)
lagging_source               late packets of a lagging source around a map swap, not
                             counted in flight (DD8)
arm_pulse                    the arm pulse after every accepted arm, immediate ones
                             included, and none for a refused command (DD9)
rebase_before_map_swap,      a re-base or a falling enable with the commit armed before
disable_before_map_swap      the map swap (DD3)
rebase_after_map_swap,       the same after the map swap, with the slope swap pending
disable_after_map_swap
restart_on_swap_edge         a restart on the edge of the map swap, of the slope swap and
                             of both
operations_during_commit     writes and shadow reads refused while busy, and the refusals
                             that do not depend on a commit
gain_read_meets_copy         gain reads of the copy that the copy-back writes
random                       random sequences of traffic, commands and operations
===========================  =============================================================


3.2 Sweep unit test
-------------------

The test unit_dd_sweep drives cpr_dd_sweep with cpr_dd_store
(dv/unit/dd_sweep). The testbench stands in for the bins, which write whole
bins into their slots once the reader allows, and for the search, which
takes every event, reads every buffer and checks every sum against the
model's delays and sums. Slopes are served as the tables would serve them,
with commits whose slope swap comes some cycles late at random. The cases are
random_delays, back_to_back (outputs made due together while the search is
slow, DD1), last_group_skip (a skip in the last group, DD1), restart_in_pass,
wrap, pressure, klim_zero and far_trials. At the end the test compares the
totals of clamped, skipped and discarded outputs and of restarts, and fails
unless it saw passes, skips, aborts in the last group, discarded and clamped
outputs, stolen store cycles and a pass that waited for a free buffer.

3.3 Detection test
------------------

dd_detection (dv/model/cpr_dd_detection.py) runs the model's arithmetic
without the simulator. It injects one pulse at a matched S/N of 12 for every
trial and width level into normalized noise at KLIM 480, searches with a
threshold of 8 standard deviations of the boxcar, and requires each pulse to
be reported at its trial within one, its width level within one and its peak
within the width. It fails on a record away from every pulse, and on any
record in 100,000 outputs of pure noise. The RTL's agreement with the model
is shown by the top-level tests, which compare every record bit for bit, not
on this stimulus.

4 Target Measurements
=====================

The figures of section 14 of the specification are obtained as listed below.

========================================  =========================================================
Figure                                    How it is obtained
========================================  =========================================================
input rate, tready never low              testbench check in every test, dd_throughput_short and
                                          dd_throughput_S_C
no output skipped at full beat rate       the compare of every dd_throughput test requires the
                                          skipped counter of the final dump to read 0 and no
                                          input wait with tready low
record latency, 2,048 cycles or fewer     the compare measures each matched record from the
                                          edge at which the model first finds its output due,
                                          which is at or after the closing of its last bin, and
                                          dd_latency fails above 2,048 cycles
copy-back after the later swap            bounded in the model's windows, measured only by
                                          unit_dd_tables
========================================  =========================================================

The measured figures are stated in the README with the make target that
measured each. dd_latency measured a worst record latency of 1,056 cycles
over 496 records. The release runs dd_throughput_2_0, 2_1, 2_2 and 1_0 ran
20 of the 37 legal layouts for 2,000 bins each at KLIM = 480 with no input
stall and no skipped output, before the addition of these two checks to the
compare, and their final dumps were read for the same figures. The other
five throughput runs were stopped before their end.

5 Coverage
==========

make dd-coverage builds the sweep's unit testbench and the top-level
testbench with line and branch coverage, without the bound checkers, runs
the sweep's unit test and every test of dv/tests/dd_tests.txt, merges the data and measures the
engine's RTL files of rtl/cpr_dd_top.f other than the interfaces. The
router's RAM wrapper and the shared packages are excluded, each with its
reason in the report. The goal is 90% of lines and 90% of branches, and a
run that ended with an error is counted as far as its data goes and is
reported.

make dd-coverage measured 97.6% of lines (1,777 of 1,820) and 95.9% of
branches (1,270 of 1,324). The tables' unit testbench is left out, because
its Verilator build of generated files of over ten megabytes took more than
25 minutes, and the top-level runs cover the tables.

6 Mutants
=========

The engine's 30 mutants, M63 to M92 of dv/mutants/mutants.tsv, are
deliberate test bugs drawn once by scripts/mutants.py over its seven units,
15 in control and 15 in data logic, each applied to a copy of the RTL and
run against its test in make mutants. A build error or a wall-clock
time-out does not count as a kill, while an assertion, the compare and the
testbench's cycle watchdog do. 27 are killed. M76 and M77 survived their
first tests and are killed by dd_run_max and by dd_ring_reuse, a test added
for M77. M69 and M87 are proved equivalent by eqy
(dv/mutants/equivalent.txt), and M84 is waived with its reason
(dv/mutants/waivers.txt).

7 Protocol Model
================

dv/protocol/cpr_dd_ring.m is a Murphi model of the bin ring, the sweep and
the commit with its two swaps, at a ring of 4 slots, 2 open bins, KLIM = 1,
J = 4, K = 3 and a verdict queue of 2, on a sequence space of 32 that every
run crosses. make model runs it, outside make dd-test. Its properties, sizes
and what it leaves out are given in the Campobasso-PR Dedispersion Engine
Interface Specification, section 15, with its state count and run time. It found DD7, and the rules of DD6 and
DD8 were settled with it.

8 Limits
========

The following is not checked:

- The interrupt line and most causes. The compare parses the irq lines of
  the log but does not check them. Of IRQ_STATUS it checks only the causes
  of the ingress and the verdicts (section 2.5). The others are checked only
  by the assertions of the control unit's checker.
- The figures of section 14 other than tready, as section 4 states.
- The normalization cut by a restart. The model counts every saturated or
  clipped value of a taken packet at its verdict, while the engine does not
  clip the channels that a restart in the C + 2 edges after the verdict (the
  9th to the (C + 10)th after the last beat when the queue is empty) leaves
  unnormalized (Campobasso-PR Dedispersion Engine Interface Specification,
  section 8.5). A clipped value cut in this way would be reported as a
  counter mismatch that no order of the racing events removes.
- The verdict edge. The model judges every packet two edges early and
  ignores the verdict queue (section 2.2), and the counters allow 64 edges
  for it. A restart at the 7th or 8th edge after a last beat is explained
  only by the search of racing orders. A verdict queue that delays packets
  by more than 64 edges, or reorders them, is found only through the records
  and the counters. No test checks the verdict edge exactly.
- A restart that meets a packet in the bins. No test places a re-base or a
  falling enable at the 6th to the 8th edge after a last beat, where the packet
  waits in the verdict queue, so the bins' counting of those packets as
  disabled at a restart is not reached by the top-level tests. The re-bases
  of dd_rebase_commit come 4 or 5 edges after a last beat, where the ingress
  counts the packet as disabled.
- Registers while packets are moving. HIGHEST, BOUNDARY, NEWEST, EXPECT, the
  staging words and STATUS are checked only after 200 quiet cycles, STATUS.busy,
  armed and cleared and NEXT_OUTPUT only at the final dump, and the sweep
  counters only at the dump, as ranges.
- The exact edge of a swap, of the end of a commit, and of counter events at
  the ports. Only the windows of section 2.3 are used, and they accept a
  count or cause at its event edge as well as at the edges of the
  Campobasso-PR Dedispersion Engine Interface Specification, section 11.1.
  No test places a read, a counter clear or a W1C where those edges decide
  the outcome. The tables unit test checks the swap edges at the unit's
  ports.
- The disabled count of a packet looked up in the old time base that ends at
  or after a restart. The engine counts it at the edge after its last beat,
  and the model at its hand-over, so a read of the disabled counter 2 to 5
  edges after that last beat, or a clear of it 1 to 5 edges after it, would
  be reported as a false mismatch. No test reads or clears it there.
- Races inside the windows of section 2.4, which the stimulus keeps rare.
  The order of the log is accepted when it explains every other check.
- Skips caused by the sweep's lag, outside minimum mode, and the absence of
  skips at full rate (section 2.4).
- DD8 and DD10 at the ports. No test makes a source lag the others behind a
  closed bin B - 1, or lowers RUN_MAX under an open run whose next output is
  a hit. The tables unit test covers DD8.
- Written bits of a packet's upper channels. Two packets judged into one bin
  cover the same channels or none in common, because a base must be a
  multiple of C and LAYOUT can change only across a restart. A duplicate is
  therefore always found through its base channel, and a written mask that
  marks only the lower channels of a packet of C = 2, 4 or 8 passes every
  test.
- DD9 at the ports, which needs DD7 to show (Campobasso-PR Dedispersion
  Engine Design Review).
- Records of a time base that a reset ends. The compare takes every
  predicted record of such a time base that is not in the log as lost with
  the FIFO, however long before the reset it was made, so a sweep that
  stops before a reset is not found by the records. The counters of the
  sweep and of the records are read only at the final dump.
- STATUS.cleared while the run is going. It is checked only at the final
  dump, and the end of the clear at the ports only through the lookups
  that it makes unmapped.
- Runs of more than 2^31 outputs. dd_wrap crosses the 2^32 wrap from an
  origin close to it.
- The detection figures on the RTL, which are measured in the model only.
- Formal proofs of the engine, which have not been written.
