// Functional cover points of the trigger table
module nbk_matcher_table_cover (
    input logic        clk,
    input logic        rst,
    input logic        accept,
    input logic [13:0] latency,
    input logic [12:0] pre,
    input logic [15:0] post,
    input logic [31:0] s_trig_time,
    input logic [15:0] s_trig_age
);

  // Cycles before the first reset hold power-up state and reach nothing
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end
  wire active = reset_seen && !rst;

  wire [31:0] window_first = s_trig_time - {19'd0, pre};
  wire [31:0] window_last = s_trig_time + {16'd0, post};

  c_trigger_age_equals_latency :
  cover property (@(posedge clk) disable iff (!active) accept && s_trig_age == {2'd0, latency});

  // The tile time wraps inside the window of an accepted trigger
  c_trigger_window_spans_wrap :
  cover property (@(posedge clk) disable iff (!active) accept && window_first > window_last);

endmodule

bind nbk_matcher_table nbk_matcher_table_cover u_matcher_table_cover (
    .clk        (clk),
    .rst        (rst),
    .accept     (accept),
    .latency    (latency),
    .pre        (pre),
    .post       (post),
    .s_trig_time(s_trig_time),
    .s_trig_age (s_trig_age)
);

// Functional cover points of sync markers passing the matcher
module nbk_matcher_epochs_cover (
    input logic       clk,
    input logic       rst,
    input logic [4:0] markers_passed,
    input logic [2:0] skip,
    input logic [1:0] pending
);

  // Cycles before the first reset hold power-up state and reach nothing
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end
  wire active = reset_seen && !rst;

  // Markers the buffer dropped pass with one record
  c_markers_passed_together :
  cover property (@(posedge clk) disable iff (!active) markers_passed > 5'd1 && pending != 2'd0);

  c_markers_passed_clear_skip :
  cover property (@(posedge clk) disable iff (!active)
      skip != 3'd0 && {2'd0, skip} < markers_passed);

endmodule

bind nbk_matcher_epochs nbk_matcher_epochs_cover u_matcher_epochs_cover (
    .clk           (clk),
    .rst           (rst),
    .markers_passed(markers_passed),
    .skip          (skip_reg),
    .pending       (pending_reg)
);
