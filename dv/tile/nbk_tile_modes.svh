// Tile tests of readout modes, trigger sources, channel FIFOs and counters

// Module tasks are inlined at every call, and these tests call the command
// tasks often enough that the bench took many minutes to verilate. So every
// command goes through one server process, and every test is started from
// one place.

localparam logic [31:0] SOURCE_SELF = 32'h4;
localparam logic [31:0] SOURCE_CROSS = 32'h8;
localparam logic [31:0] SOURCE_PERIODIC = 32'h10;
localparam logic [31:0] SOURCE_INJECT = 32'h20;
localparam logic [31:0] FORCED_PERIOD = 32'd16384;

// Cross and periodic triggers start every enabled channel, so those tests
// enable a few channels across the merge groups to stay within what the
// root link carries
localparam logic [63:0] FEW_CHANNELS = 64'hF000_0000_0000_000F;
localparam logic [63:0] FORCED_CHANNELS = 64'h8000_0000_0000_0101;

command_t batch_queue [$];
bit batch_ready = 0;
bit batch_done = 0;

initial begin
  forever begin
    @(posedge clk);
    if (batch_ready) begin
      run_commands(batch_queue);
      batch_ready = 0;
      batch_done = 1;
    end
  end
end

task automatic run_batch(ref command_t commands [$]);
  /*verilator no_inline_task*/
  batch_queue = commands;
  batch_done = 0;
  batch_ready = 1;
  while (!batch_done) @(posedge clk);
  commands = batch_queue;
endtask

// Registers read back and compared, one batch for all
typedef struct {
  int k;
  logic [7:0] addr;
  logic [31:0] expected;
} expected_reg_t;

task automatic expect_regs(expected_reg_t list [$], string what);
  /*verilator no_inline_task*/
  command_t commands [$];
  foreach (list[i]) commands.push_back(make_cmd(list[i].k, 0, list[i].addr, 0));
  run_batch(commands);
  foreach (commands[i])
    check(commands[i].ok && !commands[i].error && commands[i].value == list[i].expected,
          $sformatf("%s: chip %0d register %02h reads %08h, expected %08h", what, list[i].k,
                    list[i].addr, commands[i].value, list[i].expected));
endtask

task automatic expect_trigger_counters(string what);
  /*verilator no_inline_task*/
  expected_reg_t list [$];
  foreach (bfs_order[i]) begin
    automatic int k = bfs_order[i];
    list.push_back('{k, NBK_REG_TRIG_ACCEPTED, 32'(model.trig_accepted[k])});
    list.push_back('{k, NBK_REG_TRIG_LATE, 32'(model.trig_late[k])});
    list.push_back('{k, NBK_REG_TRIG_MISSED, 32'(model.trig_missed[k])});
    list.push_back('{k, NBK_REG_TRIG_BUSY, 32'(model.trig_busy[k])});
    list.push_back('{k, NBK_REG_BUF_DROPS, 32'h0});
    list.push_back('{k, NBK_REG_STALE, 32'h0});
  end
  expect_regs(list, what);
endtask

task automatic write_all(logic [7:0] addr, logic [31:0] data);
  /*verilator no_inline_task*/
  command_t commands [$];
  foreach (bfs_order[i]) commands.push_back(make_cmd(bfs_order[i], 1, addr, data));
  run_batch(commands);
  foreach (commands[i]) begin
    check(commands[i].ok && !commands[i].error,
          $sformatf("chip %0d: write %02h = %08h failed", commands[i].k, addr, data));
    if (addr == NBK_REG_PERIOD)
      model.note_period(commands[i].k, data, commands[i].sent_when, commands[i].reply_when);
    else model.note_write(commands[i].k, addr, data);
  end
endtask

// MODE on every chip; the model keeps the cycles in which each write may have executed
task automatic set_mode_all(logic [31:0] mode);
  /*verilator no_inline_task*/
  command_t commands [$];
  longint sent = now_edge();
  foreach (bfs_order[i]) commands.push_back(make_cmd(bfs_order[i], 1, NBK_REG_MODE, mode));
  run_batch(commands);
  foreach (commands[i]) begin
    check(commands[i].ok && commands[i].value == mode,
          $sformatf("chip %0d: MODE write of %08h replied %08h", commands[i].k, mode,
                    commands[i].value));
    model.note_mode(commands[i].k, mode, sent, commands[i].reply_when);
  end
endtask

task automatic enable_channels(logic [63:0] mask);
  /*verilator no_inline_task*/
  write_all(NBK_REG_CH_ENABLE_LO, mask[31:0]);
  write_all(NBK_REG_CH_ENABLE_HI, mask[63:32]);
endtask

function automatic logic [31:0] time_now();
  bit known;
  int epoch;
  return model.tile_time(ROOT, now_edge(), known, epoch);
endfunction

// Wait for the cycle whose tile time is `offset` modulo `period`
task automatic wait_tile_phase(logic [31:0] period, logic [31:0] offset);
  /*verilator no_inline_task*/
  logic [31:0] t = time_now();
  wait_cycles(int'((offset - t) % period));
endtask

function automatic longint cycle_of(logic [31:0] t);
  bit known;
  return model.cycle_of_time(ROOT, t, now_edge(), known);
endfunction

task automatic send_triggers(logic [6:0] ids [$], longint moments [$]);
  /*verilator no_inline_task*/
  for (int i = 0; i < ids.size(); i++) trigger_at(ids[i], moments[i], 20);
endtask

task automatic check_window(string what, int latency);
  /*verilator no_inline_task*/
  drain(latency + 64 + 64 + NBK_G_CYCLES + 2000);
  wait_cycles(NBK_ERR_HOLDOFF_CYCLES + 2000);
  void'(compare_all(what));
  for (int k = 0; k < CHIPS; k++) model.check_error_reports(k, what);
endtask

// -------------------------------------------------------------------
// Each readout mode with each trigger source
// -------------------------------------------------------------------

task automatic source_phase(int readout, string source, ref logic [6:0] next_id);
  /*verilator no_inline_task*/
  string what = $sformatf("%s, %s", readout == NBK_READOUT_STREAM ? "streaming" :
                          readout == NBK_READOUT_TRIGGERED ? "triggered" : "combined", source);
  longint base;
  longint moments [$];
  logic [6:0] ids [$];
  int latency = int'(model.regs[ROOT][NBK_REG_LATENCY]);
  bit triggers = readout != NBK_READOUT_STREAM;

  case (source)
    "self": begin
      enable_channels('1);
      set_mode_all(32'(readout) | SOURCE_SELF);
      model.start_window();
      base = now_edge() + 1500;
      random_hits(16, base - 400, 4000);
      for (int i = 0; i < 3; i++) moments.push_back(base + 200 + 1300 * i);
    end

    // Two edges 2 cycles apart start every enabled channel once; an edge on a
    // disabled channel starts nothing. A third edge on the first channel comes
    // while the conversions end, so that it often finds its own channel still
    // busy and others idle again.
    "cross", "self and cross": begin
      enable_channels(FEW_CHANNELS);
      set_mode_all(32'(readout) | SOURCE_CROSS | ((source == "cross") ? 32'h0 : SOURCE_SELF));
      model.start_window();
      base = now_edge() + 1500;
      for (int burst = 0; burst < 4; burst++) begin
        automatic longint at = base + 1000 * burst;
        for (int k = 0; k < CHIPS; k++) begin
          automatic int first = (burst + k) % 4;
          disc_pulse(k, first, at, random_offset());
          disc_pulse(k, 60 + (burst + 2 * k) % 4, at + 2, random_offset());
          disc_pulse(k, first, at + 14 + (burst + k) % 4, random_offset());
          disc_pulse(k, 20 + burst, at + 500, random_offset());
        end
      end
      moments = '{base + 30, base + 2000 + 500, base + 3000 - 40};
    end

    // Forced triggers at every multiple of the period; MODE is written away from a firing
    // The MODE writes wait until the packets of a firing have left, because a
    // reply queued behind them would leave the write's cycle open past the next firing
    "periodic": begin
      // A new PERIOD is in force from the next sync load at the latest
      enable_channels(FORCED_CHANNELS);
      write_all(NBK_REG_PERIOD, FORCED_PERIOD);
      model.start_window();
      sync_tile();
      wait_tile_phase(FORCED_PERIOD, 200);
      set_mode_all(32'(readout) | SOURCE_PERIODIC);
      base = cycle_of((time_now() | (FORCED_PERIOD - 1)) + 1);
      moments = '{base + 10, base + 3000, base + 2 * FORCED_PERIOD - 50};
      if (triggers) send_triggers('{next_id, next_id + 7'd1, next_id + 7'd2}, moments);
      while (now_edge() < base + 2 * FORCED_PERIOD + 6000) @(posedge clk);
      set_mode_all(32'(readout) | SOURCE_SELF);
      if (triggers) next_id += 3;
      check_window(what, latency);
      return;
    end

    // Injection on enabled, disabled and busy channels, once inside a trigger
    // window and once outside every window
    "injection": begin
      for (int pass = 0; pass < 2; pass++) begin
        automatic logic [31:0] at_time;
        automatic longint at;
        moments.delete();
        ids.delete();
        enable_channels(64'hFFFF_FEFF_FFFF_FFFF);
        write_all(NBK_REG_INJ_MASK_LO, 32'h8000_0011);
        write_all(NBK_REG_INJ_MASK_HI, 32'h0000_0100);
        write_all(NBK_REG_INJ_CODE, 32'($urandom_range(0, 255)));
        set_mode_all(32'(readout) | SOURCE_SELF | SOURCE_INJECT);
        model.start_window();
        at_time = time_now() + 6000;
        write_all(NBK_REG_INJ_TIME, at_time);
        at = cycle_of(at_time);
        for (int k = 0; k < CHIPS; k++) begin
          disc_pulse(k, 4, at - 4, random_offset());
          disc_pulse(k, 5, at, random_offset());
          disc_pulse(k, 6, at + 500, random_offset());
        end
        if (pass == 0) moments = '{at + 40};
        else moments = '{at + 500};
        if (triggers) begin
          ids.push_back(next_id);
          next_id++;
          send_triggers(ids, moments);
        end
        while (now_edge() < at + 1000) @(posedge clk);
        set_mode_all(32'(readout) | SOURCE_SELF);
        check_window($sformatf("%s pass %0d", what, pass), latency);
      end
      return;
    end
    default: fail($sformatf("unknown source %s", source));
  endcase

  if (triggers) begin
    foreach (moments[i]) ids.push_back(next_id + 7'(i));
    next_id += 7'(moments.size());
    send_triggers(ids, moments);
  end
  while (now_edge() < base + 4500) @(posedge clk);
  check_window(what, latency);
  if (source != "self") begin
    $display("%s: %0d channels started from an edge that its own channel ignored", what,
             model.cross_from_ignored);
    check(model.cross_from_ignored > 0,
          $sformatf("%s: no cross trigger came from an edge on a busy channel", what));
    if (source == "cross")
      $display("%s: %0d channels started from the cross trigger of their own edge, which came while busy",
               what, model.own_cross_after_busy);
  end
endtask

task automatic test_modes_sources(int readout);
  /*verilator no_inline_task*/
  logic [6:0] next_id = 7'd1;
  string sources [$] = '{"self", "self and cross", "periodic", "injection"};
  write_all(NBK_REG_LATENCY, 32'd2048);
  model.start_window();
  sync_tile();
  check_window("sync", 2048);
  foreach (sources[i]) source_phase(readout, sources[i], next_id);
  expect_trigger_counters("trigger counters");
  check_channel_counters('{0, 4, 31, 40, 60}, "channel counters");
endtask

// The cross trigger alone, in every readout mode
task automatic test_modes_cross_only();
  /*verilator no_inline_task*/
  logic [6:0] next_id = 7'd1;
  write_all(NBK_REG_LATENCY, 32'd2048);
  model.start_window();
  sync_tile();
  check_window("sync", 2048);
  for (int readout = 0; readout < 3; readout++) source_phase(readout, "cross", next_id);
  expect_trigger_counters("trigger counters");
endtask

// -------------------------------------------------------------------
// Periodic forced triggers with a PERIOD that is not a power of two
// -------------------------------------------------------------------

localparam logic [63:0] PERIODIC_CHANNEL = 64'h1 << (NCH - 1);

// Edges at which any chip may load the last sync sent
task automatic last_load_range(output longint lo, output longint hi);
  /*verilator no_inline_task*/
  int s = model.syncs.size() - 1;
  lo = -1;
  hi = -1;
  for (int k = 0; k < CHIPS; k++) begin
    automatic longint chip_lo;
    automatic longint chip_hi;
    model.load_range(k, s, chip_lo, chip_hi);
    if (lo < 0 || chip_lo < lo) lo = chip_lo;
    if (chip_hi > hi) hi = chip_hi;
  end
endtask

// Wait for the first cycle after the j-th possible firing of a base loaded
// in lo..hi, j >= `after`, and return the first cycle of the next possible
// firing, up to which the tile is clear of firings
task automatic wait_between_firings(longint lo, longint hi, longint period, int after,
                                    output longint clear_until);
  /*verilator no_inline_task*/
  longint j = after;
  while (hi + j * period + 1 < now_edge()) j++;
  while (now_edge() < hi + j * period + 1) @(posedge clk);
  clear_until = lo + (j + 1) * period;
endtask

// The load edges are known only to a range, so the model takes each one from
// the first firing after it. PERIOD is wider than that range, which makes the
// edge unique, and the second sync is placed where the first base cannot fire
// between its commit and its last possible load edge.
task automatic test_modes_periodic();
  /*verilator no_inline_task*/
  longint period = 9001 + 2 * longint'($urandom_range(0, 400));
  longint lo_a;
  longint hi_a;
  longint lo_b;
  longint hi_b;
  longint clear_until;
  $display("periodic: PERIOD %0d", period);
  set_mode_all(32'(NBK_READOUT_STREAM) | SOURCE_SELF);
  enable_channels(PERIODIC_CHANNEL);
  write_all(NBK_REG_PERIOD, 32'(period));

  // The first load puts PERIOD in force and starts the count
  model.start_window();
  write_all(NBK_REG_SYNC_BASE, time_now() + 32'h0020_0000);
  sync_tile();
  last_load_range(lo_a, hi_a);
  wait_between_firings(lo_a, hi_a, period, 1, clear_until);
  set_mode_all(32'(NBK_READOUT_STREAM) | SOURCE_PERIODIC);
  check(now_edge() < clear_until, "periodic: the MODE write ran into a possible firing");
  write_all(NBK_REG_SYNC_BASE, time_now() + 32'h0020_0000);

  // Across the second load with the source on
  wait_between_firings(lo_a, hi_a, period, 4, clear_until);
  sync_tile();
  last_load_range(lo_b, hi_b);
  check(hi_b < clear_until,
        $sformatf("periodic: the second sync may load up to cycle %0d, the first base may fire from %0d",
                  hi_b, clear_until));
  wait_between_firings(lo_b, hi_b, period, 3, clear_until);
  set_mode_all(32'(NBK_READOUT_STREAM) | SOURCE_SELF);
  check(now_edge() < clear_until, "periodic: the MODE write ran into a possible firing");
  check_window("periodic, PERIOD not a power of two", 2048);

  // Both load edges found, so each base fired, and every firing was matched
  for (int k = 0; k < CHIPS; k++) begin
    automatic int s = model.syncs.size() - 1;
    automatic int hits = 0;
    foreach (model.seen[k][i]) if (model.seen[k][i].kind != NBK_KIND_CTRL) hits++;
    check(model.load_edges.exists((s - 1) * MAX_CHIPS + k) &&
          model.load_edges.exists(s * MAX_CHIPS + k) && hits >= 6,
          $sformatf("periodic: chip %0d sent %0d periodic hits, load edges %0s found", k, hits,
                    model.load_edges.exists(s * MAX_CHIPS + k) ? "" : "not"));
  end
endtask

// -------------------------------------------------------------------
// Four-sample hits, drop runs, conversion deadlines, late answers
// -------------------------------------------------------------------

// The per-channel counters of the listed channels against the model
task automatic check_channel_counters(int channels [$], string what);
  /*verilator no_inline_task*/
  command_t commands [$];
  foreach (bfs_order[i]) begin
    automatic int k = bfs_order[i];
    foreach (channels[j]) begin
      commands.push_back(make_cmd(k, 1, NBK_REG_CH_SELECT, 32'(channels[j])));
      commands.push_back(make_cmd(k, 0, NBK_REG_CH_HITS, 0));
      commands.push_back(make_cmd(k, 0, NBK_REG_CH_DROPS, 0));
      commands.push_back(make_cmd(k, 0, NBK_REG_CH_TIMEOUTS, 0));
      commands.push_back(make_cmd(k, 0, NBK_REG_CH_LATE_DONE, 0));
    end
  end
  run_batch(commands);
  for (int i = 0; i < commands.size(); i += 5) begin
    automatic int k = commands[i].k;
    automatic int c = int'(commands[i].data);
    automatic int expected [4] = '{model.ch_hits[k][c], model.ch_drops[k][c],
                                   model.ch_timeouts[k][c], model.ch_late_done[k][c]};
    automatic string names [4] = '{"CH_HITS", "CH_DROPS", "CH_TIMEOUTS", "CH_LATE_DONE"};
    for (int j = 0; j < 4; j++)
      check(commands[i + 1 + j].value == 32'(expected[j]),
            $sformatf("%s: chip %0d channel %0d %s reads %0d, the model counts %0d", what, k, c,
                      names[j], commands[i + 1 + j].value, expected[j]));
  end
endtask

task automatic test_modes_drops();
  /*verilator no_inline_task*/
  longint base;
  int latency = 2048;
  int touched [$];
  int timeouts = 0;
  int late = 0;
  int drops = 0;
  int short_hits = 0;
  write_all(NBK_REG_LATENCY, 32'(latency));
  write_all(NBK_REG_SAMPLES, 32'd3);
  write_all(NBK_REG_HORIZON, 32'd1000);
  write_all(NBK_REG_INJ_MASK_LO, 32'h4000_0000);
  write_all(NBK_REG_INJ_CODE, 32'h5A);
  set_mode_all(32'(NBK_READOUT_COMBINED) | SOURCE_SELF | SOURCE_INJECT);
  for (int k = 0; k < CHIPS; k++) adc_max_cycles[k] = 3;
  model.start_window();
  sync_tile();
  check_window("sync", 2048);

  // Ten and nine quick hits fill channels 10 and 30, the rest join a run;
  // an injection on channel 30 joins its open run
  model.start_window();
  base = now_edge() + 8000;
  write_all(NBK_REG_INJ_TIME, time_now() + 32'(base + 150 - now_edge()));
  for (int k = 0; k < CHIPS; k++) begin
    for (int i = 0; i < 10; i++) disc_pulse(k, 10, base + 24 * i, random_offset());
    for (int i = 0; i < 9; i++) disc_pulse(k, 30, base + 8 + 24 * i, random_offset());
    for (int i = 0; i < 3; i++) disc_pulse(k, 20, base + 100 * i, random_offset());
    for (int i = 0; i < 2; i++) disc_pulse(k, 10, base + 3000 + 50 * i, random_offset());
  end
  // The first overlaps both runs, the second neither, the third the later hits
  send_triggers('{7'd1, 7'd2, 7'd3}, '{base + 150, base + 2000, base + 3020});
  while (now_edge() < base + 3500) @(posedge clk);
  check_window("drop runs", latency);
  touched = '{10, 20, 30};
  for (int k = 0; k < CHIPS; k++) drops += model.ch_drops[k][10] + model.ch_drops[k][30];
  check(drops > 0, "drop runs: the stimulus made no drop run");

  // Horizon overrun: a short horizon aborts the later samples of a hit
  for (int k = 0; k < CHIPS; k++) adc_max_cycles[k] = 20;
  write_all(NBK_REG_HORIZON, 32'd40);
  write_all(NBK_REG_HOLDOFF, 32'd24);
  wait_cycles(1200);
  model.start_window();
  base = now_edge() + 1500;
  for (int k = 0; k < CHIPS; k++)
    for (int c = 0; c < 8; c++)
      for (int i = 0; i < 4; i++) disc_pulse(k, 40 + c, base + 300 * i + 7 * c, random_offset());
  send_triggers('{7'd4}, '{base + 300});
  while (now_edge() < base + 1500) @(posedge clk);
  check_window("horizon", latency);

  // Conversion timeout on a normal horizon
  write_all(NBK_REG_HORIZON, 32'd256);
  write_all(NBK_REG_CONV_TIMEOUT, 32'd8);
  write_all(NBK_REG_SAMPLES, 32'd1);
  model.start_window();
  base = now_edge() + 1500;
  for (int k = 0; k < CHIPS; k++)
    for (int c = 0; c < 8; c++)
      for (int i = 0; i < 4; i++) disc_pulse(k, 50 + c, base + 300 * i + 5 * c, random_offset());
  while (now_edge() < base + 1500) @(posedge clk);
  check_window("timeout", latency);

  for (int k = 0; k < CHIPS; k++)
    for (int c = 40; c < 58; c++) begin
      timeouts += model.ch_timeouts[k][c];
      late += model.ch_late_done[k][c];
    end
  touched = '{10, 20, 30, 40, 41, 50, 51};
  check(timeouts > 0 && late > 0,
        $sformatf("deadlines: the stimulus made %0d timeouts and %0d late answers", timeouts, late));
  check_channel_counters(touched, "channel counters");
  expect_trigger_counters("trigger counters");
endtask

// -------------------------------------------------------------------
// Every counter read over the link
// -------------------------------------------------------------------

// Commands of the counter test, one at a time on a quiet tile, so that every
// packet a command causes has been counted before the next one is sent
int command_log [$];
longint clear_sent [CHIPS];
longint clear_replied [CHIPS];
int clear_index [CHIPS];

task automatic logged_command(int k, bit write, logic [7:0] addr, logic [31:0] data,
                              output logic [31:0] value, output longint sent,
                              output longint replied);
  /*verilator no_inline_task*/
  command_t commands [$];
  commands.push_back(make_cmd(k, write, addr, data));
  command_log.push_back(k);
  sent = now_edge();
  run_batch(commands);
  replied = now_edge();
  value = commands[0].value;
  check(commands[0].ok && commands[0].error == (reg_access(addr) == REG_NONE),
        $sformatf("chip %0d: command to %02h replied error %0d ok %0d", k, addr,
                  commands[0].error, commands[0].ok));
  wait_cycles(1000);
endtask

function automatic bit is_ancestor(int a, int k);
  return a != k && in_subtree(k, a);
endfunction

// Packets counted on port p of chip k up to and including command r of the log
function automatic int expected_packets(int k, int p, bit count_out, int r);
  int n = 0;
  bit upstream = p == up_port[k];
  int child = neighbour(k, p);
  if (child >= 0 && parent[child] != k) child = -1;
  for (int i = clear_index[k]; i <= r; i++) begin
    automatic int target = command_log[i];
    automatic bit reaches = !is_ancestor(target, k);
    if (upstream && !count_out) begin
      // Commands arriving from above, counted when received
      if (i > clear_index[k] && reaches) n++;
    end else if (upstream) begin
      // Replies of the chip's subtree, counted once sent
      if (i < r && in_subtree(target, k)) n++;
    end else if (count_out) begin
      // Commands forwarded downstream
      if (i > clear_index[k] && reaches && target != k &&
          model.regs[k][NBK_REG_COMMAND_MASK][p]) n++;
    end else begin
      // Replies from the child's subtree
      if (i < r && child >= 0 && in_subtree(target, child)) n++;
    end
  end
  return n;
endfunction

task automatic test_modes_counters();
  /*verilator no_inline_task*/
  int counted_channels [$];
  logic [31:0] value;
  longint sent;
  longint replied;
  logic [3:0] zero_regs [$] = '{NBK_PREG_CODE_ERR, NBK_PREG_DISP_ERR, NBK_PREG_CRC_ERR,
                               NBK_PREG_FIELD_ERR, NBK_PREG_PRBS_ERR, NBK_PREG_XOFF_TIME,
                               NBK_PREG_FIFO_OVERFLOW, NBK_PREG_HOP_KILL, NBK_PREG_LOCK_LOSS,
                               NBK_PREG_ABORT};

  // Clear every chip, root first, then a few writes anywhere
  command_log.delete();
  foreach (bfs_order[i]) begin
    automatic int k = bfs_order[i];
    clear_index[k] = command_log.size();
    logged_command(k, 1, NBK_REG_ACTION, 32'h10, value, clear_sent[k], clear_replied[k]);
    model.clear_channel_counters(k);
  end
  for (int i = 0; i < 6; i++) begin
    automatic int k = $urandom_range(0, CHIPS - 1);
    logged_command(k, 1, NBK_REG_SCRATCH, $urandom, value, sent, replied);
  end

  // Every port counter of every connected port, one read at a time
  foreach (bfs_order[i]) begin
    automatic int k = bfs_order[i];
    for (int p = 0; p < 4; p++) begin
      if (!connected_ports(k)[p]) continue;
      foreach (zero_regs[j]) begin
        logged_command(k, 0, port_reg(p, zero_regs[j]), 0, value, sent, replied);
        check(value == 0, $sformatf("counters: chip %0d port %0d register %1h reads %0d, nothing was injected",
                                    k, p, zero_regs[j], value));
      end
      for (int out = 0; out < 2; out++) begin
        automatic int expected;
        logged_command(k, 0, port_reg(p, out ? NBK_PREG_PKT_OUT : NBK_PREG_PKT_IN), 0, value,
                       sent, replied);
        expected = expected_packets(k, p, out, command_log.size() - 1);
        check(value == 32'(expected),
              $sformatf("counters: chip %0d port %0d %s reads %0d, expected %0d", k, p,
                        out ? "PKT_OUT" : "PKT_IN", value, expected));
      end
      // A quiet port sends one flow-control character every 128 characters
      logged_command(k, 0, port_reg(p, NBK_PREG_KCHAR_OUT), 0, value, sent, replied);
      begin
        automatic longint low = (sent - clear_replied[k]) / (128 * NBK_CLOCKS_PER_CHAR);
        automatic longint high = (replied - clear_sent[k]) / (128 * NBK_CLOCKS_PER_CHAR) + 1;
        check(longint'(value) >= low && longint'(value) <= high,
              $sformatf("counters: chip %0d port %0d KCHAR_OUT reads %0d, expected %0d to %0d",
                        k, p, value, low, high));
      end
      logged_command(k, 0, port_reg(p, NBK_PREG_FIFO_LEVEL), 0, value, sent, replied);
      check(value[3:0] == 0,
            $sformatf("counters: chip %0d port %0d FIFO_LEVEL %08h on a quiet tile", k, p, value));
    end
  end

  // Chip counters after traffic in combined mode
  write_all(NBK_REG_LATENCY, 32'd2048);
  set_mode_all(32'(NBK_READOUT_COMBINED) | SOURCE_SELF);
  model.start_window();
  sync_tile();
  check_window("sync", 2048);
  model.start_window();
  begin
    automatic longint base = now_edge() + 1500;
    random_hits(12, base - 400, 3000);
    send_triggers('{7'd1, 7'd2, 7'd4}, '{base + 300, base + 1300, base + 2300});
    while (now_edge() < base + 3000) @(posedge clk);
  end
  check_window("counters", 2048);

  // Channels 0 to 3 and the top two of each half, or every channel of a small chip
  for (int c = 0; c < NCH; c++)
    if (NCH <= 8 || c < 4 || c % 32 >= 30) counted_channels.push_back(c);
  check_channel_counters(counted_channels, "counters");
  expect_trigger_counters("counters");
  begin
    automatic expected_reg_t list [$];
    foreach (bfs_order[i])
      list.push_back('{bfs_order[i], NBK_REG_SYNC_COUNT,
                       32'(model.syncs.size() - model.first_sync[bfs_order[i]])});
    expect_regs(list, "counters");
  end
endtask

// -------------------------------------------------------------------
// A trigger whose age at the root is exactly L, and one a tick older
// -------------------------------------------------------------------

// TRIG committed at the controller's next character boundary after `at`,
// which starts every 40 cycles from the transmitter's offset; returns the commit
task automatic trigger_with_root_age(logic [6:0] id, longint at, int age_at_root,
                                     output longint moment);
  /*verilator no_inline_task*/
  longint commit;
  logic [15:0] age;
  longint boundary;
  while (now_edge() < at || (now_edge() - 3) % NBK_CLOCKS_PER_CHAR != NBK_CLOCKS_PER_CHAR / 2)
    @(posedge clk);
  boundary = now_edge() + NBK_CLOCKS_PER_CHAR / 2;
  moment = boundary - longint'(age_at_root - model.root_delay);
  u_ctl.send_trig(id, moment, commit, age);
  check(commit == boundary,
        $sformatf("exact latency: TRIG %0d committed at %0d, the test expected %0d", id, commit,
                  boundary));
  model.note_trig(id, moment, commit, age);
endtask

task automatic test_modes_exact_latency();
  /*verilator no_inline_task*/
  int latency = 2048;
  longint base;
  longint moment;
  model.root_delay = line_cycles[LINE_CTL_DOWN] + 1;
  write_all(NBK_REG_LATENCY, 32'(latency));
  set_mode_all(32'(NBK_READOUT_COMBINED) | SOURCE_SELF);
  model.start_window();
  sync_tile();
  check_window("sync", 2048);
  model.start_window();

  // Hits near both trigger moments on every chip
  base = now_edge() + 500;
  for (int k = 0; k < CHIPS; k++)
    for (int i = 0; i < 4; i++) begin
      disc_pulse(k, (8 + i) % NCH, base + 400 + 30 * i, random_offset());
      disc_pulse(k, (16 + i) % NCH, base + 1400 + 30 * i, random_offset());
    end
  trigger_with_root_age(7'd1, base + 400 + latency, latency, moment);
  check(moment >= base + 300 && moment <= base + 500,
        $sformatf("exact latency: first moment %0d outside its hits", moment));
  trigger_with_root_age(7'd2, base + 1400 + latency, latency + 1, moment);
  check(moment >= base + 1300 && moment <= base + 1500,
        $sformatf("exact latency: second moment %0d outside its hits", moment));
  check_window("exact latency", latency);
  expect_trigger_counters("exact latency");
  check(model.trig_accepted[ROOT] == 1 && model.trig_late[ROOT] == 1,
        "exact latency: the model does not accept exactly the first trigger at the root");
endtask

// -------------------------------------------------------------------
// PRBS on every link of the tree and loopback on the controller's link,
// each ending by itself after PORT_TEST_TIME
// -------------------------------------------------------------------

// A write whose reply may wait behind a test mode is sent without the
// command server. The test takes its reply with take_written_replies once
// the mode has ended.
task automatic send_only(int k, logic [7:0] addr, logic [31:0] data);
  /*verilator no_inline_task*/
  send_owing(make_cmd(k, 1, addr, data));
endtask

task automatic take_written_replies(int limit, string what);
  /*verilator no_inline_task*/
  command_t writes [$];
  take_owed_replies(limit, what, writes);
  foreach (writes[i]) check_write_reply(writes[i], what);
endtask

task automatic read_one(int k, logic [7:0] addr, output logic [31:0] value);
  /*verilator no_inline_task*/
  command_t commands [$];
  commands.push_back(make_cmd(k, 0, addr, 0));
  run_batch(commands);
  value = commands[0].value;
endtask

task automatic test_modes_port_test();
  /*verilator no_inline_task*/
  int test_time = 30000;
  int lines [$];
  logic [31:0] value;
  foreach (bfs_order[i])
    if (bfs_order[i] != ROOT) lines.push_back(line_into(parent[bfs_order[i]], parent_port[bfs_order[i]]));
  watch_lines(lines);
  write_all(NBK_REG_PORT_TEST_TIME, 32'(test_time));

  // Child end first, so that its command still passes the parent's port
  foreach (bfs_order[i]) begin
    automatic int child = bfs_order[i];
    automatic int far = parent[child];
    automatic int far_port;
    automatic int line;
    automatic longint started;
    automatic logic [31:0] prbs;
    automatic logic [31:0] codes;
    automatic int losses;
    if (child == ROOT) continue;
    far_port = parent_port[child];
    line = line_into(far, far_port);
    started = now_edge();

    // The child's reply waits for its own PRBS to end, about 2,000 cycles
    // before the parent's port toward it leaves PRBS, and is lost there
    log_line(line);
    send_unanswered(make_cmd(child, 1, NBK_REG_PORT_MODE,
                             32'(NBK_PORT_MODE_PRBS) << (2 * up_port[child])));
    wait_cycles(2000);
    write_reg(far, NBK_REG_PORT_MODE, 32'(NBK_PORT_MODE_PRBS) << (2 * far_port));
    wait_cycles(2000);

    // Both ends send PRBS: a clean line counts nothing
    write_reg(far, NBK_REG_ACTION, 32'h10);
    wait_cycles(4000);
    read_one(far, port_reg(far_port, NBK_PREG_PRBS_ERR), prbs);
    read_one(far, port_reg(far_port, NBK_PREG_CODE_ERR), codes);
    check(prbs == 0 && codes == 0,
          $sformatf("PRBS: chip %0d port %0d counts %0d PRBS and %0d code errors on a clean line",
                    far, far_port, prbs, codes));

    // Three flips thirty characters apart, all before the child's end leaves
    // PRBS. They lose lock only if one forms a comma at a new word alignment,
    // and the line's watcher tells whether it did.
    losses = watched_lock_losses(line);
    line_flipped[line] = 0;
    line_flip_gap[line] = 300;
    line_flips[line] = 3;
    wait_cycles(3 * 1300 + 500);
    check(line_flipped[line] == 3, "PRBS: flips not applied");
    read_one(far, port_reg(far_port, NBK_PREG_PRBS_ERR), prbs);
    read_one(far, port_reg(far_port, NBK_PREG_CODE_ERR), codes);
    $display("PRBS: chip %0d port %0d after 3 flips: PRBS_ERR %0d CODE_ERR %0d", far, far_port,
             prbs, codes);
    check(prbs + codes > 0,
          $sformatf("PRBS: chip %0d port %0d counted no PRBS or code error after 3 flips", far,
                    far_port));
    read_one(far, port_reg(far_port, NBK_PREG_LOCK_LOSS), value);
    losses = watched_lock_losses(line) - losses;
    $display("PRBS: chip %0d port %0d LOCK_LOSS %0d, the watcher lost lock %0d times", far, far_port,
             value, losses);
    check(value == 32'(losses),
          $sformatf("PRBS: chip %0d port %0d LOCK_LOSS %0d, the watcher lost lock %0d times", far,
                    far_port, value, losses));

    // Back to normal by itself: the child answers again
    while (now_edge() < started + 2000 + test_time + 3000) @(posedge clk);
    expect_reply_lost_in_prbs(child, line, NBK_REG_PORT_MODE, started + 2000 + test_time, "PRBS");
    read_one(child, NBK_REG_ID_CODE, value);
    check(value == NBK_ID_CODE_VALUE,
          $sformatf("PRBS: chip %0d unreachable after the test time, ID_CODE %08h", child, value));
  end

  // Loopback on the controller's link: what the controller sends comes back
  begin
    automatic int looped = u_ctl.packets_received;
    automatic longint started = now_edge();
    send_only(ROOT, NBK_REG_PORT_MODE, 32'(NBK_PORT_MODE_LOOPBACK) << (2 * CTL_PORT));
    wait_cycles(3000);
    looped = u_ctl.packets_received;

    // The root's port returns these unread, so none is executed
    for (int i = 0; i < 4; i++) send_unanswered(make_cmd(ROOT, 0, NBK_REG_SCRATCH, 0));
    wait_cycles(4 * 400 + 1000);
    check(u_ctl.packets_received - looped == 4,
          $sformatf("loopback: %0d of 4 packets came back", u_ctl.packets_received - looped));
    while (now_edge() < started + test_time + 3000) @(posedge clk);
    take_written_replies(BATCH_BASE_CYCLES, "loopback");
  end

  // Every link in normal mode again: traffic against the model
  model.start_window();
  sync_tile();
  begin
    automatic longint base = now_edge() + 500;
    random_hits(8, base, 4000);
    while (now_edge() < base + 4500) @(posedge clk);
  end
  check_window("after the test modes", 2048);
endtask

// -------------------------------------------------------------------
// One place that starts every test of this file
// -------------------------------------------------------------------

string modes_request = "";
bit modes_finished = 0;

task automatic run_modes_test(string name);
  /*verilator no_inline_task*/
  modes_request = name;
  while (!modes_finished) @(posedge clk);
endtask

initial begin
  while (modes_request == "") @(posedge clk);
  bring_up();
  case (modes_request)
    "tile_modes_drops": test_modes_drops();
    "tile_modes_counters": test_modes_counters();
    "tile_modes_exact_latency": test_modes_exact_latency();
    "tile_modes_cross_only": test_modes_cross_only();
    "tile_modes_port_test": test_modes_port_test();
    "tile_modes_periodic": test_modes_periodic();
    default:
      test_modes_sources(modes_request == "tile_modes_stream" ? NBK_READOUT_STREAM :
                         modes_request == "tile_modes_triggered" ? NBK_READOUT_TRIGGERED :
                         NBK_READOUT_COMBINED);
  endcase
  modes_finished = 1;
end
