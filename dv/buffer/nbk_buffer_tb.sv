// Hit buffer overflow: buffer runs and the places of dropped sync markers
`timescale 1ns / 1ps
`include "nbk_tb.svh"

module nbk_buffer_tb;
  `include "nbk_defs.vh"

  localparam integer RUN_ROOM = 16;
  localparam integer FILL_RECORDS = 2056;
  localparam integer SPAN_MAX = (1 << NBK_RUN_SPAN_W) - 1;
  localparam integer COUNT_MAX = (1 << NBK_RUN_COUNT_W) - 1;
  localparam integer LOST_MAX = (1 << NBK_LOST_W) - 1;

  // The banks hold 2,048 entries and keep four of them for markers, and the
  // output stage holds three more, so a buffer that is never read takes this
  // many single-record hits before it drops
  localparam integer TAKEN_WHEN_FULL = NBK_BUFFER_DEPTH - NBK_BUFFER_RESERVED +
      NBK_BUFFER_OUTPUT_STAGE;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #5 clk = ~clk;

  logic                 in_valid = 1'b0;
  logic [NBK_REC_W-1:0] in_data = '0;
  logic                 out_valid;
  logic                 out_ready = 1'b0;
  logic [NBK_REC_W-1:0] out_data;
  logic [NBK_LOST_W-1:0] out_lost;
  logic [NBK_TIME_W-1:0] out_delta;
  logic                 oldest_valid;
  logic                 drop_event;
  logic                 saturated_event;
  logic [         11:0] level;

  nbk_hit_buffer dut (
      .clk                (clk),
      .rst                (rst),
      .s_rec_valid        (in_valid),
      .s_rec_data         (in_data),
      .run_room           (11'(RUN_ROOM)),
      .m_rec_valid        (out_valid),
      .m_rec_ready        (out_ready),
      .m_rec_data         (out_data),
      .m_rec_lost         (out_lost),
      .m_rec_lost_delta   (out_delta),
      .oldest_valid       (oldest_valid),
      .buf_drop_event     (drop_event),
      .run_saturated_event(saturated_event),
      .level              (level)
  );

  nbk_tb_watchdog #(.DEFAULT_CYCLES(300000)) watchdog (.clk(clk));

  // Phase state
  logic [NBK_REC_W-1:0] sent            [$];
  logic [NBK_REC_W-1:0] received        [$];
  int                   drop_pulses = 0;
  int                   saturated_pulses = 0;
  bit                   draining = 1'b0;
  int                   ready_percent = 75;
  bit                   held = 1'b0;
  logic [NBK_REC_W-1:0] held_data;
  logic [NBK_LOST_W-1:0] held_lost;
  logic [NBK_TIME_W-1:0] held_delta;
  int                   reads_wanted = 0;
  int                   cycle = 0;
  int                   sent_cycle      [$];
  int                   sent_era        [$];
  int                   received_cycle  [$];
  logic [NBK_LOST_W-1:0] received_lost  [$];
  logic [NBK_TIME_W-1:0] received_delta [$];
  logic [          1:0] phase_epoch = 2'd0;
  logic [         31:0] stamp = '0;
  int                   sync_sequence = 0;
  bit                   sent_set        [logic [NBK_REC_W-1:0]];

  // Records
  function automatic logic [63:0] hit_record(logic [31:0] value, int channel, int sample);
    logic [63:0] data = '0;
    data[NBK_REC_KIND_HI:NBK_REC_KIND_LO]       = NBK_REC_HIT;
    data[NBK_REC_EPOCH_HI:NBK_REC_EPOCH_LO]     = phase_epoch;
    data[NBK_REC_STAMP_HI:NBK_REC_STAMP_LO]     = value;
    data[NBK_REC_CHANNEL_HI:NBK_REC_CHANNEL_LO] = 6'(channel);
    data[NBK_REC_CODE_HI:NBK_REC_CODE_LO]       = 8'($urandom);
    data[NBK_REC_SAMPLE_HI:NBK_REC_SAMPLE_LO]   = 2'(sample);
    return data;
  endfunction

  function automatic logic [63:0] run_record(logic [31:0] value, int span, int count,
                                             bit buffer_run = 1'b0);
    logic [63:0] data = '0;
    data[NBK_REC_KIND_HI:NBK_REC_KIND_LO]   = NBK_REC_RUN;
    data[NBK_REC_EPOCH_HI:NBK_REC_EPOCH_LO] = phase_epoch;
    data[NBK_REC_STAMP_HI:NBK_REC_STAMP_LO] = value;
    data[NBK_REC_BUFFER_RUN]                = buffer_run;
    data[NBK_REC_SPAN_HI:NBK_REC_SPAN_LO]   = NBK_RUN_SPAN_W'(span);
    data[NBK_REC_COUNT_HI:NBK_REC_COUNT_LO] = NBK_RUN_COUNT_W'(count);
    return data;
  endfunction

  function automatic logic [63:0] marker_record(logic [1:0] kind, logic [31:0] value,
                                                int number = 0);
    logic [63:0] data = '0;
    data[NBK_REC_KIND_HI:NBK_REC_KIND_LO]   = kind;
    data[NBK_REC_EPOCH_HI:NBK_REC_EPOCH_LO] = phase_epoch;
    data[NBK_REC_STAMP_HI:NBK_REC_STAMP_LO] = value;
    data[NBK_REC_SEQ_HI:NBK_REC_SEQ_LO]     = 7'(number);
    return data;
  endfunction

  function automatic logic [1:0] kind_of(logic [63:0] data);
    return data[NBK_REC_KIND_HI:NBK_REC_KIND_LO];
  endfunction

  function automatic bit is_buffer_run(logic [63:0] data);
    return kind_of(data) == NBK_REC_RUN && data[NBK_REC_BUFFER_RUN];
  endfunction

  // First record of a hit or a channel run, where the buffer decides
  function automatic bit starts_item(logic [63:0] data);
    if (kind_of(data) == NBK_REC_RUN) return 1'b1;
    return kind_of(data) == NBK_REC_HIT && data[NBK_REC_SAMPLE_HI:NBK_REC_SAMPLE_LO] == 2'd0;
  endfunction

  // Pending buffer run
  typedef struct {
    logic [31:0] first;
    logic [31:0] last;
    logic [1:0]  epoch;
    int          era;
    longint      count;
    bit          other_epoch;
    bit          saturated;
    bit          same_bits_later;
    bit          channel_run_later;
  } run_t;

  function automatic logic [31:0] item_last(logic [63:0] data);
    logic [31:0] value = data[NBK_REC_STAMP_HI:NBK_REC_STAMP_LO];
    if (kind_of(data) == NBK_REC_RUN) return value + 32'(data[NBK_REC_SPAN_HI:NBK_REC_SPAN_LO]);
    return value;
  endfunction

  function automatic longint item_count(logic [63:0] data);
    if (kind_of(data) == NBK_REC_RUN) return longint'(data[NBK_REC_COUNT_HI:NBK_REC_COUNT_LO]);
    return 1;
  endfunction

  function automatic run_t open_run(logic [63:0] data, int era);
    run_t run;
    run.first       = data[NBK_REC_STAMP_HI:NBK_REC_STAMP_LO];
    run.last        = item_last(data);
    run.epoch       = data[NBK_REC_EPOCH_HI:NBK_REC_EPOCH_LO];
    run.era         = era;
    run.count       = item_count(data);
    run.other_epoch = 1'b0;
    run.saturated   = 1'b0;
    run.same_bits_later   = 1'b0;
    run.channel_run_later = 1'b0;
    return run;
  endfunction

  // A record of a later epoch has a stamp of another time base, so it
  // saturates the span whatever its stamp. We compare syncs sent rather than
  // the two epoch bits, which repeat after four syncs. Returns 1 when the
  // run saturates.
  function automatic bit join_run(ref run_t run, input logic [63:0] data, input int era);
    bit was_saturated = run.saturated;
    if (era != run.era) begin
      if (!run.other_epoch) begin
        run.same_bits_later   = data[NBK_REC_EPOCH_HI:NBK_REC_EPOCH_LO] == run.epoch;
        run.channel_run_later = kind_of(data) == NBK_REC_RUN;
      end
      run.other_epoch = 1'b1;
    end else if (int'(item_last(data) - run.last) > 0) begin
      run.last = item_last(data);
    end
    run.count += item_count(data);
    run.saturated = run.other_epoch || (run.last - run.first) > 32'(SPAN_MAX) ||
        run.count > longint'(COUNT_MAX);
    return run.saturated && !was_saturated;
  endfunction

  function automatic logic [63:0] run_written(run_t run);
    logic [31:0] span = run.last - run.first;
    logic [63:0] data = '0;
    if (run.other_epoch || span > 32'(SPAN_MAX)) span = 32'(SPAN_MAX);
    data[NBK_REC_KIND_HI:NBK_REC_KIND_LO]   = NBK_REC_RUN;
    data[NBK_REC_EPOCH_HI:NBK_REC_EPOCH_LO] = run.epoch;
    data[NBK_REC_STAMP_HI:NBK_REC_STAMP_LO] = run.first;
    data[NBK_REC_BUFFER_RUN]                = 1'b1;
    data[NBK_REC_SPAN_HI:NBK_REC_SPAN_LO]   = NBK_RUN_SPAN_W'(span);
    data[NBK_REC_COUNT_HI:NBK_REC_COUNT_LO] =
        NBK_RUN_COUNT_W'((run.count > longint'(COUNT_MAX)) ? longint'(COUNT_MAX) : run.count);
    return data;
  endfunction

  // Buffer run made of sent[first_index .. end_index - 1]
  function automatic run_t fold_run(int first_index, int end_index);
    run_t run;
    bit   open = 1'b0;
    for (int i = first_index; i < end_index; i++) begin
      if (!starts_item(sent[i])) continue;
      if (!open) run = open_run(sent[i], sent_era[i]);
      else void'(join_run(run, sent[i], sent_era[i]));
      open = 1'b1;
    end
    return run;
  endfunction

  function automatic logic [63:0] fold(int first_index, int end_index, output bit saturated);
    run_t run = fold_run(first_index, end_index);
    saturated = run.saturated;
    return run_written(run);
  endfunction

  // One cycle: sample at the falling edge, then drive for the next rising edge
  task automatic tick();
    @(negedge clk);
    cycle++;
    if (drop_event === 1'b1) drop_pulses++;
    if (saturated_event === 1'b1) saturated_pulses++;
    if (!rst && out_valid !== 1'b0 && out_valid !== 1'b1) `NBK_ERROR("m_rec_valid unknown");
    if (out_valid === 1'b1 && $isunknown(out_lost)) `NBK_ERROR("m_rec_lost unknown");
    if (out_valid === 1'b1 && $isunknown(out_delta)) `NBK_ERROR("m_rec_lost_delta unknown");
    if (held)
      `NBK_CHECK(out_valid === 1'b1 && out_data === held_data && out_lost === held_lost &&
                 out_delta === held_delta,
                 "output record changed or withdrawn before it was taken");
    out_ready = (draining && ($urandom_range(99) < ready_percent)) || reads_wanted > 0;
    if (out_valid === 1'b1 && out_ready) begin
      received.push_back(out_data);
      received_lost.push_back(out_lost);
      received_delta.push_back(out_delta);
      received_cycle.push_back(cycle);
      if (reads_wanted > 0) reads_wanted--;
    end
    held      = out_valid === 1'b1 && !out_ready;
    held_data = out_data;
    held_lost = out_lost;
    held_delta = out_delta;
    in_valid  = 1'b0;
  endtask

  task automatic send(logic [63:0] data);
    tick();
    in_valid = 1'b1;
    in_data  = data;
    sent.push_back(data);
    sent_set[data] = 1'b1;
    sent_cycle.push_back(cycle);
    sent_era.push_back(sync_sequence);
  endtask

  task automatic send_hit(int samples, int step = 2);
    int channel = $urandom_range(NBK_NUM_CHANNELS - 1);
    for (int s = 0; s < samples; s++) send(hit_record(stamp, channel, s));
    stamp += 32'(step);
  endtask

  task automatic send_run(int span, int count, int gap = 2);
    send(run_record(stamp, span, count));
    stamp += 32'(span + gap);
  endtask

  // A sync marker carries the new epoch and the jump in its stamp field
  task automatic send_sync(logic [31:0] delta);
    sync_sequence++;
    phase_epoch++;
    send(marker_record(NBK_REC_SYNC_MARKER, delta, sync_sequence));
    stamp += delta;
  endtask

  // Time marker at the next multiple of 2^24, where the stamps go on
  task automatic send_time_marker();
    logic [31:0] boundary = {stamp[31:NBK_MARKER_SHIFT], NBK_MARKER_SHIFT'(0)};
    if (boundary != stamp) boundary += 32'(1 << NBK_MARKER_SHIFT);
    send(marker_record(NBK_REC_TIME_MARKER, boundary));
    stamp = boundary;
  endtask

  // Buffer held from empty until it drops
  task automatic fill(bit with_runs);
    sent.delete();
    sent_cycle.delete();
    sent_era.delete();
    received.delete();
    received_cycle.delete();
    received_lost.delete();
    received_delta.delete();
    sent_set.delete();
    drop_pulses      = 0;
    saturated_pulses = 0;
    draining         = 1'b0;
    phase_epoch      = 2'($urandom);
    repeat (FILL_RECORDS) begin
      if (with_runs) send_run(1, 2);
      else send_hit(1);
    end
  endtask

  // Release the output and read until the buffer stays empty
  task automatic drain(int late_hits = 0, int late_gap = 6);
    int quiet = 0;
    repeat (4) tick();
    draining = 1'b1;
    for (int k = 0; k < late_hits; k++) begin
      send_hit(1);
      repeat (late_gap - 1) tick();
    end
    while (quiet < 64) begin
      tick();
      quiet = (out_valid === 1'b1) ? 0 : quiet + 1;
    end
    draining = 1'b0;
    tick();
  endtask

  // The matcher takes this many records, then the output stage refills from
  // the banks before anything else arrives
  task automatic read_records(int count);
    reads_wanted = count;
    while (reads_wanted > 0) tick();
    repeat (16) tick();
  endtask

  // Output against the model: the taken prefix, one buffer run, the taken rest
  task automatic check_phase(string name, int held_records, bit saturation_expected);
    int          run_index = -1;
    int          tail;
    int          resume;
    int          dropped_hits = 0;
    int          dropped_runs = 0;
    bit          saturated;
    logic [63:0] expected;

    foreach (received[i]) begin
      if (is_buffer_run(received[i])) begin
        if (run_index < 0) run_index = i;
        else `NBK_ERROR($sformatf("%s: second buffer run at output %0d", name, i));
      end
    end
    `NBK_CHECK(run_index >= 0, $sformatf("%s: no buffer run left the buffer", name));
    if (run_index < 0) return;

    `NBK_CHECK_EQ(run_index, TAKEN_WHEN_FULL, $sformatf("%s: records taken before the run", name));
    for (int i = 0; i < run_index && i < sent.size(); i++)
      `NBK_CHECK_EQ(received[i], sent[i], $sformatf("%s: output %0d", name, i));

    tail   = received.size() - run_index - 1;
    resume = sent.size() - tail;
    `NBK_CHECK(resume >= held_records, $sformatf(
               "%s: record %0d taken while the buffer was still full", name, resume));
    `NBK_CHECK(starts_item(sent[run_index]), $sformatf(
               "%s: run starts inside a hit (record %0d)", name, run_index));
    if (resume < sent.size())
      `NBK_CHECK(starts_item(sent[resume]), $sformatf(
                 "%s: taking resumed inside a hit (record %0d)", name, resume));
    for (int j = 0; j < tail; j++)
      `NBK_CHECK_EQ(received[run_index+1+j], sent[resume+j], $sformatf(
                    "%s: output %0d after the run", name, run_index + 1 + j));

    expected = fold(run_index, resume, saturated);
    `NBK_CHECK_EQ(saturated, saturation_expected, $sformatf("%s: scenario saturates", name));
    `NBK_CHECK_EQ(received[run_index], expected, $sformatf("%s: buffer run", name));

    for (int i = run_index; i < resume; i++) begin
      if (kind_of(sent[i]) == NBK_REC_RUN) dropped_runs++;
      else if (starts_item(sent[i])) dropped_hits++;
    end
    // Whether a joining channel run also counts in BUF_DROPS is left open
    `NBK_CHECK(drop_pulses >= dropped_hits && drop_pulses <= dropped_hits + dropped_runs, $sformatf(
               "%s: %0d drop pulses for %0d hits and %0d channel runs dropped",
               name,
               drop_pulses,
               dropped_hits,
               dropped_runs));
    `NBK_CHECK_EQ(saturated_pulses, saturated ? 1 : 0, $sformatf("%s: RUN_SATURATED pulses", name));

    $display("%s: %0d taken, run of %0d records (%0d hits, %0d channel runs), span %0d, count %0d",
             name, run_index, resume - run_index, dropped_hits, dropped_runs,
             received[run_index][NBK_REC_SPAN_HI:NBK_REC_SPAN_LO],
             received[run_index][NBK_REC_COUNT_HI:NBK_REC_COUNT_LO]);
    check_lost(name, received);
  endtask

  // Output of a phase whose records all arrive while the output is held,
  // apart from single reads that the buffer has settled after. The output
  // stage then holds three records and the banks the rest, so the free
  // entries follow from the records stored.
  function automatic int bank_free(int stored);
    return NBK_BUFFER_DEPTH - ((stored > NBK_BUFFER_OUTPUT_STAGE) ? stored -
        NBK_BUFFER_OUTPUT_STAGE : 0);
  endfunction

  function automatic void predict_held(ref logic [63:0] expected[$], output int drops,
                                       output int saturations);
    run_t run;
    bit   pending = 1'b0;
    bit   take = 1'b0;
    int   taken = 0;
    int   read = 0;
    expected.delete();
    drops       = 0;
    saturations = 0;
    foreach (sent[i]) begin
      logic [63:0] data = sent[i];
      logic [ 1:0] kind = kind_of(data);

      while (read < received.size() && received_cycle[read] <= sent_cycle[i]) read++;
      if (pending && bank_free(taken - read) >= RUN_ROOM)
        `NBK_ERROR($sformatf("record %0d: pending run due at RUN_ROOM, outside the held model", i));

      // Markers
      if (kind == NBK_REC_TIME_MARKER || kind == NBK_REC_SYNC_MARKER) begin
        if (pending && bank_free(taken - read) >= 2) begin
          expected.push_back(run_written(run));
          taken++;
          pending = 1'b0;
        end else if (pending && bank_free(taken - read) == 1) begin
          saturations++;
          pending = 1'b0;
        end
        if (bank_free(taken - read) >= 1) begin
          expected.push_back(data);
          taken++;
        end else begin
          drops++;
        end
        continue;
      end

      // Hits and channel runs, decided at the first record
      if (starts_item(data)) begin
        take = !pending && bank_free(taken - read) > NBK_BUFFER_RESERVED;
        if (!take) begin
          drops++;
          if (!pending) run = open_run(data, sent_era[i]);
          else if (join_run(run, data, sent_era[i])) saturations++;
          pending = 1'b1;
        end
      end
      if (take) begin
        expected.push_back(data);
        taken++;
      end
    end
    if (pending) expected.push_back(run_written(run));
  endfunction

  logic [63:0] expected[$];

  task automatic check_held_phase(string name);
    int          drops;
    int          saturations;
    predict_held(expected, drops, saturations);
    `NBK_CHECK_EQ(received.size(), expected.size(), $sformatf("%s: records out", name));
    foreach (expected[i]) begin
      if (i >= received.size()) break;
      `NBK_CHECK_EQ(received[i], expected[i], $sformatf("%s: output %0d", name, i));
    end
    `NBK_CHECK_EQ(drop_pulses, drops, $sformatf("%s: BUFFER_DROP events", name));
    `NBK_CHECK_EQ(saturated_pulses, saturations, $sformatf("%s: RUN_SATURATED events", name));
    foreach (expected[i])
      if (is_buffer_run(expected[i]))
        $display("%s: buffer run at output %0d, epoch %0d, first %08h, span %0d, count %0d", name,
                 i, expected[i][NBK_REC_EPOCH_HI:NBK_REC_EPOCH_LO],
                 expected[i][NBK_REC_STAMP_HI:NBK_REC_STAMP_LO],
                 expected[i][NBK_REC_SPAN_HI:NBK_REC_SPAN_LO],
                 expected[i][NBK_REC_COUNT_HI:NBK_REC_COUNT_LO]);
    $display("%s: %0d records in, %0d out, %0d BUFFER_DROP and %0d RUN_SATURATED events", name,
             sent.size(), received.size(), drop_pulses, saturated_pulses);
    check_lost(name, expected);
  endtask

  // Places of dropped sync markers

  typedef struct {
    int                    index;
    int                    count;
    logic [NBK_TIME_W-1:0] sum;
    bit                    sum_wrapped;
  } place_t;

  int                    place_of          [$];
  int                    traced_drops;
  int                    traced_saturations;
  int                    traced_discards;
  int                    discards_moved;
  int                    discards_merged;
  int                    same_bits_joins;
  int                    channel_run_joins;
  logic [NBK_LOST_W-1:0] lost_expected     [$];
  logic [NBK_TIME_W-1:0] delta_expected    [$];
  int                    syncs_dropped;
  int                    counted_at_newest;
  int                    counts_wrapped;
  int                    sums_wrapped;
  logic [          63:0] traced_outputs    [$];

  function automatic void note_run(run_t run);
    traced_saturations += int'(run.saturated);
    same_bits_joins += int'(run.same_bits_later);
    channel_run_joins += int'(run.channel_run_later);
  endfunction

  function automatic void close_run(string name, logic [63:0] written, int index, int first,
                                    int end_index, ref int waiting[$]);
    run_t run = fold_run(first, end_index);
    `NBK_CHECK_EQ(written, run_written(run), $sformatf(
                  "%s: buffer run at output %0d", name, index));
    note_run(run);
    foreach (waiting[k]) place_of[waiting[k]] = index;
    waiting.delete();
  endfunction

  // Walk the records sent against the records out: which were written, which
  // runs they folded into, and which output record holds the place of every
  // dropped sync marker
  function automatic void trace(string name, ref logic [63:0] outputs[$]);
    int j = 0;
    int open_first = -1;
    int waiting[$];
    int last_out = -1;
    bit item_taken = 1'b0;
    bit seen[logic [63:0]];

    // Records are told apart by value alone
    foreach (sent[i]) begin
      `NBK_CHECK(!seen.exists(sent[i]), $sformatf(
                 "%s: record %0d sent twice in one phase, the trace cannot tell them apart", name, i));
      seen[sent[i]] = 1'b1;
    end

    place_of.delete();
    traced_drops       = 0;
    traced_saturations = 0;
    traced_discards    = 0;
    discards_moved     = 0;
    discards_merged    = 0;
    same_bits_joins    = 0;
    channel_run_joins  = 0;
    foreach (sent[i]) begin
      logic [63:0] data = sent[i];
      logic [ 1:0] kind = kind_of(data);
      bit          marker = kind == NBK_REC_TIME_MARKER || kind == NBK_REC_SYNC_MARKER;
      place_of.push_back(-1);

      // Later samples of a hit
      if (!marker && !starts_item(data)) begin
        if (item_taken) begin
          `NBK_CHECK(j < outputs.size() && outputs[j] === data, $sformatf(
                     "%s: sample record %0d missing from the output", name, i));
          last_out = j;
          j++;
        end
        continue;
      end

      // Pending run written just ahead of this record
      if (open_first >= 0 && j + 1 < outputs.size() && is_buffer_run(outputs[j]) &&
          outputs[j+1] === data) begin
        close_run(name, outputs[j], j, open_first, i, waiting);
        open_first = -1;
        last_out   = j;
        j++;
      end

      if (j < outputs.size() && !is_buffer_run(outputs[j]) && outputs[j] === data) begin
        // A marker that takes the last entry discards the run, and the
        // markers dropped at the run go back to the record before it
        if (open_first >= 0) begin
          `NBK_CHECK(marker, $sformatf("%s: record %0d taken while a run was pending", name, i));
          note_run(fold_run(open_first, i));
          traced_saturations++;
          traced_discards++;
          if (waiting.size() > 0) begin
            bit merged = 1'b0;
            for (int k = 0; k < i; k++) if (place_of[k] == last_out) merged = 1'b1;
            discards_moved++;
            discards_merged += int'(merged);
          end
          foreach (waiting[k]) place_of[waiting[k]] = last_out;
          waiting.delete();
          open_first = -1;
        end
        item_taken = 1'b1;
        last_out   = j;
        j++;
      end else begin
        item_taken = 1'b0;
        traced_drops++;
        if (kind == NBK_REC_SYNC_MARKER) begin
          if (open_first >= 0) begin
            waiting.push_back(i);
          end else begin
            `NBK_CHECK(last_out >= 0, $sformatf(
                       "%s: sync marker %0d dropped before any record was written", name, i));
            place_of[i] = last_out;
          end
        end else if (!marker && open_first < 0) begin
          open_first = i;
        end
      end
    end

    if (open_first >= 0) begin
      `NBK_CHECK(j < outputs.size() && is_buffer_run(outputs[j]), $sformatf(
                 "%s: pending run never left the buffer", name));
      if (j < outputs.size()) begin
        close_run(name, outputs[j], j, open_first, sent.size(), waiting);
        j++;
      end
    end
    `NBK_CHECK_EQ(j, outputs.size(), $sformatf("%s: output records traced", name));
  endfunction

  // The matcher takes output record `index`, and with it the count and the
  // sum of the oldest place if that place is at this record
  function automatic void take_place(int index, ref place_t places[$]);
    if (index >= lost_expected.size()) return;
    if (places.size() > 0 && places[0].index == index) begin
      lost_expected[index]  = NBK_LOST_W'(places[0].count);
      delta_expected[index] = places[0].sum;
      counts_wrapped += int'(places[0].count > LOST_MAX);
      sums_wrapped += int'(places[0].sum_wrapped);
      void'(places.pop_front());
    end
  endfunction

  function automatic void add_marker(ref place_t place, input logic [NBK_TIME_W-1:0] delta);
    logic [NBK_TIME_W:0] total = {1'b0, place.sum} + {1'b0, delta};
    place.count++;
    place.sum = total[NBK_TIME_W-1:0];
    if (total[NBK_TIME_W]) place.sum_wrapped = 1'b1;
  endfunction

  // A place is kept from the drop of its first sync marker until the matcher
  // takes its record
  function automatic void count_places(string name, int outputs);
    place_t places[$];
    int     read = 0;

    lost_expected.delete();
    delta_expected.delete();
    repeat (outputs) begin
      lost_expected.push_back('0);
      delta_expected.push_back('0);
    end
    syncs_dropped     = 0;
    counted_at_newest = 0;
    counts_wrapped    = 0;
    sums_wrapped      = 0;
    foreach (sent[i]) begin
      int                    own = place_of[i];
      logic [NBK_TIME_W-1:0] delta = sent[i][NBK_REC_STAMP_HI:NBK_REC_STAMP_LO];
      if (own < 0) continue;
      syncs_dropped++;
      while (read < received.size() && received_cycle[read] <= sent_cycle[i]) begin
        take_place(read, places);
        read++;
      end

      `NBK_CHECK(own >= read, $sformatf(
                 "%s: sync marker %0d placed at output %0d, which was already read", name, i, own));
      if (places.size() > 0)
        `NBK_CHECK(own >= places[$].index, $sformatf(
                   "%s: sync marker %0d placed ahead of the newest place", name, i));

      if (places.size() > 0 && places[$].index == own) begin
        add_marker(places[$], delta);
      end else if (places.size() < NBK_LOST_PLACES) begin
        place_t place = '{index: own, count: 0, sum: '0, sum_wrapped: 1'b0};
        add_marker(place, delta);
        places.push_back(place);
      end else begin
        // Whether a place whose record has reached the output stage is still
        // kept is not settled, so we refuse to guess rather than pass
        `NBK_CHECK(places[0].index >= read + NBK_BUFFER_OUTPUT_STAGE + 2, $sformatf(
                   "%s: sync marker %0d dropped at four places with one near the output", name, i));
        add_marker(places[$], delta);
        counted_at_newest++;
      end
    end

    while (read < received.size()) begin
      take_place(read, places);
      read++;
    end
    `NBK_CHECK_EQ(places.size(), 0, $sformatf("%s: places never read out", name));
  endfunction

  // Kind and expected count of every marker, buffer run and place record out
  function automatic string lost_pattern();
    string text = "";
    foreach (traced_outputs[j]) begin
      string letter;
      if (j >= lost_expected.size()) break;
      case (kind_of(traced_outputs[j]))
        NBK_REC_TIME_MARKER: letter = "T";
        NBK_REC_SYNC_MARKER: letter = "S";
        NBK_REC_RUN:         letter = is_buffer_run(traced_outputs[j]) ? "R" : "C";
        default:             letter = "H";
      endcase
      if (letter == "H" || letter == "C")
        if (lost_expected[j] == 0) continue;
      text = {text, (text == "") ? "" : " ", letter, $sformatf("%0d", lost_expected[j])};
    end
    return text;
  endfunction

  // Δ sums of the records out that carry one, in order
  function automatic string sum_pattern();
    string text = "";
    foreach (delta_expected[j])
      if (delta_expected[j] != 0)
        text = {text, (text == "") ? "" : " ", $sformatf("%08h", delta_expected[j])};
    return text;
  endfunction

  // m_rec_lost and m_rec_lost_delta of every record taken against the places
  // worked out from `outputs`, the model's records or, where the model cannot
  // time the buffer, the records seen. A record at no place carries 0 in both.
  task automatic check_lost(string name, ref logic [63:0] outputs[$]);
    traced_outputs = outputs;
    trace(name, outputs);
    count_places(name, outputs.size());
    foreach (received_lost[j]) begin
      if (j >= lost_expected.size()) break;
      `NBK_CHECK_EQ(received_lost[j], lost_expected[j], $sformatf(
                    "%s: m_rec_lost of output %0d", name, j));
      `NBK_CHECK_EQ(received_delta[j], delta_expected[j], $sformatf(
                    "%s: m_rec_lost_delta of output %0d", name, j));
    end
    $display("%s: %0d sync markers dropped, %0d counted at the newest place, places %s, sums %s",
             name, syncs_dropped, counted_at_newest, lost_pattern(), sum_pattern());
  endtask

  // Scenario reached what it is built for, in the model
  task automatic expect_pattern(string name, string pattern);
    `NBK_CHECK(lost_pattern() == pattern, $sformatf(
               "%s: model places %s, scenario built for %s", name, lost_pattern(), pattern));
  endtask

  task automatic expect_sums(string name, string pattern);
    `NBK_CHECK(sum_pattern() == pattern, $sformatf(
               "%s: model sums %s, scenario built for %s", name, sum_pattern(), pattern));
  endtask

  // Scenarios

  task automatic hits_then_channel_run();
    stamp = $urandom;
    fill(1'b0);
    send_hit(1, 5);
    send_run(40, 3);
    drain();
    check_phase("hits_then_channel_run", sent.size(), 1'b0);
  endtask

  task automatic channel_run_first();
    stamp = $urandom;
    fill(1'b1);
    send_run(100, 5, 10);
    send_hit(1);
    send_hit(2, 3);
    send_run(7, 1);
    drain();
    check_phase("channel_run_first", sent.size(), 1'b0);
  endtask

  task automatic mixed_joiners();
    stamp = $urandom;
    fill(1'b0);
    for (int k = 0; k < 40; k++) begin
      if ($urandom_range(2) == 0) send_run($urandom_range(300, 1), $urandom_range(12, 1), 3);
      else send_hit($urandom_range(4, 1), $urandom_range(20, 1));
    end
    send_run($urandom_range(300, 1), $urandom_range(12, 1));
    drain();
    check_phase("mixed_joiners", sent.size(), 1'b0);
  endtask

  task automatic span_saturation();
    stamp = $urandom;
    fill(1'b0);
    send_run(40000, 4, 1000);
    send_hit(1, 60000);
    send_run(90000, 2, 1);
    send_hit(1, 7);
    send_run(3, 1);
    drain();
    check_phase("span_saturation", sent.size(), 1'b1);
  endtask

  task automatic span_saturated_by_last_run();
    stamp = $urandom;
    fill(1'b0);
    stamp += 32'd120000;
    send_run(SPAN_MAX, 6);
    drain();
    check_phase("span_saturated_by_last_run", sent.size(), 1'b1);
  endtask

  task automatic count_saturation();
    stamp = $urandom;
    fill(1'b1);
    send_run(50, 700);
    send_hit(3);
    send_run(20, 400);
    send_run(60, 1023);
    drain();
    check_phase("count_saturation", sent.size(), 1'b1);
  endtask

  task automatic across_wrap();
    stamp = 32'hFFFF_FFFF - 32'(FILL_RECORDS * 2) + 32'd5;
    fill(1'b0);
    send_run(30, 2);
    send_hit(1, 9);
    send_run(25, 3);
    drain();
    check_phase("across_wrap", sent.size(), 1'b0);
  endtask

  task automatic late_joiners();
    int held_records;
    stamp = $urandom;
    fill(1'b0);
    send_run(12, 2);
    held_records = sent.size();
    drain(200, 6);
    check_phase("late_joiners", held_records, 1'b0);
  endtask

  // Runs across epochs and markers, with the output held

  // The last buffer run out, against figures worked out from what was sent
  task automatic check_last_run(string name, logic [1:0] epoch, logic [31:0] first, int span,
                                int count);
    int last = -1;
    foreach (received[i]) if (is_buffer_run(received[i])) last = i;
    `NBK_CHECK(last >= 0, $sformatf("%s: no buffer run left the buffer", name));
    if (last < 0) return;
    `NBK_CHECK_EQ(received[last][NBK_REC_EPOCH_HI:NBK_REC_EPOCH_LO], epoch, $sformatf(
                  "%s: run epoch", name));
    `NBK_CHECK_EQ(received[last][NBK_REC_STAMP_HI:NBK_REC_STAMP_LO], first, $sformatf(
                  "%s: run first stamp", name));
    `NBK_CHECK_EQ(int'(received[last][NBK_REC_SPAN_HI:NBK_REC_SPAN_LO]), span, $sformatf(
                  "%s: run span", name));
    `NBK_CHECK_EQ(int'(received[last][NBK_REC_COUNT_HI:NBK_REC_COUNT_LO]), count, $sformatf(
                  "%s: run count", name));
  endtask

  // Runs R1 and R2 are written at the sync markers that close them and use up
  // the four reserved entries, so the next run is pending with no entry free.
  // The second sync puts the stamps at `next`.
  task automatic use_reserve(logic [31:0] next);
    stamp = $urandom;
    fill(1'b0);
    send_sync(int'($urandom_range(2000)) - 1000);
    repeat (3) send_hit(1);
    send_sync(int'(next - stamp));
  endtask

  task automatic epoch_above();
    logic [ 1:0] epoch;
    logic [31:0] first;
    use_reserve($urandom);
    epoch = phase_epoch;
    first = stamp;
    repeat (6) send_hit(1);
    send_sync(-8);
    repeat (5) send_hit(1);
    drain();
    check_held_phase("epoch_above");
    check_last_run("epoch_above", epoch, first, SPAN_MAX, 11);
  endtask

  // Stamps 222 to 226 in the first epoch, then 220 on after a jump of -8
  task automatic epoch_below();
    logic [1:0] epoch;
    use_reserve(32'd222);
    epoch = phase_epoch;
    repeat (3) send_hit(1);
    send_sync(-8);
    repeat (4) send_hit(1);
    send_sync(300);
    send_hit(1);
    send_run(20, 1020);
    drain();
    check_held_phase("epoch_below");
    check_last_run("epoch_below", epoch, 32'd222, SPAN_MAX, COUNT_MAX);
  endtask

  task automatic epoch_channel_run();
    logic [ 1:0] epoch;
    logic [31:0] first;
    use_reserve($urandom);
    epoch = phase_epoch;
    first = stamp;
    repeat (4) send_hit(1);
    send_sync(100);
    send_run(30, 5);
    send_hit(1);
    drain();
    check_held_phase("epoch_channel_run");
    check_last_run("epoch_channel_run", epoch, first, SPAN_MAX, 10);
  endtask

  // Four dropped syncs bring the epoch bits back to the run's own, and the
  // hits after them are still of a later epoch
  task automatic epoch_wrap();
    logic [ 1:0] epoch;
    logic [31:0] first;
    use_reserve($urandom);
    epoch = phase_epoch;
    first = stamp;
    repeat (3) send_hit(1);
    repeat (4) send_sync(1);
    repeat (2) send_hit(1);
    drain();
    check_held_phase("epoch_wrap");
    check_last_run("epoch_wrap", epoch, first, SPAN_MAX, 5);
    expect_pattern("epoch_wrap", "R0 S0 R0 S0 R4");
  endtask

  // 30 hits, a dropped time marker and 50 more hits make one run of 80
  task automatic marker_keeps_run();
    logic [ 1:0] epoch;
    logic [31:0] first;
    logic [31:0] boundary = {8'($urandom_range(1, 255)), 24'd0};
    use_reserve(boundary - 32'd60);
    epoch = phase_epoch;
    first = stamp;
    repeat (30) send_hit(1);
    send_time_marker();
    repeat (50) send_hit(1);
    drain();
    check_held_phase("marker_keeps_run");
    check_last_run("marker_keeps_run", epoch, first, 158, 80);
  endtask

  // Dropped sync markers, with the output held

  // Forward jumps keep every record of a phase distinct
  function automatic int sync_delta();
    return int'($urandom_range(1000, 1));
  endfunction

  task automatic lost_run();
    use_reserve($urandom);
    repeat (5) send_hit(1);
    send_sync(sync_delta());
    repeat (4) send_hit(1);
    drain();
    check_held_phase("lost_run");
    expect_pattern("lost_run", "R0 S0 R0 S0 R1");
  endtask

  task automatic lost_last();
    use_reserve($urandom);
    send_time_marker();
    send_sync(sync_delta());
    repeat (6) send_hit(1);
    drain();
    check_held_phase("lost_last after a sync marker");
    expect_pattern("lost_last after a sync marker", "R0 S0 R0 S1 R0");

    // Two markers in a row use up the reserve with no run pending
    stamp = $urandom;
    fill(1'b0);
    send_sync(sync_delta());
    send_sync(sync_delta());
    send_time_marker();
    send_sync(sync_delta());
    repeat (3) send_hit(1);
    drain();
    check_held_phase("lost_last after a time marker");
    expect_pattern("lost_last after a time marker", "R0 S0 S0 T1 R0");
  endtask

  task automatic lost_counts();
    use_reserve($urandom);
    repeat (3) send_sync(sync_delta());
    repeat (4) send_hit(1);
    send_sync(sync_delta());
    repeat (3) send_hit(1);
    send_sync(sync_delta());
    drain();
    check_held_phase("lost_counts of 3 and 2");
    expect_pattern("lost_counts of 3 and 2", "R0 S0 R0 S3 R2");

    use_reserve($urandom);
    repeat (8) send_hit(1);
    repeat (20) begin
      send_sync(sync_delta());
      send_hit(1);
    end
    drain();
    check_held_phase("lost_counts of 20 on a run");
    expect_pattern("lost_counts of 20 on a run", "R0 S0 R0 S0 R4");

    use_reserve($urandom);
    repeat (16) send_sync(sync_delta());
    drain();
    check_held_phase("lost_counts of 16 on a marker");
    expect_pattern("lost_counts of 16 on a marker", "R0 S0 R0 S0");
  endtask

  // One read frees the entry that the next marker takes from the run, and
  // the sync marker dropped at the run goes back to the sync marker before it
  task automatic lost_discard();
    use_reserve($urandom);
    repeat (5) send_hit(1);
    send_sync(sync_delta());
    read_records(1);
    send_time_marker();
    send_sync(sync_delta());
    drain();
    check_held_phase("lost_discard by a time marker");
    expect_pattern("lost_discard by a time marker", "R0 S0 R0 S1 T1");

    use_reserve($urandom);
    repeat (5) send_hit(1);
    send_sync(sync_delta());
    read_records(1);
    send_sync(sync_delta());
    repeat (4) send_hit(1);
    drain();
    check_held_phase("lost_discard by a sync marker");
    expect_pattern("lost_discard by a sync marker", "R0 S0 R0 S1 S0 R0");
  endtask

  // Places after the last sync marker of the reserve, a time marker, a run
  // that a time marker discards (its place merges into the time marker's), a
  // sync marker, a time marker and a run. The last two are counted at the
  // sync marker because four places are kept by then.
  task automatic lost_places();
    use_reserve($urandom);
    send_sync(sync_delta());

    read_records(1);
    send_time_marker();
    send_sync(sync_delta());

    repeat (3) send_hit(1);
    send_sync(sync_delta());
    read_records(1);
    send_time_marker();
    send_sync(sync_delta());

    read_records(1);
    send_sync(sync_delta());
    send_sync(sync_delta());

    read_records(1);
    send_time_marker();
    send_sync(sync_delta());

    repeat (2) send_hit(1);
    send_sync(sync_delta());
    drain();
    check_held_phase("lost_places");
    expect_pattern("lost_places", "R0 S0 R0 S1 T2 T1 S3 T0 R0");
    `NBK_CHECK_EQ(counted_at_newest, 2, "lost_places: counted at the newest place in the model");
  endtask

  task automatic lost_time_markers();
    use_reserve($urandom);
    send_time_marker();
    repeat (4) send_hit(1);
    send_time_marker();
    repeat (3) send_hit(1);
    send_time_marker();
    drain();
    check_held_phase("lost_time_markers");
    expect_pattern("lost_time_markers", "R0 S0 R0 S0 R0");
  endtask

  // Four or eight dropped sync markers bring the epoch bits back to the run's
  // own, and the first record that joins after them saturates the run
  task automatic wrap_joiners();
    logic [ 1:0] epoch;
    logic [31:0] first;

    use_reserve($urandom);
    epoch = phase_epoch;
    first = stamp;
    repeat (3) send_hit(1);
    repeat (4) send_sync(32'd1);
    send_hit(1);
    drain();
    check_held_phase("wrap_joiners by a hit");
    check_last_run("wrap_joiners by a hit", epoch, first, SPAN_MAX, 4);
    expect_pattern("wrap_joiners by a hit", "R0 S0 R0 S0 R4");

    use_reserve($urandom);
    epoch = phase_epoch;
    first = stamp;
    repeat (3) send_hit(1);
    repeat (4) send_sync(32'd1);
    send_run(30, 5);
    drain();
    check_held_phase("wrap_joiners by a channel run");
    check_last_run("wrap_joiners by a channel run", epoch, first, SPAN_MAX, 8);
    expect_pattern("wrap_joiners by a channel run", "R0 S0 R0 S0 R4");

    use_reserve($urandom);
    epoch = phase_epoch;
    first = stamp;
    repeat (2) send_hit(1);
    repeat (8) send_sync(32'd1);
    send_run(10, 2);
    repeat (3) send_hit(1);
    drain();
    check_held_phase("wrap_joiners after eight");
    check_last_run("wrap_joiners after eight", epoch, first, SPAN_MAX, 7);
    expect_pattern("wrap_joiners after eight", "R0 S0 R0 S0 R8");
  endtask

  // Sums at a run and at a sync marker, 0x800 + 0x1000 + 0xFFFFF000 wrapping
  task automatic lost_sums();
    logic [31:0] sum;

    use_reserve($urandom);
    repeat (5) send_hit(1);
    send_sync(32'h800);
    send_sync(32'h1000);
    drain();
    check_held_phase("lost_sums of two at a run");
    expect_pattern("lost_sums of two at a run", "R0 S0 R0 S0 R2");
    expect_sums("lost_sums of two at a run", $sformatf("%08h", 32'h800 + 32'h1000));

    use_reserve($urandom);
    repeat (5) send_hit(1);
    send_sync(32'h800);
    send_sync(32'h1000);
    send_sync(32'hFFFF_F000);
    repeat (2) send_hit(1);
    drain();
    sum = 32'h800 + 32'h1000 + 32'hFFFF_F000;
    check_held_phase("lost_sums of three at a run");
    expect_pattern("lost_sums of three at a run", "R0 S0 R0 S0 R3");
    expect_sums("lost_sums of three at a run", $sformatf("%08h", sum));

    use_reserve($urandom);
    send_sync(32'h800);
    send_sync(32'h1000);
    repeat (4) send_hit(1);
    send_sync(32'hFFFF_F000);
    send_sync(32'h1234_5678);
    repeat (2) send_hit(1);
    drain();
    sum = 32'hFFFF_F000 + 32'h1234_5678;
    check_held_phase("lost_sums at a marker and a run");
    expect_pattern("lost_sums at a marker and a run", "R0 S0 R0 S2 R2");
    expect_sums("lost_sums at a marker and a run", $sformatf("%08h %08h", 32'h800 + 32'h1000, sum));
  endtask

  // Counts of 18, 33 and 16 at one place, modulo 16
  task automatic lost_count_wrap();
    use_reserve($urandom);
    repeat (18) send_sync(32'h0100_0000);
    repeat (3) send_hit(1);
    drain();
    check_held_phase("lost_count_wrap of 18 on a marker");
    expect_pattern("lost_count_wrap of 18 on a marker", "R0 S0 R0 S2 R0");
    expect_sums("lost_count_wrap of 18 on a marker", $sformatf("%08h", 32'(18 * 32'h0100_0000)));

    use_reserve($urandom);
    repeat (4) send_hit(1);
    repeat (33) begin
      send_sync(32'h0800_0000);
      send_hit(1);
    end
    drain();
    check_held_phase("lost_count_wrap of 33 on a run");
    expect_pattern("lost_count_wrap of 33 on a run", "R0 S0 R0 S0 R1");
    expect_sums("lost_count_wrap of 33 on a run", $sformatf("%08h", 32'(33 * 32'h0800_0000)));

    use_reserve($urandom);
    repeat (16) send_sync(32'h10);
    drain();
    check_held_phase("lost_count_wrap of 16 on a marker");
    expect_pattern("lost_count_wrap of 16 on a marker", "R0 S0 R0 S0");
    expect_sums("lost_count_wrap of 16 on a marker", $sformatf("%08h", 32'(16 * 32'h10)));
  endtask

  // Places at the sync marker of the reserve and at three time markers, then
  // two more sync markers dropped, each counted at the newest place
  task automatic lost_fifth_place();
    logic [31:0] delta[6];
    foreach (delta[k]) delta[k] = sync_delta();

    use_reserve($urandom);
    send_sync(delta[0]);
    for (int k = 1; k < 5; k++) begin
      read_records(1);
      send_time_marker();
      send_sync(delta[k]);
    end
    repeat (3) send_hit(1);
    send_sync(delta[5]);
    drain();
    check_held_phase("lost_fifth_place after markers");
    expect_pattern("lost_fifth_place after markers", "R0 S0 R0 S1 T1 T1 T3 T0 R0");
    expect_sums("lost_fifth_place after markers", $sformatf(
                "%08h %08h %08h %08h", delta[0], delta[1], delta[2],
                delta[3] + delta[4] + delta[5]));
    `NBK_CHECK_EQ(counted_at_newest, 2,
                  "lost_fifth_place after markers: counted at the newest place");

    // The newest place is a run written ahead of a time marker
    foreach (delta[k]) delta[k] = sync_delta();
    use_reserve($urandom);
    send_sync(delta[0]);
    for (int k = 1; k < 3; k++) begin
      read_records(1);
      send_time_marker();
      send_sync(delta[k]);
    end
    repeat (3) send_hit(1);
    send_sync(delta[3]);
    send_hit(1);
    read_records(2);
    send_time_marker();
    send_sync(delta[4]);
    drain();
    check_held_phase("lost_fifth_place after a run");
    expect_pattern("lost_fifth_place after a run", "R0 S0 R0 S1 T1 T1 R2 T0");
    expect_sums("lost_fifth_place after a run", $sformatf(
                "%08h %08h %08h %08h", delta[0], delta[1], delta[2], delta[3] + delta[4]));
    `NBK_CHECK_EQ(counted_at_newest, 1,
                  "lost_fifth_place after a run: counted at the newest place");
  endtask

  // A discarded run takes its place back to the record written before it,
  // and merges it into a place already there
  task automatic lost_discard_place();
    logic [31:0] delta[5];
    foreach (delta[k]) delta[k] = sync_delta();

    use_reserve($urandom);
    repeat (5) send_hit(1);
    send_sync(delta[0]);
    repeat (2) send_hit(1);
    read_records(1);
    send_time_marker();
    send_sync(delta[1]);
    drain();
    check_held_phase("lost_discard_place moved");
    expect_pattern("lost_discard_place moved", "R0 S0 R0 S1 T1");
    expect_sums("lost_discard_place moved", $sformatf("%08h %08h", delta[0], delta[1]));

    use_reserve($urandom);
    send_sync(delta[0]);
    repeat (5) send_hit(1);
    send_sync(delta[1]);
    repeat (2) send_hit(1);
    read_records(1);
    send_time_marker();
    send_sync(delta[2]);
    drain();
    check_held_phase("lost_discard_place merged");
    expect_pattern("lost_discard_place merged", "R0 S0 R0 S2 T1");
    expect_sums("lost_discard_place merged", $sformatf("%08h %08h", delta[0] + delta[1], delta[2]));

    use_reserve($urandom);
    send_sync(delta[0]);
    repeat (5) send_hit(1);
    send_sync(delta[1]);
    read_records(1);
    send_sync(delta[2]);
    repeat (3) send_hit(1);
    drain();
    check_held_phase("lost_discard_place merged by a sync marker");
    expect_pattern("lost_discard_place merged by a sync marker", "R0 S0 R0 S2 S0 R0");
    expect_sums("lost_discard_place merged by a sync marker", $sformatf(
                "%08h", delta[0] + delta[1]));

    // The merge leaves three places, so the next sync marker takes a fourth
    use_reserve($urandom);
    send_sync(delta[0]);
    for (int k = 1; k < 3; k++) begin
      read_records(1);
      send_time_marker();
      send_sync(delta[k]);
    end
    repeat (3) send_hit(1);
    send_sync(delta[3]);
    read_records(1);
    send_time_marker();
    send_sync(delta[4]);
    drain();
    check_held_phase("lost_discard_place merged at four places");
    expect_pattern("lost_discard_place merged at four places", "R0 S0 R0 S1 T1 T2 T1");
    expect_sums("lost_discard_place merged at four places", $sformatf(
                "%08h %08h %08h %08h", delta[0], delta[1], delta[2] + delta[3], delta[4]));
    `NBK_CHECK_EQ(counted_at_newest, 0,
                  "lost_discard_place merged at four places: counted at the newest place");
  endtask

  // Random overflows under random back-pressure. The refill of the output
  // stage is not timed by the model, so the places are worked out from the
  // records that came out, whose runs are checked against the records sent.
  int random_syncs_dropped = 0;
  int random_counted_at_newest = 0;
  int random_counts_above_one = 0;
  int random_counts_on_runs = 0;
  int random_counts_wrapped = 0;
  int random_sums_wrapped = 0;
  int random_discards = 0;
  int random_discards_moved = 0;
  int random_discards_merged = 0;
  int random_same_bits_joins = 0;
  int random_channel_run_joins = 0;

  task automatic check_random_round(string name);
    check_lost(name, received);
    `NBK_CHECK_EQ(drop_pulses, traced_drops, $sformatf("%s: BUFFER_DROP events", name));
    `NBK_CHECK_EQ(saturated_pulses, traced_saturations, $sformatf("%s: RUN_SATURATED events", name));
    random_syncs_dropped += syncs_dropped;
    random_counted_at_newest += counted_at_newest;
    random_counts_wrapped += counts_wrapped;
    random_sums_wrapped += sums_wrapped;
    random_discards += traced_discards;
    random_discards_moved += discards_moved;
    random_discards_merged += discards_merged;
    random_same_bits_joins += same_bits_joins;
    random_channel_run_joins += channel_run_joins;
    foreach (lost_expected[j]) begin
      if (lost_expected[j] > 1) random_counts_above_one++;
      if (lost_expected[j] != 0 && is_buffer_run(received[j])) random_counts_on_runs++;
    end
  endtask

  task automatic lost_random_round(int round);
    string name = $sformatf("lost_random round %0d", round);
    int    syncs = 0;
    stamp = $urandom;
    fill(1'b0);
    draining      = 1'b1;
    ready_percent = ($urandom_range(1) == 0) ? $urandom_range(12, 2) : $urandom_range(60, 30);

    repeat (500) begin
      int pick = $urandom_range(99);
      if (pick < 20 && syncs < 120) begin
        send_sync(sync_delta());
        syncs++;
      end else if (pick < 40) begin
        send_time_marker();
        stamp++;
      end else if (pick < 75) begin
        send_hit($urandom_range(4, 1), $urandom_range(8, 1));
      end else if (pick < 85) begin
        send_run($urandom_range(200, 1), $urandom_range(20, 1), 3);
      end else begin
        tick();
      end
    end
    ready_percent = 75;
    drain();
    check_random_round(name);
  endtask

  task automatic lost_random();
    for (int round = 0; round < 6; round++) lost_random_round(round);
    `NBK_CHECK(random_syncs_dropped > 0, "lost_random: no sync marker dropped");
    `NBK_CHECK(random_counted_at_newest > 0, "lost_random: no marker counted at the newest place");
    `NBK_CHECK(random_counts_above_one > 0, "lost_random: no place with more than one marker");
    `NBK_CHECK(random_counts_on_runs > 0, "lost_random: no place on a buffer run");
    $display("lost_random: %0d sync markers dropped, %0d counted at the newest place",
             random_syncs_dropped, random_counted_at_newest);
    $display("lost_random: %0d counts above 1, %0d on runs", random_counts_above_one,
             random_counts_on_runs);
  endtask

  // Jumps that make the sums at a place wrap: the pair 0x800 and 0x1000, a
  // step back, any value, and short forward jumps
  function automatic logic [31:0] mixed_delta();
    case ($urandom_range(9))
      0, 1:    return 32'h0000_0800;
      2, 3:    return 32'h0000_1000;
      4, 5:    return 32'hFFFF_F000;
      6:       return $urandom;
      default: return sync_delta();
    endcase
  endfunction

  function automatic int sync_group();
    int pick = $urandom_range(99);
    if (pick < 55) return 1;
    if (pick < 70) return $urandom_range(3, 2);
    if (pick < 82) return 4;
    if (pick < 90) return 8;
    return $urandom_range(20, 16);
  endfunction

  // Stamps come back after a step back or a wrap, so a record already sent in
  // the phase is drawn again, or left out where nothing can be drawn
  task automatic send_fresh_hit(int samples, int step);
    logic [63:0] data;
    do data = hit_record(stamp, $urandom_range(NBK_NUM_CHANNELS - 1), 0);
    while (sent_set.exists(data));
    for (int s = 0; s < samples; s++) begin
      data[NBK_REC_SAMPLE_HI:NBK_REC_SAMPLE_LO] = 2'(s);
      send(data);
    end
    stamp += 32'(step);
  endtask

  task automatic send_fresh_run(int span, int count);
    if (!sent_set.exists(run_record(stamp, span, count))) send_run(span, count, 3);
    else stamp += 32'(span + 3);
  endtask

  task automatic send_fresh_time_marker();
    logic [31:0] boundary = {stamp[31:NBK_MARKER_SHIFT], NBK_MARKER_SHIFT'(0)};
    if (boundary != stamp) boundary += 32'(1 << NBK_MARKER_SHIFT);
    if (!sent_set.exists(marker_record(NBK_REC_TIME_MARKER, boundary))) send_time_marker();
    else stamp = boundary;
    stamp++;
  endtask

  task automatic lost_mixed_round(int round);
    string name = $sformatf("lost_mixed round %0d", round);
    int    syncs = 0;
    stamp = $urandom;
    fill(1'b0);
    draining      = 1'b1;
    ready_percent = ($urandom_range(2) == 0) ? $urandom_range(60, 30) : $urandom_range(12, 2);

    repeat (600) begin
      int pick = $urandom_range(99);
      if (pick < 10) begin
        repeat (sync_group()) begin
          if (syncs < 120) send_sync(mixed_delta());
          syncs++;
        end
      end else if (pick < 30) begin
        send_fresh_time_marker();
      end else if (pick < 68) begin
        send_fresh_hit($urandom_range(4, 1), $urandom_range(8, 1));
      end else if (pick < 82) begin
        send_fresh_run($urandom_range(200, 1), $urandom_range(20, 1));
      end else begin
        tick();
      end
    end
    ready_percent = 75;
    drain();
    check_random_round(name);
  endtask

  task automatic lost_mixed();
    for (int round = 0; round < 80; round++) lost_mixed_round(round);
    `NBK_CHECK(random_counted_at_newest > 0, "lost_mixed: no marker counted at the newest place");
    `NBK_CHECK(random_counts_wrapped > 0, "lost_mixed: no count past 15");
    `NBK_CHECK(random_sums_wrapped > 0, "lost_mixed: no sum past 2^32");
    `NBK_CHECK(random_discards_moved > 0, "lost_mixed: no discarded run with a place");
    `NBK_CHECK(random_discards_merged > 0, "lost_mixed: no discarded run merged into a place");
    `NBK_CHECK(random_same_bits_joins > 0, "lost_mixed: no run joined with its own epoch bits");
    `NBK_CHECK(random_channel_run_joins > 0, "lost_mixed: no channel run joined after a sync drop");
    $display("lost_mixed: %0d sync markers dropped, %0d counted at the newest place",
             random_syncs_dropped, random_counted_at_newest);
    $display("lost_mixed: %0d counts and %0d sums wrapped", random_counts_wrapped,
             random_sums_wrapped);
    $display("lost_mixed: %0d discarded runs, %0d with a place, %0d of them merged",
             random_discards, random_discards_moved, random_discards_merged);
    $display("lost_mixed: %0d runs joined with their own epoch bits, %0d by a channel run",
             random_same_bits_joins, random_channel_run_joins);
  endtask

  string test_name = "fold_run";

  initial begin
    void'($value$plusargs("test=%s", test_name));
    void'($urandom(nbk_tb_pkg::tb_seed()));
    repeat (8) tick();
    rst = 1'b0;
    repeat (4) tick();

    case (test_name)
      "fold_run": begin
        hits_then_channel_run();
        channel_run_first();
        mixed_joiners();
        span_saturation();
        span_saturated_by_last_run();
        count_saturation();
        across_wrap();
        late_joiners();
      end
      "epoch_above": epoch_above();
      "epoch_below": epoch_below();
      "epoch_channel_run": epoch_channel_run();
      "marker_keeps_run": marker_keeps_run();
      "epoch_wrap": epoch_wrap();
      "lost_run": lost_run();
      "lost_last": lost_last();
      "lost_counts": lost_counts();
      "lost_discard": lost_discard();
      "lost_places": lost_places();
      "lost_time_markers": lost_time_markers();
      "lost_random": lost_random();
      "wrap_joiners": wrap_joiners();
      "lost_sums": lost_sums();
      "lost_count_wrap": lost_count_wrap();
      "lost_fifth_place": lost_fifth_place();
      "lost_discard_place": lost_discard_place();
      "lost_mixed": lost_mixed();
      default: `NBK_ERROR($sformatf("unknown test %s", test_name));
    endcase

    `NBK_FINISH;
  end

endmodule
