// Packet builder against a cycle-level model of pair forming and the report limit
module nbk_builder_tb;

  import nbk_tb_pkg::*;
  `include "nbk_tb.svh"
  `include "nbk_defs.vh"

  localparam int PAIR_BOUND = 15;
  localparam int REPORT_CYCLES = 4096;
  localparam int REPORT_EVENTS = 32;
  localparam int FAILOVER = 9;

  // Error counts, one field a class
  localparam int EVENT_W = NBK_ERR_EVENT_W;
  logic [NBK_NUM_ERR_CLASSES*EVENT_W-1:0] err_count = '0;

  // Why a lane record and a stage record did not pair
  typedef enum int {
    WHY_PAIRED,
    WHY_DIRECT,
    WHY_TAGGED,
    WHY_NO_REF_A,
    WHY_NOT_REF_B,
    WHY_FINE,
    WHY_SMALLER_A,
    WHY_DELTA_A,
    WHY_SMALLER_B,
    WHY_DELTA_B,
    WHY_INDEX_A,
    WHY_INDEX_B,
    WHY_BOUND,
    WHY_CUT,
    WHY_COUNT
  } why_t;

  // What took a record's reference away
  typedef enum int {
    LOST_NONE,
    LOST_RESET,
    LOST_RUN,
    LOST_TIME_MARKER,
    LOST_SYNC_MARKER,
    LOST_CUT_TAKE,
    LOST_CUT_STAGE,
    LOST_CUT_LANE,
    LOST_CUT_BEFORE,
    LOST_COUNT
  } lost_t;

  // Where a reference cut landed
  typedef enum int {
    AT_EMPTY,
    AT_TAKE,
    AT_STAGE,
    AT_LANE,
    AT_LANE_TAKEN,
    AT_PAIR_CYCLE,
    AT_LANE_PAIR,
    AT_COUNT
  } at_t;

  typedef struct {
    logic [1:0]  kind;
    logic [43:0] body;
    logic        fine;
    logic [1:0]  q;
  } event_t;

  typedef struct {
    int          id;
    event_t      source;
    bit          hit;
    bit          untagged;
    bit          via_stage;
    bit          has_ref;
    lost_t       lost;
    int          ref_id;
    longint      ref_time;
    int          ref_channel;
    int          ref_index;
    bit          ref_fine;
    longint      time_value;
    int          channel;
    int          index;
  } record_t;

  typedef struct {
    logic [40:0] payload;
    logic        port_valid;
    logic [1:0]  port;
    logic        hold_mark;
    longint      cycle;
  } reply_t;

  // DUT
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
      .err_valid         (err_valid),
      .err_source        (err_source),
      .err_count         (err_count),
      .m_pkt_valid       (m_pkt_valid),
      .m_pkt_ready       (m_pkt_ready),
      .m_pkt_data        (m_pkt_data),
      .m_pkt_kind        (m_pkt_kind),
      .m_pkt_port_valid  (m_pkt_port_valid),
      .m_pkt_port        (m_pkt_port),
      .m_pkt_hold_mark   (m_pkt_hold_mark)
  );

  nbk_tb_watchdog #(.DEFAULT_CYCLES(400000)) u_watchdog (.clk(clk));

  // Packets

  function automatic logic [7:0] crc8(input logic [57:0] bits);
    logic [7:0] value = 8'h00;
    for (int index = 57; index >= 0; index--) begin
      logic feedback = value[7] ^ bits[index];
      value = {value[6:0], 1'b0};
      if (feedback) value = value ^ 8'h07;
    end
    return value;
  endfunction

  function automatic logic [63:0] make_packet(input logic [1:0] kind, input logic [43:0] body);
    logic [55:0] header = {5'd0, chip_id, body};
    return {header, crc8({kind, header})};
  endfunction

  function automatic event_t hit_event(input int channel, input logic [23:0] stamp,
                                       input logic [7:0] code, input int index,
                                       input bit fine = 0, input logic [1:0] q = 0,
                                       input bit with_tag = 0, input logic [2:0] trigger = 0,
                                       input bit multi = 0);
    event_t item;
    item.kind = with_tag ? NBK_KIND_TAG : NBK_KIND_HIT;
    item.body = {6'(channel), stamp, code, 2'(index), with_tag ? {multi, trigger} : 4'd0};
    item.fine = fine;
    item.q    = fine ? q : 2'd0;
    return item;
  endfunction

  function automatic event_t control_event(input logic [2:0] subtype, input logic [40:0] payload);
    event_t item;
    item.kind = NBK_KIND_CTRL;
    item.body = {subtype, payload};
    item.fine = 1'b0;
    item.q    = 2'd0;
    return item;
  endfunction

  function automatic event_t time_marker(input logic [7:0] high, input logic [1:0] epoch);
    return control_event(NBK_SUB_TIME_MARKER, {high, epoch, 31'd0});
  endfunction

  function automatic event_t sync_marker(input logic [31:0] jump, input logic [6:0] sequence_number,
                                         input logic [1:0] epoch);
    return control_event(NBK_SUB_SYNC_MARKER, {jump, sequence_number, epoch});
  endfunction

  function automatic event_t summary_event(input logic [6:0] trigger, input logic [15:0] hits);
    return control_event(NBK_SUB_SUMMARY, {trigger, 3'b000, hits, 15'd3});
  endfunction

  function automatic event_t drop_run(input logic [23:0] first, input logic [9:0] count);
    return control_event(NBK_SUB_DROP_RUN, {first, count, 1'b0, 6'd0});
  endfunction

  function automatic logic [63:0] single_packet(input event_t item);
    logic [43:0] body = item.body;
    if (item.fine && item.kind == NBK_KIND_TAG) body[5:4] = item.q;
    if (item.fine && item.kind == NBK_KIND_HIT) body[3:0] = {item.q, 2'b00};
    return make_packet(item.kind, body);
  endfunction

  function automatic logic [63:0] pair_packet(input record_t a, input record_t b);
    logic [6:0] delta_a = 7'(a.time_value - a.ref_time);
    logic [6:0] delta_b = 7'(b.time_value - a.time_value);
    return make_packet(NBK_KIND_HIT, {6'(a.channel), a.source.body[13:6], delta_a, 6'(b.channel),
                                      b.source.body[13:6], delta_b, a.source.fine ? 2'd2 : 2'd1});
  endfunction

  function automatic logic [63:0] reply_packet(input logic [40:0] payload);
    return make_packet(NBK_KIND_CTRL, {NBK_SUB_REPLY, payload});
  endfunction

  function automatic longint time_of(input event_t item);
    longint stamp = longint'(item.body[37:14]);
    return item.fine ? stamp * 4 + longint'(item.q) : stamp;
  endfunction

  // Model state

  longint         cycle = 0;
  bit             trace = 0;
  int             next_id = 0;

  bit             lane_full = 0;
  bit             lane_pair = 0;
  record_t        lane_a;
  record_t        lane_b;
  bit             stage_full = 0;
  record_t        stage_record;

  bit             chain_valid = 0;
  lost_t          chain_lost = LOST_RESET;
  record_t        last_hit;
  int             pairs_left = 0;

  reply_t         replies                 [$];

  int             error_total             [16];
  bit             error_pending           [16];
  logic     [5:0] error_first             [16];
  longint         report_cycle            [16];
  int             events_since            [16];
  bit             reported                [16];

  bit             evt_taken = 0;
  bit             reply_taken = 0;

  // Statistics read by the tests
  int             why_sole                [WHY_COUNT];
  int             lost_seen               [LOST_COUNT];
  int             cut_at                  [AT_COUNT];
  int             singles = 0;
  int             pairs = 0;
  int             pairs_by_format         [3];
  int             pairs_mode_off = 0;
  int             pairs_behind_other = 0;
  int             records_out = 0;
  int             controls_out = 0;
  int             replies_out = 0;
  int             reports_out = 0;
  int             reports_by_class        [16];
  int             held_by_cycles = 0;
  logic     [5:0] error_first_seen = '0;
  int             held_by_events = 0;
  int             held_by_stage = 0;
  int             new_reply_idle = 0;
  int             new_reply_sent = 0;
  int             new_reply_passed = 0;
  string          hit_log = "";

  // Events taken, in order, for the decoder
  record_t        taken                   [$];

  // Decoder at the controller
  bit             decode_valid = 0;
  longint         decode_time;
  int             decode_channel;
  int             decode_index;

  function automatic void model_reset();
    lane_full    = 0;
    lane_pair    = 0;
    stage_full   = 0;
    chain_valid  = 0;
    chain_lost   = LOST_RESET;
    pairs_left   = 0;
    decode_valid = 0;
    replies.delete();
    taken.delete();
    for (int c = 0; c < 16; c++) begin
      error_total[c]   = 0;
      error_pending[c] = 0;
      error_first[c]   = '0;
      report_cycle[c]  = 0;
      events_since[c]  = 0;
      reported[c]      = 0;
    end
  endfunction

  function automatic int report_due(input bit waiting, input bit tally = 1);
    for (int c = 0; c < 16; c++) begin
      if (!error_pending[c]) continue;
      if (!reported[c] || c == FAILOVER) return c;
      if (cycle - report_cycle[c] < REPORT_CYCLES) begin
        if (tally) held_by_cycles++;
        continue;
      end
      if (events_since[c] >= REPORT_EVENTS || !waiting) return c;
      if (tally) held_by_events++;
    end
    return -1;
  endfunction

  function automatic logic [63:0] report_packet(input int c);
    return make_packet(NBK_KIND_CTRL, {NBK_SUB_ERROR, 4'(c), error_first[c], 16'(error_total[c]),
                                       15'd0});
  endfunction

  function automatic bit index_breaks(input int channel, input int index, input longint delta,
                                      input int ref_channel, input int ref_index);
    if (channel == ref_channel && delta == 0) return index != ref_index + 1;
    return index != 0;
  endfunction

  // Pair conditions, evaluated in full so that a sole failing one can be counted
  function automatic bit [WHY_COUNT-1:0] pair_faults(input record_t a, input record_t b);
    bit [WHY_COUNT-1:0] faults = '0;
    longint delta_a = a.time_value - a.ref_time;
    longint delta_b = b.time_value - a.time_value;
    if (!a.via_stage || !b.via_stage) faults[WHY_DIRECT] = 1;
    if (!a.untagged || !b.untagged) faults[WHY_TAGGED] = 1;
    if (!a.has_ref) faults[WHY_NO_REF_A] = 1;
    if (!b.has_ref || b.ref_id != a.id) faults[WHY_NOT_REF_B] = 1;
    if (a.has_ref && a.source.fine != a.ref_fine) faults[WHY_FINE] = 1;
    if (a.source.fine != b.source.fine) faults[WHY_FINE] = 1;
    if (a.has_ref && delta_a < 0) faults[WHY_SMALLER_A] = 1;
    if (a.has_ref && delta_a > 127) faults[WHY_DELTA_A] = 1;
    if (delta_b < 0) faults[WHY_SMALLER_B] = 1;
    if (delta_b > 127) faults[WHY_DELTA_B] = 1;
    if (a.has_ref && index_breaks(a.channel, a.index, delta_a, a.ref_channel, a.ref_index))
      faults[WHY_INDEX_A] = 1;
    if (index_breaks(b.channel, b.index, delta_b, a.channel, a.index)) faults[WHY_INDEX_B] = 1;
    if (pairs_left >= PAIR_BOUND) faults[WHY_BOUND] = 1;
    if (reference_cut) faults[WHY_CUT] = 1;
    return faults;
  endfunction

  function automatic record_t take_record(input event_t item, input bit via_stage);
    record_t entry;
    entry.id         = next_id++;
    entry.source     = item;
    entry.hit        = item.kind != NBK_KIND_CTRL;
    entry.untagged   = item.kind == NBK_KIND_HIT;
    entry.via_stage  = via_stage;
    entry.has_ref    = 0;
    entry.lost       = LOST_NONE;
    entry.time_value = time_of(item);
    entry.channel    = int'(item.body[43:38]);
    entry.index      = int'(item.body[5:4]);
    if (entry.hit) begin
      if (chain_valid) begin
        entry.has_ref     = 1;
        entry.ref_id      = last_hit.id;
        entry.ref_time    = last_hit.time_value;
        entry.ref_channel = last_hit.channel;
        entry.ref_index   = last_hit.index;
        entry.ref_fine    = last_hit.source.fine;
      end else begin
        entry.lost = chain_lost;
      end
      last_hit    = entry;
      chain_valid = 1;
    end else begin
      case (item.body[43:41])
        NBK_SUB_TIME_MARKER: begin
          chain_valid = 0;
          chain_lost  = LOST_TIME_MARKER;
        end
        NBK_SUB_SYNC_MARKER: begin
          chain_valid = 0;
          chain_lost  = LOST_SYNC_MARKER;
        end
        NBK_SUB_DROP_RUN: begin
          chain_valid = 0;
          chain_lost  = LOST_RUN;
        end
        default: ;
      endcase
    end
    return entry;
  endfunction

  function automatic void cut_record(inout record_t entry, input lost_t why);
    if (entry.hit && entry.has_ref) begin
      entry.has_ref = 0;
      entry.lost    = why;
    end
  endfunction

  // Controller side: every packet must decode to the records taken, in order
  function automatic void decode(input logic [1:0] kind, input logic [63:0] data);
    record_t expect_record;
    if (taken.size() == 0) begin
      `NBK_ERROR($sformatf("event packet %016h with no event taken", data));
      return;
    end
    if (kind == NBK_KIND_HIT && data[9:8] != 2'd0) begin
      longint time_a, time_b;
      int index_a, index_b;
      bit fine = data[9:8] == 2'd2;
      record_t a, b;
      `NBK_CHECK(data[9:8] != 2'd3, "format 3 sent");
      `NBK_CHECK(decode_valid, $sformatf("pair %016h with no reference at the controller", data));
      if (taken.size() < 2) begin
        `NBK_ERROR($sformatf("pair %016h with one record taken", data));
        return;
      end
      a = taken.pop_front();
      b = taken.pop_front();
      time_a  = decode_time + longint'(data[37:31]);
      index_a = (int'(data[51:46]) == decode_channel && data[37:31] == 0) ? decode_index + 1 : 0;
      time_b  = time_a + longint'(data[16:10]);
      index_b = (int'(data[30:25]) == int'(data[51:46]) && data[16:10] == 0) ? index_a + 1 : 0;
      `NBK_CHECK(a.untagged && b.untagged && a.source.fine == fine && b.source.fine == fine,
                 $sformatf("pair %016h of records %0d and %0d of another kind or format", data,
                           a.id, b.id));
      `NBK_CHECK(int'(data[51:46]) == a.channel && data[45:38] == a.source.body[13:6] &&
                 time_a == a.time_value && index_a == a.index,
                 $sformatf("pair %016h entry A decodes to channel %0d time %0d index %0d, record %0d has channel %0d time %0d index %0d",
                           data, data[51:46], time_a, index_a, a.id, a.channel, a.time_value,
                           a.index));
      `NBK_CHECK(int'(data[30:25]) == b.channel && data[24:17] == b.source.body[13:6] &&
                 time_b == b.time_value && index_b == b.index,
                 $sformatf("pair %016h entry B decodes to channel %0d time %0d index %0d, record %0d has channel %0d time %0d index %0d",
                           data, data[30:25], time_b, index_b, b.id, b.channel, b.time_value,
                           b.index));
      decode_time    = time_b;
      decode_channel = int'(data[30:25]);
      decode_index   = index_b;
      return;
    end
    expect_record = taken.pop_front();
    `NBK_CHECK(kind == expect_record.source.kind && data == single_packet(expect_record.source),
               $sformatf("packet %016h kind %0d decodes to another event than record %0d",
                         data, kind, expect_record.id));
    if (kind == NBK_KIND_CTRL) begin
      if (data[51:49] inside {NBK_SUB_TIME_MARKER, NBK_SUB_SYNC_MARKER, NBK_SUB_DROP_RUN})
        decode_valid = 0;
      return;
    end
    decode_valid   = 1;
    decode_channel = int'(data[51:46]);
    decode_time    = expect_record.source.fine ?
        longint'(data[45:22]) * 4 + longint'(kind == NBK_KIND_TAG ? data[13:12] : data[11:10]) :
        longint'(data[45:22]);
    decode_index   = (kind == NBK_KIND_TAG && expect_record.source.fine) ? 0 : int'(data[13:12]);
  endfunction

  function automatic void count_packet(input logic [63:0] data);
    if (lane_pair) begin
      pairs++;
      pairs_by_format[data[9:8]]++;
      records_out += 2;
      pairs_left++;
      hit_log = {hit_log, "P"};
    end else if (lane_a.hit) begin
      singles++;
      records_out++;
      pairs_left = 0;
      hit_log = {hit_log, lane_a.untagged ? "S" : "T"};
    end else begin
      controls_out++;
      hit_log = {hit_log, "c"};
    end
  endfunction

  // One cycle of the model, sampled in the middle of the cycle
  function automatic void model_cycle();
    bit        out = m_pkt_valid && m_pkt_ready;
    bit        reply_must;
    bit        reply_may;
    bit        waiting = lane_full || stage_full || s_evt_valid;
    int        report_class;
    bit        lane_taken = 0;
    bit        report_taken = 0;
    bit        lane_was_full = lane_full;
    bit        stage_was_full = stage_full;
    bit        paired = 0;
    bit        moved = 0;
    bit        expect_ready;
    logic [63:0] lane_packet;

    cycle++;
    evt_taken   = s_evt_valid && s_evt_ready;
    reply_taken = s_reply_valid && s_reply_ready;
    if (rst) begin
      model_reset();
      return;
    end

    if (trace)
      $display("cycle %0d: ready %0d valid %0d out %016h | lane %0d pair %0d id %0d ref %0d | stage %0d id %0d ref %0d | evt %0d/%0d delta %0d cut %0d",
               cycle, m_pkt_ready, m_pkt_valid, m_pkt_data, lane_full, lane_pair, lane_a.id,
               lane_a.has_ref, stage_full, stage_record.id, stage_record.has_ref, s_evt_valid,
               s_evt_ready, mode_delta, reference_cut);

    // Offer
    // A reply accepted in an earlier cycle must go first. A reply still at the input may or may
    // not hold the other packets back in this cycle, because no cycle is given for it.
    reply_must = replies.size() > 0;
    if (reply_taken) begin
      reply_t item;
      item.payload    = s_reply_payload;
      item.port_valid = s_reply_port_valid;
      item.port       = s_reply_port;
      item.hold_mark  = s_reply_hold_mark;
      item.cycle      = cycle;
      replies.push_back(item);
    end
    reply_may    = replies.size() > 0 || s_reply_valid;
    report_class = report_due(waiting);
    if (report_class < 0 && report_due(lane_full || s_evt_valid, 0) >= 0) held_by_stage++;
    if (lane_full) lane_packet = lane_pair ? pair_packet(lane_a, lane_b) : single_packet(lane_a.source);

    if (reply_may && !reply_must && m_pkt_ready && (report_class >= 0 || lane_full)) begin
      if (!out) new_reply_idle++;
      else if (replies.size() > 0 && m_pkt_data == reply_packet(replies[0].payload)) new_reply_sent++;
      else new_reply_passed++;
    end

    if (out) begin
      if (replies.size() > 0 && m_pkt_kind == NBK_KIND_CTRL &&
          m_pkt_data == reply_packet(replies[0].payload)) begin
        `NBK_CHECK(m_pkt_port_valid == replies[0].port_valid &&
                   (!replies[0].port_valid || m_pkt_port == replies[0].port) &&
                   m_pkt_hold_mark == replies[0].hold_mark,
                   "reply left with other port or hold mark bits");
        void'(replies.pop_front());
        replies_out++;
      end else begin
        `NBK_CHECK(!reply_must, $sformatf("packet %016h left ahead of a waiting reply", m_pkt_data));
        `NBK_CHECK(!m_pkt_port_valid && !m_pkt_hold_mark,
                   $sformatf("packet %016h left with a port or hold mark", m_pkt_data));
        if (report_class >= 0) begin
          `NBK_CHECK(m_pkt_kind == NBK_KIND_CTRL && m_pkt_data == report_packet(report_class),
                     $sformatf("cycle %0d: packet kind %0d %016h, expected the report %016h of class %0d",
                               cycle, m_pkt_kind, m_pkt_data, report_packet(report_class),
                               report_class));
          report_taken = 1;
          reports_out++;
          reports_by_class[report_class]++;
        end else if (lane_full) begin
          `NBK_CHECK(m_pkt_kind == lane_a.source.kind && m_pkt_data == lane_packet,
                     $sformatf("cycle %0d: event packet kind %0d %016h, expected kind %0d %016h (%s)",
                               cycle, m_pkt_kind, m_pkt_data, lane_a.source.kind, lane_packet,
                               lane_pair ? "pair" : "single"));
          lane_taken = 1;
        end else begin
          `NBK_ERROR($sformatf("cycle %0d: packet %016h with nothing due", cycle, m_pkt_data));
        end
      end
    end else if (m_pkt_ready) begin
      `NBK_CHECK(!reply_must, $sformatf("cycle %0d: a waiting reply was not sent", cycle));
      if (!reply_may)
        `NBK_CHECK(report_class < 0 && !lane_full,
                   $sformatf("cycle %0d: output idle with %s due", cycle,
                             report_class >= 0 ? "a report" : "an event packet"));
    end

    if (lane_taken) begin
      count_packet(m_pkt_data);
      decode(m_pkt_kind, m_pkt_data);
      for (int c = 0; c < 16; c++) if (events_since[c] < REPORT_EVENTS) events_since[c]++;
    end

    // Cut position, for the tests' tallies
    if (reference_cut) begin
      if (lane_full && !lane_taken && stage_full && lane_pair) cut_at[AT_LANE_PAIR]++;
      else if (lane_full && !lane_taken && !lane_pair && stage_full) cut_at[AT_PAIR_CYCLE]++;
      else if (lane_full && lane_taken) cut_at[AT_LANE_TAKEN]++;
      else if (lane_full) cut_at[AT_LANE]++;
      else if (stage_full) cut_at[AT_STAGE]++;
      else if (evt_taken) cut_at[AT_TAKE]++;
      else cut_at[AT_EMPTY]++;
    end

    // Pair
    if (lane_full && !lane_pair && lane_a.hit && !lane_taken && stage_full && stage_record.hit) begin
      bit [WHY_COUNT-1:0] faults = pair_faults(lane_a, stage_record);
      if (faults == '0) begin
        paired = 1;
        why_sole[WHY_PAIRED]++;
        if (out) pairs_behind_other++;
        if (!mode_delta) pairs_mode_off++;
      end else begin
        if (faults[WHY_NO_REF_A]) lost_seen[lane_a.lost]++;
        if (faults[WHY_NOT_REF_B]) lost_seen[stage_record.lost]++;
        if ($countones(faults) == 1) begin
          for (int w = 0; w < WHY_COUNT; w++) if (faults[w]) why_sole[w]++;
        end
      end
    end

    // Move
    if (paired) begin
      lane_pair  = 1;
      lane_b     = stage_record;
      stage_full = 0;
    end else if (!lane_was_full && stage_was_full) begin
      lane_full  = 1;
      lane_pair  = 0;
      lane_a     = stage_record;
      stage_full = 0;
      moved      = 1;
    end else if (lane_taken) begin
      lane_full = 0;
    end

    // Take
    expect_ready = mode_delta ? (!stage_was_full || moved) : (!lane_was_full && !stage_was_full);
    if (s_evt_valid)
      `NBK_CHECK(s_evt_ready == expect_ready,
                 $sformatf("cycle %0d: event ready %0d, expected %0d (lane %0d stage %0d delta %0d)",
                           cycle, s_evt_ready, expect_ready, lane_was_full, stage_was_full,
                           mode_delta));
    if (evt_taken) begin
      event_t item;
      record_t entry;
      item.kind = s_evt_kind;
      item.body = s_evt_body;
      item.fine = s_evt_fine;
      item.q    = s_evt_q;
      entry     = take_record(item, mode_delta);
      if (reference_cut) cut_record(entry, LOST_CUT_TAKE);
      taken.push_back(entry);
      if (mode_delta) begin
        stage_record = entry;
        stage_full   = 1;
      end else begin
        lane_a    = entry;
        lane_full = 1;
        lane_pair = 0;
      end
    end

    // Cut of the records held
    // A cut also parts the next record taken from every record taken before the cut, unless a
    // hit record is taken in the cut cycle
    if (reference_cut && !(evt_taken && taken[$].hit)) begin
      chain_valid = 0;
      chain_lost  = LOST_CUT_BEFORE;
    end
    if (reference_cut) begin
      if (stage_full && !(evt_taken && mode_delta)) cut_record(stage_record, LOST_CUT_STAGE);
      if (lane_full && moved) cut_record(lane_a, LOST_CUT_STAGE);
      else if (lane_full && !(evt_taken && !mode_delta)) cut_record(lane_a, LOST_CUT_LANE);
    end

    // Report limit
    if (report_taken) begin
      error_total[report_class]   = 0;
      error_pending[report_class] = 0;
      report_cycle[report_class]  = cycle;
      events_since[report_class]  = 0;
      reported[report_class]      = 1;
    end
    for (int c = 0; c < 16; c++) begin
      if (!err_valid[c]) continue;
      if (!error_pending[c]) error_first[c] = err_source[6*c+:6];
      if (!error_pending[c] && c == 4 && !reported[c]) error_first_seen = err_source[6*c+:6];
      error_pending[c] = 1;
      error_total[c]   = error_total[c] + int'(err_count[EVENT_W*c+:EVENT_W]);
      if (error_total[c] > 32'hFFFF) error_total[c] = 32'hFFFF;
    end
  endfunction

  always @(negedge clk) model_cycle();

  // Stimulus

  typedef enum int {
    READY_ON,
    READY_RANDOM,
    READY_HOLDS,
    READY_BLIPS,
    READY_PULSES,
    READY_OFF
  } ready_mode_t;

  event_t      source        [$];
  reply_t      reply_source  [$];
  ready_mode_t ready_mode = READY_ON;
  int          ready_percent = 50;
  int          hold_min = 50;
  int          hold_max = 400;
  int          pulse_period = 8;
  int          ready_left = 0;
  bit          ready_level = 1;
  int          gap_percent = 0;
  int          cut_percent = 0;
  int          error_percent = 0;
  int          error_classes = 16'h0000;
  int          reply_percent = 0;
  bit          cut_next = 0;
  logic [15:0] error_next = '0;
  int          replies_in = 0;

  int          cut_position = -1;
  bit          mode_off_at_pair = 0;
  int          error_at_take = -1;
  int          mode_flip_percent = 0;

  // Builder state at the start of the cycle being driven
  function automatic at_t position_now();
    if (lane_full && lane_pair && stage_full && !m_pkt_ready) return AT_LANE_PAIR;
    if (lane_full && !lane_pair && lane_a.hit && stage_full && !m_pkt_ready) return AT_PAIR_CYCLE;
    if (lane_full && m_pkt_ready) return AT_LANE_TAKEN;
    if (lane_full && !stage_full) return AT_LANE;
    if (!lane_full && stage_full) return AT_STAGE;
    if (!lane_full && !stage_full && s_evt_valid) return AT_TAKE;
    if (!lane_full && !stage_full) return AT_EMPTY;
    return AT_COUNT;
  endfunction

  function automatic bit next_ready();
    case (ready_mode)
      READY_ON: return 1;
      READY_OFF: return 0;
      READY_RANDOM: return $urandom_range(99) < ready_percent;
      READY_BLIPS: return $urandom_range(99) >= ready_percent;
      READY_PULSES: return (cycle % pulse_period) == 0;
      default: begin
        if (ready_left == 0) begin
          ready_level = !ready_level;
          ready_left  = ready_level ? $urandom_range(30, 1) : $urandom_range(hold_max, hold_min);
        end
        ready_left--;
        return ready_level;
      end
    endcase
  endfunction

  task automatic drive_cycle();
    if (rst) begin
      s_evt_valid   = 0;
      s_reply_valid = 0;
      err_valid     = '0;
      reference_cut = 0;
      return;
    end
    if (evt_taken && source.size() > 0) void'(source.pop_front());
    if (reply_taken && reply_source.size() > 0) void'(reply_source.pop_front());

    m_pkt_ready = next_ready();

    if (source.size() > 0 && ((s_evt_valid && !evt_taken) || $urandom_range(99) >= gap_percent)) begin
      s_evt_valid = 1;
      s_evt_kind  = source[0].kind;
      s_evt_body  = source[0].body;
      s_evt_fine  = source[0].fine;
      s_evt_q     = source[0].q;
    end else begin
      s_evt_valid = 0;
      s_evt_kind  = 2'($urandom);
      s_evt_body  = {$urandom, $urandom};
      s_evt_fine  = 1'($urandom);
      s_evt_q     = 2'($urandom);
    end

    if (reply_percent > 0 && $urandom_range(999) < reply_percent) begin
      reply_t item;
      item.payload    = {9'($urandom), $urandom};
      item.port_valid = 1'($urandom);
      item.port       = 2'($urandom);
      item.hold_mark  = 1'($urandom);
      reply_source.push_back(item);
      replies_in++;
    end
    s_reply_valid = reply_source.size() > 0;
    if (s_reply_valid) begin
      s_reply_payload    = reply_source[0].payload;
      s_reply_port_valid = reply_source[0].port_valid;
      s_reply_port       = reply_source[0].port;
      s_reply_hold_mark  = reply_source[0].hold_mark;
    end

    err_valid = error_next;
    error_next = '0;
    for (int c = 0; c < 16; c++) begin
      if (error_classes[c] && $urandom_range(999) < error_percent) err_valid[c] = 1;
      err_source[6*c+:6]            = 6'($urandom);
      err_count[EVENT_W*c+:EVENT_W] = EVENT_W'($urandom_range(7, 1));
    end

    reference_cut = cut_next || (cut_percent > 0 && $urandom_range(999) < cut_percent);
    cut_next = 0;
    if (cut_position >= 0 && position_now() == cut_position) begin
      reference_cut = 1;
      cut_position  = -1;
    end
    if (mode_flip_percent > 0 && $urandom_range(999) < mode_flip_percent) mode_delta = !mode_delta;
    if (error_at_take >= 0 && position_now() == AT_TAKE) begin
      err_valid[error_at_take] = 1;
      error_at_take = -1;
    end
    if (mode_off_at_pair && position_now() == AT_PAIR_CYCLE) begin
      mode_delta       = 0;
      mode_off_at_pair = 0;
    end
  endtask

  always @(posedge clk) begin
    #1;
    drive_cycle();
  end

  // Test helpers

  task automatic step(input int count = 1);
    repeat (count) @(posedge clk);
    #2;
  endtask

  task automatic chip_reset(input int count = 4);
    rst = 1;
    source.delete();
    reply_source.delete();
    step(count);
    rst = 0;
    step(1);
  endtask

  function automatic bit builder_idle();
    return source.size() == 0 && !lane_full && !stage_full && !s_evt_valid &&
        reply_source.size() == 0 && replies.size() == 0;
  endfunction

  // Waits with the output free until every event has left
  task automatic drain(input int limit = 20000);
    int waited = 0;
    ready_mode = READY_ON;
    while (!builder_idle() && waited < limit) begin
      step(1);
      waited++;
    end
    `NBK_CHECK(builder_idle(), "builder drained");
    step(2);
  endtask

  // Waits until the lane and the stage hold what the source gave them
  task automatic settle(input int count = 6);
    int waited = 0;
    while (source.size() > 0 && waited < 1000) begin
      step(1);
      waited++;
    end
    step(count);
  endtask

  task automatic send(input event_t item);
    source.push_back(item);
  endtask

  // Sends one hit packet with the output free, so that the next record has a reference
  task automatic send_reference(input event_t item);
    ready_mode = READY_ON;
    send(item);
    drain();
  endtask

  function automatic string log_tail(input int count);
    if (hit_log.len() < count) return hit_log;
    return hit_log.substr(hit_log.len() - count, hit_log.len() - 1);
  endfunction

  function automatic void expect_tail(input string pattern, input string what);
    `NBK_CHECK(log_tail(pattern.len()) == pattern, $sformatf("%s: packets '%s', expected '%s'",
                                                           what, log_tail(pattern.len()), pattern));
  endfunction

  // Holds the output while A and B wait, then lets them go
  task automatic held_pair(input event_t reference, input event_t a, input event_t b,
                           input string pattern, input string what);
    send_reference(reference);
    ready_mode = READY_OFF;
    send(a);
    send(b);
    settle();
    drain();
    expect_tail(pattern, what);
  endtask

  function automatic void check_seen(input logic [63:0] packet, input string what);
    bit found = 0;
    foreach (seen_packets[i]) if (seen_packets[i] == packet) found = 1;
    `NBK_CHECK(found, $sformatf("%s: packet %016h never left", what, packet));
  endfunction

  logic [63:0] seen_packets[$];
  always @(negedge clk) if (!rst && m_pkt_valid && m_pkt_ready) seen_packets.push_back(m_pkt_data);

  // Random stream of plausible hit records and control events
  longint stream_stamp = 64'h1000;
  bit     stream_fine = 0;
  int     stream_q = 0;
  int     stream_gap_max = 40;
  int     stream_tag_percent = 10;
  int     stream_control_percent = 4;
  int     stream_epoch = 0;
  int     stream_sequence = 0;

  task automatic send_random_hit();
    int channel = $urandom_range(63);
    int samples = $urandom_range(4, 1);
    bit with_tag = $urandom_range(99) < stream_tag_percent;
    int gap = $urandom_range(stream_gap_max);
    logic [1:0] q = (gap == 0) ? 2'($urandom_range(3, stream_q)) : 2'($urandom);
    stream_stamp += gap;
    stream_q = q;
    for (int s = 0; s < samples; s++) begin
      bit tag_here = with_tag && (!stream_fine || s == 0);
      send(hit_event(channel, 24'(stream_stamp), 8'($urandom), s, stream_fine, q, tag_here,
                     3'($urandom), 1'($urandom)));
    end
  endtask

  task automatic send_random_control();
    case ($urandom_range(4))
      0: send(time_marker(8'($urandom), 2'(stream_epoch)));
      1: begin
        stream_epoch++;
        stream_sequence++;
        if ($urandom_range(1)) stream_fine = !stream_fine;
        send(sync_marker($urandom, 7'(stream_sequence), 2'(stream_epoch)));
      end
      2: send(drop_run(24'(stream_stamp), 10'($urandom_range(1023, 1))));
      default: send(summary_event(7'($urandom), 16'($urandom)));
    endcase
  endtask

  task automatic send_random(input int count);
    repeat (count) begin
      if ($urandom_range(99) < stream_control_percent) send_random_control();
      else send_random_hit();
    end
  endtask

  task automatic run_random(input int count, input int limit = 200000);
    int waited = 0;
    send_random(count);
    while (source.size() > 0 && waited < limit) begin
      step(1);
      waited++;
    end
  endtask

  function automatic void expect_tally(input bit condition, input string what);
    `NBK_CHECK(condition, $sformatf("case not reached: %s", what));
  endfunction

  function automatic void report_tallies(input string name);
    string line = "";
    for (int w = 0; w < WHY_COUNT; w++) begin
      why_t why = why_t'(w);
      line = {line, $sformatf(" %s=%0d", why.name(), why_sole[w])};
    end
    $display("%s: singles %0d pairs %0d (ticks %0d, quarter ticks %0d) controls %0d replies %0d/%0d reports %0d",
             name, singles, pairs, pairs_by_format[1], pairs_by_format[2], controls_out,
             replies_out, replies_in, reports_out);
    $display("%s: sole pair faults%s", name, line);
    $display("%s: pairs formed while a reply or report left %0d", name, pairs_behind_other);
    $display("%s: with a new reply at the input and a packet due, the output idled %0d, sent the reply %0d, sent another packet %0d",
             name, new_reply_idle, new_reply_sent, new_reply_passed);
    $display("%s: report cycles held by the hold-off %0d, by waiting events %0d, of which by the stage alone %0d",
             name, held_by_cycles, held_by_events, held_by_stage);
    line = "";
    for (int l = 0; l < LOST_COUNT; l++) begin
      lost_t lost = lost_t'(l);
      line = {line, $sformatf(" %s=%0d", lost.name(), lost_seen[l])};
    end
    $display("%s: reference lost by%s", name, line);
    line = "";
    for (int p = 0; p < AT_COUNT; p++) begin
      at_t at = at_t'(p);
      line = {line, $sformatf(" %s=%0d", at.name(), cut_at[p])};
    end
    $display("%s: cuts at%s", name, line);
  endfunction

  `include "nbk_builder_tests.svh"

  initial begin
    string name;
    void'($urandom(tb_seed()));
    foreach (why_sole[w]) why_sole[w] = 0;
    foreach (lost_seen[l]) lost_seen[l] = 0;
    foreach (cut_at[p]) cut_at[p] = 0;
    foreach (pairs_by_format[f]) pairs_by_format[f] = 0;
    foreach (reports_by_class[c]) reports_by_class[c] = 0;
    if (!$value$plusargs("test=%s", name)) name = "example";
    trace = $test$plusargs("trace");
    rst = 1;
    step(4);
    rst = 0;
    step(2);
    run_test(name);
    drain(200000);
    `NBK_CHECK(taken.size() == 0, "every event taken has left");
    `NBK_CHECK_EQ(replies_out, replies_in, "replies sent");
    report_tallies(name);
    `NBK_FINISH;
  end

endmodule
