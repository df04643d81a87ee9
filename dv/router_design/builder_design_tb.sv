// Packet builder tests against a cycle-by-cycle model, with the error
// collector in front of it for the event counts
module nbk_builder_design_tb;

  import nbk_tb_pkg::*;
  `include "nbk_tb.svh"
  `include "nbk_defs.vh"

  // Error counts, one field a class
  localparam int EVENT_W = NBK_ERR_EVENT_W;
  logic [NBK_NUM_ERR_CLASSES*EVENT_W-1:0] err_count = '0;

  typedef struct packed {
    logic [63:0] data;
    logic [1:0]  kind;
    logic        port_valid;
    logic [1:0]  port;
    logic        mark;
    longint      cycle;
  } output_t;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #5 clk = ~clk;

  logic [ 6:0] chip_id = 7'd42;
  logic        mode_delta = 1'b0;
  logic        reference_cut = 1'b0;
  logic        s_evt_valid = 1'b0;
  logic        s_evt_ready;
  logic [ 1:0] s_evt_kind = '0;
  logic [43:0] s_evt_body = '0;
  logic        s_evt_fine = 1'b0;
  logic [ 1:0] s_evt_q = '0;
  logic        s_reply_valid = 1'b0;
  logic        s_reply_ready;
  logic [40:0] s_reply_payload = '0;
  logic        s_reply_port_valid = 1'b0;
  logic [ 1:0] s_reply_port = '0;
  logic        s_reply_hold_mark = 1'b0;
  logic [15:0] err_valid = '0;
  logic [95:0] err_source = '0;
  logic        m_pkt_valid;
  logic        m_pkt_ready = 1'b0;
  logic [63:0] m_pkt_data;
  logic [ 1:0] m_pkt_kind;
  logic        m_pkt_port_valid;
  logic [ 1:0] m_pkt_port;
  logic        m_pkt_hold_mark;

  // Error events of one cycle at the collectors' inputs
  typedef struct packed {
    logic [NBK_NUM_CHANNELS-1:0] timeout;
    logic [NBK_NUM_CHANNELS-1:0] late_done;
    logic [NBK_NUM_CHANNELS-1:0] channel_drop;
    logic [NBK_NUM_CHANNELS-1:0] channel_run;
    logic                        buffer_drop;
    logic                        buffer_run;
    logic                        stale;
    logic                        trigger_late;
    logic                        trigger_busy;
    logic                        trigger_missed;
    logic [3:0]                  crc;
    logic [3:0]                  field;
    logic [3:0]                  code;
    logic [3:0]                  disparity;
    logic [3:0]                  hop_kill;
    logic [3:0]                  lock_lost;
    logic [3:0]                  fifo_overflow;
    logic [3:0]                  prbs;
    logic [3:0]                  packet_abort;
  } events_t;

  localparam int SMALL_CHANNELS = 8;

  typedef logic [NBK_NUM_ERR_CLASSES*EVENT_W-1:0] counts_t;

  events_t        events = '0;
  bit             use_collect = 0;
  logic    [15:0] collect_valid;
  logic    [95:0] collect_source;
  counts_t        collect_count;
  logic    [15:0] small_valid;
  logic    [95:0] small_source;
  counts_t        small_count;
  logic    [15:0] builder_err_valid;
  logic    [95:0] builder_err_source;
  counts_t        builder_err_count;

  // The full build feeds the builder, the 8-channel one is checked alone
  nbk_error_collect #(
      .NUM_CHANNELS(NBK_NUM_CHANNELS)
  ) u_collect (
      .clk                    (clk),
      .rst                    (rst),
      .ch_timeout_event       (events.timeout),
      .ch_late_done_event     (events.late_done),
      .ch_drop_event          (events.channel_drop),
      .ch_run_saturated_event (events.channel_run),
      .buf_drop_event         (events.buffer_drop),
      .buf_run_saturated_event(events.buffer_run),
      .stale_event            (events.stale),
      .trig_late_event        (events.trigger_late),
      .trig_busy_event        (events.trigger_busy),
      .trig_missed_event      (events.trigger_missed),
      .crc_error_event        (events.crc),
      .field_error_event      (events.field),
      .code_error_event       (events.code),
      .disp_error_event       (events.disparity),
      .hop_kill_event         (events.hop_kill),
      .lock_lost_event        (events.lock_lost),
      .fifo_overflow_event    (events.fifo_overflow),
      .prbs_error_event       (events.prbs),
      .abort_event            (events.packet_abort),
      .err_valid              (collect_valid),
      .err_source             (collect_source),
      .err_count              (collect_count)
  );

  nbk_error_collect #(
      .NUM_CHANNELS(SMALL_CHANNELS)
  ) u_collect_small (
      .clk                    (clk),
      .rst                    (rst),
      .ch_timeout_event       (events.timeout[SMALL_CHANNELS-1:0]),
      .ch_late_done_event     (events.late_done[SMALL_CHANNELS-1:0]),
      .ch_drop_event          (events.channel_drop[SMALL_CHANNELS-1:0]),
      .ch_run_saturated_event (events.channel_run[SMALL_CHANNELS-1:0]),
      .buf_drop_event         (events.buffer_drop),
      .buf_run_saturated_event(events.buffer_run),
      .stale_event            (events.stale),
      .trig_late_event        (events.trigger_late),
      .trig_busy_event        (events.trigger_busy),
      .trig_missed_event      (events.trigger_missed),
      .crc_error_event        (events.crc),
      .field_error_event      (events.field),
      .code_error_event       (events.code),
      .disp_error_event       (events.disparity),
      .hop_kill_event         (events.hop_kill),
      .lock_lost_event        (events.lock_lost),
      .fifo_overflow_event    (events.fifo_overflow),
      .prbs_error_event       (events.prbs),
      .abort_event            (events.packet_abort),
      .err_valid              (small_valid),
      .err_source             (small_source),
      .err_count              (small_count)
  );

  // Builder inputs
  assign builder_err_valid  = use_collect ? collect_valid : err_valid;
  assign builder_err_source = use_collect ? collect_source : err_source;
  assign builder_err_count  = use_collect ? collect_count : err_count;

  nbk_packet_builder dut (
      .clk               (clk),
      .rst               (rst),
      .chip_id           (chip_id),
      .mode_delta        (mode_delta),
      .reference_cut     (reference_cut),
      .s_evt_valid       (s_evt_valid),
      .s_evt_ready       (s_evt_ready),
      .s_evt_kind        (s_evt_kind),
      .s_evt_body        (s_evt_body),
      .s_evt_fine        (s_evt_fine),
      .s_evt_q           (s_evt_q),
      .s_reply_valid     (s_reply_valid),
      .s_reply_ready     (s_reply_ready),
      .s_reply_payload   (s_reply_payload),
      .s_reply_port_valid(s_reply_port_valid),
      .s_reply_port      (s_reply_port),
      .s_reply_hold_mark (s_reply_hold_mark),
      .err_valid         (builder_err_valid),
      .err_source        (builder_err_source),
      .err_count         (builder_err_count),
      .m_pkt_valid       (m_pkt_valid),
      .m_pkt_ready       (m_pkt_ready),
      .m_pkt_data        (m_pkt_data),
      .m_pkt_kind        (m_pkt_kind),
      .m_pkt_port_valid  (m_pkt_port_valid),
      .m_pkt_port        (m_pkt_port),
      .m_pkt_hold_mark   (m_pkt_hold_mark)
  );

  nbk_tb_watchdog #(.DEFAULT_CYCLES(200000)) u_watchdog (.clk(clk));

  function automatic logic [7:0] crc_bits(input logic [127:0] bits, input int count);
    logic [7:0] value = 8'h00;
    logic       feedback;
    for (int index = count - 1; index >= 0; index--) begin
      feedback = value[7] ^ bits[index];
      value    = {value[6:0], 1'b0};
      if (feedback) value = value ^ 8'h07;
    end
    return value;
  endfunction

  function automatic logic [63:0] make_packet(input logic [1:0] kind, input logic [43:0] body);
    logic [55:0] header = {5'd0, chip_id, body};
    return {header, crc_bits({70'd0, kind, header}, 58)};
  endfunction

  // Hit packet with fine time. Body bit b is packet bit b + 8, so q goes to
  // packet [13:12] of a tagged hit and to [11:10] of an untagged one, whose
  // [9:8] are 0.
  function automatic logic [43:0] event_body(input logic [1:0] kind, input logic fine,
                                             input logic [1:0] q, input logic [43:0] body);
    logic [43:0] result = body;
    if (fine && kind == NBK_KIND_TAG) result[5:4] = q;
    if (fine && kind == NBK_KIND_HIT) result[3:0] = {q, 2'b00};
    return result;
  endfunction

  function automatic logic [63:0] make_report(input logic [3:0] error_class,
                                              input logic [5:0] source, input logic [15:0] count);
    return make_packet(NBK_KIND_CTRL, {NBK_SUB_ERROR, error_class, source, count, 15'd0});
  endfunction

  // Output monitor; the builder offers only while ready is high
  output_t seen            [$];
  longint  cycle_count = 0;
  longint  last_cycle = 0;
  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (!rst && m_pkt_valid) begin
      if (!m_pkt_ready) `NBK_ERROR("valid without ready");
      seen.push_back(
          {m_pkt_data, m_pkt_kind, m_pkt_port_valid, m_pkt_port, m_pkt_hold_mark, cycle_count});
    end
  end

  // Reference model of the packet order and the report limit. It predicts,
  // cycle by cycle, which packet leaves while ready is high.
  localparam int HOLDOFF_PACKETS = 32;

  logic   [15:0] model_count          [16];
  logic   [ 5:0] model_source         [16];
  longint        model_last           [16];
  int            model_events         [16];
  bit            model_reported       [16];
  bit            model_reply_full = 0;
  logic   [63:0] model_reply;
  bit            model_event_full = 0;
  logic   [63:0] model_event;
  logic   [ 1:0] model_event_kind;

  // Delta coding in the model: the stage, the pair state of the event lane,
  // the last hit record taken and the pairs since the last single hit
  typedef struct {
    logic [63:0] packet;
    logic [1:0]  kind;
    bit          pairable;
    int          delta;
    bit          fine;
  } entry_t;

  bit           model_stage_full = 0;
  entry_t       model_stage;
  entry_t       model_lane;
  bit           model_lane_pair = 0;
  bit           model_reference = 0;
  int           model_reference_time;
  logic   [5:0] model_reference_channel;
  int           model_reference_sample;
  bit           model_reference_fine;
  int           model_pairs = 0;
  int           model_pairs_formed = 0;

  function automatic logic [63:0] make_pair(input logic [43:0] first, input int first_delta,
                                            input logic [43:0] second, input int second_delta,
                                            input logic fine);
    return make_packet(
        NBK_KIND_HIT,
        {
          first[43:38],
          first[13:6],
          7'(first_delta),
          second[43:38],
          second[13:6],
          7'(second_delta),
          fine ? NBK_FORMAT_PAIR_QUARTERS : NBK_FORMAT_PAIR_TICKS
        }
    );
  endfunction

  function automatic int record_time(input logic fine, input logic [1:0] q,
                                     input logic [43:0] body);
    return fine ? int'(body[37:14]) * 4 + int'(q) : int'(body[37:14]);
  endfunction

  function automatic bit cuts_reference(input logic [1:0] kind, input logic [43:0] body);
    return kind == NBK_KIND_CTRL && (body[43:41] == NBK_SUB_DROP_RUN ||
                                     body[43:41] == NBK_SUB_TIME_MARKER ||
                                     body[43:41] == NBK_SUB_SYNC_MARKER);
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      model_count      = '{default: '0};
      model_source     = '{default: '0};
      model_events     = '{default: 0};
      model_reported   = '{default: 0};
      model_reply_full = 0;
      model_event_full = 0;
      model_stage_full = 0;
      model_lane_pair  = 0;
      model_reference  = 0;
      model_pairs      = 0;
    end else begin
      automatic bit            waiting = model_event_full || model_stage_full || s_evt_valid;
      automatic bit            expect_ready;
      automatic bit            take;
      automatic bit            move;
      automatic bit            pair;
      automatic entry_t        taken;
      automatic int            report = -1;
      automatic bit            expect_valid = 0;
      automatic bit            reply_out = 0;
      automatic bit            report_out = 0;
      automatic bit            event_out = 0;
      automatic logic   [63:0] expect_data = '0;
      automatic logic   [ 1:0] expect_kind = '0;

      // Lowest class the rule lets report
      for (int index = 15; index >= 0; index--) begin
        if (model_count[index] != 0 && (index == int'(NBK_ERR_FAILOVER) || !model_reported[index] ||
            (cycle_count - model_last[index] >= 64'(NBK_ERR_HOLDOFF_CYCLES) &&
             (model_events[index] >= HOLDOFF_PACKETS || !waiting))))
          report = index;
      end

      // Expected packet
      if (m_pkt_ready) begin
        if (model_reply_full) begin
          reply_out    = 1;
          expect_valid = 1;
          expect_data  = model_reply;
          expect_kind  = NBK_KIND_CTRL;
        end else if (!s_reply_valid && report >= 0) begin
          report_out   = 1;
          expect_valid = 1;
          expect_data  = make_report(4'(report), model_source[report], model_count[report]);
          expect_kind  = NBK_KIND_CTRL;
        end else if (!s_reply_valid && model_event_full) begin
          event_out    = 1;
          expect_valid = 1;
          expect_data  = model_event;
          expect_kind  = model_event_kind;
        end
      end
      expect_ready = mode_delta ? !(model_stage_full && model_event_full) :
          !(model_stage_full || model_event_full);
      `NBK_CHECK_EQ(s_evt_ready, expect_ready, "event ready");
      `NBK_CHECK_EQ(s_reply_ready, !model_reply_full, "reply ready");
      `NBK_CHECK(
          m_pkt_valid == expect_valid && (!expect_valid || (m_pkt_data == expect_data &&
                 m_pkt_kind == expect_kind)),
          $sformatf(
          "cycle %0d: packet %0b %h kind %0d, model %0b %h kind %0d",
          cycle_count,
          m_pkt_valid,
          m_pkt_data,
          m_pkt_kind,
          expect_valid,
          expect_data,
          expect_kind
          ));

      // Model state
      for (int index = 0; index < 16; index++) begin
        automatic bit reported = report_out && index == report;
        automatic int total = reported ? 0 : int'(model_count[index]);
        if (reported) begin
          model_last[index]     = cycle_count;
          model_events[index]   = 0;
          model_reported[index] = 1;
        end else if (event_out && model_events[index] < HOLDOFF_PACKETS) begin
          model_events[index]++;
        end
        if (builder_err_valid[index] && builder_err_count[index*EVENT_W+:EVENT_W] != 0) begin
          if (total == 0) model_source[index] = builder_err_source[index*6+:6];
          total = total + int'(builder_err_count[index*EVENT_W+:EVENT_W]);
        end
        model_count[index] = total > 16'hFFFF ? 16'hFFFF : 16'(total);
      end
      if (reply_out) begin
        model_reply_full = 0;
      end else if (s_reply_valid && !model_reply_full) begin
        model_reply_full = 1;
        model_reply      = make_packet(NBK_KIND_CTRL, {NBK_SUB_REPLY, s_reply_payload});
      end

      // Record taken in this cycle, against its reference
      take = s_evt_valid && expect_ready;
      taken.packet =
          make_packet(s_evt_kind, event_body(s_evt_kind, s_evt_fine, s_evt_q, s_evt_body));
      taken.kind = s_evt_kind;
      taken.fine = s_evt_fine;
      taken.delta = record_time(s_evt_fine, s_evt_q, s_evt_body) - model_reference_time;
      taken.pairable = 0;
      if (mode_delta && s_evt_kind == NBK_KIND_HIT && model_reference && !reference_cut &&
          model_reference_fine == s_evt_fine && taken.delta >= 0 && taken.delta <= 127) begin
        if (s_evt_body[43:38] == model_reference_channel && taken.delta == 0)
          taken.pairable = int'(s_evt_body[5:4]) == model_reference_sample + 1;
        else taken.pairable = s_evt_body[5:4] == 2'd0;
      end

      // Pair, move and take
      move = model_stage_full && !model_event_full;
      pair = model_event_full && model_lane.pairable && !event_out && model_stage_full &&
          model_stage.pairable && model_pairs < 15 && !reference_cut;
      if (event_out) begin
        if (model_lane_pair) model_pairs++;
        else if (model_event_kind != NBK_KIND_CTRL) model_pairs = 0;
      end
      if (pair) begin
        model_event = make_pair(
          model_lane.packet[51:8],
          model_lane.delta,
          model_stage.packet[51:8],
          model_stage.delta,
          model_lane.fine
        );
        model_event_kind = NBK_KIND_HIT;
        model_lane.pairable = 0;
        model_lane_pair = 1;
        model_stage_full = 0;
        model_pairs_formed++;
      end else if (move) begin
        model_lane          = model_stage;
        model_lane.pairable = model_stage.pairable && !reference_cut;
        model_event         = model_stage.packet;
        model_event_kind    = model_stage.kind;
        model_lane_pair     = 0;
        model_event_full    = 1;
        model_stage_full    = 0;
      end else if (event_out) begin
        model_event_full = 0;
      end
      if (reference_cut) begin
        model_lane.pairable  = 0;
        model_stage.pairable = 0;
      end
      if (take && mode_delta) begin
        model_stage      = taken;
        model_stage_full = 1;
      end else if (take) begin
        model_event_full    = 1;
        model_event         = taken.packet;
        model_event_kind    = taken.kind;
        model_lane_pair     = 0;
        model_lane.pairable = 0;
      end

      // Reference
      if (take && (s_evt_kind == NBK_KIND_HIT || s_evt_kind == NBK_KIND_TAG)) begin
        model_reference = 1;
        model_reference_time = record_time(s_evt_fine, s_evt_q, s_evt_body);
        model_reference_channel = s_evt_body[43:38];
        model_reference_sample  = (s_evt_fine && s_evt_kind == NBK_KIND_TAG) ? 0 :
            int'(s_evt_body[5:4]);
        model_reference_fine = s_evt_fine;
      end else if ((take && cuts_reference(s_evt_kind, s_evt_body)) || reference_cut) begin
        model_reference = 0;
      end
    end
  end

  task automatic cycles(input int count);
    repeat (count) @(posedge clk);
    #1;
  endtask

  task automatic send_event(input logic [1:0] kind, input logic [43:0] body, input logic fine = 0,
                            input logic [1:0] q = 0);
    s_evt_valid = 1'b1;
    s_evt_kind  = kind;
    s_evt_body  = body;
    s_evt_fine  = fine;
    s_evt_q     = q;
    while (!s_evt_ready) cycles(1);
    cycles(1);
    s_evt_valid = 1'b0;
    s_evt_fine  = 1'b0;
  endtask

  task automatic send_reply(input logic [40:0] payload, input logic port_valid,
                            input logic [1:0] port, input logic mark);
    s_reply_valid      = 1'b1;
    s_reply_payload    = payload;
    s_reply_port_valid = port_valid;
    s_reply_port       = port;
    s_reply_hold_mark  = mark;
    while (!s_reply_ready) cycles(1);
    cycles(1);
    s_reply_valid = 1'b0;
  endtask

  task automatic raise_error(input logic [3:0] error_class, input logic [5:0] source,
                             input int count);
    err_valid[error_class]                  = 1'b1;
    err_source[error_class*6+:6]            = source;
    err_count[error_class*EVENT_W+:EVENT_W] = EVENT_W'(count);
    cycles(1);
    err_valid[error_class] = 1'b0;
  endtask

  task automatic expect_packet(input logic [63:0] data, input logic [1:0] kind, input string what,
                               input logic port_valid = 0, input logic [1:0] port = 0,
                               input logic mark = 0);
    int waited = 0;
    while (seen.size() == 0 && waited < 50) begin
      cycles(1);
      waited++;
    end
    if (seen.size() == 0) begin
      `NBK_ERROR($sformatf("%s: no packet", what));
    end else begin
      output_t packet = seen.pop_front();
      last_cycle = packet.cycle;
      `NBK_CHECK_EQ(packet.data, data, $sformatf("%s: data", what));
      `NBK_CHECK_EQ(packet.kind, kind, $sformatf("%s: kind", what));
      `NBK_CHECK_EQ(packet.port_valid, port_valid, $sformatf("%s: port valid", what));
      if (port_valid) `NBK_CHECK_EQ(packet.port, port, $sformatf("%s: port", what));
      `NBK_CHECK_EQ(packet.mark, mark, $sformatf("%s: hold mark", what));
    end
  endtask

  // Events and replies with their CRCs
  task automatic phase_packets();
    logic [43:0] hit = {6'd17, 24'hABCDEF, 8'h5A, 2'd1, 1'b0, 3'd0};
    logic [43:0] tag_body = {6'd3, 24'h000123, 8'hFF, 2'd0, 1'b1, 3'd6};
    logic [43:0] marker = {NBK_SUB_TIME_MARKER, 8'h12, 2'd3, 31'd0};
    logic [40:0] reply = {NBK_REG_SCRATCH, 32'hDEADBEEF, 1'b0};
    m_pkt_ready = 1'b1;
    send_event(NBK_KIND_HIT, hit);
    expect_packet(make_packet(NBK_KIND_HIT, hit), NBK_KIND_HIT, "hit");
    send_event(NBK_KIND_TAG, tag_body);
    expect_packet(make_packet(NBK_KIND_TAG, tag_body), NBK_KIND_TAG, "tag_body hit");
    send_event(NBK_KIND_CTRL, marker);
    expect_packet(make_packet(NBK_KIND_CTRL, marker), NBK_KIND_CTRL, "time marker");
    send_reply(reply, 1'b1, 2'd3, 1'b0);
    expect_packet(make_packet(NBK_KIND_CTRL, {NBK_SUB_REPLY, reply}), NBK_KIND_CTRL, "reply", 1'b1,
                  2'd3, 1'b0);
    send_reply(reply ^ 41'h1, 1'b0, 2'd0, 1'b1);
    expect_packet(make_packet(NBK_KIND_CTRL, {NBK_SUB_REPLY, reply ^ 41'h1}), NBK_KIND_CTRL,
                  "hold-marked reply", 1'b0, 2'd0, 1'b1);
    cycles(5);
    `NBK_CHECK_EQ(seen.size(), 0, "no extra packets");
  endtask

  // Replies first, then errors, then events
  task automatic phase_priority();
    logic [43:0] hit = {6'd1, 24'h1, 8'h1, 2'd0, 4'd0};
    logic [40:0] reply = {NBK_REG_MODE, 32'h4, 1'b0};
    m_pkt_ready = 1'b0;
    send_event(NBK_KIND_HIT, hit);
    raise_error(NBK_ERR_CODE, 6'd2, 1);
    send_reply(reply, 1'b0, 2'd0, 1'b0);
    cycles(3);
    m_pkt_ready = 1'b1;
    expect_packet(make_packet(NBK_KIND_CTRL, {NBK_SUB_REPLY, reply}), NBK_KIND_CTRL, "reply first");
    expect_packet(make_report(NBK_ERR_CODE, 6'd2, 16'd1), NBK_KIND_CTRL, "error second");
    expect_packet(make_packet(NBK_KIND_HIT, hit), NBK_KIND_HIT, "event last");
    // A reply at the input holds back an event even for one cycle
    m_pkt_ready = 1'b0;
    send_event(NBK_KIND_HIT, hit);
    s_reply_valid      = 1'b1;
    s_reply_payload    = reply;
    s_reply_port_valid = 1'b0;
    s_reply_hold_mark  = 1'b0;
    m_pkt_ready        = 1'b1;
    cycles(1);
    s_reply_valid = 1'b0;
    expect_packet(make_packet(NBK_KIND_CTRL, {NBK_SUB_REPLY, reply}), NBK_KIND_CTRL,
                  "reply passes a waiting event");
    expect_packet(make_packet(NBK_KIND_HIT, hit), NBK_KIND_HIT, "event after the reply");
    // and so does it hold back an error report
    m_pkt_ready = 1'b0;
    raise_error(NBK_ERR_FIELD_CRC, 6'd1, 2);
    cycles(2);
    s_reply_valid = 1'b1;
    m_pkt_ready   = 1'b1;
    cycles(1);
    s_reply_valid = 1'b0;
    expect_packet(make_packet(NBK_KIND_CTRL, {NBK_SUB_REPLY, reply}), NBK_KIND_CTRL,
                  "reply passes a waiting report");
    expect_packet(make_report(NBK_ERR_FIELD_CRC, 6'd1, 16'd2), NBK_KIND_CTRL,
                  "report after the reply");
  endtask

  // Hold-off on a quiet event lane: one report per class per 4,096 cycles
  task automatic phase_rate_limit();
    output_t packet;
    longint  first_cycle;
    m_pkt_ready = 1'b1;
    seen.delete();
    raise_error(NBK_ERR_PACKET_CRC, 6'd2, 3);
    expect_packet(make_report(NBK_ERR_PACKET_CRC, 6'd2, 16'd3), NBK_KIND_CTRL, "first report");
    first_cycle = last_cycle;
    raise_error(NBK_ERR_PACKET_CRC, 6'd1, 2);
    for (int index = 0; index < 10; index++) begin
      raise_error(NBK_ERR_PACKET_CRC, 6'd3, 7);
      cycles(50);
    end
    // Other classes are not held back by it
    raise_error(NBK_ERR_HOP_KILL, 6'd0, 1);
    expect_packet(make_report(NBK_ERR_HOP_KILL, 6'd0, 16'd1), NBK_KIND_CTRL, "other class");
    while (seen.size() == 0 && cycle_count < first_cycle + 64'(2 * NBK_ERR_HOLDOFF_CYCLES))
      cycles(1);
    `NBK_CHECK(seen.size() != 0, "second report arrives");
    if (seen.size() != 0) begin
      packet = seen[0];
      `NBK_CHECK(packet.cycle - first_cycle >= 64'(NBK_ERR_HOLDOFF_CYCLES), $sformatf(
                 "second report after %0d cycles", packet.cycle - first_cycle));
      `NBK_CHECK(packet.cycle - first_cycle <= 64'(NBK_ERR_HOLDOFF_CYCLES + 4), $sformatf(
                 "second report not late, %0d cycles", packet.cycle - first_cycle));
      expect_packet(make_report(NBK_ERR_PACKET_CRC, 6'd1, 16'd72), NBK_KIND_CTRL, "second report");
    end

    // Saturation at FFFF while held off
    raise_error(NBK_ERR_PRBS, 6'd5, 1);
    expect_packet(make_report(NBK_ERR_PRBS, 6'd5, 16'd1), NBK_KIND_CTRL, "PRBS first report");
    // A lower class waits with it while the PRBS count runs up
    m_pkt_ready = 1'b0;
    raise_error(NBK_ERR_LOCK_LOST, 6'd9, 1);
    err_valid[NBK_ERR_PRBS]                  = 1'b1;
    err_source[NBK_ERR_PRBS*6+:6]            = 6'd6;
    err_count[NBK_ERR_PRBS*EVENT_W+:EVENT_W] = 7;
    cycles(9400);
    err_valid[NBK_ERR_PRBS] = 1'b0;
    m_pkt_ready             = 1'b1;
    expect_packet(make_report(NBK_ERR_LOCK_LOST, 6'd9, 16'd1), NBK_KIND_CTRL, "lower class first");
    expect_packet(make_report(NBK_ERR_PRBS, 6'd6, 16'hFFFF), NBK_KIND_CTRL, "saturated count");

    // FAILOVER has no hold-off
    raise_error(NBK_ERR_FAILOVER, 6'd1, 1);
    expect_packet(make_report(NBK_ERR_FAILOVER, 6'd1, 16'd1), NBK_KIND_CTRL, "FAILOVER report");
    cycles(20);
    raise_error(NBK_ERR_FAILOVER, 6'd2, 1);
    expect_packet(make_report(NBK_ERR_FAILOVER, 6'd2, 16'd1), NBK_KIND_CTRL, "FAILOVER again");
    cycles(10);
    `NBK_CHECK_EQ(seen.size(), 0, "no extra reports");
  endtask

  // Fine-time hits: the two packets of the example in the specification,
  // then random hits with fine time on and off. Without fine time q must not
  // show in the packet.
  task automatic phase_fine();
    logic [43:0] first_body = {6'd5, 24'h012345, 8'h9A, 2'd0, 1'b0, 3'd5};
    logic [43:0] second_body = {6'd5, 24'h012345, 8'h3C, 2'd1, 4'd0};
    logic [ 1:0] kind;
    logic        fine;
    logic [ 1:0] q;
    logic [43:0] body;
    m_pkt_ready = 1'b1;
    chip_id     = 7'd3;
    send_event(NBK_KIND_TAG, first_body, 1'b1, 2'd2);
    expect_packet(64'h00314048D166A5F4, NBK_KIND_TAG, "example, first packet");
    send_event(NBK_KIND_HIT, second_body, 1'b1, 2'd2);
    expect_packet(64'h00314048D14F18E8, NBK_KIND_HIT, "example, second packet");
    chip_id = 7'd42;

    void'($urandom(nbk_tb_pkg::tb_seed()));
    for (int index = 0; index < 200; index++) begin
      kind = $urandom_range(1, 0) != 0 ? NBK_KIND_TAG : NBK_KIND_HIT;
      fine = 1'($urandom_range(1, 0));
      q    = 2'($urandom_range(3, 0));
      body = {12'($urandom), 32'($urandom)};
      send_event(kind, body, fine, q);
      expect_packet(make_packet(kind, event_body(kind, fine, q, body)), kind, $sformatf(
                    "hit %0d, kind %0d, fine %0b, q %0d", index, kind, fine, q));
    end
    cycles(5);
    `NBK_CHECK_EQ(seen.size(), 0, "no extra packets");
  endtask

  // Drivers of the limit test, idle until switched on
  bit                 stream_on = 0;
  int                 ready_gap = -1;
  int                 ready_period = 0;
  int                 ready_wait = 0;
  logic        [15:0] errors_on = '0;
  bit                 errors_full = 0;
  int unsigned        stream_index = 0;

  function automatic logic [43:0] stream_body(input int unsigned index);
    return {3'(index % 4), 41'(index)};
  endfunction

  always @(posedge clk) begin
    automatic bit taken = s_evt_valid && s_evt_ready;
    #1;
    if (stream_on) begin
      if (taken || !s_evt_valid) begin
        stream_index = stream_index + 1;
        s_evt_kind   = 2'(stream_index % 3);
        s_evt_body   = stream_body(stream_index);
      end
      s_evt_valid = 1'b1;
    end

    // A gap of 0 keeps ready high, otherwise ready comes once in 1 to gap cycles
    if (ready_gap == 0) begin
      m_pkt_ready = 1'b1;
    end else if (ready_gap > 0) begin
      m_pkt_ready = ready_wait == 0;
      ready_wait  = ready_wait == 0 ? $urandom_range(ready_gap, 1) - 1 : ready_wait - 1;
    end else if (ready_period > 0) begin
      m_pkt_ready = cycle_count % 64'(ready_period) == 0;
    end

    for (int index = 0; index < 16; index++) begin
      if (errors_on[index]) begin
        err_valid[index]                  = errors_full || $urandom_range(1, 0) != 0;
        err_count[index*EVENT_W+:EVENT_W] = errors_full ? 7 : EVENT_W'($urandom_range(7, 1));
        err_source[index*6+:6]            = 6'($urandom_range(63, 0));
      end
    end
  end

  task automatic stop_errors();
    errors_on = '0;
    err_valid = '0;
  endtask

  task automatic wait_packets(input int count);
    while (seen.size() < count) cycles(1);
  endtask

  function automatic bit is_report(input output_t packet);
    return packet.kind == NBK_KIND_CTRL &&
        packet.data[NBK_PKT_SUB_HI:NBK_PKT_SUB_LO] == NBK_SUB_ERROR;
  endfunction

  function automatic int report_class(input output_t packet);
    return is_report(packet) ? int'(packet.data[NBK_ERR_CLASS_HI:NBK_ERR_CLASS_LO]) : -1;
  endfunction

  // Event lane backed up: both rules start met, then at most 2 reports of
  // the two classes in any 34 packets. FAILOVER leaves at the first ready.
  task automatic phase_backlog();
    int      reports = 0;
    int      most = 0;
    int      index;
    output_t packet;
    ready_gap = 40;
    stream_on = 1;
    cycles(200);
    seen.delete();
    errors_on[NBK_ERR_BUFFER_DROP]   = 1'b1;
    errors_on[NBK_ERR_RUN_SATURATED] = 1'b1;
    wait_packets(2);
    `NBK_CHECK(is_report(seen[0]) && is_report(seen[1]), "first reports leave at once");

    // Slow output, the packet rule decides
    ready_gap = 300;
    wait_packets(600);

    // FAILOVER right after a BUFFER_DROP report
    index = seen.size();
    while (report_class(seen[seen.size()-1]) != int'(NBK_ERR_BUFFER_DROP)) cycles(1);
    raise_error(NBK_ERR_FAILOVER, 6'd2, 1);
    index = seen.size();
    wait_packets(index + 1);
    `NBK_CHECK_EQ(report_class(seen[index]), int'(NBK_ERR_FAILOVER), "FAILOVER next");
    cycles(20);
    raise_error(NBK_ERR_FAILOVER, 6'd3, 2);
    index = seen.size();
    wait_packets(index + 1);
    `NBK_CHECK_EQ(report_class(seen[index]), int'(NBK_ERR_FAILOVER), "FAILOVER again");
    wait_packets(index + 300);

    // Fast output, the cycle rule decides
    ready_gap = 0;
    cycles(3 * NBK_ERR_HOLDOFF_CYCLES);
    ready_gap = 300;
    wait_packets(seen.size() + 300);

    for (int first = 0; first + 34 <= seen.size(); first++) begin
      int count = 0;
      for (int offset = 0; offset < 34; offset++) begin
        packet = seen[first+offset];
        if (is_report(packet) && report_class(packet) != int'(NBK_ERR_FAILOVER)) count++;
      end
      if (count > most) most = count;
    end
    foreach (seen[i]) if (is_report(seen[i])) reports++;
    $display("backlog: %0d packets, %0d reports, at most %0d reports in 34 packets", seen.size(),
             reports, most);
    `NBK_CHECK(most <= 2, $sformatf("%0d reports in 34 packets", most));
    `NBK_CHECK(reports >= 2 * 1000 / 40, $sformatf("only %0d reports", reports));
    stop_errors();
  endtask

  // Quiet event lane: each class reports every 4,096 cycles
  task automatic phase_quiet();
    longint last [16];
    int     count[16];
    stream_on   = 0;
    s_evt_valid = 1'b0;
    ready_gap   = 0;
    cycles(2 * NBK_ERR_HOLDOFF_CYCLES);
    seen.delete();
    errors_full                      = 1;
    errors_on[NBK_ERR_BUFFER_DROP]   = 1'b1;
    errors_on[NBK_ERR_RUN_SATURATED] = 1'b1;
    cycles(5 * NBK_ERR_HOLDOFF_CYCLES + 10);
    stop_errors();
    errors_full = 0;
    count       = '{default: 0};
    foreach (seen[i]) begin
      int error_class = report_class(seen[i]);
      `NBK_CHECK(error_class >= 0, "only reports");
      if (error_class < 0) continue;
      if (count[error_class] > 0)
        `NBK_CHECK_EQ(seen[i].cycle - last[error_class], 64'(NBK_ERR_HOLDOFF_CYCLES), $sformatf(
                      "class %0d report spacing", error_class));
      last[error_class] = seen[i].cycle;
      count[error_class]++;
    end
    `NBK_CHECK_EQ(count[NBK_ERR_BUFFER_DROP], 6, "BUFFER_DROP reports");
    `NBK_CHECK_EQ(count[NBK_ERR_RUN_SATURATED], 6, "RUN_SATURATED reports");
  endtask

  // A held report saturates at FFFF, and the next one counts afresh
  task automatic phase_saturation();
    int saturated = 0;
    int reports = 0;
    cycles(2 * NBK_ERR_HOLDOFF_CYCLES);
    seen.delete();
    ready_gap               = 1200;
    stream_on               = 1;
    errors_full             = 1;
    errors_on[NBK_ERR_PRBS] = 1'b1;
    while (reports < 3) begin
      cycles(1);
      reports = 0;
      foreach (seen[i]) if (report_class(seen[i]) == int'(NBK_ERR_PRBS)) reports++;
    end
    stop_errors();
    errors_full = 0;
    foreach (seen[i])
      if (report_class(
              seen[i]
          ) == int'(NBK_ERR_PRBS) && seen[i].data[NBK_ERR_COUNT_HI:NBK_ERR_COUNT_LO] == 16'hFFFF)
        saturated++;
    `NBK_CHECK_EQ(saturated, 2, "saturated reports");
    reports = 0;
    while (reports < 4) begin
      cycles(1);
      reports = 0;
      foreach (seen[i]) if (report_class(seen[i]) == int'(NBK_ERR_PRBS)) reports++;
    end
    stream_on   = 0;
    s_evt_valid = 1'b0;
    ready_gap   = -1;
  endtask


  // Delta-coded pairs. The expected packets of the directed cases are built
  // here from the records' stamps, with the pairs the specification forms
  // for an output that takes one packet every READY_PERIOD cycles.
  localparam int READY_PERIOD = 12;

  typedef struct {
    logic [1:0]  kind;
    logic [43:0] body;
    logic        fine;
    logic [1:0]  q;
  } record_t;

  function automatic record_t hit_record(input logic [5:0] channel, input int stamp,
                                         input logic [7:0] code, input logic [1:0] sample = 0,
                                         input logic fine = 0, input logic [1:0] q = 0);
    record_t record;
    record.kind = NBK_KIND_HIT;
    record.body = {channel, 24'(stamp), code, sample, 4'd0};
    record.fine = fine;
    record.q    = q;
    return record;
  endfunction

  function automatic record_t tag_record(input logic [5:0] channel, input int stamp,
                                         input logic [7:0] code, input logic fine = 0,
                                         input logic [1:0] q = 0);
    record_t record = hit_record(channel, stamp, code, 2'd0, fine, q);
    record.kind      = NBK_KIND_TAG;
    record.body[3:0] = 4'b0011;
    return record;
  endfunction

  function automatic record_t time_marker(input logic [7:0] high);
    record_t record;
    record.kind = NBK_KIND_CTRL;
    record.body = {NBK_SUB_TIME_MARKER, high, 2'd0, 31'd0};
    record.fine = 0;
    record.q    = 0;
    return record;
  endfunction

  function automatic logic [63:0] single_of(input record_t record);
    return make_packet(record.kind, event_body(record.kind, record.fine, record.q, record.body));
  endfunction

  function automatic int time_of(input record_t record);
    return record_time(record.fine, record.q, record.body);
  endfunction

  // Pair of records first and second, where earlier is first's reference
  function automatic logic [63:0] pair_of(input record_t earlier, input record_t first,
                                          input record_t second);
    return make_pair(
        first.body,
        time_of(
            first
        ) - time_of(
            earlier
        ),
        second.body,
        time_of(
            second
        ) - time_of(
            first
        ),
        first.fine
    );
  endfunction

  task automatic send_records(input record_t records[$]);
    foreach (records[i])
      send_event(records[i].kind, records[i].body, records[i].fine, records[i].q);
  endtask

  task automatic expect_packets(input logic [63:0] packets[$], input string what);
    int waited = 0;
    while (seen.size() < packets.size() && waited < READY_PERIOD * (packets.size() + 4)) begin
      cycles(1);
      waited++;
    end
    `NBK_CHECK_EQ(seen.size(), packets.size(), $sformatf("%s: packet count", what));
    foreach (packets[i]) begin
      if (seen.size() == 0) break;
      expect_packet(packets[i], seen[0].kind, $sformatf("%s: packet %0d", what, i));
    end
    seen.delete();
  endtask

  // The example of the specification: a single packet, then a two-sample hit
  // as one pair
  task automatic phase_pair_example();
    record_t first = hit_record(6'd5, 'h012345, 8'h9A);
    record_t second = hit_record(6'd6, 'h012347, 8'h3C);
    record_t third = hit_record(6'd6, 'h012347, 8'h3D, 2'd1);
    chip_id       = 7'd3;
    mode_delta    = 1'b1;
    m_pkt_ready   = 1'b0;
    reference_cut = 1'b1;
    cycles(1);
    reference_cut = 1'b0;
    seen.delete();
    send_records('{first, second});
    fork
      send_records('{third});
    join_none
    m_pkt_ready = 1'b1;
    cycles(1);
    m_pkt_ready = 1'b0;
    cycles(4);
    m_pkt_ready = 1'b1;
    expect_packet(64'h00314048D166803A, NBK_KIND_HIT, "example, single packet");
    expect_packet(64'h00318F010C7A01F3, NBK_KIND_HIT, "example, pair packet");
    `NBK_CHECK_EQ(pair_of(first, second, third), 64'h00318F010C7A01F3, "bench pair of the example");
    cycles(5);
    `NBK_CHECK_EQ(seen.size(), 0, "no extra packets");
    chip_id = 7'd42;
  endtask

  // Held output with close untagged records: 31 records in 16 packets, then
  // a single one for the bound, and pairs again. Hits 10 and 11 are two
  // samples of one hit, and a trigger summary between two pairs neither
  // cuts the reference nor restarts the bound.
  task automatic phase_pair_bound();
    record_t        hits             [37];
    record_t        summary;
    record_t        records          [ $];
    logic    [63:0] expected         [ $];
    int             stamp = 'h00F000;
    summary.kind = NBK_KIND_CTRL;
    summary.body = {NBK_SUB_SUMMARY, 7'd13, 34'h2_0000_0001};
    summary.fine = 1'b0;
    summary.q    = 2'd0;
    records.push_back(time_marker(8'h05));
    for (int index = 1; index <= 36; index++) begin
      if (index == 11) hits[index] = hit_record(6'd10, stamp, 8'(index), 2'd1);
      else begin
        stamp += index % 5 + 1;
        hits[index] = hit_record(6'(index), stamp, 8'(index));
      end
      records.push_back(hits[index]);
      if (index == 19) records.push_back(summary);
    end
    expected.push_back(single_of(records[0]));
    expected.push_back(single_of(hits[1]));
    for (int index = 2; index <= 30; index += 2) begin
      expected.push_back(pair_of(hits[index-1], hits[index], hits[index+1]));
      if (index == 18) expected.push_back(single_of(summary));
    end
    expected.push_back(single_of(hits[32]));
    expected.push_back(pair_of(hits[32], hits[33], hits[34]));
    expected.push_back(pair_of(hits[34], hits[35], hits[36]));
    mode_delta = 1'b1;
    seen.delete();
    ready_period = READY_PERIOD;
    send_records(records);
    expect_packets(expected, "bound");
  endtask

  // A tagged record leaves single and is the reference of the next one
  task automatic phase_pair_tagged();
    record_t        records [$];
    logic    [63:0] expected[$];
    records = '{
        time_marker(8'h06),
        hit_record(6'd1, 'h000100, 8'h11),
        hit_record(6'd2, 'h000102, 8'h12),
        tag_record(6'd3, 'h000104, 8'h13),
        hit_record(6'd4, 'h000106, 8'h14),
        hit_record(6'd5, 'h000107, 8'h15)
    };
    expected = '{
        single_of(records[0]),
        single_of(records[1]),
        single_of(records[2]),
        single_of(records[3]),
        pair_of(records[3], records[4], records[5])
    };
    mode_delta = 1'b1;
    seen.delete();
    ready_period = READY_PERIOD;
    send_records(records);
    expect_packets(expected, "tagged");
  endtask

  // A delta of 127 fits, 128 does not, for entry B and then for entry A
  task automatic phase_pair_delta();
    record_t        records [$];
    logic    [63:0] expected[$];
    records = '{
        time_marker(8'h07),
        hit_record(6'd1, 1000, 8'h21),
        hit_record(6'd2, 1127, 8'h22),
        hit_record(6'd3, 1132, 8'h23),
        hit_record(6'd4, 1135, 8'h24),
        hit_record(6'd5, 1263, 8'h25),
        hit_record(6'd6, 1264, 8'h26),
        hit_record(6'd7, 1266, 8'h27)
    };
    expected = '{
        single_of(records[0]),
        single_of(records[1]),
        pair_of(records[1], records[2], records[3]),
        single_of(records[4]),
        single_of(records[5]),
        pair_of(records[5], records[6], records[7])
    };
    mode_delta = 1'b1;
    seen.delete();
    ready_period = READY_PERIOD;
    send_records(records);
    expect_packets(expected, "delta 127 and 128");
  endtask

  // Samples of one hit pair on their channel and delta 0, and a new hit at
  // the time and channel of a sample 3 leaves single, because it would be
  // read as sample 4
  task automatic phase_pair_samples();
    record_t        records [$];
    logic    [63:0] expected[$];
    records = '{
        time_marker(8'h0B),
        hit_record(6'd2, 1500, 8'h71),
        hit_record(6'd9, 1510, 8'h72, 2'd0),
        hit_record(6'd9, 1510, 8'h73, 2'd1),
        hit_record(6'd9, 1510, 8'h74, 2'd2),
        hit_record(6'd9, 1510, 8'h75, 2'd3),
        hit_record(6'd9, 1510, 8'h76, 2'd0),
        hit_record(6'd9, 1510, 8'h77, 2'd1),
        hit_record(6'd4, 1512, 8'h78, 2'd0)
    };
    expected = '{
        single_of(records[0]),
        single_of(records[1]),
        pair_of(records[1], records[2], records[3]),
        pair_of(records[3], records[4], records[5]),
        single_of(records[6]),
        pair_of(records[6], records[7], records[8])
    };
    mode_delta = 1'b1;
    seen.delete();
    ready_period = READY_PERIOD;
    send_records(records);
    expect_packets(expected, "sample index");
  endtask

  // Fine time: deltas in quarter ticks, the later samples of a tagged hit
  // pair against it, and a repeated sample 0 with its reference's channel
  // and time leaves single
  task automatic phase_pair_fine();
    record_t        records [$];
    logic    [63:0] expected[$];
    records = '{
        time_marker(8'h08),
        hit_record(6'd1, 2000, 8'h31, 2'd0, 1'b1, 2'd3),
        tag_record(6'd2, 2001, 8'h32, 1'b1, 2'd1),
        hit_record(6'd2, 2001, 8'h33, 2'd1, 1'b1, 2'd1),
        hit_record(6'd2, 2001, 8'h34, 2'd2, 1'b1, 2'd1),
        hit_record(6'd9, 2020, 8'h35, 2'd0, 1'b1, 2'd0),
        hit_record(6'd9, 2020, 8'h36, 2'd0, 1'b1, 2'd0),
        hit_record(6'd9, 2031, 8'h37, 2'd0, 1'b1, 2'd2),
        hit_record(6'd10, 2040, 8'h38, 2'd0, 1'b1, 2'd2)
    };
    expected = '{
        single_of(records[0]),
        single_of(records[1]),
        single_of(records[2]),
        pair_of(records[2], records[3], records[4]),
        single_of(records[5]),
        single_of(records[6]),
        pair_of(records[6], records[7], records[8])
    };
    mode_delta = 1'b1;
    seen.delete();
    ready_period = READY_PERIOD;
    send_records(records);
    expect_packets(expected, "fine time");
  endtask

  // A reference cut in the cycle the second record moves into the lane and
  // the third is taken: both lose their reference, and the fourth pairs
  // against the third, which is its reference
  task automatic phase_pair_cut();
    record_t        records [$];
    logic    [63:0] expected[$];
    records = '{
        time_marker(8'h09),
        hit_record(6'd1, 3000, 8'h41),
        hit_record(6'd2, 3001, 8'h42),
        hit_record(6'd3, 3002, 8'h43),
        hit_record(6'd4, 3003, 8'h44),
        hit_record(6'd5, 3004, 8'h45)
    };
    expected = '{
        single_of(records[0]),
        single_of(records[1]),
        single_of(records[2]),
        single_of(records[3]),
        pair_of(records[3], records[4], records[5])
    };
    mode_delta = 1'b1;
    seen.delete();
    ready_period = READY_PERIOD;
    fork
      send_records(records);
      begin
        while (seen.size() < 2) cycles(1);
        reference_cut = 1'b1;
        cycles(1);
        reference_cut = 1'b0;
      end
    join
    expect_packets(expected, "reference cut");

    // A cut in the cycle in which the second and third record would pair.
    // Both leave single, and so does the fourth, which was taken after the
    // cut cleared the reference.
    records = '{
        time_marker(8'h0A),
        hit_record(6'd1, 3100, 8'h51),
        hit_record(6'd2, 3101, 8'h52),
        hit_record(6'd3, 3102, 8'h53),
        hit_record(6'd4, 3103, 8'h54),
        hit_record(6'd5, 3104, 8'h55),
        hit_record(6'd6, 3105, 8'h56)
    };
    expected = '{
        single_of(records[0]),
        single_of(records[1]),
        single_of(records[2]),
        single_of(records[3]),
        single_of(records[4]),
        pair_of(records[4], records[5], records[6])
    };
    fork
      send_records(records);
      begin
        while (seen.size() < 2) cycles(1);
        cycles(1);
        reference_cut = 1'b1;
        cycles(1);
        reference_cut = 1'b0;
      end
    join
    expect_packets(expected, "reference cut at a pair");
  endtask

  // A record in the stage counts as waiting for the report limit: a report
  // due by the cycle rule but not by the packet rule leaves after the event
  task automatic phase_pair_report();
    record_t record = hit_record(6'd7, 4000, 8'h61);
    ready_period = 0;
    m_pkt_ready  = 1'b1;
    mode_delta   = 1'b1;
    seen.delete();
    raise_error(NBK_ERR_HOP_KILL, 6'd1, 1);
    expect_packet(make_report(NBK_ERR_HOP_KILL, 6'd1, 16'd1), NBK_KIND_CTRL, "first report");
    cycles(NBK_ERR_HOLDOFF_CYCLES + 10);
    s_evt_valid                                  = 1'b1;
    s_evt_kind                                   = record.kind;
    s_evt_body                                   = record.body;
    s_evt_fine                                   = record.fine;
    s_evt_q                                      = record.q;
    err_valid[NBK_ERR_HOP_KILL]                  = 1'b1;
    err_source[NBK_ERR_HOP_KILL*6+:6]            = 6'd2;
    err_count[NBK_ERR_HOP_KILL*EVENT_W+:EVENT_W] = 1;
    `NBK_CHECK(s_evt_ready, "stage empty");
    cycles(1);
    s_evt_valid                 = 1'b0;
    err_valid[NBK_ERR_HOP_KILL] = 1'b0;
    expect_packet(single_of(record), NBK_KIND_HIT, "event in the stage first");
    expect_packet(make_report(NBK_ERR_HOP_KILL, 6'd2, 16'd1), NBK_KIND_CTRL, "report after it");
    cycles(5);
    `NBK_CHECK_EQ(seen.size(), 0, "no extra packets");
  endtask

  // Random records, kinds, output rate, mode switches and cuts against the
  // cycle-by-cycle model
  task automatic phase_pair_random();
    record_t record;
    int      stamp = 5000;
    logic    fine = 1'b0;
    int      pairs_before = model_pairs_formed;
    ready_period = 0;
    ready_gap    = 6;
    seen.delete();
    fork
      begin
        for (int index = 0; index < 3000; index++) begin
          int choice = $urandom_range(99, 0);
          if (choice < 2) begin
            record = time_marker(8'($urandom));
          end else if (choice < 4) begin
            // A sync marker lies between records of two formats
            record.kind = NBK_KIND_CTRL;
            record.body = {NBK_SUB_SYNC_MARKER, 41'($urandom)};
            fine        = 1'($urandom_range(1, 0));
          end else if (choice < 6) begin
            record.kind = NBK_KIND_CTRL;
            record.body = {NBK_SUB_SUMMARY, 41'($urandom)};
          end else begin
            stamp += $urandom_range(3, 0) == 0 ? $urandom_range(200, 0) : $urandom_range(4, 0);
            record = hit_record(
                6'($urandom_range(
                    3, 0
                )),
                stamp,
                8'($urandom),
                2'($urandom_range(
                    3, 0
                ) == 0 ? $urandom_range(
                    3, 0
                ) : 0),
                fine,
                2'($urandom)
            );
            if ($urandom_range(9, 0) == 0)
              record = tag_record(record.body[43:38], stamp, record.body[13:6], fine, record.q);
          end
          send_event(record.kind, record.body, record.fine, record.q);
          if ($urandom_range(3, 0) == 0) cycles($urandom_range(30, 1));
        end
      end
      begin
        for (int index = 0; index < 400; index++) begin
          cycles($urandom_range(200, 20));
          if ($urandom_range(3, 0) == 0) mode_delta = !mode_delta;
          else if ($urandom_range(1, 0) == 0) begin
            reference_cut = 1'b1;
            cycles($urandom_range(3, 1));
            reference_cut = 1'b0;
          end else ready_gap = $urandom_range(1, 0) != 0 ? 30 : 3;
        end
      end
    join_any
    disable fork;
    reference_cut = 1'b0;
    s_evt_valid   = 1'b0;
    ready_gap     = 0;
    cycles(200);
    $display("random pairs: %0d pairs formed, %0d packets", model_pairs_formed - pairs_before,
             seen.size());
    `NBK_CHECK(model_pairs_formed - pairs_before > 100, "random run forms pairs");
    ready_gap  = -1;
    mode_delta = 1'b0;
    seen.delete();
  endtask

  // Error collector model
  typedef struct {
    bit valid;
    int count;
    int source;
  } request_t;

  function automatic request_t lowest_of(input logic [NBK_NUM_CHANNELS-1:0] bits, input int width);
    request_t request = '{valid: 0, count: 0, source: 0};
    for (int index = width - 1; index >= 0; index--) begin
      if (bits[index]) begin
        request.valid  = 1;
        request.count  = request.count + 1;
        request.source = index;
      end
    end
    return request;
  endfunction

  function automatic request_t joined(input request_t first, input request_t second);
    request_t request;
    request.valid  = first.valid || second.valid;
    request.count  = first.count + second.count;
    request.source = first.valid ? first.source : second.source;
    return request;
  endfunction

  function automatic request_t expected_request(input events_t cycle_events, input int error_class,
                                                input int channels);
    request_t request = '{valid: 0, count: 0, source: 0};
    request_t buffer;
    request_t disparity;
    case (4'(error_class))
      NBK_ERR_CONV_TIMEOUT:  request = lowest_of(cycle_events.timeout, channels);
      NBK_ERR_LATE_DONE:     request = lowest_of(cycle_events.late_done, channels);
      NBK_ERR_CHANNEL_DROP:  request = lowest_of(cycle_events.channel_drop, channels);
      NBK_ERR_BUFFER_DROP:   request = lowest_of(NBK_NUM_CHANNELS'(cycle_events.buffer_drop), 1);
      NBK_ERR_PACKET_CRC:    request = lowest_of(NBK_NUM_CHANNELS'(cycle_events.crc), 4);
      NBK_ERR_FIELD_CRC:     request = lowest_of(NBK_NUM_CHANNELS'(cycle_events.field), 4);
      NBK_ERR_CODE: begin
        request   = lowest_of(NBK_NUM_CHANNELS'(cycle_events.code), 4);
        disparity = lowest_of(NBK_NUM_CHANNELS'(cycle_events.disparity), 4);
        request   = joined(request, disparity);
      end
      NBK_ERR_HOP_KILL:      request = lowest_of(NBK_NUM_CHANNELS'(cycle_events.hop_kill), 4);
      NBK_ERR_LOCK_LOST:     request = lowest_of(NBK_NUM_CHANNELS'(cycle_events.lock_lost), 4);
      NBK_ERR_FIFO_OVERFLOW: request = lowest_of(NBK_NUM_CHANNELS'(cycle_events.fifo_overflow), 4);
      NBK_ERR_STALE_EPOCH:   request = lowest_of(NBK_NUM_CHANNELS'(cycle_events.stale), 1);
      NBK_ERR_RUN_SATURATED: begin
        buffer        = lowest_of(NBK_NUM_CHANNELS'(cycle_events.buffer_run), 1);
        buffer.source = 63;
        request       = joined(lowest_of(cycle_events.channel_run, channels), buffer);
      end
      NBK_ERR_PRBS:          request = lowest_of(NBK_NUM_CHANNELS'(cycle_events.prbs), 4);
      NBK_ERR_PACKET_ABORT:  request = lowest_of(NBK_NUM_CHANNELS'(cycle_events.packet_abort), 4);
      NBK_ERR_TRIGGER: begin
        request = lowest_of(
            NBK_NUM_CHANNELS'({
              cycle_events.trigger_missed, cycle_events.trigger_busy, cycle_events.trigger_late
            }),
            3
        );
        request.source = 0;
      end
      default:               ;
    endcase
    return request;
  endfunction

  function automatic void check_request(input string build, input int error_class,
                                        input request_t expected, input logic [15:0] valid,
                                        input logic [95:0] source, input counts_t count);
    `NBK_CHECK_EQ(valid[error_class], 1'(expected.valid), $sformatf(
                  "%s, class %0d valid", build, error_class));
    `NBK_CHECK_EQ(int'(count[error_class*EVENT_W+:EVENT_W]), expected.count, $sformatf(
                  "%s, class %0d count", build, error_class));
    if (expected.valid)
      `NBK_CHECK_EQ(int'(source[error_class*6+:6]), expected.source, $sformatf(
                    "%s, class %0d source", build, error_class));
  endfunction

  // Both collectors against the model, one cycle after the events. The model
  // runs only in the event count test because it would slow the long ones.
  request_t expect_full      [16];
  request_t expect_small     [16];
  bit       expect_known = 0;
  int       driven           [16];

  always @(posedge clk) begin
    if (rst || !use_collect) begin
      expect_known = 0;
    end else begin
      for (int index = 0; index < 16; index++) begin
        if (expect_known) begin
          check_request("64 channels", index, expect_full[index], collect_valid, collect_source,
                        collect_count);
          check_request("8 channels", index, expect_small[index], small_valid, small_source,
                        small_count);
        end
        expect_full[index]  = expected_request(events, index, NBK_NUM_CHANNELS);
        expect_small[index] = expected_request(events, index, SMALL_CHANNELS);
        driven[index]       = driven[index] + expect_full[index].count;
      end
      expect_known = 1;
    end
  end

  function automatic logic [NBK_NUM_CHANNELS-1:0] random_bits();
    int choice = $urandom_range(3, 0);
    if (choice == 0) return '0;
    if (choice == 1) return '1;
    return NBK_NUM_CHANNELS'({$urandom, $urandom});
  endfunction

  function automatic events_t random_events();
    events_t result;
    result.timeout        = random_bits();
    result.late_done      = random_bits();
    result.channel_drop   = random_bits();
    result.channel_run    = random_bits();
    result.buffer_drop    = 1'($urandom);
    result.buffer_run     = 1'($urandom);
    result.stale          = 1'($urandom);
    result.trigger_late   = 1'($urandom);
    result.trigger_busy   = 1'($urandom);
    result.trigger_missed = 1'($urandom);
    result.crc            = 4'(random_bits());
    result.field          = 4'(random_bits());
    result.code           = 4'(random_bits());
    result.disparity      = 4'(random_bits());
    result.hop_kill       = 4'(random_bits());
    result.lock_lost      = 4'(random_bits());
    result.fifo_overflow  = 4'(random_bits());
    result.prbs           = 4'(random_bits());
    result.packet_abort   = 4'(random_bits());
    return result;
  endfunction

  // Many events of a class in one cycle, from the collector through the
  // builder. The first cycle has 64 LATE_DONE, 64 CHANNEL_DROP, 59
  // CONV_TIMEOUT, 65 RUN_SATURATED and 7 CODE among others, and every class
  // reports it at once. Random cycles follow while every class is held off,
  // and the reports must add up to what was driven.
  task automatic phase_event_counts();
    events_t  first = '1;
    request_t first_request    [16];
    int       reported         [16];
    int       reports          [16];
    int       error_class;
    int       first_count;
    int       first_source;
    int       expected_reports;
    m_pkt_ready = 1'b1;
    use_collect = 1;
    driven      = '{default: 0};
    cycles(2);
    seen.delete();

    first.timeout[4:0] = '0;
    first.code[0]      = 1'b0;
    first.crc          = 4'b1100;
    foreach (first_request[index])
      first_request[index] = expected_request(first, index, NBK_NUM_CHANNELS);
    events = first;
    cycles(1);
    events = '0;
    cycles(40);
    `NBK_CHECK_EQ(seen.size(), NBK_NUM_ERR_CLASSES - 1, "first reports");
    foreach (seen[i]) begin
      error_class = report_class(seen[i]);
      `NBK_CHECK(error_class >= 0 && error_class != int'(NBK_ERR_FAILOVER), $sformatf(
                 "packet %0d is a report of a collected class", i));
      if (error_class < 0) continue;
      first_count  = int'(seen[i].data[NBK_ERR_COUNT_HI:NBK_ERR_COUNT_LO]);
      first_source = int'(seen[i].data[NBK_ERR_SOURCE_HI:NBK_ERR_SOURCE_LO]);
      `NBK_CHECK_EQ(first_count, first_request[error_class].count, $sformatf(
                    "class %0d first count", error_class));
      `NBK_CHECK_EQ(first_source, first_request[error_class].source, $sformatf(
                    "class %0d first source", error_class));
    end

    for (int cycle = 0; cycle < 400; cycle++) begin
      events = random_events();
      cycles(1);
    end
    events = '0;
    cycles(NBK_ERR_HOLDOFF_CYCLES + 100);

    reported = '{default: 0};
    reports  = '{default: 0};
    foreach (seen[i]) begin
      error_class = report_class(seen[i]);
      `NBK_CHECK(error_class >= 0, $sformatf("packet %0d is a report", i));
      if (error_class < 0) continue;
      reported[error_class] += int'(seen[i].data[NBK_ERR_COUNT_HI:NBK_ERR_COUNT_LO]);
      reports[error_class]++;
    end
    for (int index = 0; index < 16; index++) begin
      `NBK_CHECK_EQ(reported[index], driven[index], $sformatf("class %0d reported events", index));
      expected_reports = int'(first_request[index].count > 0) +
          int'(driven[index] > first_request[index].count);
      `NBK_CHECK_EQ(reports[index], expected_reports, $sformatf("class %0d reports", index));
    end
    $display(
        "event counts: LATE_DONE %0d in the first cycle, %0d in all, RUN_SATURATED %0d and %0d",
        first_request[NBK_ERR_LATE_DONE].count, driven[NBK_ERR_LATE_DONE],
        first_request[NBK_ERR_RUN_SATURATED].count, driven[NBK_ERR_RUN_SATURATED]);
    use_collect = 0;
    seen.delete();
  endtask

  initial begin
    `NBK_CHECK_EQ(crc_bits({56'd0, 72'h313233343536373839}, 72), 8'hF4, "reference CRC");
    cycles(5);
    rst = 1'b0;
    cycles(5);
    if ($test$plusargs("pairs")) begin
      void'($urandom(nbk_tb_pkg::tb_seed()));
      m_pkt_ready = 1'b1;
      phase_packets();
      phase_pair_example();
      phase_pair_bound();
      phase_pair_tagged();
      phase_pair_delta();
      phase_pair_samples();
      phase_pair_fine();
      phase_pair_cut();
      phase_pair_report();
      phase_pair_random();
      ready_period = 0;
      m_pkt_ready  = 1'b1;
      mode_delta   = 1'b1;
      phase_packets();
    end else if ($test$plusargs("event_counts")) begin
      void'($urandom(nbk_tb_pkg::tb_seed()));
      phase_event_counts();
    end else if ($test$plusargs("limit")) begin
      void'($urandom(nbk_tb_pkg::tb_seed()));
      phase_backlog();
      phase_quiet();
      phase_saturation();
    end else begin
      phase_packets();
      phase_priority();
      phase_rate_limit();
      phase_fine();
    end
    `NBK_FINISH;
  end

endmodule
