// Channel controller testbench with a reference model of one channel
`timescale 1ns / 1ps
`include "nbk_tb.svh"

module nbk_channel_tb;
  `include "nbk_defs.vh"

  localparam real CLOCK_NS = 16.0;
  localparam integer CLOCK_PS = 16000;
  localparam integer EDGE_MARGIN_PS = 400;
  localparam integer FIFO_DEPTH = NBK_CHANNEL_FIFO_DEPTH;
  localparam integer RUN_COUNT_MAX = (1 << NBK_RUN_COUNT_W) - 1;
  localparam integer RUN_SPAN_MAX = (1 << NBK_RUN_SPAN_W) - 1;
  localparam integer EVENT_LAG = 2;
  localparam integer SYNC_SPACING = 2048;

  // Event kinds
  localparam integer EV_HIT = 0;
  localparam integer EV_DROP = 1;
  localparam integer EV_TIMEOUT = 2;
  localparam integer EV_LATE = 3;
  localparam integer EV_KINDS = 4;

  // Trigger sources
  localparam integer SRC_SELF = 0;
  localparam integer SRC_CROSS = 1;
  localparam integer SRC_PERIODIC = 2;

  logic clk = 1'b0;
  always #(CLOCK_NS / 2) clk = ~clk;

  // DUT ports
  logic                    rst = 1'b1;
  logic                    disc = 1'b0;
  logic                    adc_start;
  logic                    adc_done = 1'b0;
  logic [  NBK_CODE_W-1:0] adc_code = '0;
  logic                    enable = 1'b1;
  logic                    src_self = 1'b1;
  logic                    src_cross = 1'b0;
  logic                    src_periodic = 1'b0;
  logic                    inject_enable = 1'b0;
  logic [NBK_SAMPLE_W-1:0] samples = '0;
  logic [             7:0] holdoff = 8'd4;
  logic [             7:0] conv_timeout = 8'd48;
  logic [     NBK_H_W-1:0] horizon = 16'd256;
  logic [  NBK_TIME_W-1:0] edge_time = '0;
  logic [ NBK_EPOCH_W-1:0] edge_epoch = '0;
  logic                    cross_fire = 1'b0;
  logic [  NBK_TIME_W-1:0] cross_time = '0;
  logic [ NBK_EPOCH_W-1:0] cross_epoch = '0;
  logic                    force_fire = 1'b0;
  logic [  NBK_TIME_W-1:0] force_time = '0;
  logic [ NBK_EPOCH_W-1:0] force_epoch = '0;
  logic                    inject_fire = 1'b0;
  logic [  NBK_TIME_W-1:0] inject_time = '0;
  logic [ NBK_EPOCH_W-1:0] inject_epoch = '0;
  logic [  NBK_CODE_W-1:0] inject_code = '0;
  logic                    edge_seen;
  logic                    m_head_valid;
  logic                    m_head_ready = 1'b0;
  logic [NBK_ENT_FINE_W-1:0] m_head_data;
  logic                    hit_event;
  logic                    drop_event;
  logic                    timeout_event;
  logic                    late_done_event;
  logic                    run_saturated_event;
  wire  [NBK_CLK_PHASE_W-1:0] clk_phase;
  logic                    edge_fine = 1'b0;
  logic [  NBK_FINE_W-1:0] cross_q = '0;
  logic                    cross_fine = 1'b0;
  logic                    force_fine = 1'b0;
  logic                    inject_fine = 1'b0;
  logic [  NBK_FINE_W-1:0] inject_q = '0;
  logic [  NBK_FINE_W-1:0] edge_q;
  logic                    fine_event;
  logic [  NBK_FINE_W-1:0] fine_event_q;

  nbk_dll_model #(.PERIOD_PS(CLOCK_PS)) dll (
      .clk      (clk),
      .clk_phase(clk_phase)
  );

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
      .m_head_valid       (m_head_valid),
      .m_head_ready       (m_head_ready),
      .m_head_data        (m_head_data),
      .hit_event          (hit_event),
      .drop_event         (drop_event),
      .timeout_event      (timeout_event),
      .late_done_event    (late_done_event),
      .run_saturated_event(run_saturated_event),
      .fine_event         (fine_event),
      .fine_event_q       (fine_event_q)
  );

  nbk_tb_watchdog #(.DEFAULT_CYCLES(3000000)) watchdog (.clk(clk));

  // Reference model types

  typedef struct {
    bit run;
    bit injected;
    logic [31:0] stamp;
    int epoch;
    int samples;
    logic [7:0] codes[4];
    int count;
    int span;
    bit span_known;
    int q;
    bit fine;
  } entry_t;

  typedef struct {
    int source;
    logic [31:0] stamp;
    int epoch;
    longint stamp_cycle;
    longint start_cycle;
    int horizon;
    int total;
    int taken;
    logic [7:0] codes[4];
    longint conv_start;
    int conv_timeout;
    int q;
    bit fine;
  } sequence_t;

  typedef struct {
    longint cycle;
    logic [7:0] code;
  } answer_t;

  // Test selection and knobs

  string              test_name;
  int unsigned        seed;
  int                 target_entries = 2000;
  int                 phase_cycles = 3000;
  int                 self_per_mille = 30;
  int                 other_per_mille = 10;
  int                 force_per_mille = 4;
  int                 force_spacing = 256;
  int                 inject_per_mille = 2;
  int                 ready_per_mille = 900;
  int                 stall_per_mille = 2;
  int                 stall_max = 200;
  int                 sync_per_mille = 0;
  int                 retune_per_mille = 5;
  int                 spurious_per_mille = 2;
  int                 aim_per_mille = 0;
  int                 aim_inject_per_mille = 0;
  int                 adc_exact_per_mille = 100;
  int                 adc_late_per_mille = 50;
  int                 adc_never_per_mille = 20;
  int                 adc_delay_max = 12;
  int                 holdoff_list                  [       $];
  int                 conv_timeout_max = 60;
  int                 horizon_max = 400;
  int                 horizon_large_per_mille = 100;
  int                 count_saturation_phase = 0;
  int                 span_saturation_phase = 0;

  // Testbench state

  longint             cycle = 0;
  bit                 running = 1'b0;
  bit                 trace = 1'b0;
  bit                 stimulus_on = 1'b0;

  logic        [31:0] tile_ring                     [      16];
  int                 epoch_ring                    [      16];
  int                 epoch_now = 0;

  longint             disc_edges                    [       $];
  real                disc_fall_ns = -1000.0;
  bit                 disc_high = 1'b0;
  longint             last_edge_cycle = -100;

  answer_t            answers                       [       $];
  longint             last_force_cycle = -1000;
  longint             last_sync_cycle = -100000;
  longint             last_inject_cycle = -1000;
  int                 stall_left = 0;

  longint             aim_self = -1;
  longint             aim_cross = -1;
  longint             aim_force = -1;
  longint             aim_inject = -1;
  longint             hush_until = -1;
  bit                 inject_anywhere = 1'b0;

  logic        [ 7:0] next_inject_code;

  // Fine time: the value in force per cycle, the phase edges the DLL model
  // made in each cycle and the instant of every discriminator edge, in ps
  bit                 fine_test = 1'b0;
  bit                 fine_ring                     [      16];
  bit                 fine_now = 1'b0;
  longint             clk_rise_ps                   [      16];
  longint             phase_rise_ps                 [      16] [1:3];
  longint             disc_rise_ps                  [longint];
  int                 aim_self_q = -1;
  int                 aim_inject_q = -1;
  int                 coincide_per_mille = 0;
  int                 pair_per_mille = 0;
  int                 phase_offset_max = 0;
  logic        [ 1:0] next_inject_q = '0;
  logic        [ 1:0] next_cross_q = '0;
  int                 own_q = 0;
  bit                 own_q_valid = 1'b0;
  typedef struct {
    longint cycle;
    int q;
  } fine_expect_t;
  fine_expect_t       fine_expected                 [       $];

  // Model state

  bit                 seq_active = 1'b0;
  sequence_t          seq;
  longint             idle_from = 0;
  entry_t             fifo                          [       $];

  bit                 run_open = 1'b0;
  logic        [31:0] run_first;
  int                 run_first_epoch;
  logic        [31:0] run_last;
  int                 run_count;
  bit                 run_span_known;
  bit                 run_saturated;

  bit                 inj_pending = 1'b0;
  longint             inj_cycle;
  logic        [31:0] inj_stamp;
  int                 inj_epoch;
  logic        [ 7:0] inj_code;
  int                 inj_q;
  bit                 inj_fine;

  longint             expected_events               [EV_KINDS] [$];

  // Statistics
  int entries_out = 0, hits_out = 0, runs_out = 0, injections_out = 0;
  int sequences = 0, drops = 0, timeouts = 0, late_dones = 0;
  int starts_by_source[3] = '{0, 0, 0};
  int samples_seen    [5] = '{0, 0, 0, 0, 0};
  int done_at_limit = 0, zero_sample_aborts = 0;
  int immediate_aborts = 0, horizon_aborts = 0;
  int runs_count_saturated = 0, runs_span_saturated = 0, saturating_joins = 0;
  int saturated_events = 0, saturated_runs = 0, unknown_spans = 0;
  int starts_at_idle = 0, ignored_edges = 0, inject_at_two = 0, inject_joined = 0;
  int priority_clashes = 0, syncs = 0, drops_beside_pop = 0, runs_closed_on_join = 0;
  int own_q_seen[4] = '{0, 0, 0, 0};
  int fine_starts_by_source[3] = '{0, 0, 0};
  int coarse_hits = 0, fine_injections = 0, inject_before_larger_q = 0, coincidences = 0;
  int coincide_later = 0, fine_events_seen = 0, cross_q_seen[4] = '{0, 0, 0, 0};
  int fine_switches = 0, spec_example_cases = 0;

  function automatic bit older_or_equal(logic [31:0] a_stamp, int a_epoch, logic [31:0] b_stamp,
                                        int b_epoch);
    if (a_epoch != b_epoch) return a_epoch < b_epoch;
    return int'(a_stamp - b_stamp) <= 0;
  endfunction

  // (stamp, q) of a sequence against the injection's
  function automatic bit seq_not_after_injection();
    if (seq.epoch != inj_epoch || seq.stamp != inj_stamp)
      return older_or_equal(seq.stamp, seq.epoch, inj_stamp, inj_epoch);
    return seq.q <= inj_q;
  endfunction

  function automatic bit fine_at(longint c);
    return fine_ring[int'(c%16)];
  endfunction

  // q of the own edge of cycle n from the instants actually generated: sample
  // k (phases 1, 2, 3, then phase 0 at edge n + 1) is high when disc rose
  // before it. An edge in the time step of an instant may go either way, so
  // the second value is returned in either_q (-1 when there is none).
  function automatic int edge_q_of(longint n, output int either_q);
    longint instant[4];
    longint rise = disc_rise_ps[n];
    int     q = 4;
    either_q = -1;
    for (int p = 1; p <= 3; p++) instant[p-1] = phase_rise_ps[int'(n%16)][p];
    instant[3] = clk_rise_ps[int'((n+1)%16)];
    for (int k = 0; k < 4; k++) begin
      if (rise == instant[k] && q == 4) begin
        // Taken: q is k; missed: the next high sample
        either_q = 4;
        for (int later = k + 1; later < 4 && either_q == 4; later++)
        if (rise < instant[later]) either_q = later;
        q = k;
      end else if (rise < instant[k] && q == 4) begin
        q = k;
      end
    end
    if (either_q == 4) either_q = -1;
    return q;
  endfunction

  function automatic logic [31:0] tile_at(longint c);
    return tile_ring[int'(c%16)];
  endfunction

  function automatic int epoch_at(longint c);
    return epoch_ring[int'(c%16)];
  endfunction

  function automatic void expect_event(int kind);
    expected_events[kind].push_back(cycle);
  endfunction

  // FIFO and drop runs

  function automatic void close_run_into_fifo();
    entry_t entry;
    entry.run        = 1'b1;
    entry.injected   = 1'b0;
    entry.stamp      = run_first;
    entry.epoch      = run_first_epoch;
    entry.count      = run_count;
    entry.span_known = run_span_known;
    entry.span       = run_span_known ? int'(run_last - run_first) : 0;
    entry.q          = 0;
    entry.fine       = 1'b0;
    if (entry.span > RUN_SPAN_MAX) entry.span = RUN_SPAN_MAX;
    if (run_count > RUN_COUNT_MAX) entry.count = RUN_COUNT_MAX;
    if (!run_span_known) unknown_spans++;
    if (run_saturated) saturated_runs++;
    fifo.push_back(entry);
    if (trace) $display("cycle %0d: model writes %s", cycle, entry_text(entry));
    run_open = 1'b0;
  endfunction

  // A completed hit or an injection: written, dropped into a new run, or joined
  function automatic bit complete_entry(entry_t entry, int occupancy);
    if (run_open) begin
      longint raw_span;
      run_count++;
      run_last = entry.stamp;
      if (entry.epoch != run_first_epoch) run_span_known = 1'b0;
      raw_span = longint'(int'(run_last - run_first));
      if (raw_span < 0) run_span_known = 1'b0;
      if (run_count >= RUN_COUNT_MAX || !run_span_known || raw_span >= RUN_SPAN_MAX)
        saturating_joins++;
      if (run_count > RUN_COUNT_MAX || (run_span_known && raw_span > RUN_SPAN_MAX)) begin
        if (!run_saturated) begin
          if (run_count > RUN_COUNT_MAX) runs_count_saturated++;
          else runs_span_saturated++;
        end
        run_saturated = 1'b1;
      end
      drops++;
      expect_event(EV_DROP);
      return 1'b0;
    end
    if (occupancy >= FIFO_DEPTH) begin
      if (m_head_ready) drops_beside_pop++;
      run_open        = 1'b1;
      run_first       = entry.stamp;
      run_first_epoch = entry.epoch;
      run_last        = entry.stamp;
      run_count       = 1;
      run_span_known  = 1'b1;
      run_saturated   = 1'b0;
      drops++;
      expect_event(EV_DROP);
      return 1'b0;
    end
    fifo.push_back(entry);
    if (trace)
      $display(
          "cycle %0d: model writes %s%s",
          cycle,
          entry_text(
              entry
          ),
          entry.injected ? $sformatf(
              " (injection of cycle %0d, idle from %0d, sequence %0d)",
              inj_cycle,
              idle_from,
              seq_active
          ) : ""
      );
    expect_event(EV_HIT);
    return 1'b1;
  endfunction

  function automatic bit entries_match(logic [NBK_ENT_FINE_W-1:0] data, entry_t entry);
    if (data[NBK_ENT_RUN] !== entry.run) return 1'b0;
    if (data[NBK_ENT_STAMP_HI:NBK_ENT_STAMP_LO] !== entry.stamp) return 1'b0;
    if (data[NBK_ENT_EPOCH_HI:NBK_ENT_EPOCH_LO] !== 2'(entry.epoch)) return 1'b0;
    if (data[NBK_ENT_Q_HI:NBK_ENT_Q_LO] !== 2'(entry.q)) return 1'b0;
    if (entry.run) begin
      if (data[NBK_ENT_COUNT_HI:NBK_ENT_COUNT_LO] !== NBK_RUN_COUNT_W'(entry.count)) return 1'b0;
      if (entry.span_known && data[NBK_ENT_PAYLOAD_LO+:NBK_RUN_SPAN_W] !== NBK_RUN_SPAN_W'(entry.span))
        return 1'b0;
      return 1'b1;
    end
    if (data[NBK_ENT_FINE] !== entry.fine) return 1'b0;
    if (data[NBK_ENT_NSAMP_HI:NBK_ENT_NSAMP_LO] !== 2'(entry.samples - 1)) return 1'b0;
    for (int index = 0; index < entry.samples; index++)
    if (data[NBK_ENT_PAYLOAD_LO+8*index+:8] !== entry.codes[index]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic string entry_text(entry_t entry);
    if (entry.run)
      return $sformatf(
          "run first %0h epoch %0d count %0d span %0d%s",
          entry.stamp,
          entry.epoch % 4,
          entry.count,
          entry.span,
          entry.span_known ? "" : " (unchecked)"
      );
    return $sformatf(
        "hit stamp %0h q %0d fine %0d epoch %0d samples %0d codes %0h %0h %0h %0h",
        entry.stamp,
        entry.q,
        entry.fine,
        entry.epoch % 4,
        entry.samples,
        entry.codes[0],
        entry.codes[1],
        entry.codes[2],
        entry.codes[3]
    );
  endfunction

  function automatic string data_text(logic [NBK_ENT_FINE_W-1:0] data);
    return $sformatf(
        "run %0d stamp %0h q %0d fine %0d epoch %0d nsamp %0d payload %0h count %0d",
        data[NBK_ENT_RUN],
        data[NBK_ENT_STAMP_HI:NBK_ENT_STAMP_LO],
        data[NBK_ENT_Q_HI:NBK_ENT_Q_LO],
        data[NBK_ENT_FINE],
        data[NBK_ENT_EPOCH_HI:NBK_ENT_EPOCH_LO],
        data[NBK_ENT_NSAMP_HI:NBK_ENT_NSAMP_LO],
        data[NBK_ENT_PAYLOAD_HI:NBK_ENT_PAYLOAD_LO],
        data[NBK_ENT_COUNT_HI:NBK_ENT_COUNT_LO]
    );
  endfunction

  // One cycle of the model, run mid-cycle with the inputs of this cycle

  bit ended_older_now;

  function automatic void finish_sequence(bit aborted, int occupancy, ref bit hit_written,
                                          ref bit fifo_written);
    if (aborted) begin
      timeouts++;
      expect_event(EV_TIMEOUT);
      if (seq.taken == 0) zero_sample_aborts++;
    end
    if (seq.taken > 0) begin
      entry_t entry;
      entry.run      = 1'b0;
      entry.injected = 1'b0;
      entry.stamp    = seq.stamp;
      entry.epoch    = seq.epoch;
      entry.samples  = seq.taken;
      entry.codes    = seq.codes;
      entry.q        = seq.q;
      entry.fine     = seq.fine;
      if (!seq.fine) coarse_hits++;
      samples_seen[seq.taken]++;
      hit_written  = 1'b1;
      fifo_written = complete_entry(entry, occupancy);
    end else if (inj_pending && seq_not_after_injection()) begin
      ended_older_now = 1'b1;
    end
    seq_active = 1'b0;
    idle_from  = cycle + 1 + holdoff;
    aim_after_sequence();
  endfunction

  task automatic model_step();
    int occupancy = fifo.size();
    bit rise = 1'b0;
    bit expected_start;
    bit idle;
    bit hit_written = 1'b0;
    bit fifo_written = 1'b0;

    while (disc_edges.size() > 0 && disc_edges[0] < cycle - 2) void'(disc_edges.pop_front());
    if (disc_edges.size() > 0 && disc_edges[0] == cycle - 2) begin
      rise = 1'b1;
      void'(disc_edges.pop_front());
    end
    ended_older_now = 1'b0;

    // q of the own edge, resolved by edge_q where the edge met an instant
    own_q_valid     = 1'b0;
    own_q           = 0;
    if (rise && fine_at(cycle - 2)) begin
      int either_q;
      own_q       = edge_q_of(cycle - 2, either_q);
      own_q_valid = 1'b1;
      if (own_q > 3) `NBK_ERROR($sformatf("cycle %0d: testbench found no high sample", cycle));
      if (either_q >= 0) begin
        coincidences++;
        if (enable && edge_q === 2'(either_q)) begin
          own_q = either_q;
          coincide_later++;
        end
      end
      if (enable)
        `NBK_CHECK(edge_q === 2'(own_q), $sformatf(
                   "cycle %0d: edge_q %0d, expected %0d%s", cycle, edge_q, own_q,
                   either_q >= 0 ? $sformatf(" or %0d", either_q) : ""));
    end
    if (rise) disc_rise_ps.delete(cycle - 2);

    // Outputs of this cycle
    expected_start  = seq_active && seq.conv_start == cycle;
    if (adc_start !== expected_start)
      `NBK_ERROR($sformatf(
                 "cycle %0d: adc_start %b, expected %b", cycle, adc_start, expected_start));
    else nbk_tb_pkg::check_count++;
    `NBK_CHECK_EQ(edge_seen, rise && enable, $sformatf("cycle %0d: edge_seen", cycle));
    if (m_head_valid !== (occupancy > 0)) begin
      `NBK_ERROR(
          $sformatf(
          "cycle %0d: m_head_valid %b with %0d entries in the model", cycle, m_head_valid, occupancy
          ));
    end else if (occupancy > 0) begin
      if (!entries_match(m_head_data, fifo[0]))
        `NBK_ERROR(
            $sformatf(
            "cycle %0d: head %s, expected %s", cycle, data_text(m_head_data), entry_text(fifo[0])));
      else nbk_tb_pkg::check_count++;
    end

    idle = !seq_active && cycle >= idle_from;

    // Conversion in progress
    if (seq_active && cycle >= seq.conv_start) begin
      longint deadline = seq.stamp_cycle + seq.horizon - 3;
      longint limit = seq.conv_start + seq.conv_timeout;
      if (deadline < limit) limit = deadline;
      if (cycle == seq.conv_start) begin
        if (adc_done) begin
          late_dones++;
          expect_event(EV_LATE);
        end
        if (limit <= cycle) begin
          immediate_aborts++;
          finish_sequence(1'b1, occupancy, hit_written, fifo_written);
        end
      end else if (adc_done) begin
        if (cycle == limit) done_at_limit++;
        seq.codes[seq.taken] = adc_code;
        seq.taken++;
        if (seq.taken == seq.total) begin
          finish_sequence(1'b0, occupancy, hit_written, fifo_written);
        end else begin
          seq.conv_start   = cycle + 1;
          seq.conv_timeout = conv_timeout;
        end
      end else if (cycle == limit) begin
        if (limit == deadline && deadline < seq.conv_start + seq.conv_timeout) horizon_aborts++;
        finish_sequence(1'b1, occupancy, hit_written, fifo_written);
      end
    end else if (adc_done) begin
      late_dones++;
      expect_event(EV_LATE);
    end

    // Trigger sources, cross first, then self, then periodic
    if (rise && !(idle && enable && src_self)) ignored_edges++;
    if (idle && enable) begin
      int source = -1;
      if (cross_fire && src_cross) source = SRC_CROSS;
      else if (rise && src_self) source = SRC_SELF;
      else if (force_fire && src_periodic) source = SRC_PERIODIC;
      if (int'(cross_fire && src_cross) + int'(rise && src_self) + int'(force_fire && src_periodic) > 1)
        priority_clashes++;
      if (source >= 0) begin
        seq        = '{default: 0};
        seq.source = source;
        case (source)
          SRC_CROSS: begin
            seq.stamp       = cross_time;
            seq.epoch       = epoch_at(cycle - 3);
            seq.stamp_cycle = cycle - 3;
            seq.fine        = fine_at(cycle - 3);
            seq.q           = seq.fine ? int'(cross_q) : 0;
          end
          SRC_SELF: begin
            seq.stamp       = edge_time;
            seq.epoch       = epoch_at(cycle - 2);
            seq.stamp_cycle = cycle - 2;
            seq.fine        = fine_at(cycle - 2);
            seq.q           = own_q;
            // Code density: own-edge starts stamped with fine time
            if (seq.fine) begin
              fine_expected.push_back('{cycle, own_q});
              own_q_seen[own_q]++;
            end
          end
          default: begin
            seq.stamp       = force_time;
            seq.epoch       = epoch_at(cycle);
            seq.stamp_cycle = cycle;
            seq.fine        = fine_at(cycle);
            seq.q           = 0;
          end
        endcase
        if (seq.fine) fine_starts_by_source[source]++;
        if (seq.fine && source == SRC_CROSS) cross_q_seen[seq.q]++;
        seq.start_cycle  = cycle;
        seq.horizon      = horizon;
        seq.total        = samples + 1;
        seq.taken        = 0;
        seq.conv_start   = cycle + 1;
        seq.conv_timeout = conv_timeout;
        seq_active       = 1'b1;
        sequences++;
        starts_by_source[source]++;
        if (cycle == idle_from) starts_at_idle++;
        if (trace)
          $display(
              "cycle %0d: model starts source %0d stamp %0h epoch %0d",
              cycle,
              source,
              seq.stamp,
              seq.epoch
          );
      end
    end

    // Injection
    if (inj_pending && cycle >= inj_cycle + 2 && !hit_written && !ended_older_now) begin
      bit blocked = seq_active && seq_not_after_injection();
      if (cycle == inj_cycle + 2 && !seq_active) blocked = 1'b1;
      // A sequence that starts in the second cycle from its own edge in the
      // injection cycle found the channel idle, so it is not a running one
      if (cycle == inj_cycle + 2 && seq_active && seq.start_cycle == cycle &&
          seq.stamp_cycle == inj_cycle)
        blocked = 1'b1;
      if (!blocked) begin
        entry_t entry;
        entry.run      = 1'b0;
        entry.injected = 1'b1;
        entry.stamp    = inj_stamp;
        entry.epoch    = inj_epoch;
        entry.samples  = 1;
        entry.codes    = '{inj_code, 8'h00, 8'h00, 8'h00};
        entry.q        = inj_q;
        entry.fine     = inj_fine;
        if (inj_fine) fine_injections++;
        if (seq_active && seq.stamp == inj_stamp && seq.epoch == inj_epoch && seq.q > inj_q) begin
          inject_before_larger_q++;
          // The specification's example: injection q 1, own edge q 2 starting
          // the sequence in the second cycle, the entry written in the third
          if (inj_q == 1 && seq.q == 2 && seq.source == SRC_SELF &&
              seq.start_cycle == inj_cycle + 2 && cycle == inj_cycle + 3)
            spec_example_cases++;
        end
        if (cycle == inj_cycle + 2) inject_at_two++;
        if (run_open || occupancy >= FIFO_DEPTH) inject_joined++;
        fifo_written = complete_entry(entry, occupancy);
        inj_pending  = 1'b0;
      end
    end
    if (inject_fire && inject_enable) begin
      if (inj_pending) `NBK_ERROR("testbench: injection while one is pending");
      inj_pending = 1'b1;
      inj_cycle   = cycle;
      inj_stamp   = tile_at(cycle);
      inj_epoch   = epoch_at(cycle);
      inj_code    = next_inject_code;
      inj_fine    = fine_at(cycle);
      inj_q       = inj_fine ? int'(next_inject_q) : 0;
    end

    // Drop run written once two entries are free
    if (run_open && !fifo_written && FIFO_DEPTH - occupancy >= 2) begin
      if (hit_written) runs_closed_on_join++;
      close_run_into_fifo();
    end

    // Pop at the end of the cycle
    if (occupancy > 0 && m_head_ready) begin
      entry_t entry = fifo.pop_front();
      entries_out++;
      if (entry.run) runs_out++;
      else hits_out++;
      if (entry.injected) injections_out++;
    end

    check_events();
  endtask

  // Counter events may lag the model by up to EVENT_LAG cycles, never lead it
  function automatic void check_events();
    logic [EV_KINDS-1:0] pulses = {late_done_event, timeout_event, drop_event, hit_event};
    string names[EV_KINDS] = '{"hit_event", "drop_event", "timeout_event", "late_done_event"};
    for (int kind = 0; kind < EV_KINDS; kind++) begin
      if (pulses[kind] === 1'b1) begin
        if (expected_events[kind].size() > 0 && expected_events[kind][0] <= cycle) begin
          void'(expected_events[kind].pop_front());
          nbk_tb_pkg::check_count++;
        end else begin
          `NBK_ERROR($sformatf("cycle %0d: unexpected %s", cycle, names[kind]));
        end
      end else if (pulses[kind] !== 1'b0) begin
        `NBK_ERROR($sformatf("cycle %0d: %s is %b", cycle, names[kind], pulses[kind]));
      end
      if (expected_events[kind].size() > 0 && expected_events[kind][0] < cycle - EVENT_LAG) begin
        `NBK_ERROR(
            $sformatf(
            "cycle %0d: %s of cycle %0d missing", cycle, names[kind], expected_events[kind][0]));
        void'(expected_events[kind].pop_front());
      end
    end
    if (run_saturated_event === 1'b1) saturated_events++;

    if (fine_event === 1'b1) begin
      fine_events_seen++;
      if (fine_expected.size() > 0 && fine_expected[0].cycle <= cycle) begin
        fine_expect_t item = fine_expected.pop_front();
        `NBK_CHECK_EQ(fine_event_q, 2'(item.q), $sformatf(
                      "cycle %0d: fine_event_q of the start in cycle %0d", cycle, item.cycle));
      end else begin
        `NBK_ERROR($sformatf("cycle %0d: unexpected fine_event (q %0d)", cycle, fine_event_q));
      end
    end else if (fine_event !== 1'b0) begin
      `NBK_ERROR($sformatf("cycle %0d: fine_event is %b", cycle, fine_event));
    end
    if (fine_expected.size() > 0 && fine_expected[0].cycle < cycle - EVENT_LAG) begin
      `NBK_ERROR($sformatf(
                 "cycle %0d: fine_event of cycle %0d missing", cycle, fine_expected[0].cycle));
      void'(fine_expected.pop_front());
    end
  endfunction

  // Aimed triggers around the end of a hold-off

  function automatic void aim_after_sequence();
    longint target;
    int     pick;
    if ($urandom_range(999) >= aim_per_mille || !stimulus_on) return;
    target = idle_from + longint'($urandom_range(3)) - 2;
    pick   = $urandom_range(6);
    if ((pick == 0 || pick >= 4) && target >= cycle + 3) aim_self = target;
    if ((pick == 1 || pick == 4 || pick == 6) && target >= cycle + 1) aim_cross = target;
    if ((pick == 2 || pick == 5 || pick == 6) && target >= cycle + 1) aim_force = target;
    if (pick == 3 && target >= cycle + 3) aim_self = target;
    if ($urandom_range(999) < aim_inject_per_mille && !inj_pending && inject_enable) begin
      longint inject_at = idle_from - 2 - longint'($urandom_range(2));
      bit     force_after = $urandom_range(1) == 0;
      // A periodic firing in the cycle after the injection runs a newer
      // sequence through the second cycle, where the entry can be written
      if (force_after) inject_at = idle_from - 1;
      if (inject_at >= cycle + 1) begin
        aim_inject = inject_at;
        if (force_after) aim_force = inject_at + 1;
        else if ($urandom_range(1) == 1) aim_cross = inject_at + 3;
      end
    end
    // Injection and own edge in the same cycle, the edge in a chosen bin and
    // the injection's q mostly below it
    if (fine_test && inject_enable && !inj_pending && $urandom_range(999) < pair_per_mille) begin
      longint at = idle_from - 2 + longint'($urandom_range(2));
      if (at >= cycle + 2) begin
        aim_inject   = at;
        aim_self     = at + 2;
        aim_self_q   = $urandom_range(3, 1);
        aim_inject_q = $urandom_range(3) == 0 ? $urandom_range(3) : $urandom_range(aim_self_q - 1);
        if (aim_cross >= at - 1 && aim_cross <= at + 1) aim_cross = -1;
        if (aim_force >= at - 1 && aim_force <= at + 1) aim_force = -1;
      end
    end
  endfunction

  // Front-end and trigger drivers, deciding the inputs of the next cycle

  // Most tests place an injection only where the channel cannot sit in a
  // hold-off without a sequence two cycles later, and the inject test keeps
  // that case. No trigger and no spurious answer is sent in the injection
  // cycle and the one after, so that nothing ends in between.
  function automatic bit inject_leaves_no_holdoff_gap(longint inject_at);
    longint limit;
    foreach (disc_edges[index])
    if (disc_edges[index] >= inject_at - 2 && disc_edges[index] <= inject_at - 1) return 1'b0;
    if (edge_seen === 1'b1 && !src_self) return 1'b0;
    if (!seq_active) return idle_from <= inject_at + 3;
    if (seq.conv_start >= cycle) return 1'b0;
    limit = seq.conv_start + seq.conv_timeout;
    if (seq.stamp_cycle + seq.horizon - 3 < limit) limit = seq.stamp_cycle + seq.horizon - 3;
    if (limit < inject_at + 2) return 1'b0;
    foreach (answers[index]) if (answers[index].cycle <= inject_at + 1) return 1'b0;
    return 1'b1;
  endfunction

  task automatic start_disc_pulse(bit aimed = 1'b0);
    longint edge_cycle = cycle + 1;
    bit     late_write = 1'b0;
    real now_ns = $realtime;
    real next_edge_ns = now_ns + CLOCK_NS / 2;
    real earliest_ns = disc_fall_ns + 2 * CLOCK_NS + EDGE_MARGIN_PS / 1000.0;
    real offset_ns;
    real high_ns;
    if (disc_high) return;
    offset_ns = EDGE_MARGIN_PS / 1000.0 + $urandom_range(CLOCK_PS - 2 * EDGE_MARGIN_PS) / 1000.0;
    if (fine_test) begin
      int instant[5];
      // A nonblocking write loses the race with a sampling flop in the same
      // time step and a blocking one wins it, so half the pulses use each
      late_write = $urandom_range(1);
      instant[0] = EDGE_MARGIN_PS;
      for (int p = 1; p <= 3; p++) instant[p] = int'(dll.edge_delay(p));
      instant[4] = CLOCK_PS - EDGE_MARGIN_PS;
      if (aimed && aim_self_q >= 0) begin
        offset_ns  = $urandom_range(instant[aim_self_q+1] - 1, instant[aim_self_q] + 1) / 1000.0;
        aim_self_q = -1;
      end else if ($urandom_range(999) < coincide_per_mille) begin
        offset_ns = (instant[$urandom_range(3, 1)] + $urandom_range(2) - 1) / 1000.0;
      end
    end
    if (next_edge_ns + offset_ns < earliest_ns) begin
      offset_ns = earliest_ns - next_edge_ns;
      if (offset_ns > CLOCK_NS - EDGE_MARGIN_PS / 1000.0) return;
    end
    high_ns = 2 * CLOCK_NS + EDGE_MARGIN_PS / 1000.0 + $urandom_range(CLOCK_PS * 4) / 1000.0;
    if ($urandom_range(9) == 0) high_ns += $urandom_range(CLOCK_PS * 40) / 1000.0;
    disc_high = 1'b1;
    disc_edges.push_back(cycle + 1);
    last_edge_cycle = cycle + 1;
    fork
      begin
        #(CLOCK_NS / 2 + offset_ns);
        if (late_write) disc <= 1'b1;
        else disc = 1'b1;
        disc_rise_ps[edge_cycle] = longint'($realtime * 1000.0 + 0.5);
        #(high_ns) disc = 1'b0;
        disc_fall_ns = $realtime;
        disc_high    = 1'b0;
      end
    join_none
  endtask

  // Configuration, applied at the next clock edge like every other input
  logic        next_enable = 1'b1;
  logic        next_src_self = 1'b1;
  logic        next_src_cross = 1'b0;
  logic        next_src_periodic = 1'b0;
  logic        next_inject_enable = 1'b0;
  logic [ 1:0] next_samples = '0;
  logic [ 7:0] next_holdoff = 8'd4;
  logic [ 7:0] next_conv_timeout = 8'd48;
  logic [15:0] next_horizon = 16'd256;

  logic        next_adc_done;
  logic [ 7:0] next_adc_code;
  logic next_cross_fire, next_force_fire, next_inject_fire;
  logic [31:0] next_tile;
  int          next_epoch;

  task automatic drive_next();
    longint next = cycle + 1;
    bit     sync_now;

    // Syncs are kept further apart than the longest sequence, so that at
    // most one falls inside it and two-bit epochs still order correctly
    sync_now = stimulus_on && next - last_sync_cycle >= SYNC_SPACING;
    if (sync_now) sync_now = $urandom_range(999) < sync_per_mille;
    if (sync_now) begin
      last_sync_cycle = next;
      next_tile       = $urandom;
      next_epoch      = epoch_now + 1;
      syncs++;
      if (fine_test && $urandom_range(2) == 0) begin
        fine_now = !fine_now;
        fine_switches++;
      end
      if (trace) $display("cycle %0d: sync to %0h in the next cycle", cycle, next_tile);
    end else begin
      next_tile  = tile_at(cycle) + 1;
      next_epoch = epoch_now;
    end
    tile_ring[int'(next%16)]  = next_tile;
    epoch_ring[int'(next%16)] = next_epoch;
    fine_ring[int'(next%16)]  = fine_now;
    epoch_now                 = next_epoch;

    // Discriminator
    if (stimulus_on && (aim_self == next + 2 || $urandom_range(999) < self_per_mille))
      start_disc_pulse(aim_self == next + 2);

    next_inject_fire = 1'b0;
    if (stimulus_on && !inj_pending && !inject_fire && next - last_inject_cycle > 4 &&
        (aim_inject == next || $urandom_range(
            999
        ) < inject_per_mille) && (inject_anywhere || inject_leaves_no_holdoff_gap(
            next
        ))) begin
      next_inject_fire  = 1'b1;
      next_inject_code  = 8'($urandom);
      last_inject_cycle = next;
      if (fine_test) begin
        next_inject_q = (aim_inject == next && aim_inject_q >= 0) ? 2'(aim_inject_q) : 2'($urandom);
        if (!fine_at(next)) next_inject_q = 2'd0;
        aim_inject_q = -1;
      end
      if (!inject_anywhere) hush_until = next + 1;
    end

    // Cross fan-out as the channel array forms it: another channel's edge, or
    // this channel's own edge when its self source is off
    next_cross_fire = stimulus_on && next > hush_until &&
        (aim_cross == next || $urandom_range(999) < other_per_mille);
    // The fan-out carries the smallest q of the edges in the window
    next_cross_q = 2'd0;
    if (fine_test && fine_at(cycle - 2)) begin
      int q = next_cross_fire ? $urandom_range(3) : 3;
      if (edge_seen === 1'b1 && !src_self && own_q < q) q = own_q;
      next_cross_q = 2'(q);
    end
    if (edge_seen === 1'b1 && !src_self) next_cross_fire = 1'b1;

    next_force_fire = 1'b0;
    if (stimulus_on && next > hush_until && (aim_force == next ||
        (next - last_force_cycle >= force_spacing && $urandom_range(
            999
        ) < force_per_mille))) begin
      next_force_fire  = 1'b1;
      last_force_cycle = next;
    end

    // Converter: answers follow adc_start, an aborted conversion is never
    // answered after the next adc_start
    if (adc_start === 1'b1) begin
      longint limit;
      int     mode = $urandom_range(999);
      longint answer;
      while (answers.size() > 0 && answers[$].cycle > cycle) void'(answers.pop_back());
      limit = seq.conv_start + seq.conv_timeout;
      if (seq.stamp_cycle + seq.horizon - 3 < limit) limit = seq.stamp_cycle + seq.horizon - 3;
      if (mode < adc_never_per_mille) answer = -1;
      else if (mode < adc_never_per_mille + adc_exact_per_mille) answer = limit;
      else if (mode < adc_never_per_mille + adc_exact_per_mille + adc_late_per_mille)
        answer = limit + 1 + longint'($urandom_range(3));
      else answer = cycle + 1 + longint'($urandom_range(adc_delay_max - 1));
      if (answer > cycle) answers.push_back('{answer, 8'($urandom)});
    end
    while (answers.size() > 0 && answers[0].cycle < next) void'(answers.pop_front());
    next_adc_done = 1'b0;
    next_adc_code = 8'($urandom);
    if (answers.size() > 0 && answers[0].cycle == next) begin
      answer_t answer = answers.pop_front();
      next_adc_done = 1'b1;
      next_adc_code = answer.code;
    end else if (stimulus_on && next > hush_until && adc_done !== 1'b1 && $urandom_range(
            999
        ) < spurious_per_mille && !(answers.size() > 0 && answers[0].cycle == next + 1)) begin
      next_adc_done = 1'b1;
    end

    // Merge side
    if (stall_left > 0) stall_left--;
    else if ($urandom_range(999) < stall_per_mille) stall_left = $urandom_range(stall_max);

    // Configuration that may change at any cycle
    if (stimulus_on && $urandom_range(999) < retune_per_mille) begin
      if ($urandom_range(1) == 0) next_conv_timeout = 8'(pick_conv_timeout());
      else next_horizon = 16'(pick_horizon());
    end
  endtask

  always @(posedge clk) begin
    cycle         <= cycle + 1;
    edge_time     <= tile_at(cycle - 1);
    edge_epoch    <= 2'(epoch_at(cycle - 1));
    cross_time    <= tile_at(cycle - 2);
    cross_epoch   <= 2'(epoch_at(cycle - 2));
    edge_fine     <= fine_at(cycle - 1);
    cross_fine    <= fine_at(cycle - 2);
    cross_q       <= next_cross_q;
    force_fine    <= fine_now;
    force_time    <= next_tile;
    force_epoch   <= 2'(next_epoch);
    cross_fire    <= running && next_cross_fire;
    force_fire    <= running && next_force_fire;
    inject_fire   <= running && next_inject_fire;
    adc_done      <= running && next_adc_done;
    adc_code      <= next_adc_code;
    m_head_ready  <= running && stall_left == 0 && $urandom_range(999) < ready_per_mille;
    enable        <= next_enable;
    src_self      <= next_src_self;
    src_cross     <= next_src_cross;
    src_periodic  <= next_src_periodic;
    inject_enable <= next_inject_enable;
    samples       <= next_samples;
    holdoff       <= next_holdoff;
    conv_timeout  <= next_conv_timeout;
    horizon       <= next_horizon;
    if (inject_fire) begin
      inject_time  <= force_time;
      inject_epoch <= force_epoch;
      inject_code  <= next_inject_code;
      inject_fine  <= force_fine;
      inject_q     <= next_inject_q;
    end
  end

  // Instants of the clock and phase edges of each cycle
  always @(posedge clk) begin
    clk_rise_ps[int'((cycle+1)%16)] = longint'($realtime * 1000.0 + 0.5);
    for (int p = 1; p <= 3; p++) phase_rise_ps[int'((cycle+1)%16)][p] = -1;
  end

  for (genvar p = 1; p <= 3; p++) begin : g_phase_rise
    always @(posedge clk_phase[p-1])
      phase_rise_ps[int'(cycle%16)][p] = longint'($realtime * 1000.0 + 0.5);
  end

  always @(negedge clk) begin
    if (running) model_step();
    drive_next();
  end

  // Configuration choices

  function automatic int pick_conv_timeout();
    int pick = $urandom_range(99);
    if (pick < 5) return 0;
    if (pick < 10) return $urandom_range(1, 3);
    if (pick < 15) return 255;
    return $urandom_range(2, conv_timeout_max);
  endfunction

  // An injection is written three cycles after its stamp at the earliest, so
  // a horizon below 8 is kept to phases without injection
  function automatic int pick_horizon();
    int pick = $urandom_range(999);
    if (pick < 50) return $urandom_range(next_inject_enable ? 8 : 0, 12);
    if (pick < 50 + horizon_large_per_mille) return $urandom_range(256, 65535);
    return $urandom_range(8, horizon_max);
  endfunction

  function automatic int pick_holdoff();
    int pick = $urandom_range(9);
    if (holdoff_list.size() > 0) return holdoff_list[$urandom_range(holdoff_list.size()-1)];
    case (pick)
      0:       return 0;
      1:       return 255;
      2, 3:    return $urandom_range(1, 3);
      default: return $urandom_range(0, 40);
    endcase
  endfunction

  task automatic configure_phase(int phase);
    configure_sources(phase);
    if (fine_test)
      for (int p = 1; p <= 3; p++)
        dll.set_offset(p, $urandom_range(2 * phase_offset_max) - phase_offset_max);
    next_horizon = 16'(pick_horizon());
  endtask

  task automatic configure_sources(int phase);
    next_enable        = $urandom_range(19) != 0;
    next_src_self      = $urandom_range(3) != 0;
    next_src_cross     = $urandom_range(1);
    next_src_periodic  = $urandom_range(1);
    next_inject_enable = $urandom_range(1);
    next_samples       = 2'($urandom_range(3));
    next_holdoff       = 8'(pick_holdoff());
    next_conv_timeout  = 8'(pick_conv_timeout());
    ready_per_mille    = $urandom_range(1) ? 1000 : $urandom_range(300, 1000);
    if (test_name == "sources") begin
      next_enable = 1'b1;
      case (phase % 5)
        0:       {next_src_self, next_src_cross, next_src_periodic, next_inject_enable} = 4'b1000;
        1:       {next_src_self, next_src_cross, next_src_periodic, next_inject_enable} = 4'b0100;
        2:       {next_src_self, next_src_cross, next_src_periodic, next_inject_enable} = 4'b0010;
        3:       {next_src_self, next_src_cross, next_src_periodic, next_inject_enable} = 4'b0001;
        default: {next_src_self, next_src_cross, next_src_periodic, next_inject_enable} = 4'b1111;
      endcase
    end
    if (test_name == "inject") begin
      next_inject_enable = 1'b1;
      next_src_cross     = 1'b1;
      next_enable        = $urandom_range(9) != 0;
    end
    if (test_name == "fine") begin
      next_enable        = $urandom_range(9) != 0;
      next_src_self      = $urandom_range(4) != 0;
      next_inject_enable = $urandom_range(3) != 0;
    end
    if (test_name == "samples") begin
      next_enable  = 1'b1;
      next_samples = 2'(phase % 4);
    end
    if (test_name == "holdoff" || test_name == "deadline") begin
      next_enable       = 1'b1;
      next_src_self     = 1'b1;
      next_src_cross    = 1'b1;
      next_src_periodic = 1'b1;
    end
  endtask

  // Wait until nothing is in flight in the channel, so that configuration
  // without a defined change cycle can be written
  task automatic wait_quiet();
    stimulus_on = 1'b0;
    aim_self    = -1;
    aim_cross   = -1;
    aim_force   = -1;
    aim_inject  = -1;
    do
      @(negedge clk);
    while (seq_active || cycle < idle_from + 2 || inj_pending || disc_high ||
           cycle < last_edge_cycle + 6 || answers.size() > 0 || cross_fire || edge_seen);
  endtask

  task automatic drain();
    wait_quiet();
    stall_left      = 0;
    ready_per_mille = 1000;
    do @(negedge clk); while (fifo.size() > 0 || run_open);
    repeat (20) @(negedge clk);
  endtask

  // Saturation phases hold the head for long stretches

  task automatic saturate_count();
    int saved = other_per_mille;
    int start_drops;
    wait_quiet();
    start_drops                                                            = drops;
    next_enable                                                            = 1'b1;
    {next_src_self, next_src_cross, next_src_periodic, next_inject_enable} = 4'b0100;
    next_samples                                                           = 2'd0;
    next_holdoff                                                           = 8'd0;
    next_conv_timeout                                                      = 8'd40;
    next_horizon                                                           = 16'd400;
    ready_per_mille                                                        = 0;
    other_per_mille                                                        = 300;
    @(negedge clk);
    stimulus_on = 1'b1;
    while (drops < start_drops + RUN_COUNT_MAX + 100) @(negedge clk);
    ready_per_mille = 1000;
    other_per_mille = saved;
  endtask

  task automatic saturate_span();
    int saved = force_per_mille;
    int saved_spacing = force_spacing;
    wait_quiet();
    force_spacing                                                          = 256;
    next_enable                                                            = 1'b1;
    {next_src_self, next_src_cross, next_src_periodic, next_inject_enable} = 4'b0010;
    next_samples                                                           = 2'd1;
    ready_per_mille                                                        = 0;
    force_per_mille                                                        = 1000;
    @(negedge clk);
    stimulus_on = 1'b1;
    repeat (RUN_SPAN_MAX + 3000) @(negedge clk);
    ready_per_mille = 1000;
    force_per_mille = saved;
    force_spacing   = saved_spacing;
  endtask

  // Test setup

  task automatic setup_test();
    case (test_name)
      "random": begin
        target_entries       = 4000;
        sync_per_mille       = 2;
        stall_per_mille      = 5;
        stall_max            = 300;
        aim_per_mille        = 200;
        aim_inject_per_mille = 200;
      end
      "holdoff": begin
        target_entries  = 2000;
        holdoff_list    = '{0, 1, 2, 3, 4, 5, 255};
        aim_per_mille   = 900;
        self_per_mille  = 5;
        other_per_mille = 3;
        force_spacing   = 2;
      end
      "deadline": begin
        target_entries          = 2000;
        adc_exact_per_mille     = 300;
        adc_late_per_mille      = 200;
        adc_never_per_mille     = 100;
        adc_delay_max           = 40;
        retune_per_mille        = 100;
        horizon_max             = 60;
        horizon_large_per_mille = 20;
        conv_timeout_max        = 20;
        aim_per_mille           = 300;
      end
      "drops": begin
        target_entries         = 2000;
        stall_per_mille        = 20;
        stall_max              = 400;
        self_per_mille         = 60;
        other_per_mille        = 40;
        force_spacing          = 8;
        force_per_mille        = 40;
        inject_per_mille       = 20;
        holdoff_list           = '{0, 1, 2, 4, 8};
        count_saturation_phase = 1;
        span_saturation_phase  = 1;
      end
      "sources": begin
        target_entries       = 2500;
        aim_per_mille        = 500;
        aim_inject_per_mille = 300;
        force_spacing        = 2;
        force_per_mille      = 20;
        inject_per_mille     = 10;
        sync_per_mille       = 2;
      end
      "inject": begin
        target_entries       = 2000;
        inject_anywhere      = 1'b1;
        inject_per_mille     = 50;
        aim_per_mille        = 600;
        aim_inject_per_mille = 800;
        holdoff_list         = '{0, 1, 2, 3, 4, 6, 10};
        force_spacing        = 2;
        force_per_mille      = 10;
      end
      "samples": begin
        target_entries      = 2000;
        adc_never_per_mille = 5;
        adc_late_per_mille  = 10;
      end
      "fine": begin
        fine_test            = 1'b1;
        fine_now             = 1'b1;
        target_entries       = 2500;
        sync_per_mille       = 3;
        aim_per_mille        = 400;
        aim_inject_per_mille = 200;
        pair_per_mille       = 400;
        inject_per_mille     = 5;
        force_spacing        = 2;
        force_per_mille      = 10;
        coincide_per_mille   = 150;
        phase_offset_max     = 600;
      end
      default: `NBK_ERROR($sformatf("unknown test %s", test_name));
    endcase
  endtask

  // Per-test evidence that the targeted cases happened
  task automatic require(bit condition, string what);
    `NBK_CHECK(condition, $sformatf("test %s did not reach: %s", test_name, what));
  endtask

  task automatic final_checks();
    for (int kind = 0; kind < EV_KINDS; kind++)
      `NBK_CHECK_EQ(expected_events[kind].size(), 0, $sformatf("events of kind %0d left", kind));
    // One event per saturated run. A run whose span crossed a sync is not
    // judged by the model and may or may not have saturated.
    `NBK_CHECK(saturated_events >= saturated_runs &&
                   saturated_events <= saturated_runs + unknown_spans, $sformatf(
               "run_saturated_event %0d times for %0d saturated runs and %0d runs of unknown span",
               saturated_events,
               saturated_runs,
               unknown_spans));
    `NBK_CHECK_EQ(fine_expected.size(), 0, "fine events left");
    require(hits_out >= target_entries / 2, "enough hits");
    case (test_name)
      "random": begin
        require(runs_out > 0, "a drop run");
        require(timeouts > 0 && late_dones > 0, "aborts and late answers");
        require(
            starts_by_source[SRC_SELF] > 0 && starts_by_source[SRC_CROSS] > 0 &&
                starts_by_source[SRC_PERIODIC] > 0 && injections_out > 0,
            "every source");
        require(syncs > 0, "a sync");
      end
      "holdoff": begin
        require(starts_at_idle > 200, "starts in the first idle cycle");
        require(ignored_edges > 50, "edges ignored in the hold-off");
      end
      "deadline": begin
        require(done_at_limit > 50, "answers in the last allowed cycle");
        require(immediate_aborts > 10, "aborts in the adc_start cycle");
        require(horizon_aborts > 20, "aborts by the horizon");
        require(zero_sample_aborts > 10, "hits without a sample");
      end
      "drops": begin
        require(runs_out > 50, "drop runs");
        require(runs_count_saturated > 0, "a run with a saturated count");
        require(runs_span_saturated > 0, "a run with a saturated span");
        require(inject_joined > 0, "an injection into a run");
        require(drops_beside_pop > 0, "a drop at a full FIFO whose head leaves in that cycle");
        require(runs_closed_on_join > 0, "a run written in the cycle a hit joins it");
      end
      "sources": begin
        require(
            starts_by_source[SRC_SELF] > 100 && starts_by_source[SRC_CROSS] > 100 &&
                starts_by_source[SRC_PERIODIC] > 100,
            "every source");
        require(injections_out > 20, "injections");
        require(priority_clashes > 20, "sources in the same cycle");
      end
      "inject": begin
        require(injections_out > 200, "injections");
        require(inject_at_two > 10, "injections written two cycles after");
      end
      "samples": begin
        for (int count = 1; count <= 4; count++)
        require(samples_seen[count] > 100, $sformatf("hits of %0d samples", count));
      end
      "fine": begin
        for (int q = 0; q < 4; q++) begin
          require(own_q_seen[q] > 20, $sformatf("own edges with q %0d", q));
          require(cross_q_seen[q] > 0, $sformatf("cross starts with q %0d", q));
        end
        require(fine_starts_by_source[SRC_CROSS] > 20 && fine_starts_by_source[SRC_PERIODIC] > 20,
                "cross and periodic starts with fine time");
        require(fine_injections > 20, "injections with fine time");
        require(inject_before_larger_q > 0, "an injection written ahead of its stamp's larger q");
        require(spec_example_cases > 0, "the injection example of the specification");
        require(coincidences > 10, "edges on a sampling instant");
        require(coincide_later > 0 && coincide_later < coincidences,
                "both outcomes of an edge on a sampling instant");
        require(coarse_hits > 50 && fine_switches > 1, "hits stamped without fine time");
        require(fine_events_seen > 20, "fine events");
      end
      default: ;
    endcase
  endtask

  initial begin
    static int phase = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    trace = $test$plusargs("trace");
    void'($value$plusargs("error_limit=%d", nbk_tb_pkg::error_limit));
    seed = nbk_tb_pkg::tb_seed();
    void'($urandom(seed));
    setup_test();
    for (int index = 0; index < 16; index++) begin
      tile_ring[index]  = 32'hFFFF_F000 + 32'($urandom_range(4000)) + index;
      epoch_ring[index] = 0;
      fine_ring[index]  = fine_now;
    end
    for (int index = 1; index < 16; index++) tile_ring[index] = tile_ring[0] + index;

    repeat (6) @(negedge clk);
    rst <= 1'b0;
    @(posedge clk);
    running = 1'b1;

    while (hits_out < target_entries) begin
      wait_quiet();
      configure_phase(phase);
      @(negedge clk);
      stimulus_on = 1'b1;
      repeat (phase_cycles) @(negedge clk);
      phase++;
      if (phase == 3 && count_saturation_phase != 0) saturate_count();
      if (phase == 5 && span_saturation_phase != 0) saturate_span();
      if (phase > 400) break;
    end
    drain();
    final_checks();
    $display(
        "channel %s: %0d entries (%0d hits, %0d runs), %0d sequences, self %0d cross %0d periodic %0d",
        test_name, entries_out, hits_out, runs_out, sequences, starts_by_source[SRC_SELF],
        starts_by_source[SRC_CROSS], starts_by_source[SRC_PERIODIC]);
    $display(
        "channel %s: samples 1-4 %0d %0d %0d %0d, drops %0d, aborts %0d (%0d immediate, %0d horizon, %0d empty), late %0d",
        test_name, samples_seen[1], samples_seen[2], samples_seen[3], samples_seen[4], drops,
        timeouts, immediate_aborts, horizon_aborts, zero_sample_aborts, late_dones);
    $display(
        "channel %s: answers at the limit %0d, starts at idle %0d, ignored edges %0d, clashes %0d, injections %0d (%0d at +2, %0d into runs), syncs %0d",
        test_name, done_at_limit, starts_at_idle, ignored_edges, priority_clashes, injections_out,
        inject_at_two, inject_joined, syncs);
    $display(
        "channel %s: saturated runs %0d (count %0d, span %0d), saturation events %0d, saturating joins %0d, unchecked spans %0d",
        test_name, saturated_runs, runs_count_saturated, runs_span_saturated, saturated_events,
        saturating_joins, unknown_spans);
    $display(
        "channel %s: drops at a full FIFO with a pop in the same cycle %0d, runs written as a hit joined %0d",
        test_name, drops_beside_pop, runs_closed_on_join);
    $display(
        "channel %s: own q 0-3 %0d %0d %0d %0d, cross q 0-3 %0d %0d %0d %0d, fine starts self %0d cross %0d periodic %0d, fine injections %0d (%0d ahead of a larger q, %0d as in the example), coincidences %0d (%0d later), coarse hits %0d, fine switches %0d, fine events %0d",
        test_name, own_q_seen[0], own_q_seen[1], own_q_seen[2], own_q_seen[3], cross_q_seen[0],
        cross_q_seen[1], cross_q_seen[2], cross_q_seen[3], fine_starts_by_source[SRC_SELF],
        fine_starts_by_source[SRC_CROSS], fine_starts_by_source[SRC_PERIODIC], fine_injections,
        inject_before_larger_q, spec_example_cases, coincidences, coincide_later, coarse_hits, fine_switches,
        fine_events_seen);
    `NBK_FINISH;
  end

endmodule
