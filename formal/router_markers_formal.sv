// Formal harness of one router port with loss markers: no marker is written
// into a full data FIFO and the FIFO never takes an entry without room
module router_markers_formal (
    input logic        clk,
    input logic        rst,
    input logic        port_rst,
    input logic        is_upstream,
    input logic        cmd_enable,
    input logic [ 4:0] hop_limit,
    input logic [ 6:0] chip_id,
    input logic        mode_delta,
    input logic        rx_sop_valid,
    input logic        rx_pkt_valid,
    input logic [63:0] rx_pkt_data,
    input logic [ 1:0] rx_pkt_kind,
    input logic        rx_pkt_crc_ok,
    input logic        rx_pkt_abort,
    input logic        rx_sop_lost,
    input logic        rx_locked,
    input logic        data_ready,
    input logic        command_ready
);

  `include "nbk_defs.vh"

  localparam int DEPTH = NBK_DATA_FIFO_PACKETS;

  // Reset in the first cycle only
  logic initialized = 1'b0;
  always_ff @(posedge clk) initialized <= 1'b1;
  always_comb if (!initialized) assume (rst);
  always_comb if (initialized) assume (!rst);

  nbk_router_port #(
      .PORT_INDEX(2)
  ) dut (
      .clk                (clk),
      .rst                (rst),
      .port_rst           (port_rst),
      .is_upstream        (is_upstream),
      .cmd_enable         (cmd_enable),
      .hop_limit          (hop_limit),
      .chip_id            (chip_id),
      .mode_delta         (mode_delta),
      .rx_sop_valid       (rx_sop_valid),
      .rx_pkt_valid       (rx_pkt_valid),
      .rx_pkt_data        (rx_pkt_data),
      .rx_pkt_kind        (rx_pkt_kind),
      .rx_pkt_crc_ok      (rx_pkt_crc_ok),
      .rx_pkt_abort       (rx_pkt_abort),
      .rx_sop_lost        (rx_sop_lost),
      .rx_locked          (rx_locked),
      .m_data_valid       (),
      .m_data_ready       (data_ready),
      .m_data_packet      (),
      .m_data_kind        (),
      .m_command_valid    (),
      .m_command_ready    (command_ready),
      .m_command_packet   (),
      .fc_xoff            (),
      .fc_resend          (),
      .crc_error_event    (),
      .fifo_overflow_event(),
      .hop_kill_event     (),
      .pkt_in_event       (),
      .fifo_level         (),
      .cmdq_level         ()
  );

  wire [3:0] count = dut.u_data_fifo.count_reg;
  wire [3:0] head = 4'(dut.u_data_fifo.head_reg);
  wire [3:0] tail = 4'(dut.u_data_fifo.tail_reg);
  wire [3:0] newest = 4'(dut.u_data_fifo.newest_reg);
  wire       reserved = dut.reserve_reg == 2'd1;
  wire       data_write = dut.push_data || dut.marker_write;

  always_comb begin
    if (!rst) begin
      // Properties
      if (dut.marker_write) assert (count != 4'(DEPTH));
      if (data_write) assert (dut.data_room);
      if (dut.coalesce) assert (count != 4'd0 && !(dut.data_pop && count == 4'd1));
      if (dut.coalesce) assert (!dut.marker_write);
      assert (count <= 4'(DEPTH));

      // Invariants
      assert (dut.reserve_reg != 2'd3);
      assert (dut.data_occupancy_reg == count + 4'(reserved));
      assert (dut.data_occupancy_reg <= 4'(DEPTH));
      assert (dut.u_data_fifo.ready_reg == (count != 4'(DEPTH)));
      assert (dut.u_data_fifo.valid_reg == (count != 4'd0));
      assert (32'(tail) == (32'(head) + 32'(count)) % DEPTH);
      assert (!(dut.pending_reg && dut.newest_marker_reg));
      if (dut.newest_marker_reg) begin
        assert (count != 4'd0);
        assert (32'(tail) == (32'(newest) + 1) % DEPTH);
      end
    end
  end

`ifdef COVER
  always_comb begin
    if (!rst) begin
      cover (dut.marker_write && count == 4'(DEPTH - 1) && !dut.data_pop);
      cover (dut.marker_write && dut.pending_reg && count == 4'(DEPTH - 1));
      cover (dut.coalesce && count == 4'(DEPTH));
      cover (dut.marker_write && dut.own_loss && dut.pending_reg);
    end
  end
`endif

endmodule
