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

// Loss markers a port writes into its data FIFO while delta coding is on
module nbk_router_loss_cover (
    input logic       clk,
    input logic       rst,
    input logic       marker_write,
    input logic [3:0] marker_class,
    input logic       coalesce,
    input logic       pending
);

  // Cycles before the first reset hold power-up state and reach nothing
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end
  wire active = reset_seen && !rst;

  // A loss added to the newest marker while it is still unread
  c_loss_marker_coalesced :
  cover property (@(posedge clk) disable iff (!active) coalesce);

  // A loss held at the port and written later, alone or into a lost
  // packet's own slot
  c_loss_marker_pending :
  cover property (@(posedge clk) disable iff (!active) marker_write && pending);

  // Held at the rising edge and sampled at the falling edge, because our
  // simulator (5.052) evaluates coverpoints with the values after the edge.
  // The class goes in as the argument of sample(), so that every port counts
  // its own.
  logic       marker_taken;
  logic [3:0] marker_class_reg;
  initial marker_taken = 1'b0;

  always @(posedge clk) begin
    marker_taken     <= active && marker_write;
    marker_class_reg <= marker_class;
  end

  covergroup cg_loss_marker with function sample (logic [3:0] value);
    class_code: coverpoint value {
      bins packet_crc = {4};
      bins packet_abort = {14};
      bins hop_kill = {7};
      bins fifo_overflow = {10};
      bins code = {6};
      bins lock_lost = {8};
    }
  endgroup

  cg_loss_marker loss_markers = new;

  always @(negedge clk) begin
    if (marker_taken) loss_markers.sample(marker_class_reg);
  end

endmodule

bind nbk_router_port nbk_router_loss_cover u_router_loss_cover (
    .clk         (clk),
    .rst         (rst),
    .marker_write(marker_write),
    .marker_class(marker_class),
    .coalesce    (coalesce),
    .pending     (pending_reg)
);
