// Four or more pending syncs while the full hit buffer drops sync markers, included in the tile testbench module

localparam int STALE_CHIP = 0;
localparam int STALE_LATENCY = 16383;
localparam int STALE_POST = 300;
localparam int STALE_FIRST_DECISION = STALE_LATENCY + NBK_RST_PRE + NBK_G_CYCLES + 1;

// Packets that may go out of the root ahead of a summary besides the hits it
// counts: one on the line, the summaries of the root's two children in the
// same round of the arbiter and one more for the pipeline
localparam int STALE_PACKETS_AHEAD = 4;

// Arrival at the controller of chip k's summary of trigger `id`, -1 if none came
function automatic longint stale_summary_arrival(int k, logic [6:0] id, output int hits,
                                                 output int drops);
  hits = -1;
  drops = -1;
  foreach (model.seen[k][i]) begin
    automatic logic [63:0] p = model.seen[k][i].bits;
    if (model.seen[k][i].kind == NBK_KIND_CTRL &&
        p[NBK_PKT_SUB_HI:NBK_PKT_SUB_LO] == NBK_SUB_SUMMARY && p[NBK_SUM_ID_HI:NBK_SUM_ID_LO] == id) begin
      hits = int'(p[NBK_SUM_HITS_HI:NBK_SUM_HITS_LO]);
      drops = int'(p[NBK_SUM_DROPS_HI:NBK_SUM_DROPS_LO]);
      return model.seen[k][i].when;
    end
  end
  return -1;
endfunction

function automatic int stale_tagged_hits(int k, logic [6:0] id);
  int n = 0;
  foreach (model.seen[k][i])
    if (model.seen[k][i].kind == NBK_KIND_TAG &&
        model.seen[k][i].bits[NBK_HIT_TRIG_HI:NBK_HIT_TRIG_LO] == id[2:0])
      n++;
  return n;
endfunction

// -------------------------------------------------------------------
// Syncs while the root's buffer is full
// -------------------------------------------------------------------

// As in the span tests, with the root's upstream port also held at XOFF, so
// that its matcher reads nothing while the syncs come in:
//
//   record                        free   result
//   R1, hits after the fill       4      dropped into a pending run
//   sync marker of A              4      R1 written, then the marker
//   R2, hits in epoch A           2      dropped into a pending run
//   sync marker of B              2      R2 written, then the marker
//   R3, hits in epoch B           0      dropped into a pending run
//   sync markers of C and later   0      dropped, all at the place after R3
//
// The fourth sync D comes while the fill and R1 are undecided, so they
// become stale, and with six syncs E and F do the same to R2 and R3. We lift
// the XOFF before the first record of the fill is decidable.
task automatic stale_setup(int conversion_cycles);
  /*verilator no_inline_task*/
  for (int j = 0; j < CHIPS; j++) adc_max_cycles[j] = conversion_cycles;
  write_all(NBK_REG_LATENCY, 32'(STALE_LATENCY));
  write_all(NBK_REG_POST, 32'(STALE_POST));
  write_all(NBK_REG_HORIZON, 32'd24);
  set_mode_all(32'(NBK_READOUT_TRIGGERED) | SOURCE_SELF);
  model.buffer_checked = 1;
  root_only_guard();
  model.start_window();
  sync_tile();
  check_window("stale: first sync", STALE_LATENCY);
endtask

// Triggers 1, 12 and 13 lie over R1, R2 and R3, and trigger 14 over no hit
// in epoch D. IDs 2 to 11 are missed, and their summaries fill the root's
// output queue while the port is held. We need that because a matcher with
// room in its queue may go on deciding records that send nothing, and the
// entries they free would take the markers of D and later. Returns
// the sequence number of sync C.
task automatic stale_overflow(string what, int syncs, output logic [6:0] seq_c);
  /*verilator no_inline_task*/
  int k = STALE_CHIP;
  longint base;
  longint commit;
  int drops_before = model.buf_drops[k];
  int stale_before = model.stale_records[k];

  model.start_window();
  hold_root(1);
  base = now_edge() + 200;
  pulse_run(k, base, 2120, 4, 0, NCH);
  trigger_at(7'd1, base + 8400, 20);

  // Syncs A and B with their runs
  check(now_edge() < base + 8480, $sformatf("%s: the fill ended before sync A could follow it", what));
  while (now_edge() < base + 8480) @(posedge clk);
  send_sync_with(16'd0, commit);
  pulse_run(k, commit + model.sync_guard + 20, 20, 4, 0, NCH);
  trigger_at(7'd12, commit + model.sync_guard + 60, 20);
  while (now_edge() < commit + model.sync_guard + 520) @(posedge clk);
  send_sync_with(16'd0, commit);
  pulse_run(k, commit + model.sync_guard + 20, 100, 4, 0, NCH);
  trigger_at(7'd13, commit + model.sync_guard + 150, 20);
  while (now_edge() < commit + model.sync_guard + 520) @(posedge clk);

  // Syncs C and later, all dropped
  for (int s = 2; s < syncs; s++) begin
    send_sync_with(16'd0, commit);
    if (s == 2) seq_c = sync_seq;
    if (s == 3) trigger_at(7'd14, commit + model.sync_guard + 60, 20);
    while (now_edge() < commit + model.sync_guard + 120) @(posedge clk);
  end
  check(now_edge() < base + STALE_FIRST_DECISION - 300,
        $sformatf("%s: the last sync was loaded at cycle %0d of the fill, too close to its first decision",
                  what, now_edge() - base));
  hold_root(0);

  check_window(what, STALE_LATENCY);
  check(sync_markers_seen(k, seq_c) == 0 && sync_markers_seen(1, seq_c) == 1,
        $sformatf("%s: chips 0 and 1 sent %0d and %0d sync markers of sync C, expected 0 and 1", what,
                  sync_markers_seen(k, seq_c), sync_markers_seen(1, seq_c)));
  $display("%s: chip %0d, summaries 1, 12, 13 and 14 count %0d, %0d, %0d and %0d drops, the model dropped %0d records and made %0d stale",
           what, k, model_summary_drops(k, 7'd1), model_summary_drops(k, 7'd12),
           model_summary_drops(k, 7'd13), model_summary_drops(k, 7'd14),
           model.buf_drops[k] - drops_before, model.stale_records[k] - stale_before);
  expect_buffer_counters(k, what);
endtask

// Six hits of the current epoch around trigger `id`. The hits must leave
// tagged and the summary with their count, after T + POST + L + PRE + G and
// within the packet times of the hits and STALE_PACKETS_AHEAD more.
task automatic stale_later_trigger(string what, logic [6:0] id);
  /*verilator no_inline_task*/
  int k = STALE_CHIP;
  int count = 6;
  int stale_before = model.stale_records[k];
  longint moment;
  longint retire;
  longint arrival;
  longint bound;
  int hits;
  int drops;

  model.start_window();
  moment = now_edge() + 300;
  for (int i = 0; i < count; i++) disc_pulse(k, i, moment - 40 + 16 * i, random_offset());
  trigger_at(id, moment, 20);
  check_window(what, STALE_LATENCY);

  retire = moment + STALE_POST + STALE_LATENCY + NBK_RST_PRE + NBK_G_CYCLES;
  bound = longint'((count + STALE_PACKETS_AHEAD) * NBK_CLOCKS_PER_PACKET);
  arrival = stale_summary_arrival(k, id, hits, drops);
  check(stale_tagged_hits(k, id) == count && model.stale_records[k] == stale_before,
        $sformatf("%s: chip %0d sent %0d hits tagged with trigger %0d, expected %0d, and the model made %0d stale",
                  what, k, stale_tagged_hits(k, id), id, count, model.stale_records[k] - stale_before));
  check(arrival >= 0 && hits == count && drops == 0,
        $sformatf("%s: chip %0d summary of trigger %0d %s", what, k, id,
                  (arrival < 0) ? "never came" : $sformatf("counts %0d hits and %0d drops, expected %0d and 0",
                                                           hits, drops, count)));
  if (arrival >= 0)
    check(arrival > retire && arrival <= retire + bound,
          $sformatf("%s: chip %0d summary of trigger %0d came %0d cycles after T + POST + L + PRE + G, expected 1 to %0d",
                    what, k, id, arrival - retire, bound));
  $display("%s: chip %0d summary of trigger %0d came %0d cycles after T + POST + L + PRE + G", what, k,
           id, arrival - retire);
  expect_buffer_counters(k, what);
endtask

// Syncs A to F in the overflow, so the markers of C to F are dropped at one
// place and the matcher counts them there
task automatic test_stale_six_syncs();
  /*verilator no_inline_task*/
  logic [6:0] seq_c;
  stale_setup(8);
  stale_overflow("six syncs in one overflow", 6, seq_c);
  stale_later_trigger("six syncs in one overflow, then a trigger", 7'd15);
endtask

// Syncs A to D in the overflow, D the fourth, with the markers of C and D
// dropped at one place
task automatic test_stale_fourth_sync();
  /*verilator no_inline_task*/
  logic [6:0] seq_c;
  stale_setup(8);
  stale_overflow("four syncs in one overflow", 4, seq_c);
  stale_later_trigger("four syncs in one overflow, then a trigger", 7'd15);
endtask

// -------------------------------------------------------------------
// Two places kept at once
// -------------------------------------------------------------------

// The fill comes one hit every 2 cycles, so conversions must end within 3
// cycles, and the model lets a releasable FIFO head wait at most 30 cycles,
// as in the combined overflow test, so that every channel FIFO state stays
// decidable. The fill's first two hits come 8,000 cycles ahead of the rest, so when
// they become decidable the banks free exactly two entries and then none
// until well after the last sync. SYNC_BASE is M - STALE_BELOW_M, and the
// corrections of S0 and S2 put the tile time across M where a time marker is
// needed. Three syncs follow the fill:
//
//   record                        free   result
//   R1, hits after the fill       4      dropped into a pending run
//   time marker of M in epoch 0   4      R1 written, then the marker
//   R2, hits after M              2      dropped into a pending run
//   sync marker of S1             2      R2 written, then the marker
//   time marker of S1's load      0      dropped, S1 goes back below M
//   R3, hits in epoch S1          0      dropped into a pending run
//   sync marker of S2             0      dropped, its place after R3
//   two early hits decided        2      R3 still pending (RUN_ROOM 16)
//   time marker of M in epoch S2  2      R3 written, then the marker
//   R4, hits after M              0      dropped into a pending run
//   sync marker of S3             0      dropped, its place after R4
//
// S3 keeps the time in M's block. M crosses epoch S2 only after the model
// has let the two early hits go, by buffer_slack cycles past their decision.
// Triggers 1 and 2 lie over R3 and R4, and trigger 3 over no hit in epoch S3.
localparam int STALE_BELOW_M = 20000;
localparam int STALE_LEAD = 8000;

task automatic test_stale_two_places();
  /*verilator no_inline_task*/
  string what = "two places in one drain";
  int k = STALE_CHIP;
  logic [31:0] multiple = {8'($urandom_range(2, 250)), 24'h0};
  int guard;
  longint commit0;
  longint commit1;
  longint commit2;
  longint commit3;
  longint base;
  longint cross0;
  longint cross2;
  longint wanted;
  logic [15:0] correction;
  logic [6:0] seq1;
  logic [6:0] seq2;
  logic [6:0] seq3;
  int drops_before;

  stale_setup(3);
  model.fifo_slack = 30;
  guard = model.sync_guard;
  write_sync_base(multiple - 32'(STALE_BELOW_M));
  model.start_window();
  drops_before = model.buf_drops[k];

  // S0 and the fill, M crossed 100 cycles after the last hit
  cross0 = longint'(guard + 200 + STALE_LEAD + 2 * 2085 + 100);
  send_sync_with(16'(STALE_BELOW_M - int'(cross0)), commit0);
  base = commit0 + guard + 200;
  cross0 += commit0;
  pulse_run(k, base, 2, 2, 0, NCH);
  pulse_run(k, base + STALE_LEAD, 2085, 2, 0, NCH);

  // R2 after M, then S1 back below M and R3
  while (now_edge() < cross0 + 20) @(posedge clk);
  pulse_run(k, cross0 + 20, 20, 4, 0, NCH);
  while (now_edge() < cross0 + 200) @(posedge clk);
  send_sync_with(16'd0, commit1);
  seq1 = sync_seq;
  pulse_run(k, commit1 + guard + 20, 100, 4, 0, NCH);
  trigger_at(7'd1, commit1 + guard + 150, 20);

  // S2, whose epoch crosses M once the early hits are gone
  while (now_edge() < commit1 + guard + 520) @(posedge clk);
  wanted = base + STALE_FIRST_DECISION + model.buffer_slack + 400;
  correction = 16'(STALE_BELOW_M - int'(wanted - now_edge()));
  send_sync_with(correction, commit2);
  seq2 = sync_seq;
  cross2 = commit2 + STALE_BELOW_M - longint'(correction);
  check(commit2 + guard + 200 < base + STALE_FIRST_DECISION,
        $sformatf("%s: S2 committed at cycle %0d of the fill, too close to the early hits' decision", what,
                  commit2 - base));

  // R4 after M, then S3 in M's block
  while (now_edge() < cross2 + 20) @(posedge clk);
  pulse_run(k, cross2 + 20, 15, 4, 0, NCH);
  trigger_at(7'd2, cross2 + 50, 20);
  while (now_edge() < cross2 + 200) @(posedge clk);
  send_sync_with(16'(STALE_BELOW_M), commit3);
  seq3 = sync_seq;
  check(commit3 + guard + 200 < base + STALE_LEAD + STALE_FIRST_DECISION,
        $sformatf("%s: S3 committed at cycle %0d of the fill, too close to the decision of the rest", what,
                  commit3 - base));
  trigger_at(7'd3, commit3 + guard + 60, 20);

  check_window(what, STALE_LATENCY);
  check(sync_markers_seen(k, seq1) == 1 && sync_markers_seen(k, seq2) == 0 &&
        sync_markers_seen(k, seq3) == 0 && sync_markers_seen(1, seq2) == 1 &&
        sync_markers_seen(1, seq3) == 1,
        $sformatf("%s: chip %0d sent %0d, %0d and %0d sync markers of S1 to S3, expected 1, 0 and 0", what, k,
                  sync_markers_seen(k, seq1), sync_markers_seen(k, seq2), sync_markers_seen(k, seq3)));
  check(time_markers_seen(k, multiple[31:24]) == 2 && time_markers_seen(k, multiple[31:24] - 8'd1) == 1,
        $sformatf("%s: chip %0d sent %0d and %0d time markers of blocks M and M - 1, expected 2 and 1", what,
                  k, time_markers_seen(k, multiple[31:24]), time_markers_seen(k, multiple[31:24] - 8'd1)));
  check(model_summary_drops(k, 7'd1) > 0 && model_summary_drops(k, 7'd2) > 0 &&
        model_summary_drops(k, 7'd3) == 0 && model.stale_records[k] == 0,
        $sformatf("%s: chip %0d summaries 1 to 3 count %0d, %0d and %0d drops and the model made %0d stale, expected R3, R4, none and none",
                  what, k, model_summary_drops(k, 7'd1), model_summary_drops(k, 7'd2),
                  model_summary_drops(k, 7'd3), model.stale_records[k]));
  $display("%s: chip %0d, M %08h, M crossed at cycles %0d and %0d of the fill, the model dropped %0d records",
           what, k, multiple, cross0 - base, cross2 - base, model.buf_drops[k] - drops_before);
  expect_buffer_counters(k, what);
  stale_later_trigger("two places in one drain, then a trigger", 7'd4);
endtask

// -------------------------------------------------------------------
// One place that starts every test of this file
// -------------------------------------------------------------------

string stale_request = "";
bit stale_finished = 0;

task automatic run_stale_test(string name);
  /*verilator no_inline_task*/
  stale_request = name;
  while (!stale_finished) @(posedge clk);
endtask

initial begin
  while (stale_request == "") @(posedge clk);
  bring_up();
  case (stale_request)
    "tile_stale_six_syncs": test_stale_six_syncs();
    "tile_stale_fourth_sync": test_stale_fourth_sync();
    "tile_stale_two_places": test_stale_two_places();
    default: fail($sformatf("unknown test %s", stale_request));
  endcase
  stale_finished = 1;
end
