// Directed tests of nbk_hit_buffer: traffic, overflow and the places of dropped sync markers
module nbk_buffer_design_tb;

  `include "nbk_tb.svh"
  `include "nbk_defs.vh"

  localparam int RANDOM_RECORDS = 3000;
  localparam int FLOOD_HITS = 2100;
  localparam int OVERLOAD_RECORDS = 100000;
  localparam int PLACES = 4;
  localparam time CYCLE = 10;
  localparam int RUN_SPAN_W = NBK_REC_BUFFER_RUN - NBK_REC_SPAN_LO;
  localparam logic [31:0] SPAN_MAX = (32'd1 << RUN_SPAN_W) - 1;
  localparam int unsigned COUNT_MAX = (1 << NBK_RUN_COUNT_W) - 1;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #(CYCLE / 2) clk = ~clk;

  nbk_tb_watchdog #(.DEFAULT_CYCLES(200000)) u_watchdog (.clk(clk));

  logic                 s_rec_valid = 1'b0;
  logic [NBK_REC_W-1:0] s_rec_data = '0;
  logic [         10:0] run_room = 11'd16;
  logic                 m_rec_valid;
  logic                 m_rec_ready = 1'b0;
  logic [NBK_REC_W-1:0] m_rec_data;
  logic [          3:0] m_rec_lost;
  logic [         31:0] m_rec_lost_delta;
  logic                 oldest_valid;
  logic                 buf_drop_event;
  logic                 run_saturated_event;
  logic [         11:0] level;

  nbk_hit_buffer u_dut (
      .clk                (clk),
      .rst                (rst),
      .s_rec_valid        (s_rec_valid),
      .s_rec_data         (s_rec_data),
      .run_room           (run_room),
      .m_rec_valid        (m_rec_valid),
      .m_rec_ready        (m_rec_ready),
      .m_rec_data         (m_rec_data),
      .m_rec_lost         (m_rec_lost),
      .m_rec_lost_delta   (m_rec_lost_delta),
      .oldest_valid       (oldest_valid),
      .buf_drop_event     (buf_drop_event),
      .run_saturated_event(run_saturated_event),
      .level              (level)
  );

  // Records
  function automatic logic [63:0] make_hit(int channel, logic [31:0] stamp, int sample,
                                           logic [1:0] epoch);
    logic [63:0] record = '0;
    record[NBK_REC_KIND_HI:NBK_REC_KIND_LO]       = NBK_REC_HIT;
    record[NBK_REC_EPOCH_HI:NBK_REC_EPOCH_LO]     = epoch;
    record[NBK_REC_STAMP_HI:NBK_REC_STAMP_LO]     = stamp;
    record[NBK_REC_CHANNEL_HI:NBK_REC_CHANNEL_LO] = channel[5:0];
    record[NBK_REC_CODE_HI:NBK_REC_CODE_LO]       = 8'($urandom);
    record[NBK_REC_SAMPLE_HI:NBK_REC_SAMPLE_LO]   = sample[1:0];
    return record;
  endfunction

  function automatic logic [63:0] make_marker(logic [1:0] kind, logic [31:0] stamp,
                                              logic [1:0] epoch);
    logic [63:0] record = '0;
    record[NBK_REC_KIND_HI:NBK_REC_KIND_LO]   = kind;
    record[NBK_REC_EPOCH_HI:NBK_REC_EPOCH_LO] = epoch;
    record[NBK_REC_STAMP_HI:NBK_REC_STAMP_LO] = stamp;
    return record;
  endfunction

  function automatic logic [1:0] kind_of(logic [63:0] record);
    return record[NBK_REC_KIND_HI:NBK_REC_KIND_LO];
  endfunction

  function automatic logic [31:0] stamp_of(logic [63:0] record);
    return record[NBK_REC_STAMP_HI:NBK_REC_STAMP_LO];
  endfunction

  function automatic bit is_marker(logic [63:0] record);
    return kind_of(record) == NBK_REC_TIME_MARKER || kind_of(record) == NBK_REC_SYNC_MARKER;
  endfunction

  function automatic bit is_sync(logic [63:0] record);
    return kind_of(record) == NBK_REC_SYNC_MARKER;
  endfunction

  function automatic bit is_unit(logic [63:0] record);
    return kind_of(record) == NBK_REC_RUN ||
        (kind_of(record) == NBK_REC_HIT && record[NBK_REC_SAMPLE_HI:NBK_REC_SAMPLE_LO] == 0);
  endfunction

  // Everything sent, in order, the driver's queue (one record a cycle) and
  // the start of the cycle in which each record sits in the input register
  logic [63:0] sent      [$];
  logic [63:0] to_drive  [$];
  time         decided_at[$];

  always @(posedge clk) begin
    if (to_drive.size() != 0) begin
      s_rec_valid <= 1'b1;
      s_rec_data  <= to_drive.pop_front();
      decided_at.push_back($time + CYCLE);
    end else begin
      s_rec_valid <= 1'b0;
    end
  end

  task automatic send(logic [63:0] record);
    sent.push_back(record);
    to_drive.push_back(record);
    @(posedge clk);
  endtask

  // Output capture
  typedef struct {
    logic [63:0] data;
    logic [3:0]  lost;
    logic [31:0] delta;
    time         at;
  } delivered_t;

  delivered_t  received             [$];
  int unsigned drop_events = 0;
  int unsigned saturated_events = 0;

  always @(posedge clk) begin
    if (!rst && buf_drop_event) drop_events++;
    if (!rst && run_saturated_event) saturated_events++;
    if (!rst && m_rec_valid && m_rec_ready) begin
      received.push_back('{m_rec_data, m_rec_lost, m_rec_lost_delta, $time - CYCLE});
    end
  end

  // Record by record trace of the scoreboard with +trace
  bit                 debug_trace = $test$plusargs("trace");

  // Scoreboard. A buffer run stands for the hits it replaced, with first
  // stamp, span and count by the hit buffer rules. Any other record is the
  // next one sent once the records dropped before it are passed over: markers
  // that found no entry, and the hits of a run that a marker discarded.
  // A dropped sync marker belongs to the run that was pending when it was
  // dropped, or else to the last record delivered before it, which is also
  // where a discarded run hands its markers.
  int unsigned        next_in = 0;
  int unsigned        next_out = 0;
  int unsigned        run_records = 0;
  int unsigned        run_hits = 0;
  int unsigned        markers_skipped = 0;
  int unsigned        discards = 0;
  int unsigned        discarded_hits = 0;
  int unsigned        saturations_expected = 0;
  int unsigned        crossed_runs = 0;
  int unsigned        delivered_hits_before_run = 0;
  bit                 seen_run = 1'b0;

  // Dropped sync markers of the current phase with the output they belong to
  int                 drop_place                            [$];
  logic        [31:0] drop_delta                            [$];
  time                drop_at                               [$];

  function automatic void note_sync_drop(int place);
    drop_place.push_back(place);
    drop_delta.push_back(stamp_of(sent[next_in]));
    drop_at.push_back(decided_at[next_in]);
  endfunction

  function automatic void check_run(int index, logic [63:0] record);
    int unsigned        count = 32'(record[NBK_REC_COUNT_HI:NBK_REC_COUNT_LO]);
    int unsigned        covered = 0;
    bit                 crossed = 1'b0;
    bit                 joined_after = 1'b0;
    logic        [31:0] first = 'x;
    logic        [31:0] last = 'x;
    logic        [31:0] span;

    run_records++;
    seen_run = 1'b1;
    while (covered < count && next_in < sent.size()) begin
      logic [63:0] skipped = sent[next_in];
      if (debug_trace) $display("  run %0d takes sent %0d %h", index, next_in, skipped);
      if (is_marker(skipped)) begin
        markers_skipped++;
        if (is_sync(skipped)) begin
          note_sync_drop(covered == 0 ? index - 1 : index);
          if (covered != 0) crossed = 1'b1;
        end
      end else begin
        if (is_unit(skipped)) begin
          covered++;
          if (covered == 1) first = stamp_of(skipped);
          if (crossed) joined_after = 1'b1;
        end
        last = stamp_of(skipped);
      end
      next_in++;
    end

    // Later samples of the last dropped hit go with it
    while (next_in < sent.size() && kind_of(
        sent[next_in]
    ) == NBK_REC_HIT && !is_unit(
        sent[next_in]
    )) begin
      next_in++;
    end

    span = (joined_after || (last - first) > SPAN_MAX) ? SPAN_MAX : last - first;
    if (joined_after || (last - first) > SPAN_MAX) saturations_expected++;
    if (joined_after) crossed_runs++;
    `NBK_CHECK(count < COUNT_MAX, $sformatf(
               "run at output %0d saturated its count, which this bench does not follow", index));
    `NBK_CHECK_EQ(covered, count, $sformatf("hits covered by the buffer run at output %0d", index));
    `NBK_CHECK_EQ(stamp_of(record), first, $sformatf("first stamp of the run at output %0d", index
                  ));
    `NBK_CHECK_EQ(32'(record[NBK_REC_SPAN_LO+:RUN_SPAN_W]), span, $sformatf(
                  "span of the run at output %0d", index));
    if (debug_trace) begin
      $display("run at output %0d: count %0d, first %h span %0h, ends before sent %0d", index,
               count, stamp_of(record), record[NBK_REC_SPAN_LO+:RUN_SPAN_W], next_in);
    end
    run_hits += count;
  endfunction

  function automatic void check_record(int index, logic [63:0] record);
    int unsigned        covered = 0;
    bit                 crossed = 1'b0;
    bit                 joined_after = 1'b0;
    logic        [31:0] first = 'x;
    logic        [31:0] last = 'x;

    if (debug_trace) $display("output %0d %h from sent %0d", index, record, next_in);
    while (next_in < sent.size() && sent[next_in] !== record) begin
      logic [63:0] skipped = sent[next_in];
      if (debug_trace) $display("  skipped sent %0d %h", next_in, skipped);
      if (is_marker(skipped)) begin
        markers_skipped++;
        if (is_sync(skipped)) begin
          note_sync_drop(index - 1);
          if (covered != 0) crossed = 1'b1;
        end
      end else begin
        if (is_unit(skipped)) begin
          covered++;
          if (covered == 1) first = stamp_of(skipped);
          if (crossed) joined_after = 1'b1;
        end
        last = stamp_of(skipped);
      end
      next_in++;
    end

    if (next_in >= sent.size()) begin
      `NBK_ERROR($sformatf("output %0d delivered but never sent", index));
      return;
    end

    // Hits passed over are a run that this marker discarded
    if (covered != 0) begin
      `NBK_CHECK(is_marker(record), $sformatf("hits lost before output %0d, not a marker", index));
      discards++;
      discarded_hits += covered;
      saturations_expected++;
      if (joined_after || (last - first) > SPAN_MAX) saturations_expected++;
      if (joined_after) crossed_runs++;
    end
    if (!seen_run && kind_of(record) == NBK_REC_HIT) delivered_hits_before_run++;
    next_in++;
  endfunction

  int unsigned places_seen = 0;
  int unsigned places_bumped = 0;
  int unsigned place_most = 0;

  task automatic check_phase(string name, bit output_held = 1'b1);
    int                 first_out = next_out;
    int                 place_index          [$];
    int unsigned        place_count          [$];
    logic        [31:0] place_sum            [$];

    drop_place.delete();
    drop_delta.delete();
    drop_at.delete();
    for (int index = next_out; index < received.size(); index++) begin
      if (kind_of(
              received[index].data
          ) == NBK_REC_RUN && received[index].data[NBK_REC_BUFFER_RUN]) begin
        check_run(index, received[index].data);
      end else begin
        check_record(index, received[index].data);
      end
    end
    next_out = received.size();

    // Markers dropped after the last record of the phase
    while (next_in < sent.size() && is_marker(
        sent[next_in]
    )) begin
      markers_skipped++;
      if (is_sync(sent[next_in])) note_sync_drop(received.size() - 1);
      next_in++;
    end

    foreach (drop_place[drop]) begin
      `NBK_CHECK(drop_place[drop] >= first_out, $sformatf(
                 "%s: sync marker dropped before any output", name));
    end
    if (output_held) begin
      places_held(place_index, place_count, place_sum);
    end else begin
      places_decoded(name, first_out, place_index, place_count, place_sum);
    end
    check_places(name, first_out, place_index, place_count, place_sum);

    `NBK_CHECK_EQ(next_in, sent.size(), $sformatf("%s: every record sent accounted for", name));
    `NBK_CHECK_EQ(drop_events, run_hits + discarded_hits + markers_skipped, $sformatf(
                  "%s: BUFFER_DROP events", name));
    `NBK_CHECK_EQ(saturated_events, saturations_expected, $sformatf(
                  "%s: RUN_SATURATED events", name));
    `NBK_CHECK_EQ(level, 12'd0, $sformatf("%s: level after draining", name));
  endtask

  function automatic void add_to_newest(ref int unsigned place_count[$],
                                        ref logic [31:0] place_sum[$], input int drop);
    place_count[$] = place_count[$] + 1;
    place_sum[$]   = place_sum[$] + drop_delta[drop];
  endfunction

  function automatic void add_place(ref int place_index[$], ref int unsigned place_count[$],
                                    ref logic [31:0] place_sum[$], input int drop);
    place_index.push_back(drop_place[drop]);
    place_count.push_back(1);
    place_sum.push_back(drop_delta[drop]);
    places_seen++;
  endfunction

  // Output held through every drop: no place is read before the phase
  // drains, so every place made is still kept
  function automatic void places_held(ref int place_index[$], ref int unsigned place_count[$],
                                      ref logic [31:0] place_sum[$]);
    foreach (drop_place[drop]) begin
      if (place_index.size() != 0 && place_index[$] == drop_place[drop]) begin
        add_to_newest(place_count, place_sum, drop);
      end else if (place_index.size() == PLACES) begin
        add_to_newest(place_count, place_sum, drop);
        places_bumped++;
      end else begin
        add_place(place_index, place_count, place_sum, drop);
      end
    end
  endfunction

  // With the output moving, whether four places were still kept at a drop
  // depends on read timing that we bound but do not model. The sync markers
  // that share one place in stream order are counted at the newest place
  // while four are kept, and at their own place from the first one that
  // finds a free slot. A place that delivers nothing therefore had all its
  // markers moved, and the sum at any other place is the tail of its own
  // markers, every marker moved there from the places that delivered
  // nothing after it, and the head of the next place that delivered. With
  // random Δs that sum gives the split of the next place. Each side of a
  // split is then checked against the delivery times: a place whose record
  // left more than two cycles after the drop may still be kept, and one
  // whose record three outputs earlier left after the drop is certainly
  // kept.
  function automatic int places_kept(int place_index[$], time dropped, bit certain);
    int kept = 0;
    foreach (place_index[slot]) begin
      int index = place_index[slot];
      if (certain) begin
        if (index - 3 >= 0 && received[index-3].at > dropped) kept++;
      end else begin
        if (received[index].at > dropped + 2 * CYCLE) kept++;
      end
    end
    return kept;
  endfunction

  task automatic places_decoded(string name, int first_out, ref int place_index[$],
                                ref int unsigned place_count[$], ref logic [31:0] place_sum[$]);
    int                 group_first        [$];
    int                 group_last         [$];
    bit                 group_placed       [$];
    int                 group_split        [$];
    int                 previous = -1;
    logic        [31:0] residual_sum = 0;
    int unsigned        residual_count = 0;

    // Groups of sync markers with one place, in stream order
    foreach (drop_place[drop]) begin
      if (drop == 0 || drop_place[drop] != drop_place[drop-1]) begin
        int place = drop_place[drop];
        group_first.push_back(drop);
        group_last.push_back(drop);
        group_placed.push_back(received[place].lost != 0 || received[place].delta != 0);
        group_split.push_back(-1);
      end else begin
        group_last[$] = drop;
      end
    end

    // Splits, from each delivering place to the next
    foreach (group_first[group]) begin
      if (!group_placed[group]) begin
        group_split[group] = group_last[group] + 1;
        for (int drop = group_first[group]; drop <= group_last[group]; drop++) begin
          residual_sum -= drop_delta[drop];
          residual_count -= 1;
        end
        continue;
      end
      if (previous < 0) begin
        group_split[group] = group_first[group];
      end else begin
        logic [31:0] head_sum = 0;
        for (int drop = group_first[group]; drop <= group_last[group] + 1; drop++) begin
          if (group_split[group] < 0 && head_sum == residual_sum &&
              4'(drop - group_first[group]) == 4'(residual_count)) begin
            group_split[group] = drop;
          end
          if (drop <= group_last[group]) head_sum += drop_delta[drop];
        end
        `NBK_CHECK(group_split[group] >= 0 && group_split[group] <= group_last[group], $sformatf(
                   "%s: sum at output %0d matches no split of the markers after it",
                   name,
                   drop_place[group_first[previous]]
                   ));
        if (group_split[group] < 0) group_split[group] = group_first[group];
      end
      residual_sum   = received[drop_place[group_first[group]]].delta;
      residual_count = 32'(received[drop_place[group_first[group]]].lost);
      for (int drop = group_split[group]; drop <= group_last[group]; drop++) begin
        residual_sum -= drop_delta[drop];
        residual_count -= 1;
      end
      previous = group;
    end
    if (previous >= 0) begin
      `NBK_CHECK(residual_sum == 0 && 4'(residual_count) == 0, $sformatf(
                 "%s: sum at output %0d holds markers that were never dropped",
                 name,
                 drop_place[group_first[previous]]
                 ));
    end

    // Counted where the splits say, each side checked against the timing
    foreach (group_first[group]) begin
      int place = drop_place[group_first[group]];
      if (debug_trace) begin
        $display("output %0d: markers %0d to %0d, own from %0d, lost %0d, sum %h, left at %0t",
                 place, group_first[group], group_last[group], group_split[group],
                 received[place].lost, received[place].delta, received[place].at);
      end
      for (int drop = group_first[group]; drop <= group_last[group]; drop++) begin
        if (drop < group_split[group]) begin
          `NBK_CHECK(place_index.size() != 0, $sformatf(
                     "%s: sync marker of output %0d counted nowhere", name, place));
          `NBK_CHECK(
              places_kept(place_index, drop_at[drop], 1'b0) >= PLACES, $sformatf(
              "%s: sync marker of output %0d moved with fewer than four places kept", name, place));
          if (place_index.size() != 0) add_to_newest(place_count, place_sum, drop);
          places_bumped++;
        end else if (drop == group_split[group]) begin
          `NBK_CHECK(places_kept(place_index, drop_at[drop], 1'b1) < PLACES, $sformatf(
                     "%s: fifth place kept at output %0d", name, place));
          add_place(place_index, place_count, place_sum, drop);
        end else begin
          add_to_newest(place_count, place_sum, drop);
        end
      end
    end
  endtask

  task automatic check_places(string name, int first_out, int place_index[$],
                              int unsigned place_count[$], logic [31:0] place_sum[$]);
    int unsigned        expected_lost [int];
    logic        [31:0] expected_delta[int];

    foreach (place_index[slot]) begin
      expected_lost[place_index[slot]]  = place_count[slot];
      expected_delta[place_index[slot]] = place_sum[slot];
      if (place_count[slot] > place_most) place_most = place_count[slot];
      if (place_index.size() <= 16) begin
        $display("%s: place at output %0d, %0d sync markers, sum 'h%08h", name, place_index[slot],
                 place_count[slot], place_sum[slot]);
      end
    end
    $display("%s: %0d sync markers dropped, %0d places, %0d counted at the newest place", name,
             drop_place.size(), place_index.size(), places_bumped);

    for (int index = first_out; index < received.size(); index++) begin
      logic [ 3:0] lost = 0;
      logic [31:0] delta = 0;
      if (expected_lost.exists(index)) begin
        lost  = 4'(expected_lost[index]);
        delta = expected_delta[index];
      end
      `NBK_CHECK_EQ(received[index].lost, lost, $sformatf(
                    "%s: m_rec_lost of output %0d", name, index));
      `NBK_CHECK_EQ(received[index].delta, delta, $sformatf(
                    "%s: m_rec_lost_delta of output %0d", name, index));
    end
  endtask

  // Stimulus
  int unsigned        seed;
  logic        [31:0] stamp_now = 32'h0000_1000;
  logic        [ 1:0] epoch_now = 2'd0;

  task automatic send_hit_group(int samples, int channel);
    for (int sample = 0; sample < samples; sample ++) begin
      send(make_hit(channel, stamp_now, sample, epoch_now));
    end
    stamp_now += 1 + ($urandom % 3);
  endtask

  task automatic send_hit();
    send_hit_group(1, $urandom % 64);
  endtask

  task automatic send_time_marker();
    send(make_marker(NBK_REC_TIME_MARKER, stamp_now, epoch_now));
    stamp_now += 1;
  endtask

  // A sync marker carries its Δ in the stamp field. Stamps keep rising by a
  // few ticks across it, so that every record sent is unique and a record
  // after the sync still sits inside a run's span.
  task automatic send_sync(logic [31:0] delta);
    epoch_now += 1;
    send(make_marker(NBK_REC_SYNC_MARKER, delta, epoch_now));
    stamp_now += 1 + ($urandom % 16);
  endtask

  task automatic settle();
    repeat (8) @(posedge clk);
  endtask

  // Hold the output and fill every entry, the last one with a time marker
  task automatic fill();
    m_rec_ready <= 1'b0;
    for (int index = 0; index < FLOOD_HITS; index++) send_hit();
    settle();
    while (level != 12'(NBK_BUFFER_DEPTH)) begin
      send_time_marker();
      settle();
    end
  endtask

  // Let exactly one record leave, which frees one entry
  task automatic read_one();
    logic [11:0] level_before;
    settle();
    level_before = level;
    wait (m_rec_valid);
    @(negedge clk);
    m_rec_ready <= 1'b1;
    @(negedge clk);
    m_rec_ready <= 1'b0;
    settle();
    `NBK_CHECK_EQ(level, level_before - 12'd1, "level after one read");
  endtask

  task automatic drain();
    settle();
    m_rec_ready <= 1'b1;
    wait (level == 0 && !m_rec_valid);
    settle();
  endtask

  task automatic test_smoke();
    // Random traffic well inside the drain rate
    fork
      begin
        for (int index = 0; index < RANDOM_RECORDS; index++) begin
          if ($urandom % 100 < 5) begin
            send_time_marker();
          end else begin
            send_hit_group(1 + ($urandom % 4), $urandom % 64);
          end
          repeat ($urandom % 3) @(posedge clk);
        end
      end
      begin
        repeat (RANDOM_RECORDS * 4) begin
          m_rec_ready <= ($urandom % 100) < 85;
          @(posedge clk);
        end
      end
    join
    m_rec_ready <= 1'b1;
    repeat (50) @(posedge clk);
    check_phase("random traffic");
    `NBK_CHECK_EQ(run_records, 0, "buffer runs without overflow");

    // Flood with the output held: the buffer fills, hits go into runs, and a
    // time marker and a sync marker still get in
    m_rec_ready <= 1'b0;
    for (int index = 0; index < FLOOD_HITS; index++) send_hit_group(1, index % 64);
    repeat (5) @(posedge clk);
    `NBK_CHECK(oldest_valid, "oldest valid while held");
    `NBK_CHECK(level >= 12'd2040, "buffer full while held");
    send(make_marker(NBK_REC_TIME_MARKER, {stamp_now[31:24] + 8'd1, 24'd0}, 2'd0));
    stamp_now = {stamp_now[31:24] + 8'd1, 24'd0} + 5;
    for (int index = 0; index < 40; index++) send_hit_group(1, index % 64);
    send(make_marker(NBK_REC_SYNC_MARKER, 32'h0000_0123, 2'd1));
    for (int index = 0; index < 20; index++) begin
      send(make_hit(index % 64, stamp_now, 0, 2'd1));
      stamp_now += 2;
    end
    repeat (10) @(posedge clk);

    // Release: the pending run is written once RUN_ROOM entries are free
    m_rec_ready <= 1'b1;
    repeat (100) @(posedge clk);
    for (int index = 0; index < 30; index++) begin
      send(make_hit(index % 64, stamp_now, 0, 2'd1));
      stamp_now += 2;
      repeat (2) @(posedge clk);
    end
    repeat (3000) @(posedge clk);

    check_phase("overflow");
    $display(
        "records sent %0d, buffer runs %0d, hits in runs %0d, hits stored before the first run %0d",
        sent.size(), run_records, run_hits, delivered_hits_before_run);
    `NBK_CHECK_EQ(run_records, 3, "buffer runs written");
    `NBK_CHECK_EQ(markers_skipped, 0, "markers lost");
    `NBK_CHECK(delivered_hits_before_run >= 2044 - 1, "hits stored before the first run");
  endtask

  // Sums at two places, one after a record and one at a pending run, with a
  // count past 16 and a sum past 2^32
  task automatic test_delta();
    fill();
    send_sync(32'hFFFF_F000);
    send_sync(32'h0000_2000);
    for (int index = 0; index < 18; index++) send_sync($urandom);
    send_hit();
    send_hit();
    send_sync(32'h0000_0800);
    send_sync(32'h0000_1000);
    send_hit();
    drain();
    check_phase("delta");
    `NBK_CHECK_EQ(places_seen, 2, "places");
    `NBK_CHECK_EQ(place_most, 20, "most sync markers at one place");
    `NBK_CHECK_EQ(crossed_runs, 1, "runs joined after a dropped sync marker");
  endtask

  // Four places, then sync markers after a new record and at a new run,
  // which are counted at the newest place
  task automatic test_bump();
    fill();
    send_sync($urandom);
    for (int index = 0; index < PLACES - 1; index++) begin
      read_one();
      send_time_marker();
      send_sync($urandom);
    end
    read_one();
    send_time_marker();
    send_sync($urandom);
    send_sync($urandom);
    read_one();
    send_time_marker();
    send_hit();
    send_sync($urandom);
    send_hit();
    drain();
    check_phase("bump");
    `NBK_CHECK_EQ(places_seen, PLACES, "places");
    `NBK_CHECK_EQ(places_bumped, 3, "sync markers counted at the newest place");
  endtask

  // Discarded runs with and without a place, a place moved before the run
  // and one merged into the place already there
  task automatic test_discard();
    fill();

    // Moved to the last record before the run
    send_hit();
    send_sync($urandom);
    read_one();
    send_time_marker();

    // Merged into the place after that time marker
    send_sync($urandom);
    send_hit();
    send_sync($urandom);
    read_one();
    send_time_marker();

    // A sync marker takes the entry, merged again
    send_sync($urandom);
    send_hit();
    send_sync($urandom);
    read_one();
    send_sync($urandom);

    // A sync marker takes the entry, moved to the one before
    send_hit();
    send_sync($urandom);
    read_one();
    send_sync($urandom);

    // No place to move
    send_hit();
    read_one();
    send_time_marker();
    drain();
    check_phase("discard");
    `NBK_CHECK_EQ(discards, 5, "runs discarded");
    `NBK_CHECK_EQ(places_seen, 4, "places");
    `NBK_CHECK_EQ(places_bumped, 0, "sync markers counted at the newest place");
  endtask

  // A run pending over four dropped sync markers, whose epoch bits come
  // round again, then joined by a hit of that epoch close to its first stamp
  task automatic test_crossed();
    logic [31:0] first;

    fill();
    first = stamp_now;
    send_hit();
    repeat (4) send_sync($urandom);
    send(make_hit(5, first + 3, 0, epoch_now));
    send(make_hit(6, first + 4, 0, epoch_now));
    drain();
    check_phase("crossed by four");

    // A dropped time marker does not saturate, nor a sync marker with no
    // record joining after it
    fill();
    send_hit();
    send_time_marker();
    send_hit();
    send_sync($urandom);
    drain();
    check_phase("time marker and a last sync marker");

    // Crossed and then discarded: two events
    fill();
    send_hit();
    send_sync($urandom);
    send_hit();
    read_one();
    send_time_marker();
    drain();
    check_phase("crossed and discarded");
    `NBK_CHECK_EQ(crossed_runs, 2, "runs joined after a dropped sync marker");
    `NBK_CHECK_EQ(discards, 1, "runs discarded");
  endtask

  // Sustained overload with the output moving, so that places reach the
  // head of a full buffer while sync markers are dropped and runs discarded
  task automatic test_overload();
    int unsigned pop_with_edit = 0;
    bit          sending = 1'b1;

    fork
      begin
        for (int index = 0; index < OVERLOAD_RECORDS; index++) begin
          int unsigned choice = $urandom % 100;
          if (choice < 25) send_sync($urandom);
          else if (choice < 32) send_time_marker();
          else send_hit_group(1 + ($urandom % 2), $urandom % 64);
        end
        sending = 1'b0;
      end
      begin
        while (sending) begin
          m_rec_ready <= ($urandom % 100) < 45;
          if (u_dut.place_pop && (u_dut.sync_drop || u_dut.run_discard)) pop_with_edit++;
          @(posedge clk);
        end
      end
    join
    drain();
    $display("overload: %0d cycles with a head place read beside a drop or a discard",
             pop_with_edit);
    check_phase("overload", 1'b0);
    `NBK_CHECK(discards != 0, "runs discarded");
    `NBK_CHECK(crossed_runs != 0, "runs joined after a dropped sync marker");
    `NBK_CHECK(places_bumped != 0, "sync markers counted at the newest place");
  endtask

  string test_name = "smoke";

  initial begin
    seed = nbk_tb_pkg::tb_seed();
    void'($urandom(seed));
    void'($value$plusargs("test=%s", test_name));
    repeat (5) @(posedge clk);
    rst <= 1'b0;
    @(posedge clk);

    case (test_name)
      "smoke":    test_smoke();
      "delta":    test_delta();
      "bump":     test_bump();
      "discard":  test_discard();
      "crossed":  test_crossed();
      "overload": test_overload();
      default:    `NBK_ERROR($sformatf("unknown test %s", test_name));
    endcase
    `NBK_FINISH;
  end

endmodule
