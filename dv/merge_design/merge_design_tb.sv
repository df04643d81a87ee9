// Merge smoke test: random heads on every channel, against a sorted copy.
// With +fine=N, N percent of the hits carry fine time, equal stamps are
// ordered by fine time and then channel, and +behind=N puts a drop run of the
// same stamp right behind N percent of the hits with a nonzero fine time.
module nbk_merge_design_tb;

  `include "nbk_tb.svh"
  `include "nbk_defs.vh"

  localparam int CHANNELS = NBK_NUM_CHANNELS;
  localparam int GROUP = 8;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  nbk_tb_watchdog u_watchdog (.clk(clk));

  // DUT
  logic                               rst = 1'b1;
  logic [               CHANNELS-1:0] head_valid;
  wire  [               CHANNELS-1:0] head_ready;
  logic [CHANNELS*NBK_ENT_FINE_W-1:0] head_data;
  logic [             NBK_TIME_W-1:0] now;
  logic [            NBK_EPOCH_W-1:0] epoch;
  logic [                NBK_H_W-1:0] horizon;
  logic                               sync_load;
  logic                               tmark_valid;
  logic [             NBK_TIME_W-1:0] tmark_stamp;
  logic [            NBK_EPOCH_W-1:0] tmark_epoch;
  logic                               smark_valid;
  logic [             NBK_TIME_W-1:0] smark_delta;
  logic [          NBK_TRIG_ID_W-1:0] smark_seq;
  logic [            NBK_EPOCH_W-1:0] smark_epoch;
  wire                                rec_valid;
  wire  [              NBK_REC_W-1:0] rec_data;
  wire  [             NBK_TIME_W-1:0] low_water;
  wire  [            NBK_EPOCH_W-1:0] low_water_epoch;

  nbk_merge #(
      .NUM_CHANNELS(CHANNELS)
  ) dut (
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

  // One record the merge must deliver. The order key is the epoch count,
  // the cycle of the stamp, a class (sync marker, time marker, record), the
  // fine time and the channel. A drop run right behind a hit of its own
  // channel takes that hit's key, after its samples.
  typedef struct {
    int unsigned epoch_count;
    longint      cycle;
    int          rank;
    int          channel;
    int sample;
    logic [63:0] record;
    int          q;
  } expected_t;

  // A channel FIFO entry and the cycle it appears in the FIFO
  typedef struct {
    logic [NBK_ENT_FINE_W-1:0] entry;
    longint                    visible;
  } pending_t;

  localparam int RANK_SYNC = 0;
  localparam int RANK_TIME = 1;
  localparam int RANK_RECORD = 2;

  expected_t          expected         [       $];
  expected_t          delivered        [       $];
  pending_t           fifo             [CHANNELS]     [$];
  longint             last_visible     [CHANNELS];
  longint             last_stamp_cycle [CHANNELS];

  // Tile time bookkeeping, per cycle
  longint             cycle;
  logic        [31:0] tile;
  int unsigned        epoch_count;
  longint             epoch_start_cycle[int unsigned];
  logic        [31:0] epoch_start_tile [int unsigned];

  // Test knobs
  int                 h_ticks;
  int                 h_now;
  int                 shrink_cycle;
  int                 run_cycles;
  int                 event_percent;
  int                 sync_cycle;
  int                 busy_sync_cycle;
  logic        [31:0] sync_jump;
  logic        [31:0] start_tile;
  bit                 jump_to_marker;
  int                 fine_percent;
  int                 behind_percent;
  int                 behind_runs;

  // Cycle of a stamp of a given epoch count
  function automatic longint stamp_cycle(int unsigned count, logic [31:0] stamp);
    logic [31:0] offset;
    offset = stamp - epoch_start_tile[count];
    return epoch_start_cycle[count] + longint'($signed(offset));
  endfunction

  function automatic int unsigned count_of_epoch(logic [1:0] value);
    logic [1:0] age;
    age = epoch - value;
    return epoch_count - 32'(age);
  endfunction

  // Key comparison: a goes strictly before b
  function automatic bit key_before(expected_t a, expected_t b);
    if (a.epoch_count != b.epoch_count) return a.epoch_count < b.epoch_count;
    if (a.rank == RANK_SYNC || b.rank == RANK_SYNC) return a.rank < b.rank;
    if (a.cycle != b.cycle) return a.cycle < b.cycle;
    if (a.rank != b.rank) return a.rank < b.rank;
    if (a.q != b.q) return a.q < b.q;
    if (a.channel != b.channel) return a.channel < b.channel;
    return a.sample < b.sample;
  endfunction

  function automatic bit same_block(expected_t a, expected_t b);
    if (a.epoch_count != b.epoch_count || a.rank != b.rank) return 0;
    return (a.rank == RANK_SYNC) || (a.cycle == b.cycle);
  endfunction

  // Entries and records, built from the layouts in the shared header
  function automatic logic [NBK_ENT_FINE_W-1:0] hit_entry(
      logic [31:0] stamp, logic [1:0] ep, int samples, logic [31:0] codes, bit fine = 0, int q = 0);
    logic [NBK_ENT_FINE_W-1:0] value = '0;
    value[NBK_ENT_STAMP_HI:NBK_ENT_STAMP_LO]     = stamp;
    value[NBK_ENT_EPOCH_HI:NBK_ENT_EPOCH_LO]     = ep;
    value[NBK_ENT_NSAMP_HI:NBK_ENT_NSAMP_LO]     = 2'(samples - 1);
    value[NBK_ENT_PAYLOAD_HI:NBK_ENT_PAYLOAD_LO] = codes;
    value[NBK_ENT_Q_HI:NBK_ENT_Q_LO]             = 2'(q);
    value[NBK_ENT_FINE]                          = fine;
    return value;
  endfunction

  function automatic logic [NBK_ENT_FINE_W-1:0] run_entry(
      logic [31:0] stamp, logic [1:0] ep, logic [NBK_RUN_SPAN_W-1:0] span, logic [9:0] count);
    logic [NBK_ENT_FINE_W-1:0] value = '0;
    value[NBK_ENT_RUN]                        = 1'b1;
    value[NBK_ENT_STAMP_HI:NBK_ENT_STAMP_LO]  = stamp;
    value[NBK_ENT_EPOCH_HI:NBK_ENT_EPOCH_LO]  = ep;
    value[NBK_ENT_PAYLOAD_LO+:NBK_RUN_SPAN_W] = span;
    value[NBK_ENT_COUNT_HI:NBK_ENT_COUNT_LO]  = count;
    return value;
  endfunction

  function automatic logic [63:0] hit_record(logic [31:0] stamp, logic [1:0] ep, int channel,
                                             int sample, logic [7:0] code, bit fine = 0, int q = 0);
    logic [63:0] value = '0;
    value[11:10]                                 = 2'(q);
    value[9]                                     = fine;
    value[NBK_REC_KIND_HI:NBK_REC_KIND_LO]       = NBK_REC_HIT;
    value[NBK_REC_EPOCH_HI:NBK_REC_EPOCH_LO]     = ep;
    value[NBK_REC_STAMP_HI:NBK_REC_STAMP_LO]     = stamp;
    value[NBK_REC_CHANNEL_HI:NBK_REC_CHANNEL_LO] = 6'(channel);
    value[NBK_REC_CODE_HI:NBK_REC_CODE_LO]       = code;
    value[NBK_REC_SAMPLE_HI:NBK_REC_SAMPLE_LO]   = 2'(sample);
    return value;
  endfunction

  // A drop run right behind a hit, in the same FIFO and with the same stamp
  task automatic add_behind(int channel, longint visible, int q);
    logic      [NBK_RUN_SPAN_W-1:0] span = NBK_RUN_SPAN_W'($urandom());
    logic      [               9:0] count = 10'($urandom_range(1023, 1));
    expected_t                      item;
    fifo[channel].push_back('{run_entry(tile, 2'(epoch_count), span, count), visible});
    item.epoch_count                               = epoch_count;
    item.cycle                                     = cycle;
    item.rank                                      = RANK_RECORD;
    item.channel                                   = channel;
    item.q                                         = q;
    item.sample                                    = NBK_MAX_SAMPLES;
    item.record                                    = '0;
    item.record[NBK_REC_KIND_HI:NBK_REC_KIND_LO]   = NBK_REC_RUN;
    item.record[NBK_REC_EPOCH_HI:NBK_REC_EPOCH_LO] = 2'(epoch_count);
    item.record[NBK_REC_STAMP_HI:NBK_REC_STAMP_LO] = tile;
    item.record[NBK_REC_SPAN_HI:NBK_REC_SPAN_LO]   = span;
    item.record[NBK_REC_COUNT_HI:NBK_REC_COUNT_LO] = count;
    expected.push_back(item);
    behind_runs++;
  endtask

  // Add one hit or run on a channel, stamped in the current cycle. In the
  // fine-time runs, force_q of 0 to 3 gives a hit with that fine time, and
  // force_behind a drop run behind it when that is not 0.
  task automatic add_entry(int channel, int timing = 0, int force_q = -1, bit force_behind = 0);
    int               samples;
    logic      [31:0] codes;
    longint           visible;
    expected_t        item;
    bit               fine;
    int               q;

    // Visible within H - 1 cycles of the stamp, in FIFO order
    case (timing)
      1:       visible = cycle + 1;
      2:       visible = cycle + longint'(h_now) - 1;
      default: visible = cycle + 1 + longint'($urandom_range(h_now - 2));
    endcase
    if (visible < last_visible[channel]) visible = last_visible[channel];
    last_visible[channel]     = visible;
    last_stamp_cycle[channel] = cycle;

    item.epoch_count          = epoch_count;
    item.cycle                = cycle;
    item.rank                 = RANK_RECORD;
    item.channel              = channel;
    item.q                    = 0;

    if (force_q < 0 && $urandom_range(19) == 0) begin
      logic [NBK_RUN_SPAN_W-1:0] span = NBK_RUN_SPAN_W'($urandom());
      logic [               9:0] count = 10'($urandom_range(1023, 1));
      fifo[channel].push_back('{run_entry(tile, 2'(epoch_count), span, count), visible});
      item.sample                                    = 0;
      item.record                                    = '0;
      item.record[NBK_REC_KIND_HI:NBK_REC_KIND_LO]   = NBK_REC_RUN;
      item.record[NBK_REC_EPOCH_HI:NBK_REC_EPOCH_LO] = 2'(epoch_count);
      item.record[NBK_REC_STAMP_HI:NBK_REC_STAMP_LO] = tile;
      item.record[NBK_REC_SPAN_HI:NBK_REC_SPAN_LO]   = span;
      item.record[NBK_REC_COUNT_HI:NBK_REC_COUNT_LO] = count;
      expected.push_back(item);
    end else begin
      samples = $urandom_range(4, 1);
      codes   = $urandom();
      fine    = 1'b0;
      q       = 0;
      if (force_q >= 0) begin
        fine = 1'b1;
        q    = force_q;
      end else if (fine_percent > 0 && $urandom_range(99) < fine_percent) begin
        fine = 1'b1;
        q    = $urandom_range(3);
      end
      item.q = q;
      fifo[channel].push_back('{hit_entry(tile, 2'(epoch_count), samples, codes, fine, q), visible
                              });
      for (int s = 0; s < samples; s++) begin
        item.sample = s;
        item.record = hit_record(tile, 2'(epoch_count), channel, s, codes[8*s+:8], fine, q);
        expected.push_back(item);
      end
      if (q != 0 && (force_behind || (behind_percent > 0 && $urandom_range(99) < behind_percent)))
        add_behind(channel, visible, q);
    end
  endtask

  // Every second channel of the first half at one stamp, with fine times
  // that put high channels ahead of low ones, and a drop run behind the hit
  // of channel 2
  task automatic add_tie_burst();
    for (int k = 0; k < CHANNELS / 2; k += 2) begin
      if (last_stamp_cycle[k] < cycle) add_entry(k, 0, 3 - (k / 2) % 4, k == 2);
    end
  endtask

  // Low-water check: nothing delivered is older than any mark shown before
  int unsigned water_count;
  longint      water_cycle;

  task automatic check_delivery();
    expected_t        item;
    logic      [63:0] record;
    logic      [ 1:0] kind;
    record = rec_data;
    kind = record[NBK_REC_KIND_HI:NBK_REC_KIND_LO];
    item.record = record;
    item.epoch_count = count_of_epoch(record[NBK_REC_EPOCH_HI:NBK_REC_EPOCH_LO]);
    item.sample = (kind == NBK_REC_HIT) ? int'(record[NBK_REC_SAMPLE_HI:NBK_REC_SAMPLE_LO]) : 0;
    item.channel = (kind == NBK_REC_HIT) ? int'(record[NBK_REC_CHANNEL_HI:NBK_REC_CHANNEL_LO]) : -1;
    item.q = (kind == NBK_REC_HIT) ? int'(record[NBK_REC_Q_HI:NBK_REC_Q_LO]) : 0;
    case (kind)
      NBK_REC_SYNC_MARKER: begin
        item.rank  = RANK_SYNC;
        item.cycle = 0;
      end
      NBK_REC_TIME_MARKER: begin
        item.rank  = RANK_TIME;
        item.cycle = stamp_cycle(item.epoch_count, record[NBK_REC_STAMP_HI:NBK_REC_STAMP_LO]);
      end
      default: begin
        item.rank  = RANK_RECORD;
        item.cycle = stamp_cycle(item.epoch_count, record[NBK_REC_STAMP_HI:NBK_REC_STAMP_LO]);
      end
    endcase
    if (kind == NBK_REC_HIT || kind == NBK_REC_RUN) begin
      `NBK_CHECK(
          water_count < item.epoch_count ||
                 (water_count == item.epoch_count && water_cycle <= item.cycle),
          $sformatf("record %h older than the low-water mark", record));
    end
    delivered.push_back(item);
  endtask

  // Compare the delivered stream with the sorted expectation
  task automatic check_order();
    int position = 0;
    begin
      // Stable key sort by insertion into a fresh queue
      expected_t sorted[$];
      foreach (expected[i]) begin
        int place = sorted.size();
        while (place > 0 && key_before(expected[i], sorted[place-1])) place--;
        sorted.insert(place, expected[i]);
      end
      expected = sorted;
    end

    `NBK_CHECK_EQ(delivered.size(), expected.size(), "delivered record count");

    // With fine time the order is checked record by record, so that every
    // tie of stamp, fine time and channel and every drop run behind a hit
    // is in its place
    if (fine_percent > 0) begin
      foreach (expected[i]) begin
        if (i < delivered.size())
          `NBK_CHECK_EQ(delivered[i].record, expected[i].record, $sformatf("delivery %0d", i));
      end
      position = expected.size();
    end

    while (position < expected.size() && position < delivered.size()) begin
      int        block_end = position + 1;
      expected_t want                     [$];
      expected_t got                      [$];
      while (block_end < expected.size() && same_block(
          expected[block_end], expected[position]
      ))
      block_end++;
      for (int i = position; i < block_end && i < delivered.size(); i++) begin
        `NBK_CHECK(same_block(delivered[i], expected[position]), $sformatf(
                   "delivery %0d is %h, expected the key of %h",
                   i,
                   delivered[i].record,
                   expected[position].record
                   ));
        got.push_back(delivered[i]);
        want.push_back(expected[i]);
        // Equal stamps of one group leave in channel order
        if (i > position && delivered[i].rank == RANK_RECORD &&
            delivered[i].channel / GROUP == delivered[i-1].channel / GROUP &&
            delivered[i].channel >= 0 && delivered[i-1].channel >= 0) begin
          `NBK_CHECK(delivered[i].channel >= delivered[i-1].channel, $sformatf(
                     "delivery %0d: channel %0d after %0d of the same group",
                     i,
                     delivered[i].channel,
                     delivered[i-1].channel
                     ));
        end
      end
      got.sort() with (item.record);
      want.sort() with (item.record);
      foreach (want[i]) begin
        if (i < got.size()) `NBK_CHECK_EQ(got[i].record, want[i].record, "record content");
      end
      position = block_end;
    end

    // Samples of one hit leave on consecutive deliveries
    foreach (delivered[i]) begin
      if (delivered[i].rank == RANK_RECORD && delivered[i].sample > 0) begin
        `NBK_CHECK(
            i > 0 && delivered[i-1].channel == delivered[i].channel &&
                   delivered[i-1].sample == delivered[i].sample - 1 &&
                   delivered[i-1].cycle == delivered[i].cycle,
            $sformatf(
            "delivery %0d: sample %0d not right after its predecessor", i, delivered[i].sample));
      end
    end
  endtask

  // Position relative to the next or last time marker or sync, 99 when far
  function automatic int boundary_offset();
    logic [NBK_MARKER_SHIFT-1:0] to_marker = tile[NBK_MARKER_SHIFT-1:0] + NBK_MARKER_SHIFT'(4);
    if (to_marker < 6) return int'(to_marker) - 4;
    if (cycle + 3 >= longint'(sync_cycle) && cycle <= longint'(sync_cycle) + 1)
      return int'(cycle - longint'(sync_cycle));
    return 99;
  endfunction

  // No bursts for a while before a marker or a sync
  function automatic bit quiet();
    logic [NBK_MARKER_SHIFT-1:0] to_marker = -tile[NBK_MARKER_SHIFT-1:0];
    return (to_marker < NBK_MARKER_SHIFT'(20 * h_ticks)) ||
           (cycle < longint'(sync_cycle) && cycle + 20 * h_ticks > longint'(sync_cycle)) ||
           (cycle < longint'(shrink_cycle) && cycle + 20 * h_ticks > longint'(shrink_cycle));
  endfunction

  // Bench cycle: handshakes and output of the cycle that ended, then the
  // inputs of the next one
  task automatic next_cycle(bit allow_events);
    @(posedge clk);
    if (!rst) begin
      for (int c = 0; c < CHANNELS; c++) begin
        if (head_ready[c]) begin
          `NBK_CHECK(head_valid[c], $sformatf("channel %0d popped while not valid", c));
          void'(fifo[c].pop_front());
        end
      end
      begin
        int unsigned count = count_of_epoch(low_water_epoch);
        longint      stamp_at = stamp_cycle(count, low_water);
        if (count > water_count || (count == water_count && stamp_at > water_cycle)) begin
          water_count = count;
          water_cycle = stamp_at;
        end
      end
      if (rec_valid) check_delivery();
    end

    cycle++;
    sync_load   <= 1'b0;
    smark_valid <= 1'b0;
    tmark_valid <= 1'b0;

    // HORIZON drops once, while entries made under the old value are still
    // arriving
    if (cycle == longint'(shrink_cycle)) begin
      h_now = (h_ticks / 3 > 8) ? h_ticks / 3 : 8;
      horizon <= 16'(h_now);
    end

    if (cycle == longint'(sync_cycle) || cycle == longint'(busy_sync_cycle)) begin
      // Half of the runs load a time just before a marker boundary at the
      // first sync
      if (cycle == longint'(busy_sync_cycle))
        sync_jump = ($urandom_range(
            1
        ) == 0) ? 32'(-$urandom_range(
            3000, 1
        )) : $urandom_range(
            3000, 1
        );
      else if (jump_to_marker)
        sync_jump = 32'h0100_0000 - 32'($urandom_range(2 * h_ticks, 2)) - tile - 1;
      tile = tile + 1 + sync_jump;
      epoch_count++;
      epoch_start_cycle[epoch_count] = cycle;
      epoch_start_tile[epoch_count]  = tile;
      sync_load   <= 1'b1;
      smark_valid <= 1'b1;
      smark_delta <= sync_jump;
      smark_seq   <= 7'(epoch_count);
      smark_epoch <= 2'(epoch_count);
      expected.push_back('{epoch_count, cycle, RANK_SYNC, -1, 0,
                         {NBK_REC_SYNC_MARKER, 2'(epoch_count), sync_jump, 7'(epoch_count), 21'd0},
                         0});
    end else begin
      tile = tile + 1;
    end
    now   <= tile;
    epoch <= 2'(epoch_count);

    if (tile[NBK_MARKER_SHIFT-1:0] == '0) begin
      logic [63:0] marker = '0;
      marker[NBK_REC_KIND_HI:NBK_REC_KIND_LO]   = NBK_REC_TIME_MARKER;
      marker[NBK_REC_EPOCH_HI:NBK_REC_EPOCH_LO] = 2'(epoch_count);
      marker[NBK_REC_STAMP_HI:NBK_REC_STAMP_LO] = tile;
      tmark_valid <= 1'b1;
      tmark_stamp <= tile;
      tmark_epoch <= 2'(epoch_count);
      expected.push_back('{epoch_count, cycle, RANK_TIME, -1, 0, marker, 0});
    end

    // Cross-trigger bursts with equal stamps, and single hits. On a quiet
    // merge, the cycle just before a time marker or a sync always gets a hit,
    // which a marker released a cycle early would overtake, and the marker's
    // own cycle and the next one get a few hits half of the time.
    if (allow_events && fine_percent > 0 && cycle % 997 == 500 && boundary_offset() == 99 &&
        !quiet()) begin
      add_tie_burst();
    end else if (allow_events && boundary_offset() != 99) begin
      int offset = boundary_offset();
      int width = (offset == -1) ? 1 : (offset >= 0 && $urandom_range(
          1
      ) == 0) ? $urandom_range(
          4, 1
      ) : 0;
      int first = $urandom_range(CHANNELS - 1);
      for (int k = 0; k < width; k++) begin
        int channel = (first + k * 3) % CHANNELS;
        if (last_stamp_cycle[channel] < cycle) add_entry(channel);
      end
    end else if (allow_events && cycle < longint'(busy_sync_cycle) &&
                 cycle + 2 * longint'(h_ticks) >= longint'(busy_sync_cycle)) begin
      // A merge kept busy across the second sync, with releasable heads of
      // the old epoch in every group
      if ($urandom_range(2) == 0) begin
        int first = $urandom_range(CHANNELS - 1);
        int width = $urandom_range(12, 1);
        for (int k = 0; k < width; k++) begin
          int channel = (first + k * 7) % CHANNELS;
          if (last_stamp_cycle[channel] < cycle) add_entry(channel);
        end
      end
    end else if (allow_events && cycle < longint'(shrink_cycle) &&
                 cycle + longint'(h_ticks) >= longint'(shrink_cycle)) begin
      // Before the HORIZON drop, entries that arrive as early or as late as
      // allowed
      if ($urandom_range(3) == 0) begin
        int channel = $urandom_range(CHANNELS - 1);
        if (last_stamp_cycle[channel] < cycle) add_entry(channel, $urandom_range(2, 1));
      end
    end else if (allow_events && !quiet() && $urandom_range(99) < event_percent) begin
      int first = $urandom_range(CHANNELS - 1);
      int width = ($urandom_range(3) == 0) ? $urandom_range(CHANNELS, 1) : 1;
      for (int k = 0; k < width; k++) begin
        int channel = (first + k * 5) % CHANNELS;
        if (last_stamp_cycle[channel] < cycle) add_entry(channel);
      end
    end

    // Heads of the FIFOs that are visible in this cycle
    for (int c = 0; c < CHANNELS; c++) begin
      if (fifo[c].size() != 0 && fifo[c][0].visible <= cycle) begin
        head_valid[c]                               <= 1'b1;
        head_data[c*NBK_ENT_FINE_W+:NBK_ENT_FINE_W] <= fifo[c][0].entry;
      end else begin
        head_valid[c]                               <= 1'b0;
        head_data[c*NBK_ENT_FINE_W+:NBK_ENT_FINE_W] <= 'x;
      end
    end
  endtask

  initial begin
    int unsigned seed;
    longint      drain_limit;
    seed = nbk_tb_pkg::tb_seed();
    void'($urandom(seed));
    if (!$value$plusargs("horizon=%d", h_ticks)) h_ticks = 48;
    if (!$value$plusargs("cycles=%d", run_cycles)) run_cycles = 6000;
    if (!$value$plusargs("rate=%d", event_percent)) event_percent = 3;
    if (!$value$plusargs("sync=%d", sync_cycle)) sync_cycle = run_cycles / 2;
    if (!$value$plusargs("busy_sync=%d", busy_sync_cycle)) busy_sync_cycle = run_cycles * 5 / 8;
    if (!$value$plusargs("shrink=%d", shrink_cycle)) shrink_cycle = run_cycles * 3 / 4;
    if (!$value$plusargs("fine=%d", fine_percent)) fine_percent = 0;
    if (!$value$plusargs("behind=%d", behind_percent)) behind_percent = 0;
    behind_runs = 0;
    h_now = h_ticks;
    sync_jump = ($urandom_range(1) == 0) ? 32'(-$urandom_range(3000, 1)) : $urandom_range(3000, 1);
    jump_to_marker = 1'($urandom_range(1));
    // Start near the wrap so that the time marker at 0 falls in the run
    start_tile = 32'hFFFF_FFFF - 32'($urandom_range(run_cycles / 4, 64));

    cycle = 0;
    tile = start_tile;
    epoch_count = 0;
    epoch_start_cycle[0] = 0;
    epoch_start_tile[0] = start_tile;
    for (int c = 0; c < CHANNELS; c++) begin
      last_visible[c]     = 0;
      last_stamp_cycle[c] = -1;
    end

    rst         = 1'b1;
    head_valid  = '0;
    head_data   = '0;
    now         = tile;
    epoch       = '0;
    horizon     = 16'(h_ticks);
    sync_load   = 1'b0;
    tmark_valid = 1'b0;
    tmark_stamp = '0;
    tmark_epoch = '0;
    smark_valid = 1'b0;
    smark_delta = '0;
    smark_seq   = '0;
    smark_epoch = '0;
    water_count = 0;
    water_cycle = -(1 << 40);
    $display("merge_design: seed %0d, H %0d, %0d cycles, sync at %0d%s", seed, h_ticks, run_cycles,
             sync_cycle, jump_to_marker ? " to a marker boundary" : "");

    repeat (4) next_cycle(0);
    rst <= 1'b0;
    repeat (run_cycles) next_cycle(1);
    // Drain, then wait long enough to see any record delivered twice
    drain_limit = cycle + 2 * longint'(expected.size()) + 10 * h_ticks;
    while (delivered.size() < expected.size() && cycle < drain_limit) next_cycle(0);
    repeat (4 * h_ticks + 100) next_cycle(0);

    check_order();
    $display("merge_design: %0d records delivered, %0d drop runs behind a hit of their stamp",
             delivered.size(), behind_runs);
    if (fine_percent > 0) `NBK_CHECK(behind_runs > 0, "drop runs behind a hit");
    `NBK_FINISH;
  end

endmodule
