// Sync markers dropped by a full hit buffer, and the summaries after them, included in the tile testbench module

localparam int LOST_CHIP = 0;
localparam int LOST_LATENCY = 651;
localparam int LOST_OTHER_LATENCY = 2048;
localparam int LOST_LONG_LATENCY = 16383;
localparam int LOST_SPACING = 9;

// A summary is due once the decided time passes T + POST, that is at
// T + POST + L + PRE + G. It then waits behind the trigger's own hits on the
// root's upstream link (six packets and itself, 2,520 cycles), the summaries
// of the three other chips, an error report, the link and the controller's
// receiver. 6,000 cycles cover all of these.
localparam int LOST_MARGIN_CYCLES = 6000;

// The matcher's output queue (four packets), the builder's event lane and a
// packet the router has chosen come to six records sent while the output is held
localparam int LOST_HOLD_READS_MAX = 8;

function automatic longint summary_arrival(int k, logic [6:0] id);
  foreach (model.seen[k][i]) begin
    automatic logic [63:0] p = model.seen[k][i].bits;
    if (model.seen[k][i].kind == NBK_KIND_CTRL && p[NBK_PKT_SUB_HI:NBK_PKT_SUB_LO] == NBK_SUB_SUMMARY &&
        p[NBK_SUM_ID_HI:NBK_SUM_ID_LO] == id)
      return model.seen[k][i].when;
  end
  return -1;
endfunction

function automatic int tagged_by(int k, logic [6:0] id, longint bound);
  int n = 0;
  foreach (model.seen[k][i])
    if (model.seen[k][i].kind == NBK_KIND_TAG &&
        model.seen[k][i].bits[NBK_HIT_TRIG_HI:NBK_HIT_TRIG_LO] == id[2:0] &&
        model.seen[k][i].when <= bound)
      n++;
  return n;
endfunction

function automatic int hits_before_buffer_run(int k);
  int n = 0;
  foreach (model.seen[k][i]) begin
    if (is_buffer_run(model.seen[k][i])) return n;
    if (model.seen[k][i].kind != NBK_KIND_CTRL) n++;
  end
  return -1;
endfunction

// Six hits on channels 0 to 5 and a trigger 10 cycles after the first,
// whose window holds all of them at every PRE and POST the tests use
task automatic lost_hits_and_trigger(int k, logic [6:0] id, longint first, output longint moment);
  /*verilator no_inline_task*/
  pulse_run(k, first, 6, 8, 0, 6);
  moment = first + 10;
  trigger_at(id, moment, 20);
endtask

// The trigger's hits leave tagged and its summary leaves by the bound
task automatic expect_on_time(int k, logic [6:0] id, longint moment, int hits, string what);
  /*verilator no_inline_task*/
  longint due = moment + longint'(model.regs[k][NBK_REG_POST][15:0]) +
                longint'(model.regs[k][NBK_REG_LATENCY][13:0]) +
                longint'(model.regs[k][NBK_REG_PRE][12:0]) + NBK_G_CYCLES;
  longint bound = due + LOST_MARGIN_CYCLES;
  longint arrival;
  while (now_edge() < bound) @(posedge clk);
  arrival = summary_arrival(k, id);
  check(tagged_by(k, id, bound) == hits,
        $sformatf("%s: chip %0d sent %0d hits tagged %0d by cycle %0d, %0d cycles past T + POST + L + PRE + G, expected %0d",
                  what, k, tagged_by(k, id, bound), id[2:0], bound, LOST_MARGIN_CYCLES, hits));
  check(arrival >= 0,
        $sformatf("%s: chip %0d summary of trigger %0d not seen by cycle %0d, %0d cycles after it was due",
                  what, k, id, bound, LOST_MARGIN_CYCLES));
  if (arrival >= 0)
    $display("%s: chip %0d summary of trigger %0d arrived %0d cycles after it was due", what, k, id,
             arrival - due);
endtask

// -------------------------------------------------------------------
// Summaries after a sync marker dropped behind a pending run
// -------------------------------------------------------------------

// Combined readout on the root with L 651, the controller holding XOFF. The
// channels fire in turn every 9 cycles, so each has a hit every 72 cycles and
// no channel FIFO holds more than four. Records become decidable about 1,000
// cycles after their stamp, and the matcher sends a few before the held
// output stops it, so the fill point moves by that count. The specification
// does not give it, so we read it from the first buffer run and bound it.
// Hits stop from each SYNC's commit until the model knows the new time base.
//
//   record                        free   result
//   fill, 2,200 hits              4      about 2,055 taken, the rest into R1
//   sync marker of A              4      R1 written, then the marker
//   R2, hits in epoch A           2      dropped into a pending run
//   sync marker of B              2      R2 written, then the marker
//   R3, hits in epoch B           0      dropped into a pending run
//   sync marker of C              0      dropped, its place is after R3
//   R3, hits in epoch C           0      join R3 and saturate its span
//   trigger 1                            window over hits of R3 in epoch C
//   XON
//   six hits, trigger 2           0      join R3
//
// The six hits come 200 cycles after XON rather than later, because at
// RUN_ROOM 5 the run may be written five packet times after XON. The drain
// then sends about 2,060 packets. Once the model's bound on it has passed
// (400 cycles a packet), summaries 1 and 2, whose windows count R3, must have
// left. Sync D follows, and a third trigger in epoch D must retire on time.
task automatic test_lost_summaries();
  /*verilator no_inline_task*/
  string what = "summaries after a dropped sync marker";
  int k = LOST_CHIP;
  int pre = $urandom_range(18, 100);
  int post = $urandom_range(50, 300);
  int run_room = $urandom_range(5, 30);
  int guard;
  int reads;
  longint base;
  longint xoff_at;
  longint xon_at;
  longint commit_a;
  longint commit_b;
  longint commit_c;
  longint commit_d;
  longint moment;
  longint released;
  longint arrival;
  logic [6:0] seq_c;

  for (int j = 0; j < CHIPS; j++) adc_max_cycles[j] = 8;
  write_all(NBK_REG_LATENCY, 32'(LOST_OTHER_LATENCY));
  write_chip(k, NBK_REG_LATENCY, 32'(LOST_LATENCY));
  write_all(NBK_REG_PRE, 32'(pre));
  write_all(NBK_REG_POST, 32'(post));
  write_all(NBK_REG_HORIZON, 32'd256);
  write_all(NBK_REG_SAMPLES, 32'd0);
  write_chip(k, NBK_REG_RUN_ROOM, 32'(run_room));
  set_mode_all(32'(NBK_READOUT_COMBINED) | SOURCE_SELF);
  $display("%s: PRE %0d, POST %0d, RUN_ROOM %0d", what, pre, post, run_room);
  model.buffer_checked = 1;
  model.fifo_slack = 30;
  model.root_delay = line_cycles[LINE_CTL_DOWN] + 1;
  root_only_guard();
  guard = model.sync_guard;
  model.start_window();
  sync_tile();
  check_window("lost summaries: first sync", LOST_OTHER_LATENCY + pre);

  // Fill and R1 with the output held
  model.start_window();
  xoff_at = now_edge();
  u_ctl.set_xoff(1);
  model.hold_from[k] = xoff_at;
  wait_cycles(1000);
  base = now_edge() + 100;
  pulse_run(k, base, 2200, LOST_SPACING, 0, NCH);
  while (now_edge() < base + LOST_SPACING * 2200) @(posedge clk);

  // Syncs A, B and C, with R2 and R3 between them
  send_sync_with(16'd0, commit_a);
  pulse_run(k, commit_a + guard + 20, 40, LOST_SPACING, 0, NCH);
  while (now_edge() < commit_a + guard + 20 + LOST_SPACING * 40 + 60) @(posedge clk);
  send_sync_with(16'd0, commit_b);
  pulse_run(k, commit_b + guard + 20, 40, LOST_SPACING, 0, NCH);
  while (now_edge() < commit_b + guard + 20 + LOST_SPACING * 40 + 60) @(posedge clk);
  send_sync_with(16'd0, commit_c);
  seq_c = sync_seq;
  pulse_run(k, commit_c + guard + 20, 60, LOST_SPACING, 0, NCH);

  // Trigger 1 about 600 cycles after C's load, with an age of 100 + PRE
  moment = commit_c + 830 - longint'(100 + pre);
  trigger_at(7'd1, moment, 100 + pre);

  // XON, then six hits into R3 and trigger 2 over them
  while (now_edge() < commit_c + guard + 20 + LOST_SPACING * 60 + 300) @(posedge clk);
  xon_at = now_edge();
  u_ctl.set_xoff(0);
  model.hold_to[k] = xon_at;
  lost_hits_and_trigger(k, 7'd2, xon_at + 200, moment);

  // Drain: the banks hold at most 2,064 records at XON
  released = xon_at + 400 * (NBK_BUFFER_DEPTH + 16) + 10000;
  while (now_edge() < released) wait_cycles(10000);
  begin
    automatic longint last = -1;
    foreach (model.seen[k][i]) last = model.seen[k][i].when;
    $display("%s: chip %0d sent %0d packets since the fill, the last %0d cycles after XON", what, k,
             model.seen[k].size(), last - xon_at);
  end
  for (int id = 1; id <= 2; id++) begin
    arrival = summary_arrival(k, 7'(id));
    check(arrival >= 0,
          $sformatf("%s: chip %0d summary of trigger %0d not seen %0d cycles after XON, before sync D",
                    what, k, id, released - xon_at));
    if (arrival >= 0)
      $display("%s: chip %0d summary of trigger %0d arrived %0d cycles after XON", what, k, id,
               arrival - xon_at);
  end

  // Sync D, whose marker leaves, and trigger 3 in epoch D
  send_sync_with(16'd0, commit_d);
  lost_hits_and_trigger(k, 7'd3, commit_d + 1500, moment);
  expect_on_time(k, 7'd3, moment, 6, what);

  reads = hits_before_buffer_run(k) - (NBK_BUFFER_DEPTH - NBK_BUFFER_RESERVED) -
          (NBK_BUFFER_OUTPUT_STAGE + 2);
  $display("%s: chip %0d sent %0d records of the fill while its output was held", what, k, reads);
  check(reads >= 0 && reads <= LOST_HOLD_READS_MAX,
        $sformatf("%s: chip %0d took %0d hits before its first buffer run, %0d more than the buffer holds while nothing leaves, expected 0 to %0d",
                  what, k, hits_before_buffer_run(k), reads, LOST_HOLD_READS_MAX));
  model.hold_reads[k] = (reads < 0) ? 0 : reads;

  check_window(what, LOST_OTHER_LATENCY + pre);
  check(sync_markers_seen(k, seq_c) == 0 && sync_markers_seen(1, seq_c) == 1,
        $sformatf("%s: chips 0 and 1 sent %0d and %0d sync markers of sync C, expected 0 and 1",
                  what, sync_markers_seen(k, seq_c), sync_markers_seen(1, seq_c)));
  check(model_summary_drops(k, 7'd1) > 0 && model_summary_drops(k, 7'd2) == model_summary_drops(k, 7'd1),
        $sformatf("%s: chip %0d summaries 1 and 2 count %0d and %0d drops, expected R3 in both", what,
                  k, model_summary_drops(k, 7'd1), model_summary_drops(k, 7'd2)));
  expect_buffer_counters(k, what);
endtask

// -------------------------------------------------------------------
// A sync marker dropped with no run pending
// -------------------------------------------------------------------

// Triggered readout with L 16383, so nothing is decidable for 16,703 cycles
// after a stamp, and exactly as many hits as the buffer holds then. SYNC_BASE
// is M - 60,000 from the first sync on. A has correction 65,000 and lands in
// the block of M, B has correction 0 and lands back below it, so both loads
// give a time marker. C follows B with no hit in between and stays in B's
// block. The records meet the buffer like this:
//
//   record                        free   result
//   hits 0 to 2,048               4      taken (2,044 in the banks, five outside)
//   sync marker of A              4      taken
//   time marker of A's load       3      taken
//   sync marker of B              2      taken
//   time marker of B's load       1      taken, the last record written
//   sync marker of C              0      dropped, its place is after B's time marker
//
// C's correction puts the time on M about 2,000 cycles after the buffer has
// drained, and that marker leaves as usual. A trigger in epoch C with six
// hits follows and must retire on time.
task automatic lost_setup(int k, logic [31:0] sync_base);
  /*verilator no_inline_task*/
  for (int j = 0; j < CHIPS; j++) adc_max_cycles[j] = 8;
  write_all(NBK_REG_LATENCY, 32'(LOST_LONG_LATENCY));
  write_all(NBK_REG_POST, 32'd300);
  write_all(NBK_REG_HORIZON, 32'd24);
  set_mode_all(32'(NBK_READOUT_TRIGGERED) | SOURCE_SELF);
  model.buffer_checked = 1;
  root_only_guard();
  write_sync_base(sync_base);
  model.start_window();
  sync_tile();
  check_window("lost: first sync", LOST_LONG_LATENCY);
endtask

// Correction that puts chip k's time on `t` at cycle `at` for a SYNC committed
// at `commit`, with SYNC_BASE `sync_base`
function automatic logic [15:0] correction_for(logic [31:0] t, logic [31:0] sync_base, longint at,
                                               longint commit);
  return 16'(t - sync_base - 32'(at - commit));
endfunction

task automatic test_lost_marker_pair();
  /*verilator no_inline_task*/
  string what = "sync marker dropped after a marker";
  int k = LOST_CHIP;
  logic [31:0] multiple = {8'($urandom_range(2, 250)), 24'h0};
  logic [31:0] sync_base = multiple - 32'd60000;
  longint base;
  longint commit_a;
  longint commit_b;
  longint commit_c;
  longint target;
  longint crossing;
  longint moment;
  logic [6:0] seq_c;
  int drops_before;

  lost_setup(k, sync_base);
  model.start_window();
  drops_before = model.buf_drops[k];
  base = now_edge() + 200;
  check(cycle_of(multiple) > base + 12000,
        $sformatf("%s: the first epoch reaches M at cycle %0d, before sync A", what, cycle_of(multiple)));
  pulse_run(k, base, NBK_BUFFER_DEPTH - NBK_BUFFER_RESERVED + NBK_BUFFER_OUTPUT_STAGE + 2, 4, 0, NCH);

  // A and B with a time marker each, C right after B
  while (now_edge() < base + 4 * NBK_BUFFER_DEPTH + 300) @(posedge clk);
  send_sync_with(16'd65000, commit_a);
  while (now_edge() < commit_a + 1500) @(posedge clk);
  send_sync_with(16'd0, commit_b);
  target = commit_b + 1500;
  while (now_edge() < target) @(posedge clk);
  send_sync_with(correction_for(multiple, sync_base, base + 27000, target), commit_c);
  seq_c = sync_seq;
  wait_cycles(model.sync_guard);
  crossing = cycle_of(multiple);
  check(crossing >= base + 27000 && crossing < base + 27500,
        $sformatf("%s: epoch C reaches M at cycle %0d, expected %0d to %0d", what, crossing,
                  base + 27000, base + 27500));

  // Trigger 1 in epoch C, past M
  while (now_edge() < crossing + 2000) @(posedge clk);
  lost_hits_and_trigger(k, 7'd1, now_edge() + 100, moment);
  expect_on_time(k, 7'd1, moment, 6, what);

  check_window(what, LOST_LONG_LATENCY);
  check(sync_markers_seen(k, seq_c) == 0 && sync_markers_seen(1, seq_c) == 1,
        $sformatf("%s: chips 0 and 1 sent %0d and %0d sync markers of sync C, expected 0 and 1",
                  what, sync_markers_seen(k, seq_c), sync_markers_seen(1, seq_c)));
  check(model.buf_drops[k] - drops_before == 1 && time_markers_seen(k, multiple[31:24]) == 2 &&
        time_markers_seen(k, multiple[31:24] - 8'd1) == 1,
        $sformatf("%s: the model dropped %0d records, chip %0d sent %0d and %0d time markers of blocks M and M - 1, the test needs 1, 2 and 1",
                  what, model.buf_drops[k] - drops_before, k, time_markers_seen(k, multiple[31:24]),
                  time_markers_seen(k, multiple[31:24] - 8'd1)));
  expect_buffer_counters(k, what);
endtask

// -------------------------------------------------------------------
// A discarded run that held the place of a dropped sync marker
// -------------------------------------------------------------------

// As above, with SYNC_BASE M - 65,000. Hit 0 comes 3,000 cycles before
// hits 1 to 2,048, so once it is decided one entry is free for 3,000
// cycles. C's correction puts the time on M in that gap.
//
//   record                        free   result
//   hit 0, hits 1 to 2,048        4      taken
//   R1                            4      dropped into a pending run
//   sync marker of A              4      R1 written, then the marker
//   R2, hits in epoch A           2      dropped into a pending run
//   sync marker of B              2      R2 written, then the marker
//   R3, hits in epoch B           0      dropped into a pending run
//   sync marker of C              0      dropped, its place is after R3
//   (hit 0 decided)               1
//   time marker of M in epoch C   1      taken, R3 discarded, C's place goes with the marker
//
// The matcher takes hit 0 exactly when it becomes decidable, so the model
// allows it only 200 cycles. A trigger in epoch C after the drain must retire
// on time.
task automatic test_lost_discard();
  /*verilator no_inline_task*/
  string what = "sync marker dropped, run discarded";
  int k = LOST_CHIP;
  logic [31:0] multiple = {8'($urandom_range(2, 250)), 24'h0};
  logic [31:0] sync_base = multiple - 32'd65000;
  int guard;
  longint base;
  longint commit_a;
  longint commit_b;
  longint commit_c;
  longint target;
  longint crossing;
  longint decided;
  longint moment;
  logic [6:0] seq_c;
  int drops_before;

  lost_setup(k, sync_base);
  model.buffer_slack = 200;
  guard = model.sync_guard;
  model.start_window();
  drops_before = model.buf_drops[k];
  base = now_edge() + 200;
  check(cycle_of(multiple) > base + 15000,
        $sformatf("%s: the first epoch reaches M at cycle %0d, before sync A", what, cycle_of(multiple)));
  pulse_run(k, base, 1, 4, 0, NCH);
  pulse_run(k, base + 3000, NBK_BUFFER_DEPTH + 40, 4, 0, NCH);

  // A, B and C with R2 and R3 between them
  while (now_edge() < base + 3000 + 4 * (NBK_BUFFER_DEPTH + 40) + 80) @(posedge clk);
  send_sync_with(16'd0, commit_a);
  pulse_run(k, commit_a + guard + 20, 40, 4, 0, NCH);
  while (now_edge() < commit_a + guard + 300) @(posedge clk);
  send_sync_with(16'd0, commit_b);
  pulse_run(k, commit_b + guard + 20, 40, 4, 0, NCH);
  target = commit_b + guard + 300;
  while (now_edge() < target) @(posedge clk);
  decided = base + LOST_LONG_LATENCY + NBK_RST_PRE + NBK_G_CYCLES + 1;
  send_sync_with(correction_for(multiple, sync_base, decided + 1500, target), commit_c);
  seq_c = sync_seq;
  check(commit_c + guard + 24 + 200 < decided,
        $sformatf("%s: sync C committed at cycle %0d, too close to the first decision at %0d", what,
                  commit_c, decided));
  wait_cycles(guard);
  crossing = cycle_of(multiple);
  check(crossing >= decided + 1500 && crossing < decided + 2000,
        $sformatf("%s: epoch C reaches M at cycle %0d, expected %0d to %0d", what, crossing,
                  decided + 1500, decided + 2000));

  // Trigger 1 in epoch C after the drain
  while (now_edge() < base + 3000 + 4 * NBK_BUFFER_DEPTH + LOST_LONG_LATENCY + 2000) @(posedge clk);
  lost_hits_and_trigger(k, 7'd1, now_edge() + 100, moment);
  expect_on_time(k, 7'd1, moment, 6, what);

  check_window(what, LOST_LONG_LATENCY);
  check(sync_markers_seen(k, seq_c) == 0 && sync_markers_seen(1, seq_c) == 1,
        $sformatf("%s: chips 0 and 1 sent %0d and %0d sync markers of sync C, expected 0 and 1",
                  what, sync_markers_seen(k, seq_c), sync_markers_seen(1, seq_c)));
  check(model.error_events[k][NBK_ERR_RUN_SATURATED] == 1 && time_markers_seen(k, multiple[31:24]) == 1,
        $sformatf("%s: the model discarded %0d runs and chip %0d sent %0d time markers of M, the test needs 1 and 1",
                  what, model.error_events[k][NBK_ERR_RUN_SATURATED], k,
                  time_markers_seen(k, multiple[31:24])));
  $display("%s: chip %0d, M %08h, the model dropped %0d records", what, k, multiple,
           model.buf_drops[k] - drops_before);
  expect_buffer_counters(k, what);
endtask

// -------------------------------------------------------------------
// One place that starts every test of this file
// -------------------------------------------------------------------

string lost_request = "";
bit lost_finished = 0;

task automatic run_lost_test(string name);
  /*verilator no_inline_task*/
  lost_request = name;
  while (!lost_finished) @(posedge clk);
endtask

initial begin
  while (lost_request == "") @(posedge clk);
  bring_up();
  case (lost_request)
    "tile_lost_summaries": test_lost_summaries();
    "tile_lost_marker_pair": test_lost_marker_pair();
    "tile_lost_discard": test_lost_discard();
    default: fail($sformatf("unknown test %s", lost_request));
  endcase
  lost_finished = 1;
end
