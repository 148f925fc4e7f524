===========================================================
Campobasso-PR Dedispersion Engine Microarchitecture
===========================================================

1 Overview
==========

The engine is a sink for its input. The ingress checks each header, looks it
up in the tables while the payload streams in, squares and sums the samples
of every channel of the packet, and hands the packet's channel powers to the
bins six cycles after its last beat. The bins judge packets one at a time,
keep the window of open bins, normalize each channel value with its running
mean and gain, and write the values into the store, a ring of 512 bins. Once
every bin that an output reads is closed and clean, the sweep computes the
64 dedispersed sums of that output in one pass over the store and hands them
to the search, which runs the boxcars and the runs and sends records to the
report FIFO.

.. code-block:: text

   s_axis --> cpr_dd_ingress --lookup--> cpr_dd_tables <--access, commands-- cpr_dd_ctrl <-- APB4
                   |                      ^    |    | slopes                    |    |
                   | channel powers gains |    |    +------------+         cfg, |    +--> irq
                   v                      |    | commit state    |      restart |
               cpr_dd_bins ---------------+    v                 v              v
                   | writes, clears      window, skip point  cpr_dd_sweep <-----+
                   +-----> cpr_dd_store <------ reads -------+   | results
                                                                 v
                               m_axis <-- cpr_dd_report <-- cpr_dd_search

The units and their stores are listed below. The latency column gives each
unit's share of the path from a packet's last beat to the records of an
output, in cycles, with every unit idle.

================  ============================================  ===============================  ===========
Unit              Work                                          Store                            Latency
================  ============================================  ===============================  ===========
cpr_dd_ingress    framing, header checks, input stop, lookup    none                             6
                  request, powers, channel sums
cpr_dd_tables     map, gains, slopes, H, commits, swaps,        2 map and 2 gain SRAMs,          (lookup 3)
                  in-flight counts, copy-back, APB access       slopes in flip-flops
cpr_dd_bins       verdict queue, window, normalization, store   mean SRAM, written bits          C + 10 or
                  writes, slot clears, walker, skip point                                        more
cpr_dd_store      32 banks, write priority                      32 SRAM banks                    2 per read
cpr_dd_sweep      due test, skips, delays, adder tree, result   result buffers in flip-flops     520 or more
                  buffers, event queue
cpr_dd_search     history, boxcars, figures, runs, records      history SRAM                     8 d + 12
cpr_dd_report     record FIFO, output register                  FIFO 32 x 128 bits               1
cpr_dd_ctrl       registers, commands, counters, interrupt      none                             none
================  ============================================  ===============================  ===========

An output becomes due once the walker has passed bin t + KLIM. With the
sweep idle, its pass starts a few cycles later and ends about 520 cycles
after that, the search takes its event at once, and the record of trial d
is on m_axis 8 d + 12 cycles after the event is accepted. The record of
trial 63 therefore leaves about 1,050 cycles after the walker passes bin
t + KLIM, against the 2,048 cycles of the specification's latency figure.
A slope swap at the output adds the slope fetch of section 5.3.

Every unit is written for the full build and for the small build of the
proofs, from the top-level parameters CHANNELS, BANKS, TRIALS, RING_BINS,
WIDTHS and KLIM_MAX. GROUPS is CHANNELS / BANKS, 8 at full size. The figures
in this document are those of the full build.

The units talk through the interfaces listed below. Every interface has a
monitor modport for the bound checkers.

==================  ==========================  =============================================
Interface           Between                     Contents
==================  ==========================  =============================================
cpr_dd_lookup_if    ingress, tables             request (index, n), response three cycles
                                                later (result, base, copy, counted), release
                                                of a counted packet that turns out malformed
                                                or stale
cpr_dd_packet_if    ingress, bins               one transfer per packet that passed its
                                                lookup: n, fill flag, base, copy, counted
                                                flag, eight channel powers and saturated
                                                flags
cpr_dd_gain_if      bins, tables                gain read (channel, shadow), entry two
                                                edges later, release of a judged packet
cpr_dd_slope_if     sweep, tables               read of one group of 32 slopes, data two
                                                edges later
cpr_dd_commit_if    tables, bins, sweep         arm, map and slope pending, B, E, EXPECT of
                                                both copies, and from the bins and the sweep
                                                running, tc and the next output
cpr_dd_store_if     bins, sweep, store          one write port (address, bank mask, data),
                                                one read address per bank, read taken, data
cpr_dd_window_if    bins, sweep                 running, origin, tc, cleared, walker reports,
                                                skip request and floor, reader
cpr_dd_result_if    sweep, search               events (pass, skip, restart) with valid and
                                                ready, buffer reads, buffer done
cpr_dd_record_if    search, report              one record per valid cycle
cpr_dd_table_if     control, tables             table operations, commands, restart, status
cpr_dd_mean_if      control, bins               mean read and its answer
==================  ==========================  =============================================

Wide registers load only with a valid beat, request or event, except the
few listed in section 9, and synthesis turns every load enable of 8 bits or
more into a clock gate (make synth-dd). RAMs sit behind the project's
single-port wrapper cpr_ram_sp, whose macro choice is given in section 8.

2 Ingress
=========

cpr_dd_ingress takes one beat in every cycle. s_axis_tready is a register
that is set at the first edge with rst_n high, gated by rst_n at the top,
and lowered by nothing else. A framing state machine gives each beat its
place in the packet, the header is checked from a register one cycle after
it is taken, and the lookup request leaves from a register one cycle later.
Payload beats enter a five-stage power pipeline.

2.1 Header and lookup
---------------------

Cycle t is the cycle after the rising edge t at which a header is taken. The
steps are listed below.

=====  ==================================================================
Cycle  Work
=====  ==================================================================
t      header in the stage register, checksum, version and size checked
       (cpr_dd_header_check), source, group, n and fill flag registered
t + 1  lookup request valid, unless the packet is disabled, the header
       has a tkeep bit low or tlast, or a check failed
t + 2  tables decide the lookup at edge t + 2
t + 4  lookup response valid, taken at edge t + 5
=====  ==================================================================

The earliest last beat of a packet is taken at edge t + 8, so the result is
always known before the packet ends. Each request carries a three-bit tag of
its header, and a response is used only when its tag matches the open
packet. An accepted response whose packet has already ended, or has turned
malformed, is released back to the tables at once. A packet that turns
malformed after an accepted response releases its count in the cycle it
fails. A response whose counted flag is low (section 3.2) is never released.
Releases are registered and reach the tables one edge later.

A packet whose lookup request was made before a restart, or on its edge, is
stale. A stale packet that ends at or after the restart is judged disabled at
its end instead of going on to the bins, and its count is released. A good
packet that ended before the restart but is not yet handed over is dropped at
its hand-over, counted as disabled and released. That disabled count can fall
on the edge of a one-beat disabled packet, and is then carried to the next
cycle.

2.2 Framing and classes
-----------------------

The framing states are listed below.

=======  ====================================================================
State    Behaviour
=======  ====================================================================
HEADER   the next beat is a header, a header with tlast ends the packet at
         once as disabled or malformed
PAYLOAD  payload beat b, tlast or b = P - 1 ends the packet, no tlast on
         b = P - 1 starts DISCARD (TAIL when the packet is disabled), a stop
         starts DISCARD
TAIL     beats up to tlast are taken, and the disabled packet ends at its
         tlast
DISCARD  beats up to tlast are taken and not counted
=======  ====================================================================

A fault flag collects a header check failure, a payload tkeep bit low,
truncation, oversize and a stop. The packet's class is decided at the edge
that ends it: disabled when CONTROL.enable was 0 at its header, then
malformed, then sequence error or unmapped from the lookup result, and
otherwise the packet goes on to the bins. The input stop count is 16 bits. It
counts cycles of an open packet with tvalid low, restarts at every beat, and
stops the packet in a waiting cycle in which the count plus one is at least
INPUT_STOP, with INPUT_STOP not zero, so a limit lowered below the count
already waited stops the packet at its next waiting cycle.

The events packet in, disabled, malformed, sequence error and unmapped are
registered and reach the counters and causes one edge after the edge that
decides them, and a carried disabled count one edge later still.

2.3 Power pipeline and hand-over
--------------------------------

Every payload beat passes the stages below. Stage 0 is the cycle after the
edge at which the beat is taken.

=====  ===================================================  =====================
Stage  Operation                                            Arithmetic
=====  ===================================================  =====================
0      beat in the stage register, tag with channel index
1      I^2 and Q^2 of eight lanes                           sixteen 16 x 16
                                                            squarers
2      four pair sums of four squares                       33-bit adders
3      beat sum                                             35-bit adders
4      channel sum, restarted by the packet's first beat    40-bit adder per
                                                            channel
=====  ===================================================  =====================

A packet's first payload beat is always channel 0, so the eight channel sums
restart from it without a separate clear. After the last beat of a good
packet the sums are shifted by PSHIFT, clipped to 32 bits with the saturated
flag, and registered on the packet interface together with n, the fill flag,
base and copy. The transfer is valid five cycles after the edge of the last
beat, and the bins push it into their verdict queue at edge e + 6 for a last
beat taken at edge e, the fixed 6 cycles of the specification. Transfers are
at least P + 1 cycles apart.

2.4 Reset
---------

Framing state, beat index, fault and disabled flags, wait count, result
state, request, lookup and stale flags, release registers, the pipeline's
valid flags, the hand-over stale flag, the carried disabled count, the
packet transfer valid and the events are reset. Beat data, squares, sums and
packet context are not.

3 Tables
========

cpr_dd_tables holds the map, the gains and the slopes in two copies each,
decides every lookup and runs the commit from its arm to the end of its
copy-back. It is built from the modules below.

======================  ====================================================
Module                  Contents
======================  ====================================================
cpr_dd_tables           lookup pipeline, gain read register, wiring
cpr_dd_tables_commit    H, B, E, commit state, swaps, in-flight counts
cpr_dd_tables_store     map and gain RAMs, clear, EXPECT, map and gain
                        copy-back, APB access
cpr_dd_tables_slopes    slope copies in flip-flops and their copy-back
cpr_table_copy          dirty vector and copy-back scheduler, shared
======================  ====================================================

3.1 State
---------

The control state of the unit is listed below. Every register in the table
is reset.

=======================  ======  ==================================================
Register                 Bits    Meaning
=======================  ======  ==================================================
map_active_q             1       active map and gain copy
slope_active_q           1       active slope copy
map_pending_q            1       map swap of the commit pending
slope_pending_q          1       slope swap of the commit pending
busy_q                   1       commit from arm to done
early_q                  1       last commit completed early
epoch_q                  16      E
highest_q                32      H, with highest_valid_q
boundary_q               32      B of the armed or last commit
arm_q                    1       arm pulse, the cycle after an accepted arm
flight_q                 2 x 8   accepted packets in flight per map copy
held_q                   1       command held until the clear has finished
cleared_q                1       clear after reset finished, with clear_index_q
expect_q                 2 x 11  EXPECT of each map copy
access_state_q           3       APB access: idle, issue, capture, write, done
=======================  ======  ==================================================

3.2 Lookup
----------

A request valid in cycle t + 1 (section 2.1) is decided at edge u = t + 2.
The steps are listed below.

=====  =========================================================================
Edge   Action
=====  =========================================================================
u      sequence error against the registered H, H moved, copy chosen from
       map_pending_q and d(n, B), packet counted in flight on that copy
       unless exempt, map read of that copy issued
u + 1  entry checked at the RAM output (valid, base a multiple of C,
       base + C <= 256), result registered, the count taken back when the
       entry makes the header unmapped
u + 2  response registered, valid in the cycle after u + 2
=====  =========================================================================

A lookup of n with d(n, B) < 0, made while the map swap is pending, the bins
run and bin B - 1 has closed, is exempt. It reads the map as usual, but is
not counted in flight, and its response carries counted low, so neither the
ingress nor the bins release it. Until the clear has finished no lookup is
counted or reads the map, and the result is unmapped unless it is a sequence
error. H still moves. A restart
of the same edge comes after the lookup, so H is unset after it, and a
commit command of the same edge sees the H that the lookup and the restart
leave.

3.3 Commit and swaps
--------------------

A COMMAND write is passed to the tables in its access cycle once the clear
has finished, and is decided at the edge that completes it. During the clear
the control unit holds the access with pready low. The
decision is listed below, on the state before the edge.

=================================  ===========================================
Case                               Outcome
=================================  ===========================================
commit while busy                  refused, pslverr, counted
commit, H unset after the edge     B = N, both swaps at this edge, E + 1
commit, d(N, H) > 0                B = N, map and slope swaps pending
commit otherwise                   B = H + 1, late, both swaps pending
re-base                            restart at this edge, before the commit
=================================  ===========================================

The map and gain copies swap at the first edge at which the bins run, bin
B - 1 has closed (d(tc, B - 1) >= 0) and the in-flight count of the active
copy after this edge's lookups and releases is zero. The slope copies swap
at the first edge at which the bins run and d(next output, B) >= 0, and E
steps there. A restart takes every swap that is still pending at its edge,
and counts one early commit when any of them was not due anyway.

The in-flight count of a copy rises at every counted lookup that takes it,
and falls at the take-back of an unmapped entry, at a release by the
ingress and at a release by the bins, all of which may meet on one edge.
The bins release a taken or fill packet after the gain read of its last
channel, and release a disabled, late or duplicate packet in a later cycle
without a gain read.

The commit is done at the first edge at which both swaps have been taken
and both copy-back schedulers are empty. busy clears and the commit done
event is raised at that edge.

Every accepted commit, an immediate one included, raises the arm pulse of
cpr_dd_commit_if for one cycle, the cycle after the edge of the arm, which is
the first cycle in which the commit's copy can be read.

3.4 Copy-back and table access
------------------------------

Each table has its own dirty vector, marked by APB writes, and its own
scheduler, and the three copy-backs run in parallel once their swap has
been taken. A map entry takes two cycles, because both copies are read
together (the shadow for the valid bit that its EXPECT loses) and the shadow
is written in the next cycle from the active copy's output. A gain entry
takes one cycle, with a hold register for a write that a gain read of the
shadow displaces. A slope entry takes one cycle, since the slopes are
flip-flops. The lookups and the gain reads of the bins have priority on
every RAM, then the copy-back, then APB access.

An APB table operation is held from its request. The ISSUE state waits for
the end of the clear and for a free cycle of the RAM named. Slope operations,
operation 0 and refusals complete in the issue cycle. A map or gain read
captures the RAM output one cycle after its read. A map write reads the
shadow entry first and writes it in the WRITE state, so that EXPECT of that
copy follows the valid bit. Writes and shadow reads are refused while busy. On
table 3 only a read of the active copy is accepted, and the control unit
sends it to the bins as a mean read.

3.5 Clear after reset
---------------------

clear_index_q runs from 0 to 1,023 in the 1,024 cycles after reset and
writes entry k of both map copies and, for k below 256, of both gain copies
and both slope copies. A gain or slope read during the clear returns zero.

4 Bins
======

cpr_dd_bins judges every packet that the ingress hands over, keeps the
window and the counts, and drives the store's write port. It is built from
the modules below.

=================  ======================================================
Module             Contents
=================  ======================================================
cpr_dd_bins        verdict queue, verdicts, window, missing counts
cpr_dd_bins_norm   gain reads, restart marks, means, normalization
cpr_dd_bins_clear  write queues, first-write clears, walker, skip point
=================  ======================================================

4.1 Verdicts
------------

The verdict queue is a cpr_fifo of VERDICT_DEPTH (4) packets. Its head is
loaded into a head register and judged at a later edge, so at most one
verdict is made every two cycles. A verdict waits while the normalizer holds
a packet, while all four entries of the write bookkeeping are in use, and in
the cycle of a restart. With everything idle a packet pushed at edge e + 6
is loaded at e + 7 and judged at e + 8.

At a restart the bins count the packets that were looked up before it: the
head, the queue and a packet pushed at the restart edge. Those packets come
out ahead of every packet of the new time base, and each is judged disabled
without waiting for the normalizer. The verdict of a packet releases its
count only when its counted flag is set.

The verdict applies the checks of the specification in order against the
registered window: disabled, origin when the bins are not running, late,
window push, duplicate on the written bits of bin n, then fill or taken. A
push and the close by EXPECT that follows the packet are formed together
over the eight bins tc + 1 to tc + 8, so the window moves by any distance in
one verdict. Open bin t sits in entry t mod 4 of the count and written-bit
registers, so a close clears one entry and nothing moves.

A push of more than eight bins closes bins that were never open. Their missing
packets are EXPECT each, split at B while the map swap is pending, and are
formed by one 32 x 11 multiplier in two phases after a registered request, so
they reach the missing counter three edges after those of the open bins.
Missing counts leave saturated to 32 bits. A restart clears the window and the
counts and raises the discarded bins event with the number of open bins that
held a packet.

4.2 Normalization
-----------------

A taken packet is normalized one channel per cycle. The mean RAM holds a row
of eight 40-bit means for each group of eight band channels. The row of the
packet is read at its first channel, and the previous row is written back
in the next cycle. A packet on another row therefore starts one cycle after
the previous packet's last channel. The stages of a channel are listed below.
Stage 0 is the cycle of its gain read.

=====  ==================================================  ====================
Stage  Operation                                           Arithmetic
=====  ==================================================  ====================
0      gain read of the bin's copy, restart mark taken
1      wait for the gain entry
2      prime, D = P 2^8 - mu, mu + (D >> MEAN_RATE)        42-bit adders,
                                                           barrel shifter
3      operands D and g
4      two partial products D g[7:0] and D g[15:8]         two 42 x 8
                                                           multipliers
5      product plus 2^(NSHIFT+7), shift by NSHIFT + 8,     59-bit adder, barrel
       clip to 16 bits                                     shifter, compare
=====  ==================================================  ====================

The new mean is written into the working row at the end of stage 2, so the
next channel of the same row reads it. The arm pulse marks every channel
restartable. A mark is taken only by a read from the commit's gains, that is
a shadow read while the map swap is pending or any read after it, so values
of bins before B leave it set. A read in the cycle of the arm pulse already
takes the new mark. The mean restarts when the mark was taken and the
entry's restart bit is set. The row of values leaves with the
packet's last channel at stage 5, C + 4 cycles after the cycle of its first
gain read. A
restart marks every channel in the pipeline stale, so its mean and its row
are dropped. Primed bits are flip-flops, cleared at reset and at a restart.
The saturated event of stage 5 is not masked by the stale mark. A channel
whose stage 2 comes after a restart finds its primed bit clear and primes
with D = 0, so it counts only for a saturated power.
Means are read over APB through the working row when it holds the channel,
because the RAM copy of that row is older.

4.3 Store writes
----------------

The write port serves three requesters, in the order below.

====  ====================================================================
Rank  Requester
====  ====================================================================
1     a packet's row of values, once the zero rows of its bin are written
2     the eight zero rows of a bin's slot, at its first taken or fill
      packet, each after the sweep's reader has passed bin n - W
3     the walker's zero rows for a closed bin that no packet wrote
====  ====================================================================

Each packet that is taken or filled holds one of four bookkeeping entries
from its verdict to its last write. A write is registered, so it reaches the
banks one cycle after it is chosen, and each write takes the read of that
cycle from the sweep.

A packet judged at edge j has its row in the banks at edge j + C + 8. A
packet that opens its bin first writes the eight zero rows at edges j + 3 to
j + 10, so its row reaches the banks at j + 11 at the earliest.

A taken packet that opens its bin costs nine store cycles (GROUPS zero rows
and one row), and every other taken packet one. A packet arrives at least
P + 1 >= 9 cycles after the one before, so the first-write clears and rows
keep pace with the input exactly when every packet opens its bin, and the
walker uses the cycles that are left.

4.4 Walker and skip point
-------------------------

The walker passes the closed bins in order from 'cleared'. A bin whose slot
was written by a packet is already clean and is passed in one cycle once
its packets' writes are in the store. An unwritten bin is cleared row by row
in free write cycles and then passed. Every pass is reported to the sweep
with the bin's incomplete mark, and 'cleared' follows the walker.

A bin older than tc + L - W + 1, with tc taken after the verdict of this
edge, is passed over without a clear, because its slot may already hold an
open bin. The test is made in every cycle, so before every row of a clear.
The walker then forgets the written marks of the slots it leaves and moves
to tc + L - W + 1 at once, requests a skip with that floor, and moves
'cleared' only once the sweep's reader has reached it.

The skip point is one floor register, which only moves forward and is
cleared at a restart. The skip request stands while the reader is behind
the floor. The floor is claimed, in order, by the verdict that opens bin n
(floor n - W + 1, unless a pass-over of the same cycle gives a newer one), a
pass-over (floor tc + L - W + 1), a walker clear of bin b that waits for the
reader (floor b - W + 1), and a first-write clear that waits for the reader.
The claim at the verdict lets the sweep skip while the write port still
serves earlier packets, so a first-write clear does not wait for a round
trip to the sweep when every packet opens its bin.

4.5 Reset and restart
---------------------

The queue pointers, the head flag, running, the counts and written bits of
the open bins, the write queues, the bookkeeping entries, the walker, the
skip floor, the gap sequencer, the stale count, the restart marks and primed
bits, and the events are reset. A restart clears the window, the counts, the
written bits, the write queues, the walker and the skip floor, and drops the
rows in the normalizer. The verdict queue is kept, and the packets in it are
judged disabled (section 4.1).

5 Store and sweep
=================

5.1 Store
---------

cpr_dd_store has 32 banks. Bank b holds channel 32 j + b of the bin in slot
s at row 8 s + j, 4,096 rows of 16 bits. A write names every bank and a mask
and takes all banks for its cycle, so the read of that cycle is refused and
the sweep issues it again. A taken read at edge a has its data in the
output register after edge a + 2 (STORE_LATENCY). Nothing in the store is
reset.

5.2 Due outputs
---------------

The next output is loaded from the origin in the first cycle after the bins
start running, and from then on moves only to next output + 1 at the end of
a pass and to the skip floor at a skip. Output t is due when
d(tc, t) >= KLIM and d(cleared, t + KLIM) > 0. The due test is registered
and is not used in the cycle after the next output moves.

A skip is taken when the skip request is up and d(floor, next output) > 0.
The pass in progress is aborted, its tree and store pipeline are flushed,
the skipped count is d(floor, next output), and a skip event goes to the
search. At a restart the pass is aborted, and the discarded outputs event
carries d(tc, next output) - KLIM + 1 when it is positive.

The incomplete mark of an output is kept in a ring of one bit per slot. When
the walker reports bin b, output b - KLIM is marked incomplete when the
newest incomplete bin reported so far is not older than it.

5.3 Pass
--------

A pass walks the eight groups and in each group the 64 trials, one read per
cycle in which the store takes it. The delay unit (cpr_dd_sweep_delay) keeps
32 running sums of s i + 2^11 with 29 bits, loaded at the start of each group
from s D0 + 2^11 and stepped by s at each trial. The delay is bits 28:12,
clamped at KLIM, and the clamped flag of the trial is the OR over the banks.

The slopes of the next group are fetched while the current one is swept.
The fetch reads 32 slopes, which arrive two edges later, and one shared
multiplier, cut into two 16 x 6 products, forms s D0 + 2^11 for one bank per
cycle, so a fetch is ready under 40 cycles after it starts, within the 64
cycles of a group. During a pass's last group the first group of the next
output is fetched, so back-to-back passes of one epoch do not wait. The
fetch carries the epoch of the output it serves, and a pass waits for a
fetch of its own epoch.

The pipeline of one trial is listed below. Edge a is the edge at which the
trial is issued.

=========  ============================================================
Edge       Step
=========  ============================================================
a          32 read addresses registered, slot (t + k) mod 512, row
           8 slot + group
a + 1      banks read, unless a write takes the store (then again)
a + 2      store output register
a + 3      adder tree levels 1 and 2
a + 4      adder tree levels 3 and 4
a + 5      adder tree level 5 (root)
a + 6      partial sum of the trial written, or in the last group the
           final sum written into the result buffer
=========  ============================================================

The pass ends when the last trial of the last group is written, and the
next pass can start two cycles later. A pass therefore takes 512 issue
cycles, one more for every store write that falls in it, plus about eight
cycles of pipeline and of the gap between passes.

5.4 Result buffers and events
-----------------------------

The sums of a pass go into one of two result buffers of 64 x 24 bits, used
alternately. A pass starts only when the buffer it will fill is free, and
the buffer is handed to the search with the pass event at the pass's end
and is owned by the search until it gives it back. An aborted pass hands
over nothing. Events leave through a queue of 16 entries. A skip behind a
skip is merged into it, a restart behind a restart is dropped, and a skip
between two restarts is removed, which bounds the queue at 12 entries.

5.5 Budget
----------

The budget of the sweep is listed below for 256 channels at full beat rate.

===========================================  ============================================
Item                                         Cycles
===========================================  ============================================
arrival of one bin, P = 32, C = 8            32 packets of 33 cycles, 1,056
arrival of one bin, P = 16, C = 4            64 packets of 17 cycles, 1,088
arrival of one bin, P = 8, C = 2             128 packets of 9 cycles, 1,152
store writes during one bin                  one row a packet and 8 zero rows, 40 to 136
pass of one output                           512 + writes + about 8, 560 to 656
===========================================  ============================================

The sweep keeps up with a margin of at least 1.7 at steady input. A push that
closes many bins at once makes several outputs due together, and they are
swept back to back while the two result buffers hold the search's work.

6 Search and report
===================

6.1 Schedule
------------

cpr_dd_search keeps each trial's 31 sums, history depth, skipped bit and open
run in one row of the history RAM, four words of 220 bits. Word 0 holds the
state and the newest sums. An event takes 65 slots of eight cycles, and
trial s runs through stages 0 to 15 from cycle 8 s, so each slot carries the
first half of one trial and the second half of the one before. The RAM is
read in phases 0 to 3 and written in phases 4 to 6 (the history of this
trial) and 7 (the state word of the trial before), so every word is read
and written once per pass event. The next event is accepted in the last cycle of
the current one.

The stages of a trial are listed below.

=======  ==========================================================
Stage    Operation
=======  ==========================================================
0        result buffer read of the trial, history words read
1        sum registered
4        state word read, history pieces summed
5        six boxcar sums
6 to 9   figures, two widths per round with two multipliers, then
         the best width, the smallest on a tie
10       run update and record
11       record offered to the report
15       state word written back
=======  ==========================================================

THRESH, RUN_MAX and the six scales are sampled when an event is accepted, so
a write applies from the next event. A skip or restart event rewrites only
the state words and clears the depth.

6.2 Budget
----------

An event takes 65 x 8 = 520 cycles, and the search accepts one event every
520 cycles. A pass takes at least 520 cycles from start to start (section
5.3), so back-to-back passes never wait for the search for long, and the
second result buffer holds the sums of the next pass while the search reads
the first. Skip and restart events take the same 520 cycles.

6.3 Report
----------

cpr_dd_report holds records in a cpr_fifo of 32 x 128 bits. A record that
arrives when the FIFO is full is dropped and raises the record drop event,
and one that enters raises the record event. m_axis_tvalid comes from its own
register, loaded with the occupancy after this cycle's push and pop, so it
never depends on m_axis_tready. tdata is the FIFO head, and tlast follows
tvalid. A record offered in stage 11 enters the FIFO at the end of that
cycle and is shown on m_axis in the next.

7 Control
=========

cpr_dd_ctrl is the APB4 slave. Register reads and writes complete in the
access cycle. A COMMAND write completes in its access cycle once the clear
has finished, with pslverr from the commit's refusal, and the restart of a
re-base leaves with the request so that the tables see it first. A table
operation is passed on as a one-cycle request and completes with the done
pulse of the tables or, for a mean read, of the bins. Operation 0 and
operations refused by the control unit itself complete at once after the
clear. CONTROL.enable falling raises restart for one cycle.

The twenty counters are kept in cpr_dd_ctrl_counters. Each adds the event
count of its cycle, saturates at 2^32 - 1 and loads only with an event or a
clear, and a clear wins over an event of the same cycle. The disabled counter
adds the ingress's and the bins' disabled events, which may come in one cycle.
Events of the ingress, the bins and the sweep are registered and reach the
counters and causes one edge or more after the event. The tables and the
report drive their events in the cycle before the event's edge, where they are
counted. Causes are sticky. A cause set in the cycle of its W1C stays set, and
irq is registered from the next causes and enables and gated by rst_n.

8 Memories
==========

With CPR_SRAM_MACROS defined, cpr_ram_sp builds every array over 4,096 bits
from IHP SG13G2 single-port macros of MACRO_DEPTH words, 1,024 by default,
256, or 4,096 for a width of 16 bits. The instances of the engine and their
macros are listed below. Paths are relative to cpr_dd_top.

=======================================  ================  =====================================  =====
Instance                                 Array             Macro                                  Count
=======================================  ================  =====================================  =====
u_store.g_bank[0..31].u_ram              4,096 x 16        RM_IHPSG13_1P_4096x16_c3_bm_bist       32
u_tables.u_store.g_copy[0..1].u_map      1,024 x 9         RM_IHPSG13_1P_1024x16_c2_bm_bist       2
u_tables.u_store.g_copy[0..1].u_gain     256 x 17          RM_IHPSG13_1P_256x32_c2_bm_bist        2
u_bins.u_norm.u_means                    32 x 320          RM_IHPSG13_1P_256x64_c2_bm_bist        5
u_search.u_history                       256 x 220         RM_IHPSG13_1P_256x64_c2_bm_bist        4
=======================================  ================  =====================================  =====

The mean RAM uses 32 of the 256 words of its macros. The arrays below are
kept in flip-flops.

=======================================  ============  =====================================
Array                                    Bits          Unit
=======================================  ============  =====================================
slope copies                             2 x 256 x 16  cpr_dd_tables_slopes
written bits and counts of open bins     4 x 267       cpr_dd_bins
slot written and incomplete marks        2 x 512       cpr_dd_bins_clear
output incomplete ring                   512           cpr_dd_sweep
partial sums                             64 x 24       cpr_dd_sweep_tree
result buffers                           2 x 64 x 24   cpr_dd_sweep_results
event queue                              16 x 67       cpr_dd_sweep_results
verdict queue                            4 x 306       cpr_dd_bins
record FIFO                              32 x 128      cpr_dd_report
=======================================  ============  =====================================

9 Register enables and reset
============================

Pipeline and data registers load only with their valid flag, request or
event, and are not reset. The registers below load in every cycle, because
their inputs change only with a verdict or a valid stage.

======================================================  ======  ==============================
Registers                                               Bits    Unit
======================================================  ======  ==============================
gap length, distance from B, B and EXPECT of both       119     cpr_dd_bins
copies
D, g, partial products, product, NSHIFT                 222     cpr_dd_bins_norm
tags of the store pipeline                              16      cpr_dd_sweep
lookup tags                                             9       cpr_dd_ingress
======================================================  ======  ==============================

Control state is reset in every unit: framing and pipeline valid flags,
commit state, H, B, E, in-flight counts, clear indices, window, write
queues, walker, next output, pass state, event queue pointers, search
sequencing, FIFO pointers, registers, counters and causes. The store, the
mean RAM and the result buffers are not cleared. The store needs no clear,
because a slot is written or cleared before any output reads it, and a mean
is read only after its primed bit is set. The search clears its history RAM
in the 256 cycles after reset and takes no event before. s_axis_tready,
m_axis_tvalid, pready, pslverr, prdata and irq are gated by rst_n at the top.

10 Checkers
===========

The bound checkers state the properties below as concurrent assertions,
among others. A shared checker on every cpr_fifo asserts no overflow, no
underflow and an occupancy that matches its valid flag.

=====================  =======================================================
Checker                Properties
=====================  =======================================================
cpr_dd_top_check       outputs quiet in reset, tready high from the first edge
                       out of reset, record held until taken, tlast with
                       every record, APB rules, registers and commands
                       after the clear without wait states, refused strobes
                       answered at once, irq equal to the enabled causes
cpr_dd_ingress_check   tready rule, a stop exactly when a wait count kept
                       from the pins reaches INPUT_STOP, the open packet
                       tracked, no header in a stopped tail, requests only
                       from a checked header, response exactly three cycles
                       after the request, result known before a good end,
                       one release source per cycle, counted only with an
                       accepted result, in-flight counts per copy within 0
                       and 2, transfers at least P + 1 apart unless a
                       restart drops one, one class per cycle, the carried
                       disabled count bounded, every header closed once
cpr_dd_tables_check    lookup latency, clear length and no count during the
                       clear, H moved only by a lookup or a restart, never
                       by a sequence error and only forward, H unset after a
                       restart, the read, counted and exempt rules of a
                       lookup and the counted flag of its response,
                       in-flight counts without underflow or overflow,
                       pending swaps only while busy, arm only
                       when free, immediate commits swap both, each swap
                       exactly at the first edge its conditions hold, a
                       restart takes every pending swap and an early commit
                       only with a restart, copies and E change only at a
                       swap, the arm pulse exactly one cycle after every
                       arm, B only at an arm, copy-back only after its
                       swap, lookups read the active map during the
                       copy-back, the copy-back yields to gain reads, done
                       only when idle and ending the commit, EXPECT range,
                       one command and one operation at a time, no table
                       write while busy
cpr_dd_bins_check      verdict queue never full at a push, room in both
                       write queues, an entry for every queued row, one
                       verdict kind per cycle, no verdict at a restart,
                       packets looked up before a restart ahead of the new
                       time base, judged disabled and leaving the window
                       alone, running falls at a restart, tc only advances,
                       cleared behind tc, the walker reports closed bins in
                       order, skip floor ahead of the reader and only
                       advancing, no walker clear of a bin older than
                       tc + L - W + 1, no slot cleared before its last
                       reader is done, one writer per cycle, registered
                       writes, release after the last gain read
cpr_dd_store_check     a write refuses the read of its cycle and a lone read
                       is taken, known addresses, read data moves only
                       STORE_LATENCY edges after a taken read
cpr_dd_sweep_check     a pass only on a due output and only with a free
                       buffer, buffer ownership kept from hand-overs and
                       done pulses, hand-over only at the end of an open
                       pass, next output loaded once from the origin and
                       moved only by a pass or a skip, reader 0 while not
                       running, one fetch at a time, every group of a pass
                       with the slopes of its epoch, a refused read waits
                       unchanged, every bank reads within t to t + KLIM,
                       event queue within 16 entries, clamped count within
                       TRIALS
cpr_dd_search_check    no events of its own, ready only after the history
                       clear, buffer reads only while held and in trial
                       order, done after the last read and within its time,
                       every history word written back once after each read,
                       records charged to their event, at most one record
                       per trial and event in ascending order, every trial
                       recorded at the minimum threshold with RUN_MAX 1,
                       reserved bits zero, flag rules of pass, skip and
                       restart records, run length and peak rules
cpr_dd_report_check    no overflow or underflow, tvalid equal to the FIFO's
                       valid, record or drop for every record offered, drop
                       only when full, records leave in order and unchanged,
                       output held until taken, tlast with tvalid
cpr_dd_ctrl_check      APB slave and master rules, no wait state for
                       registers, commands wait for the clear, command
                       without bit 0 at once, quiet unlisted addresses, one
                       request per command and operation, restart only from
                       a re-base or a falling enable and one cycle long,
                       locked settings stable while enabled, KLIM, JUMP,
                       RUN_MAX and layout in range, counters only rise
                       unless cleared, causes set by events and cleared only
                       by writes, irq follows the causes
=====================  =======================================================

11 Timing
=========

The engine meets 64 MHz at the slow corner by the synthesis estimate (make
synth-dd), with 0.20 ns to spare, and its latest path runs from the
ingress's sequence register through the table operation to pslverr.
Synthesis trades spare time for area, so several paths end close to the
clock. They are listed below with the pipelining that would free them
without a change at the ports, other than one more APB wait state of a
table operation. None of these is applied.

=====================  ============================================  ==================================================
Unit                   Path                                          Pipelining
=====================  ============================================  ==================================================
tables, control        table operation to pready and pslverr         op_done, op_error and read data registered one
                                                                     cycle after the grant
bins, normalization    rounding shift to the product register        the rounding constant registered in the stage
                                                                     that loads the shift
bins, verdicts         queue head to the missing-packet sum          push size, offset, EXPECT and count registered,
                                                                     summed one cycle later
bins, verdicts         queue head to the newest closed bin           distance and offset computed in the stage that
                                                                     loads the head
bins, window push      phase select to the missing-packet product    the 32 x 11 multiplier's operands registered
ingress                channel tag to the channel sum                the channel decode moved into the pair-stage tag
=====================  ============================================  ==================================================

The partial sums of the sweep are read one stage ahead of their adder, and
the event queue keeps its tail and write slot in registers, so neither is
near the clock. The write net of a result buffer drives 192 register inputs
and is left to layout to buffer.

12 Departures from the specification
======================================

The RTL follows the Campobasso-PR Dedispersion Engine Interface
Specification in every point that this document describes.

The fixes of DD7 to DD12 of the Campobasso-PR Dedispersion Engine Design
Review are built. Their covering tests are listed there.
