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
// Stream check with buffer drop runs
// -------------------------------------------------------------------

// Chip k's packets against the model's records, in order and each once. A
// buffer drop run must start at the first hit missing from the stream and
// covers exactly its count of hits. Returns the model records consumed.
function automatic int walk_stream(int k, string what, input record_t expected [$],
                                   output int hits_seen, output int runs_seen,
                                   output int hits_in_runs);
  int next = 0;
  hits_seen = 0;
  runs_seen = 0;
  hits_in_runs = 0;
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
      continue;
    end

    // The tile time starts at 0 after reset, so its marker may come before the first sync
    if (is_sub(r, NBK_SUB_TIME_MARKER) && r.bits[48:39] == '0 && next == 0) continue;

    if (is_sub(r, NBK_SUB_DROP_RUN)) begin
      automatic int count = int'(r.bits[NBK_RUN_COUNT_HI:NBK_RUN_COUNT_LO]);
      automatic logic [23:0] first = r.bits[NBK_RUN_FIRST_HI:NBK_RUN_FIRST_LO];
      runs_seen++;
      check(r.bits[NBK_RUN_BUFFER] && count > 0 && count < (1 << NBK_RUN_COUNT_W) - 1,
            $sformatf("%s: chip %0d drop run not a buffer run of 1 to 1022 hits: %s", what, k,
                      packet_str(r.kind, r.bits)));
      if (next >= expected.size() || expected[next].kind == NBK_KIND_CTRL ||
          expected[next].bits[NBK_HIT_STAMP_HI:NBK_HIT_STAMP_LO] != first) begin
        fail($sformatf("%s: chip %0d drop run does not start at the next hit %s: %s", what, k,
                       (next < expected.size()) ?
                       packet_str(expected[next].kind, expected[next].bits) : "(none)",
                       packet_str(r.kind, r.bits)));
        continue;
      end
      for (int n = 0; n < count; n++) begin
        if (next >= expected.size() || expected[next].kind == NBK_KIND_CTRL) begin
          fail($sformatf("%s: chip %0d drop run covers %0d hits, only %0d are left before a marker or the end: %s",
                         what, k, count, n, packet_str(r.kind, r.bits)));
          break;
        end
        next++;
        hits_in_runs++;
      end
      continue;
    end

    if (r.kind == NBK_KIND_CTRL) begin
      fail($sformatf("%s: chip %0d unexpected packet: %s", what, k, packet_str(r.kind, r.bits)));
      continue;
    end

    hits_seen++;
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
  return next;
endfunction

// -------------------------------------------------------------------
// Root-port throughput with every chip saturating
// -------------------------------------------------------------------

bit feeding = 0;

// Every channel of every chip gets a hit every `period` cycles, channels and
// chips staggered, with a few cycles of jitter; requests go out shortly ahead
task automatic feed_saturating(longint first, int period);
  int step = period / NCH;
  for (longint slot = 0; feeding; slot++) begin
    automatic longint base = first + slot * step;
    while (now_edge() < base - 64) @(posedge clk);
    if (!feeding) break;
    for (int k = 0; k < CHIPS; k++)
      disc_pulse(k, int'(slot % NCH), base + (3 * k) % step + $urandom_range(0, 7),
                 random_offset());
  end
endtask

task automatic test_throughput();
  int period = 320;
  int run_room = 8;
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
  real fraction;
  record_t expected [CHIPS][$];
  command_t commands [$];
  bit reported [CHIPS];
  logic [31:0] mode_triggered = 32'(NBK_READOUT_TRIGGERED) | 32'h4;
  int reported_count = 0;

  void'($value$plusargs("period=%d", period));
  void'($value$plusargs("window_bits=%d", window_bits));
  bring_up();
  set_subtree_weights();
  configure_all(NBK_REG_RUN_ROOM, 32'(run_room));
  model.start_window();
  sync_tile();

  feeding = 1;
  fork
    feed_saturating(now_edge() + 200, period);
  join_none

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
    for (int i = 0; i < model.seen[k].size(); i++)
      if (model.seen[k][i].when >= window_start && model.seen[k][i].when < window_end) begin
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
  fraction = real'(packets) / capacity;
  $display("throughput: %0d packets (%0d hits, %0d error reports, %0d other) in %0d line bits from cycle %0d, capacity %0.1f packets",
           packets, hit_packets, report_packets, packets - hit_packets - report_packets,
           (window_end - window_start) / NBK_CLOCKS_PER_BIT, window_start, capacity);
  $display("throughput: root port at %0.2f%% of line capacity (target 97%%), hits alone at %0.2f%%",
           100.0 * fraction, 100.0 * real'(hit_packets) / capacity);
  check(fraction >= 0.97,
        $sformatf("throughput: root port at %0.2f%% of line capacity, target 97%%",
                  100.0 * fraction));

  // Hits still converting get into their buffers before the model is asked
  wait_cycles(1000);
  for (int k = 0; k < CHIPS; k++) begin
    record_t summaries [$];
    model.predict(k, expected[k], summaries);
    expected[k].sort(x) with (merge_key(x));
    check(summaries.size() == 0, $sformatf("throughput: chip %0d has summaries in streaming", k));
  end

  // Triggered readout with no trigger discards what the buffers still hold.
  // The writes go out back to back and their replies are collected after the
  // drain, because the deepest chips' replies wait behind full FIFOs for longer
  // than a command batch allows.
  replies.delete();
  foreach (bfs_order[i])
    u_ctl.send_packet(NBK_KIND_CTRL, make_command(model.chip_id[bfs_order[i]], 1, NBK_REG_MODE,
                                                  mode_triggered));
  drain(NBK_ERR_HOLDOFF_CYCLES);
  wait_cycles(NBK_ERR_HOLDOFF_CYCLES);
  drain();
  foreach (bfs_order[i]) begin
    automatic int k = bfs_order[i];
    automatic int answers = 0;
    foreach (replies[j])
      if (replies[j].bits[NBK_PKT_CHIP_HI:NBK_PKT_CHIP_LO] == model.chip_id[k] &&
          replies[j].bits[NBK_REPLY_ADDR_HI:NBK_REPLY_ADDR_LO] == NBK_REG_MODE &&
          replies[j].bits[NBK_REPLY_DATA_HI:NBK_REPLY_DATA_LO] == mode_triggered &&
          !replies[j].bits[NBK_REPLY_ERROR])
        answers++;
    check(answers == 1, $sformatf("throughput: chip %0d answered the MODE write %0d times", k,
                                  answers));
    model.note_write(k, NBK_REG_MODE, mode_triggered);
  end
  check(replies.size() == CHIPS,
        $sformatf("throughput: %0d replies to %0d MODE writes", replies.size(), CHIPS));

  // Overflow accounting per chip
  commands.delete();
  foreach (bfs_order[i]) commands.push_back(make_cmd(bfs_order[i], 0, NBK_REG_BUF_DROPS, 0));
  run_commands(commands);
  foreach (commands[i]) begin
    automatic int k = commands[i].k;
    automatic int drops = int'(commands[i].value);
    automatic int reported_drops = sum_error_reports(k, NBK_ERR_BUFFER_DROP);
    automatic int hits_seen;
    automatic int runs_seen;
    automatic int hits_in_runs;
    automatic int produced = 0;
    automatic int consumed;
    automatic int held;
    automatic int hold_max = 2048 + 3 + 9 * (depth[k] + 1) + 16;
    for (int j = 0; j < expected[k].size(); j++) produced += expected[k][j].kind != NBK_KIND_CTRL;
    consumed = walk_stream(k, "throughput", expected[k], hits_seen, runs_seen, hits_in_runs);
    held = produced - drops - hits_seen;
    $display("throughput: chip %0d produced %0d hits, received %0d, %0d drop runs over %0d hits, BUF_DROPS %0d, reported %0d, %0d taken and not received",
             k, produced, hits_seen, runs_seen, hits_in_runs, drops, reported_drops, held);
    check(drops > 0, $sformatf("throughput: chip %0d BUF_DROPS is 0, its buffer never filled", k));
    check(drops == reported_drops,
          $sformatf("throughput: chip %0d BUF_DROPS %0d, BUFFER_DROP reports count %0d", k,
                    drops, reported_drops));
    check(held >= 0 && held <= hold_max,
          $sformatf("throughput: chip %0d took %0d hits it did not send, the buffer and path hold at most %0d",
                    k, held, hold_max));
    check(hits_seen > 0, $sformatf("throughput: chip %0d sent no hit", k));
    // A run that stays pending long enough saturates: allowed, from the hit buffer only
    for (int j = 0; j < model.seen_errors[k].size(); j++) begin
      automatic logic [63:0] p = model.seen_errors[k][j].bits;
      automatic logic [3:0] error_class = p[NBK_ERR_CLASS_HI:NBK_ERR_CLASS_LO];
      if (error_class == NBK_ERR_BUFFER_DROP) continue;
      if (error_class == NBK_ERR_RUN_SATURATED && p[NBK_ERR_SOURCE_HI:NBK_ERR_SOURCE_LO] == 6'd63)
        continue;
      fail($sformatf("throughput: chip %0d error report %s", k,
                     packet_str(model.seen_errors[k][j].kind, p)));
    end
    $display("throughput: chip %0d reported %0d saturated buffer runs", k,
             sum_error_reports(k, NBK_ERR_RUN_SATURATED));
  end
endtask

// -------------------------------------------------------------------
// 1,800-hit burst into one chip in triggered mode
// -------------------------------------------------------------------

// The shape of Burst capacity: one hit per cycle over the channels in turn,
// single samples, and the burst filling one trigger window exactly
task automatic test_burst();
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

  bring_up();
  chip = bfs_order[bfs_order.size() - 1];
  void'($value$plusargs("burst_chip=%d", chip));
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
