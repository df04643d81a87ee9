// Root-port throughput and 1,800-hit burst targets, included in the tile testbench module

// -------------------------------------------------------------------
// Helpers
// -------------------------------------------------------------------

function automatic int subtree_size(int top);
  int n = 0;
  for (int k = 0; k < CHIPS; k++) n += in_subtree(k, top);
  return n;
endfunction

// Local source at 1, every downstream port at the size of its subtree
task automatic set_subtree_weights();
  /*verilator no_inline_task*/
  foreach (bfs_order[i]) begin
    automatic int k = bfs_order[i];
    automatic logic [31:0] weight = model.regs[k][NBK_REG_WEIGHT];
    for (int p = 0; p < 4; p++)
      if (children[k][p]) weight[8*p+:8] = 8'(subtree_size(neighbour(k, p)));
    write_reg(k, NBK_REG_WEIGHT, weight);
  end
endtask

function automatic bit is_sub(record_t r, logic [2:0] sub);
  return r.kind == NBK_KIND_CTRL && r.bits[NBK_PKT_SUB_HI:NBK_PKT_SUB_LO] == sub;
endfunction

function automatic int sum_error_reports(int k, logic [3:0] error_class);
  int n = 0;
  for (int i = 0; i < model.seen_errors[k].size(); i++)
    if (model.seen_errors[k][i].bits[NBK_ERR_CLASS_HI:NBK_ERR_CLASS_LO] == error_class)
      n += int'(model.seen_errors[k][i].bits[NBK_ERR_COUNT_HI:NBK_ERR_COUNT_LO]);
  return n;
endfunction

// Hits before markers of the same cycle, equal stamps in channel order
function automatic longint merge_key(record_t r);
  if (r.kind == NBK_KIND_CTRL) return r.when * 128;
  return r.when * 128 + 1 + longint'(r.bits[NBK_HIT_CHANNEL_HI:NBK_HIT_CHANNEL_LO]);
endfunction

// -------------------------------------------------------------------
// Own packets of every chip as they reach its parent
// -------------------------------------------------------------------

sent_packet_t up_sent [CHIPS][$];
bit upstream_watching = 0;

for (genvar k = 0; k < CHIPS; k++) begin : g_up_watch
  wire watched;
  if (k == ROOT) begin : g_root
    assign watched = ctl_rx;
  end else begin : g_chip
    assign watched = link_rx[parent[k]][parent_port[k]];
  end
  wire unused_tx;

  nbk_ctl_bfm #(.NAME("upstream watch"), .PASSIVE(1)) u_watch (
    .clk(clk),
    .link_rx(watched),
    .link_tx(unused_tx)
  );

  initial begin
    wait (upstream_watching);
    u_watch.rx_active = 1;
  end

  always @(posedge clk)
    while (u_watch.rx_q.size() > 0) begin
      automatic rx_packet_t p = u_watch.rx_q.pop_front();
      if (p.crc_ok && p.bits[NBK_PKT_CHIP_HI:NBK_PKT_CHIP_LO] == model.chip_id[k] &&
          p.bits[NBK_PKT_HOP_HI:NBK_PKT_HOP_LO] == 0)
        up_sent[k].push_back('{kind: p.kind, bits: p.bits, when: p.when});
    end
end

task automatic watch_upstream_lines();
  /*verilator no_inline_task*/
  for (int k = 0; k < CHIPS; k++) up_sent[k].delete();
  upstream_watching = 1;
endtask

// -------------------------------------------------------------------
// Stream check with buffer drop runs
// -------------------------------------------------------------------

typedef struct {
  int consumed;        // model records accounted for, in order
  int hits_seen;
  int runs_seen;
  int hits_in_runs;
  int saturated_runs;
  int fewest_between;  // fewest hits between two buffer runs, -1 before a second run
  int first_run;       // index into model.seen of the first run, -1 if none
} walk_t;

// Chip k's packets against the model's records, in order and each once. A
// buffer drop run starts at the first hit missing from the stream and covers
// exactly its count of hits. A run whose count has saturated covers at least
// that many, every hit up to the next one seen.
function automatic walk_t walk_stream(int k, string what, input record_t expected [$]);
  walk_t w = '{consumed: 0, hits_seen: 0, runs_seen: 0, hits_in_runs: 0, saturated_runs: 0,
               fewest_between: -1, first_run: -1};
  int next = 0;
  int since_run = -1;
  int saturated = (1 << NBK_RUN_COUNT_W) - 1;
  for (int i = 0; i < model.seen[k].size(); i++) begin
    automatic record_t r = model.seen[k][i];
    check_count++;
    check(r.bits[NBK_PKT_HOP_HI:NBK_PKT_HOP_LO] == 5'(depth[k]),
          $sformatf("%s: chip %0d packet with hop count %0d: %s", what, k,
                    r.bits[NBK_PKT_HOP_HI:NBK_PKT_HOP_LO], packet_str(r.kind, r.bits)));

    if (is_sub(r, NBK_SUB_SYNC_MARKER)) begin
      if (next < expected.size() && model.same_sync_marker(expected[next], r)) next++;
      else fail($sformatf("%s: chip %0d unexpected sync marker: %s", what, k,
                          packet_str(r.kind, r.bits)));
      since_run = -1;
      continue;
    end

    // The tile time starts at 0 after reset, so its marker may come before the first sync
    if (is_sub(r, NBK_SUB_TIME_MARKER) && r.bits[48:39] == '0 && next == 0) continue;

    if (is_sub(r, NBK_SUB_DROP_RUN)) begin
      automatic int count = int'(r.bits[NBK_RUN_COUNT_HI:NBK_RUN_COUNT_LO]);
      automatic logic [23:0] first = r.bits[NBK_RUN_FIRST_HI:NBK_RUN_FIRST_LO];
      automatic int covered = 0;
      w.runs_seen++;
      if (w.first_run < 0) w.first_run = i;
      if (since_run >= 0 && (w.fewest_between < 0 || since_run < w.fewest_between))
        w.fewest_between = since_run;
      since_run = 0;
      check(r.bits[NBK_RUN_BUFFER] && count > 0,
            $sformatf("%s: chip %0d drop run not a buffer run of 1 hit or more: %s", what, k,
                      packet_str(r.kind, r.bits)));
      if (next >= expected.size() || expected[next].kind == NBK_KIND_CTRL ||
          expected[next].bits[NBK_HIT_STAMP_HI:NBK_HIT_STAMP_LO] != first) begin
        fail($sformatf("%s: chip %0d drop run does not start at the next hit %s: %s", what, k,
                       (next < expected.size()) ?
                       packet_str(expected[next].kind, expected[next].bits) : "(none)",
                       packet_str(r.kind, r.bits)));
        continue;
      end
      while (next < expected.size() && expected[next].kind != NBK_KIND_CTRL) begin
        if (count < saturated && covered == count) break;
        if (count == saturated && covered >= count && i + 1 < model.seen[k].size() &&
            model.same_packet(expected[next], model.seen[k][i + 1]))
          break;
        next++;
        covered++;
      end
      w.hits_in_runs += covered;
      if (count == saturated) w.saturated_runs++;
      check(covered >= count && (count == saturated || covered == count),
            $sformatf("%s: chip %0d drop run covers %0d hits, only %0d are left before a marker or the end: %s",
                      what, k, count, covered, packet_str(r.kind, r.bits)));
      continue;
    end

    if (r.kind == NBK_KIND_CTRL) begin
      fail($sformatf("%s: chip %0d unexpected packet: %s", what, k, packet_str(r.kind, r.bits)));
      continue;
    end

    w.hits_seen++;
    if (since_run >= 0) since_run++;
    if (next < expected.size() && model.same_packet(expected[next], r)) begin
      next++;
      continue;
    end
    begin
      automatic int later = -1;
      for (int j = next + 1; j < expected.size(); j++)
        if (model.same_packet(expected[j], r)) begin
          later = j;
          break;
        end
      if (later < 0) begin
        fail($sformatf("%s: chip %0d unexpected, duplicated or reordered hit: %s", what, k,
                       packet_str(r.kind, r.bits)));
      end else begin
        fail($sformatf("%s: chip %0d %0d records missing before %s, the first %s", what, k,
                       later - next, packet_str(r.kind, r.bits),
                       packet_str(expected[next].kind, expected[next].bits)));
        next = later + 1;
      end
    end
  end
  w.consumed = next;
  return w;
endfunction

// -------------------------------------------------------------------
// Root-port throughput with every chip saturating
// -------------------------------------------------------------------

bit feeding = 0;
int feed_step = 40;

// One hit on every chip every feed_step cycles, the channels in turn, chips
// staggered, with a few cycles of jitter; requests go out shortly ahead
task automatic feed_saturating(longint first);
  /*verilator no_inline_task*/
  longint base = first;
  for (longint slot = 0; feeding; slot++) begin
    automatic int step = feed_step;
    while (now_edge() < base - 64) @(posedge clk);
    if (!feeding) break;
    for (int k = 0; k < CHIPS; k++)
      disc_pulse(k, int'(slot % NCH), base + (3 * k) % step + $urandom_range(0, 7),
                 random_offset());
    base += step;
  end
endtask

function automatic bit in_list(int k, int list [$]);
  foreach (list[i]) if (list[i] == k) return 1;
  return 0;
endfunction

// Every chip's hit buffer overflows and the root port is measured over a
// window. Hits come at one per fill_step cycles until each chip holds about
// fill_hits, then at one per step cycles. At that rate a buffer run stays
// under its count and span limits while RUN_ROOM - 4 records leave at a
// chip's share of the root (one packet in 16), so the stream beyond the first
// 2,044 records carries RUN_ROOM - 5 hits for every run. After the window the
// feed stops, the root chip and the deepest chip keep streaming and drain
// their buffers with every run, and the others go to triggered readout, which
// discards what they hold.
task automatic test_throughput();
  /*verilator no_inline_task*/
  int step = 160;
  int fill_step = 40;
  int fill_hits = 1900;
  int run_room = 22;
  int window_bits = 36000;
  longint fill_limit = 600000;
  longint settle = 20000;
  longint window_start;
  longint window_end;
  longint started;
  int packets = 0;
  int hit_packets = 0;
  int report_packets = 0;
  real capacity;
  real line_share;
  real hit_share;
  record_t expected [CHIPS][$];
  command_t commands [$];
  bit reported [CHIPS];
  int drained [$];
  logic [31:0] mode_triggered = 32'(NBK_READOUT_TRIGGERED) | 32'h4;
  int delta = 0;
  int hit_records = 0;
  int reported_count = 0;
  int paced_pairs = 0;
  int tail_hits = 0;
  int tail_packets = 0;

  void'($value$plusargs("step=%d", step));
  void'($value$plusargs("run_room=%d", run_room));
  void'($value$plusargs("window_bits=%d", window_bits));
  void'($value$plusargs("delta=%d", delta));
  bring_up();
  drained = '{ROOT, bfs_order[bfs_order.size() - 1]};
  set_subtree_weights();
  configure_all(NBK_REG_RUN_ROOM, 32'(run_room));
  if (delta != 0) begin
    mode_triggered |= 32'h100;
    configure_all(NBK_REG_MODE, 32'h104);
  end
  model.start_window();
  watch_upstream_lines();
  sync_tile();

  feeding = 1;
  feed_step = fill_step;
  fork
    feed_saturating(now_edge() + 200);
  join_none
  wait_cycles(fill_hits * fill_step);
  feed_step = step;

  // Filled once every chip has reported a buffer drop
  started = now_edge();
  foreach (reported[k]) reported[k] = 0;
  while (reported_count < CHIPS && now_edge() - started < fill_limit) begin
    wait_cycles(1000);
    for (int k = 0; k < CHIPS; k++)
      if (!reported[k] && sum_error_reports(k, NBK_ERR_BUFFER_DROP) > 0) begin
        reported[k] = 1;
        reported_count++;
        $display("throughput: chip %0d reported its first buffer drop after %0d cycles", k,
                 now_edge() - started);
        $fflush();
      end
  end
  check(reported_count == CHIPS,
        $sformatf("throughput: only %0d of %0d chips reported a buffer drop within %0d cycles",
                  reported_count, CHIPS, fill_limit));
  wait_cycles(int'(settle));

  // Measurement window
  window_start = now_edge();
  wait_cycles(window_bits * NBK_CLOCKS_PER_BIT);
  window_end = now_edge();
  feeding = 0;
  wait_cycles(NBK_CLOCKS_PER_PACKET + 100);
  for (int k = 0; k < CHIPS; k++) begin
    // Entry B of a pair came in the packet of its entry A
    for (int i = 0; i < model.seen[k].size(); i++)
      if (model.seen[k][i].when >= window_start && model.seen[k][i].when < window_end) begin
        if (model.seen[k][i].kind != NBK_KIND_CTRL) hit_records++;
        if (model.seen[k][i].entry == 2) continue;
        packets++;
        if (model.seen[k][i].kind != NBK_KIND_CTRL) hit_packets++;
      end
    for (int i = 0; i < model.seen_errors[k].size(); i++)
      if (model.seen_errors[k][i].when >= window_start &&
          model.seen_errors[k][i].when < window_end) begin
        packets++;
        report_packets++;
      end
  end
  capacity = real'(window_end - window_start) / real'(NBK_CLOCKS_PER_PACKET);
  line_share = real'(packets) / capacity;
  hit_share = (packets > 0) ? real'(hit_packets) / real'(packets) : 0.0;
  $display("throughput: %0d packets (%0d hits, %0d error reports, %0d other) in %0d line bits from cycle %0d, capacity %0.1f packets",
           packets, hit_packets, report_packets, packets - hit_packets - report_packets,
           (window_end - window_start) / NBK_CLOCKS_PER_BIT, window_start, capacity);
  $display("throughput: root port at %0.2f%% of line capacity (target 97%%), hits %0.2f%% of its packets (target 90%%)",
           100.0 * line_share, 100.0 * hit_share);
  $display("throughput: MODE.delta %0d, %0d hit records in %0d hit packets, %0.3f records per hit packet",
           delta != 0, hit_records, hit_packets,
           (hit_packets > 0) ? real'(hit_records) / real'(hit_packets) : 0.0);
  $fflush();
  check(line_share >= 0.97,
        $sformatf("throughput: root port at %0.2f%% of line capacity, target 97%%",
                  100.0 * line_share));
  check(hit_share >= 0.90,
        $sformatf("throughput: hits are %0.2f%% of the root port's packets, target 90%%",
                  100.0 * hit_share));

  // Hits still converting get into their buffers before the model is asked
  wait_cycles(1000);
  for (int k = 0; k < CHIPS; k++) begin
    record_t summaries [$];
    model.predict(k, expected[k], summaries);
    expected[k].sort(x) with (merge_key(x));
    check(summaries.size() == 0, $sformatf("throughput: chip %0d has summaries in streaming", k));
  end

  // Triggered readout with no trigger discards what a buffer still holds. The
  // writes go out back to back and their replies are collected after the
  // drain, because replies from deep chips wait behind full FIFOs for longer
  // than a command batch allows. One reply of each chip is taken here, and
  // any other reply then fails.
  reject_stray_replies("throughput, before the MODE writes");
  foreach (bfs_order[i])
    if (!in_list(bfs_order[i], drained)) begin
      u_ctl.send_packet(NBK_KIND_CTRL, make_command(model.chip_id[bfs_order[i]], 1, NBK_REG_MODE,
                                                    mode_triggered));
      commands_sent++;
    end
  drain(NBK_ERR_HOLDOFF_CYCLES);
  wait_cycles(NBK_ERR_HOLDOFF_CYCLES);
  drain();
  foreach (bfs_order[i]) begin
    automatic int k = bfs_order[i];
    automatic int answers = 0;
    automatic rx_packet_t others [$];
    if (in_list(k, drained)) continue;
    foreach (replies[j])
      if (answers == 0 && replies[j].bits[NBK_PKT_CHIP_HI:NBK_PKT_CHIP_LO] == model.chip_id[k] &&
          replies[j].bits[NBK_REPLY_ADDR_HI:NBK_REPLY_ADDR_LO] == NBK_REG_MODE &&
          replies[j].bits[NBK_REPLY_DATA_HI:NBK_REPLY_DATA_LO] == mode_triggered &&
          !replies[j].bits[NBK_REPLY_ERROR])
        answers++;
      else others.push_back(replies[j]);
    replies = others;
    check(answers == 1, $sformatf("throughput: chip %0d did not answer the MODE write", k));
    model.note_write(k, NBK_REG_MODE, mode_triggered);
  end
  reject_stray_replies("throughput, after the MODE writes");

  // Overflow accounting per chip
  commands.delete();
  foreach (bfs_order[i]) commands.push_back(make_cmd(bfs_order[i], 0, NBK_REG_BUF_DROPS, 0));
  run_commands(commands);
  foreach (commands[i]) begin
    automatic int k = commands[i].k;
    automatic bit drains = in_list(k, drained);
    automatic int drops = int'(commands[i].value);
    automatic int reported_drops = sum_error_reports(k, NBK_ERR_BUFFER_DROP);
    automatic int reported_saturations = sum_error_reports(k, NBK_ERR_RUN_SATURATED);
    automatic walk_t w;
    automatic int produced = 0;
    automatic int held;
    automatic int hold_max = 2048 + 3 + 9 * (depth[k] + 1) + 16;
    automatic int pairs;
    for (int j = 0; j < expected[k].size(); j++) produced += expected[k][j].kind != NBK_KIND_CTRL;
    w = walk_stream(k, "throughput", expected[k]);
    held = produced - drops - w.hits_seen;
    pairs = model.check_report_rule(k, "throughput", up_sent[k], expected[k]);
    paced_pairs += pairs;
    $display("throughput: chip %0d%s produced %0d hits, received %0d, %0d drop runs over %0d hits (%0d saturated), BUF_DROPS %0d, reported %0d, %0d taken and not received, %0d report pairs while backed up",
             k, drains ? " (drained)" : "", produced, w.hits_seen, w.runs_seen, w.hits_in_runs,
             w.saturated_runs, drops, reported_drops, held, pairs);
    check(drops > 0, $sformatf("throughput: chip %0d BUF_DROPS is 0, its buffer never filled", k));
    check(drops == reported_drops,
          $sformatf("throughput: chip %0d BUF_DROPS %0d, BUFFER_DROP reports count %0d", k,
                    drops, reported_drops));
    check(w.hits_seen > 0, $sformatf("throughput: chip %0d sent no hit", k));
    check(up_sent[k].size() > 0,
          $sformatf("throughput: chip %0d, nothing seen on its upstream line", k));

    if (drains) begin
      // Everything the chip took has left, and every dropped hit is in a run
      check(w.consumed == expected[k].size() && held == 0 && w.hits_in_runs == drops,
            $sformatf("throughput: drained chip %0d accounts for %0d of %0d records, %0d hits held, %0d in runs, BUF_DROPS %0d",
                      k, w.consumed, expected[k].size(), held, w.hits_in_runs, drops));
      check(w.runs_seen > 1,
            $sformatf("throughput: drained chip %0d sent %0d drop runs", k, w.runs_seen));
      check(w.fewest_between >= run_room - 1 - NBK_BUFFER_RESERVED,
            $sformatf("throughput: drained chip %0d has %0d hits between two buffer runs, RUN_ROOM %0d leaves room for %0d",
                      k, w.fewest_between, run_room, run_room - 1 - NBK_BUFFER_RESERVED));
      check((reported_saturations > 0) == (w.saturated_runs > 0),
            $sformatf("throughput: drained chip %0d reported %0d saturations for %0d saturated runs",
                      k, reported_saturations, w.saturated_runs));
      // Share of hits in the stream from the first run on, the state of a long overload
      for (int i = (w.first_run < 0) ? model.seen[k].size() : w.first_run;
           i < model.seen[k].size(); i++) begin
        if (model.seen[k][i].kind != NBK_KIND_CTRL) tail_hits++;
        if (model.seen[k][i].entry != 2) tail_packets++;
      end
      foreach (model.seen_errors[k][i])
        if (w.first_run >= 0 && model.seen_errors[k][i].when > model.seen[k][w.first_run].when)
          tail_packets++;
    end else begin
      check(held >= 0 && held <= hold_max,
            $sformatf("throughput: chip %0d took %0d hits it did not send, the buffer and path hold at most %0d",
                      k, held, hold_max));
    end

    // Buffer drops, and saturated buffer runs from a chip whose runs were discarded
    for (int j = 0; j < model.seen_errors[k].size(); j++) begin
      automatic logic [63:0] p = model.seen_errors[k][j].bits;
      automatic logic [3:0] error_class = p[NBK_ERR_CLASS_HI:NBK_ERR_CLASS_LO];
      if (error_class == NBK_ERR_BUFFER_DROP) continue;
      if (error_class == NBK_ERR_RUN_SATURATED && p[NBK_ERR_SOURCE_HI:NBK_ERR_SOURCE_LO] == 6'd63)
        continue;
      fail($sformatf("throughput: chip %0d error report %s", k,
                     packet_str(model.seen_errors[k][j].kind, p)));
    end
  end
  $display("throughput: the drained chips' streams from their first drop run on carry %0d hits in %0d packets (%0.2f%%)",
           tail_hits, tail_packets, (tail_packets > 0) ? 100.0 * tail_hits / tail_packets : 0.0);
  $display("throughput: %0d pairs of error reports left while their chip had hits waiting",
           paced_pairs);
  check(paced_pairs > 0, "throughput: no error report left while its chip had hits waiting");
endtask

// -------------------------------------------------------------------
// 1,800-hit burst into one chip in triggered mode
// -------------------------------------------------------------------

// The shape of Burst capacity: one hit per cycle over the channels in turn,
// single samples, and the burst filling one trigger window exactly
task automatic test_burst();
  /*verilator no_inline_task*/
  int burst = 1800;
  int latency = 2048;
  int pre;
  int post;
  int chip;
  int tagged_hits = 0;
  int summary_hits = -1;
  longint base;
  longint moment;
  command_t commands [$];
  string place = "deepest";

  bring_up();
  void'($value$plusargs("burst_place=%s", place));
  if (place == "root") chip = ROOT;
  else if (place == "deepest") chip = bfs_order[bfs_order.size() - 1];
  else fail($sformatf("burst: unknown place %s", place));
  void'($value$plusargs("burst_chip=%d", chip));
  $display("burst: into chip %0d at depth %0d (%s)", chip, depth[chip], place);
  $fflush();
  pre = int'(model.regs[chip][NBK_REG_PRE]);
  post = burst - 1 - pre;
  configure_all(NBK_REG_LATENCY, 32'(latency));
  configure_all(NBK_REG_POST, 32'(post));
  configure_all(NBK_REG_MODE, 32'(NBK_READOUT_TRIGGERED) | 32'h4);
  model.start_window();
  sync_tile();

  // At one hit per channel every 64 cycles the loss-free rate needs a
  // releasable head to leave within 4 cycles, before the channel's next hit
  // can be written, so the model's band for a head's departure is narrowed to
  // that. A head that leaves later then shows up as a lost hit.
  model.fifo_slack = 4;

  base = now_edge() + 1000;
  moment = base + pre;
  for (int i = 0; i < burst; i++) disc_pulse(chip, i % NCH, base + i, random_offset());
  trigger_at(7'd1, moment, 20);
  drain(latency + pre + post + NBK_G_CYCLES + 2000);
  void'(compare_all("burst"));
  no_error_reports("burst");

  // Every hit of the burst left tagged, and the summary counts all of them
  for (int i = 0; i < model.seen[chip].size(); i++) begin
    automatic record_t r = model.seen[chip][i];
    if (r.kind == NBK_KIND_TAG) tagged_hits++;
    if (is_sub(r, NBK_SUB_SUMMARY)) summary_hits = int'(r.bits[NBK_SUM_HITS_HI:NBK_SUM_HITS_LO]);
  end
  $display("burst: chip %0d sent %0d of %0d hits tagged, summary count %0d", chip, tagged_hits,
           burst, summary_hits);
  check(tagged_hits == burst && summary_hits == burst,
        $sformatf("burst: chip %0d sent %0d tagged hits with summary count %0d, burst of %0d",
                  chip, tagged_hits, summary_hits, burst));

  // Counters: nothing dropped anywhere, every channel took its share of the burst
  expect_reg(chip, NBK_REG_BUF_DROPS, 32'h0);
  expect_reg(chip, NBK_REG_STALE, 32'h0);
  expect_reg(chip, NBK_REG_TRIG_ACCEPTED, 32'(model.trig_accepted[chip]));
  expect_reg(chip, NBK_REG_TRIG_LATE, 32'h0);
  expect_reg(chip, NBK_REG_TRIG_BUSY, 32'h0);
  expect_reg(chip, NBK_REG_TRIG_MISSED, 32'h0);
  for (int c = 0; c < NCH; c++) begin
    commands.push_back(make_cmd(chip, 1, NBK_REG_CH_SELECT, 32'(c)));
    commands.push_back(make_cmd(chip, 0, NBK_REG_CH_HITS, 0));
    commands.push_back(make_cmd(chip, 0, NBK_REG_CH_DROPS, 0));
  end
  run_commands(commands);
  for (int c = 0; c < NCH; c++) begin
    automatic int injected = burst / NCH + ((c < burst % NCH) ? 1 : 0);
    check(commands[3 * c + 1].value == 32'(injected) && commands[3 * c + 2].value == 0,
          $sformatf("burst: chip %0d channel %0d CH_HITS %0d CH_DROPS %0d, expected %0d and 0",
                    chip, c, commands[3 * c + 1].value, commands[3 * c + 2].value, injected));
  end
endtask
