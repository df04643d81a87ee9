// Assertions for nbk_router_port: occupancy against the queue contents
module nbk_router_port_checker (
    input logic        clk,
    input logic        rst,
    input logic [ 1:0] reserve_reg,
    input logic [ 3:0] data_occupancy_reg,
    input logic [ 2:0] command_occupancy_reg,
    input logic [ 3:0] data_count,
    input logic [ 2:0] command_count,
    input logic        push_data,
    input logic [ 1:0] rx_pkt_kind,
    input logic [63:0] forward_packet
);

  // Nothing is checked before the first reset edge, because the state
  // before it is whatever power-up left
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  `include "nbk_defs.vh"

  function automatic logic crc_good(input logic [1:0] kind, input logic [63:0] packet);
    logic [57:0] bits = {kind, packet[63:8]};
    logic [ 7:0] value = NBK_CRC_INIT;
    logic        feedback;
    for (int index = 57; index >= 0; index--) begin
      feedback = value[7] ^ bits[index];
      value    = {value[6:0], 1'b0} ^ (feedback ? NBK_CRC_POLY : 8'h00);
    end
    return value == packet[7:0];
  endfunction

  // Reservation held by the packet being received: 1 data, 2 command
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      data_occupancy_reg == data_count + 4'(reserve_reg == 2'd1))
  else $error("nbk_router_port: data level %0d, FIFO %0d", data_occupancy_reg, data_count);

  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      command_occupancy_reg == command_count + 3'(reserve_reg == 2'd2))
  else
    $error("nbk_router_port: command level %0d, queue %0d", command_occupancy_reg, command_count);

  assert property (@(posedge clk) disable iff (rst || !reset_seen) reserve_reg != 2'd3)
  else $error("nbk_router_port: bad reservation state");

  assert property (@(posedge clk) disable iff (rst || !reset_seen) push_data |-> crc_good(
      rx_pkt_kind, forward_packet
  ))
  else $error("nbk_router_port: forwarded packet with a bad CRC");

endmodule

bind nbk_router_port nbk_router_port_checker u_port_checker (
    .clk                  (clk),
    .rst                  (rst),
    .reserve_reg          (reserve_reg),
    .data_occupancy_reg   (data_occupancy_reg),
    .command_occupancy_reg(command_occupancy_reg),
    .data_count           (u_data_fifo.count),
    .command_count        (u_command_fifo.count),
    .push_data            (push_data),
    .rx_pkt_kind          (rx_pkt_kind),
    .forward_packet       (forward_packet)
);
