Route protocol model
====================

The route protocol of the router is checked with three Murphi models that
Rumur explores exhaustively. ``model/route.m`` works at the level of packets
and flow-control messages and contains the controller, three chips, their data
FIFOs, the hold bit, the ordered route change and failover.
``model/route_pipe.m`` follows one chip's upstream output stage cycle by cycle
through a failover, because the router binds a packet to a port before the
packet starts. ``model/route_cmd.m`` follows the copies of the controller's
commands that reach a moved chip, and checks that none is executed twice. All
three run with ``make model``.

Message model
-------------

The tile has a controller and three chips. R sits under the controller, and A
and B start under R. A and B are linked to each other, so either can move
under the other, and a chip can get its old child as its new parent. A and B
are traffic sources. Each sends two data packets numbered per source, and the
controller checks the numbers.

Every link direction carries packets one at a time, and a packet counts in
the receiver's data FIFO from the step in which it arrives, which stands for
the decode of its start-of-packet. The receiver's state is XOFF while its FIFO
holds a packet, and the state travels back as a message with any delay.
A sender starts a packet only while its last known far-end state is XON, and
it may start one more packet while an XOFF is on its way, which is the
round-trip budget of the specification (packet *p* + 1 after packet *p*)
scaled down to a two-packet FIFO. A packet that arrives at a full FIFO is an
error.

Commands travel down the chain of upstream ports and are executed when they
reach their chip. The controller sends one command at a time and waits for the
reply, which goes up like any other packet. A chip executes three commands:
the hold write, the ``ROUTE`` write with a failover mask and hold 0, and the
read of a port's ``FIFO_LEVEL``.

Every message that a state does not expect is an error: a reply the
controller is not waiting for, a failover report or flush marker outside a
failover, and any packet that arrives on a chip's upstream port.

.. list-table:: Sizes
   :header-rows: 1

   * - item
     - size
   * - chips
     - 3 (R, A, B) and the controller
   * - data packets
     - 2 per source, from A and B
   * - data FIFO
     - 2 packets, XOFF from 1
   * - reply queue
     - 2 packets
   * - link failures
     - at most 1 per run

Controller procedure
~~~~~~~~~~~~~~~~~~~~

The final model moves chip *C* under parent *P* in these steps, each a command
whose reply the controller waits for:

#. If *P* is *C*'s child, set hold on *P* and move *P* under R with failover
   mask {R}.
#. Set hold on *C*.
#. If *P* is not R and was not moved in step 1, write *P*'s ``ROUTE`` with
   failover mask {R} and hold 0, so that *P* can never fail over to *C*.
#. Write *C*'s ``ROUTE`` with the new mask and hold 0. Under R the mask is
   {R, sibling}, under the sibling it is {sibling}.
#. If the old parent was the sibling, give it back its backup port with mask
   {R, *C*}.

The ``COMMAND_MASK`` writes of the specification's procedure have no
counterpart here, because the model does not flood commands (see below).

After a ``FAILOVER`` report the controller clears hold on the chip, with a
``ROUTE`` write of its current mask and hold 0, once it has seen the chip's
flush marker, or once a read of the old parent's ``FIFO_LEVEL`` for that port
returns 0. It polls the level as often as it likes.

Properties
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - property
     - how it is checked
   * - no reordering or duplication per source
     - each data packet must carry a number above the last one received, and
       every number skipped must belong to a packet counted lost
   * - no loss
     - liveness: from every state a state can be reached in which every
       packet has been received or counted lost and every FIFO, line and
       queue is empty
   * - no deadlock
     - Rumur's deadlock check. The empty end state restarts the run, so only
       a stuck state is reported
   * - no routing loop
     - invariant: no two chips are each other's upstream
   * - controller view
     - invariant: outside a failover the controller's idea of every parent
       matches the chip's upstream port
   * - no FIFO overflow
     - error on an arrival at a full FIFO whose XOFF could reach the sender

A packet counts as lost with a dead link when it is on the line as the link
fails, when a chip sends it into a dead direction, or when it arrives at a
full FIFO whose XOFF could not reach the sender because the reverse direction
is dead.

Cover statements show that every run reaches: A under B and B under A, an
ordered change that moves the old child away first, a full data FIFO, a
packet started under an XOFF in flight, hold cleared after the flush marker
and after a FIFO level read, a flush marker waiting behind a stale XOFF, and a
data packet lost with a dead link.

What the model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~

* A link that fails never relocks, and only one link fails per run.
* A link fails only while the controller runs no route change, and the
  controller starts no route change until it has cleared the failover's hold.
  Failover colliding with an ordered change is not checked.
* Only the receive direction toward the child fails, or both directions. A
  chip whose transmitter toward its parent fails while its receiver keeps lock
  never fails over, and every packet it sends is lost. The specification has
  no rule for this case.
* R has no backup port, and a chip fails only when its mask holds another
  locked port.
* Flooding of commands, ``COMMAND_MASK`` and ``CMD_ENABLE`` are abstracted:
  every port other than the upstream port is downstream, and a command reaches
  its chip when every link on its chain of upstream ports works. A command
  therefore reaches its chip once or not at all, and this model cannot show
  a command executed twice. The command model below covers that.
* Weighted round-robin is replaced by a free choice among inputs with a
  packet, so every arbitration order is covered, and the reply to a write is
  not forced to be the first packet on the new port.
* SYNC, TRIG, probes, CRC errors, hop count, soft link reset and timing.
* With three chips a chip that has a child never moves and never fails over.
  The model therefore cannot see a router that forwards a child's packets
  while in hold: a scratch copy with that fault passes.

Counterexamples and fixes
~~~~~~~~~~~~~~~~~~~~~~~~~

Five earlier versions failed. Each fix below is in the final model, and each
is a proposal for the specification.

**1. The flush marker overtakes the report.** The receive direction R to A
fails, A fails over to B and sends the report to B and the flush marker to R.
The marker reaches the controller through R before the report has come
through B and R. The rule that fails is the controller's wait for the flush
marker, which the section Failover of the interface specification starts with
the report. Proposed rule: the flush marker and the ``FAILOVER`` report take
different paths and can arrive in either order. The controller keeps a flush
marker that arrives first and clears hold once both have arrived.

Router test: upstream port 0 and failover mask {0, 1}, the far end of port 1
holds it at XOFF. Lock on port 0 drops. Expected: a flush marker (subtype 7,
old port 0, new port 1) is committed on port 0 while the report waits. After
XON on port 1 the report leaves there (class 9, source 1, count 1), and no
other packet leaves on port 1 until a ``ROUTE`` write with hold 0.

**2. A flush marker arrives after hold was cleared.** A's data packet reaches
R, A fails over and starts the flush marker toward R. The controller reads R's
``FIFO_LEVEL`` for A as 0 while the marker is still on the line, clears hold,
and then gets the marker. Proposed rules: a flush marker that has not started
when a ``ROUTE`` write clears hold is dropped, and the controller discards one
flush marker of a failover whose hold it has already cleared (its old and new
port fields identify it).

Router test: failover while the old port's far end is at XOFF and its XON
cannot arrive. A ``ROUTE`` write with hold 0 follows, then XON on the old
port. Expected: nothing is sent on the old port.

**3. Failover into the chip's own child.** A is moved under B, and B keeps A's
port in its failover mask. The receive direction R to B fails, B fails over to
A, and B's next packet arrives on A's upstream port, a routing loop. The rule
that fails is the procedure of the section Hold and ordered route change,
which never touches the new parent's mask. Proposed rule: a chip's failover
mask never holds the port of its own child. Before moving *C* under *P*, the
controller writes *P*'s ``ROUTE`` with a mask without *C*'s port and hold 0,
which keeps *P*'s upstream port, and it may return the port to the old
parent's mask after the move. Note also that the router drops a non-command
packet that arrives on its upstream port without counting it, and such a
packet only comes from a loop. We propose to count it as ``HOP_KILL``.

Router tests: a chip whose failover mask holds only its upstream port loses
lock there. Expected: no report, no flush marker, the upstream port is
unchanged and hold stays 0. A hit packet sent into the upstream port is
neither forwarded nor executed, and (with the proposal) ``HOP_KILL`` of that
port counts 1.

**4. Hold on the chip before its old child moves deadlocks.** The controller
moves A under B while B is A's child. As the specification orders it, hold is
set on A first, then on B. B's hold reply enters A's data FIFO, A is held, and
the reply never reaches the controller. Proposed rule: if *C*'s new parent is
*C*'s old child, move that child away first and set hold on *C* only after it.

Router test: a held router (the hold reply has left) receives a hit on a
downstream port. Expected: ``FIFO_LEVEL`` of that port reads 1 and nothing
leaves upstream. After a ``ROUTE`` write with hold 0 the reply leaves, then
the hit.

**5. The FIFO level is read before the last packet is counted.** A starts a
data packet toward R and loses lock at once. The report goes through B, the
controller reads R's ``FIFO_LEVEL`` for A as 0 while the packet is still
on the line, clears hold, and A's next packet overtakes it through B. In the
chip this cannot happen: ``FIFO_LEVEL`` counts a packet from the decode of its
start-of-packet, at most link delay + 52 cycles (65) after its commit, and the
report needs at least one packet time (360 cycles) to cross its first hop.
The final model lets a failover happen only after the start-of-packet of a
packet on the old line has been decoded. Proposed rule: the section Failover
states this timing, because the ``FIFO_LEVEL`` rule depends on it.

Router test: two routers back to back with link delay 13. The first commits a
hit on the link and loses lock on it 1 cycle later. Expected: the second
router's ``FIFO_LEVEL`` for that port reads 1 no later than 66 cycles after
the commit, and the first router's report is committed on its new port no
earlier than 360 cycles after the hit's commit.

Decisions
~~~~~~~~~

These points are not stated by the specification, and the model settles them
as follows.

* A hold write carries the chip's current mask and does not move the chip.
  A ``ROUTE`` write that sets hold selects an upstream port like any other
  write, so the controller must write a mask whose lowest locked port is the
  current upstream port.
* Forwarded packets may leave before the reply to a hold write. Hold starts
  when that reply has left, and replies go before the chip's own data.
* A held chip sends only its ``FAILOVER`` report and its flush marker.
* A chip always queues a flush marker on the old port, because it cannot tell
  whether its transmitter works. Into a dead transmitter the marker is lost.
* The flush marker waits for XON like any packet. When the old port's XON
  can no longer arrive, it waits for ever, which is why the controller also
  needs the ``FIFO_LEVEL`` read.
* When the link's reverse direction is dead, the chip keeps the last far-end
  state it has seen.

Results
~~~~~~~

The final model has 2,865,981 states and 13,757,435 rule firings, and passes,
with all cover statements reached, in 116 to 164 s on 2 threads (about 420 MB). The five
failing versions stopped after 24 to 722,423 states. To show that the checks
can fire, faults were planted in scratch copies of the final model:

.. list-table::
   :header-rows: 1

   * - planted fault
     - result
   * - forward does not remove the packet from the FIFO
     - duplicate or reordered packet
   * - a packet lost with a dead link is not counted
     - deadlock (the run can never end empty)
   * - XOFF from occupancy 2 instead of 1
     - data FIFO overflow
   * - the hold reply is answered as a ``ROUTE`` reply
     - wrong reply
   * - the new parent keeps the moved chip in its failover mask
     - invariant "no routing loop" fails
   * - R stops serving B's FIFO once B has sent its last packet
     - deadlock, and with the deadlock check off the liveness property
       "traffic drains" fails
   * - a chip sends its own data while held
     - packet overtaken
   * - a chip forwards packets while held
     - passes (see above)

Cycle model of the output stage
-------------------------------

The first router design read the upstream port in the cycle it loaded a
packet into that port's output register, and the transmitter started the
packet later, once the far end was XON. A route change or failover in
between left the packet bound to the old port, so the route state was read in
one cycle and acted on later. The router now keeps a packet in its input
until a transmitter takes it, and the transmitter takes it only in the cycle
it chooses its start-of-packet, which is the fix below. ``model/route_pipe.m`` follows this stage for one chip through a
failover, cycle by cycle. Each step is one clock, and the clock's inputs are
the rule's parameters: loss of lock on the old port, arrival of a
start-of-packet at either parent, either parent forwarding its oldest packet,
a flow-control state reaching the chip, the controller's releasing ``ROUTE``
write, and relock of the old port after the release. The write takes effect
one cycle after it arrives, as in the router. The chip has one local source of
four packets, the parents have two-packet FIFOs, and the controller clears
hold on the flush marker or when the old parent's FIFO and line are empty.

**6. A packet waiting in the old output register is overtaken.** The chip
loads packet 2 into the output register of port 0. XOFF from the old parent
arrives in the cycle in which lock drops, so the chip fails over with the
packet waiting and the old parent's XON can never reach it. The old parent
drains, the controller reads its level as 0 and clears hold, and packet 3
leaves on port 1 and arrives first. If the old port relocks, packet 2 arrives
late, and if it does not, packet 2 is lost without being counted. The rule
that fails is that of the section Upstream and downstream of the interface
specification: only a packet on the line finishes on the old port. Proposed
fix, in the router: the upstream packet is held in one register that is bound
to the upstream port when the packet starts, so that a packet that has not
started goes to the new port after the hold. The final model does this and
passes with 1,069 states in under a second. The failing version stopped after
140 states.

Router test: upstream port 0, far end of port 0 at XOFF with one hit loaded,
lock on port 0 drops in the cycle the XOFF arrives. A ``ROUTE`` write with
hold 0 follows. Expected: the waiting hit leaves on port 1 after the write's
reply and before every later hit, and only the flush marker is left for port
0.

The hold bit itself is read the same way (the router reads ``ROUTE`` in the
cycle after the write), and the same stage carries the hold reply. Hold is not
released while a packet waits, so the model checks only the failover path.
The ordered route change of the message model covers the hold write.

Command model
-------------

A chip forwards only the command copies it takes, and takes them only on the
port of ``CMD_ENABLE``, which moves with its upstream port. A second copy of
a command can therefore reach a chip only through a second neighbour, around
a route change. ``model/route_cmd.m`` has the controller, the moved chip, its
old parent on port a and its new parent on port b. Each parent takes the
controller's commands in the order they were sent, executes its own
``COMMAND_MASK`` writes and forwards a command for the chip while its mask
holds the chip's port. Each line to the chip is a queue, and the chip takes
the oldest copy of either line in any interleaving. It executes a copy that
arrives on its ``CMD_ENABLE`` port and drops any other, and a ``ROUTE``
write it executes moves ``CMD_ENABLE`` to the port that write selects. Loss
of lock moves ``CMD_ENABLE`` to the other port at any moment, up to twice
per run. The controller waits for a reply where the procedure says so, and
may give up waiting for a command to the chip, which a failover can make the
chip drop.

The model runs the two procedures of the interface specification (sections
Hold and ordered route change, and Failover):

* the ordered change: hold, one held ``ACTION`` write, the releasing write,
  the old parent's ``COMMAND_MASK`` without the chip, the new parent's with
  it, then two more commands for the chip;
* the release after a failover to port b: one command for the chip sent
  before the controller knew, the two ``COMMAND_MASK`` writes, a releasing
  write that keeps port b, then two more commands.

The invariant is that no command is executed twice. The model passes with
5,387 states and 15,065 rule firings in under a second, and reaches its cover
statements: the releasing write and a later command executed without a
failover, a copy dropped at a port without ``CMD_ENABLE``, a failover in the
middle of the ordered change, a wait given up, and every command after a
failover executed. Scratch copies with these changes to the procedures gave:

.. list-table::
   :header-rows: 1

   * - change
     - result
   * - the new parent's mask opened after the hold reply, before the held
       command and the releasing write
     - a command executed twice (1,649 states, and 331 with failovers
       turned off)
   * - after a failover, the new parent's mask opened and the releasing
       write sent before the old parent's mask is closed
     - a command executed twice after a second failover (986 states)
   * - the new parent's mask opened before the old one is closed, with
       nothing for the chip sent between the two writes
     - passes (4,901 states)
   * - a command for the chip sent between the releasing write and the old
       parent's mask write, with the old mask closed first
     - passes (6,124 states), the command is executed once or lost

The last two rows are why the specification asks the controller to close
the old mask first and to send nothing for the chip until the new mask's
reply. Either is enough for one execution, and closing first turns such a
mistake into a lost command instead of a doubled one.

The model leaves out the chip's subtree, whose chips each have one
neighbour that forwards to them, and an old parent that cannot be reached
when its mask is to be closed.
