// Assertions for nbk_router_port: occupancy against the queue contents, and
// the loss markers
module nbk_router_port_checker #(
    parameter integer PORT_INDEX = 0
) (
    input logic        clk,
    input logic        rst,
    input logic [ 1:0] reserve_reg,
    input logic [ 3:0] data_occupancy_reg,
    input logic [ 2:0] command_occupancy_reg,
    input logic [ 3:0] data_count,
    input logic [ 2:0] command_count,
    input logic        push_data,
    input logic [ 1:0] rx_pkt_kind,
    input logic [63:0] forward_packet,
    input logic        mode_delta,
    input logic        is_upstream,
    input logic        port_rst,
    input logic [ 6:0] chip_id,
    input logic        marker_write,
    input logic        data_room,
    input logic        coalesce,
    input logic [65:0] marker_entry,
    input logic        data_pop,
    input logic        pending_reg,
    input logic        newest_marker_reg,
    input logic [65:0] newest_entry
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

  // Loss markers
  function automatic logic marker_good(input logic [65:0] entry, input logic [6:0] chip);
    logic [3:0] class_field = entry[48:45];
    logic class_ok = class_field inside {NBK_ERR_PACKET_CRC, NBK_ERR_PACKET_ABORT,
        NBK_ERR_HOP_KILL, NBK_ERR_FIFO_OVERFLOW, NBK_ERR_CODE, NBK_ERR_LOCK_LOST};
    return entry[65:64] == NBK_KIND_CTRL && entry[63:59] == '0 && entry[58:52] == chip &&
        entry[51:49] == NBK_SUB_ERROR && class_ok && entry[44:39] == 6'(PORT_INDEX) &&
        entry[22] && entry[21:8] == '0 && crc_good(
        entry[65:64], entry[63:0]
    );
  endfunction

  wire fifo_full = data_count == 4'(NBK_DATA_FIFO_PACKETS);

  assert property (@(posedge clk) disable iff (rst || !reset_seen) marker_write |-> !fifo_full)
  else $error("nbk_router_port: marker written into a full data FIFO");

  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      (marker_write || coalesce) |-> marker_good(
      marker_entry, chip_id
  ))
  else $error("nbk_router_port: malformed loss marker %h", marker_entry[63:0]);

  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      (marker_write || coalesce) |-> mode_delta && !is_upstream && !port_rst)
  else $error("nbk_router_port: loss marker with MODE.delta off, upstream or in reset");

  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      coalesce |-> newest_marker_reg && data_count != '0 && !(data_pop && data_count == 4'd1) &&
      !marker_write && newest_entry[65:64] == NBK_KIND_CTRL &&
      newest_entry[51:49] == NBK_SUB_ERROR && newest_entry[22])
  else $error("nbk_router_port: count added to an entry that is not an unread marker");

  assert property (@(posedge clk) disable iff (rst || !reset_seen) !(pending_reg && newest_marker_reg))
  else $error("nbk_router_port: loss pending behind an unread marker");

  assert property (@(posedge clk) disable iff (rst || !reset_seen) !mode_delta |=> !pending_reg)
  else $error("nbk_router_port: loss pending with MODE.delta off");

  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      (push_data || marker_write) |-> data_room)
  else $error("nbk_router_port: data FIFO written without room");

  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      int'(data_count) + int'(reserve_reg == 2'd1) <= NBK_DATA_FIFO_PACKETS)
  else $error("nbk_router_port: data FIFO over its depth");

endmodule

bind nbk_router_port nbk_router_port_checker #(
    .PORT_INDEX(PORT_INDEX)
) u_port_checker (
    .clk                  (clk),
    .rst                  (rst),
    .reserve_reg          (reserve_reg),
    .data_occupancy_reg   (data_occupancy_reg),
    .command_occupancy_reg(command_occupancy_reg),
    .data_count           (u_data_fifo.count),
    .command_count        (u_command_fifo.count),
    .push_data            (push_data),
    .rx_pkt_kind          (rx_pkt_kind),
    .forward_packet       (forward_packet),
    .mode_delta           (mode_delta),
    .is_upstream          (is_upstream),
    .port_rst             (port_rst),
    .chip_id              (chip_id),
    .marker_write         (marker_write),
    .data_room            (data_room),
    .coalesce             (coalesce),
    .marker_entry         (coalesce ? amend_entry : fresh_entry),
    .data_pop             (data_pop),
    .pending_reg          (pending_reg),
    .newest_marker_reg    (newest_marker_reg),
    .newest_entry         (u_data_fifo.slot_reg[u_data_fifo.newest_reg])
);
