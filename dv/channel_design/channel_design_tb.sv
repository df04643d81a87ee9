// Channel smoke test: asynchronous discriminator pulses, a behavioural ADC
// and a stalling reader, against a cycle model of the hit sequence rules
module nbk_channel_design_tb;

  `include "nbk_tb.svh"
  `include "nbk_defs.vh"

  localparam int PERIOD = 10;
  localparam longint HISTORY = 8;

  logic clk = 1'b0;
  always #(PERIOD / 2) clk = ~clk;

  nbk_tb_watchdog u_watchdog (.clk(clk));

  // DUT
  logic                   rst = 1'b1;
  logic                   disc = 1'b0;
  wire                    adc_start;
  logic                   adc_done;
  logic [ NBK_CODE_W-1:0] adc_code;
  logic                   enable;
  logic                   src_self;
  logic                   src_cross;
  logic                   src_periodic;
  logic                   inject_enable;
  logic [            1:0] samples;
  logic [            7:0] holdoff;
  logic [            7:0] conv_timeout;
  logic [    NBK_H_W-1:0] horizon;
  logic [ NBK_TIME_W-1:0] edge_time;
  logic [NBK_EPOCH_W-1:0] edge_epoch;
  logic                   cross_fire;
  logic [ NBK_TIME_W-1:0] cross_time;
  logic [NBK_EPOCH_W-1:0] cross_epoch;
  logic                   force_fire;
  logic [ NBK_TIME_W-1:0] force_time;
  logic [NBK_EPOCH_W-1:0] force_epoch;
  logic                   inject_fire;
  logic [ NBK_TIME_W-1:0] inject_time;
  logic [NBK_EPOCH_W-1:0] inject_epoch;
  logic [ NBK_CODE_W-1:0] inject_code;
  wire                    edge_seen;
  wire                    head_valid;
  logic                   head_ready;
  wire  [  NBK_ENT_W-1:0] head_data;
  wire                    hit_event;
  wire                    drop_event;
  wire                    timeout_event;
  wire                    late_done_event;
  wire                    run_saturated_event;

  nbk_channel dut (
      .clk                (clk),
      .rst                (rst),
      .disc               (disc),
      .adc_start          (adc_start),
      .adc_done           (adc_done),
      .adc_code           (adc_code),
      .enable             (enable),
      .src_self           (src_self),
      .src_cross          (src_cross),
      .src_periodic       (src_periodic),
      .inject_enable      (inject_enable),
      .samples            (samples),
      .holdoff            (holdoff),
      .conv_timeout       (conv_timeout),
      .horizon            (horizon),
      .edge_time          (edge_time),
      .edge_epoch         (edge_epoch),
      .cross_fire         (cross_fire),
      .cross_time         (cross_time),
      .cross_epoch        (cross_epoch),
      .force_fire         (force_fire),
      .force_time         (force_time),
      .force_epoch        (force_epoch),
      .inject_fire        (inject_fire),
      .inject_time        (inject_time),
      .inject_epoch       (inject_epoch),
      .inject_code        (inject_code),
      .edge_seen          (edge_seen),
      .m_head_valid       (head_valid),
      .m_head_ready       (head_ready),
      .m_head_data        (head_data),
      .hit_event          (hit_event),
      .drop_event         (drop_event),
      .timeout_event      (timeout_event),
      .late_done_event    (late_done_event),
      .run_saturated_event(run_saturated_event)
  );

  // Time: cycle n runs from rising edge n to rising edge n + 1
  longint        cycle = 0;
  logic   [31:0] tile_of        [longint];
  logic   [ 1:0] epoch_of       [longint];
  logic   [31:0] tile;
  logic   [ 1:0] epoch;

  // Discriminator edges, by the cycle they happened in
  bit            disc_edge_in   [longint];
  bit            disc_busy = 0;

  // Test knobs
  int            run_cycles;
  int            stall_percent;
  bit            adc_prompt = 0;
  int            sync_cycle;

  // Model of the channel
  typedef struct {
    bit          run;
    logic [31:0] stamp;
    logic [1:0]  epoch;
    int          samples;
    logic [31:0] codes;
    int          count;
    int          span;
  } entry_t;

  entry_t             model_fifo            [$];
  bit                 seq_busy = 0;
  longint             seq_start_cycle;
  longint             seq_deadline_cycle;
  int                 seq_conv_limit;
  logic        [31:0] seq_stamp;
  logic        [ 1:0] seq_epoch;
  int                 seq_target;
  int                 seq_taken;
  logic        [31:0] seq_codes;
  longint             idle_from = 0;
  bit                 expect_start_next = 0;

  bit                 run_open = 0;
  bit                 run_saturated = 0;
  entry_t             run_entry;

  bit                 inject_pending = 0;
  longint             inject_fire_cycle;
  logic        [31:0] inject_stamp;
  logic        [ 1:0] inject_epoch_held;
  logic        [ 7:0] inject_code_held;

  // Injection stamp and code as the channel array holds them: the bench
  // fires with these, and the held inputs follow one cycle later
  logic        [31:0] fire_time;
  logic        [ 1:0] fire_epoch;
  logic        [ 7:0] fire_code;
  bit                 fire_hold = 0;

  // ADC: one answer per start, possibly never, cancelled by the next start
  longint             adc_answer_cycle = -1;
  logic        [ 7:0] adc_answer_code;

  // Totals for the closing line
  int unsigned        hits_taken = 0;
  int unsigned        entries_read = 0;
  int unsigned        drops = 0;
  int unsigned        aborts = 0;
  int unsigned        lates = 0;
  int unsigned        runs_read = 0;
  int unsigned        injections = 0;
  int unsigned        saturations = 0;
  int unsigned        deadline_aborts = 0;
  int unsigned        deadline_samples = 0;

  function automatic bit not_newer(logic [31:0] stamp_a, logic [1:0] epoch_a, logic [31:0] stamp_b,
                                   logic [1:0] epoch_b);
    logic signed [31:0] difference = stamp_b - stamp_a;
    if (epoch_a != epoch_b) return epoch_a != epoch_b + 2'd1;
    return difference >= 0;
  endfunction

  function automatic logic [NBK_ENT_W-1:0] pack(entry_t item);
    logic [NBK_ENT_W-1:0] value = '0;
    value[NBK_ENT_RUN]                       = item.run;
    value[NBK_ENT_STAMP_HI:NBK_ENT_STAMP_LO] = item.stamp;
    value[NBK_ENT_EPOCH_HI:NBK_ENT_EPOCH_LO] = item.epoch;
    if (item.run) begin
      value[NBK_ENT_PAYLOAD_LO+:NBK_RUN_SPAN_W] = NBK_RUN_SPAN_W'(item.span);
      value[NBK_ENT_COUNT_HI:NBK_ENT_COUNT_LO]  = 10'(item.count);
    end else begin
      value[NBK_ENT_NSAMP_HI:NBK_ENT_NSAMP_LO]     = 2'(item.samples - 1);
      value[NBK_ENT_PAYLOAD_HI:NBK_ENT_PAYLOAD_LO] = item.codes;
    end
    return value;
  endfunction

  // One cycle of the model, from the inputs the DUT saw in that cycle. It
  // returns the events the DUT must have pulsed.
  task automatic model_cycle(output bit want_start, output bit want_hit, output bit want_drop,
                             output bit want_timeout, output bit want_late,
                             output bit want_saturated, output bit want_edge);
    bit            rise = disc_edge_in.exists(cycle - 2);
    bit            idle = !seq_busy && cycle >= idle_from;
    bit            cross_go;
    bit            self_go;
    bit            force_go;
    bit            start;
    logic   [31:0] start_stamp;
    logic   [ 1:0] start_epoch;
    longint        stamp_cycle;
    bit            item_valid = 0;
    entry_t        item;
    bit            was_busy = seq_busy;
    logic   [31:0] was_stamp = seq_stamp;
    logic   [ 1:0] was_epoch = seq_epoch;
    int            count_now = model_fifo.size();

    want_hit       = 0;
    want_drop      = 0;
    want_timeout   = 0;
    want_late      = 0;
    want_saturated = 0;
    want_edge      = rise && enable;

    // Conversion in progress
    if (seq_busy) begin
      bit sample = adc_done && cycle > seq_start_cycle;
      bit abort;
      want_late = adc_done && !sample;
      if (sample) begin
        seq_codes[8*seq_taken+:8] = adc_code;
        seq_taken++;
      end
      abort = !sample && (cycle - seq_start_cycle >= longint'(seq_conv_limit) ||
                          cycle >= seq_deadline_cycle);
      if (abort && cycle >= seq_deadline_cycle) deadline_aborts++;
      if (sample && cycle == seq_deadline_cycle) deadline_samples++;
      want_timeout = abort;
      if (abort || (sample && seq_taken == seq_target)) begin
        seq_busy  = 0;
        idle_from = cycle + 1 + longint'(holdoff);
        if (seq_taken > 0) begin
          item_valid = 1;
          item       = '{0, seq_stamp, seq_epoch, seq_taken, seq_codes, 0, 0};
          hits_taken++;
        end
        if (abort) aborts++;
      end else if (sample) begin
        seq_start_cycle = cycle + 1;
        seq_conv_limit  = int'(conv_timeout);
      end
    end else begin
      want_late = adc_done;
    end
    if (want_late) lates++;

    // Start of a sequence, the oldest stamp first
    cross_go = idle && enable && src_cross && cross_fire;
    self_go  = idle && enable && src_self && rise;
    force_go = idle && enable && src_periodic && force_fire;
    start    = cross_go || self_go || force_go;
    if (cross_go) begin
      stamp_cycle = cycle - 3;
      start_stamp = cross_time;
      start_epoch = cross_epoch;
    end else if (self_go) begin
      stamp_cycle = cycle - 2;
      start_stamp = tile_of[cycle-2];
      start_epoch = epoch_of[cycle-2];
    end else begin
      stamp_cycle = cycle;
      start_stamp = force_time;
      start_epoch = force_epoch;
    end
    want_start = start;
    if (start) begin
      seq_busy           = 1;
      seq_start_cycle    = cycle + 1;
      seq_conv_limit     = int'(conv_timeout);
      seq_deadline_cycle = stamp_cycle + longint'(horizon) - 3;
      seq_stamp          = start_stamp;
      seq_epoch          = start_epoch;
      seq_target         = int'(samples) + 1;
      seq_taken          = 0;
      seq_codes          = '0;
    end

    // Injection, after every sequence with an older or equal stamp. Two
    // cycles after the injection it goes only if the channel stays busy into
    // the next cycle, because a cross trigger with the injection's own stamp
    // can still start a sequence then.
    if (inject_pending && !item_valid && cycle >= inject_fire_cycle + 2 &&
        (cycle >= inject_fire_cycle + 3 || seq_busy) && !(was_busy && not_newer(
            was_stamp, was_epoch, inject_stamp, inject_epoch_held
        )) && !(start && not_newer(
            start_stamp, start_epoch, inject_stamp, inject_epoch_held
        ))) begin
      item_valid     = 1;
      item           = '{0, inject_stamp, inject_epoch_held, 1, {24'd0, inject_code_held}, 0, 0};
      inject_pending = 0;
      injections++;
    end
    if (inject_fire) begin
      inject_pending    = inject_enable;
      inject_fire_cycle = cycle;
      inject_stamp      = fire_time;
      inject_epoch_held = fire_epoch;
      inject_code_held  = fire_code;
    end

    // FIFO write: an open run goes first once two entries are free
    if (item_valid && (run_open || count_now == NBK_CHANNEL_FIFO_DEPTH)) begin
      want_drop = 1;
      drops++;
      if (!run_open) begin
        run_open      = 1;
        run_saturated = 0;
        run_entry     = '{1, item.stamp, item.epoch, 0, '0, 1, 0};
      end else begin
        logic [31:0] offset = item.stamp - run_entry.stamp;
        bit          clipped = 0;
        if (run_entry.count == 1023) clipped = 1;
        else run_entry.count++;
        if (item.epoch != run_entry.epoch || offset > 32'((1 << NBK_RUN_SPAN_W) - 1)) begin
          run_entry.span = (1 << NBK_RUN_SPAN_W) - 1;
          clipped        = 1;
        end else begin
          run_entry.span = int'(offset);
        end
        want_saturated = clipped && !run_saturated;
        if (want_saturated) saturations++;
        if (clipped) run_saturated = 1;
      end
      item_valid = 0;
    end
    if (run_open && count_now <= NBK_CHANNEL_FIFO_DEPTH - 2) begin
      model_fifo.push_back(run_entry);
      run_open = 0;
    end else if (item_valid) begin
      model_fifo.push_back(item);
      want_hit = 1;
    end
  endtask

  // Checks of one cycle, then the inputs of the next
  always @(posedge clk) begin
    bit want_start, want_hit, want_drop, want_timeout, want_late, want_saturated, want_edge;
    if (!rst) begin
      // Reader, against the FIFO contents before this cycle's write
      `NBK_CHECK_EQ(head_valid, model_fifo.size() != 0, "m_head_valid");
      if (head_valid && model_fifo.size() != 0) begin
        `NBK_CHECK_EQ(head_data, pack(model_fifo[0]), "m_head_data");
      end
      model_cycle(want_start, want_hit, want_drop, want_timeout, want_late, want_saturated,
                  want_edge);
      if (head_valid && head_ready && model_fifo.size() != 0) begin
        if (model_fifo[0].run) runs_read++;
        void'(model_fifo.pop_front());
        entries_read++;
      end
      `NBK_CHECK_EQ(adc_start, expect_start_next, "adc_start");
      expect_start_next = want_start || (seq_busy && seq_start_cycle == cycle + 1);
      `NBK_CHECK_EQ(edge_seen, want_edge, "edge_seen");
      `NBK_CHECK_EQ(hit_event, want_hit, "hit_event");
      `NBK_CHECK_EQ(drop_event, want_drop, "drop_event");
      `NBK_CHECK_EQ(timeout_event, want_timeout, "timeout_event");
      `NBK_CHECK_EQ(late_done_event, want_late, "late_done_event");
      `NBK_CHECK_EQ(run_saturated_event, want_saturated, "run_saturated_event");

      // ADC: answer the start seen in this cycle
      if (adc_start) begin
        int pick;
        pick = $urandom_range(99);
        if (adc_prompt || pick < 75) adc_answer_cycle = cycle + longint'($urandom_range(8, 1));
        else if (pick < 90) adc_answer_cycle = cycle + longint'($urandom_range(40, 9));
        else adc_answer_cycle = -1;
        adc_answer_code = 8'($urandom());
      end
    end

    // Next cycle
    cycle++;
    if (cycle == longint'(sync_cycle)) begin
      tile  = tile + 32'($urandom_range(100000, 2));
      epoch = epoch + 2'd1;
    end else begin
      tile = tile + 1;
    end
    tile_of[cycle]  = tile;
    epoch_of[cycle] = epoch;
    tile_of.delete(cycle - HISTORY);
    epoch_of.delete(cycle - HISTORY);
    disc_edge_in.delete(cycle - HISTORY);
    edge_time  <= tile_of.exists(cycle - 2) ? tile_of[cycle-2] : '0;
    edge_epoch <= epoch_of.exists(cycle - 2) ? epoch_of[cycle-2] : '0;

    adc_done   <= 1'b0;
    adc_code   <= 8'($urandom());
    if (adc_answer_cycle == cycle) begin
      adc_done <= 1'b1;
      adc_code <= adc_answer_code;
    end else if (!seq_busy && !expect_start_next && $urandom_range(199) == 0) begin
      adc_done <= 1'b1;
    end

    // Cross trigger from another channel's edge three cycles back
    cross_fire  <= 1'b0;
    force_fire  <= 1'b0;
    inject_fire <= 1'b0;
    if (cycle > HISTORY && $urandom_range(99) < 2) begin
      cross_fire  <= 1'b1;
      cross_time  <= tile_of[cycle-3];
      cross_epoch <= epoch_of[cycle-3];
    end
    if ($urandom_range(299) == 0) begin
      force_fire  <= 1'b1;
      force_time  <= tile;
      force_epoch <= epoch;
    end
    if (fire_hold) begin
      inject_time  <= fire_time;
      inject_epoch <= fire_epoch;
      inject_code  <= fire_code;
      fire_hold = 0;
    end
    if ($urandom_range(499) == 0) begin
      inject_fire <= 1'b1;
      fire_time  = tile;
      fire_epoch = epoch;
      fire_code  = 8'($urandom());
      fire_hold  = 1;
    end

    head_ready <= ($urandom_range(99) >= stall_percent);
  end

  // Discriminator pulses at random points inside a cycle, high and low for
  // at least three cycles
  initial begin
    forever begin
      @(posedge clk);
      if (!rst && $urandom_range(99) < 8) begin
        repeat ($urandom_range(PERIOD - 1, 1)) #1;
        disc                = 1'b1;
        disc_edge_in[cycle] = 1;
        repeat ($urandom_range(6, 3)) @(posedge clk);
        repeat ($urandom_range(PERIOD - 1, 1)) #1;
        disc = 1'b0;
        repeat ($urandom_range(6, 3)) @(posedge clk);
      end
    end
  end

  // Configuration phases, changed only between sequences
  task automatic configure(int phase);
    wait (!seq_busy && !inject_pending && cycle >= idle_from);
    enable        <= 1'b1;
    src_self      <= 1'b1;
    src_cross     <= 1'($urandom_range(1));
    src_periodic  <= 1'($urandom_range(1));
    inject_enable <= 1'b1;
    samples       <= 2'($urandom_range(3));
    holdoff       <= 8'($urandom_range(6));
    conv_timeout  <= 8'($urandom_range(20, 6));
    horizon       <= 16'($urandom_range(60, 12));
    stall_percent = (phase % 3 == 2) ? 99 : $urandom_range(40);
  endtask

  initial begin
    int unsigned seed;
    int          phases;
    int          saturate_cycles;
    seed = nbk_tb_pkg::tb_seed();
    void'($urandom(seed));
    if (!$value$plusargs("cycles=%d", run_cycles)) run_cycles = 40000;
    if (!$value$plusargs("sync=%d", sync_cycle)) sync_cycle = run_cycles * 11 / 24;
    phases = 12;
    if (!$value$plusargs("saturate=%d", saturate_cycles)) saturate_cycles = 25000;

    tile          = 32'hFFFF_FFFF - 32'($urandom_range(run_cycles / 4, 100));
    epoch         = 2'd3;
    tile_of[0]    = tile;
    epoch_of[0]   = epoch;
    edge_time     = tile;
    edge_epoch    = epoch;
    adc_done      = 1'b0;
    adc_code      = '0;
    cross_fire    = 1'b0;
    cross_time    = '0;
    cross_epoch   = '0;
    force_fire    = 1'b0;
    force_time    = '0;
    force_epoch   = '0;
    inject_fire   = 1'b0;
    inject_time   = '0;
    inject_epoch  = '0;
    inject_code   = '0;
    head_ready    = 1'b0;
    enable        = 1'b1;
    src_self      = 1'b1;
    src_cross     = 1'b0;
    src_periodic  = 1'b0;
    inject_enable = 1'b0;
    samples       = '0;
    holdoff       = 8'd4;
    conv_timeout  = 8'd12;
    horizon       = 16'd40;
    stall_percent = 0;
    $display("channel_design: seed %0d, %0d cycles", seed, run_cycles);

    repeat (4) @(posedge clk);
    rst <= 1'b0;
    for (int phase = 0; phase < phases; phase++) begin
      configure(phase);
      repeat (run_cycles / phases) @(posedge clk);
    end

    // A reader stalled long enough for a run to reach its largest count
    configure(0);
    samples <= '0;
    holdoff <= '0;
    stall_percent = 100;
    adc_prompt    = 1;
    repeat (saturate_cycles) @(posedge clk);
    stall_percent = 0;
    repeat (1000) @(posedge clk);

    $display("channel_design: %0d hits, %0d injections, %0d drops, %0d aborts, %0d late",
             hits_taken, injections, drops, aborts, lates);
    $display("channel_design: %0d aborts at the deadline, %0d samples in the deadline cycle",
             deadline_aborts, deadline_samples);
    $display("channel_design: %0d entries read, %0d of them runs, %0d saturated joins",
             entries_read, runs_read, saturations);
    `NBK_CHECK(
        hits_taken > 100 && drops > 10 && aborts > 10 && runs_read > 2 && injections > 2 &&
               saturations > 0,
        "too few hits, drops, aborts, runs, injections or saturations");
    `NBK_FINISH;
  end

endmodule
