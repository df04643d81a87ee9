Nobeoka-ROC design
==================

Nobeoka-ROC turns discriminator edges and ADC codes on 64 channels into
time-ordered 64-bit packets and forwards packets between four neighbour
links, so that up to 100 chips on an anode tile reach one controller. Every
chip of a tile runs from the same 64 MHz clock and the same reset. A tick of
tile time is one clock cycle everywhere, and the only unknowns between chips
are whole-cycle link delays and where each receiver samples its line. There
is one clock domain. The reset input goes through a synchronizer and every
flop resets synchronously.

Block diagram
-------------

::

        disc[63:0]  adc_*[63:0]
             |          |
     +-------v----------v-------+      time, epoch,
     |  64 x nbk_channel        |<---- edge time ---------------+
     |  sync, stamp, ADC,      |                                |
     |  4-hit FIFO, drop run   |                                |
     +------------+------------+                                |
                  | 64 FIFO heads                               |
     +------------v------------+   time and sync markers  +-----+------+
     |  nbk_merge              |<-------------------------+ nbk_timing |
     |  tree of 2-input mins   |                          | tile time, |
     +------------+------------+                          | residence, |
                  | one record per cycle                  | probes,    |
     +------------v------------+                          | sync, trig |
     |  nbk_hit_buffer         |                          +--+------+--+
     |  2 x 1024x64 SRAM       |              triggers, Δ    |      ^
     +------------+------------+ <---------------------------+      |
                  |                                          |      | K-groups
     +------------v------------+                             |      |
     |  nbk_matcher            |          K-group requests   |      |
     |  8-slot trigger table   |                             v      |
     +------------+------------+    +-------------+   +------------+--+
                  |                 | nbk_config  |   | 4 x link_tx   |---> link_tx[3:0]
     +------------v------------+    | registers,  |   | 4 x link_rx   |<--- link_rx[3:0]
     |  nbk_packet_builder     |<---+ replies,    |   +---+-------^---+
     |  CRC-8, replies, errors |    | counters    |       |       |
     +------------+------------+    +------^------+       |       |
                  | local packets          | commands     |       |
     +------------v------------------------+--------------v-------+---+
     |  nbk_router: data FIFOs, command queues, XON/XOFF, upstream     |
     |  choice, weighted round-robin, flooding, hop count, hold        |
     +-----------------------------------------------------------------+

The hit path runs top to bottom: channels, merge, buffer, matcher, packet
builder, router, transmitter. Commands and broadcasts come the other way:
receiver, router or timing unit, configuration. Units talk through
valid/ready streams (``m_`` on the producer side, ``s_`` on the consumer
side), except the current time, which the timing unit broadcasts.

Hit path
--------

A channel synchronizes its discriminator through two flops and takes the
stamp from ``edge_time``, a copy of the tile time that the timing unit
delays by the same two cycles. A stamp is therefore the tile time of the
cycle in which the edge happened, and a sync or a wrap while the edge
crosses the synchronizer cannot corrupt it. The channel then runs one to four
conversions, writes one FIFO entry per hit with all its codes, and stays
blind for the hold-off.

The channel is replicated 64 times, so we keep it small and never compare a
stamp with the tile time. One 8-bit down counter times each conversion and
then the hold-off. The deadline counter holds ``HORIZON`` in the ``adc_start``
cycle and counts down, and the deadline is reached when it gets to 4, 6 or 7
for a periodic, self or cross start (the cycles from the stamp to the
``adc_start``, plus three). For example, a self-triggered hit stamped 1000
with ``HORIZON`` = 40 raises ``adc_start`` at tile time 1003, and its
conversion is aborted at 1037 unless ``adc_done`` comes by then. The FIFO
stores 69 bits an entry, because a hit has no count and a run keeps its count
in payload bits above its span. The oldest of the four entries is held in a
head register of the full 79-bit layout, with the count field filled in as
the entry is loaded, and the other three wait in a ring behind it. The merge
thus reads ``m_head_data`` and ``m_head_valid`` straight from flops, and the
late ``m_head_ready`` drives no more than the enable of the head register,
the ring pointers and the count.
The channel number is not a parameter (the merge adds it to the record), so a
flow that keeps hierarchy synthesizes the channel once for every instance.
The channel's hit, drop, timeout, late and run-saturated events pass through
one flop in ``nbk_channel_array`` before they reach the counters and the
error collector, so they are counted a cycle after the channel decides them.
The logic from ``adc_done`` to those events takes most of a period, and the
counters sit in other units.

An injection must follow every sequence with an older or equal stamp. We tell
those sequences apart by when they start rather than by comparing stamps.
Counted from the injection cycle, a sequence started up to that cycle is
older, a self or cross start in the next two cycles is older or equal, and so
is a cross start in the third. The injection stamp and code are held once in
``nbk_channel_array`` for all channels.

The channel also enforces the horizon as a deadline. Every hit must be in its
FIFO by its stamp plus ``HORIZON``, and a conversion that would end later is
aborted. The merge can then release a head once ``now - HORIZON`` has passed
its stamp, knowing that no channel can still report an older hit. For
example, with ``HORIZON`` = 256 a hit stamped 1000 is in its FIFO by tile time
1255 and is taken from it at 1257 at the earliest.

The merge is a tree of two-input minimums. Each pair of channels takes the
older of its two FIFO heads into a pair register once that head is older
than the release key, which is the horizon threshold of the oldest epoch
still open. Registered nodes above merge the pairs into eight group
registers and the groups into one top token, and the root compares that
token with the time and sync markers. Comparisons are wrap-aware, epoch
first, then the signed 32-bit stamp difference, then the fine time, and the
left (lower) channel wins a tie. A node that holds no released record passes
the release key up instead, as a bound that nothing still below it can be
older than. So a record moves past a sibling only when nothing in the
sibling's subtree can overtake it, and the markers and the low-water mark
are decided against the top token in the same way. A taken record is
refilled along its path in the same cycle, so the tree delivers one record
per cycle. At 64 channels a record reaches the merge output five cycles
after it is taken from its FIFO, so the hit of the example above leaves the
merge at 1262 on a quiet chip.

The hit buffer is a circular buffer of 2,048 records in two single-port
SRAM banks split by address bit 0. A write goes every cycle. A read goes in
every cycle whose write uses the other bank. When the buffer is nearly full it
keeps its last four entries for markers and folds arriving hits into a
pending run.

A sync marker that finds no entry free is dropped, but the matcher must still
take its Δ off its running sum, or every older record read after it would be
moved by that Δ once too often. So the buffer keeps the marker's place: the
index of the record before it (the pending run, or else the last record
written) with the count of the markers dropped there and the sum of their
Δs, in a list of four. When the read of that index is issued, the count and
the sum travel with the word to the matcher, which counts the markers as
passed right after that record. A place costs a pointer compare and a 32-bit
adder on the read side and no SRAM bit. A discarded run takes its place back
to the record before it, so every marker of a place stands after its record.
Five places at once need sync markers dropped at five points of one buffer
fill. Then the new marker is counted at the newest place, ahead of where it
stood, and the records between are caught by the matcher's epoch check.

The same drop also ends the pending run's epoch. A record that joins the run
after a dropped sync marker is of a later epoch, so the run saturates its
span there. We keep a flag for that rather than compare the two epoch bits,
which repeat after four syncs.

The matcher reads the buffer in order. In streaming mode records pass
straight through. Every stamp it reads is moved into the current time base
by a running sum: each sync load adds its Δ, and each sync marker takes its
own Δ off as it passes stage 1. The sum is exactly the total of the jumps
that the next record has not yet seen, however many syncs wait behind a slow
output. For example, a triggered burst of 1,800 hits leaves at one packet per
360 cycles, for 648,000 cycles, and syncs every 20,000 cycles in that time
load 32 Δs into the sum while their markers wait behind the burst. We also
keep the epoch that the passed markers give (two bits, counting dropped
markers by their place) and decide a record whose own epoch bits differ as
stale, which only a marker counted ahead of its place can cause.

In triggered and combined modes a record is decided once its stamp is older
than ``now - L - PRE - G``, because by then every trigger whose window could
hold it has arrived. All eight trigger slots are compared in parallel. A
trigger retires, and its summary leaves, once the decided time has passed
``T + POST``. For the records still in the buffer we take the current-base
stamp of the last record that left stage 1, starting from the tile time of
the reset, and the buffer only tells whether it holds a stamped record.
Stream order is time order in the current base, so nothing unread is older.
A stamp from the buffer itself would carry only two epoch bits, which cannot
say how many syncs back it lies once four or more are pending.

A hit that lies in several windows is tagged with the trigger whose ID is the
fewest steps (mod 128) after the ID of the oldest trigger still live for it.
Slots are ID mod 8, so the ring order of the slots is not the order of the
IDs once missed IDs spread the live IDs over more than eight. For example,
with triggers 40, 46 and 49 in slots 0, 6 and 1 and a hit in the windows of
46 and 49, slot 1 comes first in ring order from slot 0, but the hit goes to
46 and counts in its summary.

We keep this pick free of adders and comparators to keep stage 4 shallow. The
table keeps one flop per pair of slots that tells whether the ID of one is
below that of the other. It is loaded from the slot IDs in the cycle after
each fill, so it has settled before the new window is first compared. Stage 4
finds the oldest live slot (the start) from the fill order and marks every
slot whose ID is not below the start's. Slot *i* then comes before slot *j*
when an odd number of three bits hold (*i* marked, *j* marked, ID *i* below ID
*j*), and a matching slot is picked when no other matching slot comes before
it. The IDs of occupied slots differ, so exactly one slot is picked. In the
example, slot 0 is the start and all three slots are marked, so the order is
that of the IDs and slot 6 wins. Had the IDs been 120, 126 and 1, slot 1 would
not be marked, so 126 would come before 1 although 1 is the smaller number.

Late, busy and missed summaries need no table slot, so we keep them as a
two-bit flag per trigger ID, 256 flops in all. A new trigger writes every
flag from the ID after the last one taken up to its own in a single cycle,
which covers a jump of 63 IDs at once. A find-first over the 128 flags in
ring order from the ID after the last written one offers the oldest waiting
summary every cycle, so a burst of 62 missed IDs leaves in 62 cycles once
the output is free. A queue would have needed room for every summary that a
long XOFF can build up, while the flags are bounded by the ID space itself.
The only loss is an ID that comes round while its old flag still waits, and
then the controller could not have told the two summaries apart anyway.

For example, with the output held, triggers 100 to 107 are accepted and fill
the table, 108 finds its slot busy, 109 is late and 44 (a jump of 63) is busy
again. The flags then hold 108 busy, 109 late, 110 to 127 and 0 to 43 missed
and 44 busy, and on release they leave in exactly that order, interleaved
with the summaries of 100 to 107 as those retire.

The packet builder turns replies, error reports and the matcher's events
into packets with hop count 0, our chip ID and the CRC. Replies and events
each wait in a lane register. A packet leaves only in a cycle in which the
router's ready is high, a reply first, then an error report, then an event.
While a reply waits at the input nothing else leaves, so no packet can pass
it.

The error collector gathers the error events of every unit into one request
a class and cycle, with the exact number of events and the source of the
lowest one, and registers it at its outputs. A class can have 65 events in
one cycle (RUN_SATURATED from every channel and the hit buffer), so each
count is ``NBK_ERR_EVENT_W`` = 7 bits at every channel count and
``err_count`` carries 16 x 7 bits to the builder. A count is a balanced adder
tree over the class's events. The deepest, at 64 channels, is six levels of
adders growing from 2 to 7 bits over the channel events, and in RUN_SATURATED
an increment by the hit buffer's event at the root.

The error limiter inside the builder adds each cycle's counts to every class's
events since its last report, saturating at FFFF, and keeps the source of the
first one. It applies the report rule of the interface specification (section
Error classes) with a 12-bit hold-off timer and a count of event packets,
saturating at 32, for each class except FAILOVER. Both start as run out after
reset. We take an event as waiting when the event lane is full or the matcher
offers one, because the lane refills one cycle after it empties and a report
must not slip into that gap. A report is not held in a lane of its own. It is
built in the cycle it leaves, from the counters of the lowest class that may
report, so the rule is decided in the cycle it applies to and no class waits
behind a report that an arriving event has made ineligible. Events of the
class that arrive in that cycle start its next count.

For example, on a saturated 4 x 4 tile a chip gets about one packet per 5,760
cycles at the root. A chip whose hit buffer overflows and whose buffer runs
saturate then sends one BUFFER_DROP and one RUN_SATURATED report per 32 of its
own event packets, 2 of every 34 packets. With the hold-off in cycles alone,
which is shorter than one of its packet slots, reports took nearly all of them.

Fine-time sampler
-----------------

With fine time on we stamp a hit to a quarter tick by sampling ``disc`` on
four phases of the clock. The analog half's DLL gives us ``clk`` delayed by
1/4, 2/4 and 3/4 of a period on ``clk_phase``, and ``clk`` itself is phase 0.
Each channel gets an ``nbk_fine_sampler`` inside its own boundary. For
phases 1 to 3 it has a sampling flop on that phase, a resolving flop on the
same phase that takes the sample a period later, and a crossing flop on
``clk``. Phase 0 is the two-flop synchronizer we already had. Every sampling
flop therefore gets a full period to settle, as before.

::

    edge      n           n+1         n+2
    phase 1   |  S        |  R        C
    phase 2   |     S     |     R     C
    phase 3   |        S  |        R  C
    phase 0   |           S           R

    S sampling flop, R resolving flop, C crossing flop on clk

The samples of window *n* are taken at *nT + T/4*, *nT + T/2*, *nT + 3T/4*
and *(n + 1)T*. The resolving flops pass them on one period later, and at
edge *n + 2* the crossing flops take phases 1 to 3 into the ``clk`` domain,
beside the resolved phase-0 sample. So in cycle *n + 2* the channel holds
the whole window of cycle *n*, together with the phase-0 sample at *nT* that
it kept from the cycle before. That is the cycle in which the old
synchronizer delivered the edge, so nothing downstream of the sampler moves
by a cycle. The shortest crossing is from phase 3, which leaves a quarter
period (3.906 ns). The phases are declared as clocks shifted by *p*/4, so
STA times these paths like any others and we cut none of them. Any skew of
the phase trees against the tree of ``clk`` comes out of that quarter
period.

The decode is small. The edge comes from phase 0 alone, exactly as before
(low at *nT*, high at *(n + 1)T*), and *q* is a priority encoder that finds
the first high sample of the four. We keep the edge on phase 0 on purpose.
If we looked for the edge across the whole window, a phase stuck high would
turn every low window into a rising edge and fire phantom hits every cycle.
This way a bad phase can only give a wrong *q*. Because ``disc`` stays high
for at least two cycles, a low sample after a high one can only be a sample
that hit the edge itself, so we take the first high sample and ignore the
rest.
For example, an edge 5 ns into cycle *n* gives the samples 0, 1, 1, 1, so
*q* = 1 and the hit's time is ``t(n)`` + 1/4.

While fine time is not in force the decode forces *q* to 0 and never looks
at the phase flops, so ``clk_phase`` can do anything. The phase flops have
no reset. A phase that is not running could not take one anyway, and the
first window decoded with fine time is sampled after the sync load that puts
it in force, so a running phase has filled its flops by then.

The bin widths are set by when each of a channel's four sampling flops
really takes ``disc``. That is its clock arrival less the ideal *p*/4 shift,
less the time ``disc`` needs from the pin to the flop's D pin, so a late
clock and a late ``disc`` move a bin edge in opposite directions. For
example, if phase 2's clock reaches its flop 20 ps later than phase 0's
clock reaches the phase-0 flop, and ``disc`` also arrives 5 ps later at the
phase 2 flop, phase 2 samples 15 ps late against phase 0. The layout budget
for the spread of the four sampling instants of one channel is 390 ps at
both corners. The layout run lists the clock arrivals and the ``disc``
delays beside the sampling instants, so we can see which side moved. What
is left, the DLL's own error included, software measures with the
code-density counters.

For this reason the paths from ``disc`` into the four sampling flops are
not cut like those into the other synchronizers. They carry a max delay of
3.6 ns without clock latency, counted from the ``clk`` edge that the 3.0 ns
input delay refers to, which leaves 0.6 ns for the wire, the input buffer
and the setup time. Placement and timing repair work on this bound as on
any other setup check. The hold check on these paths stays cut, because
``disc`` has no relation to any clock.

Clock-tree synthesis balances each clock tree on its own. A phase tree has
only a few dozen sinks and far less insertion delay than the tree of
``clk``, so without help every phase would reach the sampling flops about
0.85 ns early. After CTS the flow therefore adds a chain of buffers at each
phase pin, one buffer at a time until the next one would overshoot the
arrival of ``clk`` at the phase-0 sampling flops.

Timing
------

The tile time is a 32-bit counter. A separate free-running 16-bit residence
counter is never loaded, and every interval (arrival to commit, probe round
trip, turnaround) is measured on it. A receiver reports each K-group with the
residence time of its K-character's arrival edge, and a transmitter writes
the residence time into a forwarded field at the commit edge, so a SYNC's
correction grows by exactly the link delay and residence time at every hop.
The result is that every chip loads the same tile time in the same cycle.

The load adds ``SYNC_BASE`` to that value. We keep a copy of the register in
the timing unit and add it in the same step as the age and the residence time
since arrival, which had room for a 32-bit sum. The forwarded correction is
taken before the base is added. Because the loaded value is now a full 32-bit
sum, the trigger time is subtracted from the load value and from the count
separately and chosen afterwards, so the load select no longer sits in front
of a 32-bit subtraction. The count side subtracts the offset less one from
the current count rather than the offset from the next count, because
synthesis merges two subtractions with a shared operand back into one behind
the select.

The transmitter's serializer runs on the residence counter as well. It starts
a bit at every edge where the counter steps to 1 modulo 4, so the bit grid is
placed by the chip reset alone, and a far receiver that stays locked through a
soft link reset or a mode change has no reason to move its sampling point.

Probes measure link delays. The prober halves the round trip less the far
end's turnaround and less both ends' drift counters, and adds its own drift
back whenever the delay is used. The picker can therefore move on either end
between a probe and a sync without costing a tick.

Stale ports
~~~~~~~~~~~

This works only while the two drift counters of a link count from the same
moment, which after the chip reset is the reset itself. A receiver that loses
lock settles on a new placement without counting it, and a soft link reset
clears its counter, so afterwards the old ``DELAY`` is off by whatever went
uncounted. Such a port is *stale*. Every timing port keeps a stale flag, set
when the port goes down (lock lost, or a soft link reset of this end
starting) and cleared when a PROBE_REPLY is taken on it.

We never write the picker's counter. The timing port adds an 8-bit offset to
it instead, and every user of the drift (the effective delay, the drift field
of a PROBE_REPLY and the ``DRIFT`` register) sees the sum. A soft link reset
clears the offset together with the counter. The stale flag travels to the
far end in bit 15 of the reply's turnaround, which never reaches ``2^15``. We
set it by moving the PROBE's arrival time back by ``2^15`` before the
transmitter computes the turnaround, so the transmitter needs no special
case.

How a reply is used depends on the two flags (the table is in the Nobeoka-ROC
interface specification, section Probes and link delay). The idea is that a
stale end takes the far end's count as its own, because the far end still
counts from a good zero, and both counts then share it. When the far end is
stale as well, the prober keeps its own count and halves the round trip less
twice that count, and the far end adopts the count at its own probe. A port
with a good delay ignores the reply of a stale far end, because its own delay
is still exact. Either way the port is not stale afterwards.

For example, take a link of 6 cycles each way that has grown to 8 since the
reset, with both counters at 2, so each end has ``DELAY`` 6 and an effective
delay of 8. A soft link reset of the near end clears its counter, and the far
receiver loses lock in the reset, so both ports are stale, and the near end
would now read an effective delay of 6. The near end probes first. The far
end is stale, so the near end takes ``DELAY`` = (16 - 2 x 0) / 2 = 8 and keeps
its count of 0. The far end probes next, sees a near end that is no longer
stale, sets its own count to 0 and takes ``DELAY`` = (16 - 2 x 0) / 2 = 8.
As with the first probe after reset, the result is exact only when both
directions have the same delay at the probe, and a picker move between the
PROBE's arrival and the reply's arrival spoils it.

Router
------

Every port has an eight-packet data FIFO for packets going up and a
four-packet command queue. A port sends XOFF at six data packets or two
commands, which leaves room for the round trip of under two packet times.
The upstream port is chosen from the failover mask and stays until software
or failover changes it. Upstream packets are served by weighted round-robin,
with the local packet builder at weight 1 and each downstream port at the
size of its subtree, so on a saturated tile every chip gets its share of the
root link.

A packet stays in its source (the local slot or a port's data FIFO) until a
transmitter takes it, and a transmitter takes a packet only in the cycle in
which it chooses that packet's start-of-packet. The router offers the granted
packet to whichever port is upstream in that cycle. A packet waiting for XON,
behind a K-group or behind another character is therefore not bound to a
port yet, and after a route change it leaves on the new port ahead of every
later packet of its source. We keep no holding register in the transmitter,
because a packet parked there at a failover would stay bound to the old
port, to be overtaken on the new port or lost with the dead line. The price
is a combinational path from the router's queues through the transmitter's
character choice into the 8b10b encoder. The transmitter also no longer sees
a waiting packet by itself, so the router tells it (``m_tx_pending``) for the
``XOFF_TIME`` counter.

The port resets (``port_rst``) and the lock flags are kept out of the
transmit data, because that path did not fit in one cycle of the router laid
out alone. The arbiter's requests see a soft link reset one cycle late,
through a register, and the data select does not look at the failover logic.
In the first cycle of a reset the grant can still name the FIFO of the port
being reset, so nothing is sent upstream in that cycle. Everything on the
accept side (receiver events, queue pops, the transmitter's ready,
``m_tx_valid`` and ``m_tx_pending``) still uses the raw input. No packet
enters or leaves a port in reset, and a port takes and sends packets again
from the first cycle after its reset.

The chip ID is kept out of the transmit data for the same reason. The flush
markers and the ``FAILOVER`` report take it, and their CRCs, from the
router's own copy of ``CHIP_ID``, which follows the configuration register
one cycle later. A marker or report that starts in the first cycle after a
``CHIP_ID`` write therefore still carries the old ID.

Command dispatch matches a command against the chip ID and picks its
downstream ports when it starts to serve the command. Configuration
writes its registers at the end of the second cycle after it has taken a
command, and dispatch starts nothing in that cycle. Without this wait, a
command queued right behind a ``CHIP_ID`` or ``COMMAND_MASK`` write would be
matched against the old ID or sent on the old mask. For example, during
bootstrap a ``ROUTE`` write to the new ID could be dropped as a command for
another chip, and the command to 126 that names the next chip could be
dropped instead of forwarded through the port just opened. Configuration takes a command only every four cycles, so
the wait never delays an executed command.

Hold is set by a ``ROUTE`` write with ``hold`` = 1. The configuration unit
marks the reply to that write, and the router enters hold when the marked
reply leaves the local slot, so it is the last packet on the old port. A held
router sends nothing on its upstream port except its own ``FAILOVER`` report,
but it keeps filling its FIFOs under flow control and keeps taking commands.
The route control reads ``ROUTE`` in the cycle after a write and releases
there when the write has ``hold`` = 0. The local slot then stays closed for
six cycles and the data FIFOs are not served until the local source has sent a
reply, so the release reply leads on the new port. The one exception is a
local packet already waiting in the slot at a failover, which leaves first.

Loss markers
~~~~~~~~~~~~

With ``MODE.delta`` on, each port that is not upstream turns every packet
it loses into a loss marker in its own data FIFO. All of it lives in the
port. It keeps a pending loss (class and count), a flag that says the
newest FIFO entry is a marker not yet read, with that marker's class and
count, and one marker builder with its CRC-8. The receiver's events of a
cycle (bad CRC, abort, hop kill, overflow, lost start-of-packet, lock loss)
are added up, and the sum goes to one of three places: into the newest
marker while it is stored and not read in this cycle, into the lost
packet's own reserved slot, or into the pending loss. The pending loss is
written as soon as the cycle starts with a free slot.

Adding to a stored marker needs a FIFO that can rewrite its newest entry,
so the port's data FIFO is ``nbk_router_data_fifo``, a flop FIFO like
``nbk_fifo`` with a second write path (*amend*) into the entry written
last. Whether a loss amends the newest marker or starts a new one depends
on whether the transmitter reads that marker in the same cycle, and the
transmitter's ready arrives late in the cycle. So we build both candidates
in full, each with its count adder and CRC-8 tree, from flops and the
registered receiver outputs, and the read only chooses which write enable
fires. In the first layout, with a single marker builder behind that
choice, the path from the transmitter's ready through the count adder and
the CRC into the FIFO missed 64 MHz by 1.2 ns.

A marker takes the slot its packet reserved, or a slot that is free at the
start of a cycle, so markers never push the FIFO past the level at which
XOFF was sent. The one case that breaks this is a receiver that loses lock
twice within a round trip of the link, with a relock in between, because
the second lock loss takes the spare slot that a late start of the far end
needs.

Failover
~~~~~~~~

When the upstream receiver loses lock, or its port enters a soft link reset,
after it had been locked, the route control moves to the next locked port of
the mask (ascending, wrapping), enters hold and moves ``CMD_ENABLE`` to the
new port. The upstream input is closed in that same cycle, because hold and
the new port are seen only from the next edge. Two kinds of router-built
packets follow, and on every port they go ahead of every other packet, flush
marker first.

Each port has one flush marker slot. A failover fills the slot of the port it
leaves with the port it moves to, also when that port is in soft link reset.
The router sends nothing to a port in reset, so the marker then leaves when
the reset ends, ahead of every other packet there. A second failover away from the same port before its marker has
started overwrites the slot, because the newer marker follows everything the
older one would have followed. Back-to-back failovers therefore leave one
marker on every port left, and the markers chain from the old parent's port
to the newest port. A slot is emptied when its transmitter takes the marker and at the release,
which drops a marker that has not started. There is a single ``FAILOVER`` report with a port and a
count. A failover while the report still waits moves it to the newest port
and adds one to its count.

For example, with mask {0, 1, 2} and the far ends of all three ports at
XOFF, a chip that fails over from 0 to 1, 1 to 2, 2 to 0 and 0 to 2 holds the
marker (old 0, new 2) on port 0, which replaced (0, 1), the marker (1, 2) on
port 1, and the marker (2, 0) followed by the report with count 4 on port 2.
The controller starts at the old parent's port 0, whose marker names port 2,
the port of the report. It clears hold once that marker has arrived or the
old parent reads ``FIFO_LEVEL`` zero for the chip.

The marker waits for the far end's XON like any other packet, and a dead line
can no longer bring one. So the receiver drops its far-end state to XON in
the cycle after it loses lock or enters a soft link reset
(``nbk_kgroup_extract`` clears ``far_xoff_reg`` in the port's reset and
while ``locked`` is low). At a failover by loss of lock the
marker therefore starts as soon as the old line is free, whatever the parent
sent last. The chip has started at most one packet after the parent's XOFF,
so the marker lands in the eighth slot of the parent's data FIFO at worst.

That last step needs the receiver to lose lock before the chip can start a
second packet on the XON it last decoded, so within about one packet time of
the line's death. A dead line gives a code error in every character, and with
the reset value of ``LOCK_CFG`` (8 errors) lock goes some 350 cycles after
the death. That is enough unless the parent's XOFF was cut off late inside a
field group. A larger error count gives the chip time for more packets. Such
a packet, or the marker behind it, meets a full FIFO and is dropped and
counted in the parent's ``FIFO_OVERFLOW``, and the controller then clears
hold on the parent's ``FIFO_LEVEL`` instead of the marker.

Only a packet that had started on the old line can be lost with it. The old
parent counts it in ``ABORT``, except when the packet started after the
parent's receiver had already lost lock.

One-way link cut
~~~~~~~~~~~~~~~~

When only the line from a chip to its parent dies, the chip keeps lock, does
not fail over and sends into the dead line. The controller moves it by hand
with a hold write and a releasing write, both forwarded by the parent on the
line that still works (the steps are in the Nobeoka-ROC interface
specification, section One-way link cut). The parent's receiver on that port
has lost lock, so its far-end state toward the chip is XON and the two
writes leave even if the chip's last word was XOFF. Had we kept the last
state, a chip that had sent XOFF because commands were piling up in its
queue would never get another packet from its parent and would stay on the
dead line for good.

The price is that the chip's command queue of that port is no longer
guarded. The parent forwards every command as soon as its line is free, and
a command that finds the four slots full is dropped and counted in the
chip's ``FIFO_OVERFLOW``. Commands pile up only while the head of the queue
waits for one of the chip's downstream transmitters, for example one in
PRBS mode. With three commands for the chips below waiting behind such a
port, the hold write takes the fourth slot and the releasing write is
dropped. The controller sends the releasing write again once the test mode
has ended, and the chip executes it and replies on its new port. The route
cut model (``make model``) runs this recovery with the queue and the test
mode.

After a relock the far end sends its state again for our first
start-of-packet while it is at XOFF, and that takes under two packet times,
so at most two packets start before the state arrives. A chip whose only
upstream line dropped for a moment fails over onto the same port and sends
its flush marker and its FAILOVER report at once. With the parent's data
FIFO at 7 the marker takes the last slot and the report is dropped, so the
controller clears hold on such a marker alone. Holding the transmitter at
XOFF after a relock until the far end's state arrives would avoid the drop,
but costs a pause of up to 128 characters after every relock, such as after
every soft link reset of the far end, and we did not take it.

Delta-coded pairs
-----------------

With ``MODE.delta`` on, the packet builder puts two untagged hit records
into one hit packet whenever the router leaves a single hit waiting. The
work is split so that no subtractor sits between the router's ready and the
matcher. Every event first enters a one-record stage. In the cycle it is
taken we subtract the time of the last hit record taken from the record's
own time (26 bits, the stamp with *q* appended when the record has fine
time), check that the difference fits in 7 bits and that the fine bits
agree, and check the sample index against the reference's channel, time and
index. The stage keeps the low 7 bits of the difference and one flag,
*pairable*, that says all of this held and the record is untagged.

The stage feeds the event lane, which holds the packet the router sees. A
record moves from the stage into the lane when the lane is empty, and takes
its flag along. When the lane holds a pairable single hit that the router
does not take in this cycle, and the stage holds a pairable record, we write
the pair packet over the lane and empty the stage. The pair's fields are all
in flops by then (both codes and channels, both deltas, the format from the
lane's fine bit), so the only new logic in that cycle is the header
multiplexer and its CRC-8 tree. A pair in the lane is never pairable again,
so a pair is never extended, and the router takes the lane whole, so a pair
is never split. The stage's ready comes from flops alone. It does not open
in the cycle in which a pair empties the stage, which delays by one cycle a
record that was waiting anyway.

The reference is the last hit record taken, of either kind. A drop run, a
time marker or a sync marker taken clears it, and so does ``reference_cut``,
which the chip raises for an upstream change and for a soft reset of the
upstream port. A cut also clears the pairable flags of the stage and the
lane, because both records were taken before the cut and a pair would
otherwise span it. A hit record taken in the cycle of a cut gets no
reference, but it is the reference of the record after it.

A four-bit counter counts the pairs sent since the last single hit packet,
tagged or not, and no pair is formed while it stands at 15. So at least one
hit packet in 16 carries a full stamp.

With ``MODE.delta`` off the stage is bypassed and an event goes straight
into the lane, as in release 1.0.

Configuration
-------------

The configuration unit takes one command at a time from the router's
command queues. A command taken in cycle *n* executes in cycle *n* + 2, its
reply enters the reply queue at the end of cycle *n* + 3, and the next
command is taken from cycle *n* + 4 on. The extra cycle before execution is
there because the status blocks register the clear and the read select once
more near their counters.

In cycle *n* + 2 a write updates its register at the end of the cycle, and a
read samples its register, counter or status input. A counter read therefore
returns the count before that cycle's increments, and those increments are
kept. The action pulses (``route_write``, ``probe_request``,
``probe_all_request`` and ``clear_counters``) are asserted in cycle *n* + 4,
the first cycle in which the reply can leave.

The unit is built from two modules, and ``nbk_config`` only joins them.
``nbk_config_command`` holds the command, execute and answer stages, the hold
bookkeeping, the reply queue, the action pulses and the soft link resets.
``nbk_config_regs`` holds the registers with their read view and write masks,
and the status blocks with their counters. The pipeline hands the register
file one command at a time and gets the reply value back in the same cycle.
Status counters come back a cycle later, in the answer stage, because their
blocks register the address, taken from the command stage, and their read
data.

.. list-table::
   :header-rows: 1
   :widths: 30 12 12 46

   * - signal
     - stage
     - to
     - meaning
   * - ``status_clear``, ``status_addr``
     - command
     - registers
     - counter clear and address, registered once more in the status blocks
   * - ``execute_write``, ``execute_addr``, ``execute_wdata``
     - execute
     - registers
     - the command in execution
   * - ``write_fire``
     - execute
     - registers
     - a write that is carried out, that is, not refused
   * - ``clear_now``
     - execute
     - registers
     - the counter clear of an ``ACTION`` write, for ``HOLD_REFUSED`` and the
       failover flag of ``STATUS``
   * - ``refuse_event``
     - execute
     - registers
     - a held command was refused and is counted in ``HOLD_REFUSED``
   * - ``reply_data``, ``reply_error``
     - execute
     - pipeline
     - the read view, or for a write the value the register takes, and the
       flag of an unknown address
   * - ``status_select``, ``status_data``
     - answer
     - pipeline
     - the reply takes its value from a status block
   * - ``cfg_hold``
     - any
     - pipeline
     - ``ROUTE.hold``, which makes every command taken a held one

The reply queue has six entries. Outside hold a command is taken only while
fewer than two ordinary replies wait, so the reply of the command in flight
always finds room. The other four entries are kept for held commands.

While the chip is held, the unit takes every command at once, whatever the
queue holds, so the router's command queues keep draining and the releasing
write always gets through. A command counts as held while ``ROUTE.hold`` is
set or the router holds, up to the execution of the releasing write. The
router drops its hold a few cycles after that write, so the unit remembers
the release rather than waiting for it. A held command is executed when
fewer than four held replies wait, and its reply stays parked until the
release reply has left. Otherwise it is refused. It changes nothing, gets no
reply and increments ``HOLD_REFUSED``. Held replies left from an earlier hold
still count among the four. A held ``ROUTE`` write with ``hold`` = 1 does
not mark its reply, so it starts no new hold.

The release reply does not enter the queue. It waits in its own register
together with the number of replies that were queued before the hold began,
and it is offered once those have left. For example, a failover holds the
chip while two read replies from before it still wait, because the router
is not taking replies. The controller sends five ``SCRATCH`` writes and then
the releasing write. The first four writes are executed and the fifth is
refused, so ``HOLD_REFUSED`` goes up by one. The two earlier replies leave
first, then the release reply, then the four write replies in order.

A releasing write that comes while the reply of an earlier releasing write
is still in its register replaces that reply, which is then never sent. This
needs a failover right after a release.

Layout
------

The chip is synthesized whole at 64 channels, but at that size it is far
past 40,000 cells, so we lay it out unit by unit. The channel array, the
merge and the configuration unit take ``NUM_CHANNELS`` and are laid out at
8, 16 and 8 channels. At these sizes each stays near or under 40,000 cells
and keeps its per-channel structure, and the merge keeps a tree of four
levels. Every other unit is laid out at full size, the reset synchronizer
on a fixed die 140 um square because its two flops would give a core below
the 100 um that the power ring needs. The 22 cells of top-level glue between
the units are not laid out. ``make synth`` times the
whole chip before layout, on an ideal clock with the library's wire-load
estimates, after ``repair_design`` has buffered it, and each corner on its
own copy of the netlist.

A unit laid out alone sees its neighbours only through its port budget. A
signal between units settles at a time set by its depth, the number of units
it has passed through logic since it left a flop (3.0, 8.5, 11.0 and 12.0 ns
for depths 0 to 3). The driving unit must deliver it by then and the
receiving unit has the rest of the period, so a path across any number of
units adds up to one period at most. The longest chain crosses three units,
from the timing unit's ``m_probe_valid`` through the link transmitter and
the router back into the transmitter. A gate of top-level glue counts as one
more unit. The port resets into the link units and ``port_up`` into the
timing unit are therefore budgeted at depth 1, and the transmitters'
``s_reply_ready``, ``s_sync_ready`` and ``s_trig_ready``, which read the
port reset, at depth 2. An output whose receivers end in flops may be given
a later depth than its logic has. The merge's ``s_head_ready`` is budgeted
at depth 2 this way, although its logic gives depth 1, because the channel's
pop logic behind it ends in flops. ``make unit-ports`` checks the
constraints' table of unit outputs not driven from a flop against the RTL.

The timing unit's first layout started detailed routing from 9,107
violations, mostly Metal2 spacing and shorts at cell pins, with the upper
layers almost empty. The large units without macros therefore place their
pins on all four edges at a placement density of 0.48, with half of each
routing layer held back in global routing. The router, the matcher and the
configuration unit have many ports, and with these settings their detailed
routing did not finish, with most violations at the pins. They are placed at
25% core utilization and a density of 0.38, with pins on Metal2 and Metal4
as well as Metal3 and Metal5, so that the pin rows are spread and can be
reached from above.

Hold repair aims at 0.35 ns in the merge and the channel array, against the
common 0.2 ns. Their flops drive outputs straight to the ports
(``m_rec_data`` and ``low_water_epoch`` in the merge, ``fine_event``,
``run_saturated_event`` and ``m_head_data`` in the channel array), and their
routed layouts fell short of the hold budget at the fast corner with the
common margin.

CTS builds the tree of each phase clock on its own, and a phase tree of a
few dozen sampling flops has far less insertion delay than the tree of
``clk``. After CTS a chain of buffers is therefore put at each phase pin of
the channel array, one buffer at a time, until the mean arrival at that
phase's sampling flops meets the mean arrival of ``clk`` at the phase-0
flops. These arrivals are estimated from placement, with the resistance of
clock wires taken from the kit's extraction rules (0.44 ohm/um on Metal2 to
Metal5) instead of the platform's estimate (2.49 ohm/um). With the
platform's figure the long wires of the ``clk`` tree came out about 0.35 ns
slower than after routing, while the short chains came out the same, so
every phase sampled that much late and the slow corner missed the spread
budget.

Verification
------------

The link layer and the router have their own testbenches. The merge and the
matcher are checked against independent models. The whole chip is tested on a
tile of chips joined by link models, with a controller model, front-end
models and one transaction-level reference model that predicts every packet
reaching the controller. The test plan describes the benches and their cover
points, and Known issues lists what is not yet tested.
