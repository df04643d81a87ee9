-- Recovery from a one-way cut above chip C while commands pile up in its queue

const
  QUEUE: 4;          -- C's command queue of its old upstream port
  XOFF_LEVEL: 2;
  XON_LEVEL: 1;
  SCRIPT: 4;         -- commands sent before the controller knows of the cut
  HOLD_WRITE: 4;
  FIRST_RELEASE: 5;
  LAST_RELEASE: 6;
  CLOSE: 7;          -- P's COMMAND_MASK write without C's port
  OUTBOX: 8;

type
  Id: 0..7;
  FlowMessage: enum {FC_NONE, FC_XON, FC_XOFF};
  Phase: enum {RUN, RELEASE_WAIT, CLOSING, DONE};

  Queue: record
    count: 0..QUEUE;
    entry: array [0..QUEUE-1] of Id;
  end;

  Outbox: record
    count: 0..OUTBOX;
    entry: array [0..OUTBOX-1] of Id;
  end;

var
  -- controller
  phase: Phase;
  next_script: 0..SCRIPT;
  releases: FIRST_RELEASE..LAST_RELEASE + 1;   -- next releasing write to send
  sent: array [Id] of boolean;
  replied: array [Id] of boolean;
  unknown: array [Id] of boolean;      -- no reply, and not safe to send again

  -- P: the commands it forwards to C, in the order the controller sent them
  outbox: Outbox;
  forwarding: boolean;
  busy: boolean;
  line: Id;
  far_xoff: boolean;                   -- P's far-end state toward C
  flow: FlowMessage;                   -- in flight from C to P
  started: boolean;                    -- P started a command under that XOFF
  cut: boolean;                        -- the line from C to P is dead
  locked: boolean;                     -- P's receiver on the port toward C
  xoff_at_unlock: boolean;

  -- C and the chips below it
  queue: Queue;
  xoff: boolean;                       -- C's receive state toward P
  enabled_old: boolean;                -- CMD_ENABLE on the port toward P
  moved: boolean;
  hold: boolean;
  test_mode: boolean;                  -- the downstream port in PRBS mode
  parked: array [Id] of boolean;       -- held replies, sent after the release reply
  below: array [Id] of boolean;        -- reply of a chip below, waiting in C
  rising: array [Id] of boolean;       -- reply on its way up the new path
  executed: array [Id] of 0..2;
  dropped: array [Id] of boolean;      -- counted in C's FIFO_OVERFLOW


-- Script: three writes for the chips below C, then an ACTION write for C.
-- A register write may be executed twice, an ACTION write must not.

function ForBelow(i: Id): boolean;
begin
  return i < 3;
end;

function Repeatable(i: Id): boolean;
begin
  return i < 3;
end;

function IsRelease(i: Id): boolean;
begin
  return i >= FIRST_RELEASE & i <= LAST_RELEASE;
end;

procedure Post(i: Id);
begin
  if outbox.count = OUTBOX then error "outbox full"; endif;
  outbox.entry[outbox.count] := i;
  outbox.count := outbox.count + 1;
  if i != CLOSE then sent[i] := true; endif;
end;

procedure PopOutbox();
begin
  for k: 0..OUTBOX-2 do
    if k + 1 < outbox.count then outbox.entry[k] := outbox.entry[k + 1]; endif;
  endfor;
  outbox.count := outbox.count - 1;
  undefine outbox.entry[outbox.count];
end;

procedure PopQueue();
begin
  for k: 0..QUEUE-2 do
    if k + 1 < queue.count then queue.entry[k] := queue.entry[k + 1]; endif;
  endfor;
  queue.count := queue.count - 1;
  undefine queue.entry[queue.count];
end;

function Pending(i: Id): boolean;
begin
  if busy & line = i then return true; endif;
  for k: 0..OUTBOX-1 do
    if k < outbox.count then
      if outbox.entry[k] = i then return true; endif;
    endif;
  endfor;
  for k: 0..QUEUE-1 do
    if k < queue.count then
      if queue.entry[k] = i then return true; endif;
    endif;
  endfor;
  return false;
end;

-- C's receive state follows its command queue, and travels back only while
-- the line to P works
procedure Notify();
var now: boolean;
begin
  now := xoff;
  if queue.count >= XOFF_LEVEL then now := true; endif;
  if queue.count <= XON_LEVEL then now := false; endif;
  if now != xoff then
    xoff := now;
    if !cut then
      -- an XON still in flight is taken first
      if now & flow = FC_XON then far_xoff := false; endif;
      if now then flow := FC_XOFF; else flow := FC_XON; endif;
      started := false;
    endif;
  endif;
end;

-- a reply of C or of a chip below it leaves on C's upstream port
procedure ReplyUp(i: Id);
begin
  if moved then
    rising[i] := true;
  elsif !cut then
    replied[i] := true;
  endif;
end;

procedure Execute(i: Id);
begin
  executed[i] := executed[i] + 1;
  if i = HOLD_WRITE then
    -- the reply is the last packet on the old port, and the hold starts there
    ReplyUp(i);
    hold := true;
  elsif IsRelease(i) then
    if !moved then
      moved := true;
      enabled_old := false;
    endif;
    hold := false;
    rising[i] := true;
    for k: Id do
      if parked[k] then parked[k] := false; rising[k] := true; endif;
    endfor;
  elsif hold then
    parked[i] := true;
  else
    ReplyUp(i);
  endif;
end;


-- Controller

rule "send a command"
  phase = RUN & next_script < SCRIPT
==>
begin
  Post(next_script);
  next_script := next_script + 1;
end;

-- P's LOCK_LOST report names its port toward C, and no FAILOVER report comes.
-- Hold without waiting for the reply, then the releasing write through P.
-- P's data FIFO is not modelled, so its FIFO_LEVEL reads 0 at once.
rule "lock lost report"
  phase = RUN & !locked
==>
begin
  Post(HOLD_WRITE);
  Post(FIRST_RELEASE);
  releases := FIRST_RELEASE + 1;
  phase := RELEASE_WAIT;
end;

-- Sent again once the controller has waited longer than any command can wait
-- in C's queue: the test mode has ended and the queue has drained.
rule "send the releasing write again"
  phase = RELEASE_WAIT & releases <= LAST_RELEASE & !Pending(releases - 1)
  & !test_mode & queue.count = 0
==>
begin
  Post(releases);
  releases := releases + 1;
end;

-- After the release reply P stops forwarding to C. Once the late replies
-- are in, the controller sends again, through the new parent, every command
-- without a reply that may be executed twice. The hold write never replies.
rule "send again what has no reply"
  phase = CLOSING & !forwarding
  & forall i: Id do !rising[i] & !below[i] & !parked[i] endforall
==>
begin
  for i: Id do
    if i < SCRIPT & sent[i] & !replied[i] then
      if Repeatable(i) then
        executed[i] := executed[i] + 1;
        replied[i] := true;
      else
        unknown[i] := true;
      endif;
    endif;
  endfor;
  phase := DONE;
end;

rule "reply arrives"
  exists i: Id do rising[i] endexists
==>
var i: Id;
begin
  for k: Id do if rising[k] then i := k; endif; endfor;
  rising[i] := false;
  replied[i] := true;
  if phase = RELEASE_WAIT & IsRelease(i) then
    Post(CLOSE);
    phase := CLOSING;
  endif;
end;


-- P

rule "P forwards to C"
  outbox.count > 0 & outbox.entry[0] != CLOSE & forwarding
  & !busy & !far_xoff & !(flow = FC_XOFF & started)
==>
begin
  busy := true;
  line := outbox.entry[0];
  PopOutbox();
  if flow = FC_XOFF then started := true; endif;
end;

rule "P writes its COMMAND_MASK"
  outbox.count > 0 & outbox.entry[0] = CLOSE
==>
begin
  PopOutbox();
  forwarding := false;
end;

rule "flow control arrives at P"
  flow != FC_NONE
==>
begin
  far_xoff := flow = FC_XOFF;
  flow := FC_NONE;
  started := false;
end;

rule "line from C to P dies"
  !cut & phase = RUN
==>
begin
  cut := true;
  flow := FC_NONE;
end;

rule "P loses lock"
  cut & locked
==>
begin
  locked := false;
  xoff_at_unlock := far_xoff;
  far_xoff := false;
  flow := FC_NONE;
  started := false;
end;


-- C

rule "command arrives at C"
  busy
==>
var i: Id;
begin
  i := line;
  busy := false;
  undefine line;
  if !enabled_old then
    -- dropped without a count, C takes commands on its new port
  elsif queue.count = QUEUE then
    if !cut then error "command queue overflow under flow control"; endif;
    dropped[i] := true;
  else
    queue.entry[queue.count] := i;
    queue.count := queue.count + 1;
    Notify();
  endif;
end;

rule "C serves its queue head"
  queue.count > 0 & (!ForBelow(queue.entry[0]) | !test_mode)
==>
var i: Id;
begin
  i := queue.entry[0];
  PopQueue();
  Notify();
  if ForBelow(i) then
    executed[i] := executed[i] + 1;
    below[i] := true;
  else
    Execute(i);
  endif;
end;

rule "reply of a chip below leaves C"
  !hold & exists i: Id do below[i] endexists
==>
var i: Id;
begin
  for k: Id do if below[k] then i := k; endif; endfor;
  below[i] := false;
  ReplyUp(i);
end;

rule "test mode ends"
  test_mode
==>
begin
  test_mode := false;
end;


-- Start: commands for the chips below wait behind a downstream port in PRBS mode

procedure Initialise();
begin
  phase := RUN;
  next_script := 0;
  releases := FIRST_RELEASE;
  undefine outbox;
  outbox.count := 0;
  forwarding := true;
  busy := false;
  undefine line;
  far_xoff := false;
  flow := FC_NONE;
  started := false;
  cut := false;
  locked := true;
  xoff_at_unlock := false;
  undefine queue;
  queue.count := 0;
  xoff := false;
  enabled_old := true;
  moved := false;
  hold := false;
  test_mode := true;
  for i: Id do
    sent[i] := false;
    replied[i] := false;
    unknown[i] := false;
    parked[i] := false;
    below[i] := false;
    rising[i] := false;
    executed[i] := 0;
    dropped[i] := false;
  endfor;
end;

startstate "commands waiting for a port in PRBS mode"
begin
  Initialise();
end;

function Quiet(): boolean;
begin
  return phase = DONE & moved & !hold & outbox.count = 0 & !busy & queue.count = 0
       & forall i: Id do !rising[i] & !below[i] & !parked[i] endforall;
end;

-- A finished recovery starts again, so that only a stuck state is a deadlock
rule "restart"
  Quiet()
==>
begin
  Initialise();
end;

invariant "no command that must run once is executed twice"
  forall i: Id do Repeatable(i) | IsRelease(i) | executed[i] <= 1 endforall;

invariant "C is not held after its move"
  !(moved & hold);

invariant "every write for the chips below is executed once recovered"
  phase != DONE | forall i: Id do !(i < SCRIPT & Repeatable(i) & sent[i]) | executed[i] >= 1 endforall;

liveness "recovery ends" Quiet();

cover "three commands queued at the cut" cut & locked & queue.count = 3;
cover "P forwards after losing lock behind an XOFF" xoff_at_unlock & busy;
cover "hold write dropped at the full queue" dropped[HOLD_WRITE];
cover "first releasing write dropped, the second executed"
  dropped[FIRST_RELEASE] & executed[FIRST_RELEASE + 1] = 1;
cover "second releasing write dropped on the old port" moved & sent[FIRST_RELEASE + 1]
  & executed[FIRST_RELEASE + 1] = 0 & !dropped[FIRST_RELEASE + 1] & !Pending(FIRST_RELEASE + 1);
cover "a reply lost on the dead line" phase = DONE & exists i: Id do i < SCRIPT & executed[i] = 2 endexists;
cover "an ACTION write of unknown fate" unknown[3];
