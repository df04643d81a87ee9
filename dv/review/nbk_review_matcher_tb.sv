// Combined readout: tagged and untagged hits around one trigger
`include "nbk_tb.svh"

module nbk_review_matcher_tb;

  `include "nbk_defs.vh"

  localparam int HORIZON = NBK_RST_HORIZON;
  localparam int HITS = 10;

  // Body bit of a packet bit
  localparam int BODY = 8;

  logic clk = 1'b0;
  logic rst = 1'b1;

  always #5 clk = ~clk;

  nbk_tb_watchdog #(.DEFAULT_CYCLES(100000)) u_watchdog (.clk(clk));

  // Unit under test
  logic [ 1:0] readout = NBK_READOUT_COMBINED;
  logic [13:0] latency = 14'(NBK_RST_LATENCY);
  logic [12:0] pre = 13'(NBK_RST_PRE);
  logic [15:0] post = 16'(NBK_RST_POST);
  logic [31:0] now;
  logic [ 1:0] epoch = '0;
  logic        s_trig_valid = 1'b0;
  logic [ 6:0] s_trig_id = '0;
  logic [31:0] s_trig_time = '0;
  logic [15:0] s_trig_age = '0;
  logic        sync_load = 1'b0;
  logic [31:0] sync_delta = '0;
  logic        s_rec_valid = 1'b0;
  logic        s_rec_ready;
  logic [63:0] s_rec_data = '0;
  logic [ 3:0] s_rec_lost = '0;
  logic [31:0] s_rec_lost_delta = '0;
  logic        oldest_valid = 1'b0;
  logic [31:0] low_water = '0;
  logic [ 1:0] low_water_epoch = '0;
  logic        m_evt_valid;
  logic        m_evt_ready = 1'b0;
  logic [ 1:0] m_evt_kind;
  logic [43:0] m_evt_body;
  logic        m_evt_fine;
  logic [ 1:0] m_evt_q;
  logic        trig_accepted_event;
  logic        trig_late_event;
  logic        trig_busy_event;
  logic        trig_missed_event;
  logic        stale_event;

  nbk_matcher u_matcher (.*);

  // Hits of the test, in stamp order
  logic [31:0] hit_stamp[HITS];
  logic [ 5:0] hit_channel[HITS];
  logic [ 7:0] hit_code[HITS];
  bit          hit_released[HITS];
  bit          hit_tagged[HITS];
  int          hit_seen[HITS];

  // Records released by the merge model and waiting in the buffer model
  logic [63:0] buffer_queue[$];
  logic [31:0] buffer_stamp[$];

  logic [31:0] trigger_time;
  logic [ 6:0] trigger_id;
  int          accepted_count = 0;
  int          summary_count = 0;
  int          tagged_seen = 0;
  int          untagged_seen = 0;
  int          last_tagged_index = -1;
  int          event_index = 0;
  int          summary_index = -1;
  bit          stop_events = 1'b0;

  function automatic bit older(logic [31:0] a, logic [31:0] b);
    return $signed(b - a) > 0;
  endfunction

  function automatic logic [63:0] hit_record(int index);
    logic [63:0] record = '0;
    record[NBK_REC_KIND_HI:NBK_REC_KIND_LO] = NBK_REC_HIT;
    record[NBK_REC_STAMP_HI:NBK_REC_STAMP_LO] = hit_stamp[index];
    record[NBK_REC_CHANNEL_HI:NBK_REC_CHANNEL_LO] = hit_channel[index];
    record[NBK_REC_CODE_HI:NBK_REC_CODE_LO] = hit_code[index];
    return record;
  endfunction

  // Merge and buffer models: a hit is released from stamp + HORIZON + 1 on,
  // and the low-water mark is the oldest unreleased stamp or now - HORIZON
  logic [31:0] start_time = '0;

  always @(posedge clk) begin
    logic [31:0] next_now;
    logic [31:0] next_low;

    if (rst) begin
      now <= start_time;
      s_rec_valid <= 1'b0;
      m_evt_ready <= 1'b0;
    end else begin
      if (trig_accepted_event) accepted_count++;
      if (trig_late_event || trig_busy_event || trig_missed_event || stale_event)
        `NBK_ERROR("trigger refused or record stale");
      if (m_evt_valid && m_evt_ready) check_event();
      if (s_rec_valid && s_rec_ready) begin
        void'(buffer_queue.pop_front());
        void'(buffer_stamp.pop_front());
      end

      next_now = now + 32'd1;
      next_low = next_now - 32'(HORIZON);
      for (int index = 0; index < HITS; index++) begin
        if (!hit_released[index] && older(hit_stamp[index], next_low)) begin
          hit_released[index] = 1'b1;
          buffer_queue.push_back(hit_record(index));
          buffer_stamp.push_back(hit_stamp[index]);
        end
      end
      for (int index = HITS - 1; index >= 0; index--) begin
        if (!hit_released[index] && !older(next_now, hit_stamp[index]) &&
            older(hit_stamp[index], next_low))
          next_low = hit_stamp[index];
      end

      now <= next_now;
      low_water <= next_low;
      s_rec_valid <= buffer_queue.size() > 0;
      s_rec_data <= buffer_queue.size() > 0 ? buffer_queue[0] : '0;
      oldest_valid <= buffer_queue.size() > 0;
      m_evt_ready <= !stop_events && ($urandom_range(0, 3) != 0);
    end
  end

  task automatic check_event();
    logic [5:0] channel;
    logic [23:0] stamp;
    int index = -1;

    if (m_evt_kind == NBK_KIND_CTRL) begin
      `NBK_CHECK_EQ(m_evt_body[NBK_PKT_SUB_HI-BODY:NBK_PKT_SUB_LO-BODY], NBK_SUB_SUMMARY,
                    "control event subtype");
      `NBK_CHECK_EQ(m_evt_body[NBK_SUM_ID_HI-BODY:NBK_SUM_ID_LO-BODY], trigger_id, "summary ID");
      `NBK_CHECK_EQ(m_evt_body[NBK_SUM_LATE-BODY], 1'b0, "summary late flag");
      `NBK_CHECK_EQ(m_evt_body[NBK_SUM_BUSY-BODY], 1'b0, "summary busy flag");
      `NBK_CHECK_EQ(m_evt_body[NBK_SUM_MISSED-BODY], 1'b0, "summary missed flag");
      `NBK_CHECK_EQ(m_evt_body[NBK_SUM_HITS_HI-BODY:NBK_SUM_HITS_LO-BODY], 16'(count_tagged()),
                    "summary hit count");
      `NBK_CHECK_EQ(m_evt_body[NBK_SUM_DROPS_HI-BODY:NBK_SUM_DROPS_LO-BODY], 15'd0,
                    "summary drop count");
      summary_count++;
      summary_index = event_index;
      event_index++;
      return;
    end

    channel = m_evt_body[NBK_HIT_CHANNEL_HI-BODY:NBK_HIT_CHANNEL_LO-BODY];
    stamp = m_evt_body[NBK_HIT_STAMP_HI-BODY:NBK_HIT_STAMP_LO-BODY];
    for (int hit = 0; hit < HITS; hit++) if (hit_channel[hit] == channel) index = hit;
    if (index < 0) begin
      `NBK_ERROR($sformatf("hit event from unknown channel %0d", channel));
      return;
    end
    hit_seen[index]++;
    `NBK_CHECK_EQ(stamp, hit_stamp[index][23:0], $sformatf("stamp of channel %0d", channel));
    `NBK_CHECK_EQ(m_evt_body[NBK_HIT_CODE_HI-BODY:NBK_HIT_CODE_LO-BODY], hit_code[index],
                  $sformatf("code of channel %0d", channel));
    `NBK_CHECK_EQ(m_evt_body[NBK_HIT_SAMPLE_HI-BODY:NBK_HIT_SAMPLE_LO-BODY], 2'd0,
                  $sformatf("sample index of channel %0d", channel));
    if (hit_tagged[index]) begin
      `NBK_CHECK_EQ(m_evt_kind, NBK_KIND_TAG,
                    $sformatf("kind of in-window hit, stamp T offset %0d", $signed(hit_stamp[index] - trigger_time)));
      `NBK_CHECK_EQ(m_evt_body[NBK_HIT_MULTI-BODY], 1'b0, "multi-match flag of a tagged hit");
      `NBK_CHECK_EQ(m_evt_body[NBK_HIT_TRIG_HI-BODY:NBK_HIT_TRIG_LO-BODY],
                    trigger_id[NBK_HIT_TRIG_HI-NBK_HIT_TRIG_LO:0], "trigger ID of a tagged hit");
      tagged_seen++;
      last_tagged_index = event_index;
    end else begin
      `NBK_CHECK_EQ(m_evt_kind, NBK_KIND_HIT,
                    $sformatf("kind of out-of-window hit, stamp T offset %0d", $signed(hit_stamp[index] - trigger_time)));
      `NBK_CHECK_EQ(m_evt_body[NBK_HIT_MULTI-BODY:NBK_HIT_TRIG_LO-BODY], 4'd0,
                    "bits 11:8 of an untagged hit");
      untagged_seen++;
    end
    event_index++;
  endtask

  function automatic int count_tagged();
    int count = 0;
    for (int hit = 0; hit < HITS; hit++) count += hit_tagged[hit];
    return count;
  endfunction

  initial begin
    int offsets[HITS];
    void'($urandom(nbk_tb_pkg::tb_seed()));

    // Window edges and both sides of each, then two far outside
    offsets = '{-200, -65, -64, -10, 0, 30, 64, 65, 300, 900};
    start_time = 32'($urandom);
    trigger_time = start_time + 32'd2000;
    trigger_id = 7'd8;
    for (int hit = 0; hit < HITS; hit++) begin
      hit_stamp[hit] = trigger_time + 32'(offsets[hit]);
      hit_channel[hit] = 6'(3 * hit + 1);
      hit_code[hit] = 8'($urandom);
      hit_released[hit] = 1'b0;
      hit_seen[hit] = 0;
      hit_tagged[hit] = !older(hit_stamp[hit], trigger_time - 32'(pre)) &&
                        !older(trigger_time + 32'(post), hit_stamp[hit]);
    end

    repeat (8) @(negedge clk);
    rst = 1'b0;

    // Trigger arrives with an age well inside the latency
    wait (now == trigger_time + 32'd300);
    @(negedge clk);
    s_trig_valid = 1'b1;
    s_trig_id = trigger_id;
    s_trig_time = trigger_time;
    s_trig_age = 16'(now - trigger_time);
    @(negedge clk);
    s_trig_valid = 1'b0;

    // Wait well past the retirement of the trigger and the last decision
    wait (now == hit_stamp[HITS-1] + 32'(latency) + 32'(pre) + 32'(NBK_G_CYCLES) + 32'd600);
    stop_events = 1'b1;
    repeat (4) @(negedge clk);

    `NBK_CHECK_EQ(accepted_count, 1, "triggers accepted");
    `NBK_CHECK_EQ(summary_count, 1, "summaries");
    `NBK_CHECK_EQ(tagged_seen, count_tagged(), "tagged hits");
    `NBK_CHECK_EQ(untagged_seen, HITS - count_tagged(), "untagged hits");
    for (int hit = 0; hit < HITS; hit++)
      `NBK_CHECK_EQ(hit_seen[hit], 1, $sformatf("events for the hit at T offset %0d", offsets[hit]));
    `NBK_CHECK(summary_index > last_tagged_index, "summary after every hit it counts");
    $display("combined readout: %0d tagged, %0d untagged, %0d summary",
             tagged_seen, untagged_seen, summary_count);
    `NBK_FINISH;
  end

endmodule
