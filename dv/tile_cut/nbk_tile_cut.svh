// One-way link cut tile test, included in the tile testbench module

// The cut link is the upstream link of the route tests' chip, whose north and
// west transmitters the route monitors already watch
localparam int CUT_CHIP = ROUTE_CHIP;

typedef struct {
  int child;
  int parent;
  int port;
  int old_up;
  int new_up;
  longint report_when;
  longint hold_sent_when;
  longint released_when;
  int first_level;
  int pkt_out;
  int pkt_in;
  int aborts;
  int lock_losses;
  int lost;
} cut_recovery_t;

task automatic wait_lock_lost_report(int k, int port, int limit, string what);
  /*verilator no_inline_task*/
  longint started = now_edge();
  while (reports_of(k, NBK_ERR_LOCK_LOST, port) == 0 && now_edge() - started < limit)
    wait_cycles(NBK_CLOCKS_PER_CHAR);
  check(reports_of(k, NBK_ERR_LOCK_LOST, port) > 0,
        $sformatf("%s: no LOCK_LOST report of chip %0d port %0d within %0d cycles", what, k, port,
                  limit));
endtask

// The controller's recovery from a cut of the line from chip c to its parent.
// The hold write goes down the working line and its reply into the dead one,
// so we never wait for that reply. The releasing write's reply is the first
// packet on the new port, and only then does the new parent forward commands.
task automatic recover_one_way_cut(int c, int new_up, int limit, string what,
                                   output cut_recovery_t r);
  /*verilator no_inline_task*/
  logic [3:0] mask = 4'(1 << new_up);
  logic [31:0] value;
  bit error;
  bit ok;
  int q = neighbour(c, new_up);
  int toward = (new_up + 2) % 4;
  r.child = c;
  r.parent = parent[c];
  r.port = parent_port[c];
  r.old_up = up_port[c];
  r.new_up = new_up;

  wait_lock_lost_report(r.parent, r.port, limit, what);
  r.report_when = now_edge();

  // Hold. Its reply goes into the dead line, and check_cut finds it there as
  // the last packet, so a copy of it at the controller fails.
  send_unanswered(make_cmd(c, 1, NBK_REG_ROUTE, 32'(model.regs[c][NBK_REG_ROUTE][3:0]) | 32'h100));
  r.hold_sent_when = now_edge();

  // Every packet the parent took from the child has left it
  r.first_level = -1;
  do begin
    read_reg(r.parent, port_reg(r.port, NBK_PREG_FIFO_LEVEL), value);
    if (r.first_level < 0) r.first_level = int'(value[3:0]);
  end while (value[3:0] != 0 && now_edge() - r.report_when < limit);
  check(value[3:0] == 0, $sformatf("%s: chip %0d FIFO_LEVEL of port %0d stays %0d", what,
                                   r.parent, r.port, value[3:0]));

  if (model.regs[q][NBK_REG_ROUTE][toward])
    write_reg(q, NBK_REG_ROUTE, model.regs[q][NBK_REG_ROUTE] & ~(32'b1 << toward));

  // Releasing write down the old path, reply up the new one
  command(c, model.chip_id[c], 1, NBK_REG_ROUTE, 32'(mask), value, error, ok);
  r.released_when = now_edge();
  check(ok && !error && value[8:0] == 9'(mask) && value[14] && int'(value[13:12]) == r.old_up,
        $sformatf("%s: chip %0d releasing ROUTE write replied %08h error %0d ok %0d", what, c,
                  value, error, ok));
  model.note_write(c, NBK_REG_ROUTE, 32'(mask));
  model.regs[c][NBK_REG_CMD_ENABLE] = 32'b1 << new_up;
  move_chip(c, new_up);

  // Commands through the new parent only
  write_reg(q, NBK_REG_COMMAND_MASK, model.regs[q][NBK_REG_COMMAND_MASK] | (32'b1 << toward));
  write_reg(r.parent, NBK_REG_COMMAND_MASK,
            model.regs[r.parent][NBK_REG_COMMAND_MASK] & ~(32'b1 << r.port));
  expect_reg(c, NBK_REG_ROUTE, 32'(mask) | (32'(new_up) << 12) | (32'b1 << 14));

  // The loss on the cut line
  read_port_counter(c, r.old_up, NBK_PREG_PKT_OUT, r.pkt_out);
  read_port_counter(r.parent, r.port, NBK_PREG_PKT_IN, r.pkt_in);
  read_port_counter(r.parent, r.port, NBK_PREG_ABORT, r.aborts);
  read_port_counter(r.parent, r.port, NBK_PREG_LOCK_LOSS, r.lock_losses);
  r.lost = r.pkt_out - r.pkt_in;
endtask

function automatic bit cut_packet_seen(int k, rx_packet_t p, int hops);
  foreach (model.seen[k][i])
    if (model.seen[k][i].kind == p.kind &&
        model.seen[k][i].bits[NBK_PKT_HOP_LO-1:8] == p.bits[NBK_PKT_HOP_LO-1:8] &&
        int'(model.seen[k][i].bits[NBK_PKT_HOP_HI:NBK_PKT_HOP_LO]) ==
        int'(p.bits[NBK_PKT_HOP_HI:NBK_PKT_HOP_LO]) + hops)
      return 1;
  return 0;
endfunction

function automatic bit is_hold_reply(rx_packet_t p);
  return p.kind == NBK_KIND_CTRL && p.bits[NBK_PKT_SUB_HI:NBK_PKT_SUB_LO] == NBK_SUB_REPLY &&
         p.bits[NBK_REPLY_ADDR_HI:NBK_REPLY_ADDR_LO] == NBK_REG_ROUTE &&
         p.bits[NBK_REPLY_DATA_LO + 8];
endfunction

// Packets the chip started on the line from `cut` on, as the monitor on its
// transmitter saw them, and those in progress at the far receiver then
function automatic void dead_line_packets(ref rx_packet_t line_q [$], input longint cut,
                                          input int delay, ref rx_packet_t started [$],
                                          output int in_progress);
  in_progress = 0;
  started.delete();
  foreach (line_q[i]) begin
    automatic longint arrival = line_q[i].when + delay;
    if (arrival + 9 * NBK_CLOCKS_PER_CHAR <= cut) continue;
    started.push_back(line_q[i]);
    if (arrival <= cut) in_progress++;
  end
endfunction

// After a recovery: the lost packets are exactly those the chip started on
// the dead line up to its hold reply, the scoreboard finds nothing else
// missing, duplicated or out of order, and the counters give their number
task automatic check_cut(string what, longint cut, int cut_line, cut_recovery_t r,
                         ref rx_packet_t old_line [$], ref rx_packet_t new_line [$],
                         output int in_progress);
  /*verilator no_inline_task*/
  int c = r.child;
  int lost_hits = 0;
  int lost_records = 0;
  int checked;
  rx_packet_t started [$];
  dead_line_packets(old_line, cut, line_cycles[cut_line] + 1, started, in_progress);
  foreach (started[i]) begin
    automatic rx_packet_t p = started[i];
    automatic int k = model.index_of_id(p.bits[NBK_PKT_CHIP_HI:NBK_PKT_CHIP_LO]);
    check(k == c, $sformatf("%s: packet of chip %0d on the cut line: %s", what, k,
                            packet_str(p.kind, p.bits)));
    if (k != c || is_hold_reply(p)) continue;
    if (cut_packet_seen(k, p, depth[c])) begin
      fail($sformatf("%s: packet started on the dead line reached the controller: %s", what,
                     packet_str(p.kind, p.bits)));
      continue;
    end
    if (p.kind == NBK_KIND_CTRL) begin
      fail($sformatf("%s: control packet lost on the dead line: %s", what,
                     packet_str(p.kind, p.bits)));
      continue;
    end
    begin
      automatic logic [23:0] stamp = p.bits[NBK_HIT_STAMP_HI:NBK_HIT_STAMP_LO];
      automatic bit known;
      automatic int epoch;
      automatic logic [31:0] now_time = model.tile_time(k, now_edge(), known, epoch);
      automatic longint when = now_edge() - longint'(24'(now_time[23:0] - stamp));
      lost_hits++;
      model.allow_loss(k, (model.loss_from[k] >= 0 && model.loss_from[k] < when) ?
                       model.loss_from[k] : when,
                       (model.loss_to[k] > when) ? model.loss_to[k] : when);
    end
  end

  // The scoreboard finds the rest of the streams whole and in order
  checked = compare_all(what);
  for (int k = 0; k < CHIPS; k++) lost_records += model.lost[k];
  $display("%s: %0d packets started on the dead line, %0d in progress at the cut, %0d hits lost, scoreboard %0d lost",
           what, started.size(), in_progress, lost_hits, lost_records);
  $display("%s: PKT_OUT %0d PKT_IN %0d ABORT %0d LOCK_LOSS %0d, loss %0d", what, r.pkt_out,
           r.pkt_in, r.aborts, r.lock_losses, r.lost);
  check(checked >= CHIPS * 10, $sformatf("%s: only %0d records checked", what, checked));
  check(lost_records == lost_hits && model.lost[c] == lost_records,
        $sformatf("%s: the scoreboard lost %0d records, %0d of chip %0d; the line lost %0d hits",
                  what, lost_records, model.lost[c], c, lost_hits));

  foreach (model.seen_errors[r.parent][i])
    $display("%s: chip %0d error report class %0d at the controller %0d cycles after the cut", what,
             r.parent, model.seen_errors[r.parent][i].bits[NBK_ERR_CLASS_HI:NBK_ERR_CLASS_LO],
             model.seen_errors[r.parent][i].when - cut);

  // The specification's count against the scoreboard and the hold reply
  check(r.lost == lost_records + 1,
        $sformatf("%s: PKT_OUT - PKT_IN = %0d, the scoreboard lost %0d records and the hold reply",
                  what, r.lost, lost_records));
  check(reports_of(r.parent, NBK_ERR_LOCK_LOST) == 1 &&
        reports_of(r.parent, NBK_ERR_LOCK_LOST, r.port) == 1,
        $sformatf("%s: chip %0d LOCK_LOST reports count %0d events", what, r.parent,
                  reports_of(r.parent, NBK_ERR_LOCK_LOST)));

  // Bounded: nothing on the dead line after the hold reply, which left
  // before the releasing write arrived
  check(started.size() > 0 && is_hold_reply(started[started.size() - 1]),
        $sformatf("%s: the last packet on the dead line is not the hold reply", what));
  foreach (started[i])
    check(started[i].when < r.released_when,
          $sformatf("%s: packet started on the dead line at %0d, after the release at %0d: %s",
                    what, started[i].when, r.released_when,
                    packet_str(started[i].kind, started[i].bits)));
  check(started.size() <= int'((r.released_when - cut) / (9 * NBK_CLOCKS_PER_CHAR)) + 1,
        $sformatf("%s: %0d packets lost in %0d cycles", what, started.size(),
                  r.released_when - cut));

  // The releasing reply opened the new line
  check(new_line.size() > 0 && new_line[0].kind == NBK_KIND_CTRL &&
        new_line[0].bits[NBK_PKT_SUB_HI:NBK_PKT_SUB_LO] == NBK_SUB_REPLY &&
        new_line[0].bits[NBK_REPLY_ADDR_HI:NBK_REPLY_ADDR_LO] == NBK_REG_ROUTE &&
        !new_line[0].bits[NBK_REPLY_DATA_LO + 8],
        $sformatf("%s: the first packet on the new line is not the releasing reply: %s", what,
                  new_line.size() > 0 ? packet_str(new_line[0].kind, new_line[0].bits) : "none"));
endtask

task automatic expect_no_failover(string what, int c, int refused_before);
  /*verilator no_inline_task*/
  logic [31:0] value;
  read_reg(c, NBK_REG_STATUS, value);
  check(!value[6] && !value[7],
        $sformatf("%s: chip %0d STATUS %08h, expected no hold and no failover", what, c, value));
  read_reg(c, NBK_REG_HOLD_REFUSED, value);
  check(int'(value) == refused_before,
        $sformatf("%s: HOLD_REFUSED moved by %0d", what, int'(value) - refused_before));
endtask

// The line from the chip to its parent dies inside a packet while every chip
// streams. Then the north line is mended and the west line, now the chip's
// upstream, dies while the chip itself is quiet, and the chip goes back north.
task automatic test_cut_one_way();
  /*verilator no_inline_task*/
  string what = "one-way cut";
  int c = CUT_CHIP;
  int north_line;
  int west_line;
  int in_progress;
  int sops;
  longint first;
  longint cut;
  logic [31:0] value;
  int refused;
  rx_packet_t old_line [$];
  rx_packet_t new_line [$];
  cut_recovery_t r;
  bring_up();
  north_line = line_into(parent[c], parent_port[c]);
  west_line = line_into(neighbour(c, NBK_PORT_WEST), NBK_PORT_EAST);
  check(up_port[c] == NBK_PORT_NORTH && neighbour(c, NBK_PORT_WEST) >= 0,
        $sformatf("%s: chip %0d is not below its north neighbour with a west neighbour", what, c));
  route_write(c, (32'b1 << NBK_PORT_NORTH) | (32'b1 << NBK_PORT_WEST), NBK_PORT_NORTH, what);
  read_reg(c, NBK_REG_HOLD_REFUSED, value);
  refused = int'(value);

  // Every chip streams through cut and recovery. A burst on every chip backs
  // up the controller's link, so the old parent still holds packets of the
  // chip at the cut and some of them follow its LOCK_LOST report upward.
  model.start_window();
  sync_tile();
  first = now_edge() + 200;
  random_hits(40, first, 36000);
  for (int k = 0; k < CHIPS; k++)
    for (int ch = 0; ch < NCH; ch++)
      for (int n = 0; n < 6; n++)
        disc_pulse(k, ch, first + 2000 + n * 1200 + ch * 37 + k * 11, random_offset());
  wait_cycles(6000);
  u_route_north.rx_q.delete();
  u_route_west.rx_q.delete();

  // Cut four characters into a packet of the chip
  sops = u_route_north.sops_received;
  while (u_route_north.sops_received == sops) @(posedge clk);
  wait_cycles(4 * NBK_CLOCKS_PER_CHAR);
  line_cut[north_line] = 1;
  cut = now_edge();
  $display("[%0t] %s: line %0d from chip %0d to chip %0d cut at edge %0d", $time, what,
           north_line, c, parent[c], cut);
  recover_one_way_cut(c, NBK_PORT_WEST, 30000, what, r);
  $display("%s: LOCK_LOST report %0d, hold sent %0d, released %0d cycles after the cut, first FIFO_LEVEL %0d",
           what, r.report_when - cut, r.hold_sent_when - cut, r.released_when - cut,
           r.first_level);
  wait_cycles(12000);
  drain(20000);
  old_line = u_route_north.rx_q;
  new_line = u_route_west.rx_q;
  check_cut(what, cut, north_line, r, old_line, new_line, in_progress);
  check(r.aborts == in_progress && in_progress == 1,
        $sformatf("%s: ABORT reads %0d with %0d packets in progress at the cut", what, r.aborts,
                  in_progress));
  check(r.lock_losses == 1, $sformatf("%s: LOCK_LOSS reads %0d", what, r.lock_losses));
  expect_no_failover(what, c, refused);
  allow_reports(r.parent, '{NBK_ERR_CODE, NBK_ERR_LOCK_LOST, NBK_ERR_PACKET_ABORT});
  only_allowed_reports(what);
  mark_compared();

  // The north line comes back and the old parent locks again
  what = "one-way cut, back north";
  line_cut[north_line] = 0;
  wait_cycles(3000);
  read_reg(r.parent, NBK_REG_STATUS, value);
  check(value[r.port], $sformatf("%s: chip %0d STATUS %08h, port %0d not locked again", what,
                                 r.parent, value, r.port));
  check_nothing_since_compare(what);

  // The other chips stream; the chip is quiet at the cut and sends again
  // after its recovery
  model.start_window();
  first = now_edge() + 200;
  for (int k = 0; k < CHIPS; k++) begin
    if (k == c) continue;
    for (int ch = 0; ch < NCH; ch++)
      for (int n = 0; n < 3; n++)
        disc_pulse(k, ch, first + n * 4000 + ch * 97 + k * 13, random_offset());
  end
  for (int ch = 0; ch < NCH; ch++) disc_pulse(c, ch, first + 30000 + ch * 53, random_offset());
  wait_cycles(3000);
  u_route_north.rx_q.delete();
  u_route_west.rx_q.delete();
  line_cut[west_line] = 1;
  cut = now_edge();
  $display("[%0t] %s: line %0d from chip %0d to chip %0d cut at edge %0d", $time, what, west_line,
           c, parent[c], cut);
  recover_one_way_cut(c, NBK_PORT_NORTH, 30000, what, r);
  $display("%s: LOCK_LOST report %0d, hold sent %0d, released %0d cycles after the cut, first FIFO_LEVEL %0d",
           what, r.report_when - cut, r.hold_sent_when - cut, r.released_when - cut,
           r.first_level);
  while (now_edge() < first + 32000) wait_cycles(1000);
  drain(10000);
  old_line = u_route_west.rx_q;
  new_line = u_route_north.rx_q;
  check_cut(what, cut, west_line, r, old_line, new_line, in_progress);
  check(r.aborts == 0 && in_progress == 0 && r.lost == 1,
        $sformatf("%s: ABORT reads %0d with %0d packets in progress at the cut, %0d packets lost",
                  what, r.aborts, in_progress, r.lost));
  check(r.lock_losses == 1, $sformatf("%s: LOCK_LOSS reads %0d", what, r.lock_losses));
  expect_no_failover(what, c, refused);
  allow_reports(r.parent, '{NBK_ERR_CODE, NBK_ERR_LOCK_LOST});
  only_allowed_reports(what);
endtask

// -------------------------------------------------------------------
// A cut while the child's command queue is backed up
// -------------------------------------------------------------------

// The rogue on the chip's free south port stands for a chip below it. The
// chip forwards every command for another ID there, and a PRBS mode on that
// port makes them wait in its command queue until PORT_TEST_TIME has passed.
localparam int QUEUE_TEST_TIME = 24000;
localparam int QUEUE_PILE = 3;
localparam logic [6:0] QUEUE_BELOW_ID = ROGUE_ID;

// Two queue events closer than this are not ordered by the model
localparam int QUEUE_MARGIN = 100;

// A start-of-packet is decoded within 52 cycles of its arrival edge
localparam int QUEUE_SOP_DECODE = 52;

// One command through a downstream transmitter, with a flow-control character
localparam int QUEUE_COMMAND_TIME = NBK_CLOCKS_PER_PACKET + NBK_CLOCKS_PER_CHAR;

typedef struct {
  logic [63:0] bits;
  longint sop_at;
  longint end_at;
  bit forwarded;
  longint leave;
  bit dropped;
} queued_command_t;

function automatic bit is_command_packet(rx_packet_t p);
  return p.crc_ok && p.kind == NBK_KIND_CTRL &&
         p.bits[NBK_PKT_SUB_HI:NBK_PKT_SUB_LO] == NBK_SUB_COMMAND;
endfunction

function automatic logic [63:0] below_command(int number);
  return make_command(QUEUE_BELOW_ID, 1, NBK_REG_SCRATCH, 32'hC0DE_0000 + 32'(number));
endfunction

function automatic string command_str(logic [63:0] p);
  return $sformatf("%s %02h of chip ID %0d, data %08h", p[NBK_CMD_WRITE] ? "write" : "read",
                   p[NBK_CMD_ADDR_HI:NBK_CMD_ADDR_LO], p[NBK_PKT_CHIP_HI:NBK_PKT_CHIP_LO],
                   p[NBK_CMD_DATA_HI:NBK_CMD_DATA_LO]);
endfunction

// The rogue's line comes up and the chip's south receiver locks on it
task automatic queue_enable_below(int c, string what);
  /*verilator no_inline_task*/
  longint started = now_edge();
  line_cycles[ROGUE_LINE] = $urandom_range(0, 12);
  line_phase[ROGUE_LINE] = random_phase();
  rogue_enable = 1;
  while (!rogue_drive) @(posedge clk);
  while (!u_rogue.rx_locked && now_edge() - started < 3000) @(posedge clk);
  wait_cycles(1000);
  check(u_rogue.rx_locked, $sformatf("%s: the rogue did not lock on chip %0d's port %0d", what,
                                     c, ROGUE_PORT));
  expect_reg(c, NBK_REG_STATUS, 32'b1 << ROGUE_PORT, 32'b1 << ROGUE_PORT);
endtask

// PRBS on the port below, as the rogue receives it: the commit edges of the
// character that starts the mode and of the first one after it
function automatic void queue_prbs_window(output longint start, output longint stop);
  int first = -1;
  start = -1;
  stop = -1;
  foreach (u_rogue.char_log[i])
    if (!u_rogue.char_log[i].k && !u_rogue.char_log[i].code_err) begin
      first = i;
      break;
    end
  if (first < 0) return;
  start = u_rogue.char_log[first].when - NBK_CLOCKS_PER_CHAR;
  for (int i = first; i < u_rogue.char_log.size(); i++)
    if (u_rogue.char_log[i].k && u_rogue.char_log[i].data inside {NBK_K_XON, NBK_K_XOFF}) begin
      stop = u_rogue.char_log[i].when;
      return;
    end
endfunction

// Command queue of the chip's upstream port, replayed from the commands its
// parent sent down. Four slots count from the start-of-packet, a packet that
// finds the queue full at its start and still full at its end is dropped,
// and a command leaves when it is executed or, if forwarded, when the
// transmitter below takes it (the rogue sees it arrive). Commands after the
// releasing write has moved CMD_ENABLE are left out. Returns 0 when two
// events are too close to be ordered.
function automatic bit queue_model(string what, ref rx_packet_t sent [$], input int delay,
                                   input longint enable_off, ref rx_packet_t below [$],
                                   ref queued_command_t commands [$]);
  queued_command_t held [$];
  int taken_below = 0;
  bit decided = 1;
  commands.delete();
  foreach (sent[i]) begin
    automatic queued_command_t q;
    if (!is_command_packet(sent[i])) continue;
    q.bits = sent[i].bits;
    q.sop_at = sent[i].when + delay + QUEUE_SOP_DECODE;
    q.end_at = q.sop_at + (NBK_CHARS_PER_PACKET - 1) * NBK_CLOCKS_PER_CHAR;
    q.forwarded = q.bits[NBK_PKT_CHIP_HI:NBK_PKT_CHIP_LO] != model.chip_id[CUT_CHIP];
    q.dropped = 0;
    q.leave = -1;
    if (q.sop_at > enable_off - QUEUE_MARGIN) begin
      if (q.sop_at < enable_off + QUEUE_MARGIN) begin
        fail($sformatf("%s: queue model: %s decoded at %0d, CMD_ENABLE moves at %0d", what,
                       command_str(q.bits), q.sop_at, enable_off));
        decided = 0;
      end
      break;
    end

    // Leaves before its start-of-packet, between it and its end, or after
    foreach (held[h])
      if ((held[h].leave > q.sop_at - QUEUE_MARGIN && held[h].leave < q.sop_at + QUEUE_MARGIN) ||
          (held[h].leave > q.end_at - QUEUE_MARGIN && held[h].leave < q.end_at + QUEUE_MARGIN)) begin
        fail($sformatf("%s: queue model: a command leaves at %0d, %s is decoded from %0d to %0d",
                       what, held[h].leave, command_str(q.bits), q.sop_at, q.end_at));
        decided = 0;
      end
    while (held.size() > 0 && held[0].leave < q.sop_at) void'(held.pop_front());
    if (held.size() >= NBK_CMD_QUEUE_PACKETS) begin
      while (held.size() > 0 && held[0].leave < q.end_at) void'(held.pop_front());
      if (held.size() >= NBK_CMD_QUEUE_PACKETS) q.dropped = 1;
    end

    if (!q.dropped) begin
      automatic longint ahead = (held.size() > 0) ? held[held.size() - 1].leave : q.end_at;
      if (q.forwarded) begin
        if (taken_below >= below.size()) begin
          fail($sformatf("%s: queue model: %s kept in the queue never reached the port below",
                         what, command_str(q.bits)));
          decided = 0;
          q.leave = ahead + QUEUE_COMMAND_TIME;
        end else begin
          q.leave = below[taken_below].when - 1;
          taken_below++;
        end
      end else begin
        q.leave = ((ahead > q.end_at) ? ahead : q.end_at) + 8;
      end
      held.push_back(q);
    end
    commands.push_back(q);
  end
  return decided;
endfunction

// The controller's recovery of the chip from the cut, with the releasing
// write sent again when it gets no reply within the longest wait a command
// can have in the chip's queue
task automatic recover_cut_resend(int c, int new_up, int limit, string what,
                                  output cut_recovery_t r, output longint first_release,
                                  output longint second_release, output bit complete);
  /*verilator no_inline_task*/
  logic [3:0] mask = 4'(1 << new_up);
  logic [31:0] value;
  bit error;
  bit ok;
  int q = neighbour(c, new_up);
  int toward = (new_up + 2) % 4;
  int release_wait = QUEUE_TEST_TIME + NBK_CMD_QUEUE_PACKETS * QUEUE_COMMAND_TIME + 4000;
  bit replied = 0;
  rx_packet_t reply;
  r.child = c;
  r.parent = parent[c];
  r.port = parent_port[c];
  r.old_up = up_port[c];
  r.new_up = new_up;
  first_release = -1;
  second_release = -1;
  complete = 0;

  wait_lock_lost_report(r.parent, r.port, limit, what);
  r.report_when = now_edge();
  if (reports_of(r.parent, NBK_ERR_LOCK_LOST, r.port) == 0) return;

  // Hold, unanswered: its reply goes into the dead line
  send_unanswered(make_cmd(c, 1, NBK_REG_ROUTE, 32'(model.regs[c][NBK_REG_ROUTE][3:0]) | 32'h100));
  r.hold_sent_when = now_edge();

  // Every packet the parent took from the child has left it
  r.first_level = -1;
  do begin
    command(r.parent, model.chip_id[r.parent], 0, port_reg(r.port, NBK_PREG_FIFO_LEVEL), 32'h0,
            value, error, ok);
    if (!ok) return;
    if (r.first_level < 0) r.first_level = int'(value[3:0]);
  end while (value[3:0] != 0 && now_edge() - r.report_when < limit);
  check(value[3:0] == 0, $sformatf("%s: chip %0d FIFO_LEVEL of port %0d stays %0d", what,
                                   r.parent, r.port, value[3:0]));

  if (model.regs[q][NBK_REG_ROUTE][toward])
    write_reg(q, NBK_REG_ROUTE, model.regs[q][NBK_REG_ROUTE] & ~(32'b1 << toward));

  // Releasing write down the old path, again if it gets no reply in time
  while (replies.size() > 0) begin
    automatic rx_packet_t p = replies.pop_front();
    fail($sformatf("%s: reply before the releasing write: %s", what, packet_str(p.kind, p.bits)));
  end
  for (int attempt = 0; attempt < 2 && !replied; attempt++) begin
    automatic longint sent = now_edge();
    if (attempt == 1) begin
      check(reports_of(c, NBK_ERR_FAILOVER) == 0,
            $sformatf("%s: FAILOVER report of chip %0d before the resend", what, c));
      second_release = sent;
    end else first_release = sent;
    u_ctl.send_packet(NBK_KIND_CTRL, make_command(model.chip_id[c], 1, NBK_REG_ROUTE, 32'(mask)));
    while (!replied && now_edge() - sent < release_wait) begin
      @(posedge clk);
      while (replies.size() > 0) begin
        automatic rx_packet_t p = replies.pop_front();
        if (p.bits[NBK_PKT_CHIP_HI:NBK_PKT_CHIP_LO] == model.chip_id[c] &&
            p.bits[NBK_REPLY_ADDR_HI:NBK_REPLY_ADDR_LO] == NBK_REG_ROUTE && !replied) begin
          replied = 1;
          reply = p;
        end else begin
          fail($sformatf("%s: unexpected reply while the releasing write is open: %s", what,
                         packet_str(p.kind, p.bits)));
        end
      end
    end
  end
  r.released_when = now_edge();

  // One releasing write owes the reply taken above, and one sent again means
  // the first was dropped without a reply
  if (replied) commands_sent++;
  if (second_release >= 0) expect_no_reply(make_cmd(c, 1, NBK_REG_ROUTE, 32'(mask)));
  if (!replied) begin
    fail($sformatf("%s: chip %0d sent no reply to the releasing write, sent at %0d and again at %0d",
                   what, c, first_release, second_release));
    return;
  end
  value = reply.bits[NBK_REPLY_DATA_HI:NBK_REPLY_DATA_LO];
  check(!reply.bits[NBK_REPLY_ERROR] && value[8:0] == 9'(mask) && value[14] &&
        int'(value[13:12]) == r.old_up &&
        reply.bits[NBK_PKT_HOP_HI:NBK_PKT_HOP_LO] == 5'(depth[q] + 1),
        $sformatf("%s: chip %0d releasing ROUTE write replied %s", what, c,
                  packet_str(reply.kind, reply.bits)));
  model.note_write(c, NBK_REG_ROUTE, 32'(mask));
  model.regs[c][NBK_REG_CMD_ENABLE] = 32'b1 << new_up;
  move_chip(c, new_up);

  // Commands through the new parent only
  write_reg(q, NBK_REG_COMMAND_MASK, model.regs[q][NBK_REG_COMMAND_MASK] | (32'b1 << toward));
  write_reg(r.parent, NBK_REG_COMMAND_MASK,
            model.regs[r.parent][NBK_REG_COMMAND_MASK] & ~(32'b1 << r.port));
  complete = 1;
endtask

// The line from the chip to its parent dies while three commands for the
// chip below wait in the chip's command queue behind that chip's port in
// PRBS mode. Two of them hold the queue at XOFF before the cut. The parent
// must give up the XOFF when it loses lock and forward the third, the hold
// write and the releasing write, which finds the queue full and is dropped.
// The controller sends it again after the longest wait in the queue.
task automatic test_cut_queue();
  /*verilator no_inline_task*/
  string what = "cut queue";
  int c = CUT_CHIP;
  int up_line;
  int down_line;
  int in_progress;
  int sops;
  int parent_from;
  int below_from;
  int north_from;
  int west_from;
  int overflow_before;
  int overflow_after;
  int aborts_before;
  int losses_before;
  int refused;
  int predicted_drops = 0;
  int queued_at_cut = 0;
  int lost_hits = 0;
  int lost_records = 0;
  int lost_reports = 0;
  int lost_overflow_events = 0;
  int hold_replies = 0;
  int checked;
  int total_out;
  longint first;
  longint xoff_at;
  longint cut;
  longint prbs_start;
  longint prbs_stop;
  longint first_release;
  longint second_release;
  longint enable_off;
  logic [63:0] releasing;
  logic [7:0] after_release [$];
  bit complete;
  logic [31:0] value;
  cut_recovery_t r;
  rx_packet_t sent_down [$];
  rx_packet_t below [$];
  rx_packet_t below_own [$];
  rx_packet_t started [$];
  rx_packet_t north_replies [$];
  rx_packet_t west_replies [$];
  queued_command_t commands [$];

  bring_up();
  up_line = line_into(parent[c], parent_port[c]);
  down_line = line_into(c, up_port[c]);
  check(up_port[c] == NBK_PORT_NORTH && neighbour(c, NBK_PORT_WEST) >= 0 && c == ROGUE_CHIP &&
        ROGUE_PORT != NBK_PORT_NORTH && ROGUE_PORT != NBK_PORT_WEST,
        $sformatf("%s: chip %0d is not below its north neighbour with a west neighbour and the rogue",
                  what, c));

  // The chip forwards to the port below, whose mode lasts QUEUE_TEST_TIME
  queue_enable_below(c, what);
  write_reg(c, NBK_REG_COMMAND_MASK, 32'b1 << ROGUE_PORT);
  write_reg(c, NBK_REG_PORT_TEST_TIME, QUEUE_TEST_TIME);
  read_reg(c, NBK_REG_HOLD_REFUSED, value);
  refused = int'(value);
  read_port_counter(c, NBK_PORT_NORTH, NBK_PREG_FIFO_OVERFLOW, overflow_before);
  read_port_counter(parent[c], parent_port[c], NBK_PREG_ABORT, aborts_before);
  read_port_counter(parent[c], parent_port[c], NBK_PREG_LOCK_LOSS, losses_before);

  // Every chip streams, the chip a little more around the cut
  model.start_window();
  sync_tile();
  first = now_edge() + 200;
  random_hits(30, first, 50000);
  for (int ch = 0; ch < NCH; ch++)
    for (int n = 0; n < 3; n++)
      disc_pulse(c, ch, first + 3000 + n * 700 + ch * 41, random_offset());

  // PRBS below the chip
  u_rogue.char_log.delete();
  u_rogue.char_log_on = 1;
  below_from = u_rogue.rx_q.size();
  write_reg(c, NBK_REG_PORT_MODE, 32'(NBK_PORT_MODE_PRBS) << (2 * ROGUE_PORT));
  parent_from = u_route_parent.rx_q.size();

  // Commands for the chip below pile up until the chip's upstream port turns XOFF
  for (int i = 0; i < QUEUE_PILE; i++) begin
    // The chip below is a bench model that never replies
    u_ctl.send_packet(NBK_KIND_CTRL, below_command(i));
    expect_no_reply(make_cmd(c, 1, NBK_REG_SCRATCH, 32'hC0DE_0000 + 32'(i), QUEUE_BELOW_ID));
  end
  while (u_route_north.far_xon_next && now_edge() - first < 8000) @(posedge clk);
  xoff_at = now_edge();
  check(!u_route_north.far_xon_next,
        $sformatf("%s: chip %0d does not send XOFF on its upstream port", what, c));

  // Cut four characters into a packet of the chip
  sops = u_route_north.sops_received;
  while (u_route_north.sops_received == sops && now_edge() - xoff_at < 8000) @(posedge clk);
  wait_cycles(4 * NBK_CLOCKS_PER_CHAR);
  check(!u_route_north.far_xon_next, $sformatf("%s: chip %0d back at XON before the cut", what, c));
  line_cut[up_line] = 1;
  cut = now_edge();
  north_from = u_route_north.rx_q.size();
  west_from = u_route_west.rx_q.size();
  $display("[%0t] %s: XOFF from chip %0d at %0d, line %0d to chip %0d cut at edge %0d", $time,
           what, c, xoff_at, up_line, parent[c], cut);

  recover_cut_resend(c, NBK_PORT_WEST, 30000, what, r, first_release, second_release, complete);
  if (!complete) begin
    int commands_down = 0;
    for (int i = parent_from; i < u_route_parent.rx_q.size(); i++)
      if (is_command_packet(u_route_parent.rx_q[i]) && u_route_parent.rx_q[i].when > cut)
        commands_down++;
    fail($sformatf("%s: recovery stopped %0d cycles after the cut; the parent sent %0d commands down to chip %0d after the cut",
                   what, now_edge() - cut, commands_down, c));
    return;
  end
  $display("%s: LOCK_LOST report %0d, hold sent %0d, releasing writes sent %0d and %0d, reply %0d cycles after the cut, first FIFO_LEVEL %0d",
           what, r.report_when - cut, r.hold_sent_when - cut, first_release - cut,
           (second_release >= 0) ? second_release - cut : -1, r.released_when - cut, r.first_level);

  // Replies after the release come through the new parent
  expect_reg(c, NBK_REG_ROUTE, 32'(1 << NBK_PORT_WEST) | (32'(NBK_PORT_WEST) << 12) | (32'b1 << 14));
  read_port_counter(c, r.old_up, NBK_PREG_PKT_OUT, r.pkt_out);
  read_port_counter(c, r.old_up, NBK_PREG_FIFO_OVERFLOW, overflow_after);
  read_port_counter(r.parent, r.port, NBK_PREG_PKT_IN, r.pkt_in);
  read_port_counter(r.parent, r.port, NBK_PREG_ABORT, r.aborts);
  read_port_counter(r.parent, r.port, NBK_PREG_LOCK_LOSS, r.lock_losses);
  r.lost = r.pkt_out - r.pkt_in;
  expect_no_failover(what, c, refused);
  after_release = '{NBK_REG_ROUTE, NBK_REG_ROUTE, port_reg(r.old_up, NBK_PREG_PKT_OUT),
                    port_reg(r.old_up, NBK_PREG_FIFO_OVERFLOW), NBK_REG_STATUS, NBK_REG_HOLD_REFUSED};
  wait_cycles(NBK_ERR_HOLDOFF_CYCLES);
  drain(10000);

  // The command queue: which commands the chip had to drop
  queue_prbs_window(prbs_start, prbs_stop);
  $display("%s: PRBS below the chip from edge %0d to %0d (%0d cycles)", what, prbs_start, prbs_stop,
           prbs_stop - prbs_start);
  check(prbs_start >= 0 && prbs_stop > prbs_start &&
        prbs_stop - prbs_start >= QUEUE_TEST_TIME - 2 * NBK_CLOCKS_PER_CHAR &&
        prbs_stop - prbs_start <= QUEUE_TEST_TIME + 2 * NBK_CLOCKS_PER_CHAR,
        $sformatf("%s: PRBS mode below the chip from %0d to %0d, PORT_TEST_TIME %0d", what,
                  prbs_start, prbs_stop, QUEUE_TEST_TIME));
  for (int i = parent_from; i < u_route_parent.rx_q.size(); i++)
    sent_down.push_back(u_route_parent.rx_q[i]);
  for (int i = below_from; i < u_rogue.rx_q.size(); i++) below.push_back(u_rogue.rx_q[i]);
  // CMD_ENABLE moves off the old port when the last releasing write is executed
  releasing = make_command(model.chip_id[c], 1, NBK_REG_ROUTE, 32'(1 << NBK_PORT_WEST));
  enable_off = -1;
  foreach (sent_down[i])
    if (is_command_packet(sent_down[i]) && sent_down[i].bits[58:8] == releasing[58:8])
      enable_off = sent_down[i].when + line_cycles[down_line] + 1 +
                   NBK_CHARS_PER_PACKET * NBK_CLOCKS_PER_CHAR + 8;
  check(enable_off >= 0, $sformatf("%s: the releasing write sent again never went down to chip %0d",
                                   what, c));
  if (!queue_model(what, sent_down, line_cycles[down_line] + 1, enable_off, below, commands)) return;
  foreach (commands[i]) begin
    $display("%s: command %0d down to chip %0d, decoded %0d to %0d, %s, %s", what, i, c,
             commands[i].sop_at - cut, commands[i].end_at - cut, command_str(commands[i].bits),
             commands[i].dropped ? "dropped" : $sformatf("left at %0d", commands[i].leave - cut));
    if (commands[i].dropped) predicted_drops++;
  end

  // The intended case: the three commands below and the hold write fill the
  // queue, the first releasing write is dropped and the second one executed
  check(commands.size() == QUEUE_PILE + 3,
        $sformatf("%s: %0d commands went down to chip %0d while it took commands on port %0d, expected %0d",
                  what, commands.size(), c, r.old_up, QUEUE_PILE + 3));
  for (int i = 0; i < commands.size() && i < QUEUE_PILE + 3; i++) begin
    automatic logic [63:0] wanted = (i < QUEUE_PILE) ? below_command(i) :
        (i == QUEUE_PILE) ? make_command(model.chip_id[c], 1, NBK_REG_ROUTE,
                                         32'(1 << NBK_PORT_NORTH) | 32'h100) :
        make_command(model.chip_id[c], 1, NBK_REG_ROUTE, 32'(1 << NBK_PORT_WEST));
    check(commands[i].bits[58:8] == wanted[58:8] &&
          commands[i].dropped == (i == QUEUE_PILE + 1) &&
          int'(commands[i].bits[NBK_PKT_HOP_HI:NBK_PKT_HOP_LO]) == depth[r.parent] + 1,
          $sformatf("%s: command %0d down to chip %0d is %s (hop %0d, %s), expected %s%s", what, i,
                    c, command_str(commands[i].bits), commands[i].bits[NBK_PKT_HOP_HI:NBK_PKT_HOP_LO],
                    commands[i].dropped ? "dropped" : "kept", command_str(wanted),
                    (i == QUEUE_PILE + 1) ? ", dropped" : ", kept"));
  end
  foreach (commands[i])
    if (!commands[i].dropped && commands[i].sop_at < cut && commands[i].leave > cut) queued_at_cut++;
  check(queued_at_cut >= NBK_CMD_XOFF_LEVEL,
        $sformatf("%s: %0d commands in the queue of chip %0d at the cut, XOFF needs %0d", what,
                  queued_at_cut, c, NBK_CMD_XOFF_LEVEL));

  // FIFO_OVERFLOW of the old upstream port counts exactly the dropped commands
  $display("%s: commands dropped by the queue model %0d, FIFO_OVERFLOW of chip %0d port %0d from %0d to %0d",
           what, predicted_drops, c, r.old_up, overflow_before, overflow_after);
  check(overflow_after - overflow_before == predicted_drops,
        $sformatf("%s: FIFO_OVERFLOW of chip %0d port %0d rose by %0d, the queue model drops %0d",
                  what, c, r.old_up, overflow_after - overflow_before, predicted_drops));

  // The chip below got each command for it once, in order, after the PRBS
  // mode. The commands for other chips that reach the chip on its new port
  // after the recovery are forwarded there too.
  foreach (below[i])
    if (below[i].bits[NBK_PKT_CHIP_HI:NBK_PKT_CHIP_LO] == QUEUE_BELOW_ID) below_own.push_back(below[i]);
  check(below_own.size() == QUEUE_PILE,
        $sformatf("%s: the chip below received %0d commands for its ID, expected %0d", what,
                  below_own.size(), QUEUE_PILE));
  foreach (below_own[i]) begin
    automatic logic [63:0] wanted = below_command(i);
    check(is_command_packet(below_own[i]) && below_own[i].bits[58:8] == wanted[58:8] &&
          int'(below_own[i].bits[NBK_PKT_HOP_HI:NBK_PKT_HOP_LO]) == depth[r.parent] + 2 &&
          below_own[i].when > prbs_stop,
          $sformatf("%s: command %0d below the chip at %0d is %s, expected %s after %0d", what, i,
                    below_own[i].when, packet_str(below_own[i].kind, below_own[i].bits),
                    command_str(wanted), prbs_stop));
  end

  // Replies of the chip on its two lines: the hold reply last on the dead
  // one, the releasing reply first on the new one, each command once
  for (int i = north_from; i < u_route_north.rx_q.size(); i++)
    if (is_reply_packet(u_route_north.rx_q[i])) north_replies.push_back(u_route_north.rx_q[i]);
  for (int i = west_from; i < u_route_west.rx_q.size(); i++)
    if (is_reply_packet(u_route_west.rx_q[i])) west_replies.push_back(u_route_west.rx_q[i]);
  check(north_replies.size() == 1 && is_hold_reply(north_replies[0]),
        $sformatf("%s: chip %0d sent %0d replies on the dead line after the cut, expected the hold reply alone",
                  what, c, north_replies.size()));
  check(west_replies.size() == after_release.size(),
        $sformatf("%s: chip %0d sent %0d replies on the new line, expected %0d", what, c,
                  west_replies.size(), after_release.size()));
  foreach (west_replies[i])
    check(i < after_release.size() &&
          west_replies[i].bits[NBK_REPLY_ADDR_HI:NBK_REPLY_ADDR_LO] == after_release[i] &&
          !west_replies[i].bits[NBK_REPLY_ERROR] &&
          (after_release[i] != NBK_REG_ROUTE || (!west_replies[i].bits[NBK_REPLY_DATA_LO + 8] &&
           int'(west_replies[i].bits[NBK_REPLY_DATA_LO + 13:NBK_REPLY_DATA_LO + 12]) ==
           ((i == 0) ? r.old_up : NBK_PORT_WEST))),
          $sformatf("%s: reply %0d of chip %0d on the new line is %s, expected one of register %02h",
                    what, i, c, packet_str(west_replies[i].kind, west_replies[i].bits),
                    (i < after_release.size()) ? after_release[i] : 8'hFF));

  // Packets lost on the dead line: hits of the chip, its reports and the hold reply
  dead_line_packets(u_route_north.rx_q, cut, line_cycles[up_line] + 1, started, in_progress);
  foreach (started[i]) begin
    automatic rx_packet_t p = started[i];
    automatic int k = model.index_of_id(p.bits[NBK_PKT_CHIP_HI:NBK_PKT_CHIP_LO]);
    check(k == c, $sformatf("%s: packet of chip %0d on the cut line: %s", what, k,
                            packet_str(p.kind, p.bits)));
    if (k != c) continue;
    if (is_hold_reply(p)) begin
      hold_replies++;
      continue;
    end
    if (cut_packet_seen(k, p, depth[c])) begin
      fail($sformatf("%s: packet started on the dead line reached the controller: %s", what,
                     packet_str(p.kind, p.bits)));
      continue;
    end
    if (model.is_error_report(p.kind, p.bits)) begin
      lost_reports++;
      if (p.bits[NBK_ERR_CLASS_HI:NBK_ERR_CLASS_LO] == NBK_ERR_FIFO_OVERFLOW &&
          int'(p.bits[NBK_ERR_SOURCE_HI:NBK_ERR_SOURCE_LO]) == r.old_up)
        lost_overflow_events += int'(p.bits[NBK_ERR_COUNT_HI:NBK_ERR_COUNT_LO]);
      else
        fail($sformatf("%s: error report lost on the dead line: %s", what,
                       packet_str(p.kind, p.bits)));
      continue;
    end
    if (p.kind == NBK_KIND_CTRL) begin
      fail($sformatf("%s: control packet lost on the dead line: %s", what,
                     packet_str(p.kind, p.bits)));
      continue;
    end
    begin
      automatic logic [23:0] stamp = p.bits[NBK_HIT_STAMP_HI:NBK_HIT_STAMP_LO];
      automatic bit known;
      automatic int epoch;
      automatic logic [31:0] now_time = model.tile_time(k, now_edge(), known, epoch);
      automatic longint when = now_edge() - longint'(24'(now_time[23:0] - stamp));
      lost_hits++;
      model.allow_loss(k, (model.loss_from[k] >= 0 && model.loss_from[k] < when) ?
                       model.loss_from[k] : when,
                       (model.loss_to[k] > when) ? model.loss_to[k] : when);
    end
  end
  checked = compare_all(what);
  for (int k = 0; k < CHIPS; k++) lost_records += model.lost[k];
  total_out = 0;
  foreach (u_route_north.rx_q[i]) if (u_route_north.rx_q[i].crc_ok) total_out++;
  $display("%s: %0d packets started on the dead line (%0d in progress at the cut): %0d hits, %0d error reports, %0d hold reply",
           what, started.size(), in_progress, lost_hits, lost_reports, hold_replies);
  $display("%s: PKT_OUT %0d (the line monitor saw %0d), PKT_IN %0d, ABORT %0d, LOCK_LOSS %0d, loss %0d, scoreboard lost %0d, %0d records checked",
           what, r.pkt_out, total_out, r.pkt_in, r.aborts, r.lock_losses, r.lost, lost_records,
           checked);
  check(checked >= CHIPS * 10, $sformatf("%s: only %0d records checked", what, checked));
  check(lost_records == lost_hits && model.lost[c] == lost_records,
        $sformatf("%s: the scoreboard lost %0d records, %0d of chip %0d; the line lost %0d hits",
                  what, lost_records, model.lost[c], c, lost_hits));
  check(hold_replies == 1 && started.size() > 0 && is_hold_reply(started[started.size() - 1]),
        $sformatf("%s: %0d hold replies on the dead line, the last packet there is not the hold reply",
                  what, hold_replies));

  // The loss by the counters, against what left the chip and reached the parent
  check(r.lost == started.size(),
        $sformatf("%s: PKT_OUT - PKT_IN = %0d, the chip started %0d packets on the dead line", what,
                  r.lost, started.size()));
  check(r.pkt_out == total_out && r.pkt_in == total_out - started.size(),
        $sformatf("%s: PKT_OUT %0d and PKT_IN %0d, the line monitor saw %0d packets leave and %0d arrive",
                  what, r.pkt_out, r.pkt_in, total_out, total_out - started.size()));
  check(r.aborts - aborts_before == in_progress && r.lock_losses - losses_before == 1,
        $sformatf("%s: ABORT rose by %0d with %0d packets in progress at the cut, LOCK_LOSS by %0d",
                  what, r.aborts - aborts_before, in_progress, r.lock_losses - losses_before));

  // Reports: the parent's loss of lock once, the chip's overflow on either line
  check(reports_of(r.parent, NBK_ERR_LOCK_LOST) == 1 &&
        reports_of(r.parent, NBK_ERR_LOCK_LOST, r.port) == 1,
        $sformatf("%s: chip %0d LOCK_LOST reports count %0d events", what, r.parent,
                  reports_of(r.parent, NBK_ERR_LOCK_LOST)));
  check(lost_overflow_events + reports_of(c, NBK_ERR_FIFO_OVERFLOW, r.old_up) == predicted_drops,
        $sformatf("%s: FIFO_OVERFLOW reports of chip %0d count %0d events on the dead line and %0d at the controller, %0d dropped",
                  what, c, lost_overflow_events, reports_of(c, NBK_ERR_FIFO_OVERFLOW, r.old_up),
                  predicted_drops));
  allow_reports(r.parent, '{NBK_ERR_CODE, NBK_ERR_LOCK_LOST, NBK_ERR_PACKET_ABORT});
  allow_reports(c, '{NBK_ERR_FIFO_OVERFLOW});
  only_allowed_reports(what);
endtask

task automatic run_cut_test(string name);
  /*verilator no_inline_task*/
  case (name)
    "tile_cut_one_way": test_cut_one_way();
    "tile_cut_queue": test_cut_queue();
    default: fail($sformatf("unknown test %s", name));
  endcase
endtask
