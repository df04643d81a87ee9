// Route, hold, failover, relock, stale-delay and hop-limit tile tests, included in the tile testbench module

// The chip at row 1, column 1 is moved between its breadth-first parent above
// it and the chip to its west. Every bench has at least two rows and columns.
localparam int ROUTE_CHIP = COLS + 1;
localparam int ROUTE_LOOP [4] = '{0, 1, COLS + 1, COLS};

// Independent receivers on two of the moved chip's transmitters
wire route_tx_north = link_tx[ROUTE_CHIP][NBK_PORT_NORTH];
wire route_tx_west = link_tx[ROUTE_CHIP][NBK_PORT_WEST];
wire route_north_unused;
wire route_west_unused;

nbk_ctl_bfm #(.NAME("route north monitor")) u_route_north (
  .clk(clk),
  .link_rx(route_tx_north),
  .link_tx(route_north_unused)
);

nbk_ctl_bfm #(.NAME("route west monitor")) u_route_west (
  .clk(clk),
  .link_rx(route_tx_west),
  .link_tx(route_west_unused)
);

// Flow state that the moved chip's power-up parent sends it on the line into
// its north port, recorded at every change the monitor decodes
wire route_tx_parent = link_tx[ROUTE_CHIP - COLS][NBK_PORT_SOUTH];
wire route_parent_unused;
longint parent_flow_edges [$];
bit parent_flow_xon [$];

nbk_ctl_bfm #(.NAME("route parent monitor")) u_route_parent (
  .clk(clk),
  .link_rx(route_tx_parent),
  .link_tx(route_parent_unused)
);

initial begin
  u_route_north.reply_enable = 0;
  u_route_west.reply_enable = 0;
  u_route_parent.reply_enable = 0;
end

always @(posedge clk) begin
  automatic bit last = (parent_flow_xon.size() > 0) ? parent_flow_xon[$] : 1'b1;
  if (u_route_parent.far_xon_next != last) begin
    parent_flow_edges.push_back(now_edge());
    parent_flow_xon.push_back(u_route_parent.far_xon_next);
  end
end

// -------------------------------------------------------------------
// Topology changes
// -------------------------------------------------------------------

function automatic void renumber_depths();
  int order [$];
  for (int k = 0; k < CHIPS; k++) begin
    automatic int d = 0;
    automatic int j = k;
    while (parent[j] >= 0 && parent[j] < CHIPS && d < CHIPS) begin
      d++;
      j = parent[j];
    end
    if (parent[j] != -1)
      fail($sformatf("chip %0d: parent chain stops at chip %0d with parent %0d after %0d steps", k,
                     j, parent[j], d));
    depth[k] = d;
    model.depth[k] = d;
  end
  for (int d = 0; d < CHIPS; d++)
    foreach (bfs_order[i]) if (depth[bfs_order[i]] == d) order.push_back(bfs_order[i]);
  bfs_order = order;
endfunction

function automatic void move_chip(int k, int new_up);
  automatic int p = neighbour(k, new_up);
  if (parent[k] >= 0) children[parent[k]][parent_port[k]] = 1'b0;
  parent[k] = p;
  parent_port[k] = (new_up + 2) % 4;
  up_port[k] = new_up;
  children[p][(new_up + 2) % 4] = 1'b1;
  renumber_depths();
endfunction

// Chip at position n of the snake: along row 0, back along row 1, and so on
function automatic int snake_chip(int n);
  automatic int r = n / COLS;
  automatic int i = n % COLS;
  return r * COLS + ((r % 2 == 0) ? i : COLS - 1 - i);
endfunction

// Each chip's parent comes from its own position. Verilator 5.052 unrolled an
// earlier version that carried the previous chip in a variable and lost the
// root's branch, so the root kept its power-up parent and the tree had a
// loop, which the bootstrap skipped and path_of never left.
function automatic void build_snake();
  bfs_order.delete();
  foreach (children[k]) children[k] = '0;
  parent[ROOT] = -1;
  up_port[ROOT] = CTL_PORT;
  bfs_order.push_back(ROOT);
  for (int n = 1; n < CHIPS; n++) begin
    automatic int k = snake_chip(n);
    automatic int up = port_toward(k, snake_chip(n - 1));
    parent[k] = snake_chip(n - 1);
    up_port[k] = up;
    parent_port[k] = (up + 2) % 4;
    children[parent[k]][(up + 2) % 4] = 1'b1;
    bfs_order.push_back(k);
  end
  renumber_depths();
endfunction

// Parent, ports and children agree, every chip reaches the root, and the
// order starts at the root and holds every chip once
function automatic bit tree_consistent(string what);
  bit ok = 1;
  bit listed [CHIPS];
  foreach (listed[k]) listed[k] = 0;
  foreach (bfs_order[i])
    if (bfs_order[i] >= 0 && bfs_order[i] < CHIPS) listed[bfs_order[i]] = 1;
  if (bfs_order.size() != CHIPS || bfs_order[0] != ROOT || parent[ROOT] != -1) begin
    fail($sformatf("%s: order of %0d chips starting at chip %0d, root parent %0d", what,
                   bfs_order.size(), bfs_order[0], parent[ROOT]));
    ok = 0;
  end
  for (int k = 0; k < CHIPS; k++) begin
    automatic int j = k;
    automatic int steps = 0;
    if (!listed[k]) begin
      fail($sformatf("%s: chip %0d missing from the order", what, k));
      ok = 0;
    end
    if (k != ROOT && (parent[k] < 0 || parent[k] >= CHIPS || neighbour(k, up_port[k]) != parent[k] ||
                      neighbour(parent[k], parent_port[k]) != k ||
                      !children[parent[k]][parent_port[k]])) begin
      fail($sformatf("%s: chip %0d has parent %0d, upstream port %0d, parent port %0d", what, k,
                     parent[k], up_port[k], parent_port[k]));
      ok = 0;
    end
    while (j >= 0 && j < CHIPS && steps <= CHIPS) begin
      j = parent[j];
      steps++;
    end
    if (j != -1 || depth[k] != steps - 1) begin
      fail($sformatf("%s: chip %0d does not reach the root, depth %0d", what, k, depth[k]));
      ok = 0;
    end
  end
  return ok;
endfunction

// ROUTE write after which the chip must have the given upstream port. A write
// reply still shows the upstream port before the write, so a write without
// hold is followed by a read; a hold write does not move the chip, and a read
// would wait for the release.
task automatic route_write(int k, logic [31:0] data, int expected_up, string what);
  /*verilator no_inline_task*/
  logic [31:0] value;
  bit error;
  bit ok;
  command(k, model.chip_id[k], 1, NBK_REG_ROUTE, data, value, error, ok);
  check(ok && !error && value[8:0] == data[8:0] && value[14],
        $sformatf("%s: chip %0d ROUTE write %03h replied %08h error %0d ok %0d", what, k, data,
                  value, error, ok));
  model.note_write(k, NBK_REG_ROUTE, data & 32'h0F);
  if (!data[8]) begin
    command(k, model.chip_id[k], 0, NBK_REG_ROUTE, 32'h0, value, error, ok);
  end
  check(ok && !error && value[14] && int'(value[13:12]) == expected_up,
        $sformatf("%s: chip %0d ROUTE reads %08h after writing %03h, expected upstream %0d", what,
                  k, value, data, expected_up));
endtask

// -------------------------------------------------------------------
// Route changes with every reply counted
// -------------------------------------------------------------------

// A command of a route change and the reply it must get. Data bits outside
// reply_mask are not compared.
typedef struct {
  int k;
  bit write;
  logic [7:0] addr;
  logic [31:0] data;
  bit executed;
  logic [31:0] reply;
  logic [31:0] reply_mask;
  int hops;
} held_command_t;

function automatic held_command_t held_cmd(int k, bit write, logic [7:0] addr, logic [31:0] data,
                                           bit executed, logic [31:0] reply,
                                           logic [31:0] reply_mask = 32'hFFFF_FFFF);
  held_command_t h;
  h.k = k;
  h.write = write;
  h.addr = addr;
  h.data = data;
  h.executed = executed;
  h.reply = reply;
  h.reply_mask = reply_mask;
  h.hops = 0;
  return h;
endfunction

// Write of a read-write register, whose reply carries the written value
function automatic held_command_t rw_write(int k, logic [7:0] addr, logic [31:0] data);
  return held_cmd(k, 1, addr, data, 1, data, reg_mask(addr));
endfunction

function automatic logic [31:0] route_value(logic [31:0] data, int up);
  return (data & 32'h10F) | (32'(up) << 12) | (32'b1 << 14);
endfunction

function automatic bit is_reply_to(rx_packet_t p, held_command_t h);
  return p.bits[NBK_PKT_CHIP_HI:NBK_PKT_CHIP_LO] == model.chip_id[h.k] &&
         p.bits[NBK_REPLY_ADDR_HI:NBK_REPLY_ADDR_LO] == h.addr;
endfunction

function automatic bit is_reply_packet(rx_packet_t p);
  return p.crc_ok && p.kind == NBK_KIND_CTRL &&
         p.bits[NBK_PKT_SUB_HI:NBK_PKT_SUB_LO] == NBK_SUB_REPLY;
endfunction

// The ledger: commands in sending order, the replies they owe in the order
// each chip sends them, and every reply that came back. The bench's command
// tasks match a reply by chip and address only. A second execution of a
// ROUTE write that arrives while the ROUTE read after it waits is taken as
// the read's reply, and only the read's own reply then fails, as an extra.
// Here every reply is kept and checked in order, with its value and hop count.
held_command_t route_sent [$];
held_command_t route_owed [$];
rx_packet_t route_got [$];
int route_north_probes;
int route_west_probes;

function automatic void ledger_start();
  route_sent.delete();
  route_owed.delete();
  route_got.delete();
  route_north_probes = u_route_north.far_probes;
  route_west_probes = u_route_west.far_probes;

  // A reply left over from an earlier batch counts against the change
  while (replies.size() > 0) route_got.push_back(replies.pop_front());
endfunction

// A held command that the chip refuses gets no reply (Hold and ordered route change)
task automatic ledger_send(held_command_t c);
  /*verilator no_inline_task*/
  route_sent.push_back(c);
  if (c.executed) commands_sent++;
  else expect_no_reply(make_cmd(c.k, c.write, c.addr, c.data));
  u_ctl.send_packet(NBK_KIND_CTRL, make_command(model.chip_id[c.k], c.write, c.addr, c.data));
endtask

// The reply leaves along the chip's route as it stands when this is called
function automatic void ledger_owe(held_command_t c);
  c.hops = depth[c.k];
  route_owed.push_back(c);
endfunction

function automatic int replies_from(int k);
  int n = 0;
  foreach (route_got[i])
    if (route_got[i].bits[NBK_PKT_CHIP_HI:NBK_PKT_CHIP_LO] == model.chip_id[k]) n++;
  return n;
endfunction

function automatic int replies_owed_by(int k);
  int n = 0;
  foreach (route_owed[i]) if (route_owed[i].k == k) n++;
  return n;
endfunction

// Takes replies until every chip has sent as many as it owes
task automatic ledger_collect(string what);
  /*verilator no_inline_task*/
  longint started = now_edge();
  bit waiting = 1;
  while (waiting && now_edge() - started < 30000 + 2000 * route_owed.size()) begin
    @(posedge clk);
    while (replies.size() > 0) route_got.push_back(replies.pop_front());
    waiting = 0;
    for (int k = 0; k < CHIPS; k++) if (replies_from(k) < replies_owed_by(k)) waiting = 1;
  end
  check(!waiting, $sformatf("%s: replies still missing %0d cycles after the last command", what,
                            now_edge() - started));
endtask

task automatic ledger_command(held_command_t c, string what);
  /*verilator no_inline_task*/
  ledger_send(c);
  ledger_owe(c);
  ledger_collect(what);
endtask

// After `settle` cycles every chip must have sent exactly the replies it owes,
// in order and with the expected values, and the moved chip must have sent
// one PROBE per executed probe request on its north and west ports. A command
// executed twice shows as one reply too many.
task automatic ledger_check(string what, int settle);
  /*verilator no_inline_task*/
  int north_probes = 0;
  int west_probes = 0;
  wait_cycles(settle);
  while (replies.size() > 0) route_got.push_back(replies.pop_front());

  foreach (route_got[i])
    if (model.index_of_id(route_got[i].bits[NBK_PKT_CHIP_HI:NBK_PKT_CHIP_LO]) < 0)
      fail($sformatf("%s: reply from an unknown chip %s", what,
                     packet_str(route_got[i].kind, route_got[i].bits)));
  for (int k = 0; k < CHIPS; k++) begin
    held_command_t order [$];
    rx_packet_t got [$];
    foreach (route_owed[i]) if (route_owed[i].k == k) order.push_back(route_owed[i]);
    foreach (route_got[i])
      if (route_got[i].bits[NBK_PKT_CHIP_HI:NBK_PKT_CHIP_LO] == model.chip_id[k])
        got.push_back(route_got[i]);
    check(got.size() == order.size(),
          $sformatf("%s: chip %0d sent %0d replies, expected %0d", what, k, got.size(),
                    order.size()));
    foreach (got[i]) begin
      automatic rx_packet_t p = got[i];
      if (i >= order.size()) begin
        fail($sformatf("%s: chip %0d executed a command a second time, extra reply %s", what, k,
                       packet_str(p.kind, p.bits)));
        continue;
      end
      check(is_reply_to(p, order[i]) && !p.bits[NBK_REPLY_ERROR] &&
            ((p.bits[NBK_REPLY_DATA_HI:NBK_REPLY_DATA_LO] ^ order[i].reply) &
             order[i].reply_mask) == 0 &&
            p.bits[NBK_PKT_HOP_HI:NBK_PKT_HOP_LO] == 5'(order[i].hops),
            $sformatf("%s: chip %0d reply %0d is %s, expected %s %02h with %08h (mask %08h) at hop %0d",
                      what, k, i, packet_str(p.kind, p.bits), order[i].write ? "write" : "read",
                      order[i].addr, order[i].reply, order[i].reply_mask, order[i].hops));
    end
  end

  foreach (route_sent[i])
    if (route_sent[i].k == ROUTE_CHIP && route_sent[i].executed && route_sent[i].write &&
        route_sent[i].addr == NBK_REG_ACTION) begin
      if (route_sent[i].data[NBK_PORT_NORTH]) north_probes++;
      if (route_sent[i].data[NBK_PORT_WEST]) west_probes++;
    end
  check(u_route_north.far_probes - route_north_probes == north_probes &&
        u_route_west.far_probes - route_west_probes == west_probes,
        $sformatf("%s: chip %0d sent %0d PROBEs north and %0d west, expected %0d and %0d", what,
                  ROUTE_CHIP, u_route_north.far_probes - route_north_probes,
                  u_route_west.far_probes - route_west_probes, north_probes, west_probes));
  $display("%s: %0d commands sent, %0d replies owed, %0d received, %0d PROBEs north and %0d west",
           what, route_sent.size(), route_owed.size(), route_got.size(),
           u_route_north.far_probes - route_north_probes,
           u_route_west.far_probes - route_west_probes);
endtask

function automatic int ledger_settle_cycles();
  return 3000 + 600 * depth_max();
endfunction

// ACTION write that probes the new upstream port, sent while the chip is held
function automatic held_command_t probe_request(int k, int port);
  return held_cmd(k, 1, NBK_REG_ACTION, 32'b1 << port, 1, 32'h0, 32'h0);
endfunction

// The controller's ordered route change of chip k onto its port new_up. The
// held commands go out between the hold reply and the releasing write, and a
// held command for k that is executed answers after the release. The new
// parent must not be in k's subtree, which holds for every move made here.
//
// After the release reply the old parent stops forwarding to k, and only
// after that reply the new parent starts, so every command reaches k through
// one of them at most. With the new parent's COMMAND_MASK opened before the
// release, a copy of the releasing write (or of a held command) through it
// could reach k after CMD_ENABLE has moved to that port and be executed a
// second time. +old_route_order opens it before the held commands instead, to
// show that the ledger catches the second execution. No registered test sets
// it.
task automatic ordered_route_change(int k, int new_up, logic [3:0] extra_mask,
                                    held_command_t held [$], string what,
                                    output longint hold_reply_when);
  /*verilator no_inline_task*/
  automatic int p = neighbour(k, new_up);
  automatic int toward = (new_up + 2) % 4;
  automatic int old_parent = parent[k];
  automatic int old_port = parent_port[k];
  automatic int old_up = up_port[k];
  automatic logic [31:0] hold_data = 32'(model.regs[k][NBK_REG_ROUTE][3:0]) | 32'h100;
  automatic logic [31:0] release_data = (32'b1 << new_up) | 32'(extra_mask);
  automatic logic [31:0] open_mask = model.regs[p][NBK_REG_COMMAND_MASK] | (32'b1 << toward);
  automatic bit mask_first = $test$plusargs("old_route_order");
  held_command_t later [$];
  held_command_t releasing;

  // No failover mask may hold a child's port
  write_reg(p, NBK_REG_ROUTE, model.regs[p][NBK_REG_ROUTE] & ~(32'b1 << toward));
  ledger_start();

  // Hold, on the old route
  ledger_command(held_cmd(k, 1, NBK_REG_ROUTE, hold_data, 1, route_value(hold_data, old_up)), what);
  hold_reply_when = now_edge();

  if (mask_first) begin
    $display("%s: +old_route_order, the new parent's COMMAND_MASK opens before the release", what);
    ledger_command(rw_write(p, NBK_REG_COMMAND_MASK, open_mask), what);
    model.note_write(p, NBK_REG_COMMAND_MASK, open_mask);
  end

  // Held commands and the releasing write back to back
  foreach (held[i]) begin
    ledger_send(held[i]);
    if (held[i].executed && held[i].k == k) later.push_back(held[i]);
    else if (held[i].executed) ledger_owe(held[i]);
  end
  move_chip(k, new_up);
  releasing = held_cmd(k, 1, NBK_REG_ROUTE, release_data, 1, route_value(release_data, old_up));
  ledger_send(releasing);
  ledger_owe(releasing);
  foreach (later[i]) ledger_owe(later[i]);
  ledger_collect(what);

  foreach (held[i])
    if (held[i].executed && held[i].write) model.note_write(held[i].k, held[i].addr, held[i].data);
  model.note_write(k, NBK_REG_ROUTE, release_data);
  if (model.regs[k][NBK_REG_CMD_ENABLE][old_up]) begin
    model.regs[k][NBK_REG_CMD_ENABLE][old_up] = 1'b0;
    model.regs[k][NBK_REG_CMD_ENABLE][new_up] = 1'b1;
  end

  // Nothing else goes to k or below it until the new parent forwards to it
  close_old_mask(old_parent, old_port, what);
  if (!mask_first) begin
    ledger_command(rw_write(p, NBK_REG_COMMAND_MASK, open_mask), what);
    model.note_write(p, NBK_REG_COMMAND_MASK, open_mask);
  end
  ledger_command(held_cmd(k, 0, NBK_REG_ROUTE, 0, 1, route_value(release_data, new_up)), what);
  ledger_check(what, ledger_settle_cycles());
endtask

task automatic close_old_mask(int old_parent, int old_port, string what);
  /*verilator no_inline_task*/
  automatic logic [31:0] mask = model.regs[old_parent][NBK_REG_COMMAND_MASK] & ~(32'b1 << old_port);
  ledger_command(rw_write(old_parent, NBK_REG_COMMAND_MASK, mask), what);
  model.note_write(old_parent, NBK_REG_COMMAND_MASK, mask);
endtask

// A ROUTE write without hold that moves chip k onto its port new_up while it
// sends, in the order of the ordered change: the write and its reply, the old
// parent's COMMAND_MASK, the new parent's, then a read of ROUTE on the new
// route. The caller starts and checks the ledger.
task automatic unordered_route_change(int k, int new_up, string what);
  /*verilator no_inline_task*/
  automatic int p = neighbour(k, new_up);
  automatic int toward = (new_up + 2) % 4;
  automatic int old_parent = parent[k];
  automatic int old_port = parent_port[k];
  automatic int old_up = up_port[k];
  automatic logic [31:0] data = 32'b1 << new_up;
  automatic logic [31:0] keep = model.regs[p][NBK_REG_ROUTE] & ~(32'b1 << toward);
  automatic logic [31:0] open_mask;
  ledger_command(held_cmd(p, 1, NBK_REG_ROUTE, keep, 1, route_value(keep, up_port[p])), what);
  model.note_write(p, NBK_REG_ROUTE, keep);
  open_mask = model.regs[p][NBK_REG_COMMAND_MASK] | (32'b1 << toward);
  move_chip(k, new_up);
  ledger_command(held_cmd(k, 1, NBK_REG_ROUTE, data, 1, route_value(data, old_up)), what);
  model.note_write(k, NBK_REG_ROUTE, data);
  if (model.regs[k][NBK_REG_CMD_ENABLE][old_up]) begin
    model.regs[k][NBK_REG_CMD_ENABLE][old_up] = 1'b0;
    model.regs[k][NBK_REG_CMD_ENABLE][new_up] = 1'b1;
  end
  close_old_mask(old_parent, old_port, what);
  ledger_command(rw_write(p, NBK_REG_COMMAND_MASK, open_mask), what);
  model.note_write(p, NBK_REG_COMMAND_MASK, open_mask);
  ledger_command(held_cmd(k, 0, NBK_REG_ROUTE, 0, 1, route_value(data, new_up)), what);
endtask

// Release after a failover. CMD_ENABLE moved with the failover, so the
// forwarding moves from the old parent to the new one first, and the releasing
// write keeps the current upstream port.
task automatic failover_release(int k, int up, int old_parent, int old_port, string what);
  /*verilator no_inline_task*/
  automatic int p = neighbour(k, up);
  automatic logic [31:0] data = 32'b1 << up;
  automatic logic [31:0] open_mask = model.regs[p][NBK_REG_COMMAND_MASK] | (32'b1 << ((up + 2) % 4));
  ledger_start();
  close_old_mask(old_parent, old_port, what);
  ledger_command(rw_write(p, NBK_REG_COMMAND_MASK, open_mask), what);
  model.note_write(p, NBK_REG_COMMAND_MASK, open_mask);
  move_chip(k, up);
  ledger_command(held_cmd(k, 1, NBK_REG_ROUTE, data, 1, route_value(data, up)), what);
  model.note_write(k, NBK_REG_ROUTE, data);
  ledger_command(held_cmd(k, 0, NBK_REG_ROUTE, 0, 1, route_value(data, up)), what);
  ledger_check(what, ledger_settle_cycles());
endtask

// The hold reply is the last packet on the old upstream line
function automatic void expect_hold_reply_last(string what);
  automatic int last = u_mon.rx_q.size() - 1;
  check(last >= 0 && is_reply_packet(u_mon.rx_q[last]) &&
        u_mon.rx_q[last].bits[NBK_PKT_CHIP_HI:NBK_PKT_CHIP_LO] == model.chip_id[ROUTE_CHIP] &&
        u_mon.rx_q[last].bits[NBK_REPLY_ADDR_HI:NBK_REPLY_ADDR_LO] == NBK_REG_ROUTE &&
        u_mon.rx_q[last].bits[NBK_REPLY_DATA_LO + 8],
        $sformatf("%s: the last packet on the old upstream line is not the hold reply: %s", what,
                  last >= 0 ? packet_str(u_mon.rx_q[last].kind, u_mon.rx_q[last].bits) : "none"));
endfunction

// The releasing reply is the first packet on the new upstream line (west)
function automatic void expect_release_reply_first(string what);
  check(u_route_west.rx_q.size() > 0 && is_reply_packet(u_route_west.rx_q[0]) &&
        u_route_west.rx_q[0].bits[NBK_PKT_CHIP_HI:NBK_PKT_CHIP_LO] == model.chip_id[ROUTE_CHIP] &&
        u_route_west.rx_q[0].bits[NBK_REPLY_ADDR_HI:NBK_REPLY_ADDR_LO] == NBK_REG_ROUTE &&
        !u_route_west.rx_q[0].bits[NBK_REPLY_DATA_LO + 8],
        $sformatf("%s: the first packet on the new upstream line is not the releasing reply: %s",
                  what, u_route_west.rx_q.size() > 0 ?
                  packet_str(u_route_west.rx_q[0].kind, u_route_west.rx_q[0].bits) : "none"));
endfunction

// Without hold, the packets of the moved subtree reach the controller on two
// paths, and the specification orders them only as the chip sends them. We
// put every stream of the subtree back into the order in which the moved
// chip started its packets on its north and west lines, then compare as usual.
function automatic void restore_line_order(int c, string what);
  int members [$];
  void'(subtree_of(c, members));
  foreach (members[m]) begin
    automatic int k = members[m];
    automatic int hops = depth[k] - depth[c];
    record_t ordered [$];
    longint sent [$];
    ordered.delete();
    sent.delete();
    foreach (model.seen[k][i]) begin
      automatic record_t r = model.seen[k][i];
      automatic longint when = -1;
      automatic int place = sent.size();
      foreach (u_route_north.rx_q[j])
        if (same_on_line(r, u_route_north.rx_q[j], hops)) when = u_route_north.rx_q[j].when;
      foreach (u_route_west.rx_q[j])
        if (same_on_line(r, u_route_west.rx_q[j], hops)) when = u_route_west.rx_q[j].when;
      check(when >= 0, $sformatf("%s: chip %0d record never sent by chip %0d: %s", what, k, c,
                                 packet_str(r.kind, r.bits)));
      while (place > 0 && sent[place-1] > when) place--;
      sent.insert(place, when);
      ordered.insert(place, r);
    end
    model.seen[k] = ordered;
  end
endfunction

function automatic bit same_on_line(record_t r, rx_packet_t p, int hops);
  return p.crc_ok && p.kind == r.kind && p.bits[NBK_PKT_HOP_LO-1:8] == r.bits[NBK_PKT_HOP_LO-1:8] &&
         int'(p.bits[NBK_PKT_HOP_HI:NBK_PKT_HOP_LO]) == hops;
endfunction

// -------------------------------------------------------------------
// Counters and reports
// -------------------------------------------------------------------

task automatic read_port_counter(int k, int p, logic [3:0] index, output int value);
  /*verilator no_inline_task*/
  logic [31:0] raw;
  read_reg(k, port_reg(p, index), raw);
  value = int'(raw);
endtask

// Counters that no fault of these tests may move, on every connected port
task automatic expect_clean_ports(string what);
  /*verilator no_inline_task*/
  command_t commands [$];
  for (int k = 0; k < CHIPS; k++)
    for (int p = 0; p < 4; p++)
      if (connected_ports(k)[p]) begin
        commands.push_back(make_cmd(k, 0, port_reg(p, NBK_PREG_FIFO_OVERFLOW), 0));
        commands.push_back(make_cmd(k, 0, port_reg(p, NBK_PREG_CRC_ERR), 0));
        commands.push_back(make_cmd(k, 0, port_reg(p, NBK_PREG_HOP_KILL), 0));
      end
  run_commands(commands);
  foreach (commands[i])
    if (commands[i].ok)
      check(commands[i].value == 0,
            $sformatf("%s: chip %0d register %02h reads %0d, expected 0", what, commands[i].k,
                      commands[i].addr, commands[i].value));
endtask

// Flush markers leave the scoreboard's streams; returns them
function automatic void take_flush_markers(int k, ref record_t markers [$]);
  record_t kept [$];
  foreach (model.seen[k][i]) begin
    automatic record_t r = model.seen[k][i];
    if (r.kind == NBK_KIND_CTRL && r.bits[NBK_PKT_SUB_HI:NBK_PKT_SUB_LO] == NBK_SUB_FLUSH)
      markers.push_back(r);
    else kept.push_back(r);
  end
  model.seen[k] = kept;
endfunction

function automatic int reports_of(int k, logic [3:0] class_id, int source = -1);
  int events = 0;
  foreach (model.seen_errors[k][i]) begin
    automatic logic [63:0] p = model.seen_errors[k][i].bits;
    if (p[NBK_ERR_CLASS_HI:NBK_ERR_CLASS_LO] == class_id &&
        (source < 0 || int'(p[NBK_ERR_SOURCE_HI:NBK_ERR_SOURCE_LO]) == source))
      events += int'(p[NBK_ERR_COUNT_HI:NBK_ERR_COUNT_LO]);
  end
  return events;
endfunction

// Error reports only of the classes allowed per chip, then the list is cleared
bit report_allowed [CHIPS][16];

function automatic void allow_reports(int k, logic [3:0] classes [$]);
  foreach (classes[c]) report_allowed[k][classes[c]] = 1;
endfunction

function automatic void allow_reports_everywhere(logic [3:0] classes [$]);
  for (int k = 0; k < CHIPS; k++) allow_reports(k, classes);
endfunction

function automatic void only_allowed_reports(string what);
  for (int k = 0; k < CHIPS; k++) begin
    foreach (model.seen_errors[k][i]) begin
      automatic logic [63:0] p = model.seen_errors[k][i].bits;
      if (!report_allowed[k][p[NBK_ERR_CLASS_HI:NBK_ERR_CLASS_LO]])
        fail($sformatf("%s: chip %0d error report %s", what, k,
                       packet_str(model.seen_errors[k][i].kind, p)));
    end
    foreach (report_allowed[k][c]) report_allowed[k][c] = 0;
  end
endfunction

// Waits for a FAILOVER report of chip k naming new_port
task automatic wait_failover_report(int k, int new_port, int limit, string what);
  /*verilator no_inline_task*/
  longint started = now_edge();
  while (reports_of(k, NBK_ERR_FAILOVER, new_port) == 0 && now_edge() - started < limit)
    wait_cycles(NBK_CLOCKS_PER_CHAR);
  check(reports_of(k, NBK_ERR_FAILOVER, new_port) > 0,
        $sformatf("%s: no FAILOVER report of chip %0d on port %0d within %0d cycles", what, k,
                  new_port, limit));
endtask

task automatic wait_flush_marker(int k, int old_port, int new_port, int limit, string what,
                                 output bit seen);
  /*verilator no_inline_task*/
  longint started = now_edge();
  seen = 0;
  while (!seen && now_edge() - started < limit) begin
    wait_cycles(NBK_CLOCKS_PER_CHAR);
    foreach (model.seen[k][i]) begin
      automatic record_t r = model.seen[k][i];
      if (r.kind == NBK_KIND_CTRL && r.bits[NBK_PKT_SUB_HI:NBK_PKT_SUB_LO] == NBK_SUB_FLUSH &&
          int'(r.bits[NBK_FLUSH_OLD_HI:NBK_FLUSH_OLD_LO]) == old_port &&
          int'(r.bits[NBK_FLUSH_NEW_HI:NBK_FLUSH_NEW_LO]) == new_port)
        seen = 1;
    end
  end
endtask

// Old parent's data FIFO toward the chip reads empty; a held chip is never read
task automatic wait_fifo_empty(int k, int p, int limit, string what);
  /*verilator no_inline_task*/
  logic [31:0] level;
  longint started = now_edge();
  do begin
    read_reg(k, port_reg(p, NBK_PREG_FIFO_LEVEL), level);
  end while (level[3:0] != 0 && now_edge() - started < limit);
  check(level[3:0] == 0, $sformatf("%s: chip %0d FIFO_LEVEL of port %0d stays %0d", what, k, p,
                                   level[3:0]));
endtask

function automatic int subtree_of(int top, ref int members [$]);
  members.delete();
  for (int k = 0; k < CHIPS; k++) if (in_subtree(k, top)) members.push_back(k);
  return members.size();
endfunction

// Shots on every chip and TIME reads: 0 ticks of error anywhere
task automatic check_alignment(string what);
  /*verilator no_inline_task*/
  command_t reads [$];
  longint shots [$];
  int hits_before [CHIPS];
  for (int shot = 0; shot < 2; shot++) begin
    automatic longint when = now_edge() + 100 + shot * 700;
    automatic int channel = $urandom_range(0, NCH - 1);
    automatic int offset = random_offset();
    shots.push_back(when);
    for (int k = 0; k < CHIPS; k++) disc_pulse(k, channel, when, offset);
  end
  add_delay_reads(reads);
  add_time_reads(reads);
  run_commands(reads);
  check_delays(reads);
  check_times(what, reads);
  wait_hits(shots.size(), 20000 + 600 * depth_max());
  drain();
  void'(compare_all(what));
endtask

// -------------------------------------------------------------------
// Ordered route change while every chip streams
// -------------------------------------------------------------------

task automatic test_route_change();
  /*verilator no_inline_task*/
  held_command_t held [$];
  longint first;
  longint hold_reply_when;
  int old_parent;
  int old_port;
  int new_parent;
  int old_line_sops;
  int new_line_packets;
  int checked;
  int members [$];
  int abort_old_before;
  int abort_new_before;
  int value;
  bring_up();
  old_parent = parent[ROUTE_CHIP];
  old_port = parent_port[ROUTE_CHIP];
  new_parent = neighbour(ROUTE_CHIP, NBK_PORT_WEST);
  check(MON_CHIP == old_parent && MON_PORT == old_port,
        "route change: the bench monitor does not listen on the old upstream line");
  read_port_counter(old_parent, old_port, NBK_PREG_ABORT, abort_old_before);
  read_port_counter(new_parent, NBK_PORT_EAST, NBK_PREG_ABORT, abort_new_before);
  model.start_window();
  sync_tile();

  // Every chip streams through the change; the moved subtree keeps its line busy
  first = now_edge() + 200;
  random_hits(24, first, 16000);
  void'(subtree_of(ROUTE_CHIP, members));
  for (int i = 0; i < members.size(); i++)
    for (int c = 0; c < NCH; c++)
      for (int n = 0; n < 3; n++)
        disc_pulse(members[i], c, first + 4000 + n * 900 + c * 20 + i * 7, random_offset());
  wait_cycles(5000);
  check(u_mon.sops_received > 0 && u_route_west.sops_received == 0,
        "route change: no traffic on the old upstream line, or some on the new one, before the change");

  // A probe of the new port is held, and must leave exactly once
  held.push_back(probe_request(ROUTE_CHIP, NBK_PORT_WEST));
  ordered_route_change(ROUTE_CHIP, NBK_PORT_WEST, 4'h0, held, "route change", hold_reply_when);

  // Nothing after the hold reply on the old line; the releasing reply first on the new one
  old_line_sops = u_mon.sops_received;
  expect_hold_reply_last("route change");
  expect_release_reply_first("route change");

  wait_cycles(16000);
  drain(20000);
  new_line_packets = u_route_west.packets_received;
  check(u_mon.sops_received == old_line_sops,
        $sformatf("route change: %0d packets on the old upstream line after the hold reply",
                  u_mon.sops_received - old_line_sops));
  check(new_line_packets > 10,
        $sformatf("route change: only %0d packets on the new upstream line", new_line_packets));
  checked = compare_all("route change");
  mark_compared();
  check(checked >= CHIPS * 20, $sformatf("route change: only %0d records checked", checked));
  no_error_reports("route change");
  read_port_counter(old_parent, old_port, NBK_PREG_ABORT, value);
  check(value == abort_old_before, $sformatf("route change: old parent ABORT moved by %0d",
                                             value - abort_old_before));
  read_port_counter(new_parent, NBK_PORT_EAST, NBK_PREG_ABORT, value);
  check(value == abort_new_before, $sformatf("route change: new parent ABORT moved by %0d",
                                             value - abort_new_before));
  expect_clean_ports("route change");
  $display("route change: chip %0d moved from chip %0d to chip %0d, %0d packets on the new line, hold reply at %0d",
           ROUTE_CHIP, old_parent, new_parent, new_line_packets, hold_reply_when);
  unordered_phase();
endtask

// The chip is moved north and back west by ROUTE writes without hold while
// its subtree streams, so each write meets packets on the line and in the
// router. A packet on the line finishes on the old port, the next one takes
// the new port, and nothing is lost, duplicated or reordered at the chip.
task automatic unordered_phase();
  /*verilator no_inline_task*/
  string what = "route change without hold";
  int c = ROUTE_CHIP;
  int north_parent = neighbour(c, NBK_PORT_NORTH);
  int west_parent = neighbour(c, NBK_PORT_WEST);
  int members [$];
  int abort_north_before;
  int abort_west_before;
  int value;
  int north_packets;
  int west_packets;
  int checked;
  longint first;
  longint moved;
  read_port_counter(north_parent, NBK_PORT_SOUTH, NBK_PREG_ABORT, abort_north_before);
  read_port_counter(west_parent, NBK_PORT_EAST, NBK_PREG_ABORT, abort_west_before);
  check_nothing_since_compare(what);

  // The west port was never probed, and the sync must use its delay
  probe_tile();
  model.start_window();
  sync_tile();

  first = now_edge() + 200;
  random_hits(8, first, 12000);
  void'(subtree_of(c, members));
  foreach (members[i])
    for (int ch = 0; ch < NCH; ch++)
      for (int n = 0; n < 2; n++)
        disc_pulse(members[i], ch, first + 300 + n * 1500 + ch * 13 + i * 5, random_offset());
  wait_cycles(1500);
  west_packets = u_route_west.packets_received;
  north_packets = u_route_north.packets_received;

  // North under traffic, then back west under traffic
  ledger_start();
  unordered_route_change(c, NBK_PORT_NORTH, what);
  moved = now_edge();
  check(u_route_west.packets_received > west_packets,
        $sformatf("%s: no packet on the west line before the move north", what));
  wait_cycles(1500);
  check(u_route_north.packets_received > north_packets,
        $sformatf("%s: no packet on the north line after the move north", what));
  foreach (u_route_west.rx_q[j])
    check(u_route_west.rx_q[j].when < moved || u_route_west.rx_q[j].kind == NBK_KIND_CTRL,
          $sformatf("%s: hit on the west line at %0d, after the move north at %0d: %s", what,
                    u_route_west.rx_q[j].when, moved,
                    packet_str(u_route_west.rx_q[j].kind, u_route_west.rx_q[j].bits)));
  west_packets = u_route_west.packets_received;
  unordered_route_change(c, NBK_PORT_WEST, what);
  wait_cycles(1500);
  check(u_route_west.packets_received > west_packets,
        $sformatf("%s: no packet on the west line after the move back", what));
  ledger_check(what, 8000);
  drain(20000);
  restore_line_order(c, what);
  checked = compare_all(what);
  check(checked >= CHIPS * 8, $sformatf("%s: only %0d records checked", what, checked));
  no_error_reports(what);
  read_port_counter(north_parent, NBK_PORT_SOUTH, NBK_PREG_ABORT, value);
  check(value == abort_north_before, $sformatf("%s: north parent ABORT moved by %0d", what,
                                               value - abort_north_before));
  read_port_counter(west_parent, NBK_PORT_EAST, NBK_PREG_ABORT, value);
  check(value == abort_west_before, $sformatf("%s: west parent ABORT moved by %0d", what,
                                              value - abort_west_before));
  expect_clean_ports(what);
  $display("%s: %0d packets on the north line, %0d on the west line", what,
           u_route_north.packets_received, u_route_west.packets_received);
endtask

// -------------------------------------------------------------------
// Failover of the mid-tile chip
// -------------------------------------------------------------------

// Packets the chip started on its north line that were still on it at the
// cut, of which only these may be lost, and how many the cut caught in
// progress at the far receiver. A packet whose bits lost to the cut were
// zeros anyway still arrives whole, so it is not caught.
function automatic void line_packets(longint cut, int delay, ref rx_packet_t started [$],
                                     output int in_progress);
  in_progress = 0;
  started.delete();
  foreach (u_route_north.rx_q[i]) begin
    automatic rx_packet_t p = u_route_north.rx_q[i];
    automatic longint arrival = p.when + delay;
    if (arrival + 9 * NBK_CLOCKS_PER_CHAR <= cut) continue;
    started.push_back(p);
    if (arrival <= cut && !arrived_whole(p)) in_progress++;
  end
endfunction

// Reached the controller as a record or an error report. The test sends no
// command around its cuts, so a reply is never looked for.
function automatic bit arrived_whole(rx_packet_t p);
  automatic int k = model.index_of_id(p.bits[NBK_PKT_CHIP_HI:NBK_PKT_CHIP_LO]);
  if (k < 0) return 0;
  if (was_seen(k, p)) return 1;
  foreach (model.seen_errors[k][i])
    if (model.seen_errors[k][i].bits[NBK_PKT_HOP_LO-1:8] == p.bits[NBK_PKT_HOP_LO-1:8] &&
        model.seen_errors[k][i].bits[NBK_PKT_HOP_HI:NBK_PKT_HOP_LO] ==
        p.bits[NBK_PKT_HOP_HI:NBK_PKT_HOP_LO] + 5'(depth[ROUTE_CHIP]))
      return 1;
  return 0;
endfunction

function automatic bit was_seen(int k, rx_packet_t p);
  foreach (model.seen[k][i])
    if (model.seen[k][i].kind == p.kind &&
        model.seen[k][i].bits[NBK_PKT_HOP_LO-1:8] == p.bits[NBK_PKT_HOP_LO-1:8] &&
        model.seen[k][i].bits[NBK_PKT_HOP_HI:NBK_PKT_HOP_LO] ==
        p.bits[NBK_PKT_HOP_HI:NBK_PKT_HOP_LO] + 5'(depth[ROUTE_CHIP]))
      return 1;
  return 0;
endfunction

// Far-end state that the chip keeps for its north port once the line into it
// is cut at edge cut: 1 for XON, 0 for XOFF. A character that left the parent
// more than the line delay before the cut arrives whole. A change within two
// characters of that moment leaves the state unknown, and -1 is returned.
function automatic int frozen_parent_flow(longint cut, int delay);
  automatic longint last_arrival = cut - longint'(delay);
  automatic longint guard = 2 * NBK_CLOCKS_PER_CHAR;
  automatic int xon = 1;
  foreach (parent_flow_edges[i]) begin
    if (parent_flow_edges[i] > last_arrival - guard && parent_flow_edges[i] <= last_arrival + guard)
      return -1;
    if (parent_flow_edges[i] <= last_arrival) xon = int'(parent_flow_xon[i]);
  end
  return xon;
endfunction

// Packets the chip started on its north line after edge since
function automatic void north_packets_since(longint since, ref rx_packet_t packets [$]);
  packets.delete();
  foreach (u_route_north.rx_q[i])
    if (u_route_north.rx_q[i].when > since) packets.push_back(u_route_north.rx_q[i]);
endfunction

task automatic test_failover();
  /*verilator no_inline_task*/
  held_command_t held [$];
  int c = ROUTE_CHIP;
  int old_parent;
  int old_port;
  int members [$];
  int down_line;
  int up_line;
  longint first;
  longint cut;
  longint hold_reply_when;
  bit flushed;
  int parent_flow;
  int markers_expected;
  rx_packet_t after_cut [$];
  record_t markers [$];
  int lock_before;
  int lock_after;
  int abort_before;
  int abort_after;
  int far_lock_before;
  int far_lock_after;
  int in_progress;
  int lost;
  rx_packet_t started [$];
  logic [31:0] status;
  bring_up();
  old_parent = parent[c];
  old_port = parent_port[c];
  if (old_parent != ROUTE_CHIP - COLS || old_port != NBK_PORT_SOUTH)
    fail($sformatf("failover: chip %0d hangs on chip %0d port %0d, not on the chip north of it", c,
                   old_parent, old_port));
  down_line = line_into(c, up_port[c]);
  up_line = line_into(old_parent, old_port);
  void'(subtree_of(c, members));

  // Failover mask {north, west}; the lowest locked port stays upstream
  route_write(c, (32'b1 << NBK_PORT_NORTH) | (32'b1 << NBK_PORT_WEST), NBK_PORT_NORTH,
              "failover setup");
  read_port_counter(c, NBK_PORT_NORTH, NBK_PREG_LOCK_LOSS, lock_before);
  read_port_counter(old_parent, old_port, NBK_PREG_ABORT, abort_before);
  read_port_counter(old_parent, old_port, NBK_PREG_LOCK_LOSS, far_lock_before);

  // Phase 1: the downward line dies in mid-traffic and nothing is lost. A
  // burst on the subtree just before the cut keeps its old line busy and
  // leaves packets waiting for the new one. The chip's own transmitter still
  // works, and it keeps the parent's flow state from before the cut until it
  // loses lock, when the state returns to XON. At XON the flush marker is its
  // last packet on north. At XOFF, which the burst can leave on a larger
  // tile, nothing starts on north until the loss of lock, and then only the
  // marker, which takes a slot above the parent's XOFF level.
  model.start_window();
  sync_tile();
  first = now_edge() + 200;
  random_hits(16, first, 12000);
  foreach (members[i])
    for (int ch = 0; ch < NCH && ch < 24; ch++)
      disc_pulse(members[i], ch, first + 3600 + ch * 11 + i * 5, random_offset());
  wait_cycles(5000);
  line_cut[down_line] = 1;
  cut = now_edge();
  wait_failover_report(c, NBK_PORT_WEST, 20000, "failover");
  parent_flow = frozen_parent_flow(cut, line_cycles[down_line]);
  check(parent_flow >= 0,
        $sformatf("failover: the parent's flow state changed within two characters of the cut at %0d",
                  cut));
  if (parent_flow == 1) $display("failover: the chip keeps the parent's XON from the cut at %0d", cut);
  else $display("failover: the chip keeps the parent's XOFF from the cut at %0d", cut);
  markers_expected = 1;
  wait_flush_marker(c, NBK_PORT_NORTH, NBK_PORT_WEST, 20000, "failover", flushed);
  check(flushed, "failover: no flush marker (old north, new west) from the chip");
  failover_release(c, NBK_PORT_WEST, old_parent, old_port, "failover");
  wait_cycles(12000);
  drain(10000);
  take_flush_markers(c, markers);
  check(markers.size() == markers_expected,
        $sformatf("failover: %0d flush markers, expected %0d", markers.size(), markers_expected));

  // North line after the cut: the marker last at XON, the marker alone at XOFF
  north_packets_since(cut, after_cut);
  check(after_cut.size() > 0 && after_cut[$].kind == NBK_KIND_CTRL &&
        after_cut[$].bits[NBK_PKT_SUB_HI:NBK_PKT_SUB_LO] == NBK_SUB_FLUSH &&
        int'(after_cut[$].bits[NBK_FLUSH_OLD_HI:NBK_FLUSH_OLD_LO]) == NBK_PORT_NORTH &&
        int'(after_cut[$].bits[NBK_FLUSH_NEW_HI:NBK_FLUSH_NEW_LO]) == NBK_PORT_WEST,
        $sformatf("failover: the last packet on north after the cut is not the flush marker: %s",
                  after_cut.size() > 0 ? packet_str(after_cut[$].kind, after_cut[$].bits) : "none"));
  if (parent_flow == 0)
    check(after_cut.size() == 1,
          $sformatf("failover: the chip started %0d packets on north at XOFF after the cut, first %s",
                    after_cut.size(), after_cut.size() > 0 ?
                    packet_str(after_cut[0].kind, after_cut[0].bits) : "none"));
  check(reports_of(c, NBK_ERR_FAILOVER) == 1,
        $sformatf("failover: FAILOVER reports count %0d events, expected 1",
                  reports_of(c, NBK_ERR_FAILOVER)));
  void'(compare_all("failover, downward line cut"));
  allow_reports(c, '{NBK_ERR_CODE, NBK_ERR_LOCK_LOST, NBK_ERR_FAILOVER, NBK_ERR_PACKET_ABORT});
  only_allowed_reports("failover, downward line cut");
  read_port_counter(c, NBK_PORT_NORTH, NBK_PREG_LOCK_LOSS, lock_after);
  check(lock_after == lock_before + 1,
        $sformatf("failover: LOCK_LOSS of the cut port moved by %0d, expected 1",
                  lock_after - lock_before));
  read_port_counter(old_parent, old_port, NBK_PREG_ABORT, abort_after);
  check(abort_after == abort_before,
        $sformatf("failover: old parent ABORT moved by %0d with its receive line intact",
                  abort_after - abort_before));
  read_reg(c, NBK_REG_STATUS, status);
  check(status[7] && !status[6], $sformatf("failover: STATUS %08h, expected failover seen and no hold",
                                           status));
  mark_compared();

  // Back onto the mended north line by the ordered procedure, mask {north, west}
  line_cut[down_line] = 0;
  wait_cycles(4000);
  held.push_back(probe_request(c, NBK_PORT_NORTH));
  ordered_route_change(c, NBK_PORT_NORTH, 4'(1 << NBK_PORT_WEST), held, "failover return",
                       hold_reply_when);
  wait_cycles(2000);
  check_nothing_since_compare("failover return");

  // Phase 2: both lines die while the subtree saturates its upstream link
  read_port_counter(c, NBK_PORT_NORTH, NBK_PREG_LOCK_LOSS, lock_before);
  read_port_counter(old_parent, old_port, NBK_PREG_ABORT, abort_before);
  read_port_counter(old_parent, old_port, NBK_PREG_LOCK_LOSS, far_lock_before);
  model.start_window();
  sync_tile();
  first = now_edge() + 200;
  random_hits(6, first, 12000);
  foreach (members[i])
    for (int ch = 0; ch < NCH; ch++)
      for (int n = 0; n < 6; n++)
        disc_pulse(members[i], ch, first + 500 + n * 1200 + ch * 13 + i * 5, random_offset());
  wait_cycles(6000);
  u_route_north.rx_q.delete();
  wait_cycles(600);
  line_cut[down_line] = 1;
  line_cut[up_line] = 1;
  cut = now_edge();
  wait_failover_report(c, NBK_PORT_WEST, 20000, "failover, saturated");
  wait_fifo_empty(old_parent, old_port, 20000, "failover, saturated");
  failover_release(c, NBK_PORT_WEST, old_parent, old_port, "failover, saturated");
  wait_cycles(20000);
  drain(40000);
  markers.delete();
  foreach (members[i]) take_flush_markers(members[i], markers);

  // Lost records are exactly the hits that were on the dead line
  line_packets(cut, line_cycles[up_line] + 1, started, in_progress);
  lost = 0;
  foreach (started[i]) begin
    automatic int k = model.index_of_id(started[i].bits[NBK_PKT_CHIP_HI:NBK_PKT_CHIP_LO]);
    automatic logic [23:0] stamp = started[i].bits[NBK_HIT_STAMP_HI:NBK_HIT_STAMP_LO];
    automatic bit known;
    automatic logic [31:0] now_time;
    automatic int epoch;
    automatic longint when;
    if (k < 0 || started[i].kind == NBK_KIND_CTRL || was_seen(k, started[i])) continue;
    lost++;
    now_time = model.tile_time(k, now_edge(), known, epoch);
    when = now_edge() - longint'(24'(now_time[23:0] - stamp));
    model.allow_loss(k, (model.loss_from[k] >= 0 && model.loss_from[k] < when) ?
                     model.loss_from[k] : when,
                     (model.loss_to[k] > when) ? model.loss_to[k] : when);
  end
  void'(compare_all("failover, saturated"));
  read_port_counter(old_parent, old_port, NBK_PREG_ABORT, abort_after);
  read_port_counter(old_parent, old_port, NBK_PREG_LOCK_LOSS, far_lock_after);
  read_port_counter(c, NBK_PORT_NORTH, NBK_PREG_LOCK_LOSS, lock_after);
  $display("failover, saturated: %0d packets started on the dead line, %0d cut in progress, %0d hits lost, ABORT +%0d",
           started.size(), in_progress, lost, abort_after - abort_before);
  check(lock_after == lock_before + 1 && far_lock_after == far_lock_before + 1,
        $sformatf("failover, saturated: LOCK_LOSS moved by %0d and %0d, expected 1 at each end",
                  lock_after - lock_before, far_lock_after - far_lock_before));
  check(abort_after - abort_before == in_progress,
        $sformatf("failover, saturated: old parent ABORT moved by %0d, %0d packets were cut on the line",
                  abort_after - abort_before, in_progress));
  check(reports_of(c, NBK_ERR_FAILOVER) == 1,
        $sformatf("failover, saturated: FAILOVER reports count %0d events, expected 1",
                  reports_of(c, NBK_ERR_FAILOVER)));
  allow_reports(c, '{NBK_ERR_CODE, NBK_ERR_LOCK_LOST, NBK_ERR_FAILOVER, NBK_ERR_PACKET_ABORT});
  allow_reports(old_parent, '{NBK_ERR_CODE, NBK_ERR_LOCK_LOST, NBK_ERR_PACKET_ABORT});
  only_allowed_reports("failover, saturated");
  expect_clean_ports("failover");
endtask

// -------------------------------------------------------------------
// TRIG groups with flipped fields and a route change
// -------------------------------------------------------------------

// Flips one bit inside the field of the next TRIG the controller commits
task automatic flip_next_trig_field();
  /*verilator no_inline_task*/
  @(u_ctl.trig_committed);
  wait_cycles(2 * NBK_CLOCKS_PER_CHAR + 10);
  line_flip_gap[LINE_CTL_DOWN] = 0;
  line_flips[LINE_CTL_DOWN] = 1;
endtask

task automatic test_trig_route();
  /*verilator no_inline_task*/
  held_command_t held [$];
  longint base;
  longint hold_reply_when;
  longint commit;
  logic [15:0] age;
  int field_before;
  int field_after;
  int flipped = 0;
  int latency;
  int pre;
  int post;
  logic [6:0] id = 7'd40;
  bring_up();
  configure_all(NBK_REG_LATENCY, 32'd2048);
  foreach (bfs_order[i]) write_reg(bfs_order[i], NBK_REG_MODE, 32'(NBK_READOUT_COMBINED) | 32'h4);
  latency = 2048;
  pre = int'(model.regs[ROOT][NBK_REG_PRE]);
  post = int'(model.regs[ROOT][NBK_REG_POST]);
  read_port_counter(ROOT, CTL_PORT, NBK_PREG_FIELD_ERR, field_before);
  model.start_window();
  sync_tile();

  // Twelve triggers 900 cycles apart; the 3rd, 7th and 8th lose their field
  // on the controller's line, and the route changes after the 5th
  base = now_edge() + 1500;
  random_hits(24, base - 400, 12 * 900);
  for (int t = 0; t < 12; t++) begin
    automatic longint moment = base + t * 900;
    for (int k = 0; k < CHIPS; k++) disc_pulse(k, 60 % NCH, moment + 10 + k, random_offset());
    while (now_edge() < moment + 20) @(posedge clk);
    if (t == 2 || t == 6 || t == 7) begin
      fork
        flip_next_trig_field();
      join_none
      u_ctl.send_trig(id, moment, commit, age);
      wait_cycles(6 * NBK_CLOCKS_PER_CHAR);
      flipped++;
    end else begin
      u_ctl.send_trig(id, moment, commit, age);
      model.note_trig(id, moment, commit, age);
    end
    id++;
    // The route change takes as long as it takes, so later triggers start
    // after it
    if (t == 4) begin
      held.push_back(probe_request(ROUTE_CHIP, NBK_PORT_WEST));
      ordered_route_change(ROUTE_CHIP, NBK_PORT_WEST, 4'h0, held, "trig route", hold_reply_when);
      base = now_edge() + 200 - (t + 1) * 900;
    end
  end
  check(line_flipped[LINE_CTL_DOWN] == flipped, "trig route: not every flip applied");
  drain(latency + pre + post + NBK_G_CYCLES + 4000);
  wait_cycles(NBK_ERR_HOLDOFF_CYCLES);
  void'(compare_all("trig route"));
  read_port_counter(ROOT, CTL_PORT, NBK_PREG_FIELD_ERR, field_after);
  check(field_after - field_before == flipped,
        $sformatf("trig route: root FIELD_ERR moved by %0d for %0d flipped TRIG fields",
                  field_after - field_before, flipped));
  for (int k = 0; k < CHIPS; k++) begin
    automatic int events = reports_of(k, NBK_ERR_TRIGGER);
    check(events == model.flagged_summaries[k],
          $sformatf("trig route: chip %0d reported %0d TRIGGER events, the model flags %0d summaries",
                    k, events, model.flagged_summaries[k]));
  end
  allow_reports_everywhere('{NBK_ERR_TRIGGER});
  allow_reports(ROOT, '{NBK_ERR_CODE, NBK_ERR_FIELD_CRC});
  only_allowed_reports("trig route");
  foreach (bfs_order[i]) begin
    automatic int k = bfs_order[i];
    expect_reg(k, NBK_REG_TRIG_ACCEPTED, 32'(model.trig_accepted[k]));
    expect_reg(k, NBK_REG_TRIG_MISSED, 32'(model.trig_missed[k]));
    expect_reg(k, NBK_REG_TRIG_LATE, 32'(model.trig_late[k]));
    expect_reg(k, NBK_REG_TRIG_BUSY, 32'(model.trig_busy[k]));
  end
  expect_clean_ports("trig route");
endtask

// -------------------------------------------------------------------
// Picker moves between a probe and a sync; relock, probe, sync
// -------------------------------------------------------------------

task automatic test_repick_relock();
  /*verilator no_inline_task*/
  int cycles [$];
  int phase [$];
  int c = ROUTE_CHIP;
  int down_line;
  int up_line;
  int pair = -1;
  int lock_before;
  int lock_after;
  bit flushed;
  record_t markers [$];
  logic [31:0] delay;
  logic [31:0] drift;
  bring_up();

  // Re-pick: after the probe every line moves by up to one cycle, phase included
  foreach (link_a[i]) begin
    automatic int step = (line_cycles[link_a[i]] > 6) ? -1 : 1;
    cycles.push_back(line_cycles[link_a[i]] + (($urandom_range(0, 1) == 1) ? step : 0));
    phase.push_back(random_phase());
  end
  step_links_to(cycles, phase);
  model.start_window();
  sync_tile();
  check_alignment("re-pick");
  no_error_reports("re-pick");
  mark_compared();

  // Relock: both lines of the chip's upstream link die for a while and come
  // back two cycles longer. Its only failover port is that one, so it holds
  // and waits for the relock
  down_line = line_into(c, up_port[c]);
  up_line = line_into(parent[c], parent_port[c]);
  foreach (link_a[i]) if (link_a[i] == down_line || link_b[i] == down_line) pair = i;
  read_port_counter(c, up_port[c], NBK_PREG_LOCK_LOSS, lock_before);
  model.start_window();
  line_cut[down_line] = 1;
  line_cut[up_line] = 1;
  wait_cycles(3000);
  set_line_pair(pair, (line_cycles[down_line] > 6) ? line_cycles[down_line] - 2 :
                line_cycles[down_line] + 2, random_phase());
  line_cut[down_line] = 0;
  line_cut[up_line] = 0;
  wait_failover_report(c, up_port[c], 20000, "relock");
  wait_fifo_empty(parent[c], parent_port[c], 20000, "relock");
  route_write(c, 32'b1 << up_port[c], up_port[c], "relock");
  wait_cycles(2000);
  drain();
  take_flush_markers(c, markers);
  void'(compare_all("relock"));
  allow_reports(c, '{NBK_ERR_CODE, NBK_ERR_LOCK_LOST, NBK_ERR_FAILOVER, NBK_ERR_PACKET_ABORT});
  allow_reports(parent[c], '{NBK_ERR_CODE, NBK_ERR_LOCK_LOST, NBK_ERR_PACKET_ABORT});
  only_allowed_reports("relock");
  read_port_counter(c, up_port[c], NBK_PREG_LOCK_LOSS, lock_after);
  check(lock_after == lock_before + 1,
        $sformatf("relock: LOCK_LOSS moved by %0d, expected 1", lock_after - lock_before));
  mark_compared();

  // One probe of the relocked link from the chip, then a sync
  write_reg(c, NBK_REG_ACTION, 32'b1 << up_port[c]);
  wait_cycles(PROBE_SETTLE_CYCLES);
  model.start_window();
  sync_tile();
  check_alignment("relock");
  no_error_reports("relock, after the sync");
endtask

// -------------------------------------------------------------------
// Commands to a held chip
// -------------------------------------------------------------------

// The chip is held by a ROUTE write while every chip streams. Eight commands
// follow for it, mixed with commands for the other chips, then the releasing
// write: the first four held commands are executed and the rest refused. The
// refused ACTION write would probe the new port, and no PROBE may leave.
task automatic test_route_hold_commands();
  /*verilator no_inline_task*/
  int c = ROUTE_CHIP;
  int old_parent;
  int old_port;
  int new_parent;
  int new_up = NBK_PORT_WEST;
  int old_up;
  int members [$];
  int refused = 0;
  int checked;
  int old_line_sops;
  longint first;
  longint hold_reply_when;
  logic [31:0] refused_before;
  logic [31:0] pkt_out_before;
  logic [31:0] value;
  logic [31:0] scratch_value = 32'h5A5A_0001;
  logic [31:0] trim_value;
  held_command_t sent [$];
  held_command_t expected_held [$];
  bring_up();
  old_parent = parent[c];
  old_port = parent_port[c];
  old_up = up_port[c];
  new_parent = neighbour(c, new_up);
  trim_value = model.regs[c][NBK_REG_TRIM_BASE];
  check(MON_CHIP == old_parent && MON_PORT == old_port,
        "hold commands: the bench monitor does not listen on the old upstream line");
  read_reg(c, NBK_REG_HOLD_REFUSED, refused_before);

  model.start_window();
  sync_tile();
  first = now_edge() + 200;
  random_hits(24, first, 20000);
  void'(subtree_of(c, members));
  foreach (members[i])
    for (int ch = 0; ch < NCH; ch++)
      for (int n = 0; n < 3; n++)
        disc_pulse(members[i], ch, first + 3000 + n * 2500 + ch * 20 + i * 7, random_offset());
  wait_cycles(4000);
  read_port_counter(c, old_up, NBK_PREG_PKT_OUT, pkt_out_before);
  check(u_mon.sops_received > 0 && u_route_west.sops_received == 0,
        "hold commands: no traffic on the old upstream line, or some on the new one, before the hold");

  // Held: the first four are executed, among them a ROUTE write with hold 1
  expected_held.push_back(held_cmd(c, 1, NBK_REG_SCRATCH, scratch_value, 1, scratch_value));
  expected_held.push_back(held_cmd(c, 0, NBK_REG_SCRATCH, 0, 1, scratch_value));
  expected_held.push_back(held_cmd(c, 1, NBK_REG_ROUTE, 32'h100 | (32'b1 << old_up), 1,
                                   route_value(32'h100 | (32'b1 << old_up), old_up)));
  expected_held.push_back(held_cmd(c, 0, NBK_REG_TRIM_BASE, 0, 1, trim_value));
  expected_held.push_back(held_cmd(c, 1, NBK_REG_ACTION, 32'h10 | (32'b1 << new_up), 0, 0));
  expected_held.push_back(held_cmd(c, 1, NBK_REG_SCRATCH, 32'hDEAD_0002, 0, 0));
  expected_held.push_back(held_cmd(c, 1, NBK_REG_TRIM_BASE, 32'h7654_3210, 0, 0));
  expected_held.push_back(held_cmd(c, 0, NBK_REG_HOLD_REFUSED, 0, 0, 0));

  // Commands for the other chips in between, the old and new parents' among them
  foreach (expected_held[i]) begin
    sent.push_back(expected_held[i]);
    if (!expected_held[i].executed) refused++;
    case (i)
      1: sent.push_back(held_cmd(old_parent, 1, NBK_REG_SCRATCH, 32'h0BAD_0001, 1, 32'h0BAD_0001));
      3: sent.push_back(held_cmd(new_parent, 0, NBK_REG_SCRATCH, 0, 1,
                                 model.regs[new_parent][NBK_REG_SCRATCH]));
      5: sent.push_back(held_cmd(ROOT, 0, NBK_REG_ROUTE, 0, 1,
                                 route_value(32'b1 << up_port[ROOT], up_port[ROOT])));
      6: sent.push_back(held_cmd(old_parent, 0, NBK_REG_SCRATCH, 0, 1, 32'h0BAD_0001));
      default: ;
    endcase
  end
  ordered_route_change(c, new_up, 4'h0, sent, "hold commands", hold_reply_when);
  old_line_sops = u_mon.sops_received;
  expect_hold_reply_last("hold commands");
  expect_release_reply_first("hold commands");

  // Refused writes changed nothing and cleared no counter
  expect_reg(c, NBK_REG_HOLD_REFUSED, refused_before + 32'(refused));
  expect_reg(c, NBK_REG_SCRATCH, scratch_value);
  expect_reg(c, NBK_REG_TRIM_BASE, trim_value);
  expect_reg(c, NBK_REG_CMD_ENABLE, 32'b1 << new_up);
  expect_reg(c, NBK_REG_ROUTE, route_value(32'b1 << new_up, new_up));
  expect_reg(c, NBK_REG_STATUS, 32'h0, 32'h40);
  read_port_counter(c, old_up, NBK_PREG_PKT_OUT, value);
  check(pkt_out_before > 0 && value > pkt_out_before,
        $sformatf("hold commands: PKT_OUT of the old upstream port reads %0d, %0d before the hold",
                  value, pkt_out_before));

  // The streams of every chip: nothing lost, duplicated or reordered
  wait_cycles(16000);
  drain(20000);
  check(u_mon.sops_received == old_line_sops,
        $sformatf("hold commands: %0d packets on the old upstream line after the hold reply",
                  u_mon.sops_received - old_line_sops));
  checked = compare_all("hold commands");
  check(checked >= CHIPS * 20, $sformatf("hold commands: only %0d records checked", checked));
  no_error_reports("hold commands");
  expect_clean_ports("hold commands");
  $display("hold commands: chip %0d held at %0d, %0d commands refused, %0d packets on the new line",
           c, hold_reply_when, refused, u_route_west.packets_received);
endtask

// -------------------------------------------------------------------
// Stale delay on the controller's link
// -------------------------------------------------------------------

// Root's DELAY and DRIFT on the controller's port
task automatic read_root_delay(output logic [31:0] delay, output int drift);
  /*verilator no_inline_task*/
  logic [31:0] raw;
  read_reg(ROOT, port_reg(CTL_PORT, NBK_PREG_DELAY), delay);
  read_reg(ROOT, port_reg(CTL_PORT, NBK_PREG_DRIFT), raw);
  drift = int'($signed(raw[7:0]));
endtask

// Moves the controller's link by `step` cycles both ways, one cycle at a time
task automatic step_controller_link(int step);
  /*verilator no_inline_task*/
  int cycles [$];
  int phase [$];
  foreach (link_a[i]) begin
    cycles.push_back(line_cycles[link_a[i]] + ((i == 0) ? step : 0));
    phase.push_back((i == 0) ? random_phase() : line_phase[link_a[i]]);
  end
  step_links_to(cycles, phase);
endtask

// Phase 1: the line into the root dies and the link grows by two cycles both
// ways meanwhile. The controller's receiver follows, the root relocks without
// counting, and one probe from the root (far end not stale) restores it.
// Phase 2: the line into the controller dies and the link shrinks back. The
// root follows, the controller is stale, the root's probe leaves its DELAY
// alone, and one probe from the controller restores the controller's delay.
task automatic test_route_stale_probe();
  /*verilator no_inline_task*/
  int step;
  int drift;
  int drift_before;
  int ctl_delay;
  int ctl_offset;
  int lock_before;
  int value;
  bit asym;
  bit ok;
  bit flushed;
  logic [31:0] delay;
  logic [31:0] delay_before;
  record_t markers [$];
  bring_up();
  check(link_a[0] == LINE_CTL_DOWN && link_b[0] == LINE_CTL_UP,
        "stale probe: the first link pair is not the controller's");

  // The controller's own delay on a fresh link gives its offset from the line
  u_ctl.probe(ctl_delay, asym, ok);
  check(ok && !asym && !u_ctl.stale, $sformatf("stale probe: controller probe ok %0d asym %0d stale %0d",
                                               ok, asym, u_ctl.stale));
  ctl_offset = ctl_delay + u_ctl.drift - line_cycles[LINE_CTL_UP];
  read_root_delay(delay_before, drift_before);
  check(delay_before[17] && !delay_before[18],
        $sformatf("stale probe: root DELAY %08h before the relock", delay_before));

  // Phase 1
  step = (line_cycles[LINE_CTL_DOWN] > 6) ? -2 : 2;
  read_port_counter(ROOT, CTL_PORT, NBK_PREG_LOCK_LOSS, lock_before);
  lock_before = lock_before + 1;
  model.start_window();
  line_cut[LINE_CTL_DOWN] = 1;
  wait_cycles(1000);
  step_controller_link(step);
  wait_cycles(1500);
  line_cut[LINE_CTL_DOWN] = 0;
  wait_failover_report(ROOT, CTL_PORT, 20000, "stale probe");
  wait_flush_marker(ROOT, CTL_PORT, CTL_PORT, 20000, "stale probe", flushed);
  check(flushed, "stale probe: no flush marker from the root");
  route_write(ROOT, 32'b1 << CTL_PORT, CTL_PORT, "stale probe release");
  take_flush_markers(ROOT, markers);
  allow_reports(ROOT, '{NBK_ERR_CODE, NBK_ERR_LOCK_LOST, NBK_ERR_FAILOVER, NBK_ERR_PACKET_ABORT});
  only_allowed_reports("stale probe, relock");
  read_port_counter(ROOT, CTL_PORT, NBK_PREG_LOCK_LOSS, value);
  check(value == lock_before, $sformatf("stale probe: root LOCK_LOSS reads %0d, expected %0d", value,
                                        lock_before));
  check(!u_ctl.stale, "stale probe: the controller went stale with its line intact");

  read_root_delay(delay, drift);
  check(delay[18] && delay[17] && drift == drift_before,
        $sformatf("stale probe: root DELAY %08h DRIFT %0d after the relock, expected stale, valid and DRIFT %0d",
                  delay, drift, drift_before));
  write_reg(ROOT, NBK_REG_ACTION, 32'b1 << CTL_PORT);
  wait_cycles(PROBE_SETTLE_CYCLES);
  check(u_ctl.reply_probe_stale == 0, "stale probe: the controller answered as stale");
  read_root_delay(delay, drift);
  check(!delay[18] && delay[17] && !delay[16] &&
        drift == int'($signed(u_ctl.reply_probe_drift)) &&
        int'($signed(delay[15:0])) + drift == line_cycles[LINE_CTL_DOWN] + 1,
        $sformatf("stale probe: root DELAY %08h DRIFT %0d after its probe, expected DRIFT %0d and effective delay %0d",
                  delay, drift, $signed(u_ctl.reply_probe_drift), line_cycles[LINE_CTL_DOWN] + 1));
  model.start_window();
  sync_tile();
  check_alignment("stale probe, root");
  no_error_reports("stale probe, root");
  mark_compared();

  // Phase 2
  lock_before = u_ctl.lock_losses;
  line_cut[LINE_CTL_UP] = 1;
  wait_cycles(1000);
  step_controller_link(-step);
  wait_cycles(1500);
  line_cut[LINE_CTL_UP] = 0;
  wait_cycles(2000);
  check(u_ctl.stale && u_ctl.lock_losses == lock_before + 1,
        $sformatf("stale probe: controller stale %0d after %0d losses of lock", u_ctl.stale,
                  u_ctl.lock_losses - lock_before));
  read_root_delay(delay_before, drift);
  check(!delay_before[18] && int'($signed(delay_before[15:0])) + drift == line_cycles[LINE_CTL_DOWN] + 1,
        $sformatf("stale probe: root DELAY %08h DRIFT %0d after the step, expected effective delay %0d",
                  delay_before, drift, line_cycles[LINE_CTL_DOWN] + 1));
  write_reg(ROOT, NBK_REG_ACTION, 32'b1 << CTL_PORT);
  wait_cycles(PROBE_SETTLE_CYCLES);
  check(u_ctl.reply_probe_stale == 1, "stale probe: the stale controller answered as not stale");
  read_root_delay(delay, value);
  check(delay == delay_before && value == drift,
        $sformatf("stale probe: root DELAY %08h DRIFT %0d after probing a stale far end, expected %08h and %0d",
                  delay, value, delay_before, drift));

  u_ctl.probe(ctl_delay, asym, ok);
  check(ok && !asym && !u_ctl.stale && u_ctl.drift == drift &&
        ctl_delay + u_ctl.drift == line_cycles[LINE_CTL_UP] + ctl_offset,
        $sformatf("stale probe: controller probe ok %0d asym %0d stale %0d, delay %0d drift %0d, expected drift %0d and effective delay %0d",
                  ok, asym, u_ctl.stale, ctl_delay, u_ctl.drift, drift,
                  line_cycles[LINE_CTL_UP] + ctl_offset));
  write_reg(ROOT, NBK_REG_ACTION, 32'b1 << CTL_PORT);
  wait_cycles(PROBE_SETTLE_CYCLES);
  model.start_window();
  sync_tile();
  check_alignment("stale probe, controller");
  no_error_reports("stale probe, controller");
  $display("stale probe: link stepped by %0d and back, controller offset %0d, %0d stale probes at the controller",
           step, ctl_offset, u_ctl.stale_probes);
endtask

// -------------------------------------------------------------------
// Long route and a looping command
// -------------------------------------------------------------------

// Where the flood of a command for no chip is dropped by the hop limit:
// kills[k][p] counts the copies chip k drops that arrived on port p. A copy
// over the limit with exactly one port to be forwarded on counts once. Whether
// one with no such port or with several counts, and how often, is not defined,
// so its port is marked undecided and not checked.
function automatic void predict_hop_kills(ref int kills [CHIPS][4], ref bit undecided [CHIPS][4]);
  int queue_chip [$];
  int queue_port [$];
  int queue_hop [$];
  foreach (kills[k, p]) begin
    kills[k][p] = 0;
    undecided[k][p] = 0;
  end
  queue_chip.push_back(ROOT);
  queue_port.push_back(CTL_PORT);
  queue_hop.push_back(0);
  for (int steps = 0; queue_chip.size() > 0 && steps < 10000; steps++) begin
    automatic int k = queue_chip.pop_front();
    automatic int p = queue_port.pop_front();
    automatic int hop = queue_hop.pop_front();
    automatic logic [3:0] mask = model.regs[k][NBK_REG_COMMAND_MASK][3:0];
    automatic int forward = 0;
    if (!model.regs[k][NBK_REG_CMD_ENABLE][p]) continue;
    for (int q = 0; q < 4; q++) if (mask[q] && q != p) forward++;
    if (hop + 1 > int'(model.regs[k][NBK_REG_HOP_LIMIT][4:0])) begin
      if (forward == 1) kills[k][p]++;
      else undecided[k][p] = 1;
      continue;
    end
    for (int q = 0; q < 4; q++) begin
      automatic int j = neighbour(k, q);
      if (!mask[q] || q == p || j < 0) continue;
      queue_chip.push_back(j);
      queue_port.push_back((q + 2) % 4);
      queue_hop.push_back(hop + 1);
    end
  end
endfunction

function automatic int port_toward(int k, int j);
  for (int p = 0; p < 4; p++) if (neighbour(k, p) == j) return p;
  return -1;
endfunction

// Commands of chip k come from `to` instead of `from`. Every write has one
// path at every step: k takes the new port before `from` stops sending to it,
// and drops the old port only once `to` sends
task automatic move_command_parent(int k, int from, int to);
  /*verilator no_inline_task*/
  automatic int port_from = port_toward(k, from);
  automatic int port_to = port_toward(k, to);
  if (from == to) return;
  write_reg(k, NBK_REG_CMD_ENABLE, model.regs[k][NBK_REG_CMD_ENABLE] | (32'b1 << port_to));
  write_reg(from, NBK_REG_COMMAND_MASK,
            model.regs[from][NBK_REG_COMMAND_MASK] & ~(32'b1 << port_toward(from, k)));
  write_reg(to, NBK_REG_COMMAND_MASK,
            model.regs[to][NBK_REG_COMMAND_MASK] | (32'b1 << port_toward(to, k)));
  write_reg(k, NBK_REG_CMD_ENABLE, model.regs[k][NBK_REG_CMD_ENABLE] & ~(32'b1 << port_from));
endtask

task automatic read_hop_kills(ref command_t reads [$]);
  /*verilator no_inline_task*/
  reads.delete();
  for (int k = 0; k < CHIPS; k++)
    for (int p = 0; p < 4; p++)
      if (connected_ports(k)[p]) reads.push_back(make_cmd(k, 0, port_reg(p, NBK_PREG_HOP_KILL), 0));
  run_commands(reads);
endtask

// The commands form one chain from the root through the first square of the
// tile, and the last chip of the square feeds the root. Only the root's own
// CMD_ENABLE write closes and opens the loop, and a command for the root is
// not forwarded. While the loop is closed the only command sent is the one for
// no chip, so every command of the test reaches its chip once.
task automatic run_loop(string what);
  /*verilator no_inline_task*/
  int kills [CHIPS][4];
  bit undecided [CHIPS][4];
  int command_parent [4];
  int back_port;
  int last = ROUTE_LOOP[3];
  int expected_total = 0;
  int replies_before;
  int commands_before;
  logic [31:0] saved_mask [CHIPS];
  logic [31:0] saved_enable [CHIPS];
  logic [31:0] root_scratch = model.regs[ROOT][NBK_REG_SCRATCH];
  command_t kills_before [$];
  command_t kills_after [$];
  check(ROUTE_LOOP[0] == ROOT, $sformatf("%s: the loop does not start at the root", what));
  for (int k = 0; k < CHIPS; k++) begin
    saved_mask[k] = model.regs[k][NBK_REG_COMMAND_MASK];
    saved_enable[k] = model.regs[k][NBK_REG_CMD_ENABLE];
  end
  foreach (command_parent[i]) command_parent[i] = parent[ROUTE_LOOP[i]];
  for (int i = 1; i < 4; i++)
    for (int j = i; j < 4; j++)
      check(!in_subtree(ROUTE_LOOP[i - 1], ROUTE_LOOP[j]),
            $sformatf("%s: chip %0d of the loop lies below chip %0d", what, ROUTE_LOOP[i - 1],
                      ROUTE_LOOP[j]));
  replies_before = replies_received;
  commands_before = commands_sent;
  read_hop_kills(kills_before);

  // Chain through the square, then close it at the root
  for (int i = 1; i < 4; i++)
    move_command_parent(ROUTE_LOOP[i], command_parent[i], ROUTE_LOOP[i - 1]);
  back_port = port_toward(ROOT, last);
  write_reg(last, NBK_REG_COMMAND_MASK,
            model.regs[last][NBK_REG_COMMAND_MASK] | (32'b1 << port_toward(last, ROOT)));
  write_reg(ROOT, NBK_REG_CMD_ENABLE, model.regs[ROOT][NBK_REG_CMD_ENABLE] | (32'b1 << back_port));
  predict_hop_kills(kills, undecided);
  foreach (kills[k, p]) expected_total += kills[k][p];
  check(expected_total > 0, $sformatf("%s: bench loop predicts no hop kill", what));

  // A write for an ID no chip has goes round until the hop limit drops it,
  // and nothing answers it
  model.start_window();
  begin
    automatic command_t nobody = make_cmd(ROOT, 1, NBK_REG_SCRATCH, 32'h1234_5678, 7'd120);
    nobody.k = -1;
    send_unanswered(nobody);
  end
  wait_cycles(32 * 900);
  wait_cycles(NBK_ERR_HOLDOFF_CYCLES);

  // Open the loop at the root, then undo the chain from its end
  write_reg(ROOT, NBK_REG_CMD_ENABLE, model.regs[ROOT][NBK_REG_CMD_ENABLE] & ~(32'b1 << back_port));
  write_reg(last, NBK_REG_COMMAND_MASK,
            model.regs[last][NBK_REG_COMMAND_MASK] & ~(32'b1 << port_toward(last, ROOT)));
  for (int i = 3; i >= 1; i--)
    move_command_parent(ROUTE_LOOP[i], ROUTE_LOOP[i - 1], command_parent[i]);
  for (int k = 0; k < CHIPS; k++)
    check(model.regs[k][NBK_REG_COMMAND_MASK] == saved_mask[k] &&
          model.regs[k][NBK_REG_CMD_ENABLE] == saved_enable[k],
          $sformatf("%s: bench left chip %0d with COMMAND_MASK %0h and CMD_ENABLE %0h", what, k,
                    model.regs[k][NBK_REG_COMMAND_MASK], model.regs[k][NBK_REG_CMD_ENABLE]));

  read_hop_kills(kills_after);
  foreach (kills_after[i]) begin
    automatic int k = kills_after[i].k;
    automatic int p = (int'(kills_after[i].addr) - NBK_REG_PORT_BASE) / NBK_PORT_REG_STRIDE;
    if (!kills_after[i].ok || !kills_before[i].ok) continue;
    if (undecided[k][p]) begin
      $display("%s: chip %0d HOP_KILL of port %0d moved by %0d, not checked", what, k, p,
               kills_after[i].value - kills_before[i].value);
      continue;
    end
    check(int'(kills_after[i].value - kills_before[i].value) == kills[k][p],
          $sformatf("%s: chip %0d HOP_KILL of port %0d moved by %0d, expected %0d", what, k, p,
                    kills_after[i].value - kills_before[i].value, kills[k][p]));
  end
  for (int k = 0; k < CHIPS; k++) begin
    automatic int expected = 0;
    automatic bit open_count = 0;
    for (int p = 0; p < 4; p++) begin
      expected += kills[k][p];
      open_count |= undecided[k][p];
    end
    if (open_count) continue;
    check(reports_of(k, NBK_ERR_HOP_KILL) == expected,
          $sformatf("%s: chip %0d HOP_KILL reports count %0d events, expected %0d", what, k,
                    reports_of(k, NBK_ERR_HOP_KILL), expected));
  end
  allow_reports_everywhere('{NBK_ERR_HOP_KILL});
  only_allowed_reports(what);
  expect_reg(ROOT, NBK_REG_SCRATCH, root_scratch);

  // Every command of the test was answered once
  wait_cycles(4000);
  check(replies_received - replies_before == commands_sent - commands_before,
        $sformatf("%s: %0d replies to %0d commands", what, replies_received - replies_before,
                  commands_sent - commands_before));
  $display("%s: %0d hop kills predicted, loop through chips %0d, %0d, %0d, %0d", what,
           expected_total, ROUTE_LOOP[0], ROUTE_LOOP[1], ROUTE_LOOP[2], ROUTE_LOOP[3]);
endtask

task automatic test_hop_loop();
  /*verilator no_inline_task*/
  bring_up();
  run_loop("hop loop");
endtask

task automatic test_long_route();
  /*verilator no_inline_task*/
  int checked;
  build_snake();
  if (!tree_consistent("long route")) return;
  list_links();
  reset_and_bootstrap();
  probe_all();
  $display("long route: deepest chip at %0d hops: %s", depth_max(),
           path_of(bfs_order[bfs_order.size() - 1]));
  check(depth_max() == CHIPS - 1, $sformatf("long route: deepest chip at %0d hops", depth_max()));
  model.start_window();
  sync_tile();
  check_time_registers("long route");
  random_hits(6, now_edge() + 200, 6000);
  wait_cycles(6500);
  drain();
  checked = compare_all("long route");
  check(checked >= CHIPS * 6, $sformatf("long route: only %0d records checked", checked));
  no_error_reports("long route");
  mark_compared();
  run_loop("long route loop");
endtask
