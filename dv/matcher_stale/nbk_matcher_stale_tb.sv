// Matcher with a fourth sync arriving while the oldest epoch is still undecided
`timescale 1ns / 1ps
`include "nbk_tb.svh"

module nbk_matcher_stale_tb;
  `include "nbk_defs.vh"

  localparam integer HORIZON = 64;
  localparam integer LATENCY = 100;
  localparam integer PRE = 50;
  localparam integer POST = 100;
  localparam integer STALE_HITS = 5;

  // Schedule in cycles from the end of reset
  localparam integer EARLY_HIT_CYCLE = 20;
  localparam integer STALE_FIRST_CYCLE = 21;
  localparam integer TRIG_TIME_CYCLE = 22;
  localparam integer TRIG_PRESENT_CYCLE = 60;
  localparam integer TRIG_AGE = 30;
  localparam integer EARLY_RELEASE_CYCLE = 80;
  localparam integer FIRST_SYNC_CYCLE = 500;
  localparam integer SYNC_SPACING = 60;
  localparam integer SYNCS = 4;
  localparam integer EPOCH_HIT_DELAY = 20;
  localparam integer RELEASE_CYCLE = FIRST_SYNC_CYCLE + SYNCS * SYNC_SPACING + 40;
  localparam integer END_CYCLE = RELEASE_CYCLE + 2000;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #5 clk = ~clk;

  logic [           1:0] readout = NBK_READOUT_TRIGGERED;
  logic [          31:0] now = '0;
  logic [           1:0] epoch = '0;
  logic                  trig_valid = 1'b0;
  logic [           6:0] trig_id = '0;
  logic [          31:0] trig_time = '0;
  logic [          15:0] trig_age = '0;
  logic                  sync_load = 1'b0;
  logic [          31:0] sync_delta = '0;
  logic                  rec_valid = 1'b0;
  logic                  rec_ready;
  logic [          63:0] rec_data = '0;
  logic                  oldest_valid = 1'b0;
  logic [          31:0] oldest_stamp = '0;
  logic [           1:0] oldest_epoch = '0;
  logic [          31:0] low_water = '0;
  logic [           1:0] low_water_epoch = '0;
  logic                  evt_valid;
  logic                  evt_ready = 1'b0;
  logic [           1:0] evt_kind;
  logic [NBK_BODY_W-1:0] evt_body;
  logic accepted_event, late_event, busy_event, missed_event, stale_event;

  nbk_matcher dut (
      .clk                (clk),
      .rst                (rst),
      .readout            (readout),
      .latency            (NBK_L_W'(LATENCY)),
      .pre                (NBK_PRE_W'(PRE)),
      .post               (NBK_POST_W'(POST)),
      .now                (now),
      .epoch              (epoch),
      .s_trig_valid       (trig_valid),
      .s_trig_id          (trig_id),
      .s_trig_time        (trig_time),
      .s_trig_age         (trig_age),
      .sync_load          (sync_load),
      .sync_delta         (sync_delta),
      .s_rec_valid        (rec_valid),
      .s_rec_ready        (rec_ready),
      .s_rec_data         (rec_data),
      .s_rec_lost         (NBK_LOST_W'(0)),
      .oldest_valid       (oldest_valid),
      .low_water          (low_water),
      .low_water_epoch    (low_water_epoch),
      .m_evt_valid        (evt_valid),
      .m_evt_ready        (evt_ready),
      .m_evt_kind         (evt_kind),
      .m_evt_body         (evt_body),
      .m_evt_fine         (),
      .m_evt_q            (),
      .trig_accepted_event(accepted_event),
      .trig_late_event    (late_event),
      .trig_busy_event    (busy_event),
      .trig_missed_event  (missed_event),
      .stale_event        (stale_event)
  );

  nbk_tb_watchdog #(.DEFAULT_CYCLES(40000)) watchdog (.clk(clk));

  // Buffer contents in order, with what each record must become
  typedef struct {
    logic [63:0]           data;
    bit                    leaves;
    logic [1:0]            kind;
    logic [NBK_BODY_W-1:0] body;
  } record_t;

  record_t               stream         [$];
  int                    next_read = 0;
  int                    released = 0;
  int                    expected_next = 0;

  // Run state
  int                    cycle = 0;
  int                    epoch_count = 0;
  int                    sync_sequence = 0;
  logic [31:0]           trigger_time = '0;
  int                    trigger_id = 0;
  int                    early_hit = -1;
  bit                    early_hit_left = 1'b0;
  int                    stale_pulses = 0;
  int                    accepted_pulses = 0;
  int                    flagged_pulses = 0;
  int                    summaries = 0;
  bit                    held = 1'b0;
  logic [1:0]            held_kind;
  logic [NBK_BODY_W-1:0] held_body;

  // Records and their events
  function automatic logic [NBK_BODY_W-1:0] hit_body(logic [63:0] data, bit with_tag);
    logic [63:0] packet = '0;
    packet[NBK_HIT_CHANNEL_HI:NBK_HIT_CHANNEL_LO] = data[NBK_REC_CHANNEL_HI:NBK_REC_CHANNEL_LO];
    packet[NBK_HIT_STAMP_HI:NBK_HIT_STAMP_LO]     = data[NBK_REC_STAMP_LO+:24];
    packet[NBK_HIT_CODE_HI:NBK_HIT_CODE_LO]       = data[NBK_REC_CODE_HI:NBK_REC_CODE_LO];
    packet[NBK_HIT_SAMPLE_HI:NBK_HIT_SAMPLE_LO]   = data[NBK_REC_SAMPLE_HI:NBK_REC_SAMPLE_LO];
    if (with_tag) packet[NBK_HIT_TRIG_HI:NBK_HIT_TRIG_LO] = 3'(trigger_id);
    return packet[NBK_PKT_SUB_HI:NBK_PKT_CRC_HI+1];
  endfunction

  // Hit roles: 0 early hit inside the window, 1 stale, 2 later epochs
  function automatic void push_hit(int role);
    record_t item;
    bit      with_tag = role == 0 && readout != NBK_READOUT_STREAM;
    item.data                                         = '0;
    item.data[NBK_REC_KIND_HI:NBK_REC_KIND_LO]        = NBK_REC_HIT;
    item.data[NBK_REC_EPOCH_HI:NBK_REC_EPOCH_LO]      = 2'(epoch_count);
    item.data[NBK_REC_STAMP_HI:NBK_REC_STAMP_LO]      = now;
    item.data[NBK_REC_CHANNEL_HI:NBK_REC_CHANNEL_LO]  = 6'($urandom);
    item.data[NBK_REC_CODE_HI:NBK_REC_CODE_LO]        = 8'($urandom);
    item.leaves = with_tag || readout != NBK_READOUT_TRIGGERED;
    item.kind   = with_tag ? NBK_KIND_TAG : NBK_KIND_HIT;
    item.body   = hit_body(item.data, with_tag);
    if (role == 0) early_hit = stream.size();
    stream.push_back(item);
  endfunction

  function automatic void push_sync_marker(logic [31:0] jump);
    record_t     item;
    logic [63:0] packet = '0;
    item.data                                    = '0;
    item.data[NBK_REC_KIND_HI:NBK_REC_KIND_LO]   = NBK_REC_SYNC_MARKER;
    item.data[NBK_REC_EPOCH_HI:NBK_REC_EPOCH_LO] = 2'(epoch_count);
    item.data[NBK_REC_STAMP_HI:NBK_REC_STAMP_LO] = jump;
    item.data[NBK_REC_SEQ_HI:NBK_REC_SEQ_LO]     = 7'(sync_sequence);
    packet[NBK_PKT_SUB_HI:NBK_PKT_SUB_LO]        = NBK_SUB_SYNC_MARKER;
    packet[NBK_SMK_DELTA_HI:NBK_SMK_DELTA_LO]    = jump;
    packet[NBK_SMK_SEQ_HI:NBK_SMK_SEQ_LO]        = 7'(sync_sequence);
    packet[NBK_SMK_EPOCH_HI:NBK_SMK_EPOCH_LO]    = 2'(epoch_count);
    item.leaves                                  = 1'b1;
    item.kind                                    = NBK_KIND_CTRL;
    item.body                                    = packet[NBK_PKT_SUB_HI:NBK_PKT_CRC_HI+1];
    stream.push_back(item);
  endfunction

  function automatic bit is_sync_cycle(int value);
    return value >= FIRST_SYNC_CYCLE && value < FIRST_SYNC_CYCLE + SYNCS * SYNC_SPACING &&
        (value - FIRST_SYNC_CYCLE) % SYNC_SPACING == 0;
  endfunction

  function automatic bit is_epoch_hit_cycle(int value);
    return is_sync_cycle(value - EPOCH_HIT_DELAY);
  endfunction

  // Output events
  task automatic check_summary(logic [NBK_BODY_W-1:0] body);
    logic [63:0] packet = '0;
    packet[NBK_PKT_SUB_HI:NBK_PKT_CRC_HI+1] = body;
    summaries++;
    `NBK_CHECK(readout != NBK_READOUT_STREAM, "trigger summary in streaming mode");
    `NBK_CHECK_EQ(int'(packet[NBK_SUM_ID_HI:NBK_SUM_ID_LO]), trigger_id, "summary trigger ID");
    `NBK_CHECK_EQ(packet[NBK_SUM_LATE:NBK_SUM_MISSED], 3'b000, "summary flags");
    // Stale records match nothing, so only the early hit counts
    `NBK_CHECK_EQ(int'(packet[NBK_SUM_HITS_HI:NBK_SUM_HITS_LO]), 1, "summary hit count");
    `NBK_CHECK_EQ(int'(packet[NBK_SUM_DROPS_HI:NBK_SUM_DROPS_LO]), 0, "summary drop count");
    `NBK_CHECK(early_hit_left, "summary ahead of the hit it counts");
  endtask

  task automatic check_event(logic [1:0] kind, logic [NBK_BODY_W-1:0] body);
    logic [63:0] packet = '0;
    packet[NBK_PKT_SUB_HI:NBK_PKT_CRC_HI+1] = body;
    if (kind == NBK_KIND_CTRL && packet[NBK_PKT_SUB_HI:NBK_PKT_SUB_LO] == NBK_SUB_SUMMARY) begin
      check_summary(body);
      return;
    end
    while (expected_next < next_read && !stream[expected_next].leaves) expected_next++;
    if (expected_next >= next_read) begin
      `NBK_ERROR($sformatf("event kind %0d body 'h%011h with no record to account for it", kind,
                           body));
      return;
    end
    `NBK_CHECK(kind === stream[expected_next].kind && body === stream[expected_next].body,
               $sformatf("record %0d left as kind %0d body 'h%011h, expected kind %0d body 'h%011h",
                         expected_next, kind, body, stream[expected_next].kind,
                         stream[expected_next].body));
    if (expected_next == early_hit) early_hit_left = 1'b1;
    expected_next++;
  endtask

  // Timing unit, merge and buffer stand-ins for the cycle ahead
  task automatic drive();
    trig_valid = 1'b0;
    sync_load  = 1'b0;
    if (is_sync_cycle(cycle)) begin
      logic [31:0] jump = 32'($urandom_range(200000)) - 32'd100000;
      epoch_count = (epoch_count + 1) % 4;
      sync_sequence++;
      now        = now + 32'd1 + jump;
      epoch      = 2'(epoch_count);
      sync_load  = 1'b1;
      sync_delta = jump;
      push_sync_marker(jump);
    end else begin
      now = now + 32'd1;
    end

    if (cycle == EARLY_HIT_CYCLE) push_hit(0);
    if (cycle >= STALE_FIRST_CYCLE && cycle < STALE_FIRST_CYCLE + STALE_HITS) push_hit(1);
    if (is_epoch_hit_cycle(cycle)) push_hit(2);
    if (cycle == TRIG_TIME_CYCLE) trigger_time = now;
    if (cycle == TRIG_PRESENT_CYCLE) begin
      trig_valid = 1'b1;
      trig_id    = 7'(trigger_id);
      trig_time  = trigger_time;
      trig_age   = 16'(TRIG_AGE);
    end

    // Held records stay in the buffer until their release
    if (cycle == EARLY_RELEASE_CYCLE) released = early_hit + 1;
    if (cycle >= RELEASE_CYCLE) released = stream.size();
    rec_valid = next_read < released;
    rec_data  = rec_valid ? stream[next_read].data : '0;

    oldest_valid = 1'b0;
    for (int i = next_read; i < stream.size(); i++) begin
      logic [63:0] data = stream[i].data;
      if (data[NBK_REC_KIND_HI:NBK_REC_KIND_LO] != NBK_REC_SYNC_MARKER) begin
        oldest_valid = 1'b1;
        oldest_stamp = data[NBK_REC_STAMP_HI:NBK_REC_STAMP_LO];
        oldest_epoch = data[NBK_REC_EPOCH_HI:NBK_REC_EPOCH_LO];
        break;
      end
    end
    low_water       = now - 32'(HORIZON);
    low_water_epoch = epoch;
    evt_ready       = $urandom_range(99) < 80;
  endtask

  // What the next rising edge does
  task automatic observe();
    if (stale_event === 1'b1) stale_pulses++;
    if (accepted_event === 1'b1) accepted_pulses++;
    if (late_event === 1'b1 || busy_event === 1'b1 || missed_event === 1'b1) flagged_pulses++;
    if (held)
      `NBK_CHECK(evt_valid === 1'b1 && evt_kind === held_kind && evt_body === held_body,
                 "event changed or withdrawn before it was taken");
    held      = evt_valid === 1'b1 && !evt_ready;
    held_kind = evt_kind;
    held_body = evt_body;
    if (evt_valid !== 1'b0 && evt_valid !== 1'b1) `NBK_ERROR("m_evt_valid unknown");
    if (rec_valid && rec_ready === 1'b1) next_read++;
    if (evt_valid === 1'b1 && evt_ready) check_event(evt_kind, evt_body);
  endtask

  task automatic step();
    @(negedge clk);
    cycle++;
    drive();
    #1;
    observe();
  endtask

  task automatic run_mode(logic [1:0] mode, string name);
    int stale_expected = (mode == NBK_READOUT_STREAM) ? 0 : STALE_HITS;
    stream.delete();
    next_read       = 0;
    released        = 0;
    expected_next   = 0;
    cycle           = 0;
    epoch_count     = 0;
    early_hit       = -1;
    early_hit_left  = 1'b0;
    stale_pulses    = 0;
    accepted_pulses = 0;
    flagged_pulses  = 0;
    summaries       = 0;
    held            = 1'b0;
    trigger_id      = $urandom_range(127);

    @(negedge clk);
    rst          = 1'b1;
    readout      = mode;
    rec_valid    = 1'b0;
    trig_valid   = 1'b0;
    sync_load    = 1'b0;
    evt_ready    = 1'b0;
    oldest_valid = 1'b0;
    now          = $urandom;
    epoch        = 2'd0;
    repeat (8) @(negedge clk);
    rst = 1'b0;

    while (cycle < END_CYCLE) step();

    while (expected_next < stream.size() && !stream[expected_next].leaves) expected_next++;
    `NBK_CHECK_EQ(next_read, stream.size(), $sformatf("%s: records read", name));
    `NBK_CHECK_EQ(expected_next, stream.size(), $sformatf("%s: records left", name));
    `NBK_CHECK_EQ(stale_pulses, stale_expected, $sformatf("%s: STALE_EPOCH pulses", name));
    `NBK_CHECK_EQ(flagged_pulses, 0, $sformatf("%s: late, busy or missed pulses", name));
    if (mode != NBK_READOUT_STREAM) begin
      `NBK_CHECK_EQ(accepted_pulses, 1, $sformatf("%s: accepted pulses", name));
      `NBK_CHECK_EQ(summaries, 1, $sformatf("%s: summaries", name));
    end
    $display("%s: %0d records, %0d stale pulses, %0d summaries", name, stream.size(),
             stale_pulses, summaries);
  endtask

  initial begin
    void'($urandom(nbk_tb_pkg::tb_seed()));
    run_mode(NBK_READOUT_TRIGGERED, "triggered");
    run_mode(NBK_READOUT_COMBINED, "combined");
    run_mode(NBK_READOUT_STREAM, "streaming");
    `NBK_FINISH;
  end

endmodule
