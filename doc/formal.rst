==============================
Campobasso-PR Formal Proofs
==============================

1 Scope
=======

The proofs run with SymbiYosys at the small build of the core (NUM_PORTS 2,
NUM_STREAMS 4, WINDOW 4, NUM_SLOTS 8, PAYLOAD_SHIFT 2). PAYLOAD_SHIFT
divides the payload beats of every size by a power of two, so that a
256-byte payload takes two beats instead of eight. The first release
answer of a packet then comes six cycles sooner (cycle 17 instead of 23 in
section 7.3). It is 0 in the full build, which keeps the
payload sizes of the Campobasso-PR Interface Specification. The proofs of
sections 3 and 4 take one unit, the free list of cpr_buffer or cpr_stream,
with its neighbours replaced by free inputs under assumptions that state
their interface contracts. Those of sections 7 and 8 take the whole core,
with some units or RAMs cut in the same way. The properties are immediate
assertions in a harness module under formal/, with helper registers
for history. The interface-level properties are also written as concurrent
SVA in the bound checkers under rtl/check/, which run in every simulation.

`make formal` calls formal/run.sh, which runs every proof, prints one line per
proof and a closing count, and fails unless every proof passes. A proof that
times out, ends undecided or cannot start counts as failed, and so does a
model with an undriven wire. A proof listed in formal/known_failures.txt is
reported as a known failure with its reason and is not counted. A reach run
turns covers into one assertion that they are not all reached, and passes
only when the bounded engine finds the trace that reaches them, which shows
that the events lie inside the depth of the bounded proofs beside it.

2 Results
=========

The table below lists each proof as measured by formal/run.sh, the script
that runs one proof for each make target of `make formal`. An unbounded proof holds at
every depth. A bounded task holds in every cycle up to the stated depth from
reset and says nothing beyond it. A cover task passes when every cover
statement is reached within the stated number of cycles from reset, and a
reach task when its trace is found within them.

formal/run.sh runs one of two sets. make ci runs the set ci through make
formal, and make release runs the set release, which holds the three longest
router proofs (core_slots, core_move and core_move_reach). Each proof is one
target of make's job server and runs on one processor. Each has its own
wall-clock limit in formal/run.sh, at least three times the longest time of
that proof measured in make ci on 8 and on 2 processors, and a proof that
reaches it counts as failed. The limits only stop hung runs.

In an earlier run of make ci on two processors (taskset -c 0,1, beside the
tests, coverage and mutants) the set ci ended with 24 passed, 0 failed
and stream_prove as its one known failure, with core_drop the longest proof
at 614 s. The set release passed in make release with core_move in 276 s,
core_slots in 99 s and core_move_reach in 49 s. The run times in the table
below were measured by formal/run.sh with two proofs at a time on the shared
8-core machine while simulations ran beside it, and are upper figures.

.. list-table::
   :header-rows: 1
   :widths: 16 24 18 18 10 14

   * - Proof
     - Unit and properties
     - Engine
     - Kind and depth
     - Run time
     - Result
   * - stream_prove
     - stream unit, sections 4.2 and 4.3
     - smtbmc, yices
     - unbounded, k-induction with k = 2
     - 404 s
     - undecided at the 400 s limit, known failure
   * - stream_bmc
     - stream commit answers, early check, flushes and attach, section 4.5
     - abc bmc3
     - bounded, 10 cycles
     - 32 s
     - pass
   * - stream_cover
     - stream reachability, section 4.4
     - smtbmc, bitwuzla
     - cover, 15 cycles
     - 102 s
     - pass
   * - freelist_prove
     - free list, section 3
     - smtbmc, bitwuzla
     - unbounded, k-induction with k = 2
     - 23 s
     - pass
   * - freelist_cover
     - free list reachability, section 3
     - smtbmc, bitwuzla
     - cover, 20 cycles
     - 28 s
     - pass
   * - core_slots
     - slot conservation, section 7
     - abc bmc3
     - bounded, 18 cycles
     - 715 s
     - pass
   * - core_order
     - consecutive output of the watched stream, section 7
     - abc bmc3
     - bounded, 27 cycles
     - 178 s
     - pass
   * - core_drop
     - late and duplicate packets never released or sent, section 7
     - abc bmc3
     - bounded, 20 cycles
     - 377 s
     - pass
   * - core_fill
     - fill decision within T x TICK + 8 cycles of t_due, section 7
     - abc bmc3
     - bounded, 27 cycles
     - 219 s
     - pass
   * - core_reach
     - covers of section 7.3 in one trace
     - abc bmc3
     - reach within 20 cycles
     - 139 s
     - pass, trace found
   * - core_order_reach
     - two consecutive headers of the watched stream at the output, section 7.3
     - abc bmc3
     - reach within 27 cycles
     - 180 s
     - pass, trace found
   * - core_fill_reach
     - first beat of the fill of s at the output, section 7.3
     - abc bmc3
     - reach within 27 cycles
     - 131 s
     - pass, trace found
   * - core_drop_reach
     - tagged header written to the output FIFO, section 7.3
     - abc bmc3
     - reach within 20 cycles
     - 100 s
     - pass, trace found
   * - core_epoch
     - arming, release route and epoch, header rewrite, section 8
     - abc bmc3
     - bounded, 21 cycles
     - 345 s
     - pass
   * - core_move
     - the same across a move or detach, section 8
     - abc bmc3
     - bounded, 22 cycles
     - 1,470 s
     - pass
   * - core_move_reach
     - header written after a commit that moves the watched stream, section
       8.3
     - abc bmc3
     - reach within 22 cycles
     - 81 s
     - pass, trace found
   * - epoch_fill
     - fill decision of the earliest hole at T = 1, section 8
     - abc bmc3
     - bounded, 20 cycles
     - 227 s
     - pass

None of the five core properties is proved unbounded. Their bounded runs
reach the events below, each shown by a reach or cover run inside the depth,
except where marked as not reached.

.. list-table::
   :header-rows: 1
   :widths: 24 46 30

   * - Property
     - Event
     - Within the depth
   * - slot conservation
     - a slot granted, written, held, released, read, freed and granted
       again
     - no (not by cycle 21, depth 18); a release answer with a
       slot at cycle 17
   * - late and duplicate never emitted
     - the tagged packet at the output
     - no (cycle 24, depth 20); its header in the output FIFO at cycle 19
   * - consecutive output per stream
     - two consecutive headers of the watched stream at the output
     - yes (cycle 26, depth 27)
   * - epoch atomicity
     - a header after a commit that moves a stream
     - yes (cycle 21, depth 22)
   * - fill within the timeout plus the bound
     - the first beat of a fill at the output
     - yes (cycle 21, depth 27)

3 Slot conservation
===================

The harness (formal/buffer/cpr_buffer_freelist_formal.sv) drives
cpr_buffer_freelist directly. It keeps the state of every slot as the ports
see it: free, open (granted, last beat or release token not yet done at its
bank), written, and freed while open (freed by the egress before the last
beat reached its bank). The write stages and the egresses are free inputs
under these contracts:

* the done of a last beat or a release token comes only from the write port
  that was granted the slot, once each, and a release token comes last;
* the egress frees only an open or written slot, at most once;
* one event ends a slot in a cycle, and requests name a stream and output in
  range.

The proof shows, at every cycle after reset:

* every slot is in exactly one of pool, grant candidate, return stage and
  allocated, where allocated means owned at the ports or freed and waiting
  for its staged writes;
* the writing flag of a slot is set exactly while the slot is open or freed
  while open, and the freed flag only once its owner has let it go;
* a grant goes to a requesting port, names a slot in range that is free at
  the ports and not waiting for its return, and at most one port is granted;
* every stream and output count equals the number of slots of that owner
  from grant to return, and a grant never takes a count past its cap;
* a request is refused in exactly the cycles in which its stream or output
  count is at or above its cap, whether a slot is free or not, and refuse is
  low in reset, without a request and in a cycle with a grant;
* the owner records and the header flags of an allocated slot are those of
  its grant.

The cover task reaches a grant of a slot just returned, a return while other
slots are being written, a state with every slot allocated, a refusal while
a slot is free in the cycle after a grant to the other port, and a request
below both caps that waits with no free slot after a refusal.

4 Stream unit
=============

4.1 Environment
---------------

The harness (formal/stream/cpr_stream_formal.sv) drives cpr_stream with a
remap model, two ingress models, two egress models and a flush source. The
slot pointer RAM is the behavioural array of cpr_ram_1r1w. The G record RAM
is cut, and its read data is a free input that never exceeds the current G.
G_exp therefore moves forward by any amount the expiry pipeline accepts,
which can only add fill decisions. The limit G_exp - L that the contexts
compare against is read from the expiry pipeline, so the proof covers every
G_exp that obeys the contract "never moves backwards, except at a re-base",
and not the tick timing itself.

The environment contracts are listed below.

* Shadow records change only while no commit is armed or arming. Arming picks
  B as the remap does (re-base, boundary ahead of G, or late commit at
  G + 1), and the swap copies the shadow records into the active ones,
  increments E and waits for retire_ready.
* A lookup names a stream attached in the copy that its sequence selects,
  moves G to the serial maximum, carries the epoch of that copy to its commit
  and never comes within two cycles of an arm or a swap step.
* An arm that attaches a stream waits until no packet of that stream is in
  an input.
* Each input has one packet in flight, commits it after its lookup and holds
  the commit until it is taken. Its slot is held by no stream and is not in
  flight on the other input. Any packet may commit without a slot, as one
  dropped for want of a slot does.
* Each output picks a stream from its releasable vector, holds the request
  until it is taken and picks again at the earliest in the answer cycle.
* One flush command is in flight at a time, for any stream number.
* Sequence numbers and boundaries lie in 1 to 2^30 - 1, so that serial order
  equals numeric order. Route records carry one destination bit. L, T and
  the tick prescaler do not change, and reset is applied once at the start.

4.2 Reference and properties
----------------------------

The harness keeps a reference of every stream (NE, held flags and slots,
refused marks, F) and of the flush, written from the window rules of the
Campobasso-PR Interface Specification, sections 7 to 9. It is updated in the
cycle in which the unit takes an event, which the harness derives from the
commit, release and flush handshakes. The attach step of an arm sets NE and
F to B and clears the held flags and the refused marks.

The properties are checked at every cycle:

* at most one event is taken per cycle, and none while a flush command waits
  for its event slot;
* every commit gets exactly one answer, one cycle after its event, and the
  answer is the reference verdict: late when d < 0 or the position is
  decided, duplicate when it is held or refused, held when it is inside the
  window, free and not decided, and overrun otherwise, so a late or
  duplicate packet is never held and never released;
* a commit without a slot holds nothing and is answered late where the
  verdict would be held, and there it marks its position refused (section
  8.4 of the specification), while its overrun moves F as any other;
* a commit answered late or duplicate by the early check at lookup is
  answered late, or late or duplicate, at its commit;
* a release is taken only for a head that is held, refused or decided and
  attached, for its sequence, in the copy whose route names the asking
  output;
* every release request gets exactly one answer, two cycles after its
  event, carrying the head NE of the stream, which then advances by one, so
  releases of a stream are consecutive and no position leaves twice;
* a held head leaves with its own slot, and an unheld head, refused or
  decided, leaves as a fill, and the release clears the held flag and the
  refused mark of the head;
* the flush point counts refused positions as it counts held ones;
* the route and epoch of a release answer are those of the copy that its
  sequence selects at the release (shadow and E + 1 at or past an armed B,
  active and E otherwise), and the route names the asking output;
* every flush command is answered once, refused exactly when the
  specification refuses it.

4.3 Inductive invariants
------------------------

The prove task runs k-induction with k = 2. To make the properties inductive
the harness asserts, at every cycle, that the unit state equals the reference
stage by stage. The invariants relate the event register, the contexts, the
slot pointer RAM, the registered boundary, expiry and touched flags, the
release and commit answer stages and the flush capture to the reference and
the environment models. The refused bitmap of every context equals the
reference marks, no position is both held and refused, and a refused
position obeys the invariants of a held one: it lies at or below G, in the
window, attached in the copy its sequence selects, and below B in a stream
that a commit detaches. They also bound the sequence registers below 2^30,
state that a stream attached nowhere holds nothing and has no mark, and that
a request or a releasable bit always names a head that is ready and not
already in flight.

These invariants alone left the induction step open for 400 s. Three
strengthening invariants were added: a stream that holds a position is
attached in some copy, every held position is attached in the copy that its
sequence selects, and a running flush point lies at most W past NE. With
them the induction step answered within three minutes, twice, each time
with a counterexample from an unreachable state. The first showed a flush
point at the boundary B of an earlier commit after its swap, so the flush
invariant now allows a point at B only while a commit that detaches the
stream is armed. The second showed a flush taken in the cycle of an arm
that attaches its stream, where the unit takes the arm first and captures
a different point than the reference while no flush runs, so the flush
stream and point are now compared only while a flush runs. The next run
did not decide.

The prove task (stream_prove) is run by `make formal` and listed in
formal/known_failures.txt until it decides. The attempts and their best
figures are listed below.

.. list-table::
   :header-rows: 1
   :widths: 34 22 44

   * - Attempt
     - Engine and limit
     - Result
   * - invariants above, k = 2
     - smtbmc yices, 400 s
     - base case passes, induction step open at the limit
   * - invariants above
     - abc pdr, 900 s
     - 97 of 347 assertions proved, frame 7 reached, undecided
   * - invariants above, k = 2
     - smtbmc bitwuzla, 1,200 s
     - base case passes, induction step open at the limit

The stream properties are therefore proved only by the bounded run of
section 4.5, and at the core level by the bounded runs of sections 7 and 8.

4.4 Reachability
----------------

The cover task leaves out the assertions and uses fixed settings (L, T and
prescaler 1, B = 1), sequence numbers below 16 and fixed slots. It asks for a
held release answer, a late, a duplicate and an overrun commit answer, an
accepted flush, a table swap, a commit without a slot that marks its
position refused, and the release event of a refused head. The held release
answer is first reached at cycle 14 from reset, the mark at cycle 8 and the
release event of a refused head at cycle 12. A fill release answer of a
decided head was also asked for, but a run of nine minutes did not reach it
within 16 cycles, so it is not part of the task (section 6). The task runs
with smtbmc and bitwuzla. With yices it took 379 s on an idle machine and ran
past the 480 s limit it then had on a loaded one. Its own limit in
stream.sby is now 1,900 s, and the bmc task's 1,000 s, because make ci on a
contended machine took up to 483 s for the cover task.

4.5 Bounded run
---------------

The bmc task (stream_bmc in `make formal`) checks every property of section
4.2 in each of the first 10 cycles after reset with abc bmc3, in the
environment of section 4.1. It leaves out the invariants of section 4.3,
which only the induction step needs. The depth is set by the run time. Each
cycle past the eighth took more than twice as long as the one before, and
the eleventh did not finish in 3 minutes.

By the latencies of the unit and its environment, the first commit answer
comes at cycle 8 at the earliest: a shadow write, the arm, its two following
steps in which lookups wait, a lookup, the commit and its event. The run
therefore covers the commit verdicts, the early check, the flush answers and
the attach step of the first commit. A release answer comes at cycle 13 at
the earliest (the cover task first reaches a held one at cycle 14), so no
formal run checks release order, fill identity or the route and epoch of a
release in this harness. Those are asserted in simulation (section 5).
Release order is also checked at the core level by core_order (section 7),
and the route and epoch of a release by core_epoch and core_move (section
8).

5 Checkers in simulation
========================

The free-list properties are asserted in cpr_buffer_check, except the check
of the header flags kept per slot. The ingress side of a refusal is asserted
in cpr_ingress_check: the refused record leaves admission in the same cycle,
one no slot event follows it, and the packet neither writes the buffer nor
commits with a slot. The stream properties on order, fill identity, route,
epoch, commit classification against the window and the early check are
asserted in cpr_core_check, bound to cpr_core, on the commit, release, route
and early interfaces. The checker keeps its reference from the answers. It
differs from the harness in three points. The epoch of a held packet is taken
when its commit is accepted, which for a held packet equals the epoch of its
lookup. The early answer is matched to a commit by stream and sequence. The
decision of a fill (G_exp, F and the flush point) is not visible on those
interfaces, so the checker does not check that a late answer or a fill was
decided, and it does not check flush answers.

The properties of section 8 are asserted in two checkers. cpr_core_epoch_check,
bound to cpr_core, asserts that every commit arms at the boundary of the
arming rules and that E changes only at a swap, by one. For the head of each
stream that becomes due while it is the head, it asserts that the head does
not expire before T x TICK cycles after t_due and that it is decided within
T x TICK + 128 cycles. The head check ends at a re-base, a change of T or
TICK or a move of the head, and the upper bound is checked only for TICK up
to 64, the prescaler the margin of the specification is stated for.
cpr_egress_check asserts at every output that each header carries the
sequence, fill flag, source, group, destination and epoch of its release
answer, in answer order, while the output has stayed enabled since reset.

6 Not covered
=============

The following were not proved, for the reasons given.

* The stream properties of sections 4.2 and 4.3 at every depth. The base
  case holds, but the induction step did not decide within the run time
  (section 4.3), so stream_prove is a known failure. The bounded run of
  section 4.5 stops before the first release answer, so in this harness
  release order and fill identity are checked only by cpr_core_check in
  simulation, and the commit and flush answers past cycle 10 only by the
  unit testbench. At the core level release order is checked by core_order
  and the route and epoch of releases by core_epoch and core_move.
* Any of the five core properties at every depth (section 2). Slot
  conservation and the drop property end before the events listed there.
* Reachability of a fill release answer in the stream harness (section
  4.4). A fill at the output is reached in the whole core (section 7.3).
* Tick prescalers other than 2 and timeouts over two ticks. The record
  write and read schedule is checked only for these settings (sections 7
  and 8).
* Wrap-around of the 32-bit sequence space past the few positions of
  section 7.1.
* Slot conservation of the whole cpr_buffer with its write and read stages.
  A bounded run of the whole buffer at the small size, with the banks cut,
  needed minutes for each cycle past the eleventh, so the stages were left
  to the buffer testbench and to cpr_buffer_check. The free-list proof relies
  on the write-stage contract of section 3, which is not proved.
* Read after write per beat, which depends on ingress, stream and egress
  timing together. It is asserted in cpr_buffer_check in simulation.
* cpr_ingress and cpr_ctrl, among them the ingress side of a refusal and
  the range of ADMIT, which are checked in simulation only. The remap side
  of epoch atomicity (a lookup reads the copy its sequence selects) is an
  assumption of the stream proof.
  The core runs of section 8 take it from the remap itself, but for table
  contents that agree with the route records only.
* Payloads longer than two beats in the core runs (PAYLOAD_SHIFT 2).

7 Whole core
============

7.1 Environment
---------------

The harness (formal/core/cpr_core_formal.sv) instantiates cpr_core at the
small build with every unit in place: ingress, remap, stream, buffer, egress
and control. Its free inputs drive the packet inputs, the output tready and
an APB4 master, and reset may be applied again in any cycle after the first.
The harness reaches unit interfaces and a few registers of the free list, the
ingress, the remap and the stream contexts by hierarchical reference. The
reductions below shorten the paths from reset to the events of section 7.3
and keep the model small enough for a bounded run.

* The table is written before the start. The proof script cuts the route
  records of both copies and the read data of both table RAMs and drives
  them from the harness. Entry e (source 0, group e) names stream e, a fixed
  destination and an output chosen freely at reset and then held, in both
  copies. Every stream is therefore attached from reset with NE = 0, and no
  table write or commit is needed for the first routed packet.
* The station sequence G is not valid until the first commit, which re-bases
  it to B - 1. Fills decided by the timeout therefore follow a commit, and
  fills forced by an overrun or a flush need none. This start (streams
  attached, G not valid) is not reached by the real design, where the
  commit that attaches a stream also re-bases G.
* Table writes and commits run through the APB slave and the remap as
  usual: the commit arms, waits for retire, swaps and advances the epoch.
  The routes do not change, so attach, detach and move are left to the
  move task of section 8.
* The table clear is a cut point held at its last index, so it ends one
  cycle after reset.
* Payload beats are zero and the packet banks are replaced by a model that
  reads zero (formal/core/cpr_ram_formal.sv), so payload data is not
  tracked. The G record keeps four words, which is exact for timeouts of one
  and two ticks. The dirty vector keeps four entries
  (formal/core/cpr_remap_dirty_formal.sv) and asserts that its set index is
  below four.
* The configuration struct is driven by the harness in place of the
  registers: 256-byte payloads, the reset version, a tick prescaler of 2, a
  timeout of 1 or 2 ticks, L of 1 to 3, J of 1 to L and an admission bound
  of 0 to 63 cycles, chosen freely at reset and then held. Stream and output
  caps (0 to 15) and the output enables change freely in every cycle, so a
  request can be refused at a cap as well as granted. The register accepts
  no bound below 64 cycles, but no packet reaches an age of 27 cycles within
  the depths of these runs, so there a bound from 27 to 63 cycles behaves as
  any bound that the register accepts.
* Packets are a header and two payload beats (PAYLOAD_SHIFT 2). Each input
  may send one faulty packet: a header that fails the check, a partial
  tkeep, or a tlast away from the third beat (truncated or oversized). The
  ingress checksum sum is a cut point that equals 0xFFFF except for that
  fault, so the checksum unit itself is not covered.
* Header source is 0 and the group is 0 to 3. Sequence numbers and APB
  boundaries lie within eight of zero (0 to 7 and 2^32 - 8 to 2^32 - 1), so
  packets arrive on both sides of the 2^32 wrap of NE = 0.
* The APB master writes only shadow entries 0 to 3, BOUNDARY and COMMAND
  (commit, or flush of stream 0 to 7).
* One stream, chosen by a free constant, is watched at the outputs.

7.2 Properties
--------------

Slot conservation is stated over a state per slot that the harness keeps
from the unit interfaces: free, being written by input p, held by stream k,
or being read by output q, with a flag for a release token in the write
staging and a flag for a free that the free list has not yet taken back. The
following hold at every cycle:

* a slot is free exactly when the free list holds it in the pool or as the
  grant candidate, and it is waiting for its return exactly when the free
  list has it freed or in the return stage;
* a grant names a free slot;
* write beats, a release token, a commit and its answer name a slot being
  written by that input, with no token or free outstanding;
* a bank write done with a token names a slot whose token is staged;
* a release answer with a slot names a slot held by the released stream;
* a read or a free from output q names a slot being read by q, or the slot
  of the release answer of q in that cycle;
* the free list returns only a slot whose free was asked.

Order of the watched stream is checked at three points, each starting from
sequence 0:

* every release answer of the stream carries the next sequence, one past the
  previous answer, and comes on the output that its route names;
* every header of the stream that the egress writes to its output FIFO, and
  every header at the output, carries the sequence one past the previous
  one, real or fill, on the output of the stream;
* after a cycle in which that output was disabled, the next header may skip
  forward but never repeat or go back, because the output discards the
  releases it takes while disabled.

One input header of the watched stream, chosen freely, carries user flag
value 1 (all others carry 0). The harness follows it to its slot grant and
its commit answer. At each of three points (a real release answer naming its
slot while the packet owns it, its header written to the output FIFO, and
its header at the output) it asserts that the packet passes at most once,
only after a held answer, with its own sequence, and never when its sequence
had already been released before it arrived. A late or duplicate packet is
therefore never released or sent. A fill header carries user flags zero.

The fill bound is checked for one position s of the watched stream, chosen
freely near zero, with t_due the first cycle in which G >= s + L. A position
made due by the re-base of the first commit is left out, because the
re-base sets G_exp with G and so decides it at once. The fill task asserts:

* s does not expire (G_exp - L < s) before T x TICK cycles after t_due,
  unless it is held or has left;
* from T x TICK + 8 cycles after t_due on, s is held, has left, or is
  decided (expired, below F, or below a running flush point).

With a timeout of 1 or 2 ticks at a prescaler of 2 this is a decision within
10 or 12 cycles of t_due, for every t_due inside the depth, inside the
T x TICK + 128 cycles of the Campobasso-PR Interface Specification, section
7.2. A commit without a slot (a packet dropped for want of a slot) names no
slot and is left out of the slot states.

The same slot and output properties are concurrent assertions in
cpr_core_check, at full size in every top-level test. There the outputs are
checked against the release answers of each output: every header matches an
answer with the same sequence, fill flag, source and group, in answer order,
and an answer is skipped only if its output was disabled after it came. The
release answers are checked against a reference window per stream, which
makes them consecutive, and the commit answers against the same reference,
so a late or duplicate packet is never held and never leaves.

7.3 Reach
---------

Covers are turned into assertions of the reach tasks and found with the
bounded engine. The cover task of formal/core/core.sby (smtbmc with
bitwuzla) did not get past cycle 12 in four minutes, and btormc took 90 s to
cycle 10, so neither is used. The table below gives the first cycle after
reset at which each cover is reached, from one run per cover by hand with
the macro REACH set to its index, all with PAYLOAD_SHIFT 2. The core_reach
task of `make formal` asks for one trace that reaches every cover marked
"all". Three covers have a reach task of their own in `make formal`, at the
depth of the bounded task whose event they show.

.. list-table::
   :header-rows: 1
   :widths: 8 50 14 28

   * - Index
     - Cover
     - First cycle
     - Reach task
   * - 7
     - a lookup answered late by the early check
     - 6
     - all
   * - 5
     - a flush command accepted
     - 7
     - all
   * - 4
     - a slot returned from being written, after a truncated packet
     - 11
     - all
   * - 6
     - a commit answered late
     - 12
     - all
   * - 11
     - a real release answer of the tagged packet
     - 17
     - all
   * - 12
     - the header of the tagged packet written to the output FIFO
     - 19
     - all, and core_drop_reach (20 cycles)
   * - 0
     - a header of the watched stream at its output
     - 21
     - none, comes before cover 1
   * - 2
     - a fill header of the watched stream at its output
     - 21
     - none, cover 14 is one
   * - 14
     - the first beat of the fill of s at its output, after t_due
     - 21
     - core_fill_reach (27 cycles)
   * - 10
     - a second release answer of the watched stream
     - 22
     - none, comes before cover 1
   * - 9
     - a second header of the watched stream written to the output FIFO,
       consecutive to the first
     - 24
     - none, comes before cover 1
   * - 3
     - the tagged packet at the output
     - 24
     - none
   * - 1
     - a second header of the watched stream at the output, consecutive to
       the first
     - 26
     - core_order_reach (27 cycles)
   * - 13
     - a slot granted again after it was written, held, released, read and
       freed
     - not by 21
     - none
   * - 8
     - two headers at each output
     - not run
     - none

7.4 Results
-----------

The runs are listed below with their wall time, model build included. The
tasks named core_* are entries of formal/run.sh (`make formal`), and their
times are those of the run of section 2. The depth of each bounded task is
the largest that finished within about six minutes on the loaded machine.

.. list-table::
   :header-rows: 1
   :widths: 16 30 12 20 10 12

   * - Proof
     - Properties
     - Engine
     - Kind and depth
     - Run time
     - Result
   * - core_order
     - order of the watched stream, section 7.2
     - abc bmc3
     - bounded, 27 cycles
     - 178 s
     - pass
   * - core_fill
     - fill bound of s, section 7.2
     - abc bmc3
     - bounded, 27 cycles
     - 219 s
     - pass
   * - core_drop
     - tagged packet, section 7.2
     - abc bmc3
     - bounded, 20 cycles
     - 377 s
     - pass
   * - core_slots
     - slot conservation, section 7.2
     - abc bmc3
     - bounded, 18 cycles
     - 715 s
     - pass
   * - core_reach
     - covers marked "all" in section 7.3, in one trace
     - abc bmc3
     - reach within 20 cycles
     - 139 s
     - pass, trace found
   * - core_order_reach
     - cover 1 of section 7.3
     - abc bmc3
     - reach within 27 cycles
     - 180 s
     - pass, trace found
   * - core_fill_reach
     - cover 14 of section 7.3
     - abc bmc3
     - reach within 27 cycles
     - 131 s
     - pass, trace found
   * - core_drop_reach
     - cover 12 of section 7.3
     - abc bmc3
     - reach within 20 cycles
     - 100 s
     - pass, trace found
   * - drop, deeper (run by hand)
     - tagged packet
     - abc bmc3
     - bounded, 25 cycles
     - stopped after 9 minutes
     - cycle 20 still open after 7 minutes
   * - slots, deeper (run by hand)
     - slot conservation
     - abc bmc3
     - bounded, 19 cycles
     - stopped after 8 minutes
     - held 18 cycles (5.5 minutes), cycle 19 open
   * - core_prove (run by hand, eight-beat payloads)
     - slot conservation, unbounded
     - abc pdr
     - unbounded
     - 400 s
     - undecided at frame 9 when stopped

The order task at 27 cycles holds two consecutive headers of the watched
stream at the output (cycle 26), after the early and late drops, the flush
and the truncation. The fill task at 27 cycles checks the lower bound for
every t_due inside the depth and the upper bound for every t_due up to cycle
16 (one tick) or 14 (two ticks), and holds the first beat of the fill of s
at the output (cycle 21). The drop task at 20 cycles holds the
first real release of the tagged packet (17) and its header written to the
output FIFO (19), but not the tagged packet at the output (24). The slot
task at 18 cycles holds grants, write beats, truncation with its release
token and slot return, the flush, commit answers up to the first late one
(12) and the first release answer that carries a slot (17). It ends before
the reads and frees that follow that answer, and a slot granted again after
a full lap (not by cycle 21) is not reached. Each bmc3 cycle past these
depths took two to three times the previous one. With PAYLOAD_SHIFT 2 the
early cycles hold more events than with eight-beat payloads, so each cycle
costs more, and the drop and slot tasks stop at fewer cycles than before
(24 and 19) while reaching more of the events. smtbmc with boolector took
56 s to reach cycle 8 of the slot task, which bmc3 passed in two seconds.

7.5 Failure found
-----------------

With eight-beat payloads, the order task at 34 cycles failed at cycle 30.
The watched stream is on output 0, and OUTPUT_EN bit 0 is low for the single
cycle 18. The egress picks the stream at cycle 19, while its registered
enable is still low. The request is taken at cycle 20, after the enable is
back, and is answered with sequence 1 (a fill) at cycle 23. The egress
discards that answer, because it fixes the fate of a request when it picks
it, and the next header carries sequence 2. The Interface Specification
(section 12) did not say which cycle decides the fate of such a release. It
now says that the fate is fixed at the request, which is what the egress
does, because a pick at a disabled output reserves a place in the free queue
instead of the descriptor queue. cpr_core_check and the order monitor of the
harness were changed to match: an answer is skippable when the output was
disabled in some cycle from the one before the previous answer of that
output, and once the watched output has been disabled a header may skip
forward but never back. With the eight-beat payloads of that time the order
task ran at 26 cycles in `make formal`. It now runs at 27 cycles with
PAYLOAD_SHIFT 2.

7.6 Left out
------------

* Payload data and read after write, the ingress checksum unit, table
  entries 4 to 1,023, tick prescalers other than 2 and timeouts over 2
  ticks.
* Route changes in this harness: attach, detach and move of a stream, and
  the restart of a stream at a commit boundary. Moves and detaches are
  checked by the move task of section 8. NE starts at 0 and moves by a few,
  so the 2^32 wrap is covered only for packets that arrive from the far side
  of it.
* Register changes of RUN, LAG, TIMEOUT, JUMP, ADMIT and TICK while traffic
  runs, and APB reads.
* Everything after the depth of each task. The slot task (18 cycles) ends
  just after the first release answer that carries a slot (cycle 17), so
  the read and free side, the return of a read slot and the discard at a
  disabled output are not checked, and no run reaches a slot granted again
  after a full lap (not by cycle 21). The drop task (20 cycles) reaches the
  header of the tagged packet in the output FIFO (cycle 19) but not the
  tagged packet at the output (cycle 24). These are checked by
  cpr_core_check in simulation.
* The full payload sizes. PAYLOAD_SHIFT 2 gives every packet two payload
  beats, so beat counts from three to 32 and the output FIFO filled with
  long packets are left out.
* An unbounded proof. abc pdr on the slot property alone did not decide, and
  no strengthening invariant was written for the core.

8 Epoch atomicity and fill bound
================================

8.1 Environment
---------------

The harness (formal/core_epoch/cpr_core_epoch_formal.sv) instantiates
cpr_core at the small build. The remap, stream and egress units run as
designed. The ingress, buffer and control units are cut at their interfaces,
and the harness drives the cut nets as free inputs under the contracts
below. Each abstraction is listed with what it leaves out.

* Inputs. Each input has one packet in flight: a lookup request held until
  taken and, for a routed answer, a commit of the answered stream and epoch
  at a free later cycle, held until taken. Framing, payload beats, the
  header checksum, slot grants and the admission bound are left out, and
  slot numbers are free.
* Configuration. The configuration struct is a free input held at one
  setting: 256-byte payloads, a tick prescaler of 2 (the smallest the
  specification allows), T of one tick, L of 1 to 16 and J of 1 to L as free
  constants, the reset caps and stall limit, and every output enabled.
  Other timer settings and register changes under traffic are left out.
* Table and commands. Table accesses are shadow writes held until done, and
  commit commands are one-cycle pulses with N from 1 to 255. APB reads,
  active-copy writes and the control unit itself are left out.
* Remap table. Both table RAMs are cut and the clear after reset is taken as
  done. A lookup that reads a valid entry gets one that agrees with the route
  record of its stream in the copy it read: attached, with the port of the
  entry and the source and group of the header. Table contents that disagree
  with the records are left out. The dirty vector is cut, so the copy-back
  lasts a free number of cycles.
* G record. The record RAM is cut. With T of one tick the read returns the G
  written at the tick before the one that issued the read, which the harness
  keeps, so the record is exact for this setting.
* Buffer. The buffer is cut. Reads return in order after a free delay with
  free data, and flags and the free handshake are free. The data array of
  the output FIFO is cut too, and headers are checked where the egress
  writes them into it. The FIFO read-out to the wire is left out.
* Sequences. Lookup sequences, N and the watched sequence lie below 256, so
  that serial order equals numeric order. Wrap-around is left out.
* Budget. A run holds one table write, one commit command, one lookup per
  input and no flush, and every output is ready. With three writes, two
  commits, a flush and three lookups per input the sixteenth cycle alone
  took more than two minutes.
* Route changes. In the epoch task both copies start detached, so its one
  commit attaches streams. The move task starts from the state after an
  attaching commit and a shadow write: the watched stream is attached on a
  free output in the active copy, and on a free output or detached in the
  shadow copy, every other stream is detached, and G is valid at 0. Its
  commit therefore moves, keeps or detaches the watched stream, and its one
  table write may change the shadow copy again. For this start the proof
  script cuts the two record copies of the remap, which then follow the
  reference of section 8.2, and the valid flag of G. The record update of
  the remap is therefore checked by the epoch task only. G_exp is first
  loaded T ticks after reset, where after a real re-base it is set at once,
  which can only delay fills.

8.2 Properties
--------------

The harness keeps a reference of the commit state, written from the
Campobasso-PR Interface Specification, sections 10.2 to 10.5: the route
records of both copies from the accepted shadow writes, the boundary
computed from N, G and the active attachment by the arming rules, and E
counted at each swap. One stream and one sequence s are chosen by free
constants. Their route is the shadow route with E + 1 when a commit is armed
and s >= B, and the active route with E otherwise.

The epoch and move tasks assert, in every cycle:

* at each arm, B and E equal the reference;
* the release answer of the watched stream and sequence carries the
  reference route and epoch of the cycle in which its request was taken, and
  that route names the asking output;
* the header that the egress writes for that answer carries its sequence,
  fill flag, source, group, destination and epoch.

The fill task takes t_due as the first cycle in which G >= s + L while the
watched stream is attached for s. No release is taken in this task, so the
watched position stays in place. It asserts, in every cycle:

* while s is not due, and for T x TICK = 2 cycles after t_due, s is not
  expired (G_exp - L < s);
* from T x TICK + 8 = 10 cycles after t_due on, s is held or expired.

The bound proved is therefore a fill decision within 10 cycles of t_due,
inside the T x TICK + 128 cycles of the Campobasso-PR Interface
Specification, section 7.2.

8.3 Depth and results
---------------------

The epoch, move and fill tasks are bounded runs with abc bmc3, and the
reach_move_header task is a reach run. All four are part of `make formal`
(core_epoch, core_move, epoch_fill and core_move_reach). The reach tasks
hold one assertion that is meant to fail, so that its counterexample gives
the first cycle of an event: reach_epoch the first header written for a
held packet of the watched stream, reach_move the first release answer of
the watched sequence by the new route of a moved stream, and
reach_move_header the first header written for it. The epoch assertions
are left out of the reach tasks, so that no other failure can stand in for
the event.
cover_fill is a cover task. A cover task for the epoch properties with
smtbmc and bitwuzla did not finish in 500 s.

The table below lists the tasks. The times of the tasks in `make formal`
are those of the run of section 2, and the others were run by hand.

.. list-table::
   :header-rows: 1
   :widths: 16 30 16 18 10 10

   * - Proof
     - Properties
     - Engine
     - Kind and depth
     - Run time
     - Result
   * - core_epoch
     - arming, release route and epoch, header rewrite, section 8.2
     - abc bmc3
     - bounded, 21 cycles
     - 345 s
     - pass
   * - core_move
     - the same, from an attached start, section 8.1
     - abc bmc3
     - bounded, 22 cycles
     - 439 s
     - pass
   * - core_move_reach (reach_move_header)
     - header written for a release by the new route of a moved stream
     - abc bmc3
     - reach within 22 cycles
     - 69 s
     - pass, trace found, at cycle 21
   * - epoch_fill
     - fill decision bound, section 8.2
     - abc bmc3
     - bounded, 20 cycles
     - 227 s
     - pass
   * - reach_move
     - release answer by the new route of a moved stream
     - abc bmc3
     - bounded, 20 cycles
     - 57 s
     - fails as meant, at cycle 19
   * - reach_epoch
     - first header check of a held packet
     - abc bmc3
     - bounded, 21 cycles
     - 32 s
     - fails as meant, at cycle 18
   * - cover_fill
     - fill decided at the bound, not expired at T x TICK
     - smtbmc, bitwuzla
     - cover, 20 cycles
     - 335 s
     - pass, at cycles 19 and 11 (before PAYLOAD_SHIFT, which the fill
       task does not depend on, because it takes no release)

The depths are set by the run time. In the fill task the shadow write, the
arm with its re-base and two lookups that move G past s + L put t_due at
cycle 9 at the earliest, and the cover reaches a decision 10 cycles later,
at cycle 19. The upper bound is therefore checked for the earliest t_due
only, in which the first tick after t_due comes one cycle later, the later
of the two tick phases. The lower bound is checked for every t_due up to
cycle 17. The fill bound for every t_due, at timeouts of one and two ticks,
and the fill at the output are checked in the whole core (section 7).

In the epoch task the first header of a held packet of the watched stream
is written at cycle 18. With one commit command the only
commit is the re-base that attaches the stream, and it retires as soon as
its hold-off ends, because no stream is attached in the active copy. The
checked packets therefore leave by the active copy after the swap, with
E = 1, and the arming checks apply to that one re-base.

In the move task the commit finds the watched stream attached, so it arms
at N when N is ahead of G and at G + 1 otherwise (a late commit), and the
stream is moved to another output, kept, or detached at B. The release
answer of a packet at or past B by the new route is reached at cycle 19 and
the header written for it at cycle 21, both inside the depth, so the route
and epoch of a release and the header rewrite across a move are checked.
The last two cycles of the move task took about five of its eight minutes
when run alone.

8.4 Left out
------------

* Everything past the depth of each task: a retirement after a detach, a
  second commit, fills at the output in this harness and packets of several
  streams on one output.
* The abstractions of section 8.1, in particular the start of the move task
  and its cut record copies.
* Release order and fill identity, which belong to the stream proof
  (section 4).

9 Weighting engine
==================

9.1 Build and harness
---------------------

The engine's proofs run at a small build of cpr_fdw_top, set by three
parameters of the top level whose defaults give the full size. The values
are listed below.

.. list-table::
   :header-rows: 1
   :widths: 22 18 18 42

   * - Parameter
     - Full build
     - Small build
     - Effect
   * - MAP_DEPTH
     - 1,024
     - 16
     - context map entries of each copy, and the length of the clear
   * - MODEL_DEPTH
     - 256
     - 4
     - antenna model entries of each copy, and the unmapped limit A0 + A
   * - PAYLOAD_SHIFT
     - 0
     - 2
     - payload beats of every size divided by 2^PAYLOAD_SHIFT

With size code 0 the small build therefore has P = 2 payload beats, and A
and C are 1 or 2 with A C at most 2. `make lint` checks the small build with
Verilator and slang, and `make elab` elaborates it. The checkers under
rtl/check assume the full size and are not bound in the small build.

The harness (formal/fdw/cpr_fdw_formal.sv) instantiates cpr_fdw_top at the
small build. The ingress with its input stop limit, the tables with their
commit unit, copy-back scheduler and RAM port selection, the lanes' join and
flow control, the egress with its header wait and every FIFO run as
designed. The harness drives the packet input, the output tready, the commit
commands and the input stop limit from free inputs. Byte 0 of every input
beat carries its number, counted from 1, byte 7 of a header carries the
sequence (0 to 255), and all other bytes are zero. At most four headers are
taken in a run, and reset is applied once at the start.

The input stop limit is a free input in every cycle, from 0 (off) to 15
cycles, as if INPUT_STOP were written at any edge. Within the depths of
section 9.4 a limit above about 20 cycles never stops a packet and acts as
0, so the upper values of the 16-bit register add nothing to the bounded
runs.

9.2 Abstractions
----------------

The units and nets below are replaced or cut, and each row gives what the
replacement leaves out.

.. list-table::
   :header-rows: 1
   :widths: 24 44 32

   * - Part
     - Replacement
     - Left out
   * - weight path (cpr_fdw_phase, cpr_fdw_rotor)
     - formal/fdw/cpr_fdw_phase_formal.sv and cpr_fdw_rotor_formal.sv. The
       model reads and the packet release are the assignments of the real
       phase unit. The gain of each model entry is taken at the stage of the
       real unit and pushed into the real weight FIFO as the weight, with -1
       as its imaginary part. A weight reaches the FIFO output 5 cycles after
       its descriptor instead of 14.
     - delay, frequency, phase and weight arithmetic, the quarter-wave table,
       range errors and the real latency of the path
   * - lanes (cpr_fdw_lane)
     - formal/fdw/cpr_fdw_lane_formal.sv, with the stage loads of the real
       lane. The unit weight of a header returns the sample unchanged, and
       any other weight puts its low 16 bits in the upper half of lane 0 and
       keeps the in-phase part of the sample in the lower half.
     - products, rounding, shift and saturation
   * - table RAMs
     - The map read data of each copy is a constant entry (valid and A0
       free, frequency 0). The model read data of copy c is a tag of c and
       of the RAM address read in the cycle before, placed in the gain.
     - table contents, table writes and the data moved by the copy-back
   * - control unit
     - The configuration is held at size code 0, LAYOUT as above, LAG 0 to
       3, JUMP 1 to 15 and IDLE 0 to 7, chosen freely at reset. Commit
       commands are one-cycle pulses with a free re-base bit and N from 0 to
       255, in any cycle. The input stop limit is free in every cycle
       (section 9.1). There are no table accesses.
     - APB, register rules, counters, interrupt, settings changed under
       traffic other than the input stop limit, and limits above 15
   * - header check and clear
     - The result of the header check is free for every header. The clear
       index is held at its last value, so the clear ends one cycle after
       reset.
     - the checksum, version and size checks, partial tkeep, and the clear
       itself

A weight therefore names the copy and the model address that the packet
read, and the output shows each beat's number beside the tag of its weight.

9.3 Properties
--------------

The harness keeps a record of every header: its beat number, sequence,
payload beats taken before tlast or the stop of the packet, the result of
its header check, and for a looked-up header the copy and epoch that the
Campobasso-PR Weighting Engine Interface Specification, section 7.2, gives
it from the commit state before the lookup edge (the shadow copy and E + 1
while a commit is armed or retiring and d(n, B) >= 0, the active copy and E
otherwise). Lookups, answers and model reads are matched to the records in
header order.

The harness also keeps its own wait count by the rule of section 5.4 of the
specification. A packet is open from its header without tlast until its
tlast or payload beat P - 1 is taken. The count restarts at every beat
taken, grows in each cycle with tvalid low and tready high, and holds
otherwise. The packet is stopped at the end of the waiting cycle in which
the count reaches the limit, and the beats that follow up to tlast are its
discarded tail.

The epoch task asserts in every cycle:

* every accepted answer carries the recorded copy, epoch and the A0 of the
  map entry of that copy;
* every model read is made by the oldest accepted packet with reads left,
  for its next antenna, from its recorded copy, and that copy holds the
  packet's epoch: it is the active copy at E, or the shadow copy at E + 1
  while a commit is armed or retiring (not while it copies back);
* a swap never leaves an accepted packet of the old active copy with a model
  read to make, and never falls on the edge of a counted lookup that takes
  the old active copy;
* E and the active copy change together, by one, and only at the end of a
  retiring state;
* every output header carries its packet's epoch and the weighted flag, and
  every payload beat carries the tag of its packet's copy and of the antenna
  of its beat.

The stream task asserts in every cycle:

* each lookup belongs to the next header that passed the check and carries
  its sequence;
* each sequence error, unmapped and stale event follows exactly one answer
  with that result;
* each output header belongs to the next packet in header order that was
  not dropped, and that packet was accepted, so no packet leaves twice,
  ahead of an earlier one or after a drop;
* payload beat i of an output packet is input payload beat i of the packet,
  or zero where a truncated or stopped packet was padded, there are exactly
  P payload beats with tlast on the last only, and tkeep is all ones, so no
  beat of a discarded tail leaves;
* the input stop event is raised exactly one cycle after each stop of the
  rule above and in no other cycle;
* packets out plus counted drops never exceed headers in, and equal them
  whenever the engine is idle and the input is at a header, so a stopped
  packet is counted once and its tail never as a header. The drops here
  include the headers that fail the check.

The progress task holds the output ready and asserts:

* a packet whose header was taken while the engine was idle sends its header
  within 15 cycles, or is dropped. The cycles in which the input holds back
  the packet's first payload beat are not counted. A header with tlast is
  padded from the next cycle, and a stopped packet from the cycle of its
  input stop event;
* a stopped packet that was not dropped sends its last beat within 17
  cycles of its input stop event;
* s_axis_tready is never low for more than P + 2 cycles in a row, the limit
  of section 3.2 of the specification;
* an armed commit retires at the edge of a lookup that is not a sequence
  error and has d(n, B) >= LAG, unless a command is accepted on that edge;
* a retiring commit swaps within 2 cycles once no packet of the active copy
  is in flight;
* the copy-back after a swap ends within 16 cycles, the bound of section 7.4
  of the specification with no entry written.

The header waits in the egress until its first payload beat has reached it
(section 3.3 of the specification), so the header bound is set by the weight
of the first payload beat. The full engine takes 24 cycles (Campobasso-PR
Weighting Engine Microarchitecture, section 2.6, measured by fdw_latency in
`make test`), and the short weight path of section 9.2 saves 9 of them,
which gives 15. The stop
bound is that header bound followed by the P payload beats. The
specification's 32 cycles apply to the full engine and are checked in
simulation.

The tables hold a packet in flight until the descriptor of its last payload
beat, which comes after its last model read when an antenna spans several
beats or the input pauses inside the last antenna. The swap bound is
therefore counted from that descriptor, and the swap can come later than
the point that section 7.4 of the specification names. A stopped packet's
last descriptor belongs to its last pad beat.

The properties are also concurrent assertions in cpr_fdw_top_check, bound
to cpr_fdw_top in every engine test at full size, with queues of the
accepted answers in place of the fixed record. It asserts the copy and epoch
of every answer, that every model read takes the copy holding its packet's
epoch, the epoch of every output header, the swap and epoch rules above,
the sequence of every output header in answer order, that headers in equal
packets out plus counted drops whenever the engine is idle between packets,
the retirement at the lag and the swap bound. It keeps the same wait count
as the harness and asserts the input stop event against it
(a_input_stop_at_limit). Its header bound is the 32 cycles of the
specification (section 11) for a header taken at an idle engine while the
output stays ready, counted as in the progress task, and its swap bound
counts from the last descriptor of every packet of the active copy in
flight since its lookup. The antenna of each model read and the payload
beats are not checked there, because the tests compare every output sample
with the reference model.

The balance of headers in against packets out and drops holds with stopped
packets and discarded tails, because the checker follows the input framing
by tlast as the engine does. A stopped packet is counted once, as a packet
out or as a drop, and its tail is no header. All 31 engine tests and
unit_fdw_weight pass with the checker, among them fdw_input_stop and
fdw_stop_commit with stopped, dropped and stopped, and late-tail packets. In
fdw_stall_retire, fdw_apb_rules and fdw_reset_traffic the output is stalled
while a packet is open, and the input stop event stays as the rule gives it.

9.4 Depth and results
---------------------

Every task is a bounded run from reset with abc bmc3: the epoch task to 21
cycles, the stream and progress tasks to 24. A reach task asserts that its
event never happens and passes when the engine finds the cycle at which it
does, which shows that the event lies inside the depth of the bounded task
named beside it, at whose depth it runs. The reach tasks and the first cycle
of each event are listed below.

.. list-table::
   :header-rows: 1
   :widths: 22 56 22

   * - Task
     - Event
     - First cycle
   * - fdw_done_reach
     - commit done after a swap (progress)
     - 7
   * - fdw_stall_reach
     - a packet stalled at the input across a retirement and the swap makes
       its next model read from the new active copy (epoch)
     - 10
   * - fdw_retire_reach
     - a swap after a retirement at which a packet of the old copy had
       reads to make (epoch)
     - 11
   * - fdw_held_reach
     - the swap of a commit that was pending while a packet of the old copy
       was stopped by the limit (epoch)
     - 16
   * - fdw_latency_reach
     - a header taken at an idle engine leaves at exactly the header bound
       of 15 cycles (progress)
     - 18
   * - fdw_span_reach
     - a payload beat at the output of a packet that had reads to make at a
       retirement (epoch)
     - 19
   * - fdw_stop_reach
     - the last beat of a stopped packet leaves at exactly the stop bound of
       17 cycles (progress)
     - 21
   * - fdw_drop_reach
     - the last beat of an accepted packet that follows a dropped one
       (stream)
     - 23

The table below lists the proofs as run by formal/run.sh, the script of
`make formal`, with FORMAL_ONLY set to the engine's proofs and FORMAL_JOBS=2,
on the shared 8-core machine while other jobs ran. Each has its own
wall-clock limit in formal/run.sh and fails when it reaches it.

.. list-table::
   :header-rows: 1
   :widths: 22 30 14 12 10 12

   * - Proof
     - Properties
     - Kind and depth
     - Limit
     - Run time
     - Result
   * - fdw_epoch
     - epoch atomicity and the swap, section 9.3
     - bounded, 21 cycles
     - 600 s
     - 31 s
     - pass
   * - fdw_stream
     - conservation, order, framing and the input stop, section 9.3
     - bounded, 24 cycles
     - 600 s
     - 69 s
     - pass
   * - fdw_progress
     - latency, stop, tready, retirement, swap and copy-back bounds,
       section 9.3
     - bounded, 24 cycles
     - 300 s
     - 22 s
     - pass
   * - fdw_drop_reach
     - reach of section 9.4
     - reach within 24 cycles
     - 300 s
     - 5 s
     - pass, cycle 23
   * - fdw_span_reach
     - reach of section 9.4
     - reach within 21 cycles
     - 300 s
     - 4 s
     - pass, cycle 19
   * - fdw_latency_reach
     - reach of section 9.4
     - reach within 24 cycles
     - 300 s
     - 3 s
     - pass, cycle 18
   * - fdw_retire_reach
     - reach of section 9.4
     - reach within 21 cycles
     - 300 s
     - 4 s
     - pass, cycle 11
   * - fdw_stall_reach
     - reach of section 9.4
     - reach within 21 cycles
     - 300 s
     - 3 s
     - pass, cycle 10
   * - fdw_done_reach
     - reach of section 9.4
     - reach within 24 cycles
     - 300 s
     - 3 s
     - pass, cycle 7
   * - fdw_stop_reach
     - reach of section 9.4
     - reach within 24 cycles
     - 300 s
     - 4 s
     - pass, cycle 21
   * - fdw_held_reach
     - reach of section 9.4
     - reach within 21 cycles
     - 300 s
     - 4 s
     - pass, cycle 16

The run took 77 s of wall time and 155 s of processor time for all eleven
proofs. fdw_stream took 29 s in an earlier run of the same set without the
balance between packets.

The header and stop bounds are tight. With a header bound of 14 cycles the
progress task fails at cycle 18 on a packet whose input had no gap, and
fdw_latency_reach and fdw_stop_reach show each bound met exactly. The stream
task fails at cycle 5 when the harness's stop rule is moved by one cycle,
and at cycle 11 when the balance leaves out the failed header checks.
The epoch and stream tasks were also run once each with a wrong
expectation in the harness (a read from the active copy refused while a
commit is pending, and beat numbers off by one), on the design as it was
before the input stop limit, and both failed.

9.5 Not proved
--------------

* Any property beyond the depth of its task (21 cycles for the epoch
  properties, 24 for the others). Within the depth a run holds at most four
  headers, one or two commits and the first packets after a swap. No
  unbounded proof was attempted.
* A stalled output never tripping the input stop limit. The data FIFO of 32
  entries does not fill within the depth, so tready never falls while a
  packet is open, and the hold of the wait count in such cycles is not
  reached. The simulation checker covers it in the three tests named in
  section 9.3.
* Input stop limits above 15 cycles and the saturation of the 16-bit wait
  count.
* The arithmetic of the weight path and the lanes, which the unit and
  top-level tests check against the reference model, and the real latency
  of the weight path.
* Table contents, APB table writes, the copy-back data and the dirty
  vectors with entries set. The model and map reads are checked by copy and
  address only.
* The control unit, register rules, counters and the interrupt. Drops and
  stops are checked at the ingress's event outputs, so the malformed count
  of a stopped packet and the input stop cause are not proved.
* The header check itself, partial tkeep, runs of more than four packets,
  and sequences beyond 255, so the 2^32 wrap and the back limit K are not
  reached.
* The header bound for a header queued behind another packet, because it
  depends on the latency of the weight path that the proof shortens.
* Full payload sizes. PAYLOAD_SHIFT 2 gives two payload beats at size code
  0.
