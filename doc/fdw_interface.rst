==========================================================
Campobasso-PR Weighting Engine Interface Specification
==========================================================

1 Overview
==========

The weighting engine (cpr_fdw_top) applies a per-antenna fractional delay
and a complex calibration weight to channelized samples. It takes packets in
the format of the router's output, multiplies every sample by a weight that
depends on the packet's antenna, channel and time slice, and sends one packet
out for every packet it accepts. The delay of each antenna follows a linear
model in the time slice, so software loads a model now and then and the
engine tracks it in between. The engine is usable alone and needs no router
RTL.

Weights come from two tables, a context map and an antenna model, each held
as an active and a shadow copy. Software writes the shadow copies over APB4
and commits them at a sequence boundary while traffic flows. Every packet is
weighted wholly by the epoch of its own sequence.

The engine runs on one clock of 64 MHz with one synchronous active-low reset.

1.1 Terms
---------

The symbols below are used throughout.

======  ===================================================================
Symbol  Meaning
======  ===================================================================
P       payload beats per packet, 8, 16 or 32 from RUN.size
A, C    antennas and channels per packet, powers of two from LAYOUT
T       time samples per channel and antenna, T = 8P / (A C), at least 8
n       sequence number of a packet (header bytes 4 to 7)
H       highest sequence among looked-up headers, unset after reset
E       weight epoch of the active copies, 16 bits, 0 after reset
B       boundary of the armed or retiring commit
R       boundary of the last retired commit, kept for the stale check
K       back limit, 4,096 slices, fixed
J       jump limit, register JUMP
LAG     retirement lag in slices, register LAG
======  ===================================================================

Sequence comparisons use serial-number arithmetic modulo 2^32. The serial
difference d(a, b) is a - b taken as a signed 32-bit value, and a is ahead
of b when d(a, b) > 0.

2 Invariants
============

1. Every input packet either leaves exactly once, or is counted exactly once
   as malformed, sequence error, unmapped or stale (section 8). A packet that
   leaves has exactly one header beat and P payload beats.
2. Every packet is weighted wholly from one copy of each table, and its
   output header carries the epoch of that copy. A commit with boundary B
   applies to every packet with n at or after B, and to none before it. A
   re-base (section 7.3) is the exception in two ways. It applies only to
   the packets looked up after it. It also forgets R, so a packet before the
   boundary of the last retired commit that is looked up while the re-base
   is armed is not stale, and when it also lies before the re-base boundary
   it is weighted by the active epoch, which is the epoch of that commit.
3. Packets leave in the order in which their headers were taken.
4. The output is a function of the input bytes, the tables and the
   registers as given in sections 5 and 6, with no other rounding.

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
s_axis_tkeep     in         32     byte valid, a low bit zeroes its byte
s_axis_tlast     in         1      last beat of the packet
===============  =========  =====  ========================================

s_axis_tready is a register output and never depends on m_axis_tready in the
same cycle. While the output is ready it stays high, so the input takes one
beat in every cycle, with two exceptions: the completion of a truncated
packet, whether or not it is dropped, or of a stopped packet (sections 5.2
to 5.4) can hold tready low for up to P + 2 cycles, and tready falls when
the output has been stalled long enough to fill the data FIFO.

3.3 Packet output
-----------------

The output is an AXI4-Stream master of the same width.

===============  =========  =====  ========================================
Port             Direction  Width  Meaning
===============  =========  =====  ========================================
m_axis_tvalid    out        1      beat valid
m_axis_tready    in         1      beat taken when tvalid and tready are high
m_axis_tdata     out        256    beat
m_axis_tkeep     out        32     all ones
m_axis_tlast     out        1      last payload beat
===============  =========  =====  ========================================

tvalid, tdata, tkeep and tlast never depend on m_axis_tready in the same
cycle. Once tvalid is high it stays high with the beat unchanged until the
beat is taken.

A packet whose input beats came without gaps, header to tlast, leaves
without gaps: from its header beat to its tlast beat, m_axis_tvalid stays
high in every cycle that follows a cycle with m_axis_tready high. To keep
this rule the header waits in the engine until the weight of the first
payload beat is ready. A packet whose input had a gap can have tvalid low
between its beats.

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

Register accesses complete without wait states. Table operations and the
first accesses after reset take wait states (section 9).

3.5 Interrupt
-------------

The interrupt is one level output.

======  =========  ==================================================
Port    Direction  Meaning
======  =========  ==================================================
irq     out        OR over IRQ_STATUS AND IRQ_ENABLE, from a register
                   (section 8.2)
======  =========  ==================================================

4 Packet format
===============

4.1 Header
----------

Every packet starts with one 32-byte header beat in the format of the
router's output header. Multi-byte fields are big-endian. The fields are
listed below.

========  ========  ==================  =====================================
Byte      Bits      Field               Input handling
========  ========  ==================  =====================================
0         7:0       version             must equal RUN.version
1         3:0       source              map index bits 9:6
2         5:0       group               map index bits 5:0
3         1:0       size code           must equal RUN.size, code 3 invalid
4 to 7    31:0      sequence n          used
8         7:0       flags               carried
9         0         weighted flag       written 1 on output
9         7:1       reserved            carried
10, 11    15:0      checksum            checked, rewritten on output
12 to 15  all       router fields       carried
16, 17    15:0      weight epoch        written on output
18 to 31  all       reserved            carried
========  ========  ==================  =====================================

Other bits of bytes 1 to 3 are carried and have no effect. The size code
selects P: code 0 gives 8 payload beats (256 bytes), code 1 gives 16 and
code 2 gives 32.

4.2 Checksum
------------

The 32 header bytes form 16 big-endian words, word i being byte 2i shifted
left by 8 OR byte 2i+1. The ones'-complement sum of the 16 words, checksum
included, must be 0xFFFF. The output checksum is the ones' complement of the
ones'-complement sum of the other 15 output words.

4.3 Samples
-----------

A payload beat carries eight complex samples. Lane l (0 to 7) is
tdata[32l+31:32l]. Its in-phase part I is tdata[32l+15:32l] and its
quadrature part Q is tdata[32l+31:32l+16], both 16-bit two's complement.

A payload holds A antennas by C channels by T time samples, time fastest,
so 8P = A C T. With P = 2^p, A = 2^a and C = 2^c, payload beat b (0-based
after the header) carries antenna index b >> (p - a) and channel index
(b >> (p - a - c)) mod C. The antenna number is A0 plus the antenna index,
where A0 comes from the packet's map entry.

5 Framing
=========

5.1 Normal packets
------------------

An input packet is one header beat followed by P payload beats, the last
with tlast. The first beat after reset and the first beat after every tlast
is a header. The header checks are the checksum rule, the version and the
size code. Every input byte whose tkeep bit is low is taken as zero before
any check or arithmetic, header included.

5.2 Repair
----------

A packet that passes the header checks and its lookup (section 7.2) leaves
with exactly P payload beats, whatever its framing:

- Truncated: tlast comes before payload beat P - 1, or on the header. The
  missing payload beats are sent as zero samples, weighted as any other.
- Oversized: payload beat P - 1 has no tlast. The beats after it are taken
  and discarded up to and including the next tlast.
- Partial tkeep: a beat has some tkeep bit low. Its bytes are taken as zero.

Each such packet is counted once as malformed and sets the malformed cause,
whatever the number of faults, and it leaves.

5.3 Drops
---------

A packet that fails a header check is dropped, counted once as malformed and
sets the malformed cause. A packet whose lookup returns sequence error,
stale or unmapped is dropped and counted once under that result. A dropped
packet's beats are taken and discarded up to and including tlast, and
framing faults of a dropped packet are not counted.

5.4 Stopped input
-----------------

A packet is open from the edge at which its header is taken without tlast
until the edge at which its tlast or its payload beat P - 1 is taken. An
open packet waits in every cycle in which s_axis_tvalid is low and
s_axis_tready is high. The wait count of the packet restarts at every beat
taken and holds in cycles with tready low, so an output that stalls and
fills the data FIFO never trips the limit.

When the wait count reaches INPUT_STOP, the packet is stopped at the end of
that waiting cycle. The engine then completes it as a truncated packet
(section 5.2): the missing payload beats are sent as zero samples, the
packet is counted once as malformed and sets the malformed cause, and it
leaves. A stopped packet also sets the input stop cause (section 8.2). A
stopped packet that is dropped (section 5.3) is completed and discarded, is
not counted again, and still sets the input stop cause.

The rest of the stopped packet, when it comes, is taken and discarded up to
and including its next tlast. Its beats are not headers, are not counted in
any counter and are not subject to the limit. Note that a source which
starts a new packet after a stop without ending the stopped one loses that
new packet as the tail.

INPUT_STOP = 0 turns the limit off. The reset value of 256 cycles (4 us) is
far above the gaps of a few cycles that a MAC's clock crossing makes, and
below the hundreds of cycles of one slice, so a lost link holds a commit's
swap for less than about one slice. A write of INPUT_STOP takes effect at
the edge after it completes and does not restart the count of an open
packet. If the count already equals or exceeds the new limit, the packet is
stopped at the end of its next waiting cycle.

A stopped packet's input is complete once its zero beats have entered the
engine. For the locked registers (section 9.4) it stays held until the
tlast of its discarded tail is taken, as an oversized packet does. A reset
forgets the stopped packet, so a tail that comes after a reset is taken as
a new packet whose first beat is a header (section 10).

6 Weights
=========

6.1 Units and widths
--------------------

The tables hold the fields below. Signed fields are two's complement.

==================  ========  ==========  =================  ==========================
Field               Table     Bits        Unit               Meaning
==================  ========  ==========  =================  ==========================
valid               map       1                              entry in use
first antenna A0    map       8                              antenna of index 0
frequency F0        map       40          2^-10 Hz           sky frequency of channel 0
gain g              model     16          2^-16              0 masks the antenna
phase offset theta  model     32          2^-32 turn
reference slice n0  model     32          slice
delay tau0          model     44, signed  2^-52 s            delay at n0
rate tau1           model     32, signed  2^-60 s per slice  delay change per slice
channel step DF     register  32, signed  2^-10 Hz           CHANNEL_STEP
SHIFT               register  5                              output scaling
==================  ========  ==========  =================  ==========================

The delay range is -2^43 to 2^43 - 1 units of 2^-52 s (about +-1.95 ms),
the rate range about +-1.86 ns per slice, and the frequency range 0 to
2^40 - 1 units of 2^-10 Hz (about 1.07 GHz).

6.2 Delay
---------

For a packet of sequence n and an antenna with model (tau0, tau1, n0), the
delay is formed as below, with every step exact on integers.

1. delta = n - n0, taken as a signed 32-bit value.
2. S = tau0 * 2^8 + tau1 * delta.
3. tau = floor(S / 2^8).
4. When tau > 2^43 - 1 it becomes 2^43 - 1, and when tau < -2^43 it
   becomes -2^43. Either case is a range error of the packet.

A packet is counted once as a range error, and sets the range cause, when
the delay of any of its antennas is out of range. It is still sent. The
count is made when the weight of the packet's last payload beat is formed,
before the packet leaves.

6.3 Frequency and phase
-----------------------

For channel index c of the packet the sky frequency is f = F0 + c * DF,
exact as a signed value. The phase in units of 2^-32 turn is

  phi = (theta + floor((f * tau mod 2^62) / 2^30)) mod 2^32

where f * tau is the exact signed product and mod gives a result in 0 to
2^62 - 1. This is theta plus the fractional turns of f times tau, since the
product is in units of 2^-62 turn.

6.4 Unit vector
---------------

The table Q(k) = round(2^17 sin(pi k / 2048)) for k = 0 to 1024 holds a
quarter wave, with Q(1024) = 131072. The phase is split as q = phi[31:30],
i = phi[29:20] and r = phi[19:0], and the steps are:

1. rho = floor(r * 411775 / 2^20), where 411775 = round(2 pi 2^16).
2. s0 = Q(i) and c0 = Q(1024 - i).
3. sa = s0 + floor((c0 * rho + 2^27) / 2^28).
4. ca = c0 - floor((s0 * rho + 2^27) / 2^28).
5. By quadrant, (cu, su) is (ca, sa) for q = 0, (-sa, ca) for q = 1,
   (-ca, -sa) for q = 2 and (sa, -ca) for q = 3.
6. cu and su are each limited to -131071 to 131071.

6.5 Weight
----------

The weight is w = g e^(-j 2 pi phi) with 18-bit signed parts:

  w_re = floor((g * cu + 2^15) / 2^16)
  w_im = floor((-g * su + 2^15) / 2^16)

A gain of 0 gives a zero weight, so a masked antenna leaves all-zero samples.

6.6 Samples
-----------

Every sample x = (I, Q) of a payload beat is multiplied by the weight of its
antenna and channel:

  y_re = I * w_re - Q * w_im
  y_im = I * w_im + Q * w_re

Each part is divided by 2^SHIFT with rounding half to even and limited to
-32768 to 32767. A sample with either part limited is a saturated sample.
Every saturated sample is counted and sets the saturation cause, when its
beat is weighted.

6.7 Accuracy
------------

The arithmetic above is the definition of the output. Against exact
evaluation of 2g e^(-j 2 pi (theta / 2^32 + f tau_exact)) in 18-bit units,
with tau_exact = tau0 2^-52 + tau1 2^-60 delta in seconds and f in hertz, the
error within the delay range is bounded as below.

=========================================  ==========================
Quantity                                   Bound
=========================================  ==========================
delay tau against tau_exact                less than 2^-52 s
phase phi against exact                    2^-22 turn + 2^-32 turn
each part of the weight against exact      2 LSB of 18 bits
=========================================  ==========================

The phase bound holds for an absolute frequency up to 2^30 Hz. The weight bound is measured
by the reference model over the ranges of section 6.1 (Campobasso-PR
Weighting Engine Verification Plan, section 3).

7 Tables, epochs and commits
============================

7.1 Copies
----------

The context map has 1,024 entries indexed by {source, group}, and the
antenna model 256 entries indexed by antenna number. Each has two copies.
One copy of each is active, and the other is the shadow. APB writes go to
the shadow. Both copies can be read over APB. After reset both copies of
both tables are cleared to zero (map entries invalid, gains 0). The clear
ends at the 1,024th rising edge after the last edge at which rst_n is low,
and STATUS.cleared is set at that edge. Every header looked up before then
is unmapped.

7.2 Lookup
----------

Every header that passes the header checks is looked up exactly two cycles
after the cycle in which it was taken. A lookup decides in the order below,
and the first matching row gives the result.

=============================================  =================  =============
Condition                                      Result             H
=============================================  =================  =============
H set and d(n, H) > J                          sequence error     unchanged
H set and d(n, H) < -K                         sequence error     unchanged
R kept and d(n, R) < 0                         stale              max(H, n)
map entry not valid, or A0 + A > 256           unmapped           max(H, n)
otherwise                                      accepted           max(H, n)
=============================================  =================  =============

H becomes n when it was unset, and otherwise the later of H and n. The
lookup of an accepted packet fixes its copy and epoch for all its reads:

- while a commit is armed or retiring and d(n, B) >= 0, the shadow copies
  with epoch E + 1,
- otherwise the active copies with epoch E.

A stale lookup, and any lookup while the clear after reset runs, still moves
H. R is forgotten once d(H, R) > K, so a kept boundary never makes every
packet stale after the sequence wraps.

7.3 Commit
----------

A commit is started by writing COMMAND with bit 0 set. A write with bit 0
clear has no effect. The boundary N is COMMIT_SEQ, and bit 1 asks for a
re-base. A command is refused when it completes on an edge at which one of
the following holds before the edge:

- a commit is retiring or copying back,
- a commit is armed and the command is not a re-base,
- the command is not a re-base, H is set and d(N, H) > J.

A refused command completes with pslverr, is counted as refused, sets the
refused cause and STATUS.refused, and changes nothing else. Otherwise it
arms as below.

===============================================  =========  =================
Condition                                        B          Effect on H
===============================================  =========  =================
bit 1 (re-base) set, or H unset                  N          H = N - 1, set
d(N, H) > 0                                      N          none
otherwise                                        H + 1      none, late commit
===============================================  =========  =================

A late commit is counted, sets the late commit cause and STATUS.late. A
re-base also forgets R. It is the recovery after the time base restarts, and
a kept R would then make every packet of the new time base stale. As a
consequence, a header before the boundary of the last retired commit that is
looked up while the re-base is armed is not stale. When its n also lies
before N, it takes the active copies and is weighted by the epoch of that
commit, which is the exception to invariant 2 of section 2. A re-base
accepted while a commit is armed replaces that commit, with the shadow
copies as they are, so software can recover when the armed boundary can no
longer be reached.

A command takes effect at the rising edge at which its APB write completes.
When a lookup falls on that same edge, the lookup comes first and the arm
sees the H that the lookup left. So a header taken at edge t is looked up
before a command completing at edge u when t + 2 <= u, and after it
otherwise.

7.4 Retirement and swap
-----------------------

An armed commit retires at the first lookup of a header with d(n, B) >= LAG
that is not a sequence error. It also retires at the edge at which the idle
count reaches IDLE while d(B, H) <= 1, so that no sequence between H and B
can turn stale. The idle count restarts at every lookup that is not a
sequence error, is held at zero while a packet of epoch E is in flight, and
counts every other cycle. A lookup on the edge at which the count would
reach IDLE comes first and restarts it. IDLE = 0 turns the idle rule off.
From retirement on, R = B and packets with n before B are stale (section
7.2). Because B never lies more than one slice ahead of H at retirement, R
can never be ahead of a later boundary. When d(H, B) > K already holds at
the retirement, R = B makes no header stale, because every header that is
not a sequence error lies at or after H - K, and R is then forgotten by the
rule of section 7.2.

A packet is in flight from its lookup until its last payload beat has
entered the weight path, which is at or after its last antenna model read. A
packet counts as in flight on the edge at which that beat enters. The swap
takes place at the first edge before which no packet of epoch E is in
flight, so it falls on the edge after the last such beat and never on that
edge. The copies then swap roles and E becomes E + 1. The map and model
entries written since the previous commit are then copied from the new
active copy into the new shadow copy. The copy-back reads the active map in
cycles without a lookup and the active model in cycles without a model read
of the weight path, and it has priority over APB reads of the active copies.
While every input packet has at least one payload beat it ends within
16 + 2 Dm + (P + 1) Da cycles of the swap, where Dm and Da are the numbers
of map and model entries written since the previous commit. A run of dropped
header-only packets delays the map copy by one cycle for each of their
lookups. The commit is then done: STATUS.busy clears, the commit done cause
is set, and the shadow can be written again.

A packet stalled in the engine across a retirement keeps its epoch and copy.
Its remaining model reads are made before the swap, because the packet is in
flight until its last payload beat has entered the weight path and the swap
waits for it. A packet whose input stops in mid-payload holds the swap until
the input stop limit completes it (section 5.4). With INPUT_STOP = 0 it
holds the swap until its input ends or the engine is reset.

The idle count runs while no commit is armed. A count that reached IDLE
before a commit is armed retires that commit at the first edge after the
arm at which d(B, H) <= 1 holds and no lookup restarts the count and no
packet of epoch E is in flight. The commit done cause is set at the edge at
which STATUS.busy clears, so a read that sees busy clear also sees the
cause.

7.5 Outcomes where requests meet
--------------------------------

The table below gives the outcome where requests meet on one resource.

=====================================================  =========================================
Case                                                   Outcome
=====================================================  =========================================
commit command and lookup on one edge                  lookup first (section 7.3)
table write while a commit is in progress              pslverr, nothing written
shadow read while a commit is in progress              pslverr
active read during a copy-back                         completes, after wait states
commit command while a commit is in progress           refused unless a re-base of an armed commit
command or table write on the edge busy clears         refused, busy is taken before the edge
read of the active copy across a swap                  data of the copy active when its RAM read
                                                       was issued
INPUT_STOP write while a packet is open                applies from the next edge, count kept
RUN, LAYOUT, SHIFT or CHANNEL_STEP write while a       pslverr, nothing written
commit is in progress or a packet is held
locked write and a header taken on one edge            write accepted, the header uses the new value
LAG, JUMP or IDLE write at any time                    applies to lookups at later edges
idle count reaching IDLE and a lookup on one edge      lookup first, no retirement
output stalled across a retirement                     swap waits until the stalled packet's
                                                       last payload beat has entered the weight
                                                       path (section 7.4)
event and W1C of its cause in one cycle                cause stays set
event and write clear of its counter in one cycle      counter reads 0, the event is lost
=====================================================  =========================================

A packet is held from the edge after its header is taken until its last
beat has left the output, or until its last beat is discarded when it is
dropped.

8 Counters and interrupt
========================

8.1 Counters
------------

Every counter is 32 bits, saturates at 2^32 - 1, and is cleared by a write
to its address with pstrb = 4'b1111. The counters are listed below.

==  ================  =========================================================
i   Counter           Counts
==  ================  =========================================================
0   packets in        headers taken at the input, every packet once
1   packets out       packets whose last beat left the output
2   malformed         packets dropped by header checks, or repaired or stopped
3   sequence error    headers more than J ahead of H or K behind it
4   unmapped          headers with an invalid entry or A0 + A > 256
5   stale             headers before the retired boundary
6   range error       packets with a delay out of range
7   saturated         saturated samples
8   late commits      commits armed at H + 1
9   refused           commit commands refused
==  ================  =========================================================

Every packet taken at the input is counted in packets in when its header is
taken. It then either leaves and is counted in packets out, or is dropped
and counted once under malformed (header check failure), sequence error,
unmapped or stale at its header checks or lookup. Repaired packets are
counted as malformed and also leave, and packets with a range error leave.

8.2 Interrupt
-------------

IRQ_STATUS holds ten sticky causes, set by the events below and cleared by
writing 1 to their bits. irq is a register output. In every cycle out of
reset it equals the OR over IRQ_STATUS AND IRQ_ENABLE, bit by bit, as the
two registers stand in that cycle. It therefore rises in the cycle in which
a read would first show an enabled cause set, and falls in the cycle in
which a read would first show none.

===  ==============  ============================================
Bit  Cause           Set by
===  ==============  ============================================
0    commit done     the end of a copy-back
1    refused         a refused commit command
2    late commit     a commit armed late
3    malformed       a malformed packet, dropped or repaired
4    sequence error  a sequence error
5    unmapped        an unmapped header
6    stale           a stale header
7    range error     a packet with a delay out of range
8    saturation      a saturated sample
9    input stop      a packet stopped by the input stop limit
===  ==============  ============================================

9 Registers
===========

9.1 Register map
----------------

Every register is 32 bits wide. Unlisted bits read 0 and ignore writes. The
map is given below, with reset values.

=======  ==============  ==============  ===========  ======================================
Address  Name            Access          Reset        Fields
=======  ==============  ==============  ===========  ======================================
0x000    ID              RO              0x46440100   identification
0x004    RUN             RW, locked      0x00000102   [1:0] size code, [15:8] version
0x008    LAYOUT          RW, locked      0x00000000   [2:0] log2 A, [10:8] log2 C
0x00C    SHIFT           RW, locked      0x00000011   [4:0] SHIFT
0x010    CHANNEL_STEP    RW, locked      0x00000000   [31:0] DF, signed
0x014    LAG             RW              0x00000010   [15:0] LAG
0x018    JUMP            RW              0x00000400   [23:0] J
0x01C    IDLE            RW              0x00010000   [23:0] idle time in cycles
0x020    COMMIT_SEQ      RW              0x00000000   [31:0] N of the next commit
0x024    COMMAND         WO, reads 0     0x00000000   bit 0 commit, bit 1 re-base
0x028    STATUS          RO              0x00000000   section 9.2
0x02C    HIGHEST         RO              0x00000000   H, 0 while unset
0x030    BOUNDARY        RO              0x00000000   B of the armed or last commit
0x034    INPUT_STOP      RW              0x00000100   [15:0] input stop limit in cycles, 0 off
0x040    IRQ_STATUS      RW1C            0x00000000   [9:0] causes
0x044    IRQ_ENABLE      RW              0x00000000   [9:0] cause enables
0x080    TABLE_INDEX     RW              0x00000000   [9:0] index, bit 16 model table
0x084    TABLE_OP        WO, reads 0     0x00000000   [1:0] operation, section 9.3
0x090    TABLE_DATA 0-5  RW              0x00000000   staging words, section 9.3
0x100    COUNTER 0-9     RO, W clears    0x00000000   one word each, section 8.1
=======  ==============  ==============  ===========  ======================================

9.2 Status
----------

The STATUS fields are listed below. A commit is in progress while busy is
set.

=======  ==========  ===============================================
Bits     Name        Meaning
=======  ==========  ===============================================
0        busy        a commit is armed, retiring or copying back, and
                     clears at the edge that sets the commit done cause
1        armed       a commit is armed and not retired
2        h_valid     H is set
3        cleared     the clear after reset has finished
4        refused     the last commit command was refused
5        late        the last accepted commit was late
31:16    epoch       E
=======  ==========  ===============================================

9.3 Table access
----------------

A table entry moves through the six staging words TABLE_DATA 0 to 5. A
write of TABLE_OP starts an operation on the entry that TABLE_INDEX names,
and the write completes with pready when the operation is done. The
operations are listed below.

==  ================  =====================================================
Op  Name              Action
==  ================  =====================================================
0   none              no effect
1   write             the staging words are written to the shadow entry
2   read active       the active entry is read into the staging words
3   read shadow       the shadow entry is read into the staging words
==  ================  =====================================================

Operations 1 and 3 are refused with pslverr while a commit is in progress.
An index above 255 for the model table is refused with pslverr. Operation 2
completes at any time. Every write marks its entry as written since the
previous commit.

Every table operation takes wait states. Once the clear after reset has
finished (section 9.4), the access phase of a TABLE_OP write lasts the
number of cycles below, counted from its first cycle with penable high up
to and including the cycle with pready high.

======================  ==========================================
Operation               Access phase
======================  ==========================================
0, none                 2 cycles
1, write                2 cycles
3, read shadow          3 or 4 cycles
2, read active          3 to P + 3 cycles outside a copy-back
refused                 1 to 3 cycles
======================  ==========================================

A read completes two cycles after the cycle in which its RAM is read, and
that is its first access cycle when the RAM is free then. The weight path
and the copy-back come before APB operations on the active copies. The
weight path leaves each active RAM free at least once in every P + 1
cycles. An operation 2 that meets the copy-back of its table waits until
that copy-back has ended (section 7.4) and then as above.

An operation 2 returns the entry of the copy that was active at the edge at
which its RAM read was issued. When a swap falls in its wait states, this
can be the copy that was active before the swap. An operation 2 started
after the commit done cause is set always returns the new active copy.

The staging words of each table are laid out as below. Words not listed
read 0 after a read operation and are ignored by a write.

=====  =====  ====================================================
Table  Word   Fields
=====  =====  ====================================================
map    0      [31:0] F0 bits 31:0
map    1      [7:0] F0 bits 39:32, [23:16] A0, [31] valid
model  0      [15:0] g
model  1      [31:0] theta
model  2      [31:0] n0
model  3      [31:0] tau1
model  4      [31:0] tau0 bits 31:0
model  5      [11:0] tau0 bits 43:32
=====  =====  ====================================================

9.4 Write rules
---------------

Every register write honours pstrb, and range checks apply to the merged
value. COMMAND, TABLE_OP and counter clears need pstrb = 4'b1111. A write
that fails a rule below completes with pslverr and changes nothing, and such
refusals are not counted, except refused commits (section 7.3).

- RUN, LAYOUT, SHIFT and CHANNEL_STEP are locked. They can be written only
  while no commit is in progress and no packet is held, because they change
  the meaning of packets in flight.
- RUN with size code 3 is out of range. RUN and LAYOUT together must give
  log2 A + log2 C <= p (T at least 8), and a write of either that breaks
  this is refused.
- A write to a read-only register (ID, STATUS, HIGHEST, BOUNDARY) is
  refused.
- JUMP below 1 and LAG above 0x7FFF are out of range.
- An access to an address not in the map reads 0, ignores the write and
  completes without pslverr.
- COMMAND and table operations wait with pready low until the clear after
  reset has finished.

10 Reset
========

While rst_n is low, s_axis_tready, m_axis_tvalid, pready and irq are low.
Each of them is gated by rst_n itself, so none is high in a cycle in which
rst_n is low, and no transfer completes at an edge that samples rst_n low.
At the first rising edge with rst_n high every register has its reset value,
the counters and causes are zero, H and R are unset, E is 0, no commit is in
progress, the table clear starts, and every packet in the engine is gone. A
packet cut on the output by a reset is not completed. An APB access that
starts in the first cycle after reset completes correctly, with wait states
when it is a table operation or a command.

11 Performance
==============

The figures below hold at 64 MHz. They are measured by make test.

=====================================================  =======================
Item                                                   Figure
=====================================================  =======================
input and output rate, back-to-back packets,           one beat per cycle
output ready
header beat in to header beat out, idle output         32 cycles or fewer
output gaps in a packet whose input had none           none (section 3.3)
copy-back after a swap                                 section 7.4
=====================================================  =======================

12 Protocol model results
=========================

The commit and copy-back protocol of the tables was model-checked in Murphi
in two models, which are kept in dv/protocol and are run by make model,
outside make ci. The protocol model treats the ingress, the tables, the
weight path and the control unit as processes exchanging messages, and a
message that the state of its receiver does not expect is an error. The
pipeline model advances one clock cycle per step and follows the tables as
built (Campobasso-PR Weighting Engine Microarchitecture, section 4): the
lookup decision, map read and entry check in three stages, the commit states,
the in-flight count per copy with the take-back of an unmapped lookup, the
idle count, the two copy-back schedulers with their pending and write
registers, the single-port RAMs with the ranks of section 4.5 of that
document, and the APB access states.

Both models check the following:

- every map and model read of a packet returns the contents of the epoch
  fixed at its lookup, also for a packet stalled across a retirement,
- no accepted packet before the boundary of the commit that made the active
  epoch is weighted by that epoch,
- the swap is never taken while a packet of the old epoch is in flight, and
  the pipeline model also checks that it is not held once none is,
- the copy-back never writes a copy that a packet in flight still reads, and
  in the pipeline model it never loses its RAM port,
- the active copy always holds epoch E, the shadow copy holds the last
  accepted writes outside the copy-back, and at the end of the copy-back it
  holds every write, so no table write is lost,
- APB reads return the contents of epoch E (active) or of the last writes
  (shadow),
- the in-flight count of each copy equals the packets of that copy between
  their lookup and their last model read.

A liveness property states that from every reachable state a state can be
reached in which no commit is in progress, so every commit retires, swaps and
finishes its copy-back once its conditions can hold. This also rules out
deadlock.

12.1 Sizes and results
----------------------

The models were checked at the size below. Two map entries and two antennas
are loaded alike in both copies, and the shadow holds one changed map entry
(made invalid) and one changed antenna, both marked for the copy-back, when
the run starts. Sequences run modulo 16 from 14, so every run crosses the
wrap, with J = 1, K = 3, IDLE = 2 and LAG of 1 and of 2. Each run has at
most 3 headers at H - 1, H or H + 1 on either map entry, at most 2 packets
between lookup and their last model read, each reading both antennas, at
most 2 commit commands and one table operation (a write of antenna 0, or a
read of antenna 1 from either copy). The commands are a commit or a re-base
at N = H, H + 1 or H + 2 in the protocol model, and a commit at N = H or
H + 1 or a re-base at N = H + 2 in the pipeline model. The weight path may
stall a packet for any number of steps. The state counts and run times were
measured with make model, on two threads, while the machine also ran other
jobs (load average 10 to 25 on eight cores), so the times are upper figures.

.. list-table::
   :header-rows: 1
   :widths: 30 20 20 30

   * - Model
     - States
     - Time
     - Result
   * - Weighting engine protocol
     - 2,200,184
     - 52 s
     - no error
   * - Weighting engine tables pipeline
     - 2,849,837
     - 72 s
     - no error

Two of the checks were seen to fail on deliberate faults in copies of the
models. With a swap allowed while one packet of the old epoch is in flight,
the pipeline model reports a swap during that packet. With the stale check
left out, the protocol model reports a packet before the boundary weighted by
the epoch of its commit.

12.2 Findings and decisions
---------------------------

The models found no fault in the tables. They found one gap in the wording of
this specification. A re-base forgets R (section 7.3), so a header before the
boundary of the last retired commit that is looked up after a re-base is not
stale. It is accepted and weighted by the active epoch, which is the epoch of
that commit, although invariant 2 of section 2 says that a commit applies to
no packet before its boundary. The protocol model reached it with a commit at
N = H (late, B = H + 1), retired by idle time, a re-base at N = B and then a
header at B - 1. The models now check the boundary of a commit only until the
next re-base. Invariant 2 of section 2 and the re-base rule of section 7.3
now state the same exception, and the top-level test fdw_rebase_forget runs
the case that the protocol model reached.

The following was settled while writing the models:

- The in-flight count is kept per copy and not per epoch. The protocol model
  checks that every packet of the active copy has epoch E and every packet of
  the shadow copy epoch E + 1, so the two are the same. No lookup takes the
  active copy once a commit retires, so the count of the old active copy only
  falls until the swap.
- The term of the swap condition that holds the swap for a lookup of the same
  edge that takes the active copy is not needed. In the retiring state every
  header before B is stale, and every other header takes the shadow copy.
  With the term removed from a copy of the pipeline model every check still
  passes. The tables keep it as a guard.
- The copy-back writes the RAM output of the read one cycle earlier. A first
  version of the pipeline model took the data of the read of the same cycle
  and reported a lost table write. This was a slip of the model, not of the
  tables.

12.3 What the models leave out
------------------------------

The models leave out the clear after reset, headers more than one slice from
H (so sequence errors arise only when a re-base moves H under a header in
flight), more than 2 commands, 3 headers and one table operation per run,
writes of the map table during the run, map and model indices other than the
two modelled, refused and out-of-range table operations other than those made
during a commit, the header checks, framing repair, the weight arithmetic,
counters and the interrupt. The protocol model has no idle count of its own
cycles. It counts idle time in steps in which no packet of epoch E is in
flight and no lookup is waiting. Register writes of LAG, JUMP and IDLE during
a run, and IDLE = 0, are not modelled. The models take a model read at the
edge that addresses the RAM. The entry is registered one cycle later, after
the in-flight count of its packet may have fallen, and this is safe only
because the copy-back cannot write that copy before the third edge after the
swap. That margin was derived from the microarchitecture and is not checked
by the models.
