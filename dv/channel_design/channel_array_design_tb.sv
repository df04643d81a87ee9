// Channel array fine-time cases on four channels: cross fan-out q, injection
// fine value, forced hits and code-density events, with ideal phase clocks
module nbk_channel_array_design_tb;

  `include "nbk_tb.svh"
  `include "nbk_defs.vh"

  localparam int CHANNELS = 4;
  localparam int PERIOD = 10;
  localparam int PERIOD_PS = PERIOD * 1000;
  localparam int BIN_PS = PERIOD_PS / NBK_PHASES;
  localparam int ADC_CYCLES = 2;

  logic clk = 1'b0;
  always #(PERIOD / 2) clk = ~clk;

  nbk_tb_watchdog u_watchdog (.clk(clk));

  // Ideal phase clocks, rising edges only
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

  // DUT
  logic                               rst = 1'b1;
  logic [               CHANNELS-1:0] disc = '0;
  wire  [               CHANNELS-1:0] adc_start;
  logic [               CHANNELS-1:0] adc_done = '0;
  logic [    CHANNELS*NBK_CODE_W-1:0] adc_code = '0;
  logic [               CHANNELS-1:0] ch_enable = '1;
  logic                               src_self = 1'b1;
  logic                               src_cross = 1'b1;
  logic                               src_periodic = 1'b0;
  logic                               src_inject = 1'b0;
  logic [               CHANNELS-1:0] inj_mask = '0;
  logic [             NBK_CODE_W-1:0] inj_code = '0;
  logic [             NBK_FINE_W-1:0] inj_fine = '0;
  logic [             NBK_TIME_W-1:0] edge_time = '0;
  logic [            NBK_EPOCH_W-1:0] edge_epoch = '0;
  logic                               edge_fine = 1'b0;
  logic                               force_fire = 1'b0;
  logic [             NBK_TIME_W-1:0] force_time = '0;
  logic [            NBK_EPOCH_W-1:0] force_epoch = '0;
  logic                               force_fine = 1'b0;
  logic                               inject_fire = 1'b0;
  logic [             NBK_TIME_W-1:0] inject_time = '0;
  logic [            NBK_EPOCH_W-1:0] inject_epoch = '0;
  logic                               inject_fine = 1'b0;
  wire  [               CHANNELS-1:0] head_valid;
  logic [               CHANNELS-1:0] head_ready = '1;
  wire  [CHANNELS*NBK_ENT_FINE_W-1:0] head_data;
  wire  [               CHANNELS-1:0] hit_event;
  wire  [               CHANNELS-1:0] drop_event;
  wire  [               CHANNELS-1:0] timeout_event;
  wire  [               CHANNELS-1:0] late_done_event;
  wire  [               CHANNELS-1:0] run_saturated_event;
  wire  [               CHANNELS-1:0] fine_event;
  wire  [    CHANNELS*NBK_FINE_W-1:0] fine_event_q;

  nbk_channel_array #(
      .NUM_CHANNELS(CHANNELS)
  ) dut (
      .clk                (clk),
      .rst                (rst),
      .clk_phase          (clk_phase),
      .disc               (disc),
      .adc_start          (adc_start),
      .adc_done           (adc_done),
      .adc_code           (adc_code),
      .ch_enable          (ch_enable),
      .src_self           (src_self),
      .src_cross          (src_cross),
      .src_periodic       (src_periodic),
      .src_inject         (src_inject),
      .inj_mask           (inj_mask),
      .inj_code           (inj_code),
      .inj_fine           (inj_fine),
      .samples            (2'd0),
      .holdoff            (8'd2),
      .conv_timeout       (8'd20),
      .horizon            (16'd60),
      .edge_time          (edge_time),
      .edge_epoch         (edge_epoch),
      .edge_fine          (edge_fine),
      .force_fire         (force_fire),
      .force_time         (force_time),
      .force_epoch        (force_epoch),
      .force_fine         (force_fine),
      .inject_fire        (inject_fire),
      .inject_time        (inject_time),
      .inject_epoch       (inject_epoch),
      .inject_fine        (inject_fine),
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

  // Time as the timing unit gives it: edge copies two cycles late, the
  // periodic and injection copies of their own cycle, each with the
  // fine-time mode in force in the cycle it stands for
  longint        cycle = 0;
  logic   [31:0] tile_at             [longint];
  bit            fine_at             [longint];
  logic   [31:0] tile = 32'd7000;
  bit            fine_now = 1'b0;

  // Directed triggers, by cycle
  longint        plan_force_at = -1;
  longint        plan_inject_at = -1;

  // ADC: every start answered ADC_CYCLES later with the channel in the code
  longint        answer_at           [CHANNELS];
  logic   [ 7:0] answer_code         [CHANNELS];

  // Logs: entries read and code-density events, by channel
  typedef struct {
    bit          run;
    logic [31:0] stamp;
    logic [1:0]  q;
    bit          fine;
    logic [7:0]  code;
  } entry_t;

  entry_t       read_log   [CHANNELS][$];
  longint       event_cycle[CHANNELS][$];
  logic   [1:0] event_q    [CHANNELS][$];

  initial for (int channel = 0; channel < CHANNELS; channel++) answer_at[channel] = -1;

  always @(posedge clk) begin
    if (!rst) begin
      for (int channel = 0; channel < CHANNELS; channel++) begin
        logic [NBK_ENT_FINE_W-1:0] value;
        value = head_data[NBK_ENT_FINE_W*channel+:NBK_ENT_FINE_W];
        if (head_valid[channel] && head_ready[channel]) begin
          read_log[channel].push_back('{value[NBK_ENT_RUN],
                                      value[NBK_ENT_STAMP_HI:NBK_ENT_STAMP_LO],
                                      value[NBK_ENT_Q_HI:NBK_ENT_Q_LO], value[NBK_ENT_FINE],
                                      value[NBK_ENT_PAYLOAD_LO+:NBK_CODE_W]});
        end
        if (fine_event[channel] === 1'b1) begin
          event_cycle[channel].push_back(cycle);
          event_q[channel].push_back(fine_event_q[NBK_FINE_W*channel+:NBK_FINE_W]);
        end
        if (adc_start[channel]) begin
          answer_at[channel]   = cycle + longint'(ADC_CYCLES);
          answer_code[channel] = 8'h10 * 8'(channel) + 8'(cycle);
        end
      end
    end

    // Next cycle
    cycle++;
    tile++;
    tile_at[cycle] = tile;
    fine_at[cycle] = fine_now;
    edge_time   <= tile_at.exists(cycle - 2) ? tile_at[cycle-2] : '0;
    edge_fine   <= fine_at.exists(cycle - 2) ? fine_at[cycle-2] : 1'b0;
    force_fire  <= (cycle == plan_force_at);
    force_time  <= tile;
    force_fine  <= fine_now;
    inject_fire <= (cycle == plan_inject_at);
    inject_time <= tile;
    inject_fine <= fine_now;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      adc_done[channel]                        <= (answer_at[channel] == cycle);
      adc_code[NBK_CODE_W*channel+:NBK_CODE_W] <= answer_code[channel];
    end
  end

  // Rising edges of several channels in cycle at, each offset_ps into it
  task automatic edges_at(longint at, int offset_ps[CHANNELS], bit [CHANNELS-1:0] which);
    int order          [$];
    int elapsed_ps = 0;
    while (cycle < at - 1) @(negedge clk);
    if (cycle != at - 1) `NBK_ERROR($sformatf("edges for cycle %0d planned late", at));
    for (int channel = 0; channel < CHANNELS; channel++)
      if (which[channel]) order.push_back(channel);
    order.sort() with (offset_ps[item]);
    #(PERIOD / 2);
    foreach (order[index]) begin
      #(real'(offset_ps[order[index]] - elapsed_ps) / 1000.0);
      elapsed_ps         = offset_ps[order[index]];
      disc[order[index]] = 1'b1;
    end
    `NBK_CHECK_EQ(cycle, at, "cycle of the directed edges");
    repeat (3) @(posedge clk);
    #3;
    disc = '0;
  endtask

  // Every channel idle again and every entry read
  task automatic settle(longint after);
    while (cycle < after + 20 || head_valid != '0) @(negedge clk);
    repeat (4) @(negedge clk);
  endtask

  function automatic void clear_logs();
    for (int channel = 0; channel < CHANNELS; channel++) begin
      read_log[channel].delete();
      event_cycle[channel].delete();
      event_q[channel].delete();
    end
  endfunction

  // One entry read on every channel in expected_mask and none elsewhere
  function automatic void expect_entries(string name, bit [CHANNELS-1:0] expected_mask,
                                         logic [31:0] stamp, logic [1:0] q[CHANNELS], bit fine,
                                         bit check_code, logic [7:0] code);
    for (int channel = 0; channel < CHANNELS; channel++) begin
      int count = expected_mask[channel] ? 1 : 0;
      `NBK_CHECK(read_log[channel].size() == count, $sformatf(
                 "%s: channel %0d read %0d entries, expected %0d",
                 name,
                 channel,
                 read_log[channel].size(),
                 count
                 ));
      if (count == 1 && read_log[channel].size() == 1) begin
        entry_t got = read_log[channel][0];
        `NBK_CHECK(
            !got.run && got.stamp == stamp && got.q == q[channel] && got.fine == fine &&
                   (!check_code || got.code == code),
            $sformatf(
            "%s: channel %0d entry stamp %0d q %0d fine %b code %h, expected %0d q %0d fine %b",
            name,
            channel,
            got.stamp,
            got.q,
            got.fine,
            got.code,
            stamp,
            q[channel],
            fine
            ));
      end
    end
  endfunction

  // Code-density events one cycle after the channel takes the hit
  function automatic void expect_events(string name, bit [CHANNELS-1:0] expected_mask, longint at,
                                        logic [1:0] q[CHANNELS]);
    for (int channel = 0; channel < CHANNELS; channel++) begin
      bit match = event_cycle[channel].size() == (expected_mask[channel] ? 1 : 0);
      if (match && expected_mask[channel])
        match = event_cycle[channel][0] == at && event_q[channel][0] == q[channel];
      `NBK_CHECK(match, $sformatf(
                 "%s: channel %0d events %p with q %p, expected %0d with q %0d",
                 name,
                 channel,
                 event_cycle[channel],
                 event_q[channel],
                 expected_mask[channel],
                 q[channel]
                 ));
    end
  endfunction

  initial begin
    longint       at;
    logic   [1:0] q      [CHANNELS];
    logic   [1:0] edge_q [CHANNELS];
    int           offsets[CHANNELS];
    logic   [1:0] none   [CHANNELS];

    none = '{0, 0, 0, 0};
    $display("channel_array_design: %0d channels, directed fine-time cases", CHANNELS);
    repeat (4) @(posedge clk);
    rst <= 1'b0;
    fine_now = 1'b1;
    repeat (4) @(negedge clk);

    // Own edges with q 3 and 1 in one window: each channel keeps its own q,
    // the others take the smaller one from the fan-out, and only the own
    // edges count
    clear_logs();
    at      = cycle + 3;
    offsets = '{9000, 0, 3000, 0};
    edges_at(at, offsets, 4'b0101);
    settle(at);
    q = '{3, 1, 1, 1};
    expect_entries("two edges, self and cross", 4'b1111, tile_at[at], q, 1, 0, 0);
    expect_events("two edges, self and cross", 4'b0101, at + 3, q);

    // Self source off: every channel, the own one included, takes the
    // fan-out, and nothing counts
    src_self <= 1'b0;
    clear_logs();
    at      = cycle + 3;
    offsets = '{0, 6000, 0, 0};
    edges_at(at, offsets, 4'b0010);
    settle(at);
    q = '{2, 2, 2, 2};
    expect_entries("one edge, cross only", 4'b1111, tile_at[at], q, 1, 0, 0);
    expect_events("one edge, cross only", 4'b0000, 0, none);

    // A disabled channel's edge is left out of the smallest q
    src_self  <= 1'b1;
    ch_enable <= 4'b0111;
    clear_logs();
    at      = cycle + 3;
    offsets = '{5500, 8000, 0, 1000};
    edges_at(at, offsets, 4'b1011);
    settle(at);
    q = '{2, 3, 2, 0};
    expect_entries("edge of a disabled channel", 4'b0111, tile_at[at], q, 1, 0, 0);
    expect_events("edge of a disabled channel", 4'b0011, at + 3, q);
    ch_enable <= 4'b1111;

    // Without fine time in force: q 0, no fine bit, no event
    fine_now = 1'b0;
    repeat (3) @(negedge clk);
    clear_logs();
    at      = cycle + 3;
    offsets = '{0, 0, 0, 6000};
    edges_at(at, offsets, 4'b1000);
    settle(at);
    expect_entries("edge without fine time", 4'b1111, tile_at[at], none, 0, 0, 0);
    expect_events("edge without fine time", 4'b0000, 0, none);

    // Injection: INJ_CODE.fine only with fine time in force
    src_inject <= 1'b1;
    inj_mask   <= 4'b0101;
    inj_code   <= 8'h5A;
    inj_fine   <= 2'd2;
    clear_logs();
    at             = cycle + 3;
    plan_inject_at = at;
    settle(at);
    expect_entries("injection without fine time", 4'b0101, tile_at[at], none, 0, 1, 8'h5A);
    fine_now = 1'b1;
    for (int value = 0; value < NBK_PHASES; value++) begin
      inj_fine <= 2'(value);
      inj_code <= 8'h60 + 8'(value);
      clear_logs();
      at             = cycle + 3;
      plan_inject_at = at;
      settle(at);
      q = '{2'(value), 2'(value), 2'(value), 2'(value)};
      expect_entries($sformatf("injection with fine %0d", value), 4'b0101, tile_at[at], q, 1, 1,
                     8'h60 + 8'(value));
      expect_events($sformatf("injection with fine %0d", value), 4'b0000, 0, none);
    end
    src_inject   <= 1'b0;

    // Periodic trigger: q 0 with the fine bit, no event
    src_self     <= 1'b0;
    src_cross    <= 1'b0;
    src_periodic <= 1'b1;
    clear_logs();
    at            = cycle + 3;
    plan_force_at = at;
    settle(at);
    expect_entries("periodic trigger", 4'b1111, tile_at[at], none, 1, 0, 0);
    expect_events("periodic trigger", 4'b0000, 0, none);

    `NBK_FINISH;
  end

endmodule
