// Packet router between the four links, the packet builder and configuration
//
// Each port queues upstream-bound packets in its data FIFO and commands in its
// command queue. A weighted round-robin feeds the upstream port from the local
// slot and the data FIFOs, and commands are executed or flooded downstream one
// at a time. Packets stay in their inputs until a transmitter takes them, and a
// transmitter takes a packet only as it starts it on the line, so a packet is
// bound to a port only when it starts. Route selection, hold and failover live
// in nbk_route_ctrl. Loss markers are built in the ports.
module nbk_router (
    input wire clk,
    input wire rst,

    input wire [  3:0] rx_sop_valid,
    // The kind is known again at the packet's end, where it is used
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [  7:0] rx_sop_kind,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [  3:0] rx_pkt_valid,
    input wire [255:0] rx_pkt_data,
    input wire [  7:0] rx_pkt_kind,
    input wire [  3:0] rx_pkt_crc_ok,
    input wire [  3:0] rx_pkt_abort,
    input wire [  3:0] rx_locked,
    input wire [  3:0] port_rst,
    input wire [  3:0] rx_sop_lost,
    input wire         mode_delta,

    output wire [  3:0] m_tx_valid,
    input  wire [  3:0] m_tx_ready,
    output wire [  3:0] m_tx_pending,
    output wire [255:0] m_tx_data,
    output wire [  7:0] m_tx_kind,
    output wire [  3:0] fc_xoff,
    output wire [  3:0] fc_resend,

    input  wire        s_local_valid,
    output wire        s_local_ready,
    input  wire [63:0] s_local_data,
    input  wire [ 1:0] s_local_kind,
    input  wire        s_local_port_valid,
    input  wire [ 1:0] s_local_port,
    input  wire        s_local_hold_mark,

    output wire        m_cmd_valid,
    input  wire        m_cmd_ready,
    output wire [63:0] m_cmd_data,
    output wire [ 1:0] m_cmd_port,

    input wire [ 6:0] chip_id,
    input wire [ 3:0] failover_mask,
    input wire        hold,
    input wire        route_write,
    input wire [ 3:0] command_mask,
    input wire [ 3:0] cmd_enable,
    input wire [31:0] weight,
    input wire [ 4:0] hop_limit,

    output wire [ 1:0] upstream_port,
    output wire        upstream_valid,
    output wire        hold_active,
    output wire        upstream_change,
    output wire [ 1:0] upstream_old,
    output wire [ 1:0] upstream_new,
    output wire        failover_event,
    output wire [ 3:0] crc_error_event,
    output wire [ 3:0] fifo_overflow_event,
    output wire [ 3:0] hop_kill_event,
    output wire [ 3:0] pkt_in_event,
    output wire [15:0] fifo_level,
    output wire [11:0] cmdq_level
);

  `include "nbk_defs.vh"

  localparam integer PORTS = NBK_NUM_PORTS;
  localparam integer CRC_DATA_W = NBK_KIND_W + NBK_PACKET_W - 8;
  localparam integer FLUSH_PAD_W = NBK_FLUSH_NEW_LO - NBK_PKT_CRC_HI - 1;
  localparam integer REPORT_PAD_W = NBK_ERR_COUNT_LO - NBK_PKT_CRC_HI - 1;
  localparam [NBK_HOP_W-1:0] HOP_ZERO = {NBK_HOP_W{1'b0}};

  // Port queues
  wire [             PORTS-1:0] data_valid;
  wire [             PORTS-1:0] data_ready;
  wire [PORTS*NBK_PACKET_W-1:0] data_packet;
  wire [  PORTS*NBK_KIND_W-1:0] data_kind;
  wire [             PORTS-1:0] queue_valid;
  wire [             PORTS-1:0] queue_ready;
  wire [PORTS*NBK_PACKET_W-1:0] queue_packet;
  wire [             PORTS-1:0] port_hop_kill;

  // Route state
  wire [        NBK_PORT_W-1:0] up_port;
  wire                          up_valid;
  wire                          hold_now;
  wire                          release_wait;
  wire                          local_open_next;
  wire [             PORTS-1:0] flush_valid;
  wire [  PORTS*NBK_PORT_W-1:0] flush_new;
  wire                          report_valid;
  wire [        NBK_PORT_W-1:0] report_port;
  wire [   NBK_ERR_COUNT_W-1:0] report_count;
  wire [             PORTS-1:0] port_up = rx_locked & ~port_rst;
  reg  [             PORTS-1:0] port_rst_reg;
  reg  [     NBK_CHIP_ID_W-1:0] chip_id_reg;

  // Commands
  wire [             PORTS-1:0] forward_valid;
  wire [      NBK_PACKET_W-1:0] forward_packet;
  wire [             PORTS-1:0] command_hop_kill;

  // Upstream arbiter
  wire [               PORTS:0] grant;
  wire [               PORTS:0] request;

  // Local slot
  reg                           local_valid_reg;
  reg                           local_ready_reg;
  reg  [      NBK_PACKET_W-1:0] local_data_reg;
  reg  [        NBK_KIND_W-1:0] local_kind_reg;
  reg                           local_port_valid_reg;
  reg  [        NBK_PORT_W-1:0] local_port_reg;
  reg                           local_mark_reg;

  // Transmit offers
  reg  [             PORTS-1:0] pick_flush;
  reg  [             PORTS-1:0] pick_report;
  reg  [             PORTS-1:0] pick_forward;
  reg  [             PORTS-1:0] pick_upstream;
  reg  [             PORTS-1:0] pick_direct;
  wire [             PORTS-1:0] tx_open = m_tx_ready & ~port_rst;
  wire [             PORTS-1:0] take_flush;
  wire [             PORTS-1:0] take_report;
  wire [             PORTS-1:0] take_forward;
  wire [             PORTS-1:0] take_upstream;
  wire [             PORTS-1:0] take_direct;
  wire                          upstream_taken;
  wire                          upstream_stop;
  reg  [      NBK_PACKET_W-1:0] upstream_data;
  reg  [        NBK_KIND_W-1:0] upstream_kind;

  genvar p;

  generate
    for (p = 0; p < PORTS; p = p + 1) begin : g_port
      nbk_router_port #(
          .PORT_INDEX(p)
      ) u_port (
          .clk                (clk),
          .rst                (rst),
          .port_rst           (port_rst[p]),
          .is_upstream        (up_valid && (up_port == p)),
          .cmd_enable         (cmd_enable[p]),
          .hop_limit          (hop_limit),
          .chip_id            (chip_id_reg),
          .mode_delta         (mode_delta),
          .rx_sop_valid       (rx_sop_valid[p]),
          .rx_pkt_valid       (rx_pkt_valid[p]),
          .rx_pkt_data        (rx_pkt_data[p*NBK_PACKET_W+:NBK_PACKET_W]),
          .rx_pkt_kind        (rx_pkt_kind[p*NBK_KIND_W+:NBK_KIND_W]),
          .rx_pkt_crc_ok      (rx_pkt_crc_ok[p]),
          .rx_pkt_abort       (rx_pkt_abort[p]),
          .rx_sop_lost        (rx_sop_lost[p]),
          .rx_locked          (rx_locked[p]),
          .m_data_valid       (data_valid[p]),
          .m_data_ready       (data_ready[p]),
          .m_data_packet      (data_packet[p*NBK_PACKET_W+:NBK_PACKET_W]),
          .m_data_kind        (data_kind[p*NBK_KIND_W+:NBK_KIND_W]),
          .m_command_valid    (queue_valid[p]),
          .m_command_ready    (queue_ready[p]),
          .m_command_packet   (queue_packet[p*NBK_PACKET_W+:NBK_PACKET_W]),
          .fc_xoff            (fc_xoff[p]),
          .fc_resend          (fc_resend[p]),
          .crc_error_event    (crc_error_event[p]),
          .fifo_overflow_event(fifo_overflow_event[p]),
          .hop_kill_event     (port_hop_kill[p]),
          .pkt_in_event       (pkt_in_event[p]),
          .fifo_level         (fifo_level[p*4+:4]),
          .cmdq_level         (cmdq_level[p*3+:3])
      );
    end
  endgenerate

  // Command dispatch
  nbk_router_command u_command (
      .clk           (clk),
      .rst           (rst),
      .queue_valid   (queue_valid),
      .queue_ready   (queue_ready),
      .queue_packet  (queue_packet),
      .chip_id       (chip_id),
      .upstream_valid(up_valid),
      .command_mask  (command_mask),
      .port_rst      (port_rst),
      .hop_limit     (hop_limit),
      .m_cmd_valid   (m_cmd_valid),
      .m_cmd_ready   (m_cmd_ready),
      .m_cmd_data    (m_cmd_data),
      .m_cmd_port    (m_cmd_port),
      .forward_valid (forward_valid),
      .forward_taken (take_forward),
      .forward_packet(forward_packet),
      .hop_kill_event(command_hop_kill)
  );

  // Local packet classes
  wire local_is_reply = (local_kind_reg == NBK_KIND_CTRL) &&
      (local_data_reg[NBK_PKT_SUB_HI:NBK_PKT_SUB_LO] == NBK_SUB_REPLY);
  wire direct_mode = !up_valid && !hold_now && local_valid_reg;
  wire local_discard = direct_mode && (!local_port_valid_reg || port_rst[local_port_reg]);
  wire local_take = (upstream_taken && grant[0]) || (take_direct != {PORTS{1'b0}}) || local_discard;

  // Route control
  nbk_route_ctrl u_route_ctrl (
      .clk            (clk),
      .rst            (rst),
      .route_write    (route_write),
      .failover_mask  (failover_mask),
      .hold           (hold),
      .port_up        (port_up),
      .mark_sent      (local_take && local_mark_reg),
      .reply_sent     (local_take && local_is_reply),
      .flush_taken    (take_flush),
      .report_taken   (take_report != {PORTS{1'b0}}),
      .upstream_valid (up_valid),
      .upstream_port  (up_port),
      .hold_active    (hold_now),
      .release_wait   (release_wait),
      .upstream_stop  (upstream_stop),
      .local_open_next(local_open_next),
      .upstream_change(upstream_change),
      .upstream_old   (upstream_old),
      .upstream_new   (upstream_new),
      .failover_event (failover_event),
      .flush_valid    (flush_valid),
      .flush_new      (flush_new),
      .report_valid   (report_valid),
      .report_port    (report_port),
      .report_count   (report_count)
  );

  // Port resets for the arbiter, chip ID for the router's own packets
  always @(posedge clk) begin
    if (rst) begin
      port_rst_reg <= {PORTS{1'b0}};
      chip_id_reg  <= NBK_CHIP_ID_DEFAULT;
    end else begin
      port_rst_reg <= port_rst;
      chip_id_reg  <= chip_id;
    end
  end

  // Upstream arbiter, data FIFOs wait while a release lets the local source
  // lead. The requests see a port reset one cycle late to keep port_rst out of
  // the grant and so out of m_tx_data. In the first cycle of a reset the grant
  // can still name that port's FIFO, and upstream_open is closed for it.
  assign request[0]       = local_valid_reg && up_valid;
  assign request[PORTS:1] = data_valid & ~port_rst_reg & {PORTS{!release_wait}};

  nbk_router_wrr u_wrr (
      .clk    (clk),
      .rst    (rst),
      .request(request),
      .weight (weight),
      .advance(upstream_taken),
      .grant  (grant)
  );

  // Router-built packets. Their headers and CRCs take the chip ID from
  // chip_id_reg, which keeps chip_id out of m_tx_data. A marker or report that
  // starts in the cycle after a CHIP_ID write still carries the old ID.
  wire [NBK_PACKET_W-1:NBK_PKT_CRC_HI+1] report_header = {
    HOP_ZERO,
    chip_id_reg,
    NBK_SUB_ERROR,
    NBK_ERR_FAILOVER,
    {(NBK_ERR_SOURCE_W - NBK_PORT_W) {1'b0}},
    report_port,
    report_count,
    {REPORT_PAD_W{1'b0}}
  };
  wire [7:0] report_crc;

  nbk_crc8 #(
      .DATA_W(CRC_DATA_W)
  ) u_report_crc (
      .data({NBK_KIND_CTRL, report_header}),
      .crc (report_crc)
  );

  // Source of each port, by priority: flush marker, FAILOVER report,
  // forwarded command, upstream packet, local packet on its own port
  wire granted_in_reset = (grant[PORTS:1] & port_rst) != {PORTS{1'b0}};
  wire upstream_open = !hold_now && !upstream_stop && !granted_in_reset &&
      (grant != {(PORTS + 1) {1'b0}});

  always @* begin : port_pick
    integer port_index;
    pick_flush    = {PORTS{1'b0}};
    pick_report   = {PORTS{1'b0}};
    pick_forward  = {PORTS{1'b0}};
    pick_upstream = {PORTS{1'b0}};
    pick_direct   = {PORTS{1'b0}};
    for (port_index = 0; port_index < PORTS; port_index = port_index + 1) begin
      if (flush_valid[port_index]) begin
        pick_flush[port_index] = 1'b1;
      end else if (report_valid && (report_port == port_index[NBK_PORT_W-1:0])) begin
        pick_report[port_index] = 1'b1;
      end else if (forward_valid[port_index]) begin
        pick_forward[port_index] = 1'b1;
      end else if (up_valid && (up_port == port_index[NBK_PORT_W-1:0])) begin
        pick_upstream[port_index] = upstream_open;
      end else if (direct_mode && local_port_valid_reg && (local_port_reg == port_index[NBK_PORT_W-1:0])) begin
        pick_direct[port_index] = 1'b1;
      end
    end
  end

  // A packet is offered only in a cycle where the transmitter is ready, so it
  // is taken in the cycle it appears. An offer that waited would have to be
  // withdrawn when the upstream port changes, which the stream rules forbid.
  assign take_flush = pick_flush & tx_open;
  assign take_report = pick_report & tx_open;
  assign take_forward = pick_forward & tx_open;
  assign take_upstream = pick_upstream & tx_open;
  assign take_direct = pick_direct & tx_open;
  assign upstream_taken = take_upstream != {PORTS{1'b0}};

  assign m_tx_valid = take_flush | take_report | take_forward | take_upstream | take_direct;

  // Packets waiting for a transmitter, counted in XOFF_TIME while the far end is at XOFF
  assign m_tx_pending   = (pick_flush | pick_report | pick_forward | pick_upstream | pick_direct) & ~port_rst;

  // Granted upstream input
  always @* begin : upstream_select
    integer port_index;
    upstream_data = local_data_reg;
    upstream_kind = local_kind_reg;
    for (port_index = 0; port_index < PORTS; port_index = port_index + 1) begin
      if (grant[port_index+1]) begin
        upstream_data = data_packet[port_index*NBK_PACKET_W+:NBK_PACKET_W];
        upstream_kind = data_kind[port_index*NBK_KIND_W+:NBK_KIND_W];
      end
    end
  end

  assign data_ready = grant[PORTS:1] & {PORTS{upstream_taken}};

  // Transmit data. The select leaves out upstream_open, which reads port_rst
  // and rx_locked, so these inputs do not reach m_tx_data.
  generate
    for (p = 0; p < PORTS; p = p + 1) begin : g_out
      localparam [NBK_PORT_W-1:0] OLD_PORT = p;

      reg [NBK_PACKET_W-1:0] out_data;
      reg [NBK_KIND_W-1:0] out_kind;
      wire [NBK_PACKET_W-1:NBK_PKT_CRC_HI+1] flush_header = {
        HOP_ZERO,
        chip_id_reg,
        NBK_SUB_FLUSH,
        OLD_PORT,
        flush_new[p*NBK_PORT_W+:NBK_PORT_W],
        {FLUSH_PAD_W{1'b0}}
      };
      wire [7:0] flush_crc;

      nbk_crc8 #(
          .DATA_W(CRC_DATA_W)
      ) u_flush_crc (
          .data({NBK_KIND_CTRL, flush_header}),
          .crc (flush_crc)
      );

      always @* begin
        if (pick_flush[p]) begin
          out_data = {flush_header, flush_crc};
          out_kind = NBK_KIND_CTRL;
        end else if (pick_report[p]) begin
          out_data = {report_header, report_crc};
          out_kind = NBK_KIND_CTRL;
        end else if (pick_forward[p]) begin
          out_data = forward_packet;
          out_kind = NBK_KIND_CTRL;
        end else if (up_valid && (up_port == p)) begin
          out_data = upstream_data;
          out_kind = upstream_kind;
        end else begin
          out_data = local_data_reg;
          out_kind = local_kind_reg;
        end
      end

      assign m_tx_data[p*NBK_PACKET_W+:NBK_PACKET_W] = out_data;
      assign m_tx_kind[p*NBK_KIND_W+:NBK_KIND_W]     = out_kind;
    end
  endgenerate

  // Local slot
  wire local_accept = s_local_valid && local_ready_reg;
  wire local_valid_next = (local_valid_reg && !local_take) || local_accept;

  always @(posedge clk) begin
    if (rst) begin
      local_valid_reg <= 1'b0;
      local_ready_reg <= 1'b0;
    end else begin
      local_valid_reg <= local_valid_next;
      local_ready_reg <= !local_valid_next && local_open_next;
    end
  end

  always @(posedge clk) begin
    if (local_accept) begin
      local_data_reg       <= s_local_data;
      local_kind_reg       <= s_local_kind;
      local_port_valid_reg <= s_local_port_valid;
      local_port_reg       <= s_local_port;
      local_mark_reg       <= s_local_hold_mark;
    end
  end

  assign s_local_ready  = local_ready_reg;

  // Status
  assign upstream_port  = up_port;
  assign upstream_valid = up_valid;
  assign hold_active    = hold_now;
  assign hop_kill_event = port_hop_kill | command_hop_kill;

endmodule
