=================================
Campobasso-PR Microarchitecture
=================================

1 Block structure
=================

The router core (cpr_core) contains four ingress units, four egress units and
one each of remap, stream, buffer and control. The top level (cpr_top)
instantiates the core at full size with flat ports. Every size is a parameter
of the core, and the small build (two ports, four streams, four-position
windows, eight slots) is used for proofs. The behaviour at the ports is
defined in the Campobasso-PR Interface Specification, and this document
describes how the units share it.

::

    s0..s3 --> cpr_ingress x4 --lookup--> cpr_remap <-- table, commit -- cpr_ctrl <-- APB4
                 |      |                    | routes, G, epoch           |
                 |      +--commit--> cpr_stream <--release-- cpr_egress x4 --> m0..m3
                 | slot, write               |                  | read, free
                 +-------------> cpr_buffer <-------------------+        irq <-- cpr_ctrl

2 Units
=======

Each unit owns the state listed below. No state is shared except through the
unit interfaces of section 3.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Unit
     - Owns
   * - cpr_ingress (x4)
     - header checks and pipelined checksum, framing against tlast and tkeep,
       lookup request, slot request and admission bound, ingress FIFO of 16
       beats, beat writes, commit of the finished packet, release_slot tokens
   * - cpr_remap
     - table RAMs (active and shadow), route records of both copies, dirty
       vector, station sequence G and resync state, commit arming, boundary,
       epoch, retirement and copy-back, table clear after reset
   * - cpr_stream
     - 64 stream contexts (NE, held bitmap, F, flush point, route selection),
       slot pointer RAM, tick prescaler and G record, expiry, classification,
       releasable vectors, release responses, flush
   * - cpr_buffer
     - eight packet banks, port-to-bank schedule, write and read staging
       FIFOs, free list, per-slot owner and user flags, stream and output caps
   * - cpr_egress (x4)
     - round-robin pick over releasable streams, header rewrite and checksum,
       fill packets, payload reads, output FIFO of 16 beats, output disable,
       stall detection
   * - cpr_ctrl
     - APB4 slave, configuration registers, commands, counters, interrupt
       causes and irq

3 Unit interfaces
=================

Units are connected by SystemVerilog interfaces with modports, one file each.
They are listed below with the direction of their requests.

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - Interface
     - From, to
     - Use
   * - cpr_lookup_if
     - ingress, remap
     - one lookup outstanding per input (source, group, s), answered with
       routed, unrouted, sequence error, late or duplicate, and the stream
       and port
   * - cpr_early_if
     - remap, stream
     - early late and duplicate check of a routed lookup, answered in the
       cycle of the query from the flop context
   * - cpr_slot_if
     - ingress, buffer
     - slot request held until granted, refused at a cap or withdrawn at the
       admission bound, with stream, port and user flags for the owner record
   * - cpr_write_if
     - ingress, buffer
     - in-order beat writes (slot, beat, last) and release_slot tokens
   * - cpr_commit_if
     - ingress, stream
     - commit of a finished packet (stream, s, slot, or no slot), answered in
       order with held, late, duplicate or overrun
   * - cpr_release_if
     - stream, egress
     - releasable vector per output, release request, and a response with
       slot or fill marker, sequence, route and epoch
   * - cpr_read_if
     - egress, buffer
     - in-order beat reads, user flag lookup for a slot, and slot frees
   * - cpr_route_if
     - remap, stream
     - route records of both copies, armed, B, E, arm, retire and re-base
       pulses, G, and the retire condition back from the stream unit
   * - cpr_table_if
     - ctrl, remap
     - APB table accesses, commit command and status
   * - cpr_flush_if
     - ctrl, stream
     - flush command, acknowledge with error, running flag

Event pulses for counters and interrupt causes travel from every unit to
cpr_ctrl as packed structs, not as interfaces.

4 Packet path
=============

The ingress checks the header in the cycles after the header beat, with the
16-word ones'-complement sum split over two adder stages. A good header is
looked up in cpr_remap, and a routed packet asks cpr_buffer for a slot for its
stream and output. Payload beats keep flowing into the 16-beat ingress FIFO
while the lookup and the grant complete, so an input takes one beat per cycle
when slots are available. tready drops only when this FIFO is full. Beats then
go to the buffer write port with their slot, beat index and a last flag.

The packet is committed to cpr_stream in the cycle after its last beat has
been taken from the input and handed to the write port. A held packet is
done. For a late, duplicate or overrun answer the ingress sends a
release_slot token behind its last staged beat. An early drop (unrouted,
sequence error, late or duplicate) requests no slot and discards the beats to
tlast. A routed packet that is refused a slot at a cap, or gets no slot
within the admission bound, also discards its beats, and when its last beat
leaves the ingress FIFO without a framing fault it commits with the no_slot
flag set. cpr_stream classifies it as any other commit and moves F on an
overrun, but sets no held bit, counts nothing and answers a free position as
late. The ingress sends no token for such a commit.

The egress picks a stream whose head is releasable and routed to its output,
and cpr_stream answers with the slot or a fill marker, the sequence, the route
and the epoch. The egress builds the header, queues it, reads the payload (or
zeros) into its 16-beat output FIFO, and frees the slot after its last beat
is read. The header leaves only when beat 0 sits in the FIFO behind it, which
a fill always meets. The next packet is picked and read while the current one
leaves, so packets leave back to back.

5 Buffer banks and schedule
===========================

The payload of a slot is striped across eight single-port banks of
1,024 x 256 bits. Beat i of slot n sits in bank i mod 8 at address
4n + i div 8, so each bank is 4 x NUM_SLOTS deep. In cycle t, write port p
owns bank (p + t) mod 8 and read port p owns bank (p + 4 + t) mod 8. The
eight ports therefore never meet on a bank and no arbitration is needed. A
beat waits in the staging FIFO of its port until its bank comes round, at most
seven cycles, after which a port moves one beat per cycle. Eight entries per
write FIFO cover the worst realignment.

A packet may be committed before its last beats reach their banks. A read of
beat i still follows its write, because a reader starts at beat 0 at least a
pipeline depth after the commit and a writer waits at most seven cycles. A
checker asserts this per slot and beat.

The free list grants at most one slot per cycle, round-robin over the inputs.
A grant needs a free slot and the stream and output below their caps, counted
from the owner record of each slot. A request whose stream or output count is
at or above its cap is refused in the same cycle, whether a slot is free or
not, and the ingress ends the admission of that packet at once, counts it as
no slot and moves on to its next record. Only a request below both caps waits
for a free slot, within the admission bound. A cap that is reached or lowered
while a request waits refuses it from that cycle on.

The refusal shares the count lookup and compare of the grant, and in the
ingress it feeds only the step of the slot pointer and the no slot event.
The ingress drives req_valid from the record and its age, not from the
refusal, so the request does not depend on its own answer and no
combinational loop forms through the buffer.

A slot returns to the free list only when a free was asked for it and its
staged writes are complete, that is when its last beat has been written or a
release_slot token of its write port has passed. Frees that arrive together
wait in short queues. A slot counts for its stream and output until it is
back on the free list, so a request can be refused for a slot that its owner
has already freed.

The FIFOs of the packet path are listed below with the reason for each depth.
Staging FIFOs follow from the bank schedule, in which a port waits at most
seven cycles for its bank, and the others from the latency that they cover.

.. list-table::
   :header-rows: 1
   :widths: 22 9 9 60

   * - FIFO
     - Width
     - Depth
     - Reason
   * - Ingress FIFO (cpr_ingress)
     - 258
     - 16
     - Payload beats arrive at one per cycle while the header is checked in
       two stages, looked up and granted a slot, the last two taken
       round-robin over the inputs. Beats also wait here while the write
       staging is full after a bank wait. The depth must be a power of two
       for the index arithmetic.
   * - Packet records (cpr_ingress)
     - 102
     - 4
     - One record per packet from its header beat until its last beat is
       drained. The check, lookup, slot and drain steps each have a pointer,
       so four packets can be at different steps at once.
   * - Write staging (cpr_buffer, per write port)
     - 271
     - 8
     - The head waits up to seven cycles for its bank while beats arrive at
       one per cycle, and once aligned the port moves one beat per cycle. A
       backlog of seven fits with write_ready still high.
   * - Read staging (cpr_buffer, per read port)
     - 13
     - 8
     - As for the write staging, for read requests.
   * - Output FIFO (cpr_egress)
     - 263
     - 16
     - An entry is allocated when its read is taken and filled at most 11
       cycles later (bank wait 7, read pipeline 3, FIFO write 1). Eleven
       reads in flight and the header entry need 12 entries, and sixteen is
       the next power of two.
   * - Read tags (cpr_egress)
     - 14
     - 32
     - One tag per read in flight: 16 for reads with FIFO credit, and 16 for
       the reads of a dropped packet, which take no FIFO entry.
   * - Descriptor queue (cpr_egress)
     - 86
     - 2
     - The packet being read and the next one, so the next packet is picked
       while the current one is read.
   * - Free queue (cpr_egress)
     - 8
     - 8
     - Up to two frees enter in a cycle and one leaves. The count of queued
       frees and of those that started packets still owe must be five or
       less for a packet to start, so the two entries of one cycle always
       find room.

6 Stores
========

RAMs are reached only through the wrappers cpr_ram_sp and cpr_ram_1r1w, which
map an array of more than 4,096 bits to IHP SG13G2 SRAM macros and tie off
their test pins. The stores are listed below, and every other store is made of
flip-flops.

.. list-table::
   :header-rows: 1
   :widths: 22 14 26 38

   * - Store
     - Unit
     - Size
     - Implementation
   * - Packet banks
     - cpr_buffer
     - 8 x 1,024 x 256 bits
     - 4 x RM_IHPSG13_1P_1024x64 per bank
   * - Remap table, two copies
     - cpr_remap
     - 2 x 1,024 x 32 bits
     - 1 x RM_IHPSG13_1P_1024x32 per copy
   * - Slot pointers
     - cpr_stream
     - 64 x 16 x 8 bits
     - 1R1W, RM_IHPSG13_2P_1024x16
   * - G record
     - cpr_stream
     - 1,024 x 32 bits
     - RM_IHPSG13_1P_1024x32
   * - Route records, slot owners and flags, stream contexts, dirty vector
     - several
     - each under 4,096 bits
     - flip-flops

Read data is valid in the cycle after the read and is registered before any
further logic, because the SRAM clock-to-output time is 7.4 ns of the 15.6 ns
cycle at the slow corner.

7 Remap pipeline
================

Lookups from the four inputs are taken round-robin, one per cycle. The update
of G, the resync count and the choice of table copy for the sequence are made
in the first stage, in lookup order. Arming and re-base are placed between two
lookups at that stage, so no lookup is split across an arm. The table RAM of
the chosen copy is then read and its output registered, the early check is
asked of cpr_stream, and the answer returns to the input.

Route records of both copies are flops, updated with each accepted shadow
write and swapped at retirement. The write rule of the Campobasso-PR Interface
Specification, section 10.1, keeps at most one valid entry per stream and
copy, so a record always equals its entry. A 1,024-bit dirty vector marks the
entries written since the last commit, and after the swap only those are
copied back, in cycles without a lookup on that RAM. After reset both copies
are cleared in 1,024 cycles before any lookup is routed.

8 Stream pipeline
=================

cpr_stream takes one event per cycle, chosen in a fixed order: arm and retire
steps from cpr_remap, then the flush command, then ingress commits
round-robin, then egress releases round-robin. The context that every stream
must show at once (NE, held bitmap, refused bitmap, F, flush point,
releasable and route selection bits) is kept in flops. An event does its
read-modify-write of one stream's context in a single cycle, so no forwarding
is needed.

The refused bitmap (Campobasso-PR Interface Specification, section 8.4) sits
beside the held bitmap, one bit per window position, indexed by s mod W. A
commit without a slot whose verdict is held sets the refused bit of its
position instead of the held bit, so the two bitmaps never share a bit. Its
slot pointer write lands on that position and is never read. The early check and the commit verdict judge a
position against held OR refused, which makes a later packet for a refused
position a duplicate and keeps its fill from being decided, and the flush
point is taken over the same OR. The refused bit of each head is a further
input of the releasable vectors, beside held, expired, below F and flushed,
so a refused head is releasable in the same 6 cycles after its commit as a
held one and never waits for expiry. A release sends a fill whenever the
head is not held, reads no slot pointer for it, and clears both bits of the
head. The arm that attaches a stream clears both bitmaps with the rest of
its context. The bitmap adds 64 x 16 flops and one OR per window position to
the early check and the commit verdict, which stay within their cycle.

Slot pointers are kept in a 1R1W RAM addressed by {stream, s mod W}. A commit
writes it and a release reads it, and a write is visible to a read in the next
cycle. Releasing the head therefore shifts nothing.

Expiry is computed for the head of every stream in parallel (s + L <= G_exp)
and registered. The releasable vectors for the outputs are registered as well.
After the release of stream k its releasable bit is held low for two cycles,
so a head is never released twice. One cycle is not enough, because in the
cycle after a release the registered expiry flag still describes the old
head. With a one-cycle mask the stream pipeline model releases a fill for a
new head that is neither held nor expired (Campobasso-PR Interface
Specification, section 20).

At every microsecond tick G is written into the G record and the entry of T
ticks earlier is read back and registered. G_exp takes the maximum of its old
value and the value read. A saturating tick count from reset or re-base keeps
the record from being read before it was written.

The stream pipeline is sized as follows.

==========================================  =========================
Item                                        Budget
==========================================  =========================
sustained commits and releases              4 and 4 per 9 cycles
commit to releasable                        6 cycles
release request to response                 3 cycles
==========================================  =========================

9 Egress pipeline
=================

Each egress runs a pipelined 64-way round-robin arbiter over the releasable
streams of its output and keeps one release request outstanding. The
response becomes a descriptor, the header beat is built and queued, and the
payload beats are read from the buffer (or made zero for a fill) into the
16-beat output FIFO. Once the header leaves, tvalid stays high to tlast
whatever tready does.

When its enable is cleared the egress finishes a packet already presented
and keeps picking releases at full rate, freeing each slot at once without
sending. Packets in the FIFO that have not started are dropped and their
slots freed after their reads complete.

10 Control
==========

cpr_ctrl decodes APB4 accesses with no wait state for registers. Table
accesses and commands are passed to cpr_remap or cpr_stream and complete when
answered. It keeps the configuration struct that every unit reads, the twelve
saturating counters, the sticky interrupt causes and irq.

11 Budgets
==========

The figures below are the design's allocation of the targets. Each unit meets
its share in its own tests.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Item
     - Budget
   * - Port load
     - 10 Gb/s of 1,056-byte packets is one packet per 54 cycles, 33 beats
       each, 61 % of a port. Fills may use the remaining 39 %.
   * - Banks
     - 8 accesses per cycle on 8 single-port banks, no arbitration
   * - Slots
     - target 1 with 64 streams holds at most about 3 per stream plus 8 in
       flight, about 200 of 256
   * - Stream pipeline
     - 4 commits and 4 releases per 9 cycles sustained at 256-byte payloads,
       with back-to-back events on one stream
   * - Lookups
     - one per cycle for all inputs, plus the copy-back in free cycles
   * - Target 2
     - last input beat to commit 4, commit to releasable 6, pick to first
       output beat 14 (release 3, bank wait 7, read and FIFO 4), total 24 of
       32 cycles
   * - Target 3
     - tick rounding 64, G update 8, record read 4, stream pipeline 8, total
       84 of 128 cycles after T x TICK. First fill beat at an idle output
       within 24 more.
   * - Commit
     - arm to retire about (B - G) + L slices, plus the copy-back of the dirty
       entries
   * - Clock
     - 15.6 ns at the slow corner. Long paths to pipeline early are the
       16-word ones'-complement sum, the 64 expiry compares against G_exp and
       the 64-way round-robin.

12 Power and interference
=========================

Wide registers load only when their data is valid, so idle buses do not
toggle. Synthesis turns every enable shared by eight or more register bits
into an integrated clock gate (sg13g2_lgcp_1), so most registers are clocked
only in the cycles in which they load. The reset input is timed for this
reason, because an enable on an untimed path keeps its multiplexer. A RAM is
enabled only in a cycle that uses it. Fill payloads are zero, and idle output
data holds its last value. No counter or scan is wider than it needs to be.

The power of the routed block is computed from simulated activity (make
power). The routed netlist runs in the gate-level testbench twice: with the
target 1 stimulus, and with the same stimulus without its packets, so the
block is configured and clocked but idle. The toggles of every net are
recorded from cycle 16,000 for 4,096 cycles, which lie in the steady part of
the target 1 run. Each net's toggle rate and duty are set on its driver, and
the routed design with its extracted wires is analysed at both corners and
summed per unit (syn/cpr_power.tcl). Every register starts unknown in the
gate-level run, and a register that never loads keeps an unknown level,
mostly on idle data paths. Such a net is taken as static. The difference
between the two windows is the power of the traffic, and the idle figure
shows what the clock gates leave.

13 Layout
=========

The block is placed and routed by the OpenROAD flow for IHP SG13G2, starting
from the synthesized netlist (make pnr). The settings shared with the
engine are kept in syn/config.mk, which the router's own settings in
syn/cpr_top_config.mk include. The constraints are in syn/cpr_layout.sdc,
the rows and blockages around the macros in syn/cpr_tapcell.tcl and the
supply grid in syn/cpr_pdn.tcl. The slew and capacitance repairs keep a 20%
margin, and they are repeated on the final global routes
(syn/cpr_route_repair.tcl), because nets rerouted around the congested
macro channels after the first repair can end up over their limits. In the
layout of the committed netlist the final global routes have no slew or
capacitance violation, so the repeat finds nothing to repair.

13.1 Floorplan
--------------

The die is 4,740 um square, and the core lies 20 um inside it to leave room
for the supply ring. The macro placer of the flow places the 36 SRAM macros
with a halo of 40 um. In the layout of the committed netlist the narrowest
channel in front of a pin edge is about 63 um wide. Cells are spread to a
placement density of 0.60.

Rows are cut 5 um around each macro, so that the channels hold rows next to
the pins. Each halo is covered by a soft placement blockage, which keeps
global placement out of the channels and lets detailed placement and the
repairs use their rows. Logic in a channel can be reached only through its
ends, which costs long detours.

An SRAM data output may drive 64 fF, which is less than the wire to a read
register that the placer puts among the register's own loads. Every used
data output therefore drives one sg13g2_buf_4, which is inserted at the pin
after global placement and moved by detailed placement to the nearest row
(syn/cpr_macro_buffers.tcl). These buffers are marked dont_touch, so later
repairs keep them, and the wire behind each buffer is repaired like any
other net.

A write-data net of a buffer bank can run from multiplexers far from its
SRAM through a congested channel, where no resizing of the driver keeps the
slew at the macro pin within the macro's limit of 0.595 ns at the slow corner.
After the repeated repair on the final global routes, every SRAM input whose
estimated slew still exceeds 80% of that limit therefore gets one
sg13g2_buf_4 at its pin, which detailed placement moves to the nearest row
(syn/cpr_top_route_repair.tcl). The margin covers detailed routes, which come
out slower than the estimate. In the layout of the committed netlist no SRAM
input is over that margin, so no such buffer is inserted.

13.2 Supply grid
----------------

The SRAM macros bring VDD!, VDDARRAY! and VSS! up as vertical Metal4 pins.
Metal5 straps across each macro join VDD! and VDDARRAY! to VDD and VSS! to
VSS, and vias take them up to the TopMetal1 straps of the core grid. The
straps of the grid are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 20 20 30

   * - Straps
     - Width
     - Pitch
     - Connects to
   * - Metal1 rails
     - 0.44 um
     - row
     - TopMetal1
   * - TopMetal1, vertical
     - 2.2 um
     - 75.6 um
     - TopMetal2, ring
   * - TopMetal2, horizontal
     - 2.2 um
     - 75.6 um
     - ring
   * - Metal5 over macros
     - 2.0 um
     - 20 um
     - Metal4 pins, TopMetal1
   * - Ring, TopMetal1 and TopMetal2
     - 5.0 um
     - one pair
     - core grid

13.3 Constraints
----------------

The layout is timed at a slow corner (1.08 V, 125 C) and a fast corner
(1.32 V, -40 C for the cells and -55 C for the SRAM macros). The reset input
is timed like every other input, and its buffer tree is built by the flow.
There are no timing exceptions.

The ports are assumed to face flip-flops of the neighbouring blocks, clocked
from the same clock tree as the block with the same insertion delay. Input
and output delays are therefore given from the clock at a register of the
block (set_input_delay and set_output_delay with -reference_pin), the
register that drives irq. Before the tree is built the clock is ideal at that
pin as at every other, and afterwards the port delays follow the insertion
delay of the tree at each corner. A virtual clock is not used, because one
latency would have to serve both corners, and the insertion delay of the tree
at the fast corner is about half of that at the slow one. The constraints are
listed below.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Constraint
     - Value
   * - Clock period
     - 15.625 ns
   * - Clock uncertainty
     - 0.30 ns for setup, 0.05 ns for hold
   * - Hold margin of the repairs
     - 0.2 ns
   * - Input delay, every input but clk, from the clock at the reference
       register
     - 4.5 ns maximum, 0.5 ns minimum
   * - Output delay, from the clock at the reference register
     - 4.5 ns maximum, 0.0 ns minimum
   * - Input transition, output load
     - 0.2 ns, 10 fF

The worst setup path at both corners runs from paddr through the address
decode of the control unit to pslverr. The APB4 slave answers in the access
phase, so pslverr, pready and prdata follow paddr within the cycle, and a
register at the port would add a wait state to every access. The path meets
the 6.3 ns that the two port budgets and the setup uncertainty leave of the
period, so the inputs are not registered.

13.4 Sign-off checks
--------------------

The layout passes make pnr when every check below holds at both corners,
after extraction of the routed wires (syn/cpr_final_checks.tcl). A missing
report or count fails the check.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Check
     - Pass
   * - Unrouted nets, router DRC violations
     - none
   * - Setup and hold slack
     - 0 ns or more
   * - Maximum slew, capacitance and fanout of every pin, against the limits
       of the Liberty files
     - no violation

The limits that bind are the 64 fF load of an SRAM data output, the
0.595 ns slew at the SRAM inputs and the fanout of 8 that the cell library
sets as its default.
