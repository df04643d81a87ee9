// Functional cover points of nbk_channel, for benches of the whole chip
module nbk_channel_cover (
    input logic       clk,
    input logic       rst,
    input logic [1:0] readout,
    input logic       cross_start,
    input logic       self_start,
    input logic       force_start,
    input logic       inject_go,
    input logic       hit_complete,
    input logic [1:0] hit_samples
);

  // Cycles before the first reset hold power-up state and reach nothing
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end
  wire active = reset_seen && !rst;

  // A channel never starts two sources in one cycle, but an injection can
  // be written in the cycle a sequence starts. The injection is rarer, so it
  // wins the sample.
  logic [1:0] hit_source;
  always_comb begin
    if (inject_go) hit_source = 2'd3;
    else if (cross_start) hit_source = 2'd0;
    else if (self_start) hit_source = 2'd1;
    else hit_source = 2'd2;
  end

  // Sampled only on events, because 64 channels a chip sampling every cycle
  // slow the tile benches down. Verilator 5.052 evaluates coverpoints with
  // the values after the clock edge, so the event's values are held at the
  // edge and sampled at the falling edge. They go in as arguments of
  // sample(), because a covergroup that reads its module's variables reads
  // those of one instance for every instance.
  logic       start_taken;
  logic       hit_taken;
  logic [1:0] readout_reg;
  logic [1:0] hit_source_reg;
  logic [1:0] hit_samples_reg;
  initial start_taken = 1'b0;
  initial hit_taken = 1'b0;

  always @(posedge clk) begin
    start_taken     <= active && (cross_start || self_start || force_start || inject_go);
    hit_taken       <= active && hit_complete;
    readout_reg     <= readout;
    hit_source_reg  <= hit_source;
    hit_samples_reg <= hit_samples;
  end

  covergroup cg_readout_source with function sample (logic [1:0] mode, logic [1:0] started_by);
    readout_mode: coverpoint mode {
      bins streaming = {0}; bins triggered = {1}; bins combined = {2};
    }
    source: coverpoint started_by {
      bins cross_trigger = {0}; bins self_trigger = {1}; bins periodic = {2}; bins injection = {3};
    }
    readout_x_source: cross readout_mode, source;
  endgroup

  covergroup cg_hit_samples with function sample (logic [1:0] count);
    samples: coverpoint count {
      bins one = {0}; bins two = {1}; bins three = {2}; bins four = {3};
    }
  endgroup

  cg_readout_source readout_source = new;
  cg_hit_samples    samples = new;

  always @(negedge clk) begin
    if (start_taken) readout_source.sample(readout_reg, hit_source_reg);
    if (hit_taken) samples.sample(hit_samples_reg);
  end

endmodule

// The readout mode lives in the configuration, outside the channel, so the
// channel covers are placed from the chip, which sees both. A hierarchical
// block of the tile benches allows no reference up out of a channel.
module nbk_channel_covers #(
    parameter int NUM_CHANNELS = 64
) (
    input logic       clk,
    input logic       rst,
    input logic [1:0] readout
);

  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : g_channel
    nbk_channel_cover u_channel_cover (
        .clk         (clk),
        .rst         (rst),
        .readout     (readout),
        .cross_start (u_channel_array.g_channel[channel].u_channel.cross_start),
        .self_start  (u_channel_array.g_channel[channel].u_channel.self_start),
        .force_start (u_channel_array.g_channel[channel].u_channel.force_start),
        .inject_go   (u_channel_array.g_channel[channel].u_channel.inject_go),
        .hit_complete(u_channel_array.g_channel[channel].u_channel.hit_complete),
        .hit_samples (u_channel_array.g_channel[channel].u_channel.hit_samples)
    );
  end

endmodule

bind nbk_chip nbk_channel_covers #(
    .NUM_CHANNELS(NUM_CHANNELS)
) u_channel_covers (
    .clk    (clk),
    .rst    (rst),
    .readout(cfg_readout)
);
