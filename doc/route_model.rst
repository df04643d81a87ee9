Route protocol model
====================

The route protocol of the router is checked with four Murphi models that
Rumur explores exhaustively. ``model/route.m`` works at the level of packets
and flow-control messages and contains the controller, three chips, their data
FIFOs, the hold bit, the ordered route change and failover.
``model/route_pipe.m`` follows one chip's upstream output stage cycle by cycle
through a failover, because the router binds a packet to a port before the
packet starts. ``model/route_cmd.m`` follows the copies of the controller's
commands that reach a moved chip, and checks that none is executed twice.
``model/route_cut.m`` follows the controller's recovery from a one-way cut of
the line from a chip to its parent while commands wait in the chip's command
queue. All four run with ``make model``.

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
error while the line back to its sender works.

A failing line loses the packet on it and the flow-control state it carries at
once. The receiver at its end loses lock later, and from then on its chip's
far-end state toward that port is XON. For the line from a parent to its child
that moment is the child's failover, so in between the child runs on the last
state it decoded. For the line from a child to its parent, which fails only
together with the other direction here, the parent's state is cleared with the
failure, because the parent never sends toward its child in this model.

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
   * - no marker behind a stale XOFF
     - invariant: a flush marker never waits behind an XOFF from a line that
       is dead

A packet counts as lost with a dead link when it is on the line as the link
fails, when a chip sends it into a dead direction, or when it arrives at a
full FIFO whose XOFF could not reach the sender because the reverse direction
is dead. A flush marker can be lost the same way, and the controller then
clears hold on the old parent's ``FIFO_LEVEL``. The model has no slot above
the round trip (the chip's eighth), so it does not check that the marker
finds room. The cycle model below does.

Cover statements show that every run reaches: A under B and B under A, an
ordered change that moves the old child away first, a full data FIFO, a
packet started under an XOFF in flight, hold cleared after the flush marker
and after a FIFO level read, a flush marker started toward a parent whose
FIFO for the chip is at XOFF, and a data packet lost with a dead link.

What the model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~

* A link that fails never relocks, and only one link fails per run.
* A link fails only while the controller runs no route change, and the
  controller starts no route change until it has cleared the failover's hold.
  Failover colliding with an ordered change is not checked.
* Only the receive direction toward the child fails, or both directions. The
  one-way cut of the line from a chip to its parent, after which the chip
  keeps lock and the controller moves it, is in the cut model below.
* A receiver's loss of lock has no time of its own. Between a line's failure
  and the child's failover the child may send any number of packets on its
  last far-end state, more than the lock window of the chip allows.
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
* The flush marker waits for XON like any packet. At a failover the old
  port's receiver has lost lock, so its far-end state is XON and the marker
  starts once the old line is free. The controller still needs the
  ``FIFO_LEVEL`` read for a marker that is lost.
* When the link's reverse direction is dead, the chip keeps the last far-end
  state it has seen until its receiver loses lock.

Results
~~~~~~~

The final model has 1,755,513 states and 8,402,037 rule firings, and passes,
with all cover statements reached, in 90 to 112 s on 2 threads on a loaded
machine. The five failing versions stopped after 24 to 722,423 states. To
show that the checks can fire, faults were planted in scratch copies of the
final model. A failing run on 2 threads stops at a state count that varies
from run to run, and the counts below are from one run.

.. list-table::
   :header-rows: 1

   * - planted fault
     - result
   * - forward does not remove the packet from the FIFO
     - duplicate or reordered packet (237 states)
   * - a packet lost with a dead link is not counted
     - deadlock, the run can never end empty (124,980 states)
   * - XOFF from occupancy 2 instead of 1
     - data FIFO overflow (3,230 states)
   * - the hold reply is answered as a ``ROUTE`` reply
     - wrong reply (7,688 states)
   * - the new parent keeps the moved chip in its failover mask
     - invariant "no routing loop" fails (102,442 states)
   * - R stops serving B's FIFO once B has sent its last packet
     - deadlock (19,256 states)
   * - a chip sends its own data while held
     - packet overtaken (18,749 states)
   * - a chip forwards packets while held
     - passes (see above)
   * - a chip keeps its far-end state toward the old parent at its failover
     - invariant "no flush marker waits behind the XOFF of a dead line" fails
       (574 states): A's data packet reaches R, R's XOFF reaches A, the line
       from R to A fails and A fails over with the marker behind the XOFF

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
four packets, and the controller clears hold on the flush marker or when the
old parent's FIFO and line are empty.

The parents have three-packet FIFOs with XOFF from one packet, which keeps the
chip's proportions: one packet may start while the XOFF is on its way (the
seventh of the chip's FIFO), and one slot is spare (the eighth). The loss of
lock is also the moment the line from the old parent dies, and from the next
cycle the chip's far-end state for port 0 is XON, over any state decoded in
the cycle of the loss. A packet that arrives at a full FIFO is an error on
either port, the flush marker included, so the model checks the
specification's claim that the marker finds the old parent's spare slot free
when the line dies at the loss of lock. An invariant checks that the marker
never waits behind an XOFF of the dead line, and a cover shows a marker in the
spare slot.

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
started goes to the new port after the hold. The final model does this. The
failing version stopped after 140 states.

Router test: upstream port 0, far end of port 0 at XOFF with one hit loaded,
lock on port 0 drops in the cycle the XOFF arrives. A ``ROUTE`` write with
hold 0 follows. Expected: the waiting hit leaves on port 1 after the write's
reply and before every later hit, and only the flush marker is left for port
0.

The hold bit itself is read the same way (the router reads ``ROUTE`` in the
cycle after the write), and the same stage carries the hold reply. Hold is not
released while a packet waits, so the model checks only the failover path.
The ordered route change of the message model covers the hold write.

The final model has 741 states and 3,301 rule firings and passes in under a
second, with both cover statements reached. In a scratch copy that keeps the
far-end state of port 0 at the loss of lock, the invariant fails after 93
states: the old parent's XOFF arrives in the cycle in which lock drops, and
the marker waits behind it on the dead line.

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

One-way cut model
-----------------

``model/route_cut.m`` follows the procedure of the interface specification,
section One-way link cut, at the level of commands. It has the controller,
the chip C, its old parent P and the chips below C. The controller sends
commands through P until P's ``LOCK_LOST`` report arrives, and then sends the
hold write and the releasing write through P without waiting for a reply.
Replies of C and of the chips below it leave on C's upstream port, so they
are lost while that is the dead port, wait in C while it is held, and reach
the controller through the new parent after the move.

P forwards commands to C one at a time under its far-end state toward C, and
one more may start while an XOFF is on its way, as in the message model. C's
command queue of its old upstream port is the chip's: four slots, XOFF from
two, XON at one or fewer. Three writes for the chips below C go first and
wait at the head of the queue behind a downstream port in PRBS mode, which
ends at any moment, and an ``ACTION`` write for C follows them. The line from
C to P dies at any moment and loses the flow-control state on its way. P's
receiver loses lock at any later moment, and P's far-end state toward C is
XON from then on. A command that arrives at the full queue is dropped and
counted in ``FIFO_OVERFLOW``, which is an error while the line from C to P
works. After the move a command that arrives on the old port is dropped
without a count, because ``CMD_ENABLE`` has moved.

The controller sends the releasing write again when no copy of it is on its
way or in C's queue, the test mode has ended and the queue has drained,
which stands for a wait longer than any command can wait in the queue. After
the release reply P's ``COMMAND_MASK`` drops C. Once the late replies are in,
the controller sends again, through the new parent, every command without a
reply that may be executed twice, and never the hold write.

.. list-table::
   :header-rows: 1

   * - property
     - how it is checked
   * - the recovery ends
     - liveness: from every state a state can be reached in which C has
       moved, is not held, and every queue, line and reply is empty. The
       deadlock check as in the message model
   * - no overflow under flow control
     - error on an arrival at the full queue while the line from C to P works
   * - nothing executed twice that must run once
     - invariant: the hold write and the ``ACTION`` write are executed at most
       once
   * - no hold after the move
     - invariant: C is not held once the releasing write has moved it
   * - no write lost
     - invariant: once the controller has finished, every write for the chips
       below C has been executed

Cover statements show that every run reaches: three commands queued at the
cut, P forwarding after it lost lock behind an XOFF it had taken before the
cut, the hold write dropped at the full queue, the first releasing write
dropped and the second executed, the second releasing write dropped on the
old port after the move, a write executed twice because its reply was lost
on the dead line, and an ``ACTION`` write whose fate the controller cannot
know.

**7. The hold write is sent again.** The specification has the controller
send again, after step 4, every command of the recovery period that has no
reply. The hold write of step 1 never has one, because its reply is C's last
packet on the dead line. Sent again, it holds C a second time, and with the
failover mask it carried it can move C back to the dead port, whose receiver
is still locked. A command that C executed before its hold, or that a chip
below C executed while C still forwarded upward, has lost its reply as well
and runs twice. Proposed rule: the controller sends again only the commands
that may be executed twice, such as reads and register writes, and never the
hold write. An ``ACTION`` write without a reply may or may not have been
executed, and the rise of ``FIFO_OVERFLOW`` gives only how many commands
were dropped, not which.

Tile test: a write for a chip below C and an ``ACTION`` write for C wait
behind a port of C in PRBS mode when the line from C to P is cut. Expected:
after the recovery C is not held, its upstream port is the new one, and the
write is executed again only if its reply is missing.

The model has 9,581 states and 19,739 rule firings and passes in under a
second, with all cover statements reached. Two scratch copies show the
checks fire:

.. list-table::
   :header-rows: 1

   * - change
     - result
   * - P keeps its far-end state toward C when it loses lock
     - deadlock after 1,173 states: C's queue reaches its XOFF level, the
       XOFF reaches P, the line is cut and P keeps the XOFF, so the hold write
       and the releasing write wait in P for ever
   * - the controller sends again every command without a reply
     - invariant "no command that must run once is executed twice" fails
       after 1,242 states, on the hold write

The model leaves out:

* Data packets, P's data FIFO and the loss count. The ``FIFO_LEVEL`` read of
  step 2 reads 0 at once.
* Time. The wait before a releasing write is sent again is a condition on
  the queue and the test mode, and P's lock window has any length.
* A relock of the cut line, a failover of C during the recovery and a second
  cut.
* The queues of the chips below C, which execute a command when it leaves C's
  queue and reply at once.
* The new parent's path and ``COMMAND_MASK`` write. It loses nothing, and a
  command sent again reaches its chip directly.
* The limit of four held replies and ``HOLD_REFUSED``. At most one command is
  held here.
