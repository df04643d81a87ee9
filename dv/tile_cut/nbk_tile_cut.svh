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

task automatic run_cut_test(string name);
  /*verilator no_inline_task*/
  case (name)
    "tile_cut_one_way": test_cut_one_way();
    default: fail($sformatf("unknown test %s", name));
  endcase
endtask
