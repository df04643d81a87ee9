// Functional cover points of delta-coded stamps in the packet builder
module nbk_builder_cover (
    input logic        clk,
    input logic        rst,
    input logic        pair_sent,
    input logic [63:0] lane_packet,
    input logic        lane_pairable,
    input logic        lane_waits,
    input logic        stage_pairable,
    input logic [ 3:0] pair_count,
    input logic        reference_valid,
    input logic        reference_cut,
    input logic        stage_load,
    input logic [ 1:0] event_kind,
    input logic [ 2:0] event_subtype,
    input logic        event_delta_fits,
    input logic        event_sample_good,
    input logic        event_cut,
    input logic        event_taken
);

  // Cycles before the first reset hold power-up state and reach nothing
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end
  wire active = reset_seen && !rst;

  // Pair packet fields
  wire [1:0] format = lane_packet[9:8];
  wire [6:0] delta_a = lane_packet[37:31];
  wire [6:0] delta_b = lane_packet[16:10];
  wire next_sample = delta_b == 7'd0 && lane_packet[30:25] == lane_packet[51:46];

  // Entry B as the next sample of entry A's hit
  c_pair_next_sample :
  cover property (@(posedge clk) disable iff (!active) pair_sent && next_sample);

  c_pair_delta_127 :
  cover property (@(posedge clk) disable iff (!active)
      pair_sent && (delta_a == 7'd127 || delta_b == 7'd127));

  // Lane and stage would pair, and only the count of 15 pairs since the last
  // single hit packet stops them
  c_single_pair_bound :
  cover property (@(posedge clk) disable iff (!active)
      lane_waits && lane_pairable && stage_pairable && !reference_cut && pair_count == 4'd15);

  // An untagged hit with a reference and a delta in range that the sample
  // index rule keeps out of any pair
  c_single_sample_rule :
  cover property (@(posedge clk) disable iff (!active)
      stage_load && event_kind == 2'd1 && reference_valid && !reference_cut &&
      event_delta_fits && !event_sample_good);

  // Cut causes: drop run 0, time marker 1, sync marker 2, the cut input 3.
  // A cut counts only where there was a reference to cut.
  logic [1:0] cut_cause;
  always_comb begin
    case (event_subtype)
      3'd3: cut_cause = 2'd0;
      3'd0: cut_cause = 2'd1;
      default: cut_cause = 2'd2;
    endcase
    if (!(event_taken && event_cut)) cut_cause = 2'd3;
  end

  // Held at the rising edge and sampled at the falling edge, because our
  // simulator (5.052) evaluates coverpoints with the values after the edge.
  // The values go in as arguments of sample(), so that every chip counts its
  // own.
  logic       pair_taken;
  logic [1:0] pair_format;
  logic       cut_taken;
  logic [1:0] cut_cause_reg;
  initial pair_taken = 1'b0;
  initial cut_taken = 1'b0;

  always @(posedge clk) begin
    pair_taken    <= active && pair_sent;
    pair_format   <= format;
    cut_taken     <= active && reference_valid && ((event_taken && event_cut) || reference_cut);
    cut_cause_reg <= cut_cause;
  end

  covergroup cg_pair_format with function sample (logic [1:0] value);
    format: coverpoint value {bins ticks = {1}; bins quarter_ticks = {2};}
  endgroup

  covergroup cg_reference_cut with function sample (logic [1:0] value);
    cause: coverpoint value {
      bins drop_run = {0}; bins time_marker = {1}; bins sync_marker = {2}; bins cut_input = {3};
    }
  endgroup

  cg_pair_format   pair_formats = new;
  cg_reference_cut reference_cuts = new;

  always @(negedge clk) begin
    if (pair_taken) pair_formats.sample(pair_format);
    if (cut_taken) reference_cuts.sample(cut_cause_reg);
  end

endmodule

bind nbk_packet_builder nbk_builder_cover u_builder_cover (
    .clk              (clk),
    .rst              (rst),
    .pair_sent        (sent_event && event_pair_reg),
    .lane_packet      (event_data_reg),
    .lane_pairable    (event_pairable_reg),
    .lane_waits       (event_valid_reg && !sent_event),
    .stage_pairable   (stage_valid_reg && stage_pairable_reg),
    .pair_count       (pair_count_reg),
    .reference_valid  (reference_valid_reg),
    .reference_cut    (reference_cut),
    .stage_load       (stage_load),
    .event_kind       (s_evt_kind),
    .event_subtype    (evt_sub),
    .event_delta_fits (evt_delta_fits),
    .event_sample_good(evt_sample_good),
    .event_cut        (evt_cut),
    .event_taken      (evt_take)
);
