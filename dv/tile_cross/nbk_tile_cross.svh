// Hit-buffer runs pending across dropped sync markers, included in the tile testbench module

localparam int CROSS_CHIP = 0;
localparam int CROSS_SPACING = 8;
localparam int CROSS_SYNC_GAP = 600;
localparam int CROSS_CONVERSION_CYCLES = 8;

// A trigger reaches the deepest chip of the tile within 1,200 cycles, so its
// age there is below L whatever the path
localparam int CROSS_LATENCY = 2048;

// Stimulus of the channel run that joins first
localparam int CROSS_WIDE_HORIZON = 3400;
localparam int CROSS_WIDE_SPACING = 110;
localparam int CROSS_PRE = 3500;
localparam int CROSS_POST = 1500;

function automatic int buffer_runs_seen(int k, output record_t last);
  int n = 0;
  foreach (model.seen[k][i])
    if (is_buffer_run(model.seen[k][i])) begin
      last = model.seen[k][i];
      n++;
    end
  return n;
endfunction

function automatic int reports_with_source(int k, int class_id, int source);
  int n = 0;
  foreach (model.seen_errors[k][i]) begin
    automatic logic [63:0] p = model.seen_errors[k][i].bits;
    if (p[NBK_ERR_CLASS_HI:NBK_ERR_CLASS_LO] == 4'(class_id) &&
        p[NBK_ERR_SOURCE_HI:NBK_ERR_SOURCE_LO] == 6'(source))
      n++;
  end
  return n;
endfunction

task automatic cross_setup(string what, int readout, int horizon, int latency);
  /*verilator no_inline_task*/
  int run_room = $urandom_range(5, 30);
  set_conversion_cycles(CROSS_CONVERSION_CYCLES);
  write_all(NBK_REG_LATENCY, 32'(latency));
  write_all(NBK_REG_HORIZON, 32'(horizon));
  write_all(NBK_REG_SAMPLES, 32'd0);
  write_chip(CROSS_CHIP, NBK_REG_RUN_ROOM, 32'(run_room));
  set_mode_all(32'(readout) | SOURCE_SELF);
  $display("%s: HORIZON %0d, RUN_ROOM %0d", what, horizon, run_room);
  model.buffer_checked = 1;
  root_only_guard();
  model.start_window();
  sync_tile();
  check_window($sformatf("%s: first sync", what), latency);
endtask

task automatic cross_hold(int k);
  /*verilator no_inline_task*/
  u_ctl.set_xoff(1);
  model.hold_from[k] = now_edge();
  wait_cycles(1000);
endtask

// The matcher passes a few records on before the held output stops it. The
// specification does not give that count, so we read it from where the
// first buffer run stands and bound it, as the lost tests do.
task automatic cross_release(string what, int k, int latency);
  /*verilator no_inline_task*/
  int reads;
  u_ctl.set_xoff(0);
  model.hold_to[k] = now_edge();
  drain();
  reads = hits_before_buffer_run(k) - (NBK_BUFFER_DEPTH - NBK_BUFFER_RESERVED) -
          (NBK_BUFFER_OUTPUT_STAGE + 2);
  $display("%s: chip %0d sent %0d records of the fill while its output was held", what, k, reads);
  check(reads >= 0 && reads <= LOST_HOLD_READS_MAX,
        $sformatf("%s: chip %0d took %0d hits before its first buffer run, %0d more than the buffer holds while nothing leaves, expected 0 to %0d",
                  what, k, hits_before_buffer_run(k), reads, LOST_HOLD_READS_MAX));
  model.hold_reads[k] = (reads < 0) ? 0 : reads;
  check_window(what, latency);
endtask

// Syncs whose markers the full buffer drops, CROSS_SYNC_GAP cycles apart.
// The first is sent at once. Returns the sequence number of the first and
// the commit of the last.
task automatic cross_dropped_syncs(logic [15:0] corrections [$], output logic [6:0] first_seq,
                                   output longint commit);
  /*verilator no_inline_task*/
  foreach (corrections[i]) begin
    if (i > 0) while (now_edge() < commit + CROSS_SYNC_GAP) @(posedge clk);
    send_sync_with(corrections[i], commit);
    if (i == 0) first_seq = sync_seq;
  end
endtask

function automatic logic [15:0] last_correction();
  return 16'($urandom_range(16'h1100, 16'h1300));
endfunction

task automatic check_dropped_markers(string what, int k, logic [6:0] first_seq, int count);
  /*verilator no_inline_task*/
  for (int i = 0; i < count; i++) begin
    automatic logic [6:0] seq = first_seq + 7'(i);
    check(sync_markers_seen(k, seq) == 0 && sync_markers_seen(1, seq) == 1,
          $sformatf("%s: chips %0d and 1 sent %0d and %0d sync markers of sync %0d, expected 0 and 1",
                    what, k, sync_markers_seen(k, seq), sync_markers_seen(1, seq), seq));
  end
endtask

// One RUN_SATURATED event from the hit buffer, as the model counts it
task automatic check_saturated_once(string what, int k);
  /*verilator no_inline_task*/
  record_t run;
  int runs = buffer_runs_seen(k, run);
  check(model.error_events[k][NBK_ERR_RUN_SATURATED] == 1 &&
        model.error_sources[k][NBK_ERR_RUN_SATURATED][BUFFER_SOURCE],
        $sformatf("%s: the model saturated %0d runs, the test needs one buffer run", what,
                  model.error_events[k][NBK_ERR_RUN_SATURATED]));
  check(error_sum(k, NBK_ERR_RUN_SATURATED) == 1 &&
        reports_with_source(k, NBK_ERR_RUN_SATURATED, BUFFER_SOURCE) == 1,
        $sformatf("%s: chip %0d reported %0d RUN_SATURATED events in %0d reports from source %0d, expected 1 in 1",
                  what, k, error_sum(k, NBK_ERR_RUN_SATURATED),
                  reports_with_source(k, NBK_ERR_RUN_SATURATED, BUFFER_SOURCE), BUFFER_SOURCE));
  if (runs > 0)
    $display("%s: chip %0d sent %0d buffer runs, the last from %06h with count %0d", what, k, runs,
             first_stamp(run), run_count(run));
endtask

// -------------------------------------------------------------------
// Overflow with the root held at XOFF
// -------------------------------------------------------------------

// Channels in turn every 8 cycles, so each channel has a hit every 64 cycles
// and at most four in its FIFO at HORIZON 256. The fifth hit's entry is
// written 12 cycles after its edge with 8-cycle conversions, so the model's
// band for a head's departure is narrowed to 4 cycles. The records meet the
// buffer like this:
//
//   record                        free   result
//   fill, 2,108 hits              4      about 2,055 taken, the rest into R1
//   sync marker of A (0x0800)     4      R1 written, then the marker
//   R2, hits in epoch A           2      dropped into a pending run
//   sync marker of B (0x1000)     2      R2 written, then the marker
//   R3, hits in epoch B           0      dropped into a pending run
//   sync markers C and on         0      dropped, R3 stays pending
//   hits of the last sync         0      join R3, the first saturates it
//
// Hits pause from each SYNC's commit until the model knows the new time
// base, so A and B are about 1,300 cycles apart. The last correction puts
// the last hits' stamps a little above R3's, so only the dropped markers can
// saturate the run. With four dropped markers the epoch bits of the last
// hits equal R3's. Returns the first cycle of the last time base that the
// model knows.
task automatic cross_overflow(string what, int dropped, output logic [6:0] first_seq,
                              output longint resume);
  /*verilator no_inline_task*/
  int k = CROSS_CHIP;
  int fill = NBK_BUFFER_DEPTH + 60;
  int guard = model.sync_guard;
  longint base;
  longint commit;
  logic [15:0] corrections [$];

  // Fill and R1
  model.start_window();
  cross_hold(k);
  base = now_edge() + 100;
  pulse_run(k, base, fill, CROSS_SPACING, 0, NCH);
  while (now_edge() < base + CROSS_SPACING * fill) @(posedge clk);

  // Syncs A and B with R2 and R3
  send_sync_with(16'h0800, commit);
  pulse_run(k, commit + guard + 20, 25, CROSS_SPACING, 0, NCH);
  while (now_edge() < commit + guard + 20 + CROSS_SPACING * 25 + 60) @(posedge clk);
  send_sync_with(16'h1000, commit);
  pulse_run(k, commit + guard + 20, 25, CROSS_SPACING, 0, NCH);
  while (now_edge() < commit + guard + 20 + CROSS_SPACING * 25 + 60) @(posedge clk);

  // Dropped sync markers
  if (dropped == 4) corrections = '{16'h3000, 16'h5000, 16'h7000};
  corrections.push_back(last_correction());
  cross_dropped_syncs(corrections, first_seq, commit);
  $display("%s: %0d dropped syncs, the last with correction %04h", what, dropped, corrections[$]);
  resume = commit + guard + 20;
endtask

// Streaming readout, the hits of the last time base in turn as before
task automatic cross_stream(string what, int dropped);
  /*verilator no_inline_task*/
  int k = CROSS_CHIP;
  int later = 1500 / CROSS_SPACING;
  longint resume;
  logic [6:0] first_seq;

  cross_setup(what, NBK_READOUT_STREAM, int'(NBK_RST_HORIZON), int'(NBK_RST_LATENCY));
  model.fifo_slack = 4;
  cross_overflow(what, dropped, first_seq, resume);
  pulse_run(k, resume, later, CROSS_SPACING, 0, NCH);
  while (now_edge() < resume + CROSS_SPACING * later + 300) @(posedge clk);
  cross_release(what, k, int'(NBK_RST_LATENCY));

  check_dropped_markers(what, k, first_seq, dropped);
  check_saturated_once(what, k);
  expect_buffer_counters(k, what);
endtask

task automatic test_cross_four_syncs();
  /*verilator no_inline_task*/
  cross_stream("buffer run across four dropped sync markers", 4);
endtask

task automatic test_cross_one_sync();
  /*verilator no_inline_task*/
  cross_stream("buffer run across one dropped sync marker", 1);
endtask

// Combined readout. After the four dropped markers the top channel takes
// six hits 20 cycles apart: four fill its FIFO, and the last two find it
// full and become a channel run of two. Its first hit is the first record
// of the last time base, so it saturates R3, and the channel run joins the
// saturated R3 with its count. The other seven channels fire in turn every
// 10 cycles from 4 cycles after the top channel's first hit, which keeps
// each below five hits in 256 cycles. Trigger 1 comes
// 200 cycles after that hit, and its window covers only hits of the last
// time base, so its summary counts R3 through the saturated span alone.
task automatic test_cross_channel_run();
  /*verilator no_inline_task*/
  string what = "channel run into a buffer run across four dropped sync markers";
  int k = CROSS_CHIP;
  int top = NCH - 1;
  int spacing = 10;
  int later = 1500 / spacing;
  int latency = CROSS_LATENCY;
  longint resume;
  longint moment;
  logic [6:0] first_seq;

  write_all(NBK_REG_PRE, 32'd300);
  write_all(NBK_REG_POST, 32'd1500);
  cross_setup(what, NBK_READOUT_COMBINED, int'(NBK_RST_HORIZON), latency);
  model.fifo_slack = 4;
  cross_overflow(what, 4, first_seq, resume);
  pulse_run(k, resume, 6, 20, top, 1);
  pulse_run(k, resume + 4, later, spacing, 0, top);
  moment = resume + 200;
  trigger_at(7'd1, moment, 20);
  while (now_edge() < resume + 4 + spacing * later + 300) @(posedge clk);
  cross_release(what, k, latency);

  check_dropped_markers(what, k, first_seq, 4);
  check_saturated_once(what, k);
  check(model.error_events[k][NBK_ERR_CHANNEL_DROP] == 2,
        $sformatf("%s: the model dropped %0d hits at channel FIFOs, the test needs the two of its channel run",
                  what, model.error_events[k][NBK_ERR_CHANNEL_DROP]));
  check(model_summary_drops(k, 7'd1) > 0,
        $sformatf("%s: chip %0d summary of trigger 1 counts %0d drops, expected R3", what, k,
                  model_summary_drops(k, 7'd1)));
  $display("%s: chip %0d summary of trigger 1 counts %0d drops", what, k,
           model_summary_drops(k, 7'd1));
  expect_buffer_counters(k, what);
endtask

// -------------------------------------------------------------------
// A channel run as the first record after the dropped sync markers
// -------------------------------------------------------------------

// For a channel run to reach the pending R3 first, its own FIFO must still
// hold four hits of R3 when the last time base starts, across the four
// loads. So HORIZON is 3,400 here, and the fill gives each channel a hit
// every 880 cycles, four within HORIZON. R3 is four hits on the top channel,
// 80 cycles apart. Two more hits on that channel after the sixth load find
// the FIFO full and open a channel run, whose first stamp is the oldest of
// the last time base. The other channels follow with three hits each, and
// trigger 1 covers R3's hits of both epochs.
//
//   record                        free   result
//   fill, 2,108 hits              4      about 2,055 taken, the rest into R1
//   sync marker of A              4      R1 written, then the marker
//   R2, one hit on channels 0-6   2      dropped into a pending run
//   sync marker of B              2      R2 written, then the marker
//   R3, four hits on channel 7    0      dropped into a pending run
//   sync markers C to F           0      dropped, R3 stays pending
//   channel run of two hits       0      joins R3 and saturates it
//   21 hits on channels 0-6       0      join R3
//
// Sync A waits 1,500 cycles after the fill, so that the fill's entries have
// left channel 7 before R3.
task automatic test_cross_channel_first();
  /*verilator no_inline_task*/
  string what = "channel run first across four dropped sync markers";
  int k = CROSS_CHIP;
  int top = NCH - 1;
  int fill = NBK_BUFFER_DEPTH + 60;
  int latency = CROSS_LATENCY;
  int guard;
  longint base;
  longint commit;
  longint r3_first;
  longint run_first;
  longint moment;
  logic [15:0] corrections [$];
  logic [6:0] first_seq;

  write_all(NBK_REG_PRE, 32'(CROSS_PRE));
  write_all(NBK_REG_POST, 32'(CROSS_POST));
  cross_setup(what, NBK_READOUT_COMBINED, CROSS_WIDE_HORIZON, latency);
  model.fifo_slack = 30;
  guard = model.sync_guard;

  // Fill and R1
  model.start_window();
  cross_hold(k);
  base = now_edge() + 100;
  $display("%s: fill from cycle %0d to %0d", what, base, base + CROSS_WIDE_SPACING * (fill - 1));
  $fflush();
  pulse_run(k, base, fill, CROSS_WIDE_SPACING, 0, NCH);
  while (now_edge() < base + CROSS_WIDE_SPACING * (fill - 1) + 1500) @(posedge clk);

  // Syncs A and B, with R2 off the top channel and R3 on it
  send_sync_with(16'h0800, commit);
  pulse_run(k, commit + guard + 20, top, CROSS_SPACING, 0, top);
  while (now_edge() < commit + guard + 20 + CROSS_SPACING * top + 100) @(posedge clk);
  send_sync_with(16'h1000, commit);
  r3_first = commit + guard + 20;
  $display("%s: syncs A and B committed, R3 from cycle %0d", what, r3_first);
  $fflush();
  pulse_run(k, r3_first, 4, 80, top, 1);
  while (now_edge() < r3_first + 3 * 80 + 100) @(posedge clk);

  // Sync markers C to F dropped
  corrections = '{16'h3000, 16'h5000, 16'h7000};
  corrections.push_back(last_correction());
  cross_dropped_syncs(corrections, first_seq, commit);

  // The channel run must open while R3's first two entries are still in the FIFO
  run_first = commit + guard + 20;
  check(run_first + 80 + CROSS_CONVERSION_CYCLES + 100 < r3_first + 80 + CROSS_WIDE_HORIZON,
        $sformatf("%s: the channel run starts %0d cycles after R3, too late for its FIFO", what,
                  run_first - r3_first));
  pulse_run(k, run_first, 2, 80, top, 1);
  pulse_run(k, run_first + 24, 3 * top, 70, 0, top);
  moment = run_first + 200;
  trigger_at(7'd1, moment, 20);
  while (now_edge() < run_first + 24 + 70 * 3 * top + 300) @(posedge clk);
  $display("%s: R3 from cycle %0d, channel run from cycle %0d, last correction %04h", what,
           r3_first, run_first, corrections[$]);
  $fflush();
  cross_release(what, k, latency);

  check_dropped_markers(what, k, first_seq, 4);
  check_saturated_once(what, k);
  check(model.error_events[k][NBK_ERR_CHANNEL_DROP] == 2,
        $sformatf("%s: the model dropped %0d hits at channel FIFOs, the test needs the two of its channel run",
                  what, model.error_events[k][NBK_ERR_CHANNEL_DROP]));
  $display("%s: chip %0d summary of trigger 1 counts %0d drops", what, k,
           model_summary_drops(k, 7'd1));
  expect_buffer_counters(k, what);
endtask

// -------------------------------------------------------------------
// One place that starts every test of this file
// -------------------------------------------------------------------

string cross_request = "";
bit cross_finished = 0;

task automatic run_cross_test(string name);
  /*verilator no_inline_task*/
  cross_request = name;
  while (!cross_finished) @(posedge clk);
endtask

initial begin
  while (cross_request == "") @(posedge clk);
  bring_up();
  case (cross_request)
    "tile_cross_four_syncs": test_cross_four_syncs();
    "tile_cross_one_sync": test_cross_one_sync();
    "tile_cross_channel_run": test_cross_channel_run();
    "tile_cross_channel_first": test_cross_channel_first();
    default: fail($sformatf("unknown test %s", cross_request));
  endcase
  cross_finished = 1;
end
