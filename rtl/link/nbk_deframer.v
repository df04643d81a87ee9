// Packet deframer
//
// A start-of-packet code opens a packet of eight data characters, most
// significant byte first. The packet CRC over {kind, packet[63:8]} is checked
// in the cycle after the last character. A start-of-packet, an idle, a code
// error, an unknown K-character or the loss of the enable cuts an open packet.
// A data character outside a packet means a start-of-packet was lost on the
// line, and the first one after a K-character or a complete packet is
// reported as such.
module nbk_deframer (
    input  wire        clk,
    input  wire        rst,
    input  wire        enable,
    input  wire        s_char_valid,
    input  wire        s_char_k,
    input  wire [ 7:0] s_char_data,
    input  wire        s_char_code_error,
    output wire        m_sop_valid,
    output wire [ 1:0] m_sop_kind,
    output wire        m_pkt_valid,
    output wire [63:0] m_pkt_data,
    output wire [ 1:0] m_pkt_kind,
    output wire        m_pkt_crc_ok,
    output wire        m_pkt_abort,
    output wire        m_sop_lost
);

  `include "nbk_defs.vh"

  localparam integer CRC_DATA_W = NBK_KIND_W + NBK_PACKET_W - 8;
  localparam [2:0] LAST_DATA_CHAR = 3'd7;

  reg                     open_reg;
  reg  [             2:0] count_reg;
  reg  [  NBK_KIND_W-1:0] kind_reg;
  reg  [NBK_PACKET_W-1:0] data_reg;
  reg                     complete_reg;
  reg                     sop_valid_reg;
  reg                     pkt_valid_reg;
  reg                     crc_ok_reg;
  reg                     abort_reg;
  reg                     armed_reg;
  reg                     sop_lost_reg;

  wire [             7:0] packet_crc;

  wire                    take = enable && s_char_valid;
  wire                    is_sop_ctrl = s_char_k && (s_char_data == NBK_K_SOP_CTRL);
  wire                    is_sop_hit = s_char_k && (s_char_data == NBK_K_SOP_HIT);
  wire                    is_sop_tag = s_char_k && (s_char_data == NBK_K_SOP_TAG);
  wire                    is_sop = is_sop_ctrl || is_sop_hit || is_sop_tag;
  wire                    is_data = !s_char_k && !s_char_code_error;

  // Anything but a data character reaching this stage ends an open packet
  wire                    cut = open_reg && (!enable || (s_char_valid && !is_data));

  // Lost start-of-packet, counted once until the line shows a boundary again
  wire                    stray = take && is_data && !open_reg && armed_reg;

  nbk_crc8 #(
      .DATA_W(CRC_DATA_W)
  ) u_packet_crc (
      .data({kind_reg, data_reg[NBK_PACKET_W-1:8]}),
      .crc (packet_crc)
  );

  always @(posedge clk) begin
    if (rst) begin
      open_reg      <= 1'b0;
      count_reg     <= 3'd0;
      kind_reg      <= NBK_KIND_CTRL;
      data_reg      <= {NBK_PACKET_W{1'b0}};
      complete_reg  <= 1'b0;
      sop_valid_reg <= 1'b0;
      pkt_valid_reg <= 1'b0;
      crc_ok_reg    <= 1'b0;
      abort_reg     <= 1'b0;
      armed_reg     <= 1'b0;
      sop_lost_reg  <= 1'b0;
    end else begin
      sop_valid_reg <= 1'b0;
      complete_reg  <= 1'b0;
      abort_reg     <= cut;
      sop_lost_reg  <= stray;

      if (!enable || stray || cut) begin
        armed_reg <= 1'b0;
      end
      if (take && s_char_k) begin
        armed_reg <= 1'b1;
      end

      if (cut) begin
        open_reg <= 1'b0;
      end

      if (take && is_sop) begin
        open_reg      <= 1'b1;
        count_reg     <= 3'd0;
        sop_valid_reg <= 1'b1;
        if (is_sop_hit) begin
          kind_reg <= NBK_KIND_HIT;
        end else if (is_sop_tag) begin
          kind_reg <= NBK_KIND_TAG;
        end else begin
          kind_reg <= NBK_KIND_CTRL;
        end
      end else if (take && is_data && open_reg) begin
        data_reg  <= {data_reg[NBK_PACKET_W-9:0], s_char_data};
        count_reg <= count_reg + 3'd1;
        if (count_reg == LAST_DATA_CHAR) begin
          open_reg     <= 1'b0;
          complete_reg <= 1'b1;
          armed_reg    <= 1'b1;
        end
      end

      // CRC check one cycle after the last character
      pkt_valid_reg <= complete_reg;
      if (complete_reg) begin
        crc_ok_reg <= (packet_crc == data_reg[NBK_PKT_CRC_HI:NBK_PKT_CRC_LO]);
      end
    end
  end

  assign m_sop_valid  = sop_valid_reg;
  assign m_sop_kind   = kind_reg;
  assign m_pkt_valid  = pkt_valid_reg;
  assign m_pkt_data   = data_reg;
  assign m_pkt_kind   = kind_reg;
  assign m_pkt_crc_ok = crc_ok_reg;
  assign m_pkt_abort  = abort_reg;
  assign m_sop_lost   = sop_lost_reg;

endmodule
