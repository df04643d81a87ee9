// Drop runs that leave the chip and saturating runs, included in the tile testbench module

localparam int OVERFLOW_CHIP = 0;
localparam int RUN_COUNT_MAX = (1 << NBK_RUN_COUNT_W) - 1;
localparam int BUFFER_SOURCE = 63;

task automatic write_chip(int k, logic [7:0] addr, logic [31:0] data);
  /*verilator no_inline_task*/
  command_t commands [$];
  commands.push_back(make_cmd(k, 1, addr, data));
  run_batch(commands);
  check(commands[0].ok && !commands[0].error,
        $sformatf("chip %0d: write %02h = %08h failed", k, addr, data));
  model.note_write(k, addr, data);
endtask

function automatic bit is_drop_run(record_t r);
  return r.kind == NBK_KIND_CTRL && r.bits[NBK_PKT_SUB_HI:NBK_PKT_SUB_LO] == NBK_SUB_DROP_RUN;
endfunction

function automatic bit is_buffer_run(record_t r);
  return is_drop_run(r) && r.bits[NBK_RUN_BUFFER];
endfunction

function automatic bit is_channel_run(record_t r);
  return is_drop_run(r) && !r.bits[NBK_RUN_BUFFER];
endfunction

function automatic logic [23:0] first_stamp(record_t r);
  if (is_drop_run(r)) return r.bits[NBK_RUN_FIRST_HI:NBK_RUN_FIRST_LO];
  return r.bits[NBK_HIT_STAMP_HI:NBK_HIT_STAMP_LO];
endfunction

function automatic int run_count(record_t r);
  return int'(r.bits[NBK_RUN_COUNT_HI:NBK_RUN_COUNT_LO]);
endfunction

function automatic int error_sum(int k, int class_id);
  int n = 0;
  foreach (model.seen_errors[k][i])
    if (model.seen_errors[k][i].bits[NBK_ERR_CLASS_HI:NBK_ERR_CLASS_LO] == 4'(class_id))
      n += int'(model.seen_errors[k][i].bits[NBK_ERR_COUNT_HI:NBK_ERR_COUNT_LO]);
  return n;
endfunction

// -------------------------------------------------------------------
// Stream check for a chip whose output was held
// -------------------------------------------------------------------

typedef struct {
  int taken;             // hits sent before the first buffer run
  int runs;
  int dropped;           // hits in buffer runs, a channel run by its count
  int records;           // hits and channel runs in buffer runs
  int saturated;
  int channel_runs_in;   // channel runs folded into a buffer run
} overflow_walk_t;

// How many records wait outside the banks while the output is held is not
// given, so the model cannot place the first drop. Every record the model
// predicts must either be seen in order or be covered by a buffer run that
// starts at it. A run covers exactly its count, where a channel run counts
// with its own count. A run at 1023 has saturated and covers every record up
// to the next one seen. BUF_DROPS counts the records covered, a channel run
// as one.
function automatic overflow_walk_t walk_held_stream(int k, string what, record_t expected [$]);
  overflow_walk_t w = '{taken: -1, runs: 0, dropped: 0, records: 0, saturated: 0,
                        channel_runs_in: 0};
  int next = 0;
  int hits = 0;
  for (int i = 0; i < model.seen[k].size(); i++) begin
    automatic record_t r = model.seen[k][i];
    check_count++;

    if (is_buffer_run(r)) begin
      automatic int count = run_count(r);
      automatic int covered = 0;
      automatic logic [23:0] first = first_stamp(r);
      automatic logic [23:0] last = first;
      w.runs++;
      if (w.taken < 0) w.taken = hits;
      if (next >= expected.size() || !(expected[next].kind != NBK_KIND_CTRL ||
                                       is_channel_run(expected[next])) ||
          first_stamp(expected[next]) != first) begin
        fail($sformatf("%s: chip %0d buffer run does not start at the next record %s: %s", what,
                       k, (next < expected.size()) ?
                       packet_str(expected[next].kind, expected[next].bits) : "(none)",
                       packet_str(r.kind, r.bits)));
        continue;
      end
      while (next < expected.size() &&
             (expected[next].kind != NBK_KIND_CTRL || is_channel_run(expected[next]))) begin
        if (count < RUN_COUNT_MAX && covered >= count) break;
        if (count == RUN_COUNT_MAX && covered >= count && i + 1 < model.seen[k].size() &&
            model.same_packet(expected[next], model.seen[k][i + 1]))
          break;
        if (is_channel_run(expected[next])) begin
          covered += run_count(expected[next]);
          w.channel_runs_in++;
        end else begin
          covered++;
        end
        last = first_stamp(expected[next]);
        w.records++;
        next++;
      end
      check(count == RUN_COUNT_MAX ? covered >= count : covered == count,
            $sformatf("%s: chip %0d buffer run of count %0d covers %0d hits: %s", what, k, count,
                      covered, packet_str(r.kind, r.bits)));
      if (count == RUN_COUNT_MAX && covered > count) w.saturated++;
      w.dropped += covered;
      $display("%s: chip %0d buffer run %0d after %0d hits, count %0d, %0d hits from %06h to %06h",
               what, k, w.runs, hits, count, covered, first, last);
      continue;
    end

    // The tile time starts at 0 after reset, so its marker may come before the first sync
    if (r.kind == NBK_KIND_CTRL && r.bits[NBK_PKT_SUB_HI:NBK_PKT_SUB_LO] == NBK_SUB_TIME_MARKER &&
        r.bits[48:39] == '0 && next == 0)
      continue;

    if (next < expected.size() && model.same_packet(expected[next], r)) begin
      if (r.kind != NBK_KIND_CTRL) hits++;
      next++;
      continue;
    end
    begin
      automatic int later = -1;
      for (int j = next + 1; j < expected.size() && later < 0; j++)
        if (model.same_packet(expected[j], r)) later = j;
      if (later < 0) begin
        fail($sformatf("%s: chip %0d unexpected, duplicated or reordered packet: %s", what, k,
                       packet_str(r.kind, r.bits)));
      end else begin
        fail($sformatf("%s: chip %0d %0d records missing before %s, the first %s", what, k,
                       later - next, packet_str(r.kind, r.bits),
                       packet_str(expected[next].kind, expected[next].bits)));
        next = later + 1;
      end
    end
  end
  for (int j = next; j < expected.size(); j++)
    fail($sformatf("%s: chip %0d missing %s", what, k,
                   packet_str(expected[j].kind, expected[j].bits)));
  return w;
endfunction

// -------------------------------------------------------------------
// Streaming readout with the output held
// -------------------------------------------------------------------

// The controller holds XOFF while channels 0 to 6 of the root chip fire in
// turn, 8 cycles apart. At HORIZON 64 each channel then keeps at most two
// entries, so its FIFO state stays decidable for the model. The buffer fills
// and later hits fold into a buffer run. Near the end of the fill channel 7
// fires six hits 12 cycles apart, and its run of two reaches the full
// buffer. After XOFF the buffer drains at one packet per 360 cycles. A short
// burst then makes a second run at RUN_ROOM 16, and with RUN_ROOM at 2047 a
// long burst makes a run that stays pending until the buffer is empty, past
// 1023 hits.
task automatic test_overflow_stream();
  /*verilator no_inline_task*/
  string what = "held streaming";
  int k = OVERFLOW_CHIP;
  int fill = 2200;
  int spacing = 8;
  longint base;
  record_t expected [$];
  record_t summaries [$];
  overflow_walk_t w;
  int channels [$] = '{0, 1, 2, 3, 4, 5, 6, 7};
  logic [31:0] buf_drops;

  adc_max_cycles[k] = 3;
  write_all(NBK_REG_HORIZON, 32'd64);
  set_mode_all(32'(NBK_READOUT_STREAM) | SOURCE_SELF);
  model.start_window();
  sync_tile();
  check_window("sync", 1024);

  model.start_window();
  u_ctl.set_xoff(1);
  wait_cycles(1000);
  base = now_edge() + 100;
  for (int i = 0; i < fill; i++) disc_pulse(k, i % 7, base + spacing * i, random_offset());
  for (int i = 0; i < 6; i++)
    disc_pulse(k, 7, base + spacing * (fill - 60) + 12 * i, random_offset());
  while (now_edge() < base + spacing * fill + 500) @(posedge clk);
  u_ctl.set_xoff(0);

  // Second run once the first is written, 12 packets after the release
  wait_cycles(8000);
  base = now_edge() + 100;
  for (int i = 0; i < 60; i++) disc_pulse(k, i % 7, base + spacing * i, random_offset());
  while (now_edge() < base + spacing * 60 + 500) @(posedge clk);

  // A run that stays pending to the end of the drain, once the second is written
  wait_cycles(6000);
  write_chip(k, NBK_REG_RUN_ROOM, 32'd2047);
  base = now_edge() + 100;
  for (int i = 0; i < 1150; i++) disc_pulse(k, i % 7, base + spacing * i, random_offset());
  while (now_edge() < base + spacing * 1150 + 500) @(posedge clk);

  drain(2000);
  wait_cycles(NBK_ERR_HOLDOFF_CYCLES + 2000);
  mark_compared();

  model.predict(k, expected, summaries);
  w = walk_held_stream(k, what, expected);
  for (int j = 0; j < CHIPS; j++) if (j != k) void'(model.compare(j, what));
  $display("%s: chip %0d sent %0d hits before its first buffer run, %0d runs over %0d hits, %0d saturated, %0d channel runs folded in",
           what, k, w.taken, w.runs, w.dropped, w.saturated, w.channel_runs_in);
  check(w.taken >= NBK_BUFFER_DEPTH - NBK_BUFFER_RESERVED,
        $sformatf("%s: chip %0d dropped after %0d hits, the banks alone take %0d", what, k,
                  w.taken, NBK_BUFFER_DEPTH - NBK_BUFFER_RESERVED));
  check(w.runs >= 3 && w.saturated == 1 && w.channel_runs_in >= 1,
        $sformatf("%s: the stimulus made %0d buffer runs, %0d saturated, %0d with a channel run",
                  what, w.runs, w.saturated, w.channel_runs_in));

  // BUF_DROPS and the reports count the records the runs cover, a channel run as one
  model.count_error(k, NBK_ERR_BUFFER_DROP, 0, w.records);
  if (w.saturated > 0) model.count_error(k, NBK_ERR_RUN_SATURATED, BUFFER_SOURCE, w.saturated);
  for (int j = 0; j < CHIPS; j++) model.check_error_reports(j, what);
  read_reg(k, NBK_REG_BUF_DROPS, buf_drops);
  check(buf_drops == 32'(w.records),
        $sformatf("%s: chip %0d BUF_DROPS %0d, its buffer runs cover %0d records", what, k,
                  buf_drops, w.records));
  check(error_sum(k, NBK_ERR_BUFFER_DROP) == w.records,
        $sformatf("%s: chip %0d BUFFER_DROP reports count %0d, its buffer runs cover %0d records",
                  what, k, error_sum(k, NBK_ERR_BUFFER_DROP), w.records));
  check_channel_counters(channels, what);
endtask

// -------------------------------------------------------------------
// Combined readout with nothing decidable
// -------------------------------------------------------------------

// L 8192 and PRE 4096 keep every record undecided for 12,544 ticks, and
// channels 0 to 6 of the root chip fire in turn every 5 cycles, so the buffer
// is full after about 10,250 cycles and the hits after it fold into one
// buffer run. HORIZON 64 with a FIFO head taken within 30 cycles of release
// leaves at most two entries in a channel firing every 35 cycles. Channel 7
// fires six hits 12 cycles apart once the buffer is full, and its run of two
// joins the buffer run. The first trigger's window lies in the taken hits.
// The second window starts after the buffer run's first stamp and before
// its last, so the run is counted only if its last stamp is right.
task automatic test_overflow_combined();
  /*verilator no_inline_task*/
  string what = "combined, full buffer";
  int k = OVERFLOW_CHIP;
  int fill = 2300;
  int spacing = 5;
  int latency = 8192;
  int pre = 4096;
  longint base;
  int channels [$] = '{0, 1, 2, 3, 4, 5, 6, 7};
  longint drops_before;

  adc_max_cycles[k] = 3;
  write_all(NBK_REG_LATENCY, 32'(latency));
  write_all(NBK_REG_PRE, 32'(pre));
  write_all(NBK_REG_HORIZON, 32'd64);
  set_mode_all(32'(NBK_READOUT_COMBINED) | SOURCE_SELF);
  model.buffer_checked = 1;
  model.fifo_slack = 30;
  model.start_window();
  sync_tile();
  check_window("sync", latency + pre);

  model.start_window();
  drops_before = model.buf_drops[k];
  base = now_edge() + 500;
  for (int i = 0; i < fill; i++) disc_pulse(k, i % 7, base + spacing * i, random_offset());
  for (int i = 0; i < 6; i++) disc_pulse(k, 7, base + spacing * 2120 + 12 * i, random_offset());
  trigger_at(7'd1, base + 4100, 20);
  trigger_at(7'd2, base + spacing * fill - 500 + pre, 20);
  while (now_edge() < base + spacing * fill + 1000) @(posedge clk);
  check_window(what, latency + pre);
  check(model.buf_drops[k] > drops_before,
        $sformatf("%s: the model dropped no hit, the burst did not fill the buffer", what));
  $display("%s: chip %0d sent %0d hits, the model dropped %0d", what, k, hits_in_stream(k),
           model.buf_drops[k] - drops_before);
  expect_buffer_counters(k, what);
  check_channel_counters(channels, what);
endtask

// -------------------------------------------------------------------
// A channel run past 1023 hits
// -------------------------------------------------------------------

// With HORIZON 16384 the first four hits of channel 3 stay in its FIFO for
// the whole burst of 1,100 hits 12 cycles apart, so 1,096 hits fold into one
// channel run, which stops at 1023 and raises one RUN_SATURATED event.
// Channel 5 drops a run of three beside it that stays exact.
task automatic test_overflow_saturate();
  /*verilator no_inline_task*/
  string what = "saturated channel run";
  int k = OVERFLOW_CHIP;
  int burst = 1100;
  longint base;
  int channels [$] = '{3, 5};

  adc_max_cycles[k] = 3;
  set_mode_all(32'(NBK_READOUT_STREAM) | SOURCE_SELF);
  model.start_window();
  sync_tile();
  check_window("sync", 1024);

  // Raised after the sync, whose marker would otherwise wait HORIZON behind the old epoch
  write_all(NBK_REG_HORIZON, 32'd16384);

  model.start_window();
  base = now_edge() + 500;
  for (int i = 0; i < burst; i++) disc_pulse(k, 3, base + 12 * i, random_offset());
  for (int i = 0; i < 7; i++) disc_pulse(k, 5, base + 6 + 100 * i, random_offset());
  while (now_edge() < base + 12 * burst + 16384 + 2000) @(posedge clk);
  check_window(what, 1024);
  check(model.error_events[k][NBK_ERR_RUN_SATURATED] == 1 && model.ch_drops[k][3] > RUN_COUNT_MAX,
        $sformatf("%s: the model counts %0d saturated runs and %0d drops on channel 3", what,
                  model.error_events[k][NBK_ERR_RUN_SATURATED], model.ch_drops[k][3]));
  check_channel_counters(channels, what);
endtask

// -------------------------------------------------------------------
// One place that starts every test of this file
// -------------------------------------------------------------------

string overflow_request = "";
bit overflow_finished = 0;

task automatic run_overflow_test(string name);
  /*verilator no_inline_task*/
  overflow_request = name;
  while (!overflow_finished) @(posedge clk);
endtask

initial begin
  while (overflow_request == "") @(posedge clk);
  bring_up();
  case (overflow_request)
    "tile_overflow_stream": test_overflow_stream();
    "tile_overflow_combined": test_overflow_combined();
    "tile_overflow_saturate": test_overflow_saturate();
    default: fail($sformatf("unknown test %s", overflow_request));
  endcase
  overflow_finished = 1;
end
