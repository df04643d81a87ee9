// Transmit side of one port: a holding register and a line of one packet per 360 cycles
module nbk_router_tx_model (
    input  logic        clk,
    input  logic        rst,
    input  logic        port_rst,
    input  logic        valid,
    output logic        ready,
    input  logic [63:0] data,
    input  logic [ 1:0] kind
);

  import nbk_router_tb_pkg::*;
  `include "nbk_defs.vh"
  `include "nbk_tb.svh"

  // Knobs set by the test
  bit far_xoff = 0;  // far end's receive state as last heard
  bit random_xoff = 0;
  int xon_min = 400;
  int xon_max = 6000;
  int xoff_min = 40;
  int xoff_max = 2000;
  int kchar_max = 0;
  int credits = -1;  // handshakes still allowed, -1 for no limit
  bit withdraw_ok = 0;  // a soft link reset elsewhere may empty the queue on offer

  bit holding = 0;
  int line_left = 0;
  int unsigned taken = 0;
  int unsigned cycle = 0;
  logic [65:0] held_packet;
  int unsigned commit_cycle[$];  // line start of every packet, with the packet
  logic [65:0] commit_packet[$];
  logic last_valid = 0;
  logic last_ready = 0;
  logic [65:0] last_packet;

  assign ready = !holding && !rst && !port_rst && credits != 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst || port_rst) begin
      holding   <= 0;
      line_left <= 0;
    end else begin
      if (line_left > 0) line_left <= line_left - 1;
      if (holding && line_left <= 1 && !far_xoff) begin
        commit_cycle.push_back(cycle + 1);
        commit_packet.push_back(held_packet);
        holding <= 0;
        line_left <= NBK_CLOCKS_PER_PACKET + 5 * NBK_CLOCKS_PER_CHAR * $urandom_range(kchar_max, 0);
      end
      if (valid && ready) begin
        holding     <= 1;
        held_packet <= {kind, data};
        taken++;
        if (credits > 0) credits <= credits - 1;
      end
    end

    // A packet offered must stay until taken. A loss marker may still take
    // more losses while it waits, so only its count and CRC may grow.
    if (last_valid && !last_ready && !rst && !port_rst && !withdraw_ok) begin
      if (valid && is_marker(last_packet[65:64], last_packet[63:0]) && is_marker(kind, data)) begin
        `NBK_CHECK(data[63:39] === last_packet[63:39] && data[22:8] === last_packet[22:8] &&
                   marker_count(data) >= marker_count(last_packet[63:0]),
                   "offered loss marker changed other than by its count");
      end else begin
        `NBK_CHECK((valid && ({kind, data} === last_packet)),
                   "m_tx packet withdrawn or changed before it was taken");
      end
    end
    last_valid  <= valid === 1'b1;
    last_ready  <= ready;
    last_packet <= {kind, data};
  end

  initial begin
    forever begin
      if (random_xoff) begin
        far_xoff = 0;
        repeat ($urandom_range(xon_max, xon_min)) @(posedge clk);
        if (random_xoff) far_xoff = 1;
        repeat ($urandom_range(xoff_max, xoff_min)) @(posedge clk);
        far_xoff = 0;
      end else begin
        @(posedge clk);
      end
    end
  end

endmodule
