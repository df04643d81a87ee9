// Directed test of nbk_hit_buffer: random traffic, then the buffer held full
module nbk_buffer_design_tb;

  `include "nbk_tb.svh"
  `include "nbk_defs.vh"

  localparam int RANDOM_RECORDS = 3000;
  localparam int FLOOD_HITS = 2100;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #5 clk = ~clk;

  nbk_tb_watchdog #(.DEFAULT_CYCLES(200000)) u_watchdog (.clk(clk));

  logic                  s_rec_valid = 1'b0;
  logic [NBK_REC_W-1:0]  s_rec_data = '0;
  logic [10:0]           run_room = 11'd16;
  logic                  m_rec_valid;
  logic                  m_rec_ready = 1'b0;
  logic [NBK_REC_W-1:0]  m_rec_data;
  logic [3:0]            m_rec_lost;
  logic [31:0]           m_rec_lost_delta;
  logic                  oldest_valid;
  logic [31:0]           oldest_stamp;
  logic [1:0]            oldest_epoch;
  logic                  buf_drop_event;
  logic                  run_saturated_event;
  logic [11:0]           level;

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
      .oldest_stamp       (oldest_stamp),
      .oldest_epoch       (oldest_epoch),
      .buf_drop_event     (buf_drop_event),
      .run_saturated_event(run_saturated_event),
      .level              (level)
  );

  // Records
  function automatic logic [63:0] make_hit(int channel, logic [31:0] stamp, int sample,
                                           logic [1:0] epoch);
    logic [63:0] record = '0;
    record[NBK_REC_KIND_HI:NBK_REC_KIND_LO] = NBK_REC_HIT;
    record[NBK_REC_EPOCH_HI:NBK_REC_EPOCH_LO] = epoch;
    record[NBK_REC_STAMP_HI:NBK_REC_STAMP_LO] = stamp;
    record[NBK_REC_CHANNEL_HI:NBK_REC_CHANNEL_LO] = channel[5:0];
    record[NBK_REC_CODE_HI:NBK_REC_CODE_LO] = 8'($urandom);
    record[NBK_REC_SAMPLE_HI:NBK_REC_SAMPLE_LO] = sample[1:0];
    return record;
  endfunction

  function automatic logic [63:0] make_marker(logic [1:0] kind, logic [31:0] stamp,
                                              logic [1:0] epoch);
    logic [63:0] record = '0;
    record[NBK_REC_KIND_HI:NBK_REC_KIND_LO] = kind;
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

  // Everything sent, in order, and the driver's queue (one record a cycle)
  logic [63:0] sent[$];
  logic [63:0] to_drive[$];

  always @(posedge clk) begin
    if (to_drive.size() != 0) begin
      s_rec_valid <= 1'b1;
      s_rec_data  <= to_drive.pop_front();
    end else begin
      s_rec_valid <= 1'b0;
    end
  end

  task automatic send(logic [63:0] record);
    sent.push_back(record);
    to_drive.push_back(record);
    @(posedge clk);
  endtask

  // Scoreboard. A buffer run stands for the hits it replaced, first stamp,
  // span and count as the hit buffer rules give them; every other record must
  // be the next one sent.
  int unsigned next_in = 0;
  int unsigned run_records = 0;
  int unsigned run_hits = 0;
  int unsigned markers_skipped = 0;
  int unsigned drop_events = 0;
  int unsigned delivered_hits_before_run = 0;
  bit          seen_run = 1'b0;

  always @(posedge clk) begin
    if (!rst && buf_drop_event) drop_events++;
    if (!rst && m_rec_valid && m_rec_ready) check_output(m_rec_data);
  end

  task automatic check_output(logic [63:0] record);
    if (kind_of(record) == NBK_REC_RUN && record[NBK_REC_BUFFER_RUN]) begin
      int unsigned count = 32'(record[NBK_REC_COUNT_HI:NBK_REC_COUNT_LO]);
      int unsigned units = 0;
      logic [31:0] first = 'x;
      logic [31:0] last = 'x;
      run_records++;
      seen_run = 1'b1;
      while (units < count && next_in < sent.size()) begin
        logic [63:0] skipped = sent[next_in];
        if (is_marker(skipped)) begin
          markers_skipped++;
        end else begin
          if (kind_of(skipped) == NBK_REC_RUN ||
              skipped[NBK_REC_SAMPLE_HI:NBK_REC_SAMPLE_LO] == 0) begin
            units++;
            if (units == 1) first = stamp_of(skipped);
          end
          last = stamp_of(skipped);
        end
        next_in++;
      end
      // Later samples of the last dropped hit go with it
      while (next_in < sent.size() && kind_of(sent[next_in]) == NBK_REC_HIT &&
             sent[next_in][NBK_REC_SAMPLE_HI:NBK_REC_SAMPLE_LO] != 0) begin
        next_in++;
      end
      `NBK_CHECK_EQ(units, count, "hits covered by the buffer run");
      `NBK_CHECK_EQ(stamp_of(record), first, "buffer run first stamp");
      `NBK_CHECK_EQ(32'(record[NBK_REC_SPAN_LO+:10]), last - first, "buffer run span");
      run_hits += count;
    end else begin
      if (next_in >= sent.size()) begin
        `NBK_ERROR("record delivered that was never sent");
      end else begin
        `NBK_CHECK_EQ(record, sent[next_in], "delivered record");
        if (!seen_run && kind_of(record) == NBK_REC_HIT) delivered_hits_before_run++;
        next_in++;
      end
    end
  endtask

  int unsigned seed;
  logic [31:0] stamp_now = 32'h0000_1000;

  task automatic send_hit_group(int samples, int channel);
    for (int sample = 0; sample < samples; sample++) begin
      send(make_hit(channel, stamp_now, sample, 2'd0));
    end
    stamp_now += 1 + ($urandom % 3);
  endtask

  initial begin
    seed = nbk_tb_pkg::tb_seed();
    void'($urandom(seed));
    repeat (5) @(posedge clk);
    rst <= 1'b0;
    @(posedge clk);

    // Random traffic well inside the drain rate
    fork
      begin
        for (int index = 0; index < RANDOM_RECORDS; index++) begin
          if ($urandom % 100 < 5) begin
            send(make_marker(NBK_REC_TIME_MARKER, stamp_now, 2'd0));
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
    `NBK_CHECK_EQ(next_in, sent.size(), "records delivered after random traffic");
    `NBK_CHECK_EQ(run_records, 0, "buffer runs without overflow");
    `NBK_CHECK_EQ(level, 12'd0, "level when empty");

    // Flood with the output held: the buffer fills, hits go into runs, and a
    // time marker and a sync marker still get in
    m_rec_ready <= 1'b0;
    begin
      automatic int unsigned first_unread = next_in;
      for (int index = 0; index < FLOOD_HITS; index++) send_hit_group(1, index % 64);
      repeat (5) @(posedge clk);
      `NBK_CHECK(oldest_valid, "oldest valid while held");
      `NBK_CHECK_EQ(oldest_stamp, stamp_of(sent[first_unread]), "oldest stamp while held");
      `NBK_CHECK(level >= 12'd2040, "buffer full while held");
    end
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

    $display("records sent %0d, buffer runs %0d, hits in runs %0d, hits stored before the first run %0d",
             sent.size(), run_records, run_hits, delivered_hits_before_run);
    `NBK_CHECK_EQ(next_in, sent.size(), "every record sent is accounted for");
    `NBK_CHECK_EQ(run_records, 3, "buffer runs written");
    `NBK_CHECK_EQ(markers_skipped, 0, "markers lost");
    `NBK_CHECK_EQ(drop_events, run_hits, "drop events against hits in runs");
    `NBK_CHECK(delivered_hits_before_run >= 2044 - 1, "hits stored before the first run");
    `NBK_CHECK_EQ(level, 12'd0, "level after draining");
    `NBK_FINISH;
  end

endmodule
