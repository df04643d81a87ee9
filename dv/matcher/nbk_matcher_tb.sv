// Trigger matcher testbench with its own window-matching model
`timescale 1ns / 1ps
`include "nbk_tb.svh"

module nbk_matcher_tb;
  `include "nbk_defs.vh"

  localparam integer HORIZON = 256;
  localparam integer TRIG_SPACING = 200;
  localparam integer RESOLVE_CYCLES = 16;
  localparam integer ON_TIME_SLACK = 64;
  localparam integer DUE_SLACK = 256;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #5 clk = ~clk;

  logic [           1:0] readout = NBK_READOUT_TRIGGERED;
  logic [   NBK_L_W-1:0] latency = NBK_L_W'(NBK_RST_LATENCY);
  logic [ NBK_PRE_W-1:0] pre = NBK_PRE_W'(NBK_RST_PRE);
  logic [NBK_POST_W-1:0] post = NBK_POST_W'(NBK_RST_POST);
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
  logic                  evt_fine;
  logic [NBK_FINE_W-1:0] evt_q;
  logic accepted_event, late_event, busy_event, missed_event, stale_event;

  nbk_matcher dut (
      .clk                (clk),
      .rst                (rst),
      .readout            (readout),
      .latency            (latency),
      .pre                (pre),
      .post               (post),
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
      .m_evt_fine         (evt_fine),
      .m_evt_q            (evt_q),
      .trig_accepted_event(accepted_event),
      .trig_late_event    (late_event),
      .trig_busy_event    (busy_event),
      .trig_missed_event  (missed_event),
      .stale_event        (stale_event)
  );

  nbk_tb_watchdog #(.DEFAULT_CYCLES(400000)) watchdog (.clk(clk));

  // Stream records, in buffer order
  // A sync marker's place is its load time, every other record's its stamp.
  // lost and lost_delta are the count and the jump sum of the sync markers
  // dropped right after the record. passed and marker_epoch are the jump sum
  // and the epoch of the markers the matcher has counted when it reads the
  // record, predicted until then.
  typedef struct {
    logic [63:0] data;
    int epoch;
    longint release_cycle;
    bit emitted;
    logic [31:0] place;
    int lost;
    logic [31:0] lost_delta;
    logic [31:0] passed;
    logic [1:0] marker_epoch;
    bit stale;
    longint read_cycle;
  } record_t;

  record_t records  [$];
  int      pending  [$];
  int      buffered [$];
  int      read_back[$];

  logic [1:0] readout_order[3] = '{NBK_READOUT_TRIGGERED, NBK_READOUT_COMBINED, NBK_READOUT_STREAM};

  // Triggers
  typedef struct {
    int id;
    int epoch;
    logic [31:0] loaded;
    logic [31:0] time_value;
    longint present_cycle;
    bit summarized;
    longint summary_cycle;
    longint due_cycle;
  } trigger_t;

  typedef struct {
    int id;
    bit late;
    bit busy;
    bit missed;
    bit overwritten;
    bit seen;
  } flagged_t;

  typedef struct {
    longint present_cycle;
    longint time_cycle;
    int id;
    int age;
  } plan_t;

  trigger_t           accepted                    [             $];
  int                 slot_owner                  [NBK_TRIG_SLOTS];
  flagged_t           flagged                     [             $];
  plan_t              plans                       [             $];

  // Run state
  string              test_name;
  int unsigned        seed;
  longint             cycle = 0;
  int                 epoch_count = 0;
  // Jumps of every sync loaded, and of the markers the matcher has counted
  logic        [31:0] loaded_total = '0;
  logic        [31:0] read_passed = '0;
  logic        [ 1:0] read_epoch = '0;
  int                 sync_sequence = 0;
  int                 last_id = -1;
  longint             last_planned = -1000;
  int                 next_id = 0;

  // Knobs
  int                 hit_per_mille = 60;
  int                 run_per_mille = 0;
  int                 buffer_run_per_mille = 0;
  int                 trig_per_mille = 4;
  int                 ready_percent = 80;
  int                 bubble_percent = 10;
  int                 late_percent = 10;
  int                 skip_percent = 5;
  int                 skip_max = 2;
  int                 dup_percent = 5;
  int                 run_span_max = HORIZON - 4;
  int                 buffer_span_max = 4000;
  longint             hold_start = -1;
  longint             hold_end = -1;
  bit                 quiet = 1'b0;
  // +count_samples counts every tagged sample record in a summary instead of
  // every tagged hit, the other reading of the hit count
  bit                 count_samples = 1'b0;
  longint             hits_blocked_until = 0;
  // Share of hits stamped with fine time, each with a random q
  int                 fine_percent = 0;
  int                 trig_spacing = TRIG_SPACING;
  // With a lead, a trigger arrives that many cycles after it is planned plus
  // its transit, and its time is the arrival less age and transit, so trigger
  // times lie in random order over L
  int                 arrival_lead = -1;
  // With a slack, a summary must leave within that many cycles once the
  // decided time is past T + POST
  int                 due_slack = 0;
  // Records wait in the buffer until this cycle
  longint             records_held_until = 0;
  // Share of syncs in lost_random whose marker the buffer drops
  int                 lost_percent = 0;

  // Cycles between the loads of a sync group in lost_random
  int                 sync_gap = 4;
  // With a period, the output takes an event only in every period-th cycle
  int                 ready_period = 0;
  // With a period, the output is also held for hold_length cycles of every period
  int                 hold_period = 0;
  int                 hold_length = 0;
  // Share of jumps in lost_random drawn from the whole 32-bit range
  int                 wide_jump_percent = 0;

  // Observed totals
  int pulse_accepted = 0, pulse_late = 0, pulse_busy = 0, pulse_missed = 0, pulse_stale = 0;
  int model_accepted = 0, model_late = 0, model_busy = 0, model_missed = 0;
  int window_accepted = 0, window_late = 0, window_busy = 0;
  int            resolving = -1;
  longint        resolve_at = 0;
  int            resolve_age = 0;
  logic   [31:0] resolve_time;
  int            resolve_epoch = 0;
  logic   [31:0] resolve_loaded;
  int            resolve_state = 0;
  int            sync_markers_emitted = 0;
  int            straddled_runs = 0;
  int            ring_turned_hits = 0;
  int            cross_epoch_tags = 0;
  int            definite_busy = 0;
  bit            ring_turned;
  int            slot_order_hits = 0;
  int            arrival_order_hits = 0;
  int            wrapped_hits = 0;
  int            widest_spread = 0;
  int hits_emitted = 0, tagged_emitted = 0, summaries_emitted = 0, multi_emitted = 0;
  int runs_emitted = 0, markers_emitted = 0;
  int flagged_emitted = 0, most_waiting = 0;
  int fine_tagged = 0, fine_continued = 0, fine_untagged = 0, coarse_tagged_later = 0;
  // Dropped sync markers and stale records
  int model_stale = 0, lost_made = 0, lost_refused = 0, due_summaries = 0;
  int marker_carriers = 0, next_carriers = 0, multi_carriers = 0;
  int                    last_carrier = -1;
  int                    place_ahead = -1;
  int                    read_markers = 0;
  int                    most_syncs_waiting = 0;
  int                    wrapped_sums = 0;
  int                    stale_read = 0;
  int                    stale_unread = 0;
  logic           [31:0] water_abs = '0;
  bit                    rec_taken = 1'b0;
  int                    stale_of_epoch  [int];
  int                    fine_by_q       [4] = '{0, 0, 0, 0};
  // What the matcher sent: hit events by record, hit counts of summaries by ID
  logic [           1:0] left_kind       [int];
  logic [NBK_BODY_W-1:0] left_body       [int];
  int                    summary_hits    [int];
  bit                    evt_held = 1'b0;
  logic [           1:0] held_kind;
  logic [NBK_BODY_W-1:0] held_body;

  function automatic logic [31:0] stamp_of(int index);
    return records[index].data[NBK_REC_STAMP_HI:NBK_REC_STAMP_LO];
  endfunction

  function automatic logic [1:0] kind_of(int index);
    return records[index].data[NBK_REC_KIND_HI:NBK_REC_KIND_LO];
  endfunction

  function automatic int signed_diff(logic [31:0] a, logic [31:0] b);
    return int'(a - b);
  endfunction

  function automatic logic [31:0] run_last(int index);
    return stamp_of(index) + 32'(records[index].data[NBK_REC_SPAN_HI:NBK_REC_SPAN_LO]);
  endfunction

  // Time values in the current base. A record is moved by the jumps loaded
  // less those of the markers counted before the matcher reads it.
  function automatic logic [31:0] record_time(int index, logic [31:0] value);
    return value - records[index].passed + loaded_total;
  endfunction

  function automatic logic [31:0] trigger_time(int k);
    return accepted[k].time_value - accepted[k].loaded + loaded_total;
  endfunction

  // A sync marker's place lies in the base of its own epoch
  function automatic logic [31:0] place_time(int index);
    logic [31:0] value = record_time(index, records[index].place);
    if (kind_of(index) == NBK_REC_SYNC_MARKER) value = value - stamp_of(index);
    return value;
  endfunction

  // Window of trigger k against a time in the current base
  function automatic bit in_window(int k, logic [31:0] value);
    logic [31:0] t = trigger_time(k);
    return signed_diff(value, t - 32'(pre)) >= 0 && signed_diff(t + 32'(post), value) >= 0;
  endfunction

  function automatic bit ends_after(int k, logic [31:0] value);
    logic [31:0] t = trigger_time(k);
    return signed_diff(t + 32'(post), value) >= 0 && signed_diff(value, t) < (1 << 30);
  endfunction

  // Lowest matching ID counted mod 128 from the oldest live trigger
  function automatic int tag_of(int index, output bit multi);
    logic [31:0] stamp = record_time(index, stamp_of(index));
    int          start_id = -1;
    int          best = -1;
    int          best_rank = 999;
    int          match_count = 0;
    int          first = accepted.size() > 32 ? accepted.size() - 32 : 0;
    multi = 1'b0;
    if (readout == NBK_READOUT_STREAM) return -1;
    for (int k = first; k < accepted.size(); k++) begin
      if (start_id < 0 && ends_after(k, stamp)) start_id = accepted[k].id;
    end
    for (int k = first; k < accepted.size(); k++) begin
      if (in_window(k, stamp)) begin
        int rank = (accepted[k].id - start_id + 128) % 128;
        match_count++;
        if (rank < best_rank) begin
          best_rank = rank;
          best      = k;
        end
      end
    end
    multi       = match_count > 1;
    ring_turned = 1'b0;
    for (int k = first; k < accepted.size(); k++)
    if (best >= 0 && in_window(k, stamp) &&
        accepted[k].id % NBK_TRIG_SLOTS < accepted[best].id % NBK_TRIG_SLOTS)
      ring_turned = 1'b1;
    return best;
  endfunction

  // The choice in ring order of slots from the oldest live slot, which
  // differs from the ID order once live IDs spread over more than eight.
  // Only counted, to show that a test reaches such hits.
  function automatic int slot_order_tag(int index);
    logic [31:0] stamp = record_time(index, stamp_of(index));
    int          start_slot = -1;
    int          best = -1;
    int          best_rank = 99;
    int          first = accepted.size() > 32 ? accepted.size() - 32 : 0;
    for (int k = first; k < accepted.size(); k++) begin
      if (start_slot < 0 && ends_after(k, stamp)) start_slot = accepted[k].id % NBK_TRIG_SLOTS;
    end
    for (int k = first; k < accepted.size(); k++) begin
      if (in_window(k, stamp)) begin
        int rank = (accepted[k].id - start_slot + 128) % NBK_TRIG_SLOTS;
        if (rank < best_rank) begin
          best_rank = rank;
          best      = k;
        end
      end
    end
    return best;
  endfunction

  // The first matching trigger in order of acceptance
  function automatic int acceptance_order_tag(int index);
    int first = accepted.size() > 32 ? accepted.size() - 32 : 0;
    for (int k = first; k < accepted.size(); k++)
    if (in_window(k, record_time(index, stamp_of(index)))) return k;
    return -1;
  endfunction

  // A matching trigger whose ID is below the tag's, so the count went past 127
  function automatic bit lower_id_matches(int index, int tag);
    int first = accepted.size() > 32 ? accepted.size() - 32 : 0;
    for (int k = first; k < accepted.size(); k++)
    if (in_window(k, record_time(index, stamp_of(index))) && accepted[k].id < accepted[tag].id)
      return 1'b1;
    return 1'b0;
  endfunction

  // IDs from the oldest live trigger to the newest, counted mod 128
  function automatic int live_spread();
    int oldest = -1;
    int widest = 0;
    foreach (accepted[k]) begin
      if (accepted[k].summarized) continue;
      if (oldest < 0) oldest = accepted[k].id;
      if ((accepted[k].id - oldest + 128) % 128 > widest)
        widest = (accepted[k].id - oldest + 128) % 128;
    end
    return widest;
  endfunction

  function automatic bit run_overlaps(int k, int index);
    logic [31:0] first = record_time(index, stamp_of(index));
    logic [31:0] last = record_time(index, run_last(index));
    logic [31:0] t = trigger_time(k);
    return signed_diff(last, t - 32'(pre)) >= 0 && signed_diff(t + 32'(post), first) >= 0;
  endfunction

  // Expected event of one record; returns 0 when it leaves nothing
  function automatic bit expected_event(int index, output logic [1:0] kind,
                                        output logic [NBK_BODY_W-1:0] body);
    logic [63:0] packet = '0;
    logic [63:0] data = records[index].data;
    bit          multi;
    int          tag;
    kind = NBK_KIND_CTRL;
    case (data[NBK_REC_KIND_HI:NBK_REC_KIND_LO])
      NBK_REC_HIT: begin
        multi = 1'b0;
        tag   = records[index].stale ? -1 : tag_of(index, multi);
        if (readout == NBK_READOUT_TRIGGERED && tag < 0) return 1'b0;
        kind = (tag < 0) ? NBK_KIND_HIT : NBK_KIND_TAG;
        // With fine time only sample 0 of a tagged hit leaves tagged
        if (data[NBK_REC_FINE] && data[NBK_REC_SAMPLE_HI:NBK_REC_SAMPLE_LO] != 0) kind = NBK_KIND_HIT;
        packet[NBK_HIT_CHANNEL_HI:NBK_HIT_CHANNEL_LO] = data[NBK_REC_CHANNEL_HI:NBK_REC_CHANNEL_LO];
        packet[NBK_HIT_STAMP_HI:NBK_HIT_STAMP_LO] = data[NBK_REC_STAMP_LO+:24];
        packet[NBK_HIT_CODE_HI:NBK_HIT_CODE_LO] = data[NBK_REC_CODE_HI:NBK_REC_CODE_LO];
        packet[NBK_HIT_SAMPLE_HI:NBK_HIT_SAMPLE_LO] = data[NBK_REC_SAMPLE_HI:NBK_REC_SAMPLE_LO];
        if (kind == NBK_KIND_TAG) begin
          packet[NBK_HIT_MULTI]                   = multi;
          packet[NBK_HIT_TRIG_HI:NBK_HIT_TRIG_LO] = 3'(accepted[tag].id);
        end
      end
      NBK_REC_RUN: begin
        if (readout == NBK_READOUT_TRIGGERED) return 1'b0;
        packet[NBK_PKT_SUB_HI:NBK_PKT_SUB_LO]     = NBK_SUB_DROP_RUN;
        packet[NBK_RUN_FIRST_HI:NBK_RUN_FIRST_LO] = data[NBK_REC_STAMP_LO+:24];
        packet[NBK_RUN_COUNT_HI:NBK_RUN_COUNT_LO] = data[NBK_REC_COUNT_HI:NBK_REC_COUNT_LO];
        packet[NBK_RUN_BUFFER]                    = data[NBK_REC_BUFFER_RUN];
      end
      NBK_REC_TIME_MARKER: begin
        packet[NBK_PKT_SUB_HI:NBK_PKT_SUB_LO]     = NBK_SUB_TIME_MARKER;
        packet[NBK_TMK_HIGH_HI:NBK_TMK_HIGH_LO]   = data[NBK_REC_STAMP_HI-:8];
        packet[NBK_TMK_EPOCH_HI:NBK_TMK_EPOCH_LO] = data[NBK_REC_EPOCH_HI:NBK_REC_EPOCH_LO];
      end
      default: begin
        packet[NBK_PKT_SUB_HI:NBK_PKT_SUB_LO]     = NBK_SUB_SYNC_MARKER;
        packet[NBK_SMK_DELTA_HI:NBK_SMK_DELTA_LO] = data[NBK_REC_STAMP_HI:NBK_REC_STAMP_LO];
        packet[NBK_SMK_SEQ_HI:NBK_SMK_SEQ_LO]     = data[NBK_REC_SEQ_HI:NBK_REC_SEQ_LO];
        packet[NBK_SMK_EPOCH_HI:NBK_SMK_EPOCH_LO] = data[NBK_REC_EPOCH_HI:NBK_REC_EPOCH_LO];
      end
    endcase
    body = packet[NBK_PKT_SUB_HI:NBK_PKT_CRC_HI+1];
    return 1'b1;
  endfunction

  // Decided time bound: a time of the current base must be older than now - L - PRE - G
  function automatic bit decidable(logic [31:0] value);
    logic [31:0] bound = now - 32'(latency) - 32'(pre) - 32'(NBK_G_CYCLES);
    return signed_diff(bound, value) > 0;
  endfunction

  // What the matcher has counted once it has read a record
  function automatic void pass_record(int index, inout logic [31:0] passed,
                                      inout logic [1:0] marker);
    if (kind_of(index) == NBK_REC_SYNC_MARKER) begin
      passed = passed + stamp_of(index);
      marker = records[index].data[NBK_REC_EPOCH_HI:NBK_REC_EPOCH_LO];
    end
    passed = passed + records[index].lost_delta;
    marker = marker + 2'(records[index].lost);
  endfunction

  function automatic void predict_one(int index, inout logic [31:0] passed,
                                      inout logic [1:0] marker);
    records[index].passed       = passed;
    records[index].marker_epoch = marker;
    pass_record(index, passed, marker);
  endfunction

  // Counts for every record not yet read, after a place has changed
  function automatic void predict_stream();
    logic [31:0] passed = read_passed;
    logic [ 1:0] marker = read_epoch;
    foreach (buffered[i]) predict_one(buffered[i], passed, marker);
    foreach (pending[i]) predict_one(pending[i], passed, marker);
    stale_unread = 0;
    foreach (buffered[i]) if (stale_ahead(buffered[i])) stale_unread++;
    foreach (pending[i]) if (stale_ahead(pending[i])) stale_unread++;
  endfunction

  function automatic void stream_end(output logic [31:0] passed, output logic [1:0] marker);
    int last = pending.size() > 0 ? pending[$] : buffered.size() > 0 ? buffered[$] : -1;
    passed = read_passed;
    marker = read_epoch;
    if (last < 0) return;
    passed = records[last].passed;
    marker = records[last].marker_epoch;
    pass_record(last, passed, marker);
  endfunction

  // The oldest record in the buffer, not counting sync markers
  function automatic int buffer_head();
    foreach (buffered[i]) if (kind_of(buffered[i]) != NBK_REC_SYNC_MARKER) return buffered[i];
    return -1;
  endfunction

  // A hit or run read after a marker of another epoch
  function automatic bit stale_ahead(int index);
    return counted_record(index) &&
        records[index].data[NBK_REC_EPOCH_HI:NBK_REC_EPOCH_LO] != records[index].marker_epoch;
  endfunction

  // Stream building
  function automatic void push_record(logic [63:0] data, longint release_cycle);
    record_t item;
    item.data          = data;
    item.epoch         = epoch_count;
    item.release_cycle = release_cycle;
    item.emitted       = 1'b0;
    item.place         = data[NBK_REC_STAMP_HI:NBK_REC_STAMP_LO];
    item.lost          = 0;
    item.lost_delta    = '0;
    item.stale         = 1'b0;
    item.read_cycle    = -1;
    stream_end(item.passed, item.marker_epoch);
    if (pending.size() > 0 && records[pending[$]].release_cycle > release_cycle)
      item.release_cycle = records[pending[$]].release_cycle;
    records.push_back(item);
    pending.push_back(records.size() - 1);
    if (stale_ahead(records.size() - 1)) stale_unread++;
  endfunction

  function automatic void add_hit(int channel, int samples);
    bit fine = 1'b0;
    int q = 0;
    if (fine_percent > 0 && $urandom_range(99) < fine_percent) begin
      fine = 1'b1;
      q    = $urandom_range(3);
    end
    for (int s = 0; s < samples; s++) begin
      logic [63:0] data = '0;
      data[NBK_REC_FINE]                          = fine;
      data[NBK_REC_Q_HI:NBK_REC_Q_LO]             = 2'(q);
      data[NBK_REC_KIND_HI:NBK_REC_KIND_LO]       = NBK_REC_HIT;
      data[NBK_REC_EPOCH_HI:NBK_REC_EPOCH_LO]     = 2'(epoch_count);
      data[NBK_REC_STAMP_HI:NBK_REC_STAMP_LO]     = now;
      data[NBK_REC_CHANNEL_HI:NBK_REC_CHANNEL_LO] = 6'(channel);
      data[NBK_REC_CODE_HI:NBK_REC_CODE_LO]       = 8'($urandom);
      data[NBK_REC_SAMPLE_HI:NBK_REC_SAMPLE_LO]   = 2'(s);
      push_record(data, cycle + HORIZON + 1 + longint'($urandom_range(3)));
    end
  endfunction

  function automatic void add_run(bit buffer_run, int span, int count);
    logic [63:0] data = '0;
    data[NBK_REC_KIND_HI:NBK_REC_KIND_LO]   = NBK_REC_RUN;
    data[NBK_REC_EPOCH_HI:NBK_REC_EPOCH_LO] = 2'(epoch_count);
    data[NBK_REC_STAMP_HI:NBK_REC_STAMP_LO] = now;
    data[NBK_REC_SPAN_HI:NBK_REC_SPAN_LO]   = NBK_RUN_SPAN_W'(span);
    data[NBK_REC_COUNT_HI:NBK_REC_COUNT_LO] = NBK_RUN_COUNT_W'(count);
    data[NBK_REC_BUFFER_RUN]                = buffer_run;
    push_record(data, cycle + span + HORIZON + 1);
    // A buffer run owns its span of the stream
    if (buffer_run) hits_blocked_until = cycle + span + 1;
  endfunction

  function automatic void add_time_marker();
    logic [63:0] data = '0;
    data[NBK_REC_KIND_HI:NBK_REC_KIND_LO]   = NBK_REC_TIME_MARKER;
    data[NBK_REC_EPOCH_HI:NBK_REC_EPOCH_LO] = 2'(epoch_count);
    data[NBK_REC_STAMP_HI:NBK_REC_STAMP_LO] = now;
    push_record(data, cycle + HORIZON + 1);
  endfunction

  // Plan a trigger whose time is the tile time of cycle time_cycle
  function automatic bit plan_trigger(longint time_cycle, int age, int id = -1, int transit = -1);
    plan_t plan;
    if (transit < 0) transit = $urandom_range(NBK_G_CYCLES - 24);
    plan.time_cycle    = time_cycle;
    plan.age           = age;
    plan.present_cycle = time_cycle + age + transit;
    if (plan.present_cycle <= cycle) return 1'b0;
    if (plan.present_cycle < last_planned + trig_spacing) return 1'b0;
    plan.id      = (id >= 0) ? id : choose_id();
    last_planned = plan.present_cycle;
    plans.push_back(plan);
    return 1'b1;
  endfunction

  function automatic int random_age();
    if ($urandom_range(99) < late_percent) return int'(latency) + 1 + $urandom_range(40);
    if ($urandom_range(9) == 0) return int'(latency);
    return $urandom_range(int'(latency));
  endfunction

  // Mostly the next ID, sometimes a skip (missed IDs) or a repeat
  function automatic int choose_id();
    int roll = $urandom_range(99);
    int id;
    if (roll < skip_percent) id = (next_id + 1 + $urandom_range(skip_max)) % 128;
    else if (roll < skip_percent + dup_percent) id = (next_id - 1 - $urandom_range(3) + 128) % 128;
    else id = next_id;
    if ((id - next_id + 128) % 128 < 64) next_id = (id + 1) % 128;
    return id;
  endfunction

  // Slot state for a new trigger: 0 must be free, 1 must be busy, 2 either
  function automatic int slot_state(int slot);
    int          owner = slot_owner[slot];
    logic [31:0] t_end;
    if (owner < 0) return 0;
    if (accepted[owner].summarized) return (accepted[owner].summary_cycle + 4 <= cycle) ? 0 : 2;
    t_end = trigger_time(owner) + 32'(post);
    if (!decidable(t_end)) return 1;
    foreach (pending[i])
    if (kind_of(pending[i]) != NBK_REC_SYNC_MARKER && !stale_ahead(pending[i]) &&
        !decidable_after(pending[i], t_end))
      return 1;
    foreach (buffered[i])
    if (kind_of(buffered[i]) != NBK_REC_SYNC_MARKER && !stale_ahead(buffered[i]) &&
        !decidable_after(buffered[i], t_end))
      return 1;
    return 2;
  endfunction

  // True when the record's stamp is newer than value (current base)
  function automatic bit decidable_after(int index, logic [31:0] value);
    return signed_diff(record_time(index, stamp_of(index)), value) > 0;
  endfunction

  // Trigger intake as the spec decides it
  function automatic void present_trigger(int id, int age, logic [31:0] time_value);
    int distance = (last_id < 0) ? 1 : (id - last_id + 128) % 128;
    if (distance < 1 || distance > 63) return;

    // A summary still waiting when its ID comes round is replaced, in every mode.
    // It may still leave if it had already reached the output queue
    for (int k = 1; k <= distance; k++) overwrite_flag((last_id + k) % 128);

    for (int k = 1; k < distance; k++) begin
      int missed_id = (last_id + k) % 128;
      if (readout != NBK_READOUT_STREAM) begin
        push_flag(missed_id, 1'b0, 1'b0, 1'b1);
        model_missed++;
      end
    end
    last_id = id;
    if (readout == NBK_READOUT_STREAM) return;
    resolving       = id;
    resolve_at      = cycle + RESOLVE_CYCLES;
    resolve_age     = age;
    resolve_time    = time_value;
    resolve_epoch   = epoch_count;
    resolve_loaded  = loaded_total;
    resolve_state   = slot_state(id % NBK_TRIG_SLOTS);
    window_accepted = 0;
    window_late     = 0;
    window_busy     = 0;
  endfunction

  function automatic void push_flag(int id, bit late, bit busy, bit missed);
    int waiting;
    flagged.push_back('{id, late, busy, missed, 1'b0, 1'b0});
    waiting = outstanding_flagged();
    if (waiting > most_waiting) most_waiting = waiting;
  endfunction

  function automatic void overwrite_flag(int id);
    foreach (flagged[i]) if (!flagged[i].seen && flagged[i].id == id) flagged[i].overwritten = 1'b1;
  endfunction

  function automatic int outstanding_flagged();
    int count = 0;
    foreach (flagged[i]) if (!flagged[i].seen && !flagged[i].overwritten) count++;
    return count;
  endfunction

  function automatic void resolve_trigger();
    int slot = resolving % NBK_TRIG_SLOTS;
    int state = resolve_state;
    `NBK_CHECK_EQ(window_accepted + window_late + window_busy, 1, $sformatf(
                  "outcome pulses of trigger %0d", resolving));
    if (resolve_age > int'(latency)) begin
      `NBK_CHECK_EQ(window_late, 1, $sformatf(
                    "late pulse of trigger %0d age %0d", resolving, resolve_age));
      push_flag(resolving, 1'b1, 1'b0, 1'b0);
      model_late++;
    end else if (state == 1 || (state == 2 && window_busy == 1)) begin
      `NBK_CHECK_EQ(window_busy, 1, $sformatf(
                    "busy pulse of trigger %0d, slot %0d held", resolving, slot));
      if (state == 1) definite_busy++;
      push_flag(resolving, 1'b0, 1'b1, 1'b0);
      model_busy++;
    end else begin
      trigger_t item;
      `NBK_CHECK_EQ(window_accepted, 1, $sformatf(
                    "accept pulse of trigger %0d age %0d", resolving, resolve_age));
      item.id            = resolving;
      item.epoch         = resolve_epoch;
      item.loaded        = resolve_loaded;
      item.time_value    = resolve_time;
      item.present_cycle = cycle - RESOLVE_CYCLES;
      item.summarized    = 1'b0;
      item.summary_cycle = 0;
      item.due_cycle     = -1;
      accepted.push_back(item);
      slot_owner[slot] = accepted.size() - 1;
      model_accepted++;
      if (live_spread() > widest_spread) widest_spread = live_spread();
    end
    resolving = -1;
  endfunction

  // Output events
  task automatic check_summary(logic [NBK_BODY_W-1:0] body);
    logic [63:0] packet = '0;
    int id, owner, hits, drops;
    bit late, busy, missed;
    packet[NBK_PKT_SUB_HI:NBK_PKT_CRC_HI+1] = body;
    id                                      = int'(packet[NBK_SUM_ID_HI:NBK_SUM_ID_LO]);
    late                                    = packet[NBK_SUM_LATE];
    busy                                    = packet[NBK_SUM_BUSY];
    missed                                  = packet[NBK_SUM_MISSED];
    summaries_emitted++;
    if (late || busy || missed) begin
      int found = -1;
      `NBK_CHECK_EQ(packet[NBK_SUM_HITS_HI:NBK_SUM_DROPS_LO], '0, "counts of a flagged summary");
      `NBK_CHECK_EQ(int'(late) + int'(busy) + int'(missed), 1, "one flag per summary");

      // Oldest waiting summary first. Only an overwritten one may be passed over
      foreach (flagged[i]) begin
        if (found < 0 && !flagged[i].seen) begin
          if (flagged[i].id == id && flagged[i].late == late && flagged[i].busy == busy &&
              flagged[i].missed == missed)
            found = i;
          else if (!flagged[i].overwritten) begin
            `NBK_ERROR($sformatf(
                       "summary id %0d late %0d busy %0d missed %0d ahead of waiting id %0d late %0d busy %0d missed %0d",
                       id, late, busy, missed, flagged[i].id, flagged[i].late, flagged[i].busy,
                       flagged[i].missed));
            break;
          end
        end
      end
      if (found >= 0) begin
        for (int i = 0; i < found; i++) flagged[i].seen = 1'b1;
        flagged_emitted++;
      end else begin
        `NBK_ERROR($sformatf(
                   "unexpected summary id %0d late %0d busy %0d missed %0d", id, late, busy, missed));
      end
      if (found >= 0) flagged[found].seen = 1'b1;
      return;
    end

    owner = -1;
    foreach (accepted[k])
      if (owner < 0 && accepted[k].id == id && !accepted[k].summarized) owner = k;
    if (owner < 0) begin
      `NBK_ERROR($sformatf("summary of trigger %0d, which is not live", id));
      return;
    end
    accepted[owner].summarized    = 1'b1;
    accepted[owner].summary_cycle = cycle;
    if (due_slack > 0) due_summaries++;
    summary_hits[id]              = int'(packet[NBK_SUM_HITS_HI:NBK_SUM_HITS_LO]);
    begin
      logic [31:0] t_end = trigger_time(owner) + 32'(post);
      int          head = buffer_head();
      `NBK_CHECK(decidable(t_end), $sformatf(
                 "summary of trigger %0d before the decided time passed T + POST", id));
      if (quiet) begin
        `NBK_CHECK(!decidable(t_end + 32'(ON_TIME_SLACK)), $sformatf(
                   "summary of trigger %0d late on a quiet chip", id));
      end

      // The merge's low-water mark and the buffer head hold the decided time too
      `NBK_CHECK(signed_diff(water_abs + loaded_total, t_end) > 0, $sformatf(
                 "summary of trigger %0d before the low-water mark passed T + POST", id));
      if (head >= 0 && !stale_ahead(head))
        `NBK_CHECK(signed_diff(record_time(head, stamp_of(head)), t_end) > 0, $sformatf(
                   "summary of trigger %0d while record %0d, not newer than T + POST, waits",
                   id, head));
    end

    // Counts over every record the window can hold
    hits  = 0;
    drops = 0;
    for (int i = records.size() - 1; i >= 0; i--) begin
      logic [1:0] kind = kind_of(i);
      if (records[i].stale) begin
        // decided as matching no trigger
      end else if (kind == NBK_REC_HIT) begin
        bit multi;
        if (tag_of(i, multi) == owner) begin
          if (count_samples || records[i].data[NBK_REC_SAMPLE_HI:NBK_REC_SAMPLE_LO] == 0) hits++;
          `NBK_CHECK(records[i].emitted, $sformatf(
                     "summary of trigger %0d ahead of its hit (record %0d)", id, i));
        end
      end else if (kind == NBK_REC_RUN && run_overlaps(owner, i)) begin
        drops += int'(records[i].data[NBK_REC_COUNT_HI:NBK_REC_COUNT_LO]);
        if (!in_window(owner, record_time(i, stamp_of(i))) ||
            !in_window(owner, record_time(i, run_last(i))))
          straddled_runs++;
        if (readout == NBK_READOUT_COMBINED)
          `NBK_CHECK(records[i].emitted, $sformatf(
                     "summary of trigger %0d ahead of its run (record %0d)", id, i));
      end
      // Stale records lie in a base that lacks some jumps, so they end nothing
      if (kind != NBK_REC_SYNC_MARKER && !records[i].stale && !stale_ahead(i) &&
          signed_diff(record_time(i, stamp_of(i)),
                      trigger_time(owner) - 32'(pre) - 32'(buffer_span_max) - 32'(HORIZON)) < 0)
        break;
    end
    if (hits > 16'hFFFF) hits = 16'hFFFF;
    if (drops > 15'h7FFF) drops = 15'h7FFF;
    `NBK_CHECK_EQ(int'(packet[NBK_SUM_HITS_HI:NBK_SUM_HITS_LO]), hits, $sformatf(
                  "hit count of trigger %0d", id));
    `NBK_CHECK_EQ(int'(packet[NBK_SUM_DROPS_HI:NBK_SUM_DROPS_LO]), drops, $sformatf(
                  "drop count of trigger %0d", id));
  endtask

  task automatic check_data(logic [1:0] kind, logic [NBK_BODY_W-1:0] body);
    logic [           1:0] want_kind;
    logic [NBK_BODY_W-1:0] want_body;
    forever begin
      int index;
      if (read_back.size() == 0) begin
        `NBK_ERROR($sformatf("event kind %0d body 'h%0h with no record read", kind, body));
        return;
      end
      index = read_back.pop_front();
      if (!expected_event(index, want_kind, want_body)) continue;
      if (kind_of(index) == NBK_REC_HIT) begin
        left_kind[index] = kind;
        left_body[index] = body;
      end
      `NBK_CHECK(kind === want_kind && body === want_body, $sformatf(
                 "record %0d left as kind %0d body 'h%011h, expected kind %0d body 'h%011h",
                 index,
                 kind,
                 body,
                 want_kind,
                 want_body
                 ));
      records[index].emitted = 1'b1;
      if (kind_of(index) == NBK_REC_HIT) begin
        logic [63:0] data = records[index].data;
        `NBK_CHECK(evt_fine === data[NBK_REC_FINE] && evt_q === data[NBK_REC_Q_HI:NBK_REC_Q_LO],
                   $sformatf("record %0d left with fine %0d q %0d, expected fine %0d q %0d", index,
                             evt_fine, evt_q, data[NBK_REC_FINE], data[NBK_REC_Q_HI:NBK_REC_Q_LO]));
        if (data[NBK_REC_FINE]) begin
          bit multi;
          fine_by_q[data[NBK_REC_Q_HI:NBK_REC_Q_LO]]++;
          if (want_kind == NBK_KIND_TAG) fine_tagged++;
          else if (tag_of(index, multi) >= 0) fine_continued++;
          else fine_untagged++;
        end else if (want_kind == NBK_KIND_TAG && data[NBK_REC_SAMPLE_HI:NBK_REC_SAMPLE_LO] != 0) begin
          coarse_tagged_later++;
        end
      end
      if (readout != NBK_READOUT_STREAM && !records[index].stale) begin
        logic [1:0] record_kind = kind_of(index);
        if (record_kind == NBK_REC_HIT)
          `NBK_CHECK(decidable(record_time(index, stamp_of(index))), $sformatf(
                     "hit record %0d left before it was decidable", index));
        if (record_kind == NBK_REC_RUN)
          `NBK_CHECK(decidable(record_time(index, run_last(index))), $sformatf(
                     "run record %0d left before its last stamp was decidable", index));
      end
      case (kind_of(
          index
      ))
        NBK_REC_HIT: begin
          hits_emitted++;
          if (want_kind == NBK_KIND_TAG) tagged_emitted++;
          if (want_body[NBK_HIT_MULTI-8]) multi_emitted++;
          if (want_kind == NBK_KIND_TAG) begin
            bit multi;
            int tag = tag_of(index, multi);
            if (ring_turned) ring_turned_hits++;
            if (slot_order_tag(index) != tag) slot_order_hits++;
            if (acceptance_order_tag(index) != tag) arrival_order_hits++;
            if (lower_id_matches(index, tag)) wrapped_hits++;
            if (accepted[tag].epoch != records[index].epoch) cross_epoch_tags++;
          end
        end
        NBK_REC_RUN: runs_emitted++;
        NBK_REC_SYNC_MARKER: begin
          markers_emitted++;
          sync_markers_emitted++;
        end
        default:     markers_emitted++;
      endcase
      return;
    end
  endtask

  task automatic observe();
    if (accepted_event === 1'b1) begin
      pulse_accepted++;
      window_accepted++;
    end
    if (late_event === 1'b1) begin
      pulse_late++;
      window_late++;
    end
    if (busy_event === 1'b1) begin
      pulse_busy++;
      window_busy++;
    end
    if (missed_event === 1'b1) pulse_missed++;
    if (stale_event === 1'b1) pulse_stale++;
    if (resolving >= 0 && (window_accepted + window_late + window_busy > 0 || cycle >= resolve_at))
      resolve_trigger();

    if (evt_held) begin
      `NBK_CHECK(evt_valid === 1'b1 && evt_kind === held_kind && evt_body === held_body,
                 "event changed or dropped before it was taken");
    end
    evt_held  = evt_valid === 1'b1 && evt_ready !== 1'b1;
    held_kind = evt_kind;
    held_body = evt_body;

    rec_taken = rec_valid && rec_ready === 1'b1;
    if (rec_taken) begin
      int index = buffered.pop_front();
      records[index].read_cycle = cycle;
      `NBK_CHECK(records[index].passed === read_passed && records[index].marker_epoch === read_epoch,
                 $sformatf("bench: record %0d read with counts unlike its prediction", index));
      if (stale_ahead(index)) begin
        mark_stale(index);
        stale_unread--;
      end
      pass_record(index, read_passed, read_epoch);
      read_markers += records[index].lost + int'(kind_of(index) == NBK_REC_SYNC_MARKER);
      read_back.push_back(index);
    end

    if (evt_valid === 1'b1 && evt_ready) begin
      logic [63:0] packet = '0;
      packet[NBK_PKT_SUB_HI:NBK_PKT_CRC_HI+1] = evt_body;
      if (evt_kind == NBK_KIND_CTRL && packet[NBK_PKT_SUB_HI:NBK_PKT_SUB_LO] == NBK_SUB_SUMMARY) begin
        `NBK_CHECK(readout != NBK_READOUT_STREAM || accepted.size() > 0,
                   "summary in streaming mode");
        check_summary(evt_body);
      end else begin
        check_data(evt_kind, evt_body);
      end
    end
    if (evt_valid !== 1'b0 && evt_valid !== 1'b1 && !rst) `NBK_ERROR("m_evt_valid unknown");
  endtask

  // Stale records
  function automatic bit counted_record(int index);
    return kind_of(index) == NBK_REC_HIT || kind_of(index) == NBK_REC_RUN;
  endfunction

  function automatic logic [31:0] last_stamp(int index);
    return kind_of(index) == NBK_REC_RUN ? run_last(index) : stamp_of(index);
  endfunction

  function automatic void mark_stale(int index);
    records[index].stale = 1'b1;
    if (readout != NBK_READOUT_STREAM) begin
      model_stale++;
      stale_read++;
    end
    if (!stale_of_epoch.exists(records[index].epoch)) stale_of_epoch[records[index].epoch] = 0;
    stale_of_epoch[records[index].epoch]++;
  endfunction

  // Count sync markers at the place right after a record
  function automatic void add_to_place(int carrier, int count, logic [31:0] jump_sum);
    logic [31:0] sum = records[carrier].lost_delta;
    records[carrier].lost += count;
    records[carrier].lost_delta = sum + jump_sum;
    if (records[carrier].lost_delta < sum) wrapped_sums++;
    if (kind_of(carrier) == NBK_REC_SYNC_MARKER) marker_carriers++;
    if (records[carrier].lost >= 2 && records[carrier].lost - count < 2) multi_carriers++;
    last_carrier = carrier;
    predict_stream();
  endfunction

  // The record `back` places from the end of the stream, unless it is already
  // offered to the matcher, whose count must then stay as it is
  function automatic int open_record(int back);
    int position = buffered.size() + pending.size() - 1 - back;
    if (position < 0) return -1;
    if (position == 0 && rec_valid && !rec_taken) return -1;
    return position < buffered.size() ? buffered[position] : pending[position-buffered.size()];
  endfunction

  // The buffer drops the marker of the sync just loaded, at the place right
  // after the last record written. When that record is already offered, the
  // marker stays in the stream instead.
  function automatic bit drop_marker_after(logic [31:0] jump);
    int carrier = open_record(0);
    if (carrier < 0) return 1'b0;
    add_to_place(carrier, 1, jump);
    return 1'b1;
  endfunction

  function automatic bit marker_last();
    return pending.size() > 0 && kind_of(pending[$]) == NBK_REC_SYNC_MARKER &&
        records[pending[$]].lost == 0 && open_record(1) >= 0;
  endfunction

  // The previous sync marker was dropped with a run pending, and the new
  // marker takes the run's entry. The run takes the place with it, so the
  // dropped marker counts right after the record before it.
  function automatic void drop_marker_before();
    int dropped = pending[pending.size()-2];
    pending.delete(pending.size() - 2);
    add_to_place(open_record(1), 1, stamp_of(dropped));
    next_carriers++;
  endfunction

  function automatic bit output_held();
    return (cycle >= hold_start && cycle < hold_end) ||
        (hold_period > 0 && cycle % hold_period < hold_length);
  endfunction

  // Summaries due by the retirement rule
  task automatic check_due();
    logic [31:0] first = '0;
    bit          unread = 1'b0;
    if (due_slack <= 0) return;
    if (buffered.size() > 0) begin
      unread = 1'b1;
      first  = place_time(buffered[0]);
    end else if (pending.size() > 0) begin
      unread = 1'b1;
      first  = place_time(pending[0]);
    end
    // A record read but not yet decidable holds the decided time at its stamp
    foreach (read_back[i]) begin
      int index = read_back[i];
      if (!counted_record(index) || records[index].stale ||
          decidable(record_time(index, last_stamp(index))))
        continue;
      if (!unread || signed_diff(record_time(index, stamp_of(index)), first) < 0)
        first = record_time(index, stamp_of(index));
      unread = 1'b1;
    end
    foreach (accepted[k]) begin
      logic [31:0] t_end;
      if (accepted[k].summarized) continue;
      // When a stale record is decided depends on a base that lacks some
      // jumps, so no summary is due while one waits
      if (output_held() || stale_unread > 0 || stale_read > pulse_stale) begin
        accepted[k].due_cycle = -1;
        continue;
      end
      if (accepted[k].due_cycle >= 0) begin
        if (cycle == accepted[k].due_cycle + due_slack)
          `NBK_ERROR($sformatf(
                     "no summary of trigger %0d %0d cycles after the decided time passed T + POST",
                     accepted[k].id, due_slack));
        continue;
      end
      t_end = trigger_time(k) + 32'(post);
      if (decidable(t_end) && signed_diff(now - 32'(HORIZON), t_end) > 0 &&
          (!unread || signed_diff(first, t_end) > 0))
        accepted[k].due_cycle = cycle;
    end
  endtask

  // One cycle of stimulus. lose 1 drops the sync marker after the last
  // record, lose 2 drops the previous sync marker at the record before it,
  // and lose 3 drops this one at the earlier place of record place_ahead.
  task automatic advance(bit do_sync, logic [31:0] jump, int lose = 0);
    cycle++;
    trig_valid <= 1'b0;
    sync_load  <= 1'b0;

    if (do_sync) begin
      epoch_count++;
      sync_sequence++;
      loaded_total = loaded_total + jump;
      if (epoch_count - read_markers > most_syncs_waiting)
        most_syncs_waiting = epoch_count - read_markers;
      now        <= now + 32'd1 + jump;
      epoch      <= 2'(epoch_count);
      sync_load  <= 1'b1;
      sync_delta <= jump;
      begin
        logic [63:0] data = '0;
        data[NBK_REC_KIND_HI:NBK_REC_KIND_LO]   = NBK_REC_SYNC_MARKER;
        data[NBK_REC_EPOCH_HI:NBK_REC_EPOCH_LO] = 2'(epoch_count);
        data[NBK_REC_STAMP_HI:NBK_REC_STAMP_LO] = jump;
        data[NBK_REC_SEQ_HI:NBK_REC_SEQ_LO]     = 7'(sync_sequence);
        if (lose == 2 && !marker_last()) lose = 1;
        if (lose == 3) begin
          add_to_place(place_ahead, 1, jump);
          lost_made++;
        end else if (lose == 1 && drop_marker_after(jump)) begin
          lost_made++;
        end else begin
          push_record(data, cycle + HORIZON);
          records[$].place = now + 32'd1 + jump;
          if (lose == 2) begin
            drop_marker_before();
            lost_made++;
          end else if (lose == 1) begin
            lost_refused++;
          end
        end
      end
    end else begin
      now <= now + 32'd1;
    end
  endtask

  // Stimulus for the cycle whose tile time is now
  task automatic make_stimulus(bit stimulus_on);
    if (now[NBK_MARKER_SHIFT-1:0] == '0) add_time_marker();
    if (stimulus_on && cycle >= hits_blocked_until) begin
      if ($urandom_range(999) < hit_per_mille) add_hit($urandom_range(63), $urandom_range(4, 1));
      if ($urandom_range(999) < run_per_mille)
        add_run(1'b0, $urandom_range(run_span_max), $urandom_range(20, 1));
      if ($urandom_range(999) < buffer_run_per_mille)
        add_run(1'b1, $urandom_range(buffer_span_max, 1), $urandom_range(1023, 1));
      if ($urandom_range(999) < trig_per_mille) begin
        int age = random_age();
        if (arrival_lead >= 0) void'(plan_trigger(cycle + arrival_lead - age, age));
        else void'(plan_trigger(cycle + $urandom_range(200) - 100, age));
      end
    end

    if (plans.size() > 0 && plans[0].present_cycle == cycle) begin
      plan_t        plan = plans.pop_front();
      logic  [31:0] time_value = now - 32'(cycle - plan.time_cycle);
      trig_valid <= 1'b1;
      trig_id    <= 7'(plan.id);
      trig_time  <= time_value;
      trig_age   <= 16'(plan.age);
      present_trigger(plan.id, plan.age, time_value);
    end else if (plans.size() > 0 && plans[0].present_cycle < cycle) begin
      void'(plans.pop_front());
    end
  endtask

  // Merge and buffer stand-ins: one record a cycle into the buffer
  task automatic drive_records();
    logic [31:0] water = now - 32'(HORIZON);
    int          water_epoch = epoch_count;
    if (pending.size() > 0 && records[pending[0]].release_cycle <= cycle)
      buffered.push_back(pending.pop_front());
    water_abs = water - loaded_total;

    foreach (pending[i]) begin
      if (kind_of(pending[i]) != NBK_REC_SYNC_MARKER) begin
        int e = records[pending[i]].epoch;
        if (e < water_epoch || signed_diff(stamp_of(pending[i]), water) < 0) begin
          water       = stamp_of(pending[i]);
          water_epoch = e;
          water_abs   = water - records[pending[i]].passed;
        end
        break;
      end
    end
    low_water       <= water;
    low_water_epoch <= 2'(water_epoch);

    oldest_valid    <= 1'b0;
    foreach (buffered[i]) begin
      if (kind_of(buffered[i]) != NBK_REC_SYNC_MARKER) begin
        oldest_valid <= 1'b1;
        break;
      end
    end

    if (buffered.size() == 0) rec_valid <= 1'b0;
    else if (rec_valid && rec_ready !== 1'b1) rec_valid <= 1'b1;
    else if (cycle < records_held_until || $urandom_range(99) < bubble_percent) rec_valid <= 1'b0;
    else rec_valid <= 1'b1;
    if (buffered.size() > 0) begin
      rec_data <= records[buffered[0]].data;
      rec_lost       <= NBK_LOST_W'(records[buffered[0]].lost);
      rec_lost_delta <= records[buffered[0]].lost_delta;
    end else begin
      rec_lost       <= '0;
      rec_lost_delta <= '0;
    end
  endtask

  task automatic drive_ready();
    if (output_held()) evt_ready <= 1'b0;
    else if (ready_period > 0) evt_ready <= cycle % ready_period == 0;
    else evt_ready <= ($urandom_range(99) < ready_percent);
  endtask

  // One clock of the whole environment
  task automatic step(bit stimulus_on, bit do_sync = 1'b0, logic [31:0] jump = '0, int lose = 0);
    @(posedge clk);
    observe();
    check_due();
    advance(do_sync, jump, lose);
    #1;
    make_stimulus(stimulus_on);
    drive_records();
    drive_ready();
  endtask

  // Drain and final accounting
  task automatic finish_run();
    longint limit;
    hold_end = 0;
    hold_period = 0;
    ready_period = 0;
    ready_percent = 100;
    limit = cycle + 3 * HORIZON + int'(latency) + int'(pre) + int'(post) + NBK_G_CYCLES + 4 * buffer_span_max + 4000;
    while (cycle < limit) step(1'b0);
    foreach (read_back[i]) begin
      logic [           1:0] kind;
      logic [NBK_BODY_W-1:0] body;
      `NBK_CHECK(!expected_event(read_back[i], kind, body), $sformatf(
                 "record %0d never left (kind %0d body 'h%011h)", read_back[i], kind, body));
    end
    `NBK_CHECK_EQ(buffered.size() + pending.size(), 0, "records left unread");
    foreach (accepted[k])
      `NBK_CHECK(accepted[k].summarized, $sformatf("no summary for trigger %0d", accepted[k].id));
    foreach (flagged[i]) begin
      if (!flagged[i].overwritten)
        `NBK_CHECK(flagged[i].seen, $sformatf(
                   "no summary for trigger %0d late %0d busy %0d missed %0d",
                   flagged[i].id,
                   flagged[i].late,
                   flagged[i].busy,
                   flagged[i].missed));
    end
    `NBK_CHECK_EQ(pulse_accepted, model_accepted, "accepted pulses");
    `NBK_CHECK_EQ(pulse_late, model_late, "late pulses");
    `NBK_CHECK_EQ(pulse_busy, model_busy, "busy pulses");
    `NBK_CHECK_EQ(pulse_missed, model_missed, "missed pulses");
    `NBK_CHECK_EQ(pulse_stale, model_stale, "stale pulses");
    $display(
        "%s: %0d records, %0d hits out (%0d tagged, %0d multi), %0d runs, %0d markers, %0d summaries",
        test_name, records.size(), hits_emitted, tagged_emitted, multi_emitted, runs_emitted,
        markers_emitted, summaries_emitted);
    $display(
        "%s: triggers accepted %0d, late %0d, busy %0d, missed %0d; %0d tagged hits past the ring turn",
        test_name, model_accepted, model_late, model_busy, model_missed, ring_turned_hits);
    $display(
        "%s: live IDs spread over %0d at most; tagged hits where slot order differs %0d, acceptance order differs %0d, a lower ID matched %0d",
        test_name, widest_spread, slot_order_hits, arrival_order_hits, wrapped_hits);
  endtask

  task automatic reset_model();
    records.delete();
    pending.delete();
    buffered.delete();
    read_back.delete();
    accepted.delete();
    flagged.delete();
    plans.delete();
    foreach (slot_owner[i]) slot_owner[i] = -1;
    last_id              = -1;
    next_id              = $urandom_range(127);
    last_planned         = -1000;
    resolving            = -1;
    pulse_accepted       = 0;
    pulse_late           = 0;
    pulse_busy           = 0;
    pulse_missed         = 0;
    pulse_stale          = 0;
    model_accepted       = 0;
    model_late           = 0;
    model_busy           = 0;
    model_missed         = 0;
    hits_blocked_until   = 0;
    evt_held             = 1'b0;
    hits_emitted         = 0;
    tagged_emitted       = 0;
    summaries_emitted    = 0;
    flagged_emitted      = 0;
    most_waiting         = 0;
    multi_emitted        = 0;
    runs_emitted         = 0;
    markers_emitted      = 0;
    sync_markers_emitted = 0;
    straddled_runs       = 0;
    ring_turned_hits     = 0;
    slot_order_hits      = 0;
    arrival_order_hits   = 0;
    wrapped_hits         = 0;
    widest_spread        = 0;
    left_kind.delete();
    left_body.delete();
    summary_hits.delete();
    cross_epoch_tags    = 0;
    definite_busy       = 0;
    fine_tagged         = 0;
    fine_continued      = 0;
    fine_untagged       = 0;
    coarse_tagged_later = 0;
    foreach (fine_by_q[q]) fine_by_q[q] = 0;
    model_stale        = 0;
    lost_made          = 0;
    lost_refused       = 0;
    due_summaries      = 0;
    marker_carriers    = 0;
    next_carriers      = 0;
    multi_carriers     = 0;
    last_carrier       = -1;
    records_held_until = 0;
    stale_of_epoch.delete();
    // The matcher counts epochs from 0 after reset
    epoch_count        = 0;
    loaded_total       = '0;
    read_passed        = '0;
    read_epoch         = '0;
    wrapped_sums       = 0;
    stale_read         = 0;
    stale_unread       = 0;
    place_ahead        = -1;
    read_markers       = 0;
    most_syncs_waiting = 0;
    wide_jump_percent  = 0;
    ready_period       = 0;
    hold_period        = 0;
    hold_length        = 0;
  endtask

  task automatic start_run(logic [1:0] mode, logic [31:0] start_time);
    reset_model();
    rst        <= 1'b1;
    readout    <= mode;
    rec_valid  <= 1'b0;
    trig_valid <= 1'b0;
    sync_load  <= 1'b0;
    repeat (8) @(posedge clk);
    now             <= start_time;
    epoch           <= 2'(epoch_count);
    low_water       <= start_time - 32'(HORIZON);
    low_water_epoch <= 2'(epoch_count);
    @(posedge clk);
    rst <= 1'b0;
    #1;
    readout = mode;
  endtask

  task automatic run_random(longint cycles);
    longint stop = cycle + cycles;
    while (cycle < stop) step(1'b1);
    finish_run();
  endtask

  // Tests
  function automatic bit edge_cycle(longint now_cycle, longint time_cycle);
    return now_cycle == time_cycle - int'(pre) - 1 || now_cycle == time_cycle - int'(pre) ||
           now_cycle == time_cycle || now_cycle == time_cycle + int'(post) ||
           now_cycle == time_cycle + int'(post) + 1;
  endfunction

  task automatic test_exact_latency();
    longint first_time, second_time;
    start_run(NBK_READOUT_TRIGGERED, 32'h1234_0000);
    trig_per_mille = 0;
    first_time     = cycle + 300;
    second_time    = cycle + 2600;
    `NBK_CHECK(plan_trigger(first_time, int'(latency), 5), "first trigger planned");
    `NBK_CHECK(plan_trigger(second_time, int'(latency) + 1, 6), "second trigger planned");
    while (cycle < second_time + int'(post) + 10) begin
      step(1'b0);
      if (edge_cycle(cycle, first_time) || edge_cycle(cycle, second_time))
        add_hit(int'(cycle % 64), 1);
    end
    finish_run();
    `NBK_CHECK_EQ(model_accepted, 1, "trigger aged exactly L accepted");
    `NBK_CHECK_EQ(model_late, 1, "trigger aged L + 1 late");
    `NBK_CHECK_EQ(tagged_emitted, 3, "edge hits tagged");
  endtask

  task automatic test_quiet();
    longint present;
    start_run(NBK_READOUT_TRIGGERED, 32'h0800_0000);
    quiet          = 1'b1;
    hit_per_mille  = 0;
    trig_per_mille = 0;
    ready_percent  = 90;
    present        = cycle + NBK_G_CYCLES + int'(latency) + 10;
    for (int k = 0; k < 24; k++) begin
      int age = $urandom_range(int'(latency));
      int transit = $urandom_range(NBK_G_CYCLES - 24);
      `NBK_CHECK(plan_trigger(present - age - transit, age, next_id, transit),
                 "quiet trigger planned");
      next_id = (next_id + 1) % 128;
      present = present + TRIG_SPACING + $urandom_range(30);
    end
    while (cycle < last_planned + 50) step(1'b0);
    finish_run();
    `NBK_CHECK_EQ(model_accepted, 24, "every trigger accepted on a quiet chip");
    `NBK_CHECK_EQ(pulse_busy, 0, "no trigger busy on a quiet chip");
  endtask

  task automatic test_wrap();
    int straddled = 0;
    pre  <= 13'd200;
    post <= 16'd1500;
    start_run(NBK_READOUT_TRIGGERED, 32'hFFFF_FFFF - 32'd6000);
    hit_per_mille  = 100;
    trig_per_mille = 10;
    run_random(16000);
    foreach (accepted[k])
      if (accepted[k].time_value - 32'(pre) > accepted[k].time_value + 32'(post)) straddled++;
    $display("wrap: %0d accepted windows contain the counter wrap", straddled);
    `NBK_CHECK(straddled > 0, "a window contains the counter wrap");
    `NBK_CHECK_EQ(markers_emitted, 1, "time marker at the wrap");
  endtask

  task automatic test_held();
    start_run(NBK_READOUT_COMBINED, 32'h4000_0000);
    hit_per_mille  = 80;
    trig_per_mille = 8;
    late_percent   = 0;
    hold_start     = cycle + 3000;
    hold_end       = cycle + 8000;
    run_random(14000);
    `NBK_CHECK(definite_busy > 0, "output hold made a trigger busy");
    $display("held: %0d busy triggers, %0d of them while the slot could not have retired",
             model_busy, definite_busy);
  endtask

  // A long hold with skipped IDs leaves far more flagged summaries waiting
  // than the old 16-entry queue held, and every one must leave in ID order
  task automatic test_flood();
    start_run(NBK_READOUT_TRIGGERED, 32'h5000_0000);
    hit_per_mille  = 40;
    trig_per_mille = 20;
    late_percent   = 20;
    skip_percent   = 40;
    skip_max       = 8;
    dup_percent    = 0;
    hold_start     = cycle + 2000;
    hold_end       = cycle + 9000;
    run_random(12000);
    $display("flood: %0d flagged summaries left in order, at most %0d waiting", flagged_emitted,
             most_waiting);
    `NBK_CHECK(most_waiting > 16, $sformatf("only %0d flagged summaries waited at once", most_waiting));
    `NBK_CHECK_EQ(flagged_emitted, model_late + model_busy + model_missed, "flagged summaries left");
  endtask

  task automatic test_dropruns(logic [1:0] mode);
    start_run(mode, 32'h2000_0000);
    hit_per_mille        = 40;
    run_per_mille        = 8;
    buffer_run_per_mille = 1;
    buffer_span_max      = 1500;
    trig_per_mille       = 12;
    late_percent         = 0;
    run_random(30000);
    `NBK_CHECK(runs_emitted > 0 || mode == NBK_READOUT_TRIGGERED,
               "drop runs left in combined mode");
    `NBK_CHECK(straddled_runs > 0, "a drop run straddled a window edge");
    $display("dropruns: %0d runs straddled a window edge", straddled_runs);
  endtask

  task automatic test_sync();
    start_run(NBK_READOUT_TRIGGERED, 32'h0300_0000);
    hit_per_mille  = 120;
    trig_per_mille = 12;
    late_percent   = 5;
    repeat (3000) step(1'b1);
    step(1'b1, 1'b1, 32'($urandom_range(200000)) - 32'd100000);
    repeat (100) step(1'b1);
    step(1'b1, 1'b1, -32'($urandom_range(5000)));
    repeat (3000) step(1'b1);
    step(1'b1, 1'b1, 32'h0100_0000);
    run_random(4000);
    `NBK_CHECK_EQ(sync_markers_emitted, 3, "sync markers left");
    `NBK_CHECK(cross_epoch_tags > 0, "a hit tagged by a trigger of another epoch");
    $display("sync: %0d hits tagged by a trigger of another epoch", cross_epoch_tags);
  endtask

  // Fine-format hits with random q mixed with hits stamped without fine time,
  // in every readout mode
  task automatic test_fine();
    latency <= 14'd600;
    pre     <= 13'd100;
    post    <= 16'd300;
    foreach (readout_order[k]) begin
      start_run(readout_order[k], $urandom);
      fine_percent   = 70;
      hit_per_mille  = 150;
      trig_per_mille = 10;
      run_per_mille  = 2;
      run_random(k == 2 ? 6000 : 15000);
      $display("fine %0d: fine hits tagged %0d, continued untagged %0d, untagged %0d, by q %0d %0d %0d %0d; coarse samples tagged after the first %0d",
               readout_order[k], fine_tagged, fine_continued, fine_untagged, fine_by_q[0],
               fine_by_q[1], fine_by_q[2], fine_by_q[3], coarse_tagged_later);
      if (readout_order[k] != NBK_READOUT_STREAM) begin
        `NBK_CHECK(fine_tagged > 0, "fine hits tagged");
        `NBK_CHECK(fine_continued > 0, "later samples of tagged fine hits");
        `NBK_CHECK(coarse_tagged_later > 0, "later samples of tagged hits without fine time");
      end
      if (readout_order[k] != NBK_READOUT_TRIGGERED)
        `NBK_CHECK(fine_untagged > 0, "fine hits untagged");
      foreach (fine_by_q[q]) `NBK_CHECK(fine_by_q[q] > 0, $sformatf("fine hits with q %0d", q));
    end
  endtask

  // Four hits at tile times h to h + 10, then TRIGs 100 cycles apart, each
  // given as ID, T - h and arrival - h. The first one stays live for the hits
  // while its window misses them, and every hit must leave tagged with
  // `expected_id`, multi-match set, and count in that summary alone.
  task automatic lowest_id_case(string what, logic [1:0] mode, int ids[$], int times[$],
                                int arrivals[$], int expected_id, int busy_count = 0);
    int     offsets  [4] = '{0, 3, 7, 10};
    int     hit_index[4];
    longint start;

    start_run(mode, $urandom);
    quiet          = 1'b0;
    hit_per_mille  = 0;
    trig_per_mille = 0;
    ready_percent  = 90;
    start          = cycle + 20;
    foreach (ids[i]) begin
      int transit = 50;
      int age = arrivals[i] - times[i] - transit;
      `NBK_CHECK(age >= 0 && age <= int'(latency), $sformatf(
                 "%s: age %0d of trigger %0d", what, age, ids[i] % 128));
      `NBK_CHECK(plan_trigger(start + times[i], age, ids[i] % 128, transit), $sformatf(
                 "%s: trigger %0d planned", what, ids[i] % 128));
    end

    while (cycle < start + arrivals[arrivals.size()-1] + 50) begin
      step(1'b0);
      foreach (offsets[i])
      if (cycle == start + offsets[i]) begin
        hit_index[i] = records.size();
        add_hit(8 * i + $urandom_range(7), 1);
      end
    end
    finish_run();

    `NBK_CHECK_EQ(model_accepted, ids.size() - busy_count, $sformatf(
                  "%s: triggers accepted", what));
    `NBK_CHECK_EQ(model_busy, busy_count, $sformatf("%s: triggers busy", what));
    foreach (hit_index[i]) begin
      bit multi;
      int tag = tag_of(hit_index[i], multi);
      `NBK_CHECK(tag >= 0 && accepted[tag].id == expected_id % 128 && multi, $sformatf(
                 "%s: the model tags hit %0d with trigger %0d multi %0d",
                 what,
                 i,
                 tag >= 0 ? accepted[tag].id : -1,
                 multi
                 ));
      if (!left_kind.exists(hit_index[i])) begin
        `NBK_ERROR($sformatf("%s: hit %0d never left", what, i));
        continue;
      end
      begin
        logic [63:0] packet = '0;
        packet[NBK_PKT_SUB_HI:NBK_PKT_CRC_HI+1] = left_body[hit_index[i]];
        `NBK_CHECK(
            left_kind[hit_index[i]] == NBK_KIND_TAG &&
                   int'(packet[NBK_HIT_TRIG_HI:NBK_HIT_TRIG_LO]) == expected_id % NBK_TRIG_SLOTS &&
                   packet[NBK_HIT_MULTI],
            $sformatf(
            "%s: hit %0d left as kind %0d slot %0d multi %0d, expected tagged slot %0d multi 1",
            what,
            i,
            left_kind[hit_index[i]],
            packet[NBK_HIT_TRIG_HI:NBK_HIT_TRIG_LO],
            packet[NBK_HIT_MULTI],
            expected_id % NBK_TRIG_SLOTS
            ));
      end
    end
    foreach (accepted[k]) begin
      int want = (accepted[k].id == expected_id % 128) ? 4 : 0;
      if (!summary_hits.exists(accepted[k].id))
        `NBK_ERROR($sformatf("%s: no summary of trigger %0d", what, accepted[k].id));
      else
        `NBK_CHECK_EQ(summary_hits[accepted[k].id], want, $sformatf(
                      "%s: hit count of trigger %0d", what, accepted[k].id));
    end
    $display("%s: 4 hits tagged %0d (slot %0d), slot order would give %0d, acceptance order %0d",
             what, expected_id % 128, expected_id % NBK_TRIG_SLOTS, accepted[slot_order_tag(
             hit_index[0])].id, accepted[acceptance_order_tag(hit_index[0])].id);
  endtask

  // The filed case, once with IDs that wrap past 127, and a case where the
  // lower ID is accepted after the higher one, which takes a turn of the ID
  // ring: a + 72 finds the slot of a busy, and a + 134 is a + 6 again
  task automatic test_lowest_id();
    latency <= NBK_L_W'(1000);
    pre     <= NBK_PRE_W'(200);
    post    <= NBK_POST_W'(200);
    trig_spacing    = 100;
    buffer_span_max = 200;
    foreach (readout_order[m]) begin
      string mode_name;
      int    a = $urandom_range(127);
      if (readout_order[m] == NBK_READOUT_STREAM) continue;
      mode_name = readout_order[m] == NBK_READOUT_TRIGGERED ? "triggered" : "combined";
      lowest_id_case($sformatf("%s, a = %0d", mode_name, a), readout_order[m], '{a, a + 6, a + 9},
                     '{300, 100, 150}, '{500, 600, 700}, a + 6);
      lowest_id_case($sformatf("%s, a = 120", mode_name), readout_order[m], '{120, 126, 129},
                     '{300, 100, 150}, '{500, 600, 700}, 126);
      lowest_id_case($sformatf("%s, a + 9 before a + 6, a = %0d", mode_name, a), readout_order[m],
                     '{a, a + 9, a + 72, a + 134}, '{300, 150, 120, 100}, '{500, 600, 700, 800},
                     a + 134, 1);
    end
  endtask

  // Random triggers with skipped IDs, so that the live IDs spread over more
  // than eight. Ages spread over all of L and the windows are short, so a
  // later trigger often has the earlier window and the oldest live trigger
  // misses a hit that later ones match, as in the filed case.
  task automatic test_spread();
    latency <= NBK_L_W'(1000);
    pre     <= NBK_PRE_W'(200);
    post    <= NBK_POST_W'(200);
    foreach (readout_order[m]) begin
      if (readout_order[m] == NBK_READOUT_STREAM) continue;
      start_run(readout_order[m], $urandom);
      hit_per_mille  = 80;
      trig_per_mille = 50;
      skip_percent   = 50;
      skip_max       = 12;
      dup_percent    = 5;
      late_percent   = 5;
      arrival_lead   = int'(latency) + 100;
      run_random(25000);
      `NBK_CHECK(widest_spread > 8, $sformatf("live IDs spread over only %0d", widest_spread));
      `NBK_CHECK(slot_order_hits > 0, "a tagged hit where slot order differs from ID order");
      `NBK_CHECK(wrapped_hits > 0, "a tagged hit counted past ID 127");
    end
  endtask

  // Dropped sync markers
  function automatic logic [31:0] random_jump();
    if (wide_jump_percent > 0 && $urandom_range(99) < wide_jump_percent) return $urandom;
    return 32'($urandom_range(200000)) - 32'd100000;
  endfunction

  task automatic start_lost_run(logic [1:0] mode);
    start_run(mode, $urandom);
    hit_per_mille  = 100;
    trig_per_mille = 0;
    run_per_mille  = 2;
    skip_percent   = 0;
    dup_percent    = 0;
    due_slack      = DUE_SLACK;
  endtask

  // Syncs on consecutive cycles from `at`, after a hit in the cycle before and
  // with no record between their markers, one for each entry of lose. The
  // jumps are random where none is given.
  task automatic sync_group(longint at, int lose[$], logic [31:0] jumps[$] = '{});
    while (cycle < at - 1) step(1'b1);
    add_hit($urandom_range(63), 1);
    last_carrier = -1;
    foreach (lose[k]) step(1'b0, 1'b1, k < jumps.size() ? jumps[k] : random_jump(), lose[k]);
  endtask

  // A trigger of the old epoch whose window takes in the loads, one of the
  // new epoch whose window reaches back over them, and one well after
  function automatic void plan_around(longint at);
    `NBK_CHECK(plan_trigger(at - 250, 100, -1, 100), "trigger across the loads planned");
    `NBK_CHECK(plan_trigger(at + 60, 200, -1, 100), "trigger reaching back planned");
    `NBK_CHECK(plan_trigger(at + 800, 300, -1, 100), "trigger after the loads planned");
  endfunction

  task automatic lost_case(longint at, int lose[$], logic [1:0] kind, int count, ref int carriers[$],
                           input logic [31:0] jumps[$] = '{});
    sync_group(at, lose, jumps);
    `NBK_CHECK(last_carrier >= 0 && kind_of(last_carrier) == kind && records[last_carrier].lost == count,
               $sformatf("%0d dropped markers at cycle %0d carried by record %0d", count, at,
                         last_carrier));
    carriers.push_back(last_carrier);
  endtask

  // A hit carrier is tagged across the loads, a marker carrier leaves
  function automatic void check_carriers(int carriers[$]);
    foreach (carriers[i]) begin
      int index = carriers[i];
      `NBK_CHECK(records[index].emitted, $sformatf("carrier record %0d left", index));
      if (kind_of(index) == NBK_REC_HIT) begin
        bit multi;
        `NBK_CHECK(tag_of(index, multi) >= 0 && left_kind.exists(index) &&
                   left_kind[index] == NBK_KIND_TAG, $sformatf(
                   "carrier hit %0d tagged", index));
      end
    end
  endfunction

  // One sync whose marker is dropped, then three syncs close behind it
  task automatic test_lost_marker();
    latency <= 14'd600;
    pre     <= 13'd100;
    post    <= 16'd300;
    foreach (readout_order[m]) begin
      longint at, burst;
      int     carriers[$];
      if (readout_order[m] == NBK_READOUT_STREAM) continue;
      start_lost_run(readout_order[m]);
      at    = cycle + 3000;
      burst = at + 2600;
      plan_around(at);
      `NBK_CHECK(plan_trigger(burst - 100, 50, -1, 30), "trigger across the burst planned");
      `NBK_CHECK(plan_trigger(burst + 90, 200, -1, 100), "trigger reaching back over the burst planned");
      `NBK_CHECK(plan_trigger(burst + 800, 300, -1, 100), "trigger after the burst planned");
      lost_case(at, '{1}, NBK_REC_HIT, 1, carriers);
      sync_group(burst, '{0});
      sync_group(burst + 40, '{0});
      sync_group(burst + 80, '{0});
      run_random(4000);
      check_carriers(carriers);
      `NBK_CHECK_EQ(lost_made, 1, "dropped sync markers");
      `NBK_CHECK_EQ(lost_refused, 0, "sync markers that found no carrier");
      `NBK_CHECK_EQ(model_accepted, 6, "triggers accepted");
      `NBK_CHECK_EQ(due_summaries, 6, "summaries checked against the retirement rule");
      `NBK_CHECK_EQ(model_stale, 0, "stale records");
      `NBK_CHECK(cross_epoch_tags > 0, "a hit tagged by a trigger of another epoch");
      $display("lost_marker %0d: %0d hits tagged across epochs, %0d sync markers left",
               readout_order[m], cross_epoch_tags, sync_markers_emitted);
    end
  endtask

  // Records of one epoch wait in the buffer while five syncs load, three of
  // whose markers are dropped, and are all decided in their own base. Then
  // a sync marker is counted at a place some records ahead of where it
  // stood, which leaves the hits and runs between stale.
  task automatic stale_case(logic [1:0] mode);
    longint hold, ahead;
    int     run_index, window_id, ahead_id, ahead_epoch;
    int     expected_stale = 0;
    int     carriers[$];
    start_lost_run(mode);
    hold   = cycle + 3000;
    ahead  = hold + 3200;
    `NBK_CHECK(plan_trigger(hold - 1400, 300, -1, 100), "trigger before the hold planned");
    window_id = next_id;
    `NBK_CHECK(plan_trigger(hold - 500, 300, -1, 100), "trigger over the held records planned");
    `NBK_CHECK(plan_trigger(hold + 150, 300, -1, 100), "trigger over the first loads planned");
    `NBK_CHECK(plan_trigger(hold + 350, 300, -1, 100), "trigger over the last loads planned");
    `NBK_CHECK(plan_trigger(hold + 2000, 300, -1, 100), "trigger after the hold planned");
    ahead_id = next_id;
    `NBK_CHECK(plan_trigger(ahead - 10, 300, -1, 100), "trigger over the stale records planned");
    while (cycle < hold) step(1'b1);
    records_held_until = hold + 500;
    while (cycle < hold + 50) step(1'b1);
    run_index = records.size();
    add_run(1'b0, 20, 5);
    lost_case(hold + 100, '{1}, NBK_REC_HIT, 1, carriers);
    lost_case(hold + 200, '{0, 1}, NBK_REC_SYNC_MARKER, 1, carriers);
    sync_group(hold + 300, '{0});
    lost_case(hold + 400, '{1}, NBK_REC_HIT, 1, carriers);
    sync_group(hold + 420, '{0});

    // A small jump keeps the stale records' base close to the true one
    while (cycle < ahead - 40) step(1'b1);
    add_hit($urandom_range(63), 1);
    place_ahead = pending[$];
    ahead_epoch = epoch_count;
    add_run(1'b0, 10, 3);
    while (cycle < ahead) step(1'b1);
    foreach (pending[i]) if (pending[i] > place_ahead && counted_record(pending[i])) expected_stale++;
    step(1'b0, 1'b1, 32'($urandom_range(2000)) - 32'd1000, 3);
    run_random(4000);

    `NBK_CHECK_EQ(lost_made, 4, "dropped sync markers");
    `NBK_CHECK_EQ(lost_refused, 0, "sync markers that found no carrier");
    `NBK_CHECK(records[run_index].emitted || mode == NBK_READOUT_TRIGGERED,
               "drop run of the held epoch sent");
    `NBK_CHECK(!records[run_index].stale, "drop run of the held epoch decided normally");
    `NBK_CHECK(stale_of_epoch.exists(ahead_epoch) && stale_of_epoch[ahead_epoch] == expected_stale,
               $sformatf("%0d stale records between the place and the marker", expected_stale));
    foreach (stale_of_epoch[e])
      `NBK_CHECK(e == ahead_epoch, $sformatf("stale records of epoch %0d", e));
    foreach (carriers[i]) `NBK_CHECK(records[carriers[i]].emitted,
                                     $sformatf("carrier record %0d left", carriers[i]));
    if (mode != NBK_READOUT_STREAM) begin
      `NBK_CHECK_EQ(model_stale, expected_stale, "STALE_EPOCH expected");
      `NBK_CHECK_EQ(model_accepted, 6, "triggers accepted");
      `NBK_CHECK(summary_hits.exists(window_id) && summary_hits[window_id] > 0,
                 "hits counted for the window of the held records");
      `NBK_CHECK(summary_hits.exists(ahead_id), "summary of the trigger over the stale records");
    end
    $display("lost_many stale %0d: held records decided normally, %0d stale records of epoch %0d, %0d STALE_EPOCH",
             mode, expected_stale, ahead_epoch, pulse_stale);
  endtask

  // Two and three markers passing with one record, with a hit or a sync
  // marker as the carrier, then the held and stale records
  task automatic test_lost_many();
    latency <= 14'd600;
    pre     <= 13'd100;
    post    <= 16'd300;
    foreach (readout_order[m]) begin
      longint at;
      int     carriers[$];
      if (readout_order[m] == NBK_READOUT_STREAM) continue;
      start_lost_run(readout_order[m]);
      at = cycle + 3000;
      for (int g = 0; g < 6; g++) plan_around(at + 3000 * g);
      lost_case(at, '{1, 1}, NBK_REC_HIT, 2, carriers);
      lost_case(at + 3000, '{1, 1, 1}, NBK_REC_HIT, 3, carriers);
      lost_case(at + 6000, '{0, 1}, NBK_REC_SYNC_MARKER, 1, carriers);
      lost_case(at + 9000, '{0, 1, 1}, NBK_REC_SYNC_MARKER, 2, carriers);
      lost_case(at + 12000, '{0, 2}, NBK_REC_HIT, 1, carriers);
      lost_case(at + 15000, '{0, 0, 2}, NBK_REC_SYNC_MARKER, 1, carriers);
      run_random(4000);
      check_carriers(carriers);
      `NBK_CHECK_EQ(lost_made, 10, "dropped sync markers");
      `NBK_CHECK_EQ(lost_refused, 0, "sync markers that found no carrier");
      `NBK_CHECK_EQ(model_accepted, 18, "triggers accepted");
      `NBK_CHECK_EQ(due_summaries, 18, "summaries checked against the retirement rule");
      `NBK_CHECK_EQ(model_stale, 0, "stale records");
      `NBK_CHECK(cross_epoch_tags > 0, "a hit tagged by a trigger of another epoch");
      $display("lost_many %0d: %0d hits tagged across epochs, %0d sync markers left",
               readout_order[m], cross_epoch_tags, sync_markers_emitted);
    end
    foreach (readout_order[m]) stale_case(readout_order[m]);
  endtask

  // The random test with groups of one to three syncs and half of their
  // markers dropped
  task automatic run_lost_random(logic [1:0] mode, longint cycles, ref int totals[4],
                                 input int sync_wait = 1400, input bit held = 1'b0);
    longint stop, next_sync;
    start_run(mode, $urandom);
    hit_per_mille  = 150;
    trig_per_mille = 10;
    run_per_mille  = 2;
    due_slack      = DUE_SLACK;
    lost_percent   = 50;
    if (held) begin
      hold_period       = 7000;
      hold_length       = 2500;
      wide_jump_percent = 10;
      late_percent      = 5;
    end
    stop           = cycle + cycles;
    next_sync      = cycle + 500 + $urandom_range(1500);
    while (cycle < stop) begin
      int roll, syncs;
      if (cycle + 1 < next_sync) begin
        step(1'b1);
        continue;
      end
      roll  = $urandom_range(99);
      syncs = roll < 50 ? 1 : roll < 85 ? 2 : 3;
      // The markers of a group stand in a row, with no record between them,
      // and its loads are sync_gap cycles apart
      for (int k = 0; k < syncs; k++) begin
        int lose = 0;
        if (k > 0) repeat (sync_gap - 1) step(1'b0);
        if ($urandom_range(99) < lost_percent) lose = (k > 0 && $urandom_range(1) == 1) ? 2 : 1;
        step(syncs == 1, 1'b1, random_jump(), lose);
      end
      next_sync = cycle + sync_wait + $urandom_range(1500);
    end
    finish_run();
    `NBK_CHECK(lost_made > 0, "sync markers dropped");
    `NBK_CHECK_EQ(model_stale, 0, "stale records");
    totals[0] += marker_carriers;
    totals[1] += next_carriers;
    totals[2] += multi_carriers;
    totals[3] += wrapped_sums;
    $display("lost_random %0d: %0d sync markers dropped, %0d kept with no carrier, %0d left; carriers: %0d markers, %0d before a discarded run, %0d with two or more, %0d jump sums wrapped; at most %0d syncs waiting; %0d summaries checked against the retirement rule",
             mode, lost_made, lost_refused, sync_markers_emitted, marker_carriers, next_carriers,
             multi_carriers, wrapped_sums, most_syncs_waiting, due_summaries);
  endtask

  task automatic test_lost_random();
    int totals[4] = '{0, 0, 0, 0};
    latency <= 14'd600;
    pre     <= 13'd100;
    post    <= 16'd300;
    run_lost_random(NBK_READOUT_TRIGGERED, 30000, totals);
    `NBK_CHECK(cross_epoch_tags > 0, "a hit tagged by a trigger of another epoch");
    run_lost_random(NBK_READOUT_COMBINED, 30000, totals);
    `NBK_CHECK(cross_epoch_tags > 0, "a hit tagged by a trigger of another epoch");
    run_lost_random(NBK_READOUT_STREAM, 8000, totals);
    `NBK_CHECK(totals[0] > 0, "a sync marker carried the count");
    `NBK_CHECK(totals[1] > 0, "a marker dropped before a discarded run was counted earlier");
    `NBK_CHECK(totals[2] > 0, "a record carried two or more");
  endtask

  // The same with the output held for a stretch of every period, syncs
  // closer together so that more than four load while records wait, and
  // some jumps from the whole 32-bit range so that jump sums wrap
  task automatic test_lost_held();
    int totals[4] = '{0, 0, 0, 0};
    int most = 0;
    latency <= 14'd600;
    pre     <= 13'd100;
    post    <= 16'd300;
    foreach (readout_order[m]) begin
      int cycles = readout_order[m] == NBK_READOUT_STREAM ? 8000 : 24000;
      run_lost_random(readout_order[m], cycles, totals, 300, 1'b1);
      if (most_syncs_waiting > most) most = most_syncs_waiting;
    end
    `NBK_CHECK(most >= 5, $sformatf("at most %0d syncs waited behind the output", most));
    `NBK_CHECK(totals[2] > 0, "a record carried two or more");
    `NBK_CHECK(totals[3] > 0, "a jump sum wrapped");
  endtask

  // Places whose jump sums are far from zero, one wrapping past 2^32, while
  // the output is held and records wait across eleven syncs
  task automatic test_lost_delta();
    latency <= 14'd600;
    pre     <= 13'd100;
    post    <= 16'd300;
    foreach (readout_order[m]) begin
      longint at;
      int     carriers[$];
      if (readout_order[m] == NBK_READOUT_STREAM) continue;
      start_lost_run(readout_order[m]);
      at         = cycle + 3000;
      hold_start = at - 300;
      hold_end   = at + 2000;
      for (int g = 0; g < 5; g++)
        `NBK_CHECK(plan_trigger(at + 400 * g - 150, 100, -1, 100), "trigger across the loads planned");
      `NBK_CHECK(plan_trigger(at + 2460, 200, -1, 100), "trigger after the hold planned");
      lost_case(at, '{1, 1}, NBK_REC_HIT, 2, carriers, '{32'h0000_3000, 32'h0000_5000});
      lost_case(at + 400, '{1, 1, 1}, NBK_REC_HIT, 3, carriers,
                '{32'hC000_0000, 32'h5000_0000, 32'h0000_2000});
      lost_case(at + 800, '{0, 1}, NBK_REC_SYNC_MARKER, 1, carriers,
                '{-32'h0000_4000, -32'h0000_1000});
      lost_case(at + 1200, '{1}, NBK_REC_HIT, 1, carriers, '{32'h7FFF_F000});
      lost_case(at + 1600, '{0, 0, 2}, NBK_REC_SYNC_MARKER, 1, carriers,
                '{32'h0000_0100, 32'hFFFF_0000, 32'h0000_0200});
      run_random(6000);
      check_carriers(carriers);
      `NBK_CHECK_EQ(lost_made, 8, "dropped sync markers");
      `NBK_CHECK_EQ(lost_refused, 0, "sync markers that found no carrier");
      `NBK_CHECK(wrapped_sums > 0, "a jump sum wrapped");
      `NBK_CHECK(most_syncs_waiting >= 5, $sformatf(
                 "only %0d syncs waited behind the output", most_syncs_waiting));
      `NBK_CHECK_EQ(model_accepted, 6, "triggers accepted");
      `NBK_CHECK_EQ(due_summaries, 6, "summaries checked against the retirement rule");
      `NBK_CHECK_EQ(model_stale, 0, "stale records");
      `NBK_CHECK(cross_epoch_tags > 0, "a hit tagged by a trigger of another epoch");
      $display("lost_delta %0d: %0d syncs waited at most, %0d hits tagged across epochs, %0d tagged in all",
               readout_order[m], most_syncs_waiting, cross_epoch_tags, tagged_emitted);
    end
  endtask

  // 1,800 single-sample hits, one a cycle over 64 channels, inside the window
  // of one trigger, leave at one event per 360 cycles while syncs load every
  // `spacing` cycles behind them
  task automatic test_burst(logic [1:0] mode, int spacing, bit with_runs);
    longint first, next_sync, limit;
    int     trigger_id, last_hit, runs = 0, run_hits = 0;
    post <= 16'd1735;
    start_run(mode, $urandom);
    hit_per_mille  = 0;
    trig_per_mille = 0;
    ready_period   = 360;
    due_slack      = 10 * 360;
    first          = cycle + 100;
    trigger_id     = next_id;
    `NBK_CHECK(plan_trigger(first + int'(pre), 500, trigger_id, 100), "burst trigger planned");
    while (cycle < first) step(1'b0);
    for (int k = 0; k < 1800; k++) begin
      add_hit(k % 64, 1);
      last_hit = records.size() - 1;
      if (with_runs && k % 150 == 75) begin
        int count = $urandom_range(20, 1);
        add_run(1'b0, $urandom_range(60, 1), count);
        runs++;
        run_hits += count;
      end
      step(1'b0);
    end

    next_sync = first + 5000;
    limit     = cycle + 2 * 360 * (1800 + runs) + 100000;
    while (!records[last_hit].emitted && cycle < limit) begin
      if (cycle + 1 == next_sync) begin
        step(1'b0, 1'b1, random_jump());
        next_sync += spacing;
      end else begin
        step(1'b0);
      end
    end
    finish_run();

    `NBK_CHECK_EQ(model_accepted, 1, "burst trigger accepted");
    `NBK_CHECK_EQ(tagged_emitted, 1800, "burst hits tagged");
    `NBK_CHECK(summary_hits.exists(trigger_id) && summary_hits[trigger_id] == 1800,
               "summary counts the whole burst");
    `NBK_CHECK_EQ(pulse_stale, 0, "STALE_EPOCH pulses");
    `NBK_CHECK(most_syncs_waiting >= 4, $sformatf(
               "only %0d syncs loaded while the burst waited", most_syncs_waiting));
    if (with_runs) `NBK_CHECK_EQ(runs_emitted, runs, "drop runs sent");
    $display("burst %0d: %0d of 1800 hits tagged, summary %0d hits, %0d runs of %0d hits, %0d syncs loaded, at most %0d waiting, %0d STALE_EPOCH",
             mode, tagged_emitted, summary_hits.exists(trigger_id) ? summary_hits[trigger_id] : -1,
             runs, run_hits, epoch_count, most_syncs_waiting, pulse_stale);
  endtask


  initial begin
    seed                    = nbk_tb_pkg::tb_seed();
    nbk_tb_pkg::error_limit = 200;
    void'($urandom(seed));
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if ($test$plusargs("count_samples")) count_samples = 1'b1;
    if (!$value$plusargs("sync_gap=%d", sync_gap)) sync_gap = 4;
    foreach (slot_owner[i]) slot_owner[i] = -1;
    case (test_name)
      "wrap":    test_wrap();
      "exact_L": test_exact_latency();
      "quiet":   test_quiet();
      "held":    test_held();
      "flood":   test_flood();
      "dropruns": begin
        test_dropruns(NBK_READOUT_TRIGGERED);
        test_dropruns(NBK_READOUT_COMBINED);
      end
      "random": begin
        latency <= 14'd600;
        pre     <= 13'd100;
        post    <= 16'd300;
        start_run(NBK_READOUT_TRIGGERED, $urandom);
        hit_per_mille  = 150;
        trig_per_mille = 10;
        run_per_mille  = 2;
        run_random(30000);
        `NBK_CHECK(ring_turned_hits > 0, "a tagged hit where ring order differs from slot order");
        start_run(NBK_READOUT_COMBINED, $urandom);
        run_random(30000);
        start_run(NBK_READOUT_STREAM, $urandom);
        run_random(8000);
      end
      "sync":    test_sync();
      "fine":    test_fine();
      "lowest":  test_lowest_id();
      "spread":  test_spread();
      "lost_marker": test_lost_marker();
      "lost_many": test_lost_many();
      "lost_random": test_lost_random();
      "lost_held": test_lost_held();
      "lost_delta": test_lost_delta();
      "burst": begin
        int spacing;
        if (!$value$plusargs("sync_spacing=%d", spacing)) spacing = 20000;
        if ($test$plusargs("combined")) test_burst(NBK_READOUT_COMBINED, spacing, 1'b1);
        else test_burst(NBK_READOUT_TRIGGERED, spacing, 1'b0);
      end
      default:   `NBK_ERROR({"unknown test ", test_name});
    endcase
    `NBK_FINISH;
  end

endmodule
