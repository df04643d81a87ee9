// Channel smoke and fine-time tests: asynchronous discriminator pulses, ideal
// phase clocks, a behavioural ADC and a stalling reader, against a cycle model
// of the hit sequence rules, and directed fine-time cases
module nbk_channel_design_tb;

  `include "nbk_tb.svh"
  `include "nbk_defs.vh"

  localparam int PERIOD = 10;
  localparam int PERIOD_PS = PERIOD * 1000;
  localparam int BIN_PS = PERIOD_PS / NBK_PHASES;
  localparam longint HISTORY = 8;

  logic clk = 1'b0;
  always #(PERIOD / 2) clk = ~clk;

  // Ideal phase clocks. Phase p rises p quarter periods after clk, and only
  // that edge is used, so each phase is a short pulse.
  wire [NBK_CLK_PHASE_W-1:0] clk_phase;

  for (genvar phase = 1; phase <= NBK_CLK_PHASE_W; phase++) begin : g_phase
    logic level = 1'b0;
    always @(posedge clk) begin
      #(real'(phase * BIN_PS) / 1000.0);
      level = 1'b1;
      #1;
      level = 1'b0;
    end
    assign clk_phase[phase-1] = level;
  end

  nbk_tb_watchdog u_watchdog (.clk(clk));

  // DUT
  logic                      rst = 1'b1;
  logic                      disc = 1'b0;
  wire                       adc_start;
  logic                      adc_done;
  logic [    NBK_CODE_W-1:0] adc_code;
  logic                      enable;
  logic                      src_self;
  logic                      src_cross;
  logic                      src_periodic;
  logic                      inject_enable;
  logic [               1:0] samples;
  logic [               7:0] holdoff;
  logic [               7:0] conv_timeout;
  logic [       NBK_H_W-1:0] horizon;
  logic [    NBK_TIME_W-1:0] edge_time;
  logic [   NBK_EPOCH_W-1:0] edge_epoch;
  logic                      edge_fine;
  logic                      cross_fire;
  logic [    NBK_TIME_W-1:0] cross_time;
  logic [   NBK_EPOCH_W-1:0] cross_epoch;
  logic [    NBK_FINE_W-1:0] cross_q;
  logic                      cross_fine;
  logic                      force_fire;
  logic [    NBK_TIME_W-1:0] force_time;
  logic [   NBK_EPOCH_W-1:0] force_epoch;
  logic                      force_fine;
  logic                      inject_fire;
  logic [    NBK_TIME_W-1:0] inject_time;
  logic [   NBK_EPOCH_W-1:0] inject_epoch;
  logic                      inject_fine;
  logic [    NBK_CODE_W-1:0] inject_code;
  logic [    NBK_FINE_W-1:0] inject_q;
  wire                       edge_seen;
  wire  [    NBK_FINE_W-1:0] edge_q;
  wire                       head_valid;
  logic                      head_ready;
  wire  [NBK_ENT_FINE_W-1:0] head_data;
  wire                       hit_event;
  wire                       drop_event;
  wire                       timeout_event;
  wire                       late_done_event;
  wire                       run_saturated_event;
  wire                       fine_event;
  wire  [    NBK_FINE_W-1:0] fine_event_q;

  nbk_channel dut (
      .clk                (clk),
      .rst                (rst),
      .clk_phase          (clk_phase),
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
      .edge_fine          (edge_fine),
      .cross_fire         (cross_fire),
      .cross_time         (cross_time),
      .cross_epoch        (cross_epoch),
      .cross_q            (cross_q),
      .cross_fine         (cross_fine),
      .force_fire         (force_fire),
      .force_time         (force_time),
      .force_epoch        (force_epoch),
      .force_fine         (force_fine),
      .inject_fire        (inject_fire),
      .inject_time        (inject_time),
      .inject_epoch       (inject_epoch),
      .inject_fine        (inject_fine),
      .inject_code        (inject_code),
      .inject_q           (inject_q),
      .edge_seen          (edge_seen),
      .edge_q             (edge_q),
      .m_head_valid       (head_valid),
      .m_head_ready       (head_ready),
      .m_head_data        (head_data),
      .hit_event          (hit_event),
      .drop_event         (drop_event),
      .timeout_event      (timeout_event),
      .late_done_event    (late_done_event),
      .run_saturated_event(run_saturated_event),
      .fine_event         (fine_event),
      .fine_event_q       (fine_event_q)
  );

  // Time: cycle n runs from rising edge n to rising edge n + 1
  longint        cycle = 0;
  logic   [31:0] tile_of             [longint];
  logic   [ 1:0] epoch_of            [longint];
  bit            fine_of             [longint];
  logic   [31:0] tile;
  logic   [ 1:0] epoch;
  bit            fine_now = 0;
  bit            fine_after_sync = 0;

  // Discriminator edges, by the cycle they happened in, with the q of an
  // ideal sampler. An edge at a sampling instant may give q or q + 1.
  bit            disc_edge_in        [longint];
  logic   [ 1:0] disc_q_in           [longint];
  bit            disc_q_either       [longint];
  bit            disc_busy = 0;

  // Test knobs
  int            run_cycles;
  int            stall_percent;
  bit            adc_prompt = 0;
  int            sync_cycle;
  bit            fine_edges = 0;
  bit            random_stimulus = 1;

  // Model of the channel
  typedef struct {
    bit          run;
    logic [31:0] stamp;
    logic [1:0]  epoch;
    int          samples;
    logic [31:0] codes;
    int          count;
    int          span;
    logic [1:0]  q;
    bit          fine;
    bit          any_code;
  } entry_t;

  entry_t             model_fifo             [$];
  bit                 seq_busy = 0;
  longint             seq_start_cycle;
  longint             seq_deadline_cycle;
  int                 seq_conv_limit;
  logic        [31:0] seq_stamp;
  logic        [ 1:0] seq_epoch;
  logic        [ 1:0] seq_q;
  bit                 seq_fine;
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
  logic        [ 1:0] inject_q_held;
  bit                 inject_fine_held;

  // Injection stamp, code and fine time as the channel array holds them: the
  // bench fires with these, and the held inputs follow one cycle later
  logic        [31:0] fire_time;
  logic        [ 1:0] fire_epoch;
  logic        [ 7:0] fire_code;
  logic        [ 1:0] fire_q;
  bit                 fire_fine;
  bit                 fire_hold = 0;

  // Directed triggers, by the cycle they fire in
  longint             plan_cross_at = -1;
  longint             plan_cross_stamp_cycle;
  logic        [ 1:0] plan_cross_q;
  longint             plan_force_at = -1;
  longint             plan_inject_at = -1;
  logic        [ 1:0] plan_inject_q;
  logic        [ 7:0] plan_inject_code;

  // What the directed cases read back: entries popped, writes and
  // code-density events, by cycle, and the tile time of every cycle
  logic        [31:0] tile_at                [longint];
  entry_t             read_log               [$];
  longint             write_log              [$];
  longint             fine_event_log         [$];
  logic        [ 1:0] fine_event_q_log       [$];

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
  int unsigned        fine_hits = 0;
  int unsigned        coinciding_earlier = 0;
  int unsigned        coinciding_later = 0;
  int unsigned        fine_events = 0;
  int unsigned        fine_injections = 0;
  int unsigned        q_counts               [4] = '{0, 0, 0, 0};

  // Order in (epoch, stamp, q): a is not newer than b
  function automatic bit not_newer(logic [31:0] stamp_a, logic [1:0] epoch_a, logic [1:0] q_a,
                                   logic [31:0] stamp_b, logic [1:0] epoch_b, logic [1:0] q_b);
    logic signed [31:0] difference = stamp_b - stamp_a;
    if (epoch_a != epoch_b) return epoch_a != epoch_b + 2'd1;
    if (difference != 0) return difference > 0;
    return q_a <= q_b;
  endfunction

  function automatic entry_t hit_entry(logic [31:0] stamp, logic [1:0] epoch, int samples,
                                       logic [31:0] codes, logic [1:0] q, bit fine);
    entry_t item;
    item.run      = 0;
    item.stamp    = stamp;
    item.epoch    = epoch;
    item.samples  = samples;
    item.codes    = codes;
    item.count    = 0;
    item.span     = 0;
    item.q        = q;
    item.fine     = fine;
    item.any_code = 0;
    return item;
  endfunction

  // An entry of the directed cases whose codes come from the ADC
  function automatic entry_t adc_entry(logic [31:0] stamp, logic [1:0] epoch, logic [1:0] q,
                                       bit fine);
    entry_t item = hit_entry(stamp, epoch, 1, '0, q, fine);
    item.any_code = 1;
    return item;
  endfunction

  function automatic entry_t unpack(logic [NBK_ENT_FINE_W-1:0] value);
    entry_t item;
    item.run      = value[NBK_ENT_RUN];
    item.stamp    = value[NBK_ENT_STAMP_HI:NBK_ENT_STAMP_LO];
    item.epoch    = value[NBK_ENT_EPOCH_HI:NBK_ENT_EPOCH_LO];
    item.samples  = int'(value[NBK_ENT_NSAMP_HI:NBK_ENT_NSAMP_LO]) + 1;
    item.codes    = value[NBK_ENT_PAYLOAD_HI:NBK_ENT_PAYLOAD_LO];
    item.count    = int'(value[NBK_ENT_COUNT_HI:NBK_ENT_COUNT_LO]);
    item.span     = 0;
    item.q        = value[NBK_ENT_Q_HI:NBK_ENT_Q_LO];
    item.fine     = value[NBK_ENT_FINE];
    item.any_code = 0;
    return item;
  endfunction

  function automatic logic [NBK_ENT_FINE_W-1:0] pack(entry_t item);
    logic [NBK_ENT_FINE_W-1:0] value = '0;
    value[NBK_ENT_RUN]                       = item.run;
    value[NBK_ENT_STAMP_HI:NBK_ENT_STAMP_LO] = item.stamp;
    value[NBK_ENT_EPOCH_HI:NBK_ENT_EPOCH_LO] = item.epoch;
    value[NBK_ENT_Q_HI:NBK_ENT_Q_LO]         = item.q;
    value[NBK_ENT_FINE]                      = item.fine;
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
                             output bit want_saturated, output bit want_edge,
                             output bit want_fine_event, output logic [1:0] self_q);
    bit            rise = disc_edge_in.exists(cycle - 2);
    bit            rise_fine = fine_of.exists(cycle - 2) && fine_of[cycle-2];
    bit            idle = !seq_busy && cycle >= idle_from;
    bit            cross_go;
    bit            self_go;
    bit            force_go;
    bit            start;
    logic   [31:0] start_stamp;
    logic   [ 1:0] start_epoch;
    logic   [ 1:0] start_q;
    bit            start_fine;
    longint        stamp_cycle;
    bit            item_valid = 0;
    entry_t        item;
    bit            was_busy = seq_busy;
    logic   [31:0] was_stamp = seq_stamp;
    logic   [ 1:0] was_epoch = seq_epoch;
    logic   [ 1:0] was_q = seq_q;
    int            count_now = model_fifo.size();

    want_hit       = 0;
    want_drop      = 0;
    want_timeout   = 0;
    want_late      = 0;
    want_saturated = 0;
    want_edge      = rise && enable;

    // q of the own edge, 0 without fine time. At a sampling instant either
    // neighbour is right, and the model follows the one the sampler took.
    self_q         = 2'd0;
    if (rise && rise_fine) begin
      self_q = disc_q_in[cycle-2];
      if (disc_q_either[cycle-2] && enable) begin
        if (edge_q === self_q + 2'd1) begin
          self_q = self_q + 2'd1;
          coinciding_later++;
        end else begin
          coinciding_earlier++;
        end
      end
    end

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
          item       = hit_entry(seq_stamp, seq_epoch, seq_taken, seq_codes, seq_q, seq_fine);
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
      start_q     = cross_q;
      start_fine  = cross_fine;
    end else if (self_go) begin
      stamp_cycle = cycle - 2;
      start_stamp = tile_of[cycle-2];
      start_epoch = epoch_of[cycle-2];
      start_q     = self_q;
      start_fine  = rise_fine;
    end else begin
      stamp_cycle = cycle;
      start_stamp = force_time;
      start_epoch = force_epoch;
      start_q     = 2'd0;
      start_fine  = force_fine;
    end
    want_start      = start;

    // Code density: own-edge starts with fine time only
    want_fine_event = self_go && !cross_go && rise_fine;
    if (want_fine_event) begin
      fine_events++;
      q_counts[self_q]++;
    end
    if (start) begin
      seq_busy           = 1;
      seq_start_cycle    = cycle + 1;
      seq_conv_limit     = int'(conv_timeout);
      seq_deadline_cycle = stamp_cycle + longint'(horizon) - 3;
      seq_stamp          = start_stamp;
      seq_epoch          = start_epoch;
      seq_q              = start_q;
      seq_fine           = start_fine;
      seq_target         = int'(samples) + 1;
      seq_taken          = 0;
      seq_codes          = '0;
    end

    // Injection, after every sequence with an older or equal (stamp, q). Two
    // cycles after the injection it goes only if the channel stays busy into
    // the next cycle, because a cross trigger with the injection's own stamp
    // can still start a sequence then. A sequence starting then with the
    // injection's own stamp does not count as running.
    if (inject_pending && !item_valid && cycle >= inject_fire_cycle + 2 &&
        (cycle >= inject_fire_cycle + 3 ||
         (seq_busy && !(start && start_stamp == inject_stamp &&
                        start_epoch == inject_epoch_held))) &&
        !(was_busy && not_newer(
            was_stamp, was_epoch, was_q, inject_stamp, inject_epoch_held, inject_q_held
        )) && !(start && not_newer(
            start_stamp, start_epoch, start_q, inject_stamp, inject_epoch_held, inject_q_held
        ))) begin
      item_valid = 1;
      item = hit_entry(
          inject_stamp,
          inject_epoch_held,
          1,
          {
            24'd0, inject_code_held
          },
          inject_q_held,
          inject_fine_held
      );
      inject_pending = 0;
      injections++;
      if (inject_fine_held) fine_injections++;
    end
    if (inject_fire) begin
      inject_pending    = inject_enable;
      inject_fire_cycle = cycle;
      inject_stamp      = fire_time;
      inject_epoch_held = fire_epoch;
      inject_code_held  = fire_code;
      inject_q_held     = fire_q;
      inject_fine_held  = fire_fine;
    end

    // FIFO write: an open run goes first once two entries are free
    if (item_valid && (run_open || count_now == NBK_CHANNEL_FIFO_DEPTH)) begin
      want_drop = 1;
      drops++;
      if (!run_open) begin
        run_open        = 1;
        run_saturated   = 0;
        run_entry       = hit_entry(item.stamp, item.epoch, 0, '0, 2'd0, 0);
        run_entry.run   = 1;
        run_entry.count = 1;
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
      if (item.fine) fine_hits++;
    end
  endtask

  // Checks of one cycle, then the inputs of the next
  always @(posedge clk) begin
    bit want_start, want_hit, want_drop, want_timeout, want_late, want_saturated, want_edge;
    bit         want_fine_event;
    logic [1:0] self_q;
    if (!rst) begin
      // Reader, against the FIFO contents before this cycle's write
      `NBK_CHECK_EQ(head_valid, model_fifo.size() != 0, "m_head_valid");
      if (head_valid && model_fifo.size() != 0) begin
        `NBK_CHECK_EQ(head_data, pack(model_fifo[0]), "m_head_data");
      end
      model_cycle(want_start, want_hit, want_drop, want_timeout, want_late, want_saturated,
                  want_edge, want_fine_event, self_q);
      if (head_valid && head_ready) read_log.push_back(unpack(head_data));
      if (head_valid && head_ready && model_fifo.size() != 0) begin
        if (model_fifo[0].run) runs_read++;
        void'(model_fifo.pop_front());
        entries_read++;
      end
      if (hit_event === 1'b1) write_log.push_back(cycle);
      if (fine_event === 1'b1) begin
        fine_event_log.push_back(cycle);
        fine_event_q_log.push_back(fine_event_q);
      end
      `NBK_CHECK_EQ(adc_start, expect_start_next, "adc_start");
      expect_start_next = want_start || (seq_busy && seq_start_cycle == cycle + 1);
      `NBK_CHECK_EQ(edge_seen, want_edge, "edge_seen");
      `NBK_CHECK_EQ(hit_event, want_hit, "hit_event");
      `NBK_CHECK_EQ(drop_event, want_drop, "drop_event");
      `NBK_CHECK_EQ(timeout_event, want_timeout, "timeout_event");
      `NBK_CHECK_EQ(late_done_event, want_late, "late_done_event");
      `NBK_CHECK_EQ(run_saturated_event, want_saturated, "run_saturated_event");
      if (want_edge) `NBK_CHECK_EQ(edge_q, self_q, "edge_q");
      `NBK_CHECK_EQ(fine_event, want_fine_event, "fine_event");
      if (want_fine_event) `NBK_CHECK_EQ(fine_event_q, self_q, "fine_event_q");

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

    // Next cycle. The fine-time mode changes only with the epoch, as at a
    // sync load.
    cycle++;
    if (cycle == longint'(sync_cycle)) begin
      tile     = tile + 32'($urandom_range(100000, 2));
      epoch    = epoch + 2'd1;
      fine_now = fine_after_sync;
    end else begin
      tile = tile + 1;
    end
    tile_of[cycle]  = tile;
    epoch_of[cycle] = epoch;
    fine_of[cycle]  = fine_now;
    if (!random_stimulus) tile_at[cycle] = tile;
    tile_of.delete(cycle - HISTORY);
    epoch_of.delete(cycle - HISTORY);
    fine_of.delete(cycle - HISTORY);
    disc_edge_in.delete(cycle - HISTORY);
    disc_q_in.delete(cycle - HISTORY);
    disc_q_either.delete(cycle - HISTORY);
    edge_time  <= tile_of.exists(cycle - 2) ? tile_of[cycle-2] : '0;
    edge_epoch <= epoch_of.exists(cycle - 2) ? epoch_of[cycle-2] : '0;
    edge_fine  <= fine_of.exists(cycle - 2) ? fine_of[cycle-2] : 1'b0;

    adc_done   <= 1'b0;
    adc_code   <= 8'($urandom());
    if (adc_answer_cycle == cycle) begin
      adc_done <= 1'b1;
      adc_code <= adc_answer_code;
    end else if (random_stimulus && !seq_busy && !expect_start_next && $urandom_range(
            199
        ) == 0) begin
      adc_done <= 1'b1;
    end

    // Cross trigger from another channel's edge three cycles back, with a
    // q of its own under fine time
    cross_fire  <= 1'b0;
    force_fire  <= 1'b0;
    inject_fire <= 1'b0;
    if (random_stimulus && cycle > HISTORY && $urandom_range(99) < 2) begin
      cross_fire  <= 1'b1;
      cross_time  <= tile_of[cycle-3];
      cross_epoch <= epoch_of[cycle-3];
      cross_fine  <= fine_of[cycle-3];
      cross_q     <= fine_of[cycle-3] ? 2'($urandom_range(3)) : 2'd0;
    end
    if (cycle == plan_cross_at) begin
      cross_fire  <= 1'b1;
      cross_time  <= tile_of[plan_cross_stamp_cycle];
      cross_epoch <= epoch_of[plan_cross_stamp_cycle];
      cross_fine  <= fine_of[plan_cross_stamp_cycle];
      cross_q     <= plan_cross_q;
    end
    if ((random_stimulus && $urandom_range(299) == 0) || cycle == plan_force_at) begin
      force_fire  <= 1'b1;
      force_time  <= tile;
      force_epoch <= epoch;
      force_fine  <= fine_now;
    end
    if (fire_hold) begin
      inject_time  <= fire_time;
      inject_epoch <= fire_epoch;
      inject_code  <= fire_code;
      inject_q     <= fire_q;
      inject_fine  <= fire_fine;
      fire_hold = 0;
    end
    if (random_stimulus && $urandom_range(499) == 0) begin
      inject_fire <= 1'b1;
      fire_time  = tile;
      fire_epoch = epoch;
      fire_code  = 8'($urandom());
      fire_fine  = fine_now;
      fire_q     = fine_now ? 2'($urandom_range(3)) : 2'd0;
      fire_hold  = 1;
    end else if (cycle == plan_inject_at) begin
      inject_fire <= 1'b1;
      fire_time  = tile;
      fire_epoch = epoch;
      fire_code  = plan_inject_code;
      fire_fine  = fine_now;
      fire_q     = fine_now ? plan_inject_q : 2'd0;
      fire_hold  = 1;
    end

    head_ready <= ($urandom_range(99) >= stall_percent);
  end

  // Rising edge of disc now, offset_ps after the clock edge of this cycle
  function automatic void disc_rise(int offset_ps);
    disc                 = 1'b1;
    disc_edge_in[cycle]  = 1;
    disc_q_either[cycle] = (offset_ps % BIN_PS) == 0;
    disc_q_in[cycle]     = 2'((offset_ps - int'(disc_q_either[cycle])) / BIN_PS);
  endfunction

  // Discriminator pulses at random points inside a cycle, high and low for
  // at least three cycles. With fine_edges the edge may fall on any
  // picosecond, one in eight on a sampling instant of phase 1 to 3.
  initial begin
    int offset_ps;
    forever begin
      @(posedge clk);
      if (!rst && random_stimulus && $urandom_range(99) < 8) begin
        if (fine_edges) begin
          offset_ps = $urandom_range(PERIOD_PS - 1, 1);
          if ($urandom_range(7) == 0) offset_ps = BIN_PS * $urandom_range(NBK_PHASES - 1, 1);
          #(real'(offset_ps) / 1000.0);
        end else begin
          offset_ps = 1000 * $urandom_range(PERIOD - 1, 1);
          repeat (offset_ps / 1000) #1;
        end
        disc_rise(offset_ps);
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

  // Directed fine-time cases

  // Wait until the channel is idle with its FIFO read empty, from a few
  // cycles after cycle after on
  task automatic settle(longint after = 0);
    @(negedge clk);
    while (cycle < after + 4) @(negedge clk);
    while (seq_busy || inject_pending || run_open || cycle < idle_from || model_fifo.size() != 0 ||
           head_valid)
      @(negedge clk);
    repeat (4) @(negedge clk);
  endtask

  function automatic void clear_logs();
    read_log.delete();
    write_log.delete();
    fine_event_log.delete();
    fine_event_q_log.delete();
  endfunction

  // A discriminator pulse whose rising edge comes offset_ps into cycle at
  task automatic pulse_at(longint at, int offset_ps);
    while (cycle < at - 1) @(negedge clk);
    if (cycle != at - 1) `NBK_ERROR($sformatf("directed: pulse for cycle %0d planned late", at));
    #(real'(PERIOD_PS / 2 + offset_ps) / 1000.0);
    `NBK_CHECK_EQ(cycle, at, "cycle of the directed edge");
    disc_rise(offset_ps);
    repeat (3) @(posedge clk);
    #3;
    disc = 1'b0;
  endtask

  // Entries read back, against expected ones. Codes from the ADC are random
  // and checked by the model only.
  function automatic void expect_reads(string name, entry_t expected[$]);
    `NBK_CHECK(read_log.size() == expected.size(), $sformatf(
               "%s: %0d entries read, expected %0d", name, read_log.size(), expected.size()));
    foreach (expected[index]) begin
      if (index >= read_log.size()) break;
      `NBK_CHECK(
          read_log[index].run == expected[index].run &&
                 read_log[index].stamp == expected[index].stamp &&
                 read_log[index].epoch == expected[index].epoch &&
                 read_log[index].samples == expected[index].samples &&
                 read_log[index].q == expected[index].q &&
                 read_log[index].fine == expected[index].fine &&
                 (expected[index].any_code || read_log[index].codes == expected[index].codes),
          $sformatf(
          "%s: entry %0d has stamp %0d q %0d fine %b code %h, expected %0d q %0d fine %b",
          name,
          index,
          read_log[index].stamp,
          read_log[index].q,
          read_log[index].fine,
          read_log[index].codes,
          expected[index].stamp,
          expected[index].q,
          expected[index].fine
          ));
    end
  endfunction

  // Code-density events: none when count is 0, else one in cycle at with q
  function automatic void expect_fine_events(string name, int count, longint at, logic [1:0] q);
    bit match = fine_event_log.size() == count;
    if (match && count == 1) match = fine_event_log[0] == at && fine_event_q_log[0] == q;
    `NBK_CHECK(match, $sformatf(
               "%s: code-density events %p with q %p, expected %0d in %0d",
               name,
               fine_event_log,
               fine_event_q_log,
               count,
               at
               ));
  endfunction

  // Writes: the injection's in cycle at, or right after the hit's
  function automatic void expect_writes(string name, bit inject_first, longint at);
    bit match = write_log.size() == 2;
    if (match && inject_first) match = write_log[0] == at;
    if (match && !inject_first) match = write_log[1] == write_log[0] + 1;
    `NBK_CHECK(match, $sformatf(
               "%s: written in %p, injection expected %s",
               name,
               write_log,
               inject_first ? $sformatf(
                   "in %0d", at
               ) : "right after the hit"
               ));
  endfunction

  task automatic directed_cases();
    int            offsets    [10] = '{1000, 2499, 2501, 3000, 4999, 5001, 6000, 7499, 7501, 9000};
    logic   [ 1:0] offset_q   [10] = '{0, 0, 1, 1, 1, 2, 2, 2, 3, 3};
    longint        at;
    logic   [31:0] ahead;
    entry_t        expected   [ $];
    logic   [ 1:0] q_pair     [ 2];
    int            stamp_q    [ 4];
    int            inject_q_of[ 4];
    string         name;

    enable        <= 1'b1;
    src_self      <= 1'b1;
    src_cross     <= 1'b0;
    src_periodic  <= 1'b0;
    inject_enable <= 1'b1;
    samples       <= '0;
    holdoff       <= 8'd2;
    conv_timeout  <= 8'd20;
    horizon       <= 16'd60;
    stall_percent = 0;
    adc_prompt    = 1;
    fine_now      = 1;

    // Own edges at known q
    foreach (offsets[index]) begin
      settle();
      clear_logs();
      at = cycle + 3;
      pulse_at(at, offsets[index]);
      settle();
      name     = $sformatf("edge %0d ps into the cycle", offsets[index]);
      expected = '{adc_entry(tile_at[at], epoch, offset_q[index], 1)};
      expect_reads(name, expected);
      expect_fine_events(name, 1, at + 2, offset_q[index]);
    end

    // Edges at the sampling instants of phases 1 to 3 give either neighbour
    for (int bin = 1; bin < NBK_PHASES; bin++) begin
      settle();
      clear_logs();
      at = cycle + 3;
      pulse_at(at, bin * BIN_PS);
      settle();
      name = $sformatf("edge at %0d ps", bin * BIN_PS);
      `NBK_CHECK(read_log.size() == 1, $sformatf("%s: %0d entries read", name, read_log.size()));
      if (read_log.size() == 1) begin
        `NBK_CHECK(read_log[0].q == 2'(bin - 1) || read_log[0].q == 2'(bin), $sformatf(
                   "%s: q %0d", name, read_log[0].q));
        expected = '{adc_entry(tile_at[at], epoch, read_log[0].q, 1)};
        expect_reads(name, expected);
        expect_fine_events(name, 1, at + 2, read_log[0].q);
      end
    end

    // Without fine time in force: q 0, no fine bit, no event, whatever the
    // phases and INJ_CODE.fine do
    settle();
    fine_now = 0;
    repeat (3) @(negedge clk);
    clear_logs();
    at = cycle + 3;
    pulse_at(at, 6000);
    settle();
    expected = '{adc_entry(tile_at[at], epoch, 2'd0, 0)};
    expect_reads("edge without fine time", expected);
    expect_fine_events("edge without fine time", 0, 0, 0);
    clear_logs();
    plan_inject_code = 8'hA5;
    plan_inject_q    = 2'd3;
    at               = cycle + 3;
    plan_inject_at   = at;
    settle(at);
    expected = '{hit_entry(tile_at[at], epoch, 1, 32'h0000_00A5, 2'd0, 0)};
    expect_reads("injection without fine time", expected);
    fine_now = 1;
    repeat (3) @(negedge clk);

    // Cross trigger with its q, periodic trigger with q 0, neither counted
    src_self  <= 1'b0;
    src_cross <= 1'b1;
    for (int q = 0; q < NBK_PHASES; q++) begin
      settle();
      clear_logs();
      at                     = cycle + 3;
      plan_cross_at          = at;
      plan_cross_stamp_cycle = at - 3;
      plan_cross_q           = 2'(q);
      settle(at);
      name     = $sformatf("cross trigger with q %0d", q);
      expected = '{adc_entry(tile_at[at-3], epoch, 2'(q), 1)};
      expect_reads(name, expected);
      expect_fine_events(name, 0, 0, 0);
    end
    src_cross    <= 1'b0;
    src_periodic <= 1'b1;
    settle();
    clear_logs();
    at            = cycle + 3;
    plan_force_at = at;
    settle(at);
    expected = '{adc_entry(tile_at[at], epoch, 2'd0, 1)};
    expect_reads("periodic trigger", expected);
    expect_fine_events("periodic trigger", 0, 0, 0);
    src_periodic <= 1'b0;
    src_self     <= 1'b1;

    // Injection with each fine value on an idle channel, written in the
    // third cycle
    for (int q = 0; q < NBK_PHASES; q++) begin
      settle();
      clear_logs();
      plan_inject_code = 8'h40 + 8'(q);
      plan_inject_q    = 2'(q);
      at               = cycle + 3;
      plan_inject_at   = at;
      settle(at);
      name     = $sformatf("injection with q %0d", q);
      expected = '{hit_entry(tile_at[at], epoch, 1, {24'd0, plan_inject_code}, 2'(q), 1)};
      expect_reads(name, expected);
      `NBK_CHECK(write_log.size() == 1 && write_log[0] == at + 3, $sformatf(
                 "%s: written in %p, expected %0d", name, write_log, at + 3));
    end

    // Injection onto the channel's own sequence of the same stamp. With a
    // larger q the sequence starts in the second cycle and the entry is
    // written in the third; otherwise it follows the hit's entry.
    stamp_q     = '{2, 1, 0, 3};
    inject_q_of = '{1, 1, 0, 2};
    foreach (stamp_q[index]) begin
      settle();
      clear_logs();
      at = cycle + 3;
      if (index == 0) begin
        // The example of the specification, at tile time 5000
        ahead = 32'd5000 - tile;
        if (tile > 32'd4990) `NBK_ERROR("directed: tile time past 5000");
        else at = cycle + longint'(ahead);
      end
      plan_inject_code = 8'h80 + 8'(index);
      plan_inject_q    = 2'(inject_q_of[index]);
      plan_inject_at   = at;
      pulse_at(at, stamp_q[index] * BIN_PS + 1000);
      settle();
      name = $sformatf("injection with q %0d onto an own hit with q %0d", inject_q_of[index],
                       stamp_q[index]);
      if (index == 0) `NBK_CHECK_EQ(tile_at[at], 32'd5000, "stamp of the example");
      if (stamp_q[index] > inject_q_of[index]) begin
        expected = '{
            hit_entry(tile_at[at], epoch, 1, {24'd0, plan_inject_code}, 2'(inject_q_of[index]), 1),
            adc_entry(tile_at[at], epoch, 2'(stamp_q[index]), 1)
        };
        expect_writes(name, 1, at + 3);
      end else begin
        expected = '{
            adc_entry(tile_at[at], epoch, 2'(stamp_q[index]), 1),
            hit_entry(tile_at[at], epoch, 1, {24'd0, plan_inject_code}, 2'(inject_q_of[index]), 1)
        };
        expect_writes(name, 0, 0);
      end
      expect_reads(name, expected);
      expect_fine_events(name, 1, at + 2, 2'(stamp_q[index]));
    end

    // The same with a cross trigger of the injection's stamp, which starts
    // in the third cycle
    src_self  <= 1'b0;
    src_cross <= 1'b1;
    stamp_q     = '{2, 1, 0, 3};
    inject_q_of = '{1, 1, 0, 3};
    foreach (stamp_q[index]) begin
      settle();
      clear_logs();
      at                     = cycle + 3;
      plan_inject_code       = 8'hC0 + 8'(index);
      plan_inject_q          = 2'(inject_q_of[index]);
      plan_inject_at         = at;
      plan_cross_at          = at + 3;
      plan_cross_stamp_cycle = at;
      plan_cross_q           = 2'(stamp_q[index]);
      settle(at + 3);
      name = $sformatf("injection with q %0d onto a cross hit with q %0d", inject_q_of[index],
                       stamp_q[index]);
      if (stamp_q[index] > inject_q_of[index]) begin
        expected = '{
            hit_entry(tile_at[at], epoch, 1, {24'd0, plan_inject_code}, 2'(inject_q_of[index]), 1),
            adc_entry(tile_at[at], epoch, 2'(stamp_q[index]), 1)
        };
        expect_writes(name, 1, at + 3);
      end else begin
        expected = '{
            adc_entry(tile_at[at], epoch, 2'(stamp_q[index]), 1),
            hit_entry(tile_at[at], epoch, 1, {24'd0, plan_inject_code}, 2'(inject_q_of[index]), 1)
        };
        expect_writes(name, 0, 0);
      end
      expect_reads(name, expected);
      expect_fine_events(name, 0, 0, 0);
    end
    settle();
  endtask

  initial begin
    int unsigned seed;
    int          phases;
    int          saturate_cycles;
    string       test_name;
    int          fine_before;
    int          fine_after;
    seed = nbk_tb_pkg::tb_seed();
    void'($urandom(seed));
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("cycles=%d", run_cycles)) run_cycles = 40000;
    if (!$value$plusargs("sync=%d", sync_cycle)) sync_cycle = run_cycles * 11 / 24;
    phases = 12;
    if (!$value$plusargs("saturate=%d", saturate_cycles)) saturate_cycles = 25000;
    if (!$value$plusargs("fine_before=%d", fine_before)) fine_before = 0;
    if (!$value$plusargs("fine_after=%d", fine_after)) fine_after = 0;
    fine_now        = fine_before != 0;
    fine_after_sync = fine_after != 0;
    fine_edges      = fine_now || fine_after_sync;

    tile            = 32'hFFFF_FFFF - 32'($urandom_range(run_cycles / 4, 100));
    if (test_name == "directed") begin
      random_stimulus = 0;
      sync_cycle      = -1;
      tile            = 32'd3000;
    end
    epoch         = 2'd3;
    tile_of[0]    = tile;
    epoch_of[0]   = epoch;
    fine_of[0]    = fine_now;
    edge_time     = tile;
    edge_epoch    = epoch;
    edge_fine     = 1'b0;
    adc_done      = 1'b0;
    adc_code      = '0;
    cross_fire    = 1'b0;
    cross_time    = '0;
    cross_epoch   = '0;
    cross_q       = '0;
    cross_fine    = 1'b0;
    force_fire    = 1'b0;
    force_time    = '0;
    force_epoch   = '0;
    force_fine    = 1'b0;
    inject_fire   = 1'b0;
    inject_time   = '0;
    inject_epoch  = '0;
    inject_code   = '0;
    inject_q      = '0;
    inject_fine   = 1'b0;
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
    if (test_name == "directed") begin
      $display("channel_design: seed %0d, directed fine-time cases", seed);
      repeat (4) @(posedge clk);
      rst <= 1'b0;
      directed_cases();
      $display("channel_design: %0d hits, %0d injections, %0d code-density events", hits_taken,
               injections, fine_events);
    end else begin
      random_cases(seed, phases, saturate_cycles);
    end
    `NBK_FINISH;
  end

  // Random configuration phases, then a stalled reader
  task automatic random_cases(int unsigned seed, int phases, int saturate_cycles);
    $display("channel_design: seed %0d, %0d cycles", seed, run_cycles);
    if (fine_edges)
      $display(
          "channel_design: fine time %0d before the sync and %0d after it",
          fine_now,
          fine_after_sync
      );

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
    if (fine_edges) begin
      $display("channel_design: %0d entries with fine time, %0d of them injected", fine_hits,
               fine_injections);
      $display("channel_design: %0d code-density events, q 0 to 3: %0d %0d %0d %0d", fine_events,
               q_counts[0], q_counts[1], q_counts[2], q_counts[3]);
      $display("channel_design: %0d edges at a sampling instant took the earlier q, %0d the later",
               coinciding_earlier, coinciding_later);
      `NBK_CHECK(
          fine_hits > 100 && fine_injections > 2 && fine_events > 100 &&
                 q_counts[0] > 10 && q_counts[1] > 10 && q_counts[2] > 10 && q_counts[3] > 10 &&
                 coinciding_earlier + coinciding_later > 10,
          "too few fine-time hits, injections, events of each q or coinciding edges");
    end else begin
      `NBK_CHECK(fine_hits == 0 && fine_events == 0, "fine time without fine time in force");
    end
  endtask

endmodule
