===================================================
Campobasso-PR Dedispersion Engine Design Review
===================================================

1 Findings
==========

The engine's plan was reviewed before any RTL was written, by working
concrete cases through it at its limits, at errors and mode changes, and
against its budgets. Findings DD1 to DD5 come from that review. DD6 to DD10
come from the review of the interface specification and from the protocol
model of the bin ring and the commit (dv/protocol/cpr_dd_ring.m, run by make
model), and DD11 and DD12 from cases worked through the specification and
the RTL afterwards. Section numbers refer to the Campobasso-PR Dedispersion
Engine Interface Specification. The last column names the tests and runs
that cover each finding, and section 2 states which of them pass.

The fixes of DD1 to DD11 are stated in the specification, and the fix of
DD12 rests on a timing that the specification leaves free. Every fix is
built in the RTL, as the Campobasso-PR Dedispersion Engine Microarchitecture
describes.

.. list-table::
   :header-rows: 1
   :widths: 16 32 8 24 20

   * - Finding
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - DD1 Next pass overwrote sums still being searched
     - A bin that closes late makes outputs 520 to 523 due together, and
       their passes run back to back. The search reads one trial every eight
       cycles, so it reads trial 10 of output 520 after the pass of output
       521 has already written its first partial sum of trial 10 into the
       same place. Trials 10 to 63 of output 520 were searched on mixed sums.
     - high
     - Two result buffers, used in turn. A buffer is handed to the search
       only when its pass ends and is not filled again until the search
       gives it back, and an aborted pass hands over nothing (section 9.4).
     - unit_dd_sweep (cases back_to_back and last_group_skip),
       cpr_dd_sweep_check in every run, dd_late_dup_fill, dd_jumps
   * - DD2 One corrupted sequence froze commits
     - A header with a good checksum and n = H + 2^30 moved H at its lookup,
       although the bins then dropped the packet. The next commit armed late
       at B = H + 1 and waited 2^30 slices for bin B - 1, refusing every
       commit and table write meanwhile.
     - high
     - The jump limit J and the back limit K are applied at the lookup
       against H itself, and a sequence error leaves H as it was (section
       7.2).
     - dd_seq_error, unit_dd_tables (case far_headers),
       cpr_dd_tables_check in every run
   * - DD3 Armed commit left on a time base that had gone
     - A commit armed at B = 2,000,100 when the channelizers restarted at 0.
       Output B - 1 was discarded by the re-base rather than finished or
       skipped, so the slope swap waited about 2 x 10^6 slices, and for
       good if the input stopped.
     - high
     - A re-base or a falling enable takes every pending swap at once, steps
       E when the slope swap was pending, counts the commit as completed
       early and lets the copy-back finish. A commit while H is unset swaps
       at its arm (sections 7.3 and 7.4).
     - dd_commit_phases, unit_dd_tables (cases rebase_before_map_swap,
       disable_before_map_swap, rebase_after_map_swap,
       disable_after_map_swap, restart_on_swap_edge), cpr_dd_ring
   * - DD4 Sequence jump lost packets uncounted
     - Clearing each newly opened bin's slot took eight write cycles before
       the bin could close or take a value. A legal jump of 64 bins cost 512
       write cycles while 56 packets of 9 beats arrived with tready high and
       nowhere to wait.
     - high
     - A slot is cleared by its bin's first write, a bin that closes with no
       write is cleared after its close in free write cycles, and an output
       is due only once its bins are closed and clean. A packet then needs
       at most nine store cycles in the nine cycles that it takes to arrive,
       and the verdict queue's depth is stated (sections 8.1, 8.4 and 9.1).
     - dd_jumps, cpr_dd_bins_check (verdict queue never full) in every run
   * - DD5 Comparisons with the origin failed after 2^31 slices
     - The test t >= O turned false at t = O + 2^31, about ten hours at full
       rate, so no output was due again and every width failed the search's
       warm-up test.
     - high
     - Nothing is compared with O after the start. The next output starts
       at O and only advances, an output is due when d(tc, t) reaches KLIM,
       and each trial keeps a history depth that a skip or restart clears
       (sections 9.1 and 10.1).
     - dd_wrap (a run across 2^32 from an origin 100 bins before it),
       cpr_dd_sweep_check (next output only advances). No run reaches 2^31
       outputs.
   * - DD6 Background clear wiped a newer bin
     - A push from tc = 1,000 to tc = 1,600 closes bins 1,001 to 1,600 with
       no write, and the walker clears them in order in free cycles. The
       first packet of bin 1,604 writes slot 68 before the walker reaches
       bin 1,092, which lies in slot 68 as well, and the clear of bin 1,092
       then wipes bin 1,604.
     - high
     - A closed bin older than tc + L - W + 1 is passed over without a
       clear, checked again before every row of a clear, and the outputs
       that would read the bins passed over are skipped first (sections 8.4
       and 9.3).
     - cpr_dd_ring (make model), dd_pass_over, dd_jumps (jumps of 511,
       512, 513 and 1,000 bins), cpr_dd_bins_check (walker in order, skip
       floor ahead of the reader)
   * - DD7 Packet from before a re-base restarted the bins with H unset
     - A packet is looked up, a re-base unsets H, and the packet is judged
       after it. The bins are not running, so it sets the origin, and the
       bins run while H is unset. A commit command then swaps both copies
       at its arm, while the bins and the sweep are still reading the old
       gains and slopes for that time base.
     - high
     - A packet looked up before a restart whose verdict would fall at the
       restart edge or later is counted as disabled, whether it is in the
       ingress or in the verdict queue at the restart, so H unset implies
       that the bins are not running (section 5.2).
     - cpr_dd_ring (make model), dd_rebase_commit (packets in the ingress
       only)
   * - DD8 Lagging source held the map swap
     - A commit arms at B = 2,004 and bin 2,003 closes by the window push.
       One source runs six bins behind the others with 1 KiB packets back to
       back. Each of its packets is late, but is counted in flight on the
       active copy from its lookup to its verdict, eight cycles after its
       last beat, and the next one is looked up before that, so the count
       never reaches zero and the map swap waits for as long as the source
       sends.
     - medium
     - A lookup of n with d(n, B) < 0, made while the map swap is pending
       and bin B - 1 has closed, is not counted in flight, because that
       packet can only be late (section 7.2, step 5).
     - unit_dd_tables (case lagging_source). No top-level test makes a
       source lag.
   * - DD9 Immediate commit made no channel restartable
     - A commit while H is unset swaps at its arm, so its map swap is never
       pending. The bins made every channel restartable when the pending
       state rose, so that commit marked no channel, and the restart bits
       of its gains were lost for the channels that an earlier commit had
       already unmarked. With DD7 in place no mean is primed while H is
       unset, so the loss shows at the ports only together with DD7.
     - medium
     - The tables raise an arm pulse at every accepted commit, immediate
       ones included, and the bins make every channel restartable on it
       (section 8.3).
     - unit_dd_tables (case arm_pulse). dd_commit_phases, dd_rebase_commit
       and dd_wrap reach immediate commits with restart bits set, but cannot
       show the loss at the ports (see the failing case).
   * - DD10 Lowered RUN_MAX let the run length wrap
     - A run of 20 hits is open when RUN_MAX is written from 32 to 10. A
       test for length equal to RUN_MAX is not met again until the 8-bit
       length has wrapped, so the run goes on for up to 246 more outputs
       and its record carries the wrapped length.
     - medium
     - The run ends with a record flagged run_max at the output at which its
       length reaches or passes RUN_MAX (section 10.2).
     - dd_run_max (RUN_MAX lowered from 200 to 3 under runs open for 14
       outputs at the minimum THRESH)
   * - DD11 Values before the boundary used up the restart marks
     - A commit arms at B = H + 5 with the restart bit of channel 12 set in
       the shadow gains. Packets of bins B - 4 to B - 1 still arrive after
       the arm, and their values of channel 12 are normalized with the
       active gains. The normalizer cleared the channel's restart mark at
       every value it normalized, so the first value of bin B, the first
       with the commit's gains, found the mark clear and kept the old mean.
       Under steady traffic this happened to every mapped channel.
     - high
     - The mark is cleared only by a value normalized with the commit's
       gains, that is a shadow read while the map swap is pending or any
       read after it (section 8.3).
     - dd_commit_phases, dd_wrap, dd_commits_short, dd_random_N
   * - DD12 Skip wait broke the store budget
     - One map entry with P = 8 and C = 2 makes every packet a whole bin of
       nine cycles, and every packet opens its bin, so it needs exactly the
       nine store cycles it takes to arrive. Passes take about 520 cycles,
       so from bin O + 512 on the first-write clear of every bin waited for
       a skip. The request was registered when the clear reached the head of
       its queue, and the sweep moved its reader one edge later, so each bin
       lost two write cycles, the backlog grew by two cycles a packet, the
       write bookkeeping filled, verdicts waited, and the verdict queue
       overflowed after some tens of bins.
     - high
     - The verdict that opens bin n claims the skip floor n - W + 1 at
       once, so the sweep skips while the write port still serves earlier
       packets, and the first-write clear finds the reader past bin n - W.
       The specification leaves the time of a skip free (section 9.3).
     - dd_overload, cpr_dd_bins_check (verdict queue never full)

2 Status of the covering tests
==============================

Every covering test named above passes in make test, and the protocol
model cpr_dd_ring runs clean in make model (8,246,177 states). The covering
runs of DD6 and DD7 in the protocol model were also seen to fail on the
deliberate faults of section 15.1 of the specification.
