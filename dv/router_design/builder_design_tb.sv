// Directed packet builder test: packet fields and CRC, reply and error
// priority, error report rate limit, counts and saturation
module nbk_builder_design_tb;

  import nbk_tb_pkg::*;
  `include "nbk_tb.svh"
  `include "nbk_defs.vh"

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
  logic        s_evt_valid = 1'b0;
  logic        s_evt_ready;
  logic [ 1:0] s_evt_kind = '0;
  logic [43:0] s_evt_body = '0;
  logic        s_reply_valid = 1'b0;
  logic        s_reply_ready;
  logic [40:0] s_reply_payload = '0;
  logic        s_reply_port_valid = 1'b0;
  logic [ 1:0] s_reply_port = '0;
  logic        s_reply_hold_mark = 1'b0;
  logic [15:0] err_valid = '0;
  logic [95:0] err_source = '0;
  logic [47:0] err_count = '0;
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
      .s_evt_valid       (s_evt_valid),
      .s_evt_ready       (s_evt_ready),
      .s_evt_kind        (s_evt_kind),
      .s_evt_body        (s_evt_body),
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

  task automatic cycles(input int count);
    repeat (count) @(posedge clk);
    #1;
  endtask

  task automatic send_event(input logic [1:0] kind, input logic [43:0] body);
    s_evt_valid = 1'b1;
    s_evt_kind  = kind;
    s_evt_body  = body;
    while (!s_evt_ready) cycles(1);
    cycles(1);
    s_evt_valid = 1'b0;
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
                             input logic [2:0] count);
    err_valid[error_class]       = 1'b1;
    err_source[error_class*6+:6] = source;
    err_count[error_class*3+:3]  = count;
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
    raise_error(NBK_ERR_CODE, 6'd2, 3'd1);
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
    raise_error(NBK_ERR_FIELD_CRC, 6'd1, 3'd2);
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

  // Rate limit: one report per class per hold-off, counting the events between
  task automatic phase_rate_limit();
    output_t packet;
    longint  first_cycle;
    m_pkt_ready = 1'b1;
    seen.delete();
    raise_error(NBK_ERR_PACKET_CRC, 6'd2, 3'd3);
    expect_packet(make_report(NBK_ERR_PACKET_CRC, 6'd2, 16'd3), NBK_KIND_CTRL, "first report");
    first_cycle = last_cycle;
    raise_error(NBK_ERR_PACKET_CRC, 6'd1, 3'd2);
    for (int index = 0; index < 10; index++) begin
      raise_error(NBK_ERR_PACKET_CRC, 6'd3, 3'd7);
      cycles(50);
    end
    // Other classes are not held back by it
    raise_error(NBK_ERR_HOP_KILL, 6'd0, 3'd1);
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
    raise_error(NBK_ERR_PRBS, 6'd5, 3'd1);
    expect_packet(make_report(NBK_ERR_PRBS, 6'd5, 16'd1), NBK_KIND_CTRL, "PRBS first report");
    // Another report fills the error lane while the PRBS count runs up
    m_pkt_ready = 1'b0;
    raise_error(NBK_ERR_LOCK_LOST, 6'd9, 3'd1);
    err_valid[NBK_ERR_PRBS]       = 1'b1;
    err_source[NBK_ERR_PRBS*6+:6] = 6'd6;
    err_count[NBK_ERR_PRBS*3+:3]  = 3'd7;
    cycles(9400);
    err_valid[NBK_ERR_PRBS] = 1'b0;
    m_pkt_ready             = 1'b1;
    expect_packet(make_report(NBK_ERR_LOCK_LOST, 6'd9, 16'd1), NBK_KIND_CTRL, "lane filler");
    expect_packet(make_report(NBK_ERR_PRBS, 6'd6, 16'hFFFF), NBK_KIND_CTRL, "saturated count");

    // FAILOVER has no hold-off
    raise_error(NBK_ERR_FAILOVER, 6'd1, 3'd1);
    expect_packet(make_report(NBK_ERR_FAILOVER, 6'd1, 16'd1), NBK_KIND_CTRL, "FAILOVER report");
    cycles(20);
    raise_error(NBK_ERR_FAILOVER, 6'd2, 3'd1);
    expect_packet(make_report(NBK_ERR_FAILOVER, 6'd2, 16'd1), NBK_KIND_CTRL, "FAILOVER again");
    cycles(10);
    `NBK_CHECK_EQ(seen.size(), 0, "no extra reports");
  endtask

  initial begin
    `NBK_CHECK_EQ(crc_bits({56'd0, 72'h313233343536373839}, 72), 8'hF4, "reference CRC");
    cycles(5);
    rst = 1'b0;
    cycles(5);
    phase_packets();
    phase_priority();
    phase_rate_limit();
    `NBK_FINISH;
  end

endmodule
