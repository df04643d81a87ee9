// Tile tests, included in the tile testbench module

// -------------------------------------------------------------------
// Register map on every chip
// -------------------------------------------------------------------

function automatic logic [3:0] connected_ports(int k);
  logic [3:0] ports = '0;
  for (int p = 0; p < 4; p++) ports[p] = neighbour(k, p) >= 0 || (k == ROOT && p == CTL_PORT);
  return ports;
endfunction

// Every listed register reads its reset or written value; unlisted ones set the error bit
task automatic check_register_map(int k);
  /*verilator no_inline_task*/
  command_t commands [$];
  logic [31:0] expected [$];
  logic [31:0] masks [$];
  bit exact [$];
  for (int a = 0; a < 'h100; a++) begin
    automatic logic [7:0] addr = 8'(a);
    automatic reg_access_t access = reg_access(addr);
    automatic logic [3:0] index = addr[3:0];
    automatic bit port_reg_addr = addr >= NBK_REG_PORT_BASE;
    automatic logic [31:0] value = '0;
    automatic bit known = 1;
    if (a >= 'h80 && a % 16 != 0 && a != 'hFF) continue;
    case (access)
      REG_RW: begin
        value = model.regs[k][addr];
        if (addr == NBK_REG_ROUTE) value |= (32'(up_port[k]) << 12) | (32'b1 << 14);
        if (addr == NBK_REG_MODE) begin
          automatic bit active = model.fine_at(k, now_edge(), known);
          value[NBK_MODE_FINE_ACTIVE] = active;
        end
      end
      REG_RO: begin
        if (addr == NBK_REG_ID_CODE) value = NBK_ID_CODE_VALUE;
        else if (addr == NBK_REG_STATUS) value = 32'(connected_ports(k));
        else if (addr == NBK_REG_TIME) known = 0;
      end
      REG_COUNTER: begin
        if (port_reg_addr && (index == NBK_PREG_CODE_ERR || index == NBK_PREG_DISP_ERR ||
                              index == NBK_PREG_PKT_IN || index == NBK_PREG_PKT_OUT ||
                              index == NBK_PREG_KCHAR_OUT))
          known = 0;
      end
      default: ;
    endcase
    commands.push_back(make_cmd(k, 0, addr, 0));
    expected.push_back(value);
    exact.push_back(known);
    masks.push_back((port_reg_addr && index == NBK_PREG_FIFO_LEVEL &&
                     (addr - NBK_REG_PORT_BASE) / NBK_PORT_REG_STRIDE == up_port[k]) ?
                    32'hFFFF_FF8F : 32'hFFFF_FFFF);
  end
  run_commands(commands);
  foreach (commands[i]) begin
    automatic bit unlisted = reg_access(commands[i].addr) == REG_NONE;
    if (!commands[i].ok) continue;
    check(commands[i].error == unlisted,
          $sformatf("chip %0d: read of %02h replied error bit %0d", k, commands[i].addr,
                    commands[i].error));
    if (exact[i])
      check((commands[i].value & masks[i]) == expected[i],
            $sformatf("chip %0d: register %02h reads %08h, expected %08h", k, commands[i].addr,
                      commands[i].value, expected[i]));
  end
endtask

// Write and read back a register of every class on every chip, commands back to back
task automatic check_register_classes();
  /*verilator no_inline_task*/
  command_t writes [$];
  command_t reads [$];
  command_t restores [$];
  command_t others [$];
  logic [7:0] rw_list [$] = '{NBK_REG_SCRATCH, NBK_REG_TEST_PULSE, NBK_REG_TRIM_BASE,
                             NBK_REG_TRIM_BASE + 8'd7, NBK_REG_CH_ENABLE_LO, NBK_REG_CH_ENABLE_HI,
                             NBK_REG_HOLDOFF, NBK_REG_POST, NBK_REG_INJ_TIME, NBK_REG_RUN_ROOM,
                             NBK_REG_CH_SELECT, NBK_REG_PORT_TEST_TIME};

  // RW: random value, read back, front-end pins follow, then restore
  foreach (bfs_order[i]) begin
    automatic int k = bfs_order[i];
    foreach (rw_list[j]) begin
      automatic logic [7:0] addr = rw_list[j];
      writes.push_back(make_cmd(k, 1, addr, $urandom));
      reads.push_back(make_cmd(k, 0, addr, 0));
      restores.push_back(make_cmd(k, 1, addr, model.regs[k][addr]));
    end
  end
  run_commands(writes);
  run_commands(reads);
  foreach (writes[i]) begin
    automatic int k = writes[i].k;
    automatic logic [7:0] addr = writes[i].addr;
    automatic logic [31:0] data = writes[i].data & reg_mask(addr);
    check(writes[i].ok && !writes[i].error && writes[i].value == data,
          $sformatf("chip %0d: write %02h = %08h replied %08h error %0d", k, addr,
                    writes[i].data, writes[i].value, writes[i].error));
    check(reads[i].ok && !reads[i].error && reads[i].value == data,
          $sformatf("chip %0d: register %02h reads %08h after writing %08h", k, addr,
                    reads[i].value, data));
    model.note_write(k, addr, writes[i].data);
    if (addr == NBK_REG_TEST_PULSE)
      check(fe_test_pulse_level[k] == data[7:0],
            $sformatf("chip %0d: fe_test_pulse_level %02h, expected %02h", k,
                      fe_test_pulse_level[k], data[7:0]));
    if (addr >= NBK_REG_TRIM_BASE && addr < NBK_REG_TRIM_BASE + 8)
      check(fe_threshold_trim[k][32 * (addr - NBK_REG_TRIM_BASE) +: 32] == data,
            $sformatf("chip %0d: fe_threshold_trim of TRIM %02h is %08h, expected %08h", k, addr,
                      fe_threshold_trim[k][32 * (addr - NBK_REG_TRIM_BASE) +: 32], data));
    if (addr == NBK_REG_CH_ENABLE_LO)
      check(fe_channel_enable[k][31:0] == data,
            $sformatf("chip %0d: fe_channel_enable[31:0] %08h, expected %08h", k,
                      fe_channel_enable[k][31:0], data));
    if (addr == NBK_REG_CH_ENABLE_HI)
      check(fe_channel_enable[k][63:32] == data,
            $sformatf("chip %0d: fe_channel_enable[63:32] %08h, expected %08h", k,
                      fe_channel_enable[k][63:32], data));
  end
  run_commands(restores);
  foreach (restores[i]) model.note_write(restores[i].k, restores[i].addr, restores[i].data);

  // RO and counters ignore writes, WO reads 0, unlisted sets the error bit
  foreach (bfs_order[i]) begin
    automatic int k = bfs_order[i];
    others.push_back(make_cmd(k, 1, NBK_REG_ID_CODE, 32'h1234_5678));
    others.push_back(make_cmd(k, 0, NBK_REG_ID_CODE, 0));
    others.push_back(make_cmd(k, 1, NBK_REG_ACTION, 0));
    others.push_back(make_cmd(k, 0, NBK_REG_ACTION, 0));
    others.push_back(make_cmd(k, 1, NBK_REG_TRIG_LATE, 32'hFFFF_FFFF));
    others.push_back(make_cmd(k, 0, NBK_REG_TRIG_LATE, 0));
    others.push_back(make_cmd(k, 1, 8'h2F, 32'hFFFF_FFFF));
    others.push_back(make_cmd(k, 0, 8'h2F, 0));
  end
  run_commands(others);
  for (int i = 0; i < others.size(); i += 8) begin
    automatic int k = others[i].k;
    check(!others[i].error && others[i].value == NBK_ID_CODE_VALUE,
          $sformatf("chip %0d: ID_CODE write replied %08h error %0d", k, others[i].value,
                    others[i].error));
    check(!others[i+1].error && others[i+1].value == NBK_ID_CODE_VALUE,
          $sformatf("chip %0d: ID_CODE reads %08h after a write", k, others[i+1].value));
    check(!others[i+2].error, $sformatf("chip %0d: ACTION write replied error", k));
    check(!others[i+3].error && others[i+3].value == 0,
          $sformatf("chip %0d: ACTION reads %08h", k, others[i+3].value));
    check(!others[i+4].error && others[i+4].value == 0,
          $sformatf("chip %0d: TRIG_LATE write replied %08h error %0d", k, others[i+4].value,
                    others[i+4].error));
    check(!others[i+5].error && others[i+5].value == 0,
          $sformatf("chip %0d: TRIG_LATE reads %08h after a write", k, others[i+5].value));
    check(others[i+6].error, $sformatf("chip %0d: write of unlisted 2F without error bit", k));
    check(others[i+7].error && others[i+7].value == 0,
          $sformatf("chip %0d: unlisted 2F reads %08h error %0d", k, others[i+7].value,
                    others[i+7].error));
  end
endtask

// Packet counters of the root's controller port, exact from the controller's count
task automatic check_root_counters();
  /*verilator no_inline_task*/
  logic [31:0] value;
  int sent;
  write_reg(ROOT, NBK_REG_ACTION, 32'b1 << 4);
  ctl_packets_at_clear = u_ctl.packets_sent;
  read_reg(ROOT, port_reg(CTL_PORT, NBK_PREG_PKT_IN), value);
  check(value == 1, $sformatf("root PKT_IN after clear_counters is %0d, expected 1", value));
  read_reg(ROOT, port_reg(CTL_PORT, NBK_PREG_PKT_OUT), value);
  check(value == 2, $sformatf("root PKT_OUT after clear_counters is %0d, expected 2", value));
  for (int i = 0; i < 5; i++) begin
    logic [31:0] scratch;
    read_reg(ROOT, NBK_REG_SCRATCH, scratch);
  end
  sent = u_ctl.packets_sent - ctl_packets_at_clear + 1;
  read_reg(ROOT, port_reg(CTL_PORT, NBK_PREG_PKT_IN), value);
  check(value == 32'(sent), $sformatf("root PKT_IN is %0d, expected %0d", value, sent));
endtask

task automatic test_bootstrap_regs();
  /*verilator no_inline_task*/
  build_tree();
  list_links();
  reset_and_bootstrap();
  check_register_map(ROOT);
  check_register_map(bfs_order[bfs_order.size() - 1]);
  check_register_classes();
  check_root_counters();
  probe_all();
  foreach (bfs_order[i]) begin
    automatic int k = bfs_order[i];
    expect_reg(k, NBK_REG_SYNC_COUNT, 32'h0);
  end
  model.start_window();
  sync_tile();
  foreach (bfs_order[i]) begin
    automatic int k = bfs_order[i];
    expect_reg(k, NBK_REG_SYNC_COUNT, 32'h1);
    expect_reg(k, NBK_REG_STATUS, 32'(connected_ports(k)) | (32'h1 << 4));
  end
  check_time_registers("bootstrap");
  drain();
  void'(compare_all("bootstrap"));
  no_error_reports("bootstrap");
endtask

// -------------------------------------------------------------------
// Alignment over seeded draws of link delays and phases
// -------------------------------------------------------------------

task automatic test_align();
  /*verilator no_inline_task*/
  int draws = 5;
  int hops = -1;
  int deepest = ROOT;
  int chips_off = 0;
  int worst = 0;
  longint shots [$];
  void'($value$plusargs("draws=%d", draws));
  void'($value$plusargs("hops=%d", hops));
  bring_up();
  foreach (depth[k]) if (depth[k] > depth[deepest]) deepest = k;
  $display("deepest chip %0d at %0d hops: %s", deepest, depth[deepest], path_of(deepest));
  if (hops >= 0)
    check(depth[deepest] == hops,
          $sformatf("deepest chip at %0d hops, expected %0d", depth[deepest], hops));

  // One bootstrap, then new delays and phases on every link for each draw
  for (int draw = 0; draw < draws; draw++) begin
    string what = $sformatf("draw %0d", draw);
    longint started = now_edge();
    longint steps_done;
    longint probe_done;
    longint sync_done;
    longint reads_done;
    command_t reads [$];
    if (draw > 0) begin
      check_nothing_since_compare(what);
      random_delays();
      steps_done = now_edge();
      probe_tile();
    end else begin
      steps_done = started;
    end
    probe_done = now_edge();
    model.start_window();
    sync_tile();
    sync_done = now_edge();

    // One instant on every chip, twice, while the delays and times are read back
    shots.delete();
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
    reads_done = now_edge();
    wait_hits(shots.size(), 20000 + 600 * depth_max());

    // Every chip's stamps against the model, any chip that is off with its path
    for (int k = 0; k < CHIPS; k++) begin
      automatic int errors_before = error_count;
      automatic int hits = 0;
      automatic string expected = "";
      automatic logic [23:0] model_stamps [$];
      void'(model.compare(k, what));
      foreach (shots[s]) begin
        automatic bit known;
        automatic int epoch;
        automatic logic [31:0] t = model.tile_time(k, shots[s], known, epoch);
        model_stamps.push_back(t[23:0]);
        expected = {expected, $sformatf(" %06h", t[23:0])};
      end
      foreach (model.seen[k][i]) begin
        automatic logic [23:0] stamp;
        automatic int error = 1 << 23;
        if (model.seen[k][i].kind == NBK_KIND_CTRL) continue;
        stamp = model.seen[k][i].bits[NBK_HIT_STAMP_HI:NBK_HIT_STAMP_LO];
        hits++;
        foreach (model_stamps[s]) begin
          automatic int d = int'($signed(stamp - model_stamps[s]));
          if (d < 0) d = -d;
          if (d < error) error = d;
        end
        if (error > worst) worst = error;
      end
      check(hits == shots.size(),
            $sformatf("%s: chip %0d sent %0d hits for %0d shots", what, k, hits, shots.size()));
      if (error_count != errors_before) begin
        chips_off++;
        foreach (model.seen[k][i])
          if (model.seen[k][i].kind != NBK_KIND_CTRL)
            $display("ERROR draw %0d chip %0d stamp %06h, model%s, path %s", draw, k,
                     model.seen[k][i].bits[NBK_HIT_STAMP_HI:NBK_HIT_STAMP_LO], expected,
                     path_of(k));
      end
    end
    no_error_reports(what);
    mark_compared();
    $display("draw %0d done in %0d cycles: steps %0d, probe %0d, sync %0d, reads %0d, hits %0d",
             draw, now_edge() - started, steps_done - started, probe_done - steps_done,
             sync_done - probe_done, reads_done - sync_done, now_edge() - reads_done);
  end

  // Nothing more may come once the tile is quiet
  drain();
  check_nothing_since_compare("after the last draw");
  check(chips_off == 0, $sformatf("%0d chips off over %0d draws", chips_off, draws));
  $display("alignment: tile %0d x %0d, %0d draws, %0d chips, %0d chips off, worst error %0d ticks, deepest chip %0d at %0d hops",
           ROWS, COLS, draws, CHIPS, chips_off, worst, deepest, depth[deepest]);
endtask

// -------------------------------------------------------------------
// Streaming
// -------------------------------------------------------------------

task automatic configure_all(logic [7:0] addr, logic [31:0] data);
  /*verilator no_inline_task*/
  foreach (bfs_order[i]) write_reg(bfs_order[i], addr, data);
endtask

task automatic test_stream();
  /*verilator no_inline_task*/
  longint first;
  int checked;
  bring_up();
  foreach (bfs_order[i]) write_reg(bfs_order[i], NBK_REG_SAMPLES, 32'(i % 4));
  model.start_window();
  sync_tile();

  // Random hits, then equal stamps on many channels of each chip
  first = now_edge() + 200;
  random_hits(20, first, 20000);
  for (int k = 0; k < CHIPS; k++)
    for (int c = 0; c < NCH; c += (NCH > 8) ? 7 : 1) disc_pulse(k, c, first + 22000, random_offset());
  wait_cycles(22500);
  drain();
  checked = compare_all("stream");
  check(checked >= CHIPS * 20, $sformatf("stream: only %0d records checked", checked));
  no_error_reports("stream");
endtask

// -------------------------------------------------------------------
// Triggered and combined readout
// -------------------------------------------------------------------

// Sends TRIG `id` for the trigger moment `moment`, `delay_cycles` cycles after it
task automatic trigger_at(logic [6:0] id, longint moment, int delay_cycles);
  /*verilator no_inline_task*/
  longint commit;
  logic [15:0] age;
  while (now_edge() < moment + delay_cycles) @(posedge clk);
  u_ctl.send_trig(id, moment, commit, age);
  model.note_trig(id, moment, commit, age);
endtask

task automatic trigger_phase(int readout, logic [6:0] first_id, string what);
  /*verilator no_inline_task*/
  longint base;
  longint moments [$];
  logic [6:0] ids [$];
  int afters [$];
  int pre;
  int post;
  int latency;

  foreach (bfs_order[i])
    write_reg(bfs_order[i], NBK_REG_MODE, 32'(readout) | 32'h4);
  pre = int'(model.regs[ROOT][NBK_REG_PRE]);
  post = int'(model.regs[ROOT][NBK_REG_POST]);
  latency = int'(model.regs[ROOT][NBK_REG_LATENCY]);
  model.start_window();
  base = now_edge() + 1500;

  // Triggers: in order, two overlapping, two IDs skipped, one late
  for (int i = 0; i < 8; i++) begin
    moments.push_back(base + i * 800 + ((i == 3) ? -700 : 0));
    afters.push_back(20);
  end
  // Every accepted trigger of a phase has its own slot: a held matcher stops retiring
  ids = '{first_id, first_id + 7'd1, first_id + 7'd2, first_id + 7'd3, first_id + 7'd6,
          first_id + 7'd7, first_id + 7'd8, first_id + 7'd12};
  moments[6] -= latency + 200;
  afters[6] = latency + 200;

  // Hits: random, plus both window edges and one cycle outside
  random_hits(24, base - 400, 8 * 800);
  for (int k = 0; k < CHIPS; k++) begin
    automatic int c = NCH - 4 + k % 4;
    disc_pulse(k, c, moments[0] - pre, random_offset());
    disc_pulse(k, c, moments[0] + post, random_offset());
    disc_pulse(k, c, moments[1] - pre - 1, random_offset());
    disc_pulse(k, c, moments[1] + post + 1, random_offset());
  end
  // Moments 2 and 3 are 100 cycles apart, so hits between them match both
  for (int k = 0; k < CHIPS; k++) disc_pulse(k, NCH - 5, moments[3] + 50, random_offset());

  fork
    for (int i = 0; i < 8; i++) begin
      if (i == 3) continue;
      trigger_at(ids[i], moments[i], afters[i]);
      if (i == 2) trigger_at(ids[3], moments[3], afters[3]);
    end
  join
  wait_cycles(2000);
  drain(latency + pre + post + NBK_G_CYCLES + 2000);
  wait_cycles(NBK_ERR_HOLDOFF_CYCLES);
  void'(compare_all(what));
  check_trigger_reports(what);
endtask

task automatic test_triggered();
  /*verilator no_inline_task*/
  bring_up();
  configure_all(NBK_REG_LATENCY, 32'd2048);
  model.start_window();
  sync_tile();
  trigger_phase(NBK_READOUT_TRIGGERED, 7'd5, "triggered");
  trigger_phase(NBK_READOUT_COMBINED, 7'd18, "combined");
  foreach (bfs_order[i]) begin
    automatic int k = bfs_order[i];
    expect_reg(k, NBK_REG_TRIG_ACCEPTED, 32'(model.trig_accepted[k]));
    expect_reg(k, NBK_REG_TRIG_LATE, 32'(model.trig_late[k]));
    expect_reg(k, NBK_REG_TRIG_MISSED, 32'(model.trig_missed[k]));
    expect_reg(k, NBK_REG_TRIG_BUSY, 32'(model.trig_busy[k]));
  end
endtask

// -------------------------------------------------------------------
// Backpressure from the controller
// -------------------------------------------------------------------

task automatic test_backpressure();
  /*verilator no_inline_task*/
  longint first;
  int received;
  logic [31:0] value;
  bring_up();
  model.start_window();
  sync_tile();
  first = now_edge() + 200;
  random_hits(40, first, 15000);
  wait_cycles(4000);

  // XOFF while traffic flows: after the round trip nothing new may start
  u_ctl.set_xoff(1);
  wait_cycles(1200);
  received = u_ctl.sops_received;
  wait_cycles(8000);
  check(u_ctl.sops_received == received,
        $sformatf("backpressure: %0d packets started while XOFF", u_ctl.sops_received - received));
  u_ctl.set_xoff(0);
  wait_cycles(12000);
  drain(20000);
  check(compare_all("backpressure") >= CHIPS * 40, "backpressure: records checked");
  no_error_reports("backpressure");
  for (int k = 0; k < CHIPS; k++)
    for (int p = 0; p < 4; p++)
      if (connected_ports(k)[p]) expect_reg(k, port_reg(p, NBK_PREG_FIFO_OVERFLOW), 32'h0);
  read_reg(ROOT, port_reg(CTL_PORT, NBK_PREG_XOFF_TIME), value);
  check(value > 0, "backpressure: root XOFF_TIME counted nothing");
endtask

// -------------------------------------------------------------------
// Bit flips on one upward line
// -------------------------------------------------------------------

function automatic bit in_subtree(int k, int top);
  int j = k;
  for (int steps = 0; j >= 0; steps++) begin
    if (j == top) return 1;
    if (j >= CHIPS || steps == CHIPS) begin
      fail($sformatf("subtree of chip %0d: parent chain of chip %0d does not reach the root", top, k));
      return 0;
    end
    j = parent[j];
  end
  return 0;
endfunction

task automatic read_error_counters(int k, int p, output int counts [5]);
  /*verilator no_inline_task*/
  logic [31:0] value;
  logic [3:0] index [5] = '{NBK_PREG_CODE_ERR, NBK_PREG_DISP_ERR, NBK_PREG_CRC_ERR,
                            NBK_PREG_FIELD_ERR, NBK_PREG_ABORT};
  for (int i = 0; i < 5; i++) begin
    read_reg(k, port_reg(p, index[i]), value);
    counts[i] = int'(value);
  end
endtask

function automatic void monitor_counts(output int counts [5]);
  counts = '{u_mon.code_errors, u_mon.disp_errors, u_mon.crc_errors, u_mon.field_errors,
             u_mon.aborts};
endfunction

task automatic test_bitflips();
  /*verilator no_inline_task*/
  int chip_before [5];
  int chip_after [5];
  int monitor_before [5];
  int monitor_after [5];
  int chip_delta [6];
  int monitor_delta [6];
  logic [31:0] lock_loss;
  int reported [NBK_NUM_ERR_CLASSES];
  int monitor_realigns;
  longint first;
  int flips = 12;
  bring_up();
  read_error_counters(MON_CHIP, MON_PORT, chip_before);
  monitor_counts(monitor_before);
  monitor_realigns = u_mon.realigns;
  check(u_mon.rx_locked, "bitflips: the line monitor is not locked before the flips");
  model.start_window();
  sync_tile();
  first = now_edge() + 200;
  random_hits(40, first, 36000);
  for (int k = 0; k < CHIPS; k++)
    if (in_subtree(k, MON_SOURCE)) model.allow_loss(k, first, first + 37000);

  // Flips 70 characters apart while traffic flows. A flip alone gives fewer
  // than LOCK_CFG.errors errors in a lock window, but one that forms a comma at
  // a new word alignment can lose lock, which the line monitor predicts.
  wait_cycles(1000);
  u_mon.verbose = 1;
  line_flip_gap[MON_LINE] = 700;
  line_flips[MON_LINE] = flips;
  wait_cycles(flips * 2900);
  check(line_flipped[MON_LINE] == flips, "bitflips: all flips applied");
  u_mon.verbose = 0;
  drain();
  wait_cycles(NBK_ERR_HOLDOFF_CYCLES);
  void'(compare_all("bitflips"));
  check(u_mon.rx_locked, "bitflips: the line monitor is not locked after the flips");

  // The receiver's counters see exactly what the line monitor sees
  read_error_counters(MON_CHIP, MON_PORT, chip_after);
  monitor_counts(monitor_after);
  foreach (chip_after[i]) begin
    chip_delta[i] = chip_after[i] - chip_before[i];
    monitor_delta[i] = monitor_after[i] - monitor_before[i];
  end

  // LOCK_LOSS is read only here and taken against the monitor's count since
  // reset. One more read before the flips would move them against the traffic
  // and change what this seed exercises.
  read_reg(MON_CHIP, port_reg(MON_PORT, NBK_PREG_LOCK_LOSS), lock_loss);
  chip_delta[5] = int'(lock_loss);
  monitor_delta[5] = u_mon.lock_losses;
  $display("bitflips: %0d flips, %0d realignments; chip code+disp %0d crc %0d field %0d abort %0d lock loss %0d; monitor code+disp %0d crc %0d field %0d abort %0d lock loss %0d",
           flips, u_mon.realigns - monitor_realigns, chip_delta[0] + chip_delta[1], chip_delta[2],
           chip_delta[3], chip_delta[4], chip_delta[5], monitor_delta[0] + monitor_delta[1],
           monitor_delta[2], monitor_delta[3], monitor_delta[4], monitor_delta[5]);
  check(monitor_delta[0] + monitor_delta[1] + monitor_delta[2] > 0, "bitflips: the flips had no effect");
  check(chip_delta[0] + chip_delta[1] == monitor_delta[0] + monitor_delta[1],
        $sformatf("bitflips: CODE_ERR + DISP_ERR grew by %0d, the line monitor saw %0d",
                  chip_delta[0] + chip_delta[1], monitor_delta[0] + monitor_delta[1]));
  check(chip_delta[2] == monitor_delta[2],
        $sformatf("bitflips: CRC_ERR grew by %0d, the line monitor saw %0d bad packets",
                  chip_delta[2], monitor_delta[2]));
  check(chip_delta[3] == monitor_delta[3],
        $sformatf("bitflips: FIELD_ERR grew by %0d, the line monitor saw %0d bad groups",
                  chip_delta[3], monitor_delta[3]));
  check(chip_delta[4] == monitor_delta[4],
        $sformatf("bitflips: ABORT grew by %0d, the line monitor saw %0d cut packets",
                  chip_delta[4], monitor_delta[4]));
  check(chip_delta[5] == monitor_delta[5],
        $sformatf("bitflips: LOCK_LOSS reads %0d, the line monitor lost lock %0d times",
                  chip_delta[5], monitor_delta[5]));

  // Error reports add up to the same events
  foreach (reported[c]) reported[c] = 0;
  foreach (model.seen_errors[MON_CHIP][i]) begin
    automatic logic [63:0] p = model.seen_errors[MON_CHIP][i].bits;
    if (p[NBK_ERR_SOURCE_HI:NBK_ERR_SOURCE_LO] == 6'(MON_PORT))
      reported[p[NBK_ERR_CLASS_HI:NBK_ERR_CLASS_LO]] += int'(p[NBK_ERR_COUNT_HI:NBK_ERR_COUNT_LO]);
  end
  check(reported[NBK_ERR_CODE] == chip_delta[0] + chip_delta[1],
        $sformatf("bitflips: CODE reports count %0d, counters %0d", reported[NBK_ERR_CODE],
                  chip_delta[0] + chip_delta[1]));
  check(reported[NBK_ERR_PACKET_CRC] == chip_delta[2],
        $sformatf("bitflips: PACKET_CRC reports count %0d, CRC_ERR %0d",
                  reported[NBK_ERR_PACKET_CRC], chip_delta[2]));
  check(reported[NBK_ERR_FIELD_CRC] == chip_delta[3],
        $sformatf("bitflips: FIELD_CRC reports count %0d, FIELD_ERR %0d",
                  reported[NBK_ERR_FIELD_CRC], chip_delta[3]));
  check(reported[NBK_ERR_LOCK_LOST] == chip_delta[5],
        $sformatf("bitflips: LOCK_LOST reports count %0d, LOCK_LOSS %0d",
                  reported[NBK_ERR_LOCK_LOST], chip_delta[5]));
endtask

// -------------------------------------------------------------------
// Reset of one chip in mid-traffic
// -------------------------------------------------------------------

task automatic test_chip_reset();
  /*verilator no_inline_task*/
  int victim;
  longint first;
  longint reset_at;
  logic [31:0] value;
  bit error;
  bit ok;
  bring_up();
  victim = bfs_order[bfs_order.size() - 1];
  model.start_window();
  sync_tile();

  // Traffic on every chip; the victim's last hits are still inside it at the reset
  first = now_edge() + 200;
  reset_at = first + 6000;
  for (int k = 0; k < CHIPS; k++) begin
    for (int i = 0; i < 8; i++) begin
      automatic longint when = first + longint'($urandom_range(0, 9000));
      if (k == victim && when > reset_at - 100) continue;
      disc_pulse(k, i, when, random_offset());
    end
  end
  model.allow_loss(victim, reset_at - 4000, reset_at);
  while (now_edge() < reset_at) @(posedge clk);
  chip_rst_n[victim] = 1'b0;
  wait_cycles(1000);
  chip_rst_n[victim] = 1'b1;

  // Access in the first cycle after the reset: the chip answers on its default ID
  @(posedge clk);
  command(victim, NBK_CHIP_ID_DEFAULT, 0, NBK_REG_ID_CODE, 32'h0, value, error, ok,
          NBK_CHIP_ID_DEFAULT);
  check(ok && !error && value == NBK_ID_CODE_VALUE,
        $sformatf("chip reset: first read replied %08h error %0d ok %0d", value, error, ok));
  wait_cycles(6000);
  drain();
  void'(compare_all("before and across the reset"));

  // Back into the tile: bootstrap, probe, sync, traffic
  model.reset_chip(victim, reset_at);
  model.chip_id[victim] = NBK_CHIP_ID_DEFAULT;
  bootstrap_chip(victim);
  write_reg(victim, NBK_REG_ACTION, 32'b1 << up_port[victim]);
  wait_cycles(1500);
  model.start_window();
  sync_tile();
  first = now_edge() + 200;
  random_hits(8, first, 8000);
  wait_cycles(8500);
  drain();
  void'(compare_all("after the reset"));
  no_error_reports("after the reset");
endtask

// -------------------------------------------------------------------
// Soft link reset in mid-traffic
// -------------------------------------------------------------------

task automatic test_link_reset();
  /*verilator no_inline_task*/
  int victim;
  int up;
  int far_end;
  int step;
  longint first;
  logic [31:0] pkt_in_before;
  logic [31:0] value;
  logic [31:0] drift_near;
  logic [31:0] drift_far;
  int cycles [$];
  int phase [$];
  bit flushed;
  record_t markers [$];
  bring_up();
  victim = bfs_order[bfs_order.size() - 1];
  up = up_port[victim];
  far_end = parent[victim];

  // Move the victim's link by two cycles so that both drift counters are off zero
  foreach (link_a[i]) begin
    cycles.push_back(line_cycles[link_a[i]]);
    phase.push_back(line_phase[link_a[i]]);
    if (link_a[i] == up_line_of(victim) || link_b[i] == up_line_of(victim)) begin
      step = (cycles[i] > 6) ? -2 : 2;
      cycles[i] += step;
    end
  end
  step_links_to(cycles, phase);
  wait_cycles(2000);
  read_reg(victim, port_reg(up, NBK_PREG_DRIFT), drift_near);
  read_reg(far_end, port_reg(parent_port[victim], NBK_PREG_DRIFT), drift_far);
  check($signed(drift_near[7:0]) == step && $signed(drift_far[7:0]) == step,
        $sformatf("link reset: DRIFT %0d and %0d after a step of %0d cycles",
                  $signed(drift_near[7:0]), $signed(drift_far[7:0]), step));
  model.start_window();
  sync_tile();

  first = now_edge() + 200;
  random_hits(10, first, 9000);
  for (int k = 0; k < CHIPS; k++)
    if (in_subtree(k, victim)) model.allow_loss(k, first, first + 9000);
  wait_cycles(4000);
  read_reg(victim, port_reg(up, NBK_PREG_PKT_IN), pkt_in_before);

  // Both ends, the far one first so that its reply still gets through
  write_reg(victim, NBK_REG_LINK_RESET, 32'b1 << up);
  write_reg(far_end, NBK_REG_LINK_RESET, 32'b1 << parent_port[victim]);

  // The victim's only upstream port goes down, so it holds and fails over to
  // the same port once it locks again. The far end's reset, 4,096 cycles
  // after its own reply, can take the victim's receiver down once more, so
  // the controller waits until both resets are over before it releases.
  wait_cycles(4096 + NBK_LINK_RESET_CYCLES + 3000);
  wait_failover_report(victim, up, 20000, "link reset");
  wait_flush_marker(victim, up, up, 20000, "link reset", flushed);
  check(flushed, "link reset: no flush marker on the upstream port");
  wait_cycles(2000);
  take_flush_markers(victim, markers);
  check(markers.size() >= 1 && markers.size() <= 2,
        $sformatf("link reset: %0d flush markers, expected one or two", markers.size()));
  route_write(victim, model.regs[victim][NBK_REG_ROUTE] & 32'h0F, up, "link reset release");
  read_reg(victim, port_reg(up, NBK_PREG_PKT_IN), value);
  check(value > pkt_in_before, "link reset: PKT_IN not kept");
  wait_cycles(6000);
  drain();
  void'(compare_all("across the link reset"));
  check(reports_of(victim, NBK_ERR_FAILOVER) >= markers.size() &&
        reports_of(victim, NBK_ERR_FAILOVER) <= 2,
        $sformatf("link reset: FAILOVER reports count %0d events for %0d flush markers",
                  reports_of(victim, NBK_ERR_FAILOVER), markers.size()));
  begin
    record_t kept [$];
    foreach (model.seen_errors[victim][i])
      if (model.seen_errors[victim][i].bits[NBK_ERR_CLASS_HI:NBK_ERR_CLASS_LO] != NBK_ERR_FAILOVER)
        kept.push_back(model.seen_errors[victim][i]);
    model.seen_errors[victim] = kept;
  end

  // No delay changed, so both drift counters stay at zero after the resets
  read_reg(victim, port_reg(up, NBK_PREG_DRIFT), drift_near);
  read_reg(far_end, port_reg(parent_port[victim], NBK_PREG_DRIFT), drift_far);
  check(drift_near[7:0] == 0 && drift_far[7:0] == 0,
        $sformatf("link reset: DRIFT %0d (chip %0d) and %0d (chip %0d) after the resets",
                  $signed(drift_near[7:0]), victim, $signed(drift_far[7:0]), far_end));

  // Probe from both ends, sync and run exact traffic
  write_reg(victim, NBK_REG_ACTION, 32'b1 << up);
  write_reg(far_end, NBK_REG_ACTION, 32'b1 << parent_port[victim]);
  wait_cycles(1500);
  for (int i = 0; i < 2; i++) begin
    automatic int k = (i == 0) ? victim : far_end;
    automatic int p = (i == 0) ? up : parent_port[victim];
    automatic logic [31:0] delay;
    automatic logic [31:0] drift;
    read_reg(k, port_reg(p, NBK_PREG_DELAY), delay);
    read_reg(k, port_reg(p, NBK_PREG_DRIFT), drift);
    check(delay[17] && !delay[16] &&
          int'($signed(delay[15:0])) + int'($signed(drift[7:0])) == line_cycles[down_line_of(victim)] + 1,
          $sformatf("link reset: chip %0d port %0d DELAY %08h DRIFT %0d, expected effective delay %0d",
                    k, p, delay, $signed(drift[7:0]), line_cycles[down_line_of(victim)] + 1));
  end
  model.start_window();
  sync_tile();
  first = now_edge() + 200;
  random_hits(10, first, 8000);
  wait_cycles(8500);
  drain();
  void'(compare_all("after the link reset"));
  no_error_reports("after the link reset");
endtask

// -------------------------------------------------------------------
// Two syncs 100 ticks apart with triggered hits still pending
// -------------------------------------------------------------------

task automatic test_sync_pending();
  /*verilator no_inline_task*/
  longint base;
  longint commit;
  longint shots [$];
  bring_up();
  configure_all(NBK_REG_LATENCY, 32'd2048);
  foreach (bfs_order[i]) write_reg(bfs_order[i], NBK_REG_MODE, 32'(NBK_READOUT_COMBINED) | 32'h4);
  model.start_window();
  sync_tile();

  // Hits and two triggers in the first epoch; they are still in the buffers at the syncs
  base = now_edge() + 1000;

  // Each random hit has a channel of its own. random_hits moves a hit that
  // shares a channel 200 cycles on, and at 8 channels a chip that could put
  // it after the first sync's commit, where its tile time is not known.
  for (int k = 0; k < CHIPS; k++) begin
    for (int i = 0; i < 6; i++)
      disc_pulse(k, i * NCH / 8 + $urandom_range(0, NCH / 8 - 1),
                 base - 300 + longint'($urandom_range(0, 1200)), random_offset());
    disc_pulse(k, NCH - 2, base - model.regs[k][NBK_REG_PRE], random_offset());
    disc_pulse(k, NCH - 1, base + 400 + model.regs[k][NBK_REG_POST], random_offset());
  end
  trigger_at(7'd1, base, 20);
  trigger_at(7'd2, base + 400, 20);
  while (now_edge() < base + 1000) @(posedge clk);

  // Two syncs about 100 cycles apart
  sync_seq++;
  u_ctl.send_sync(16'h0, sync_seq, commit);
  model.note_sync(commit, 16'h0, sync_seq);
  wait_cycles(100);
  sync_seq++;
  u_ctl.send_sync(16'h0, sync_seq, commit);
  model.note_sync(commit, 16'h0, sync_seq);
  wait_cycles(model.sync_guard);
  check_time_registers("two syncs");

  // The same instant on every chip in the new epoch, and a trigger around it
  base = now_edge() + 500;
  for (int k = 0; k < CHIPS; k++) disc_pulse(k, 5, base, 7000);
  trigger_at(7'd3, base, 20);
  drain(2048 + 64 + 64 + NBK_G_CYCLES + 2000);
  wait_cycles(NBK_ERR_HOLDOFF_CYCLES);
  void'(compare_all("two syncs"));
  check_trigger_reports("two syncs");
endtask

// -------------------------------------------------------------------
// Delay steps between a probe reply's K-character and its field check,
// and between the probe and the sync
// -------------------------------------------------------------------

task automatic test_probe_step();
  /*verilator no_inline_task*/
  int pair = 0;
  bit stepped = 0;
  int step;
  longint shots [$];
  longint when;
  bring_up();

  // The root's probe is answered by the controller: step its link inside the reply's field
  step = (line_cycles[link_a[pair]] > 6) ? -1 : 1;
  fork
    begin
      @(u_ctl.reply_committed);
      wait_cycles(2 * NBK_CLOCKS_PER_CHAR);
      set_line_pair(pair, line_cycles[link_a[pair]] + step, line_phase[link_a[pair]]);
      stepped = 1;
    end
  join_none
  write_reg(ROOT, NBK_REG_ACTION, 32'b1 << CTL_PORT);
  wait_cycles(3000);
  check(stepped, "probe step: the controller answered no probe");

  // A second step after the probe, before the sync
  set_line_pair(pair, line_cycles[link_a[pair]] + step, line_phase[link_a[pair]]);
  wait_cycles(1000);
  model.start_window();
  sync_tile();
  check_time_registers("probe step");
  when = now_edge() + 300;
  for (int k = 0; k < CHIPS; k++) disc_pulse(k, 9 % NCH, when, 3000);
  drain();
  void'(compare_all("probe step"));
  no_error_reports("probe step");
endtask
