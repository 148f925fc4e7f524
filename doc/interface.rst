=======================================
Campobasso-PR Interface Specification
=======================================

1 Overview
==========

Campobasso-PR is a four-port packet router for the station beamformer of a
low-frequency aperture array. It takes packets from four 256-bit AXI4-Stream
inputs, maps each by its source and channel group to one of 64 reorder
streams, keeps it in a shared 256 KiB buffer until its turn, and sends every
stream out in sequence order on the output that the remap table names. A
sequence that never arrives is replaced by a zero-payload packet flagged as a
fill. Software writes the table through an APB4 slave, and a commit takes
effect at a sequence boundary while traffic flows. The block has one clock
(64 MHz) and one synchronous active-low reset.

1.1 Parameters
--------------

The core is sized by the parameters below. Field widths at the interfaces and
in the registers are those of the full-size build at every size.

============  =============================  ==========  ===========
Parameter     Meaning                        Full size   Small build
============  =============================  ==========  ===========
NUM_PORTS     inputs and outputs             4           2
NUM_STREAMS   reorder streams                64          4
WINDOW        window W, positions            16          4
NUM_SLOTS     buffer slots of 1 KiB          256         8
============  =============================  ==========  ===========

The remap table has 1,024 entries at every size.

1.2 Terms
---------

The symbols below are used throughout this document.

======  ===================================================================
Symbol  Meaning
======  ===================================================================
s       sequence number of a packet, 32 bits, counting station time slices
G       station sequence, the block's view of the current time slice
G_exp   the value of G recorded T ticks ago, used for expiry
L       due lag in slices (register LAG)
J       jump limit in slices (register JUMP)
T       hole timeout in microsecond ticks (register TIMEOUT)
W       window length of a stream in positions (parameter WINDOW)
NE      next expected sequence of a stream, its head
F       force point of a stream
P       flush point of a stream while a flush runs
N       boundary written for the next commit (register BOUNDARY)
B       boundary of the armed or last commit
E       active table epoch, 16 bits
======  ===================================================================

Every position s of a stream is in one of the following states while it is
in the window of the stream (section 8). The words are used in these senses
only.

- Held: a packet for s was committed with a slot and is kept in the buffer.
- Refused: a packet for s arrived, was refused a slot (section 5) and was
  committed without one while its position was free and not decided
  (section 8.4). A refused position holds nothing and leaves as a fill.
- Free: neither held nor refused.
- Hole: a due position (section 7.2) whose packet has not arrived, that is a
  due position that is free. A refused position is not a hole, and the hole
  timeout T applies to holes only.

2 Invariants
============

The following hold in every state the block can reach, at every size and
under every register setting. Tests and assertions check them directly.

1. Per stream, sequence numbers leave strictly consecutive modulo 2^32. Each
   one is either the real packet or a zero-payload fill packet with the fill
   flag set, and none is missing or repeated.
2. Every buffer slot is in exactly one of four states: free, being written,
   held by a stream, or being read (section 11).
3. Every packet is routed and rewritten wholly by one table epoch. A commit
   armed at boundary B applies to every packet, real or fill, with sequence B
   or later and to none before it.
4. A late packet (behind its stream's head or at a position whose fill is
   decided) or a duplicate is dropped and counted, and never emitted.
5. One stalled output cannot stop the others. A stalled output can occupy
   only its own share of the buffer (output cap). A packet whose stream or
   output is at its cap is refused a slot at once, and an input holds a
   packet that finds no free slot no longer than the admission bound. A
   packet refused or still without a slot then is dropped and counted as no
   slot. Its position is marked refused when it is
   in the window and free, and then leaves as a fill in its turn without
   waiting for the hole timeout (section 8.4).
6. Between resets, every input packet is either sent exactly once or counted exactly once
   under one drop cause (section 13).

3 Ports
=======

3.1 Clock and reset
-------------------

The block has one clock domain. The clock and reset ports are listed below.

======  =========  ==================================================
Port    Direction  Description
======  =========  ==================================================
clk     input      64 MHz clock, all ports are sampled on its rising edge
rst_n   input      synchronous reset, active low
======  =========  ==================================================

3.2 Packet inputs
-----------------

Each input sN (N = 0 to 3) is an AXI4-Stream slave with the signals below.

===============  =========  =====  =======================================
Port             Direction  Width  Description
===============  =========  =====  =======================================
sN_axis_tvalid   input      1      beat valid
sN_axis_tready   output     1      beat accepted when high with tvalid
sN_axis_tdata    input      256    beat data, byte 0 in bits 7:0
sN_axis_tkeep    input      32     byte qualifiers, must be all ones
sN_axis_tlast    input      1      last beat of a packet
===============  =========  =====  =======================================

A beat is taken in a cycle with tvalid and tready both high. tready may be
high without tvalid. tready is low only while rst_n is low, while the input
staging FIFO of that input is full, or on a header beat while four packets
of that input are still open (checked, looked up, granted or drained). Only
a run of very short malformed packets reaches the last case. An input whose
packet waits for a free slot therefore takes 16 payload beats and then holds
tready low until a slot is granted or the admission bound ends (section 5).
A packet refused at a cap never holds its input. Early-dropped packets and the
discarded rest of a malformed packet are taken at one beat per cycle.

3.3 Packet outputs
------------------

Each output mN is an AXI4-Stream master with the signals below.

===============  =========  =====  =======================================
Port             Direction  Width  Description
===============  =========  =====  =======================================
mN_axis_tvalid   output     1      beat valid
mN_axis_tready   input      1      beat taken when high with tvalid
mN_axis_tdata    output     256    beat data, byte 0 in bits 7:0
mN_axis_tkeep    output     32     all ones
mN_axis_tlast    output     1      last beat of a packet
===============  =========  =====  =======================================

The outputs keep these rules:

- tvalid never depends on tready in the same cycle. Once tvalid is high it
  stays high until the handshake, and tdata, tkeep and tlast are stable while
  tvalid is high and tready is low.
- A packet is a header beat followed by exactly P payload beats (section 5),
  with tlast on the last one. From the cycle its header is presented, tvalid
  stays high in every cycle up to and including the tlast handshake, so a
  packet never contains a gap.
- Packets may follow back to back, the next header in the cycle after tlast.
- While tvalid is low, tdata keeps its last value.

An output loses no cycle to its own pipeline under backpressure. In every
cycle in which tready is high and some packet for the output has been
releasable for at least 16 cycles, the output moves a beat, whatever the
pattern of tready, including the cycles between one packet's tlast and the
next header. The 16 cycles cover the pick, the header rewrite and the wait
of the first payload read for its bank. The first header after an idle
output is bounded by target 2 (section 18) instead.

3.4 APB4 slave
--------------

Registers, table entries and commands are reached through the APB4 slave
below. Addresses are byte addresses. paddr[1:0] is ignored.

========  =========  =====  ============================================
Port      Direction  Width  Description
========  =========  =====  ============================================
psel      input      1      slave selected
penable   input      1      access phase
pwrite    input      1      write when high
paddr     input      14     byte address
pwdata    input      32     write data
pstrb     input      4      write byte strobes
pprot     input      3      ignored
pready    output     1      access complete
prdata    output     32     read data, valid with pready in a read
pslverr   output     1      error, valid with pready
========  =========  =====  ============================================

An access completes in the cycle in which psel, penable and pready are high.
prdata and pslverr are valid only in that cycle. Register accesses complete
with no wait state, so pready is high in the first access cycle. Table
accesses wait with pready low until the table has served them, and during the
table clear after reset (section 10.6). Commands wait until they are accepted
or refused. An access that gets pslverr changes nothing, and a refused read
returns 0.

3.5 Interrupt
-------------

The interrupt is one level output, listed below.

======  =========  ================================================
Port    Direction  Description
======  =========  ================================================
irq     output     OR over IRQ_STATUS and IRQ_ENABLE, bit by bit
======  =========  ================================================

irq is high in a cycle exactly when some bit is set in both IRQ_STATUS and
IRQ_ENABLE as they stand in that cycle (section 14).

4 Packet format
===============

4.1 Header
----------

Every packet starts with one 32-byte header beat. Byte 0 is tdata[7:0], and
multi-byte fields are big-endian. The header layout is given below.

========  ========  ==================  =====================================
Byte      Bits      Field               Input handling
========  ========  ==================  =====================================
0         7:0       version             must equal RUN.version
1         3:0       source              table index bits 9:6
1         7:4       reserved            ignored
2         5:0       group               table index bits 5:0
2         7:6       reserved            ignored
3         1:0       size code           must equal RUN.size, code 3 invalid
3         7:2       reserved            ignored
4 to 7    31:0      sequence s          used
8         0         fill flag           ignored, not carried
8         7:1       user flags          carried to the output unchanged
9         7:0       reserved            ignored
10, 11    15:0      checksum            checked
12, 13    15:0      destination node    ignored, written on output
14, 15    15:0      table epoch         ignored, written on output
16 to 31  all       reserved            ignored
========  ========  ==================  =====================================

The size code selects the payload length of the run, as follows.

=========  ============  ==============
Size code  Payload       Payload beats P
=========  ============  ==============
0          256 bytes     8
1          512 bytes     16
2          1,024 bytes   32
3          invalid       none
=========  ============  ==============

Every byte of the header, reserved bytes included, is covered by the
checksum. Reserved bits, the input fill flag, destination and epoch have no
other effect on input. An input packet with its fill flag set is processed
like any other packet.

4.2 Checksum
------------

The 32 header bytes form 16 big-endian words, word i being byte 2i shifted
left by 8 OR byte 2i+1. The ones'-complement sum of all 16 words (16-bit
addition with end-around carry), checksum included, must be 0xFFFF. An output
checksum is the ones' complement of the ones'-complement sum of the other 15
words, so every output header meets the same rule.

4.3 Output header
-----------------

The block writes every output header afresh. The fields are filled as below,
and every reserved byte is zero.

=================  ===================================================
Field              Output value
=================  ===================================================
version            RUN.version
source, group      from the route of the packet's sequence (section 10.2)
size code          RUN.size
sequence           s
fill flag          1 for a fill packet, 0 for a real packet
user flags         input user flags for a real packet, 0 for a fill
checksum           computed as in section 4.2
destination node   from the route of the packet's sequence
table epoch        E + 1 when a commit is armed and s >= B, otherwise E
=================  ===================================================

Output tkeep is all ones. The payload of a real packet is sent as received,
and the payload of a fill packet is all zero. Both have the run length P.

5 Framing and malformed packets
===============================

An input packet is one header beat followed by P payload beats, with P taken
from RUN.size (section 4.1). Beats are counted from the header. Each input
takes the first beat after reset, and the first beat after the end of every
packet, as a header. The following packets are malformed:

- Header check failure: the checksum rule fails, the version differs from
  RUN.version or the size code differs from RUN.size. The header is not looked
  up, and the beats are discarded up to and including tlast.
- Truncated: tlast comes on a beat before the last expected one, the header
  beat included. The packet ends with that beat.
- Oversized: tlast is missing on the last expected beat. The beats after it
  are discarded up to and including the next tlast.
- Partial tkeep: some beat of the packet, the header included, has tkeep not
  all ones. The packet is still framed by tlast as above.

A malformed packet counts once in the malformed counter and sets the
malformed cause, whatever the number of faults in it. It has no effect on any
stream, and its slot, if it got one, is freed.

A packet is judged in a fixed order, and only its first failing step is
counted. The steps are: header checks (malformed), lookup (unrouted, then
sequence error, then late, then duplicate), slot grant within the admission
bound (no slot), and finally framing (truncated, oversized or partial tkeep,
counted as malformed). A header that passed the header checks has taken part
in the update of G (section 6) even if the packet later turns out to be
truncated, oversized or dropped. A packet dropped at any step is still framed,
and its remaining beats are discarded up to tlast without a further count.

A routed packet asks for a slot after its lookup. When its stream is at the
stream cap or its output at the output cap in any cycle of its request, the
packet is refused in that cycle (section 11). Otherwise it waits for a free slot
within the admission bound (register ADMIT, in cycles, at least 64), which
is counted from the cycle the header beat is taken. A packet refused at a
cap, or with no slot granted within the bound, is dropped, counted as no
slot and sets the no slot cause. Its beats are discarded, and if it ends
correctly it is still committed to its stream, without a slot, so that the
stream classifies it (section 8.1). When its row would be held, its position
is marked refused and leaves as a fill in its turn, without waiting for the
hole timeout (section 8.4). The least bound of 64 cycles leaves time for the
lookup and for a grant of a free slot to every input. A packet that has a
slot and ends correctly is committed to its stream (section 8).

6 Station sequence
==================

6.1 Sequence arithmetic
-----------------------

Every comparison of sequences is made in serial-number arithmetic modulo
2^32. The difference a - b is taken as a signed 32-bit value, and a is before
b when that difference is negative. "Maximum" means the later of two values in
this order.

6.2 Update of G
---------------

G is unset after reset. Every header that passes the header checks is looked
up, one lookup per cycle in the order the lookup arbiter takes them. Headers
of different inputs taken in the same cycle may be looked up in either order.
For each header with sequence s:

- If G is unset, G does not change and no sequence error is possible. Only a
  commit can set G (section 10.3). The table is empty until the first commit,
  so such headers are unrouted.
- Otherwise d = s - G. When d > J the header is a sequence error. It is
  dropped and does not move G unless it completes a resync run (section 6.3).
  When d <= J, G becomes the maximum of G and s.

G moves whether the table routes the header or not. J is limited to 1 to L,
so a board that steps ahead cannot make another stream's position due before
its own slice.

6.3 Resynchronization
---------------------

After a pause of all inputs longer than J slices every header would be a
sequence error. A resync rule restores G. The block keeps a candidate C and a
count, both cleared by reset and by a header with d <= J:

- A sequence-error header with 0 <= s - C <= J and a count above 0 increments
  the count and sets C = s.
- Any other sequence-error header sets C = s and the count to 1.
- A sequence-error header that would bring the count to 4 is accepted instead.
  G becomes s, the count is cleared, and the header is processed as an
  in-range header (routed and classified as usual).

The first three consistent headers after such a pause are therefore sequence
errors, and the fourth moves G. Positions skipped by the jump become due and
are filled by the normal rules.

7 Holes and fills
=================

7.1 Tick and G record
---------------------

A prescaler divides the clock by TICK (64 at reset) into microsecond ticks.
TICK must be at least 2, because the record is written and read in separate
cycles of each tick.
At every tick G is written into a 1,024-entry record at the current tick
index, and the entry written T ticks earlier is read back. G_exp becomes the
maximum of G_exp and the value read, so G_exp never moves backwards, also
when T is changed.

No entry is read before it is written. A saturating count of ticks starts at
0 at reset and at every re-base (section 10.3), and while it is below T the
record is not read. At a re-base G_exp is set to N - 1, together with G. While
G is unset nothing expires.

7.2 Due and expired positions
-----------------------------

A position s of an attached stream is due when G >= s + L. A due position
that is free, neither held nor refused (section 1.2), is a hole. A free
position s is expired when s + L <= G_exp. A refused position is never a hole
and does not wait to expire: it is releasable from the cycle it is marked
(section 8.3). A hole that became due in cycle t_due is therefore expired no
earlier than T x TICK cycles after t_due and no later than T x TICK + 128
cycles after it. The margin covers tick rounding (one tick of at most 64
cycles at the reset prescaler) and the pipeline.

7.3 Fill decision and force point
---------------------------------

The fill of position s of stream k is decided when s is free (neither held
nor refused) and one of the following is true:

- s is expired (section 7.2),
- s is before the force point F of the stream, or
- a flush runs on the stream and s is before its flush point P (section 9).

The decision is made inside the block, independent of the outputs. From the
cycle of the decision a packet for s is late. A packet committed before it is
held. The fill leaves on the output named by the route of s, in its turn.

A refused position (section 8.4) needs no decision. Its packet has arrived
and was dropped for want of a slot, so its fill is fixed when the position is
marked, and it leaves as a fill as soon as it is the head of its stream. A
later packet for a refused position is a duplicate, not late (section 8.1).

An overrun at sequence s (section 8.1) moves F to the maximum of F and s + 1.
A packet dropped for want of a slot overruns by the same rule and moves F in
the same way. Every position below F then leaves at once, held ones as real
packets and the others (holes and refused positions) as fills. The
overrunning packet is dropped, so its own position is filled as well. Apart
from a flush (section 9), this is the one case in which a hole is filled
before its timeout. It is reached only when a hole waits longer than W slices
of its stream, or behind a stalled output. When the output recovers,
everything below F leaves at once and the stream returns to its window
(section 7.4).

A stream whose source stops keeps getting due holes as G advances, and emits
one fill per slice, T after each.

7.4 Recovery behind a stalled output
------------------------------------

An output whose wire has stopped still takes releases, fills included, until
it holds 19 released packets that have not left: the one on the wire, up to
16 in its output FIFO and 2 in its queue of answered releases. A fill takes
one entry of the output FIFO and a real packet takes one for its header and
one for each payload beat read, so 19 is a bound, reached when the 16
packets behind the one on the wire are fills. With real packets alone the
output holds fewer, for example 3 when its wire stops at the header of a
1,024-byte packet. The heads of its streams then stop and G moves on.
Every packet of such a stream that arrives W or more positions past its head
overruns, with or without a slot, so F follows the newest arrivals. Packets
inside the window take slots up to the caps, and those refused a slot mark
their positions refused (section 8.4). When the output is ready again every
position below F leaves, as a held packet or a fill, at one packet per P + 1
cycles. None of these positions can be skipped (invariant 1), so the recovery
time grows with the length of the stall.

Drops at the stalled output end when no new packet overruns and none is
refused a slot. A refused position leaves at once as a fill and never stops
its stream's head, so a refusal costs its own packet only, and the heads keep
moving at the output's rate until the lag of the streams is back to that of
the load. The terms of the bound are listed below for an output that carries
S streams, each with one packet per slice of P_s cycles, displaced by up to
three positions. The values are those of target 1 (S = 16, P_s = 864,
P = 32, W = 16) after a stall of t_s = 50,000 cycles, at the reset caps
(STREAM_CAP = 16, OUTPUT_CAP = 96, NUM_SLOTS = 256). Times are counted from
the first cycle in which the output is ready again, and a drop is timed at
the header of the dropped packet.

.. list-table::
   :header-rows: 1
   :widths: 36 16 48

   * - Term
     - Value
     - Meaning
   * - R = S (P + 1) P_s / (P_s - S (P + 1))
     - 1,358 cycles
     - time in which the mean lag G - NE of the streams of the output falls
       by one while the output is busy
   * - b_0 = ceil(t_s / P_s) + 4
     - 62
     - lag of a stream when its output is ready again, one position per
       slice of the stall and up to 4 from before it
   * - t_1 = (b_0 - W + 1) R
     - 63,813 cycles
     - time after which no new packet can overrun
   * - e = 11
     - 11 slots
     - slots of the output released to it and not yet back on the free
       list: two waiting release answers, the packet on the wire and up to
       eight slots waiting in its free queue
   * - b_c = (OUTPUT_CAP - e) / S - 1
     - 4.31
     - mean lag at or below which the slots of the output stay below
       OUTPUT_CAP (not rounded); the lag of stream k counted here is
       a_k = n_k - NE_k, with n_k the newest sequence of k looked up
   * - t_2 = (b_0 - b_c) R
     - 78,323 cycles
     - time after which no packet of the output can be refused a slot
   * - t_rec = max(t_1 + 6 P_s, t_2)
     - 78,323 cycles
     - last drop at the stalled output

Overruns. A new packet can overrun only while its stream lags W or more
positions behind G, so drops by overrun end t_1 cycles after the output is
ready again. The packets displaced behind the last overrun of a stream
arrive within 6 slices and are late, which ends by t_1 + 6 P_s (68,997
cycles).

Refusals. A packet is refused a slot only when its stream is at STREAM_CAP
or its output at OUTPUT_CAP in a cycle of its request, or when no slot is
free through its whole admission bound. Once no packet overruns, a stream k holds slots only for positions
from NE_k to n_k, the newest sequence of k looked up, a_k + 1 of them with
a_k = n_k - NE_k, one of which is the position of the requesting packet when
it is of that stream. The slots of the output, the requesting packet's
excepted, therefore number at most S (a + 1) - 1 + e at a mean a of its
streams, and a grant needs them below OUTPUT_CAP, which holds at a mean a of
b_c or less. Since n_k <= G, a_k is at most the lag G - NE_k. The mean lag
falls by one every R cycles while the output is busy, and the output stays
busy while the streams lag behind the load, because every position below F,
every held position and every refused position is releasable at once and no
packet of this load is missing (condition 5). The mean lag, and with it the
mean a, is therefore at most b_c by t_2, and no packet of the output is
refused from then on (condition 2 keeps it there). Refusals before t_2 are
allowed, and each costs its own packet only. The bound is

    t_rec = max((b_0 - W + 1) R + 6 P_s, (b_0 - b_c) R)

with 78,323 cycles at the values above, the second term. The conditions
are:

1. The output has spare rate: S (P + 1) < P_s (528 < 864 cycles).
2. The load without a stall keeps the mean a of the output's streams at or
   below b_c, so that it stays there once the lag has fallen: in
   review_r5_stall at L = 4 the sum of the 16 values a_k was at most 54
   before the stall and from t_rec on, a mean of 3.38 against b_c = 4.31.
3. The stream cap admits the stream's packets from t_2 on:
   a_max + 3 <= STREAM_CAP, where a_max is the largest a_k of one stream
   under the load without a stall (7 in the same run, 10 <= 16) and 3 covers
   the requesting packet and two released slots still being read.
4. The buffer admits the stalled output at its cap beside the others:
   OUTPUT_CAP + O < NUM_SLOTS, where O is the most slots that the packets of
   the other outputs own at one time, from grant to free. Under target 1's
   load at L = 4, O was at most 102 in review_r5_stall (96 + 102 < 256),
   about two slots per stream. When it fails, a packet of the stalled output can be
   refused for want of a free slot after t_2, and a packet of another output
   while the stalled output is at its cap.
5. Every packet arrives before its position is due: its displacement (3
   positions) is below L. No position of the load is then a hole, T plays no
   part, and the bound holds at every T from 1 to 1,000 ticks and every L
   from 4 to 16.
6. ADMIT is at least 64 cycles, so that a packet that finds a slot free is
   granted it within its admission bound. The register accepts no less.

At the reset values every condition holds. ADMIT plays no part in the
recovery, because condition 4 leaves slots free, so no packet of the load
waits for one. The stall tests of the verification plan measure the bound
under target 1's load after a stall of 50,000 cycles. The last drop at the
stalled output is counted from the cycle it is ready again, and t_rec is
taken from the measured terms of each run. The results of make test are
listed below. In each run every input took each of its packets at its
scheduled time.

=====================  ======================  =====================  ======  ================
Test                   Registers               Last drop (drops       t_rec   Other outputs
                                               after ready)
=====================  ======================  =====================  ======  ================
corner_stall_reset     all at reset            67,110 cycles (1,119)  78,333  0 drops, 0 fills
corner_stall           ADMIT 64                68,520 cycles (1,152)  78,200  0 drops, 0 fills
review_r5_stall        ADMIT 64                69,060 cycles (1,149)  78,333  0 drops, 0 fills
review_r5_stall_gaps   ADMIT 64, input gaps    69,060 cycles (1,149)  78,333  0 drops, 0 fills
=====================  ======================  =====================  ======  ================

7.5 Fill packets
----------------

A fill packet has the output header of section 4.3 with the fill flag set,
user flags zero and the source, group and destination of the route of its
sequence. Its payload is P beats of zero. It uses no buffer slot. A fill sent
on an enabled output counts in the fills counter. This holds for every fill,
whether it replaces a hole or a refused position, so a packet refused a slot
counts once as no slot when it is dropped, and the fill that replaces it
counts once as a fill when it is sent.

8 Stream window
===============

8.1 Classification
------------------

Each attached stream has a head NE and a window of W positions from NE. A
packet of stream k with sequence s is classified when it is committed, with
d = s - NE. The outcomes are listed below, first match wins.

===================================================  ==================  ==========
Condition                                            Result              Counter
===================================================  ==================  ==========
d < 0, or the fill of s is decided                   late, dropped       late
0 <= d < W and s held or refused                     duplicate, dropped  duplicate
0 <= d < W, s free and not decided                   held                none
d >= W                                               overrun, dropped    overrun
===================================================  ==================  ==========

The fill of a held or refused position is never decided (section 7.3), so a
packet for such a position inside the window is a duplicate even when the
position is below F, below a flush point or past its timeout.

A packet is also late when its lookup used another table epoch than the one
that routes its sequence at its commit. Only a re-base can bring such a
packet back inside a window, when its input paused in mid-packet across the
commit that detached its stream and the one that attached it again.

An overrun also moves F (section 7.3) and sets the overrun cause. The slot of
a dropped packet is freed. Its user flags are kept with the slot of a held
packet and return with its release.

A packet dropped for want of a slot (section 5) is committed without a slot
and classified by the same table. It has been counted once, as no slot, so it
counts in none of the late, duplicate and overrun counters and sets no cause,
whatever its row. Its effect on the stream depends on its row:

- late or duplicate: none;
- held (0 <= d < W, s free and not decided): s is marked refused
  (section 8.4). Nothing is held and no slot is recorded;
- overrun: F moves to the maximum of F and s + 1, as for any overrun.

8.2 Early check
---------------

The same rules, without overrun, are applied at lookup time so that late and
duplicate packets do not take a slot. A routed header whose position is late
(d < 0 or decided) or held or refused is dropped at once and counted as late
or duplicate. A refused position is seen as held here, so a packet offered
again for it is counted as a duplicate at the early check, or at its commit
when the mark is set after its early check, and is counted once. A packet that is late or a duplicate at lookup stays so, so the
early check never disagrees with the final one. A packet that passes it may
still be late, duplicate or overrun at its commit. Overrun is decided only at
commit, because the window moves while the packet is received.

8.3 Release
-----------

The head NE of a stream is releasable when NE is held, refused, or its fill
is decided, and the stream is attached for NE. A stream is attached for NE in
the active copy when no commit is armed or NE < B, and in the shadow copy when
a commit is armed and NE >= B. A release advances NE by one and clears the
held flag and the refused mark of NE. A held head leaves as its real packet,
and every other head (refused or decided) as a fill packet (section 7.5) on
the route of NE. A refused head is releasable as soon as it is marked, with
no wait for the hole timeout. Only the head is ever released, and every
position leaves once, in order. Held packets below F are released normally.

Each output picks among the releasable heads routed to it in round-robin
order.

8.4 Refused positions
---------------------

A packet dropped for want of a slot did arrive, so its position is not a hole
waiting for its packet. When such a packet is committed without a slot and
its row of section 8.1 would be held (0 <= d < W, s free, fill not decided),
the stream marks s refused. Each stream keeps one refused mark per window
position beside its held flags, indexed like them by s mod W. A position is
never both held and refused. The mark is kept until the position is released
or the context is reset by an arm that attaches the stream. It has the
following effects.

- Release: a refused head is releasable (section 8.3). It leaves at once as a
  fill packet: fill flag set, zero payload, no slot, on the route of s, in
  its output's round-robin turn. The release clears the mark. The packet was
  counted as no slot when dropped, and the fill counts in the fills counter
  when sent on an enabled output (section 7.5).
- Same sequence offered again: a packet for a refused position inside the
  window is a duplicate, dropped and counted once as a duplicate, at the
  early check (section 8.2) or at its commit. Without a slot it counts
  nothing more (section 8.1). The mark stays. After the release of s a packet
  for s is late (d < 0).
- Force point: an overrun that moves F past a refused position does not
  change it. It is below F and leaves at once as a fill, as every position
  below F does. A refused position is never decided, so a packet for it stays
  a duplicate, not late.
- Flush: the flush point counts refused positions as it counts held ones
  (section 9). A refused position below the flush point leaves as a fill.
- Timeout: a refused position does not wait for T. Target 3's timeout
  governs holes only.
- Commit that moves the stream (attached in both copies): the mark is kept.
  The fill leaves on the route of s, that is the shadow route when a commit is
  armed and s >= B and the active route otherwise, with the epoch of that
  route, like any release.
- Commit that detaches the stream (attached only in the active copy): a mark
  at or past B cannot be set. Every header looked up before the arm has
  s < B (section 10.3), and from the arm a lookup of s >= B reads the shadow
  copy, where the stream has no entry, so no packet at or past B is committed
  to it. Marks below B leave as fills before the commit retires, since
  retirement waits for NE >= B. When the stream is attached again, the arm
  that attaches it clears every mark together with the rest of its context
  (NE = B, nothing held, nothing refused, F = B).
- Re-base and late commit: as for any arm. A stream that stays attached
  keeps its marks, and one attached by the arm starts with none.
- Wrap: marks are indexed by s mod W, and every comparison that places s
  against NE, F, P, B or G_exp is made in serial arithmetic (section 6.1),
  like the held flags, so a mark works unchanged across the wrap of s at
  2^32.

9 Flush
=======

Software flushes one stream k by writing COMMAND with the flush bit and k. The
flush point P becomes one past the highest position of k that is held or
refused, or NE when none is. When a commit is armed and k is attached in the
active copy but not in the shadow copy (detaching), P is at least B. Every
free position below P is decided, so holes leave as fills without waiting for
T, refused positions below P leave as fills as they always do, and the flush
is done when NE reaches P, that is when every position below P has been
released. Behind a stalled output this can be before their packets and fills
have left (section 7.4). STATUS.flush is set while the flush runs. A
completed flush counts in the flushes counter. The other streams run on
unchanged.

A flush is refused when a flush is running, when k >= NUM_STREAMS, or when k
is attached neither in the active copy nor, with a commit armed, in the
shadow copy. A refused flush gets pslverr, counts in the refused counter,
sets the refused cause and sets STATUS.flush_error, which stays set until the
next accepted flush.

An arrival that meets a flush is classified against the window as it stands
after the flush step, so a packet below P that is free is late, and one for a
held or refused position is a duplicate. A packet without a slot committed
below P after the flush step is late and sets no mark.

10 Table and commits
====================

10.1 Entries and table access
-----------------------------

The table has 1,024 entries indexed by {source, group}, the source in index
bits 9:6. It is kept in two copies, active and shadow. An entry word has the
same layout in the table and on APB, as follows.

=======  ===========  ====================================
Bits     Field        Meaning
=======  ===========  ====================================
31       valid        entry routes its source and group
30       reserved     reads 0
29:24    stream       stream number
23:18    reserved     reads 0
17:16    port         output port
15:0     destination  destination node ID
=======  ===========  ====================================

An entry with the valid bit clear is unrouted. Shadow entry e is read and
written at 0x1000 + 4e and active entry e is read at 0x2000 + 4e. A write to
the active copy gets pslverr. A shadow write needs pstrb = 4'b1111 and is
refused with pslverr, changing nothing, when any of the following holds:

- a commit is in progress (armed, retiring or copying),
- the entry is valid and its stream is NUM_STREAMS or more,
- the entry is valid and its port is NUM_PORTS or more,
- the entry is valid and another valid shadow entry maps to the same stream.

Rewriting an entry at the same index with the same stream and another port or
destination is allowed. Refused table writes are not counted. During the table
clear after reset table accesses wait (section 10.6) instead of failing.

10.2 Route records
------------------

Because of the write rule each stream has at most one valid entry per copy.
A stream is attached in a copy when such an entry exists. Its route in that
copy is the source and group of the entry index and the port and destination
of the entry. The route of stream k for sequence s is its route in the shadow
copy when a commit is armed and s >= B, and in the active copy otherwise.

10.3 Arming
-----------

A commit is started by writing COMMAND with the commit bit. It is refused
(pslverr, refused counter, refused cause) while a commit is in progress or the
table clear runs. Otherwise it arms with epoch E + 1 and a boundary B chosen
from N (register BOUNDARY) as below.

=======================================================  ============  =====================
Condition at arming                                      B             Effect on G and G_exp
=======================================================  ============  =====================
no stream attached in the active copy, or G unset        N             both set to N - 1
N - G > 0                                                N             none
N - G <= 0                                               G + 1         none, late commit
=======================================================  ============  =====================

The first row is a re-base. It lets software restart the station after an
outage or a jump of the time base: detach every stream, flush any stream that
waits, then attach at the new count. A late commit counts in the late
commits counter and sets the late commit cause.

At arming, every stream attached in the shadow copy but not in the active copy
gets NE = B, an empty window, F = B and no flush. Arming is ordered with
lookups. A lookup whose update of G comes before the arm uses the old state,
and one after it uses the armed state. No lookup is split across the arm.
Because G counts every checked header, no header at or past B has been looked
up when a commit arms.

10.4 Operation while armed
--------------------------

From arming until the copies swap, a lookup of sequence s reads the shadow
copy when s >= B and the active copy otherwise. The route and output epoch of
every packet, real or fill, follow the same rule. A stream attached in both
copies continues, and its head takes the shadow route (port, destination,
source and group) when NE reaches B. A stream attached only in the active copy
runs up to B - 1 and then stays idle, because positions from B on never become
due for it. A stream attached only in the shadow copy starts at B. Refused
marks follow the same rule as held flags (section 8.4).

10.5 Retirement and copy-back
-----------------------------

The commit retires when every stream attached in the active copy has
NE >= B. The copies then swap roles and E becomes E + 1. The entries written
since the previous commit are copied from the new active copy into the new
shadow copy, after which both copies are equal. The commit is done when this
copy completes. Then the STATUS bits of the commit clear and the commit done
cause is set, and a new commit or table write is accepted.

After retirement a packet with s < B is late for every attached stream. In
normal traffic a commit retires about L slices after G reaches B, plus T where
a hole waits at B. A stalled output delays retirement until it drains or is
disabled.

10.6 Table clear
----------------

After reset both copies are cleared, which takes 1,024 cycles, and
STATUS.clearing is set. Until the clear completes every lookup answers
unrouted, every commit command is refused, and every APB table access waits
with pready low and is served when the clear completes.

11 Buffer ownership and caps
============================

The buffer holds NUM_SLOTS slots of 1 KiB. Every slot is in exactly one of
the states below.

=============  ==================================  =====================================
State          Entered when                        Left when
=============  ==================================  =====================================
free           returned to the free list           granted to an input
being written  granted to an input                 held by its stream, or freed
held           its packet is held by a stream      released to an output
being read     released to an output               last beat read, or discarded
=============  ==================================  =====================================

A grant needs a free slot, the stream of the packet below the stream cap and
its output port below the output cap. A request whose stream or output is at
its cap is refused in the same cycle, and a request below both caps that
finds no free slot waits for one, within the admission bound (section 5). The counts are kept from the owner of
each slot (stream and output of its packet), incremented at the grant and
decremented when the slot returns to the free list. Requests from the inputs
are served round-robin, at most one grant per cycle. Lowering a cap stops
further grants until the counts fall below it and reclaims nothing.

A slot returns to the free list only when a free was asked for it and every
staged write of its packet has reached the buffer. An input frees a slot
that it owns (truncated, or dropped at commit) after its last staged beat of
that packet. An output frees a slot after its last beat has been read, or at
once for a release that it discards. A read of beat i of a slot always comes
after the write of beat i of the packet in it.

12 Output disable and stall
===========================

An output is enabled by its bit in OUTPUT_EN. When the bit goes low, a packet
whose header has already been presented (tvalid high) stays on the wire until
its tlast handshake and keeps its slot, because AXI4-Stream does not allow
tvalid to be withdrawn. From the cycle the bit is low the output keeps
picking releases at full rate, also while that packet is stuck, and frees
each released slot at once without sending it. Packets read but not yet
presented are dropped and their slots freed after their reads complete. Every
packet dropped in this way, real or fill, counts in the discarded counter.
tvalid stays low once the started packet has ended. This lets software empty
the streams of a failed destination so that a commit can move them. When the
bit goes high again the output sends from the first release that it
requests with the bit high. The fate of a release is fixed when the output
requests it, so a release requested while the bit was low is discarded and
counted even when its answer arrives after the bit has gone high again. An
answer follows its request within 16 cycles.

An output is stalled in a cycle when tvalid is high and tready low in that
cycle and in each of the STALL_LIMIT cycles before it. Its bit of
OUTPUT_STALL follows this condition exactly one cycle late. The bit rises in
the cycle after the first cycle in which the condition holds and falls in
the cycle after the first cycle in which it no longer holds. The output stall
cause is set when the bit rises, so IRQ_STATUS shows it, and irq with it when
it is enabled, from two cycles after the condition begins.

13 Drop causes and counters
===========================

Every input packet is sent or counted under exactly one of the causes below.

=========================================  ===============  ===========
Cause                                      Decided at       Counter
=========================================  ===============  ===========
header checksum, version or size bad       input            malformed
truncated, oversized or partial tkeep      input            malformed
entry not valid                            lookup           unrouted
more than J ahead of G                     lookup           sequence error
at a cap, or no slot within ADMIT          input            no slot
behind NE, or at a decided position        lookup, commit   late
position already held or refused           lookup, commit   duplicate
beyond the window                          commit           overrun
released to a disabled output              output           discarded
=========================================  ===============  ===========

A packet without a slot is counted when it is refused at a cap or its
admission bound ends. Its
classification at commit (section 8.1) adds no count, so the late, duplicate
and overrun counters count only packets that were not counted as no slot.
The discarded counter also counts fills discarded at a disabled output. The
fills counter counts fill packets sent on an enabled output, among them the
fill that replaces a packet counted as no slot (section 8.4). Late commits,
refused commit and flush commands, and completed flushes have counters of
their own. Every counter is 32 bits and saturates at 0xFFFFFFFF. A counter can
advance by up to four in one cycle. A write to a counter clears its bytes with
strobes high, whatever the write data. A counter is updated a few cycles after
its event, so tests compare counters once traffic has drained.

14 Interrupt
============

IRQ_STATUS holds eight sticky causes, set by their events and cleared by
writing 1 to them. The causes are listed below.

===  ==============  =============================================
Bit  Cause           Set when
===  ==============  =============================================
0    commit done     a commit completes its copy-back
1    refused         a commit or flush command is refused
2    late commit     a commit arms as a late commit
3    malformed       a malformed packet is counted
4    sequence error  a sequence-error header is counted
5    no slot         a packet is dropped for want of a slot
6    overrun         an overrun is counted
7    output stall    an output becomes stalled
===  ==============  =============================================

When an event and a clear of its bit meet in one cycle, the bit stays set.

15 Registers
============

15.1 Register map
-----------------

Every register is 32 bits wide. The map is given below, with reset values.
Unlisted bits read 0 and ignore writes.

=======  ==============  ==============  ===============  ==========================================
Address  Name            Access          Reset            Fields
=======  ==============  ==============  ===============  ==========================================
0x000    ID              RO              0x43505201       identification
0x004    RUN             RW, locked      0x00000102       [1:0] size code, [15:8] version
0x008    TICK            RW, locked      0x00000040       [15:0] cycles per microsecond tick
0x00C    LAG             RW, locked      0x00000004       [4:0] L
0x010    TIMEOUT         RW              0x00000064       [9:0] T in ticks
0x014    JUMP            RW              0x00000004       [4:0] J
0x018    ADMIT           RW              0x00000400       [15:0] admission bound in cycles, 64 to 65,535
0x01C    STREAM_CAP      RW              0x00000010       [8:0] slots per stream
0x020    OUTPUT_CAP      RW              0x00000060       [8:0] slots per output
0x024    STALL_LIMIT     RW              0x00001000       [19:0] cycles
0x028    OUTPUT_EN       RW              0x0000000F       [3:0] output enables
0x030    BOUNDARY        RW              0x00000000       [31:0] N for the next commit
0x034    COMMAND         WO, reads 0     0x00000000       bit 0 commit, bit 1 flush, [13:8] stream
0x040    STATUS          RO              0x00000020       see section 15.2
0x044    STATION_SEQ     RO              0x00000000       G, 0 while unset
0x048    ARMED_BOUNDARY  RO              0x00000000       B of the armed or last commit
0x050    IRQ_STATUS      RW1C            0x00000000       [7:0] causes, section 14
0x054    IRQ_ENABLE      RW              0x00000000       [7:0] cause enables
0x058    OUTPUT_STALL    RO              0x00000000       [3:0] output stalled now
0x080    COUNTER 0-11    RO, W clears    0x00000000       one word each, section 15.2
0x1000   SHADOW 0-1023   RW              0x00000000       table entries, section 10.1
0x2000   ACTIVE 0-1023   RO              0x00000000       table entries, section 10.1
=======  ==============  ==============  ===============  ==========================================

Only NUM_PORTS bits of OUTPUT_EN and OUTPUT_STALL exist, and OUTPUT_EN resets
to all of them set. STATUS reads 0x00000020 straight after reset because the
table clear runs.

15.2 Fields
-----------

The STATUS fields are listed below. A commit is in progress while bit 0, 1 or
2 is set.

=======  ============  ==============================================
Bits     Name          Meaning
=======  ============  ==============================================
0        armed         a commit is armed
1        retiring      armed has cleared and the swap is pending
2        copying       copy-back of dirty entries runs
3        flush         a flush runs
4        g_valid       G is set
5        clearing      table clear after reset runs
6        attached      some stream is attached in the active copy
7        flush_error   the last flush command was refused
31:16    epoch         E
=======  ============  ==============================================

The counters sit at 0x080 + 4i, with i as below.

==  ================  ==================================================
i   Counter           Counts
==  ================  ==================================================
0   malformed         malformed packets
1   unrouted          headers whose entry is not valid
2   sequence error    headers more than J ahead of G
3   no slot           packets refused at a cap or without a slot within ADMIT
4   late              late packets with a slot or dropped at lookup
5   duplicate         duplicate packets with a slot or dropped at lookup
6   overrun           packets with a slot beyond the window
7   fills             fill packets sent on an enabled output
8   discarded         releases dropped at a disabled output, real or fill
9   late commits      commits armed at G + 1
10  refused           commit and flush commands refused
11  flushes           flushes completed
==  ================  ==================================================

COMMAND starts a commit (bit 0) or a flush of stream [13:8] (bit 1). A write
with both bits set gets pslverr and is not counted. A write with neither bit
set has no effect.

15.3 Write rules
----------------

Every register write honours pstrb, so bytes with the strobe low keep their
old value, and the range checks apply to the merged value. Table entries and
COMMAND need pstrb = 4'b1111, otherwise pslverr. A write that fails a rule
below gets pslverr and changes nothing. Such refusals are not counted.

- RUN, TICK and LAG are locked. They can be written only while no stream is
  attached in the active copy and no commit is in progress, because they
  change the meaning of state already held.
- RUN with size code 3, TICK below 2, LAG outside 1 to 16 or below J, TIMEOUT
  outside 1 to 1000, JUMP outside 1 to L, STREAM_CAP or OUTPUT_CAP of 0 or
  above 256, and ADMIT below 64 are out of range.
- A write to a read-only register (ID, STATUS, STATION_SEQ, ARMED_BOUNDARY,
  OUTPUT_STALL, an active entry) gets pslverr.
- An address that is not in the map reads 0 and writes nothing, both with
  pslverr.

TIMEOUT, JUMP, ADMIT, the caps, STALL_LIMIT and OUTPUT_EN take effect at once
under traffic, without reversing a fill decision already made.

16 Reset
========

There is one clock domain, so a reset always resets the whole block. rst_n is
sampled on the rising edge of clk, and one cycle low is enough. While rst_n is
low every tready, tvalid, pready and irq is low, and no port accepts a
transfer.

Reset ends with every stream detached, G unset, counters zero, registers at
their reset values and the table clear running. Packets inside the block are
lost without being counted. A packet cut on an output by the reset ends
without tlast, and every input takes its next beat as a header, so a source
that continues a packet across the reset sends a beat that is checked as a
header.

In the first cycle after reset an APB register access completes at once and
a table access waits until the clear completes. An input beat in that cycle
is accepted, and its lookup answers unrouted.

17 Requests that meet
=====================

The table below gives the outcome wherever two requests can meet on one
address or resource. Where the order is free, the last column states what
holds either way, and the reference model accepts every allowed outcome.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Outcome
   * - Commit of s and the fill decision of s, same stream
     - Exactly one of them leaves. A commit before the decision is held, and
       one after it is late.
   * - Two packets with the same sequence for one stream, in the same or
       nearby cycles
     - Exactly one is held. The other is a duplicate, or late if the first has
       already been released. Which one is held is free. When one of them has
       no slot, the one committed first decides: the packet with a slot first
       is held and the other has no further effect, and the packet without a
       slot first marks the position refused, and the other is a duplicate and
       the position leaves as a fill.
   * - Flush and an arrival for the same stream
     - The arrival is classified against the window after the flush step. A
       packet committed before the flush step is held and counts towards P.
   * - Flush step and commit arm in the same cycle
     - The arm is taken first, so the flush sees the armed state.
   * - Table write while a commit is in progress
     - pslverr, no change, not counted.
   * - Commit command while a commit is in progress or the clear runs
     - Refused, pslverr, refused counter and cause.
   * - Flush command while a flush runs
     - Refused, pslverr, refused counter and cause, STATUS.flush_error set.
   * - APB counter clear and increment in the same cycle
     - The counter holds the increment of that cycle afterwards (clear, then
       add).
   * - IRQ_STATUS write of 1 and a new event of that cause in the same cycle
     - The bit stays set.
   * - Arm and a lookup
     - Ordered at the update of G. Every header looked up before the arm has
       s < B, so it reads the active copy under either order.
   * - Retirement and a lookup
     - A lookup with s >= B gets the same route before and after the swap. A
       lookup with s < B is dropped either way, as late before the swap, and
       as late or unrouted after it.
   * - Output disable and a packet on the wire
     - A packet whose header is presented completes to tlast and keeps its
       slot. Later releases are discarded and freed at once.
   * - Free of a slot and staged writes to it
     - The slot returns to the free list only after its staged writes are
       complete, so it is never granted while a write is pending.
   * - Two or more frees in one cycle
     - Every free is taken, none is lost. The order in which the slots return
       to the free list is free.
   * - Grant and the end of the admission bound in the same cycle
     - The grant wins while the request is still up, and the packet proceeds.
       Once withdrawn a request gets no grant.
   * - Release of a head at a route switch (NE reaches B)
     - NE = B - 1 leaves by the active route, B by the shadow route. The
       releasable bit of the stream is high on at most one output, and it is
       held low after a release until the new head has been evaluated, so no
       head leaves twice and no head leaves before it is releasable.
   * - Commits of two inputs, or releases of two outputs, in one cycle
     - The stream unit takes one event per cycle, round-robin within each
       kind. Every result above holds in any order.
   * - Commit and release on one stream in nearby cycles
     - One event per cycle in arbitration order. A commit taken after the
       head has passed s is late.
   * - Commit without a slot and a release, flush step or arm on its stream
     - Ordered like any commit. Taken before the release of the head, a
       packet at NE + W overruns and moves F. Taken after it, its position is
       in the window and is marked refused. A packet without a slot at a
       decided head is late on either side of its release. An
       overrun is classified the same on either side of a flush step or an
       arm. A mark set before a flush step counts towards P, and a commit
       below P taken after the flush step is late and sets no mark. A mark
       set before an arm that attaches the stream is cleared by the arm, and
       a commit taken after that arm is classified against the new context.
   * - Refused mark and the release of its position, or a later packet for it
     - A refused head becomes releasable only after the commit step that
       marks it, so its release sees the mark, sends a fill and clears the
       mark. A packet for s taken after the mark is a duplicate, or late
       after the release. An early check made before the mark is set lets the
       packet through, and it is then a duplicate at its commit. It is
       counted once either way.
   * - Headers of two inputs looked up in one cycle
     - Looked up one after the other in arbiter order. G, sequence errors and
       resync follow that order, and either order is allowed.
   * - TIMEOUT write while a hole waits
     - The new T applies from the next tick. A decided fill stays decided,
       because G_exp never moves backwards.
   * - Lookup or APB table access during the table clear
     - Lookups answer unrouted. APB table accesses wait for the end of the
       clear.
   * - Reset and any request
     - Reset wins. Nothing is accepted while rst_n is low.

18 Performance targets
======================

The targets below are measured by the top-level tests of make test. Each is
defined as follows.

.. list-table::
   :header-rows: 1
   :widths: 8 40 52

   * - No.
     - Target
     - Measurement
   * - 1
     - All four inputs carry 10 Gb/s of 1,024-byte packets, each stream's
       packets displaced by up to three positions, outputs ready. No packet is
       dropped or filled over 20,000 packets per input.
     - One 33-beat packet every 54 cycles per input. Every drop counter and
       the fills counter read zero at the end, and every packet leaves once,
       in order per stream.
   * - 2
     - First output beat within 32 cycles of the last input beat, for an
       in-order packet at an idle output.
     - From the cycle of the tlast handshake on the input to the cycle of the
       header handshake on the output, outputs ready, at each payload size.
   * - 3
     - A hole is filled no earlier than its timeout (1 us to 1 ms) and within
       128 cycles after it. The target governs holes only: a refused position
       (section 8.4) leaves as a fill without waiting for the timeout.
     - From t_due, the cycle in which the lookup that moved G to s + L
       completes, to the fill decision. The decision lies between T x TICK and
       T x TICK + 128 cycles after t_due. Observed at the ports, a packet
       committed before t_due + T x TICK is held, and one whose header is
       accepted after t_due + T x TICK + 128 plus the ingress latency is late.
       The first fill beat at an otherwise idle output follows the decision
       within 24 cycles.
   * - 4
     - Under the load of target 1, 1,000 random commits and 200 flushes give
       no misrouted, duplicated or unaccounted packet.
     - Every packet leaves on the port, with the destination and epoch, of the
       route of its own sequence. Invariants 1 and 6 hold at the end.

Several holes that expire together on one output are decided together and
then leave one after another, so target 3 is read at the decision and not at
the wire.

19 Known limitations
====================

The specification has the following limitations.

- A board whose count drifts ahead one slice at a time stays within J at
  every step and still drags G. Holes of the other streams then become due
  early, and their packets arrive late and are replaced by fills.
- A flush of a detaching stream with B far ahead of NE emits B - NE fills on
  its output.
- After a pause of all inputs longer than J slices, the first three
  consistent headers are sequence errors and are dropped. Their positions are
  filled.
- Packets inside the block at a reset are lost without a count.
- A packet refused a slot marks its position refused, so a copy of it sent
  again later is dropped as a duplicate, even when a slot is free by then,
  and the position leaves as a fill (section 8.4).

20 Protocol model results
=========================

The stream protocol and the stream update pipeline were model-checked in
Murphi before the stream RTL was written, and again after the commit of a
packet refused a slot and the refused mark of section 8.4 were specified.
Both models are kept in dv/protocol and are run by make model, outside make
ci. Each checks consecutive output per stream, that no packet leaves twice,
that every packet sent is either sent on or dropped with a counted cause,
that every packet leaves by the route and epoch of its own sequence, and that
a release request always finds a releasable head. Both also check that no
position is ever both held and refused and that no refused mark is left once
everything due has left. A liveness property states that from every reachable
state a state can be reached in which everything due has left. This also
rules out deadlock.

20.1 Sizes and results
----------------------

The two models were checked at the sizes below. The state counts and run
times were measured with make model, which runs each verifier on two threads,
while the machine also ran other jobs (load average 10 to 25 on eight cores),
so the times are upper figures.

.. list-table::
   :header-rows: 1
   :widths: 22 50 14 14

   * - Model
     - Size
     - States
     - Time
   * - Stream protocol
     - 2 streams, 2 inputs and 2 outputs, window 2, L = 2, J = 1, sequence
       modulus 32 with the run crossing the wrap, 3 packets per source, one
       commit, at most one duplicate, held-back packet, flush or packet
       refused a slot per run. Duplicates, held-back packets and packets
       refused a slot come from input 0, and a duplicate can itself be
       refused a slot.
     - 1,871,651
     - 120 s
   * - Stream pipeline
     - 1 stream moving from output 0 to output 1 at B = 2, 2 committing
       inputs, 2 releasing outputs, window 2, L = 1, 4 packets, at most one
       duplicate, held-back packet or flush and at most one packet refused a
       slot per run
     - 363,662
     - 57 s

The protocol model treats every unit as a process exchanging messages. Its
commit is tried in four table scenarios: a stream moving to the other output
while another attaches, a stream detaching while another stays, two sources
swapping streams and ports, and a re-base from an empty table. Input 0 feeds
the stream that moves in the first and the one that detaches in the second.
The boundary is tried at N = G, which arms as a late commit, and at
N = G + 2. G_exp follows G in single steps at any time, which covers every
timeout. A packet refused a slot passes the early check and is committed
without a slot, so it meets every commit, release, flush step and arm that a
packet with a slot meets.

The pipeline model advances one clock cycle per step. It has the arbiter with
the order of section 8 of the Campobasso-PR Microarchitecture, the flop
context updated in one cycle, the slot pointer RAM whose write is seen by a
read in the next cycle, and the registered expiry flag and releasable vector.
The refused marks are kept in the flop context beside the held flags and
enter the releasable vector as held flags do. The model also checks that a
refused head is released within 6 cycles in which the arbiter takes no other
event, the commit to releasable budget of the Campobasso-PR
Microarchitecture, section 8, so it never waits for G_exp.

The new checks were seen to fail on deliberate faults in copies of the
pipeline model. With the refused mark left out of the registered releasable
vector, the model reports a refused head that waits beyond the pipeline. With
a packet that has a slot held at a refused position, it reports a position
both held and refused. With the mark left set by the release, it reports a
release request that the stream does not expect.

20.2 Findings and decisions
---------------------------

The pipeline model found one fault before the stream RTL was written. With
the releasable entry masked for one cycle after a release, the entry was
recomputed from the new head but from the expiry flag of the old head. An
output then released a fill for a head that was neither held nor expired. The
entry is now held low for two cycles after a release, and both models pass.

The models found no fault in the commit of a packet refused a slot or in the
refused mark of section 8.4. The following rules were settled while writing
the models:

- A packet looked up for a detaching stream before retirement can commit
  after it. It is classified against the stream context, which is kept after
  the detach, and is late because s < B <= NE.
- A packet beyond the window whose position is already decided (below F) is
  late, not an overrun, because the first row of the classification wins.
- F only moves forward. An overrun at s sets F to the later of F and s + 1.
- An output needs no way to withdraw a release request. A releasable head
  stays releasable until it is released, and each output has one request
  outstanding, so a request made from the registered vector is always still
  valid when the stream takes it. A refused head follows the same rule,
  because a mark is cleared only by the release of its position.
- The boundary check depends on G counting every header that reads the table.
  When only routed headers move G, the protocol model arms a boundary at or
  behind a header already looked up.
- A packet refused a slot is accounted once, when it is dropped. Its commit
  sets a mark or moves F and is never accounted again, and the fill that
  replaces a refused position is one more position leaving, not a packet.
- A mark is set only for a stream attached for s. Every mark set on a
  detaching stream lies below B and leaves before the commit retires, as
  section 8.4 states, so no mark is left on an idle stream.

20.3 What the models leave out
------------------------------

The models were cut to finish within five minutes. They leave out the states
before the first commit (G unset), the resync rule, malformed packets, the
table clear, table writes and copy-back, more than one commit, more than one
duplicate, held-back packet or flush in a run, buffer slots and caps, the
admission bound, output disable and stall, counters and interrupts. In the
protocol model a packet refused a slot takes the place of the one disturbance
of the run, except that a duplicate can itself be refused a slot, so a
refused position offered again with a slot is reached only in the pipeline
model, as is a flush step that meets a mark. Input 1 is never disturbed, so
the stream that attaches in the first scenario and the one that stays in the
second meet only a flush. Overrun is reached only with the window of 2. The
models do not check that a fill decision is final, because a real packet held
instead of a decided fill breaks none of the properties above. That rule and
the recovery through the force point are left to the top-level timeout and
output stall tests. The pipeline model takes the refused mark from
section 8.4, not from the stream RTL.
