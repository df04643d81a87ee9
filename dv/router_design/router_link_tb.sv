// Router with the real link transmitters: packets held back by XOFF or by
// K-groups through a failover, and flush markers of back-to-back failovers
module nbk_router_link_tb;

  import nbk_tb_pkg::*;
  `include "nbk_tb.svh"
  `include "nbk_defs.vh"

  typedef struct packed {
    logic [63:0] data;
    logic [1:0]  kind;
  } packet_t;

  localparam logic [6:0] CHIP = 7'd5;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #5 clk = ~clk;

  nbk_tb_watchdog #(.DEFAULT_CYCLES(200000)) u_watchdog (.clk(clk));

  logic [15:0] res_time = '0;
  always @(posedge clk) res_time <= res_time + 16'd1;

  // Router
  logic [  3:0] rx_sop_valid = '0;
  logic [  7:0] rx_sop_kind = '0;
  logic [  3:0] rx_pkt_valid = '0;
  logic [255:0] rx_pkt_data = '0;
  logic [  7:0] rx_pkt_kind = '0;
  logic [  3:0] rx_pkt_crc_ok = '0;
  logic [  3:0] rx_pkt_abort = '0;
  logic [  3:0] rx_locked = 4'hF;
  logic [  3:0] port_rst = '0;
  logic [  3:0] tx_valid;
  logic [  3:0] tx_ready;
  logic [  3:0] tx_pending;
  logic [255:0] tx_data;
  logic [  7:0] tx_kind;
  logic [  3:0] fc_xoff;
  logic [  3:0] fc_resend;
  logic         local_valid = 1'b0;
  logic         local_ready;
  logic [ 63:0] local_data = '0;
  logic [  1:0] local_kind = '0;
  logic         m_cmd_valid;
  logic [ 63:0] m_cmd_data;
  logic [  1:0] m_cmd_port;
  logic [  3:0] failover_mask = '0;
  logic         hold = 1'b0;
  logic         route_write = 1'b0;
  logic [  1:0] upstream_port;
  logic         upstream_valid;
  logic         hold_active;
  logic         upstream_change;
  logic [  1:0] upstream_old;
  logic [  1:0] upstream_new;
  logic         failover_event;
  logic [  3:0] crc_error_event;
  logic [  3:0] fifo_overflow_event;
  logic [  3:0] hop_kill_event;
  logic [  3:0] pkt_in_event;
  logic [ 15:0] fifo_level;
  logic [ 11:0] cmdq_level;

  nbk_router u_router (
      .clk                (clk),
      .rst                (rst),
      .rx_sop_valid       (rx_sop_valid),
      .rx_sop_kind        (rx_sop_kind),
      .rx_pkt_valid       (rx_pkt_valid),
      .rx_pkt_data        (rx_pkt_data),
      .rx_pkt_kind        (rx_pkt_kind),
      .rx_pkt_crc_ok      (rx_pkt_crc_ok),
      .rx_pkt_abort       (rx_pkt_abort),
      .rx_locked          (rx_locked),
      .port_rst           (port_rst),
      .rx_sop_lost        (4'b0000),
      .mode_delta         (1'b0),
      .m_tx_valid         (tx_valid),
      .m_tx_ready         (tx_ready),
      .m_tx_pending       (tx_pending),
      .m_tx_data          (tx_data),
      .m_tx_kind          (tx_kind),
      .fc_xoff            (fc_xoff),
      .fc_resend          (fc_resend),
      .s_local_valid      (local_valid),
      .s_local_ready      (local_ready),
      .s_local_data       (local_data),
      .s_local_kind       (local_kind),
      .s_local_port_valid (1'b0),
      .s_local_port       (2'd0),
      .s_local_hold_mark  (1'b0),
      .m_cmd_valid        (m_cmd_valid),
      .m_cmd_ready        (1'b1),
      .m_cmd_data         (m_cmd_data),
      .m_cmd_port         (m_cmd_port),
      .chip_id            (CHIP),
      .failover_mask      (failover_mask),
      .hold               (hold),
      .route_write        (route_write),
      .command_mask       (4'b0000),
      .cmd_enable         (4'b0000),
      .weight             (NBK_RST_WEIGHT),
      .hop_limit          (5'd31),
      .upstream_port      (upstream_port),
      .upstream_valid     (upstream_valid),
      .hold_active        (hold_active),
      .upstream_change    (upstream_change),
      .upstream_old       (upstream_old),
      .upstream_new       (upstream_new),
      .failover_event     (failover_event),
      .crc_error_event    (crc_error_event),
      .fifo_overflow_event(fifo_overflow_event),
      .hop_kill_event     (hop_kill_event),
      .pkt_in_event       (pkt_in_event),
      .fifo_level         (fifo_level),
      .cmdq_level         (cmdq_level)
  );

  // Transmitters, with the far-end state and SYNC requests under test control
  logic [3:0] far_xoff = '0;
  logic [3:0] sync_valid = '0;
  logic [3:0] sync_ready;
  logic [3:0] link_tx;
  logic [3:0] pkt_sent;
  logic [3:0] xoff_wait;

  for (genvar port = 0; port < 4; port++) begin : g_tx
    nbk_link_tx u_tx (
        .clk               (clk),
        .rst               (rst || port_rst[port]),
        .link_tx           (link_tx[port]),
        .res_time          (res_time),
        .port_mode         (NBK_PORT_MODE_NORMAL),
        .s_pkt_valid       (tx_valid[port]),
        .s_pkt_ready       (tx_ready[port]),
        .s_pkt_data        (tx_data[port*64+:64]),
        .s_pkt_kind        (tx_kind[port*2+:2]),
        .s_pkt_pending     (tx_pending[port]),
        .far_xoff          (far_xoff[port]),
        .local_xoff        (fc_xoff[port]),
        .local_resend      (fc_resend[port]),
        .s_sync_valid      (sync_valid[port]),
        .s_sync_ready      (sync_ready[port]),
        .s_sync_age        (16'd0),
        .s_sync_arrival    (16'd0),
        .s_sync_id         (7'd0),
        .s_trig_valid      (1'b0),
        .s_trig_ready      (),
        .s_trig_age        (16'd0),
        .s_trig_arrival    (16'd0),
        .s_trig_id         (7'd0),
        .s_reply_valid     (1'b0),
        .s_reply_ready     (),
        .s_reply_arrival   (16'd0),
        .s_reply_drift     (7'd0),
        .s_probe_valid     (1'b0),
        .s_probe_ready     (),
        .s_probe_all_valid (1'b0),
        .s_probe_all_ready (),
        .probe_commit_valid(),
        .probe_commit_time (),
        .s_loop_valid      (1'b0),
        .s_loop_char       (9'd0),
        .pkt_sent_event    (pkt_sent[port]),
        .kchar_sent_event  (),
        .xoff_wait         (xoff_wait[port])
    );
  end

  // Packets started on each line, and packets whose last character left
  packet_t started[4][$];
  int      sent_count[4];
  int      xoff_cycles[4];
  always @(posedge clk) begin
    if (!rst) begin
      for (int port = 0; port < 4; port++) begin
        if (tx_valid[port] && tx_ready[port])
          started[port].push_back({tx_data[port*64+:64], tx_kind[port*2+:2]});
        sent_count[port] += pkt_sent[port];
        xoff_cycles[port] += xoff_wait[port];
      end
    end
  end

  // Local source: offers a packet only while the slot is ready
  packet_t local_queue[$];
  always @(posedge clk) begin
    if (!rst && local_valid && local_ready) void'(local_queue.pop_front());
  end

  initial begin
    forever begin
      @(posedge clk);
      #1;
      local_valid = 1'b0;
      if (!rst && local_ready && local_queue.size() != 0) begin
        {local_data, local_kind} = local_queue[0];
        local_valid = 1'b1;
      end
    end
  end

  // Reference packets, CRC one bit at a time
  function automatic logic [7:0] crc_bits(input logic [57:0] bits);
    logic [7:0] value = 8'h00;
    logic       feedback;
    for (int index = 57; index >= 0; index--) begin
      feedback = value[7] ^ bits[index];
      value    = {value[6:0], 1'b0};
      if (feedback) value = value ^ 8'h07;
    end
    return value;
  endfunction

  function automatic packet_t make_packet(input logic [1:0] kind, input logic [4:0] hop,
                                          input logic [6:0] chip, input logic [43:0] body);
    logic [55:0] header = {hop, chip, body};
    return {header, crc_bits({kind, header}), kind};
  endfunction

  function automatic packet_t make_hit(input logic [4:0] hop, input logic [6:0] chip,
                                       input logic [15:0] tag);
    return make_packet(NBK_KIND_HIT, hop, chip, {6'd3, 8'd0, tag, 14'd0});
  endfunction

  function automatic packet_t make_reply(input logic [31:0] value);
    return make_packet(NBK_KIND_CTRL, 5'd0, CHIP, {NBK_SUB_REPLY, NBK_REG_ROUTE, value, 1'b0});
  endfunction

  function automatic packet_t make_flush(input logic [1:0] old_port, input logic [1:0] new_port);
    return make_packet(NBK_KIND_CTRL, 5'd0, CHIP, {NBK_SUB_FLUSH, old_port, new_port, 37'd0});
  endfunction

  function automatic packet_t make_report(input logic [1:0] port, input logic [15:0] count);
    return make_packet(NBK_KIND_CTRL, 5'd0, CHIP,
                       {NBK_SUB_ERROR, NBK_ERR_FAILOVER, 4'd0, port, count, 15'd0});
  endfunction

  // Stimulus
  task automatic cycles(input int count);
    repeat (count) @(posedge clk);
    #1;
  endtask

  task automatic reset_dut();
    rst = 1'b1;
    cycles(4);
    rst = 1'b0;
    for (int port = 0; port < 4; port++) begin
      started[port].delete();
      sent_count[port]  = 0;
      xoff_cycles[port] = 0;
    end
    local_queue.delete();
    cycles(4);
  endtask

  task automatic write_route(input logic [3:0] mask, input logic hold_value);
    failover_mask = mask;
    hold          = hold_value;
    route_write   = 1'b1;
    cycles(1);
    route_write = 1'b0;
  endtask

  // The releasing write and its reply, queued behind what the source holds
  task automatic release_hold(input logic [3:0] mask);
    write_route(mask, 1'b0);
    cycles(2);
    local_queue.push_back(make_reply({28'd0, mask}));
  endtask

  task automatic rx_packet(input int port, input packet_t packet);
    rx_sop_valid[port] = 1'b1;
    cycles(1);
    rx_sop_valid[port] = 1'b0;
    cycles(3);
    rx_pkt_valid[port]       = 1'b1;
    rx_pkt_data[port*64+:64] = packet.data;
    rx_pkt_kind[port*2+:2]   = packet.kind;
    rx_pkt_crc_ok[port]      = 1'b1;
    cycles(1);
    rx_pkt_valid[port] = 1'b0;
  endtask

  function automatic packet_t forwarded(input packet_t packet);
    return make_packet(packet.kind, packet.data[63:59] + 5'd1, packet.data[58:52],
                       packet.data[51:8]);
  endfunction

  // Packets of one kind of source in the order they started on a port
  function automatic int position(input int port, input packet_t packet);
    foreach (started[port][index]) if (started[port][index] === packet) return index;
    return -1;
  endfunction

  task automatic expect_order(input int port, input packet_t packets[$], input string what);
    int last = -1;
    foreach (packets[index]) begin
      int found = position(port, packets[index]);
      `NBK_CHECK(found >= 0, $sformatf("%s: packet %0d started on port %0d", what, index, port));
      `NBK_CHECK(found > last, $sformatf("%s: packet %0d in order on port %0d", what, index, port));
      if (found >= 0) last = found;
    end
  endtask

  task automatic expect_line(input int port, input packet_t packets[$], input string what);
    `NBK_CHECK_EQ(started[port].size(), packets.size(), $sformatf("%s: packets started on port %0d",
                                                                  what, port));
    foreach (packets[index]) begin
      if (index < started[port].size())
        `NBK_CHECK_EQ(started[port][index], packets[index], $sformatf(
                      "%s: packet %0d on port %0d", what, index, port));
    end
    `NBK_CHECK_EQ(sent_count[port], started[port].size(), $sformatf(
                  "%s: packets completed on port %0d", what, port));
  endtask

  // A packet that waits at the old transmitter for XON when lock drops moves to
  // the new port, ahead of the later packets of its source, and the old line
  // gets nothing after the release even when its XON comes back
  task automatic test_xoff_failover();
    packet_t first = make_hit(5'd0, CHIP, 16'h0101);
    packet_t later = make_hit(5'd0, CHIP, 16'h0102);
    packet_t child_first = make_hit(5'd2, 7'd40, 16'h0201);
    packet_t child_later = make_hit(5'd2, 7'd40, 16'h0202);
    packet_t expected[$];

    reset_dut();
    write_route(4'b0011, 1'b0);
    cycles(4);
    `NBK_CHECK_EQ(upstream_port, 2'd0, "upstream before the failover");
    far_xoff[0] = 1'b1;
    local_queue.push_back(first);
    rx_packet(2, child_first);
    cycles(600);
    `NBK_CHECK_EQ(started[0].size(), 0, "nothing starts under XOFF");
    `NBK_CHECK(xoff_cycles[0] > 400, "XOFF_TIME counts the waiting packets");
    `NBK_CHECK_EQ(int'(fifo_level[11:8]), 1, "the child's packet is still in its FIFO");

    rx_locked[0] = 1'b0;
    cycles(4);
    `NBK_CHECK_EQ(upstream_port, 2'd1, "upstream after the failover");
    `NBK_CHECK_EQ(hold_active, 1'b1, "hold after the failover");
    cycles(800);
    expect_line(1, '{make_report(2'd1, 16'd1)}, "during hold");

    release_hold(4'b0011);
    local_queue.push_back(later);
    rx_packet(2, child_later);
    cycles(3000);
    expected = '{first, make_reply(32'h3), later};
    expect_order(1, expected, "local source after the failover");
    expected = '{forwarded(child_first), forwarded(child_later)};
    expect_order(1, expected, "downstream FIFO after the failover");
    `NBK_CHECK_EQ(started[1].size(), 6, "report and five packets on the new port");
    `NBK_CHECK_EQ(sent_count[1], 6, "packets completed on the new port");

    far_xoff[0]  = 1'b0;
    rx_locked[0] = 1'b1;
    cycles(2000);
    expect_line(0, '{}, "old port after its XON");
  endtask

  // A packet held back by K-groups on the upstream line moves the same way
  task automatic test_group_failover();
    packet_t waiting = make_hit(5'd0, CHIP, 16'h0301);
    packet_t later = make_hit(5'd0, CHIP, 16'h0302);
    packet_t expected[$];

    reset_dut();
    write_route(4'b0011, 1'b0);
    cycles(4);
    sync_valid[0] = 1'b1;
    cycles(100);
    local_queue.push_back(waiting);
    cycles(1000);
    `NBK_CHECK_EQ(started[0].size(), 0, "nothing starts between back-to-back groups");

    rx_locked[0] = 1'b0;
    cycles(800);
    expect_line(1, '{make_report(2'd1, 16'd1)}, "during hold");
    release_hold(4'b0011);
    local_queue.push_back(later);
    cycles(2000);
    expected = '{make_report(2'd1, 16'd1), waiting, make_reply(32'h3), later};
    expect_line(1, expected, "new port after the group");

    sync_valid[0] = 1'b0;
    rx_locked[0]  = 1'b1;
    cycles(1000);
    expect_line(0, '{}, "old port after the groups end");
  endtask

  // Four failovers in one hold, with every marker and the report held back by
  // XOFF: one marker per port left, the newest one for a port left twice, and
  // one report counting all four
  task automatic test_back_to_back();
    reset_dut();
    write_route(4'b0111, 1'b0);
    cycles(4);
    far_xoff = 4'b0111;

    rx_locked = 4'b1110;  // 0 to 1
    cycles(10);
    rx_locked = 4'b1100;  // 1 to 2
    cycles(10);
    rx_locked = 4'b1101;
    cycles(10);
    rx_locked = 4'b1001;  // 2 to 0
    cycles(10);
    rx_locked = 4'b1101;
    cycles(10);
    rx_locked = 4'b1100;  // 0 to 2
    cycles(10);
    `NBK_CHECK_EQ(upstream_port, 2'd2, "upstream after four failovers");
    `NBK_CHECK_EQ(hold_active, 1'b1, "hold through the failovers");
    cycles(500);
    for (int port = 0; port < 4; port++) expect_line(port, '{}, "while every port is at XOFF");

    far_xoff = 4'b0000;
    cycles(2000);
    expect_line(0, '{make_flush(2'd0, 2'd2)}, "marker of the port left twice");
    expect_line(1, '{make_flush(2'd1, 2'd2)}, "marker of port 1");
    expect_line(2, '{make_flush(2'd2, 2'd0), make_report(2'd2, 16'd4)}, "marker and report on port 2");
    expect_line(3, '{}, "port outside the mask");
    `NBK_CHECK_EQ(hold_active, 1'b1, "hold until the release");

    release_hold(4'b0111);
    cycles(1000);
    expect_line(2, '{make_flush(2'd2, 2'd0), make_report(2'd2, 16'd4), make_reply(32'h7)},
                "release reply");
    rx_locked = 4'b1111;
  endtask

  // A marker still waiting at the release is dropped, on every port
  task automatic test_markers_dropped();
    reset_dut();
    write_route(4'b0111, 1'b0);
    cycles(4);
    far_xoff  = 4'b0011;
    rx_locked = 4'b1110;
    cycles(10);
    rx_locked = 4'b1100;
    cycles(800);
    expect_line(2, '{make_report(2'd2, 16'd2)}, "report on the newest port");
    release_hold(4'b0111);
    cycles(800);
    far_xoff  = 4'b0000;
    rx_locked = 4'b1111;
    cycles(1500);
    expect_line(0, '{}, "marker of port 0 dropped at the release");
    expect_line(1, '{}, "marker of port 1 dropped at the release");
    expect_line(2, '{make_report(2'd2, 16'd2), make_reply(32'h7)}, "release reply");
  endtask

  initial begin
    cycles(3);
    test_xoff_failover();
    test_group_failover();
    test_back_to_back();
    test_markers_dropped();
    `NBK_FINISH;
  end

endmodule
