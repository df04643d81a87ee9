// Flush marker of a failover by soft link reset, included in the tile testbench module

function automatic logic [63:0] flush_marker_bits(int k, int old_port, int new_port, int hops);
  logic [63:0] p = '0;
  p[NBK_PKT_HOP_HI:NBK_PKT_HOP_LO] = 5'(hops);
  p[NBK_PKT_CHIP_HI:NBK_PKT_CHIP_LO] = model.chip_id[k];
  p[NBK_PKT_SUB_HI:NBK_PKT_SUB_LO] = NBK_SUB_FLUSH;
  p[NBK_FLUSH_OLD_HI:NBK_FLUSH_OLD_LO] = 2'(old_port);
  p[NBK_FLUSH_NEW_HI:NBK_FLUSH_NEW_LO] = 2'(new_port);
  return seal_packet(NBK_KIND_CTRL, p);
endfunction

function automatic logic [63:0] failover_report_bits(int k, int new_port, int count);
  logic [63:0] p = '0;
  p[NBK_PKT_CHIP_HI:NBK_PKT_CHIP_LO] = model.chip_id[k];
  p[NBK_PKT_SUB_HI:NBK_PKT_SUB_LO] = NBK_SUB_ERROR;
  p[NBK_ERR_CLASS_HI:NBK_ERR_CLASS_LO] = NBK_ERR_FAILOVER;
  p[NBK_ERR_SOURCE_HI:NBK_ERR_SOURCE_LO] = 6'(new_port);
  p[NBK_ERR_COUNT_HI:NBK_ERR_COUNT_LO] = 16'(count);
  return seal_packet(NBK_KIND_CTRL, p);
endfunction

// Hits of one chip, each channel's hits at least 200 cycles apart
task automatic flush_hits(int k, int count, longint first, int span);
  /*verilator no_inline_task*/
  longint next_free[NCH];
  foreach (next_free[ch]) next_free[ch] = first;
  for (int i = 0; i < count; i++) begin
    automatic int ch = $urandom_range(0, NCH - 1);
    automatic longint when = first + longint'($urandom_range(0, span));
    if (when < next_free[ch]) when = next_free[ch];
    next_free[ch] = when + 200;
    disc_pulse(k, ch, when, random_offset());
  end
endtask

// First edge of a run of 22 or more cycles without a change on the watched link_tx
function automatic longint low_run_after(longint since);
  for (int i = 1; i < reset_tx_changes.size(); i++)
    if (reset_tx_changes[i-1] >= since && reset_tx_changes[i] - reset_tx_changes[i-1] >= 22)
      return reset_tx_changes[i-1];
  if (reset_tx_changes.size() > 0 && reset_tx_changes[$] >= since && reset_tx_prev === 1'b0 &&
      now_edge() - reset_tx_changes[$] >= 22)
    return reset_tx_changes[$];
  return -1;
endfunction

function automatic int sops_after(longint since);
  int n = 0;
  foreach (u_reset_tx_mon.char_log[i])
    if (u_reset_tx_mon.char_log[i].when > since && u_reset_tx_mon.char_log[i].k &&
        !u_reset_tx_mon.char_log[i].code_err && !u_reset_tx_mon.char_log[i].old_alignment &&
        is_sop(u_reset_tx_mon.char_log[i].data))
      n++;
  return n;
endfunction

// The chip at row 1, column 1 with failover mask {north, west} resets its
// upstream port north and fails over to west. The controller waits for the
// flush marker and the FAILOVER report before it clears hold.
task automatic test_flush_link_reset();
  /*verilator no_inline_task*/
  string what = "flush after link reset";
  int c = ROUTE_CHIP;
  int old_up = NBK_PORT_NORTH;
  int new_up = NBK_PORT_WEST;
  int old_parent;
  int old_port;
  int hops;
  int members [$];
  command_t commands [$];
  longint first;
  longint reply_at;
  longint fall;
  longint held_from;
  longint started;
  int west_sops;
  rx_packet_t on_old [$];
  rx_packet_t on_new [$];
  record_t markers [$];
  logic [63:0] expected;
  bit flushed;
  int lock_before;
  int lock_after;
  logic [31:0] status;

  bring_up();
  old_parent = parent[c];
  old_port = parent_port[c];
  hops = depth[c];
  void'(subtree_of(c, members));
  check(old_parent == neighbour(c, old_up) && neighbour(c, new_up) >= 0,
        $sformatf("%s: chip %0d hangs on chip %0d, expected the chip north of it", what, c,
                  old_parent));

  // The old parent keeps its lock through 64 low cycles, and the monitor
  // follows the same lock rule, so it sees a packet that starts right after the reset
  watch_port(c, old_up);
  u_reset_tx_mon.chip_lock = 1;
  u_reset_tx_mon.lock_cfg = model.regs[old_parent][NBK_REG_LOCK_CFG];

  route_write(c, (32'b1 << old_up) | (32'b1 << new_up), old_up, what);
  read_port_counter(old_parent, old_port, NBK_PREG_LOCK_LOSS, lock_before);

  // Traffic everywhere, the subtree of the chip quiet from the write on
  model.start_window();
  sync_tile();
  first = now_edge() + 200;
  random_hits(4, first, 2500);
  for (int k = 0; k < CHIPS; k++)
    if (!in_subtree(k, c)) flush_hits(k, 8, first + 3000, 12000);
  wait_cycles(5000);

  // Soft link reset of the upstream port. The chip sends no packet on west
  // before it fails over, so every start there from now on is counted.
  west_sops = u_route_west.sops_received;
  commands.push_back(make_cmd(c, 1, NBK_REG_LINK_RESET, 32'b1 << old_up));
  run_commands(commands);
  check_write(commands[0]);
  reply_at = commands[0].reply_when;

  // Its start is the fall into a low run longer than 8b10b allows. The reply
  // can reach the controller after the reset has begun, behind the tile's data.
  started = now_edge();
  fall = low_run_after(commands[0].sent_when);
  while (fall < 0 && now_edge() - started < 8000) begin
    wait_cycles(NBK_CLOCKS_PER_CHAR);
    fall = low_run_after(commands[0].sent_when);
  end
  check(fall >= 0, $sformatf("%s: link_tx of port %0d never held low after the LINK_RESET write",
                             what, old_up));
  if (fall < 0) return;
  $display("%s: reset of port %0d starts at edge %0d, the reply reached the controller at %0d",
           what, old_up, fall, reply_at);

  // Hits that the held chip keeps until the release
  held_from = now_edge() + 200;
  foreach (members[i]) flush_hits(members[i], 4, held_from, 2000);

  // The controller waits for both before it clears hold
  wait_failover_report(c, new_up, 20000, what);
  wait_flush_marker(c, old_up, new_up, 20000, what, flushed);
  check(flushed, $sformatf("%s: no flush marker (old %0d, new %0d) at the controller", what, old_up,
                           new_up));
  if (flushed)
    $display("%s: FAILOVER report and flush marker at the controller by edge %0d, held hits from %0d",
             what, now_edge(), held_from);

  // Old line: the marker first after the reset, exactly as built
  foreach (u_reset_tx_mon.rx_q[i])
    if (u_reset_tx_mon.rx_q[i].when > fall) on_old.push_back(u_reset_tx_mon.rx_q[i]);
  expected = flush_marker_bits(c, old_up, new_up, 0);
  check(on_old.size() > 0 && on_old[0].crc_ok && on_old[0].kind == NBK_KIND_CTRL &&
        on_old[0].bits == expected,
        $sformatf("%s: first packet on port %0d after the reset is %s, expected the flush marker %016h",
                  what, old_up, on_old.size() > 0 ? packet_str(on_old[0].kind, on_old[0].bits) :
                  "none", expected));
  if (on_old.size() > 0)
    $display("%s: first packet on port %0d starts %0d cycles after the fall", what, old_up,
             on_old[0].when - fall);
  // The port sends again from the first cycle after its reset, and 1,000
  // cycles leave room for idles and flow-control characters ahead of the marker
  check(on_old.size() > 0 && on_old[0].when < fall + 1000,
        $sformatf("%s: no packet on port %0d within 1,000 cycles of the reset", what, old_up));

  // New line: the FAILOVER report alone while the chip is held
  foreach (u_route_west.rx_q[i])
    if (u_route_west.rx_q[i].when > commands[0].sent_when) on_new.push_back(u_route_west.rx_q[i]);
  expected = failover_report_bits(c, new_up, 1);
  check(on_new.size() == 1 && u_route_west.sops_received - west_sops == 1 && on_new[0].crc_ok &&
        on_new[0].kind == NBK_KIND_CTRL && on_new[0].bits == expected,
        $sformatf("%s: %0d packets (%0d starts) on port %0d during hold, first %s, expected the FAILOVER report %016h alone",
                  what, on_new.size(), u_route_west.sops_received - west_sops, new_up,
                  on_new.size() > 0 ? packet_str(on_new[0].kind, on_new[0].bits) : "none",
                  expected));

  // Release, then every chip streams again
  failover_release(c, new_up, old_parent, old_port, what);
  first = now_edge() + 200;
  random_hits(4, first, 3000);
  wait_cycles(3500);
  drain();

  markers.delete();
  take_flush_markers(c, markers);
  expected = flush_marker_bits(c, old_up, new_up, hops);
  check(markers.size() == 1 && markers[0].bits == expected,
        $sformatf("%s: %0d flush markers at the controller, first %s, expected one %016h", what,
                  markers.size(), markers.size() > 0 ? packet_str(markers[0].kind, markers[0].bits) :
                  "none", expected));
  check(sops_after(fall) == 1,
        $sformatf("%s: %0d packets started on port %0d after the reset, expected the marker alone",
                  what, sops_after(fall), old_up));
  check(reports_of(c, NBK_ERR_FAILOVER) == 1,
        $sformatf("%s: FAILOVER reports count %0d events, expected 1", what,
                  reports_of(c, NBK_ERR_FAILOVER)));
  void'(compare_all(what));

  read_reg(c, NBK_REG_STATUS, status);
  check(status[7] && !status[6] && status[old_up] && status[new_up],
        $sformatf("%s: STATUS %08h, expected both ports locked, failover seen, no hold", what,
                  status));
  read_port_counter(old_parent, old_port, NBK_PREG_LOCK_LOSS, lock_after);
  check(lock_after == lock_before,
        $sformatf("%s: chip %0d LOCK_LOSS of port %0d moved by %0d through a reset of 64 cycles",
                  what, old_parent, old_port, lock_after - lock_before));
  allow_reports(c, '{NBK_ERR_CODE, NBK_ERR_FAILOVER, NBK_ERR_PACKET_ABORT});
  allow_reports(old_parent, '{NBK_ERR_CODE, NBK_ERR_PACKET_ABORT, NBK_ERR_FIELD_CRC});
  only_allowed_reports(what);
  expect_clean_ports(what);
endtask

task automatic run_flush_test(string name);
  /*verilator no_inline_task*/
  case (name)
    "tile_flush_link_reset": test_flush_link_reset();
    default: fail($sformatf("unknown test %s", name));
  endcase
endtask
