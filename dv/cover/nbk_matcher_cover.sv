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
  wire        active = reset_seen && !rst;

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

// Functional cover points of the running sum of sync jumps, the epoch check
// and the decided time
module nbk_matcher_sync_cover (
    input logic        clk,
    input logic        rst,
    input logic        sync_load,
    input logic        pass,
    input logic        pass_marker,
    input logic [ 3:0] pass_lost,
    input logic [31:0] pass_lost_delta,
    input logic [31:0] behind,
    input logic        counted,
    input logic        stale,
    input logic        oldest_valid,
    input logic [31:0] sample_bound,
    input logic [32:0] sample_buffer,
    input logic [32:0] sample_water,
    input logic [32:0] sample_own
);

  // Cycles before the first reset hold power-up state and reach nothing
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end
  wire       active = reset_seen && !rst;

  // Syncs loaded whose markers have not passed
  wire [4:0] passing = 5'(pass_marker) + 5'(pass_lost);
  int        pending;

  always @(posedge clk) begin
    if (rst) pending <= 0;
    else if (sync_load) pending <= pending + 1;
    else if (pass) pending <= (pending > int'(passing)) ? pending - int'(passing) : 0;
  end

  // Whether the read floor still holds its reset value
  logic record_left;

  always @(posedge clk) begin
    if (rst) record_left <= 1'b0;
    else if (pass && !pass_marker && !stale) record_left <= 1'b1;
  end

  logic from_floor_reg;
  logic from_reset_reg;

  always @(posedge clk) begin
    from_floor_reg <= oldest_valid && record_left;
    from_reset_reg <= oldest_valid && !record_left;
  end

  function automatic logic older(logic [31:0] a, logic [31:0] b);
    logic [31:0] difference = a - b;
    return difference[31];
  endfunction

  // The buffer's candidate is the decided time when no other is older
  wire bound_older = older(sample_bound, sample_buffer[31:0]);
  wire water_older = sample_water[32] && older(sample_water[31:0], sample_buffer[31:0]);
  wire own_older = sample_own[32] && older(sample_own[31:0], sample_buffer[31:0]);
  wire buffer_oldest = sample_buffer[32] && !bound_older && !water_older && !own_older;

  c_sync_load_many_pending :
  cover property (@(posedge clk) disable iff (!active) sync_load && behind != 32'd0 && pending > 3);

  // Markers the buffer dropped pass with one record
  c_markers_passed_together :
  cover property (@(posedge clk) disable iff (!active) pass && passing > 5'd1);

  c_lost_delta_passed :
  cover property (@(posedge clk) disable iff (!active) pass && pass_lost_delta != 32'd0);

  c_stale_by_epoch :
  cover property (@(posedge clk) disable iff (!active) pass && counted && stale);

  c_decided_from_read_floor :
  cover property (@(posedge clk) disable iff (!active) from_floor_reg && buffer_oldest);

  // The read floor of the reset is the decided time before any record has left stage 1
  c_decided_from_reset_floor :
  cover property (@(posedge clk) disable iff (!active) from_reset_reg && buffer_oldest);

endmodule

bind nbk_matcher nbk_matcher_sync_cover u_matcher_sync_cover (
    .clk             (clk),
    .rst             (rst),
    .sync_load       (sync_load),
    .pass            (s1_move),
    .pass_marker     (s1_sync_marker),
    .pass_lost       (s1_lost_reg),
    .pass_lost_delta (s1_lost_delta_reg),
    .behind          (behind),
    .counted         ((s1_kind == NBK_REC_HIT) || (s1_kind == NBK_REC_RUN)),
    .stale           (s1_stale),
    .oldest_valid    (oldest_valid),
    .sample_bound    (sample_bound_reg),
    .sample_buffer   (sample_buffer_reg),
    .sample_water    (sample_water_reg),
    .sample_own      (sample_own_reg)
);
