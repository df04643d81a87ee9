-- Upstream output stage of one chip through a failover, cycle by cycle

const
  PACKETS: 4;
  DEPTH: 3;          -- XOFF from 1, one packet may follow it, one slot spare

type
  Port: 0..1;        -- 0 the old parent, 1 the new parent
  Seq: 0..PACKETS-1;
  Count: 0..PACKETS;
  Kind: enum {DATA, FLUSH, REPORT};

  Slot: record
    valid: boolean;
    kind: Kind;
    seq: Seq;
  end;

  Fifo: record
    count: 0..DEPTH;
    entry: array [0..DEPTH-1] of Slot;
  end;

  Phase: enum {RUN, FLUSH_WAIT, RELEASE, DONE};

var
  -- chip
  next_seq: Count;
  local: Slot;                         -- local slot in front of the arbiter
  up: Port;
  hold: boolean;
  release_pending: boolean;            -- ROUTE write seen, read next cycle
  flush_valid: boolean;
  report_valid: boolean;
  output: array [Port] of Slot;        -- flush marker or report of each port
  staged: Slot;                        -- next upstream packet, bound to no port
  far_xoff: array [Port] of boolean;
  started: array [Port] of boolean;    -- a packet started while XOFF was on its way

  -- links and parents
  reverse_alive: boolean;              -- old parent to chip, carries XON/XOFF
  relocked: boolean;
  line: array [Port] of Slot;
  parent: array [Port] of Fifo;

  -- controller
  phase: Phase;
  flush_seen: boolean;
  expect: Count;


function Xoff(p: Port): boolean;
begin
  return parent[p].count >= 1;
end;

procedure Push(p: Port; s: Slot);
begin
  if parent[p].count = DEPTH then error "data FIFO overflow"; endif;
  parent[p].entry[parent[p].count] := s;
  parent[p].count := parent[p].count + 1;
end;

procedure Pop(p: Port);
begin
  for i: 0..DEPTH-2 do parent[p].entry[i] := parent[p].entry[i + 1]; endfor;
  undefine parent[p].entry[DEPTH - 1];
  parent[p].count := parent[p].count - 1;
end;

procedure Deliver(s: Slot);
begin
  switch s.kind
  case DATA:
    if s.seq < expect then error "duplicate or reordered packet"; endif;
    if s.seq > expect then error "packet overtaken or lost"; endif;
    expect := s.seq + 1;
  case FLUSH:
    if phase = FLUSH_WAIT then phase := RELEASE; else flush_seen := true; endif;
  case REPORT:
    if phase != RUN then error "unexpected failover report"; endif;
    phase := FLUSH_WAIT;
    if flush_seen then phase := RELEASE; endif;
  endswitch;
end;


-- One clock of the chip. The inputs of the cycle are the rule's parameters:
-- lose (the old parent's receiver path drops lock), arrive[p] (the start of
-- packet on line p is decoded), drain[p] (parent p forwards its oldest packet),
-- flow[p] (parent p's receive state reaches the chip), write (the controller's
-- releasing ROUTE write reaches the chip) and relock.

ruleset lose: boolean; arrive0: boolean; arrive1: boolean; drain0: boolean;
        drain1: boolean; flow0: boolean; flow1: boolean; write: boolean;
        relock: boolean do
rule "cycle"
  (!lose | (reverse_alive & !relocked & up = 0))
  & (!arrive0 | line[0].valid) & (!arrive1 | line[1].valid)
  & (!drain0 | parent[0].count > 0) & (!drain1 | parent[1].count > 0)
  & (!flow0 | (reverse_alive & far_xoff[0] != Xoff(0)))
  & (!flow1 | far_xoff[1] != Xoff(1))
  & (!write | phase = RELEASE)
  & (!relock | (!reverse_alive & phase = DONE & !relocked))
==>
var take: array [Port] of boolean;
    ready: array [Port] of boolean;
    free: array [Port] of boolean;
    start_staged: boolean;
    start_port: Port;
    start_packet: Slot;
    sent: array [Port] of Slot;
    loaded: boolean;
    failover: boolean;
begin
  -- transmitters take their output register only under XON
  -- The upstream packet is handed to a port only when it starts, so a
  -- failover before that sends it on the new port after the hold.
  for p: Port do
    ready[p] := !far_xoff[p] & !line[p].valid & !(started[p] & Xoff(p));
    take[p] := output[p].valid & ready[p];
    sent[p] := output[p];
    free[p] := !output[p].valid | take[p];
  endfor;
  start_staged := staged.valid & ready[up] & !output[up].valid & !hold;

  -- route control, a failover acts in the cycle the lock drops
  failover := lose;
  if release_pending then
    hold := false;
    release_pending := false;
  endif;
  if write then
    release_pending := true;
    phase := DONE;
  endif;

  start_port := up;
  start_packet := staged;

  -- output loads: flush marker, report, then the staged upstream packet
  for p: Port do
    if free[p] then
      if flush_valid & p = 0 then
        output[p].valid := true; output[p].kind := FLUSH; undefine output[p].seq;
        flush_valid := false;
      elsif report_valid & p = 1 then
        output[p].valid := true; output[p].kind := REPORT; undefine output[p].seq;
        report_valid := false;
      elsif take[p] then
        undefine output[p];
        output[p].valid := false;
      endif;
    endif;
  endfor;
  loaded := false;
  if (!staged.valid | start_staged) & local.valid & !hold then
    staged := local;
    loaded := true;
  elsif start_staged then
    undefine staged;
    staged.valid := false;
  endif;

  -- lines: a taken register starts on the line, a decoded start-of-packet
  -- counts in the parent's FIFO
  for p: Port do
    if (p = 0 & arrive0) | (p = 1 & arrive1) then
      Push(p, line[p]);
      undefine line[p];
      line[p].valid := false;
    endif;
  endfor;
  for p: Port do
    if take[p] then
      line[p] := sent[p];
      if Xoff(p) then started[p] := true; endif;
    endif;
  endfor;
  if start_staged then
    line[start_port] := start_packet;
    if Xoff(start_port) then started[start_port] := true; endif;
  endif;

  -- parents forward upstream
  if drain0 then Deliver(parent[0].entry[0]); Pop(0); endif;
  if drain1 then Deliver(parent[1].entry[0]); Pop(1); endif;

  -- flow control and lock
  if flow0 then far_xoff[0] := Xoff(0); started[0] := false; endif;
  if flow1 then far_xoff[1] := Xoff(1); started[1] := false; endif;
  -- the far-end state of an unlocked port is XON from the next cycle, over
  -- any state decoded in this one
  if failover then
    reverse_alive := false;
    far_xoff[0] := false;
    started[0] := false;
    up := 1;
    hold := true;
    flush_valid := true;
    report_valid := true;
  endif;
  if relock then
    reverse_alive := true;
    relocked := true;
  endif;

  -- local source refill
  if loaded | !local.valid then
    if next_seq < PACKETS then
      local.valid := true; local.kind := DATA; local.seq := next_seq;
      next_seq := next_seq + 1;
    else
      undefine local;
      local.valid := false;
    endif;
  endif;
end;
endruleset;

-- The controller clears hold when the old parent's FIFO reads empty. The
-- start-of-packet of a packet on the line is decoded long before the read
-- arrives, so that packet is counted. A packet still in the output register is
-- not.
rule "read old parent FIFO level"
  phase = FLUSH_WAIT & parent[0].count = 0 & !line[0].valid
==>
begin
  phase := RELEASE;
end;

function Quiet(): boolean;
begin
  if phase != DONE | hold | release_pending | next_seq != PACKETS | local.valid then
    return false;
  endif;
  if expect != PACKETS then return false; endif;
  for p: Port do
    if line[p].valid | parent[p].count != 0 | output[p].valid then return false; endif;
  endfor;
  return !staged.valid;
end;

startstate "chip under the old parent"
begin
  next_seq := 0;
  undefine local;
  local.valid := false;
  undefine staged;
  staged.valid := false;
  up := 0;
  hold := false;
  release_pending := false;
  flush_valid := false;
  report_valid := false;
  for p: Port do
    undefine output[p];
    output[p].valid := false;
    far_xoff[p] := false;
    started[p] := false;
    undefine line[p];
    line[p].valid := false;
    undefine parent[p];
    parent[p].count := 0;
  endfor;
  reverse_alive := true;
  relocked := false;
  phase := RUN;
  flush_seen := false;
  expect := 0;
end;

rule "finished"
  Quiet()
==>
begin
  -- start again, so that only a stuck state counts as a deadlock
  next_seq := 0;
  up := 0;
  undefine output;
  for p: Port do
    output[p].valid := false;
    far_xoff[p] := false;
    started[p] := false;
  endfor;
  reverse_alive := true;
  relocked := false;
  phase := RUN;
  flush_seen := false;
  expect := 0;
end;

liveness "traffic drains" Quiet();

invariant "no flush marker waits behind the XOFF of a dead line"
  reverse_alive | !output[0].valid | !far_xoff[0];

cover "upstream packet waits through a failover" hold & staged.valid & up = 1;
cover "flush marker in the old parent's spare slot"
  parent[0].count = DEPTH & parent[0].entry[DEPTH - 1].kind = FLUSH;
