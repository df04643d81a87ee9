// Functional cover points of fine time

// Hits and injections written into a channel FIFO with fine time. Every
// point here is a covergroup sampled only on a write, because a cover
// property in each of 64 channels is evaluated in every cycle and slows the
// tile benches down.
module nbk_channel_fine_cover (
    input logic       clk,
    input logic       rst,
    input logic       start,
    input logic       cross_start,
    input logic       hit_event,
    input logic       hit_complete,
    input logic       seq_fine,
    input logic [1:0] seq_q,
    input logic       inject_fine,
    input logic [1:0] inject_q
);

  // Cycles before the first reset hold power-up state and reach nothing
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end
  wire active = reset_seen && !rst;

  // Source of the sequence in progress
  logic cross_sequence;
  always @(posedge clk) begin
    if (start) cross_sequence <= cross_start;
  end

  // hit_event is an item written as its own entry, never one that joins a
  // drop run, and an item that is not a completed hit is an injection
  wire hit_written = active && hit_event && hit_complete;
  wire inject_written = active && hit_event && !hit_complete;

  // Nonzero fine time from elsewhere than the channel's own edge
  wire cross_nonzero = hit_written && cross_sequence && seq_fine && seq_q != 2'd0;
  wire inject_nonzero = inject_written && inject_fine && inject_q != 2'd0;

  // Held at the rising edge and sampled at the falling edge, because our
  // simulator (5.052) evaluates coverpoints with the values after the edge.
  // The values go in as arguments of sample(), because a covergroup that
  // reads its module's variables reads those of one channel for every
  // channel.
  logic       fine_taken;
  logic [1:0] fine_q;
  logic       source_taken;
  logic       source_inject;
  initial fine_taken = 1'b0;
  initial source_taken = 1'b0;

  always @(posedge clk) begin
    fine_taken    <= hit_written && seq_fine;
    fine_q        <= seq_q;
    source_taken  <= cross_nonzero || inject_nonzero;
    source_inject <= inject_nonzero;
  end

  covergroup cg_fine_entry with function sample (logic [1:0] value);
    q: coverpoint value {bins q0 = {0}; bins q1 = {1}; bins q2 = {2}; bins q3 = {3};}
  endgroup

  // Cross trigger 0, injection 1
  covergroup cg_fine_nonzero_source with function sample (logic from_injection);
    source: coverpoint from_injection {bins cross_trigger = {0}; bins injection = {1};}
  endgroup

  cg_fine_entry          fine_entries = new;
  cg_fine_nonzero_source nonzero_sources = new;

  always @(negedge clk) begin
    if (fine_taken) fine_entries.sample(fine_q);
    if (source_taken) nonzero_sources.sample(source_inject);
  end

endmodule

bind nbk_channel nbk_channel_fine_cover u_channel_fine_cover (
    .clk         (clk),
    .rst         (rst),
    .start       (start),
    .cross_start (cross_start),
    .hit_event   (hit_event),
    .hit_complete(hit_complete),
    .seq_fine    (seq_fine_reg),
    .seq_q       (seq_q_reg),
    .inject_fine (inject_fine),
    .inject_q    (inject_q)
);

// A hit edge decoded with fine time on while one of the phases has had no
// rising edge for a long time. The phase's level and whether it ever rose
// tell the three cases apart. Every sampler of a chip takes the same phases
// and fine-time enable, so one instance in the channel array watches them
// for all of its samplers.
module nbk_fine_phase_cover #(
    parameter int NUM_CHANNELS = 64
) (
    input logic                    clk,
    input logic                    rst,
    input logic [             2:0] clk_phase,
    input logic                    fine_enable,
    input logic [NUM_CHANNELS-1:0] edge_seen
);

  // A running phase rises in every cycle, and an offset change costs it one
  // rise at most, so 64 cycles without one is a stopped phase
  localparam int PHASES = 3;
  localparam int QUIET_CYCLES = 64;

  // Cycles before the first reset hold power-up state and reach nothing
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end
  wire active = reset_seen && !rst;

  wire hit_edge = active && fine_enable && (edge_seen != '0);

  logic [PHASES-1:0] stopped_high;
  logic [PHASES-1:0] stopped_low;
  logic [PHASES-1:0] never_started;

  for (genvar phase = 0; phase < PHASES; phase++) begin : g_phase
    logic       toggle;
    logic       toggle_seen;
    logic       started;
    logic [6:0] quiet;
    initial toggle = 1'b0;
    initial toggle_seen = 1'b0;
    initial started = 1'b0;
    initial quiet = 7'd0;

    // Rising edges of the phase, counted across into clk by a toggle
    always @(posedge clk_phase[phase]) begin
      toggle  <= !toggle;
      started <= 1'b1;
    end

    always @(posedge clk) begin
      toggle_seen <= toggle;
      if (toggle != toggle_seen) quiet <= 7'd0;
      else if (quiet != 7'(QUIET_CYCLES)) quiet <= quiet + 7'd1;
    end

    // A stopped clock holds its level, so sampling it on clk is safe here
    wire stopped = quiet == 7'(QUIET_CYCLES);

    assign stopped_high[phase]  = stopped && clk_phase[phase];
    assign stopped_low[phase]   = stopped && !clk_phase[phase] && started;
    assign never_started[phase] = stopped && !started;
  end

  c_fine_phase_stopped_high :
  cover property (@(posedge clk) hit_edge && (stopped_high != '0));

  c_fine_phase_stopped_low :
  cover property (@(posedge clk) hit_edge && (stopped_low != '0));

  c_fine_phase_never_started :
  cover property (@(posedge clk) hit_edge && (never_started != '0));

endmodule

bind nbk_channel_array nbk_fine_phase_cover #(
    .NUM_CHANNELS(NUM_CHANNELS)
) u_fine_phase_cover (
    .clk        (clk),
    .rst        (rst),
    .clk_phase  (clk_phase),
    .fine_enable(edge_fine),
    .edge_seen  (edge_seen)
);

// MODE.fine going into force at a sync load
module nbk_timing_fine_cover (
    input logic clk,
    input logic rst,
    input logic sync_load,
    input logic fine_active
);

  // Cycles before the first reset hold power-up state and reach nothing
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end
  wire active = reset_seen && !rst;

  logic fine_active_last;
  always @(posedge clk) fine_active_last <= fine_active;

  c_fine_on_at_sync_load :
  cover property (@(posedge clk) disable iff (!active)
      sync_load && fine_active && !fine_active_last);

  c_fine_off_at_sync_load :
  cover property (@(posedge clk) disable iff (!active)
      sync_load && !fine_active && fine_active_last);

endmodule

bind nbk_timing nbk_timing_fine_cover u_timing_fine_cover (
    .clk        (clk),
    .rst        (rst),
    .sync_load  (sync_load),
    .fine_active(fine_active)
);

// A later sample of a tagged fine-time hit, which leaves the matcher as an
// untagged hit with its sample index
module nbk_matcher_fine_cover (
    input logic       clk,
    input logic       rst,
    input logic       s5_leave,
    input logic       s5_tagged,
    input logic       s5_fine,
    input logic [1:0] s5_sample,
    input logic [1:0] record_kind
);

  // Cycles before the first reset hold power-up state and reach nothing
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end
  wire active = reset_seen && !rst;

  c_fine_tagged_hit_continuation :
  cover property (@(posedge clk) disable iff (!active)
      s5_leave && s5_tagged && s5_fine && s5_sample != 2'd0 && record_kind == 2'd1);

endmodule

bind nbk_matcher nbk_matcher_fine_cover u_matcher_fine_cover (
    .clk        (clk),
    .rst        (rst),
    .s5_leave   (s5_leave),
    .s5_tagged  (s5_tagged),
    .s5_fine    (s5_fine),
    .s5_sample  (s5_sample),
    .record_kind(record_kind)
);

// Hit packets built in the fine-time layouts
module nbk_packet_builder_fine_cover (
    input logic       clk,
    input logic       rst,
    input logic       s_evt_valid,
    input logic       s_evt_ready,
    input logic [1:0] s_evt_kind,
    input logic       s_evt_fine
);

  // Cycles before the first reset hold power-up state and reach nothing
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end
  wire active = reset_seen && !rst;

  wire fine_taken = s_evt_valid && s_evt_ready && s_evt_fine;

  c_fine_hit_packet :
  cover property (@(posedge clk) disable iff (!active) fine_taken && s_evt_kind == 2'd1);

  c_fine_tagged_hit_packet :
  cover property (@(posedge clk) disable iff (!active) fine_taken && s_evt_kind == 2'd2);

endmodule

bind nbk_packet_builder nbk_packet_builder_fine_cover u_packet_builder_fine_cover (
    .clk        (clk),
    .rst        (rst),
    .s_evt_valid(s_evt_valid),
    .s_evt_ready(s_evt_ready),
    .s_evt_kind (s_evt_kind),
    .s_evt_fine (s_evt_fine)
);
