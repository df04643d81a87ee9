// Router receive side of one port: queues, occupancy and flow control
//
// A start-of-packet reserves a slot before the packet's subtype is known: on
// the upstream port in the command queue, on every other port in the data
// FIFO. When the packet ends, the reservation is released and the packet is
// stored where its content says, so a command that reserved a data slot moves
// to the command queue. Upstream-bound packets leave the data FIFO with the
// hop count already incremented and the CRC recomputed.
module nbk_router_port (
    input wire       clk,
    input wire       rst,
    input wire       port_rst,
    input wire       is_upstream,
    input wire       cmd_enable,
    input wire [4:0] hop_limit,

    input wire        rx_sop_valid,
    input wire        rx_pkt_valid,
    input wire [63:0] rx_pkt_data,
    input wire [ 1:0] rx_pkt_kind,
    input wire        rx_pkt_crc_ok,
    input wire        rx_pkt_abort,

    output wire        m_data_valid,
    input  wire        m_data_ready,
    output wire [63:0] m_data_packet,
    output wire [ 1:0] m_data_kind,

    output wire        m_command_valid,
    input  wire        m_command_ready,
    output wire [63:0] m_command_packet,

    output wire       fc_xoff,
    output wire       fc_resend,
    output wire       crc_error_event,
    output wire       fifo_overflow_event,
    output wire       hop_kill_event,
    output wire       pkt_in_event,
    output wire [3:0] fifo_level,
    output wire [2:0] cmdq_level
);

  `include "nbk_defs.vh"

  localparam integer DATA_COUNT_W = 4;
  localparam integer COMMAND_COUNT_W = 3;
  localparam integer DATA_ENTRY_W = NBK_PACKET_W + NBK_KIND_W;
  localparam integer CRC_DATA_W = NBK_KIND_W + NBK_PACKET_W - 8;

  localparam [DATA_COUNT_W-1:0] DATA_FULL = NBK_DATA_FIFO_PACKETS[DATA_COUNT_W-1:0];
  localparam [DATA_COUNT_W-1:0] DATA_XOFF = NBK_XOFF_LEVEL[DATA_COUNT_W-1:0];
  localparam [DATA_COUNT_W-1:0] DATA_XON = NBK_XON_LEVEL[DATA_COUNT_W-1:0];
  localparam [COMMAND_COUNT_W-1:0] COMMAND_FULL = NBK_CMD_QUEUE_PACKETS[COMMAND_COUNT_W-1:0];
  localparam [COMMAND_COUNT_W-1:0] COMMAND_XOFF = NBK_CMD_XOFF_LEVEL[COMMAND_COUNT_W-1:0];
  localparam [COMMAND_COUNT_W-1:0] COMMAND_XON = NBK_CMD_XON_LEVEL[COMMAND_COUNT_W-1:0];

  // Reservation held by the packet being received
  localparam [1:0] HOLD_NONE = 2'd0;
  localparam [1:0] HOLD_DATA = 2'd1;
  localparam [1:0] HOLD_COMMAND = 2'd2;

  reg [1:0] reserve_reg;
  reg [1:0] reserve_next;
  reg [DATA_COUNT_W-1:0] data_occupancy_reg;
  reg [DATA_COUNT_W-1:0] data_occupancy_next;
  reg [COMMAND_COUNT_W-1:0] command_occupancy_reg;
  reg [COMMAND_COUNT_W-1:0] command_occupancy_next;
  reg xoff_reg;
  reg xoff_next;
  reg resend_reg;
  reg crc_error_reg;
  reg overflow_reg;
  reg hop_kill_reg;
  reg pkt_in_reg;

  wire [DATA_COUNT_W-1:0] data_count;
  wire [COMMAND_COUNT_W-1:0] command_count;
  wire data_room;
  wire command_room;
  wire data_pop;
  wire command_pop;
  wire [DATA_ENTRY_W-1:0] data_head;
  wire [CRC_DATA_W-1:0] crc_input;
  wire [7:0] crc_value;

  // Receiver events, ignored during a soft link reset
  wire sop = rx_sop_valid && !port_rst;
  wire done = rx_pkt_valid && !port_rst;
  wire cut = rx_pkt_abort && !port_rst;
  wire good = done && rx_pkt_crc_ok;

  // Packet classification
  wire is_command = (rx_pkt_kind == NBK_KIND_CTRL) &&
      (rx_pkt_data[NBK_PKT_SUB_HI:NBK_PKT_SUB_LO] == NBK_SUB_COMMAND);
  wire [NBK_HOP_W:0] hop_next = {1'b0, rx_pkt_data[NBK_PKT_HOP_HI:NBK_PKT_HOP_LO]} + 1'b1;
  wire hop_over = hop_next > {1'b0, hop_limit};

  wire to_command = good && is_command && cmd_enable;
  wire to_data = good && !is_command && !is_upstream && !hop_over;
  wire push_command = to_command && command_room;
  wire push_data = to_data && data_room;
  wire overflow = (to_command && !command_room) || (to_data && !data_room);
  wire hop_kill = good && !is_command && !is_upstream && hop_over;

  // A start-of-packet also ends a packet still in progress
  wire release_hold = done || cut || sop;

  // Forwarded copy
  wire [NBK_PACKET_W-1:0] forward_packet = {
    hop_next[NBK_HOP_W-1:0], rx_pkt_data[NBK_PKT_CHIP_HI:NBK_PKT_CRC_HI+1], crc_value
  };

  assign crc_input = {
    rx_pkt_kind, hop_next[NBK_HOP_W-1:0], rx_pkt_data[NBK_PKT_CHIP_HI:NBK_PKT_CRC_HI+1]
  };

  nbk_crc8 #(
      .DATA_W(CRC_DATA_W)
  ) u_forward_crc (
      .data(crc_input),
      .crc (crc_value)
  );

  // Occupancy and reservation
  always @* begin
    data_occupancy_next    = data_occupancy_reg;
    command_occupancy_next = command_occupancy_reg;
    reserve_next           = reserve_reg;

    if (release_hold) begin
      if (reserve_reg == HOLD_DATA) begin
        data_occupancy_next = data_occupancy_next - 1'b1;
      end
      if (reserve_reg == HOLD_COMMAND) begin
        command_occupancy_next = command_occupancy_next - 1'b1;
      end
      reserve_next = HOLD_NONE;
    end

    if (push_data) begin
      data_occupancy_next = data_occupancy_next + 1'b1;
    end
    if (push_command) begin
      command_occupancy_next = command_occupancy_next + 1'b1;
    end

    if (data_pop) begin
      data_occupancy_next = data_occupancy_next - 1'b1;
    end
    if (command_pop) begin
      command_occupancy_next = command_occupancy_next - 1'b1;
    end

    // Reserve after this cycle's release and stores
    if (sop) begin
      if (is_upstream) begin
        if (command_occupancy_next != COMMAND_FULL) begin
          command_occupancy_next = command_occupancy_next + 1'b1;
          reserve_next           = HOLD_COMMAND;
        end
      end else if (data_occupancy_next != DATA_FULL) begin
        data_occupancy_next = data_occupancy_next + 1'b1;
        reserve_next        = HOLD_DATA;
      end
    end

    if (port_rst) begin
      data_occupancy_next    = {DATA_COUNT_W{1'b0}};
      command_occupancy_next = {COMMAND_COUNT_W{1'b0}};
      reserve_next           = HOLD_NONE;
    end
  end

  // Receive state with hysteresis
  always @* begin
    if (xoff_reg) begin
      xoff_next = !((data_occupancy_next <= DATA_XON) && (command_occupancy_next <= COMMAND_XON));
    end else begin
      xoff_next = (data_occupancy_next >= DATA_XOFF) || (command_occupancy_next >= COMMAND_XOFF);
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      reserve_reg           <= HOLD_NONE;
      data_occupancy_reg    <= {DATA_COUNT_W{1'b0}};
      command_occupancy_reg <= {COMMAND_COUNT_W{1'b0}};
      xoff_reg              <= 1'b0;
      resend_reg            <= 1'b0;
      crc_error_reg         <= 1'b0;
      overflow_reg          <= 1'b0;
      hop_kill_reg          <= 1'b0;
      pkt_in_reg            <= 1'b0;
    end else begin
      reserve_reg           <= reserve_next;
      data_occupancy_reg    <= data_occupancy_next;
      command_occupancy_reg <= command_occupancy_next;
      xoff_reg              <= xoff_next;
      resend_reg            <= sop && xoff_reg;
      crc_error_reg         <= done && !rx_pkt_crc_ok;
      overflow_reg          <= overflow;
      hop_kill_reg          <= hop_kill;
      pkt_in_reg            <= good;
    end
  end

  // Queues
  nbk_fifo #(
      .WIDTH(DATA_ENTRY_W),
      .DEPTH(NBK_DATA_FIFO_PACKETS)
  ) u_data_fifo (
      .clk    (clk),
      .rst    (rst),
      .clear  (port_rst),
      .s_valid(push_data),
      .s_ready(data_room),
      .s_data ({rx_pkt_kind, forward_packet}),
      .m_valid(m_data_valid),
      .m_ready(data_pop),
      .m_data (data_head),
      .count  (data_count)
  );

  nbk_fifo #(
      .WIDTH(NBK_PACKET_W),
      .DEPTH(NBK_CMD_QUEUE_PACKETS)
  ) u_command_fifo (
      .clk    (clk),
      .rst    (rst),
      .clear  (port_rst),
      .s_valid(push_command),
      .s_ready(command_room),
      .s_data (rx_pkt_data),
      .m_valid(m_command_valid),
      .m_ready(command_pop),
      .m_data (m_command_packet),
      .count  (command_count)
  );

  assign data_pop = m_data_valid && m_data_ready && !port_rst;
  assign command_pop = m_command_valid && m_command_ready && !port_rst;
  assign m_data_packet = data_head[NBK_PACKET_W-1:0];
  assign m_data_kind = data_head[DATA_ENTRY_W-1:NBK_PACKET_W];

  assign fc_xoff = xoff_reg;
  assign fc_resend = resend_reg;
  assign crc_error_event = crc_error_reg;
  assign fifo_overflow_event = overflow_reg;
  assign hop_kill_event = hop_kill_reg;
  assign pkt_in_event = pkt_in_reg;
  // Status levels: the queue contents plus the packet being received
  assign fifo_level = data_count + {{(DATA_COUNT_W - 1) {1'b0}}, reserve_reg == HOLD_DATA};
  assign cmdq_level = command_count + {{(COMMAND_COUNT_W - 1) {1'b0}}, reserve_reg == HOLD_COMMAND};

endmodule
