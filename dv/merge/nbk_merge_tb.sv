// Time-order merge testbench with channel FIFO models and an ordering model
`timescale 1ns / 1ps
`include "nbk_tb.svh"

module nbk_merge_tb;
  `include "nbk_defs.vh"

  localparam integer CHANNELS = NBK_NUM_CHANNELS;
  localparam integer GROUP = 8;
  localparam integer RUN_SPAN_MAX = (1 << NBK_RUN_SPAN_W) - 1;
  localparam integer RUN_COUNT_MAX = (1 << NBK_RUN_COUNT_W) - 1;
  localparam integer RELEASE_SLACK = 8;
  localparam integer ENT_W = NBK_ENT_FINE_W;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #5 clk = ~clk;

  logic [      CHANNELS-1:0] head_valid = '0;
  logic [      CHANNELS-1:0] head_ready;
  logic [CHANNELS*ENT_W-1:0] head_data = '0;
  logic [              31:0] now = '0;
  logic [               1:0] epoch = '0;
  logic [              15:0] horizon = 16'(NBK_RST_HORIZON);
  logic                      sync_load = 1'b0;
  logic                      tmark_valid = 1'b0;
  logic [              31:0] tmark_stamp = '0;
  logic [               1:0] tmark_epoch = '0;
  logic                      smark_valid = 1'b0;
  logic [              31:0] smark_delta = '0;
  logic [               6:0] smark_seq = '0;
  logic [               1:0] smark_epoch = '0;
  logic                      rec_valid;
  logic [              63:0] rec_data;
  logic [              31:0] low_water;
  logic [               1:0] low_water_epoch;

  nbk_merge dut (
      .clk            (clk),
      .rst            (rst),
      .s_head_valid   (head_valid),
      .s_head_ready   (head_ready),
      .s_head_data    (head_data),
      .now            (now),
      .epoch          (epoch),
      .horizon        (horizon),
      .sync_load      (sync_load),
      .s_tmark_valid  (tmark_valid),
      .s_tmark_stamp  (tmark_stamp),
      .s_tmark_epoch  (tmark_epoch),
      .s_smark_valid  (smark_valid),
      .s_smark_delta  (smark_delta),
      .s_smark_seq    (smark_seq),
      .s_smark_epoch  (smark_epoch),
      .m_rec_valid    (rec_valid),
      .m_rec_data     (rec_data),
      .low_water      (low_water),
      .low_water_epoch(low_water_epoch)
  );

  nbk_tb_watchdog #(.DEFAULT_CYCLES(400000)) watchdog (.clk(clk));

  // A hit waiting for its conversions, or an entry in a channel FIFO
  typedef struct {
    logic [ENT_W-1:0] data;
    int epoch;
    longint stamp_cycle;
    longint done_cycle;
    int samples;
    int next_sample;
  } entry_t;

  typedef struct {
    bit open;
    logic [31:0] first;
    logic [31:0] last;
    int count;
    int epoch;
    longint first_cycle;
  } run_t;

  typedef struct {
    logic [63:0] record;
    int epoch;
  } marker_t;

  entry_t             staged                    [CHANNELS] [$];
  entry_t             fifo                      [CHANNELS] [$];
  entry_t             expect_q                  [CHANNELS] [$];
  run_t               run                       [CHANNELS];
  longint             channel_free              [CHANNELS];
  int                 burst_left                [CHANNELS];
  longint             last_cycle                [CHANNELS];
  int                 last_q                    [CHANNELS];

  // Loops over channels use a variable bound so that Verilator keeps them rolled
  int                 channel_count = CHANNELS;
  marker_t            time_markers              [       $];
  marker_t            sync_markers              [       $];

  string              test_name;
  int unsigned        seed;
  longint             cycle = 0;
  int                 epoch_count = 0;
  int                 sync_sequence = 0;

  // Stimulus knobs
  int                 hit_per_mille = 4;
  int                 burst_per_mille = 0;
  int                 synthetic_run_percent = 1;
  int                 max_samples = 4;

  // Fine time: the format of the current epoch, and the stricter order checks
  // of the fine test (every tie broken by channel, not only inside a group)
  bit                 fine_on = 1'b0;
  bit                 full_order = 1'b0;

  // In-progress multi-sample hit
  int                 active_channel = -1;

  // Low-water history: newest mark seen records_before this cycle
  bit                 water_seen = 1'b0;
  int                 water_max_epoch;
  logic        [31:0] water_max_stamp;
  int                 water_same_cycle = 0;

  // Results
  int records_out = 0, hits_in = 0, runs_in = 0, drops_in = 0, equal_ties = 0;
  int markers_out = 0;
  int fine_ties = 0, runs_behind_larger_q = 0, fine_records = 0, cross_group_ties = 0;
  int q_seen           [4] = '{0, 0, 0, 0};
  int stall_cycles = 0;
  longint first_out = -1, last_out = -1;

  function automatic int signed_diff(logic [31:0] a, logic [31:0] b);
    return int'(a - b);
  endfunction

  // Order key compare: negative when (ea, sa) is older than (eb, sb)
  function automatic int compare_key(int ea, logic [31:0] sa, int eb, logic [31:0] sb);
    if (ea != eb) return (ea < eb) ? -1 : 1;
    return signed_diff(sa, sb) < 0 ? -1 : (sa == sb ? 0 : 1);
  endfunction

  // Full order key: epoch, stamp, fine time, then channel
  function automatic int compare_fine(int ea, logic [31:0] sa, int qa, int ca, int eb,
                                      logic [31:0] sb, int qb, int cb);
    int order = compare_key(ea, sa, eb, sb);
    if (order != 0) return order;
    if (qa != qb) return (qa < qb) ? -1 : 1;
    if (ca != cb) return (ca < cb) ? -1 : 1;
    return 0;
  endfunction

  function automatic logic [31:0] entry_stamp(entry_t item);
    return item.data[NBK_ENT_STAMP_HI:NBK_ENT_STAMP_LO];
  endfunction

  // Runs and hits stamped without fine time order with fine time 0
  function automatic int entry_q(entry_t item);
    if (item.data[NBK_ENT_RUN] || !item.data[NBK_ENT_FINE]) return 0;
    return int'(item.data[NBK_ENT_Q_HI:NBK_ENT_Q_LO]);
  endfunction

  function automatic int epoch_of_field(logic [1:0] field);
    for (int k = epoch_count; k >= 0 && k > epoch_count - 4; k--) if (2'(k) == field) return k;
    return -1;
  endfunction

  // Records an entry leaves as
  function automatic logic [63:0] entry_record(entry_t item, int channel, int sample);
    logic [     63:0] value = '0;
    logic [ENT_W-1:0] data = item.data;
    value[NBK_REC_EPOCH_HI:NBK_REC_EPOCH_LO] = data[NBK_ENT_EPOCH_HI:NBK_ENT_EPOCH_LO];
    value[NBK_REC_STAMP_HI:NBK_REC_STAMP_LO] = data[NBK_ENT_STAMP_HI:NBK_ENT_STAMP_LO];
    if (data[NBK_ENT_RUN]) begin
      value[NBK_REC_KIND_HI:NBK_REC_KIND_LO]   = NBK_REC_RUN;
      value[NBK_REC_SPAN_HI:NBK_REC_SPAN_LO]   = data[NBK_ENT_PAYLOAD_LO+:NBK_RUN_SPAN_W];
      value[NBK_REC_COUNT_HI:NBK_REC_COUNT_LO] = data[NBK_ENT_COUNT_HI:NBK_ENT_COUNT_LO];
    end else begin
      value[NBK_REC_KIND_HI:NBK_REC_KIND_LO]       = NBK_REC_HIT;
      value[NBK_REC_CHANNEL_HI:NBK_REC_CHANNEL_LO] = 6'(channel);
      value[NBK_REC_CODE_HI:NBK_REC_CODE_LO]       = data[NBK_ENT_PAYLOAD_LO+8*sample+:8];
      value[NBK_REC_SAMPLE_HI:NBK_REC_SAMPLE_LO]   = 2'(sample);
      value[NBK_REC_Q_HI:NBK_REC_Q_LO]             = data[NBK_ENT_Q_HI:NBK_ENT_Q_LO];
      value[NBK_REC_FINE]                          = data[NBK_ENT_FINE];
    end
    return value;
  endfunction

  // Channel side: hits, conversions, FIFO and drop runs
  // A fine-format hit takes a random q unless one is given
  function automatic void start_hit(int channel, int samples, int done_after, int q = -1);
    entry_t item;
    longint deadline = cycle + int'(horizon) - 1;
    item.data = '0;
    if (fine_on) begin
      if (q < 0) q = $urandom_range(3);
      // A channel writes the hits of one stamp in q order
      if (last_cycle[channel] == cycle && q < last_q[channel]) q = last_q[channel];
      last_cycle[channel]                  = cycle;
      last_q[channel]                      = q;
      item.data[NBK_ENT_FINE]              = 1'b1;
      item.data[NBK_ENT_Q_HI:NBK_ENT_Q_LO] = 2'(q);
    end
    item.data[NBK_ENT_STAMP_HI:NBK_ENT_STAMP_LO]     = now;
    item.data[NBK_ENT_EPOCH_HI:NBK_ENT_EPOCH_LO]     = 2'(epoch_count);
    item.data[NBK_ENT_NSAMP_HI:NBK_ENT_NSAMP_LO]     = 2'(samples - 1);
    item.data[NBK_ENT_PAYLOAD_HI:NBK_ENT_PAYLOAD_LO] = $urandom;
    item.epoch                                       = epoch_count;
    item.stamp_cycle                                 = cycle;
    item.samples                                     = samples;
    item.next_sample                                 = 0;
    item.done_cycle                                  = cycle + done_after;
    if (staged[channel].size() > 0 && staged[channel][$].done_cycle > item.done_cycle)
      item.done_cycle = staged[channel][$].done_cycle;
    if (item.done_cycle > deadline) item.done_cycle = deadline;
    staged[channel].push_back(item);
    channel_free[channel] = item.done_cycle + 2;
    hits_in++;
  endfunction

  function automatic void push_entry(int channel, entry_t item);
    fifo[channel].push_back(item);
    expect_q[channel].push_back(item);
    `NBK_CHECK(
        cycle <= item.stamp_cycle + int'(horizon) - 1, $sformatf(
        "stimulus: channel %0d entry of cycle %0d missed its deadline", channel, item.stamp_cycle));
  endfunction

  function automatic void write_run(int channel);
    entry_t        item;
    logic   [31:0] span = run[channel].last - run[channel].first;
    item.data = '0;
    item.data[NBK_ENT_RUN] = 1'b1;
    item.data[NBK_ENT_STAMP_HI:NBK_ENT_STAMP_LO] = run[channel].first;
    item.data[NBK_ENT_EPOCH_HI:NBK_ENT_EPOCH_LO] = 2'(run[channel].epoch);
    item.data[NBK_ENT_PAYLOAD_LO+:NBK_RUN_SPAN_W] = (span > RUN_SPAN_MAX) ? RUN_SPAN_MAX : NBK_RUN_SPAN_W'(span);
    item.data[NBK_ENT_COUNT_HI:NBK_ENT_COUNT_LO] = NBK_RUN_COUNT_W'(run[channel].count);
    item.epoch = run[channel].epoch;
    item.stamp_cycle = run[channel].first_cycle;
    item.samples = 1;
    item.next_sample = 0;
    run[channel].open = 1'b0;
    push_entry(channel, item);
    runs_in++;
  endfunction

  // A made-up run entry with full-width fields, standing for a long overload
  function automatic void push_synthetic_run(int channel, entry_t hit);
    entry_t item = hit;
    item.data[NBK_ENT_RUN] = 1'b1;
    item.data[NBK_ENT_Q_HI:NBK_ENT_Q_LO] = '0;
    item.data[NBK_ENT_FINE] = 1'b0;
    item.data[NBK_ENT_NSAMP_HI:NBK_ENT_NSAMP_LO] = '0;
    item.data[NBK_ENT_PAYLOAD_HI:NBK_ENT_PAYLOAD_LO] = '0;
    item.data[NBK_ENT_PAYLOAD_LO+:NBK_RUN_SPAN_W] = NBK_RUN_SPAN_W'($urandom);
    item.data[NBK_ENT_COUNT_HI:NBK_ENT_COUNT_LO] =
        NBK_RUN_COUNT_W'($urandom_range(RUN_COUNT_MAX, 1));
    item.samples = 1;
    push_entry(channel, item);
    runs_in++;
  endfunction

  function automatic void channel_cycle(int channel);
    while (staged[channel].size() > 0 && staged[channel][0].done_cycle <= cycle) begin
      entry_t item = staged[channel].pop_front();
      if (run[channel].open || fifo[channel].size() >= NBK_CHANNEL_FIFO_DEPTH) begin
        drops_in++;
        if (!run[channel].open) begin
          run[channel].open        = 1'b1;
          run[channel].first       = entry_stamp(item);
          run[channel].count       = 0;
          run[channel].epoch       = item.epoch;
          run[channel].first_cycle = item.stamp_cycle;
        end
        run[channel].last = entry_stamp(item);
        if (run[channel].count < RUN_COUNT_MAX) run[channel].count++;
      end else if ($urandom_range(99) < synthetic_run_percent) begin
        push_synthetic_run(channel, item);
      end else begin
        push_entry(channel, item);
      end
    end
    if (run[channel].open && NBK_CHANNEL_FIFO_DEPTH - fifo[channel].size() >= 2) begin
      if (fifo[channel].size() > 0 && entry_stamp(
              fifo[channel][$]
          ) == run[channel].first && entry_q(
              fifo[channel][$]
          ) > 0)
        runs_behind_larger_q++;
      write_run(channel);
    end
  endfunction

  // Oldest thing each channel can still deliver
  function automatic bit channel_oldest(int channel, output int e, output logic [31:0] stamp,
                                        output int q);
    q = 0;
    if (expect_q[channel].size() > 0) begin
      e     = expect_q[channel][0].epoch;
      stamp = entry_stamp(expect_q[channel][0]);
      q     = entry_q(expect_q[channel][0]);
      return 1'b1;
    end
    if (run[channel].open) begin
      e     = run[channel].epoch;
      stamp = run[channel].first;
      return 1'b1;
    end
    if (staged[channel].size() > 0) begin
      e     = staged[channel][0].epoch;
      stamp = entry_stamp(staged[channel][0]);
      q     = entry_q(staged[channel][0]);
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // Output side
  function automatic void check_water(int e, logic [31:0] stamp, string what);
    if (water_seen)
      `NBK_CHECK(compare_key(water_max_epoch, water_max_stamp, e, stamp) <= 0, $sformatf(
                 "%s (epoch %0d stamp 'h%08h) older than an earlier low-water mark (epoch %0d 'h%08h)",
                 what,
                 e,
                 stamp,
                 water_max_epoch,
                 water_max_stamp));
  endfunction

  task automatic check_record(logic [63:0] record);
    logic [ 1:0] kind = record[NBK_REC_KIND_HI:NBK_REC_KIND_LO];
    logic [31:0] stamp = record[NBK_REC_STAMP_HI:NBK_REC_STAMP_LO];
    int          e = epoch_of_field(record[NBK_REC_EPOCH_HI:NBK_REC_EPOCH_LO]);
    int          channel = -1;
    int          q;
    bit          is_marker = kind == NBK_REC_TIME_MARKER || kind == NBK_REC_SYNC_MARKER;

    records_out++;
    if (first_out < 0) first_out = cycle;
    last_out = cycle;

    // The rest of a multi-sample hit comes first, on consecutive cycles
    if (active_channel >= 0) begin
      entry_t item = expect_q[active_channel][0];
      `NBK_CHECK_EQ(record, entry_record(item, active_channel, item.next_sample), $sformatf(
                    "sample %0d of the hit on channel %0d", item.next_sample, active_channel));
      expect_q[active_channel][0].next_sample++;
      if (expect_q[active_channel][0].next_sample == item.samples) begin
        void'(expect_q[active_channel].pop_front());
        active_channel = -1;
      end
      return;
    end

    if (kind == NBK_REC_SYNC_MARKER) begin
      if (sync_markers.size() == 0) begin
        `NBK_ERROR($sformatf("sync marker 'h%016h with none due", record));
        return;
      end
      `NBK_CHECK_EQ(record, sync_markers[0].record, "sync marker");
      for (int c = 0; c < channel_count; c++) begin
        int ce, cq;
        logic [31:0] cs;
        if (channel_oldest(c, ce, cs, cq))
          `NBK_CHECK(
              ce >= sync_markers[0].epoch, $sformatf(
              "sync marker ahead of channel %0d record of epoch %0d stamp 'h%08h", c, ce, cs));
      end
      void'(sync_markers.pop_front());
      markers_out++;
      return;
    end

    if (e < 0) begin
      `NBK_ERROR($sformatf("record 'h%016h has an epoch not in use", record));
      return;
    end
    check_water(e, stamp, "record");
    if (sync_markers.size() > 0)
      `NBK_CHECK(e < sync_markers[0].epoch, $sformatf(
                 "record of epoch %0d ahead of its sync marker", e));

    if (kind == NBK_REC_TIME_MARKER) begin
      if (time_markers.size() == 0) begin
        `NBK_ERROR($sformatf("time marker 'h%016h with none due", record));
        return;
      end
      `NBK_CHECK_EQ(record, time_markers[0].record, "time marker");
      // Marker wins ties: no record of its stamp or older may remain
      for (int c = 0; c < channel_count; c++) begin
        int ce, cq;
        logic [31:0] cs;
        if (channel_oldest(c, ce, cs, cq))
          `NBK_CHECK(compare_key(ce, cs, e, stamp) >= 0, $sformatf(
                     "time marker 'h%08h ahead of channel %0d record 'h%08h", stamp, c, cs));
      end
      void'(time_markers.pop_front());
      markers_out++;
      return;
    end

    // Which channel: hits carry it, a run must match a channel's head
    if (kind == NBK_REC_HIT) begin
      channel = int'(record[NBK_REC_CHANNEL_HI:NBK_REC_CHANNEL_LO]);
    end else begin
      for (int c = 0; c < channel_count && channel < 0; c++)
      if (expect_q[c].size() > 0 && expect_q[c][0].data[NBK_ENT_RUN] && entry_record(
              expect_q[c][0], c, 0
          ) == record)
        channel = c;
    end
    if (channel < 0 || expect_q[channel].size() == 0) begin
      `NBK_ERROR($sformatf("record 'h%016h matches no channel head", record));
      return;
    end
    `NBK_CHECK_EQ(record, entry_record(expect_q[channel][0], channel, 0), $sformatf(
                  "next record of channel %0d", channel));

    // Released no earlier than stamp + HORIZON + 1
    if (e == epoch_count)
      `NBK_CHECK(
          signed_diff(now - 32'(horizon), stamp) > 0, $sformatf(
          "channel %0d record 'h%08h left at 'h%08h, inside the horizon", channel, stamp, now));

    // Nothing older anywhere; equal stamps in one group leave by channel
    if (time_markers.size() > 0)
      `NBK_CHECK(
          compare_key(
          e, stamp, time_markers[0].epoch, time_markers[0].record[NBK_REC_STAMP_HI:NBK_REC_STAMP_LO]
          ) < 0, $sformatf("channel %0d record 'h%08h ahead of the time marker", channel, stamp));
    q = entry_q(expect_q[channel][0]);
    if (kind == NBK_REC_HIT && record[NBK_REC_FINE]) begin
      fine_records++;
      q_seen[q]++;
    end
    for (int c = 0; c < channel_count; c++) begin
      int ce, cq;
      logic [31:0] cs;
      if (c != channel && channel_oldest(c, ce, cs, cq)) begin
        int order = compare_key(ce, cs, e, stamp);
        `NBK_CHECK(order >= 0, $sformatf(
                   "channel %0d record 'h%08h (epoch %0d) left ahead of channel %0d 'h%08h (epoch %0d)",
                   channel,
                   stamp,
                   e,
                   c,
                   cs,
                   ce
                   ));
        if (order == 0 && (cq != q)) begin
          fine_ties++;
          `NBK_CHECK(cq > q, $sformatf(
                     "equal stamp 'h%08h: channel %0d q %0d left ahead of channel %0d q %0d",
                     stamp,
                     channel,
                     q,
                     c,
                     cq
                     ));
        end else if (order == 0) begin
          equal_ties++;
          if (c / GROUP != channel / GROUP) cross_group_ties++;
          if (full_order || c / GROUP == channel / GROUP)
            `NBK_CHECK(c > channel, $sformatf(
                       "equal stamp 'h%08h and q %0d: channel %0d left ahead of channel %0d",
                       stamp,
                       q,
                       channel,
                       c));
        end
      end
    end

    if (expect_q[channel][0].samples > 1) begin
      expect_q[channel][0].next_sample = 1;
      active_channel                   = channel;
    end else begin
      void'(expect_q[channel].pop_front());
    end
  endtask

  // Cycles in which a record was due and none came
  function automatic void count_stall();
    for (int c = 0; c < channel_count; c++) begin
      if (fifo[c].size() > 0 && fifo[c][0].epoch == epoch_count && signed_diff(
              now - 32'(horizon) - 32'(RELEASE_SLACK), entry_stamp(fifo[c][0])
          ) > 0) begin
        stall_cycles++;
        return;
      end
    end
  endfunction

  task automatic observe();
    if (active_channel >= 0 && rec_valid !== 1'b1)
      `NBK_ERROR($sformatf(
                 "multi-sample hit on channel %0d broken by an idle cycle", active_channel));
    if (rec_valid === 1'b1) check_record(rec_data);
    else if (rec_valid !== 1'b0) `NBK_ERROR("m_rec_valid unknown");
    else count_stall();

    for (int c = 0; c < channel_count; c++) begin
      if (head_valid[c] && head_ready[c] === 1'b1) void'(fifo[c].pop_front());
      else if (!head_valid[c] && head_ready[c] === 1'b1) begin
        // ready without valid takes nothing
      end
    end

    // Low-water mark of this cycle joins the history after the check
    begin
      int e = epoch_of_field(low_water_epoch);
      bit passed;
      if (^{low_water, low_water_epoch} === 1'bx || e < 0) begin
        `NBK_ERROR($sformatf(
                   "low-water mark unknown or of an unused epoch ('h%0h epoch %0d)",
                   low_water,
                   low_water_epoch
                   ));
      end else begin
        if (rec_valid === 1'b1 && rec_data[NBK_REC_KIND_HI:NBK_REC_KIND_LO] != NBK_REC_SYNC_MARKER &&
            compare_key(
                e,
                low_water,
                epoch_of_field(
                    rec_data[NBK_REC_EPOCH_HI:NBK_REC_EPOCH_LO]
                ),
                rec_data[NBK_REC_STAMP_HI:NBK_REC_STAMP_LO]
            ) > 0)
          water_same_cycle++;
        passed = 1'b1;
        if (e == epoch_count && signed_diff(now - 32'(horizon), low_water) < 0) begin
          `NBK_ERROR($sformatf(
                     "low-water mark 'h%08h newer than now - HORIZON ('h%08h)",
                     low_water,
                     now - 32'(horizon)
                     ));
          passed = 1'b0;
        end
        for (int c = 0; c < channel_count; c++) begin
          int ce, cq;
          logic [31:0] cs;
          if (channel_oldest(c, ce, cs, cq) && compare_key(e, low_water, ce, cs) > 0) begin
            `NBK_ERROR($sformatf(
                       "low-water mark 'h%08h (epoch %0d) newer than channel %0d record 'h%08h (epoch %0d) still to come",
                       low_water,
                       e,
                       c,
                       cs,
                       ce
                       ));
            passed = 1'b0;
          end
        end
        // Only marks that held against every known record join the history
        if (passed && (!water_seen || compare_key(
                e, low_water, water_max_epoch, water_max_stamp
            ) > 0)) begin
          water_max_epoch = e;
          water_max_stamp = low_water;
          water_seen      = 1'b1;
        end
      end
    end
  endtask

  // Time, markers, sync
  task automatic advance(bit do_sync, logic [31:0] jump);
    logic [31:0] next_now = now + 32'd1;
    cycle++;
    tmark_valid <= 1'b0;
    smark_valid <= 1'b0;
    sync_load   <= 1'b0;
    if (do_sync) begin
      marker_t item;
      next_now = next_now + jump;
      epoch_count++;
      sync_sequence++;
      sync_load   <= 1'b1;
      smark_valid <= 1'b1;
      smark_delta <= jump;
      smark_seq   <= 7'(sync_sequence);
      smark_epoch <= 2'(epoch_count);
      item.record                                    = '0;
      item.record[NBK_REC_KIND_HI:NBK_REC_KIND_LO]   = NBK_REC_SYNC_MARKER;
      item.record[NBK_REC_EPOCH_HI:NBK_REC_EPOCH_LO] = 2'(epoch_count);
      item.record[NBK_REC_STAMP_HI:NBK_REC_STAMP_LO] = jump;
      item.record[NBK_REC_SEQ_HI:NBK_REC_SEQ_LO]     = 7'(sync_sequence);
      item.epoch                                     = epoch_count;
      sync_markers.push_back(item);
    end
    now   <= next_now;
    epoch <= 2'(epoch_count);
    if (next_now[NBK_MARKER_SHIFT-1:0] == '0 && !do_sync) begin
      marker_t item;
      item.record                                    = '0;
      item.record[NBK_REC_KIND_HI:NBK_REC_KIND_LO]   = NBK_REC_TIME_MARKER;
      item.record[NBK_REC_EPOCH_HI:NBK_REC_EPOCH_LO] = 2'(epoch_count);
      item.record[NBK_REC_STAMP_HI:NBK_REC_STAMP_LO] = next_now;
      item.epoch                                     = epoch_count;
      time_markers.push_back(item);
      tmark_valid <= 1'b1;
      tmark_stamp <= next_now;
      tmark_epoch <= 2'(epoch_count);
    end
  endtask

  function automatic int random_samples();
    return $urandom_range(max_samples, 1);
  endfunction

  function automatic void random_hits(bit on);
    if (!on) return;
    for (int c = 0; c < channel_count; c++) begin
      if (cycle < channel_free[c]) continue;
      // The fine test makes its drop runs on purpose only. A random run can
      // meet its deadline late behind a burst, which no channel may do.
      if (full_order && staged[c].size() + fifo[c].size() + int'(run[c].open) >= 2) continue;
      if ($urandom_range(999) < hit_per_mille)
        start_hit(c, random_samples(), $urandom_range(int'(horizon) - 1, 1));
    end
    // A short burst on one channel fills its FIFO and opens a drop run
    if ($urandom_range(999) < burst_per_mille)
      burst_left[$urandom_range(CHANNELS-1)] = $urandom_range(9, 5);
    for (int c = 0; c < channel_count; c++) begin
      if (burst_left[c] > 0 && cycle >= channel_free[c]) begin
        start_hit(c, 1, 2);
        channel_free[c] = cycle + 12;
        burst_left[c]--;
      end
    end
  endfunction

  task automatic drive_heads();
    logic [CHANNELS*ENT_W-1:0] data = head_data;
    logic [      CHANNELS-1:0] valid = '0;
    for (int c = 0; c < channel_count; c++) begin
      channel_cycle(c);
      if (fifo[c].size() > 0) begin
        valid[c]             = 1'b1;
        data[ENT_W*c+:ENT_W] = fifo[c][0].data;
      end else begin
        data[ENT_W*c+:ENT_W] = {ENT_W{1'bx}};
      end
    end
    head_valid <= valid;
    head_data  <= data;
  endtask

  task automatic step(bit stimulus_on, bit do_sync = 1'b0, logic [31:0] jump = '0);
    @(posedge clk);
    observe();
    advance(do_sync, jump);
    #1;
    random_hits(stimulus_on);
  endtask

  // Heads follow the hits added in the same cycle
  always @(posedge clk) begin
    #2;
    if (!rst) drive_heads();
  end

  task automatic start_run(logic [31:0] start_time);
    foreach (run[c]) run[c].open = 1'b0;
    foreach (channel_free[c]) channel_free[c] = 0;
    foreach (burst_left[c]) burst_left[c] = 0;
    rst <= 1'b1;
    // The tile time keeps counting through the reset, as the timing unit's does
    for (int k = 8; k >= 0; k--) begin
      now <= start_time - 32'(k);
      @(posedge clk);
    end
    now <= start_time + 32'd1;
    rst <= 1'b0;
  endtask

  task automatic finish_run();
    longint limit = cycle + 4 * int'(horizon) + 4000;
    while (cycle < limit) begin
      bit empty = 1'b1;
      for (int c = 0; c < channel_count; c++)
      if (staged[c].size() + expect_q[c].size() > 0 || run[c].open) empty = 1'b0;
      if (empty && time_markers.size() == 0 && sync_markers.size() == 0 && active_channel < 0)
        break;
      step(1'b0);
    end
    repeat (8) step(1'b0);
    for (int c = 0; c < channel_count; c++) begin
      `NBK_CHECK_EQ(expect_q[c].size() + staged[c].size(), 0, $sformatf(
                    "entries of channel %0d never left", c));
    end
    `NBK_CHECK_EQ(time_markers.size(), 0, "time markers left");
    `NBK_CHECK_EQ(sync_markers.size(), 0, "sync markers left");
    $display(
        "%s: %0d records out, %0d hits in, %0d runs in (%0d hits dropped), %0d markers, %0d equal-stamp ties",
        test_name, records_out, hits_in, runs_in, drops_in, markers_out, equal_ties);
    $display(
        "%s: %0d cycles idle with a record due, %0d low-water marks newer than the record of their own cycle",
        test_name, stall_cycles, water_same_cycle);
  endtask

  // Tests
  task automatic test_random();
    horizon <= 16'(64 + $urandom_range(448));
    start_run(32'h00FF_0000 + $urandom_range(32'h0001_0000));
    hit_per_mille         = 3;
    burst_per_mille       = 30;
    synthetic_run_percent = 1;
    repeat (60000) step(1'b1);
    finish_run();
    `NBK_CHECK(runs_in > 0 && drops_in > 0, "drop runs made");
  endtask

  // Every channel fires in the same cycle, as a cross trigger would
  task automatic all_channels(int samples, int done_after);
    for (int c = 0; c < channel_count; c++)
      start_hit(c, samples, done_after + $urandom_range(int'(horizon) - done_after - 1));
  endtask

  task automatic test_equal_stamps();
    start_run(32'h1000_0000);
    synthetic_run_percent = 0;
    for (int k = 0; k < 24; k++) begin
      step(1'b0);
      all_channels((k % 4) + 1, 1);
      repeat (64 * ((k % 4) + 1) + 40) step(1'b0);
    end
    finish_run();
    `NBK_CHECK(equal_ties > 0, "equal stamps met");
  endtask

  task automatic test_wrap();
    start_run(32'hFFFF_FFFF - 32'd3000);
    hit_per_mille   = 5;
    burst_per_mille = 10;
    repeat (12000) step(1'b1);
    finish_run();
    `NBK_CHECK_EQ(markers_out, 1, "time marker at the wrap");
  endtask

  task automatic test_backlog();
    int records_before;
    real rate, worst = 2.0;
    start_run(32'h2000_0000);
    synthetic_run_percent = 0;
    for (int k = 0; k < 6; k++) begin
      step(1'b0);
      records_before = records_out;
      first_out      = -1;
      // Four hits on every channel inside the horizon, then quiet
      for (int h = 0; h < NBK_CHANNEL_FIFO_DEPTH; h++) begin
        for (int c = 0; c < channel_count; c++)
        start_hit(c, (k % 2) ? 2 : 1, 1 + $urandom_range(3));
        repeat (6) step(1'b0);
      end
      repeat (2200) step(1'b0);
      rate = real'(records_out - records_before) / real'(last_out - first_out + 1);
      $display("backlog: burst %0d, %0d records in %0d cycles, %0.3f records a cycle", k,
               records_out - records_before, last_out - first_out + 1, rate);
      if (rate < worst) worst = rate;
    end
    finish_run();
    `NBK_CHECK_EQ(stall_cycles, 0, "cycles without a record while one was due");
    `NBK_CHECK(worst >= 1.0, $sformatf("sustained rate %0.3f records a cycle", worst));
  endtask

  task automatic test_markers();
    longint boundary;
    start_run(32'h0300_0000 - 32'd1500);
    synthetic_run_percent = 0;
    hit_per_mille         = 2;
    // Bursts on and around the marker stamp
    while (now != 32'h0300_0000 - 32'd20) step(1'b1);
    all_channels(4, 1);
    while (now != 32'h0300_0000 - 32'd1) step(1'b1);
    for (int c = 0; c < channel_count; c += 3) start_hit(c, 1, 5);
    step(1'b1);
    for (int c = 1; c < channel_count; c += 3) start_hit(c, 2, 5);
    step(1'b1);
    for (int c = 2; c < channel_count; c += 3) start_hit(c, 1, 5);
    repeat (400) step(1'b1);

    // A sync with records pending, landing just records_before the next marker
    repeat (2) begin
      repeat (30) step(1'b1);
      all_channels(2, int'(horizon) / 2);
      repeat (5) step(1'b1);
      step(1'b1, 1'b1, (32'h0400_0000 - 32'd200) - now - 32'd1);
      all_channels(1, 2);
      repeat (600) step(1'b1);
    end

    // Two syncs close together, one jumping back
    all_channels(1, int'(horizon) - 2);
    step(1'b1, 1'b1, 32'd5000);
    repeat (100) step(1'b1);
    step(1'b1, 1'b1, -32'd20000);
    repeat (2000) step(1'b1);
    finish_run();
    `NBK_CHECK(markers_out >= 4, "markers left");
  endtask

  // Two hits of one stamp on a channel whose FIFO has one slot left: the
  // first takes the slot with q > 0 and the second opens a run of that stamp
  // The older entries are 8 cycles apart, so that two of them leave in time
  // for the run to meet its deadline.
  task automatic run_behind_larger_q();
    int first_q = $urandom_range(3, 1);
    int channel = $urandom_range(CHANNELS - 1);
    while (staged[channel].size() + fifo[channel].size() > 0 || run[channel].open ||
           cycle < channel_free[channel]) begin
      step(1'b1);
      channel = $urandom_range(CHANNELS - 1);
    end
    for (int k = 0; k < NBK_CHANNEL_FIFO_DEPTH - 1; k++) begin
      start_hit(channel, 1, 1);
      channel_free[channel] = cycle + 64;
      repeat (8) step(1'b1);
    end
    start_hit(channel, random_samples(), 1, first_q);
    start_hit(channel, 1, 2);
    channel_free[channel] = cycle + 64;
    // Other channels on the same stamp with every q
    for (int c = 0; c < channel_count; c++)
      if (c != channel && $urandom_range(3) == 0)
        start_hit(c, random_samples(), 1 + $urandom_range(int'(horizon) - 2));
  endtask

  task automatic test_fine();
    logic [31:0] marker = 32'h0500_0000;
    full_order = 1'b1;
    fine_on    = 1'b1;
    horizon <= 16'(96 + $urandom_range(64));
    start_run(marker - 32'd30000);
    synthetic_run_percent = 0;
    hit_per_mille         = 3;
    burst_per_mille       = 0;

    // Equal stamps on every channel with random q, and runs behind a larger q
    // Each burst drains before the next run is made, so that the run's older
    // entries are not held behind it and the run meets its deadline.
    for (int k = 0; k < 12; k++) begin
      repeat (100) step(1'b1);
      all_channels(random_samples(), 1);
      repeat (2 * int'(horizon) + 300) step(1'b1);
      run_behind_larger_q();
    end

    // Fine time off for one epoch, then on again
    repeat (300) step(1'b1);
    fine_on = 1'b0;
    step(1'b1, 1'b1, 32'd700);
    repeat (100) step(1'b1);
    all_channels(random_samples(), 1);
    repeat (2 * int'(horizon) + 300) step(1'b1);
    run_behind_larger_q();
    repeat (600) step(1'b1);
    fine_on = 1'b1;
    step(1'b1, 1'b1, (marker - 32'd1000) - now - 32'd1);
    all_channels(random_samples(), 1);
    repeat (600) step(1'b1);

    // The time marker against fine hits on the stamps around it
    while (now != marker - 32'd2) step(1'b1);
    for (int c = 0; c < channel_count; c += 2) start_hit(c, random_samples(), 3, 3);
    step(1'b1);
    all_channels(random_samples(), 2);
    step(1'b1);
    for (int c = 1; c < channel_count; c += 2) start_hit(c, 1, 2);
    repeat (2 * int'(horizon) + 700) step(1'b1);
    for (int k = 0; k < 4; k++) begin
      run_behind_larger_q();
      repeat (300) step(1'b1);
    end
    finish_run();

    $display(
        "%s: fine records by q %0d %0d %0d %0d, %0d ties decided by q, %0d ties across groups, %0d runs behind a larger q",
        test_name, q_seen[0], q_seen[1], q_seen[2], q_seen[3], fine_ties, cross_group_ties,
        runs_behind_larger_q);
    foreach (q_seen[q]) `NBK_CHECK(q_seen[q] > 0, $sformatf("fine records with q %0d", q));
    `NBK_CHECK(fine_ties > 0, "equal stamps decided by q");
    `NBK_CHECK(cross_group_ties > 0, "equal stamps and q across groups");
    `NBK_CHECK(runs_behind_larger_q > 0, "a run behind an entry of its stamp with a larger q");
    `NBK_CHECK(fine_records < hits_in, "hits without fine time");
    `NBK_CHECK(markers_out >= 3, "markers left");
  endtask

  initial begin
    seed                    = nbk_tb_pkg::tb_seed();
    nbk_tb_pkg::error_limit = 200;
    void'($urandom(seed));
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    case (test_name)
      "random":       test_random();
      "equal_stamps": test_equal_stamps();
      "wrap":         test_wrap();
      "backlog":      test_backlog();
      "markers":      test_markers();
      "fine":         test_fine();
      default:        `NBK_ERROR({"unknown test ", test_name});
    endcase
    `NBK_FINISH;
  end

endmodule
