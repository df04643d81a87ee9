// Router receive side of one port: queues, occupancy and flow control
//
// A start-of-packet reserves a slot before the packet's subtype is known: on
// the upstream port in the command queue, on every other port in the data
// FIFO. When the packet ends, the reservation is released and the packet is
// stored where its content says, so a command that reserved a data slot moves
// to the command queue. Upstream-bound packets leave the data FIFO with the
// hop count already incremented and the CRC recomputed. While MODE.delta is
// set and the port is not upstream, every lost upstream-bound packet becomes
// a loss marker in the data FIFO, added to an unread newest marker, written
// into the lost packet's own slot, or held as pending until a slot is free.
module nbk_router_port #(
    parameter integer PORT_INDEX = 0
) (
    input wire       clk,
    input wire       rst,
    input wire       port_rst,
    input wire       is_upstream,
    input wire       cmd_enable,
    input wire [4:0] hop_limit,
    input wire [6:0] chip_id,
    input wire       mode_delta,

    input wire        rx_sop_valid,
    input wire        rx_pkt_valid,
    input wire [63:0] rx_pkt_data,
    input wire [ 1:0] rx_pkt_kind,
    input wire        rx_pkt_crc_ok,
    input wire        rx_pkt_abort,
    input wire        rx_sop_lost,
    input wire        rx_locked,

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
  localparam integer LOSS_W = 3;
  localparam integer MARKER_PAD_W = NBK_ERR_IN_STREAM - NBK_PKT_CRC_HI - 1;

  localparam [DATA_COUNT_W-1:0] DATA_FULL = NBK_DATA_FIFO_PACKETS[DATA_COUNT_W-1:0];
  localparam [DATA_COUNT_W-1:0] DATA_XOFF = NBK_XOFF_LEVEL[DATA_COUNT_W-1:0];
  localparam [DATA_COUNT_W-1:0] DATA_XON = NBK_XON_LEVEL[DATA_COUNT_W-1:0];
  localparam [COMMAND_COUNT_W-1:0] COMMAND_FULL = NBK_CMD_QUEUE_PACKETS[COMMAND_COUNT_W-1:0];
  localparam [COMMAND_COUNT_W-1:0] COMMAND_XOFF = NBK_CMD_XOFF_LEVEL[COMMAND_COUNT_W-1:0];
  localparam [COMMAND_COUNT_W-1:0] COMMAND_XON = NBK_CMD_XON_LEVEL[COMMAND_COUNT_W-1:0];
  localparam [NBK_ERR_SOURCE_W-1:0] MARKER_SOURCE = PORT_INDEX[NBK_ERR_SOURCE_W-1:0];
  localparam [NBK_ERR_COUNT_W-1:0] COUNT_MAX = {NBK_ERR_COUNT_W{1'b1}};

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

  // Loss marker state
  reg port_rst_reg;
  reg locked_reg;
  reg [DATA_COUNT_W-1:0] level_reg;
  reg pending_reg;
  reg pending_next;
  reg [NBK_ERR_CLASS_W-1:0] pending_class_reg;
  reg [NBK_ERR_CLASS_W-1:0] pending_class_next;
  reg [NBK_ERR_COUNT_W-1:0] pending_count_reg;
  reg [NBK_ERR_COUNT_W-1:0] pending_count_next;
  reg newest_marker_reg;
  reg [NBK_ERR_CLASS_W-1:0] newest_class_reg;
  reg [NBK_ERR_COUNT_W-1:0] newest_count_reg;
  reg [NBK_ERR_CLASS_W-1:0] loss_class;

  wire [DATA_COUNT_W-1:0] data_count;
  wire [COMMAND_COUNT_W-1:0] command_count;
  wire data_room;
  wire command_room;
  wire data_pop;
  wire command_pop;
  wire [DATA_ENTRY_W-1:0] data_head;
  wire [CRC_DATA_W-1:0] crc_input;
  wire [7:0] crc_value;
  wire [7:0] amend_crc;
  wire [7:0] fresh_crc;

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
  wire data_reserved = reserve_reg == HOLD_DATA;

  wire to_command = good && is_command && cmd_enable;
  wire to_data = good && !is_command && !is_upstream && !hop_over;
  wire push_command = to_command && command_room;
  wire hop_kill = good && !is_command && !is_upstream && hop_over;

  // A pending loss takes the first free slot at the start of a cycle. A packet
  // stored into its own reservation in that cycle goes first, and the marker
  // waits a cycle, because the FIFO takes one entry per cycle.
  wire record = mode_delta && !is_upstream && !port_rst;
  wire marker_due = record && pending_reg && (data_occupancy_reg != DATA_FULL) &&
      !(to_data && data_reserved);
  wire push_data = to_data && data_room && (data_reserved || !marker_due);
  wire data_overflow = to_data && !push_data;
  wire overflow = (to_command && !command_room) || data_overflow;

  // A start-of-packet also ends a packet still in progress
  wire release_hold = done || cut || sop;

  // Losses of this cycle
  wire crc_loss = done && !rx_pkt_crc_ok;
  wire lock_loss = locked_reg && !rx_locked && !port_rst;
  wire sop_loss = rx_sop_lost && !port_rst;
  wire own_loss = crc_loss || cut || hop_kill;
  wire [LOSS_W-1:0] loss_count = {2'b00, crc_loss} + {2'b00, cut} + {2'b00, hop_kill} +
      {2'b00, data_overflow} + {2'b00, sop_loss} + {2'b00, lock_loss};
  wire loss = record && (loss_count != {LOSS_W{1'b0}});

  // Where the losses go: the newest marker while it is stored and not read in
  // this cycle, else the lost packet's own slot, else pending
  wire newest_read = data_pop && (data_count == {{(DATA_COUNT_W - 1) {1'b0}}, 1'b1});
  wire coalesce = loss && newest_marker_reg && !newest_read;
  wire own_write = loss && !coalesce && own_loss && data_reserved && !to_data;
  wire marker_write = own_write || (marker_due && !coalesce);

  always @* begin
    if (crc_loss) begin
      loss_class = NBK_ERR_PACKET_CRC;
    end else if (cut) begin
      loss_class = NBK_ERR_PACKET_ABORT;
    end else if (hop_kill) begin
      loss_class = NBK_ERR_HOP_KILL;
    end else if (data_overflow) begin
      loss_class = NBK_ERR_FIFO_OVERFLOW;
    end else if (sop_loss) begin
      loss_class = NBK_ERR_CODE;
    end else begin
      loss_class = NBK_ERR_LOCK_LOST;
    end
  end

  // Marker contents. A loss goes into the newest marker or into a new one,
  // and which depends on a read in this cycle, which comes late from the
  // transmitter. So both markers are built in full and the read only picks
  // one, to keep it out of the count adders and the CRC trees.
  wire [NBK_ERR_COUNT_W:0] loss_added = {
    {(NBK_ERR_COUNT_W + 1 - LOSS_W) {1'b0}}, record ? loss_count : {LOSS_W{1'b0}}
  };
  wire [NBK_ERR_COUNT_W:0] amend_sum = {1'b0, newest_count_reg} + loss_added;
  wire [NBK_ERR_COUNT_W:0] fresh_sum = {
    1'b0, pending_reg ? pending_count_reg : {NBK_ERR_COUNT_W{1'b0}}
  } + loss_added;
  wire [NBK_ERR_COUNT_W-1:0] amend_count = amend_sum[NBK_ERR_COUNT_W] ? COUNT_MAX :
      amend_sum[NBK_ERR_COUNT_W-1:0];
  wire [NBK_ERR_COUNT_W-1:0] fresh_count = fresh_sum[NBK_ERR_COUNT_W] ? COUNT_MAX :
      fresh_sum[NBK_ERR_COUNT_W-1:0];
  wire [NBK_ERR_CLASS_W-1:0] fresh_class = pending_reg ? pending_class_reg : loss_class;

  wire [NBK_PACKET_W-1:NBK_PKT_CRC_HI+1] amend_header = {
    {NBK_HOP_W{1'b0}},
    chip_id,
    NBK_SUB_ERROR,
    newest_class_reg,
    MARKER_SOURCE,
    amend_count,
    1'b1,
    {MARKER_PAD_W{1'b0}}
  };

  wire [NBK_PACKET_W-1:NBK_PKT_CRC_HI+1] fresh_header = {
    {NBK_HOP_W{1'b0}},
    chip_id,
    NBK_SUB_ERROR,
    fresh_class,
    MARKER_SOURCE,
    fresh_count,
    1'b1,
    {MARKER_PAD_W{1'b0}}
  };

  nbk_crc8 #(
      .DATA_W(CRC_DATA_W)
  ) u_amend_crc (
      .data({NBK_KIND_CTRL, amend_header}),
      .crc (amend_crc)
  );

  nbk_crc8 #(
      .DATA_W(CRC_DATA_W)
  ) u_fresh_crc (
      .data({NBK_KIND_CTRL, fresh_header}),
      .crc (fresh_crc)
  );

  wire [DATA_ENTRY_W-1:0] amend_entry = {NBK_KIND_CTRL, amend_header, amend_crc};
  wire [DATA_ENTRY_W-1:0] fresh_entry = {NBK_KIND_CTRL, fresh_header, fresh_crc};
  wire [NBK_ERR_CLASS_W-1:0] marker_class = coalesce ? newest_class_reg : fresh_class;
  wire [NBK_ERR_COUNT_W-1:0] marker_count = coalesce ? amend_count : fresh_count;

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

  // A packet and a marker never go into the FIFO in one cycle
  wire [DATA_ENTRY_W-1:0] data_entry = push_data ? {rx_pkt_kind, forward_packet} : fresh_entry;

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

    if (push_data || marker_write) begin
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

  // Pending loss. A soft link reset replaces it with the reset's own loss,
  // which counts the level of the cycle before and is written after the reset.
  always @* begin
    pending_next       = pending_reg;
    pending_class_next = pending_class_reg;
    pending_count_next = pending_count_reg;

    if (port_rst && !port_rst_reg) begin
      pending_next       = mode_delta && !is_upstream;
      pending_class_next = NBK_ERR_LOCK_LOST;
      pending_count_next = {{(NBK_ERR_COUNT_W - DATA_COUNT_W) {1'b0}}, level_reg};
    end else if (!mode_delta || is_upstream) begin
      pending_next = 1'b0;
    end else if (marker_write) begin
      pending_next = 1'b0;
    end else if (loss && !coalesce) begin
      pending_next       = 1'b1;
      pending_class_next = marker_class;
      pending_count_next = marker_count;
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

  always @(posedge clk) begin
    if (rst) begin
      port_rst_reg      <= 1'b0;
      locked_reg        <= 1'b0;
      level_reg         <= {DATA_COUNT_W{1'b0}};
      pending_reg       <= 1'b0;
      pending_class_reg <= NBK_ERR_LOCK_LOST;
      pending_count_reg <= {NBK_ERR_COUNT_W{1'b0}};
      newest_marker_reg <= 1'b0;
      newest_class_reg  <= NBK_ERR_LOCK_LOST;
      newest_count_reg  <= {NBK_ERR_COUNT_W{1'b0}};
    end else begin
      port_rst_reg      <= port_rst;
      locked_reg        <= rx_locked;
      level_reg         <= fifo_level;
      pending_reg       <= pending_next;
      pending_class_reg <= pending_class_next;
      pending_count_reg <= pending_count_next;

      // Newest entry a marker still stored
      if (port_rst || push_data) begin
        newest_marker_reg <= 1'b0;
      end else if (marker_write) begin
        newest_marker_reg <= 1'b1;
      end else if (newest_read) begin
        newest_marker_reg <= 1'b0;
      end
      if (marker_write || coalesce) begin
        newest_class_reg <= marker_class;
        newest_count_reg <= marker_count;
      end
    end
  end

  // Queues
  nbk_router_data_fifo #(
      .WIDTH(DATA_ENTRY_W),
      .DEPTH(NBK_DATA_FIFO_PACKETS)
  ) u_data_fifo (
      .clk        (clk),
      .rst        (rst),
      .clear      (port_rst),
      .s_valid    (push_data || marker_write),
      .s_ready    (data_room),
      .s_data     (data_entry),
      .amend_valid(coalesce),
      .amend_data (amend_entry),
      .m_valid    (m_data_valid),
      .m_ready    (data_pop),
      .m_data     (data_head),
      .count      (data_count)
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
