// Hit buffer overflow: hits and channel runs folded into the pending buffer run
`timescale 1ns / 1ps
`include "nbk_tb.svh"

module nbk_buffer_tb;
  `include "nbk_defs.vh"

  localparam integer RUN_ROOM = 16;
  localparam integer FILL_RECORDS = 2056;
  localparam integer SPAN_MAX = (1 << NBK_RUN_SPAN_W) - 1;
  localparam integer COUNT_MAX = (1 << NBK_RUN_COUNT_W) - 1;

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
  logic                 oldest_valid;
  logic [         31:0] oldest_stamp;
  logic [          1:0] oldest_epoch;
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
      .oldest_valid       (oldest_valid),
      .oldest_stamp       (oldest_stamp),
      .oldest_epoch       (oldest_epoch),
      .buf_drop_event     (drop_event),
      .run_saturated_event(saturated_event),
      .level              (level)
  );

  nbk_tb_watchdog #(.DEFAULT_CYCLES(300000)) watchdog (.clk(clk));

  // Phase state
  logic [NBK_REC_W-1:0] sent                 [$];
  logic [NBK_REC_W-1:0] received             [$];
  int                   drop_pulses = 0;
  int                   saturated_pulses = 0;
  bit                   draining = 1'b0;
  int                   ready_percent = 75;
  bit                   held = 1'b0;
  logic [NBK_REC_W-1:0] held_data;
  logic [          1:0] phase_epoch = 2'd0;
  logic [         31:0] stamp = '0;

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

  // Buffer run made of sent[first_index .. end_index - 1]
  function automatic logic [63:0] fold(int first_index, int end_index, output bit saturated);
    logic   [31:0] first = '0;
    logic   [31:0] last = '0;
    logic   [ 1:0] epoch = '0;
    longint        count = 0;
    logic   [31:0] distance;
    longint        span;
    bit            open = 1'b0;
    for (int i = first_index; i < end_index; i++) begin
      logic [63:0] data = sent[i];
      logic [31:0] value = data[NBK_REC_STAMP_HI:NBK_REC_STAMP_LO];
      logic [31:0] item_last = value;
      if (!starts_item(data)) continue;
      if (kind_of(data) == NBK_REC_RUN) begin
        item_last = value + 32'(data[NBK_REC_SPAN_HI:NBK_REC_SPAN_LO]);
        count += longint'(data[NBK_REC_COUNT_HI:NBK_REC_COUNT_LO]);
      end else begin
        count += 1;
      end
      if (!open) begin
        first = value;
        last  = item_last;
        epoch = data[NBK_REC_EPOCH_HI:NBK_REC_EPOCH_LO];
        open  = 1'b1;
      end else if (int'(item_last - last) > 0) begin
        last = item_last;
      end
    end
    distance  = last - first;
    span      = longint'({32'd0, distance});
    saturated = span > longint'(SPAN_MAX) || count > longint'(COUNT_MAX);
    if (span > longint'(SPAN_MAX)) span = longint'(SPAN_MAX);
    if (count > longint'(COUNT_MAX)) count = longint'(COUNT_MAX);
    fold                                    = '0;
    fold[NBK_REC_KIND_HI:NBK_REC_KIND_LO]   = NBK_REC_RUN;
    fold[NBK_REC_EPOCH_HI:NBK_REC_EPOCH_LO] = epoch;
    fold[NBK_REC_STAMP_HI:NBK_REC_STAMP_LO] = first;
    fold[NBK_REC_BUFFER_RUN]                = 1'b1;
    fold[NBK_REC_SPAN_HI:NBK_REC_SPAN_LO]   = NBK_RUN_SPAN_W'(span);
    fold[NBK_REC_COUNT_HI:NBK_REC_COUNT_LO] = NBK_RUN_COUNT_W'(count);
  endfunction

  // One cycle: sample at the falling edge, then drive for the next rising edge
  task automatic tick();
    @(negedge clk);
    if (drop_event === 1'b1) drop_pulses++;
    if (saturated_event === 1'b1) saturated_pulses++;
    if (!rst && out_valid !== 1'b0 && out_valid !== 1'b1) `NBK_ERROR("m_rec_valid unknown");
    if (held)
      `NBK_CHECK(out_valid === 1'b1 && out_data === held_data,
                 "output record changed or withdrawn before it was taken");
    out_ready = draining && ($urandom_range(99) < ready_percent);
    if (out_valid === 1'b1 && out_ready) received.push_back(out_data);
    held      = out_valid === 1'b1 && !out_ready;
    held_data = out_data;
    in_valid  = 1'b0;
  endtask

  task automatic send(logic [63:0] data);
    tick();
    in_valid = 1'b1;
    in_data  = data;
    sent.push_back(data);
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

  // Buffer held from empty until it drops
  task automatic fill(bit with_runs);
    sent.delete();
    received.delete();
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
    if (saturated)
      `NBK_CHECK(saturated_pulses > 0, $sformatf("%s: no RUN_SATURATED for a saturated run", name));
    else `NBK_CHECK_EQ(saturated_pulses, 0, $sformatf("%s: RUN_SATURATED pulses", name));

    $display("%s: %0d taken, run of %0d records (%0d hits, %0d channel runs), span %0d, count %0d",
             name, run_index, resume - run_index, dropped_hits, dropped_runs,
             received[run_index][NBK_REC_SPAN_HI:NBK_REC_SPAN_LO],
             received[run_index][NBK_REC_COUNT_HI:NBK_REC_COUNT_LO]);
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

  initial begin
    void'($urandom(nbk_tb_pkg::tb_seed()));
    repeat (8) tick();
    rst = 1'b0;
    repeat (4) tick();

    hits_then_channel_run();
    channel_run_first();
    mixed_joiners();
    span_saturation();
    span_saturated_by_last_run();
    count_saturation();
    across_wrap();
    late_joiners();

    `NBK_FINISH;
  end

endmodule
