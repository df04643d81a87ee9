// Assertions for nbk_packet_builder
module nbk_packet_builder_checker (
    input logic        clk,
    input logic        rst,
    input logic        s_reply_valid,
    input logic        reply_valid_reg,
    input logic        m_pkt_valid,
    input logic        m_pkt_ready,
    input logic [63:0] m_pkt_data,
    input logic [ 1:0] m_pkt_kind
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

  wire is_reply = (m_pkt_kind == NBK_KIND_CTRL) &&
      (m_pkt_data[NBK_PKT_SUB_HI:NBK_PKT_SUB_LO] == NBK_SUB_REPLY);
  wire is_error = (m_pkt_kind == NBK_KIND_CTRL) &&
      (m_pkt_data[NBK_PKT_SUB_HI:NBK_PKT_SUB_LO] == NBK_SUB_ERROR);

  // Offered only together with ready
  assert property (@(posedge clk) disable iff (rst || !reset_seen) m_pkt_valid |-> m_pkt_ready)
  else $error("nbk_packet_builder: valid without ready");

  assert property (@(posedge clk) disable iff (rst || !reset_seen) m_pkt_valid |-> crc_good(
      m_pkt_kind, m_pkt_data
  ) && m_pkt_data[NBK_PKT_HOP_HI:NBK_PKT_HOP_LO] == '0)
  else $error("nbk_packet_builder: bad CRC or hop count in %h", m_pkt_data);

  // Replies first
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      m_pkt_valid && !is_reply |-> !reply_valid_reg && !s_reply_valid)
  else $error("nbk_packet_builder: packet passed a waiting reply");

  // Report spacing per class, FAILOVER excepted
  longint unsigned cycle_count;
  longint unsigned last_report [NBK_NUM_ERR_CLASSES];
  bit              reported    [NBK_NUM_ERR_CLASSES];

  always @(posedge clk) begin
    if (rst) begin
      cycle_count <= 0;
      reported    <= '{default: 0};
    end else if (reset_seen) begin
      cycle_count <= cycle_count + 1;
      if (m_pkt_valid && is_error) begin
        automatic logic [3:0] error_class = m_pkt_data[NBK_ERR_CLASS_HI:NBK_ERR_CLASS_LO];
        if (error_class != NBK_ERR_FAILOVER && reported[error_class]) begin
          assert (cycle_count - last_report[error_class] >= 64'(NBK_ERR_HOLDOFF_CYCLES))
          else
            $error(
                "nbk_packet_builder: class %0d reported again after %0d cycles",
                error_class,
                cycle_count - last_report[error_class]
            );
        end
        reported[error_class]    <= 1'b1;
        last_report[error_class] <= cycle_count;
      end
    end
  end

endmodule

bind nbk_packet_builder nbk_packet_builder_checker u_builder_checker (
    .clk            (clk),
    .rst            (rst),
    .s_reply_valid  (s_reply_valid),
    .reply_valid_reg(reply_valid_reg),
    .m_pkt_valid    (m_pkt_valid),
    .m_pkt_ready    (m_pkt_ready),
    .m_pkt_data     (m_pkt_data),
    .m_pkt_kind     (m_pkt_kind)
);
