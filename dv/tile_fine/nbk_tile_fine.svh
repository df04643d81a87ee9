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

task automatic fine_count_round(logic [31:0] mode, string what);
  /*verilator no_inline_task*/
  longint first;
  // Just after a periodic firing, so that none comes while MODE may be changing
  wait_tile_phase(32'd8192, 32'd16);
  write_mode_all(mode, what);
  model.start_window();
  first = now_edge() + 200;
  if (mode & MODE_INJECTION) begin
    configure_all(NBK_REG_INJ_TIME, model.tile_time(ROOT, first + 6000, known_dummy, epoch_dummy));
    first = now_edge() + 200;
  end
  random_hits(40, first, 12000);
  wait_cycles(12500);
  drain();
  check(compare_all(what) >= CHIPS * 40, $sformatf("%s: too few records checked", what));
  no_error_reports(what);
  check_fine_counts(what);
endtask

task automatic test_fine_code_density();
  /*verilator no_inline_task*/
  int total = 0;
  bring_up();
  enable_own_channels();
  configure_all(NBK_REG_PERIOD, 32'd8192);
  configure_all(NBK_REG_INJ_MASK_LO, 32'h0000_0024);
  configure_all(NBK_REG_INJ_CODE, 32'h0000_02A5);
  // Chips 0 and 2 count every channel, chips 1 and 3 one channel
  foreach (bfs_order[i]) begin
    automatic int k = bfs_order[i];
    write_reg(k, NBK_REG_FINE_SELECT, (k % 2) ? 32'(k + 1) : 32'h100);
  end
  fine_on_at_sync(MODE_SELF);
  fine_count_round(MODE_SELF | MODE_CROSS | MODE_PERIODIC | MODE_INJECTION | MODE_FINE,
                   "code density, mixed sources");
  for (int k = 0; k < CHIPS; k++)
    for (int q = 0; q < 4; q++) total += model.fine_counts[k][q];
  check(total > 0, "code density: the model counts no own-edge hit");

  // Clear, then the other selection
  foreach (bfs_order[i]) write_reg(bfs_order[i], NBK_REG_ACTION, 32'h10);
  check_fine_counts("code density, cleared");
  foreach (bfs_order[i]) begin
    automatic int k = bfs_order[i];
    write_reg(k, NBK_REG_FINE_SELECT, (k % 2) ? 32'h100 : 32'(k + 2));
  end
  fine_count_round(MODE_SELF | MODE_CROSS | MODE_PERIODIC | MODE_INJECTION | MODE_FINE,
                   "code density, other selection");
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
    default: fail($sformatf("unknown test %s", name));
  endcase
endtask
