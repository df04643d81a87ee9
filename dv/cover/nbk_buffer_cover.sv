// Functional cover points of the places of dropped sync markers
module nbk_hit_buffer_cover (
    input logic       clk,
    input logic       rst,
    input logic       sync_drop,
    input logic       run_pending,
    input logic       run_crossed,
    input logic       fold,
    input logic       at_newest,
    input logic       place_bump,
    input logic       place_pop,
    input logic       discard_move,
    input logic       discard_merge,
    input logic [3:0] newest_lost,
    input logic [2:0] places_used
);

  // Cycles before the first reset hold power-up state and reach nothing
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end
  wire active = reset_seen && !rst;

  c_lost_place_at_run :
  cover property (@(posedge clk) disable iff (!active) sync_drop && run_pending);

  c_lost_place_after_record :
  cover property (@(posedge clk) disable iff (!active) sync_drop && !run_pending);

  c_lost_place_shared :
  cover property (@(posedge clk) disable iff (!active) sync_drop && at_newest);

  c_lost_places_two :
  cover property (@(posedge clk) disable iff (!active) places_used >= 3'd2);

  // A fifth place is counted at the newest one
  c_lost_place_bumped :
  cover property (@(posedge clk) disable iff (!active) place_bump && !at_newest);

  c_lost_count_wrapped :
  cover property (@(posedge clk) disable iff (!active) place_bump && newest_lost == 4'hf);

  c_lost_place_discard_moved :
  cover property (@(posedge clk) disable iff (!active) discard_move && !discard_merge);

  c_lost_place_discard_merged :
  cover property (@(posedge clk) disable iff (!active) discard_merge);

  c_lost_place_read :
  cover property (@(posedge clk) disable iff (!active) place_pop);

  c_run_crossed_fold :
  cover property (@(posedge clk) disable iff (!active) fold && run_crossed);

endmodule

bind nbk_hit_buffer nbk_hit_buffer_cover u_hit_buffer_cover (
    .clk          (clk),
    .rst          (rst),
    .sync_drop    (sync_drop),
    .run_pending  (run_pending_reg),
    .run_crossed  (run_crossed_reg),
    .fold         (fold),
    .at_newest    (at_newest),
    .place_bump   (place_bump),
    .place_pop    (place_pop),
    .discard_move (discard_move),
    .discard_merge(discard_merge),
    .newest_lost  (newest_lost),
    .places_used  (places_used_reg)
);
