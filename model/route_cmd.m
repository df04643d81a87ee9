-- Copies of the controller's commands that reach one moved chip, through an ordered route change or a failover

const
  STEPS: 7;
  FAILOVERS: 2;

type
  Step: 0..STEPS-1;
  Count: 0..STEPS;
  Side: enum {OLD, NEW};    -- the old parent on the chip's port a, the new one on port b
  Target: enum {CHIP, OLD_PARENT, NEW_PARENT};
  Op: enum {ROUTE_WRITE, ACTION, OPEN, CLOSE};
  Scenario: enum {ORDERED, AFTER_FAILOVER};

  Command: record
    target: Target;
    op: Op;
    port: Side;          -- ROUTE_WRITE: the port it selects
    wait: boolean;       -- the controller waits for the reply
    may_lose: boolean;   -- the controller may give up the wait
  end;

  Link: record
    count: Count;
    entry: array [Step] of Step;
  end;

var
  scenario: Scenario;
  script: array [Step] of Command;
  length: Count;
  sent: Count;
  waiting: boolean;
  done: array [Side] of Count;         -- commands each parent has taken, in order
  forwards: array [Side] of boolean;   -- COMMAND_MASK holds the port toward the chip
  link: array [Side] of Link;
  enabled: Side;                       -- the chip's CMD_ENABLE port
  executed: array [Step] of 0..2;
  failovers: 0..FAILOVERS;
  dropped: boolean;
  gave_up: boolean;


function Cmd(target: Target; op: Op; port: Side; wait: boolean): Command;
var c: Command;
begin
  c.target := target;
  c.op := op;
  c.port := port;
  c.wait := wait;
  c.may_lose := target = CHIP;
  return c;
end;

function Owner(s: Side): Target;
begin
  if s = OLD then return OLD_PARENT; endif;
  return NEW_PARENT;
end;

-- The procedures of the interface specification
procedure Initialise(s: Scenario);
begin
  scenario := s;
  undefine script;
  if s = ORDERED then
    -- hold, one held ACTION, release, old mask closed, new mask opened, two more commands
    script[0] := Cmd(CHIP, ROUTE_WRITE, OLD, true);
    script[1] := Cmd(CHIP, ACTION, OLD, false);
    script[2] := Cmd(CHIP, ROUTE_WRITE, NEW, true);
    script[3] := Cmd(OLD_PARENT, CLOSE, OLD, true);
    script[4] := Cmd(NEW_PARENT, OPEN, OLD, true);
    script[5] := Cmd(CHIP, ACTION, OLD, false);
    script[6] := Cmd(CHIP, ACTION, OLD, false);
    length := 7;
    enabled := OLD;
  else
    -- the chip has failed over to port b; one command was sent before the
    -- controller knew, then the masks move and the release keeps port b
    script[0] := Cmd(CHIP, ACTION, OLD, false);
    script[1] := Cmd(OLD_PARENT, CLOSE, OLD, true);
    script[2] := Cmd(NEW_PARENT, OPEN, OLD, true);
    script[3] := Cmd(CHIP, ROUTE_WRITE, NEW, true);
    script[4] := Cmd(CHIP, ACTION, OLD, false);
    script[5] := Cmd(CHIP, ACTION, OLD, false);
    length := 6;
    enabled := NEW;
  endif;

  sent := 0;
  waiting := false;
  for n: Side do
    done[n] := 0;
    link[n].count := 0;
    undefine link[n].entry;
  endfor;
  forwards[OLD] := true;
  forwards[NEW] := false;
  for i: Step do executed[i] := 0; endfor;
  failovers := 0;
  dropped := false;
  gave_up := false;
end;

function Finished(): boolean;
begin
  return sent = length & !waiting
       & forall n: Side do done[n] = length & link[n].count = 0 endforall;
end;


-- Controller: sends in script order, and waits where the script says

rule "send"
  !waiting & sent < length
==>
begin
  waiting := script[sent].wait;
  sent := sent + 1;
end;

rule "reply"
  waiting & executed[sent - 1] > 0
==>
begin
  waiting := false;
end;

-- A command to the chip can be dropped after a failover, so the controller
-- may stop waiting at any time
rule "give up"
  waiting & script[sent - 1].may_lose & executed[sent - 1] = 0
==>
begin
  waiting := false;
  gave_up := true;
end;


-- Parents take the controller's commands in order. A parent executes its
-- own, and forwards one for the chip if its mask holds the chip's port.

ruleset n: Side do
  rule "parent takes a command"
    done[n] < sent
  ==>
  var i: Step;
  begin
    i := done[n];
    if script[i].target = Owner(n) then
      forwards[n] := script[i].op = OPEN;
      executed[i] := executed[i] + 1;
    elsif script[i].target = CHIP & forwards[n] then
      link[n].entry[link[n].count] := i;
      link[n].count := link[n].count + 1;
    endif;
    done[n] := done[n] + 1;
  end;

  -- The chip takes the oldest copy on either line, in any interleaving
  rule "chip takes a copy"
    link[n].count > 0
  ==>
  var i: Step;
  begin
    i := link[n].entry[0];
    for j: Step do
      if j + 1 < link[n].count then link[n].entry[j] := link[n].entry[j + 1]; endif;
    endfor;
    link[n].count := link[n].count - 1;
    undefine link[n].entry[link[n].count];
    if enabled = n then
      executed[i] := executed[i] + 1;
      if script[i].op = ROUTE_WRITE then enabled := script[i].port; endif;
    else
      dropped := true;
    endif;
  end;
endruleset;

-- Loss of lock moves the upstream port, and CMD_ENABLE with it, at any time
rule "failover"
  failovers < FAILOVERS
==>
begin
  if enabled = OLD then enabled := NEW; else enabled := OLD; endif;
  failovers := failovers + 1;
end;

startstate "ordered route change"
begin
  Initialise(ORDERED);
end;

startstate "release after a failover"
begin
  Initialise(AFTER_FAILOVER);
end;

-- A finished run starts again, so that only a stuck state is a deadlock
rule "restart"
  Finished()
==>
begin
  Initialise(scenario);
end;

invariant "no command executed twice"
  forall i: Step do executed[i] <= 1 endforall;

cover "release executed in an ordered change"
  scenario = ORDERED & executed[2] = 1 & failovers = 0;
cover "a later command executed through the new parent"
  scenario = ORDERED & executed[6] = 1 & failovers = 0;
cover "a copy dropped at a port without CMD_ENABLE" dropped;
cover "a failover during the ordered change"
  scenario = ORDERED & failovers > 0 & sent > 2 & sent < 5;
cover "the controller gave up a wait" gave_up;
cover "every command executed after a failover"
  scenario = AFTER_FAILOVER & forall i: Step do i >= length | i = 0 | executed[i] = 1 endforall;
