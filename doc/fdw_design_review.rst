================================================
Campobasso-PR Weighting Engine Design Review
================================================

1 Findings
==========

The engine's plan was reviewed before any RTL was written, by working
concrete cases through it at its limits, at errors and mode changes, and
against its budgets. Findings D1 to D5 come from the review of the plan, and
D6 to D15 from a second review of the interface specification before the
RTL was tested, and D16 to D23 from the review of the input stop limit, the
gap-free output and the busy edge in section 3. They are listed below with their fixes. Section numbers refer to the Campobasso-PR Weighting Engine
Interface Specification. The last column names the tests that cover each
finding, and section 2 states which of them pass.

.. list-table::
   :header-rows: 1
   :widths: 16 32 8 24 20

   * - Finding
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - D1 Commit armed behind a header already looked up
     - H was kept in the ingress after the header checks while the map was
       read earlier. Header 500 reads the map of epoch E, a commit at
       N = 500 arms one cycle later with H still 499, and the packet's model
       reads then come from epoch E + 1.
     - high
     - H is kept in the tables and moves at the lookup itself. Lookups and
       the arm are ordered on one edge, lookup first, and the lookup fixes
       the copy and epoch of every later read of the packet (sections 7.2,
       7.3).
     - fdw_commit_offsets (a commit at every cycle offset from -4 to +4
       around a lookup at full load), fdw_commits
   * - D2 Retirement overwrote a copy still being read
     - With one antenna per beat, a packet of epoch E stalls behind tready
       low after beat 20. The idle timer retires the commit and the
       copy-back writes epoch E + 1 values into antennas 20 to 31 of the
       copy that the packet still reads.
     - high
     - A packet is in flight from its lookup to its last model read. The
       swap waits until no packet of epoch E is in flight, and the idle
       count is held at zero while one is (section 7.4).
     - fdw_stall_retire (output stalled mid-packet across a retirement,
       with the written antennas after the stall point)
   * - D3 H and B stuck for good
     - After a channelizer restart from 0 with H = 0x70000000, H never
       moved, a re-base commit was late with B = H + 1, and no header
       reached B + LAG, so every write and commit was refused until reset.
       A single corrupted sequence did the same, and a kept B turned every
       packet stale after 2^31 slices.
     - high
     - Jump limit J and back limit K on H (sequence errors), a re-base
       commit that sets B = N and H = N - 1, H unset after reset, and R
       forgotten once H is more than K past it (sections 7.2, 7.3).
     - fdw_rebase, fdw_corrupt_seq
   * - D4 Ranges and accuracy could not both hold
     - tau1 = 1 ns per slice with delta = 2^31 gives 2.15 s of delay, 2,150
       times the 1 ms range, so tau wrapped or the weight error reached
       about 1,700 LSB against the stated 2.
     - medium
     - tau0 + tau1 delta is formed without wrap and saturates at the delay
       range with a range error. The accuracy is stated within the range,
       with tau in units of 2^-52 s and f in units of 2^-10 Hz (sections
       6.2, 6.7).
     - fdw_accuracy, fdw_accuracy_sweep, fdw_range, unit_fdw_weight
   * - D5 Layout change broke stored map entries
     - A0 = 252 is accepted with A = 4. After the layout changes to A = 8,
       the packet's antennas 256 to 259 wrap to 0 to 3 and are weighted
       with the wrong models, silently.
     - medium
     - A0 + A <= 256 is checked at every lookup, and a failing packet is
       dropped as unmapped (section 7.2).
     - fdw_layout_change
   * - D6 Armed commit stuck behind sequence errors
     - A commit armed with COMMIT_SEQ = 0 before traffic sets H = 0xFFFFFFFF.
       Traffic starts at n = 0x01234567, every header is a sequence error,
       H never moves, every lookup restarts the idle count, and a re-base
       was refused because a commit was in progress.
     - high
     - A re-base is accepted while a commit is armed and replaces it. The
       idle count restarts only at lookups that are not sequence errors
       (sections 7.3, 7.4).
     - fdw_rebase
   * - D7 Commit armed far ahead of H
     - H = 0x80000001 and N = 0 gives d(N, H) = 2^31 - 1, so the commit was
       armed for 2^31 slices, or retired by the idle rule with R far ahead,
       which made every packet stale.
     - medium
     - A commit other than a re-base with d(N, H) > J is refused, and the
       idle rule retires only while d(B, H) <= 1 (sections 7.3, 7.4).
     - fdw_apb_rules, fdw_stale
   * - D8 Later commit pulled R backwards
     - Commit 1 at B = 2000 retired by the idle rule at H = 1000. Commit 2
       at N = 1100 then retired at packet 1116, R became 1100, and packet
       1117 left with the epoch of both commits although it lies before
       2000.
     - medium
     - Removed by D7: B is at most one slice ahead of H at retirement, so R
       is never ahead of a later boundary (section 7.4).
     - fdw_commits, fdw_stale
   * - D9 Input stopped in mid-packet holds the swap
     - A packet of epoch E accepted before a board fails stays in flight,
       so the swap and every later commit wait until reset.
     - medium
     - First stated as a rule of the input. Now the input stop limit
       INPUT_STOP completes the packet as a truncated one and discards its
       late tail (sections 5.4 and 7.4, and D16 to D23).
     - fdw_input_stop, fdw_stop_commit
   * - D10 Counting identity not observable
     - The identity of packets in, out, drops and held packets was false
       while a dropped packet's beats were discarded, and repaired and
       dropped malformed packets share one counter.
     - medium
     - Each drop is counted at its header checks or lookup, and the
       identity is stated per packet rather than over the counters
       (section 8.1).
     - fdw_malformed, every test's counter check
   * - D11 Copy-back bound and active reads
     - Back-to-back dropped header-only packets take the map in every cycle,
       and an APB read of the active copy could take every free model cycle.
     - medium
     - The copy-back has priority over APB reads, and the bound is stated
       for packets with a payload, with the delay of header-only runs
       (section 7.4).
     - fdw_commits
   * - D12 Same-edge orderings missing
     - A locked write and a header on one edge, the idle count and a
       lookup on one edge, and a command on the edge at which busy clears
       had no stated outcome.
     - medium
     - Rows added to section 7.5.
     - fdw_apb_rules, fdw_commit_offsets
   * - D13 Re-base behind H
     - A re-base at N = 4995 with H = 5000 lets a late packet 4998 leave
       with the new epoch while packets 4995 to 5000 already left with the
       old one.
     - low
     - Invariant 2 states that a re-base applies to the packets looked up
       after it (section 2).
     - fdw_rebase
   * - D14 Register rules left open
     - Counter clears with partial strobes, unlisted addresses, COMMAND
       without bit 0 and JUMP = 0 had no or contradictory outcomes.
     - low
     - One rule each in sections 7.3, 8.1 and 9.4.
     - fdw_apb_rules
   * - D15 Outputs during reset
     - A registered tready still high in the cycle in which rst_n falls
       completes a transfer at the edge that samples rst_n low.
     - low
     - tready, tvalid, pready and irq are gated by rst_n (section 10).
     - fdw_reset_traffic

2 Status of the covering tests
==============================

Every test named in the last column of the tables passes in make test, and
so do fdw_accuracy and unit_fdw_weight. D21 and D22 have no test, and D23
has no test in the suite. No engine
formal proofs have been written, so the epoch proof that the plan names for
D1 and D2 has not been run.

3 Input stop, gap-free output and busy edge
===========================================

3.1 Cases
---------

The input stop limit, the header's wait for its first payload beat and the
edge at which busy clears were reviewed by working the cases below through
the RTL and its checkers. L is INPUT_STOP, k the payload beats taken before
the input stops, and a waiting cycle is one with tready high and tvalid low
inside an open packet.

.. list-table::
   :header-rows: 1
   :widths: 22 50 28

   * - Case
     - Steps
     - Outcome
   * - Stop across an armed commit
     - Packet n < B is accepted with epoch E, k = 12 of 32 beats are taken
       and the input stops. No later header can arrive and the idle count is
       held, because the packet is in flight. After L waiting cycles the
       packet is stopped, 20 zero beats enter one per cycle, and the last
       model read of the packet ends its flight. The idle count then runs,
       and the commit retires by idle count or by the first lookup after
       the tail.
     - Swap delayed by about L + P - k cycles and the weight path, packet
       leaves with epoch E, counted as malformed
   * - Stop one cycle short
     - L - 1 waiting cycles, then a beat is taken. The count restarts at the
       beat, so the packet continues and ends normally.
     - No stop
   * - Tail in the cycle the limit fires
     - The stopping cycle is a waiting cycle, so its tvalid is low. A beat
       offered in the next cycle meets tready low, because tready falls at
       the stopping edge, waits P - k cycles and is taken in DISCARD.
     - Beat discarded as tail, never counted
   * - Limit written mid-packet
     - The count is 100 and L is written to 50. The compare is
       greater-or-equal, so the next waiting cycle stops the packet. A
       write of 0 turns the limit off and the count runs on, saturating at
       65,535, and a larger value extends the wait.
     - Stop at the next waiting cycle, none at 0 (D16)
   * - Reset during a stopped packet
     - The packet is in DISCARD when reset falls. Framing returns to
       HEADER, so the first tail beat is taken as a header, fails its
       checks and is dropped with the rest up to tlast.
     - One packet in and one malformed count for the tail (D21)
   * - Stopped packet that is dropped
     - The header is unmapped, the input stops, the zero beats enter and
       are discarded at the decision stage with the rest of the packet.
     - Input stop cause set, no malformed count
   * - Limit of one right after the header
     - The header is taken at edge h and the first cycle after it waits.
       The packet is stopped at edge h + 1, before its lookup at h + 2, and
       P zero beats follow the header into the delay line.
     - Lookup decides the packet as usual
   * - Output stalled during an input gap
     - The data FIFO fills, tready falls and the source pauses. Cycles
       with tready low do not count, so the packet is not stopped however
       long the stall.
     - No stop (D17)
   * - Back-to-back packets without gaps
     - The header of packet 2 reaches the egress with its first payload
       beat right behind it at the lanes output, and is shown in the same
       cycle.
     - No lost output cycle (D18)
   * - Command in the cycle of the done pulse
     - The tables are idle, STATUS.busy still reads 1 and the done cause is
       set at the coming edge. The control unit refuses the command.
     - Refused, as on any edge at which busy clears (D20)
   * - Table write one cycle before the done pulse
     - The write enters the tables while they are busy and waits one cycle
       in their operate state. In that cycle the tables are idle and the
       done pulse is high, so the tables would write the entry at the edge
       that clears STATUS.busy.
     - Refused without effect (D23)

3.2 Findings
------------

The faults found in these cases are listed below with their fixes.

.. list-table::
   :header-rows: 1
   :widths: 16 32 8 24 20

   * - Finding
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - D16 Lowered limit never fires
     - With an equal compare of count and limit, a limit written below the
       count already waited is never met, and the packet holds the swap as
       before the limit existed.
     - high
     - The packet is stopped when the count plus one is at least the limit
       (section 5.4).
     - fdw_input_stop (limit lowered below the count),
       cpr_fdw_ingress_check
   * - D17 Stalled output stops a healthy packet
     - Counting every cycle with tvalid low stops a packet whose source
       pauses while the engine holds tready low behind a stalled output.
     - high
     - Only cycles with tready high count, and the count holds otherwise
       (sections 3.2 and 5.4).
     - cpr_fdw_ingress_check in every test, fdw_load
   * - D18 Registered header release
     - Releasing a waiting header one cycle after its first payload beat
       reaches the egress leaves one idle output cycle between every two
       back-to-back packets.
     - high
     - tvalid of a header is formed from the skid entry and the lanes
       output register in the same cycle.
     - fdw_throughput, fdw_gap_free
   * - D19 Header wait at the join
     - Holding the header at the lanes join until its weight arrives broke
       the lanes checker's full-rate property, which takes a header as soon
       as the output moves, in fdw_smoke.
     - medium
     - The header waits in the egress instead, and the lanes are unchanged.
     - fdw_smoke, cpr_fdw_lanes_check
   * - D20 Busy before the done cause
     - Moving the done pulse onto the busy edge in the tables breaks the
       tables checker's rule that the pulse comes with busy clear, and a
       STATUS.busy held longer in the control unit alone lets a command
       through to the idle tables while busy reads 1.
     - medium
     - STATUS.busy is the OR of the tables' busy and the done pulse, and
       commands, table writes and shadow reads of the pulse cycle are
       refused by the control unit (section 7.4).
     - cpr_fdw_ctrl_check, fdw_idle_arm, fdw_stop_commit
   * - D21 Tail after a reset
     - A reset during the discarded tail makes the tail a new packet,
       counted in packets in and as malformed.
     - low
     - Stated in section 5.4. The engine cannot tell a tail from a new
       packet after a reset.
     - none
   * - D22 Stopped link closes the locked registers
     - The ingress is not idle while it waits for the tail, so RUN, LAYOUT,
       SHIFT and CHANNEL_STEP cannot be written until the link returns or
       the engine is reset.
     - low
     - Stated in section 5.4.
     - none
   * - D23 Shadow write on the done pulse
     - A TABLE_OP write that entered the tables one cycle before the done
       pulse waits in their operate state, where the tables already see
       busy clear. The control unit answered pslverr, yet the shadow entry
       was written and the access was dropped while the tables still held
       it. A sweep of the write across the done edge showed this at one
       offset.
     - high
     - The control unit keeps such an access valid and turns it into
       operation 0, so the tables complete it without effect, and answers
       pslverr (section 7.5).
     - cpr_fdw_ctrl_check in every test, the sweep of writes, shadow reads
       and commands across the done edge (run once, not kept)
