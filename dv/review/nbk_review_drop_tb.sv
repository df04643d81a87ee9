// Drop runs under overload: one channel at 4.25 entries of load, then a hit buffer run
`include "nbk_tb.svh"

module nbk_review_drop_tb;

  `include "nbk_defs.vh"

  // Channel load: one hit every 80 ticks, 60-tick conversions
  localparam int HORIZON = 400;
  localparam int CONVERSION = 60;
  localparam int HIT_SPACING = 80;
  localparam int CHANNEL_HITS = 60;
  localparam int CONV_TIMEOUT = 100;

  // Hit buffer: it stops taking hits with this many entries free
  localparam int BUFFER_TAKEN = NBK_BUFFER_DEPTH + NBK_BUFFER_OUTPUT_STAGE - NBK_BUFFER_RESERVED;
  localparam int BUFFER_OVERFLOW = 3;

  logic clk = 1'b0;
  logic rst = 1'b1;

  always #5 clk = ~clk;

  nbk_tb_watchdog #(.DEFAULT_CYCLES(100000)) u_watchdog (.clk(clk));

  logic [31:0] start_time = '0;
  logic [31:0] now;

  always @(posedge clk) now <= rst ? start_time : now + 32'd1;

  function automatic bit older(logic [31:0] a, logic [31:0] b);
    return $signed(b - a) > 0;
  endfunction

  // Channel under test
  logic                disc = 1'b0;
  logic                adc_start;
  logic                adc_done = 1'b0;
  logic [         7:0] adc_code = '0;
  logic                edge_seen;
  logic                m_head_valid;
  logic                m_head_ready;
  logic [NBK_ENT_FINE_W-1:0] m_head_data;
  logic                hit_event;
  logic                drop_event;
  logic                timeout_event;
  logic                late_done_event;
  logic                channel_saturated_event;

  nbk_channel u_channel (
      .clk(clk),
      .rst(rst),
      .clk_phase(3'b000),
      .disc(disc),
      .adc_start(adc_start),
      .adc_done(adc_done),
      .adc_code(adc_code),
      .enable(1'b1),
      .src_self(1'b1),
      .src_cross(1'b0),
      .src_periodic(1'b0),
      .inject_enable(1'b0),
      .samples(2'd0),
      .holdoff(8'(NBK_RST_HOLDOFF)),
      .conv_timeout(8'(CONV_TIMEOUT)),
      .horizon(16'(HORIZON)),
      .edge_time(now - 32'd2),
      .edge_epoch(2'd0),
      .edge_fine(1'b0),
      .cross_fire(1'b0),
      .cross_time(32'd0),
      .cross_epoch(2'd0),
      .cross_q(2'd0),
      .cross_fine(1'b0),
      .force_fire(1'b0),
      .force_time(32'd0),
      .force_epoch(2'd0),
      .force_fine(1'b0),
      .inject_fire(1'b0),
      .inject_time(32'd0),
      .inject_epoch(2'd0),
      .inject_fine(1'b0),
      .inject_code(8'd0),
      .inject_q(2'd0),
      .edge_seen(edge_seen),
      .edge_q(),
      .m_head_valid(m_head_valid),
      .m_head_ready(m_head_ready),
      .m_head_data(m_head_data),
      .hit_event(hit_event),
      .drop_event(drop_event),
      .timeout_event(timeout_event),
      .late_done_event(late_done_event),
      .run_saturated_event(channel_saturated_event),
      .fine_event(),
      .fine_event_q()
  );

  // Merge model: the head leaves from stamp + HORIZON + 1 on
  assign m_head_ready = m_head_valid &&
      older(m_head_data[NBK_ENT_STAMP_HI:NBK_ENT_STAMP_LO], now - 32'(HORIZON));

  // ADC model
  longint unsigned cycle_count = 0;
  longint unsigned done_cycle = 0;
  bit conversion_pending = 1'b0;
  int start_count = 0;

  always @(negedge clk) begin
    cycle_count++;
    adc_done = 1'b0;
    if (conversion_pending && cycle_count == done_cycle) begin
      adc_done = 1'b1;
      adc_code = 8'($urandom);
      conversion_pending = 1'b0;
    end
    if (!rst && adc_start) begin
      if (conversion_pending) `NBK_ERROR("adc_start while a conversion runs");
      start_count++;
      conversion_pending = 1'b1;
      done_cycle = cycle_count + 64'(CONVERSION);
    end
  end

  // Channel FIFO model with the drop-run rules of the specification
  typedef struct {
    bit run;
    logic [31:0] stamp;
    int count;
  } entry_t;

  entry_t expected_entries[$];
  logic [31:0] disc_stamps[$];
  int model_writes = 0;
  int channel_pops = 0;
  bit run_open = 1'b0;
  entry_t open_run;
  int hits_sent = 0;
  int hit_events = 0;
  int drop_events = 0;
  int hit_entries_seen = 0;
  int run_count_seen = 0;
  int runs_seen = 0;
  int hits_after_first_run = 0;
  logic [31:0] last_popped_stamp;
  bit any_popped = 1'b0;

  always @(posedge clk) begin
    entry_t entry;
    entry_t expected;
    int occupancy;

    if (!rst) begin
      if (hit_event) hit_events++;
      if (drop_event) drop_events++;
      if (timeout_event || late_done_event || channel_saturated_event)
        `NBK_ERROR("timeout, late done or saturated run on the channel");

      if (m_head_valid && m_head_ready) begin
        channel_pops++;
        entry.run = m_head_data[NBK_ENT_RUN];
        entry.stamp = m_head_data[NBK_ENT_STAMP_HI:NBK_ENT_STAMP_LO];
        entry.count = int'(m_head_data[NBK_ENT_COUNT_HI:NBK_ENT_COUNT_LO]);
        if (any_popped)
          `NBK_CHECK(!older(entry.stamp, last_popped_stamp), "channel entries leave in stamp order");
        last_popped_stamp = entry.stamp;
        any_popped = 1'b1;
        if (expected_entries.size() == 0) begin
          `NBK_ERROR($sformatf("unexpected channel entry run %0d stamp %0h", entry.run, entry.stamp));
        end else begin
          expected = expected_entries.pop_front();
          `NBK_CHECK_EQ(entry.run, expected.run, $sformatf("entry type at stamp %0h", expected.stamp));
          `NBK_CHECK_EQ(entry.stamp, expected.stamp, "entry stamp (run: first stamp)");
          if (expected.run) `NBK_CHECK_EQ(entry.count, expected.count, "run count");
        end
        if (entry.run) begin
          runs_seen++;
          run_count_seen += entry.count;
        end else begin
          hit_entries_seen++;
          if (runs_seen > 0) hits_after_first_run++;
        end
      end

      // A hit completes at the edge after its last adc_done
      occupancy = model_writes - channel_pops;
      if (adc_done) begin
        entry.run = 1'b0;
        entry.stamp = disc_stamps.pop_front();
        entry.count = 1;
        if (run_open) begin
          open_run.count++;
        end else if (occupancy >= NBK_CHANNEL_FIFO_DEPTH) begin
          run_open = 1'b1;
          open_run.run = 1'b1;
          open_run.stamp = entry.stamp;
          open_run.count = 1;
        end else begin
          expected_entries.push_back(entry);
          model_writes++;
          occupancy++;
        end
      end

      // The run takes an entry only when two are free
      if (run_open && occupancy <= NBK_CHANNEL_FIFO_DEPTH - 2) begin
        expected_entries.push_back(open_run);
        model_writes++;
        run_open = 1'b0;
      end
    end
  end

  // Hit buffer under test
  logic        s_rec_valid = 1'b0;
  logic [63:0] s_rec_data = '0;
  logic [10:0] run_room = 11'(NBK_RST_RUN_ROOM);
  logic        m_rec_valid;
  logic        m_rec_ready = 1'b0;
  logic [63:0] m_rec_data;
  logic        oldest_valid;
  logic        buf_drop_event;
  logic        buffer_saturated_event;
  logic [11:0] level;

  nbk_hit_buffer u_buffer (
      .clk(clk),
      .rst(rst),
      .s_rec_valid(s_rec_valid),
      .s_rec_data(s_rec_data),
      .run_room(run_room),
      .m_rec_valid(m_rec_valid),
      .m_rec_ready(m_rec_ready),
      .m_rec_data(m_rec_data),
      .m_rec_lost(),
      .m_rec_lost_delta(),
      .oldest_valid(oldest_valid),
      .buf_drop_event(buf_drop_event),
      .run_saturated_event(buffer_saturated_event),
      .level(level)
  );

  logic [63:0] buffer_expected[$];
  logic [63:0] buffer_read[$];
  int buffer_drops = 0;
  bit trace = $test$plusargs("trace");

  always @(posedge clk) begin
    if (!rst) begin
      if (buf_drop_event) buffer_drops++;
      if (buffer_saturated_event) `NBK_ERROR("hit buffer run saturated");
      if (m_rec_valid && m_rec_ready) buffer_read.push_back(m_rec_data);
      if (trace && (buf_drop_event || m_rec_valid && m_rec_ready || s_rec_valid && level > 12'd2040))
        $display("%0t: level %0d drop %b read %b write %b", $time, level, buf_drop_event,
                 m_rec_valid && m_rec_ready, s_rec_valid);
    end
  end

  function automatic logic [63:0] hit_record(logic [31:0] stamp, logic [5:0] channel);
    logic [63:0] record = '0;
    record[NBK_REC_KIND_HI:NBK_REC_KIND_LO] = NBK_REC_HIT;
    record[NBK_REC_STAMP_HI:NBK_REC_STAMP_LO] = stamp;
    record[NBK_REC_CHANNEL_HI:NBK_REC_CHANNEL_LO] = channel;
    record[NBK_REC_CODE_HI:NBK_REC_CODE_LO] = 8'($urandom);
    return record;
  endfunction

  function automatic logic [63:0] run_record(logic [31:0] first, logic [31:0] last, int count);
    logic [63:0] record = '0;
    record[NBK_REC_KIND_HI:NBK_REC_KIND_LO] = NBK_REC_RUN;
    record[NBK_REC_STAMP_HI:NBK_REC_STAMP_LO] = first;
    record[NBK_REC_BUFFER_RUN] = 1'b1;
    record[NBK_REC_SPAN_HI:NBK_REC_SPAN_LO] = 17'(last - first);
    record[NBK_REC_COUNT_HI:NBK_REC_COUNT_LO] = 10'(count);
    return record;
  endfunction

  task automatic cycle(int count = 1);
    repeat (count) @(negedge clk);
  endtask

  task automatic send_record(logic [63:0] record);
    s_rec_valid = 1'b1;
    s_rec_data = record;
    cycle();
    s_rec_valid = 1'b0;
  endtask

  task automatic read_one();
    m_rec_ready = 1'b1;
    for (int wait_cycles = 0; wait_cycles < 50; wait_cycles++) begin
      @(posedge clk);
      if (m_rec_valid) break;
    end
    @(negedge clk);
    m_rec_ready = 1'b0;
  endtask

  // Channel: 4.25 entries of load on four, so it overflows again and again
  task automatic channel_overload();
    for (int hit = 0; hit < CHANNEL_HITS; hit++) begin
      disc_stamps.push_back(now);
      disc = 1'b1;
      cycle(4);
      disc = 1'b0;
      cycle(HIT_SPACING - 4);
      hits_sent++;
    end
    cycle(HORIZON + 4 * HIT_SPACING);

    if (run_open) `NBK_ERROR("test model: a run is still open at the end");
    `NBK_CHECK_EQ(start_count, hits_sent, "hits taken by the channel");
    `NBK_CHECK_EQ(expected_entries.size(), 0, "channel entries left unread");
    `NBK_CHECK(runs_seen > 0, "the channel overflowed at all");
    `NBK_CHECK(hits_after_first_run > 0, "hits recorded after the first overflow");
    `NBK_CHECK_EQ(hit_entries_seen + run_count_seen, hits_sent, "hits recorded plus dropped");
    `NBK_CHECK_EQ(hit_events, hit_entries_seen, "hit events against hit entries");
    `NBK_CHECK_EQ(drop_events, run_count_seen, "drop events against run counts");
    $display("channel overload: %0d hits sent, %0d recorded, %0d dropped in %0d runs, %0d recorded after the first run",
             hits_sent, hit_entries_seen, run_count_seen, runs_seen, hits_after_first_run);
  endtask

  // Hit buffer: fill to the reserve, drop a few, then free one entry at a
  // time and offer one hit after each. The run is written only once
  // RUN_ROOM entries are free, and every hit before that joins it. We count
  // free entries from the first drop, where four are free by definition, so
  // that the run test does not depend on the size of the read pipeline.
  task automatic buffer_run_room(bit check_reserve);
    logic [31:0] stamp;
    logic [31:0] run_first;
    logic [31:0] run_last;
    int run_count = 0;
    bit run_pending = 1'b0;
    int free = NBK_BUFFER_RESERVED;
    int reads = 0;
    int taken;
    logic [63:0] record;
    logic [63:0] sent[$];
    logic [31:0] sent_stamp[$];

    run_room = 11'($urandom_range(8, 40));
    stamp = now - 32'd100000;
    while (buffer_drops == 0 && sent.size() < NBK_BUFFER_DEPTH + 64) begin
      stamp = stamp + 32'd2;
      record = hit_record(stamp, 6'(sent.size()));
      sent.push_back(record);
      sent_stamp.push_back(stamp);
      send_record(record);
    end
    cycle(10);
    while (buffer_drops < BUFFER_OVERFLOW && sent.size() < NBK_BUFFER_DEPTH + 64) begin
      stamp = stamp + 32'd2;
      record = hit_record(stamp, 6'(sent.size()));
      sent.push_back(record);
      sent_stamp.push_back(stamp);
      send_record(record);
      cycle(10);
    end
    `NBK_CHECK_EQ(buffer_drops, BUFFER_OVERFLOW, "hits dropped at the reserve");
    taken = sent.size() - buffer_drops;
    $display("hit buffer took %0d hits before its first drop, nothing read", taken);
    if (check_reserve) `NBK_CHECK_EQ(taken, BUFFER_TAKEN, "hits taken with nothing read");
    for (int index = 0; index < taken; index++) buffer_expected.push_back(sent[index]);
    run_pending = 1'b1;
    run_first = sent_stamp[taken];
    run_last = stamp;
    run_count = buffer_drops;

    for (int after_run = 0; after_run < 4; after_run += !run_pending) begin
      read_one();
      reads++;
      free++;
      if (run_pending && free >= int'(run_room)) begin
        buffer_expected.push_back(run_record(run_first, run_last, run_count));
        free--;
        run_pending = 1'b0;
      end
      cycle(5);
      stamp = stamp + 32'd2;
      record = hit_record(stamp, 6'(reads));
      if (run_pending) begin
        run_count++;
        run_last = stamp;
      end else if (free > NBK_BUFFER_RESERVED) begin
        buffer_expected.push_back(record);
        free--;
      end else begin
        `NBK_ERROR("test model: second run");
      end
      send_record(record);
      cycle(5);
    end

    m_rec_ready = 1'b1;
    cycle(NBK_BUFFER_DEPTH + 100);
    m_rec_ready = 1'b0;

    `NBK_CHECK_EQ(buffer_read.size(), buffer_expected.size(), "records read from the buffer");
    for (int index = 0; index < buffer_read.size() && index < buffer_expected.size(); index++) begin
      if (buffer_expected[index][NBK_REC_KIND_HI:NBK_REC_KIND_LO] == NBK_REC_RUN)
        $display("buffer run expected at record %0d: count %0d, RUN_ROOM %0d", index,
                 buffer_expected[index][NBK_REC_COUNT_HI:NBK_REC_COUNT_LO], run_room);
      `NBK_CHECK_EQ(buffer_read[index], buffer_expected[index], $sformatf("buffer record %0d", index));
    end
    `NBK_CHECK_EQ(buffer_drops, run_count, "BUF_DROPS events against the run count");
  endtask

  initial begin
    void'($urandom(nbk_tb_pkg::tb_seed()));
    start_time = 32'($urandom);
    cycle(8);
    rst = 1'b0;
    cycle(20);
    if (!$test$plusargs("buffer_only")) channel_overload();
    buffer_run_room($test$plusargs("check_reserve"));
    `NBK_FINISH;
  end

endmodule
