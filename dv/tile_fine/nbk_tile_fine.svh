// Fine-time tile tests, included in the tile testbench module

localparam logic [31:0] MODE_SELF = 32'h4;
localparam logic [31:0] MODE_CROSS = 32'h8;
localparam logic [31:0] MODE_PERIODIC = 32'h10;
localparam logic [31:0] MODE_INJECTION = 32'h20;
localparam logic [31:0] MODE_FINE = 32'h40;

bit known_dummy;
int epoch_dummy;

// An offset that an ideal DLL puts in bin q, at least 1 ps from every sampling instant
function automatic int offset_in_bin(int q);
  int lo = (q == 0) ? 1 : int'((longint'(q) * CLK_PERIOD_PS + 2) / 4) + 1;
  int hi = (q == 3) ? int'(CLK_PERIOD_PS) - 1 : int'((longint'(q + 1) * CLK_PERIOD_PS + 2) / 4) - 1;
  return $urandom_range(hi, lo);
endfunction

// MODE on every chip: the reply shows the written bits and the value in force
task automatic write_mode_all(logic [31:0] mode, string what);
  /*verilator no_inline_task*/
  command_t commands [$];
  longint sent = now_edge();
  foreach (bfs_order[i]) commands.push_back(make_cmd(bfs_order[i], 1, NBK_REG_MODE, mode));
  run_commands(commands);
  foreach (commands[i]) begin
    check(commands[i].ok && !commands[i].error && commands[i].value[6:0] == mode[6:0],
          $sformatf("%s: chip %0d MODE write of %08h replied %08h", what, commands[i].k, mode,
                    commands[i].value));
    check_fine_active(commands[i].k, commands[i].value, what);
    model.note_mode(commands[i].k, mode, sent, commands[i].reply_when);
  end
endtask

// MODE read on every chip: written bits and fine_active as the model has them
task automatic expect_mode_all(string what);
  /*verilator no_inline_task*/
  command_t commands [$];
  foreach (bfs_order[i]) commands.push_back(make_cmd(bfs_order[i], 0, NBK_REG_MODE, 0));
  run_commands(commands);
  foreach (commands[i]) begin
    automatic int k = commands[i].k;
    automatic bit known;
    automatic bit active = model.fine_at(k, now_edge(), known);
    check(commands[i].ok && !commands[i].error && known &&
          commands[i].value == (model.regs[k][NBK_REG_MODE] | (32'(active) << NBK_MODE_FINE_ACTIVE)),
          $sformatf("%s: chip %0d MODE reads %08h, expected %08h with fine_active %0d", what, k,
                    commands[i].value, model.regs[k][NBK_REG_MODE], active));
  end
endtask

// Fine time of a hit packet read in the fine format
function automatic int packet_fine(record_t r);
  return (r.kind == NBK_KIND_TAG) ? int'(r.bits[NBK_HIT_TAG_FINE_HI:NBK_HIT_TAG_FINE_LO]) :
                                    int'(r.bits[NBK_HIT_FINE_HI:NBK_HIT_FINE_LO]);
endfunction

// Every fine time among the hits of this window, on every chip
function automatic void check_every_fine_seen(string what);
  for (int k = 0; k < CHIPS; k++) begin
    int seen_q [4] = '{0, 0, 0, 0};
    foreach (model.seen[k][i])
      if (model.seen[k][i].kind != NBK_KIND_CTRL) seen_q[packet_fine(model.seen[k][i])]++;
    for (int q = 0; q < 4; q++)
      check(seen_q[q] > 0, $sformatf("%s: chip %0d sent no hit with fine time %0d", what, k, q));
    $display("%s: chip %0d hit packets by fine time %0d %0d %0d %0d", what, k, seen_q[0],
             seen_q[1], seen_q[2], seen_q[3]);
  end
endfunction

// Code-density counters of every chip against the model's count of own-edge hits
task automatic check_fine_counts(string what);
  /*verilator no_inline_task*/
  command_t commands [$];
  foreach (bfs_order[i])
    for (int q = 0; q < 4; q++)
      commands.push_back(make_cmd(bfs_order[i], 0, NBK_REG_FINE_COUNT_BASE + 8'(q), 0));
  run_commands(commands);
  foreach (commands[i]) begin
    automatic int k = commands[i].k;
    automatic int q = int'(commands[i].addr - NBK_REG_FINE_COUNT_BASE);
    check(commands[i].ok && !commands[i].error &&
          commands[i].value >= 32'(model.fine_counts[k][q]) &&
          commands[i].value <= 32'(model.fine_counts_max[k][q]),
          $sformatf("%s: chip %0d FINE_COUNT%0d reads %0d, the model counts %0d to %0d", what, k,
                    q, commands[i].value, model.fine_counts[k][q], model.fine_counts_max[k][q]));
    $display("%s: chip %0d FINE_COUNT%0d %0d (model %0d to %0d)", what, k, q, commands[i].value,
             model.fine_counts[k][q], model.fine_counts_max[k][q]);
  end
endtask

// Cross and periodic triggers start every enabled channel, so only the chip's own are enabled
task automatic enable_own_channels();
  /*verilator no_inline_task*/
  configure_all(NBK_REG_CH_ENABLE_LO, (NCH >= 32) ? 32'hFFFF_FFFF : (32'h1 << NCH) - 32'h1);
  configure_all(NBK_REG_CH_ENABLE_HI, (NCH >= 64) ? 32'hFFFF_FFFF : 32'h0);
endtask

// Fine time on from the next sync, in a window of its own
task automatic fine_on_at_sync(logic [31:0] mode);
  /*verilator no_inline_task*/
  write_mode_all(mode | MODE_FINE, "fine on");
  model.start_window();
  sync_tile();
  expect_mode_all("fine on");
endtask

// -------------------------------------------------------------------
// Streaming readout
// -------------------------------------------------------------------

task automatic test_fine_stream();
  /*verilator no_inline_task*/
  longint first;
  int checked;
  bring_up();
  // Single-sample hits on chips 0 and 2, four-sample hits on chips 1 and 3
  foreach (bfs_order[i]) write_reg(bfs_order[i], NBK_REG_SAMPLES, (bfs_order[i] % 2) ? 32'd3 : 32'd0);
  fine_on_at_sync(MODE_SELF);

  first = now_edge() + 200;
  random_hits(24, first, 20000);

  // Equal stamps in every bin, then equal stamps and bins on several channels
  for (int k = 0; k < CHIPS; k++)
    for (int c = 0; c < NCH; c++) begin
      disc_pulse(k, c, first + 22000, offset_in_bin((c + k) % 4));
      disc_pulse(k, c, first + 22400, offset_in_bin(3 - c / 3));
    end
  wait_cycles(23000);
  drain();
  checked = compare_all("fine stream");
  check(checked >= CHIPS * 40, $sformatf("fine stream: only %0d records checked", checked));
  check_every_fine_seen("fine stream");
  no_error_reports("fine stream");
endtask

// -------------------------------------------------------------------
// MODE.fine toggled while hits wait in the merge and the hit buffer
// -------------------------------------------------------------------

logic [6:0] fine_trig_id = 7'd1;

task automatic fine_switch_triggers(longint moment, int count);
  /*verilator no_inline_task*/
  for (int i = 0; i < count; i++) begin
    trigger_at(fine_trig_id, moment + longint'(i) * 500, 20);
    fine_trig_id++;
  end
endtask

// Hits from `from` over `span` cycles on every chip, kept out of the sync guard by the caller
task automatic fine_switch_hits(longint from, int span);
  /*verilator no_inline_task*/
  for (int k = 0; k < CHIPS; k++)
    for (int c = 0; c < NCH; c++)
      for (longint t = from + longint'($urandom_range(0, 400)); t < from + span;
           t += longint'($urandom_range(700, 800)))
        disc_pulse(k, c, t, random_offset());
endtask

task automatic fine_switch_phase(int readout, bit fine, string what);
  /*verilator no_inline_task*/
  logic [31:0] old_mode = 32'(readout) | MODE_SELF | (fine ? 32'h0 : MODE_FINE);
  logic [31:0] new_mode = 32'(readout) | MODE_SELF | (fine ? MODE_FINE : 32'h0);
  int latency = int'(model.regs[ROOT][NBK_REG_LATENCY]);
  int pre = int'(model.regs[ROOT][NBK_REG_PRE]);
  int post = int'(model.regs[ROOT][NBK_REG_POST]);
  longint base;
  longint after;
  write_mode_all(old_mode, what);
  model.start_window();
  base = now_edge() + 100;

  // Hits of the old format, the last ones still in the merge (HORIZON) and
  // the hit buffer (LATENCY) when MODE is written and when the sync loads
  fine_switch_hits(base, 1300);
  if (readout != NBK_READOUT_STREAM) fine_switch_triggers(base + 400, 2);
  while (now_edge() < base + 1350) @(posedge clk);
  write_mode_all(new_mode, what);
  // In streaming the read would outlast HORIZON, and no hit would wait for the sync
  if (readout != NBK_READOUT_STREAM) expect_mode_all({what, ", written"});
  sync_tile();
  expect_mode_all({what, ", after the sync"});

  // Hits of the new format
  after = now_edge() + 100;
  fine_switch_hits(after, 1300);
  if (readout != NBK_READOUT_STREAM) fine_switch_triggers(after + 400, 2);
  wait_cycles(1500);
  drain((readout == NBK_READOUT_STREAM) ? 2000 : latency + pre + post + NBK_G_CYCLES + 2000);
  wait_cycles(NBK_ERR_HOLDOFF_CYCLES);
  check(compare_all(what) >= CHIPS * 20, $sformatf("%s: too few records checked", what));
  if (readout == NBK_READOUT_STREAM) no_error_reports(what);
  else check_trigger_reports(what);
endtask

task automatic test_fine_mode_switch();
  /*verilator no_inline_task*/
  bring_up();
  // One to four samples, chip by chip
  foreach (bfs_order[i]) write_reg(bfs_order[i], NBK_REG_SAMPLES, 32'(bfs_order[i] % 4));
  configure_all(NBK_REG_HORIZON, 32'd2000);
  configure_all(NBK_REG_LATENCY, 32'd2048);
  configure_all(NBK_REG_PRE, 32'd300);
  configure_all(NBK_REG_POST, 32'd300);
  model.start_window();
  sync_tile();
  fine_switch_phase(NBK_READOUT_STREAM, 1, "switch on, streaming");
  fine_switch_phase(NBK_READOUT_STREAM, 0, "switch off, streaming");
  fine_switch_phase(NBK_READOUT_TRIGGERED, 1, "switch on, triggered");
  fine_switch_phase(NBK_READOUT_TRIGGERED, 0, "switch off, triggered");
  fine_switch_phase(NBK_READOUT_COMBINED, 1, "switch on, combined");
endtask

// -------------------------------------------------------------------
// Phases stopped high, stopped low and never started
// -------------------------------------------------------------------

task automatic test_fine_stopped_phase();
  /*verilator no_inline_task*/
  longint first;
  // Chip 1's phase 2 never starts; the bench applies it at the first clock edge
  phase_mode[1][1] = PHASE_NEVER_STARTED;
  bring_up();
  enable_own_channels();
  foreach (bfs_order[i]) write_reg(bfs_order[i], NBK_REG_SAMPLES, 32'(bfs_order[i] % 4));
  phase_mode[2][0] = PHASE_STOPPED_HIGH;
  phase_mode[3][2] = PHASE_STOPPED_LOW;
  wait_cycles(10);
  fine_on_at_sync(MODE_SELF | MODE_CROSS);
  first = now_edge() + 200;
  random_hits(20, first, 20000);
  for (int k = 0; k < CHIPS; k++)
    for (int c = 0; c < NCH; c += 3) disc_pulse(k, c, first + 21000, offset_in_bin(c % 4));
  wait_cycles(21500);
  drain();
  check(compare_all("stopped phases") >= CHIPS * 20, "stopped phases: too few records checked");
  no_error_reports("stopped phases");
endtask

// -------------------------------------------------------------------
// Injection onto channels with sequences of the injection's stamp
// -------------------------------------------------------------------

task automatic test_fine_inject_order();
  /*verilator no_inline_task*/
  longint at;
  logic [31:0] at_time;
  bring_up();
  enable_own_channels();
  configure_all(NBK_REG_INJ_MASK_LO, 32'h0000_000F);
  // Chip k injects fine time k
  foreach (bfs_order[i]) begin
    automatic int k = bfs_order[i];
    write_reg(k, NBK_REG_INJ_CODE, 32'(k << NBK_INJ_CODE_FINE_LO) | 32'($urandom_range(0, 255)));
  end
  fine_on_at_sync(MODE_SELF | MODE_CROSS | MODE_INJECTION);
  for (int round = 0; round < 2; round++) begin
    model.start_window();
    // Four INJ_TIME writes take about 2,000 cycles
    at = now_edge() + 8000;
    at_time = model.tile_time(ROOT, at, known_dummy, epoch_dummy);
    configure_all(NBK_REG_INJ_TIME, at_time);
    // Own edges of the injection's cycle: channel 0 after, channel 1 before,
    // channel 3 at the injection's fine time; channel 2 takes the fan-out
    for (int k = 0; k < CHIPS; k++) begin
      disc_pulse(k, 0, at, offset_in_bin((k + 1 + round) % 4));
      disc_pulse(k, 1, at, offset_in_bin((k + 3 + round) % 4));
      disc_pulse(k, 3, at, offset_in_bin(k));
    end
    random_hits(6, at + 300, 2000);
    wait_cycles(5000);
    drain();
    check(compare_all($sformatf("inject order %0d", round)) >= CHIPS * 10,
          "inject order: too few records checked");
    no_error_reports("inject order");
  end
endtask

// -------------------------------------------------------------------
// Code-density counters with cross, forced and injected hits mixed in
// -------------------------------------------------------------------

localparam logic [31:0] FINE_PERIOD = 32'd8192;
localparam logic [31:0] FINE_ALL_SOURCES = MODE_SELF | MODE_CROSS | MODE_PERIODIC | MODE_INJECTION |
                                           MODE_FINE;

// Chips 0 and 2 count every channel in round 0, chips 1 and 3 in round 1.
// The others count one channel, the injected channel 2 on chip 1 in round 0
// and on chip 0 in round 1.
function automatic logic [31:0] fine_selection(int k, int round);
  return ((k + round) % 2 == 0) ? 32'h100 : 32'((k + 1 + round) % NCH);
endfunction

task automatic write_fine_selection(int round);
  /*verilator no_inline_task*/
  foreach (bfs_order[i])
    write_reg(bfs_order[i], NBK_REG_FINE_SELECT, fine_selection(bfs_order[i], round));
endtask

// MODE on every chip, each write followed by a TIME read on its path. A chip
// executes its commands in order, so the read's tile time closes the cycles
// in which the write may have run, however long the replies then wait behind
// hit packets on their way to the controller.
task automatic write_mode_timed(logic [31:0] mode, string what);
  /*verilator no_inline_task*/
  command_t commands [$];
  longint sent = now_edge();
  foreach (bfs_order[i]) begin
    commands.push_back(make_cmd(bfs_order[i], 1, NBK_REG_MODE, mode));
    commands.push_back(make_cmd(bfs_order[i], 0, NBK_REG_TIME, 0));
  end
  run_commands(commands);
  for (int i = 0; i + 1 < commands.size(); i += 2) begin
    automatic int k = commands[i].k;
    automatic bit known;
    automatic longint executed = model.cycle_of_time(k, commands[i + 1].value,
                                                     commands[i + 1].reply_when, known);
    check(commands[i].ok && !commands[i].error && commands[i].value[6:0] == mode[6:0],
          $sformatf("%s: chip %0d MODE write of %08h replied %08h", what, k, mode,
                    commands[i].value));
    check_fine_active(k, commands[i].value, what);
    check(commands[i + 1].ok && known && executed >= sent && executed <= commands[i + 1].reply_when,
          $sformatf("%s: chip %0d TIME %08h read after the MODE write is outside cycles %0d to %0d",
                    what, k, commands[i + 1].value, sent, commands[i + 1].reply_when));
    model.note_mode(k, mode, sent, executed);
  end
endtask

// Forced hits fill 8 channels on each of the 4 chips at every firing, which
// is more than the root link carries in 8,192 cycles, so the periodic source
// is on for one or two firings only. Its MODE writes come just after a
// firing and are executed long before the next one.
task automatic fine_count_round(logic [31:0] mode, int round, int edges, string what);
  /*verilator no_inline_task*/
  longint first;
  wait_tile_phase(FINE_PERIOD, 32'd16);
  write_mode_timed(mode, what);
  model.start_window();
  if (mode & MODE_INJECTION) begin
    automatic longint inject_at = now_edge() + 6000;
    write_all(NBK_REG_INJ_TIME, model.tile_time(ROOT, inject_at, known_dummy, epoch_dummy));
    check(now_edge() + 1000 < inject_at,
          $sformatf("%s: INJ_TIME written at cycle %0d, too close to the injection at %0d", what,
                    now_edge(), inject_at));
  end
  first = now_edge() + 200;

  // Random edges, and every bin in turn on one channel of each chip
  random_hits(edges, first, 9000);
  for (int k = 0; k < CHIPS; k++) begin
    automatic logic [31:0] selection = fine_selection(k, round);
    automatic int channel = selection[8] ? (k + 3) % NCH : int'(selection[5:0]);
    for (int i = 0; i < 8; i++)
      disc_pulse(k, channel, first + 400 + 1100 * longint'(i), offset_in_bin(i % 4));
  end
  while (now_edge() < first + 9300) @(posedge clk);

  if (mode & MODE_PERIODIC) begin
    wait_tile_phase(FINE_PERIOD, 32'd16);
    write_mode_timed(mode & ~MODE_PERIODIC, what);
  end
  drain();
  check(compare_all(what) >= CHIPS * 40, $sformatf("%s: too few records checked", what));
  no_error_reports(what);
  check_fine_counts(what);
endtask

// Own-edge hits in every bin of every chip, as the model counts them
function automatic void check_every_bin_counted(string what);
  for (int k = 0; k < CHIPS; k++)
    for (int q = 0; q < 4; q++)
      check(model.fine_counts[k][q] > 0,
            $sformatf("%s: the model counts no own-edge hit with fine time %0d on chip %0d", what,
                      q, k));
endfunction

task automatic test_fine_code_density();
  /*verilator no_inline_task*/
  int counts_before [CHIPS][4];
  bring_up();
  enable_own_channels();
  configure_all(NBK_REG_PERIOD, FINE_PERIOD);
  configure_all(NBK_REG_INJ_MASK_LO, 32'h0000_0024);
  configure_all(NBK_REG_INJ_CODE, 32'h0000_02A5);
  // Chip 3 takes two samples a hit, which count once
  write_reg(3, NBK_REG_SAMPLES, 32'd1);
  write_fine_selection(0);
  fine_on_at_sync(MODE_SELF);
  fine_count_round(FINE_ALL_SOURCES, 0, 12, "code density, mixed sources");
  check_every_bin_counted("code density, mixed sources");

  // A new selection keeps the counts, the clear action empties them
  write_fine_selection(1);
  check_fine_counts("code density, selection changed");
  foreach (bfs_order[i]) write_reg(bfs_order[i], NBK_REG_ACTION, 32'h10);
  check_fine_counts("code density, cleared");
  fine_count_round(FINE_ALL_SOURCES, 1, 12, "code density, other selection");
  check_every_bin_counted("code density, other selection");

  // With the self source off a channel takes the fan-out of its own edge,
  // which never counts
  for (int k = 0; k < CHIPS; k++)
    for (int q = 0; q < 4; q++) counts_before[k][q] = model.fine_counts[k][q];
  fine_count_round(MODE_CROSS | MODE_FINE, 1, 6, "code density, cross only");
  for (int k = 0; k < CHIPS; k++)
    for (int q = 0; q < 4; q++)
      check(model.fine_counts[k][q] == counts_before[k][q],
            $sformatf("code density, cross only: the model counted a hit on chip %0d in bin %0d",
                      k, q));
endtask

// -------------------------------------------------------------------
// Triggered and combined readout with four-sample hits
// -------------------------------------------------------------------

task automatic test_fine_triggered();
  /*verilator no_inline_task*/
  bring_up();
  configure_all(NBK_REG_LATENCY, 32'd2048);
  configure_all(NBK_REG_SAMPLES, 32'd3);
  fine_on_at_sync(MODE_SELF);
  // trigger_phase writes MODE with fine off, which stays in force until a sync
  trigger_phase(NBK_READOUT_TRIGGERED, 7'd5, "fine triggered");
  trigger_phase(NBK_READOUT_COMBINED, 7'd18, "fine combined");
  expect_mode_all("fine triggered, end");
endtask

// -------------------------------------------------------------------
// One edge at one instant on every chip
// -------------------------------------------------------------------

task automatic test_fine_sync_2x2();
  /*verilator no_inline_task*/
  longint first;
  int offsets [8];
  logic [25:0] reference_times [$];
  bring_up();
  fine_on_at_sync(MODE_SELF);
  first = now_edge() + 200;
  foreach (offsets[i]) begin
    offsets[i] = offset_in_bin(i % 4);
    for (int k = 0; k < CHIPS; k++) disc_pulse(k, i % NCH, first + longint'(i) * 300, offsets[i]);
  end
  wait_cycles(3000);
  drain();
  check(compare_all("sync 2x2") >= CHIPS * 8, "sync 2x2: too few records checked");
  // Every chip sent the same stamp and fine time for each edge
  for (int k = 0; k < CHIPS; k++) begin
    logic [25:0] times [$];
    foreach (model.seen[k][i])
      if (model.seen[k][i].kind != NBK_KIND_CTRL)
        times.push_back({model.seen[k][i].bits[NBK_HIT_STAMP_HI:NBK_HIT_STAMP_LO],
                         2'(packet_fine(model.seen[k][i]))});
    if (k == 0) reference_times = times;
    check(times == reference_times,
          $sformatf("sync 2x2: chip %0d sent %0d hits whose stamps and fine times differ from chip 0's %0d",
                    k, times.size(), reference_times.size()));
    check(times.size() == 8, $sformatf("sync 2x2: chip %0d sent %0d hits, expected 8", k,
                                       times.size()));
  end
  no_error_reports("sync 2x2");
endtask

// -------------------------------------------------------------------
// Fine time across the 2^32 wrap, a 2^24 marker and a sync with hits in flight
// -------------------------------------------------------------------

// Every channel of every chip one tick before, on and after cycle `at`, in
// bins that differ from channel to channel and from chip to chip
task automatic fine_pulses_around(longint at);
  /*verilator no_inline_task*/
  for (int k = 0; k < CHIPS; k++)
    for (int c = 0; c < NCH; c++)
      disc_pulse(k, c, at - 1 + longint'(c % 3), offset_in_bin((c + k) % 4));
endtask

// Hits of every fine time on the tile with stamp[23:0] FFFFFF and with 000000
function automatic void check_bins_around(string what);
  int below [4] = '{0, 0, 0, 0};
  int above [4] = '{0, 0, 0, 0};
  for (int k = 0; k < CHIPS; k++)
    foreach (model.seen[k][i]) begin
      automatic record_t r = model.seen[k][i];
      automatic nbk_tile_model::hit_fields_t fields;
      if (r.kind == NBK_KIND_CTRL) continue;
      fields = model.parse_hit(r, 1);
      if (fields.sample != 0) continue;
      if (fields.stamp == 24'hFF_FFFF) below[fields.q]++;
      if (fields.stamp == 24'h00_0000) above[fields.q]++;
    end
  for (int q = 0; q < 4; q++)
    check(below[q] > 0 && above[q] > 0,
          $sformatf("%s: %0d hits with fine time %0d one tick below the multiple and %0d on it",
                    what, below[q], q, above[q]));
  $display("%s: hits by fine time one tick below the multiple %0d %0d %0d %0d, on it %0d %0d %0d %0d",
           what, below[0], below[1], below[2], below[3], above[0], above[1], above[2], above[3]);
endfunction

// HORIZON at 2000 lets more than four hits of a channel wait, so a drop run
// can come. Its error reports must add up to the model's events.
task automatic fine_wrap_window_end(string what, logic [31:0] multiple);
  /*verilator no_inline_task*/
  drain();
  wait_cycles(NBK_ERR_HOLDOFF_CYCLES);
  check(compare_all(what) >= CHIPS * 20, $sformatf("%s: too few records checked", what));
  for (int k = 0; k < CHIPS; k++) model.check_error_reports(k, what);
  check_marker_position(what, multiple);
  check_bins_around(what);
endtask

// The tile time passes `multiple` 6,000 cycles after the new time base is trusted
task automatic fine_wrap_crossing(logic [31:0] multiple, string what);
  /*verilator no_inline_task*/
  longint at;
  model.start_window();
  sync_from_base(multiple - 32'(model.sync_guard + 6000));
  at = cycle_of(multiple);
  check(at > now_edge() + 3000, $sformatf("%s: %08h at cycle %0d is too close", what, multiple, at));
  random_hits(8, at - 2600, 2000);
  fine_pulses_around(at);
  random_hits(8, at + 600, 2000);
  while (now_edge() < at + 2700) @(posedge clk);
  fine_wrap_window_end(what, multiple);
endtask

// The edges come in the last cycles before the SYNC's commit, so their
// stamps are in the old time base. With HORIZON at 2000 they are still in the
// channel FIFOs when the deepest chip loads, about 1,300 cycles after the
// commit. The new time base wraps 6,000 cycles after it is trusted.
task automatic fine_sync_in_flight(string what);
  /*verilator no_inline_task*/
  longint edges;
  longint at;
  model.start_window();
  write_sync_base(-32'(model.sync_guard + 6000));
  edges = now_edge() + 100;
  for (int k = 0; k < CHIPS; k++)
    for (int c = 0; c < NCH; c++)
      disc_pulse(k, c, edges - 40 + 20 * longint'(c % 3), offset_in_bin((c + 2 * k + 1) % 4));
  while (now_edge() < edges + 2) @(posedge clk);
  sync_tile();

  at = cycle_of(32'h0);
  check(at > now_edge() + 3000, $sformatf("%s: wrap at cycle %0d is too close", what, at));
  random_hits(8, at - 2600, 2000);
  fine_pulses_around(at);
  random_hits(8, at + 600, 2000);
  while (now_edge() < at + 2700) @(posedge clk);
  fine_wrap_window_end(what, 32'h0);

  // Every chip sent its old-epoch hits, and only those, ahead of the sync marker
  for (int k = 0; k < CHIPS; k++) begin
    automatic int waiting = 0;
    automatic bit marker = 0;
    foreach (model.seen[k][i]) begin
      automatic record_t r = model.seen[k][i];
      automatic nbk_tile_model::hit_fields_t fields = model.parse_hit(r, 1);
      if (r.kind == NBK_KIND_CTRL && r.bits[NBK_PKT_SUB_HI:NBK_PKT_SUB_LO] == NBK_SUB_SYNC_MARKER)
        marker = 1;
      else if (!marker && r.kind != NBK_KIND_CTRL && fields.sample == 0)
        waiting++;
    end
    check(marker && waiting == NCH,
          $sformatf("%s: chip %0d sent %0d hits ahead of its sync marker (%0s), expected %0d",
                    what, k, waiting, marker ? "seen" : "not seen", NCH));
  end
endtask

// FINE_COUNT is read only, so a write near saturation leaves the count as it is
task automatic fine_count_writes(string what);
  /*verilator no_inline_task*/
  command_t commands [$];
  foreach (bfs_order[i])
    for (int q = 0; q < 4; q++)
      commands.push_back(make_cmd(bfs_order[i], 1, NBK_REG_FINE_COUNT_BASE + 8'(q), 32'hFFFF_FFF0));
  run_commands(commands);
  foreach (commands[i]) begin
    automatic int k = commands[i].k;
    automatic int q = int'(commands[i].addr - NBK_REG_FINE_COUNT_BASE);
    check(commands[i].ok && !commands[i].error &&
          commands[i].value >= 32'(model.fine_counts[k][q]) &&
          commands[i].value <= 32'(model.fine_counts_max[k][q]),
          $sformatf("%s: chip %0d write of FFFFFFF0 to FINE_COUNT%0d replied %08h (error %0d), the model counts %0d to %0d",
                    what, k, q, commands[i].value, commands[i].error, model.fine_counts[k][q],
                    model.fine_counts_max[k][q]));
  end
endtask

task automatic test_fine_wrap();
  /*verilator no_inline_task*/
  logic [31:0] multiple = {8'($urandom_range(2, 250)), 24'h0};
  bring_up();
  configure_all(NBK_REG_HORIZON, 32'd2000);
  // Two samples a hit on chips 1 and 3; chips 0 and 2 count every channel
  foreach (bfs_order[i]) begin
    automatic int k = bfs_order[i];
    write_reg(k, NBK_REG_SAMPLES, 32'(k % 2));
    write_reg(k, NBK_REG_FINE_SELECT, (k % 2) ? 32'(3 * k % NCH) : 32'h100);
  end
  fine_on_at_sync(MODE_SELF);

  fine_wrap_crossing(32'h0, "fine wrap");
  fine_wrap_crossing(multiple, $sformatf("fine marker %08h", multiple));
  fine_sync_in_flight("fine sync in flight");
  expect_mode_all("fine wrap, end");

  check_fine_counts("fine wrap");
  fine_count_writes("fine wrap");
  check_fine_counts("fine wrap, after the writes");
endtask

task automatic run_fine_test(string name);
  /*verilator no_inline_task*/
  case (name)
    "tile_fine_stream": test_fine_stream();
    "tile_fine_mode_switch": test_fine_mode_switch();
    "tile_fine_stopped_phase": test_fine_stopped_phase();
    "tile_fine_inject_order": test_fine_inject_order();
    "tile_fine_code_density": test_fine_code_density();
    "tile_fine_triggered": test_fine_triggered();
    "tile_fine_sync_2x2": test_fine_sync_2x2();
    "tile_fine_wrap": test_fine_wrap();
    default: fail($sformatf("unknown test %s", name));
  endcase
endtask
