// Delta-coded stamp tile tests, included in the tile testbench module

localparam logic [31:0] MODE_DELTA = 32'h100;

// MODE on every chip, the reply showing every written bit
task automatic delta_mode_all(logic [31:0] mode, string what);
  /*verilator no_inline_task*/
  command_t commands [$];
  longint sent = now_edge();
  foreach (bfs_order[i]) commands.push_back(make_cmd(bfs_order[i], 1, NBK_REG_MODE, mode));
  run_commands(commands);
  foreach (commands[i]) begin
    check(commands[i].ok && !commands[i].error &&
          (commands[i].value & reg_mask(NBK_REG_MODE)) == (mode & reg_mask(NBK_REG_MODE)),
          $sformatf("%s: chip %0d MODE write of %08h replied %08h", what, commands[i].k, mode,
                    commands[i].value));
    check_fine_active(commands[i].k, commands[i].value, what);
    model.note_mode(commands[i].k, mode, sent, commands[i].reply_when);
  end
endtask

// The controller stops the root's output with XOFF; records queue in every chip
task automatic hold_root(bit hold);
  /*verilator no_inline_task*/
  u_ctl.set_xoff(hold);
  if (hold) wait_cycles(2 * NBK_CLOCKS_PER_PACKET);
endtask

function automatic int pairs_of(int k);
  return model.pairs_seen[k][NBK_FORMAT_PAIR_TICKS] + model.pairs_seen[k][NBK_FORMAT_PAIR_QUARTERS];
endfunction

function automatic int hit_records_of(int k);
  int n = 0;
  foreach (model.seen[k][i]) n += model.seen[k][i].kind != NBK_KIND_CTRL;
  return n;
endfunction

// Pairs of the window by format, with the records per hit packet of every chip
function automatic void report_pairs(string what, output int ticks, output int quarters,
                                     output int longest);
  ticks = 0;
  quarters = 0;
  longest = 0;
  for (int k = 0; k < CHIPS; k++) begin
    automatic int records = hit_records_of(k);
    automatic int packets = model.singles_seen[k] + pairs_of(k);
    ticks += model.pairs_seen[k][NBK_FORMAT_PAIR_TICKS];
    quarters += model.pairs_seen[k][NBK_FORMAT_PAIR_QUARTERS];
    if (model.longest_pair_run[k] > longest) longest = model.longest_pair_run[k];
    $display("%s: chip %0d %0d hit records in %0d hit packets (%0d pairs, longest run %0d)", what, k,
             records, packets, pairs_of(k), model.longest_pair_run[k]);
  end
endfunction

// -------------------------------------------------------------------
// Streaming with the root held
// -------------------------------------------------------------------

task automatic test_delta_stream();
  /*verilator no_inline_task*/
  longint first;
  int checked;
  int ticks;
  int quarters;
  int longest;
  bring_up();
  // Two samples on the root, so it holds more than 31 records
  foreach (bfs_order[i]) write_reg(bfs_order[i], NBK_REG_SAMPLES, 32'((bfs_order[i] + 1) % 4));
  delta_mode_all(MODE_SELF | MODE_DELTA, "delta on");
  model.start_window();
  sync_tile();

  hold_root(1);
  first = now_edge() + 200;
  random_hits(20, first, 6000);
  // Equal stamps on every channel, then two hits of one channel in quick succession
  for (int k = 0; k < CHIPS; k++) begin
    for (int c = 0; c < NCH; c++) disc_pulse(k, c, first + 6500, random_offset());
    disc_pulse(k, 0, first + 7000, random_offset());
    disc_pulse(k, 1, first + 7001, random_offset());
  end
  wait_cycles(8000 + int'(model.regs[ROOT][NBK_REG_HORIZON]));
  hold_root(0);
  drain();
  checked = compare_all("delta stream");
  check(checked >= CHIPS * 20, $sformatf("delta stream: only %0d records checked", checked));
  no_error_reports("delta stream");
  report_pairs("delta stream", ticks, quarters, longest);
  for (int k = 0; k < CHIPS; k++)
    check(pairs_of(k) > 0, $sformatf("delta stream: chip %0d sent no pair while held", k));
  check(quarters == 0, $sformatf("delta stream: %0d pairs in quarter ticks without fine time",
                                 quarters));
  check(longest == NBK_PAIR_LIMIT,
        $sformatf("delta stream: longest run of pairs %0d, a held chip reaches %0d", longest,
                  NBK_PAIR_LIMIT));
endtask

// -------------------------------------------------------------------
// Combined readout: tagged hits of every ID[1:0] beside pairs
// -------------------------------------------------------------------

task automatic test_delta_combined();
  /*verilator no_inline_task*/
  longint base;
  longint moments [$];
  logic [6:0] ids [$];
  int tagged_by_id [4] = '{0, 0, 0, 0};
  int latency = 2048;
  int pre;
  int post;
  int ticks;
  int quarters;
  int longest;
  bring_up();
  configure_all(NBK_REG_LATENCY, 32'(latency));
  // Four samples on chips 0 and 2, two on chips 1 and 3
  foreach (bfs_order[i]) write_reg(bfs_order[i], NBK_REG_SAMPLES, (bfs_order[i] % 2) ? 32'd1 : 32'd3);
  delta_mode_all(32'(NBK_READOUT_COMBINED) | MODE_SELF | MODE_DELTA, "combined, delta on");
  pre = int'(model.regs[ROOT][NBK_REG_PRE]);
  post = int'(model.regs[ROOT][NBK_REG_POST]);
  model.start_window();
  sync_tile();

  // Eight triggers with IDs 9 to 16, two of each ID[1:0], each in its own slot
  base = now_edge() + 1500;
  for (int i = 0; i < 8; i++) begin
    moments.push_back(base + i * 700);
    ids.push_back(7'(9 + i));
  end
  random_hits(24, base - 400, 8 * 700);
  for (int k = 0; k < CHIPS; k++)
    foreach (moments[i]) disc_pulse(k, (i + k) % NCH, moments[i] + 10, random_offset());

  hold_root(1);
  foreach (ids[i]) trigger_at(ids[i], moments[i], 20);
  wait_cycles(latency + pre + post + NBK_G_CYCLES + 3000);
  hold_root(0);
  drain(latency + pre + post + NBK_G_CYCLES + 2000);
  wait_cycles(NBK_ERR_HOLDOFF_CYCLES);
  void'(compare_all("delta combined"));
  check_trigger_reports("delta combined");

  // Tagged packets carry ID[1:0] where a pair has its format
  for (int k = 0; k < CHIPS; k++)
    foreach (model.seen[k][i])
      if (model.seen[k][i].kind == NBK_KIND_TAG)
        tagged_by_id[model.seen[k][i].bits[NBK_HIT_TRIG_LO+1:NBK_HIT_TRIG_LO]]++;
  $display("delta combined: tagged records by ID[1:0] %0d %0d %0d %0d", tagged_by_id[0],
           tagged_by_id[1], tagged_by_id[2], tagged_by_id[3]);
  foreach (tagged_by_id[v])
    check(tagged_by_id[v] > 0, $sformatf("delta combined: no tagged record with ID[1:0] = %0d", v));
  report_pairs("delta combined", ticks, quarters, longest);
  check(ticks > 0 && quarters == 0,
        $sformatf("delta combined: %0d pairs in ticks and %0d in quarter ticks", ticks, quarters));
  foreach (bfs_order[i]) begin
    automatic int k = bfs_order[i];
    expect_reg(k, NBK_REG_TRIG_ACCEPTED, 32'(model.trig_accepted[k]));
  end
endtask

// -------------------------------------------------------------------
// Fine time: pairs in quarter ticks, and a mode switch at a sync
// -------------------------------------------------------------------

task automatic delta_held_phase(string what, int per_chip, output int ticks, output int quarters);
  /*verilator no_inline_task*/
  longint first;
  int longest;
  hold_root(1);
  first = now_edge() + 200;
  random_hits(per_chip, first, 5000);
  wait_cycles(5500 + int'(model.regs[ROOT][NBK_REG_HORIZON]));
  hold_root(0);
  drain();
  check(compare_all(what) >= CHIPS * per_chip, $sformatf("%s: too few records checked", what));
  no_error_reports(what);
  report_pairs(what, ticks, quarters, longest);
endtask

task automatic test_delta_fine();
  /*verilator no_inline_task*/
  int ticks;
  int quarters;
  longint first;
  bring_up();
  foreach (bfs_order[i]) write_reg(bfs_order[i], NBK_REG_SAMPLES, 32'(bfs_order[i] % 4));

  // Fine time in force from a sync, pairs in quarter ticks
  delta_mode_all(MODE_SELF | MODE_FINE | MODE_DELTA, "fine on");
  model.start_window();
  sync_tile();
  expect_mode_all("fine on");
  delta_held_phase("delta fine", 16, ticks, quarters);
  check(quarters > 0 && ticks == 0,
        $sformatf("delta fine: %0d pairs in quarter ticks, %0d in ticks", quarters, ticks));

  // Fine time off at a sync that finds records of both formats waiting. The
  // write goes first, because its reply cannot pass the held root.
  model.start_window();
  delta_mode_all(MODE_SELF | MODE_DELTA, "fine off");
  hold_root(1);
  first = now_edge() + 200;
  random_hits(10, first, 2500);
  wait_cycles(2800);
  sync_tile();
  first = now_edge() + 200;
  random_hits(10, first, 2500);
  wait_cycles(2800 + int'(model.regs[ROOT][NBK_REG_HORIZON]));
  hold_root(0);
  drain();
  expect_mode_all("fine off");
  check(compare_all("delta fine off at a sync") >= CHIPS * 20,
        "delta fine off at a sync: too few records checked");
  no_error_reports("delta fine off at a sync");
  begin
    int longest;
    report_pairs("delta fine off at a sync", ticks, quarters, longest);
  end
  check(quarters > 0 && ticks > 0,
        $sformatf("delta fine off at a sync: %0d pairs in quarter ticks, %0d in ticks", quarters,
                  ticks));

  // Delta coding off: single packets only
  delta_mode_all(MODE_SELF, "delta off");
  model.start_window();
  sync_tile();
  delta_held_phase("delta off", 10, ticks, quarters);
  check(ticks == 0 && quarters == 0,
        $sformatf("delta off: %0d pairs in ticks, %0d in quarter ticks", ticks, quarters));
endtask

// -------------------------------------------------------------------
// Losses on a child's line while it sends pairs
// -------------------------------------------------------------------

// Loss markers of chip r naming port p in this window, and the losses they count
function automatic int loss_count(int r, int p, output int markers);
  int n = 0;
  markers = 0;
  foreach (model.seen_loss[r][i]) begin
    automatic logic [63:0] b = model.seen_loss[r][i].bits;
    if (int'(b[NBK_ERR_SOURCE_HI:NBK_ERR_SOURCE_LO]) != p) continue;
    markers++;
    n += int'(b[NBK_ERR_COUNT_HI:NBK_ERR_COUNT_LO]);
  end
  return n;
endfunction

// Backlog on every chip behind a held root, then released: the subtree of
// MON_SOURCE sends pairs at its share of the root link for a while
task automatic delta_backlog(string what, int per_chip, output longint first);
  /*verilator no_inline_task*/
  model.start_window();
  sync_tile();
  hold_root(1);
  first = now_edge() + 200;
  random_hits(per_chip, first, 4000);
  for (int k = 0; k < CHIPS; k++)
    if (in_subtree(k, MON_SOURCE)) begin
      for (int c = 0; c < NCH; c++)
        for (int n = 0; n < 6; n++)
          disc_pulse(k, c, first + 100 + n * 600 + c * 17, random_offset());
      model.allow_loss(k, first, first + 400000);
    end
  wait_cycles(4500 + int'(model.regs[ROOT][NBK_REG_HORIZON]));
  hold_root(0);
  wait_cycles(2000);
endtask

// One bit flipped in the next pair packet of MON_SOURCE. The line monitor
// knows the format once it has seven bytes, and it sits at the far end of a
// line of at most 13 cycles, so a flip placed then lands in the CRC byte.
task automatic flip_next_hit_packet(string what);
  /*verilator no_inline_task*/
  longint started = now_edge();
  bit placed = 0;
  while (!placed && now_edge() - started < 60000) begin
    @(posedge clk);
    if (u_mon.in_packet && u_mon.packet_bytes == 7 && u_mon.packet_kind == NBK_KIND_HIT &&
        u_mon.packet_bits[NBK_PKT_CHIP_HI-8:NBK_PKT_CHIP_LO-8] == model.chip_id[MON_SOURCE] &&
        u_mon.packet_bits[NBK_HIT_FORMAT_HI-8:NBK_HIT_FORMAT_LO-8] != NBK_FORMAT_SINGLE) begin
      line_flip_at[MON_LINE] = now_edge() + 1;
      placed = 1;
    end
  end
  check(placed, $sformatf("%s: chip %0d sent no hit packet to flip", what, MON_SOURCE));
  wait_cycles(NBK_CLOCKS_PER_PACKET);
endtask

// Flips in hit packets on the line from MON_SOURCE into its parent, each
// `gap` packet times after the one before
task automatic delta_flips(string what, int flips, int gap);
  /*verilator no_inline_task*/
  longint first;
  int chip_before [5];
  int chip_after [5];
  int markers;
  int losses;
  int kept = 0;
  delta_backlog(what, 20, first);
  read_error_counters(MON_CHIP, MON_PORT, chip_before);
  u_mon.verbose = 1;
  for (int i = 0; i < flips; i++) begin
    if (i > 0) wait_cycles(gap * NBK_CLOCKS_PER_PACKET);
    flip_next_hit_packet(what);
  end
  wait_cycles(2000);
  u_mon.verbose = 0;
  drain();
  wait_cycles(NBK_ERR_HOLDOFF_CYCLES);
  void'(compare_all(what));
  read_error_counters(MON_CHIP, MON_PORT, chip_after);
  losses = loss_count(MON_CHIP, MON_PORT, markers);
  for (int k = 0; k < CHIPS; k++) if (in_subtree(k, MON_SOURCE)) kept += hit_records_of(k);
  $display("%s: CRC_ERR +%0d ABORT +%0d, %0d loss markers for %0d losses, %0d records of the subtree kept, %0d discarded",
           what, chip_after[2] - chip_before[2], chip_after[4] - chip_before[4], markers, losses,
           kept, model.discarded[MON_SOURCE]);
  check(chip_after[2] + chip_after[4] > chip_before[2] + chip_before[4],
        $sformatf("%s: the flips lost no packet", what));
  check(markers > 0 && losses >= chip_after[2] + chip_after[4] - chip_before[2] - chip_before[4],
        $sformatf("%s: %0d loss markers count %0d losses, CRC_ERR and ABORT grew by %0d", what,
                  markers, losses, chip_after[2] + chip_after[4] - chip_before[2] - chip_before[4]));
  check(pairs_of(MON_SOURCE) > 0, $sformatf("%s: chip %0d sent no pair", what, MON_SOURCE));
  check(model.discarded[MON_SOURCE] > 0,
        $sformatf("%s: no pair of chip %0d followed a loss, so none was discarded", what,
                  MON_SOURCE));
  allow_reports(MON_CHIP, '{NBK_ERR_CODE, NBK_ERR_PACKET_CRC, NBK_ERR_PACKET_ABORT,
                            NBK_ERR_FIELD_CRC, NBK_ERR_LOCK_LOST});
  only_allowed_reports(what);
  mark_compared();
endtask

task automatic test_delta_loss();
  /*verilator no_inline_task*/
  bring_up();
  foreach (bfs_order[i]) write_reg(bfs_order[i], NBK_REG_SAMPLES, 32'd1);
  delta_mode_all(MODE_SELF | MODE_DELTA, "delta on");
  delta_flips("delta one loss", 1, 0);
  check_nothing_since_compare("delta one loss");
  // Two losses about four packet times apart, well inside one error-report interval
  delta_flips("delta two losses", 2, 3);
endtask

// -------------------------------------------------------------------
// Soft reset of the parent's port
// -------------------------------------------------------------------

task automatic test_delta_port_reset();
  /*verilator no_inline_task*/
  int victim = MON_SOURCE;
  int up;
  int far_end;
  longint first;
  int markers;
  int losses;
  bring_up();
  up = up_port[victim];
  far_end = parent[victim];
  foreach (bfs_order[i]) write_reg(bfs_order[i], NBK_REG_SAMPLES, 32'd1);
  delta_mode_all(MODE_SELF | MODE_DELTA, "delta on");
  delta_backlog("delta port reset", 20, first);

  // Only the far end's port is reset. The line goes quiet for fewer cycles
  // than the victim needs to lose lock, so the victim keeps its route and
  // goes on sending pairs, which the controller discards after the marker.
  write_reg(far_end, NBK_REG_LINK_RESET, 32'b1 << parent_port[victim]);
  wait_cycles(6000);
  drain();
  wait_cycles(NBK_ERR_HOLDOFF_CYCLES);
  void'(compare_all("delta port reset"));
  losses = loss_count(far_end, parent_port[victim], markers);
  $display("delta port reset: %0d loss markers for %0d losses, %0d records discarded", markers,
           losses, model.discarded[victim]);
  check(markers > 0, "delta port reset: no loss marker from the reset port");
  check(pairs_of(victim) > 0, $sformatf("delta port reset: chip %0d sent no pair", victim));
  allow_reports(victim, '{NBK_ERR_CODE, NBK_ERR_LOCK_LOST, NBK_ERR_FAILOVER, NBK_ERR_PACKET_ABORT});
  allow_reports(far_end, '{NBK_ERR_CODE, NBK_ERR_LOCK_LOST, NBK_ERR_PACKET_ABORT});
  only_allowed_reports("delta port reset");
endtask

// -------------------------------------------------------------------
// Failover while the moved chip sends pairs
// -------------------------------------------------------------------

task automatic test_delta_failover();
  /*verilator no_inline_task*/
  int c = ROUTE_CHIP;
  int old_parent;
  int old_port;
  int members [$];
  int down_line;
  int up_line;
  longint first;
  int markers;
  int losses;
  bring_up();
  old_parent = parent[c];
  old_port = parent_port[c];
  down_line = line_into(c, up_port[c]);
  up_line = line_into(old_parent, old_port);
  void'(subtree_of(c, members));
  foreach (bfs_order[i]) write_reg(bfs_order[i], NBK_REG_SAMPLES, 32'd1);
  delta_mode_all(MODE_SELF | MODE_DELTA, "delta on");
  route_write(c, (32'b1 << NBK_PORT_NORTH) | (32'b1 << NBK_PORT_WEST), NBK_PORT_NORTH,
              "delta failover setup");

  model.start_window();
  sync_tile();
  hold_root(1);
  first = now_edge() + 200;
  random_hits(6, first, 4000);
  foreach (members[i])
    for (int ch = 0; ch < NCH; ch++)
      for (int n = 0; n < 4; n++)
        disc_pulse(members[i], ch, first + 300 + n * 900 + ch * 13, random_offset());
  foreach (members[i]) model.allow_loss(members[i], first, first + 400000);
  wait_cycles(4500 + int'(model.regs[ROOT][NBK_REG_HORIZON]));
  hold_root(0);
  wait_cycles(3000);

  // Both lines die while the moved chip sends pairs
  line_cut[down_line] = 1;
  line_cut[up_line] = 1;
  wait_failover_report(c, NBK_PORT_WEST, 30000, "delta failover");
  wait_fifo_empty(old_parent, old_port, 30000, "delta failover");
  model.clear_after_failover(c);
  failover_release(c, NBK_PORT_WEST, old_parent, old_port, "delta failover");
  wait_cycles(10000);
  drain(20000);
  wait_cycles(NBK_ERR_HOLDOFF_CYCLES);
  begin
    record_t flush [$];
    foreach (members[i]) take_flush_markers(members[i], flush);
  end
  void'(compare_all("delta failover"));
  losses = loss_count(old_parent, old_port, markers);
  $display("delta failover: %0d loss markers from the old parent for %0d losses, %0d records discarded",
           markers, losses, model.discarded[c]);
  check(markers > 0, "delta failover: no loss marker from the old parent");
  check(pairs_of(c) > 0, $sformatf("delta failover: chip %0d sent no pair", c));
  allow_reports(c, '{NBK_ERR_CODE, NBK_ERR_LOCK_LOST, NBK_ERR_FAILOVER, NBK_ERR_PACKET_ABORT});
  allow_reports(old_parent, '{NBK_ERR_CODE, NBK_ERR_LOCK_LOST, NBK_ERR_PACKET_ABORT,
                              NBK_ERR_PACKET_CRC});
  only_allowed_reports("delta failover");
endtask

// -------------------------------------------------------------------
// Counter wrap, a time marker and a sync with pairs waiting
// -------------------------------------------------------------------

// Held backlog across the tile time `multiple`, then released
task automatic delta_crossing(logic [31:0] multiple, string what);
  /*verilator no_inline_task*/
  longint at;
  int ticks;
  int quarters;
  int longest;
  model.start_window();
  sync_from_base(multiple - 32'(model.sync_guard + 4000));
  at = cycle_of(multiple);
  check(at > now_edge() + 3000, $sformatf("%s: %08h at cycle %0d is too close", what, multiple, at));
  hold_root(1);
  random_hits(10, at - 2500, 2300);
  for (int k = 0; k < CHIPS; k++) begin
    disc_pulse(k, 2, at - 1, random_offset());
    disc_pulse(k, 3, at, random_offset());
    disc_pulse(k, 4, at + 1, random_offset());
  end
  random_hits(10, at + 300, 2300);
  while (now_edge() < at + 2700 + longint'(model.regs[ROOT][NBK_REG_HORIZON])) @(posedge clk);
  hold_root(0);
  drain();
  check(compare_all(what) >= CHIPS * 20, $sformatf("%s: too few records checked", what));
  no_error_reports(what);
  check_marker_position(what, multiple);
  report_pairs(what, ticks, quarters, longest);
  check(ticks > 0, $sformatf("%s: no pair", what));
endtask

task automatic test_delta_wrap();
  /*verilator no_inline_task*/
  logic [31:0] multiple = {8'($urandom_range(2, 250)), 24'h0};
  int ticks;
  int quarters;
  longint first;
  bring_up();
  foreach (bfs_order[i]) write_reg(bfs_order[i], NBK_REG_SAMPLES, 32'(bfs_order[i] % 2));
  delta_mode_all(MODE_SELF | MODE_DELTA, "delta on");
  delta_crossing(32'h0, "delta wrap");
  delta_crossing(multiple, $sformatf("delta marker %08h", multiple));

  // A sync while records wait behind the held root, from a base well away
  // from any multiple of 2^24 in both time bases
  model.start_window();
  sync_from_base(32'h0);
  // Hits 150 cycles apart, channel by channel, so none is pushed into the sync guard
  hold_root(1);
  first = now_edge() + 200;
  for (int k = 0; k < CHIPS; k++)
    for (int n = 0; n < 12; n++)
      disc_pulse(k, n % NCH, first + 150 * n + $urandom_range(0, 50), random_offset());
  wait_cycles(2800 + int'(model.regs[ROOT][NBK_REG_HORIZON]));
  sync_tile();
  first = now_edge() + 200;
  random_hits(8, first, 2000);
  wait_cycles(2300 + int'(model.regs[ROOT][NBK_REG_HORIZON]));
  hold_root(0);
  drain();
  check(compare_all("delta sync with pairs waiting") >= CHIPS * 20,
        "delta sync with pairs waiting: too few records checked");
  no_error_reports("delta sync with pairs waiting");
  begin
    int longest;
    report_pairs("delta sync with pairs waiting", ticks, quarters, longest);
  end
  check(ticks > 0, "delta sync with pairs waiting: no pair");
endtask

task automatic run_delta_test(string name);
  /*verilator no_inline_task*/
  case (name)
    "tile_delta_stream": test_delta_stream();
    "tile_delta_combined": test_delta_combined();
    "tile_delta_fine": test_delta_fine();
    "tile_delta_loss": test_delta_loss();
    "tile_delta_port_reset": test_delta_port_reset();
    "tile_delta_failover": test_delta_failover();
    "tile_delta_wrap": test_delta_wrap();
    default: fail($sformatf("unknown test %s", name));
  endcase
endtask
