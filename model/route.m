-- Route protocol of the router: controller, chips R, A and B, message level

const
  PACKETS: 2;      -- data packets per source
  DEPTH: 2;        -- data FIFO depth
  XOFF_LEVEL: 1;   -- receive state is XOFF from this occupancy up
  REPLY_DEPTH: 2;

  CTL: 0;
  R: 1;
  A: 2;
  B: 3;

type
  Node: 0..3;
  Chip: 1..3;
  Source: 2..3;
  Seq: 0..PACKETS-1;
  Count: 0..PACKETS;

  Kind: enum {DATA, REPLY, REPORT, FLUSH};
  Answer: enum {HOLD_DONE, ROUTE_DONE, LEVEL_ZERO, LEVEL_BUSY};
  Op: enum {HOLD, ROUTE, READ_LEVEL};
  FlowMessage: enum {FC_NONE, FC_XON, FC_XOFF};

  Ports: array [Node] of boolean;

  Packet: record
    kind: Kind;
    origin: Chip;
    seq: Seq;        -- DATA
    answer: Answer;  -- REPLY
    port: Node;      -- REPORT: the new upstream port
  end;

  Fifo: record
    count: 0..DEPTH;
    entry: array [0..DEPTH-1] of Packet;
  end;

  Replies: record
    count: 0..REPLY_DEPTH;
    entry: array [0..REPLY_DEPTH-1] of Packet;
  end;

  ChipState: record
    up: Node;
    mask: Ports;
    hold_armed: boolean;   -- hold written, its reply not yet sent
    hold: boolean;
    fifo: array [Node] of Fifo;
    replies: Replies;
    next_seq: Count;
    report: boolean;       -- FAILOVER report owed on the new port
    flush: boolean;        -- flush marker owed on the old port
    flush_port: Node;
  end;

  Command: record
    target: Chip;
    op: Op;
    mask: Ports;     -- ROUTE
    port: Node;      -- READ_LEVEL
  end;

  Phase: enum {IDLE, PLAN_SEND, PLAN_WAIT, FLUSH_WAIT, LEVEL_WAIT, RELEASE_WAIT};

  Step: record
    valid: boolean;
    command: Command;
    moves: boolean;  -- a ROUTE that changes the target's parent
    parent: Node;
  end;

var
  chip: array [Chip] of ChipState;

  -- links, indexed [sender][receiver]
  alive: array [Node] of array [Node] of boolean;
  busy: array [Node] of array [Node] of boolean;
  line: array [Node] of array [Node] of Packet;

  -- flow control of the data direction x -> y, seen by the sender x
  far_xoff: array [Node] of array [Node] of boolean;
  flow: array [Node] of array [Node] of FlowMessage;   -- in flight from y to x
  started: array [Node] of array [Node] of boolean;    -- x started a packet under that XOFF

  -- controller
  command_valid: boolean;
  command: Command;
  phase: Phase;
  view: array [Chip] of Node;
  plan_chip: Chip;
  plan_parent: Node;
  plan_old: Node;
  plan_child: boolean;
  plan_step: 0..7;
  expect: array [Source] of Count;
  lost: array [Source] of array [Seq] of boolean;

  -- failover
  failed: boolean;
  recovered: boolean;
  failover_chip: Chip;
  failover_old: Node;
  flush_seen: boolean;


-- Topology

function Linked(x: Node; y: Node): boolean;
begin
  return (x = CTL & y = R) | (x = R & y = CTL)
       | (x = R & (y = A | y = B)) | ((x = A | x = B) & y = R)
       | (x = A & y = B) | (x = B & y = A);
end;

function Sibling(c: Chip): Chip;
begin
  if c = A then return B; endif;
  return A;
end;

function Locked(c: Chip; n: Node): boolean;
begin
  return Linked(n, c) & alive[n][c];
end;

-- lowest locked port of the mask, else the lowest port
function Select(c: Chip; mask: Ports): Node;
var lowest: Node;
    found: boolean;
begin
  found := false;
  for n: Node do
    if !found & mask[n] & Linked(c, n) then lowest := n; found := true; endif;
  endfor;
  for n: Node do
    if mask[n] & Locked(c, n) then return n; endif;
  endfor;
  return lowest;
end;

-- next locked port of the mask after the upstream one, wrapping
function Successor(c: Chip): Node;
var n: Node;
begin
  n := chip[c].up;
  for step: 1..3 do
    if n = 3 then n := 0; else n := n + 1; endif;
    if chip[c].mask[n] & Locked(c, n) & n != chip[c].up then return n; endif;
  endfor;
  return chip[c].up;
end;

function Reachable(c: Chip): boolean;
var n: Node;
    hops: 0..4;
begin
  n := c;
  hops := 0;
  while n != CTL & hops < 3 do
    if !alive[chip[n].up][n] then return false; endif;
    n := chip[n].up;
    hops := hops + 1;
  endwhile;
  return n = CTL;
end;

function Mask(p: Node; q: Node): Ports;
var m: Ports;
begin
  for n: Node do m[n] := false; endfor;
  m[p] := true;
  m[q] := true;
  return m;
end;


-- Flow control

function Xoff(y: Chip; x: Node): boolean;
begin
  return chip[y].fifo[x].count >= XOFF_LEVEL;
end;

function CanStart(x: Chip; y: Node): boolean;
begin
  return !busy[x][y] & !far_xoff[x][y] & !(flow[x][y] = FC_XOFF & started[x][y]);
end;

-- receiver y tells sender x its new state
procedure Notify(y: Chip; x: Node; was_xoff: boolean);
begin
  if x != CTL & alive[y][x] then
    if Xoff(y, x) & !was_xoff then
      -- an XON still in flight is taken first, then XOFF travels
      if flow[x][y] = FC_XON then far_xoff[x][y] := false; endif;
      flow[x][y] := FC_XOFF;
      started[x][y] := false;
    elsif !Xoff(y, x) & was_xoff then
      flow[x][y] := FC_XON;
      started[x][y] := false;
    endif;
  endif;
end;

procedure Lose(p: Packet);
begin
  if p.kind = DATA then lost[p.origin][p.seq] := true; endif;
end;

-- The line from x to y dies, with the packet on it and the flow-control state
-- it carries back to y
procedure Cut(x: Node; y: Node);
begin
  alive[x][y] := false;
  flow[y][x] := FC_NONE;
  if busy[x][y] then busy[x][y] := false; Lose(line[x][y]); undefine line[x][y]; endif;
end;

-- The receiver of x on the line from y loses lock, so x's far-end state
-- toward y returns to XON
procedure Unlock(x: Node; y: Node);
begin
  far_xoff[x][y] := false;
  flow[x][y] := FC_NONE;
  started[x][y] := false;
end;

procedure Start(x: Chip; y: Node; p: Packet);
begin
  if !alive[x][y] then
    Lose(p);
  else
    busy[x][y] := true;
    line[x][y] := p;
    if flow[x][y] = FC_XOFF then started[x][y] := true; endif;
  endif;
end;

procedure PushReply(c: Chip; answer: Answer);
var p: Packet;
begin
  undefine p;
  p.kind := REPLY;
  p.origin := c;
  p.answer := answer;
  if chip[c].replies.count = REPLY_DEPTH then error "reply queue full"; endif;
  chip[c].replies.entry[chip[c].replies.count] := p;
  chip[c].replies.count := chip[c].replies.count + 1;
end;

procedure PopReply(c: Chip);
begin
  for i: 0..REPLY_DEPTH-2 do
    chip[c].replies.entry[i] := chip[c].replies.entry[i + 1];
  endfor;
  undefine chip[c].replies.entry[REPLY_DEPTH - 1];
  chip[c].replies.count := chip[c].replies.count - 1;
end;

procedure PopFifo(c: Chip; n: Node);
begin
  for i: 0..DEPTH-2 do
    chip[c].fifo[n].entry[i] := chip[c].fifo[n].entry[i + 1];
  endfor;
  undefine chip[c].fifo[n].entry[DEPTH - 1];
  chip[c].fifo[n].count := chip[c].fifo[n].count - 1;
end;


-- Controller procedure for moving chip c under parent p

function PlanStep(i: 0..7): Step;
var s: Step;
    c: Chip;
    k: Chip;
begin
  undefine s;
  s.valid := false;
  s.moves := false;
  c := plan_chip;
  k := Sibling(c);
  switch i
  case 0:
    -- a held chip would keep its child's hold reply, so the child goes first
    if plan_child then
      s.valid := true;
      s.command.target := k;
      s.command.op := HOLD;
    endif;
  case 1:
    -- the old child moves to R without c as backup, c becomes its child
    if plan_child then
      s.valid := true;
      s.command.target := k;
      s.command.op := ROUTE;
      s.command.mask := Mask(R, R);
      s.moves := true;
      s.parent := R;
    endif;
  case 2:
    s.valid := true;
    s.command.target := c;
    s.command.op := HOLD;
  case 3:
    -- the new parent drops c from its failover mask
    if plan_parent != R & !plan_child then
      s.valid := true;
      s.command.target := k;
      s.command.op := ROUTE;
      s.command.mask := Mask(R, R);
    endif;
  case 4:
    s.valid := true;
    s.command.target := c;
    s.command.op := ROUTE;
    if plan_parent = R then
      s.command.mask := Mask(R, k);
    else
      s.command.mask := Mask(k, k);
    endif;
    s.moves := true;
    s.parent := plan_parent;
  case 5:
    -- the old parent may fail over to c again
    if plan_old != R then
      s.valid := true;
      s.command.target := k;
      s.command.op := ROUTE;
      s.command.mask := Mask(R, c);
    endif;
  endswitch;
  return s;
end;

const LAST_STEP: 5;

procedure NextStep();
begin
  if plan_step = LAST_STEP then
    phase := IDLE;
    undefine plan_chip; undefine plan_parent; undefine plan_old;
    undefine plan_child; undefine plan_step;
  else
    plan_step := plan_step + 1;
    phase := PLAN_SEND;
  endif;
end;

procedure Send(target: Chip; op: Op);
begin
  command_valid := true;
  undefine command;
  command.target := target;
  command.op := op;
end;

procedure Release(c: Chip);
begin
  Send(c, ROUTE);
  command.mask := chip[c].mask;   -- the mask the controller wrote last
  phase := RELEASE_WAIT;
end;

procedure Receive(p: Packet);
var s: Step;
begin
  switch p.kind
  case DATA:
    if p.seq < expect[p.origin] then error "duplicate or reordered packet"; endif;
    for k: Seq do
      if k >= expect[p.origin] & k < p.seq & !lost[p.origin][k] then
        error "packet overtaken or lost";
      endif;
    endfor;
    expect[p.origin] := p.seq + 1;

  case REPLY:
    if phase = PLAN_WAIT then
      s := PlanStep(plan_step);
      if p.origin != s.command.target then error "reply from the wrong chip"; endif;
      if (s.command.op = HOLD & p.answer != HOLD_DONE)
       | (s.command.op = ROUTE & p.answer != ROUTE_DONE) then
        error "wrong reply";
      endif;
      if s.moves then view[s.command.target] := s.parent; endif;
      NextStep();
    elsif phase = LEVEL_WAIT & p.origin = failover_old then
      if p.answer = LEVEL_ZERO | flush_seen then
        Release(failover_chip);
      elsif p.answer = LEVEL_BUSY then
        phase := FLUSH_WAIT;
      else
        error "wrong reply";
      endif;
    elsif phase = RELEASE_WAIT & p.origin = failover_chip & p.answer = ROUTE_DONE then
      phase := IDLE;
      recovered := true;
    else
      error "unexpected reply";
    endif;

  case REPORT:
    if phase != IDLE | !failed | recovered then error "unexpected failover report"; endif;
    if !isundefined(failover_chip) & failover_chip != p.origin then
      error "flush marker of another chip";
    endif;
    failover_chip := p.origin;
    failover_old := view[p.origin];
    view[p.origin] := p.port;
    if isundefined(flush_seen) then flush_seen := false; endif;
    if flush_seen then
      Release(failover_chip);
    else
      phase := FLUSH_WAIT;
    endif;

  case FLUSH:
    -- the flush marker can overtake the report, which takes the new path
    if phase = IDLE & failed & !recovered & isundefined(flush_seen) then
      failover_chip := p.origin;
      flush_seen := true;
    elsif phase = FLUSH_WAIT & p.origin = failover_chip then
      Release(failover_chip);
    elsif phase = LEVEL_WAIT & p.origin = failover_chip then
      flush_seen := true;
    elsif failed & p.origin = failover_chip & !flush_seen then
      -- hold was cleared on the FIFO level, the marker was still on its way
      flush_seen := true;
    else
      error "unexpected flush marker";
    endif;
  endswitch;
end;

procedure Execute(c: Chip);
var up: Node;
begin
  switch command.op
  case HOLD:
    chip[c].hold_armed := true;
    PushReply(c, HOLD_DONE);
  case ROUTE:
    -- a flush marker still waiting for XON is dropped with the hold
    if chip[c].hold then
      chip[c].flush := false;
      undefine chip[c].flush_port;
    endif;
    chip[c].mask := command.mask;
    chip[c].up := Select(c, command.mask);
    chip[c].hold := false;
    chip[c].hold_armed := false;
    PushReply(c, ROUTE_DONE);
  case READ_LEVEL:
    if chip[c].fifo[command.port].count = 0 then
      PushReply(c, LEVEL_ZERO);
    else
      PushReply(c, LEVEL_BUSY);
    endif;
  endswitch;
  command_valid := false;
  undefine command;
end;


-- End state: every packet delivered or counted lost, everything empty

function Quiet(): boolean;
begin
  if phase != IDLE | command_valid then return false; endif;
  for s: Source do
    if chip[s].next_seq != PACKETS then return false; endif;
    for k: Seq do
      if k >= expect[s] & !lost[s][k] then return false; endif;
    endfor;
  endfor;
  for c: Chip do
    if chip[c].hold | chip[c].hold_armed | chip[c].report | chip[c].replies.count != 0 then
      return false;
    endif;
    if chip[c].flush then return false; endif;
    for n: Node do
      if chip[c].fifo[n].count != 0 | busy[c][n] then return false; endif;
    endfor;
  endfor;
  return true;
end;


-- Chip rules

ruleset c: Chip do

  rule "send reply"
    chip[c].replies.count > 0 & !chip[c].hold & CanStart(c, chip[c].up)
  ==>
  var p: Packet;
  begin
    p := chip[c].replies.entry[0];
    PopReply(c);
    if p.answer = HOLD_DONE then
      chip[c].hold := true;
      chip[c].hold_armed := false;
    endif;
    Start(c, chip[c].up, p);
  end;

  rule "send failover report"
    chip[c].report & CanStart(c, chip[c].up)
  ==>
  var p: Packet;
  begin
    undefine p;
    p.kind := REPORT;
    p.origin := c;
    p.port := chip[c].up;
    chip[c].report := false;
    Start(c, chip[c].up, p);
  end;

  rule "send flush marker"
    chip[c].flush & CanStart(c, chip[c].flush_port)
  ==>
  var p: Packet;
  begin
    undefine p;
    p.kind := FLUSH;
    p.origin := c;
    chip[c].flush := false;
    Start(c, chip[c].flush_port, p);
    undefine chip[c].flush_port;
  end;

  rule "send local data"
    c != R & chip[c].next_seq < PACKETS & chip[c].replies.count = 0
    & !chip[c].hold & CanStart(c, chip[c].up)
  ==>
  var p: Packet;
  begin
    undefine p;
    p.kind := DATA;
    p.origin := c;
    p.seq := chip[c].next_seq;
    chip[c].next_seq := chip[c].next_seq + 1;
    Start(c, chip[c].up, p);
  end;

  ruleset n: Node do
    rule "forward"
      n != CTL & Linked(c, n) & n != chip[c].up & chip[c].fifo[n].count > 0
      & !chip[c].hold & CanStart(c, chip[c].up)
    ==>
    var p: Packet;
        was_xoff: boolean;
    begin
      was_xoff := Xoff(c, n);
      p := chip[c].fifo[n].entry[0];
      PopFifo(c, n);
      Notify(c, n, was_xoff);
      Start(c, chip[c].up, p);
    end;
  endruleset;

  -- Loss of lock of the upstream receiver. A packet still on the line to the
  -- old parent is decoded there first, because its start-of-packet arrives
  -- long before the FAILOVER report can reach the controller.
  rule "failover"
    !alive[chip[c].up][c] & Successor(c) != chip[c].up
    & (!busy[c][chip[c].up] | !alive[c][chip[c].up])
  ==>
  begin
    Unlock(c, chip[c].up);
    chip[c].flush := true;
    chip[c].flush_port := chip[c].up;
    chip[c].up := Successor(c);
    chip[c].hold := true;
    chip[c].hold_armed := false;
    chip[c].report := true;
  end;

  rule "execute command"
    command_valid & command.target = c & Reachable(c)
  ==>
  begin
    Execute(c);
  end;

endruleset;


-- Links

ruleset x: Chip; y: Node do

  rule "arrive"
    busy[x][y]
  ==>
  var p: Packet;
      was_xoff: boolean;
  begin
    p := line[x][y];
    busy[x][y] := false;
    undefine line[x][y];
    if y = CTL then
      Receive(p);
    elsif chip[y].up = x then
      error "packet on the upstream port";
    elsif chip[y].fifo[x].count = DEPTH then
      if alive[y][x] then error "data FIFO overflow"; endif;
      Lose(p);
    else
      was_xoff := Xoff(y, x);
      chip[y].fifo[x].entry[chip[y].fifo[x].count] := p;
      chip[y].fifo[x].count := chip[y].fifo[x].count + 1;
      Notify(y, x, was_xoff);
    endif;
  end;

  rule "flow control arrives"
    y != CTL & flow[x][y] != FC_NONE
  ==>
  begin
    far_xoff[x][y] := flow[x][y] = FC_XOFF;
    flow[x][y] := FC_NONE;
    started[x][y] := false;
  end;

endruleset;

-- A link to the parent fails, at most once, while no route change runs. With
-- both set the chip's transmitter toward the parent dies too. The chip's own
-- receiver loses lock later, at its failover, and keeps its far-end state
-- until then.
ruleset c: Chip; both: boolean do
  rule "link fails"
    !failed & phase = IDLE & !command_valid & chip[c].up != CTL
    & alive[chip[c].up][c] & Successor(c) != chip[c].up
  ==>
  var u: Node;
  begin
    failed := true;
    u := chip[c].up;
    Cut(u, c);
    if both then
      Cut(c, u);
      Unlock(u, c);
    endif;
  end;
endruleset;


-- Controller rules

ruleset c: Source; p: Chip do
  rule "start route change"
    phase = IDLE & !command_valid & (!failed | recovered)
    & Linked(c, p) & p != view[c]
    & alive[p][c] & alive[c][p]
    & (view[p] != c | (alive[R][p] & alive[p][R]))
  ==>
  begin
    plan_chip := c;
    plan_parent := p;
    plan_old := view[c];
    plan_child := view[p] = c;
    plan_step := 0;
    phase := PLAN_SEND;
  end;
endruleset;

rule "send plan step"
  phase = PLAN_SEND & !command_valid
==>
var s: Step;
begin
  s := PlanStep(plan_step);
  if s.valid then
    command_valid := true;
    command := s.command;
    phase := PLAN_WAIT;
  else
    NextStep();
  endif;
end;

rule "read old parent FIFO level"
  phase = FLUSH_WAIT & !command_valid
==>
begin
  Send(failover_old, READ_LEVEL);
  command.port := failover_chip;
  phase := LEVEL_WAIT;
end;

-- Start: R under the controller, A and B under R

procedure Initialise();
begin
  for c: Chip do
    undefine chip[c];
    chip[c].hold := false;
    chip[c].hold_armed := false;
    chip[c].report := false;
    chip[c].flush := false;
    chip[c].next_seq := 0;
    chip[c].replies.count := 0;
    for n: Node do chip[c].fifo[n].count := 0; endfor;
  endfor;
  chip[R].up := CTL;
  chip[R].mask := Mask(CTL, CTL);
  chip[A].up := R;
  chip[A].mask := Mask(R, B);
  chip[B].up := R;
  chip[B].mask := Mask(R, A);

  for x: Node do
    for y: Node do
      alive[x][y] := true;
      busy[x][y] := false;
      undefine line[x][y];
      far_xoff[x][y] := false;
      flow[x][y] := FC_NONE;
      started[x][y] := false;
    endfor;
  endfor;

  command_valid := false;
  undefine command;
  phase := IDLE;
  for c: Chip do view[c] := chip[c].up; endfor;
  undefine plan_chip; undefine plan_parent; undefine plan_old;
  undefine plan_child; undefine plan_step;
  for s: Source do
    expect[s] := 0;
    for k: Seq do lost[s][k] := false; endfor;
  endfor;
  failed := false;
  recovered := false;
  undefine failover_chip;
  undefine failover_old;
  undefine flush_seen;
end;

startstate "tile"
begin
  Initialise();
end;

-- A finished run starts again, so that only a stuck state is a deadlock
rule "restart"
  Quiet()
==>
begin
  Initialise();
end;

invariant "controller view matches the chips when idle"
  phase != IDLE | (failed & !recovered) | forall c: Chip do view[c] = chip[c].up endforall;

invariant "no routing loop"
  forall c: Chip do
    chip[c].up = CTL | chip[chip[c].up].up != c
  endforall;

-- A line that has lost lock cannot refresh the far-end state, so an XOFF
-- kept from it would hold the marker for ever
invariant "no flush marker waits behind the XOFF of a dead line"
  forall c: Chip do
    !chip[c].flush | alive[chip[c].flush_port][c] | !far_xoff[c][chip[c].flush_port]
  endforall;

liveness "traffic drains" Quiet();

-- scenarios the run must reach
cover "A under B" chip[A].up = B;
cover "B under A" chip[B].up = A;
cover "ordered change while the old child moves away" phase = PLAN_WAIT & plan_child & plan_step = 2;
cover "hold held by a chip" exists c: Chip do chip[c].hold endexists;
cover "data FIFO full" exists c: Chip do exists n: Node do chip[c].fifo[n].count = DEPTH endexists endexists;
cover "packet started under an XOFF in flight" exists x: Node do exists y: Node do started[x][y] endexists endexists;
cover "hold cleared after the flush marker" recovered & flush_seen;
cover "hold cleared on the old parent's FIFO level" recovered & !flush_seen;
cover "flush marker started toward a parent at XOFF"
  exists c: Chip do exists n: Chip do
    busy[c][n] & line[c][n].kind = FLUSH & Xoff(n, c)
  endexists endexists;
cover "data packet lost with a dead link"
  exists s: Source do exists k: Seq do lost[s][k] endexists endexists;
