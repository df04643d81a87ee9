// Packet builder: replies, error reports and matcher events to packets
//
// Replies and events wait in lane registers as finished packets with hop
// count 0, our chip ID and the CRC, while an error report is built from the
// limiter's counters in the cycle it leaves. A packet is offered only while
// the router's ready is high, replies first, then a report, then an event.
// Nothing else is offered while a reply waits at the input, so no packet can
// pass it. A hit stamped with fine time gets its fine time in the field that
// its layout frees.
module nbk_packet_builder (
    input wire       clk,
    input wire       rst,
    input wire [6:0] chip_id,
    input wire       mode_delta,
    input wire       reference_cut,

    input  wire        s_evt_valid,
    output wire        s_evt_ready,
    input  wire [ 1:0] s_evt_kind,
    input  wire [43:0] s_evt_body,
    input  wire        s_evt_fine,
    input  wire [ 1:0] s_evt_q,

    input  wire        s_reply_valid,
    output wire        s_reply_ready,
    input  wire [40:0] s_reply_payload,
    input  wire        s_reply_port_valid,
    input  wire [ 1:0] s_reply_port,
    input  wire        s_reply_hold_mark,

    input wire [15:0] err_valid,
    input wire [95:0] err_source,
    input wire [47:0] err_count,

    output wire        m_pkt_valid,
    input  wire        m_pkt_ready,
    output reg  [63:0] m_pkt_data,
    output reg  [ 1:0] m_pkt_kind,
    output wire        m_pkt_port_valid,
    output wire [ 1:0] m_pkt_port,
    output wire        m_pkt_hold_mark
);

  `include "nbk_defs.vh"

  localparam integer CRC_DATA_W = NBK_KIND_W + NBK_PACKET_W - 8;
  localparam integer HEADER_W = NBK_PACKET_W - 8;
  localparam integer REPORT_PAD_W = NBK_ERR_COUNT_LO - NBK_PKT_CRC_HI - 1;
  localparam [NBK_HOP_W-1:0] HOP_ZERO = {NBK_HOP_W{1'b0}};
  localparam integer BODY_LO = NBK_PKT_CRC_HI + 1;
  localparam integer BODY_HI = BODY_LO + NBK_BODY_W - 1;

  // Lanes
  reg reply_valid_reg;
  reg [NBK_PACKET_W-1:0] reply_data_reg;
  reg reply_port_valid_reg;
  reg [NBK_PORT_W-1:0] reply_port_reg;
  reg reply_mark_reg;
  reg event_valid_reg;
  reg [NBK_PACKET_W-1:0] event_data_reg;
  reg [NBK_KIND_W-1:0] event_kind_reg;

  wire report_valid;
  wire [NBK_ERR_CLASS_W-1:0] report_class;
  wire [NBK_ERR_SOURCE_W-1:0] report_source;
  wire [NBK_ERR_COUNT_W-1:0] report_count;
  wire [7:0] reply_crc;
  wire [7:0] error_crc;
  wire [7:0] event_crc;

  // Offer order
  wire offer_reply = reply_valid_reg;
  wire report_ready = m_pkt_ready && !reply_valid_reg && !s_reply_valid;
  wire offer_error = !reply_valid_reg && !s_reply_valid && report_valid;
  wire offer_event = !reply_valid_reg && !s_reply_valid && !report_valid && event_valid_reg;
  wire sent_reply = m_pkt_ready && offer_reply;
  wire sent_error = m_pkt_ready && offer_error;
  wire sent_event = m_pkt_ready && offer_event;

  // An event offered at the input counts as waiting, so that a report cannot
  // slip into the cycle in which the event lane refills
  wire event_waiting = event_valid_reg || s_evt_valid;

  // Fine-time hit layouts: a tagged hit carries q in place of its sample
  // index, which is 0, and an untagged one in place of the tag
  reg [BODY_HI:BODY_LO] event_body;

  always @* begin
    event_body = s_evt_body;
    if (s_evt_fine && s_evt_kind == NBK_KIND_TAG) begin
      event_body[NBK_HIT_TAG_FINE_HI:NBK_HIT_TAG_FINE_LO] = s_evt_q;
    end else if (s_evt_fine && s_evt_kind == NBK_KIND_HIT) begin
      event_body[NBK_HIT_FINE_HI:NBK_HIT_FINE_LO]   = s_evt_q;
      event_body[NBK_HIT_FINE_LO-1:NBK_HIT_TRIG_LO] = {(NBK_HIT_FINE_LO - NBK_HIT_TRIG_LO) {1'b0}};
    end
  end

  // Headers
  wire [HEADER_W-1:0] reply_header = {HOP_ZERO, chip_id, NBK_SUB_REPLY, s_reply_payload};
  wire [HEADER_W-1:0] error_header = {
    HOP_ZERO,
    chip_id,
    NBK_SUB_ERROR,
    report_class,
    report_source,
    report_count,
    {REPORT_PAD_W{1'b0}}
  };
  wire [HEADER_W-1:0] event_header = {HOP_ZERO, chip_id, event_body};

  nbk_crc8 #(
      .DATA_W(CRC_DATA_W)
  ) u_reply_crc (
      .data({NBK_KIND_CTRL, reply_header}),
      .crc (reply_crc)
  );

  nbk_crc8 #(
      .DATA_W(CRC_DATA_W)
  ) u_error_crc (
      .data({NBK_KIND_CTRL, error_header}),
      .crc (error_crc)
  );

  nbk_crc8 #(
      .DATA_W(CRC_DATA_W)
  ) u_event_crc (
      .data({s_evt_kind, event_header}),
      .crc (event_crc)
  );

  // Error reports
  nbk_error_limiter u_limiter (
      .clk            (clk),
      .rst            (rst),
      .err_valid      (err_valid),
      .err_source     (err_source),
      .err_count      (err_count),
      .event_sent     (sent_event),
      .event_waiting  (event_waiting),
      .m_report_valid (report_valid),
      .m_report_ready (report_ready),
      .m_report_class (report_class),
      .m_report_source(report_source),
      .m_report_count (report_count)
  );

  wire reply_load = s_reply_valid && !reply_valid_reg;
  wire event_load = s_evt_valid && !event_valid_reg;

  always @(posedge clk) begin
    if (rst) begin
      reply_valid_reg <= 1'b0;
      event_valid_reg <= 1'b0;
    end else begin
      reply_valid_reg <= reply_load || (reply_valid_reg && !sent_reply);
      event_valid_reg <= event_load || (event_valid_reg && !sent_event);
    end
  end

  always @(posedge clk) begin
    if (reply_load) begin
      reply_data_reg       <= {reply_header, reply_crc};
      reply_port_valid_reg <= s_reply_port_valid;
      reply_port_reg       <= s_reply_port;
      reply_mark_reg       <= s_reply_hold_mark;
    end
    if (event_load) begin
      event_data_reg <= {event_header, event_crc};
      event_kind_reg <= s_evt_kind;
    end
  end

  // Output, valid only together with ready
  always @* begin
    if (offer_reply) begin
      m_pkt_data = reply_data_reg;
      m_pkt_kind = NBK_KIND_CTRL;
    end else if (offer_error) begin
      m_pkt_data = {error_header, error_crc};
      m_pkt_kind = NBK_KIND_CTRL;
    end else begin
      m_pkt_data = event_data_reg;
      m_pkt_kind = event_kind_reg;
    end
  end

  assign m_pkt_valid      = sent_reply || sent_error || sent_event;
  assign m_pkt_port_valid = offer_reply && reply_port_valid_reg;
  assign m_pkt_port       = reply_port_reg;
  assign m_pkt_hold_mark  = offer_reply && reply_mark_reg;

  assign s_reply_ready    = !reply_valid_reg;
  assign s_evt_ready      = !event_valid_reg;

endmodule
