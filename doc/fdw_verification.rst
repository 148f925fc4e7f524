========================================================
Campobasso-PR Weighting Engine Verification Plan
========================================================

1 Flow
======

The weighting engine (cpr_fdw_top) is verified at its ports. A stimulus file
of timed commands is driven into the engine by the top-level testbench,
which writes an observed log of the handshakes, packets, APB transfers and
interrupt changes. A Python transaction-level reference model reads the same
stimulus, predicts the fate of every input packet and the answer of every
APB access, and the compare script checks the log against the prediction
packet by packet. The model is written from the Campobasso-PR Weighting
Engine Interface Specification alone. It sees the design only through the
log and never reads the RTL.

A test passes when the compare finds no mismatch, the log has no violation
line and no unparsed line, it ends with an end line, and every target or
cover point of the test is met. The compare prints one line per target
figure and, last, the count of checks passed and failed.

1.1 Files
---------

The verification files of the engine are listed below.

================================  ==========================================================
File                              Contents
================================  ==========================================================
dv/model/cpr_fdw_arith.py         arithmetic of the weights and samples, bit-exact
dv/model/cpr_fdw_model.py         reference model, with the arithmetic functions re-exported
dv/model/cpr_fdw_files.py         stimulus and log parsers, input packet bytes
dv/model/cpr_fdw_stim.py          stimulus generator, one named test each, fixed seeds
dv/model/cpr_fdw_compare.py       compare, target figures and cover points
dv/model/cpr_fdw_accuracy.py      accuracy of the arithmetic against exact evaluation
================================  ==========================================================

The testbench, its bus models and the stimulus and log formats are described
in the Campobasso-PR Weighting Engine Testbench document. A test runs the file
dv/tests/cases/NAME.stim when it exists and otherwise writes its stimulus at
run time with ``python3 dv/model/cpr_fdw_stim.py NAME --out FILE``. No engine
test has a hand-written file at present. The generator also takes
fdw_random_N for any N, with seed 200 + N, for runs beyond the listed seeds.

1.2 Inputs of the model
-----------------------

The model takes two kinds of timing from the log, both port handshakes: the
cycle in which each input header was taken (``in`` lines) and the completion
cycle of each APB transfer. Everything else is predicted. Logged APB
transfers are paired in order with the APB commands of the stimulus, and a
command that never completed is a failure unless a reset could have dropped
it.

2 Reference Model
=================

2.1 Arithmetic
--------------

The functions below implement sections 6.2 to 6.6 of the specification with
integers in and integers out. They are the reference for the weight-path unit
testbench as well as for the top-level tests.

=====================================================  ====================================
Function                                               Result
=====================================================  ====================================
``delay(tau0, tau1, n0, n)``                           (tau, range_error)
``sky_frequency(f0, channel, step)``                   f
``phase(theta, f, tau)``                               phi
``quarter_table()``                                    1,025 entries of Q(k)
``unit_vector(phi)``                                   (cu, su)
``weight(gain, phi)``                                  (w_re, w_im)
``weigh_sample(i, q, w_re, w_im, shift)``              (y_i, y_q, saturated)
=====================================================  ====================================

A payload is weighted in NumPy, one beat of eight lanes at a time against
the beat's weight, in 64-bit integers. The vectorised path is checked
against ``weigh_sample`` by the accuracy test. Weights and delays are cached
per model entry and sequence. The compare of fdw_load (20,000 packets of
1 KiB) takes about 25 s and that of fdw_commits about 80 s.

2.2 Packets
-----------

The model rebuilds each input packet from its stimulus line, zeroes the bytes
whose tkeep bit is low, and applies the header checks with the RUN value in
force when the header was taken. A packet that fails them is a malformed
drop. A header that passes is looked up two cycles after it was taken. The
lookup applies the rows of section 7.2 in order, moves H, forgets R once H is
more than K past it, and fixes the copy and epoch of the packet. The map
entry and the model entries are taken from that copy, so the valid bit and
the A0 + A > 256 check follow the copy the packet would read. Truncated
packets are completed with zero beats and oversized ones cut at P beats.

For every packet that leaves, the model gives the output header (carried
fields, weighted flag, weight epoch, new checksum), the payload words and the
payload CRC. For every other packet it gives the drop reason.

2.3 Order of events
-------------------

Events are processed in cycle order. On one edge a lookup comes first, then
an APB transfer completing on that edge, then a header taken on that edge.
A header taken at cycle t is therefore looked up before a command completing
at u when t + 2 <= u (section 7.3), a write of LAG, JUMP or IDLE applies to
lookups at later edges, and a locked register write on the edge of a header
applies to that header. A commit retires at the lookup that meets the LAG
rule, and the retirement cycle is then exact.

The rules that refuse a command, a table write or a locked register write are
judged on the state before the edge, as section 7.5 requires. The model keeps
H as it stood before a lookup on the same edge, treats a commit retired by a
lookup on that edge as still armed, and takes a packet as held from the edge
after its header until its last beat leaves. A re-base accepted while a
commit is armed keeps the commit's epoch, image and written-entry counts, and
sets B = N, H = N - 1 and forgets R. Packets looked up before it keep the copy
they were given. Every re-base forgets R, so a header before the boundary of
the last retired commit that is looked up while the re-base is armed is
accepted, and it takes the active copy when it also lies before N (section
7.3).

A reset ends at the first edge with rst_n high. A read that completes at
that edge or later sees every register, STATUS field, counter and cause at
its reset value, after a reset of one cycle as after a longer one. The
table clear ends at the 1,024th edge after the last edge with rst_n low, so
a STATUS read completing at that edge sees cleared low and one completing at
the next edge sees it set, and a COMMAND or table operation that completes
at or before that edge is a failure (section 9.4). A reset that begins
before the clear ends starts it again.

2.4 Windows and open entries
----------------------------

Several internal times are bounded by the specification but not fixed. The
model keeps them as windows of cycles and decides an outcome only when the
whole window lies on one side of the event that depends on it. The windows
are listed below.

==================================  ============================================================
Time                                Window
==================================  ============================================================
idle retirement                     only while d(B, H) <= 1, from the last lookup that was
                                    not a sequence error plus IDLE (not before the arm or the
                                    IDLE write) to the drain bound of the last packet of epoch
                                    E plus IDLE plus 4. The count runs from that lookup before
                                    the arm as well and stays at IDLE once there, so an arm
                                    after a quiet spell retires at once
swap                                from the retirement to the drain bound of the last packet
                                    of epoch E
end of the copy-back                swap plus 16 + 2 Dm + (P + 1) Da, plus 2, plus one cycle
                                    for each dropped header-only packet looked up meanwhile
drain bound of a packet             see below
counter and cause events            their cycle plus 6 (registered updates; the specification
                                    gives no bound, and fdw_clear_race saw a sequence error
                                    counted 4 edges after its lookup)
register reads                      a change is surely visible two cycles after its edge,
                                    except a reset and the end of the table clear, which are
                                    exact
==================================  ============================================================

The drain bound of a packet is the cycle by which its last beat has surely
left. It uses the figures of section 11 with a margin: at an output that is
surely ready, the packet leaves within 36 + P cycles of its last input beat,
or P + 1 cycles after the packet before it. Cycles in which the stimulus may
hold tready low (off, random or a pattern) give no progress, so a packet
stalled there has no bound until tready is surely high again. The bound is an
assumption drawn from the performance figures, not from a rule of the
specification.

An entry whose outcome depends on where a time falls in its window is open.
The entry then lists its allowed outcomes and the section that allows them,
and the compare prints the count of open entries and the first twenty. Open
entries arise in these cases:

- An APB command, table write or shadow read while the commit may or may not
  be done. The model checks that the logged pslverr is one of the two
  allowed answers and follows that branch. A re-base inside the idle
  retirement window is open in the same way.
- A locked register write while a packet may or may not be held.
- A register read whose value may change within its window, such as STATUS
  during an idle retirement or a counter read while packets are still
  leaving. The allowed set or range is checked.
- A packet before the boundary looked up inside the idle retirement window,
  which may be weighted or stale.
- A packet in the engine when a reset begins, which may leave whole, leave
  cut or not leave.

The generator spaces commands past the end of every window, so that the
directed tests have no open entry except where a test aims at one
(fdw_stall_retire reads STATUS while a stalled packet holds the idle count,
fdw_reset_traffic resets with packets in flight, and fdw_apb_rules sends
commands across the end of a copy-back).

2.5 Compare
-----------

The compare walks the expected outputs in header order against the logged
output packets. Each expected packet is matched by its carried header fields
and then checked for the whole header, P + 1 beats, the payload CRC and an
output header later than its input header. With ``+dump=1`` the log carries
the payload bytes, which are then compared as well, and a mismatch is shown
lane by lane. An open packet
may be missing. An output that matches no expected packet, or one out of
order, is a failure. APB answers are checked field by field against the
allowed sets, and an access to an unlisted address must read 0 without
pslverr. The irq level is checked at every logged change, every APB
completion and the end line, against the causes and enables that are surely
or possibly set at that cycle. Inside every reset, from its first edge, irq
must be low (section 10).

Three port rules are checked in every test from lines that the testbench adds
to the log. They are listed below.

=====================  ======================================================================
Check                  Rule
=====================  ======================================================================
gap-free output        a packet whose input had no cycle without a beat, header to tlast,
                       has no cycle of m_axis_tvalid low after a cycle with m_axis_tready
                       high, from its header to its tlast (section 3.3)
input holds            while m_axis_tready has been surely high for 300 cycles, every run of
                       s_axis_tready low starts within P + 2 cycles after a truncated
                       packet's tlast or a stop, and ends by P + 2 cycles after it
                       (section 3.2)
busy and done          once a STATUS read shows busy clear after an accepted commit, every
                       later read of IRQ_STATUS before a clear shows the commit done cause,
                       and once the cause is read set no later STATUS read shows busy
                       (section 7.4)
=====================  ======================================================================

The busy and done check judges a commit only when the done cause was cleared
after the previous commit was seen done, because the cause is sticky. A STATUS read that shows busy clear while the
model's windows leave the end of the commit open closes the commit at that
read, so an active table read started after it must return the new copy
(section 9.3).

2.6 Input stop
--------------

The model finds every stopped packet from the wait runs of the log before it
orders the events. The count of a packet restarts when the number of beats
taken changes, grows by one in each cycle of a run with tvalid low and
tready high, and holds in other runs. INPUT_STOP follows the accepted writes
of the log, each from the edge after its completion, and returns to 256 at a
reset. The packet is stopped at the first waiting cycle whose count reaches
the limit in force at that edge, while no more than P beats after the header
have been taken. Its payload beats from the first one not taken are zero, it
is counted once as malformed when it leaves, and the input stop cause is
expected at the stop even when the packet is dropped. Output timing and the
packets out count run from the stop, and the lock of section 9.4 from the
tlast of the tail.

3 Accuracy Measurement
======================

The accuracy test (fdw_accuracy, ``python3 dv/model/cpr_fdw_accuracy.py``,
about 25 s) measures the arithmetic of section 6 against exact evaluation in rationals
(``fractions``) and 40-digit floating point (mpmath). The sampled ranges are
listed below.

===============================  ===================================================
Quantity                         Sampled range
===============================  ===================================================
delay tau0                       the whole 44-bit range, about +-1.95 ms
rate tau1                        the whole 32-bit range (about +-1.86 ns per slice),
                                 narrowed where needed to keep tau in range
delta                            uniform over 32 bits in half the cases, +-2^16 in the others
sky frequency f                  +-2^30 Hz, and 0 to 2^30 Hz in 30 % of the cases
theta                            uniform over 32 bits
gain                             random in the model cases, and every gain 0 to 65,535
                                 at two random phases
phase corners                    every one of the 4,096 table segments at six residuals
                                 (0, 1, 2^19 - 1, 2^19, 2^20 - 2, 2^20 - 1), full gain
===============================  ===================================================

Each random case forms tau, phi and the weight with the model's functions and
compares them with the exact tau0 + tau1 delta / 2^8, the exact phase
theta / 2^32 + f tau_exact modulo one turn, and 2 g e^(-j 2 pi phase) in
units of 2^-17. Cases whose exact delay lies outside the range are not
measured, because section 6.7 states the bounds within the range. The test
also checks every entry of the quarter table against the exact sine,
confirming that no entry lies near a rounding tie, and checks the vectorised
sample path against ``weigh_sample`` on 32,000 samples at five shifts.

The bounds of section 6.7 and the worst cases measured with 40,000 random
cases (seed 1) by the fdw_accuracy result target of ``make fdw-test`` are
given below.

=================================  ======================  ===========================
Quantity                           Bound                   Measured worst case
=================================  ======================  ===========================
delay tau against tau_exact        2^-52 s (2.220e-16 s)   2.212e-16 s
phase phi against exact            2.3865e-7 turn          2.3653e-7 turn
each weight part against exact     2 LSB                   1.52 LSB
=================================  ======================  ===========================

The phase margin is small by design: the delay quantisation of up to
2^-52 s at 2^30 Hz alone gives 2^-22 turn.

4 Tests
=======

The engine tests are listed below with what each checks beyond the packet
compare, the APB answers and the interrupt, which every test checks. Every
test ends with reads of STATUS, HIGHEST, BOUNDARY, IRQ_STATUS and the ten
counters.

====================  =============================================================================
Test                  Checks
====================  =============================================================================
fdw_smoke             four map entries, 48 packets of 1 KiB at 10 Gb/s, table reads back
fdw_throughput        back-to-back bursts at every size and every legal layout, output ready,
                      no lost cycle in or out within a burst
fdw_load_short        fdw_load with 2,000 packets
fdw_load              20,000 packets of 1,024 bytes at 10 Gb/s, 10 % tvalid gaps, tready random
                      at 80 % in 400-cycle spells between ready spells, every sample exact
                      (release test)
fdw_latency           header in to header out at an idle output, six packets of every size
fdw_malformed         every malformed case of section 5 (checksum, version, size, truncation on
                      the header and on payload beats, oversize, partial tkeep in header and
                      payload, combinations), each counted once, faults of packets dropped as
                      unmapped or sequence error not counted as malformed, and the checks under
                      another RUN version and size
fdw_seq_error         J and K limits on both sides of their edges, H unchanged by a sequence
                      error, a JUMP write taking effect at the next lookup
fdw_unmapped          lookups during the table clear, an invalid entry, an entry never written,
                      A0 + A > 256 and A0 + A = 256
fdw_stale             stale packets after a retirement by LAG, stale ahead of unmapped, the back
                      limit on H, a LAG write while a commit is armed, (D7) a commit five slices
                      ahead of H that the idle rule holds until a header brings H within one,
                      (D12) unmapped headers exactly IDLE apart that hold off the idle
                      retirement until they stop
fdw_range             delays driven past both ends of the range saturate and count once per
                      packet, the edge case in range, a masked antenna out of range, packets
                      made stale by an idle retirement at the arm
fdw_saturation        full-scale samples at SHIFT 15, 31 and 0, the saturated-sample count
fdw_masked            gain 0 on two of four antennas leaves zero samples
fdw_wrap              sequences across 2^32, deltas near +-2^31 against n0
fdw_commit_offsets    (D1) commits swept over 17 cycle offsets around the lookup of the header at
                      the boundary, twice each, at full load, late commits included
fdw_rebase            (D3) time base restart to 0 from 0x70000000: sequence errors, a late commit
                      that only the idle rule retires, refused writes meanwhile, re-base
                      recovery, and a backward step by more than K recovered the same way.
                      (D6) a re-base to 0 armed behind sequence errors with the idle rule off,
                      replaced by a re-base while armed, and with the idle rule on retired
                      although sequence errors follow its last lookup. (D13) a re-base three
                      slices behind H, with a late packet after it and a stale one
fdw_rebase_forget     a late commit at N = H retired by the idle rule, then a re-base at its
                      boundary B with the idle rule off, headers at B - 1 and B - 3 weighted
                      by the epoch of the late commit, headers from B on by the epoch of the
                      re-base, and B - 1 stale once the re-base has retired by LAG
fdw_corrupt_seq       (D3) corrupted sequences far ahead and behind, then a run of 300 packets
                      across 2^31 past the boundary and the 2^32 wrap, with no stale packet
fdw_stall_retire      (D2) one antenna per beat, output stalled mid-packet while the next header
                      retires the commit, written antennas 20 to 31, three stall lengths, and an
                      idle retirement held by a stalled packet
fdw_layout_change     (D5) A0 = 252 and 248 under layouts with A = 4, 8, 2 and 16
fdw_accuracy_sweep    (D4) random models over the whole field ranges, random CHANNEL_STEP, many
                      range errors, 16 map entries and 128 antennas
fdw_reset_traffic     reset with packets in the engine and an output packet cut, APB accesses in
                      the first cycle after reset, a table operation waiting for the clear,
                      packets unmapped during and after the clear, (D15) a second reset with
                      irq high, both streams busy at full pace and APB accesses issued while
                      rst_n is low
fdw_reset_one_cycle   six one-cycle resets after a commit retired by a packet at LAG, 2, 40 and
                      115 cycles after the last beat of that packet at the output, with its
                      commit done, and the same offsets after its last beat at the input. In
                      the first cycle after each, a STATUS read (its setup phase in the reset
                      cycle or in that cycle) and a header, then every register with a reset
                      value and the ten counters, and a new commit with traffic
fdw_reset_clear       ten pairs of two-cycle resets after a clear that completed, the second 1 to
                      10 edges before the clear started by the first ends, STATUS read in the
                      first cycles after the second and every other cycle across the end of its
                      clear (on alternate edges from pair to pair), both copies of an entry
                      written before the pair read back empty, then a commit with traffic
fdw_apb_rules         every pslverr rule of sections 9.4 and 7.5, strobes, range checks of RUN
                      and LAYOUT, read-only registers, locks by a commit and by a held packet,
                      W1C with partial strobes, counter clear, active reads of a 40-entry
                      copy-back, (D14) unlisted addresses, JUMP and LAG ranges, counter clears
                      with partial strobes, COMMAND without bit 0, (D7) commits more than J
                      ahead refused and one exactly J ahead replaced by a re-base, (D12) 40
                      commands every other cycle across the end of a copy-back, locked writes on
                      the edge of a header and on the edge after it, a JUMP write on the edge of
                      a lookup
fdw_commits           1,000 commits under fdw_load traffic, one source three slices behind so
                      that each commit leaves stale packets, both copies of each changed entry
                      read back after its commit (release test)
fdw_commits_short     fdw_commits with 100 commits
fdw_input_stop        pauses before a payload beat one cycle short of the limit, at it and past
                      it with a late tail, a stop right after the header, the limit lowered
                      below the count and raised while a packet waits, the limit off, a limit
                      of one cycle, a stopped packet dropped as unmapped and one dropped by its
                      header check, a limit written with one strobe, and a packet queued
                      behind each tail
fdw_stop_commit       a packet stopped in mid-payload with a commit armed behind it at limits
                      of 256, 400 and 60 cycles, the idle retirement and swap after the stop,
                      the tail after the copy-back, and STATUS polled every 37 cycles with a
                      read of IRQ_STATUS after each
fdw_idle_arm          six commits armed at H + 1 long after the idle count reached IDLE, each
                      polled from the arm with STATUS and IRQ_STATUS
fdw_read_swap         active reads of a model and a map entry issued from 4 to 15 cycles after
                      the header whose lookup retires the commit at LAG 0
fdw_gap_free          bursts of four packets without gaps at every size and every legal layout
                      with A up to 32, output ready
fdw_clear_race        a sequence error against a W1C of its cause, then against a clear of its
                      counter, each write swept over 13 edges around the header
fdw_count_limit       every counter deposited 2 to 40 below 2^32 by the testbench, at the path
                      that the Weighting Engine Microarchitecture gives, then driven past
                      2^32 - 1 by packets in and out, saturated samples, malformed, sequence error,
                      unmapped, stale and range error packets, late and refused commits, each
                      read over APB as 0xFFFFFFFF
fdw_random_1 to 3     five traffic phases of random pacing, gaps, tready mode, faults and flags,
                      separated by quiet gaps with random locked-register, table, interrupt
                      enable and commit changes
fdw_accuracy          section 3
====================  =============================================================================

4.1 Tables unit test
--------------------

The test unit_fdw_tables drives cpr_fdw_tables alone (dv/unit/fdw_tables).
The testbench stands in for the ingress, the weight path and the control
unit, and a cycle-level model in SystemVerilog (tb_fdw_tables_model_pkg)
predicts every answer of the unit from the Campobasso-PR Weighting Engine
Interface Specification, sections 7 and 9, with the interface timing of the
Campobasso-PR Weighting Engine Microarchitecture, section 4. The model never
reads the RTL, and the bound checker of the unit is compiled in, so a failed
assertion fails the run.

Input beats pass a five-stage delay line as in the ingress. A header makes
its lookup request from stage 1, and every payload beat of an accepted
packet reaches the weight path at stage 4, with one model read of the
packet's copy for each antenna and the done of that copy on the last beat.
Commands and table operations go out one at a time with a free cycle between
them, as the control unit sends them. Input stalls hold a packet in flight
for as long as a case needs.

The specification bounds the end of the copy-back without fixing its edge,
so the model takes that edge from the commit done and busy outputs, checks
it against the bound, and follows the unit from there. The swap is checked
on the edge that the state table of the microarchitecture gives, and the end
of the clear on the 1,024th edge. The checks made in every cycle are listed
below.

=======================  ================================================================
Item                     Check
=======================  ================================================================
lookup response          exactly three cycles after the request, result, and for an
                         accepted header its copy, epoch, A0 and F0
model entry              two cycles after the read, the entry of the copy named
commit command           refused and late answers in the cycle of the command
table operation          pslverr answer, read data of the copy named, no completion
                         before the clear has finished, done within 4,096 cycles
status                   H and its valid flag, B, E, armed, busy and cleared after
                         every edge
swap                     only while retiring, with no packet of epoch E in flight, and
                         at the first edge at which none is
copy-back                done pulse of one cycle within 16 + 2 Dm + (P + 1) Da cycles
                         of the swap plus one cycle for each lookup meanwhile, busy
                         cleared at the edge of the pulse or the edge after it
clear                    cleared set at the 1,024th edge after the last reset edge
both copies              every entry written before a commit read from both copies
                         after it, with two other entries of each table in the
                         directed cases
=======================  ================================================================

The directed cases are listed below. Each run checks that every meeting of
the list was reached on its edge.

==============================  ===============================================================
Case                            Content
==============================  ===============================================================
clear                           lookups during the clear (unmapped, H moved), a read waiting
                                for the end of the clear, cleared entries of both copies
first_commit                    the whole model table and 16 map entries loaded and committed,
                                packets before B on the cleared active copy
arm_meets_lookup                a commit command on the edge of a lookup at N - 1, N and
                                N + 1, and a re-base on the edge of a lookup at N
rebase_meets_retirement         a re-base on the edge of the lookup that retires the commit
idle_meets_lookup               a count already at IDLE retiring the commit at the edge after
                                the arm, also at IDLE 1 and 2, an accepted and a stale header
                                on the edge at which the count reaches IDLE, a sequence error
                                on that edge, a packet in flight holding the count, an
                                unmapped header leaving the count one edge after its lookup
stale_and_swap_wait             a stale header on the edge after a retirement, and a packet
                                of epoch E stalled for 300 cycles across the retirement
busy_edges                      table writes every other cycle through six commits, meeting
                                the swap edge and the edge busy clears, and commands every
                                other cycle through two copy-backs in both phases
refusals                        J and K on both sides of their limits, A0 + A = 256 and 257,
                                commands beyond J, while armed and while retiring, writes and
                                shadow reads during a commit, model index above 255, a late
                                commit, a re-base 5,000 slices back forgetting R
back_limit                      R forgotten past K, then 300 steps of J = 2^23 - 1 through
                                half the sequence space with no stale header
random                          five phases of 100,000 or 60,000 cycles at each payload size,
                                1 to 32 antennas, IDLE off or 20 to 300, with random lookups,
                                input stalls, quiet spells, commands, re-bases, table
                                operations (active reads during copy-backs among them) and
                                LAG, JUMP and IDLE changes
reset_in_state                  reset while retiring with a packet in flight, while copying
                                and while armed, each with a table read cut by the reset and
                                one from the first cycle after it, then the clear (every
                                entry of both copies read after the first reset, 16 of each
                                table after the others) and a commit that must not wait for
                                the packets lost in the reset
==============================  ===============================================================

The random phases draw from one fixed seed, so every run repeats the same
stimulus, and ``+seed=N`` gives another stream for runs outside the suite.

``make one TEST=unit_fdw_tables`` passes 1,640,331 checks in 457,395 cycles
and about 6 s of wall time. It arms 2,579 commits, 203 of them late and
1,021 of them re-bases that replace an armed commit, refuses 5,774 commands
and completes 1,555 copy-backs, the longest in 267 cycles. Every swap fell on
the first edge with no packet of epoch E in flight, and busy cleared on the
edge at which the commit done pulse rose in all 1,555. The check accepts the
edge after it as well.

The unit test does not check the edge at which R is forgotten, which the
ports show only once the sequence has wrapped, nor the order of the RAM port
requesters, which it sees only through the copy-back bound and the read
data.

5 Target Measurements
=====================

The compare measures the targets below. The result column gives the
figures of the result target of each test (``make one TEST=NAME``), seed 1.
fdw_load and fdw_commits are the release tests, and the short forms are run
by ``make fdw-test``.

===================  ============================================  ==========================  ==========================
Test                 Measured                                      Target                      Result
===================  ============================================  ==========================  ==========================
fdw_throughput       input cycles lost between headers of one      0 and 0                     0 and 0
                     burst, output cycles lost within and
                     between packets
fdw_gap_free         packets with gap-free input left with gaps    0                           0 of 184
fdw_clear_race       last W1C edge leaving the cause set minus     1 (section 7.5)             1 (cause kept to +6, count
                     last clear edge keeping the count                                         kept to +5)
fdw_latency          output header cycle minus input header        32 cycles or fewer          24 cycles at every size
                     cycle, worst case per size
fdw_load             packets of 1,024 bytes, rate from header      20,000 at 10 Gb/s or        20,000 at 10.000 Gb/s,
                     to header, packets exact                      more, all exact             all exact
fdw_commits          commits accepted, packets exact, stale        1,000 commits, all exact    1,001 accepted (the first
                     drops                                                                     is the set-up), 0 refused,
                                                                                               26,819 exact, 1,001 stale
fdw_load_short       as fdw_load                                   2,000 at 10 Gb/s or more,   2,000 at 10.000 Gb/s,
                                                                   all exact                   all exact
fdw_commits_short    as fdw_commits                                100 commits, all exact      101 accepted, 0 refused,
                                                                                               2,751 exact, 101 stale
fdw_commit_offsets   command edge minus lookup edge of the         every offset -4 to +4       -7 to +9, twice each
                     boundary header                               seen
fdw_reset_clear      edges of the STATUS reads that see cleared    low up to the 1,024th edge  as the target in all ten
                     low and set after a reset pair, counted       after the last edge with    pairs, read at the
                     from the last edge with rst_n low             rst_n low, set from the     1,024th edge in five and
                                                                   next (section 7.1)          at the 1,025th in five
===================  ============================================  ==========================  ==========================

A burst is the set of packets queued at one stimulus time with ``pace
full``. The short forms check the same figures against their own packet and
commit counts, and the full-length runs are listed in
dv/tests/release_tests.txt rather than among the engine's tests.

6 Cover Points
==============

The cover points below are reached by the tests named.

===========================================  ===================================
Cover point                                  Test
===========================================  ===================================
commit command at lookup offsets -4 to +4    fdw_commit_offsets (checked)
late commit                                  fdw_commit_offsets, fdw_rebase
retirement by LAG and by the idle rule       fdw_stale, fdw_rebase, fdw_stall_retire
swap held by a stalled packet of epoch E     fdw_stall_retire
R forgotten across 2^31                      fdw_corrupt_seq
every size and legal layout                  fdw_throughput
every header and framing fault               fdw_malformed
range error on both ends                     fdw_range
every pslverr rule                           fdw_apb_rules
===========================================  ===================================

The points below are counted by the compare from the model's view of the
run, and a test fails when one of its points is not reached.

=====================================================  ===================
Cover point                                            Test
=====================================================  ===================
re-base of an armed commit behind sequence errors      fdw_rebase
idle retirement behind sequence errors                 fdw_rebase
re-base behind H                                       fdw_rebase
idle retirement barred by d(B, H) > 1                  fdw_stale
lookup on the edge the idle count reaches IDLE         fdw_stale
commit refused more than J ahead                       fdw_apb_rules
re-base of an armed commit                             fdw_apb_rules
JUMP out of range                                      fdw_apb_rules
LAG out of range                                       fdw_apb_rules
unlisted address                                       fdw_apb_rules
counter clear without all strobes                      fdw_apb_rules
COMMAND with bit 0 clear                               fdw_apb_rules
reset begun with irq high                              fdw_reset_traffic
packet stopped by the input stop limit                 fdw_input_stop, fdw_stop_commit
wait one cycle short of the input stop limit           fdw_input_stop
input stop limit changed while a packet waits          fdw_input_stop
tail of a stopped packet after the stop                fdw_input_stop, fdw_stop_commit
busy seen clear inside the commit window               fdw_stop_commit
idle count at IDLE before the arm                      fdw_idle_arm
active read across a swap                              fdw_read_swap
header before a boundary forgotten by a re-base        fdw_rebase_forget
=====================================================  ===================

The points of the first table other than the commit offsets are reached by
construction of the stimulus. The compare log gives the count of each packet
fate, but the compare does not check that those points were reached.

The compare of fdw_reset_one_cycle times each one-cycle reset from the last
beat of the packet whose lookup retired the commit before it, and fails
unless the offsets and reads below are all reached.

=====================================================  ===================
Cover point                                            Test
=====================================================  ===================
reset 2, 40 and 115 cycles after the last output       fdw_reset_one_cycle
beat, the commit done
reset 2, 40 and 115 cycles after the last input beat   fdw_reset_one_cycle
STATUS read completing at the first or second edge     fdw_reset_one_cycle
after every one-cycle reset
=====================================================  ===================

7 Limits
========

The following is not checked:

- The exact cycle of internal events at the ports (retirement by the idle
  rule, swap, end of the copy-back, counter updates). Only the bounds of
  section 2.4 are used, and accesses inside them are open. The tables unit
  test checks the edges of retirement and swap at the ports of the tables
  (section 4.1).
- The drain bound rests on the performance figures, which the specification
  states as targets. A design slower than them can make an open entry look
  certain.
- The edge of an event against a W1C or a counter clear, other than in
  fdw_clear_race. The model allows either value when the event window meets
  the write. fdw_clear_race finds the edge from the two sweeps and assumes
  that the count and the cause of one event change on the same edge.
- The irq level in the cycle before a reset and at the first two edges
  after it. The compare checks only that irq is low from the first edge of
  the reset to its end.
- Counter saturation from a count that real events built up. fdw_count_limit
  starts each counter from a deposited value.
- The copy-back bound while a header-only packet is accepted, which the
  specification does not give. The model applies the bound of section 7.4
  as if every packet had a payload beat.
- A command or table write on the edge at which STATUS.busy clears, at the
  ports. That edge lies inside the copy-back window and cannot be placed
  from the stimulus, so fdw_apb_rules sends commands every other cycle
  across the window and the model accepts either answer inside it. The
  tables unit test (section 4.1) checks that the tables refuse a command and
  a table write on the edge at which their own busy clears, which is one
  edge earlier. The refusal on the later edge is made by the control unit
  and is checked only by the assertions of its bound checker, in a run that
  happens to reach that edge.
- A re-base on the edge of a lookup that retires the commit, at the ports.
  The model follows the rule on the state before the edge (the re-base is
  accepted and the retirement taken back), but no top-level test places one
  there. The tables unit test checks it (section 4.1, case
  rebase_meets_retirement).
- The exact edge of an idle retirement at the arm, at the ports.
  fdw_idle_arm checks with STATUS reads that it falls within four edges
  after the arm (the idle window of section 2.4), and that busy and the done
  cause agree. The tables unit test checks that it falls on the edge after
  the arm (case idle_meets_lookup).
- Which copy an active read spanning a swap returns. fdw_read_swap reaches
  such reads, but the model allows either copy inside the swap window, so
  the data is checked against the two copies and not against the edge of
  the RAM read. The tables unit test also accepts either copy for an active
  read that completes within four edges after a swap.
- Cycle-level tvalid and tready protocol, which the testbench checks and
  reports as violation lines.
- Input tready while the output is not surely ready, and in the first four
  cycles after a reset.
- A stop on the edge of an INPUT_STOP write. The tests place each write well
  inside a pause.
- A stopped packet with no payload beat that is dropped, which may or may not
  delay the copy-back as a header-only packet does. No test sends one.
