// Controller transmitter on one chip port
`timescale 1ns / 1ps

module nbk_gl_link_tx #(
    parameter integer LEAD_CHARS  = 12,
    parameter integer MAX_PACKETS = 32
) (
    input  wire        clk,
    input  wire [31:0] edge_count,
    input  wire [31:0] commit_edge,
    input  wire        far_xoff,
    output reg         line
);

  `include "nbk_gl_link.vh"

  localparam integer BIT_CYCLES = 4;

  // Packets to send, with the edge at which the chip first sees the
  // start-of-packet and the last character
  reg     [63:0] queue_bits [0:MAX_PACKETS-1];
  reg     [ 1:0] queue_kind [0:MAX_PACKETS-1];
  integer        sop_edge   [0:MAX_PACKETS-1];
  integer        last_edge  [0:MAX_PACKETS-1];
  integer        queued = 0;
  integer        sent = 0;
  integer        chars = 0;
  integer        xons = 0;

  task send_packet;
    input [1:0] kind;
    input [63:0] bits;
    begin
      if (queued >= MAX_PACKETS) begin
        $display("ERROR link model: transmit queue full");
        $finish;
      end
      queue_kind[queued] = kind;
      queue_bits[queued] = bits;
      queued             = queued + 1;
    end
  endtask

  // Sync group, with the edge at which the chip first sees its K-character.
  // It goes out between packets, with correction 0 and the flow-control bit
  // at XON.
  reg            sync_pending = 1'b0;
  reg     [31:0] sync_group;
  integer        sync_edge = -1;

  task send_sync;
    input [6:0] sequence_number;
    begin
      sync_group   = {K_SYNC, 16'd0, 1'b0, sequence_number};
      sync_pending = 1'b1;
      sync_edge    = -1;
    end
  endtask

  // Character choice
  // A XON is sent after 127 other characters, as the specification asks
  // of every transmitter, even though our receive state never changes. A
  // started field group finishes first.
  reg     [ 8:0] char;
  reg            disparity = 1'b0;
  reg     [10:0] coded;
  reg     [ 9:0] shift;
  integer        bit_index = 0;
  integer        since_flow = 0;
  integer        packet_bytes = -1;
  integer        group_bytes = -1;

  task next_char;
    input integer first_edge;
    begin
      if (group_bytes >= 0) begin
        since_flow = since_flow + 1;
        if (group_bytes < 3) begin
          char        = {1'b0, sync_group[8*(2-group_bytes)+:8]};
          group_bytes = group_bytes + 1;
        end else begin
          char        = {1'b0, group_crc(sync_group)};
          group_bytes = -1;
        end
      end else if (since_flow >= 127) begin
        char       = {1'b1, K_XON};
        since_flow = 0;
        xons       = xons + 1;
      end else begin
        since_flow = since_flow + 1;
        if (packet_bytes >= 0) begin
          char         = {1'b0, queue_bits[sent][8*(7-packet_bytes)+:8]};
          packet_bytes = packet_bytes + 1;
          if (packet_bytes == 8) begin
            last_edge[sent] = first_edge;
            packet_bytes    = -1;
            sent            = sent + 1;
          end
        end else if (chars >= LEAD_CHARS && sync_pending) begin
          char         = {1'b1, K_SYNC};
          sync_edge    = first_edge;
          sync_pending = 1'b0;
          group_bytes  = 0;
        end else if (chars >= LEAD_CHARS && sent < queued && !far_xoff) begin
          case (queue_kind[sent])
            2'd0:    char = {1'b1, K_SOP_CTRL};
            2'd1:    char = {1'b1, K_SOP_HIT};
            default: char = {1'b1, K_SOP_TAG};
          endcase
          sop_edge[sent] = first_edge;
          packet_bytes   = 0;
        end else begin
          char = {1'b1, K_IDLE};
        end
      end
      coded     = code_8b10b(char[8], char[7:0], disparity);
      disparity = coded[10];
      shift     = coded[9:0];
      chars     = chars + 1;
    end
  endtask

  // Bits change half a cycle after the clock on the chip's own bit grid
  initial line = 1'b0;

  always @(negedge clk) begin
    if (edge_count >= commit_edge && (edge_count - commit_edge) % BIT_CYCLES == 0) begin
      if (bit_index == 0) next_char(edge_count + 1);
      line      = shift[9-bit_index];
      bit_index = (bit_index + 1) % 10;
    end
  end

endmodule
