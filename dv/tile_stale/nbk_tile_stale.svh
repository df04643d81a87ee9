// A fourth pending sync while the full hit buffer drops sync markers, included in the tile testbench module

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
task automatic stale_setup();
  /*verilator no_inline_task*/
  for (int j = 0; j < CHIPS; j++) adc_max_cycles[j] = 8;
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
// room in its queue may go on deciding stale records, which send nothing,
// and the entries they free would take the markers of D and later. Returns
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
  check(model.stale_records[k] > stale_before,
        $sformatf("%s: the model made no record stale, the stimulus missed its aim", what));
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
  stale_setup();
  stale_overflow("six syncs in one overflow", 6, seq_c);
  stale_later_trigger("six syncs in one overflow, then a trigger", 7'd15);
endtask

// Syncs A to D in the overflow, D the fourth, with the markers of C and D
// dropped at one place
task automatic test_stale_fourth_sync();
  /*verilator no_inline_task*/
  logic [6:0] seq_c;
  stale_setup();
  stale_overflow("four syncs in one overflow", 4, seq_c);
  stale_later_trigger("four syncs in one overflow, then a trigger", 7'd15);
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
    default: fail($sformatf("unknown test %s", stale_request));
  endcase
  stale_finished = 1;
end
