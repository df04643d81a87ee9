// Matcher with records waiting across many syncs, and sync markers counted ahead of where they stood
`timescale 1ns / 1ps
`include "nbk_tb.svh"

module nbk_matcher_stale_tb;
  `include "nbk_defs.vh"

  localparam integer HORIZON = 64;
  localparam integer LATENCY = 100;
  localparam integer PRE = 64;
  localparam integer POST = 100;

  // Held output: early hits under one trigger, then six syncs with a hit
  // after each, and a trigger reaching back over the third load
  localparam integer EARLY_HITS = 16;
  localparam integer EARLY_FIRST_CYCLE = 20;
  localparam integer EARLY_TRIG_CYCLE = 28;
  localparam integer EARLY_TRIG_PRESENT = 60;
  localparam integer FIRST_SYNC_CYCLE = 500;
  localparam integer SYNC_SPACING = 60;
  localparam integer SYNCS = 6;
  localparam integer EPOCH_HIT_DELAY = 20;
  localparam integer BACK_TRIG_CYCLE = FIRST_SYNC_CYCLE + 2 * SYNC_SPACING + 10;
  localparam integer BACK_TRIG_PRESENT = BACK_TRIG_CYCLE + 40;
  localparam integer RELEASE_CYCLE = FIRST_SYNC_CYCLE + SYNCS * SYNC_SPACING + 100;

  // One sync marker counted ahead of two hits and a run, then four markers
  // counted ahead of two hits
  localparam integer AHEAD_CYCLE = 2000;
  localparam integer FOUR_CYCLE = 3500;
  localparam integer FOUR_JUMP = 300;
  localparam integer END_CYCLE = 5500;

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
  logic [NBK_LOST_W-1:0] rec_lost = '0;
  logic [          31:0] rec_lost_delta = '0;
  logic                  oldest_valid = 1'b0;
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
      .s_rec_lost         (rec_lost),
      .s_rec_lost_delta   (rec_lost_delta),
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

  // Buffer contents in order. lost and lost_delta are the count and jump sum
  // of the sync markers dropped at the place right after the record.
  typedef struct {
    logic [63:0] data;
    int          lost;
    logic [31:0] lost_delta;
    int          push_cycle;
    int          offer_cycle;
  } record_t;

  typedef struct {
    logic [1:0]            kind;
    logic [NBK_BODY_W-1:0] body;
    int                    record;
    int                    tag;
  } event_t;

  typedef struct {
    int          id;
    logic [31:0] base_time;
  } trigger_t;

  record_t                stream       [$];
  event_t                 expected     [$];
  trigger_t               triggers     [$];
  int                     next_read = 0;

  // Run state
  int                     cycle = 0;
  int                     epoch_count = 0;
  int                     sync_sequence = 0;
  int                     first_id = 0;
  logic        [    31:0] loaded_total = '0;
  logic        [    31:0] read_passed = '0;
  logic        [     1:0] read_epoch = '0;
  int                     markers_read = 0;
  int                     most_waiting = 0;
  int                     hold_until = 0;
  int                     ahead_place = -1;
  int                     four_place = -1;

  // Model and observed totals
  int                     model_stale = 0;
  int                     model_hits   [int];
  int                     model_drops  [int];
  int                     tagged_left  [int];
  int                     summary_hits [int];
  int                     stale_pulses = 0;
  int                     accepted_pulses = 0;
  int                     flagged_pulses = 0;
  bit                     held = 1'b0;
  logic        [     1:0] held_kind;
  logic        [NBK_BODY_W-1:0] held_body;

  function automatic int signed_diff(logic [31:0] a, logic [31:0] b);
    return int'(a - b);
  endfunction

  function automatic logic [31:0] stamp_of(logic [63:0] data);
    return data[NBK_REC_STAMP_HI:NBK_REC_STAMP_LO];
  endfunction

  // Stream building
  function automatic void push(logic [63:0] data);
    record_t item;
    item.data        = data;
    item.lost        = 0;
    item.lost_delta  = '0;
    item.push_cycle  = cycle;
    item.offer_cycle = cycle + HORIZON;
    if (item.offer_cycle < hold_until) item.offer_cycle = hold_until;
    if (stream.size() > 0 && stream[$].offer_cycle > item.offer_cycle)
      item.offer_cycle = stream[$].offer_cycle;
    stream.push_back(item);
  endfunction

  function automatic int push_hit();
    logic [63:0] data = '0;
    data[NBK_REC_KIND_HI:NBK_REC_KIND_LO]       = NBK_REC_HIT;
    data[NBK_REC_EPOCH_HI:NBK_REC_EPOCH_LO]     = 2'(epoch_count);
    data[NBK_REC_STAMP_HI:NBK_REC_STAMP_LO]     = now;
    data[NBK_REC_CHANNEL_HI:NBK_REC_CHANNEL_LO] = 6'($urandom);
    data[NBK_REC_CODE_HI:NBK_REC_CODE_LO]       = 8'($urandom);
    push(data);
    return stream.size() - 1;
  endfunction

  function automatic void push_run(int span, int count);
    logic [63:0] data = '0;
    data[NBK_REC_KIND_HI:NBK_REC_KIND_LO]   = NBK_REC_RUN;
    data[NBK_REC_EPOCH_HI:NBK_REC_EPOCH_LO] = 2'(epoch_count);
    data[NBK_REC_STAMP_HI:NBK_REC_STAMP_LO] = now;
    data[NBK_REC_SPAN_HI:NBK_REC_SPAN_LO]   = NBK_RUN_SPAN_W'(span);
    data[NBK_REC_COUNT_HI:NBK_REC_COUNT_LO] = NBK_RUN_COUNT_W'(count);
    push(data);
  endfunction

  // A sync loads in the cycle ahead. Its marker enters the stream, or is
  // dropped and counted at the place right after record `place`.
  function automatic void load_sync(logic [31:0] jump, int place);
    logic [63:0] data = '0;
    epoch_count++;
    sync_sequence++;
    loaded_total = loaded_total + jump;
    now          = now + 32'd1 + jump;
    epoch        = 2'(epoch_count);
    sync_load    = 1'b1;
    sync_delta   = jump;
    if (epoch_count - markers_read > most_waiting) most_waiting = epoch_count - markers_read;
    if (place >= 0) begin
      stream[place].lost++;
      stream[place].lost_delta += jump;
      return;
    end
    data[NBK_REC_KIND_HI:NBK_REC_KIND_LO]   = NBK_REC_SYNC_MARKER;
    data[NBK_REC_EPOCH_HI:NBK_REC_EPOCH_LO] = 2'(epoch_count);
    data[NBK_REC_STAMP_HI:NBK_REC_STAMP_LO] = jump;
    data[NBK_REC_SEQ_HI:NBK_REC_SEQ_LO]     = 7'(sync_sequence);
    push(data);
  endfunction

  // Trigger at the tile time of cycle `at`, given in the current base
  function automatic void present_trigger(int offset, int at);
    int          id = (first_id + offset) % 128;
    logic [31:0] time_value = now - 32'(cycle - at);
    trig_valid = 1'b1;
    trig_id    = 7'(id);
    trig_time  = time_value;
    trig_age   = 16'(cycle - at);
    triggers.push_back('{id, time_value - loaded_total});
    model_hits[id]  = 0;
    model_drops[id] = 0;
    tagged_left[id] = 0;
  endfunction

  // The matcher reads a record: what it must send, from the jump sum and
  // epoch of the markers counted so far
  function automatic void read_record(int index);
    record_t     item = stream[index];
    logic [63:0] data = item.data;
    logic [63:0] packet = '0;
    logic [ 1:0] kind = data[NBK_REC_KIND_HI:NBK_REC_KIND_LO];
    logic [31:0] first = stamp_of(data) - read_passed;
    logic [31:0] last = first;
    bit          stale;
    int          tag = -1;
    int          match_count = 0;
    event_t      out;

    if (kind == NBK_REC_RUN) last = first + 32'(data[NBK_REC_SPAN_HI:NBK_REC_SPAN_LO]);
    stale = (kind == NBK_REC_HIT || kind == NBK_REC_RUN) &&
        data[NBK_REC_EPOCH_HI:NBK_REC_EPOCH_LO] != read_epoch;
    if (stale && readout != NBK_READOUT_STREAM) model_stale++;

    // Window matching in the base the matcher holds for the record
    if (!stale && readout != NBK_READOUT_STREAM && (kind == NBK_REC_HIT || kind == NBK_REC_RUN))
      foreach (triggers[k]) begin
        logic [31:0] t = triggers[k].base_time;
        if (signed_diff(last, t - 32'(PRE)) < 0 || signed_diff(t + 32'(POST), first) < 0) continue;
        if (kind == NBK_REC_RUN) begin
          model_drops[triggers[k].id] += int'(data[NBK_REC_COUNT_HI:NBK_REC_COUNT_LO]);
          continue;
        end
        match_count++;
        if (tag < 0 || (triggers[k].id - first_id + 128) % 128 < (tag - first_id + 128) % 128)
          tag = triggers[k].id;
      end
    if (tag >= 0) model_hits[tag]++;

    out.record = index;
    out.tag    = tag;
    out.kind   = NBK_KIND_CTRL;
    case (kind)
      NBK_REC_HIT: begin
        out.kind = tag >= 0 ? NBK_KIND_TAG : NBK_KIND_HIT;
        packet[NBK_HIT_CHANNEL_HI:NBK_HIT_CHANNEL_LO] = data[NBK_REC_CHANNEL_HI:NBK_REC_CHANNEL_LO];
        packet[NBK_HIT_STAMP_HI:NBK_HIT_STAMP_LO] = data[NBK_REC_STAMP_LO+:24];
        packet[NBK_HIT_CODE_HI:NBK_HIT_CODE_LO] = data[NBK_REC_CODE_HI:NBK_REC_CODE_LO];
        packet[NBK_HIT_SAMPLE_HI:NBK_HIT_SAMPLE_LO] = data[NBK_REC_SAMPLE_HI:NBK_REC_SAMPLE_LO];
        if (tag >= 0) begin
          packet[NBK_HIT_MULTI]                   = match_count > 1;
          packet[NBK_HIT_TRIG_HI:NBK_HIT_TRIG_LO] = 3'(tag);
        end
      end
      NBK_REC_RUN: begin
        packet[NBK_PKT_SUB_HI:NBK_PKT_SUB_LO]     = NBK_SUB_DROP_RUN;
        packet[NBK_RUN_FIRST_HI:NBK_RUN_FIRST_LO] = data[NBK_REC_STAMP_LO+:24];
        packet[NBK_RUN_COUNT_HI:NBK_RUN_COUNT_LO] = data[NBK_REC_COUNT_HI:NBK_REC_COUNT_LO];
        packet[NBK_RUN_BUFFER]                    = data[NBK_REC_BUFFER_RUN];
      end
      NBK_REC_SYNC_MARKER: begin
        packet[NBK_PKT_SUB_HI:NBK_PKT_SUB_LO]     = NBK_SUB_SYNC_MARKER;
        packet[NBK_SMK_DELTA_HI:NBK_SMK_DELTA_LO] = stamp_of(data);
        packet[NBK_SMK_SEQ_HI:NBK_SMK_SEQ_LO]     = data[NBK_REC_SEQ_HI:NBK_REC_SEQ_LO];
        packet[NBK_SMK_EPOCH_HI:NBK_SMK_EPOCH_LO] = data[NBK_REC_EPOCH_HI:NBK_REC_EPOCH_LO];
      end
      default: begin
        packet[NBK_PKT_SUB_HI:NBK_PKT_SUB_LO]     = NBK_SUB_TIME_MARKER;
        packet[NBK_TMK_HIGH_HI:NBK_TMK_HIGH_LO]   = data[NBK_REC_STAMP_HI-:8];
        packet[NBK_TMK_EPOCH_HI:NBK_TMK_EPOCH_LO] = data[NBK_REC_EPOCH_HI:NBK_REC_EPOCH_LO];
      end
    endcase
    out.body = packet[NBK_PKT_SUB_HI:NBK_PKT_CRC_HI+1];
    if (!(readout == NBK_READOUT_TRIGGERED && (kind == NBK_REC_RUN ||
                                               (kind == NBK_REC_HIT && tag < 0))))
      expected.push_back(out);

    // Markers counted after the record
    if (kind == NBK_REC_SYNC_MARKER) begin
      read_passed = read_passed + stamp_of(data);
      read_epoch  = data[NBK_REC_EPOCH_HI:NBK_REC_EPOCH_LO];
      markers_read++;
    end
    read_passed = read_passed + item.lost_delta;
    read_epoch  = read_epoch + 2'(item.lost);
    markers_read += item.lost;
  endfunction

  // Output events
  task automatic check_summary(logic [NBK_BODY_W-1:0] body);
    logic [63:0] packet = '0;
    int          id;
    packet[NBK_PKT_SUB_HI:NBK_PKT_CRC_HI+1] = body;
    id = int'(packet[NBK_SUM_ID_HI:NBK_SUM_ID_LO]);
    `NBK_CHECK(readout != NBK_READOUT_STREAM, "trigger summary in streaming mode");
    `NBK_CHECK_EQ(packet[NBK_SUM_LATE:NBK_SUM_MISSED], 3'b000, "summary flags");
    if (!model_hits.exists(id) || summary_hits.exists(id)) begin
      `NBK_ERROR($sformatf("summary of trigger %0d, which is not live", id));
      return;
    end
    summary_hits[id] = int'(packet[NBK_SUM_HITS_HI:NBK_SUM_HITS_LO]);
    // Every hit a summary counts has left ahead of it
    `NBK_CHECK_EQ(summary_hits[id], tagged_left[id], $sformatf(
                  "hit count of trigger %0d against its tagged hits sent", id));
    `NBK_CHECK_EQ(int'(packet[NBK_SUM_DROPS_HI:NBK_SUM_DROPS_LO]), model_drops[id], $sformatf(
                  "drop count of trigger %0d", id));
  endtask

  task automatic check_event(logic [1:0] kind, logic [NBK_BODY_W-1:0] body);
    logic   [63:0] packet = '0;
    event_t        want;
    packet[NBK_PKT_SUB_HI:NBK_PKT_CRC_HI+1] = body;
    if (kind == NBK_KIND_CTRL && packet[NBK_PKT_SUB_HI:NBK_PKT_SUB_LO] == NBK_SUB_SUMMARY) begin
      check_summary(body);
      return;
    end
    if (expected.size() == 0) begin
      `NBK_ERROR($sformatf("event kind %0d body 'h%011h with no record read", kind, body));
      return;
    end
    want = expected.pop_front();
    `NBK_CHECK(kind === want.kind && body === want.body, $sformatf(
               "record %0d left as kind %0d body 'h%011h, expected kind %0d body 'h%011h",
               want.record, kind, body, want.kind, want.body));
    if (want.tag >= 0) begin
      tagged_left[want.tag]++;
      `NBK_CHECK(!summary_hits.exists(want.tag), $sformatf(
                 "hit record %0d left after the summary of trigger %0d", want.record, want.tag));
    end
  endtask

  // Timing unit, merge and buffer stand-ins for the cycle ahead
  task automatic drive();
    trig_valid = 1'b0;
    sync_load  = 1'b0;

    // Held output
    if (cycle >= FIRST_SYNC_CYCLE && cycle < FIRST_SYNC_CYCLE + SYNCS * SYNC_SPACING &&
        (cycle - FIRST_SYNC_CYCLE) % SYNC_SPACING == 0)
      load_sync(32'($urandom_range(200000)) - 32'd100000, -1);
    else if (cycle == AHEAD_CYCLE + 10) load_sync(32'($urandom_range(1000)) - 32'd500, ahead_place);
    else if (cycle >= FOUR_CYCLE + 10 && cycle <= FOUR_CYCLE + 16 && cycle % 2 == 0)
      load_sync(32'(FOUR_JUMP), four_place);
    else now = now + 32'd1;

    if (cycle >= EARLY_FIRST_CYCLE && cycle < EARLY_FIRST_CYCLE + EARLY_HITS) void'(push_hit());
    if (cycle >= FIRST_SYNC_CYCLE + EPOCH_HIT_DELAY &&
        cycle < FIRST_SYNC_CYCLE + SYNCS * SYNC_SPACING + EPOCH_HIT_DELAY &&
        (cycle - FIRST_SYNC_CYCLE - EPOCH_HIT_DELAY) % SYNC_SPACING == 0)
      void'(push_hit());
    if (cycle == EARLY_TRIG_PRESENT) present_trigger(0, EARLY_TRIG_CYCLE);
    if (cycle == BACK_TRIG_PRESENT) present_trigger(1, BACK_TRIG_CYCLE);

    // Records ahead of a dropped marker's place wait until the trigger is in
    if (cycle == AHEAD_CYCLE) begin
      hold_until  = AHEAD_CYCLE + 80;
      ahead_place = push_hit();
    end
    if (cycle == AHEAD_CYCLE + 1 || cycle == AHEAD_CYCLE + 2) void'(push_hit());
    if (cycle == AHEAD_CYCLE + 3) push_run(5, 3);
    if (cycle == AHEAD_CYCLE + 30) void'(push_hit());
    if (cycle == AHEAD_CYCLE + 40) present_trigger(2, AHEAD_CYCLE + 5);

    if (cycle == FOUR_CYCLE) begin
      hold_until = FOUR_CYCLE + 80;
      four_place = push_hit();
    end
    if (cycle == FOUR_CYCLE + 1 || cycle == FOUR_CYCLE + 2) void'(push_hit());
    if (cycle == FOUR_CYCLE + 40) void'(push_hit());
    if (cycle == FOUR_CYCLE + 50) present_trigger(3, FOUR_CYCLE + 1);

    rec_valid = next_read < stream.size() && stream[next_read].offer_cycle <= cycle;
    if (rec_valid) begin
      rec_data       = stream[next_read].data;
      rec_lost       = NBK_LOST_W'(stream[next_read].lost);
      rec_lost_delta = stream[next_read].lost_delta;
    end else begin
      rec_data       = '0;
      rec_lost       = '0;
      rec_lost_delta = '0;
    end

    // A record other than a sync marker in the buffer; newer ones are still in the merge
    oldest_valid = 1'b0;
    for (int i = next_read; i < stream.size(); i++) begin
      logic [63:0] data = stream[i].data;
      if (stream[i].push_cycle + HORIZON > cycle) break;
      if (data[NBK_REC_KIND_HI:NBK_REC_KIND_LO] != NBK_REC_SYNC_MARKER) begin
        oldest_valid = 1'b1;
        break;
      end
    end
    low_water       = now - 32'(HORIZON);
    low_water_epoch = epoch;
    evt_ready       = cycle >= RELEASE_CYCLE && $urandom_range(99) < 80;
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
    if (rec_valid && rec_ready === 1'b1) begin
      read_record(next_read);
      next_read++;
    end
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
    int stale_expected = (mode == NBK_READOUT_STREAM) ? 0 : 3;
    stream.delete();
    expected.delete();
    triggers.delete();
    model_hits.delete();
    model_drops.delete();
    tagged_left.delete();
    summary_hits.delete();
    next_read       = 0;
    cycle           = 0;
    epoch_count     = 0;
    loaded_total    = '0;
    read_passed     = '0;
    read_epoch      = '0;
    markers_read    = 0;
    most_waiting    = 0;
    hold_until      = 0;
    ahead_place     = -1;
    four_place      = -1;
    model_stale     = 0;
    stale_pulses    = 0;
    accepted_pulses = 0;
    flagged_pulses  = 0;
    held            = 1'b0;
    first_id        = $urandom_range(127);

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

    `NBK_CHECK_EQ(next_read, stream.size(), $sformatf("%s: records read", name));
    `NBK_CHECK_EQ(expected.size(), 0, $sformatf("%s: records still to leave", name));
    `NBK_CHECK(most_waiting >= SYNCS, $sformatf(
               "%s: only %0d syncs waited behind the held output", name, most_waiting));
    `NBK_CHECK_EQ(model_stale, stale_expected, $sformatf("%s: stale records in the model", name));
    `NBK_CHECK_EQ(stale_pulses, model_stale, $sformatf("%s: STALE_EPOCH pulses", name));
    `NBK_CHECK_EQ(flagged_pulses, 0, $sformatf("%s: late, busy or missed pulses", name));
    if (mode != NBK_READOUT_STREAM) begin
      int ids[4];
      foreach (ids[k]) ids[k] = (first_id + k) % 128;
      `NBK_CHECK_EQ(accepted_pulses, 4, $sformatf("%s: accepted pulses", name));
      `NBK_CHECK_EQ(model_hits[ids[0]], EARLY_HITS, $sformatf("%s: early hits in the model", name));
      `NBK_CHECK_EQ(model_hits[ids[1]], 3, $sformatf("%s: hits reached back in the model", name));
      `NBK_CHECK_EQ(model_hits[ids[2]], 2, $sformatf("%s: hits around the stale ones", name));
      `NBK_CHECK_EQ(model_hits[ids[3]], 2, $sformatf("%s: hits around the four markers", name));
      foreach (ids[k]) begin
        if (!summary_hits.exists(ids[k]))
          `NBK_ERROR($sformatf("%s: no summary of trigger %0d", name, ids[k]));
        else
          `NBK_CHECK_EQ(summary_hits[ids[k]], model_hits[ids[k]], $sformatf(
                        "%s: hit count of trigger %0d", name, ids[k]));
      end
    end
    $display("%s: %0d records, %0d syncs waited at most, %0d stale pulses, %0d summaries", name,
             stream.size(), most_waiting, stale_pulses, summary_hits.size());
  endtask

  initial begin
    void'($urandom(nbk_tb_pkg::tb_seed()));
    run_mode(NBK_READOUT_TRIGGERED, "triggered");
    run_mode(NBK_READOUT_COMBINED, "combined");
    run_mode(NBK_READOUT_STREAM, "streaming");
    `NBK_FINISH;
  end

endmodule
