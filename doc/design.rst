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
then the hold-off. The deadline counter loads ``HORIZON`` in the cycle the
sequence starts and counts down, and the deadline is reached when it gets to
4, 6 or 7 for a periodic, self or cross start (the cycles from the stamp to
the ``adc_start``, plus three). For example, a self-triggered hit stamped 1000
with ``HORIZON`` = 40 raises ``adc_start`` at tile time 1003, and its
conversion is aborted at 1037 unless ``adc_done`` comes by then. The FIFO stores 69 bits an entry, because a
hit has no count and a run keeps its count in payload bits above its span,
and the count field is filled in at the head. The channel number is not a
parameter (the merge adds it to the record), so a flow that keeps hierarchy
synthesizes the channel once for every instance.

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
token with the time and sync markers. Comparisons are wrap-aware, epoch first
and then the signed 32-bit stamp difference, and the left (lower) channel
wins a tie. A node that holds no released record passes the release key up
instead, as a bound that nothing still below it can be older than. So a
record moves past a sibling only when nothing in the sibling's subtree can
overtake it, and the markers and the low-water mark are decided against the
top token in the same way. A taken record is refilled along its path in the
same cycle, so the tree delivers one record per cycle. At 64 channels a
record reaches the merge output five cycles after it is taken from its FIFO,
so the hit of the example above leaves the merge at 1262 on a quiet chip.

The hit buffer is a circular buffer of 2,048 records in two single-port
SRAM banks split by address bit 0. A write goes every cycle. A read goes in
every cycle whose write uses the other bank. When the buffer is nearly full it
keeps its last four entries for markers and folds arriving hits into a
pending run.

The matcher reads the buffer in order. In streaming mode records pass
straight through. In triggered and combined modes a record is decided once
its stamp is older than ``now - L - PRE - G``, because by then every trigger
whose window could hold it has arrived. All eight trigger slots are compared
in parallel. A trigger retires, and its summary leaves, once the decided time
has passed ``T + POST``.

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

Timing
------

The tile time is a 32-bit counter. A separate free-running 16-bit residence
counter is never loaded, and every interval (arrival to commit, probe round
trip, turnaround) is measured on it. A receiver reports each K-group with the
residence time of its K-character's arrival edge, and a transmitter writes
the residence time into a forwarded field at the commit edge, so a SYNC's
correction grows by exactly the link delay and residence time at every hop.
The result is that every chip loads the same tile time in the same cycle.

Probes measure link delays. The prober halves the round trip less the far
end's turnaround and less both ends' drift counters, and adds its own drift
back whenever the delay is used. The picker can therefore move on either end
between a probe and a sync without costing a tick.

Router
------

Every port has an eight-packet data FIFO for packets going up and a
four-packet command queue. A port sends XOFF at six data packets or two
commands, which leaves room for the round trip (about 530 cycles in the worst
case, under two packet times). The upstream port is chosen from the failover
mask and stays until software or failover changes it. Upstream packets are
served by weighted round-robin, with the local packet builder at weight 1 and
each downstream port at the size of its subtree, so on a saturated tile every
chip gets its share of the root link.

Verification
------------

The link layer and the router have their own testbenches. The merge and the
matcher are checked against independent models. The whole chip is tested on a
tile of chips joined by link models, with a controller model, front-end
models and one transaction-level reference model that predicts every packet
reaching the controller. The README lists what runs today.
