==============================
Campobasso-PR Formal Proofs
==============================

1 Scope
=======

The proofs run with SymbiYosys at the small build of the core (NUM_PORTS 2,
NUM_STREAMS 4, WINDOW 4, NUM_SLOTS 8). Each proof takes one unit, the free
list of cpr_buffer or cpr_stream, with its neighbours replaced by free inputs
under assumptions that state their interface contracts. The properties are
immediate assertions in a harness module under formal/, with helper registers
for history. The interface-level properties are also written as concurrent
SVA in the bound checkers under rtl/check/, which run in every simulation.

`make formal` calls formal/run.sh, which runs every proof, prints one line per
proof and a closing count, and fails unless every proof passes. A proof that
times out, ends undecided or cannot start counts as failed, and so does a
model with an undriven wire. A proof listed in formal/known_failures.txt is
reported as a known failure with its reason and is not counted.

2 Results
=========

The table below lists each proof as measured by formal/run.sh, the script
that `make formal` calls, with FORMAL_JOBS=2. An unbounded proof holds at every depth. A cover task passes
when every cover statement is reached within the stated number of cycles from
reset.

The whole run took 6 minutes 43 seconds of wall time on two cores and ended
with 3 passed, 0 failed and 1 known failure.

.. list-table::
   :header-rows: 1
   :widths: 16 24 18 18 10 14

   * - Proof
     - Unit and properties
     - Engine
     - Kind and depth
     - Run time
     - Result
   * - freelist_prove
     - free list, section 3
     - smtbmc, bitwuzla
     - unbounded, k-induction with k = 2
     - 10 s
     - pass
   * - freelist_cover
     - free list reachability, section 3
     - smtbmc, bitwuzla
     - cover, 20 cycles
     - 14 s
     - pass
   * - stream_prove
     - stream order, drops, epochs and answers, sections 4.2 and 4.3
     - smtbmc, yices
     - unbounded, k-induction with k = 2
     - 402 s
     - undecided at the 400 s limit, known failure
   * - stream_cover
     - stream reachability, section 4.4
     - smtbmc, yices
     - cover, 15 cycles
     - 379 s
     - pass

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
* the owner records and the header flags of an allocated slot are those of
  its grant.

The cover task reaches a grant of a slot just returned, a return while other
slots are being written, and a state with every slot allocated.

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
  flight on the other input.
* Each output picks a stream from its releasable vector, holds the request
  until it is taken and picks again at the earliest in the answer cycle.
* One flush command is in flight at a time, for any stream number.
* Sequence numbers and boundaries lie in 1 to 2^30 - 1, so that serial order
  equals numeric order. Route records carry one destination bit. L, T and
  the tick prescaler do not change, and reset is applied once at the start.

4.2 Reference and properties
----------------------------

The harness keeps a reference of every stream (NE, held flags and slots, F)
and of the flush, written from the window rules of the Campobasso-PR
Interface Specification, sections 7 to 9. It is updated in the cycle in which
the unit takes an event, which the harness derives from the commit, release
and flush handshakes. The attach step of an arm sets NE and F to B and
clears the held flags.

The properties are checked at every cycle:

* at most one event is taken per cycle, and none while a flush command waits
  for its event slot;
* every commit gets exactly one answer, one cycle after its event, and the
  answer is the reference verdict: late when d < 0 or the position is
  decided, duplicate when it is held, held when it is inside the window, free
  and not decided, and overrun otherwise, so a late or duplicate packet is
  never held and never released;
* a commit answered late or duplicate by the early check at lookup is
  answered late, or late or duplicate, at its commit;
* a release is taken only for a head that is held or decided and attached,
  for its sequence, in the copy whose route names the asking output;
* every release request gets exactly one answer, two cycles after its
  event, carrying the head NE of the stream, which then advances by one, so
  releases of a stream are consecutive and no position leaves twice;
* a held head leaves with its own slot, and an unheld head leaves as a fill;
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
the environment models. They also bound the sequence registers below 2^30,
state that a stream attached nowhere holds nothing, and that a request or a
releasable bit always names a head that is ready and not already in flight.

4.4 Reachability
----------------

The cover task leaves out the assertions and uses fixed settings (L, T and
prescaler 1, B = 1), sequence numbers below 16 and fixed slots. It asks for a
held release answer, a late, a duplicate and an overrun commit answer, an
accepted flush and a table swap. The held release answer is first reached at
cycle 14 from reset. A fill release answer was also asked for, but a run of
nine minutes did not reach it within 16 cycles, so it is not part of the
task (section 6).

5 Checkers in simulation
========================

The free-list properties are asserted in cpr_buffer_check, except the check
of the header flags kept per slot. The stream properties on order, fill
identity, route, epoch, commit classification against the window and the
early check are asserted in cpr_core_check, bound to cpr_core, on the
commit, release, route and early interfaces. The checker keeps its reference
from the answers. It differs from the harness in three points. The epoch of
a held packet is taken when its commit is accepted, which for a held packet
equals the epoch of its lookup. The early answer is matched to a commit by
stream and sequence. The decision of a fill (G_exp, F and the flush point)
is not visible on those interfaces, so the checker does not check that a
late answer or a fill was decided, and it does not check flush answers.

6 Not covered
=============

The following were not proved, for the reasons given.

* The stream properties of sections 4.2 and 4.3. The base case holds, but
  the induction step did not decide within the run time with yices (k = 1
  and k = 2), bitwuzla or boolector (k = 2), nor at two streams. The task
  stays in the run as a known failure. Until it closes, the release
  properties are checked only by cpr_core_check in simulation, and the
  commit and flush answers only by the unit testbench.
* Reachability of a fill release answer (section 4.4).
* Hole fill within the timeout plus the bound of the specification (T x TICK
  + 128 cycles after the position became due). With the G record behind a
  cut, the expiry timing is free. With the real 1,024-entry record and a tick
  of at least one cycle, the first fill lies beyond the depth that a bounded
  run reaches in the time allowed. The bound is measured by the target 3
  test instead.
* The tick prescaler, the record write and read schedule and the re-base
  hold of cpr_stream_expiry, for the same reason.
* Wrap-around of the 32-bit sequence space, and resets after the first.
* Slot conservation of the whole cpr_buffer with its write and read stages.
  A bounded run of the whole buffer at the small size, with the banks cut,
  needed minutes for each cycle past the eleventh, so the stages were left
  to the buffer testbench and to cpr_buffer_check. The free-list proof relies
  on the write-stage contract of section 3, which is not proved.
* Read after write per beat, which depends on ingress, stream and egress
  timing together. It is asserted in cpr_buffer_check in simulation.
* cpr_remap, cpr_ingress, cpr_egress and cpr_ctrl. The remap side of epoch
  atomicity (a lookup reads the copy its sequence selects) is an assumption
  of the stream proof, not a proven property.
