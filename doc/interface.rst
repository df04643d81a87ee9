Nobeoka-ROC interface specification
====================================

Nobeoka-ROC is the digital half of a 64-channel self-triggering charge
readout chip. Up to 100 chips sit on one tile, run from one 64 MHz clock and
one reset, and pass 64-bit packets over 8b10b links toward one controller.
This document states everything that can be seen at the chip's pins and in
its registers. The reference model and the tests are written from it, so
every number they need is given here once.

Conventions
-----------

A *cycle* is one period of ``clk`` (15.625 ns). Cycle *n* is the interval
that starts at rising edge *n*. The *tile time* ``t(n)`` is the value of the
32-bit tile-time counter during cycle *n*. It counts up by one every cycle
and wraps from ``2^32 - 1`` to 0. A *tick* is one unit of tile time, so one
cycle. All time comparisons are wrap-aware: ``a`` is older than ``b`` when
the 32-bit difference ``b - a``, read as a signed number, is positive.

Ports are numbered north 0, east 1, south 2, west 3. Bit fields are written
``[high:low]``. Reset values are given in hexadecimal.

Top-level ports
---------------

The top module is ``nbk_chip``. Its parameter ``NUM_CHANNELS`` (default 64)
exists only so that layout can run at a reduced size.

.. list-table::
   :header-rows: 1
   :widths: 22 6 10 62

   * - port
     - dir
     - width
     - meaning
   * - ``clk``
     - in
     - 1
     - 64 MHz core clock, also the link oversampling clock
   * - ``clk_phase``
     - in
     - 3
     - ``clk`` delayed by 1/4, 2/4 and 3/4 of a period in bits 0, 1 and 2,
       from the DLL of the analog half, rising edges only (see `Fine time`_)
   * - ``rst_n``
     - in
     - 1
     - tile reset, active low, asynchronous assert, synchronized inside
   * - ``disc``
     - in
     - 64
     - discriminator outputs, asynchronous
   * - ``adc_start``
     - out
     - 64
     - start of conversion, a one-cycle pulse per conversion
   * - ``adc_done``
     - in
     - 64
     - end of conversion, a one-cycle pulse, synchronous to ``clk``
   * - ``adc_code``
     - in
     - 64 x 8
     - conversion result of channel *c* in ``adc_code[8c+7:8c]``, valid in
       the cycle of ``adc_done``
   * - ``link_rx``
     - in
     - 4
     - serial inputs, 16 Mb/s, 8b10b
   * - ``link_tx``
     - out
     - 4
     - serial outputs, 16 Mb/s, 8b10b, driven from a flop
   * - ``fe_channel_enable``
     - out
     - 64
     - analog channel enables (register ``CH_ENABLE``)
   * - ``fe_threshold_trim``
     - out
     - 64 x 4
     - threshold trim of channel *c* in ``[4c+3:4c]`` (registers ``TRIM``)
   * - ``fe_test_pulse_level``
     - out
     - 8
     - test-pulse DAC level (register ``TEST_PULSE``)

Every output is driven from a flop. ``link_tx`` is 0 while the chip or the
port is in reset. The front-end configuration outputs follow a register
write from the cycle after the write is executed.

Discriminator
~~~~~~~~~~~~~

``disc`` is asynchronous. A pulse must stay high for at least 2 cycles and
low for at least 2 cycles between pulses, or it may be missed. A rising edge
that happens inside cycle *n* is first sampled high by edge *n + 1*. The
*stamp* of that hit is ``t(n)``, the tile time of the cycle in which the edge
happened. Put the other way, the stamp is the tile time at the first edge
that samples the rising edge, minus a fixed offset of 1. A rising edge that
coincides with a clock edge may be taken as happening in either cycle.

The stamp is exact across counter wrap and across a sync, because it is
taken from the tile time of the cycle in which the edge happened, whatever
happens to the counter while the edge crosses the synchronizer.

With fine time in force the hit also gets a fine time, which places it
within the tick (see `Fine time`_).

Fine time
~~~~~~~~~

Fine time gives a hit's time to a quarter tick (3.906 ns). Phase *p* of
``clk`` (*p* = 0 to 3) is ``clk`` delayed by *p*/4 of a period *T*. Phase 0 is
``clk`` itself, and phases 1 to 3 arrive on ``clk_phase[p-1]``. Only their
rising edges are used, so their duty cycle does not matter. Fine time is in
force when ``MODE.fine_active`` is set (see `Fine-time mode`_).

Every phase samples ``disc`` once a cycle. The *window* of cycle *n* is the
four samples taken at *nT + T/4*, *nT + T/2*, *nT + 3T/4* and *(n + 1)T*,
numbered 0 to 3 in that order, where *nT* is rising edge *n*. Sample 3 is
the phase-0 sample of edge *n + 1*. The channel holds the window of cycle
*n* in cycle *n + 2*, the cycle in which it sees the synchronized edge, so
every timeline of the channel stays as it is without fine time
(``adc_start`` in cycle *n + 3*, the cross fan-out, the deadline and
``HORIZON``).

The edge is found from phase 0 alone, exactly as without fine time. Window
*n* holds an edge when the phase-0 sample at *nT* (sample 3 of window
*n - 1*) is low and the one at *(n + 1)T* is high. The stamp is then ``t(n)``,
the same stamp as without fine time. Phases 1 to 3 only give the *fine time*
*q* (0 to 3), which is the number of the first high sample among the four of
window *n*. The hit's time is ``t(n) + q/4`` ticks.

The first sampling instant that saw the edge high is ``t(n) + (q + 1)/4``,
so the fixed offset between that instant and the hit's time is 1/4 tick, or
one quarter tick. Without fine time the offset is 1 tick, or four quarter
ticks, between the first clock edge that samples the edge high and the
stamp.

Because ``disc`` stays high for at least 2 cycles, a low sample after the
first high one in a window can only come from a sampling instant that
coincided with the edge. The decode takes the first high sample and ignores
the later ones. An edge that coincides with a sampling instant may be taken
on either side of it and gives one of the two adjacent quarter-tick times.
At a clock edge the pair is ``t(n) + 3/4`` and ``t(n + 1) + 0/4``, because
the phase-0 sample at *(n + 1)T* then decides which window holds the edge.
The edge and *q* are decoded from the same registered samples, so they
cannot disagree across a clock edge. An edge coincides with a sampling
instant when it falls within the setup and hold window of the flop that
takes the sample. In RTL simulation, where flops have no such window, only
an edge at the very instant of a rising phase edge coincides with it.

For example, let ``t(n)`` be 1000 and the edge come 5.000 ns after edge *n*.

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 40

   * - sample
     - instant after edge *n*
     - value
     - meaning
   * - phase 0 at *nT*
     - 0 ns
     - low
     - sample 3 of window *n - 1*
   * - 0
     - 3.906 ns
     - low
     -
   * - 1
     - 7.813 ns
     - high
     - first high sample, *q* = 1
   * - 2
     - 11.719 ns
     - high
     -
   * - 3
     - 15.625 ns
     - high
     - phase 0 at edge *n + 1*, the edge is in window *n*

The hit's time is 1000 + 1/4 ticks, and the first instant that saw the edge
high is 1000 + 2/4. The channel sees the edge in cycle *n + 2* (tile time
1002) and raises ``adc_start`` in cycle *n + 3* (1003). Without fine time the
same edge gives stamp 1000 and *q* = 0. An edge at exactly 11.719 ns gives
*q* = 2 or 3, and an edge at exactly 15.625 ns gives 1000 + 3/4 or
1001 + 0/4.

A phase that is stopped high or low, stuck or never clocked can spoil *q*
and nothing else. Its sampling flop keeps whatever it holds, so that sample
has the same value in every window, but the edge, the stamp, the epoch, the
channel's timeline and the cross fan-out depend on phase 0 alone. Such a
phase never makes or loses a hit and never changes a coarse stamp. For
example, with phase 1 stopped and its flop holding 1, every hit gets
*q* = 0.

While fine time is not in force, ``clk_phase`` is not used at all. The
window is taken from phase 0 alone and *q* is 0, so every packet, every
cycle and every register field of release 1.0 is exactly as in release 1.0,
whatever ``clk_phase`` does. Fine time is off after reset.

Phase clocks
~~~~~~~~~~~~

The phases come from a DLL locked to ``clk``, so they are clocks of the same
source and period. The timing constraints declare phase *p* as a clock of
period 15.625 ns whose rising edge comes *p* x 3.906 ns after that of
``clk``. Every path from a flop on a phase clock into the ``clk`` domain is
timed against these clocks and is never cut.

The width of each fine-time bin depends on when a channel's four sampling
flops take ``disc``. The sampling instant of phase *p* is the arrival of its
clock at the flop that samples ``disc`` on that phase, measured from the
chip's clock inputs, less *p* x 3.906 ns, less the delay of a rising
``disc`` from the chip's pin to the D pin of that flop. For every channel,
the spread of the four sampling instants, the largest minus the smallest,
must be within 390 ps (a tenth of a bin) at both corners. The layout run
reports, for every channel and corner, the four sampling instants and their
spread, and beside them the clock arrivals less *p* x 3.906 ns, the
``disc`` delays and the spread of each. What the DLL itself adds to the bin
widths is outside the digital half and is measured with the code-density
counters (see `Code-density counters`_).

ADC handshake and the hit sequence
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A channel is *idle* when it has no sequence in progress and its hold-off has
ended. For a discriminator edge in cycle *n* the channel logic sees the
synchronized edge in cycle *n + 2*. If the channel is enabled, its trigger
source is on (``MODE``) and it is idle in cycle *n + 2*, the hit is taken:

* ``adc_start`` is high in cycle *n + 3* for the first sample.
* The converter answers with ``adc_done`` high for one cycle *m*, with the
  code on ``adc_code``. The earliest allowed *m* is the cycle after
  ``adc_start``.
* For ``SAMPLES`` + 1 samples in all, the next ``adc_start`` is high in cycle
  *m + 1*.
* The hit is complete after its last ``adc_done``. Its FIFO entry is written
  at edge *m + 1*.
* The channel is blind for ``HOLDOFF`` cycles after that edge, so it is idle
  again from cycle *m + 1 + HOLDOFF*.

A rising edge seen while the channel is not idle is ignored and not counted.

The channel keeps the ``HORIZON`` value of the cycle its sequence started.
Two limits end a conversion early. A conversion is aborted when its
``adc_done`` has not come by the cycle *s + CONV_TIMEOUT*, where *s* is the
cycle of its ``adc_start``, or by the cycle whose tile time is
``stamp + HORIZON - 3``, whichever is earlier. An ``adc_done`` in that cycle still counts. The deadline is counted in
cycles from the edge, so it stays exact across a sync. Both limits are
checked from the ``adc_start`` cycle on, so ``CONV_TIMEOUT`` = 0 aborts at
once. A conversion uses the ``CONV_TIMEOUT`` value of the cycle before its
``adc_start``, so a later write does not change a conversion already started. An ``adc_done`` in the channel's own ``adc_start`` cycle counts as
late. On an abort the hit ends with the samples it already has, its
entry is written at the next edge and the hold-off starts there. A hit with
no sample makes no entry. Every abort is counted in the channel's
``CH_TIMEOUTS`` counter and raises an error event of class ``CONV_TIMEOUT``.
An ``adc_done`` that arrives while the channel has no conversion running is
ignored and counted in ``CH_LATE_DONE``. The converter must not answer an
aborted conversion after the next ``adc_start`` of the same channel.

With these rules every hit is in its channel FIFO no later than the cycle
whose tile time is ``stamp + HORIZON - 1``. The merge releases a hit only
from tile time ``stamp + HORIZON + 1`` on, which is what keeps the output in
time order (see `Time-order merge`_).

Other trigger sources
~~~~~~~~~~~~~~~~~~~~~

``MODE`` selects which sources start a hit sequence. A channel takes a hit
from the first source that fires while it is idle. Sources that fire in the
same cycle are taken in the order cross, self, periodic.

* **Self**: the channel's own discriminator, as above.
* **Cross**: any enabled channel's synchronized rising edge in cycle *n + 2*
  makes every idle, enabled channel start a sequence with the stamp of that
  edge. The fan-out is registered, so a cross-triggered channel tests idle in
  cycle *n + 3* and raises ``adc_start`` in cycle *n + 4*. The channel whose
  edge it was starts from its own edge if its self source is on, and is then
  never started by the fan-out of that edge, even when it is busy in cycle
  *n + 2* and idle in cycle *n + 3*. With its self source off, the channel
  takes the fan-out of its own edge like every other channel and tests idle
  in cycle *n + 3*. An edge fans out whether or not its own channel takes it,
  so an edge that arrives while its channel is busy or in hold-off still
  starts every other idle, enabled channel. With fine time, a cross-triggered
  hit also takes the fine time of the edge that fanned out. When several
  enabled channels have an edge in the same window, the fan-out carries the
  smallest of their fine times.
* **Periodic forced**: when ``PERIOD`` is a power of two, it fires in every
  cycle whose tile time has ``t mod PERIOD = 0``, the cycle after a sync
  load included. Otherwise it fires in the cycles whose tile time is
  ``V + k x PERIOD`` for k = 1, 2 and so on, where *V* is the tile time of
  the first cycle after reset (0) or the value loaded by the last sync. The
  load cycle itself does not fire, and a sync starts the sequence again from
  its loaded value. The counter behind this runs whether the source is on or
  not. A new ``PERIOD`` that is a power of two takes effect at once; any other
  value takes effect after the next firing, under the value it replaces, or
  the next sync load, whichever comes first. The first cycle after reset
  never fires, and ``PERIOD`` = 0 acts as ``2^32``. A firing in cycle *f*
  makes every channel that is idle and enabled in cycle *f* start a
  sequence with ``t(f)`` as its stamp, and ``adc_start`` is high in cycle
  *f + 1*. ``PERIOD`` must be at least 256. A forced hit has fine time 0.
* **Injection**: when the tile time equals ``INJ_TIME`` (a sync that jumps
  over it skips the injection), every channel in
  ``INJ_MASK`` writes one entry with stamp ``INJ_TIME``, one sample and code
  ``INJ_CODE`` without using the ADC. With fine time in force in the
  injection cycle, the entry's fine time is ``INJ_CODE.fine``, and otherwise
  it is 0. Injection does not need the channel to
  be enabled or idle and does not start a hold-off. The entry waits until
  every sequence of the channel with an older or equal stamp has written its
  entry, and it is written two cycles after the injection at the earliest. It
  is written in the first cycle from then on in which no hit entry is written
  and no such sequence is running or starting. In the second cycle after the
  injection the entry is written only while a sequence of the channel is
  running, because a cross trigger with the injection's own stamp can still
  start a sequence in the third. A hold-off does not count as a running
  sequence here, so an injection that finds its channel idle or in hold-off
  in that cycle is written in the third cycle at the earliest. A sequence
  that starts in the second cycle counts as running there only when its
  stamp is newer than the injection's, as a periodic firing's is. One started
  by an edge or a cross trigger then has the injection's own stamp, so the
  entry waits for it, unless fine time places that sequence after the
  injection, when the entry is written in the third cycle (see below). A
  full FIFO or an open run treats it like any other hit (it joins the run).

With fine time, the injection's wait compares the stamp and then the fine
time. The injected entry waits only for the sequences of its channel with an
older or equal (stamp, *q*), and a sequence with the injection's stamp and a
larger *q* writes its entry after the injection's. The rest of the rule is
unchanged, so such a sequence, which starts in the second or third cycle
after the injection, never delays the injected entry. For example, take an
injection at tile time 5000 with ``INJ_CODE.fine`` = 1 on an idle channel
with its self source on, whose own edge comes at 5000 + 2/4. The edge starts
a sequence in the second cycle,
the injected entry is written in the third, and the hit's entry follows when
its conversions are done.

Channel FIFO and drop runs
~~~~~~~~~~~~~~~~~~~~~~~~~~

Each channel has a four-entry FIFO. An entry holds one hit: stamp, epoch,
sample count, up to four codes, the fine time and whether the hit was
stamped with fine time. When a hit completes and the FIFO is
full, the hit is dropped and counted in ``CH_DROPS``, and the channel opens a
*drop run* holding the first stamp, the last stamp and the count of the hits
dropped. While a run is open, every later completed hit also joins the run,
which keeps the channel's output in stamp order. The run is written as one
FIFO entry as soon as two entries are free, so that the run never takes the
only free entry and blocks every following hit. After the run is written,
new hits are written normally. A run's count saturates at 1023 and its
span (last stamp minus first stamp) at ``2^17 - 1``.

A run saturates when a hit that joins it would take its count past 1023 or
its span past ``2^17 - 1``, so a run of exactly 1023 hits has not saturated.
The field then stays at its largest value, and the run goes on taking hits,
which are still counted in ``CH_DROPS``. The run raises one
``RUN_SATURATED`` event with the channel as source, however many hits join
it afterwards. For example, a run of 1,100 hits leaves with count 1023, and
the channel counts 1,100 in ``CH_DROPS``, 1,100 ``CHANNEL_DROP`` events and
one ``RUN_SATURATED`` event.

A drop run is ordered by its first stamp, with fine time 0. The entries of
a channel FIFO are in order of stamp and then fine time. The one exception
is a drop run, which can follow an entry of its own channel with the same
stamp and a larger fine time. Only an injection and a sequence of one
channel with the same stamp, meeting a full FIFO, can cause it. The run then
leaves after that entry, in order of stamp but not of fine time.

Link layer
----------

Bits, characters and packets
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A bit lasts 4 cycles, so the line rate is 16 Mb/s. Characters are 8b10b
coded as in IEEE 802.3 clause 36, with running disparity, and sent bit *a*
first. A character lasts 40 cycles. A packet is one start-of-packet
K-character followed by the 64 packet bits as eight data characters, most
significant byte first. A packet occupies 9 characters, 360 cycles.

The transmitter's serializer changes ``link_tx`` only at edges that are a
multiple of 4 cycles apart. This bit grid is set by the chip reset, on the
residence counter (bits start at the edges where it steps to 1 modulo 4, the
first of them at the first edge after the release), and nothing else moves
it. A soft link reset and a mode change keep it. The *commit edge* of a character is the rising
edge at which ``link_tx`` changes to the character's first bit. The *arrival
edge* of a character at a receiver is the first rising edge at which
``link_rx`` carries that first bit. The *link delay* is arrival edge minus
commit edge. A wire that shows ``link_tx`` unchanged at the far ``link_rx``
in the same cycle has a link delay of 1. A line model that delays the signal
by *k* whole cycles, plus any fraction of a cycle, has a link delay of
*k + 1*. The chip measures every arrival edge on its free-running 16-bit
residence counter, so the controller's model can reproduce delays,
turnarounds and residence times exactly from these definitions.

K-characters
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 10 8 64

   * - name
     - code
     - byte
     - use
   * - IDLE
     - K28.5
     - BC
     - sent when nothing else is due, comma
   * - SOP_HIT
     - K28.1
     - 3C
     - start of an untagged hit packet, comma
   * - SOP_TAG
     - K28.6
     - DC
     - start of a hit packet tagged with a matching trigger
   * - SOP_CTRL
     - K27.7
     - FB
     - start of every other packet
   * - SYNC
     - K28.0
     - 1C
     - sync group, followed by a four-character field
   * - TRIG
     - K28.2
     - 5C
     - trigger group, followed by a four-character field
   * - PROBE_REPLY
     - K28.3
     - 7C
     - probe reply group, followed by a four-character field
   * - XON
     - K28.4
     - 9C
     - the sender's receive FIFOs have room
   * - XOFF
     - K23.7
     - F7
     - start no new packet after the current one
   * - PROBE
     - K29.7
     - FD
     - link delay probe, the far end answers with PROBE_REPLY
   * - PROBE_ALL
     - K30.7
     - FE
     - start probes on every failover-mask port and pass it on downstream

K28.7 is never sent. A receiver word-aligns on every comma (K28.1 and K28.5),
so on every idle and every untagged hit packet.

K-groups
~~~~~~~~

SYNC, TRIG and PROBE_REPLY are *field groups*: the K-character followed by
four data characters ``d0`` to ``d3``. All other K-characters stand alone.
A group is atomic, but it may be inserted between any two characters,
including between two characters of a packet. The receiver removes it before
deframing, so it never becomes part of a packet.

.. list-table::
   :header-rows: 1
   :widths: 14 26 26 34

   * - character
     - SYNC
     - TRIG
     - PROBE_REPLY
   * - ``d0``
     - correction[7:0]
     - age[7:0]
     - turnaround[7:0]
   * - ``d1``
     - correction[15:8]
     - age[15:8]
     - turnaround[15:8], bit 15 carries the replier's ``DELAY.stale``
   * - ``d2[6:0]``
     - sync sequence number
     - trigger ID
     - replying port's drift counter [6:0] at the probe's arrival edge
   * - ``d2[7]``
     - flow-control bit
     - flow-control bit
     - flow-control bit
   * - ``d3``
     - CRC-8
     - CRC-8
     - CRC-8

The CRC-8 is computed over the 32 bits ``{K byte, d0, d1, d2}``, most
significant bit first, with the polynomial and initial value of the packet
CRC. The flow-control bit is 1 for XOFF and 0 for XON. A field group whose
CRC fails, or that contains a K-character or a code error in its field, is
dropped, counted in the port's ``FIELD_ERR`` counter and has no other effect.
A code error inside a field ends the group there, and the characters after
it are taken as what they are (inside a packet, as packet characters, so the
packet then fails its CRC). A
K-character inside a field is then handled as itself. The flow-control bit is
the port's receive state at the time ``d2`` is chosen.

A packet is cut (``ABORT`` counter, error class ``PACKET_ABORT``) by a
start-of-packet, an IDLE, K28.7 or a code error among its characters, and by
loss of lock or a change out of normal mode.

Transmit priority
~~~~~~~~~~~~~~~~~

At every character boundary the transmitter picks the first of: SYNC, TRIG,
XON/XOFF, PROBE_REPLY, PROBE, PROBE_ALL, the next character of a packet, a
new packet's start-of-packet, IDLE. A started group and a started character
always finish. A new packet starts only if the far end's last flow-control
state is XON. A packet that has started always finishes, whatever the flow
state. K-groups are never held by XOFF.

The field of a SYNC or TRIG group is computed at the commit edge of its
K-character: it is the age at arrival of the copy being forwarded plus the
residence time, commit edge minus arrival edge, read from the residence
counter. An age saturates at ``FFFF``. The turnaround of a PROBE_REPLY is its
commit edge minus the arrival edge of the PROBE it answers.

A PROBE arriving while a PROBE_REPLY is still waiting replaces it (the reply
answers the newest probe). SYNC and TRIG requests queue one deep per kind
and port. A new SYNC or TRIG request for a port whose previous request of
the same kind has not yet started replaces it, and the replaced group is
never sent on that port. This cannot happen at the specified trigger rate
(at most one TRIG per 240 cycles).

Flow control
~~~~~~~~~~~~

Every port has an eight-packet data FIFO and a four-packet command queue
(see `Router`_). The port's receive state is XOFF when the data FIFO holds 6
or more packets or the command queue holds 2 or more, and XON again when the
data FIFO holds 4 or fewer and the command queue 1 or fewer. Occupancy
counts a packet from the cycle its start-of-packet is decoded.

The transmitter of the same port sends the state:

* as a XON or XOFF character as soon as the state changes,
* in the flow-control bit of every field group it sends,
* again (as a character) for every start-of-packet that the port's receiver
  decodes while the state is XOFF,
* again every 128 characters in any case (a character is due when 127
  characters have passed without one).

Characters sent in loopback or PRBS mode count toward the refresh as well, so
after a test mode of 127 characters or more a XON or XOFF character is the
first character sent in normal mode.

A field group carrying the state does not cancel a due XON or XOFF
character.

A XON or XOFF character, or the flow-control bit of a field group whose CRC
is good, sets the far-end state used by the transmitter from the cycle after
it is decoded. The far-end state is XON after reset and in every cycle after
a cycle in which the receiver is not locked, so it returns to XON in the
cycle after the receiver loses lock or enters a soft link reset, and stays
XON until the first XON, XOFF or good field group after the receiver locks
again. A line that has lost lock can no longer refresh the state, and an
XOFF kept from before would stop the transmitter for good, for example
toward a child whose line to us has been cut (see `One-way link cut`_).

**Round-trip budget.** Let the far end start packet *p* (the one that makes
our occupancy 6) at its commit edge *c*. Our receiver decodes its
start-of-packet at *c* + *d* + 52 cycles at the latest (link delay *d* at most
13, 40 cycles of character, 12 cycles of synchronizer, alignment and
decode). The XOFF state is effective in our transmitter in the next cycle.
The transmitter may be in the middle of a character (up to 40 cycles), and
then in a started field group whose ``d2`` was already chosen (up to 40 more
cycles to its end). The next character sent is either the XOFF character or
a field group whose ``d2`` carries XOFF, committed at most 200 cycles later.
The far end's receiver then needs *d* + 40 x 5 + 12 cycles to check that
group. The total is at most 13 + 52 + 1 + 40 + 40 + 200 + 13 + 212 = 571
cycles, under 2 packet times (720 cycles), so the far end
starts at most packet *p* + 1 after it (packet 7), which finishes in FIFO
slot 7. Slot 8 remains free, so the FIFO never overflows.

**Refresh budget.** On a saturated upstream link the flow-control refresh
adds one character per 128, 0.78% of the characters.

**Cost of the return to XON.** While our receiver is not locked, and after
it locks again until the far end's state reaches us, our transmitter starts
packets without knowing whether the far end has room. After a relock that is
at most two packets that start after it, besides one that may already be on
the line, because the far end sends its state again for our first
start-of-packet while it is at XOFF, and the round trip above is under two
packet times. While the receiver is not locked, each port sends few packets:

* on the upstream port, only the flush marker of a failover (see
  `Failover`_);
* on a downstream port, the commands that the chip forwards to the child.

A packet that finds the far end's queue full is dropped there and counted in
the far end's ``FIFO_OVERFLOW`` of that port, which also raises class
``FIFO_OVERFLOW`` (see `Queues`_). The flush marker finds a free slot in the
parent's data FIFO when the chip loses lock within about one packet time of
the line's death, because the chip starts no packet there after the
parent's XOFF but the marker. A receiver that counts errors for longer (a
large ``LOCK_CFG.errors``) can let packets started on the last XON, and then
the marker, find the FIFO full. The controller then clears hold on
``FIFO_LEVEL``. A command queue has four slots, two above the XOFF level,
and fills only while its head waits for a downstream transmitter of the
child, that is for a port in a test mode or at the far end's XOFF. A command
lost at a full queue gets no reply. What the controller does about it after
a cut is given in `One-way link cut`_.

Lock
~~~~

A receiver is *locked* after it has seen ``LOCK_CFG.commas`` commas at the
same word alignment with no code or disparity error between them. The comma
that sets the alignment counts as the first. A locked receiver loses lock
when it counts ``LOCK_CFG.errors`` code or disparity errors within a window
of ``LOCK_CFG.window`` characters that opens at the first error. A value of
0 in any of the three fields acts as 1.

The receiver recognizes a comma by its comma sequence, the first seven bits
of K28.1 or K28.5 (``0011111`` or ``1100000``), in whatever position it
appears in the received bit stream. The sequence is complete with its
seventh bit, and if it does not start on the current character boundary the
new alignment takes effect with that bit, so the comma's own character is
decoded at the new alignment. The character that was in progress at the old
alignment is still decoded, from the ten bits that end at its old boundary.
Characters are decoded in the order in which their last bits arrive, so an
old character that ends after the comma's character is decoded after it, and
the character after that is checked against the running disparity the old
character leaves. A comma at a new alignment while locked realigns without
losing lock. A receiver that is not locked delivers
no packet and no K-group. Loss of lock restarts the phase picker and the
word alignment, is counted in the port's ``LOCK_LOSS`` counter and raises
error class ``LOCK_LOST``.

The running disparity is taken from every realigning comma, so that comma
raises no disparity error. A character with a disparity error but a valid
code is used normally. Only code errors cut packets and field groups.

Every character decoded at a word alignment counts its code and disparity
errors in ``CODE_ERR`` and ``DISP_ERR``, whether the receiver is locked or
not. Before the first comma after reset or after a loss of lock no character
is decoded, so nothing is counted.

Phase picker and drift
~~~~~~~~~~~~~~~~~~~~~~

The receiver samples ``link_rx`` every cycle, four samples a bit. It places
its sampling point two samples after the transitions it sees and moves that
point by one sample at a time when four transitions in a row fall on the
same side of the expected place. A transition exactly on the sampling point
counts as late.
Every move is counted in the port's signed 8-bit *drift counter*, +1 when
the sampling point moves later. A move may make one bit period 3 or 5 cycles
long. Exactly one bit is delivered per bit period. The drift counter is
cleared by the chip reset and by the port's soft link reset, and is set only
by a probe of a stale port (see `Probes and link delay`_). Only moves made while the receiver is locked are
counted, so the settling after reset or after loss of lock is part of the
first placement. The counter wraps modulo 256.

The receiver reconstructs each character's arrival edge from the sampling
point, so a delay change that the picker has not yet followed moves the
arrival edge and the drift together. The timing arithmetic below relies on
that.

Port modes
~~~~~~~~~~

``PORT_MODE`` sets each port to normal, loopback or PRBS. In loopback, every
character the receiver decodes is retransmitted unchanged on the same port
(packets and K-groups are not interpreted), and the port's packet and
K-group paths are idle. In PRBS mode the transmitter sends the PRBS-7 sequence ``x^7 + x^6 + 1`` as
data characters, 8 sequence bits per character with the earliest bit in bit
7, starting from state 7F. Each sequence bit is the feedback bit that the
state produces and then shifts in, so the first data character is 02. Every 16th character is an IDLE for alignment,
and the first character after entering the mode is one. The receiver seeds
its checker from the first data character and counts every bit in error in
``PRBS_ERR``. Only data characters carry sequence bits. An IDLE or any other
K-character does not advance the checker's sequence and is not checked. A
data character with 4 or more wrong bits counts all its wrong bits and then
seeds the checker again from itself. A character with a code error advances
the sequence and counts no PRBS error. The checker runs only while the
receiver is locked and takes its first data character after lock as a new
seed. In PRBS mode, as in loopback, the receiver's packet and K-group
paths are idle, so a packet or K-group that arrives then is lost and counted
nowhere. For example, when the controller sets a chip's upstream port and
then the parent's port toward it to PRBS, the chip's mode ends first, and the
reply it then sends reaches a parent port that is still in PRBS and is lost.
In loopback, characters with a code error are not sent back, and the
transmitter sends IDLE when it has nothing to return. A mode change takes
effect at the first character boundary outside a packet or group. In a test
mode, K-group requests to the port are dropped and packets wait. A test mode returns to normal by
itself ``PORT_TEST_TIME`` cycles after it was written, and its field of
``PORT_MODE`` reads 0 again, so a test mode set on the controller's link
cannot cut the tile off.

Packets
-------

Every packet has 64 bits. Bits common to all kinds:

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - [63:59]
     - hop count, 0 at the source, plus 1 at every forward
   * - [58:52]
     - chip ID: the source for packets toward the controller, the
       destination for commands. 127 is broadcast, 126 the power-up default
   * - [51:8]
     - body
   * - [7:0]
     - CRC-8

The kind of a packet is carried by its start-of-packet code: 0 control
(SOP_CTRL), 1 hit (SOP_HIT), 2 tagged hit (SOP_TAG). The CRC-8 uses the
polynomial ``x^8 + x^2 + x + 1`` (07), initial value 0, no reflection and no
final XOR, over the 58 bits ``{kind[1:0], packet[63:8]}``, most significant
bit first. A start-of-packet code that is corrupted into another one is
caught by the CRC like any other error.

Hit packet
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - [51:46]
     - channel
   * - [45:22]
     - stamp[23:0]
   * - [21:14]
     - ADC code
   * - [13:12]
     - sample index, 0 to 3
   * - [11]
     - multi-match: more than one accepted trigger matched
   * - [10:8]
     - trigger ID[2:0] of the lowest matching trigger

This is the layout of a hit stamped without fine time. An untagged hit
(kind 1) has bits [11:8] zero. Bits [9:8] of every untagged hit packet give
its format, 0 for the single hits of this section (see `Pair packet`_).
A tagged hit (kind 2) is a hit
that matched at least one accepted trigger. Without delta coding, a hit with
*k* samples leaves as *k* packets with sample index 0 to *k* - 1, in that
order. No other hit,
drop run or marker of the chip comes between them, but a trigger summary, a
reply or an error report of the chip can. The matcher sends a summary as
soon as its trigger retires, and the packet builder sends replies and
reports ahead of hits, so neither waits for the rest of a hit. Every packet
carries its channel, stamp and sample index, so the controller can always
tell which hit it belongs to.

Hit packet with fine time
~~~~~~~~~~~~~~~~~~~~~~~~~

A hit stamped with fine time carries its fine time *q* in bits that this
format frees. Bits [63:14] are those of every hit packet.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - packet
     - [13:12]
     - [11:8]
   * - untagged hit (SOP_HIT)
     - sample index, 0 to 3
     - [11:10] fine time *q*, [9:8] 0
   * - tagged hit (SOP_TAG)
     - fine time *q*
     - [11] multi-match, [10:8] trigger ID[2:0]

Only sample 0 of a tagged hit leaves tagged. Its later samples leave as
untagged hit packets with their sample index (1 to 3) and the same channel,
stamp and *q*. The packets of a hit still leave in sample order, with
nothing but summaries, replies and error reports between them (see `Hit
packet`_). A packet is the start of a hit when it is tagged or has
sample index 0, so every packet says what it is, and a lost packet shows as
a gap. A trigger summary still counts hits, which with fine time are exactly
the tagged packets of its trigger. A hit's packets follow the format it was
stamped with, never the value in force when they are built (see `Fine-time
mode`_). Without fine time the hit packets are those of release 1.0.

For example, chip 3 sends a hit on channel 5 with stamp[23:0] = 012345 and
*q* = 2, so its time is stamp + 2/4. It has two samples with codes 9A and 3C
and is tagged with trigger 13 (ID[2:0] = 5) without multi-match. Both packets
have hop count 0, and each CRC-8 is taken over its own kind.

.. list-table::
   :header-rows: 1
   :widths: 18 10 36 36

   * - field
     - bits
     - first packet, SOP_TAG (kind 2)
     - second packet, SOP_HIT (kind 1)
   * - hop count
     - [63:59]
     - 00000
     - 00000
   * - chip ID
     - [58:52]
     - 0000011
     - 0000011
   * - channel
     - [51:46]
     - 000101
     - 000101
   * - stamp[23:0]
     - [45:22]
     - 0000 0001 0010 0011 0100 0101
     - 0000 0001 0010 0011 0100 0101
   * - ADC code
     - [21:14]
     - 1001 1010
     - 0011 1100
   * - *q* or sample index
     - [13:12]
     - 10 (*q* = 2)
     - 01 (sample index 1)
   * - tag or *q*
     - [11:8]
     - 0101 (multi-match 0, trigger ID[2:0] = 5)
     - 1000 (*q* = 2, then 00)
   * - CRC-8
     - [7:0]
     - 1111 0100
     - 1110 1000
   * - packet
     - [63:0]
     - 00314048D166A5F4
     - 00314048D14F18E8

Control packets
~~~~~~~~~~~~~~~

Bits [51:49] give the subtype and [48:8] the payload. Unlisted bits are 0.

.. list-table::
   :header-rows: 1
   :widths: 6 16 78

   * - sub
     - name
     - payload
   * - 0
     - time marker
     - [48:41] tile time[31:24] of the marker, [40:39] epoch
   * - 1
     - sync marker
     - [48:17] jump Δ, [16:10] sync sequence number, [9:8] new epoch
   * - 2
     - trigger summary
     - [48:42] trigger ID, [41] late, [40] busy, [39] missed, [38:23] hit
       count (saturating at FFFF), [22:8] drop count (saturating at 7FFF)
   * - 3
     - drop run
     - [48:25] first stamp[23:0], [24:15] count, [14] 1 for a hit-buffer run,
       0 for a channel run
   * - 4
     - register reply
     - [48:41] address, [40:9] data, [8] error (unknown address)
   * - 5
     - error report
     - [48:45] class, [44:39] source (channel or port), [38:23] events of
       that class since the previous report (saturating at FFFF), [22]
       in-stream, 1 only in a loss marker (see `Loss markers`_)
   * - 6
     - command
     - [48] write, [47:40] address, [39:8] data
   * - 7
     - flush marker
     - [48:47] old upstream port, [46:45] new upstream port

A time marker is emitted for every tile time that is a multiple of ``2^24``,
including tile time 0 in the first cycle after reset. The count from reset
is epoch 0, so a chip that reaches tile time ``2^24`` without a sync emits a
marker with high byte 1 and epoch 0. When a sync load lands
on a multiple of ``2^24`` or moves the time into another ``2^24`` block, a
marker with the new block's stamp and the new epoch is emitted at the load.
It leaves in time order with the hits: after every hit older than it, before
every hit with the same or a newer stamp. With the last marker's high byte
the controller rebuilds a hit's 32-bit stamp from its 24 bits.

A sync marker leaves at every sync, after every record of the old epoch and
before every record of the new one. Δ is the new tile time minus the old one
at the load edge (32 bits, wrapping).

Error classes
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 6 22 18 54

   * - class
     - name
     - source field
     - raised by
   * - 0
     - CONV_TIMEOUT
     - channel
     - an aborted conversion
   * - 1
     - LATE_DONE
     - channel
     - an ``adc_done`` with no conversion running
   * - 2
     - CHANNEL_DROP
     - channel
     - a hit dropped because its channel FIFO was full
   * - 3
     - BUFFER_DROP
     - 0
     - a record dropped because the hit buffer was full
   * - 4
     - PACKET_CRC
     - port
     - a received packet with a bad CRC
   * - 5
     - FIELD_CRC
     - port
     - a field group with a bad field
   * - 6
     - CODE
     - port
     - an 8b10b code or disparity error
   * - 7
     - HOP_KILL
     - port
     - a packet whose hop count would exceed ``HOP_LIMIT``
   * - 8
     - LOCK_LOST
     - port
     - a receiver lost lock
   * - 9
     - FAILOVER
     - new port
     - the upstream port changed by failover
   * - 10
     - FIFO_OVERFLOW
     - port
     - a packet arrived at a full data FIFO or command queue
   * - 11
     - STALE_EPOCH
     - 0
     - a record decided as stale (its epoch differs from that of the last
       sync marker counted)
   * - 12
     - RUN_SATURATED
     - channel, or 63 for the hit buffer
     - a drop run's count or span saturated
   * - 13
     - PRBS
     - port
     - a PRBS bit error
   * - 14
     - PACKET_ABORT
     - port
     - a packet cut by a start-of-packet, an idle or a code error
   * - 15
     - TRIGGER
     - 0
     - a trigger summary flagged late, busy or missed

Every class counts its events since its previous report, saturating at
FFFF, and keeps the source of the first of them. A report of a class with
events leaves only when both of these hold since the previous report of that
class:

* 4,096 cycles have passed since that report was sent, and
* the packet builder has passed 32 of the chip's own event packets (hits,
  time and sync markers, trigger summaries and drop runs) to the router, or
  no event packet is waiting in the packet builder or offered to it.

Both conditions are evaluated in the cycle in which the report leaves the
packet builder. A report carries the count and source of the cycle in which
it leaves the packet builder, and later events go to the next report.

The second condition keeps reports to a bounded share of what a chip sends
while its own data is backed up. With *k* classes reporting, at most *k* of
every *32 + k* packets the chip sends are error reports. When several
classes may report, the lowest class goes first. Replies still go ahead of
both. The counters keep exact totals whatever the reports show. A report of
class FAILOVER is held by neither condition. Before the first report of a
class after reset both conditions count as met.

Events of one class in the same cycle are all counted. For example, an
``adc_done`` on every channel of a 64-channel chip while none of them converts
adds 64 to LATE_DONE, and the LATE_DONE reports that follow add up to 64. The
first of such events is that of the lowest channel or port, except that a
code error goes before a disparity error in CODE and a channel goes before the
hit buffer in RUN_SATURATED.

Delta-coded stamps
------------------

A chip whose link is the bottleneck can carry two untagged hit records in
one hit packet. Each record of such a *pair packet* carries a 7-bit time
difference instead of its stamp, taken against the hit record before it, so
a backed-up chip sends up to 31 records in 16 hit packets instead of 16. A
record is never held back to wait for a partner, so at low rate every hit
packet is a single one, as without delta coding. Delta coding is on while
``MODE.delta`` (bit 8) is 1 and off after reset. With it off, every packet,
register and cycle is as described elsewhere in this document.

Pair packet
~~~~~~~~~~~

A pair packet has kind SOP_HIT, the common header and the CRC-8. Bits [9:8]
of every SOP_HIT packet give its format.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - bits
     - field
   * - [51:46]
     - channel of record A
   * - [45:38]
     - ADC code of record A
   * - [37:31]
     - delta A
   * - [30:25]
     - channel of record B
   * - [24:17]
     - ADC code of record B
   * - [16:10]
     - delta B
   * - [9:8]
     - format: 0 single hit (the layouts of `Hit packet`_ and `Hit packet
       with fine time`_), 1 pair with deltas in ticks, 2 pair with deltas in
       quarter ticks, 3 never sent

The *time* of a hit record is its stamp[23:0] when it was stamped without
fine time, and stamp[23:0] x 4 + *q* (26 bits, in quarter ticks) when it was
stamped with fine time. Delta A is the time of A minus the time of A's
reference, and delta B the time of B minus the time of A, both unsigned,
0 to 127. The format gives the unit and follows the records' own fine-time
bit, never the value of ``MODE.fine_active``. Both records of a pair and
their reference always share that bit, because a sync marker lies between
records of different formats. A tagged hit packet (SOP_TAG) is never part
of a pair, because its layout has no free field.

Hit stream and reference
~~~~~~~~~~~~~~~~~~~~~~~~

The chip's *hit stream* is the sequence of hit records (every sample of
every hit, tagged or not), drop runs, time markers and sync markers that
leave the chip, in the order they leave. The *reference* of a hit record is
the hit record just before it in the hit stream. It exists only when
nothing but trigger summaries, register replies and error reports lie
between the two, and none of these events happened in between:

* a drop run, a time marker or a sync marker,
* the chip's reset,
* a change of the chip's upstream port, by a ``ROUTE`` write or by
  failover,
* a soft link reset of the chip's upstream port.

Because a time marker leaves at every multiple of ``2^24`` and a sync marker
at every sync load, a record and its reference always lie in one ``2^24``
block of one epoch and have one format, so the difference of their 24-bit
stamps is their true time difference.

Sample index
~~~~~~~~~~~~

A pair carries no sample index. An entry whose channel equals that of its
reference and whose delta is 0 is the next sample of the reference's hit,
so its sample index is one more than the reference's (for a tagged
reference with fine time, whose index field holds *q*, the index is 1). Any
other entry is sample 0 of a new hit. A record that would be read wrongly by
this rule never goes into a pair: a sample 0 whose channel and time equal
those of its reference (an injected hit on the channel of the hit before
it, with the same time), and a record that would be read as a fifth sample,
leave in single packets, which carry their index. A record whose time is
smaller than its reference's, or whose fine-time bit differs from its
reference's, never goes into a pair either. Neither happens in the hit
stream, and the builder checks both all the same.

Pair forming
~~~~~~~~~~~~

The packet builder holds the chip's next event packet in its *event lane*
until the router takes it, and the router samples a packet only in the cycle
it takes it. With ``MODE.delta`` = 1 every event from the matcher first
passes a one-record *stage*, where the record's delta against its reference
and its pair conditions are computed. The builder works cycle by cycle as
follows.

* Offer. Replies go first, then an error report, then the lane, as without
  delta coding.
* Pair. When the lane holds a single hit packet of record A that is not
  taken in this cycle, the stage holds hit record B, and every condition
  below holds, the lane holds the pair packet (A, B) from the next cycle on
  and the stage is empty.
* Move. Otherwise, when the lane is empty at the start of the cycle, the
  stage's record moves into the lane as a single packet.
* Take. The stage takes the next event when it is empty at the start of the
  cycle or its record moves into the lane in this cycle. The value of
  ``MODE.delta`` in that cycle decides the path: with ``MODE.delta`` = 0 the
  event goes straight into the lane instead, which happens only when both
  the lane and the stage are empty at the start of the cycle.

The conditions of a pair are:

* A and B both entered the builder through the stage, that is, with
  ``MODE.delta`` = 1 in the cycle each was taken;
* A and B are untagged hit records, which leave as SOP_HIT packets (with
  fine time, samples 1 to 3 of a tagged hit are untagged records);
* A has a reference, and B's reference is A;
* delta A and delta B are each at most 127;
* neither entry breaks the sample-index rule;
* fewer than 15 pair packets have left the builder since the last single
  hit packet (tagged or not) left it, or since reset;
* the reference is not cut in this cycle (below).

A pair is never split and never extended. Otherwise A leaves as a single
packet, exactly as without delta coding. The bound of 15 pairs makes at
least one hit packet in 16 a single one, which carries a full stamp.

The reference is *cut* in every cycle in which the chip's upstream port
changes and in every cycle of a soft link reset of the upstream port. Every
hit record that is in the stage or the lane in such a cycle, or that the
builder takes in it, has no reference. A record taken in such a cycle is
still the reference of the hit record after it. A record that is only held
in the stage or the lane in such a cycle is not, so the first hit record
taken after a cut cycle in which no hit record was taken has no reference. The chip's drop runs, time markers
and sync markers cut the reference of the next hit record as they pass the
builder.

A write of ``MODE.delta`` executed in cycle *n* applies to the events that
the builder takes from cycle *n* + 1 on. No sync is needed, because single
packets and pairs decode the same way whatever the mode. A chip whose output
is held with hit records waiting therefore sends up to 31 records in 16 hit
packets: after each single packet the lane holds one record, the stage the
next, and each cycle that the router does not take the lane forms a pair.

With delta coding on, the hit records of one chip leave in the same order
as with it off, and each sample of a hit may leave single or in a pair.
Summaries count tagged hits, which are never paired, so no summary changes.
``PKT_OUT`` counts packets, so the controller counts records from the
entries it decodes.

Decoding at the controller
~~~~~~~~~~~~~~~~~~~~~~~~~~

The controller keeps, for every chip, the time, channel and sample index of
the last hit record it decoded from that chip, or no reference. A single hit
packet gives its record's full stamp and sets the reference. Its time in
quarter ticks is stamp x 4 + *q*, with *q* from bits [11:10] of an untagged
packet and from bits [13:12] of a tagged one. A pair's entry
A gets the reference's time plus delta A, in ticks or quarter ticks as the
format says, and entry B that time plus delta B. The 24-bit stamp of an entry
is its time (divided by 4 in quarter ticks, with *q* the remainder), and the
upper stamp bits come from the last time marker, as for a single packet.
Entry B becomes the reference.

The controller clears a chip's reference when it receives one of that
chip's drop runs, time markers or sync markers, when it resets the chip,
and in these cases of loss:

* A loss marker (below) from chip *R* with source port *p* clears the
  reference of every chip whose packets reach *R* through port *p*.
* When the controller clears the hold of a chip *C* after a failover, it
  clears the reference of *C* and of every chip whose packets pass through
  *C*, because a packet that started on the dead line after the old
  parent's receiver lost lock is lost without any count.
* A packet that the controller's own receiver drops (bad CRC or cut) clears
  the reference of every chip.

A pair that arrives while its chip has no reference is discarded and
counted as lost, together with its two records, and the chip's next single
hit packet sets the reference again. One loss therefore costs up to 15 hit
packets (30 records) of every chip behind the port where it happened. The
records that leave single are never lost this way.

For example, chip 3 runs without fine time and with ``MODE.delta`` = 1. It
sends a one-sample hit on channel 5 with stamp[23:0] = 012345 and code 9A as
a single packet, then a two-sample hit on channel 6 at stamp 012347 with
codes 3C and 3D as a pair. Entry A is on another channel than its reference,
so it is sample 0 of a new hit at 012345 + 2. Entry B has A's channel and
delta 0, so it is sample 1 of the same hit.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - field
     - single packet, SOP_HIT
     - pair packet, SOP_HIT
   * - [63:52] hop count, chip ID
     - 00000 0000011
     - 00000 0000011
   * - [51:46]
     - channel 000101
     - channel A 000110
   * - [45:14] or [45:17]
     - stamp 012345, code 9A
     - code A 3C, delta A 0000010, channel B 000110, code B 3D
   * - [13:8] or [16:8]
     - sample index 00, 0000 (format 00)
     - delta B 0000000, format 01
   * - CRC-8 [7:0]
     - 0011 1010
     - 1111 0011
   * - packet [63:0]
     - 00314048D166803A
     - 00318F010C7A01F3

Hit path
--------

Records and epochs
~~~~~~~~~~~~~~~~~~

Every hit, drop run and marker carries the two-bit epoch in which it was
stamped. A sync starts a new epoch (see `Timing unit`_). Records of an older
epoch are always ordered before records of a newer epoch, whatever their
stamps. Within an epoch, records are ordered by stamp, wrap-aware, and
records with equal stamps by fine time (see `Time-order merge`_).

Time-order merge
~~~~~~~~~~~~~~~~

The merge takes the oldest head of the 64 channel FIFOs. A head with stamp *s* is *releasable* once ``now - HORIZON`` is newer than
*s*, that is from tile time ``s + HORIZON + 1`` on. For a head of an older
epoch, ``now`` is that epoch's own tile time, which the merge keeps counting
as if no sync had happened, and the head is also releasable once the sync
that ended its epoch is ``HORIZON`` or more cycles old. A head that was
releasable before a sync therefore stays releasable after it.

An increase of ``HORIZON`` takes effect at once. A decrease takes effect in
the merge only after the new value has been stable for as many cycles as the
old value, because channels with a sequence in progress keep the old
deadline. A multi-sample hit leaves
as one record per sample on consecutive cycles. Within an epoch, records
leave in order of stamp, then fine time, then channel, so hits leave in
nondecreasing time at the resolution they are reported at. Drop runs,
markers and every hit stamped without fine time have fine time 0. Without
fine time, equal stamps on several channels therefore leave in ascending
channel order. A time marker
with stamp *k* x 2^24 leaves after every record older than it and before
every record with stamp *k* x 2^24 or newer, whatever their fine time. The
release rule and the low-water mark use the stamp alone. The merge delivers one record
per cycle and never stalls on the hit buffer.

The merge exports its *low-water mark*: the oldest stamp it may still
deliver, the minimum of its visible heads and ``now - HORIZON``.

Loss-free rate: the channel FIFOs and the merge lose nothing while every
channel has at most four hits within any ``HORIZON`` ticks and no two hit
records (one per sample) of the chip become releasable in the same cycle.
The buffer then loses nothing while more than four of its entries are free.
The 1,800-hit burst target is met with single-sample hits spread over 64
channels at that rate.

Hit buffer
~~~~~~~~~~

The buffer holds 2,048 records of 64 bits in two single-port banks, and up to
three more in its output stage. The matcher takes up to two records from the
output stage ahead of their decision, so while nothing is decidable a chip
holds at most 2,049 hits after the merge (2,044 in the banks, five outside).
It takes one record per cycle. Free entries
are counted in the banks only. When four or fewer entries are free, it takes no more
hits: they are dropped, counted in ``BUF_DROPS`` and folded into a pending
buffer run (first stamp, last stamp, count). Markers are always taken while
any entry is free. A pending run is written at its place in the stream once
``RUN_ROOM`` entries are free, or just before a marker, which closes it so
that a run never spans a marker. While a run is pending, every arriving hit joins it.

A hit is taken or dropped whole, decided at its first sample.
``BUF_DROPS`` counts dropped records (a hit, a channel drop run or a marker
counts one), and a run's count counts hits. A channel drop run that arrives at
a full buffer joins the pending run with its count and last stamp. A
channel run is taken or dropped like a hit, and one that is dropped with no
run pending opens the buffer run with its own first stamp, last stamp and
count. It adds one to ``BUF_DROPS`` and one ``BUFFER_DROP`` event, like a
hit, because its hits are already counted in ``CH_DROPS``, so a run of four
hits that joins a pending run raises the run's count by 4 and ``BUF_DROPS``
by 1. A buffer run saturates as a channel run does, also when a channel run that
joins it takes its count past 1023, and raises one ``RUN_SATURATED`` event
with source 63. A marker
that arrives with a run pending and one entry free takes the entry, and the
run is discarded with a ``RUN_SATURATED`` error. A marker that finds no entry
free is dropped and counted in ``BUF_DROPS``. The four reserved entries
cover two marker and run pairs in one overflow.

A dropped marker raises one ``BUFFER_DROP`` event, like a dropped hit, and
a discarded run raises one ``RUN_SATURATED`` event with source 63. The hits
of a discarded run stay counted in ``BUF_DROPS``. A marker dropped while a
run is pending leaves the run pending, so the hits after the marker keep
joining it until it is written. For example, with no entry free, a run of
30 hits, a dropped time marker and 50 more hits become one run of 80 hits.
A run pending when a sync marker is dropped is followed by records of a later
epoch, so the first record that joins it after the drop saturates its span,
however many sync markers were dropped.

The buffer keeps the *place* of every sync marker it drops, because the
matcher must count that marker as passed there (see `Epochs and sync`_). The
place is right after the pending run if a run is pending when the marker is
dropped, and otherwise right after the last record written. The record at a
place, the run or that last record, is handed to the matcher with the number
of sync markers dropped at that place, modulo 16, and the sum of their Δs,
modulo ``2^32``. A run that is discarded takes its place with it, so its
markers belong to the place right after the last record written before the
run. For example, with no entry free and a run pending, two sync markers with
Δ = 0x800 and 0x1000 that are dropped both belong to the place after that run,
and the run reaches the matcher with a count of 2 and a sum of 0x1800.

The buffer keeps up to four places at once. A sync marker dropped while four
places are kept, and whose place is not the newest, is counted at the newest
place, so the matcher counts it some records ahead of where it stood. No sync
marker is dropped without a place, and no place is counted twice.

Readout modes
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - mode
     - what leaves the chip
   * - streaming
     - every hit untagged, every drop run, time and sync markers. TRIG
       groups are forwarded but produce nothing here.
   * - triggered
     - every hit inside the window of an accepted trigger, tagged, trigger
       summaries, time and sync markers. Drop runs are counted in summaries
       and not sent.
   * - combined
     - every hit, tagged if it matches an accepted trigger and untagged
       otherwise, every drop run, trigger summaries, time and sync markers.

With fine time, a tagged hit has only its first packet tagged (see `Hit
packet with fine time`_).

Triggers
~~~~~~~~

A TRIG group carries a 7-bit trigger ID and an age. The chip takes the
first copy of a trigger ID from any port of its failover mask (see
`Timing unit`_ for its time *T*). Let *last* be the last ID taken. An ID
*n* with ``(n - last) mod 128`` in 1 to 63 is new, and the
``(n - last) mod 128 - 1`` IDs in between are *missed*: each gets a summary
with the missed flag and zero counts. Any other ID is a duplicate and is
ignored. After reset, the first TRIG is new with nothing missed.

A new trigger is accepted when its age at arrival is at most ``LATENCY``
(L) and its table slot, ID mod 8, is free. A trigger whose age exceeds L gets a summary flagged late, one whose slot
is busy a summary flagged busy (a late trigger whose slot is also busy is
flagged late only). Such
a trigger matches nothing. An age of exactly L is accepted.

Window matching
~~~~~~~~~~~~~~~

A hit with stamp *s* matches an accepted trigger *T* when
``T - PRE <= s <= T + POST``, compared wrap-aware. Let
``D = now - L - PRE - G`` with ``G`` = 256 cycles, the fixed latency from a
TRIG's K-character arrival to its table entry. A record is *decidable* when
its stamp is older than *D*. The matcher decides records one per cycle in
buffer order.

A hit that matches leaves tagged with the lowest matching trigger ID,
counted mod 128 from the ID of the oldest accepted trigger whose
``T + POST`` is not older than the hit, with the multi-match
flag set when more than one trigger matched. It counts only in that
trigger's summary. Matching, decidability and retirement use the stamp
alone, never the fine time. A drop run is decided once its last stamp is decidable,
and its count is added to the drop count of every accepted trigger whose
window overlaps the span [first, last].

The *decided time* is the oldest of *D*, the stamp of the oldest record not
yet decided (in the buffer or its pending run) and the merge's low-water
mark. A trigger retires, and its summary leaves, once the decided time is newer
than ``T + POST``. The hit count of a summary counts hits, not sample packets,
so a four-sample hit counts once. Its summary therefore leaves after every hit it
counts. A quiet chip retires triggers on time, and a stalled one never
retires a trigger before its hits are decided. Markers always pass the
matcher in order.

If the output is held (XOFF), the matcher stops reading once its output
queue (four packets) is full, retirement stops
and later triggers may find their slot busy. This is the intended overload
behaviour. Late, busy and missed summaries wait as one flag per trigger ID
(none, late, busy or missed), so a held output loses none of them before
their IDs come round again. Every new trigger writes the flags of the IDs
from the one after the last ID taken up to its own. The IDs in between
become missed, and its own ID becomes late, busy or, if the trigger is
accepted, none. Waiting summaries are passed to the matcher's output queue
(four packets) at most one per cycle, in ring order of ID starting after the
last ID taken, which is the order in which they arose.

A flag that still waits when its ID comes round again (128 IDs later) is
overwritten by that write, so the newer summary takes its place and an
accepted trigger clears it. The older summary is lost, because the
controller could not tell the two apart, and the counters count both. For
example, if ID 5 waits as busy and the IDs advance by 128 to a new trigger 5
that is accepted, the busy summary is never sent.

In streaming mode a new trigger gets no table entry and no summary. It
updates the last ID taken and writes none into the flags of its IDs, so only
a summary whose ID has come round is cleared. Triggers already in the table
still retire and waiting summaries still leave. The matcher neither decides
nor retires in the 8 cycles after a sync load.

Epochs and sync
~~~~~~~~~~~~~~~

At a sync the tile time jumps by Δ and a new epoch starts. Trigger times in
the table are moved by Δ at the load edge. The matcher moves the stamp of
every record it reads into the current time base by adding the Δ of every
sync loaded after the record's epoch began. It keeps that sum as a running
total: the Δ of each load is added, and the Δ of each sync marker is taken
off when the marker passes the matcher. A sync marker passes when the matcher
reads it. A sync marker that the full hit buffer dropped passes right after
the matcher reads the record at the marker's place, whose Δ sum is taken off
then (see `Hit buffer`_). So any number of syncs can wait behind the output,
for example the syncs loaded while a 1,800-hit burst leaves at one packet per
360 cycles, and no record is decided stale for it. A dropped sync marker holds
no summary back, and triggers after its load retire on time.

The matcher also keeps the epoch of the last sync marker that passed, with
dropped markers counted at their place (epoch 0 after reset). A hit or drop
run whose epoch differs from it is decided as matching no trigger and raises
``STALE_EPOCH`` (in triggered and combined modes). It then counts once in
``STALE`` and in no summary, and in combined readout it is still sent. This
happens only to records that lie before a sync marker the hit buffer counted
at an earlier place, with one to three such markers after them (see `Hit
buffer`_). With four such markers the epochs agree again, and the record is
compared in a time base that lacks the Δs of those four markers.

Burst capacity
~~~~~~~~~~~~~~

A chip in triggered mode takes a burst of 1,800 hits without loss when the
burst has this shape. Every hit has one sample. The hits go to the 64
channels in turn, one hit per cycle, which gives every channel one hit every
64 cycles. The whole burst lies inside the window of one accepted trigger.
With the reset values of ``PRE`` (64) and ``HORIZON`` (256), the trigger time
*T* is 64 cycles after the first hit, and ``POST`` = 1,735 puts the last hit
on ``T + POST``.

The shape follows from the figures above. At the reset values a channel is
busy for at most 3 + ``CONV_TIMEOUT`` + 1 + ``HOLDOFF`` = 56 cycles after its
edge, so it is idle again before its next hit. It never has more than four
hits within ``HORIZON`` ticks, and the chip delivers one record per cycle,
which is what the loss-free rate of the merge allows. Every hit of the burst
is tagged and leaves at one packet per 360 cycles, 648,000 cycles for the
whole burst, so the hit buffer must hold the burst at once. It can, because
the buffer takes hits until 2,044 entries are used. The trigger's summary
then counts 1,800 hits and no drops.

Timing unit
-----------

Tile time and residence counter
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The tile time counts every cycle and is loaded only by a sync. The residence
counter is a free-running 16-bit counter that nothing loads. Arrival and
commit edges, turnarounds, round trips and residence times are all taken
from it.

Probes and link delay
~~~~~~~~~~~~~~~~~~~~~

A probe on port *p* is sent when ``ACTION.probe`` has bit *p* set, or on
every port of ``ROUTE.failover`` when a PROBE_ALL is accepted. The far end
answers every PROBE with a PROBE_REPLY carrying its turnaround and the low
seven bits of its own receiver's drift counter latched at the PROBE's
arrival edge. The prober takes:

* ``rtt`` = reply arrival edge - probe commit edge,
* ``ta`` = the turnaround field bits [14:0] (a turnaround is always below
  ``2^15``),
* ``fs`` = turnaround field bit 15, set when the far end's port was stale at
  the PROBE's arrival edge,
* ``far`` = the drift field, sign-extended from 7 bits,
* ``own`` = its own drift counter on port *p* at the reply's arrival edge,
* ``sum = rtt - ta - far - own``, 16 bits,
* ``delay = sum >> 1`` (arithmetic), with ``DELAY.asym`` set when sum is odd.

The *effective delay* of the port at any edge is ``delay`` plus the port's
drift counter at that edge. A picker move on either end after the probe is
then followed exactly, and so is a move between a probe and a sync. This
needs both drift counters to count from a moment when the two directions of
the link had equal delay. After the chip reset that moment is the reset.

A receiver that loses lock does not count the placement it settles on when
it locks again, and a soft link reset clears its counter, so the common
starting point is lost. The port is then *stale* (``DELAY.stale``). It
becomes stale when the port goes down, that is at a loss of lock or at the
start of a soft link reset of this end, and stays stale through the relock
until a PROBE_REPLY is taken on it. The chip reset leaves every port not
stale. A stale port answers a PROBE as usual, with bit 15 of the turnaround
set.

One probe from each stale end restores exact alignment. The reply is used as
follows.

.. list-table::
   :header-rows: 1
   :widths: 22 22 56

   * - own port
     - far end (``fs``)
     - result
   * - not stale
     - not stale
     - ``delay`` from ``sum`` as above
   * - stale
     - not stale
     - the own drift counter is set to ``far`` at the reply's arrival edge,
       and ``delay = (rtt - ta - 2 far) >> 1``
   * - stale, or no delay yet
     - stale
     - ``delay = (rtt - ta - 2 own) >> 1``, the drift counter is kept
   * - not stale, with a delay
     - stale
     - ``DELAY`` is kept

In the second and third rows ``asym`` is bit 0 of ``rtt - ta``, and the
result is exact when the two directions have equal delay at the probe. In
every row the port is not stale afterwards and the probe is complete. For
example, let a link of delay 6 each way have both drift counters at 1 and
``DELAY`` 5. The near receiver loses lock, and the line grows by 2 both ways
while it is unlocked. The far picker follows to 3, and the near receiver
locks again with its counter still at 1. Its effective delay reads 6, while
the line is 8. A probe from the near end gives ``rtt - ta`` = 16, sets its
counter to 3 and ``DELAY`` to 5, so the effective delay is 8 again and both
counters count from the same moment.

Only the end whose port was stale needs to probe. The other end's delay is
still exact, and its probes leave it alone while the far end is stale.

A probe is outstanding for 4,096 cycles from its commit or until its reply
arrives, and a reply is taken only while its probe is outstanding. A new
probe request on a port waits while that port has a probe outstanding.
Requests to a port that is unlocked or in reset are dropped.

A PROBE_ALL is accepted on any port of the failover mask, unless another was
accepted in the last 4,096 cycles. An accepted PROBE_ALL probes every port
of the failover mask and is passed on, as a PROBE_ALL, on every port of
``COMMAND_MASK``.

Sync
~~~~

The controller sends SYNC with correction 0 and a sequence number. A chip
accepts a SYNC with a good field on any port of its failover mask, unless
its sequence number is one of the last 64 taken (the rule of trigger IDs,
without missed reports). At the arrival edge *a* of the K-character, the
*age* is ``correction + effective delay of that port at a``. The tile time is loaded 3 cycles after the field check completes, at an
edge *e* with ``t(e) = age + (e - a)`` and ``e - a`` read from the residence
counter. The ages are clamped to ``0 .. FFFF`` before the load.
The load adds ``SYNC_BASE`` to this value (32 bits, wrapping), so
``t(e) = SYNC_BASE + age + (e - a)``. Every chip therefore holds the same
tile time in the same cycle, which is ``SYNC_BASE`` plus the controller's
count of cycles since the commit edge of its SYNC. The controller sets
``SYNC_BASE`` to the same value on every chip, with a broadcast write whose
replies it has all received before it sends the SYNC, and so can start the
tile time of a run at any value (for example, on the time of a detector-wide
clock, or just before a counter wrap in a test). A ``SYNC_BASE`` write does
not move the tile time by itself. The load at edge *e* uses the value the
register holds in cycle *e* - 3, so a write executed in cycle *n* takes effect
at the first sync load from edge *n* + 4 on. The correction forwarded with the
SYNC does not include ``SYNC_BASE``.

Of copies whose field checks complete in the same cycle, the
lowest-numbered port's is taken. The accepted SYNC is forwarded on every port of ``COMMAND_MASK`` with
correction ``age + (commit edge - a)`` computed by the transmitter. The jump
Δ = (loaded value) - (value the counter would have had), the epoch advances
by one, and the sync marker carries Δ and the sequence number. The loaded
time counts as the new epoch from edge *e*. The load also puts the value of
``MODE.fine`` into force for the new epoch (see `Fine-time mode`_).

Trigger time
~~~~~~~~~~~~

The controller sends TRIG with the age equal to its own latency from the
trigger moment to the commit edge. A chip computes the age at arrival as
``field + effective delay`` (16 bits, saturating) and the trigger time
``T = t(a) - age``. The first copy of every new trigger ID, whether accepted,
late or busy, is forwarded on every port of ``COMMAND_MASK`` with age
``age + (commit edge - a)``, saturating. The trigger enters the matcher 3
cycles after its field check, so G = 256 cycles covers the 200 cycles of the
group, the receiver pipeline and these 3 cycles.

If two ports report copies with different new IDs in the same cycle, only
the lower port's is taken. The other ID is taken when a later copy arrives,
or is reported as missed.

Router
------

Queues
~~~~~~

Each port has an eight-packet data FIFO for packets bound upstream and a
four-packet command queue for commands bound to this chip or downstream.
Packets with a bad CRC are dropped and counted (``CRC_ERR``). A
start-of-packet on the current upstream port reserves a command queue slot,
and on any other port a data FIFO slot. When the packet is complete the
reservation is released and the packet is stored by its content: a command
(subtype 6) goes to the command queue if the port is enabled for commands
(``CMD_ENABLE``) and is dropped otherwise, and any other packet goes to the data FIFO, except on the upstream port,
where it is dropped. These drops are not counted. If the queue was full at the start-of-packet, nothing is
reserved and the packet overflows at its end unless room has appeared. A packet arriving at a full queue
is dropped and counted (``FIFO_OVERFLOW``); flow control prevents this in
normal operation.

Upstream and downstream
~~~~~~~~~~~~~~~~~~~~~~~

The upstream port is chosen when ``ROUTE`` is written with a non-zero
failover mask: the lowest-numbered port of the mask that is locked, or if
none is locked, the lowest-numbered port of the mask. It then changes only
by another ``ROUTE`` write or by failover, never back on its own. A change
takes effect at a packet boundary: a packet on the line finishes on the old
port and the next one goes to the new port. A packet is on the line from the
moment its transmitter chooses its start-of-packet. Until then it stays in
the router and goes to whichever port is upstream at that moment, ahead of
every later packet of its source. This holds for a packet waiting for the
far end's XON, behind a K-group or behind another character. When the upstream port changes,
its ``CMD_ENABLE`` bit moves with it: if the old port's bit was set it is
cleared and the new port's bit is set. Software enables commands on the
current upstream port only. How the controller then keeps every command to
one execution across a route change is given in `Hold and ordered route
change`_.

The downstream ports are those of ``COMMAND_MASK``.

Before any upstream port is selected, a chip accepts commands for its chip
ID, the default ID 126 or the broadcast ID on any port enabled for commands
and sends each reply on the port the command came in on. Any other local
packet is discarded while no upstream port is selected. The first selection
does not move the ``CMD_ENABLE`` bits.

Command handling
~~~~~~~~~~~~~~~~

A command whose chip ID is this chip's ID or 127 is executed. A command for another chip, and every broadcast, is forwarded on every
downstream port except the one it came in on.
Commands are taken from the ports' command queues one at a time, in
round-robin order over the ports. Configuration takes a command every 4 cycles. A command taken in cycle *n*
is executed in cycle *n* + 2: a write changes its register at the end of that
cycle, and a read samples its register there. The reply can leave
configuration from cycle *n* + 4, and the action pulses of ``ACTION`` and
``ROUTE`` start in that cycle too. A command that follows a write is
matched and forwarded with the written ``CHIP_ID``, ``COMMAND_MASK`` and
``HOP_LIMIT``, and the flush markers and ``FAILOVER`` reports that the
router builds carry a new ``CHIP_ID`` from cycle *n* + 4. The reply to a
``CHIP_ID`` write carries the new ID. A forwarded
command leaves the queue once every downstream transmitter has taken it.

Weighted round-robin
~~~~~~~~~~~~~~~~~~~~

Upstream-bound packets come from the local packet builder and from the data
FIFO of every other port, so packets left in a former downstream port's FIFO
still leave. The arbiter serves them in rounds. In each
round the local source may send one packet and downstream port *p* up to
``WEIGHT[p]`` packets, in port order, and an input with nothing to send is
skipped. The next packet is chosen while the current one is on the line, so
the upstream transmitter does not idle while any input has a packet and the
far end is XON. Packets from one source keep their order. The order between
sources is free within these rules.

Hop count
~~~~~~~~~

Every forwarded packet gets hop count + 1 and a recomputed CRC. A packet whose new count would exceed ``HOP_LIMIT`` is dropped and counted
(``HOP_KILL`` of the port it arrived on). For a command, only the forwarded
copies are dropped, and the command is still executed if it is for this
chip. Routes of up to 31 hops work with the reset value.

Loss markers
~~~~~~~~~~~~

A pair decoded against a lost record would get a wrong time, and an error
report cannot say which pairs followed a loss, because it does not travel in
order with the data. So while ``MODE.delta`` = 1, a port other than the
current upstream port writes a *loss marker* into its data FIFO wherever it
loses a packet bound upstream. Every later packet from that line passes
through the same FIFO and every FIFO above it, so the marker reaches the
controller between the packets before and after the loss, for every chip
behind the port.

A loss marker is an error report (subtype 5) of this chip, with hop count 0,
bit [22] set (*in-stream*), its class the cause, its source the port and its
count the losses it stands for, saturating at FFFF. The losses are:

.. list-table::
   :header-rows: 1
   :widths: 56 24 20

   * - loss
     - class
     - slot
   * - a packet with a bad CRC
     - PACKET_CRC (4)
     - its own
   * - a packet cut by a start-of-packet, an idle, a code error or the
       loss of lock
     - PACKET_ABORT (14)
     - its own
   * - a packet whose hop count would exceed ``HOP_LIMIT``
     - HOP_KILL (7)
     - its own
   * - a packet bound upstream that arrives at a full data FIFO
     - FIFO_OVERFLOW (10)
     - none
   * - a start-of-packet lost on the line, seen as a data character
       outside a packet (below)
     - CODE (6)
     - none
   * - the port's receiver losing lock
     - LOCK_LOST (8)
     - none
   * - a soft link reset of the port
     - LOCK_LOST (8)
     - none

A packet's *own slot* is the data FIFO slot that its start-of-packet
reserved (see `Queues`_), if the FIFO had room then. A loss is written as
follows:

* A loss that happens while the last entry written into the data FIFO is a
  loss marker still in the FIFO and not read in this cycle only adds its
  count to that marker. Its own slot, if any, is released as usual.
* Otherwise a loss with its own slot writes a new marker into that slot in
  the cycle of the loss.
* Otherwise the loss is held as *pending* at the port, and further losses
  add to its count. A pending loss is written as a marker, with the class of
  its first loss, in the first cycle that starts with a free data FIFO slot
  (neither stored nor reserved), ahead of a reservation made in that cycle.
  A loss with its own slot that happens while a loss is pending writes one
  marker into that slot with both counts and the pending class.
* A packet without a reservation that ends in the cycle in which a pending
  loss is written counts as arriving at a full FIFO (and in
  ``FIFO_OVERFLOW``), and its loss adds to the marker written in that cycle.
* Losses of one port in one cycle go into one marker, whose class is that of
  any one of them.
* A loss without its own slot is written at the earliest in the cycle after
  it, and after a packet that is stored into its own reservation in the same
  cycle. A receiver loses lock in the first cycle in which it is not
  locked.
* While a port is the upstream port it records no loss, and a loss pending
  there is discarded, as with ``MODE.delta`` = 0. A soft link reset that
  starts then, or while ``MODE.delta`` = 0, records nothing.
* A marker carries the ``CHIP_ID`` in force in the cycle it is written or
  last counted into.

A marker therefore never overflows a FIFO and never changes its place in the
stream, and the XOFF budget holds as long as a receiver takes longer to lock
again than one round trip of the link. Markers are not rate-limited, do not pass
the error-report limiter and are not counted in their class's reports. The
port's counters (``CRC_ERR``, ``ABORT``, ``FIFO_OVERFLOW`` and the rest)
count every event as without delta coding. Markers take data FIFO slots, so
they count in ``FIFO_LEVEL`` and toward XOFF, and they leave upstream like any other packet
of the port, counted in ``PKT_OUT`` of the upstream port.

A start-of-packet can be corrupted into a data character, into a code error
or into another K-character, and then its packet's data characters arrive
while no packet is open. The receiver counts one lost start-of-packet for the
first data character that arrives while no packet is open, and for no
further one until a start-of-packet, an idle or another K-character has been
decoded or a packet has ended complete. The characters left of a packet that
was cut are not counted again.

Commands are not bound upstream, so a command that is dropped (hop kill,
``CMD_ENABLE``, a full command queue) writes no marker. A loss of lock that
cuts an open packet counts two losses, the lock and the packet, in one
marker of class LOCK_LOST.

A loss of lock writes a marker even when no packet was open, because packets
that start while the port is unlocked are never seen. The marker is written
before any packet that the port stores after it relocks, so the controller
discards what follows it. A soft link reset of a port counts, as its losses,
the port's ``FIFO_LEVEL`` in the cycle before the reset starts, which may be
0, and its marker is written in the first cycle after the reset. Losses and
lock losses during the reset itself are not counted, because the reset
marker follows all of them. A soft link reset also discards a loss pending
at the port and every marker in its FIFO.

While ``MODE.delta`` = 0 no loss is recorded, a loss pending at a port is
discarded, and the router behaves as without delta coding. A marker already
in a FIFO leaves as usual. A marker lost further up is replaced by a marker
of the port where it was lost, which covers every chip behind that port.

For example, chip 9 receives a packet with a bad CRC on port 2, which is
not its upstream port, with ``MODE.delta`` = 1. The packet's own slot gets
the marker 009A810000C00077 (kind SOP_CTRL, class 4, source 2, count 1, bit
[22] set, CRC-8 77). If the packet after it on port 2 is also lost before the
marker has been read, the marker's count becomes 2.

Hold and ordered route change
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Writing ``ROUTE.hold`` = 1 makes the chip stop sending upstream after the
reply to that write, which is its last packet on the current upstream port.
A packet that had already started on the line also finishes on the old port.
The chip keeps taking packets into its FIFOs, under flow control, and keeps
taking commands. The controller then knows that every earlier packet through
the chip has arrived. It writes ``ROUTE`` with the new failover mask and
``hold`` = 0 in one write, and the reply to that write is the first packet on
the new upstream port.

A command is *held* when the chip takes it while ``ROUTE.hold`` is 1 or
``STATUS.hold`` is 1, up to and including the *releasing write*, the held
``ROUTE`` write with ``hold`` = 0. Commands after the releasing write are not
held. Held commands are handled in order as follows.

* The releasing write is always taken and executed. Its reply leaves after
  every reply of a command taken before the hold began and before every reply
  of a held command.
* Any other held command is executed if fewer than four replies of held
  commands are waiting in the chip, and its reply waits until the reply of
  the releasing write has left. Replies of an earlier hold that have not left
  yet count among the four.
* Otherwise it is refused: it is not executed, gets no reply and is counted
  in ``HOLD_REFUSED``. A refused write changes nothing and starts no action.
* A held ``ROUTE`` write with ``hold`` = 1 does not mark its reply, so it
  does not start a new hold when its reply leaves.

The chip never stops taking commands while it is held, so the controller
cannot wedge it with commands. For example, after a hold write the
controller sends seven reads and then the releasing write. The first four
reads are executed, the other three are refused, and the new port carries
the release reply, then the four read replies. ``HOLD_REFUSED`` then reads 3
more than before. If a failover puts the chip into hold again before the
reply of a releasing write has left the configuration unit, a later
releasing write replaces that reply, which is then never sent.

The controller's procedure for an ordered route change of chip *C* from its
old parent *O* to a new parent *P*:

#. If *P* is in *C*'s subtree, for example *C*'s old child, first move *P*
   out of it by this same procedure. Hold on *C* must not be set before,
   because the hold reply of a chip below *C* would then wait in *C* for
   ever.
#. Make sure that no chip's failover mask holds the port of its own child.
   In particular, write *P*'s ``ROUTE`` with a mask without the port toward
   *C* (and hold 0, which keeps *P*'s upstream port). Otherwise a later
   failover could make a loop. *P*'s ``COMMAND_MASK`` must not hold the port
   toward *C* either.
#. Set hold on *C* and wait for the reply. A hold write carries the current
   failover mask and does not move the chip. Held commands may follow.
#. Write *C*'s ``ROUTE`` with the new mask and hold 0 (the releasing write)
   and wait for its reply.
#. Write *O*'s ``COMMAND_MASK`` without the port toward *C* and wait for its
   reply.
#. Write *P*'s ``COMMAND_MASK`` with the port toward *C* added and wait for
   its reply.

From the releasing write until the reply of step 6 the controller sends no
command that *C* or a chip below it is to execute, broadcasts included.
Such a command would reach *C* on a port that no longer takes commands, or
not at all, and would be lost.

Every command is executed at most once by every chip, across route changes
and failovers too. A chip forwards only the copies it takes, each once on
every downstream port, so a chip can get two copies of one command only from
two neighbours. The controller therefore keeps one rule: for every command,
at most one neighbour of a chip forwards it to that chip. It moves the
forwarding from one neighbour to another only by removing the port from the
first one's ``COMMAND_MASK``, waiting for the reply, and only then adding it
to the second one's. Commands from the controller reach a chip in the order
they were sent, so a command sent before the removal reaches the second
neighbour before the addition and is not forwarded to *C* by it, and a
command sent after the addition reaches the first neighbour after the
removal. Because the removal comes first, a command sent by mistake between
the two writes is lost rather than executed twice. In the procedure above
this gives:

* The hold write, the held commands and the releasing write are sent while
  only *O* forwards to *C*. Each reaches *C* at most once, through *O*.
* Commands sent between the releasing write and the reply of step 6 reach
  *C* through *O* on a port that no longer takes commands, or not at all.
* Every command sent after the reply of step 6 reaches *C* only through
  *P*, after the releasing write has been executed, and *C* takes it on its
  new port.

The wait for the release reply in step 4 keeps later commands from being
lost, because *C* then takes commands on its new port before *P* forwards
any. It is not needed for one execution. The same order applies to a ``ROUTE`` write without hold that
moves a chip. Every other ``ROUTE`` write must leave the upstream port where
it is, so the lowest locked port of its mask must be the current upstream
port.

For example, let *O* be on *C*'s port 0 and *P* on its port 3. If *P*'s
``COMMAND_MASK`` were opened toward *C* before the releasing write, *P*
would forward a copy of that write too. A copy that arrives after the one
through *O* has moved ``CMD_ENABLE`` to port 3 is executed a second time,
and a held ``ACTION`` write whose copy through *P* comes that late probes or
clears counters a second time.

SYNC and TRIG are not commands. A chip takes them on any port of its
failover mask and ignores a repeated sequence number or trigger ID, so a
route change cannot make them act twice. From the releasing write until the
reply of step 6, *C* and its subtree can miss them. The controller sends no
SYNC then, and a TRIG sent then can be reported as missed by every chip of
the subtree.

Packets that the chip forwards from its children may still leave before the
hold reply. The hold stops only the chip's own upstream port.

Failover
~~~~~~~~

When the upstream receiver loses lock, or its port enters a soft link
reset, after it had been locked, the chip moves to the next locked
port of the failover mask in ascending order (wrapping), enters hold at once
and sends an error report of class FAILOVER on the new port, which passes the
hold. If no other port of the mask is locked, the chip enters hold at once
and waits until a port of the mask locks, its own upstream port included,
which it takes last in the order. It then fails over to that port as above,
so a chip whose only link comes back sends its flush marker and its FAILOVER
report on that same port. It also sends a flush marker as its last packet on the old port,
where the transmitter still works. The flush marker and the FAILOVER report take different paths and can
arrive in either order. The controller clears hold once it has seen both,
or once it has the report and has read the old parent's ``FIFO_LEVEL`` for
this port as zero. A marker whose old and new ports are the same clears hold
by itself, because the chip came back on its only line and the marker
follows every earlier packet there. Its report can be lost: the chip takes
the parent's XON state from before the loss of lock until the parent's next
flow-control state, so with the parent's data FIFO at 7 the marker takes the
last slot and the report is dropped and counted in the parent's
``FIFO_OVERFLOW``. The second way is safe because a start-of-packet on the
old line is decoded within 65 cycles of its commit, while the report needs at
least 360 cycles for its first hop. The marker starts only at the far end's
XON, like any other packet. After a failover by loss of lock the
far-end state of the old port is XON (see `Flow control`_), so the marker
starts as soon as the old line is free, whatever state the parent sent last.
If the parent's data FIFO for this port was at its XOFF level, the marker
normally takes a slot above it (see `Flow control`_ for when it finds
none). A flush marker
that has not started when a ``ROUTE`` write clears hold is dropped, and the
controller discards a late flush marker of a failover whose hold it has
already cleared (its port fields identify it).

A failover during hold is handled in the same way. Every failover queues a
flush marker on the port it leaves, naming that port as old and the port it
moves to as new, and each port holds one marker. Back-to-back failovers
therefore leave one marker on every port the chip has left, and the markers
form a chain from the old parent's port to the newest port. If the chip
leaves a port again before that port's marker has started, the new marker
replaces the waiting one, because it follows everything the waiting one would
have followed. There is one FAILOVER report. A failover before it has left
moves it to the newest port and adds one to its count. For example, with mask
{0, 1, 2}, losing lock on port 0 and then on port 1 before anything has left
gives the marker (old 0, new 1) on port 0, the marker (old 1, new 2) on port 1
and one report with count 2 on port 2. The controller follows the chain from
the old parent's port. For every port on it, it waits for that port's marker
or reads the parent on that port with ``FIFO_LEVEL`` zero, and then clears
hold.

Only a packet that had started on the old line can be lost with a dead link.
It is not recovered. The old parent counts it in ``ABORT`` of its port toward
the chip, because a dead line cuts it with code errors or loss of lock and a
soft link reset of the chip's port cuts it as well. A packet that starts
after the parent's receiver has already lost lock never reaches the parent,
so no ``ABORT`` counts it. The chip's ``PKT_OUT`` of the old port still
counts it, and the loss on the old line is counted as in `One-way link
cut`_, from counters read after the reply to the write that clears hold.

After a failover, ``CMD_ENABLE`` has already moved to the new port, and the
chip takes no command until the new parent forwards to it. The controller
removes the port toward the chip from the old parent's ``COMMAND_MASK``,
adds it to the new parent's, waiting for each reply, and then sends the
releasing write. That write carries a mask whose lowest locked port is the
current upstream port, so it does not move the chip again. The old parent
stops forwarding to the chip before the new one starts, so every command is
still executed at most once, even if the chip fails over again meanwhile
(see `Hold and ordered route change`_). The chip can be moved back later by
the ordered procedure.

After a failover, a local packet that the router had already taken may leave
on the new port before the reply to the releasing write, so the controller
must not rely on reply-first after a failover. An upstream packet is bound to
a port only when it starts on the line. A
packet that waits (for XON, or behind a started K-group) when the upstream
port changes goes to the new port.

One-way link cut
~~~~~~~~~~~~~~~~

Failover starts from the chip's own receiver. When only the line from a chip
*C* to its parent *P* dies, *C*'s receiver stays locked, so *C* keeps its
upstream port and sends its own packets and those of its subtree into the
dead line. *P*'s receiver on that port loses lock, counts it in
``LOCK_LOSS`` and raises class ``LOCK_LOST`` with that port as the source.
The report leaves on *P*'s own upstream port, paced as in `Error classes`_.
A packet on the line at the cut is cut and counted in *P*'s ``ABORT``, and
the packets after it never reach *P*. The line from *P* to *C* still works
and *P* keeps forwarding commands on it, so *C* still executes commands, but
its replies go into the dead line.

A ``LOCK_LOST`` report of *P* naming the port of its child *C*, with no
``FAILOVER`` report of *C*, is a one-way cut. The controller recovers as
follows.

#. Write *C*'s ``ROUTE`` with its current failover mask and ``hold`` = 1,
   and do not wait for the reply. The reply is *C*'s last packet on the dead
   line, and from then on *C* keeps its packets and those of its subtree
   instead of losing them.
#. Read *P*'s ``FIFO_LEVEL`` of that port until the data FIFO reads 0. As in
   `Failover`_, every packet that *P* took from *C* is then ahead of
   anything *C* sends on its new route.
#. Write *C*'s ``ROUTE`` with a failover mask without the dead port and
   ``hold`` = 0, after making sure that the new parent's failover mask does
   not hold its port toward *C* (see `Hold and ordered route change`_). This
   releasing write still travels through *P*, and its reply is the first
   packet of *C* on the new upstream port.
#. After that reply, add the port toward *C* to the new parent's
   ``COMMAND_MASK`` and remove it from *P*'s.

Step 2 also gives *C* time to send the hold reply before the releasing write
arrives. A releasing write that finds the hold reply still waiting sends it
on the new port, ahead of its own reply. The ordered route change does not
fit here, because it waits for the hold reply, which never arrives. The hold
is still worth setting, since without it *C* would keep losing packets until
the releasing write, which must wait for step 2. If the releasing write of
step 3 gets no reply, the line toward *C* is dead too, and *C*'s
``FAILOVER`` report starts the procedure of `Failover`_ instead.

The recovery needs *P* to send *C* the two writes. *P*'s far-end state
toward *C* returns to XON when *P*'s receiver loses lock (see `Flow
control`_), so *P* keeps forwarding commands to *C*, even if *C* had sent
XOFF because commands had piled up in its command queue. From the cut until
*P* loses lock, *P* keeps the state it had and can hold commands back.
On a dead line that takes ``LOCK_CFG.errors`` characters.

The cost is that *C*'s command queue of its old upstream port is no longer
protected by flow control. Commands pile up there only while its head waits
for a downstream transmitter of *C*, for example behind a downstream port in
a test mode, which ends by itself after ``PORT_TEST_TIME``. The queue holds
four commands. A command that arrives when it is full is dropped and counted
in *C*'s ``FIFO_OVERFLOW`` of that port, and the command gets no reply. *C*
also raises class ``FIFO_OVERFLOW``, whose report leaves on *C*'s upstream
port, so a report raised before step 3 is lost on the dead line and only the
counter keeps the total.

So if the releasing write of step 3 gets no reply while no ``FAILOVER``
report of *C* arrives, the controller sends it again once it has waited
longer than any command can wait in *C*'s queue (for a downstream port in a
test mode, ``PORT_TEST_TIME`` plus one command time per command ahead of it).
If the first one was executed, the second finds ``CMD_ENABLE`` moved to the
new port and is dropped, or, if it was already in the queue, it writes the
same mask again and replies on the new port. The one exception is a
failover of *C* between the two executions, whose hold the second write
then releases early. A lost hold write costs only the packets *C* sends into
the dead line until the releasing write, and they are counted as below.

The hold write is never sent again. Its reply is lost on the dead line in
any case, and a second one would hold *C* again with the old mask and could
move it back onto the dead port, whose receiver is still locked.

After step 4 the controller reads *C*'s ``FIFO_OVERFLOW`` of the old
upstream port. The rise since the cut is the number of commands dropped at
the full queue, but not which ones. Every command that *P* forwarded to *C*
after the cut lost its reply, whether it was executed or dropped, and so did
the replies of the chips below *C*. The controller sends again only those
commands that may be executed twice (reads and register writes), never an
``ACTION`` write. For example, with three commands for the chips
below *C* waiting in the queue behind a port in PRBS mode at the cut, the
hold write takes the fourth slot, the releasing write is dropped and
``FIFO_OVERFLOW`` rises by 1. When the test mode has ended and the queue has
drained, the second releasing write is executed and its reply arrives on the
new port.

**Counting the loss.** *C* counts every packet it commits on the dead line
in ``PKT_OUT`` of its old upstream port, and *P*'s ``PKT_IN`` of its port
toward *C* stops at the cut. Read after step 4, when *C* sends nothing more
on that port, the difference is the number of packets lost on that line:

``lost = PKT_OUT(C, old upstream port) - PKT_IN(P, port toward C)``

It includes the packet cut on the line, every packet *C* started after it,
and the hold reply. Both counters must count from the same start. The chip
reset gives one, while a clear by ``ACTION.clear_counters`` gives one only
if no packet crosses the line while both writes are executed. The
difference also holds any earlier loss on that line, such as a packet
dropped for a bad CRC (``CRC_ERR``), so the controller subtracts what it has
already accounted for. The counters give the number of lost packets, not
their sources, which are *C* and its subtree.

For example, on a line that had lost nothing before, *C*'s ``PKT_OUT`` reads
27 after step 4 and *P*'s ``PKT_IN`` reads 16. Eleven packets were lost: the
one cut on the line (*P*'s ``ABORT`` rose by 1), nine that never reached
*P*, and the hold reply.

Only packets that *C* starts on the dead line from the cut to its hold reply
are lost, at most one per 360 cycles. The loss is therefore bounded by the
time from the cut until *C* executes the hold write, which is the time for
*P* to lose lock (see `Lock`_), for its report to reach the controller and
for the hold write to reach *C*. On a busy tile the report waits behind data
in the data FIFOs of the chips above *P*, which can make up most of that
time.

Bootstrap
~~~~~~~~~

After reset every chip has ID 126, no upstream port and commands enabled on
every port. The controller bootstraps breadth-first: it writes ``CHIP_ID``
of the root through default ID 126, then ``ROUTE`` with the root's upstream
port and ``CMD_ENABLE`` with that port alone, then opens one downstream port
of the root at a time with ``COMMAND_MASK``, gives the chip behind it its ID
by a command to 126, sets that chip's ``ROUTE`` and ``CMD_ENABLE`` in the
same way, and so on.

Every command to ID 126 must be executed by exactly one chip. Each chip
executes and forwards commands in the order they arrive, and there is one
path of command masks from the controller to each chip, so the controller
does not need to wait for replies. It sends the ``CHIP_ID`` write that
renames a chip before the ``COMMAND_MASK`` write that opens the next port,
and any later command to 126 then reaches the renamed chip only after the
rename. For a moment two chips with ID 126 can be reachable, but no command
to 126 finds both.

Configuration and status
------------------------

Registers are 32 bits wide behind an 8-bit address. Unlisted addresses read
0 with the reply's error bit set and ignore writes. RO registers ignore
writes. A write reply carries the new register value, a read reply the value
at the cycle the command is executed. The RO upstream fields of ``ROUTE``
change only when the route action starts, two cycles after the write, so a
``ROUTE`` write reply still shows the upstream port before the write, and a
read shows the new one. Counters are 32 bits and saturate at ``FFFF FFFF``, except the per-channel
counters read through ``CH_SELECT``, which are 16 bits and saturate at
``FFFF``. Counters are cleared by reset and by ``ACTION.clear_counters``. An
increment in the cycle of a clear is kept.
A counter read returns its value before any increment in the same cycle, and
the increment is not lost.

.. list-table::
   :header-rows: 1
   :widths: 8 18 8 12 54

   * - addr
     - name
     - access
     - reset
     - fields
   * - 00
     - ID_CODE
     - RO
     - 4E424B01
     - chip identification
   * - 01
     - CHIP_ID
     - RW
     - 7E
     - [6:0] chip ID
   * - 02
     - MODE
     - RW
     - 4
     - [1:0] readout (0 streaming, 1 triggered, 2 combined), [2] self,
       [3] cross, [4] periodic forced, [5] injection, [6] fine time
       (``fine``), [7] fine time in force (``fine_active``, RO), [8]
       delta-coded stamps (``delta``, see `Delta-coded stamps`_)
   * - 03
     - ACTION
     - WO
     - 0
     - write 1 to act, reads 0, and a write reply carries 0: [3:0] probe port, [4] clear counters,
       [5] send PROBE_ALL on every port of ``COMMAND_MASK`` (the chip itself does
       not probe)
   * - 04
     - ROUTE
     - RW
     - 0
     - [3:0] failover mask, [8] hold, [13:12] upstream port (RO),
       [14] upstream valid (RO)
   * - 05
     - COMMAND_MASK
     - RW
     - 0
     - [3:0] downstream ports
   * - 06
     - CMD_ENABLE
     - RW
     - F
     - [3:0] ports that accept commands
   * - 07
     - PORT_MODE
     - RW
     - 0
     - [2p+1:2p] mode of port *p*: 0 normal, 1 loopback, 2 PRBS
   * - 08
     - PORT_TEST_TIME
     - RW
     - 100000
     - [23:0] cycles a test mode lasts
   * - 09
     - LINK_RESET
     - WO
     - 0
     - [3:0] start a soft link reset of 64 cycles on port *p*, reads 0, and a
       write reply carries 0
   * - 0A
     - WEIGHT
     - RW
     - 01010101
     - [8p+7:8p] round-robin weight of port *p* (subtree size, 0 counts as 1)
   * - 0B
     - HOP_LIMIT
     - RW
     - 1F
     - [4:0] largest hop count a forwarded packet may have
   * - 0C
     - LOCK_CFG
     - RW
     - 04010008
     - [7:0] errors, [23:8] window in characters, [31:24] commas to lock
   * - 0D
     - HORIZON
     - RW
     - 100
     - [15:0] H in ticks
   * - 0E
     - LATENCY
     - RW
     - 400
     - [13:0] L in ticks, at most 8,192
   * - 0F
     - PRE
     - RW
     - 40
     - [12:0] ticks, at most 4,096
   * - 10
     - POST
     - RW
     - 40
     - [15:0] ticks
   * - 11
     - HOLDOFF
     - RW
     - 4
     - [7:0] cycles
   * - 12
     - SAMPLES
     - RW
     - 0
     - [1:0] samples per hit minus 1
   * - 13
     - CONV_TIMEOUT
     - RW
     - 30
     - [7:0] cycles
   * - 14
     - PERIOD
     - RW
     - 10000
     - [31:0] periodic forced trigger interval
   * - 15
     - INJ_TIME
     - RW
     - 0
     - [31:0] tile time of the injection
   * - 16
     - INJ_CODE
     - RW
     - 0
     - [7:0] injected code, [9:8] injected fine time (``fine``)
   * - 17, 18
     - INJ_MASK_LO, _HI
     - RW
     - 0
     - channels 31:0 and 63:32 to inject
   * - 19, 1A
     - CH_ENABLE_LO, _HI
     - RW
     - FFFFFFFF
     - channel enables, also ``fe_channel_enable``
   * - 1B
     - TEST_PULSE
     - RW
     - 0
     - [7:0] ``fe_test_pulse_level``
   * - 1C
     - RUN_ROOM
     - RW
     - 10
     - [10:0] free entries before a pending buffer run is written
   * - 1D
     - STATUS
     - RO
     - 0
     - [3:0] locked ports, [5:4] epoch, [6] hold active, [7] failover seen
   * - 1E
     - TIME
     - RO
     - 0
     - tile time in the cycle the command is executed
   * - 1F
     - SCRATCH
     - RW
     - 0
     - free for software
   * - 20-27
     - TRIM
     - RW
     - 0
     - [4k+3:4k] trim of channel 8 x (addr - 20) + k
   * - 28
     - CH_SELECT
     - RW
     - 0
     - [5:0] channel read by 29 to 2C
   * - 29
     - CH_HITS
     - RO
     - 0
     - hits written to the selected channel's FIFO
   * - 2A
     - CH_DROPS
     - RO
     - 0
     - hits dropped by the selected channel
   * - 2B
     - CH_TIMEOUTS
     - RO
     - 0
     - aborted conversions of the selected channel
   * - 2C
     - CH_LATE_DONE
     - RO
     - 0
     - ignored ``adc_done`` pulses of the selected channel
   * - 30
     - BUF_DROPS
     - RO
     - 0
     - records dropped by the hit buffer (see `Hit buffer`_)
   * - 31
     - TRIG_ACCEPTED
     - RO
     - 0
     - triggers accepted
   * - 32
     - TRIG_LATE
     - RO
     - 0
     - triggers refused as late
   * - 33
     - TRIG_BUSY
     - RO
     - 0
     - triggers refused as busy
   * - 34
     - TRIG_MISSED
     - RO
     - 0
     - trigger IDs missed
   * - 35
     - SYNC_COUNT
     - RO
     - 0
     - syncs applied
   * - 36
     - STALE
     - RO
     - 0
     - records decided as stale
   * - 37
     - LAST_DELTA
     - RO
     - 0
     - Δ of the last sync
   * - 38
     - HOLD_REFUSED
     - RO
     - 0
     - held commands refused (see `Hold and ordered route change`_)
   * - 39
     - SYNC_BASE
     - RW
     - 0
     - added to the tile time loaded by every sync (see `Sync`_)
   * - 3A
     - FINE_SELECT
     - RW
     - 0
     - [5:0] channel counted by 3C to 3F, [8] count every channel
   * - 3C-3F
     - FINE_COUNT0 to FINE_COUNT3
     - RO
     - 0
     - hits with fine time *q* = addr - 3C (see `Code-density counters`_)

Per-port registers sit at ``40 + 16p + i``:

.. list-table::
   :header-rows: 1
   :widths: 6 18 8 68

   * - i
     - name
     - access
     - meaning
   * - 0
     - CODE_ERR
     - RO
     - 8b10b code errors
   * - 1
     - DISP_ERR
     - RO
     - running disparity errors
   * - 2
     - CRC_ERR
     - RO
     - packets dropped for a bad CRC
   * - 3
     - FIELD_ERR
     - RO
     - field groups dropped
   * - 4
     - PRBS_ERR
     - RO
     - PRBS bit errors
   * - 5
     - PKT_IN
     - RO
     - good packets received, also those then dropped (``CMD_ENABLE``, the
       upstream port, a full queue, the hop limit)
   * - 6
     - PKT_OUT
     - RO
     - packets sent, counted at the commit of the last character
   * - 7
     - XOFF_TIME
     - RO
     - cycles in which a packet waited for the far end's XON
   * - 8
     - DELAY
     - RO
     - [15:0] probed delay, [16] asym, [17] valid (a reply was taken),
       [18] stale (the port went down since its last probe)
   * - 9
     - DRIFT
     - RO
     - [7:0] drift counter, signed, as set by a probe of a stale port
   * - A
     - FIFO_OVERFLOW
     - RO
     - packets dropped at a full queue
   * - B
     - HOP_KILL
     - RO
     - packets from this port dropped by the hop limit
   * - C
     - LOCK_LOSS
     - RO
     - losses of lock
   * - D
     - ABORT
     - RO
     - packets cut by a start-of-packet, an idle or a code error
   * - E
     - FIFO_LEVEL
     - RO
     - [3:0] data FIFO occupancy, [6:4] command queue occupancy
   * - F
     - KCHAR_OUT
     - RO
     - K-characters sent other than IDLE and the three start-of-packet
       codes, looped ones included

Fine-time mode
~~~~~~~~~~~~~~

``MODE.fine`` (bit 6) holds the written value and ``MODE.fine_active``
(bit 7, read only) the value in force. Both are 0 after reset. A write of
``MODE.fine`` changes nothing until the next sync load, which puts it into
force together with the new epoch, so every hit of one epoch has one format.
Like ``SYNC_BASE``, the load at edge *e* takes the value the register holds
in cycle *e* - 3, so a write executed in cycle *n* takes effect at the first
sync load from edge *n* + 4 on. A write reply and a read show both bits, so
the reply to a write of ``MODE.fine`` still shows the old value in force.
The other fields of ``MODE`` take effect as before.

Whether a hit is stamped with fine time is decided by the value in force in
the cycle its stamp comes from, which is one of these:

* the cycle of its discriminator edge, or for a cross-triggered hit of the
  edge that fanned out,
* the firing cycle of a periodic forced trigger,
* the injection cycle.

The hit carries that choice with it, so its packets follow its own format,
never the value in force when they are built. Hits that wait in the channel
FIFOs, the merge, the hit buffer or the matcher when the value changes
leave in the format they were stamped with. The sync marker of the load
leaves after every record of the old epoch and before every record of the
new one, so it marks the change in the stream.

To switch every chip, the controller writes ``MODE`` with a broadcast write,
waits for every reply and then sends a SYNC. Every hit after that sync's
marker has the new format, and every hit before it the old one. A chip that
misses the SYNC keeps the old value in force, which ``MODE.fine_active``
shows.

Code-density counters
~~~~~~~~~~~~~~~~~~~~~

The phases of a real DLL are not exactly a quarter period apart, and the
sampling flops of each channel see their own clock skew, so the four
fine-time bins are not exactly equal. Random hits fall into each bin in
proportion to its width. Four counters count hits by their fine time, so
software can measure each bin's width and correct the times.

``FINE_COUNT``\ *q* counts the hits with fine time *q* of the channel in
``FINE_SELECT[5:0]``, or of every channel when ``FINE_SELECT[8]`` is set. A
hit counts once, however many samples it has, in the cycle its channel takes
it, and only when both of these hold:

* its channel started it from its own discriminator edge through the self
  source,
* it was stamped with fine time.

Cross-triggered hits, periodic forced hits and injected hits never count,
because their fine time belongs to another channel, is 0 by rule or is
programmed. This includes a channel with its self source off that takes the
fan-out of its own edge. A hit that is later dropped at a full FIFO, or that
ends without a sample, still counts.

The counters are 32 bits and saturate at ``FFFF FFFF``. Like the other
counters they are cleared by reset and by ``ACTION.clear_counters``, an
increment in the cycle of a clear is kept, and a read returns the value
before any increment in the same cycle without losing the increment. A
``FINE_SELECT`` write does not clear them, and a hit taken within two cycles
of the cycle in which that write is executed may be counted under either
selection. Software clears the counters after it changes the selection.

Reset
-----

``rst_n`` resets the whole chip. It is synchronized inside. Every register
takes its reset value, every FIFO and queue is emptied, every counter is
cleared, the tile time and the residence counter restart at 0, and every
port comes out of reset unlocked and sending idle. The internal reset is
asserted as soon as ``rst_n`` falls, and every flop on ``clk`` takes its
reset value at the next rising edge. From that edge until the release the chip drives
``link_tx`` and ``adc_start`` low and takes nothing from any input. The
release is retimed by two flops. If ``rst_n`` rises inside cycle *n* (the
cycle that starts at rising edge *n*), cycle *n* + 2 is the first cycle out
of reset. The tile time and the residence counter are 0 in it, and every
port commits its first character at edge *n* + 3.

The reset sets ``MODE.fine`` and ``MODE.fine_active`` to 0, so the chip comes
out of reset with fine time off and does not use ``clk_phase``. It also sets
``MODE.delta`` to 0, so every hit packet is a single one and no loss marker is
written until software turns delta coding on. The flops of
the discriminator sampler that run on ``clk_phase`` need no reset, because
nothing reads them until a sync load has put fine time in force, and flops
on a phase that is not running could not take a reset anyway.

A soft link reset, started by ``LINK_RESET``, begins 4,096 cycles after the
packet builder takes the reply to that write, lasts 64 cycles and is then
released by itself. The wait lets the reply leave on the port being reset. It resets the port's receiver (lock, alignment, drift
counter, partly received packet or group), transmitter (pending groups,
current packet, which is cut), data FIFO and command queue. During it the
port drives ``link_tx`` low, its receiver takes nothing, the router treats
the port as unlocked and sends it nothing, and K-group requests to the port
are dropped. ``link_tx`` falls in the first cycle of the reset, off the bit
grid if need be, and the port comes out of it on its old grid, sending idle.
A character that arrives in the first cycle after the reset is sampled
normally. The receiver's synchronizer runs
through the reset, so a character whose first bit arrived in the last 12
cycles of the reset may also be decoded. The port's counters
are kept, and the lock it drops is not counted in ``LOCK_LOSS``. The write that starts a soft link reset of the port its command
came in on is answered before the reset starts.

Meeting requests
----------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - requests that meet
     - outcome
   * - two commands for one register from two ports
     - executed one after the other in the router's round-robin order;
       which goes first is free
   * - a counter read while it increments
     - the read returns the value before the increment; the increment is
       kept
   * - a register write while the unit that uses it is busy
     - the unit uses the new value from the next cycle
   * - SYNC and TRIG due at one character boundary
     - SYNC goes first, TRIG follows at the next boundary
   * - a K-group and a packet character at one boundary
     - the K-group goes first, the packet waits one group
   * - a command packet and a K-group arriving together
     - independent: the group goes to the timing unit, the packet to the
       command queue
   * - two channels with equal stamps
     - both leave; order as in `Time-order merge`_
   * - a hit and a time marker with equal stamps
     - the marker leaves first
   * - a route change write while a packet is on the line
     - the packet finishes on the old port, the next one uses the new port
   * - a TRIG and a SYNC arriving on two ports in the same cycle
     - both are taken; the sync is applied first and the trigger time is
       computed in the new time base
   * - two copies of one SYNC or TRIG on two ports in the same cycle
     - the lower-numbered port's copy is taken, the other is a duplicate
   * - a PROBE arriving while a reply is pending
     - the reply answers the newer probe
   * - a held command while four replies of held commands wait
     - refused and counted in ``HOLD_REFUSED``, unless it is the releasing
       write
   * - the releasing write and replies of held commands
     - the release reply leaves first
   * - a PROBE_REPLY from a stale far end on a port with a good delay
     - ``DELAY`` is kept
   * - a trigger whose age is exactly L
     - accepted
   * - a reply and a hit ready for the upstream port together
     - the reply goes first (replies and errors before data)
   * - an injection and a sequence of its channel with the same stamp
     - the sequence writes its entry first, unless fine time is in force
       and its fine time is larger than the injection's
   * - edges of several channels in one window, with fine time
     - the cross fan-out carries the smallest of their fine times
   * - a ``MODE.fine`` write and a sync load
     - a write executed in cycle *n* takes effect at the first load from
       edge *n* + 4 on, so a write in the three cycles before a load edge or
       in the cycle that starts there waits for the next sync
   * - a ``MODE.fine`` write while hits wait in the chip
     - every hit leaves in the format it was stamped with
   * - a code-density counter read while it increments
     - the read returns the value before the increment, and the increment
       is kept
   * - a ``FINE_SELECT`` write and a hit within two cycles of it
     - the hit may be counted under either selection
   * - a ``MODE.delta`` write while records wait in the packet builder
     - a record taken by the builder in the cycle after the write or later
       follows the new value, an earlier one the old value
   * - a lost packet while the port's last stored entry is an unread loss
       marker
     - the loss adds to that marker's count
   * - a lost packet and a full data FIFO
     - the loss is pending and written as a marker at the first free slot,
       ahead of any later packet of the port
   * - a pending loss written in the cycle a packet without a reservation
       ends
     - the packet is lost and counted in the marker
   * - a reference cut and a possible pair in one cycle
     - no pair is formed
