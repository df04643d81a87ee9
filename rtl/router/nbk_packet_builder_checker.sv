// Assertions for nbk_packet_builder
module nbk_packet_builder_checker (
    input logic         clk,
    input logic         rst,
    input logic         s_reply_valid,
    input logic         reply_valid_reg,
    input logic         m_pkt_valid,
    input logic         m_pkt_ready,
    input logic [ 63:0] m_pkt_data,
    input logic [  1:0] m_pkt_kind,
    input logic         s_evt_valid,
    input logic         s_evt_ready,
    input logic [  1:0] s_evt_kind,
    input logic [ 43:0] s_evt_body,
    input logic         s_evt_fine,
    input logic [  1:0] s_evt_q,
    input logic         event_valid_reg,
    input logic         event_pair_reg,
    input logic         stage_valid_reg,
    input logic         sent_event,
    input logic         mode_delta,
    input logic         reference_cut,
    input logic [ 15:0] err_valid,
    input logic [ 95:0] err_source,
    input logic [111:0] err_count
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

  // Report limit, modelled from the error inputs and the packets that leave
  localparam int HOLDOFF_PACKETS = 32;
  localparam int EVENT_W = NBK_ERR_EVENT_W;

  logic [15:0] count_model[NBK_NUM_ERR_CLASSES];
  logic [5:0] source_model[NBK_NUM_ERR_CLASSES];
  int cycles_since[NBK_NUM_ERR_CLASSES];
  int events_since[NBK_NUM_ERR_CLASSES];

  // Classes the rule lets report this cycle
  logic [15:0] allowed;
  logic [15:0] allowed_below;

  // Packet that leaves
  wire event_waiting = event_valid_reg || stage_valid_reg || s_evt_valid;
  wire report_out = m_pkt_valid && is_error;
  wire event_out = m_pkt_valid && !is_reply && !is_error;
  wire [3:0] out_class = m_pkt_data[NBK_ERR_CLASS_HI:NBK_ERR_CLASS_LO];
  wire [5:0] out_source = m_pkt_data[NBK_ERR_SOURCE_HI:NBK_ERR_SOURCE_LO];
  wire [15:0] out_count = m_pkt_data[NBK_ERR_COUNT_HI:NBK_ERR_COUNT_LO];
  wire out_failover = out_class == NBK_ERR_FAILOVER;

  always_comb begin
    for (int index = 0; index < NBK_NUM_ERR_CLASSES; index++) begin
      allowed[index] = count_model[index] != '0 && (index == int'(NBK_ERR_FAILOVER) ||
          (cycles_since[index] >= NBK_ERR_HOLDOFF_CYCLES &&
           (events_since[index] >= HOLDOFF_PACKETS || !event_waiting)));
      allowed_below[index] = allowed[index] && index < int'(out_class);
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      count_model  <= '{default: '0};
      source_model <= '{default: '0};
      cycles_since <= '{default: NBK_ERR_HOLDOFF_CYCLES};
      events_since <= '{default: HOLDOFF_PACKETS};
    end else begin
      for (int index = 0; index < NBK_NUM_ERR_CLASSES; index++) begin
        automatic logic reported = report_out && out_class == 4'(index);
        automatic int   events = err_valid[index] ? int'(err_count[index*EVENT_W+:EVENT_W]) : 0;
        automatic int   total = (reported ? 0 : int'(count_model[index])) + events;
        count_model[index] <= total > 16'hFFFF ? 16'hFFFF : 16'(total);
        if (events != 0 && (reported || count_model[index] == '0)) begin
          source_model[index] <= err_source[index*6+:6];
        end
        if (reported) begin
          cycles_since[index] <= 1;
          events_since[index] <= 0;
        end else begin
          if (cycles_since[index] < NBK_ERR_HOLDOFF_CYCLES)
            cycles_since[index] <= cycles_since[index] + 1;
          if (event_out && events_since[index] < HOLDOFF_PACKETS)
            events_since[index] <= events_since[index] + 1;
        end
      end
    end
  end

  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      report_out |-> count_model[out_class] == out_count && source_model[out_class] == out_source)
  else
    $error(
        "nbk_packet_builder: class %0d reported count %h source %0d, expected %h and %0d",
        out_class,
        out_count,
        out_source,
        count_model[out_class],
        source_model[out_class]
    );

  // Hold-off in cycles, FAILOVER excepted
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      report_out && !out_failover |-> cycles_since[out_class] >= NBK_ERR_HOLDOFF_CYCLES)
  else
    $error(
        "nbk_packet_builder: class %0d reported again after %0d cycles",
        out_class,
        cycles_since[out_class]
    );

  // Share of the event stream, FAILOVER excepted
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      report_out && !out_failover |-> events_since[out_class] >= HOLDOFF_PACKETS || !event_waiting)
  else
    $error(
        "nbk_packet_builder: class %0d reported after %0d event packets with an event waiting",
        out_class,
        events_since[out_class]
    );

  // Lowest class first
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      report_out |-> allowed_below == '0)
  else
    $error(
        "nbk_packet_builder: class %0d reported while classes %b may report",
        out_class,
        allowed_below
    );

  // An allowed report is not held back
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      m_pkt_ready && !reply_valid_reg && !s_reply_valid && allowed != '0 |-> report_out)
  else $error("nbk_packet_builder: reports %b may leave and none does", allowed);

  // Delta-coded stamps, checked against a model of the records that the
  // builder has taken and not yet sent, oldest first. A record's reference,
  // delta and sample index are worked out here in whole numbers.
  localparam int HELD_MAX = 3;
  localparam int DELTA_MAX = 127;

  typedef struct packed {
    logic [1:0]  kind;
    logic [43:0] body;
    logic        fine;
    logic        through_stage;
    logic        referenced;
    logic [6:0]  delta;
    logic        delta_fits;
    logic        sample_good;
  } record_t;

  record_t held[HELD_MAX];
  int held_count;
  logic reference_valid;
  int reference_time;
  logic [5:0] reference_channel;
  int reference_sample;
  logic reference_fine;
  int pairs_since;

  // Record taken in this cycle
  record_t taken;
  int taken_time;
  int taken_sample;
  int taken_delta;
  wire take = s_evt_valid && s_evt_ready;
  wire taken_hit = s_evt_kind == NBK_KIND_HIT || s_evt_kind == NBK_KIND_TAG;
  wire [2:0] taken_sub = s_evt_body[NBK_PKT_SUB_HI-8:NBK_PKT_SUB_LO-8];
  wire         taken_cut = s_evt_kind == NBK_KIND_CTRL && (taken_sub == NBK_SUB_DROP_RUN ||
      taken_sub == NBK_SUB_TIME_MARKER || taken_sub == NBK_SUB_SYNC_MARKER);

  always_comb begin
    taken_time = s_evt_fine ? int'(s_evt_body[37:14]) * 4 + int'(s_evt_q) : int'(s_evt_body[37:14]);
    taken_sample = (s_evt_fine && s_evt_kind == NBK_KIND_TAG) ? 0 : int'(s_evt_body[5:4]);
    taken_delta = taken_time - reference_time;
    taken.kind = s_evt_kind;
    taken.body = s_evt_body;
    taken.fine = s_evt_fine;
    taken.through_stage = mode_delta;
    taken.referenced = taken_hit && reference_valid && !reference_cut;
    taken.delta = 7'(taken_delta);
    taken.delta_fits = s_evt_fine == reference_fine && taken_delta >= 0 && taken_delta <= DELTA_MAX;
    if (s_evt_body[43:38] == reference_channel && taken_time == reference_time)
      taken.sample_good = taken_sample == reference_sample + 1;
    else taken.sample_good = taken_sample == 0;
  end

  // Packet that leaves the event lane, and what the model expects of it
  wire     pair_out = sent_event && event_pair_reg;
  wire     single_out = sent_event && !event_pair_reg;
  record_t first;
  record_t second;
  logic    pair_records_good;
  logic    pair_fields_good;
  logic    single_good;
  logic    format_made;

  always_comb begin
    first = held[0];
    second = held[1];
    pair_records_good = held_count >= 2 && first.kind == NBK_KIND_HIT &&
        second.kind == NBK_KIND_HIT && first.through_stage && second.through_stage &&
        first.referenced && second.referenced && first.delta_fits && second.delta_fits &&
        first.sample_good && second.sample_good && first.fine == second.fine;
    pair_fields_good = m_pkt_kind == NBK_KIND_HIT &&
        m_pkt_data[NBK_PAIR_CHANNEL_A_HI:NBK_PAIR_CHANNEL_A_LO] == first.body[43:38] &&
        m_pkt_data[NBK_PAIR_CODE_A_HI:NBK_PAIR_CODE_A_LO] == first.body[13:6] &&
        m_pkt_data[NBK_PAIR_DELTA_A_HI:NBK_PAIR_DELTA_A_LO] == first.delta &&
        m_pkt_data[NBK_PAIR_CHANNEL_B_HI:NBK_PAIR_CHANNEL_B_LO] == second.body[43:38] &&
        m_pkt_data[NBK_PAIR_CODE_B_HI:NBK_PAIR_CODE_B_LO] == second.body[13:6] &&
        m_pkt_data[NBK_PAIR_DELTA_B_HI:NBK_PAIR_DELTA_B_LO] == second.delta &&
        m_pkt_data[NBK_HIT_FORMAT_HI:NBK_HIT_FORMAT_LO] ==
        (first.fine ? NBK_FORMAT_PAIR_QUARTERS : NBK_FORMAT_PAIR_TICKS);

    // A single keeps its record's channel, stamp and code, or its whole body
    // if it is not a hit
    if (first.kind == NBK_KIND_CTRL) single_good = m_pkt_data[51:8] == first.body;
    else single_good = m_pkt_data[51:14] == first.body[43:6];
    single_good = single_good && held_count >= 1 && m_pkt_kind == first.kind;

    // Format 3 may only come from an untagged record that brought it
    format_made = m_pkt_valid && m_pkt_kind == NBK_KIND_HIT &&
        m_pkt_data[NBK_HIT_FORMAT_HI:NBK_HIT_FORMAT_LO] == 2'd3 &&
        !(single_out && !first.fine && first.body[1:0] == 2'd3);
  end

  always @(posedge clk) begin
    if (rst) begin
      held_count      <= 0;
      reference_valid <= 1'b0;
      pairs_since     <= 0;
    end else begin
      automatic record_t next_held                                  [HELD_MAX] = held;
      automatic int      next_count = held_count;
      automatic int      popped = pair_out ? 2 : single_out ? 1 : 0;
      for (int index = 0; index < HELD_MAX; index++) begin
        next_held[index] = index + popped < HELD_MAX ? held[index+popped] : '0;
      end
      next_count = held_count > popped ? held_count - popped : 0;
      if (take && next_count < HELD_MAX) begin
        next_held[next_count] = taken;
        next_count++;
      end
      // A cut reaches every record taken, except those already in a pair
      if (reference_cut) begin
        for (int index = 0; index < HELD_MAX; index++) begin
          if (!(event_valid_reg && event_pair_reg && !sent_event && index < 2))
            next_held[index].referenced = 1'b0;
        end
      end
      held       <= next_held;
      held_count <= take ? held_count - popped + 1 : held_count - popped;

      if (take && taken_hit) begin
        reference_valid   <= 1'b1;
        reference_time    <= taken_time;
        reference_channel <= s_evt_body[43:38];
        reference_sample  <= taken_sample;
        reference_fine    <= s_evt_fine;
      end else if ((take && taken_cut) || reference_cut) begin
        reference_valid <= 1'b0;
      end

      if (pair_out) pairs_since <= pairs_since + 1;
      else if (single_out && first.kind != NBK_KIND_CTRL) pairs_since <= 0;
    end
  end

  // No more records in the builder than the stage and a pair
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      held_count >= 0 && held_count <= HELD_MAX)
  else $error("nbk_packet_builder: %0d records held", held_count);

  assert property (@(posedge clk) disable iff (rst || !reset_seen) pair_out |-> pair_records_good)
  else $error("nbk_packet_builder: pair of records %p and %p, which may not pair", first, second);

  assert property (@(posedge clk) disable iff (rst || !reset_seen) pair_out |-> pair_fields_good)
  else $error("nbk_packet_builder: pair packet %h, records %p and %p", m_pkt_data, first, second);

  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      pair_out |-> pairs_since < NBK_PAIR_LIMIT)
  else $error("nbk_packet_builder: more than %0d pairs between single hits", NBK_PAIR_LIMIT);

  assert property (@(posedge clk) disable iff (rst || !reset_seen) single_out |-> single_good)
  else $error("nbk_packet_builder: packet %h kind %0d, record %p", m_pkt_data, m_pkt_kind, first);

  assert property (@(posedge clk) disable iff (rst || !reset_seen) !format_made)
  else $error("nbk_packet_builder: format 3 in %h", m_pkt_data);

  // The stage is used only with delta coding on
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      !mode_delta && !stage_valid_reg |=> !stage_valid_reg)
  else $error("nbk_packet_builder: stage filled with delta coding off");

endmodule

bind nbk_packet_builder nbk_packet_builder_checker u_builder_checker (
    .clk            (clk),
    .rst            (rst),
    .s_reply_valid  (s_reply_valid),
    .reply_valid_reg(reply_valid_reg),
    .m_pkt_valid    (m_pkt_valid),
    .m_pkt_ready    (m_pkt_ready),
    .m_pkt_data     (m_pkt_data),
    .m_pkt_kind     (m_pkt_kind),
    .s_evt_valid    (s_evt_valid),
    .s_evt_ready    (s_evt_ready),
    .s_evt_kind     (s_evt_kind),
    .s_evt_body     (s_evt_body),
    .s_evt_fine     (s_evt_fine),
    .s_evt_q        (s_evt_q),
    .event_valid_reg(event_valid_reg),
    .event_pair_reg (event_pair_reg),
    .stage_valid_reg(stage_valid_reg),
    .sent_event     (sent_event),
    .mode_delta     (mode_delta),
    .reference_cut  (reference_cut),
    .err_valid      (err_valid),
    .err_source     (err_source),
    .err_count      (err_count)
);
