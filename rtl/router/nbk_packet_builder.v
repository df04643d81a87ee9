// Packet builder: replies, error reports and matcher events to packets
//
// Replies and events wait in lanes as finished packets with hop count 0, our
// chip ID and the CRC, and the router gets replies first, then an error
// report built in the cycle it leaves, then the event lane. With delta coding
// on, every event first passes a one-record stage that registers its time
// difference to the hit record taken before it. While the router leaves a
// single untagged hit waiting in the event lane, the lane and the stage are
// rewritten into one pair packet whenever the pair conditions hold.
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

    input wire [ 15:0] err_valid,
    input wire [ 95:0] err_source,
    input wire [111:0] err_count,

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
  localparam integer STAMP_W = NBK_HIT_STAMP_HI - NBK_HIT_STAMP_LO + 1;
  localparam integer TIME_HIGH_W = NBK_PAIR_TIME_W - NBK_DELTA_W;
  localparam [NBK_SAMPLE_W-1:0] SAMPLE_ZERO = {NBK_SAMPLE_W{1'b0}};
  localparam [NBK_SAMPLE_W-1:0] SAMPLE_ONE = {{(NBK_SAMPLE_W - 1) {1'b0}}, 1'b1};
  localparam [NBK_SAMPLE_W-1:0] SAMPLE_LAST = {NBK_SAMPLE_W{1'b1}};
  localparam integer PAIR_COUNT_W = 4;
  localparam [PAIR_COUNT_W-1:0] PAIR_COUNT_ONE = {{(PAIR_COUNT_W - 1) {1'b0}}, 1'b1};
  localparam [PAIR_COUNT_W-1:0] PAIR_COUNT_LIMIT = NBK_PAIR_LIMIT[PAIR_COUNT_W-1:0];

  // Lanes
  reg reply_valid_reg;
  reg [NBK_PACKET_W-1:0] reply_data_reg;
  reg reply_port_valid_reg;
  reg [NBK_PORT_W-1:0] reply_port_reg;
  reg reply_mark_reg;
  reg event_valid_reg;
  reg [NBK_PACKET_W-1:0] event_data_reg;
  reg [NBK_KIND_W-1:0] event_kind_reg;

  // Pair state of the event lane: whether it holds a pair, and whether its
  // single packet may become entry A of one, with that record's delta
  reg event_pair_reg;
  reg event_pairable_reg;
  reg [NBK_DELTA_W-1:0] event_delta_reg;
  reg event_fine_reg;

  // Stage
  reg stage_valid_reg;
  reg [NBK_PACKET_W-1:0] stage_data_reg;
  reg [NBK_KIND_W-1:0] stage_kind_reg;
  reg stage_pairable_reg;
  reg [NBK_DELTA_W-1:0] stage_delta_reg;
  reg stage_fine_reg;

  // Last hit record taken
  reg reference_valid_reg;
  reg [NBK_PAIR_TIME_W-1:0] reference_time_reg;
  reg [NBK_CHANNEL_W-1:0] reference_channel_reg;
  reg [NBK_SAMPLE_W-1:0] reference_sample_reg;
  reg reference_fine_reg;

  // Pairs sent since the last single hit packet
  reg [PAIR_COUNT_W-1:0] pair_count_reg;

  wire report_valid;
  wire [NBK_ERR_CLASS_W-1:0] report_class;
  wire [NBK_ERR_SOURCE_W-1:0] report_source;
  wire [NBK_ERR_COUNT_W-1:0] report_count;
  wire [7:0] reply_crc;
  wire [7:0] error_crc;
  wire [7:0] event_crc;
  wire [7:0] pair_crc;

  // Offer order. A reply at the input holds back everything else, so no
  // packet can pass it.
  wire offer_reply = reply_valid_reg;
  wire report_ready = m_pkt_ready && !reply_valid_reg && !s_reply_valid;
  wire offer_error = !reply_valid_reg && !s_reply_valid && report_valid;
  wire offer_event = !reply_valid_reg && !s_reply_valid && !report_valid && event_valid_reg;
  wire sent_reply = m_pkt_ready && offer_reply;
  wire sent_error = m_pkt_ready && offer_error;
  wire sent_event = m_pkt_ready && offer_event;

  // An event offered at the input or held in the stage counts as waiting, so
  // that a report cannot slip into the cycle in which the event lane refills
  wire event_waiting = event_valid_reg || stage_valid_reg || s_evt_valid;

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
  wire [NBK_PACKET_W-1:0] event_packet = {event_header, event_crc};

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

  // Event at the input
  wire [NBK_PKT_SUB_HI-NBK_PKT_SUB_LO:0] evt_sub = event_packet[NBK_PKT_SUB_HI:NBK_PKT_SUB_LO];
  wire evt_hit = s_evt_kind == NBK_KIND_HIT || s_evt_kind == NBK_KIND_TAG;
  wire evt_cut = s_evt_kind == NBK_KIND_CTRL && (evt_sub == NBK_SUB_DROP_RUN ||
      evt_sub == NBK_SUB_TIME_MARKER || evt_sub == NBK_SUB_SYNC_MARKER);
  wire [STAMP_W-1:0] evt_stamp = event_packet[NBK_HIT_STAMP_HI:NBK_HIT_STAMP_LO];
  wire [NBK_CHANNEL_W-1:0] evt_channel = event_packet[NBK_HIT_CHANNEL_HI:NBK_HIT_CHANNEL_LO];
  wire [NBK_PAIR_TIME_W-1:0] evt_time =
      s_evt_fine ? {evt_stamp, s_evt_q} : {{NBK_FINE_W{1'b0}}, evt_stamp};

  // The index field of a tagged hit with fine time holds q, and such a hit
  // is always sample 0
  wire [NBK_SAMPLE_W-1:0] evt_sample = (s_evt_fine && s_evt_kind == NBK_KIND_TAG) ?
      SAMPLE_ZERO : event_packet[NBK_HIT_SAMPLE_HI:NBK_HIT_SAMPLE_LO];

  // Delta and sample index against the reference
  // The borrow bit keeps a time below the reference's, such as one that
  // wrapped past 26 bits, from reading as a small delta
  wire [NBK_PAIR_TIME_W:0] evt_difference = {1'b0, evt_time} - {1'b0, reference_time_reg};
  wire evt_delta_fits = (evt_difference[NBK_PAIR_TIME_W:NBK_DELTA_W] == {(TIME_HIGH_W + 1) {1'b0}}) &&
      (s_evt_fine == reference_fine_reg);
  wire evt_next_sample = (evt_channel == reference_channel_reg) && (evt_time == reference_time_reg);
  wire evt_sample_good = evt_next_sample ?
      (reference_sample_reg != SAMPLE_LAST && evt_sample == reference_sample_reg + SAMPLE_ONE) :
      (evt_sample == SAMPLE_ZERO);
  wire evt_pairable = s_evt_kind == NBK_KIND_HIT && reference_valid_reg && !reference_cut &&
      evt_delta_fits && evt_sample_good;

  // Taking events. With delta coding the stage takes the next event when it
  // is empty or its record moves into the empty lane in this cycle, and
  // without it an event goes straight into the lane once both are empty.
  // Ready comes from flops alone, so a pair formed in this cycle does not
  // free the stage for an event until the next one.
  wire stage_move = stage_valid_reg && !event_valid_reg;
  wire reply_load = s_reply_valid && !reply_valid_reg;
  wire evt_take = s_evt_valid && s_evt_ready;
  wire event_load = evt_take && !mode_delta;
  wire stage_load = evt_take && mode_delta;

  assign s_evt_ready = mode_delta ? !(stage_valid_reg && event_valid_reg) :
      !(stage_valid_reg || event_valid_reg);

  // Pair forming
  wire pair_form = event_valid_reg && event_pairable_reg && !sent_event && stage_valid_reg &&
      stage_pairable_reg && pair_count_reg != PAIR_COUNT_LIMIT && !reference_cut;

  reg [NBK_PACKET_W-1:BODY_LO] pair_header;

  always @* begin
    pair_header = {(NBK_PACKET_W - BODY_LO) {1'b0}};
    pair_header[NBK_PKT_HOP_HI:NBK_PKT_HOP_LO] = HOP_ZERO;
    pair_header[NBK_PKT_CHIP_HI:NBK_PKT_CHIP_LO] = chip_id;
    pair_header[NBK_PAIR_CHANNEL_A_HI:NBK_PAIR_CHANNEL_A_LO] =
        event_data_reg[NBK_HIT_CHANNEL_HI:NBK_HIT_CHANNEL_LO];
    pair_header[NBK_PAIR_CODE_A_HI:NBK_PAIR_CODE_A_LO] =
        event_data_reg[NBK_HIT_CODE_HI:NBK_HIT_CODE_LO];
    pair_header[NBK_PAIR_DELTA_A_HI:NBK_PAIR_DELTA_A_LO] = event_delta_reg;
    pair_header[NBK_PAIR_CHANNEL_B_HI:NBK_PAIR_CHANNEL_B_LO] =
        stage_data_reg[NBK_HIT_CHANNEL_HI:NBK_HIT_CHANNEL_LO];
    pair_header[NBK_PAIR_CODE_B_HI:NBK_PAIR_CODE_B_LO] =
        stage_data_reg[NBK_HIT_CODE_HI:NBK_HIT_CODE_LO];
    pair_header[NBK_PAIR_DELTA_B_HI:NBK_PAIR_DELTA_B_LO] = stage_delta_reg;
    pair_header[NBK_HIT_FORMAT_HI:NBK_HIT_FORMAT_LO] =
        event_fine_reg ? NBK_FORMAT_PAIR_QUARTERS : NBK_FORMAT_PAIR_TICKS;
  end

  nbk_crc8 #(
      .DATA_W(CRC_DATA_W)
  ) u_pair_crc (
      .data({NBK_KIND_HIT, pair_header}),
      .crc (pair_crc)
  );

  // Lane and stage control
  always @(posedge clk) begin
    if (rst) begin
      reply_valid_reg    <= 1'b0;
      event_valid_reg    <= 1'b0;
      event_pair_reg     <= 1'b0;
      event_pairable_reg <= 1'b0;
      stage_valid_reg    <= 1'b0;
      stage_pairable_reg <= 1'b0;
    end else begin
      reply_valid_reg <= reply_load || (reply_valid_reg && !sent_reply);
      event_valid_reg <= event_load || stage_move || (event_valid_reg && !sent_event);
      stage_valid_reg <= stage_load || (stage_valid_reg && !stage_move && !pair_form);

      // A reference cut reaches every record already taken
      if (pair_form) begin
        event_pair_reg     <= 1'b1;
        event_pairable_reg <= 1'b0;
      end else if (event_load || stage_move) begin
        event_pair_reg     <= 1'b0;
        event_pairable_reg <= stage_move && stage_pairable_reg && !reference_cut;
      end else if (reference_cut) begin
        event_pairable_reg <= 1'b0;
      end

      if (stage_load) begin
        stage_pairable_reg <= evt_pairable;
      end else if (reference_cut) begin
        stage_pairable_reg <= 1'b0;
      end
    end
  end

  // Lane and stage contents
  always @(posedge clk) begin
    if (reply_load) begin
      reply_data_reg       <= {reply_header, reply_crc};
      reply_port_valid_reg <= s_reply_port_valid;
      reply_port_reg       <= s_reply_port;
      reply_mark_reg       <= s_reply_hold_mark;
    end
    if (event_load) begin
      event_data_reg <= event_packet;
      event_kind_reg <= s_evt_kind;
    end else if (stage_move) begin
      event_data_reg  <= stage_data_reg;
      event_kind_reg  <= stage_kind_reg;
      event_delta_reg <= stage_delta_reg;
      event_fine_reg  <= stage_fine_reg;
    end else if (pair_form) begin
      event_data_reg <= {pair_header, pair_crc};
      event_kind_reg <= NBK_KIND_HIT;
    end
    if (stage_load) begin
      stage_data_reg  <= event_packet;
      stage_kind_reg  <= s_evt_kind;
      stage_delta_reg <= evt_difference[NBK_DELTA_W-1:0];
      stage_fine_reg  <= s_evt_fine;
    end
  end

  // Reference. A hit record taken in a cycle of a cut has no reference
  // itself but is the reference of the next one.
  always @(posedge clk) begin
    if (rst) begin
      reference_valid_reg <= 1'b0;
    end else if (evt_take && evt_hit) begin
      reference_valid_reg <= 1'b1;
    end else if ((evt_take && evt_cut) || reference_cut) begin
      reference_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (evt_take && evt_hit) begin
      reference_time_reg    <= evt_time;
      reference_channel_reg <= evt_channel;
      reference_sample_reg  <= evt_sample;
      reference_fine_reg    <= s_evt_fine;
    end
  end

  // Pair bound
  always @(posedge clk) begin
    if (rst) begin
      pair_count_reg <= {PAIR_COUNT_W{1'b0}};
    end else if (sent_event && event_pair_reg) begin
      pair_count_reg <= pair_count_reg + PAIR_COUNT_ONE;
    end else if (sent_event && (event_kind_reg == NBK_KIND_HIT || event_kind_reg == NBK_KIND_TAG)) begin
      pair_count_reg <= {PAIR_COUNT_W{1'b0}};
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

endmodule
