// Functional cover points of the places of dropped sync markers
module nbk_hit_buffer_cover (
    input logic       clk,
    input logic       rst,
    input logic       sync_drop,
    input logic       run_pending,
    input logic       at_newest,
    input logic       place_bump,
    input logic       place_pop,
    input logic [3:0] place_lost_next,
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

  // A fifth place moves the newest one
  c_lost_place_moved :
  cover property (@(posedge clk) disable iff (!active) place_bump && !at_newest);

  c_lost_count_saturated :
  cover property (@(posedge clk) disable iff (!active) sync_drop && place_lost_next == 4'hf);

  c_lost_place_read :
  cover property (@(posedge clk) disable iff (!active) place_pop);

endmodule

bind nbk_hit_buffer nbk_hit_buffer_cover u_hit_buffer_cover (
    .clk            (clk),
    .rst            (rst),
    .sync_drop      (sync_drop),
    .run_pending    (run_pending_reg),
    .at_newest      (at_newest),
    .place_bump     (place_bump),
    .place_pop      (place_pop),
    .place_lost_next(place_lost_next),
    .places_used    (places_used_reg)
);
