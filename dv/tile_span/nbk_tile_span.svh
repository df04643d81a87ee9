// Hit-buffer runs that take records of a later epoch, included in the tile testbench module

localparam int SPAN_CHIP = 0;
localparam int SPAN_LATENCY = 16383;
localparam int SPAN_POST = 300;

function automatic int sync_markers_seen(int k, logic [6:0] seq);
  int n = 0;
  foreach (model.seen[k][i]) begin
    automatic logic [63:0] p = model.seen[k][i].bits;
    if (model.seen[k][i].kind == NBK_KIND_CTRL &&
        p[NBK_PKT_SUB_HI:NBK_PKT_SUB_LO] == NBK_SUB_SYNC_MARKER &&
        p[NBK_SMK_SEQ_HI:NBK_SMK_SEQ_LO] == seq)
      n++;
  end
  return n;
endfunction

// -------------------------------------------------------------------
// A run that goes on past a dropped sync marker
// -------------------------------------------------------------------

// The root's buffer fills in triggered readout while nothing is decidable,
// as in the marker test of a full buffer, and three syncs with correction 0
// follow. Each load starts the time again from SYNC_BASE, so the time jumps
// back by the cycles between the commits and stays in its 2^24 block, which
// gives no time marker. The records then meet the buffer like this:
//
//   record                        free   result
//   R1, hits after the fill       4      dropped into a pending run
//   sync marker of A              4      R1 written, then the marker
//   R2, hits in epoch A           2      dropped into a pending run
//   sync marker of B              2      R2 written, then the marker
//   R3, hits in epoch B           0      dropped into a pending run
//   sync marker of C              0      dropped, counted, R3 stays pending
//   R3, hits in epoch C           0      join R3 and saturate its span
//
// The hits of epoch C start 80 cycles later after C's commit than those of
// epoch B after B's, so their stamps lie above R3's first stamp. The
// saturated run is decidable only about 131,000 cycles after its first hit,
// so a test waits for that before it compares.
task automatic span_setup(int post);
  /*verilator no_inline_task*/
  for (int j = 0; j < CHIPS; j++) adc_max_cycles[j] = 8;
  write_all(NBK_REG_LATENCY, 32'(SPAN_LATENCY));
  write_all(NBK_REG_POST, 32'(post));
  write_all(NBK_REG_HORIZON, 32'd24);
  set_mode_all(32'(NBK_READOUT_TRIGGERED) | SOURCE_SELF);
  model.buffer_checked = 1;
  root_only_guard();
  model.start_window();
  sync_tile();
  check_window("span: first sync", SPAN_LATENCY);
endtask

// Fill, R1, sync A, R2 and sync B, with triggers 1 and 2 over R1 and R2
task automatic span_fill(string what, output longint base, output longint commit_b);
  /*verilator no_inline_task*/
  longint commit_a;
  model.start_window();
  base = now_edge() + 200;
  pulse_run(SPAN_CHIP, base, 2120, 4, 0, NCH);
  trigger_at(7'd1, base + 8400, 20);

  check(now_edge() < base + 8480, $sformatf("%s: the fill ended before sync A could follow it", what));
  while (now_edge() < base + 8480) @(posedge clk);
  send_sync_with(16'd0, commit_a);
  pulse_run(SPAN_CHIP, commit_a + model.sync_guard + 20, 20, 4, 0, NCH);
  trigger_at(7'd2, commit_a + model.sync_guard + 60, 20);

  while (now_edge() < commit_a + model.sync_guard + 520) @(posedge clk);
  send_sync_with(16'd0, commit_b);
endtask

// R3 is decided once its saturated last stamp is
task automatic span_wait(string what, longint base, longint run_first);
  /*verilator no_inline_task*/
  check(now_edge() < base + 16000,
        $sformatf("%s: the last trigger went out at cycle %0d, too close to the first decision", what,
                  now_edge() - base));
  while (now_edge() < run_first + (2 ** NBK_RUN_SPAN_W - 1) + SPAN_LATENCY + NBK_RST_PRE +
         NBK_G_CYCLES + 2000)
    wait_cycles(10000);
endtask

task automatic span_check(string what, logic [6:0] seq_c, int drops_before);
  /*verilator no_inline_task*/
  int k = SPAN_CHIP;
  check_window(what, SPAN_LATENCY);
  check(sync_markers_seen(k, seq_c) == 0 && sync_markers_seen(1, seq_c) == 1,
        $sformatf("%s: chips 0 and 1 sent %0d and %0d sync markers of sync C, expected 0 and 1",
                  what, sync_markers_seen(k, seq_c), sync_markers_seen(1, seq_c)));
  check(model.error_events[k][NBK_ERR_RUN_SATURATED] == 1,
        $sformatf("%s: the model saturated %0d runs, the test needs one", what,
                  model.error_events[k][NBK_ERR_RUN_SATURATED]));
  $display("%s: chip %0d, summaries 1 to 4 count %0d, %0d, %0d and %0d drops, the model dropped %0d records",
           what, k, model_summary_drops(k, 7'd1), model_summary_drops(k, 7'd2),
           model_summary_drops(k, 7'd3), model_summary_drops(k, 7'd4),
           model.buf_drops[k] - drops_before);
  expect_buffer_counters(k, what);
endtask

// Trigger 3 covers hits of R3 in epoch B and trigger 4, which comes in epoch
// C, only hits of R3 in epoch C, more than 1,000 cycles after the last hit of
// epoch B. Both summaries must count R3.
task automatic test_span_epochs();
  /*verilator no_inline_task*/
  string what = "buffer run across epochs";
  int k = SPAN_CHIP;
  longint base;
  longint commit_b;
  longint commit_c;
  longint run_first;
  logic [6:0] seq_c;
  int drops_before;

  span_setup(SPAN_POST);
  drops_before = model.buf_drops[k];
  span_fill(what, base, commit_b);

  // R3 in epoch B
  run_first = commit_b + model.sync_guard + 20;
  pulse_run(k, run_first, 100, 4, 0, NCH);
  trigger_at(7'd3, commit_b + model.sync_guard + 150, 20);

  // Sync C, whose marker is dropped, and R3 in epoch C
  while (now_edge() < commit_b + model.sync_guard + 520) @(posedge clk);
  send_sync_with(16'd0, commit_c);
  seq_c = sync_seq;
  pulse_run(k, commit_c + model.sync_guard + 100, 100, 4, 0, NCH);
  trigger_at(7'd4, commit_c + model.sync_guard + 446, 20);

  span_wait(what, base, run_first);
  span_check(what, seq_c, drops_before);
  check(model_summary_drops(k, 7'd3) > 0 && model_summary_drops(k, 7'd4) == model_summary_drops(k, 7'd3),
        $sformatf("%s: chip %0d summaries 3 and 4 count %0d and %0d drops, expected R3 in both", what,
                  k, model_summary_drops(k, 7'd3), model_summary_drops(k, 7'd4)));
endtask

// As above, with POST at 2,000 and every trigger in the table before sync C.
// Trigger 4 starts 120 cycles after the last hit of R3 in epoch B and its
// window reaches past sync C over every hit of R3 in epoch C. Trigger 2 also
// covers R3, and trigger 1 covers R1 and R2.
task automatic test_span_window();
  /*verilator no_inline_task*/
  string what = "buffer run across epochs, window from epoch B";
  int k = SPAN_CHIP;
  longint base;
  longint commit_b;
  longint commit_c;
  longint run_first;
  logic [6:0] seq_c;
  int drops_before;

  span_setup(2000);
  drops_before = model.buf_drops[k];
  span_fill(what, base, commit_b);

  // R3 in epoch B
  run_first = commit_b + model.sync_guard + 20;
  pulse_run(k, run_first, 100, 4, 0, NCH);
  trigger_at(7'd3, commit_b + model.sync_guard + 150, 20);
  trigger_at(7'd4, commit_b + model.sync_guard + 600, 20);

  // Sync C, whose marker is dropped, and R3 in epoch C
  while (now_edge() < commit_b + model.sync_guard + 1100) @(posedge clk);
  send_sync_with(16'd0, commit_c);
  seq_c = sync_seq;
  pulse_run(k, commit_c + model.sync_guard + 100, 100, 4, 0, NCH);

  span_wait(what, base, run_first);
  span_check(what, seq_c, drops_before);
  check(model_summary_drops(k, 7'd3) > 0 && model_summary_drops(k, 7'd4) == model_summary_drops(k, 7'd3) &&
        model_summary_drops(k, 7'd2) > model_summary_drops(k, 7'd3),
        $sformatf("%s: chip %0d summaries 2 to 4 count %0d, %0d and %0d drops, expected R2 and R3, R3, R3",
                  what, k, model_summary_drops(k, 7'd2), model_summary_drops(k, 7'd3),
                  model_summary_drops(k, 7'd4)));
endtask

// Triggers of both tests above, with POST at 2,000: trigger 4 from epoch B,
// whose window starts after the hits of R3 in epoch B, and trigger 5 from
// epoch C over hits of R3 in epoch C. A fourth sync D follows once R3 is
// decided, so its marker passes the matcher after the place of the dropped
// marker of C, and every summary must still count R3.
task automatic test_span_resync();
  /*verilator no_inline_task*/
  string what = "buffer run across epochs, then sync D";
  int k = SPAN_CHIP;
  longint base;
  longint commit_b;
  longint commit_c;
  longint commit_d;
  longint run_first;
  logic [6:0] seq_c;
  int drops_before;
  int run_drops;

  span_setup(2000);
  drops_before = model.buf_drops[k];
  span_fill(what, base, commit_b);

  // R3 in epoch B
  run_first = commit_b + model.sync_guard + 20;
  pulse_run(k, run_first, 100, 4, 0, NCH);
  trigger_at(7'd3, commit_b + model.sync_guard + 150, 20);
  trigger_at(7'd4, commit_b + model.sync_guard + 600, 20);

  // Sync C, whose marker is dropped, and R3 in epoch C
  while (now_edge() < commit_b + model.sync_guard + 1100) @(posedge clk);
  send_sync_with(16'd0, commit_c);
  seq_c = sync_seq;
  pulse_run(k, commit_c + model.sync_guard + 100, 100, 4, 0, NCH);
  trigger_at(7'd5, commit_c + model.sync_guard + 446, 20);
  span_wait(what, base, run_first);

  // Sync D after R3 is decided
  send_sync_with(16'd0, commit_d);
  wait_cycles(model.sync_guard);
  span_check(what, seq_c, drops_before);
  run_drops = model_summary_drops(k, 7'd3);
  check(run_drops > 0 && model_summary_drops(k, 7'd4) == run_drops &&
        model_summary_drops(k, 7'd5) == run_drops,
        $sformatf("%s: chip %0d summaries 3 to 5 count %0d, %0d and %0d drops, expected R3 in each",
                  what, k, run_drops, model_summary_drops(k, 7'd4), model_summary_drops(k, 7'd5)));
endtask

// -------------------------------------------------------------------
// One place that starts every test of this file
// -------------------------------------------------------------------

string span_request = "";
bit span_finished = 0;

task automatic run_span_test(string name);
  /*verilator no_inline_task*/
  span_request = name;
  while (!span_finished) @(posedge clk);
endtask

initial begin
  while (span_request == "") @(posedge clk);
  bring_up();
  case (span_request)
    "tile_span_epochs": test_span_epochs();
    "tile_span_window": test_span_window();
    "tile_span_resync": test_span_resync();
    default: fail($sformatf("unknown test %s", span_request));
  endcase
  span_finished = 1;
end
