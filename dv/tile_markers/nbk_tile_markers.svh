// Markers at a full hit buffer, stale drop runs and the count from reset, included in the tile testbench module

localparam int MARKERS_CHIP = 0;
localparam int MARKERS_LATENCY = 16383;
localparam int MARKERS_POST = 300;

// Only the root is hit, so the model trusts a new time base as soon as the root has loaded it
task automatic root_only_guard();
  /*verilator no_inline_task*/
  model.sync_guard = 500 + 480 * (depth[MARKERS_CHIP] + 1);
endtask

task automatic pulse_run(int k, longint first, int count, int step, int channel_first,
                         int channels);
  /*verilator no_inline_task*/
  for (int i = 0; i < count; i++)
    disc_pulse(k, channel_first + i % channels, first + longint'(step * i), random_offset());
endtask

task automatic send_sync_with(logic [15:0] correction, output longint commit);
  /*verilator no_inline_task*/
  sync_seq++;
  u_ctl.send_sync(correction, sync_seq, commit);
  model.note_sync(commit, correction, sync_seq);
endtask

function automatic int model_summary_drops(int k, logic [6:0] id);
  foreach (model.seen[k][i]) begin
    automatic logic [63:0] p = model.seen[k][i].bits;
    if (model.seen[k][i].kind == NBK_KIND_CTRL && p[NBK_PKT_SUB_HI:NBK_PKT_SUB_LO] == NBK_SUB_SUMMARY &&
        p[NBK_SUM_ID_HI:NBK_SUM_ID_LO] == id)
      return int'(p[NBK_SUM_DROPS_HI:NBK_SUM_DROPS_LO]);
  end
  return -1;
endfunction

function automatic int time_markers_seen(int k, logic [7:0] high);
  int n = 0;
  foreach (model.seen[k][i])
    if (model.is_time_marker(model.seen[k][i]) &&
        model.seen[k][i].bits[NBK_TMK_HIGH_HI:NBK_TMK_HIGH_LO] == high)
      n++;
  return n;
endfunction

// -------------------------------------------------------------------
// Markers next to a pending buffer run
// -------------------------------------------------------------------

// The root's buffer fills in triggered readout while nothing is decidable.
// Every channel takes a hit every 32 cycles, one hit every 4 cycles in all,
// so no channel FIFO holds more than one hit and the merge passes hits in
// stamp order. Hits 0 to 2,048 are taken and the banks then have four
// entries free. Later records meet the buffer like this:
//
//   record                        free   result
//   R1, hits after the fill       4      dropped into a pending run
//   sync marker of A              4      R1 written, then the marker
//   time marker of A's load       2      taken
//   R2, hits in epoch A           1      dropped into a pending run
//   sync marker of B              1      taken, R2 discarded (RUN_SATURATED)
//   time marker of B's load       0      dropped, counted
//   R3, hits in epoch B           0      dropped into a pending run
//   time marker of M in epoch B   0      dropped, counted, R3 stays pending
//   R3, hits after M              0      join R3
//
// SYNC_BASE is M - 3500 for both syncs. A has correction 20,000 and lands
// in the block of M, B has correction 0 and lands back below M, so each
// load moves the time into another block, and B's time crosses M about 3,500
// cycles after B's commit. One trigger window overlaps each run, and only
// dropped hits, so the summaries carry the run counts and no hit is sent.
// The last hit comes about 14,000 cycles after the first, before the first
// record becomes decidable at L + PRE + G + 1 = 16,704.
task automatic test_markers_full();
  /*verilator no_inline_task*/
  string what = "markers at a full buffer";
  int k = MARKERS_CHIP;
  logic [31:0] multiple = {8'($urandom_range(2, 250)), 24'h0};
  longint base;
  longint commit_a;
  longint commit_b;
  longint crossing;
  int drops_before;

  for (int j = 0; j < CHIPS; j++) adc_max_cycles[j] = 8;
  write_all(NBK_REG_LATENCY, 32'(MARKERS_LATENCY));
  write_all(NBK_REG_POST, 32'(MARKERS_POST));
  write_all(NBK_REG_HORIZON, 32'd24);
  set_mode_all(32'(NBK_READOUT_TRIGGERED) | SOURCE_SELF);
  model.buffer_checked = 1;
  root_only_guard();
  model.start_window();
  sync_tile();
  check_window("markers: first sync", MARKERS_LATENCY);

  // Fill, with SYNC_BASE written meanwhile
  model.start_window();
  drops_before = model.buf_drops[k];
  base = now_edge() + 200;
  pulse_run(k, base, 2120, 4, 0, NCH);
  write_sync_base(multiple - 32'd3500);
  trigger_at(7'd1, base + 8400, 20);

  // Sync A, then R2
  check(now_edge() < base + 8480, $sformatf("%s: the fill ended before sync A could follow it", what));
  while (now_edge() < base + 8480) @(posedge clk);
  send_sync_with(16'd20000, commit_a);
  pulse_run(k, commit_a + model.sync_guard + 20, 100, 4, 0, NCH);
  trigger_at(7'd2, commit_a + model.sync_guard + 220, 20);

  // Sync B, then R3 on both sides of M
  while (now_edge() < commit_a + model.sync_guard + 520) @(posedge clk);
  send_sync_with(16'd0, commit_b);
  while (now_edge() < commit_b + model.sync_guard) @(posedge clk);
  crossing = cycle_of(multiple);
  check(crossing > now_edge() + 2000 && crossing < base + 15000,
        $sformatf("%s: M at cycle %0d, sync B committed at %0d, the fill began at %0d", what,
                  crossing, commit_b, base));
  pulse_run(k, now_edge() + 20, (int'(crossing - now_edge()) - 120) / 4, 4, 0, NCH);
  pulse_run(k, crossing + 100, 80, 4, 0, NCH);
  trigger_at(7'd3, crossing + 200, 20);
  check(now_edge() < base + 16000,
        $sformatf("%s: the last trigger went out at cycle %0d, too close to the first decision", what,
                  now_edge() - base));
  while (now_edge() < crossing + 1000) @(posedge clk);

  check_window(what, MARKERS_LATENCY);
  // A's load and M give markers of one high byte, B's load one below
  check(time_markers_seen(k, multiple[31:24]) == 1 && time_markers_seen(k, multiple[31:24] - 8'd1) == 0,
        $sformatf("%s: chip %0d sent %0d and %0d time markers of blocks M and M - 1, expected 1 and 0",
                  what, k, time_markers_seen(k, multiple[31:24]),
                  time_markers_seen(k, multiple[31:24] - 8'd1)));
  check(time_markers_seen(1, multiple[31:24]) == 2 && time_markers_seen(1, multiple[31:24] - 8'd1) == 1,
        $sformatf("%s: chip 1 sent %0d and %0d time markers of blocks M and M - 1, expected 2 and 1",
                  what, time_markers_seen(1, multiple[31:24]),
                  time_markers_seen(1, multiple[31:24] - 8'd1)));
  check(model_summary_drops(k, 7'd1) > 0 && model_summary_drops(k, 7'd2) == 0 &&
        model_summary_drops(k, 7'd3) > 0,
        $sformatf("%s: chip %0d summaries count %0d, %0d and %0d drops, expected R1, none and R3", what,
                  k, model_summary_drops(k, 7'd1), model_summary_drops(k, 7'd2),
                  model_summary_drops(k, 7'd3)));
  check(model.error_events[k][NBK_ERR_RUN_SATURATED] == 1,
        $sformatf("%s: the model discarded %0d runs, the test needs one", what,
                  model.error_events[k][NBK_ERR_RUN_SATURATED]));
  $display("%s: chip %0d, M %08h, the model dropped %0d records", what, k, multiple,
           model.buf_drops[k] - drops_before);
  expect_buffer_counters(k, what);
endtask

// -------------------------------------------------------------------
// A channel drop run across four syncs
// -------------------------------------------------------------------

// Like the stale-epoch test of the hit buffer, on eight channels. Channels 1
// to 7 take one hit every 70 cycles, and channel 0 takes six hits 16 cycles
// apart, of which the last two make a drop run. Conversions take at most 3
// cycles, so channel 0 is idle again for each of them. The trigger window covers
// the run and the hits around it. At the fourth sync none of them is decided
// yet, and the summary must still count every hit and the run's drops.
task automatic stale_run_phase(int readout, ref logic [6:0] next_id);
  /*verilator no_inline_task*/
  string what = "stale drop run, combined";
  int k = MARKERS_CHIP;
  longint base;
  longint commit;

  if (readout == NBK_READOUT_TRIGGERED) what = "stale drop run, triggered";
  set_mode_all(32'(readout) | SOURCE_SELF);
  model.start_window();
  base = now_edge() + 1000;
  pulse_run(k, base, 28, 10, 1, NCH - 1);
  pulse_run(k, base + 100, 6, 16, 0, 1);
  trigger_at(next_id, base + 200, 20);
  next_id++;
  while (now_edge() < base + 600) @(posedge clk);

  for (int s = 0; s < 4; s++) begin
    send_sync_with(16'h0, commit);
    if (s == 0 || s == 3) begin
      pulse_run(k, commit + model.sync_guard + 20, 14, 10, 1, NCH - 1);
      trigger_at(next_id, commit + model.sync_guard + 120, 20);
      next_id++;
    end
    while (now_edge() < commit + 1500) @(posedge clk);
  end
  check(commit < base + BUFFER_LATENCY,
        $sformatf("%s: the fourth sync came at cycle %0d of the phase, after the run was decidable",
                  what, commit - base));
  while (now_edge() < commit + 2000) @(posedge clk);
  check_window(what, BUFFER_LATENCY);
  check(model.ch_drops[k][0] > 0,
        $sformatf("%s: the model counts no drops on channel 0", what));
  expect_buffer_counters(k, what);
  // CH_SELECT is 0 from reset
  expect_reg(k, NBK_REG_CH_DROPS, 32'(model.ch_drops[k][0]));
endtask

task automatic test_markers_stale();
  /*verilator no_inline_task*/
  logic [6:0] next_id = 7'd1;
  for (int j = 0; j < CHIPS; j++) adc_max_cycles[j] = 3;
  write_all(NBK_REG_LATENCY, 32'(BUFFER_LATENCY));
  write_all(NBK_REG_POST, 32'(BUFFER_POST));
  set_mode_all(32'(NBK_READOUT_TRIGGERED) | SOURCE_SELF);
  model.buffer_checked = 1;
  root_only_guard();
  model.start_window();
  sync_tile();
  check_window("stale drop run: first sync", BUFFER_LATENCY);
  stale_run_phase(NBK_READOUT_TRIGGERED, next_id);
  stale_run_phase(NBK_READOUT_COMBINED, next_id);
endtask

// -------------------------------------------------------------------
// The count from reset reaching 2^24
// -------------------------------------------------------------------

// Our own reset, with rst_n rising at a falling edge, so the first cycle out
// of reset and with it every tile time before a sync is known. No sync is
// sent, and the tile time reaches 2^24 about 16.8 million cycles later.
task automatic test_markers_reset();
  /*verilator no_inline_task*/
  string what = "count from reset";
  longint release_edge;
  longint at;

  build_tree();
  list_links();
  foreach (link_a[i]) set_line_pair(i, $urandom_range(0, 12), random_phase());
  for (int k = 0; k < CHIPS; k++) begin
    chip_rst_n[k] = 1'b1;
    model.depth[k] = depth[k];
  end
  model.sync_guard = 500 + 480 * (depth_max() + 1);
  rst_n = 1'b0;
  wait_cycles(20);
  @(negedge clk);
  rst_n = 1'b1;
  release_edge = now_edge() + 2;
  for (int k = 0; k < CHIPS; k++) model.note_release(k, release_edge);
  u_ctl.send_flow_state();
  wait_cycles(1000);
  bootstrap();
  probe_all();
  check_time_registers("count from reset, after the bootstrap");

  at = release_edge + 64'h100_0000;
  while (now_edge() < at - 5000) begin
    automatic longint left = at - 5000 - now_edge();
    wait_cycles(int'((left > 100000) ? 100000 : left));
  end
  model.start_window();
  pulses_at(at - 300, '{1});
  pulses_at(at - 1, '{2, 5});
  pulses_at(at, '{3, 6});
  pulses_at(at + 1, '{4, 7});
  pulses_at(at + 300, '{0});
  while (now_edge() < at + 1000) @(posedge clk);
  check_window(what, int'(model.regs[ROOT][NBK_REG_LATENCY]));
  check_marker_position(what, 32'h0100_0000);
  check_time_registers("count from reset, after 2^24");
endtask

// -------------------------------------------------------------------
// One place that starts every test of this file
// -------------------------------------------------------------------

string markers_request = "";
bit markers_finished = 0;

task automatic run_markers_test(string name);
  /*verilator no_inline_task*/
  markers_request = name;
  while (!markers_finished) @(posedge clk);
endtask

initial begin
  while (markers_request == "") @(posedge clk);
  case (markers_request)
    "tile_markers_full": begin
      bring_up();
      test_markers_full();
    end
    "tile_markers_stale": begin
      bring_up();
      test_markers_stale();
    end
    "tile_markers_reset": test_markers_reset();
    default: fail($sformatf("unknown test %s", markers_request));
  endcase
  markers_finished = 1;
end
