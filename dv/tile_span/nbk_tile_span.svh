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
// epoch B after B's, so their stamps lie above R3's first stamp. Trigger 3
// covers hits of R3 in epoch B and trigger 4 only hits of R3 in epoch C,
// more than 1,000 cycles after the last hit of epoch B. Both summaries must
// count R3. The saturated run is decidable only about 131,000 cycles after
// its first hit, so the test waits for that before it compares.
task automatic test_span_epochs();
  /*verilator no_inline_task*/
  string what = "buffer run across epochs";
  int k = SPAN_CHIP;
  longint base;
  longint commit_a;
  longint commit_b;
  longint commit_c;
  longint run_first;
  logic [6:0] seq_c;
  int drops_before;

  for (int j = 0; j < CHIPS; j++) adc_max_cycles[j] = 8;
  write_all(NBK_REG_LATENCY, 32'(SPAN_LATENCY));
  write_all(NBK_REG_POST, 32'(SPAN_POST));
  write_all(NBK_REG_HORIZON, 32'd24);
  set_mode_all(32'(NBK_READOUT_TRIGGERED) | SOURCE_SELF);
  model.buffer_checked = 1;
  root_only_guard();
  model.start_window();
  sync_tile();
  check_window("span: first sync", SPAN_LATENCY);

  // Fill and R1
  model.start_window();
  drops_before = model.buf_drops[k];
  base = now_edge() + 200;
  pulse_run(k, base, 2120, 4, 0, NCH);
  trigger_at(7'd1, base + 8400, 20);

  // Sync A and R2
  check(now_edge() < base + 8480, $sformatf("%s: the fill ended before sync A could follow it", what));
  while (now_edge() < base + 8480) @(posedge clk);
  send_sync_with(16'd0, commit_a);
  pulse_run(k, commit_a + model.sync_guard + 20, 20, 4, 0, NCH);
  trigger_at(7'd2, commit_a + model.sync_guard + 60, 20);

  // Sync B and R3 in epoch B
  while (now_edge() < commit_a + model.sync_guard + 520) @(posedge clk);
  send_sync_with(16'd0, commit_b);
  run_first = commit_b + model.sync_guard + 20;
  pulse_run(k, run_first, 100, 4, 0, NCH);
  trigger_at(7'd3, commit_b + model.sync_guard + 150, 20);

  // Sync C, whose marker is dropped, and R3 in epoch C
  while (now_edge() < commit_b + model.sync_guard + 520) @(posedge clk);
  send_sync_with(16'd0, commit_c);
  seq_c = sync_seq;
  pulse_run(k, commit_c + model.sync_guard + 100, 100, 4, 0, NCH);
  trigger_at(7'd4, commit_c + model.sync_guard + 446, 20);
  check(now_edge() < base + 16000,
        $sformatf("%s: the last trigger went out at cycle %0d, too close to the first decision", what,
                  now_edge() - base));

  // R3 is decided once its saturated last stamp is
  while (now_edge() < run_first + (2 ** NBK_RUN_SPAN_W - 1) + SPAN_LATENCY + NBK_RST_PRE +
         NBK_G_CYCLES + 2000)
    wait_cycles(10000);

  check_window(what, SPAN_LATENCY);
  check(sync_markers_seen(k, seq_c) == 0 && sync_markers_seen(1, seq_c) == 1,
        $sformatf("%s: chips 0 and 1 sent %0d and %0d sync markers of sync C, expected 0 and 1",
                  what, sync_markers_seen(k, seq_c), sync_markers_seen(1, seq_c)));
  check(model_summary_drops(k, 7'd3) > 0 && model_summary_drops(k, 7'd4) == model_summary_drops(k, 7'd3),
        $sformatf("%s: chip %0d summaries 3 and 4 count %0d and %0d drops, expected R3 in both", what,
                  k, model_summary_drops(k, 7'd3), model_summary_drops(k, 7'd4)));
  check(model.error_events[k][NBK_ERR_RUN_SATURATED] == 1,
        $sformatf("%s: the model saturated %0d runs, the test needs one", what,
                  model.error_events[k][NBK_ERR_RUN_SATURATED]));
  $display("%s: chip %0d, summaries 1 to 4 count %0d, %0d, %0d and %0d drops, the model dropped %0d records",
           what, k, model_summary_drops(k, 7'd1), model_summary_drops(k, 7'd2),
           model_summary_drops(k, 7'd3), model_summary_drops(k, 7'd4),
           model.buf_drops[k] - drops_before);
  expect_buffer_counters(k, what);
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
    default: fail($sformatf("unknown test %s", span_request));
  endcase
  span_finished = 1;
end
