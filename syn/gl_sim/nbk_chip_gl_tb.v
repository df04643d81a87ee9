// Top-level test of nbk_chip for the netlist and the RTL
`timescale 1ns / 1ps

module nbk_chip_gl_tb;

  parameter integer CHANNELS = 8;
  parameter integer RESET_CYCLES = 16;
  parameter integer LINK_PORT = 2;
  parameter integer CHANNEL = 5;
  parameter [6:0] NEW_ID = 7'h2A;
  parameter [7:0] ADC_VALUE = 8'h9D;
  parameter integer ADC_CYCLES = 4;
  parameter real DISC_OFFSET = 3.3;
  parameter [7:0] FINE_ADC_VALUE = 8'h5A;
  parameter real FINE_OFFSET = 9.8;
  parameter [31:0] FINE_SYNC_BASE = 32'h00A0_0000;
  parameter [6:0] SYNC_SEQUENCE = 7'd1;
  parameter integer HIT_WAIT_CYCLES = 2000;
  parameter integer TAIL_CYCLES = 400;
  parameter integer BURST_WAIT_CYCLES = 3000;
  parameter integer WATCHDOG_CYCLES = 16000;

  `include "nbk_gl_link.vh"

  localparam integer PORTS = 4;
  localparam [6:0] DEFAULT_ID = 7'd126;

  // Register addresses
  localparam [7:0] ID_CODE = 8'h00;
  localparam [7:0] CHIP_ID = 8'h01;
  localparam [7:0] MODE = 8'h02;
  localparam [7:0] ROUTE = 8'h04;
  localparam [7:0] CH_ENABLE_LO = 8'h19;
  localparam [7:0] TEST_PULSE = 8'h1B;
  localparam [7:0] STATUS = 8'h1D;
  localparam [7:0] TIME = 8'h1E;
  localparam [7:0] SCRATCH = 8'h1F;
  localparam [7:0] UNLISTED = 8'h2E;
  localparam [7:0] SYNC_BASE = 8'h39;

  // Register reset values and the values we write
  localparam [31:0] ID_CODE_VALUE = 32'h4E424B01;
  localparam [31:0] ROUTE_MASK = 32'd1 << LINK_PORT;
  localparam [31:0] ROUTE_SELECTED = 32'h4000 | (LINK_PORT << 12) | ROUTE_MASK;
  localparam [31:0] SCRATCH_VALUE = 32'hA53C_0FF1;
  localparam [31:0] STREAMING_SELF = 32'h4;
  localparam [31:0] MODE_FINE = 32'h40;
  localparam [31:0] MODE_FINE_ACTIVE = 32'h80;
  localparam [31:0] MODE_DELTA = 32'h100;
  localparam [31:0] ONE_CHANNEL = 32'd1 << CHANNEL;
  localparam [31:0] ALL_CHANNELS = CHANNELS >= 32 ? 32'hFFFF_FFFF : (32'd1 << CHANNELS) - 32'd1;
  localparam [7:0] PULSE_LEVEL = 8'h6B;

  reg                   clk;
  reg  [           2:0] clk_phase;
  reg                   rst_n;
  reg  [  CHANNELS-1:0] disc;
  reg  [  CHANNELS-1:0] adc_done;
  reg  [CHANNELS*8-1:0] adc_code;
  reg  [     PORTS-1:0] loopback;
  wire                  ctl_line;
  wire [     PORTS-1:0] link_rx;
  wire [  CHANNELS-1:0] adc_start;
  wire [     PORTS-1:0] link_tx;
  wire [  CHANNELS-1:0] fe_channel_enable;
  wire [CHANNELS*4-1:0] fe_threshold_trim;
  wire [           7:0] fe_test_pulse_level;

`ifdef NBK_GL_RTL
  nbk_chip #(
      .NUM_CHANNELS(CHANNELS)
  ) dut (
`else
  nbk_chip dut (
`endif
      .clk                (clk),
      .clk_phase          (clk_phase),
      .rst_n              (rst_n),
      .disc               (disc),
      .adc_start          (adc_start),
      .adc_done           (adc_done),
      .adc_code           (adc_code),
      .link_rx            (link_rx),
      .link_tx            (link_tx),
      .fe_channel_enable  (fe_channel_enable),
      .fe_threshold_trim  (fe_threshold_trim),
      .fe_test_pulse_level(fe_test_pulse_level)
  );

  localparam real CLK_PERIOD = 15.625;

  initial clk = 1'b0;
  always #(CLK_PERIOD / 2.0) clk = ~clk;

  // Phases
  // clk_phase[p-1] is clk delayed by p quarters of a period, where an ideal
  // DLL puts it. The delay is a transport delay, because an inertial one of
  // half a period or more would swallow every pulse.
  initial clk_phase = 3'b000;

  genvar phase;
  generate
    for (phase = 1; phase <= 3; phase = phase + 1) begin : phases
      always @(clk) clk_phase[phase-1] <= #(phase * CLK_PERIOD / 4.0) clk;
    end
  endgenerate

  // Sampling instants as generated
  // At edge n + 1 the window of cycle n is complete: the rising edges of
  // phases 1 to 3 in cycle n and edge n + 1 itself, samples 0 to 3.
  real window_time  [0:3];
  real window_start = 0.0;
  real phase_rise   [1:3];

  always @(posedge clk_phase[0]) phase_rise[1] = $realtime;
  always @(posedge clk_phase[1]) phase_rise[2] = $realtime;
  always @(posedge clk_phase[2]) phase_rise[3] = $realtime;

  always @(posedge clk) begin
    window_time[0] = phase_rise[1];
    window_time[1] = phase_rise[2];
    window_time[2] = phase_rise[3];
    window_start   = window_time[3];
    window_time[3] = $realtime;
  end

  // Cycle k starts at rising edge k. Everything in the testbench acts and
  // samples at the falling edge, where edge_count is k.
  reg [31:0] edge_count = 32'd0;
  reg [31:0] commit_edge = 32'hFFFF_FFFF;
  reg        armed = 1'b0;
  integer    first_cycle = -1;
  integer    errors = 0;

  always @(posedge clk) edge_count <= edge_count + 32'd1;

  // Links
  // The controller is on LINK_PORT. Every other port hears its own
  // transmitter half a cycle later, as from an idle neighbour.
  always @(negedge clk) loopback <= link_tx;

  genvar p;
  generate
    for (p = 0; p < PORTS; p = p + 1) begin : port
      assign link_rx[p] = p == LINK_PORT ? ctl_line : loopback[p];
      nbk_gl_link_rx #(
          .PORT(p)
      ) rx (
          .clk        (clk),
          .line       (link_tx[p]),
          .edge_count (edge_count),
          .commit_edge(commit_edge),
          .armed      (armed)
      );
    end
  endgenerate

  nbk_gl_link_tx ctl_tx (
      .clk        (clk),
      .edge_count (edge_count),
      .commit_edge(commit_edge),
      .far_xoff   (port[LINK_PORT].rx.far_xoff),
      .line       (ctl_line)
  );

  // Expected packets on the controller's port, in order
  localparam integer MAX_EXPECTED = 32;
  reg     [63:0] expected_bits   [0:MAX_EXPECTED-1];
  reg     [ 1:0] expected_kind   [0:MAX_EXPECTED-1];
  reg     [63:0] expected_mask   [0:MAX_EXPECTED-1];
  integer        expected_command[0:MAX_EXPECTED-1];
  integer        expected = 0;
  integer        checked = 0;
  integer        time_index = -1;
  integer        decode_from = -1;
  event          scored;

  function [63:0] command_packet;
    input [6:0] chip;
    input write;
    input [7:0] address;
    input [31:0] data;
    reg [63:0] bits;
    begin
      bits = {5'd0, chip, 3'd6, write, address, data, 8'h00};
      bits[7:0] = packet_crc(2'd0, bits);
      command_packet = bits;
    end
  endfunction

  function [63:0] reply_packet;
    input [6:0] chip;
    input [7:0] address;
    input [31:0] data;
    input error;
    reg [63:0] bits;
    begin
      bits = {5'd0, chip, 3'd4, address, data, error, 8'h00};
      bits[7:0] = packet_crc(2'd0, bits);
      reply_packet = bits;
    end
  endfunction

  // An untagged single-sample hit. Its fine time goes in bits [11:10],
  // which are 0 in the release format.
  function [63:0] hit_packet;
    input [6:0] chip;
    input [5:0] channel;
    input [23:0] stamp;
    input [7:0] code;
    input [1:0] fine;
    reg [63:0] bits;
    begin
      bits = {5'd0, chip, channel, stamp, code, 2'd0, fine, 2'd0, 8'h00};
      bits[7:0] = packet_crc(2'd1, bits);
      hit_packet = bits;
    end
  endfunction

  function [63:0] sync_marker_packet;
    input [6:0] chip;
    input [31:0] jump;
    input [6:0] sequence_number;
    input [1:0] epoch;
    reg [63:0] bits;
    begin
      bits = {5'd0, chip, 3'd1, jump, sequence_number, epoch, 8'h00};
      bits[7:0] = packet_crc(2'd0, bits);
      sync_marker_packet = bits;
    end
  endfunction

  task expect_packet;
    input [1:0] kind;
    input [63:0] bits;
    input [63:0] mask;
    input integer command;
    begin
      expected_kind[expected] = kind;
      expected_bits[expected] = bits;
      expected_mask[expected] = mask;
      expected_command[expected] = command;
      expected = expected + 1;
    end
  endtask

  // One register access and the reply the specification gives for it
  task access;
    input [6:0] chip;
    input write;
    input [7:0] address;
    input [31:0] data;
    input [31:0] reply_data;
    input reply_error;
    begin
      expect_packet(2'd0, reply_packet(NEW_ID, address, reply_data, reply_error), ~64'd0,
                    ctl_tx.queued);
      ctl_tx.send_packet(2'd0, command_packet(chip, write, address, data));
    end
  endtask

  task wait_for_packets;
    begin
      while (checked < expected) @(scored);
    end
  endtask

  // Front-end outputs
  // A write may show on its pin any time before its reply arrives, and
  // must show from then on.
  reg     [CHANNELS-1:0] enable_now;
  reg     [CHANNELS-1:0] enable_next;
  reg     [         7:0] level_now;
  reg     [         7:0] level_next;
  integer                enable_reply = -1;
  integer                level_reply = -1;

  initial begin
    enable_now  = {CHANNELS{1'b1}};
    enable_next = {CHANNELS{1'b1}};
    level_now   = 8'h00;
    level_next  = 8'h00;
  end

  // Scoreboard
  integer time_value;
  integer time_low;
  integer time_high;

  always @(negedge clk) begin
    while (checked < port[LINK_PORT].rx.packets) begin
      follow_packet(checked, decode_from >= 0 && checked >= decode_from);
      if (decode_from >= 0 && checked >= decode_from) begin
        // Packets of the delta-coded burst are checked by their records
      end else if (checked >= expected) begin
        errors = errors + 1;
        $display("ERROR unexpected packet %016h kind %0d at edge %0d",
                 port[LINK_PORT].rx.packet_bits[checked], port[LINK_PORT].rx.packet_kind[checked],
                 port[LINK_PORT].rx.packet_edge[checked]);
      end else begin
        if (port[LINK_PORT].rx.packet_kind[checked] !== expected_kind[checked] ||
            ((port[LINK_PORT].rx.packet_bits[checked] ^ expected_bits[checked]) &
             expected_mask[checked]) !== 64'd0) begin
          errors = errors + 1;
          $display("ERROR packet %0d: kind %0d %016h, expected kind %0d %016h (mask %016h)",
                   checked, port[LINK_PORT].rx.packet_kind[checked],
                   port[LINK_PORT].rx.packet_bits[checked], expected_kind[checked],
                   expected_bits[checked], expected_mask[checked]);
        end else begin
          $display("packet %0d at edge %0d: kind %0d %016h", checked,
                   port[LINK_PORT].rx.packet_edge[checked], expected_kind[checked],
                   port[LINK_PORT].rx.packet_bits[checked]);
        end
        if (checked == enable_reply) begin
          enable_now   = enable_next;
          enable_reply = -1;
        end
        if (checked == level_reply) begin
          level_now   = level_next;
          level_reply = -1;
        end

        // The tile time read lies between the command's last bit and the
        // start of its reply
        if (checked == time_index) begin
          time_value = port[LINK_PORT].rx.packet_bits[checked][40:9];
          time_low = ctl_tx.last_edge[expected_command[checked]] + 36 - first_cycle;
          time_high = port[LINK_PORT].rx.packet_edge[checked] - first_cycle;
          $display("TIME read %0d, bounds %0d to %0d", time_value, time_low, time_high);
          if (time_value <= time_low || time_value >= time_high) begin
            errors = errors + 1;
            $display("ERROR TIME read %0d outside %0d to %0d", time_value, time_low, time_high);
          end
        end
      end
      checked = checked + 1;
    end
    -> scored;
  end

  // Output checks
  wire [CHANNELS*6+PORTS+7:0] outputs = {
    adc_start, link_tx, fe_channel_enable, fe_threshold_trim, fe_test_pulse_level
  };

  always @(negedge clk) begin
    if (armed) begin
      if (^outputs === 1'bx) begin
        errors = errors + 1;
        if (errors <= 20) begin
          $display("ERROR edge %0d: unknown output adc_start=%b link_tx=%b enable=%b",
                   edge_count, adc_start, link_tx, fe_channel_enable);
          $display("  trim=%h level=%h", fe_threshold_trim, fe_test_pulse_level);
        end
      end
      if ((fe_channel_enable !== enable_now &&
           (enable_reply < 0 || fe_channel_enable !== enable_next)) ||
          (fe_test_pulse_level !== level_now &&
           (level_reply < 0 || fe_test_pulse_level !== level_next)) ||
          fe_threshold_trim !== {CHANNELS * 4{1'b0}}) begin
        errors = errors + 1;
        if (errors <= 20) begin
          $display("ERROR edge %0d: front-end outputs enable=%b trim=%h level=%h", edge_count,
                   fe_channel_enable, fe_threshold_trim, fe_test_pulse_level);
        end
      end
    end
  end

  // Converters
  // A channel may start once per hit, three cycles after the cycle of its
  // discriminator edge. The answer comes ADC_CYCLES after the start.
  integer hit_edge = -1;
  integer hits = 0;
  integer adc_starts = 0;
  integer adc_start_edge = -1;
  integer adc_done_edge = -1;
  integer channel;
  integer start_due[0:CHANNELS-1];
  integer done_due[0:CHANNELS-1];
  reg [7:0] adc_value[0:CHANNELS-1];

  initial begin
    for (channel = 0; channel < CHANNELS; channel = channel + 1) begin
      start_due[channel] = -1;
      done_due[channel]  = -1;
      adc_value[channel] = 8'h00;
    end
  end

  task note_hit;
    input integer which;
    input integer cycle;
    input [7:0] code;
    begin
      hits = hits + 1;
      start_due[which] = cycle + 3;
      adc_value[which] = code;
    end
  endtask

  always @(negedge clk) begin
    adc_done = {CHANNELS{1'b0}};
    if (armed) begin
      for (channel = 0; channel < CHANNELS; channel = channel + 1) begin
        if (adc_start[channel] === 1'b1) begin
          adc_starts = adc_starts + 1;
          if (start_due[channel] < 0) begin
            errors = errors + 1;
            $display("ERROR adc_start of channel %0d at edge %0d without a hit", channel,
                     edge_count);
          end else if (edge_count != start_due[channel]) begin
            errors = errors + 1;
            $display("ERROR adc_start of channel %0d at edge %0d, expected at %0d", channel,
                     edge_count, start_due[channel]);
          end
          start_due[channel] = -1;
          done_due[channel] = edge_count + ADC_CYCLES;
          adc_start_edge = edge_count;
          adc_done_edge = done_due[channel];
        end
        if (edge_count == done_due[channel]) begin
          adc_done[channel] = 1'b1;
          adc_code[8*channel+:8] = adc_value[channel];
        end
      end
    end
  end

  // Watchdog
  always @(negedge clk) begin
    if (edge_count >= WATCHDOG_CYCLES) begin
      $display("ERROR watchdog: %0d cycles, %0d of %0d expected packets seen", WATCHDOG_CYCLES,
               checked, expected);
      $display("TEST FAILED");
      $finish;
    end
  end

  // Known answers of the 8b10b table
  reg [10:0] coded;

  task check_code;
    input k;
    input [7:0] value;
    input rd;
    input [9:0] code;
    begin
      coded = code_8b10b(k, value, rd);
      if (coded[9:0] !== code) begin
        errors = errors + 1;
        $display("ERROR 8b10b %0s%02h at disparity %0d gives %b, expected %b", k ? "K" : "D",
                 value, rd, coded[9:0], code);
      end
    end
  endtask

  initial begin
    check_code(1'b1, K_IDLE, 1'b0, 10'b0011111010);
    check_code(1'b1, K_IDLE, 1'b1, 10'b1100000101);
    check_code(1'b1, K_SOP_HIT, 1'b0, 10'b0011111001);
    check_code(1'b1, K_SOP_CTRL, 1'b0, 10'b1101101000);
    check_code(1'b0, 8'h00, 1'b0, 10'b1001110100);
    check_code(1'b0, 8'hB5, 1'b0, 10'b1010101010);
    check_code(1'b0, 8'h07, 1'b1, 10'b0001110100);
    check_code(1'b0, 8'hF1, 1'b0, 10'b1000110111);
    check_code(1'b0, 8'hEB, 1'b1, 10'b1101001000);
  end

  // The last expected packet is the hit of the edge in cycle hit_edge
  task wait_for_hit;
    input integer hit_stamp;
    integer index;
    begin
      index = expected - 1;
      while (checked < expected && edge_count < hit_edge + HIT_WAIT_CYCLES) @(scored);
      if (checked < expected) begin
        errors = errors + 1;
        $display("ERROR no hit packet %0d cycles after the discriminator edge", HIT_WAIT_CYCLES);
      end
      $display("hit: channel %0d, edge in cycle %0d, stamp %0d, adc_start at %0d, adc_done at %0d",
               CHANNEL, hit_edge, hit_stamp, adc_start_edge, adc_done_edge);
      $display("hit packet expected SOP %02h bytes %016h", K_SOP_HIT, expected_bits[index]);
      if (port[LINK_PORT].rx.packets > index) begin
        $display("hit packet seen     SOP %02h bytes %016h at edge %0d, %0d cycles after the edge",
                 port[LINK_PORT].rx.packet_kind[index] == 2'd1 ? K_SOP_HIT :
                 port[LINK_PORT].rx.packet_kind[index] == 2'd2 ? K_SOP_TAG : K_SOP_CTRL,
                 port[LINK_PORT].rx.packet_bits[index], port[LINK_PORT].rx.packet_edge[index],
                 port[LINK_PORT].rx.packet_edge[index] - hit_edge);
      end
    end
  endtask

  // Fine time of an edge
  // Called in the cycle after the edge's, when window_time holds the
  // instants of the edge's window. q is the first sample that comes after
  // the edge. An edge that coincides with a sampling instant may be taken
  // on either side of it, so every edge must keep FINE_MARGIN from every
  // instant. The expected q then has one value, at zero delay and with the
  // setup and hold window of real sampling flops alike.
  localparam real FINE_MARGIN = 0.5;

  real    closest;
  real    distance;
  integer sample;

  task take_window;
    input [8*16-1:0] label;
    input real edge_time;
    input integer cycle;
    output integer q;
    begin
      q = -1;
      closest = edge_time - window_start;
      for (sample = 3; sample >= 0; sample = sample - 1) begin
        if (window_time[sample] > edge_time) q = sample;
        distance = window_time[sample] - edge_time;
        if (distance < 0.0) distance = -distance;
        if (distance < closest) closest = distance;
      end
      $display("%0s: edge at %0.3f ns in cycle %0d, samples at %0.3f %0.3f %0.3f %0.3f ns", label,
               edge_time - window_start, cycle, window_time[0] - window_start,
               window_time[1] - window_start, window_time[2] - window_start,
               window_time[3] - window_start);
      $display("%0s: q %0d, %0.3f ns from the nearest sampling instant", label, q, closest);
      if (window_time[0] <= window_start || window_time[1] <= window_time[0] ||
          window_time[2] <= window_time[1] || window_time[3] <= window_time[2]) begin
        errors = errors + 1;
        $display("ERROR %0s: sampling instants out of order", label);
      end
      if (window_start > edge_time || q < 0 || closest < FINE_MARGIN) begin
        errors = errors + 1;
        $display("ERROR %0s: edge outside its window or within %0.3f ns of an instant", label,
                 FINE_MARGIN);
      end
    end
  endtask

  // Hit record decoding
  // We decode every hit packet as the controller does, so the burst's first
  // record finds its reference in the fine-time hit before it. Times are in
  // quarter ticks, 26 bits. Only the burst's records are kept.
  localparam integer MAX_RECORDS = 16;
  localparam integer TIME_MASK = 32'h03FF_FFFF;

  reg           reference_valid = 1'b0;
  integer       reference_time;
  integer       reference_channel;
  integer       reference_sample;
  integer       record_channel    [0:MAX_RECORDS-1];
  integer       record_time       [0:MAX_RECORDS-1];
  reg     [7:0] record_code       [0:MAX_RECORDS-1];
  integer       record_sample     [0:MAX_RECORDS-1];
  integer       records = 0;
  integer       pairs = 0;

  task take_record;
    input integer which;
    input integer record_value;
    input [7:0] code;
    input integer sample_index;
    input keep;
    begin
      reference_valid   = 1'b1;
      reference_time    = record_value;
      reference_channel = which;
      reference_sample  = sample_index;
      if (keep) begin
        if (records < MAX_RECORDS) begin
          record_channel[records] = which;
          record_time[records]    = record_value;
          record_code[records]    = code;
          record_sample[records]  = sample_index;
        end
        records = records + 1;
        $display("  record %0d: channel %0d, time %0d + %0d/4, code %02h, sample %0d", records - 1,
                 which, record_value >> 2, record_value & 3, code, sample_index);
      end
    end
  endtask

  // A pair entry against the current reference
  task take_entry;
    input [5:0] which;
    input [7:0] code;
    input [6:0] delta;
    input integer unit;
    input keep;
    begin
      take_record(which, (reference_time + delta * unit) & TIME_MASK, code,
                  which == reference_channel && delta == 7'd0 ? reference_sample + 1 : 0, keep);
    end
  endtask

  task follow_packet;
    input integer index;
    input burst;
    reg [63:0] bits;
    reg [ 1:0] kind;
    begin
      bits = port[LINK_PORT].rx.packet_bits[index];
      kind = port[LINK_PORT].rx.packet_kind[index];
      if (burst) begin
        $display("burst packet %0d at edge %0d: kind %0d %016h", index,
                 port[LINK_PORT].rx.packet_edge[index], kind, bits);
      end
      if (kind == 2'd1) begin
        case (bits[9:8])
          2'd0: take_record(bits[51:46], {bits[45:22], bits[11:10]}, bits[21:14], bits[13:12],
                            burst);
          2'd1, 2'd2: begin
            if (burst) pairs = pairs + 1;
            if (burst && bits[9:8] != 2'd2) begin
              errors = errors + 1;
              $display("ERROR packet %0d: pair in ticks, but its records have fine time", index);
            end
            if (!reference_valid) begin
              errors = errors + 1;
              $display("ERROR packet %0d: pair without a reference, both records lost", index);
            end else begin
              take_entry(bits[51:46], bits[45:38], bits[37:31], bits[9:8] == 2'd1 ? 4 : 1, burst);
              take_entry(bits[30:25], bits[24:17], bits[16:10], bits[9:8] == 2'd1 ? 4 : 1, burst);
            end
          end
          default: begin
            errors = errors + 1;
            reference_valid = 1'b0;
            $display("ERROR packet %0d: hit packet of format 3", index);
          end
        endcase
      end else if (burst) begin
        errors = errors + 1;
        $display("ERROR packet %0d: kind %0d in the burst, where only untagged hits may come",
                 index, kind);
      end

      // Drop runs, time markers and sync markers clear the reference
      if (kind == 2'd0 && (bits[51:49] <= 3'd1 || bits[51:49] == 3'd3)) reference_valid = 1'b0;
    end
  endtask

  // Delta-coded burst
  // Each hit has a channel, a cycle counted from the burst's start and an
  // edge offset in ns from that cycle's rising edge, and hits are planned
  // in order of cycle and offset. The expected time of a hit comes from the
  // stimulus alone, as the stamp of its cycle after the sync load and the q
  // of its edge.
  localparam integer BURST_HITS = 8;

  integer burst_channel[0:BURST_HITS-1];
  integer burst_cycle  [0:BURST_HITS-1];
  real    burst_offset [0:BURST_HITS-1];
  real    burst_time   [0:BURST_HITS-1];
  integer burst_edge   [0:BURST_HITS-1];
  integer burst_q      [0:BURST_HITS-1];
  integer burst_scan;
  integer sync_arrival;

  initial begin
    for (burst_scan = 0; burst_scan < BURST_HITS; burst_scan = burst_scan + 1) begin
      burst_edge[burst_scan] = -1;
      burst_q[burst_scan] = -1;
    end
  end

  task plan_hit;
    input integer index;
    input integer which;
    input integer cycle;
    input real offset;
    begin
      burst_channel[index] = which;
      burst_cycle[index]   = cycle;
      burst_offset[index]  = offset;
    end
  endtask

  function [7:0] burst_code;
    input integer index;
    burst_code = 8'h30 + 8'h11 * index;
  endfunction

  always @(negedge clk) begin
    for (burst_scan = 0; burst_scan < BURST_HITS; burst_scan = burst_scan + 1) begin
      if (burst_edge[burst_scan] >= 0 && edge_count == burst_edge[burst_scan] + 1) begin
        take_window("burst hit", burst_time[burst_scan], burst_edge[burst_scan],
                    burst_q[burst_scan]);
      end
    end
  end

  // Records leave in order of stamp, fine time and channel
  integer want_channel[0:BURST_HITS-1];
  integer want_time   [0:BURST_HITS-1];
  reg [7:0] want_code [0:BURST_HITS-1];

  task check_burst;
    integer index;
    integer other;
    integer swap_channel;
    integer swap_time;
    reg [7:0] swap_code;
    begin
      for (index = 0; index < BURST_HITS; index = index + 1) begin
        want_channel[index] = burst_channel[index];
        want_time[index] = ((FINE_SYNC_BASE + burst_edge[index] - sync_arrival) * 4 +
                            burst_q[index]) & TIME_MASK;
        want_code[index] = burst_code(index);
      end
      for (index = 0; index < BURST_HITS; index = index + 1) begin
        for (other = BURST_HITS - 1; other > index; other = other - 1) begin
          if (want_time[other] < want_time[other-1] ||
              (want_time[other] == want_time[other-1] &&
               want_channel[other] < want_channel[other-1])) begin
            swap_channel = want_channel[other];
            swap_time = want_time[other];
            swap_code = want_code[other];
            want_channel[other] = want_channel[other-1];
            want_time[other] = want_time[other-1];
            want_code[other] = want_code[other-1];
            want_channel[other-1] = swap_channel;
            want_time[other-1] = swap_time;
            want_code[other-1] = swap_code;
          end
        end
      end

      $display("burst: %0d records in %0d packets, %0d of them pairs", records,
               port[LINK_PORT].rx.packets - decode_from, pairs);
      if (records != BURST_HITS) begin
        errors = errors + 1;
        $display("ERROR burst: %0d records decoded, expected %0d", records, BURST_HITS);
      end
      if (pairs < 1) begin
        errors = errors + 1;
        $display("ERROR burst: no pair packet");
      end
      for (index = 0; index < BURST_HITS && index < records; index = index + 1) begin
        if (record_channel[index] != want_channel[index] ||
            record_time[index] != want_time[index] || record_code[index] !== want_code[index] ||
            record_sample[index] != 0) begin
          errors = errors + 1;
          $display("ERROR burst record %0d: channel %0d time %0d code %02h sample %0d,", index,
                   record_channel[index], record_time[index], record_code[index],
                   record_sample[index]);
          $display("  expected channel %0d time %0d code %02h sample 0", want_channel[index],
                   want_time[index], want_code[index]);
        end
      end
    end
  endtask

  // Test sequence

  integer port_index;
  integer bootstrap_cycles;
  integer stamp;
  reg     [31:0] jump;
  real           fine_edge_time;
  integer        fine_q;
  integer        burst_start;
  integer        cycle;
  integer        hit;
  real           cycle_start;

  initial begin
    rst_n    = 1'b0;
    disc     = {CHANNELS{1'b0}};
    adc_done = {CHANNELS{1'b0}};
    adc_code = {CHANNELS * 8{1'b0}};
    loopback = {PORTS{1'b0}};

    // Reset
    // Every flop takes its reset value at the first edge in reset. rst_n
    // rises inside cycle n, so cycle n + 2 has tile time 0 and every port
    // commits its first character at edge n + 3.
    @(negedge clk);
    armed = 1'b1;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
    first_cycle = edge_count + 2;
    commit_edge = edge_count + 3;

    // Bootstrap through the default ID, without waiting in between
    access(DEFAULT_ID, 1'b1, CHIP_ID, NEW_ID, NEW_ID, 1'b0);
    access(NEW_ID, 1'b1, ROUTE, ROUTE_MASK, ROUTE_MASK, 1'b0);
    wait_for_packets();
    bootstrap_cycles = edge_count - first_cycle;
    $display("bootstrap: ROUTE reply in at tile time %0d", bootstrap_cycles);

    // Registers
    access(NEW_ID, 1'b0, ROUTE, 32'd0, ROUTE_SELECTED, 1'b0);
    access(NEW_ID, 1'b0, ID_CODE, 32'd0, ID_CODE_VALUE, 1'b0);
    access(NEW_ID, 1'b1, SCRATCH, SCRATCH_VALUE, SCRATCH_VALUE, 1'b0);
    access(NEW_ID, 1'b0, SCRATCH, 32'd0, SCRATCH_VALUE, 1'b0);
    access(NEW_ID, 1'b0, UNLISTED, 32'd0, 32'd0, 1'b1);
    access(NEW_ID, 1'b0, STATUS, 32'd0, 32'h0000000F, 1'b0);
    time_index = expected;
    access(NEW_ID, 1'b0, TIME, 32'd0, 32'd0, 1'b0);
    expected_mask[time_index] = ~{23'd0, 32'hFFFF_FFFF, 1'b0, 8'hFF};
    level_reply = expected;
    level_next  = PULSE_LEVEL;
    access(NEW_ID, 1'b1, TEST_PULSE, PULSE_LEVEL, PULSE_LEVEL, 1'b0);

    // Streaming with self trigger on one channel
    access(NEW_ID, 1'b1, MODE, STREAMING_SELF, STREAMING_SELF, 1'b0);
    enable_reply = expected;
    enable_next  = ONE_CHANNEL;
    access(NEW_ID, 1'b1, CH_ENABLE_LO, ONE_CHANNEL, ONE_CHANNEL, 1'b0);
    wait_for_packets();
    $display("registers: %0d replies in by tile time %0d", expected, edge_count - first_cycle);

    // Hit
    // The edge falls DISC_OFFSET into cycle hit_edge, whose tile time is
    // the stamp
    repeat (16) @(negedge clk);
    hit_edge = edge_count + 1;
    note_hit(CHANNEL, hit_edge, ADC_VALUE);
    stamp = hit_edge - first_cycle;
    expect_packet(2'd1, hit_packet(NEW_ID, CHANNEL, stamp, ADC_VALUE, 2'd0), ~64'd0, -1);
    @(posedge clk);
    #(DISC_OFFSET);
    disc[CHANNEL] = 1'b1;
    repeat (4) @(negedge clk);
    disc[CHANNEL] = 1'b0;
    wait_for_hit(stamp);

    // Fine time
    // The MODE write reply still shows fine_active clear. The SYNC goes out
    // after that reply, so the write was executed well over four cycles
    // before the load.
    access(NEW_ID, 1'b1, SYNC_BASE, FINE_SYNC_BASE, FINE_SYNC_BASE, 1'b0);
    access(NEW_ID, 1'b1, MODE, STREAMING_SELF | MODE_FINE, STREAMING_SELF | MODE_FINE, 1'b0);
    wait_for_packets();
    ctl_tx.send_sync(SYNC_SEQUENCE);
    while (ctl_tx.sync_edge < 0) @(negedge clk);

    // The SYNC's age is its correction of 0 plus the port's effective delay,
    // which is 0 with no probe taken and no picker move on our ideal line.
    // From the load on, cycle k therefore has tile time
    // FINE_SYNC_BASE + k - a, where a is the SYNC's arrival edge.
    sync_arrival = ctl_tx.sync_edge;
    jump = FINE_SYNC_BASE + first_cycle - sync_arrival;
    expect_packet(2'd0, sync_marker_packet(NEW_ID, jump, SYNC_SEQUENCE, 2'd1), ~64'd0, -1);
    wait_for_packets();
    $display("sync: arrival edge %0d, jump %08h, marker in at edge %0d", sync_arrival, jump,
             port[LINK_PORT].rx.packet_edge[expected-1]);
    access(NEW_ID, 1'b0, MODE, 32'd0, STREAMING_SELF | MODE_FINE | MODE_FINE_ACTIVE, 1'b0);
    wait_for_packets();

    // Fine-time hit
    repeat (16) @(negedge clk);
    @(posedge clk);
    #(FINE_OFFSET);
    disc[CHANNEL] = 1'b1;
    fine_edge_time = $realtime;
    hit_edge = edge_count;
    note_hit(CHANNEL, hit_edge, FINE_ADC_VALUE);
    while (edge_count != hit_edge + 1) @(negedge clk);
    take_window("fine hit", fine_edge_time, hit_edge, fine_q);
    stamp = FINE_SYNC_BASE + hit_edge - sync_arrival;
    expect_packet(2'd1, hit_packet(NEW_ID, CHANNEL, stamp, FINE_ADC_VALUE, fine_q[1:0]), ~64'd0,
                  -1);

    // disc falls at a falling edge of clk, where phase 2 samples it. Only
    // the rising edge decides the hit and its q, so either value is fine.
    repeat (3) @(negedge clk);
    disc[CHANNEL] = 1'b0;
    wait_for_hit(stamp);

    // Delta-coded burst
    // Eight hits within five cycles on every channel of the chip. The first
    // goes out at once and the rest wait in the builder while the link is
    // busy, so pairs form.
    enable_reply = expected;
    enable_next  = ALL_CHANNELS;
    access(NEW_ID, 1'b1, CH_ENABLE_LO, ALL_CHANNELS, ALL_CHANNELS, 1'b0);
    access(NEW_ID, 1'b1, MODE, STREAMING_SELF | MODE_FINE | MODE_DELTA,
           STREAMING_SELF | MODE_FINE | MODE_FINE_ACTIVE | MODE_DELTA, 1'b0);
    wait_for_packets();
    decode_from = expected;

    plan_hit(0, 2, 0, 1.2);
    plan_hit(1, 6, 0, 6.0);
    plan_hit(2, 0, 1, 10.5);
    plan_hit(3, 5, 1, 14.0);
    plan_hit(4, 7, 2, 2.5);
    plan_hit(5, 3, 2, 2.5);
    plan_hit(6, 1, 4, 8.8);
    plan_hit(7, 4, 4, 13.0);

    repeat (16) @(negedge clk);
    burst_start = edge_count;
    for (cycle = 0; cycle <= burst_cycle[BURST_HITS-1]; cycle = cycle + 1) begin
      @(posedge clk);
      cycle_start = $realtime;
      for (hit = 0; hit < BURST_HITS; hit = hit + 1) begin
        if (burst_cycle[hit] == cycle) begin
          #(cycle_start + burst_offset[hit] - $realtime);
          disc[burst_channel[hit]] = 1'b1;
          burst_time[hit] = $realtime;
          burst_edge[hit] = edge_count;
          note_hit(burst_channel[hit], edge_count, burst_code(hit));
        end
      end
    end
    repeat (4) @(negedge clk);
    disc = {CHANNELS{1'b0}};
    while (records < BURST_HITS && edge_count < burst_start + BURST_WAIT_CYCLES) @(scored);

    // Quiet tail
    // A doubled record would show here, one packet time after the last
    repeat (TAIL_CYCLES) @(negedge clk);
    check_burst();
    if (adc_starts != hits) begin
      errors = errors + 1;
      $display("ERROR %0d conversions started, expected %0d", adc_starts, hits);
    end

    for (port_index = 0; port_index < PORTS; port_index = port_index + 1) begin
      check_port(port_index);
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

  // Every port starts with an idle at its first commit edge and stays
  // aligned. Only the controller's port carries packets.
  task check_port;
    input integer which;
    integer rx_errors;
    integer rx_packets;
    integer rx_chars;
    integer rx_first_edge;
    reg [8:0] rx_first;
    begin
      case (which)
        0: begin
          rx_errors = port[0].rx.errors;
          rx_packets = port[0].rx.packets;
          rx_chars = port[0].rx.chars;
          rx_first_edge = port[0].rx.first_char_edge;
          rx_first = port[0].rx.first_char;
        end
        1: begin
          rx_errors = port[1].rx.errors;
          rx_packets = port[1].rx.packets;
          rx_chars = port[1].rx.chars;
          rx_first_edge = port[1].rx.first_char_edge;
          rx_first = port[1].rx.first_char;
        end
        2: begin
          rx_errors = port[2].rx.errors;
          rx_packets = port[2].rx.packets;
          rx_chars = port[2].rx.chars;
          rx_first_edge = port[2].rx.first_char_edge;
          rx_first = port[2].rx.first_char;
        end
        default: begin
          rx_errors = port[3].rx.errors;
          rx_packets = port[3].rx.packets;
          rx_chars = port[3].rx.chars;
          rx_first_edge = port[3].rx.first_char_edge;
          rx_first = port[3].rx.first_char;
        end
      endcase
      $display("port %0d: %0d characters, %0d packets, %0d link errors, first %03h at edge %0d",
               which, rx_chars, rx_packets, rx_errors, rx_first, rx_first_edge);
      errors = errors + rx_errors;
      if (rx_first_edge != commit_edge || rx_first !== {1'b1, K_IDLE} ||
          rx_chars < (edge_count - commit_edge) / 40 - 1 ||
          (which != LINK_PORT && rx_packets != 0)) begin
        errors = errors + 1;
        $display("ERROR port %0d: expected an idle at edge %0d, about %0d characters and %0s",
                 which, commit_edge, (edge_count - commit_edge) / 40,
                 which == LINK_PORT ? "the packets above" : "no packet");
      end
    end
  endtask

endmodule
