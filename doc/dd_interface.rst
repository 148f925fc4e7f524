==============================================================
Campobasso-PR Dedispersion Engine Interface Specification
==============================================================

1 Overview
==========

The dedispersion engine (cpr_dd_top) searches the channelized voltages of one
beam for dispersed radio transients. It takes packets in the router's format
on one 256-bit AXI4-Stream input, detects their power into a filterbank of 256
channels by time slices, dedisperses the filterbank for 64 trial dispersion
measures, filters each trial's time series with boxcars of 1 to 32 slices and
sends every event above a programmed threshold as a 128-bit candidate record
on one AXI4-Stream output. The engine is a sink for the data. It never holds
its input back, and a stalled candidate port never stops the search.

Three tables steer the engine: a context map that places each packet in the
band, per-channel gains, and per-channel dispersion slopes. Each is held as an
active and a shadow copy. Software writes the shadow copies over APB4 and
commits them at a sequence boundary while data flows, as it does for the
router and the weighting engine. Every time bin is filled by one epoch of the
map and gains, and every output is dedispersed by one epoch of the slopes.

The engine runs on one clock of 64 MHz with one synchronous active-low reset.
It is usable alone and needs no RTL of the other blocks.

1.1 Terms
---------

The symbols below are used throughout.

======  ====================================================================
Symbol  Meaning
======  ====================================================================
P       payload beats per packet, 8, 16 or 32 from RUN.size, P = 2^p
A, C    inputs and channels per packet, A = 2^a and C = 2^c from LAYOUT
T       time samples per channel and input, T = 8P / (A C)
n       sequence number of a packet (header bytes 4 to 7), one time slice
t       a time bin or an output, named by its sequence number
H       highest sequence among looked-up headers, unset after reset
tc      newest closed bin
L       open bins, 4
W       bins of the filterbank ring, 512
O       origin, the first bin of a run
B       boundary of the armed or last commit
E       epoch of the active slopes, 16 bits
J       jump limit, register JUMP
K       back limit, 4,096 slices, fixed
KLIM    largest delay in bins, register KLIM, at most 480
D0      first trial index, register D0
======  ====================================================================

Sequence comparisons use serial-number arithmetic modulo 2^32. The serial
difference d(a, b) is a - b taken as a signed 32-bit value, and a is ahead of
b when d(a, b) > 0. Sums such as t + KLIM are taken modulo 2^32.

The engine is built at the size above. A small build for proofs has 16
channels in banks of 8, 4 trials, a ring of 16 bins, widths 1, 2 and 4 and a
largest KLIM of 8. Its rules are those of this document with the sizes
replaced.

2 Invariants
============

1. Every input packet is counted exactly once, as taken or as one of
   malformed, unmapped, sequence error, late, duplicate, fill or disabled
   (section 11).
2. Every bin t is filled by one copy of the map and gains, and every output
   t is swept by one copy of the slopes. A commit with boundary B applies to
   the bins and outputs at or after B and to none before it.
3. Bins close in order, each exactly once. Outputs are finished or skipped
   in order, each exactly once, from the origin on.
4. No output reads a slot of the ring while the slot holds another bin, and
   no slot is cleared while an output still needs its bin.
5. The records are a function of the input bytes, the tables, the registers,
   the set of skipped outputs and the points at which the time base restarts,
   as given in sections 6 to 10, with no other rounding.

3 Ports
=======

3.1 Clock and reset
-------------------

The clock and reset ports are listed below.

======  =========  ==================================================
Port    Direction  Meaning
======  =========  ==================================================
clk     in         64 MHz clock, every register on its rising edge
rst_n   in         synchronous reset, active low
======  =========  ==================================================

3.2 Packet input
----------------

The input is an AXI4-Stream slave of 256 bits. Byte i of a beat is
tdata[8i+7:8i].

===============  =========  =====  ========================================
Port             Direction  Width  Meaning
===============  =========  =====  ========================================
s_axis_tvalid    in         1      beat valid
s_axis_tready    out        1      beat taken when tvalid and tready are high
s_axis_tdata     in         256    beat
s_axis_tkeep     in         32     byte valid
s_axis_tlast     in         1      last beat of the packet
===============  =========  =====  ========================================

s_axis_tready is a register output. It is high in every cycle after the first
edge at which rst_n is high, and it is low while rst_n is low. No state of the
engine lowers it.

3.3 Candidate output
--------------------

The candidate output is an AXI4-Stream master of 128 bits that carries one
record per transfer.

===============  =========  =====  ========================================
Port             Direction  Width  Meaning
===============  =========  =====  ========================================
m_axis_tvalid    out        1      record valid
m_axis_tready    in         1      record taken when tvalid and tready are high
m_axis_tdata     out        128    record (section 10.3)
m_axis_tlast     out        1      high with every record
===============  =========  =====  ========================================

m_axis_tvalid is a register output and never depends on m_axis_tready. Once
tvalid is high it stays high with the record unchanged until the record is
taken.

3.4 APB4 slave
--------------

The register port is an APB4 slave with a 12-bit byte address.

========  =========  =====  ============================================
Port      Direction  Width  Meaning
========  =========  =====  ============================================
psel      in         1      select
penable   in         1      access phase
pwrite    in         1      write
paddr     in         12     byte address, bits 1:0 ignored
pwdata    in         32     write data
pstrb     in         4      write strobes
pprot     in         3      ignored
pready    out        1      access complete
prdata    out        32     read data
pslverr   out        1      access refused
========  =========  =====  ============================================

Register accesses complete without wait states. Table operations, and
commands and table operations before the clear after reset has finished,
take wait states (section 12.3). A write changes its register at the edge at
which it completes, and a read returns the registers as they stood before
that edge.

3.5 Interrupt
-------------

The interrupt is one level output.

======  =========  ==================================================
Port    Direction  Meaning
======  =========  ==================================================
irq     out        OR over IRQ_STATUS AND IRQ_ENABLE, from a register
                   (section 11.2)
======  =========  ==================================================

4 Packet format
===============

4.1 Header
----------

Every packet starts with one 32-byte header beat in the router's format.
Multi-byte fields are big-endian. The fields that the engine reads are listed
below. Every other byte is ignored but covered by the checksum.

========  ========  ==================  =====================================
Byte      Bits      Field               Use
========  ========  ==================  =====================================
0         7:0       version             must equal RUN.version
1         3:0       source              map index bits 9:6
2         5:0       group               map index bits 5:0
3         1:0       size code           must equal RUN.size, code 3 invalid
4 to 7    31:0      sequence n          time bin of the packet
8         0         fill flag           the packet is a fill
10, 11    15:0      checksum            checked
========  ========  ==================  =====================================

The size code selects P: code 0 gives 8 payload beats (256 bytes), code 1
gives 16 and code 2 gives 32.

4.2 Checksum
------------

The 32 header bytes form 16 big-endian words, word i being byte 2i shifted
left by 8 OR byte 2i+1. The ones'-complement sum of the 16 words, checksum
included, must be 0xFFFF.

4.3 Samples and layout
----------------------

A payload beat carries eight complex samples. Lane l (0 to 7) is
tdata[32l+31:32l]. Its in-phase part I is tdata[32l+15:32l] and its
quadrature part Q is tdata[32l+31:32l+16], both 16-bit two's complement.

A payload holds A inputs by C channels by T time samples, time fastest, so
8P = A C T. Payload beat b (0-based after the header) carries eight
consecutive samples of input index b >> (p - a) and channel index
(b >> (p - a - c)) mod C. The inputs are the polarisations of a beam, or
several antennas, which the engine sums incoherently. The layout must meet
T >= 8 and A T >= 32, which is a + c <= p and c <= p - 2, so a packet carries
at most 8 channels and a beat never mixes two channels.

5 Input classes
===============

5.1 Framing
-----------

An input packet is one header beat followed by P payload beats, the last
with tlast. The first beat after reset and the first beat after every tlast
is a header. A packet that breaks this rule is malformed in one of the ways
below, and its beats are taken and discarded up to and including its tlast.

- Header fault: the checksum rule, the version or the size code fails, a
  tkeep bit of the header is low, or the header has tlast.
- Truncated: tlast comes before payload beat P - 1.
- Oversized: payload beat P - 1 has no tlast. The beats after it are
  discarded up to and including the next tlast.
- Partial tkeep: a payload beat has a tkeep bit low.
- Stopped: the input stops in mid-packet (section 5.3).

5.2 Classes and their order
---------------------------

Each input packet takes exactly one class. The checks are made in the order
of the table below, and the first that applies decides the class.

==  ================  ===========================================  ===================
#   Class             Condition                                    Decided
==  ================  ===========================================  ===================
1   disabled          header taken while CONTROL.enable = 0        at its last beat
2   malformed         any fault of section 5.1                     when the fault is
                                                                   known
3   sequence error    lookup result (section 7.2)                  at its last beat
4   unmapped          lookup result (section 7.2)                  at its last beat
5   disabled          CONTROL.enable = 0 at the verdict            at the verdict
6   late              section 8.1                                  at the verdict
7   duplicate         section 8.1                                  at the verdict
8   fill              fill flag set                                at the verdict
9   taken             none of the above                            at the verdict
==  ================  ===========================================  ===================

A disabled packet at its header is neither checked nor looked up. Every
other packet whose header passes its checks is looked up (section 7.2). The
class of a malformed packet is decided at the edge that ends it. That is
payload beat P - 1 for an oversized packet, even when its header or a
payload tkeep bit was already at fault, the stop for a stopped packet, and
its tlast for any other malformed packet. Section 11.1 gives the edge at
which each class is counted.

A packet that passes classes 1 to 4 enters the verdict queue of the bins at
the 6th edge after the edge that takes its last beat and, when the queue is
empty, is judged at the 8th (section 8.1). This holds for every size, layout
and fill flag. A packet that finds others in the queue is judged at least 2
edges after the packet ahead of it, and its verdict edge is not otherwise
specified. Its verdict decides its class.

A restart (section 8.5) at edge R ends the old time base. A packet whose
header was taken at edge R - 2 or earlier was looked up in the old time
base, and when its verdict would fall at edge R or later it is counted as
disabled, whether it is still in the ingress or already in the verdict queue
at the restart. A packet whose header was taken at edge R - 1 or later is
looked up in the new time base.

5.3 Stopped input
-----------------

A packet is open from the edge at which its header is taken without tlast
until the edge at which its tlast or its payload beat P - 1 is taken. An open
packet waits in every cycle in which s_axis_tvalid is low. Its wait count
restarts at every beat taken.

When the wait count reaches INPUT_STOP, the packet is stopped at the end of
that waiting cycle. It is counted as malformed, unless it was disabled at its
header, in which case it is counted as disabled. The rest of the stopped
packet, when it comes, is taken and discarded up to and including its next
tlast. Those beats are not headers and are not counted. A reset forgets a
stopped packet, so a tail that comes after a reset is taken as a new packet
whose first beat is a header.

INPUT_STOP = 0 turns the limit off. A write of INPUT_STOP takes effect at the
edge after it completes and does not restart the count of an open packet. If
the count already equals or exceeds the new limit, the packet is stopped at
the end of its next waiting cycle. The count saturates at 65,535.

6 Detection
===========

Each lane of a payload beat gives the power p = I^2 + Q^2, an unsigned 32-bit
value of at most 2^31. For each channel index of the packet, the powers of
every sample of that channel, over all A inputs and T times, are summed
exactly in 40 bits. The channel's power is

  P_ch = min(sum >> PSHIFT, 2^32 - 1)

with a floor shift. A power that is clipped to 2^32 - 1 is saturated
(section 11). The packet's channels are the band channels base + ch for
ch = 0 to C - 1, where base comes from its map entry.

7 Tables, lookup and commits
============================

7.1 Tables
----------

The engine holds the three tables below, each as an active and a shadow
copy.

=======  ========  =========================================================
Table    Entries   Entry
=======  ========  =========================================================
map      1,024     valid, base (first band channel of the packet, 8 bits)
gain     256       gain g (16 bits unsigned), restart bit
slope    256       slope s (16 bits unsigned, 12 fraction bits, bins per
                   trial index)
=======  ========  =========================================================

APB writes go to the shadow copies and mark their entries as written since
the previous commit. After reset both copies of every table are cleared (map
entries invalid, gains, restart bits and slopes 0) before STATUS.cleared
rises, which takes about 1,024 cycles. EXPECT of a map copy is the number of
its valid entries, 0 to 1,024. A valid entry that is not aligned or lies past
the band still counts in EXPECT, so software must not write one.

7.2 Lookup
----------

The lookup of header n is made in the order below.

1. When H is set and d(n, H) > J or d(n, H) < -K, the header is a sequence
   error, and H does not move.
2. Otherwise H becomes n when H is unset or d(n, H) > 0.
3. The map copy is the shadow while the map swap of an armed commit is
   pending and d(n, B) >= 0, and the active copy otherwise.
4. The header is unmapped when its entry {source, group} is invalid, when
   base is not a multiple of C, when base + C > 256, or when the clear after
   reset has not finished.
5. Otherwise the lookup is accepted. The packet takes its base and is in
   flight on its copy until the bins have judged it or it turns out
   malformed. A lookup of n with d(n, B) < 0 made while the map swap is
   pending and bin B - 1 has already closed is not counted in flight,
   because that packet can only be late, so a source that lags the others
   never holds the swap.

So one corrupted sequence number can move neither H nor a commit boundary.

7.3 Commit
----------

A commit is started by writing COMMAND with bit 0 set, and N is COMMIT_SEQ.
A commit command is refused while a commit is in progress, from its arm until
its done. A refused command completes with pslverr, is counted, sets the
refused cause and STATUS.refused, and changes nothing else. An accepted
command clears STATUS.refused and arms as the table below gives.

=======================  ===============  ================================
Condition                B                Effect
=======================  ===============  ================================
H unset                  N                both swaps at once (section 7.4)
d(N, H) > 0              N                none
otherwise                H + 1            late commit, counted
=======================  ===============  ================================

A late commit sets the late commit cause and STATUS.late, which an accepted
commit that is not late clears. While the map swap is pending, bins t with
d(t, B) >= 0 are mapped, normalized and counted with the shadow map and
gains. While the slope swap is pending, outputs t with d(t, B) >= 0 are swept
with the shadow slopes and carry the epoch E + 1. The copy is chosen at every
read, so a bin or an output that straddles a swap still uses one copy.

7.4 Swaps, copy-back and completion
-----------------------------------

The map and gain copies swap at the first edge at which the bins are running
(section 8.1), bin B - 1 has closed (d(tc, B - 1) >= 0) and no accepted
packet of the active map copy is in flight. The slope copies swap at the
first edge at which the bins are running and output B - 1 is finished or
skipped (d(next output, B) >= 0). E steps to E + 1 at the slope swap.

After each swap, the entries written since the previous commit are copied
from the new active copy into the new shadow copy, in cycles that the
lookups, the gain reads and the slope reads leave free. The copy-back ends
within 64 + 4 (Dm + Dg + Ds) cycles of the later swap, where Dm, Dg and Ds
are the numbers of written map, gain and slope entries. The commit is then
done. STATUS.busy clears and the commit done cause is set at the same edge.

A commit while H is unset has no reader of the old copies, so both swaps are
taken at the edge of its arm and E steps at once.

A restart (section 8.5) while a swap is still pending takes every pending
swap at its edge, since no reader of an old copy is left. E steps when the
slope swap was pending. The commit is counted as completed early and sets
STATUS.early, which an accepted commit command clears, and it then finishes
its copy-back. A restart of a commit whose swaps were both taken changes
nothing in it. So a commit never waits on a time base that has gone.

A commit takes at least KLIM + L slices under steady input, because its
slope swap waits for output B - 1, which is due once bin B - 1 + KLIM has
closed.

7.5 Outcomes where requests meet
--------------------------------

The table below gives the outcome where requests meet on one resource or
edge. A count or a cause in the table falls at the edge that section 11.1
gives.

=====================================================  =========================================
Case                                                   Outcome
=====================================================  =========================================
commit command and lookup on one edge                  lookup first, the arm sees its H
commit command within 4 cycles after a header          either order: the header is looked up
                                                       by the fourth edge after it is taken
table write or shadow read during a commit             pslverr, nothing written
commit command while a commit is in progress           refused
restart on the edge of a swap                          that swap taken, the other pending swap
                                                       taken early
restart and commit command on one edge                 restart first, so H is unset and the
                                                       commit swaps at once
two in-flight releases and a lookup on one edge        all three taken into the in-flight count
                                                       at that edge
active read during a copy-back                         completes after wait states
packet ahead of the window while a slot is cleared     the verdict is not delayed, and the clear
                                                       of its slot waits for the skip point
                                                       (section 8.4)
skip decided in a pass's last group                    the pass is aborted and hands over
                                                       nothing
count and clear of its counter on one edge             counter reads 0, the count is lost
cause set and W1C of it on one edge                    cause stays set
THRESH, RUN_MAX or SCALE write during a search         applies from the next pass or event
=====================================================  =========================================

8 Bins
======

8.1 Window and verdicts
-----------------------

A time bin holds the power of every channel for one sequence number. The bins
are not running after reset and after every restart. While running, tc is the
newest closed bin and the bins tc + 1 to tc + L are open. Each open bin has a
count of packets and a written bit per channel.

Packets are judged one at a time in arrival order, through a verdict queue of
4 packets, in the order of checks below.

1. When CONTROL.enable is 0, the packet is disabled.
2. When the bins are not running, the packet sets the origin O = n, tc
   becomes n - 1, and the bins run.
3. When d(n, tc) <= 0, the packet is late.
4. When d(n, tc) > L, the window is pushed first: bins tc + 1 to n - L close
   in order by the rule of section 8.2, and tc becomes n - L. A push over any
   distance is one step, and bins that were never open close with a count of
   0.
5. When any of the packet's channels is already written in bin n, the packet
   is a duplicate.
6. When the fill flag is set, the packet's channels are marked written, their
   values stay 0, the count of bin n rises by one and the packet is a fill.
7. Otherwise each channel value is normalized (section 8.3) and written to
   the store, the channels are marked written, the count of bin n rises by
   one and the packet is taken.

After a fill or a taken packet, the oldest open bin closes while its count
has reached its EXPECT and is at least 1, and this repeats for the next.

8.2 Closing
-----------

EXPECT of bin t is that of the shadow map while the map swap is pending and
d(t, B) >= 0, and that of the active map otherwise. When bin t closes,
max(EXPECT - count, 0) packets are counted as missing, and the bin is
incomplete when its count is below EXPECT. A bin's channels that no packet
wrote read as 0.

8.3 Normalization
-----------------

Each channel c keeps a running mean mu, an unsigned 40-bit value in units of
2^-8 of a power, and a primed bit. A channel value P of bin t is normalized
with the gain entry (g, r) of the copy of bin t in the steps below.

1. When the channel is not primed, or restarts (below), mu = P * 2^8 and the
   channel is primed.
2. D = P * 2^8 - mu, a signed 42-bit value.
3. x = sat16((D g + 2^(NSHIFT + 7)) >> (NSHIFT + 8)), with an arithmetic
   shift, so the result is rounded half up. sat16 clips to -32,768 and
   32,767.
4. mu = mu + (D >> MEAN_RATE), with an arithmetic shift.

Every primed bit clears at reset and at a restart. At every commit arm every
channel becomes restartable. The first value of a channel normalized with the
gains of that commit, in a bin t with d(t, B) >= 0 while the map swap is
pending or in any bin after it, makes the channel not restartable, and
restarts its mean when its restart bit is set. No channel is restartable
after reset. A gain of 0 gives x = 0, and the mean still moves. A fill
touches no mean. A value whose power was saturated (section 6) or whose x was
clipped is counted once as saturated. A restart can end the normalization of
a taken packet before its last channel (section 8.5).

8.4 Store and slot clears
-------------------------

The store is a ring of W = 512 bins. Bin t lies in slot t mod 512, and every
channel of a slot holds one 16-bit value x. The first taken or fill packet of
a bin clears the bin's slot before its own values are written. A bin that
closes with no packet is cleared after its close, in cycles that packet
writes leave free. Closed bins are cleared in order. A closed bin older than
tc + L - W + 1 is passed over and not cleared, because its slot can already
hold an open bin, and the check is made again before every row of a clear.
The outputs that would read a bin that was passed over are skipped first
(section 9.3).

Before the slot of bin n is cleared, every output t with d(n - W, t) >= 0
must be finished or skipped, because those outputs are the last readers of
bin n - W in the same slot. The engine skips them (section 9.3) and the
clear waits until they are. So no slot is read before it is written, and a
reset needs no clear of the store.

8.5 Restart
-----------

A re-base command (COMMAND bit 1) and a falling CONTROL.enable restart the
time base at the edge at which they take effect. The open bins are discarded
and each open bin with at least one packet is counted as a discarded bin, and
no packet of them is counted as missing. The bins stop running, H becomes
unset, every primed bit clears, and due outputs are discarded (section 9.3).
The runs of the search end with records (section 10.2). Packets judged after
the restart belong to the new time base, and the next packet taken sets the
origin. While CONTROL.enable is 0 every packet is disabled.

The channels of a taken packet are normalized one per edge in the order
ch = 0 to C - 1, channel ch at edge 4 + ch after the verdict. A restart at
one of the C + 2 edges after the verdict therefore ends the packet's
normalization. The channels normalized at the restart edge or before it are
counted as usual. Every later channel finds its primed bit clear and leaves
it clear, so its x is not clipped, and it is counted as saturated only when
its power was saturated. The restart discards the packet's bin and every
mean, so nothing else differs.

9 Dedispersion
==============

9.1 Due outputs
---------------

The next output starts at the origin when the bins start running and only
advances, by one when an output is finished and to the skip floor when
outputs are skipped. Output t is due when the bins are running,
d(tc, t) >= KLIM, and every bin t to t + KLIM has been cleared or written.
Outputs are computed in order, one pass each. Nothing is compared with the
origin after the start, because serial comparisons fail once a run passes
2^31 slices.

9.2 Delays and sums
-------------------

Trial d (0 to 63) has trial index i = D0 + d. Channel c of trial d is delayed
by

  k(d, c) = min((s_c i + 2^11) >> 12, KLIM)

bins, so the delay is rounded half up and clamped at KLIM. The dedispersed sum
of output t is

  S[d][t] = sum over c = 0 to 255 of x[c][t + k(d, c)]

as a signed 24-bit value, which is exact. Trial d of output t is clamped when
(s_c i + 2^11) >> 12 > KLIM for any channel c. Each clamped trial of a
finished output is counted once and sets the clamp cause. Output t is
incomplete when any of the bins t to t + KLIM closed incomplete.

A pass reads the channels in eight groups of 32, one trial per cycle, so it
takes 512 cycles plus one cycle for every store write that falls in it, plus
a pipeline of at most 32 cycles. A bin of 256 channels takes at least 1,056
cycles to arrive at full beat rate, so the sweep keeps up with a margin of
about two.

9.3 Skips and restart
---------------------

When the bins need the slot of bin n and the sweep has not finished every
output up to n - W, every output from the next output up to n - W is
skipped. When closed bins are passed over (section 8.4), every output up to
the last bin passed over is skipped in the same way. A pass in progress on
a skipped output is aborted and hands over nothing. Each skipped output is
counted and sets the skip cause. The search ends the runs that a skip cuts
(section 10.2).

At a restart the pass in progress is aborted, and every output from the
next output t with d(tc, t) >= KLIM, the aborted one included, is counted as
a discarded output, whether or not the walker has cleared its bins yet.
Outputs finished before the restart are still searched.

Which outputs are skipped depends on how far the sweep lags the window, so it
depends on timing. An output can be skipped only when a bin W or more bins
after it has been opened or has closed, and at full beat rate with a steady
time base no output is skipped.

9.4 Hand-over
-------------

The sums of a finished pass go to one of two result buffers, used
alternately, and a buffer is handed to the search only when its pass ends. So
the next pass never overwrites sums that the search still reads.

10 Search and records
=====================

10.1 Boxcars and figures
------------------------

Each trial keeps its last 31 sums h_1 to h_31, newest first, a history depth
D from 0 to 31, a run and a sticky skipped bit. For output t and trial d the
search forms, for w = 1, 2, 4, 8, 16 and 32, the boxcar sum

  B_w = S[d][t] + h_1 + ... + h_(w-1)

and the figure F_w = sat16((B_w K_w) >> 16), with an arithmetic shift, where
K_w is the SCALE register of width w. Width w is searched when D >= w - 1.
The best width is the searched width with the largest figure, the smallest on
a tie. The output is a hit when its best figure is at least THRESH, both
signed. The history then shifts in S[d][t], and D rises by one up to 31.

10.2 Runs
---------

A run of hits in one trial yields one record. At a hit with no run, a run
starts with length 1 and this output as its peak. At a hit in a run, the
length rises by one, and the output becomes the peak when its best figure is
greater than the peak's, so the first of equal figures stays the peak. A
record is made:

- at the first output of the trial that is not a hit, which ends the run,
- at the output at which the length reaches or passes RUN_MAX, flagged
  run_max, which ends the run (RUN_MAX may have been lowered during the
  run),
- at a skip, for every trial with a run, flagged cut_skip and skipped,
- at a restart, for every trial with a run, flagged cut_rebase.

A skip sets the skipped bit of every trial without a run and clears the
history depth of every trial. A restart clears every depth and skipped bit
after the records it makes. THRESH at -32,768 with RUN_MAX = 1 gives one
record for every output and trial, which tests and commissioning use.

10.3 Record format
------------------

A record is one 128-bit transfer. Its fields are listed below, with bit 0 in
m_axis_tdata[0]. Reserved bits are 0.

=========  ==============  ===================================================
Bits       Field           Meaning
=========  ==============  ===================================================
31:0       output          peak output t
47:32      figure          best figure of the peak, signed
79:48      boxcar          B_w of the peak's best width, signed
95:80      epoch           slope epoch of the peak output
103:96     length          outputs in the run when the record was made
109:104    trial           trial d
114:112    width           log2 of the peak's best width
120        clamped         the peak's trial was clamped
121        incomplete      the peak output was incomplete
122        skipped         outputs of this trial were skipped since its last
                           record
123        cut_skip        the run was cut by a skip
124        cut_rebase      the run was cut by a restart
125        run_max         the run reached RUN_MAX
=========  ==============  ===================================================

Every record clears the skipped bit of its trial.

10.4 Order and FIFO
-------------------

Records leave in the order of the output, skip or restart at which they were
made, and trials ascend within it. They wait in a FIFO of 32 records, the
one presented on m_axis included. A record made while the FIFO is full is
dropped, counted and sets the record dropped cause. A record that enters the
FIFO is counted and sets the record available cause.

11 Counters and interrupt
=========================

11.1 Counters
-------------

Every counter is 32 bits and saturates at 2^32 - 1. A counter is cleared by a
write to its address with pstrb = 4'b1111, and every counter by COMMAND bit 2.
The counters are listed below.

==  ==================  =======================================================
i   Counter             Counts
==  ==================  =======================================================
0   packets in          headers taken at the input, every packet once
1   taken               packets normalized into the store
2   malformed           packets of section 5.1
3   unmapped            lookups of section 7.2, step 4
4   sequence error      lookups of section 7.2, step 1
5   late                packets behind the window
6   duplicate           packets with a channel already written
7   fill                fill packets taken
8   disabled            packets taken while disabled, at the header or verdict
9   missing             EXPECT minus the count of each closed bin
10  saturated           channel values saturated in power or in x
11  clamped             clamped trials of finished outputs
12  skipped             skipped outputs
13  records             records entered into the FIFO
14  record drops        records dropped at a full FIFO
15  late commits        commits armed at H + 1
16  refused             refused commit commands
17  early commits       commits completed early at a restart
18  discarded bins      open bins with packets discarded at a restart
19  discarded outputs   outputs discarded at a restart (section 9.3)
==  ==================  =======================================================

A counter and its cause change at the same edge, which the table below gives
for each. Most change at the edge after their event, and for a packet the
event is the edge at which section 5.2 decides its class.

================================================  ============================================
Counters and causes                               Change at
================================================  ============================================
packets in                                        the edge after the header
malformed, unmapped, sequence error               the edge after the edge that decides the
                                                  class (section 5.2)
disabled at the header                            the edge after the edge that decides the
                                                  class (section 5.2)
taken, fill, late, duplicate                      the edge after the verdict
disabled at the verdict                           the edge after the verdict
disabled by a restart at or before the last beat  the edge after the last beat
disabled by a restart 1 to 5 edges after it       the 6th edge after the last beat
disabled by a later restart                       the edge after the verdict, which a restart
                                                  on the verdict edge delays by one edge
missing, bins open at the push                    the edge after the verdict
missing, bins never open                          the 4th edge after the verdict
saturated                                         the 3rd edge after the channel is
                                                  normalized (section 8.5)
clamped                                           the edge after NEXT_OUTPUT steps past the
                                                  finished output
skipped                                           the edge after NEXT_OUTPUT moves to the
                                                  skip floor
records, record drops                             the edge at which the record enters the
                                                  FIFO, or would enter it when it is full
refused, late commits                             the edge at which the COMMAND write
                                                  completes
early commits                                     the restart edge
discarded bins, discarded outputs                 the edge after the restart
commit done cause                                 the edge at which STATUS.busy clears
                                                  (section 7.4)
================================================  ============================================

The restart rows apply to the packets that section 5.2 makes disabled at a
restart. When two disabled counts of the input fall on one edge, one of them
is added at the next edge, and a disabled count at the verdict is added at
its own edge. A record that enters an empty FIFO raises m_axis_tvalid at the
edge of its count. Once every packet has been counted, packets in equals the
sum of counters 1 to 8.

11.2 Interrupt
--------------

IRQ_STATUS holds fourteen sticky causes, set by the events below and cleared
by writing 1 to their bits. irq is a register output. In every cycle out of
reset it equals the OR over IRQ_STATUS AND IRQ_ENABLE, bit by bit, as the
two registers stand in that cycle. It therefore rises in the cycle in which
a read would first show an enabled cause set, and falls in the cycle in
which a read would first show none.

===  ================  ============================================
Bit  Cause             Set by
===  ================  ============================================
0    commit done       the end of a commit's copy-back
1    refused           a refused commit command
2    late commit       a commit armed late
3    malformed         a malformed packet
4    unmapped          an unmapped packet
5    sequence error    a sequence error
6    late              a late packet
7    duplicate         a duplicate packet
8    missing           a bin closed with missing packets
9    skip              a skipped output
10   clamp             a clamped trial
11   saturation        a saturated value
12   record available  a record entering the FIFO
13   record dropped    a record dropped
===  ================  ============================================

12 Registers
============

12.1 Register map
-----------------

Every register is 32 bits wide. Unlisted bits read 0 and ignore writes. The
map is given below, with reset values.

=======  ==============  ==============  ===========  ======================================
Address  Name            Access          Reset        Fields
=======  ==============  ==============  ===========  ======================================
0x000    ID              RO              0x44440100   identification
0x004    RUN             RW, locked      0x00000102   [1:0] size code, [15:8] version
0x008    LAYOUT          RW, locked      0x00000301   [2:0] a, [10:8] c
0x00C    PSHIFT          RW, locked      0x00000008   [4:0] PSHIFT
0x010    NSHIFT          RW, locked      0x00000008   [4:0] NSHIFT
0x014    MEAN_RATE       RW, locked      0x00000008   [3:0] MEAN_RATE
0x018    D0              RW, locked      0x00000000   [11:0] D0
0x01C    KLIM            RW, locked      0x000001E0   [8:0] KLIM, at most 480
0x020    JUMP            RW, locked      0x00000400   [15:0] J, at least 1
0x024    INPUT_STOP      RW              0x00000100   [15:0] input stop limit in cycles, 0 off
0x028    THRESH          RW              0x00007FFF   [15:0] threshold, signed
0x02C    RUN_MAX         RW              0x00000020   [7:0] RUN_MAX, at least 1
0x030    SCALE 0-5       RW              0x00001000   [15:0] K_w of width 2^i, one word each
0x048    CONTROL         RW              0x00000000   [0] enable
0x04C    COMMIT_SEQ      RW              0x00000000   [31:0] N of the next commit
0x050    COMMAND         WO, reads 0     0x00000000   section 12.5
0x054    STATUS          RO              0x00000000   section 12.2
0x058    HIGHEST         RO              0x00000000   H, 0 while unset
0x05C    BOUNDARY        RO              0x00000000   B of the armed or last commit
0x060    NEWEST          RO              0x00000000   tc, 0 while not running
0x064    NEXT_OUTPUT     RO              0x00000000   next output, 0 while not running
0x068    EXPECT          RO              0x00000000   [10:0] active, [26:16] shadow
0x070    IRQ_STATUS      RW1C            0x00000000   [13:0] causes
0x074    IRQ_ENABLE      RW              0x00000000   [13:0] cause enables
0x080    TABLE_INDEX     RW              0x00000000   [9:0] index, [17:16] table
0x084    TABLE_OP        WO, reads 0     0x00000000   [1:0] operation, section 12.3
0x088    TABLE_DATA 0-1  RW              0x00000000   staging words, section 12.3
0x100    COUNTER 0-19    RO, W clears    0x00000000   one word each, section 11.1
=======  ==============  ==============  ===========  ======================================

12.2 Status
-----------

The STATUS fields are listed below. A commit is in progress while busy is
set.

=======  ==========  ===============================================
Bits     Name        Meaning
=======  ==========  ===============================================
0        busy        a commit is armed, swapping or copying back
1        armed       a swap of the commit is pending
2        h_valid     H is set
3        cleared     the clear after reset has finished
4        refused     the last commit command was refused
5        late        the last accepted commit was late
6        early       the last commit was completed early
7        running     the bins are running
31:16    epoch       E
=======  ==========  ===============================================

12.3 Table access
-----------------

A table entry moves through the staging words TABLE_DATA 0 and 1. A write of
TABLE_OP starts an operation on the entry that TABLE_INDEX names, and the
write completes with pready when the operation is done, within 16 cycles
outside a copy-back. Table 3 holds the running means and is read only. The
operations are listed below.

==  ================  =====================================================
Op  Name              Action
==  ================  =====================================================
0   none              no effect
1   write             the staging words are written to the shadow entry
2   read active       the active entry (or the mean) is read into the
                      staging words
3   read shadow       the shadow entry is read into the staging words
==  ================  =====================================================

Operations 1 and 3 are refused with pslverr while a commit is in progress and
on table 3. An index above 255 for tables 1 to 3 is refused with pslverr. The
staging words are laid out as below. Bits not listed read 0 after a read and
are ignored by a write.

=====  =====  ====================================================
Table  Word   Fields
=====  =====  ====================================================
map    0      [7:0] base, [31] valid
gain   0      [15:0] g, [16] restart
slope  0      [15:0] s
mean   0      [31:0] mu bits 31:0
mean   1      [7:0] mu bits 39:32, [31] primed
=====  =====  ====================================================

12.4 Write rules
----------------

Every register write honours pstrb, and range checks apply to the merged
value. COMMAND, TABLE_OP and counter clears need pstrb = 4'b1111. A write
that fails a rule below completes with pslverr and changes nothing. Such
refusals are not counted, except refused commit commands (section 7.3).

- RUN, LAYOUT, PSHIFT, NSHIFT, MEAN_RATE, D0, KLIM and JUMP are locked. They
  can be written only while CONTROL.enable is 0.
- RUN with size code 3 is out of range. RUN and LAYOUT together must give
  a + c <= p and c <= p - 2, and a write of either that breaks this is
  refused.
- KLIM above 480, JUMP of 0 and RUN_MAX of 0 are out of range.
- A write to a read-only register is refused.
- An access to an address not in the map reads 0, ignores a write and
  completes without pslverr.
- COMMAND and table operations wait with pready low until the clear after
  reset has finished.

THRESH, RUN_MAX, the SCALE registers and INPUT_STOP can be written at any
time.

12.5 Commands
-------------

A write of COMMAND takes effect at the edge at which it completes. Its bits
are taken in the order below.

===  ==========  =============================================================
Bit  Command     Action
===  ==========  =============================================================
1    re-base     restart of the time base (section 8.5), never refused
0    commit      commit with N = COMMIT_SEQ (section 7.3)
2    clear       every counter to 0
===  ==========  =============================================================

A refused commit makes the write complete with pslverr, and the re-base and
clear bits of the same write still take effect. The clear removes the
refused, late commit and early commit counts of the same write, which fall at
its edge, and not the discarded bins and outputs of its re-base, which fall
at the next (section 11.1).

13 Reset
========

While rst_n is low, s_axis_tready, m_axis_tvalid, pready and irq are low.
Each of them is gated by rst_n itself, so no transfer completes at an edge
that samples rst_n low. At the first rising edge with rst_n high every
register has its reset value, the counters and causes are 0, H is unset, E is
0, no commit is in progress, the bins are not running, the candidate FIFO is
empty, the clear of the tables starts, and every packet in the engine is
forgotten and not counted. An APB access that starts in the first cycle after
reset completes correctly, with wait states when it is a table operation or a
command.

14 Performance
==============

The figures below hold at 64 MHz. They are measured by make test, and the
full-length runs by make release.

=====================================================  =======================
Item                                                   Figure
=====================================================  =======================
input rate, every size and layout, back-to-back        one beat per cycle,
packets                                                tready never low
outputs skipped at full beat rate over 256 channels    none
at KLIM = 480
record after the closing of the bin that makes its     2,048 cycles or fewer
run's ending output due, sweep idle, port ready
copy-back after the later swap                         section 7.4
=====================================================  =======================

15 Protocol model results
=========================

The bin ring, the sweep and the commit with its two swaps were model-checked
in Murphi while the RTL of the bins, the sweep and the tables was written,
and the model's findings were applied to that RTL before its top-level tests
passed. The model is kept in dv/protocol and is run by make model, outside make ci. It
treats the lookup, the verdicts, the walker, the sweep and the tables as
rules that fire one at a time, and it takes a swap at the first step at which
its conditions hold, so no other rule fires while a swap is ready, as the
tables take it at the first edge. Each slot of the ring carries the bin that
it was last cleared or written for and whether that content belongs to the
current time base.

The model checks the following:

- a pass reads only slots that hold its bins, closed and clean, in every
  step of the pass,
- the walker never clears the slot of a newer bin that has been written,
- outputs are finished or skipped exactly once and in order,
- every bin at or after the boundary of a commit is filled with the new
  gains and every bin before it with the old, and the same holds for the
  outputs and the slopes,
- every output of a pass is swept with one slope copy,
- the in-flight counts of the two map copies equal the packets in the
  verdict queue that are counted on them.

Three liveness properties state that from every reachable state a state can
be reached in which no commit is in progress, the verdict queue is empty and
no skip request is pending. They also rule out deadlock.

15.1 Sizes and results
----------------------

The model was checked at the size below: a ring of 4 slots, 2 open bins,
KLIM = 1, a verdict queue of 2 packets, J = 4 and K = 3, with sequences
modulo 32 that start at 29, so every run crosses the wrap. EXPECT is one
packet a bin. A run has at most 7 headers, each at H - 1 to H + 3 or beyond
the jump limit, and at most 2 commit commands, each at N = H, H + 1 or
H + 2. Restarts, by re-base or by disable and enable, come at any step.

The state count and run time are given in the table below, measured with
make model on two threads while the machine also ran other jobs (load average
above 20 on eight cores), so the time is an upper figure.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Model
     - States
     - Time
     - Result
   * - Dedispersion bin ring and commit (cpr_dd_ring)
     - 8,246,177
     - 185 s
     - no error

Two checks were seen to fail on deliberate faults in copies of the model.
With the walker passing over only the bins older than tc - W + 1, the model
reports a walker clear of the slot of a newer bin. With packets looked up
before a restart judged as ordinary packets after it, the model reaches a
running time base with H unset.

15.2 Findings and decisions
---------------------------

The model found one fault in the plan. A packet that was looked up before a
re-base and judged after it set the origin of the new time base while H was
still unset, so a commit command then found H unset and swapped both copies
at once while the sweep was in a pass that read the old slopes. A packet
looked up in the old time base is now counted as disabled when its verdict
would fall at the restart edge or later (section 5.2), so the bins run only
once a lookup of the new time base has set H.

The following was settled while writing the model:

- A swap must be taken at the first edge at which its conditions hold. When
  the model let other rules run first, the run could move half the sequence
  space past a pending boundary, after which the serial comparisons with B
  turn over.
- A late packet that is looked up while the map swap is pending must not be
  counted in flight once bin B - 1 has closed, or a source that lags the
  others holds the swap (section 7.2).
- The walker must pass over the closed bins whose slots an open bin can
  already hold, which are those older than tc + L - W + 1, not tc - W + 1
  (section 8.4).
- Once both swaps are taken, the boundary is no longer compared, so a commit
  whose copy-back is slow never turns its boundary over.

15.3 What the model leaves out
------------------------------

The model leaves out the channels, the values and the arithmetic, the
normalization and the means, the store's rows (a slot is cleared or written
in one step), the verdicts' duplicate and fill cases, EXPECT other than one
packet a bin, missing and incomplete counts, the search and the records,
the copy-back (a commit is done in one step once both swaps are taken), the
table writes, the counters and the interrupt. A restart marks every slot as
holding no bin of the new time base, which the bins achieve with their
written bits. Headers never run more than 13 slices ahead of the walker,
because a packet takes at least nine cycles and the walker passes over old
bins in fewer, and the 5-bit sequence of the model would otherwise turn over.
