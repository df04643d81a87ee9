// Functional cover points of the router
module nbk_router_port_cover (
    input logic       clk,
    input logic       rst,
    input logic       xoff_reg,
    input logic       xoff_next,
    input logic [3:0] data_occupancy_next,
    input logic [2:0] command_occupancy_next,
    input logic       is_upstream,
    input logic       fifo_overflow_event
);

  // Cycles before the first reset hold power-up state and reach nothing
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end
  wire active = reset_seen && !rst;

  // Receive state turning XOFF, by the queue that filled
  c_xoff_data_fifo :
  cover property (@(posedge clk) disable iff (!active)
      !xoff_reg && xoff_next && data_occupancy_next >= 4'd6);

  c_xoff_command_queue :
  cover property (@(posedge clk) disable iff (!active)
      !xoff_reg && xoff_next && command_occupancy_next >= 3'd2);

  // A command dropped at the full command queue of the upstream port, which
  // flow control no longer protects once the far end has lost lock
  c_command_queue_overflow :
  cover property (@(posedge clk) disable iff (!active) is_upstream && fifo_overflow_event);

endmodule

bind nbk_router_port nbk_router_port_cover u_router_port_cover (
    .clk                   (clk),
    .rst                   (rst),
    .xoff_reg              (xoff_reg),
    .xoff_next             (xoff_next),
    .data_occupancy_next   (data_occupancy_next),
    .command_occupancy_next(command_occupancy_next),
    .is_upstream           (is_upstream),
    .fifo_overflow_event   (fifo_overflow_event)
);
