==============================
Campobasso-PR Design Review
==============================

1 Findings
==========

The microarchitecture was reviewed twice before the RTL was written, by
working concrete cases through it, and the findings are listed below with
their fixes. Findings of the first review are numbered R1 to R11 and those
of the second S1 to S6, and the test names of the verification plan use
these numbers. Section numbers refer to the Campobasso-PR Interface
Specification unless another document is named. The last column names the
tests that cover each finding. Every test named there passes in ``make test``,
and the protocol models named there run clean in ``make model``.

.. list-table::
   :header-rows: 1
   :widths: 16 30 8 26 20

   * - Finding
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - R1 Commit that detaches every stream never retires
     - G moved only on routed headers. With every header at or past B
       unrouted, G stopped below B + L - 1, a hole just below B never became
       due, and every later commit and table write was refused until reset.
     - high
     - G moves on every header that passes the header checks (section 6.2).
       The flush point of a detaching stream is at least B (section 9).
     - make test: review_r1, rebase_lower and review_r6; stream unit
       test flush_detached
   * - R2 Boundary behind a packet already looked up
     - An unrouted header of a source that the shadow attaches arrived before
       the commit without moving G. B = G + 1 then covered its sequence, and
       the received packet was replaced by a fill.
     - medium
     - As above. No header at or past B has been looked up when a commit arms
       (section 10.3).
     - make test: review_r2
   * - R3 G history too short for a 1 ms timeout
     - A 64-entry history at 13.5 us per slice lost a due value after 864 us,
       so a hole with T = 1 ms was filled 136 us early.
     - high
     - G is recorded every microsecond tick in a 1,024-entry record and
       expiry compares against the entry of T ticks earlier (sections 7.1,
       7.2).
     - make test: target3, review_r3 and tick; stream unit tests
       expiry_t1_fast, expiry_t1_slow, expiry_t1000_fast and
       expiry_t1000_slow
   * - R4 Target 3 missed under load
     - Fills were decided when the output picked the stream, so a fill waited
       behind 33-beat packets, and several holes expiring together on one
       output could not all start within 128 cycles.
     - high
     - The fill is decided in the stream unit at expiry, independent of the
       output, and target 3 is measured at the decision (sections 7.3, 18).
     - make test: target3, review_r4 and corner_fill_then_packet; stream
       unit test four_holes
   * - R5 Stream stays behind its window after a stall
     - Overrun drops became holes that waited for T, so with a long T every
       new arrival overran again and one lost packet cost 3 of every 16
       packets from then on.
     - high
     - An overrun moves the force point F, and everything below F leaves at
       once (section 7.3).
     - make test: corner_stall, review_r5_stall and review_r5; stream unit
       tests stall_recovery and lost_packet
   * - R6 Station cannot be re-based
     - After an outage longer than J slices or a backward jump of the time
       base every header was a sequence error or late, G froze, and the late
       commit rule overrode any new boundary.
     - high
     - With no stream attached in the active copy, or G unset, a commit arms
       at B = N and sets G = N - 1 (section 10.3).
     - make test: review_r6 and rebase_lower; remap unit test, re-base
       when no stream is attached
   * - R7 One board ahead makes the station late
     - A board stepping ahead by less than J moved G, other streams' holes
       became due early, and their packets then arrived late.
     - medium
     - J may not exceed L, and a write that breaks this is refused (sections
       6.2, 15.3). Gradual drift remains a limitation (section 19).
     - make test: review_r7; remap unit test, J above L and L below J
       refused
   * - R8 Disable frees a slot still being read
     - Disabling a stalled output freed the slot of the packet on the wire.
       It was granted again and overwritten, and the output either dropped
       tvalid in mid-packet or sent another packet's data.
     - high
     - A packet already presented keeps its slot and tvalid to its tlast
       handshake, and later releases are freed at once (section 12).
     - make test: output_disable
   * - R9 Header flags lost
     - A slot holds only the payload, so rebuilt headers lost every flag but
       the fill flag.
     - high
     - The user flags are kept per slot and return with the release
       (sections 4.3, 8.1).
     - make test: every top-level test (random user flags) and
       malformed_mix
   * - R10 1,000 commits do not fit target 1's run
     - Every commit copied all 1,024 entries back through the single-port
       table RAM.
     - medium
     - Only the entries written since the previous commit are copied back
       (section 10.5).
     - make test: target4; remap unit test, dirty entries copied back
       after retire
   * - R11 Target 2 without margin
     - The latency budget summed to exactly 32 cycles.
     - low
     - Commit in the cycle after the last beat and start the header when
       beat 0 follows, for a budget of 24 cycles (Campobasso-PR
       Microarchitecture, section 11).
     - make test: target2, target2_256, target2_512 and target2_1024
   * - S1 Disabled output stuck in mid-packet never drains
     - With tready held low in mid-packet and the output disabled, the output
       waited for the packet to end before taking releases, so its streams
       kept their heads and no commit retired.
     - high
     - The output keeps picking and discarding releases at full rate while
       the started packet is stuck (section 12).
     - make test: output_disable
   * - S2 Pause longer than J locks out traffic
     - After all inputs paused for more than J slices every header was a
       sequence error, so G never moved again.
     - high
     - Four consistent sequence-error headers resynchronize G (section 6.3).
     - make test: pause_resync; remap unit test, G resync after a pause
       longer than J
   * - S3 Truncated packet overwrites a re-granted slot
     - A truncated packet freed its slot while some of its beats were still
       staged. The slot was granted again, and the staged beats overwrote the
       new packet.
     - high
     - A slot returns to the free list only after its staged writes are
       complete (section 11).
     - make test: truncated_slot; buffer unit test, directed truncation
       case
   * - S4 Re-base to a lower count expires every position
     - After a re-base to a count below the old G, G_exp kept the old value
       and every position of the new streams expired at once.
     - high
     - A re-base sets G_exp to N - 1 and keeps the record from being read
       until T ticks have passed (section 7.1).
     - make test: rebase_lower; stream unit test rebase_lower
   * - S5 Duplicate mapping leaves a wrong route record
     - Two shadow entries mapped to one stream. Clearing one of them left the
       route record of the cleared entry, and the next commit misrouted the
       stream.
     - high
     - A shadow write that maps a stream already mapped by another valid
       entry is refused (section 10.1).
     - make test: apb_rules; remap unit test, duplicate stream mapping
       refused
   * - S6 Expiry one tick late
     - Reading the record T + 1 ticks back decided a hole up to one tick
       after T, beyond the 128-cycle limit at the reset prescaler.
     - medium
     - The record is read T ticks back (sections 7.1, 7.2).
     - make test: target3, review_r3 and tick; stream unit tests
       expiry_t1_fast and expiry_t1000_fast

2 Later findings
================

The cases below were found after the review, by the protocol models, by
reasoning about the RTL and by tests at the reset settings, and are listed
with their fixes.

.. list-table::
   :header-rows: 1
   :widths: 16 30 8 26 20

   * - Finding
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - Releasable mask of one cycle sends an unexpired fill
     - The update pipeline model released position s, then saw the expiry
       flag of s in the next cycle and released s + 1 as a fill before its
       timeout.
     - high
     - A stream's releasable flag is held low for two cycles after a release
       (Campobasso-PR Microarchitecture, section 8).
     - make model; stream unit tests release_mask_stale_expiry,
       release_mask_same_output and consecutive_holes_timeout
   * - Packet looked up under an old table held after a re-base
     - An input paused in mid-packet across a commit that detached its
       stream and a re-base that attached it again at a lower count. The
       packet then committed into the new window and would have been held,
       or would have overrun and moved F far ahead.
     - medium
     - A commit carries the epoch of its lookup, and a packet whose epoch
       differs from the one that routes its sequence is late (section 8.1).
     - stream unit test stale_epoch
   * - Tick prescaler of 1 stops expiry
     - With TICK = 1 the single-port G record could not be written and read
       in every tick, so G_exp never advanced and holes never expired.
     - medium
     - TICK below 2 is refused (section 15.3).
     - make test: apb_rules; remap unit test, register range checks
   * - Flush step in the arming cycle of an attaching commit
     - A flush of a stream whose step fell in the cycle in which a commit
       attaching that stream armed saw the stream's old NE, took it as P and
       completed at once. Section 17 takes the arm first, which gives P = B.
     - low
     - In the arming cycle the flush step uses the armed context of the
       stream (NE = B, nothing held), so P = B.
     - stream unit tests flush_meets_arm (arm two cycles before to two
       cycles after the flush step, detaching and attaching); make test:
       flush_meets_arm
   * - Position refused a slot stays a hole behind a stalled output
     - In review_r5_stall at L = 4 and T = 100 us a packet refused a slot
       (output at OUTPUT_CAP) left its position a hole. The head of its
       stream waited there for T, the output stayed at its cap, and every
       further refusal made a new hole: the stalled output lost 38 % of its
       packets and still dropped 276,000 cycles after it was ready.
       Worked through the new rule before it was built: a mark meeting the
       release of its head (leaves as a fill in the 6 cycles of a held
       head), the force point (below F either way, refused first or late
       after the overrun), a flush step (counted towards P before the step,
       above P after it), a commit that moves the stream (fill by the route
       and epoch of s), a commit that detaches it (no mark at or past B can
       be set, marks below B leave before retirement, the arm that attaches
       it again clears them), the wrap, a later packet (duplicate, counted
       once, at the early check or at commit), and OUTPUT_CAP held full: a
       refused position holds no slot, so only streams waiting at true holes
       can hold the cap, and they release it within T. No fault was found
       in the rule. One was found in checking it: a commit without a slot is
       answered late whether it marks its position or finds it decided, so
       at the expiry boundary a model cannot tell from the answer whether a
       mark was set.
     - high
     - A packet refused a slot whose row would be held marks its position
       refused. The head is releasable when held, refused or decided, and a
       refused head leaves at once as a fill. A refused position is judged
       as held, so a later packet for it is a duplicate, and the flush point
       counts it (sections 1.2, 7.2, 7.3, 8.1 to 8.4, 9, 17). The recovery
       bound is restated for the rule (section 7.4). The unit model keeps a
       position marked or decided at the expiry boundary as maybe refused
       until a later packet, a flush point or its release tells which.
     - stream unit tests refused_head, duplicate_meets_refused_release (20
       runs and the orders check), refused_meets_force (17 runs and the
       orders check), refused_meets_flush, refused_meets_move and
       refused_detach (5 timings each), refused_wrap, no_slot_meets_release,
       no_slot_meets_flush; cpr_stream_check assertions on the mark; stream
       proofs with the mark in the reference (formal/stream); make test:
       review_r5_stall
   * - Stalled output holds every input at the reset admission bound
     - Target 1's load with one output not ready for 50,000 cycles and every
       register at its reset value. Once the output's streams held
       OUTPUT_CAP slots, each of its packets held its input with tready low
       for the whole admission bound of 1,024 cycles before it was dropped.
       Each input met four such packets in every 864-cycle slice against
       336 spare cycles, so the inputs fell thousands of cycles behind, and
       packets of the healthy outputs could arrive after their positions
       had expired.
     - high
     - A slot request whose stream or output is at its cap is refused in
       that cycle, so only a request that finds no free slot waits within
       ADMIT, and ADMIT below 64 cycles is out of range (sections 2, 3.2, 5,
       7.4, 11 and 15).
     - make test: corner_stall_reset, admission_full, corner_stall,
       review_r5_stall; buffer unit test; free-list proofs (formal/buffer);
       cpr_buffer_check and cpr_ingress_check assertions on the refusal
