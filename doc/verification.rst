=====================================
Campobasso-PR Verification Plan
=====================================

1 Flow
======

Every top-level test starts from a stimulus file of timed commands. The
SystemVerilog testbench drives it into cpr_top through AXI4-Stream and APB4
bus-functional models and writes an observed log of everything seen at the
ports. The Python reference model reads the same stimulus and predicts the
packets of every output, and the compare script checks the log against that
list packet by packet per output and stream. A scoreboard checks the
invariants of the specification on the log beside it. A test passes when the
compare finds no mismatch, every cover point of the test is reached and the
testbench saw no protocol violation. The model and the tests are written from the Campobasso-PR
Interface Specification, without reference to the RTL.

1.1 Files
---------

The verification files are listed below.

==============================  ===========================================================
File                            Contents
==============================  ===========================================================
dv/model/cpr_stim.py            stimulus generator, one named scenario per test, fixed seeds
dv/model/cpr_packet.py          packet bytes, header checksum, stimulus and log parsers
dv/model/cpr_predict.py         reference model, expected list and its compare
dv/model/cpr_model.py           scoreboard of the invariants, counters and interrupt
dv/model/cpr_compare.py         compare, target measurements and cover points
dv/tests/cases/\*.stim          small directed stimulus files, written by cpr_stim.py
dv/tb/                          top-level testbench and bus-functional models
==============================  ===========================================================

A test named in the top-level test list runs the committed file of the same
name in dv/tests/cases/ when it exists. Otherwise cpr_stim.py writes the file
into the build folder at test time, which is how the large load scenarios
(target 1, target 4 and the stall cases) are run. A committed file carries the
generator and scenario in its first line and is rewritten with
``python3 dv/model/cpr_stim.py NAME --out dv/tests/cases/NAME.stim``.

1.2 Stimulus commands
---------------------

A stimulus file holds one command per line. Times are clock cycles counted
from the first cycle after the initial reset. The commands are listed below.

==========================================================  ==============================================
Command                                                     Action
==========================================================  ==============================================
``@T apb_write ADDR DATA [strb=S]``                         APB write, hexadecimal address and data
``@T apb_read ADDR``                                        APB read, result logged
``@T pkt IN src=S grp=G seq=N flags=F seed=X [err=K[:A]]``  one packet queued on input IN
``@T pace IN full|rate:GBPS``                               pacing of input IN
``@T ready OUT on|off|random:PCT:SEED``                     tready of output OUT
``@T reset CYCLES``                                         rst_n low for CYCLES cycles
``@T check_counters``                                       read of the 12 counters and IRQ_STATUS
``@T end``                                                  no further commands, drain and finish
==========================================================  ==============================================

Payload word j of a packet (32 bits, little-endian in the payload) is the
seed hash below, with all arithmetic modulo 2^32.

.. code-block:: text

   x = seed * 0x9E3779B1 + j * 0x85EBCA77 + 0x165667B1
   x = x ^ (x >> 15);  x = x * 0x2C1B3C6D
   x = x ^ (x >> 12);  x = x * 0x297A2D39
   x = x ^ (x >> 15)

The error kinds are checksum (checksum field XOR 1), version (version + 1),
size (another size code), truncate:K (tlast on payload beat K - 1, K = 0 on
the header), oversize:K (K extra beats), keep:K (tkeep bit 0 clear on payload
beat K) and fillbit (input fill flag set, not an error). Reserved header bytes
and bytes 12 to 15 of an input header are seeded noise. A packet takes the run
size and version of the last RUN write before it in file order.

Load scenarios pace their inputs at full speed and set each start time to the
exact rate, so that the fraction of a cycle per packet is kept. At 10 Gb/s a
packet of 33 beats starts every 54.07 cycles on average.

1.3 Observed log
----------------

The testbench writes the lines below. The compare fails on a line it cannot
parse.

====================================================  ======================================================
Line                                                  Meaning
====================================================  ======================================================
``in IN IDX HDR_CYCLE LAST_CYCLE``                    input packet IDX taken, LAST_CYCLE -1 when cut by reset
``out OUT FIRST LAST BEATS HDR CRC``                  output packet, header bytes and CRC-32 of the payload
``apb CYCLE W|R ADDR DATA ERR``                       completed APB transfer
``irq CYCLE LEVEL``                                   change of irq
``reset START END``                                   reset in the run
``violation CYCLE TEXT``                              protocol fault seen by a bus model
``end CYCLE``                                         end of the run
====================================================  ======================================================

2 Reference model
=================

The reference model (dv/model/cpr_predict.py) predicts the packets of every
output from the stimulus. It reads the stimulus file and, from the observed
log, only the cycles in which input headers and last beats were taken, the
completion cycles of APB transfers and the reset lines, because these are the
stimulus as the bus models applied it. It never reads output packets, APB
read data, pslverr or irq to form an expectation.

2.1 Prediction
--------------

The model replays the stimulus in time order under the rules of the
Campobasso-PR Interface Specification. It predicts the following:

- pslverr of every APB access (sections 3.4, 10 and 15.3), the register
  values, the shadow and active table, commit arming with re-base and late
  commits, B, E and retirement, and flushes with their flush points,
- the header checks, the update of G with resynchronization and the lookup
  of every header (sections 5, 6 and 10.4),
- per stream the classification of each packet as held, late, duplicate,
  overrun, unrouted, sequence error, malformed or no slot (sections 5 and 8),
- per stream position the real packet or fill that leaves, its output,
  destination, epoch, source, group, user flags and payload CRC-32
  (sections 4.3, 7 and 10.2).

The specification fixes outcomes and bounds, not the cycle of every internal
step, so each step is placed in a window of cycles. The windows are listed
below. The lookup and commit windows cover target 2, and the output bound
follows from the round-robin and from an output that never idles while
releasable packets wait (sections 3.3 and 8.3).

==========================================  ===========================  =======================
Step                                        Window                       Basis
==========================================  ===========================  =======================
header beat taken to lookup                 2 to 24 cycles               section 18, target 2
last beat taken to commit                   1 to 24 cycles               section 18, target 2
APB completion to effect                    0 to 6 cycles                section 3.4
fill decision after t_due                   T x TICK to T x TICK + 128   sections 7.2 and 18
flush or overrun step to the decision       0 to 8 cycles                sections 7.3 and 9
lookup to the answer of the slot request    0 to 8 cycles                sections 5 and 11
releasable to released                      one round-robin round        sections 3.3 and 8.3
released to header presented                up to 40 cycles              section 18, target 2
table clear after reset                     1,024 to 1,032 cycles        section 10.6
copy-back per dirty entry                   up to 4 cycles               section 10.5
==========================================  ===========================  =======================

A round-robin round is one packet of every stream routed to the output plus
64 cycles. The streams counted are those of the old and new copies of each
commit in force during the round, and only those of the new copy once the
commit is surely done. The round is stretched by the cycles in which tready may be low at an
enabled output. Under a ready pattern these are the low cycles of the
pattern, and under off or random every cycle until the next ready command.

2.2 Open outcomes
-----------------

Where the specification leaves an outcome to timing inside one of its
windows, the entry names every allowed outcome and the section that allows
it. The open outcomes are bounded as follows:

- A position is held by a packet committed before the earliest fill decision
  and filled when no packet can commit before the latest one. Only packets
  whose commit window meets the decision window are open (sections 7.3, 17
  and 18).
- Of two packets for one position whose commit windows meet, either may be
  held (section 17).
- A packet may lose its slot only when the slots that can be held while it
  asks, from its lookup to the answer of its request, reach the stream cap,
  the output cap or the buffer. A request at a cap is refused at once, so the
  caps count in that span alone, and only a request that finds the buffer
  full waits through ADMIT. Its position is then open between the packet and
  a fill (sections 5, 8.4 and 11). A refused
  packet that ends correctly is still committed without a slot. Beyond the
  window it overruns and moves the force point like any other overrun.
  Inside it, when it commits first to a free position that is not decided,
  it marks the position refused, and the fill may leave from its commit on
  without waiting for the timeout. In every case it counts only as no slot
  (sections 5, 8.1 and 13). A slot counts
  from the header of its packet until the latest return to the free list,
  which is the commit window for a dropped packet and the last beat of the
  latest release for a held one. The latest release counts every cycle in
  which the stimulus may hold tready low, so a slot behind a stalled output
  counts until the stall ends.
- The packet that surely commits first to a position, before its earliest
  fill decision, decides it whether or not it has a slot: the position is
  held by it or refused, and every other packet for it is a duplicate (or
  late once the fill has left). The position is then releasable from that
  packet's latest commit, so the entry is open only between that packet and
  a fill (section 8.4).
- A packet that may lose its slot can change the release windows of the
  packets behind it and so the counts of later requests. The model therefore
  repeats the stream pass with the packets flagged so far until no further
  packet is flagged, at most 16 times. The first packet that is truly
  refused is flagged by then, because its count includes every refusal
  before it.
- A packet is surely refused when the slots surely held at its stream or its
  output stay at the cap from its lookup to the answer of its request, or when
  the slots surely held in the buffer fill it through its whole admission
  bound. A packet surely held with a slot counts from its latest commit to its
  earliest release. When such a packet commits first to its position, the
  entry is a fill and not open. The model finds these after the flagging has
  settled and walks the streams once more.
- An overrun is decided against the head at the commit, bounded by the
  earliest and latest release of position s - W. Positions below the force
  point are decided in the commit window of the overrunning packet
  (sections 7.3 and 8.1).
- The flush point lies between the point from the packets surely held and
  the head surely released at the flush step, and the point from every
  packet that may have committed by then (section 9).
- A release that meets an output disable, a reset or the end of the log may
  be sent or absent (sections 12, 16 and 17).
- A boundary that depends on lookups near the arm makes the positions between
  the possible boundaries open between both routes (sections 10.3 and 17).
- The completion of a commit or flush lies between the earliest and latest
  release of B - 1 or P - 1, plus the copy-back. An APB access inside that
  window is open between accepted and refused.

An open access changes what the model predicts next, because an accepted
table write or command changes the table and a refused one does not. For
these accesses the model follows the branch that the log shows (pslverr of
the access), after it has checked that this branch is one of the allowed
ones. The access is counted as open. An accepted access ends the commit or
flush in the model at that cycle, and a refused one leaves it running. A
pslverr outside the allowed set is a mismatch, and the model then continues
with its own prediction.

The completion windows depend on the stream prediction, which depends on the
commits and flushes, so the model repeats both passes until the windows no
longer change, at most ten times. In the first pass a commit that moves
streams is taken as possibly running from its arm on, so that every access
that meets it follows the log. The slot bound is left out until the windows
have settled once, and the passes then repeat with it until they settle
again. A stream whose inputs to the walk did not change between two passes
keeps its result. A prediction that does not settle fails the test.

2.3 Expected list
-----------------

The model writes expected.txt into the folder of the observed log. The file
holds one section per output and one line per stream position, grouped by
stream in sequence order, followed by the expected classification of every
input packet (in IDX CLASS). A position line has the fields below, and an
open line lists the allowed outcomes separated by a bar and closes with the
sections that allow them.

================  ================================================
Field             Contents
================  ================================================
port              output of the route of the position
stream            stream number
seq               sequence number
outcome           real, fill, absent (with its reason) or open
dest, epoch       destination node and table epoch of the header
src, grp          source and group of the route
flags             user flags, 0 for a fill
crc               CRC-32 of the payload as the log carries it
pkt, line         input packet index and stimulus line of a real packet
================  ================================================

The compare prints ``predict: N entries, K open`` so that a test whose list is
mostly open can be seen. The tests whose lists are widest are listed below,
from make one for each test. Their entries are open where the slot bound of
section 2.2 cannot decide whether a packet got its slot. Most of load_256_full
is open although it drops nothing, because its inputs run back to back and the
bound counts every slot that may be held while a packet asks.

====================  =======  ============
Test                  Entries  Open entries
====================  =======  ============
load_256_full         16,000   15,710
admission             960      498
admission_full        1,248    892
malformed_mix         3,074    2,174
flush_meets_arm       2,502    821
corner_stall          14,464   2,773
review_r5_stall       19,200   2,822
review_r5_stall_gaps  19,200   2,822
corner_stall_reset    14,080   2,821
target1_short         8,000    0
target4_short         50,887   0
====================  =======  ============

2.4 Compare
-----------

Each observed packet is matched to the entry of its output, source, group and
sequence. The compare checks its full header, beat count and payload CRC
against the allowed outcomes of the entry, reports per output the first
mismatch with the expected entry and the observed packet, and reports
expected packets that never came, observed packets that were not expected
and positions sent twice. pslverr of every APB access is checked against the
prediction. Each failure counts in the closing line of the compare log, so it
fails the test.

3 Scoreboard
============

3.1 Method
----------

The scoreboard (dv/model/cpr_model.py) is a checker of the observed log and
runs beside the reference model as an independent check of the invariants.
It is a transaction model with events in time order. It takes the
acceptance cycles of input packets and the completion cycles of APB transfers
from the observed log, since these depend on backpressure and wait states.
Everything else is derived from the specification: header checks, the update
of G with resynchronization, table lookups in the active and shadow copies,
commit arming with re-base and late commits, retirement and epochs, stream
windows with classification, expiry, force and flush points, slot caps and
the admission bound, output disable, counters, IRQ_STATUS and register reads.

Each step is placed in a window of cycles, and an outcome whose timing falls
inside a window may go either way. The scoreboard then takes the outcome from
the log and checks that it is one of the allowed ones. A
packet committed before the earliest possible fill decision of its position
must be held, and one looked up after the latest possible decision must be
late. Between the two either is accepted. The windows are given below.

==========================================  ================  =============================================
Step                                        Window (cycles)   Basis
==========================================  ================  =============================================
header beat taken to lookup                 2 to 24           checksum stages, lookup arbitration
last beat taken to commit                   1 to 24           stream pipeline arbitration
APB completion to effect                    0 to 6            command acceptance
fill decision after t_due + T x TICK        0 to 128          specification of the fill decision
release before the first output beat        3 or more         release, read and header build
release ahead of the first output beat      3 packets and 40  descriptor queue and output FIFO of the egress,
                                            ready cycles      with real packets (Campobasso-PR
                                                              Microarchitecture, section 5)
overrun commit to the decisions below F     0 to 8            stream pipeline
lookup to the answer of the slot request    0 to 8            round-robin of four inputs, one grant a cycle
end of a slot wait to tready high           0 to 8            input staging FIFO
table clear after reset                     1,024 +/- 32      specification of the table clear
copy-back per dirty entry                   up to 4           single-port table RAM
==========================================  ================  =============================================

Fills take one entry of the output FIFO each, so behind queued fills a
release can run up to 18 packets ahead of its first output beat
(Campobasso-PR Interface Specification, section 7.4). The window does not
cover this, and where fills queue at an output the scoreboard can take a
packet as surely overrun when it was not.

Slot occupancy is bounded from the log. A packet holds its slot from its
lookup until the last beat of its output, or until its commit when it is
dropped. A slot refusal (no slot) is accepted only where this bound reaches
the stream cap, the output cap or the buffer size between the lookup and the
answer of the request, because a request at a cap is refused at once and a
request that finds a free slot is granted.
A refused packet that ends correctly is still classified at its commit. Its
possible overrun moves the force point as any other does, and it takes the no
slot cause alone in the assignment of causes to the counters. Inside the
window it may mark its position refused, so a fill before the timeout is
accepted below the force point or from the earliest commit of a packet of the
position that may have been refused a slot, and any other packet for that
position may then be a duplicate, or late once the fill has left. A packet
that surely committed first and before the earliest decision decides its
position with or without a slot. Another packet sent for that position is a
mismatch, and the position is releasable from that packet's latest commit,
so it must leave by the end of the log. A packet surely overran
when it was not sent and its position is W or more past the first position
of its stream whose first output beat comes later than the release lead
above after its commit. With or without a slot it then moved F past its
position, and a packet committed more than 8 cycles later for a position
below it must not be sent.

The hold of an input is checked on every packet whose source has no gaps, so
that each cycle between its header and its last beat without a beat is a
cycle of tready low. After its 16 staged payload beats an input may hold
tready low until its request is answered, which is at most 16 cycles after
these beats when the request is answered at once. A packet whose request may
find the buffer full may hold it to its admission bound, ADMIT less the 16
beats. Each limit has the 8 cycles of the window above added.

Commit completion cannot be seen at the ports. It is taken from the first APB
transfer that shows it (a STATUS read with the commit bits clear, or an
accepted table write or commit), and checked against the release of position
B - 1 of every stream attached in the active copy.

3.2 Checks
----------

The scoreboard checks the following for every test:

1. Every output header field, checksum, epoch and destination, the fill flag,
   the user flags, the beat count and the payload CRC.
2. Every output packet maps through the table of its epoch to its stream,
   port and destination.
3. Per stream, sequences leave consecutive and in order on each output, none
   repeated, and every position that was releasable well before the end is
   sent.
4. Every input packet is sent once or dropped for an allowed cause, and one
   assignment of causes to the dropped packets gives every counter read.
5. Fills, discards, late commits, refused commands and completed flushes
   against the counters.
6. Every APB result and pslverr, STATUS fields, STATION_SEQ and
   ARMED_BOUNDARY, IRQ_STATUS bits against the events since their last clear,
   and the irq level at each IRQ_STATUS read.
7. No violation line, no unparsed line, and a closing end line.
8. On an input without gaps, tready low inside a packet for no longer than
   its slot request allows (section 3.1).

A check that cannot run (missing file, crash of the model, unparsed line)
counts as a failure. The compare prints one line per failure and closes with
``<test>: N passed, N failed``.

4 Test Plan
===========

The top-level tests are listed below with what each checks beyond sections
2.4 and 3.2 and the target or design-review finding it covers.

=========================  ===================================================================  ==================
Test                       Checks                                                               Covers
=========================  ===================================================================  ==================
smoke                      one packet per input, each routed to a different output              first path
target1                    four inputs at 10 Gb/s of 1,024-byte packets, 16 streams per         target 1
                           input, displacement up to three positions, 20,000 packets per
                           input, no drop and no fill, offered load measured
target1_short              the same with 2,000 packets per input                                target 1
target2                    in-order packets at idle outputs at 256, 512 and 1,024 bytes,        target 2, R11
                           separated by resets, latency per packet
target2_256, _512, _1024   one payload size per file                                            target 2
target3                    holes at T = 1, 100 and 1,000 us, a packet held just before the      target 3, R3, R4
                           decision, one late just after it, a fill at an idle output
target4                    1,000 commits and 200 flushes under the load of target 1, moves,     target 4, R10
                           detaches, attaches, refused and late commits
target4_short              the same with 60 commits and 12 flushes                              target 4
load_256, load_512         load of 256-byte and 512-byte packets at 10 Gb/s per input, no       throughput
                           drop and no fill
load_256_full              256-byte packets back to back on every input, no drop and no fill    throughput
tick                       hole timeout with a prescaler of 100 cycles, held before and late    target 3
                           after the decision
corner_wrap                holes straddling the 2^32 wrap, held and late arrivals               corner case
corner_late_commit         commit with N behind G under load, armed at G + 1 and counted        corner case
corner_fill_then_packet    arrivals stepped across the fill decision window                     corner case, R4
corner_duplicate_held      duplicate while its original is held, and after it left              corner case
corner_refused             stream cap of one: two positions refused a slot, the refused head    corner case
                           sent as a fill long before its timeout, a copy of a refused
                           position a duplicate and a later one late
corner_stall               output 3 not ready for 50,000 cycles, the other outputs without      corner case, R5
                           drop or fill, recovery within t_rec (section 5.1), then 8 streams
                           holding 7 packets each behind a hole
review_r5_stall            output 3 not ready for 50,000 cycles under the load of target 1,     R5
                           recovery within t_rec (section 5.1)
malformed_mix              every malformed kind and the input fill flag mixed into load         framing, R9
admission                  refusals at the small output cap of a stalled output, filled later   no slot
admission_full             a stalled output holding every slot: the other outputs' packets      no slot, ADMIT
                           wait ADMIT with tready low, its own are refused at once, ADMIT
                           writes below 64 refused (section 5.3)
caps                       stream cap and output cap reached behind holes                       caps
output_disable             tready low in mid-packet, output disabled, its streams moved by a    R8
                           commit that retires, packet completes when tready returns
reset_midtraffic           reset under load, an access on every port in the first cycle after   reset
                           it, a new run
reset_one_cycle            one-cycle resets sixteen beats into a packet on every input and      reset
                           while a commit that moves four streams is armed, STATUS and
                           STATION_SEQ read and a header on every input in the first cycle
                           after each, then every register, the counters and a shadow
                           entry, and a new run delivered and counted in full
pause_resync               pause of all inputs longer than J slices, resync on the fourth       resync
                           consistent header, traffic resumes
rebase_lower               detach all, flush the waiting streams, re-base to a lower count      R6, R1
review_r6                  the same to a higher count after an outage                           R6, R1
truncated_slot             free list down to one slot, truncated packet, slot granted again     slot free
apb_rules                  strobes, range checks, locks, read-only and unmapped addresses,      registers
                           duplicate mapping refused, commit during the clear
review_r1                  commit detaching every stream under traffic retires                  R1
review_r2                  commit right after an unrouted header of the source it attaches      R2
review_r3                  T = 1,000 us at a fast slice rate, fill no earlier than T            R3
review_r4                  four holes expiring together on one output under load                R4
review_r5                  lost packet with T longer than the window, one overrun, recovery     R5
review_r7                  one board stepped ahead by J + 1, sequence errors on it only         R7
review_r5_stall_gaps       review_r5_stall with mid-packet input gaps, every drop after the     R5
                           stall classified by its rule (section 5.2)
corner_stall_reset         output 2 not ready for 50,000 cycles under the load of target 1      corner case, R5
                           without input gaps, no register of the slot rules written, each
                           other output without drop or fill, recovery within t_rec
throughput                 twelve backlogged streams on one output, tready patterns 110 and     output throughput
                           thirty-one ones and a zero, at each payload size, no lost cycle
header_faults              partial tkeep on header beats alone and with every header fault,     framing
                           on unrouted, sequence-error, late and duplicate packets, and
                           reserved header bits set
flush_meets_arm            flush written 14 cycles before to 14 cycles after commits that       flush
                           detach and then attach its stream
=========================  ===================================================================  ==================

Random user flags on every packet cover R9 in all tests. Every test that
carries traffic, except the timed target runs (target1, target2, target3,
target4 and their short forms), review_r5_stall, corner_stall_reset and
admission_full, has random mid-packet gaps on its inputs, and every output is
checked for independence from tready in every test. The expected list of
section 2 is predicted for every test but target4. On its full run of 1,000
commits the slot bound of section 2.2 does not settle: once the commit windows
widen late in the run, every packet that may lose its slot leaves a hole that
raises the counts of later requests, and the rounds flag more packets each
time. target4_short runs the same scenario with 60 commits against its
predicted list, and target4 is checked by the scoreboard alone.

target1_short and target4_short are the short forms of target1 and target4.
Each runs the same scenario, with 2,000 packets per input and with 60
commits and 12 flushes, against a predicted list without an open entry, and
target4_short reaches the same cover points as target4 at its own counts.
The wall times of make one, simulation and compare, were measured on a
shared 8-core machine as below.

=============  ===========
Test           Wall time
=============  ===========
target1        140 s
target1_short  30 s
target4        1,064 s
target4_short  77 s
=============  ===========

No refusal of a slot occurs in target4 or its short form, so refused
positions meet no commit, move or flush in a top-level test.

5 Target Measurements
=====================

The compare measures the targets of the requirements from the observed log as
given below. Each figure is reported by ``make test`` in the compare log of
its test.

======  ==============================================================  ===========================================
Target  Measurement                                                     Pass rule
======  ==============================================================  ===========================================
1       offered load per input from header to header, drops and fills   10 Gb/s or more per input, 20,000 packets
                                                                        per input, no drop, no fill
2       output header handshake minus input tlast handshake, per        32 cycles or fewer, worst case per size
        packet, at each payload size
3       held before t_due + T x TICK, late after t_due + T x TICK +     section 3.2, and first fill beat within
        128 and the ingress latency, first fill beat                    24 cycles of the latest decision
4       misrouted, duplicated or unaccounted packets, longest commit    none, 1,000 commits armed, 200 flushes
        from arm to observed completion, commits per simulated second   completed
======  ==============================================================  ===========================================

t_due is taken as the lookup window of the header that moved G to s + L.
The longest commit has the resolution of the STATUS polling of target 4
(1,000 cycles).

5.1 Recovery behind a stalled output
------------------------------------

The stall tests measure the recovery of the stalled output from the observed
log. The stall is the longest run of tready low in the stimulus, and the
output is ready again in the cycle after it. The compare reports the drops
of the output's streams from that cycle on, the header cycle of the last of
them counted from that cycle, and whether drops stopped, which means that at
least one packet of every stream of the output followed the last drop. A
packet that was not sent and whose position never left may still be held
when the log ends, so it is reported apart and not counted as a drop.

The compare computes the recovery bound t_rec of the Campobasso-PR Interface
Specification, section 7.4, and its terms from the run. S is taken from the
routes, P_s from the packets of the output's streams offered during the
stall, P from the run size, t_s from the stall, and the caps, L and ADMIT
from the registers. It then checks the six conditions of that section from
the ports, as listed below.

=========  =====================================================================
Condition  Measured as
=========  =====================================================================
1          S (P + 1) against P_s
2          largest sum of a_k over the output's streams, against S x b_c
3          largest single a_k, plus 3, against STREAM_CAP
4          most slots that packets of the other outputs can own at one time,
           each counted from its header to 64 cycles after its last output beat
5          largest displacement of a packet behind a later sequence of its
           stream at the inputs, against L
6          ADMIT against 64 cycles
=========  =====================================================================

a_k = n_k - NE_k is measured under the load without a stall, which is before
the stall and from t_rec after the output is ready to the end of the load
(corner_stall marks that end in its stimulus, before its probe). n_k is the
newest position of stream k whose header was taken, and NE_k is one past the
newest position whose first output beat was seen. A release precedes its
output beats, so this overstates a_k, and a condition that holds for the
measured values holds for the true ones.

A stall test fails when any of the following holds:

- a condition of section 7.4 is not met, so the bound cannot be checked,
- the load of the output ends before t_rec after the output is ready,
- the last drop of the output comes later than t_rec after it is ready,
- drops at the output do not stop,
- a packet of another output is dropped, or a fill is sent on another
  output, counted for each output on its own (invariant 5),
- an input takes a packet more than one packet time (54.07 cycles) after its
  start in the stimulus, so that it no longer carries the rate of target 1.

Every drop must also be allowed by the rules of sections 5, 7 and 8 of the
specification (sections 2 and 3 of this plan). Both checks were shown to
fail once on the observed log of review_r5_stall, with a copy of the compare
that is not kept. Against a bound lowered by 15,000 cycles (63,333) the last
drop, 68,412 cycles after ready, was reported beyond it. With the bound set
to t_1 alone, the a_k window started inside the recovery and conditions 2
and 3 were reported as not met.

corner_stall, review_r5_stall and review_r5_stall_gaps run at the reset
values of LAG (4), JUMP (4), TIMEOUT (100 us), STREAM_CAP (16) and
OUTPUT_CAP (96), with ADMIT = 64 cycles, the least that the register
accepts. corner_stall_reset writes none of these registers, so ADMIT keeps
its reset value of 1,024 cycles, and its inputs have no gaps, so that the
hold of every input packet is checked (section 3.1). The results of
make one for each test are listed below.

====================  =============  =====================  =================  ======  =====  ===
Test                  t_rec          Last drop after ready  Drops after ready  Sum a   a_max  O
====================  =============  =====================  =================  ======  =====  ===
corner_stall          78,200 cycles  68,520 cycles          1,152              53      6      105
review_r5_stall       78,333 cycles  69,060 cycles          1,149              54      7      102
review_r5_stall_gaps  78,333 cycles  69,060 cycles          1,149              54      7      102
corner_stall_reset    78,333 cycles  67,110 cycles          1,119              54      6      101
====================  =============  =====================  =================  ======  =====  ===

In each test drops stopped, each other output had no drop and no fill, and
every input took each packet in the cycle of its start in the stimulus. The
bound is its second term t_2 in each, from S = 16, P_s = 864 cycles, P = 32
and b_c = 4.31, so the sum of a_k may reach 69. No input of
corner_stall_reset or review_r5_stall held tready low inside a packet. The
simulation and compare of each test take between two and five minutes of
wall time, depending on the load of the machine.

corner_stall_reset was also run once on the RTL in which a request at a cap
waited through ADMIT, with the same stimulus and compare. Every input then
fell up to 37,116 cycles behind its schedule, and 224 packets held their
input for 1,009 cycles each, so the test failed on the lag and hold checks
alone. The other outputs had no drop and no fill in that run, because every
input fell behind alike and G with them.

5.2 Drops after the stall
-------------------------

The compare classifies each drop of the stalled output after the stall by the
first rule that it surely meets at the ports, in the order below. The counts
were measured by make one for each test. review_r5_stall and
review_r5_stall_gaps gave the same counts, because the mid-packet gaps move
last beats but not the headers of the paced load, and a refused position no
longer waits for its timeout.

=================================================  ===========  ===============  ============  ==================
Rule surely met                                    Sections     review_r5_stall  corner_stall  corner_stall_reset
=================================================  ===========  ===============  ============  ==================
overrun, beyond the window at its commit           7.4 and 8.1  1,071            1,072         1,040
no slot, a cap held through its request            5 and 11     14               15            24
no slot, the buffer full through its bound         5 and 11     0                0             0
late, below the force point of an earlier overrun  7.3 and 8.1  45               55            44
late, position decided before its commit           7.2 and 8.1  0                0             0
none at the ports, allowed by the timing windows                19               10            11
=================================================  ===========  ===============  ============  ==================

A packet is beyond the window when its position is W or more past the first
position of its stream whose first output beat comes later than two packets
and 32 cycles after the packet's latest commit. The compare assumes that a
release runs ahead of its output beats by no more than the packet on the
wire and the one being read, as the descriptor queue of the egress holds two
(Campobasso-PR Microarchitecture, section 5). Fills queued at an output take
one entry of its output FIFO each, so behind them a release can run up to 18
packets ahead (Campobasso-PR Interface Specification, section 7.4), and a
drop that the compare takes as beyond the window is then not surely an
overrun. A cap is held through the request when the packets later sent on
the output or stream fill it at every cycle from 2 to 32 cycles after the
header, the lookup window and the answer of the request. Each such packet is
counted from its last input beat until 32 ready cycles before its last output
beat, which covers the output FIFO and the read pipeline. The buffer is full
through the bound when those packets fill all 256 slots from 2 cycles after
the header to ADMIT after it. A position is decided when its expiry window or
the fill sent for it precedes the commit.

5.3 Admission bound
-------------------

admission_full routes four streams of each input to output 1, which is not
ready from before the traffic, and one stream of each input to each of the
other outputs, with STREAM_CAP and OUTPUT_CAP at 256 and ADMIT at 200
cycles. Every input carries six packets per slice without gaps. Every packet
later sent on output 1 held its slot from its last input beat until the
output was ready again, so the buffer is surely full from the last beat of
the 256th of them. From that cycle until the output is ready the test
requires the following:

- a packet of another output whose bound ends before the output is ready is
  not sent, and its input holds tready low for ADMIT less the 16 staged
  beats, within 8 cycles either way,
- a packet of output 1 is not sent and holds its input no longer than a
  request answered at once (section 3.1), whether it was refused at the cap
  or dropped as late at its lookup,
- each group has at least 16 packets, the no slot counter counts at least
  the packets that waited, and the fills counter at least as many.

Before the traffic the test writes ADMIT with 63, 64 and 0x10003F, whose
field is 63, and reads it after each write. The values below 64 must get
pslverr and leave the register unchanged. The results of make one are
listed below.

===========================================  ==========================
Measure                                      admission_full
===========================================  ==========================
buffer surely full                           cycles 8,770 to 22,999
packets of other outputs that waited         199, input held 185 cycles
packets of output 1 at its cap               401, input held 0 cycles
counters at the end                          no slot 432, late 265,
                                             overrun 83, fills 555
===========================================  ==========================

6 Cover Points
==============

Each test must reach the behaviour it was written for, or it fails. The cover
points are checked from the counters read and the observed log, as below.

=========================  ==================================================================
Test                       Cover point
=========================  ==================================================================
target3                    at least six fills and three late packets
target4                    1,000 commits armed, 200 flushes completed, a late and a refused
                           commit
tick                       one packet late and one fill at the decision
corner_wrap                a fill at sequence 0 and a late packet
corner_late_commit         a commit armed as a late commit
corner_fill_then_packet    a late packet after its fill
corner_duplicate_held      a duplicate and a late copy
corner_refused             two no-slot drops, a duplicate, a late packet and two fills
corner_stall               slots refused at the stalled output
corner_stall_reset         slots refused at the stalled output
admission_full             16 packets that waited for a free slot and 16 at the stalled
                           output's cap (section 5.3)
malformed_mix              malformed packets counted
admission                  no-slot drops and fills
caps                       no-slot drops at a cap
output_disable             discarded releases, a stuck packet completing after 1,000 cycles,
                           the moving commit retired
reset_midtraffic           a reset, four unrouted headers in the first cycle after it
reset_one_cycle            two one-cycle resets, each with a packet open on every input, an
                           APB transfer and four headers taken in the first cycle after each,
                           a commit armed at one of them, and four unrouted headers counted
                           after each
pause_resync               three sequence errors and a resync
rebase_lower, review_r6    a completed flush and two re-base commits
truncated_slot             the truncated packet counted
apb_rules                  refused commands counted
review_r1                  a commit with no stream in its table retired
review_r2                  a late commit and an unrouted header
review_r5                  an overrun
review_r7                  sequence errors
=========================  ==================================================================

7 Limits of the Model
=====================

The model does not check the following:

- OUTPUT_STALL and the output stall cause, since the log carries no
  per-cycle tvalid and tready trace. A read of OUTPUT_STALL is reported
  only.
- The lookup order of headers of different inputs in one cycle. The model
  takes them in order of input number, so a test whose sequence errors or
  resync depend on that order could report a false mismatch. The tests
  avoid such ties.
- The discarded counter exactly, where a release to a disabled output is not
  followed by a later packet of the same stream. It is then checked as a
  range.
- Packets held behind a hole that never becomes due when the log ends. They
  are reported as still held and not counted as lost.
- The hold of an input where its source has gaps, because the log carries
  no per-cycle trace of the inputs. Of the stall tests only review_r5_stall
  and corner_stall_reset are checked for it.
- The cycle of a refusal at a cap. A refusal is accepted from the lookup to
  8 cycles after the latest lookup, and a hold up to 24 cycles after the
  staged beats passes as a request answered at once.
- How soon a refused head leaves. The model requires it to leave by the end
  of the log, and corner_refused requires it to leave before the timeout of
  its position, but no cycle bound is checked.
- The cycle of commit completion, which is bounded by the APB transfers of
  the test only.
