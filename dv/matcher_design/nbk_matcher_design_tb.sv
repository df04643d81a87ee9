// Directed tests of nbk_matcher against small models of the window, summary flag and epoch rules
module nbk_matcher_design_tb;

  `include "nbk_tb.svh"
  `include "nbk_defs.vh"

  localparam int HORIZON = 256;
  localparam int DEFAULT_LATENCY = 1024;
  localparam int DEFAULT_PRE = 64;
  localparam int DEFAULT_POST = 64;
  localparam int RETIRE_MARGIN = 64;

  // Window settings, changed only while the matcher is in reset
  int latency = DEFAULT_LATENCY;
  int pre = DEFAULT_PRE;
  int post = DEFAULT_POST;

  function automatic int retire_ticks();
    return post + latency + pre + NBK_G_CYCLES;
  endfunction

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #5 clk = ~clk;

  nbk_tb_watchdog #(.DEFAULT_CYCLES(400000)) u_watchdog (.clk(clk));

  logic [ 1:0] readout = NBK_READOUT_TRIGGERED;
  logic [31:0] now = '0;
  logic        s_trig_valid = 1'b0;
  logic [ 6:0] s_trig_id = '0;
  logic [31:0] s_trig_time = '0;
  logic [15:0] s_trig_age = '0;
  logic        sync_load = 1'b0;
  logic [31:0] sync_delta = '0;
  logic [ 1:0] epoch = '0;
  logic        s_rec_valid;
  logic        s_rec_ready;
  logic [63:0] s_rec_data;
  logic [ 3:0] s_rec_lost;
  logic [31:0] s_rec_lost_delta;
  logic        oldest_valid;
  logic [31:0] low_water;
  logic [ 1:0] low_water_epoch;
  logic        m_evt_valid;
  logic        m_evt_ready = 1'b1;
  logic [ 1:0] m_evt_kind;
  logic [43:0] m_evt_body;
  logic        m_evt_fine;
  logic [ 1:0] m_evt_q;
  logic        evt_taken;
  logic        trig_accepted_event;
  logic        trig_late_event;
  logic        trig_busy_event;
  logic        trig_missed_event;
  logic        stale_event;

  nbk_matcher u_dut (
      .clk                (clk),
      .rst                (rst),
      .readout            (readout),
      .latency            (14'(latency)),
      .pre                (13'(pre)),
      .post               (16'(post)),
      .now                (now),
      .epoch              (epoch),
      .s_trig_valid       (s_trig_valid),
      .s_trig_id          (s_trig_id),
      .s_trig_time        (s_trig_time),
      .s_trig_age         (s_trig_age),
      .sync_load          (sync_load),
      .sync_delta         (sync_delta),
      .s_rec_valid        (s_rec_valid),
      .s_rec_ready        (s_rec_ready),
      .s_rec_data         (s_rec_data),
      .s_rec_lost         (s_rec_lost),
      .s_rec_lost_delta   (s_rec_lost_delta),
      .oldest_valid       (oldest_valid),
      .low_water          (low_water),
      .low_water_epoch    (low_water_epoch),
      .m_evt_valid        (m_evt_valid),
      .m_evt_ready        (evt_taken),
      .m_evt_kind         (m_evt_kind),
      .m_evt_body         (m_evt_body),
      .m_evt_fine         (m_evt_fine),
      .m_evt_q            (m_evt_q),
      .trig_accepted_event(trig_accepted_event),
      .trig_late_event    (trig_late_event),
      .trig_busy_event    (trig_busy_event),
      .trig_missed_event  (trig_missed_event),
      .stale_event        (stale_event)
  );

  // Packet builder behind the matcher, in the fine-time test only
  localparam logic [6:0] CHIP_ID = 7'd3;

  bit          through_builder = 1'b0;
  logic        builder_ready;
  logic        pkt_valid;
  logic [63:0] pkt_data;
  logic [ 1:0] pkt_kind;

  // With ready_period set, the output takes one event every so many cycles
  int          cycle = 0;
  int          ready_period = 0;

  assign evt_taken = m_evt_ready && (ready_period == 0 || cycle % ready_period == 0) &&
      (!through_builder || builder_ready);

  nbk_packet_builder u_builder (
      .clk               (clk),
      .rst               (rst),
      .chip_id           (CHIP_ID),
      .mode_delta        (1'b0),
      .reference_cut     (1'b0),
      .s_evt_valid       (m_evt_valid && m_evt_ready && through_builder),
      .s_evt_ready       (builder_ready),
      .s_evt_kind        (m_evt_kind),
      .s_evt_body        (m_evt_body),
      .s_evt_fine        (m_evt_fine),
      .s_evt_q           (m_evt_q),
      .s_reply_valid     (1'b0),
      .s_reply_ready     (),
      .s_reply_payload   (41'd0),
      .s_reply_port_valid(1'b0),
      .s_reply_port      (2'd0),
      .s_reply_hold_mark (1'b0),
      .err_valid         (16'd0),
      .err_source        (96'd0),
      .err_count         (48'd0),
      .m_pkt_valid       (pkt_valid),
      .m_pkt_ready       (1'b1),
      .m_pkt_data        (pkt_data),
      .m_pkt_kind        (pkt_kind),
      .m_pkt_port_valid  (),
      .m_pkt_port        (),
      .m_pkt_hold_mark   ()
  );

  logic [31:0] now_start = '0;

  // Sync loads planned by cycle. A load puts the new tile time and epoch in
  // force in the cycle of its pulse, as the timing unit does.
  typedef struct {
    int          load_cycle;
    logic [31:0] delta;
  } sync_t;

  sync_t       syncs          [$];
  int unsigned sync_index = 0;

  always @(posedge clk) begin
    if (rst) begin
      now        <= now_start;
      cycle      <= 0;
      sync_index <= 0;
      sync_load  <= 1'b0;
      epoch      <= 2'd0;
    end else if (sync_index < syncs.size() && syncs[sync_index].load_cycle == cycle + 1) begin
      now        <= now + 32'd1 + syncs[sync_index].delta;
      cycle      <= cycle + 1;
      sync_index <= sync_index + 1;
      sync_load  <= 1'b1;
      sync_delta <= syncs[sync_index].delta;
      epoch      <= epoch + 2'd1;
    end else begin
      now       <= now + 32'd1;
      cycle     <= cycle + 1;
      sync_load <= 1'b0;
    end
  end

  // Stimulus: records leave the merge at stamp + H + 1, like the merge, or,
  // in the sync tests, H + 1 cycles after the cycle they were made in. A
  // record can carry sync markers that the hit buffer dropped after it.
  typedef struct {
    logic [63:0] data;
    logic [31:0] release_time;
    int          made_cycle;
    int          release_cycle;
    logic [3:0]  lost;
    logic [31:0] lost_delta;
  } record_t;

  typedef struct {
    logic [6:0]  id;
    logic [31:0] time_value;
    logic [15:0] age;
  } trigger_t;

  record_t     records        [$];
  trigger_t    triggers       [$];
  int unsigned read_index = 0;
  int unsigned fire_index = 0;

  function automatic bit released(int unsigned index);
    logic [31:0] wait_left = records[index].release_time - now;
    if (records[index].release_cycle >= 0) return cycle >= records[index].release_cycle;
    return wait_left == 0 || wait_left[31];
  endfunction

  function automatic logic [1:0] kind_of(int unsigned index);
    return records[index].data[NBK_REC_KIND_HI:NBK_REC_KIND_LO];
  endfunction

  function automatic logic [1:0] epoch_of(int unsigned index);
    return records[index].data[NBK_REC_EPOCH_HI:NBK_REC_EPOCH_LO];
  endfunction

  // The buffer's oldest record with a stamp
  function automatic int buffer_oldest();
    for (int unsigned index = read_index; index < records.size(); index++) begin
      if (!released(index)) break;
      if (kind_of(index) != NBK_REC_SYNC_MARKER) return int'(index);
    end
    return -1;
  endfunction

  // The merge's low-water mark: now - H, or the stamp of a record of an older
  // epoch that was made but has not yet left the merge
  function automatic logic [33:0] merge_water();
    for (int unsigned index = read_index; index < records.size(); index++) begin
      if (released(index) || kind_of(index) == NBK_REC_SYNC_MARKER) continue;
      if (records[index].made_cycle < 0 || records[index].made_cycle > cycle) break;
      if (epoch_of(index) != epoch)
        return {epoch_of(index), records[index].data[NBK_REC_STAMP_HI:NBK_REC_STAMP_LO]};
      break;
    end
    return {epoch, now - 32'(HORIZON)};
  endfunction

  assign s_rec_valid      = (read_index < records.size()) && released(read_index);
  assign s_rec_data       = s_rec_valid ? records[read_index].data : '0;
  assign s_rec_lost       = s_rec_valid ? records[read_index].lost : '0;
  assign s_rec_lost_delta = s_rec_valid ? records[read_index].lost_delta : '0;

  int oldest_index;
  assign oldest_index = buffer_oldest();
  assign oldest_valid = oldest_index >= 0;
  assign {low_water_epoch, low_water} = merge_water();

  always @(posedge clk) begin
    if (rst) read_index <= 0;
    else if (s_rec_valid && s_rec_ready) read_index <= read_index + 1;
  end

  always @(posedge clk) begin
    s_trig_valid <= 1'b0;
    if (rst) fire_index <= 0;
    if (!rst && fire_index < triggers.size() &&
        now + 1 == triggers[fire_index].time_value + 32'(triggers[fire_index].age)) begin
      s_trig_valid <= 1'b1;
      s_trig_id    <= triggers[fire_index].id;
      s_trig_time  <= triggers[fire_index].time_value;
      s_trig_age   <= triggers[fire_index].age;
      fire_index   <= fire_index + 1;
    end
  end

  // Output capture: events as {fine, q, kind, body}, and packets as {kind, packet}
  localparam int EVENT_W = 49;

  logic [EVENT_W-1:0] seen   [$];
  logic [       65:0] packets[$];

  always @(posedge clk) begin
    if (!rst && m_evt_valid && evt_taken)
      seen.push_back({m_evt_fine, m_evt_q, m_evt_kind, m_evt_body});
    if (!rst && pkt_valid) packets.push_back({pkt_kind, pkt_data});
  end

  function automatic logic [63:0] make_hit(int channel, logic [31:0] stamp);
    logic [63:0] record = '0;
    record[NBK_REC_KIND_HI:NBK_REC_KIND_LO]       = NBK_REC_HIT;
    record[NBK_REC_STAMP_HI:NBK_REC_STAMP_LO]     = stamp;
    record[NBK_REC_CHANNEL_HI:NBK_REC_CHANNEL_LO] = channel[5:0];
    record[NBK_REC_CODE_HI:NBK_REC_CODE_LO]       = 8'(channel * 7 + 3);
    return record;
  endfunction

  function automatic logic [63:0] make_run(logic [31:0] first, int span, int count, bit buffer);
    logic [63:0] record = '0;
    record[NBK_REC_KIND_HI:NBK_REC_KIND_LO]   = NBK_REC_RUN;
    record[NBK_REC_STAMP_HI:NBK_REC_STAMP_LO] = first;
    record[NBK_REC_SPAN_HI:NBK_REC_SPAN_LO]   = NBK_RUN_SPAN_W'(span);
    record[NBK_REC_COUNT_HI:NBK_REC_COUNT_LO] = 10'(count);
    if (buffer) record[NBK_REC_BUFFER_RUN] = 1'b1;
    return record;
  endfunction

  function automatic logic [63:0] make_time_marker(logic [31:0] stamp);
    logic [63:0] record = '0;
    record[NBK_REC_KIND_HI:NBK_REC_KIND_LO]   = NBK_REC_TIME_MARKER;
    record[NBK_REC_STAMP_HI:NBK_REC_STAMP_LO] = stamp;
    return record;
  endfunction

  task automatic add_record(logic [63:0] data);
    record_t entry;
    entry.data          = data;
    entry.release_time  = data[NBK_REC_STAMP_HI:NBK_REC_STAMP_LO] + 32'(HORIZON + 1);
    entry.made_cycle    = -1;
    entry.release_cycle = -1;
    entry.lost          = '0;
    entry.lost_delta    = '0;
    records.push_back(entry);
  endtask

  task automatic add_trigger(int id, logic [31:0] time_value, int age);
    trigger_t entry;
    entry.id         = 7'(id);
    entry.time_value = time_value;
    entry.age        = 16'(age);
    triggers.push_back(entry);
  endtask

  // Model. Wrap-aware comparisons as the specification states them.
  function automatic bit not_after(logic [31:0] a, logic [31:0] b);
    logic [31:0] difference = b - a;
    return !difference[31];
  endfunction

  typedef struct {
    logic [6:0]  id;
    logic [31:0] time_value;
    bit          accepted;
    bit          late;
    bit          busy;
    int unsigned hits;
    int unsigned drops;
  } outcome_t;

  outcome_t               outcomes        [$];
  logic     [EVENT_W-1:0] expected_records[$];

  // Which triggers are taken: a slot is busy while its trigger has not
  // retired; with the output held nothing retires
  task automatic model_triggers(bit held);
    int last_id = -1;
    int slot_owner   [8] = '{default: -1};
    outcomes.delete();
    foreach (triggers[index]) begin
      trigger_t        trigger = triggers[index];
      logic     [31:0] fire = trigger.time_value + 32'(trigger.age);
      if (last_id >= 0) begin
        int step = (int'(trigger.id) - last_id + 128) % 128;
        for (int gap = 1; gap < step; gap++) begin
          outcome_t skipped = '{id: 7'(last_id + gap), default: '0};
          outcomes.push_back(skipped);
        end
      end
      last_id = trigger.id;
      begin
        outcome_t outcome = '{id: trigger.id, time_value: trigger.time_value, default: '0};
        int       owner = slot_owner[trigger.id%8];
        bit       busy = 1'b0;
        if (owner >= 0) begin
          logic [31:0] retire_at = outcomes[owner].time_value + 32'(retire_ticks());
          logic [31:0] distance = fire - retire_at;
          if (held) busy = 1'b1;
          else if (int'(distance) > -RETIRE_MARGIN && int'(distance) < RETIRE_MARGIN)
            `NBK_ERROR($sformatf("trigger %0d fires too close to a retirement", trigger.id));
          else busy = distance[31];
        end
        if (trigger.age > latency) outcome.late = 1'b1;
        else if (busy) outcome.busy = 1'b1;
        else outcome.accepted = 1'b1;
        outcomes.push_back(outcome);
        if (outcome.accepted) slot_owner[trigger.id%8] = outcomes.size() - 1;
      end
    end
  endtask

  // A matched hit stamped with fine time has only its first sample tagged.
  // Its fine time goes beside the event.
  function automatic logic [EVENT_W-1:0] hit_event(logic [63:0] record, bit is_tagged, bit multi,
                                                   logic [2:0] tag);
    logic [51:0] packet = '0;
    bit          fine = record[9];
    logic [ 1:0] sample = record[NBK_REC_SAMPLE_HI:NBK_REC_SAMPLE_LO];
    bit          tag_packet = is_tagged && !(fine && sample != 0);
    packet[NBK_HIT_CHANNEL_HI:NBK_HIT_CHANNEL_LO] = record[NBK_REC_CHANNEL_HI:NBK_REC_CHANNEL_LO];
    packet[NBK_HIT_STAMP_HI:NBK_HIT_STAMP_LO]     = record[NBK_REC_STAMP_LO+:24];
    packet[NBK_HIT_CODE_HI:NBK_HIT_CODE_LO]       = record[NBK_REC_CODE_HI:NBK_REC_CODE_LO];
    packet[NBK_HIT_SAMPLE_HI:NBK_HIT_SAMPLE_LO]   = sample;
    if (tag_packet) begin
      packet[NBK_HIT_MULTI]                   = multi;
      packet[NBK_HIT_TRIG_HI:NBK_HIT_TRIG_LO] = tag;
    end
    return {
      fine, fine ? record[11:10] : 2'd0, tag_packet ? NBK_KIND_TAG : NBK_KIND_HIT, packet[51:8]
    };
  endfunction

  function automatic logic [EVENT_W-1:0] ctrl_event(logic [2:0] sub, logic [40:0] payload);
    logic [51:0] packet = '0;
    packet[NBK_PKT_SUB_HI:NBK_PKT_SUB_LO] = sub;
    packet[48:8]                          = payload;
    return {3'b000, NBK_KIND_CTRL, packet[51:8]};
  endfunction

  // A matching trigger whose slot comes before the pick's in ring order from
  // the oldest live slot, which is where slot order and ID order part
  int turned_hits = 0;

  function automatic bit slot_order_differs(int matching[$], int oldest, int pick);
    logic [2:0] pick_slots = outcomes[pick].id[2:0] - outcomes[oldest].id[2:0];
    foreach (matching[which]) begin
      logic [2:0] slots = outcomes[matching[which]].id[2:0] - outcomes[oldest].id[2:0];
      if (slots < pick_slots) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic model_records(logic [1:0] mode);
    expected_records.delete();
    turned_hits = 0;
    foreach (records[index]) begin
      logic [63:0] record = records[index].data;
      logic [31:0] first = record[NBK_REC_STAMP_HI:NBK_REC_STAMP_LO];
      logic [ 1:0] kind = record[NBK_REC_KIND_HI:NBK_REC_KIND_LO];
      if (kind == NBK_REC_TIME_MARKER) begin
        logic [51:0] packet = '0;
        packet[NBK_TMK_HIGH_HI:NBK_TMK_HIGH_LO] = first[31:24];
        expected_records.push_back(ctrl_event(NBK_SUB_TIME_MARKER, packet[48:8]));
      end else if (kind == NBK_REC_HIT) begin
        int         matching        [$];
        int         oldest = -1;
        int         pick = -1;
        logic [6:0] best_steps = '0;
        if (mode != NBK_READOUT_STREAM) begin
          foreach (outcomes[which]) begin
            if (!outcomes[which].accepted) continue;
            if (not_after(first, outcomes[which].time_value + post) && oldest < 0) oldest = which;
            if (not_after(
                    outcomes[which].time_value - pre, first
                ) && not_after(
                    first, outcomes[which].time_value + post
                ))
              matching.push_back(which);
          end
        end
        // Fewest ID steps mod 128 from the oldest live trigger
        foreach (matching[which]) begin
          logic [6:0] steps = outcomes[matching[which]].id - outcomes[oldest].id;
          if (pick < 0 || steps < best_steps) begin
            pick       = matching[which];
            best_steps = steps;
          end
        end
        if (pick >= 0 && slot_order_differs(matching, oldest, pick)) turned_hits++;
        if (pick >= 0) begin
          if (record[NBK_REC_SAMPLE_HI:NBK_REC_SAMPLE_LO] == 0) outcomes[pick].hits++;
          expected_records.push_back(hit_event(
                                     record, 1'b1, matching.size() > 1, outcomes[pick].id[2:0]));
        end else if (mode != NBK_READOUT_TRIGGERED) begin
          expected_records.push_back(hit_event(record, 1'b0, 1'b0, 3'd0));
        end
      end else if (kind == NBK_REC_RUN) begin
        logic [31:0] last = first + 32'(record[NBK_REC_SPAN_HI:NBK_REC_SPAN_LO]);
        int          count = record[NBK_REC_COUNT_HI:NBK_REC_COUNT_LO];
        if (record[NBK_REC_BUFFER_RUN]) last = first + 32'(record[NBK_REC_SPAN_LO+:10]);
        if (mode != NBK_READOUT_STREAM) begin
          foreach (outcomes[which]) begin
            if (outcomes[which].accepted && not_after(
                    first, outcomes[which].time_value + post
                ) && not_after(
                    outcomes[which].time_value - pre, last
                ))
              outcomes[which].drops += count;
          end
        end
        if (mode != NBK_READOUT_TRIGGERED) begin
          logic [51:0] packet = '0;
          packet[NBK_RUN_FIRST_HI:NBK_RUN_FIRST_LO] = first[23:0];
          packet[NBK_RUN_COUNT_HI:NBK_RUN_COUNT_LO] = 10'(count);
          packet[NBK_RUN_BUFFER]                    = record[NBK_REC_BUFFER_RUN];
          expected_records.push_back(ctrl_event(NBK_SUB_DROP_RUN, packet[48:8]));
        end
      end
    end
  endtask

  // Compare what left against the model. A summary must follow every
  // packet of the hits it counts, the later untagged samples of a fine-time
  // hit included.
  task automatic check_outputs(logic [1:0] mode, string scenario);
    logic [EVENT_W-1:0] others           [$];
    int                 summary_seen     [int];
    int                 last_tagged      [int];
    int                 hit_trigger = -1;
    foreach (seen[index]) begin
      logic [EVENT_W-1:0] event_bits = seen[index];
      logic [       51:0] packet = {event_bits[43:0], 8'd0};
      if (event_bits[45:44] == NBK_KIND_CTRL &&
          packet[NBK_PKT_SUB_HI:NBK_PKT_SUB_LO] == NBK_SUB_SUMMARY) begin
        int id = packet[NBK_SUM_ID_HI:NBK_SUM_ID_LO];
        bit found = 1'b0;
        summary_seen[id] = index;
        foreach (outcomes[which]) begin
          if (outcomes[which].id != id) continue;
          found = 1'b1;
          `NBK_CHECK_EQ(packet[NBK_SUM_LATE], outcomes[which].late, $sformatf(
                        "%s summary %0d late", scenario, id));
          `NBK_CHECK_EQ(packet[NBK_SUM_BUSY], outcomes[which].busy, $sformatf(
                        "%s summary %0d busy", scenario, id));
          `NBK_CHECK_EQ(packet[NBK_SUM_MISSED],
                        !outcomes[which].accepted && !outcomes[which].late && !outcomes[which].busy,
                        $sformatf("%s summary %0d missed", scenario, id));
          `NBK_CHECK_EQ(int'(packet[NBK_SUM_HITS_HI:NBK_SUM_HITS_LO]), outcomes[which].hits,
                        $sformatf("%s summary %0d hits", scenario, id));
          `NBK_CHECK_EQ(int'(packet[NBK_SUM_DROPS_HI:NBK_SUM_DROPS_LO]), outcomes[which].drops,
                        $sformatf("%s summary %0d drops", scenario, id));
          if (last_tagged.exists(id % 8))
            `NBK_CHECK(last_tagged[id%8] < index, $sformatf(
                       "%s summary %0d after its hits", scenario, id));
          last_tagged.delete(id % 8);
        end
        `NBK_CHECK(found, $sformatf("%s summary for unexpected ID %0d", scenario, id));
      end else begin
        if (event_bits[45:44] == NBK_KIND_TAG) begin
          hit_trigger              = packet[NBK_HIT_TRIG_HI:NBK_HIT_TRIG_LO];
          last_tagged[hit_trigger] = index;
        end else if (event_bits[45:44] == NBK_KIND_HIT && event_bits[48] &&
                     packet[NBK_HIT_SAMPLE_HI:NBK_HIT_SAMPLE_LO] != 0 && hit_trigger >= 0) begin
          last_tagged[hit_trigger] = index;
        end else begin
          hit_trigger = -1;
        end
        others.push_back(event_bits);
      end
    end
    `NBK_CHECK_EQ(others.size(), expected_records.size(), $sformatf("%s record events", scenario));
    foreach (expected_records[index]) begin
      if (index < others.size())
        `NBK_CHECK_EQ(others[index], expected_records[index], $sformatf(
                      "%s record event %0d", scenario, index));
    end
    if (mode != NBK_READOUT_STREAM) begin
      foreach (outcomes[which])
      `NBK_CHECK(summary_seen.exists(outcomes[which].id), $sformatf(
                 "%s summary of ID %0d left", scenario, outcomes[which].id));
    end else begin
      `NBK_CHECK_EQ(summary_seen.size(), 0, $sformatf("%s summaries in streaming", scenario));
    end
  endtask

  task automatic start(logic [31:0] first_now, logic [1:0] mode,
                       int window_latency = DEFAULT_LATENCY, int window_pre = DEFAULT_PRE,
                       int window_post = DEFAULT_POST);
    rst <= 1'b1;
    latency = window_latency;
    pre     = window_pre;
    post    = window_post;
    records.delete();
    triggers.delete();
    syncs.delete();
    trigger_moments.delete();
    ready_period = 0;
    seen.delete();
    packets.delete();
    now_start = first_now;
    repeat (3) @(posedge clk);
    readout     <= mode;
    m_evt_ready <= 1'b1;
    @(posedge clk);
    rst <= 1'b0;
  endtask

  task automatic finish_scenario(logic [1:0] mode, bit held, string scenario, int cycles);
    repeat (cycles) @(posedge clk);
    model_triggers(held);
    model_records(mode);
    check_outputs(mode, scenario);
    $display("%s: %0d events out, %0d triggers", scenario, seen.size(), triggers.size());
  endtask

  // Windows across the 32-bit wrap, multi-match, age exactly L, late and missed
  task automatic scenario_wrap(logic [1:0] mode, string name);
    logic [31:0] t0 = 32'hFFFF_FFF0;
    start(32'hFFFF_F800, mode);
    add_trigger(0, t0, 100);
    add_trigger(1, t0 + 40, latency);
    add_trigger(2, 32'h100, latency + 1);
    add_trigger(5, 32'h600, 50);
    add_trigger(6, 32'h800, 50);
    add_trigger(9, 32'h820, 50);
    add_record(make_hit(1, t0 - 65));
    add_record(make_hit(2, t0 - 64));
    add_record(make_hit(3, t0 - 30));
    add_record(make_hit(4, 32'hFFFF_FFFF));
    add_record(make_time_marker(32'h0));
    add_record(make_hit(5, 32'h0));
    add_record(make_hit(6, 32'h10));
    add_record(make_hit(7, 32'h30));
    add_record(make_hit(8, 32'h31));
    add_record(make_run(32'h50, 32, 5, 1'b0));
    add_record(make_hit(9, 32'h58));
    add_record(make_hit(10, 32'h59));
    add_record(make_hit(11, 32'h5C0));
    add_record(make_run(32'h630, 16, 3, 1'b1));
    add_record(make_hit(12, 32'h700));
    add_record(make_hit(13, 32'h810));
    add_record(make_hit(14, 32'h870));
    finish_scenario(mode, 1'b0, name, 6000);
  endtask

  // Fine time. Hits of several samples leave as one packet per sample, and
  // a matched hit stamped with fine time has only its first sample tagged,
  // with q in bits 13:12, while its later samples and every untagged hit
  // stamped with fine time carry q in bits 11:10. The packets are built here
  // from the events and the layouts of the specification, with the CRC-8 of
  // the specification (polynomial 07 over the kind and packet bits 63:8).
  function automatic logic [7:0] packet_crc(logic [1:0] kind, logic [63:0] packet);
    logic [57:0] bits = {kind, packet[63:8]};
    logic [ 7:0] crc = 8'h00;
    for (int index = 57; index >= 0; index--) begin
      logic feedback = crc[7] ^ bits[index];
      crc = {crc[6:0], 1'b0} ^ (feedback ? 8'h07 : 8'h00);
    end
    return crc;
  endfunction

  function automatic logic [65:0] expected_packet(logic [EVENT_W-1:0] event_bits);
    logic [ 1:0] kind = event_bits[45:44];
    logic [63:0] packet = {5'd0, CHIP_ID, event_bits[43:0], 8'd0};
    if (event_bits[48] && kind == NBK_KIND_TAG) packet[13:12] = event_bits[47:46];
    if (event_bits[48] && kind == NBK_KIND_HIT) packet[11:8] = {event_bits[47:46], 2'b00};
    packet[7:0] = packet_crc(kind, packet);
    return {kind, packet};
  endfunction

  function automatic logic [63:0] fine_hit(int channel, logic [31:0] stamp, int sample,
                                           logic [7:0] code, bit fine, int q);
    logic [63:0] record = make_hit(channel, stamp);
    record[NBK_REC_CODE_HI:NBK_REC_CODE_LO]     = code;
    record[NBK_REC_SAMPLE_HI:NBK_REC_SAMPLE_LO] = 2'(sample);
    record[11:10]                               = fine ? 2'(q) : 2'd0;
    record[9]                                   = fine;
    return record;
  endfunction

  task automatic add_fine_hit(int channel, logic [31:0] stamp, logic [31:0] codes, int samples,
                              bit fine, int q);
    for (int sample = 0; sample < samples; sample ++)
      add_record(fine_hit(channel, stamp, sample, codes[8*sample+:8], fine, q));
  endtask

  task automatic check_packets(logic [1:0] mode, string scenario);
    int channel_five = 0;
    `NBK_CHECK_EQ(packets.size(), seen.size(), $sformatf("%s packets", scenario));
    foreach (seen[index]) begin
      if (index >= packets.size()) break;
      `NBK_CHECK_EQ(packets[index], expected_packet(seen[index]), $sformatf(
                    "%s packet %0d", scenario, index));
    end

    // The two packets of the example hit of the specification
    foreach (packets[index]) begin
      logic [1:0] kind = packets[index][65:64];
      if (kind == NBK_KIND_CTRL || packets[index][51:46] != 6'd5) continue;
      if (mode != NBK_READOUT_STREAM) begin
        `NBK_CHECK_EQ(packets[index],
                      channel_five == 0 ? {NBK_KIND_TAG, 64'h00314048D166A5F4} :
                      {NBK_KIND_HIT, 64'h00314048D14F18E8},
                      $sformatf("%s example packet %0d", scenario, channel_five));
      end
      channel_five++;
    end
    `NBK_CHECK_EQ(channel_five, 2, $sformatf("%s example packets", scenario));
  endtask

  // The example of the specification (chip 3, channel 5, stamp[23:0] 012345,
  // q = 2, codes 9A and 3C, trigger 13), a four-sample and a one-sample hit
  // with fine time and a two-sample hit without it in the same window, a
  // drop run whose count and span set bits 11:9 of its record, untagged hits
  // with and without fine time, and a four-sample hit with fine time that
  // matches two triggers
  task automatic scenario_fine(logic [1:0] mode, string name);
    logic [31:0] stamp = 32'h0A01_2345;
    start(stamp - 32'h300, mode);
    through_builder <= 1'b1;
    add_trigger(13, stamp + 10, 100);
    add_trigger(14, stamp + 800, 100);
    add_trigger(15, stamp + 830, 100);
    add_fine_hit(5, stamp, 32'h0000_3C9A, 2, 1'b1, 2);
    add_fine_hit(9, stamp + 3, 32'h4433_2211, 4, 1'b1, 3);
    add_fine_hit(12, stamp + 5, 32'h0000_6655, 2, 1'b0, 0);
    add_fine_hit(20, stamp + 7, 32'h0000_0077, 1, 1'b1, 0);
    add_fine_hit(33, stamp + 400, 32'h0000_9988, 2, 1'b1, 1);
    add_fine_hit(40, stamp + 402, 32'h0000_00AA, 1, 1'b0, 0);
    add_record(make_run(stamp + 410, 3, 1023, 1'b0));
    add_fine_hit(7, stamp + 810, 32'hDDCC_BBAA, 4, 1'b1, 1);
    finish_scenario(mode, 1'b0, name, 3500);
    check_packets(mode, name);
    through_builder <= 1'b0;
  endtask

  // Four hits inside the windows of two triggers whose IDs lie more than
  // eight apart, and an older trigger whose window lies after the hits but
  // is still live for them. The first case has IDs 40, 46 and 49, so slot 1
  // (ID 49) comes before slot 6 (ID 46) in ring order from slot 0. The second
  // has 120, 126 and 1, across the ID wrap, where 1 is the smallest number
  // but 126 the fewest steps from 120. Every age is within L.
  task automatic scenario_spread(logic [1:0] mode, int oldest_id, string name);
    logic [31:0] hit_time = 32'h0500_0000;
    start(hit_time - 32'h100, mode, 1000, 200, 200);
    add_trigger(oldest_id, hit_time + 300, 100);
    add_trigger((oldest_id + 6) % 128, hit_time + 100, 400);
    add_trigger((oldest_id + 9) % 128, hit_time + 150, 450);
    for (int index = 0; index < 4; index++)
      add_record(make_hit(16 + index, hit_time + 32'(10 * index / 3)));
    finish_scenario(mode, 1'b0, name, 4000);
    `NBK_CHECK_EQ(turned_hits, 4, $sformatf("%s hits where slot order is not ID order", name));
  endtask

  // More than eight triggers and no hits at all
  task automatic scenario_quiet();
    start(32'h0010_0000, NBK_READOUT_TRIGGERED);
    for (int index = 0; index < 12; index++)
      add_trigger(10 + index, 32'h0010_0400 + 300 * index, 100);
    finish_scenario(NBK_READOUT_TRIGGERED, 1'b0, "quiet", 12 * 300 + 4000);
  endtask

  // Output held while triggers arrive: no slot frees, later ones are busy
  task automatic scenario_held();
    logic [31:0] base = 32'h0200_0000;
    start(base, NBK_READOUT_TRIGGERED);
    m_evt_ready <= 1'b0;
    for (int index = 0; index < 4; index++) add_record(make_time_marker(base - 32'h100 + index));
    for (int index = 0; index < 12; index++)
      add_trigger(30 + index, base + 32'h400 + 300 * index, 100);
    add_record(make_hit(20, base + 32'h400 - 10));
    add_record(make_hit(21, base + 32'h400 + 300 + 5));
    add_record(make_hit(22, base + 32'h400 + 300 * 9 + 1));
    repeat (12 * 300 + 3000) @(posedge clk);
    `NBK_CHECK_EQ(seen.size(), 0, "held: nothing leaves while held");
    m_evt_ready <= 1'b1;
    finish_scenario(NBK_READOUT_TRIGGERED, 1'b1, "held", 3000);
  endtask

  // Event pulses, counted as the status counters would
  int pulses_accepted = 0;
  int pulses_late = 0;
  int pulses_busy = 0;
  int pulses_missed = 0;
  int pulses_stale = 0;

  always @(posedge clk) begin
    if (rst) begin
      pulses_accepted <= 0;
      pulses_late     <= 0;
      pulses_busy     <= 0;
      pulses_missed   <= 0;
      pulses_stale    <= 0;
    end else begin
      pulses_accepted <= pulses_accepted + int'(trig_accepted_event);
      pulses_late     <= pulses_late + int'(trig_late_event);
      pulses_busy     <= pulses_busy + int'(trig_busy_event);
      pulses_missed   <= pulses_missed + int'(trig_missed_event);
      pulses_stale    <= pulses_stale + int'(stale_event);
    end
  end

  // Summary flags as the specification states them: one flag per ID, written
  // by every new trigger from the ID after the last one taken up to its own,
  // and sent in ring order from the ID after the last one taken. Nothing may
  // leave while the output is held, so the final flags give the whole order.
  typedef enum int {
    FLAG_NONE,
    FLAG_LATE,
    FLAG_BUSY,
    FLAG_MISSED
  } flag_t;

  typedef struct {
    int    id;
    flag_t flag;
  } flagged_t;

  flagged_t expected_flagged [$];
  flagged_t arrival_flagged  [$];
  int       expected_accepted[$];
  int       expected_counts  [4];

  task automatic model_flags(logic [1:0] mode);
    flag_t flags        [128] = '{default: FLAG_NONE};
    int    slot_owner   [  8] = '{default: -1};
    int    last_id = -1;
    expected_flagged.delete();
    arrival_flagged.delete();
    expected_accepted.delete();
    expected_counts = '{default: 0};
    foreach (triggers[index]) begin
      int    id = triggers[index].id;
      int    step = (last_id < 0) ? 1 : (id - last_id + 128) % 128;
      flag_t own = FLAG_NONE;
      if (step < 1 || step > 63) continue;
      for (int gap = 1; gap < step; gap++) begin
        int missed = (last_id + gap) % 128;
        flags[missed] = (mode == NBK_READOUT_STREAM) ? FLAG_NONE : FLAG_MISSED;
        if (mode != NBK_READOUT_STREAM) begin
          arrival_flagged.push_back('{missed, FLAG_MISSED});
          expected_counts[FLAG_MISSED]++;
        end
      end
      last_id = id;
      if (mode != NBK_READOUT_STREAM) begin
        if (triggers[index].age > latency) own = FLAG_LATE;
        else if (slot_owner[id%8] >= 0) own = FLAG_BUSY;
        if (own == FLAG_NONE) begin
          slot_owner[id%8] = id;
          expected_accepted.push_back(id);
        end else begin
          arrival_flagged.push_back('{id, own});
        end
        expected_counts[own]++;
      end
      flags[id] = own;
    end
    for (int offset = 1; offset <= 128; offset++) begin
      int id = (last_id + offset) % 128;
      if (flags[id] != FLAG_NONE) expected_flagged.push_back('{id, flags[id]});
    end
  endtask

  // Flagged summaries must match the model one for one and in order;
  // accepted ones leave once each with nothing counted
  task automatic check_flagged(string scenario);
    flagged_t seen_flagged     [$];
    int       accepted_seen    [int];
    int       time_markers = 0;
    foreach (seen[index]) begin
      logic [EVENT_W-1:0] event_bits = seen[index];
      logic [51:0] packet = {event_bits[43:0], 8'd0};
      bit          is_summary = event_bits[45:44] == NBK_KIND_CTRL &&
          packet[NBK_PKT_SUB_HI:NBK_PKT_SUB_LO] == NBK_SUB_SUMMARY;
      int id = packet[NBK_SUM_ID_HI:NBK_SUM_ID_LO];
      logic [2:0] flag_bits = {packet[NBK_SUM_LATE], packet[NBK_SUM_BUSY], packet[NBK_SUM_MISSED]};
      if (!is_summary) begin
        `NBK_CHECK(
            event_bits[45:44] == NBK_KIND_CTRL &&
                   packet[NBK_PKT_SUB_HI:NBK_PKT_SUB_LO] == NBK_SUB_TIME_MARKER,
            $sformatf("%s event %0d is a time marker", scenario, index));
        time_markers++;
        continue;
      end
      `NBK_CHECK_EQ(packet[NBK_SUM_HITS_HI:NBK_SUM_DROPS_LO], '0, $sformatf(
                    "%s summary %0d counts", scenario, id));
      case (flag_bits)
        3'b000: begin
          `NBK_CHECK(!accepted_seen.exists(id), $sformatf(
                     "%s accepted summary %0d once", scenario, id));
          accepted_seen[id] = index;
        end
        3'b100:  seen_flagged.push_back('{id, FLAG_LATE});
        3'b010:  seen_flagged.push_back('{id, FLAG_BUSY});
        3'b001:  seen_flagged.push_back('{id, FLAG_MISSED});
        default: `NBK_ERROR($sformatf("%s summary %0d flags %b", scenario, id, flag_bits));
      endcase
    end

    `NBK_CHECK_EQ(time_markers, 4, $sformatf("%s time markers", scenario));
    `NBK_CHECK_EQ(accepted_seen.size(), expected_accepted.size(), $sformatf(
                  "%s accepted summaries", scenario));
    foreach (expected_accepted[index])
      `NBK_CHECK(accepted_seen.exists(expected_accepted[index]), $sformatf(
                 "%s accepted summary %0d left", scenario, expected_accepted[index]));
    `NBK_CHECK_EQ(seen_flagged.size(), expected_flagged.size(), $sformatf(
                  "%s flagged summaries", scenario));
    foreach (expected_flagged[index]) begin
      if (index >= seen_flagged.size()) break;
      `NBK_CHECK(seen_flagged[index] == expected_flagged[index], $sformatf(
                 "%s flagged summary %0d is ID %0d kind %s, expected ID %0d kind %s",
                 scenario,
                 index,
                 seen_flagged[index].id,
                 seen_flagged[index].flag.name(),
                 expected_flagged[index].id,
                 expected_flagged[index].flag.name()
                 ));
    end

    `NBK_CHECK_EQ(pulses_accepted, expected_accepted.size(), $sformatf(
                  "%s accepted pulses", scenario));
    `NBK_CHECK_EQ(pulses_late, expected_counts[FLAG_LATE], $sformatf("%s late pulses", scenario));
    `NBK_CHECK_EQ(pulses_busy, expected_counts[FLAG_BUSY], $sformatf("%s busy pulses", scenario));
    `NBK_CHECK_EQ(pulses_missed, expected_counts[FLAG_MISSED], $sformatf(
                  "%s missed pulses", scenario));
  endtask

  // Four time markers fill the output queue before the first trigger, so no
  // summary can leave until the output is released
  task automatic hold_and_release(logic [31:0] base, int last_fire, string scenario);
    m_evt_ready <= 1'b0;
    while (int'(now - base) < last_fire + retire_ticks() + 2000) @(posedge clk);
    `NBK_CHECK_EQ(seen.size(), 0, $sformatf("%s nothing leaves while held", scenario));
    m_evt_ready <= 1'b1;
    repeat (2000) @(posedge clk);
    model_flags(NBK_READOUT_TRIGGERED);
    check_flagged(scenario);
    $display("%s: %0d flagged summaries, %0d accepted, %0d events out", scenario,
             expected_flagged.size(), expected_accepted.size(), seen.size());
  endtask

  // Triggers fire 100 cycles apart from base + 400h, aged 100 or L + 1
  task automatic add_fired(logic [31:0] base, int index, int id, bit late);
    int age = late ? latency + 1 : 100;
    add_trigger(id, base + 32'h400 + 32'(100 * index) - 32'(age), age);
  endtask

  // 33 late or busy triggers and 87 missed IDs while held, one jump of 63
  // across the ID wrap among them, then released
  task automatic scenario_flood();
    logic [31:0] base = 32'h0300_0000;
    int          fired = 0;
    start(base, NBK_READOUT_TRIGGERED);
    m_evt_ready <= 1'b0;
    for (int index = 0; index < 4; index++) add_record(make_time_marker(base - 32'h100 + index));
    for (int id = 100; id < 108; id++) add_fired(base, fired++, id, 1'b0);
    add_fired(base, fired++, 108, 1'b0);
    add_fired(base, fired++, 109, 1'b1);
    add_fired(base, fired++, 44, 1'b0);
    add_fired(base, fired++, 45, 1'b1);
    add_fired(base, fired++, 109, 1'b0);
    add_fired(base, fired++, 47, 1'b0);
    for (int id = 48; id < 76; id++) add_fired(base, fired++, id, id % 3 == 0);
    add_fired(base, fired++, 100, 1'b0);
    hold_and_release(base, 100 * fired, "flood");
    `NBK_CHECK(expected_counts[FLAG_LATE] + expected_counts[FLAG_BUSY] > 16,
               "flood: more than 16 late or busy summaries");
    `NBK_CHECK(expected_flagged == arrival_flagged, "flood: ring order is the order of arrival");
  endtask

  // IDs come round while summaries wait: each ID keeps its newest summary, an
  // accepted trigger clears its ID, and the order follows the last ID taken
  task automatic scenario_round();
    logic [31:0] base = 32'h0400_0000;
    int          fired = 0;
    start(base, NBK_READOUT_TRIGGERED);
    m_evt_ready <= 1'b0;
    for (int index = 0; index < 4; index++) add_record(make_time_marker(base - 32'h100 + index));
    add_fired(base, fired++, 100, 1'b0);
    add_fired(base, fired++, 101, 1'b0);
    add_fired(base, fired++, 108, 1'b0);
    add_fired(base, fired++, 109, 1'b1);
    add_fired(base, fired++, 44, 1'b0);
    add_fired(base, fired++, 107, 1'b0);
    add_fired(base, fired++, 110, 1'b1);
    hold_and_release(base, 100 * fired, "round");
    `NBK_CHECK(expected_flagged.size() < arrival_flagged.size(), "round: summaries replaced");
  endtask

  // Sync tests. Records, loads and triggers are planned by cycle in the
  // order they happen, so a stamp is the tile time of its cycle under the
  // loads planned so far. A trigger never has a load between its moment and
  // its arrival.
  localparam int STORED = -2;
  localparam int PLACE_LAST = -1;

  int trigger_moments    [$];
  int sync_sequence = 0;
  int expected_stale = 0;

  function automatic logic [31:0] time_at(int at);
    logic [31:0] value = now_start + 32'(at);
    foreach (syncs[index]) if (syncs[index].load_cycle <= at) value += syncs[index].delta;
    return value;
  endfunction

  function automatic logic [1:0] epoch_at(int at);
    int loads = 0;
    foreach (syncs[index]) if (syncs[index].load_cycle <= at) loads++;
    return 2'(loads);
  endfunction

  task automatic plan_record(logic [63:0] data, int at);
    record_t entry;
    entry.data                                    = data;
    entry.data[NBK_REC_EPOCH_HI:NBK_REC_EPOCH_LO] = epoch_at(at);
    entry.release_time                            = '0;
    entry.made_cycle                              = at;
    entry.release_cycle                           = at + HORIZON + 1;
    entry.lost                                    = '0;
    entry.lost_delta                              = '0;
    records.push_back(entry);
  endtask

  task automatic plan_hit(int channel, int at);
    plan_record(make_hit(channel, time_at(at)), at);
  endtask

  task automatic plan_trigger(int id, int moment);
    add_trigger(id, time_at(moment), 100);
    trigger_moments.push_back(moment);
  endtask

  // A sync whose marker is stored, or dropped and counted with the record at
  // place (the last one planned, or an earlier one)
  task automatic plan_sync(int at, logic [31:0] delta, int place = STORED);
    logic [63:0] marker = '0;
    syncs.push_back('{at, delta});
    sync_sequence++;
    if (place == STORED) begin
      marker[NBK_REC_KIND_HI:NBK_REC_KIND_LO]   = NBK_REC_SYNC_MARKER;
      marker[NBK_REC_STAMP_HI:NBK_REC_STAMP_LO] = delta;
      marker[NBK_REC_SEQ_HI:NBK_REC_SEQ_LO]     = 7'(sync_sequence);
      plan_record(marker, at);
    end else begin
      int index = (place == PLACE_LAST) ? records.size() - 1 : place;
      records[index].lost++;
      records[index].lost_delta += delta;
    end
  endtask

  // Expected events. A hit matches by cycles, because a stamp moved into
  // any later time base keeps its distance to every trigger moment. The
  // epoch of the passed sync markers counts dropped ones at their place,
  // and a hit or run of another epoch is stale.
  task automatic model_planned(logic [1:0] mode);
    logic [1:0] passed = 2'd0;
    outcomes.delete();
    expected_records.delete();
    expected_stale = 0;
    foreach (triggers[which]) begin
      outcome_t outcome = '{
          id: triggers[which].id,
          time_value: triggers[which].time_value,
          accepted: 1'b1,
          default: '0
      };
      outcomes.push_back(outcome);
    end
    foreach (records[index]) begin
      logic [63:0] record = records[index].data;
      if (kind_of(index) == NBK_REC_SYNC_MARKER) begin
        logic [51:0] packet = '0;
        packet[NBK_SMK_DELTA_HI:NBK_SMK_DELTA_LO] = record[NBK_REC_STAMP_HI:NBK_REC_STAMP_LO];
        packet[NBK_SMK_SEQ_HI:NBK_SMK_SEQ_LO]     = record[NBK_REC_SEQ_HI:NBK_REC_SEQ_LO];
        packet[NBK_SMK_EPOCH_HI:NBK_SMK_EPOCH_LO] = epoch_of(index);
        expected_records.push_back(ctrl_event(NBK_SUB_SYNC_MARKER, packet[48:8]));
        passed = epoch_of(index);
      end else if (kind_of(index) == NBK_REC_HIT) begin
        int pick = -1;
        if (epoch_of(index) != passed) begin
          expected_stale++;
        end else begin
          foreach (trigger_moments[which]) begin
            int moment = trigger_moments[which];
            int made = records[index].made_cycle;
            if (made >= moment - pre && made <= moment + post) begin
              if (pick >= 0) `NBK_ERROR($sformatf("hit %0d planned in two windows", index));
              pick = which;
            end
          end
        end
        if (pick >= 0) begin
          outcomes[pick].hits++;
          expected_records.push_back(hit_event(record, 1'b1, 1'b0, outcomes[pick].id[2:0]));
        end else if (mode != NBK_READOUT_TRIGGERED) begin
          expected_records.push_back(hit_event(record, 1'b0, 1'b0, 3'd0));
        end
      end else begin
        `NBK_ERROR($sformatf("record %0d of a kind the sync tests do not plan", index));
      end
      passed += records[index].lost[1:0];
    end
  endtask

  task automatic finish_planned(logic [1:0] mode, string scenario, int cycles);
    repeat (cycles) @(posedge clk);
    model_planned(mode);
    check_outputs(mode, scenario);
    `NBK_CHECK_EQ(read_index, records.size(), $sformatf("%s records read", scenario));
    `NBK_CHECK_EQ(pulses_accepted, triggers.size(), $sformatf("%s accepted pulses", scenario));
    `NBK_CHECK_EQ(pulses_stale, expected_stale, $sformatf("%s stale pulses", scenario));
    $display("%s: %0d events out, %0d triggers, %0d syncs, %0d stale", scenario, seen.size(),
             triggers.size(), syncs.size(), expected_stale);
  endtask

  // A burst of 64 hits in one window is read out at one event per 50
  // cycles, and six syncs load while most of it waits unread behind the
  // held output. Every epoch after a load has four hits and a trigger of
  // its own. Every hit must leave tagged with the trigger of its window.
  localparam int SYNC_FIRST = 1600;
  localparam int SYNC_SPACING = 300;

  function automatic logic [31:0] jump(int index);
    logic [31:0] jumps[6] = '{
        32'h0001_0000,
        32'hFFFF_F000,
        32'h0000_0800,
        32'h7000_0000,
        32'h0000_0003,
        32'hFFFF_0000
    };
    return jumps[index];
  endfunction

  task automatic plan_burst(int first_id, int hits);
    plan_trigger(first_id, 1000 + 64);
    for (int index = 0; index < hits; index++) plan_hit(index % 64, 1000 + 4 * index);
  endtask

  task automatic plan_epoch_hits(int at);
    for (int index = 0; index < 4; index++) plan_hit(5 * index + 1, at + 50 + 3 * index);
  endtask

  task automatic scenario_sync_held(logic [1:0] mode, string name);
    start(32'h0600_0000, mode, DEFAULT_LATENCY, DEFAULT_PRE, 200);
    ready_period = 50;
    plan_burst(20, 64);
    for (int index = 0; index < 6; index++) begin
      int at = SYNC_FIRST + SYNC_SPACING * index;
      plan_sync(at, jump(index));
      plan_epoch_hits(at);
      plan_trigger(21 + index, at + 60);
    end
    finish_planned(mode, name, 12000);
    `NBK_CHECK_EQ(expected_stale, 0, $sformatf("%s plan without stale hits", name));
  endtask

  // Sync markers dropped by the hit buffer. The second and third loads are
  // both counted with the last hit of epoch 1 (the sum of two jumps), the
  // fifth with the stored marker of the empty epoch 4, and the sixth at that
  // same place ahead of where it stood, so the hits of epoch 5 are stale.
  task automatic scenario_lost_sum(logic [1:0] mode, string name);
    int place;
    start(32'hFFFF_F000, mode, DEFAULT_LATENCY, DEFAULT_PRE, 200);
    ready_period = 20;
    plan_burst(20, 16);
    plan_sync(SYNC_FIRST, jump(0));
    plan_epoch_hits(SYNC_FIRST);
    plan_trigger(21, SYNC_FIRST + 60);
    plan_sync(SYNC_FIRST + SYNC_SPACING, jump(1), PLACE_LAST);
    plan_sync(SYNC_FIRST + 2 * SYNC_SPACING, jump(2), PLACE_LAST);
    plan_epoch_hits(SYNC_FIRST + 2 * SYNC_SPACING);
    plan_trigger(22, SYNC_FIRST + 2 * SYNC_SPACING + 60);
    plan_sync(SYNC_FIRST + 3 * SYNC_SPACING, jump(3));
    place = records.size() - 1;
    plan_sync(SYNC_FIRST + 4 * SYNC_SPACING, jump(4), place);
    plan_epoch_hits(SYNC_FIRST + 4 * SYNC_SPACING);
    plan_trigger(23, SYNC_FIRST + 4 * SYNC_SPACING + 60);
    plan_sync(SYNC_FIRST + 5 * SYNC_SPACING, jump(5), place);
    plan_epoch_hits(SYNC_FIRST + 5 * SYNC_SPACING);
    plan_trigger(24, SYNC_FIRST + 5 * SYNC_SPACING + 60);
    finish_planned(mode, name, 8000);
    `NBK_CHECK_EQ(records[place].lost, 4'd2, $sformatf("%s markers at the moved place", name));
    `NBK_CHECK_EQ(expected_stale, 4, $sformatf("%s stale hits planned", name));
  endtask

  // The output is held from reset, so nine sync markers fill the matcher
  // and a hit waits unread behind them while four more syncs load. No
  // record with a time has left stage 1 yet.
  task automatic scenario_startup_held(logic [1:0] mode, string name);
    start(32'h0800_0000, mode, DEFAULT_LATENCY, DEFAULT_PRE, 200);
    m_evt_ready <= 1'b0;
    for (int index = 0; index < 9; index++) plan_sync(SYNC_SPACING * (index + 1), 32'h0000_0100);
    plan_hit(7, SYNC_SPACING * 9 + 60);
    plan_trigger(20, SYNC_SPACING * 9 + 70);
    for (int index = 0; index < 4; index++) plan_sync(SYNC_SPACING * (index + 10), 32'hFFFF_C000);
    repeat (7000) @(posedge clk);
    `NBK_CHECK_EQ(seen.size(), 0, $sformatf("%s nothing leaves while held", name));
    m_evt_ready <= 1'b1;
    finish_planned(mode, name, 2000);
  endtask

  initial begin
    string test_name;
    void'($urandom(nbk_tb_pkg::tb_seed()));
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    case (test_name)
      "smoke": begin
        scenario_wrap(NBK_READOUT_TRIGGERED, "wrap triggered");
        scenario_wrap(NBK_READOUT_COMBINED, "wrap combined");
        scenario_wrap(NBK_READOUT_STREAM, "wrap streaming");
        scenario_quiet();
        scenario_held();
      end
      "flood":        scenario_flood();
      "spread": begin
        scenario_spread(NBK_READOUT_TRIGGERED, 40, "spread triggered");
        scenario_spread(NBK_READOUT_COMBINED, 40, "spread combined");
        scenario_spread(NBK_READOUT_TRIGGERED, 120, "spread across the ID wrap");
        scenario_spread(NBK_READOUT_COMBINED, 120, "spread across the ID wrap combined");
      end
      "round":        scenario_round();
      "sync_held": begin
        scenario_sync_held(NBK_READOUT_TRIGGERED, "sync held triggered");
        scenario_sync_held(NBK_READOUT_COMBINED, "sync held combined");
      end
      "startup_held": scenario_startup_held(NBK_READOUT_TRIGGERED, "startup held");
      "lost_sum": begin
        scenario_lost_sum(NBK_READOUT_TRIGGERED, "lost sum triggered");
        scenario_lost_sum(NBK_READOUT_COMBINED, "lost sum combined");
      end
      "fine": begin
        scenario_fine(NBK_READOUT_TRIGGERED, "fine triggered");
        scenario_fine(NBK_READOUT_COMBINED, "fine combined");
        scenario_fine(NBK_READOUT_STREAM, "fine streaming");
      end
      default:        `NBK_ERROR({"unknown test ", test_name});
    endcase
    `NBK_FINISH;
  end

endmodule
