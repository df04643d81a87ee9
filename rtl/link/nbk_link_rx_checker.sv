// Assertions for nbk_link_rx, bound into every instance
module nbk_link_rx_checker (
    input logic       clk,
    input logic       rst,
    input logic       locked,
    input logic       m_sop_valid,
    input logic       m_pkt_valid,
    input logic       m_pkt_abort,
    input logic       m_kg_valid,
    input logic [2:0] m_kg_type,
    input logic       m_loop_valid,
    input logic       lock_lost_event
);

  // Nothing is checked before the first reset edge, because the state
  // before it is whatever power-up left
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  localparam logic [2:0] LAST_KGROUP_TYPE = 3'd4;

  bit packet_open;

  // Every packet end or abort closes a packet that an SOP opened
  always @(posedge clk) begin
    if (rst) begin
      packet_open <= 1'b0;
    end else if (reset_seen) begin
      assert (!(m_pkt_valid && m_pkt_abort))
      else $error("nbk_link_rx: packet completed and aborted together");
      assert (!(m_pkt_valid || m_pkt_abort) || packet_open)
      else $error("nbk_link_rx: packet end without a start-of-packet");
      assert (!m_sop_valid || !packet_open || m_pkt_abort)
      else $error("nbk_link_rx: start-of-packet over an open packet without an abort");
      if (m_sop_valid) begin
        packet_open <= 1'b1;
      end else if (m_pkt_valid || m_pkt_abort) begin
        packet_open <= 1'b0;
      end
    end
  end

  // Nothing is delivered without lock
  assert property (@(posedge clk) disable iff (rst || !reset_seen) m_sop_valid |-> $past(locked))
  else $error("nbk_link_rx: start-of-packet without lock");

  assert property (@(posedge clk) disable iff (rst || !reset_seen) m_kg_valid |-> $past(locked))
  else $error("nbk_link_rx: K-group without lock");

  assert property (@(posedge clk) disable iff (rst || !reset_seen) m_loop_valid |-> $past(locked))
  else $error("nbk_link_rx: loopback character without lock");

  assert property (@(posedge clk) disable iff (rst || !reset_seen) m_kg_valid |-> m_kg_type <= LAST_KGROUP_TYPE)
  else $error("nbk_link_rx: K-group type %0d", m_kg_type);

  assert property (@(posedge clk) disable iff (rst || !reset_seen) lock_lost_event |-> !locked)
  else $error("nbk_link_rx: lock loss reported while locked");

endmodule

bind nbk_link_rx nbk_link_rx_checker u_link_rx_checker (
    .clk            (clk),
    .rst            (rst),
    .locked         (locked),
    .m_sop_valid    (m_sop_valid),
    .m_pkt_valid    (m_pkt_valid),
    .m_pkt_abort    (m_pkt_abort),
    .m_kg_valid     (m_kg_valid),
    .m_kg_type      (m_kg_type),
    .m_loop_valid   (m_loop_valid),
    .lock_lost_event(lock_lost_event)
);
