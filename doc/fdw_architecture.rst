=====================================================
Campobasso-PR Weighting Engine Microarchitecture
=====================================================

1 Overview
==========

The engine cuts packets through. The ingress checks each header and looks
it up in the tables two cycles after the header is taken, while the packet's
beats move through a fixed delay line. Beats of accepted packets enter the
data FIFO, and every payload beat sends a descriptor (antenna, channel,
sequence, copy, F0) to the weight path in the same cycle. The weight path
reads the antenna model once per antenna, forms the delay, the phase and the
weight, and pushes one weight per payload beat into the weight FIFO. The
lanes join each payload beat with its weight and multiply its eight samples,
and the egress rewrites the header and drives the output.

.. code-block:: text

   s_axis --> cpr_fdw_ingress --lookup--> cpr_fdw_tables <--access, commit-- cpr_fdw_ctrl <-- APB4
                |        |                   ^  | model entry                   |     |
                |        | descriptor        |  v                               |     +--> irq
                |        +-------------> cpr_fdw_phase --> cpr_fdw_rotor       cfg
                | data FIFO                                   | weight FIFO
                +------------------> cpr_fdw_lanes <----------+
                                          |
                                     cpr_fdw_egress --> m_axis

The units, their stores and their share of the header-in to header-out
latency are listed below. Latencies are in cycles at an idle output.

================  ===========================================  ========================  =======
Unit              Work                                         Store                     Latency
================  ===========================================  ========================  =======
cpr_fdw_ingress   framing, header checks, lookup, descriptors  data FIFO 32 x 258 bits   5
cpr_fdw_tables    lookup, H, B, R, E, commits, copy-back       2 x 1,024 x 49 and        (in 5)
                                                               2 x 256 x 156 bits SRAM
cpr_fdw_phase     delay, sky frequency, phase                  none                      (7)
cpr_fdw_rotor     unit vector, gain, weight FIFO               weight FIFO 32 x 36 bits  (7)
cpr_fdw_lanes     eight complex multiplies, rounding           none                      4
cpr_fdw_egress    header rewrite, output register, skid        two beats                 1
cpr_fdw_ctrl      registers, counters, interrupt               none                      none
================  ===========================================  ========================  =======

A header passes the lanes without a weight, in 10 cycles plus the output
register, and then waits in the egress until its first payload beat has
left the lanes (section 2.5). The weight path takes 14 cycles from
descriptor to weight at the FIFO output and sets the latency of that beat,
so the header leaves 24 cycles after it was taken (fdw_latency). The data
FIFO of 32 beats covers the weight path with room for the input credit.

Wide registers load only with a valid beat or a valid request, and synthesis
turns every load enable of 8 bits or more into a clock gate, so an idle or
stalled engine does not toggle its datapath. The engine shares the
single-port RAM wrapper of the router, whose 256-word tiling serves the
antenna model.

2 Input and output units
========================

The ingress (cpr_fdw_ingress) takes one input beat per cycle into a fixed
delay line of five stages, checks the header in the first stage, sends the
lookup request from the second and applies the lookup response in the last.
Beats of accepted packets are written into the data FIFO, and each payload
beat issues its beat descriptor to the weight path in the same cycle. The
egress (cpr_fdw_egress) rewrites the header of every packet that the lanes
hand over and drives the output through an output register with one skid
entry. The generic FIFO (cpr_fdw_fifo) holds the data FIFO, the epoch FIFO
of the ingress and the weight FIFO of the rotor.

2.1 Ingress pipeline
--------------------

Cycle t is the cycle after the rising edge t at which a header is taken at
the input. The stages of the delay line are listed below.

=====  =========  ==============================================================
Stage  Cycle      Work
=====  =========  ==============================================================
0      t          beat with tkeep-low bytes zeroed, checksum, version and size
1      t + 1      check result, lookup request from registers
2, 3   t + 2, +3  wait for the response, tables handle the request at edge t + 2
4      t + 4      lookup response, keep or drop, write into the data FIFO
=====  =========  ==============================================================

A header is at the data FIFO output from cycle t + 5 when the FIFO is empty.
Payload beat b of the packet follows at cycle t + 6 + b at full input rate.
The delay line never stalls, so the lookup response always meets its header
in stage 4 (LOOKUP_LATENCY = 3 cycles after the request).

Stage 4 keeps the response fields (copy, first antenna, frequency) and the
sequence number of an accepted header for the payload beats behind it. A
header that fails its checks, or whose result is sequence error, stale or
unmapped, is not written, and neither is any beat up to its last payload beat.

2.2 Framing
-----------

A framing state machine at the input assigns every beat its place in the
packet before the beat enters the delay line. Its states are listed below.

========  =====================================================================
State     Behaviour
========  =====================================================================
HEADER    the next beat is a header, tlast on it starts PAD with P zero beats
PAYLOAD   payload beat b, tlast before b = P - 1 starts PAD, no tlast on
          b = P - 1 starts DISCARD, the input stop limit starts STOP_PAD
PAD       tready low, one zero beat enters per cycle while credit allows
STOP_PAD  as PAD, then DISCARD for the late tail
DISCARD   tready high, beats are taken and do not enter the delay line
========  =====================================================================

A fault flag collects partial tkeep, truncation and oversize of a packet. It
travels with each beat, and the malformed event is raised when the last
payload beat of an accepted packet is written with the flag set. Header
check failures raise the malformed event at stage 4 instead, so a dropped
packet is never counted for its framing. Every packet keeps the same framing
whether it is later dropped or not, so a truncated packet that fails its
header check still takes its pad cycles.

The antenna and channel index of each payload beat come from its index b
and the layout (log2 A, log2 C) by shifts, as given for the sample layout.
The descriptor adds A0 from the lookup response to the antenna index in
stage 4. new_antenna is set on beats whose index within the antenna is 0.

2.3 Input credit
----------------

s_axis_tready is a register. An occupancy counter covers the five delay
stages and the data FIFO together, because a beat that has entered the
delay line will be written five cycles later whatever the output does. The
counter adds every beat entering stage 0 and subtracts every FIFO pop and
every beat dropped at stage 4. tready for the next cycle is set when

  occupancy + (beat entering this cycle) < DATA_FIFO_DEPTH

so the pop of the current cycle is not credited until the next one. No
signal from the lanes or the output reaches tready in the same cycle. Pad
beats use the same credit, and tready is high throughout DISCARD because
discarded beats take no FIFO entry.

With the output ready the occupancy stays constant at one beat per cycle in
and out. A payload beat leaves the FIFO once its weight has arrived, at most
WEIGHT_PATH_LATENCY (22) cycles after its descriptor, so at full rate the
FIFO holds about 23 beats and the occupancy about 28. tready stays high
while the occupancy is 30 or less, which leaves a margin of two entries.

2.4 FIFOs
---------

The FIFOs of the input and output units are listed below. Every FIFO is
built from flip-flops, resets only its pointers and count, and loads its
storage only on a push.

===========  =======  =====  ==============================================
FIFO         Entries  Bits   Contents
===========  =======  =====  ==============================================
data         32       258    beat, header flag, last flag
epoch        4        16     epoch of each queued header
weight       32       36     weight of each payload beat (rotor)
===========  =======  =====  ==============================================

Storage is cut into arrays of at most 4,096 bits, the largest array kept in
flip-flops, so the data FIFO holds its 258-bit entries in three arrays of
128, 128 and 2 bits.

The epoch FIFO is pushed with each header and popped when that header leaves
the data FIFO. Every queued header except the newest has its P payload beats
behind it, so at most four headers fit in 32 entries with P = 8.

2.5 Egress
----------

The egress rewrites the header beat on its way into the output register.
Byte 9 bit 0 is set, bytes 16 and 17 take the packet's epoch (big-endian),
and the checksum is the ones' complement of the ones'-complement sum of the
other fifteen words. Payload beats pass unchanged.

The output register drives tdata and tlast, and tkeep is constant all ones.
A skid entry takes the input beat when the output register holds a beat that
is not taken in that cycle. in.ready is the inverse of the skid entry's
valid flag, so it is a register output. When m_axis_tready has been high in
the previous cycle the skid entry is empty and the input is ready, which
gives one beat per cycle under any pattern of tready that allows it.
packet_out is raised at the tlast handshake.

A header in the output register is shown only once its first payload beat is
in the skid entry or at the lanes output. tvalid is therefore the output
register's valid flag ANDed with that condition, a path of two gates from
registers of the egress and the lanes that never includes m_axis_tready.
Once the first payload beat has reached the egress, the beats behind it come
one per cycle, because their weights leave the weight path one per cycle for
an input without gaps. A header that waited is taken together with the
arrival of its first payload beat, so back-to-back packets lose no output
cycle. A release registered one cycle later would cost one cycle per packet.

2.6 Latency
-----------

The latencies of the two units follow from the pipeline structure and are
listed below.

=================================================  ======
Path                                               Cycles
=================================================  ======
header taken to lookup at the tables               2
header taken to data FIFO output, FIFO empty       5
payload beat written to descriptor issued          0
egress input handshake to m_axis_tvalid            1
=================================================  ======

The input and output units together take 6 cycles of the 11 that a header
needs at an idle output, and the remainder belongs to the lanes. The
header's wait in the egress for its first payload beat adds 13, so the
header leaves 24 cycles after it was taken (fdw_latency).

2.7 Events and idle
-------------------

The ingress events are registered one-cycle pulses, listed below.

==========  ======================================================
Event       Raised
==========  ======================================================
packet_in   one cycle after a header enters stage 0
malformed   after a header check failure at stage 4, or after the
            last payload beat of a repaired packet is written
seq_error   after a sequence error response
stale       after a stale response
unmapped    after an unmapped response
input_stop  one cycle after the input stop limit stops a packet
==========  ======================================================

The ingress is idle when its framing state is HEADER and the occupancy is
zero. The egress is idle when its output register and skid entry are empty.
engine_idle is the AND of the idle outputs of the ingress, the lanes and the
egress.

2.8 Reset
---------

The framing state, beat index, wait count, occupancy, tready, delay line
valid flags, packet keep flag, FIFO pointers, output valid and skid valid are
reset.
Beat data, tags, packet context and FIFO storage are not. s_axis_tready and
m_axis_tvalid are also gated by rst_n, so both are low from the start of
reset, before the first rising edge.

2.9 Input stop limit
--------------------

A wait count of 16 bits runs in PAYLOAD. It counts the cycles with tready
high and tvalid low, restarts at every beat taken and holds while tready is
low, so a stalled output never adds to it. The packet is stopped in a cycle
in which it waits and the count plus one is at least INPUT_STOP, with
INPUT_STOP not zero. The compare is greater-or-equal rather than equal, so a
limit lowered below the count already waited stops the packet at its next
waiting cycle instead of never.

At the stopping edge the framing state moves to STOP_PAD and tready falls for
the next cycle. A source beat in the cycle after the stop therefore waits
until the zero beats have entered, and is then taken in DISCARD as part of
the tail. The fault flag of the packet is set at the stop, so the last zero
beat of an accepted packet raises the malformed event as for truncation. The
input_stop event is registered from the stop, for accepted and dropped
packets alike. The zero beats enter one per cycle while the credit has room,
so the packet's input ends at most P cycles after the stop at an output
that moves, and the in-flight count of its copy falls with its last model
read a fixed weight path delay later.

The ingress is not idle in DISCARD, so a stopped packet keeps the locked
registers closed until its tail ends or the engine is reset.

3 Weight path and lanes
=======================

The weight path turns every payload beat descriptor into one complex weight.
cpr_fdw_phase evaluates the delay, the sky frequency and the phase of the
beat, and cpr_fdw_rotor turns the phase into a unit vector, scales it by the
gain and pushes the weight into the weight FIFO. cpr_fdw_lanes pops a beat
from the data FIFO together with its weight and multiplies the eight samples
of the beat. Every step follows the arithmetic of the Campobasso-PR Weighting
Engine Interface Specification, sections 6.2 to 6.6, bit for bit.

The weight path has no ready. It takes one descriptor in every cycle, and
each stage register loads only in a cycle in which it holds a valid beat.
Cycle 0 below is the cycle in which the descriptor is valid.

3.1 Phase unit
--------------

The phase unit reads the antenna model on every descriptor with new_antenna
set, in the cycle of the descriptor, and takes the entry in cycle 2. The
model fields, delta, tau1 delta and tau are loaded only for the first beat of
an antenna and are held for its other beats, so only the frequency and the
f tau product change from beat to beat. model.done is raised with the
packet's copy in the cycle of the last payload descriptor.

The stages are listed below.

=====  ==================================================  ===================
Stage  Operation                                           Arithmetic
=====  ==================================================  ===================
1      f = F0 + c DF                                       5 x 32 tree, 42-bit
                                                           adder
2      wait for the model entry
3      delta = n - n0                                      32-bit adder
4      tau1 delta                                          32 x 32 multiplier
5      tau = tau0 + floor(tau1 delta / 2^8), saturated     57-bit adder
6      bits 61:30 of f tau                                 42 x 44 multiplier
7      phi = theta + bits 61:30, modulo 2^32               32-bit adder
=====  ==================================================  ===================

Because tau0 2^8 is a whole multiple of 2^8, floor(S / 2^8) equals tau0 plus
the floor of tau1 delta / 2^8, so stage 5 needs a 57-bit adder rather than a
66-bit one. Only bits 61 to 30 of the f tau product are stored, and synthesis
removes the columns of the product above bit 61.

A beat whose tau was saturated flags its packet. range_error pulses for one
cycle in cycle 6 after the last descriptor of a flagged packet, once per
packet.

3.2 Rotor
---------

The rotor splits phi into the quadrant q, the table index i and the residual
r. The quarter-wave table cpr_fdw_quarter_table holds the 1,025 entries of
Q(k) as constant logic with two read ports, one for Q(i) and one for
Q(1024 - i). It is written by scripts/gen_fdw_quarter_table.py, which refuses
an entry within 10^-6 of a rounding tie.

The stages are listed below.

=====  ==================================================  ===================
Stage  Operation                                           Arithmetic
=====  ==================================================  ===================
1      rho = floor(r 411775 / 2^20), table reads           20 x 19 constant
                                                           multiplier
2      c0 rho and s0 rho                                   two 18 x 19
                                                           multipliers
3      sa and ca, rounded at bit 27                        19-bit adders
4      limit to +-131071, quadrant, -su                    18-bit negation
5      g cu and g (-su)                                    two 17 x 18
                                                           multipliers
6      w_re and w_im, rounded at bit 15                    18-bit adders
=====  ==================================================  ===================

The limit is applied before the quadrant negation. This is exact because the
range is symmetric. The sine leaves stage 4 already negated, since the weight
needs -g su. Stage 6 pushes into the weight FIFO, a cpr_fdw_fifo of
WEIGHT_FIFO_DEPTH (32) entries of 36 bits. The ingress issues a descriptor
only when the data FIFO has room for its beat, and the weights in the rotor
and in the weight FIFO all belong to beats in the data FIFO, so the weight
FIFO cannot overflow.

The latencies of the weight path are listed below.

=========================================  =========
Interval                                   Cycles
=========================================  =========
descriptor to model read                   0
descriptor to model entry                  2
descriptor to phase output (phase.valid)   7
phase output to weight FIFO push           6
descriptor to weight FIFO push             13
descriptor to weight at the FIFO output    14
=========================================  =========

The push comes 13 cycles after the descriptor, within the limit of 22
cycles set by WEIGHT_PATH_LATENCY.

3.3 Lanes
---------

cpr_fdw_lanes takes a beat from the data FIFO when the beat is a header, or
when it is a payload beat and a weight is waiting. A payload beat pops its
weight in the same cycle. A header beat goes through the same multipliers with
the weight 1 + 0j and a shift of 0, so its bits and its epoch leave
unchanged and no header can saturate. Each of the eight lanes
(cpr_fdw_lane) has four 16 x 18 multipliers.

The stages are listed below.

=====  ==================================================  ===================
Stage  Operation                                           Arithmetic
=====  ==================================================  ===================
1      operand registers (samples, weight, shift)
2      y_re = I w_re - Q w_im and y_im = I w_im + Q w_re   two 16 x 18 products
                                                           in one tree, 35 bits
3      y + 2^(s-1) - 1 + bit s of y                        35-bit adder
4      arithmetic shift by s, limit to 16 bits             barrel shifter and
                                                           compare
=====  ==================================================  ===================

Adding 2^(s-1) - 1 and bit s of y before the floor shift rounds half to
even. For s = 0 both terms are zero. The stage 4 register is the output
register of the out stream, so a beat leaves the lanes 4 cycles after it is
taken.

The whole lanes pipeline stalls while its output register holds a beat that
is not taken, so out stays stable under backpressure. While out.ready is
high the lanes take and deliver one beat in every cycle. data.ready and
weight.ready depend on out.ready in the same cycle through the stall. The
saturated output is registered and carries the number of saturated samples
(0 to 8) of the beat that entered the output register in the previous
cycle, so a stalled beat is counted once. idle is high when no stage holds a
beat.

3.4 Timing
----------

The multipliers are staged so that each stage holds at most one partial
product tree and one adder level. The worst path of the engine, from the
phase register of cpr_fdw_phase to the first stage of cpr_fdw_rotor, meets
the 15.625 ns clock at the slow corner (1.08 V, 125 C) with 0.31 ns to
spare by the estimate of synthesis (make synth-fdw). Synthesis trades spare
time for area, so this margin is small by construction. The weight path and
the lanes take the shares of the engine's area listed below.

=============  ======  ==========  ===========
Unit           Cells   Registers   Area (um2)
=============  ======  ==========  ===========
cpr_fdw_phase  12,903  824         158,623
cpr_fdw_rotor  23,084  1,503       268,963
cpr_fdw_lanes  49,151  1,823       555,312
=============  ======  ==========  ===========

The 32 multipliers of 16 x 18 bits in the lanes take most of their area.

4 Tables
========

cpr_fdw_tables holds the context map and the antenna model, decides every
lookup, and runs the commit from arm to the end of the copy-back. It is built
from the four modules below.

========================  ==================================================
Module                    Contents
========================  ==================================================
cpr_fdw_tables            lookup pipeline, model read register, wiring
cpr_fdw_tables_commit     H, R, B, E, commit state, in-flight counts, idle time
cpr_fdw_tables_store      four RAMs, port selection, clear, APB access
cpr_fdw_tables_copy       dirty vector and copy-back of one table
========================  ==================================================

4.1 State
---------

The control state of the unit is listed below. Every register in the table
is reset. Data registers of the pipelines load only with a valid request and
are not reset.

====================  =====  ==================================================
Register              Bits   Meaning
====================  =====  ==================================================
state_q               2      idle, armed, retiring or copying
active_q              1      copy that is active, 0 after reset
epoch_q               16     E
highest_q             32     H, with highest_valid_q
retired_q             32     R, with retired_valid_q
boundary_q            32     B of the armed or last commit
flight_q              2 x 8  packets in flight per copy
idle_q                24     idle count, saturating
clear_index_q         10     next entry of the clear, with cleared_q
dirty_q               1,280  map and model entries written since the last commit
access_state_q        2      APB access: idle, operate, capture, done
====================  =====  ==================================================

The two copies of each table are separate single-port RAMs behind
cpr_ram_sp, so that the copy-back reads the active copy and writes the
shadow copy in the same cycle. The map RAMs are 1,024 x 49 bits and use one
1,024 x 64 macro each. The model RAMs are 256 x 156 bits and use three
256 x 64 macros each. The macros of the unit are listed below.

===================================  =====  ===============================
Macro                                Count  Use
===================================  =====  ===============================
RM_IHPSG13_1P_1024x64_c2_bm_bist     2      context map, one per copy
RM_IHPSG13_1P_256x64_c2_bm_bist      6      antenna model, three per copy
===================================  =====  ===============================

The 256-word tiling is selected by the MACRO_DEPTH parameter of cpr_ram_sp,
which defaults to 1,024, so the router's RAMs are built as before.

4.2 Lookup
----------

A header taken at edge t has its request valid in the cycle before edge
t + 2, and the response is valid three cycles after the request. The steps
are listed below, with u = t + 2 the edge that ends the request cycle.

=====  ===================================================================
Edge   Action
=====  ===================================================================
u      sequence error and stale decided, copy and epoch fixed, H moved,
       lookup counted in flight, map read of the chosen copy issued
u + 1  entry valid and A0 + A <= 256 checked at the RAM output, result
       and entry registered, the in-flight count taken back when the
       entry makes the header unmapped
u + 2  response registered
=====  ===================================================================

The entry is checked at the RAM output rather than from a register, so an
unmapped header is out of the in-flight count from edge u + 1 on and never
holds the idle count (section 1.3).

The copy is the shadow copy, with epoch E + 1, while the state is armed or
retiring and d(n, B) >= 0, and otherwise the active copy with epoch E. The
copy and epoch are registered at edge u together with the decision, so the
later steps never look at the commit state again.

A commit command completing at edge u is refused or accepted on the state
before the edge: the registered commit state and the registered H for the
jump test d(N, H) > J. An accepted command then sees the H that the lookup of
the same edge leaves. The late test, the boundary H + 1 and the re-base all
use this value, which is formed from the request and the registered H in the
same cycle. A re-base sets H to N - 1 after the lookup has moved it.

R is forgotten at the edge at which d(H, R) exceeds 4,096 for the H after the
lookup of that edge. Retirement sets R = B and a re-base clears it.

While the clear runs, a lookup reads no RAM. It still moves H, and its
result is unmapped unless it is a sequence error.

4.3 Commit, retirement and swap
-------------------------------

The commit runs through the states below.

=========  ===================================  ==============================
State      Left when                            Action on leaving
=========  ===================================  ==============================
idle       a command is accepted                B and, for a re-base, H set
armed      a lookup with d(n, B) >= LAG that    R = B, R kept
           is not a sequence error, or the
           idle count reaches IDLE (not 0)
           while d(B, H) <= 1
retiring   no packet in flight in the active    copies swap roles, E + 1
           copy, and no lookup of this edge
           takes it
copying    both copy-back schedulers are empty  commit_done for one cycle
=========  ===================================  ==============================

The refusal of a command is decided on the state before its edge. The cases
are listed below, and every other command is accepted.

=========  =====================================  ==============================
State      Command                                Answer
=========  =====================================  ==============================
any        before the clear has finished          held with pready low
idle       re-base, or H unset, or d(N, H) <= J   accepted, armed
idle       not a re-base, H set, d(N, H) > J      refused
armed      re-base                                accepted, replaces the commit
armed      not a re-base                          refused
retiring   any                                    refused
copying    any, the finishing edge included       refused
=========  =====================================  ==============================

A re-base accepted while armed keeps the state armed and sets B = N and
H = N - 1, forgets R and leaves E and the shadow copies as they are. It wins
over a retirement of the same edge, by lookup or by idle count, so the commit
stays armed with the new boundary. The lookup of that edge is still decided
first, against the old boundary. A command with bit 0 clear never reaches
the tables.

The in-flight count of a copy rises at every lookup that passes the sequence
and stale checks and takes that copy, falls at the next edge when the map
entry makes the lookup unmapped, and falls at model.done of the copy. The
count is kept per copy rather than per epoch. Once retired, no lookup takes
the active copy, so the count of the active copy only falls until the swap.

The idle count restarts at every lookup that is not a sequence error, so
stale lookups and lookups during the clear restart it. It is held at zero
while a packet is in flight in the active copy, which is the count of the
active copy less an unmapped take-back of the same edge, and a packet counts
up to and including the edge of its model.done. At every other edge it
counts up by one. The commit retires at the edge at which the count reaches
IDLE, that is when the count is at least IDLE - 1 before an edge that
neither restarts nor holds it, and only while d(B, H) <= 1 on the
registered B and H. A lookup on that edge restarts the count, so it comes
first and the commit does not retire there.

The count runs whether or not a commit is armed. A count that has reached
IDLE before the arm therefore retires the commit at the first edge after the
arm at which the count is neither restarted nor held and d(B, H) <= 1. The
same holds after a re-base that replaces an armed commit.

The tables clear busy at the edge that ends the copy-back and raise
commit_done in the cycle after it. The control unit reports the OR of the
two as STATUS.busy and sets the commit done cause from commit_done, so the
busy bit and the cause change at the same edge (section 5.1).

4.4 Copy-back
-------------

Each table has its own copy-back scheduler, and the two run in parallel. A
scheduler holds the dirty vector of its table as words of 32 flip-flops. An
APB write sets the bit of its entry. While the state is copying, a two-level
priority encoder finds the lowest dirty entry, first the lowest word with any
bit set and then the lowest bit in it, and loads it into a pending register,
clearing its dirty bit. The pending entry is read from the active copy in the
first cycle in which the weight path does not use that RAM, and its data is
written into the shadow copy in the next cycle, straight from the RAM output.
The next entry is loaded in the same cycle as the read, so the scheduler
copies one entry in every free cycle.

The weight path has priority on the active RAMs. The map is read by at most
one lookup per packet, so the map copy-back takes about Dm (P + 2) / (P + 1)
cycles plus four. The model is read on new-antenna beats, which leave at
least the header cycle of every P + 1 input cycles free, so the model
copy-back takes at most (P + 1) Da cycles plus four. Both are within
16 + 2 Dm + (P + 1) Da cycles of the swap. The shadow RAMs are used by no
other requester while the state is copying, because table writes and shadow
reads are refused and every packet in flight reads the new active copy.

4.5 RAM ports
-------------

Every RAM has one port. Its requesters are served in the order below, and a
requester of lower rank waits.

====  =====================================  ===============================
Rank  Requester                              RAMs
====  =====================================  ===============================
1     clear after reset                      all four
2     lookup map read, model read            copy named by the request
3     copy-back read                         active map or model
4     copy-back write                        shadow map or model
5     APB write, read active, read shadow    copy named by the operation
====  =====================================  ===============================

The clear writes zero to entry k of both map RAMs and, for k below 256, of
both model RAMs at the k-th cycle after reset, and ends after 1,024 cycles.

4.6 Model reads and APB access
------------------------------

A model read in cycle t addresses the RAM of read_copy at the end of cycle t,
and the entry is registered at the end of cycle t + 1, so entry_valid is high
in cycle t + 2. Model reads are never refused.

An APB operation is held by the control unit until access_done, and waits
until the clear has finished. A read whose RAM is free in the first access
cycle is issued there. Every other operation moves to the operate state and
is decided there, in the cycle of its completion. Operation 0 and refused
operations complete in the operate cycle. A write completes in the first
operate cycle in which its shadow RAM is free, and the RAM is written and
the entry marked at the completing edge. A read waits in the operate state
for a free cycle of its RAM, and completes two cycles after its RAM read.

Writes and shadow reads are refused while a commit is in progress, and an
index above 255 is refused for the model table. The refusal is taken from
busy in the operate cycle, so busy is taken before the completing edge, and
a write that completes on the edge at which busy clears is refused. A shadow
read that is accepted keeps busy low until it completes, because only a
command can set busy and APB accesses do not overlap.

APB operations have the lowest rank on every RAM port (section 1.5). A read
of the active copy during the copy-back waits while the copy-back reads that
RAM, so the copy-back is never delayed by APB reads. A read of the active
copy addresses the copy that is active in the cycle of its RAM read, and
keeps that data when a swap falls between the RAM read and its completion.

5 Control
=========

cpr_fdw_ctrl is the APB4 slave of the engine. Register reads and writes
complete in the access cycle without wait states. The register read value is
multiplexed from the decoded address, and a write merges pwdata into the
current value under pstrb before the range checks.

5.1 Commands and table operations
---------------------------------

A write of COMMAND with all strobes set is held with pready low until the
tables report the clear finished. From then on command_valid is driven in the
access cycle when bit 0 is set, and pready completes the access in the same
cycle with pslverr taken from command_refused. The command therefore takes
effect at the edge at which the access completes. A write with bit 0 clear
completes without effect and without pslverr.

A write of TABLE_OP with all strobes set drives access_valid until
access_done, and pready follows access_done. The staging words are loaded
from the read entry at the completing edge of a successful read, with the
words not used by the table set to zero.

In the cycle of the commit_done pulse the tables are already idle, while
STATUS.busy is still set. A command completing in that cycle is refused by
the control unit itself, counted and flagged as refused, and never reaches
the tables. A table write or shadow read starting in that cycle completes at
once with pslverr and never reaches the tables either. One that started a
cycle earlier is already waiting in the operate state of the tables, which
see busy clear by then. The control unit keeps it valid, presents it as
operation 0 so that the tables complete it without effect, and answers
pslverr. An active read is passed on as usual. This keeps the rule that a
command or write on the edge at which busy clears is refused.

5.2 Write rules
---------------

A write is refused with pslverr, and changes nothing, in the cases below.
The range checks apply to the value merged under pstrb.

=============================  =============================================
Register                       Refused when
=============================  =============================================
ID, STATUS, HIGHEST, BOUNDARY  always
COMMAND, TABLE_OP, counters    pstrb is not 4'b1111
RUN, LAYOUT                    locked, size code 3, or log2 A + log2 C > p
SHIFT, CHANNEL_STEP            locked
LAG                            merged [15:0] above 0x7FFF
JUMP                           merged [23:0] equal to 0
=============================  =============================================

An access to an address outside the register map completes without wait
states and without pslverr. A read returns 0 and a write is ignored.

5.3 Counters and interrupt
--------------------------

The ten counters are kept in cpr_fdw_ctrl_counters. Each adds its event
count of the cycle, 0 to 8 for the saturated samples and 0 or 1 for the
others, saturates at 2^32 - 1, and loads only in a cycle with an event or a
clear. A clear of a counter wins over an event of the same cycle.

The sticky causes are set by their events and cleared by writes of 1 to
IRQ_STATUS. The next cause value is the old value without the cleared bits,
with the set bits added last, so a cause set in the cycle of its clear stays
set. irq is registered from the next cause and enable values and is forced
low while rst_n is low.

The counters and causes can be read and forced by a testbench at the paths
below, relative to cpr_fdw_top. A counter register loads only with an event
or a clear, so a value deposited there stays until the next one.

==================================================  ===========================
Path                                                Contents
==================================================  ===========================
u_ctrl.u_counters.g_counter[i].value_q              counter i, 32 bits
u_ctrl.irq_status_q                                 causes, bit i is cause i
u_ctrl.irq_enable_q                                 IRQ_ENABLE
==================================================  ===========================

The pstrb merge of a write is the function merge_write of cpr_apb_pkg, which
the router's control unit shares.

pready, pslverr and prdata are formed from psel and penable gated by rst_n,
and irq is the register gated by rst_n. Both pready and irq are therefore
low in any cycle in which rst_n is low, from the moment rst_n falls.

6 Checkers
==========

The bound checkers of the engine state the properties below as concurrent
assertions, among others.

=====================  =======================================================
Checker                Properties
=====================  =======================================================
cpr_fdw_tables_check   lookup and model latencies, clear length, no read while
                       clearing, in-flight counts without underflow or
                       overflow, swap only with no packet of the old epoch in
                       flight, epoch changes only at the swap, no read of the
                       old copy after the swap, H moves only at a lookup or a
                       re-base, one answer per command, each refusal case of a
                       command and acceptance otherwise, B changes only at an
                       accepted command, a re-base of an armed commit
                       replaces it with E kept, idle count restarted by
                       lookups and held by packets in flight, idle
                       retirement only with d(B, H) <= 1 and no restarting
                       lookup and always when its conditions hold, table
                       write refused exactly when busy before its completing
                       edge and written at that edge, APB operations never
                       on a RAM port used by the weight path or the
                       copy-back, copy-back only while copying
cpr_fdw_ctrl_check     APB4 slave rules and master rules, no wait state for
                       registers or a command after the clear, quiet response
                       to an address outside the map, command with bit 0
                       clear without effect, command answered in its cycle
                       and never twice, table access held until done, locked
                       registers stable while locked, LAG and JUMP in range
                       and out-of-range writes refused, counter clear only
                       with full strobes, layout within the payload, counters
                       only rise unless cleared, irq registered, busy
                       clearing exactly at the edge that sets the commit
                       done cause, no command, table write or shadow read
                       passed on in that cycle, and every write or shadow
                       read that completes while busy is set refused
cpr_fdw_ingress_check  lookup timing, credit and FIFO bounds, framing to P at
                       the FIFO output, one descriptor per payload beat, a
                       stop exactly when a wait count kept from the input
                       pins reaches INPUT_STOP, one zero beat per cycle with
                       credit after a stop and tready low until the last,
                       the late tail taken at full rate without entering the
                       delay line and without a header
cpr_fdw_egress_check   output protocol, tlast at P, weighted flag and
                       checksum, a header shown only with its first payload
                       beat at hand, and tvalid high after every ready cycle
                       inside a packet whose beats entered the data FIFO in
                       consecutive cycles
=====================  =======================================================

The counter properties are written on module-level vectors indexed by the
generate variable. Verilator 5.052 takes the sampled history of a net
declared inside a generate block, for $past and for the antecedent of
``|=>``, from the first iteration, so a per-iteration net made every counter
compare with counter 0 and fire after its first event.

7 Layout
========

The engine is placed and routed whole by the OpenROAD flow for IHP SG13G2,
starting from the synthesized netlist (make pnr-fdw). Its settings in
syn/cpr_fdw_config.mk give a die of 2,600 um square with the core 20 um
inside it, list its two SRAM macro sizes, and include the router's settings
in syn/config.mk for rows, repairs, the supply grid and the final checks. The
constraints are the router's (syn/cpr_layout.sdc), with the same port delays
referenced to the clock tree. Hold is repaired to a margin of 0.3 ns rather
than 0.2 ns, because routing took back up to 0.05 ns of a 0.2 ns repair at
the fast corner between the input stages and the data FIFO of the ingress.
There are no timing exceptions.

The routed netlist is proved equal to the RTL in two steps (make eq-fdw):
the synthesized netlist against the RTL, with the hints of the synthesis run
that the layout started from, then the routed netlist against the
synthesized one. A single step from the RTL to the routed netlist left
compare points undecided at its budget of 3,600 s. The gate-level runs (make
gls-fdw) and the power runs (make power-fdw) use a copy of the testbench
without the counter deposits of fdw_count_limit, which reach into the RTL
hierarchy, and refuse a stimulus that uses them.
