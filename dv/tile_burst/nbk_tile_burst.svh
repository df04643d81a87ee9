// Syncs while a triggered burst leaves, included in the tile testbench module

localparam int BURST_CHIP = 0;
// Every channel takes one hit every 64 cycles, the channels in turn
localparam int BURST_SPACING = 64 / NCH;
localparam int BURST_TRIG_AGE = 330;
localparam int BURST_OTHER_LATENCY = 2048;
localparam int BURST_FIRST_SYNC = 5000;
localparam int BURST_SYNC_SPACING = 20000;

function automatic int burst_tagged(int k, output int untagged);
  int n = 0;
  untagged = 0;
  foreach (model.seen[k][i]) begin
    if (model.seen[k][i].kind == NBK_KIND_TAG) n++;
    if (model.seen[k][i].kind == NBK_KIND_HIT) untagged++;
  end
  return n;
endfunction

function automatic int burst_stale_reports(int k);
  int n = 0;
  foreach (model.seen_errors[k][i])
    if (model.seen_errors[k][i].bits[NBK_ERR_CLASS_HI:NBK_ERR_CLASS_LO] == NBK_ERR_STALE_EPOCH)
      n += int'(model.seen_errors[k][i].bits[NBK_ERR_COUNT_HI:NBK_ERR_COUNT_LO]);
  return n;
endfunction

function automatic int burst_tagged_after(int k, longint when);
  int n = 0;
  foreach (model.seen[k][i])
    if (model.seen[k][i].kind == NBK_KIND_TAG && model.seen[k][i].when > when) n++;
  return n;
endfunction

// Summary of trigger `id` from chip k: hit and drop counts, -1 if none came
function automatic void burst_summary(int k, logic [6:0] id, output int hits, output int drops);
  hits = -1;
  drops = -1;
  foreach (model.seen[k][i])
    if (is_sub(model.seen[k][i], NBK_SUB_SUMMARY) &&
        model.seen[k][i].bits[NBK_SUM_ID_HI:NBK_SUM_ID_LO] == id) begin
      hits = int'(model.seen[k][i].bits[NBK_SUM_HITS_HI:NBK_SUM_HITS_LO]);
      drops = int'(model.seen[k][i].bits[NBK_SUM_DROPS_HI:NBK_SUM_DROPS_LO]);
    end
endfunction

// Chip k keeps the reset LATENCY. The others get a longer one, because the
// model cannot tell whether a TRIG 330 cycles old is late two hops down.
task automatic burst_setup(int readout, int post);
  /*verilator no_inline_task*/
  int k = BURST_CHIP;
  write_all(NBK_REG_LATENCY, 32'(BURST_OTHER_LATENCY));
  write_chip(k, NBK_REG_LATENCY, NBK_RST_LATENCY);
  write_all(NBK_REG_POST, 32'(post));
  set_mode_all(32'(readout) | SOURCE_SELF);
  model.start_window();
  sync_tile();

  // As in the burst target, a releasable head must leave within 4 cycles,
  // before its channel's next hit is written
  model.fifo_slack = 4;
endtask

// The controller commits a TRIG on its character grid, which the last SYNC
// shows. We move the first hit to where a commit on that grid gives the TRIG
// an age of BURST_TRIG_AGE at the root, with T at PRE after the first hit.
function automatic longint burst_base(longint from);
  longint commit = from + longint'(NBK_RST_PRE) + BURST_TRIG_AGE - (line_cycles[LINE_CTL_DOWN] + 1);
  longint phase = (commit - model.syncs[model.syncs.size() - 1].commit) % NBK_CLOCKS_PER_CHAR;
  return (phase == 0) ? from : from + NBK_CLOCKS_PER_CHAR - phase;
endfunction

task automatic burst_trigger(logic [6:0] id, longint moment, string what);
  /*verilator no_inline_task*/
  int link = line_cycles[LINE_CTL_DOWN] + 1;
  trigger_at(id, moment, BURST_TRIG_AGE - link - NBK_CLOCKS_PER_CHAR / 2);
  $display("%s: trigger %0d reached chip %0d %0d cycles after T", what, id, BURST_CHIP,
           model.trigs[model.trigs.size() - 1].commit - moment + link);
endtask

// `count` SYNCs with correction 0, the first `first` cycles after `from` and
// the others `spacing` cycles apart; returns the last commit
task automatic burst_syncs(longint from, int first, int spacing, int count, string what,
                           output longint commit, ref logic [6:0] seqs [$]);
  /*verilator no_inline_task*/
  longint at = from + first;
  for (int s = 0; s < count; s++) begin
    while (now_edge() < at) @(posedge clk);
    send_sync_with(16'd0, commit);
    seqs.push_back(sync_seq);
    $display("%s: sync %0d committed at cycle %0d", what, s + 1, commit);
    at = commit + spacing;
  end
endtask

// Every tagged hit takes NBK_CLOCKS_PER_PACKET cycles or more on the link, so
// a last sync that commits before the bound finds BURST_WAITING or more hits
// of the burst still in the chip
localparam int BURST_WAITING = 100;

function automatic void burst_aim(longint base, int count, longint commit, string what);
  longint first_decision = base + longint'(NBK_RST_LATENCY + NBK_RST_PRE) + NBK_G_CYCLES + 1;
  longint bound = first_decision + longint'((count - BURST_WAITING) * NBK_CLOCKS_PER_PACKET);
  check(commit < bound,
        $sformatf("%s: the last sync committed at cycle %0d, after cycle %0d, when fewer than %0d hits may be waiting",
                  what, commit, bound, BURST_WAITING));
endfunction

task automatic burst_sync_markers(int k, logic [6:0] seqs [$], string what);
  /*verilator no_inline_task*/
  foreach (seqs[s])
    check(sync_markers_seen(k, seqs[s]) == 1,
          $sformatf("%s: chip %0d sent %0d sync markers of sync %0d, expected 1", what, k,
                    sync_markers_seen(k, seqs[s]), s + 1));
endtask

// -------------------------------------------------------------------
// 1,800 hits in one window, four syncs while they leave
// -------------------------------------------------------------------

// The hits fill the buffer ahead of every sync marker, and at one packet per
// 360 cycles they take about 648,000 cycles to leave. The syncs come 5,000
// cycles after the last hit and then every 20,000 (or +sync_spacing) cycles,
// so all four are loaded with the burst still waiting behind the output.
task automatic test_burst_syncs();
  /*verilator no_inline_task*/
  string what = "syncs while a burst leaves";
  int k = BURST_CHIP;
  int count = 1800;
  int spacing = BURST_SYNC_SPACING;
  int pre = int'(NBK_RST_PRE);
  int post = (count - 1) * BURST_SPACING - pre;
  int tagged_hits;
  int untagged_hits;
  int hits;
  int drops;
  longint base;
  longint last;
  longint commit;
  logic [6:0] seqs [$];

  void'($value$plusargs("sync_spacing=%d", spacing));
  burst_setup(NBK_READOUT_TRIGGERED, post);
  $display("%s: %0d hits %0d cycles apart, POST %0d, syncs %0d cycles apart", what, count,
           BURST_SPACING, post, spacing);

  base = burst_base(now_edge() + 1000);
  last = base + longint'((count - 1) * BURST_SPACING);
  pulse_run(k, base, count, BURST_SPACING, 0, NCH);
  burst_trigger(7'd1, base + pre, what);
  burst_syncs(last, BURST_FIRST_SYNC, spacing, 4, what, commit, seqs);
  check_window(what, int'(NBK_RST_LATENCY));

  tagged_hits = burst_tagged(k, untagged_hits);
  burst_summary(k, 7'd1, hits, drops);
  $display("%s: chip %0d sent %0d hits tagged and %0d untagged, %0d of them after the fourth sync, summary %0d hits and %0d drops, %0d STALE_EPOCH events reported",
           what, k, tagged_hits, untagged_hits, burst_tagged_after(k, commit), hits, drops,
           burst_stale_reports(k));
  burst_aim(base, count, commit, what);
  check(tagged_hits == count && untagged_hits == 0,
        $sformatf("%s: chip %0d sent %0d tagged and %0d untagged hits, burst of %0d", what, k,
                  tagged_hits, untagged_hits, count));
  check(hits == count && drops == 0,
        $sformatf("%s: chip %0d summary counts %0d hits and %0d drops, expected %0d and 0", what, k,
                  hits, drops, count));
  check(model.stale_records[k] == 0 && burst_stale_reports(k) == 0,
        $sformatf("%s: chip %0d reported %0d STALE_EPOCH events, the model %0d", what, k,
                  burst_stale_reports(k), model.stale_records[k]));
  burst_sync_markers(k, seqs, what);
  expect_buffer_counters(k, what);
endtask

// -------------------------------------------------------------------
// A combined burst with channel drop runs, five syncs while it leaves
// -------------------------------------------------------------------

// Conversions take at most 3 cycles, so a channel is busy for at most 11
// cycles after an edge. At each group time g, channel 0 skips its regular
// hits from g - 256 to g + 256 and takes six hits 16 cycles apart instead,
// starting at g + 4 to keep their stamps apart from the other channels'. The
// first four fill its FIFO, which frees nothing before g + 261, so the last
// two go into a drop run. The run is written well before channel 0 takes
// its next regular hit.
localparam int BURST_COMBINED_HITS = 600;
localparam int BURST_GROUP_AT [3] = '{96, 256, 448};
localparam int BURST_GROUP_HITS = 6;
localparam int BURST_GROUP_STEP = 16;

function automatic bit burst_skipped(int index);
  if (index % NCH != 0) return 0;
  foreach (BURST_GROUP_AT[g])
    if ((index - BURST_GROUP_AT[g]) * BURST_SPACING >= -int'(NBK_RST_HORIZON) &&
        (index - BURST_GROUP_AT[g]) * BURST_SPACING <= int'(NBK_RST_HORIZON))
      return 1;
  return 0;
endfunction

task automatic test_burst_combined();
  /*verilator no_inline_task*/
  string what = "combined burst with drop runs and syncs";
  int k = BURST_CHIP;
  int count = BURST_COMBINED_HITS;
  int pre = int'(NBK_RST_PRE);
  int post = (count - 1) * BURST_SPACING - pre;
  int tagged_hits;
  int untagged_hits;
  int taken = 0;
  int dropped = 0;
  int runs = 0;
  int run_hits = 0;
  int hits;
  int drops;
  longint base;
  longint last;
  longint commit;
  logic [6:0] seqs [$];

  adc_max_cycles[k] = 3;
  burst_setup(NBK_READOUT_COMBINED, post);

  base = burst_base(now_edge() + 1000);
  last = base + longint'((count - 1) * BURST_SPACING);
  for (int i = 0; i < count; i++)
    if (!burst_skipped(i))
      disc_pulse(k, i % NCH, base + longint'(i * BURST_SPACING), random_offset());
  foreach (BURST_GROUP_AT[g])
    pulse_run(k, base + longint'(BURST_GROUP_AT[g] * BURST_SPACING + 4), BURST_GROUP_HITS,
              BURST_GROUP_STEP, 0, 1);
  burst_trigger(7'd1, base + pre, what);
  burst_syncs(last, BURST_FIRST_SYNC, BURST_SYNC_SPACING, 5, what, commit, seqs);
  check_window(what, int'(NBK_RST_LATENCY));

  for (int c = 0; c < NCH; c++) begin
    taken += model.ch_hits[k][c];
    dropped += model.ch_drops[k][c];
  end
  foreach (model.seen[k][i])
    if (is_channel_run(model.seen[k][i])) begin
      runs++;
      run_hits += int'(model.seen[k][i].bits[NBK_RUN_COUNT_HI:NBK_RUN_COUNT_LO]);
    end
  tagged_hits = burst_tagged(k, untagged_hits);
  burst_summary(k, 7'd1, hits, drops);
  $display("%s: chip %0d sent %0d hits tagged and %0d untagged, %0d after the last sync, %0d drop runs of %0d hits, summary %0d hits and %0d drops, %0d STALE_EPOCH events reported",
           what, k, tagged_hits, untagged_hits, burst_tagged_after(k, commit), runs, run_hits, hits, drops,
           burst_stale_reports(k));
  burst_aim(base, count, commit, what);
  check(dropped > 0, $sformatf("%s: the model dropped no hit, the stimulus missed its aim", what));
  check(tagged_hits == taken && untagged_hits == 0,
        $sformatf("%s: chip %0d sent %0d tagged and %0d untagged hits, the model takes %0d", what, k,
                  tagged_hits, untagged_hits, taken));
  check(run_hits == dropped && hits == taken && drops == dropped,
        $sformatf("%s: chip %0d drop runs hold %0d hits and the summary counts %0d hits and %0d drops, the model drops %0d of %0d",
                  what, k, run_hits, hits, drops, dropped, taken + dropped));
  check(model.stale_records[k] == 0 && burst_stale_reports(k) == 0,
        $sformatf("%s: chip %0d reported %0d STALE_EPOCH events, the model %0d", what, k,
                  burst_stale_reports(k), model.stale_records[k]));
  burst_sync_markers(k, seqs, what);
  expect_buffer_counters(k, what);
  expect_reg(k, NBK_REG_CH_DROPS, 32'(model.ch_drops[k][0]));
endtask

// -------------------------------------------------------------------
// One place that starts every test of this file
// -------------------------------------------------------------------

string burst_request = "";
bit burst_finished = 0;

task automatic run_burst_test(string name);
  /*verilator no_inline_task*/
  burst_request = name;
  while (!burst_finished) @(posedge clk);
endtask

initial begin
  while (burst_request == "") @(posedge clk);
  bring_up();
  case (burst_request)
    "tile_burst_syncs", "tile_burst_syncs_sparse": test_burst_syncs();
    "tile_burst_combined": test_burst_combined();
    default: fail($sformatf("unknown test %s", burst_request));
  endcase
  burst_finished = 1;
end
