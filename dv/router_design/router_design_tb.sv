// Directed router test: bootstrap, routing, commands, flow control, WRR,
// hold, failover, port reset, a packet waiting through a failover, and the
// loss markers of delta coding (+test=<name>)
module nbk_router_design_tb;

  import nbk_tb_pkg::*;
  `include "nbk_tb.svh"
  `include "nbk_defs.vh"

  typedef struct packed {
    logic [63:0] data;
    logic [1:0]  kind;
  } packet_t;

  typedef struct packed {
    logic [63:0] data;
    logic [1:0]  kind;
    logic        port_valid;
    logic [1:0]  port;
    logic        mark;
  } local_t;

  typedef struct packed {
    logic [63:0] data;
    logic [1:0]  port;
  } command_t;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #5 clk = ~clk;

  // DUT signals
  logic [  3:0] rx_sop_valid = '0;
  logic [  7:0] rx_sop_kind = '0;
  logic [  3:0] rx_pkt_valid = '0;
  logic [255:0] rx_pkt_data = '0;
  logic [  7:0] rx_pkt_kind = '0;
  logic [  3:0] rx_pkt_crc_ok = '0;
  logic [  3:0] rx_pkt_abort = '0;
  logic [  3:0] rx_locked = 4'hF;
  logic [  3:0] port_rst = '0;
  logic [  3:0] rx_sop_lost = '0;
  logic         mode_delta = 1'b0;
  logic [  3:0] m_tx_valid;
  logic [  3:0] m_tx_ready = 4'hF;
  logic [  3:0] m_tx_pending;
  logic [255:0] m_tx_data;
  logic [  7:0] m_tx_kind;
  logic [  3:0] fc_xoff;
  logic [  3:0] fc_resend;
  logic         s_local_valid;
  logic         s_local_ready;
  logic [ 63:0] s_local_data;
  logic [  1:0] s_local_kind;
  logic         s_local_port_valid;
  logic [  1:0] s_local_port;
  logic         s_local_hold_mark;
  logic         m_cmd_valid;
  logic         m_cmd_ready = 1'b1;
  logic [ 63:0] m_cmd_data;
  logic [  1:0] m_cmd_port;
  logic [  6:0] chip_id = NBK_CHIP_ID_DEFAULT;
  logic [  3:0] failover_mask = '0;
  logic         hold = 1'b0;
  logic         route_write = 1'b0;
  logic [  3:0] command_mask = '0;
  logic [  3:0] cmd_enable = 4'hF;
  logic [ 31:0] weight = NBK_RST_WEIGHT;
  logic [  4:0] hop_limit = 5'd31;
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

  nbk_router dut (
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
      .rx_sop_lost        (rx_sop_lost),
      .mode_delta         (mode_delta),
      .m_tx_valid         (m_tx_valid),
      .m_tx_ready         (m_tx_ready),
      .m_tx_pending       (m_tx_pending),
      .m_tx_data          (m_tx_data),
      .m_tx_kind          (m_tx_kind),
      .fc_xoff            (fc_xoff),
      .fc_resend          (fc_resend),
      .s_local_valid      (s_local_valid),
      .s_local_ready      (s_local_ready),
      .s_local_data       (s_local_data),
      .s_local_kind       (s_local_kind),
      .s_local_port_valid (s_local_port_valid),
      .s_local_port       (s_local_port),
      .s_local_hold_mark  (s_local_hold_mark),
      .m_cmd_valid        (m_cmd_valid),
      .m_cmd_ready        (m_cmd_ready),
      .m_cmd_data         (m_cmd_data),
      .m_cmd_port         (m_cmd_port),
      .chip_id            (chip_id),
      .failover_mask      (failover_mask),
      .hold               (hold),
      .route_write        (route_write),
      .command_mask       (command_mask),
      .cmd_enable         (cmd_enable),
      .weight             (weight),
      .hop_limit          (hop_limit),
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

  nbk_tb_watchdog #(.DEFAULT_CYCLES(400000)) u_watchdog (.clk(clk));

  // Reference CRC, one bit at a time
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

  function automatic logic [63:0] make_packet(input logic [1:0] kind, input logic [4:0] hop,
                                              input logic [6:0] chip, input logic [43:0] body);
    logic [55:0] header = {hop, chip, body};
    return {header, crc_bits({70'd0, kind, header}, 58)};
  endfunction

  function automatic logic [63:0] with_hop(input logic [1:0] kind, input logic [63:0] packet,
                                           input logic [4:0] hop);
    return make_packet(kind, hop, packet[58:52], packet[51:8]);
  endfunction

  function automatic logic [63:0] make_command(input logic [4:0] hop, input logic [6:0] chip,
                                               input logic [7:0] address, input logic [31:0] value);
    return make_packet(NBK_KIND_CTRL, hop, chip, {NBK_SUB_COMMAND, 1'b1, address, value});
  endfunction

  function automatic logic [63:0] make_hit(input logic [4:0] hop, input logic [6:0] chip,
                                           input logic [15:0] tag);
    return make_packet(NBK_KIND_HIT, hop, chip, {6'd5, 8'd0, tag, 14'd0});
  endfunction

  // Transmitter models
  packet_t tx_seen[4][$];
  always @(posedge clk) begin
    for (int port = 0; port < 4; port++) begin
      if (!rst && m_tx_valid[port] && m_tx_ready[port]) begin
        tx_seen[port].push_back({m_tx_data[port*64+:64], m_tx_kind[port*2+:2]});
      end
    end
  end

  // Configuration model
  command_t command_seen[$];
  always @(posedge clk) begin
    if (!rst && m_cmd_valid && m_cmd_ready) command_seen.push_back({m_cmd_data, m_cmd_port});
  end

  // Event counters
  int crc_errors[4];
  int overflows [4];
  int hop_kills [4];
  int resends   [4];
  int changes;
  int failovers;
  always @(posedge clk) begin
    if (!rst) begin
      for (int port = 0; port < 4; port++) begin
        crc_errors[port] += crc_error_event[port];
        overflows[port] += fifo_overflow_event[port];
        hop_kills[port] += hop_kill_event[port];
        resends[port] += fc_resend[port];
      end
      changes += upstream_change;
      failovers += failover_event;
    end
  end

  // Local source, behaving like the packet builder: it offers a packet only
  // while ready is high, replies first, and holds data back while a reply
  // is due
  local_t local_replies    [$];
  local_t local_data       [$];
  logic   local_from_reply;
  bit     reply_due = 0;

  always @(posedge clk) begin
    if (!rst && s_local_valid && s_local_ready) begin
      if (local_from_reply) void'(local_replies.pop_front());
      else void'(local_data.pop_front());
    end
  end

  initial begin
    s_local_valid      = 1'b0;
    s_local_data       = '0;
    s_local_kind       = '0;
    s_local_port_valid = 1'b0;
    s_local_port       = '0;
    s_local_hold_mark  = 1'b0;
    local_from_reply   = 1'b0;
    forever begin
      @(posedge clk);
      #1;
      s_local_valid = 1'b0;
      if (s_local_ready && local_replies.size() != 0) begin
        {s_local_data, s_local_kind, s_local_port_valid, s_local_port, s_local_hold_mark} =
            local_replies[0];
        local_from_reply = 1'b1;
        s_local_valid = 1'b1;
      end else if (s_local_ready && !reply_due && local_data.size() != 0) begin
        {s_local_data, s_local_kind, s_local_port_valid, s_local_port, s_local_hold_mark} =
            local_data[0];
        local_from_reply = 1'b0;
        s_local_valid = 1'b1;
      end
    end
  end

  // Stimulus helpers
  task automatic cycles(input int count);
    repeat (count) @(posedge clk);
    #1;
  endtask

  task automatic rx_sop(input int port);
    rx_sop_valid[port] = 1'b1;
    cycles(1);
    rx_sop_valid[port] = 1'b0;
  endtask

  task automatic rx_end(input int port, input logic [63:0] data, input logic [1:0] kind,
                        input bit crc_ok);
    rx_pkt_valid[port]       = 1'b1;
    rx_pkt_data[port*64+:64] = data;
    rx_pkt_kind[port*2+:2]   = kind;
    rx_pkt_crc_ok[port]      = crc_ok;
    cycles(1);
    rx_pkt_valid[port] = 1'b0;
  endtask

  task automatic rx_packet(input int port, input logic [63:0] data, input logic [1:0] kind,
                           input bit crc_ok = 1);
    rx_sop(port);
    cycles(3);
    rx_end(port, data, kind, crc_ok);
    cycles(1);
  endtask

  task automatic write_route(input logic [3:0] mask, input logic hold_value);
    failover_mask = mask;
    hold          = hold_value;
    route_write   = 1'b1;
    cycles(1);
    route_write = 1'b0;
  endtask

  task automatic expect_tx(input int port, input logic [63:0] data, input logic [1:0] kind,
                           input string what, input int limit = 200);
    int waited = 0;
    while (tx_seen[port].size() == 0 && waited < limit) begin
      cycles(1);
      waited++;
    end
    if (tx_seen[port].size() == 0) begin
      `NBK_ERROR($sformatf("%s: nothing sent on port %0d", what, port));
    end else begin
      packet_t seen = tx_seen[port].pop_front();
      `NBK_CHECK_EQ(seen.data, data, $sformatf("%s: data on port %0d", what, port));
      `NBK_CHECK_EQ(seen.kind, kind, $sformatf("%s: kind on port %0d", what, port));
    end
  endtask

  task automatic expect_command(input logic [63:0] data, input logic [1:0] port, input string what);
    int waited = 0;
    while (command_seen.size() == 0 && waited < 100) begin
      cycles(1);
      waited++;
    end
    if (command_seen.size() == 0) begin
      `NBK_ERROR($sformatf("%s: no command reached configuration", what));
    end else begin
      command_t seen = command_seen.pop_front();
      `NBK_CHECK_EQ(seen.data, data, $sformatf("%s: command data", what));
      `NBK_CHECK_EQ(seen.port, port, $sformatf("%s: command port", what));
    end
  endtask

  task automatic expect_quiet(input string what);
    for (int port = 0; port < 4; port++) begin
      `NBK_CHECK_EQ(tx_seen[port].size(), 0, $sformatf("%s: extra packets on port %0d", what, port
                    ));
      tx_seen[port].delete();
    end
    `NBK_CHECK_EQ(command_seen.size(), 0, $sformatf("%s: extra commands", what));
    command_seen.delete();
  endtask

  function automatic local_t local_packet(input logic [63:0] data, input logic [1:0] kind,
                                          input logic port_valid = 0, input logic [1:0] port = 0,
                                          input logic mark = 0);
    return {data, kind, port_valid, port, mark};
  endfunction

  function automatic logic [63:0] make_reply(input logic [7:0] address, input logic [31:0] value);
    return make_packet(NBK_KIND_CTRL, 5'd0, chip_id, {NBK_SUB_REPLY, address, value, 1'b0});
  endfunction

  // Reference check of the CRC function: CRC-8 of "123456789" is F4
  task automatic check_reference_crc();
    `NBK_CHECK_EQ(crc_bits({56'd0, 72'h313233343536373839}, 72), 8'hF4, "reference CRC");
  endtask

  // Phases
  task automatic phase_bootstrap();
    logic [63:0] command = make_command(5'd0, NBK_CHIP_ID_DEFAULT, NBK_REG_CHIP_ID, 32'd5);
    logic [63:0] reply = make_reply(NBK_REG_CHIP_ID, 32'd5);
    logic [63:0] hit = make_hit(5'd0, 7'd9, 16'h1111);
    rx_packet(2, command, NBK_KIND_CTRL);
    expect_command(command, 2'd2, "default ID command");
    local_replies.push_back(local_packet(reply, NBK_KIND_CTRL, 1'b1, 2'd2));
    expect_tx(2, reply, NBK_KIND_CTRL, "bootstrap reply");
    local_data.push_back(local_packet(make_hit(5'd0, 7'd126, 16'h2222), NBK_KIND_HIT));
    rx_packet(1, hit, NBK_KIND_HIT);
    cycles(20);
    `NBK_CHECK_EQ(local_data.size(), 0, "unrouted local packet taken");
    `NBK_CHECK_EQ(fifo_level[4+:4], 4'd1, "data FIFO level before routing");
    `NBK_CHECK_EQ(upstream_valid, 1'b0, "no upstream yet");
    expect_quiet("bootstrap");

    chip_id = 7'd5;
    write_route(4'b0101, 1'b0);
    cycles(3);
    `NBK_CHECK_EQ(upstream_valid, 1'b1, "upstream selected");
    `NBK_CHECK_EQ(upstream_port, 2'd0, "upstream port");
    expect_tx(0, with_hop(NBK_KIND_HIT, hit, 5'd1), NBK_KIND_HIT, "queued packet after routing");
    `NBK_CHECK_EQ(changes, 0, "first selection is not a change");
    expect_quiet("routing");
  endtask

  task automatic phase_forwarding();
    logic [63:0] packet;
    hop_limit = 5'd3;
    for (int port = 1; port < 4; port++) begin
      packet = make_hit(5'(port - 1), 7'(20 + port), 16'(port));
      rx_packet(port, packet, NBK_KIND_HIT);
      expect_tx(0, with_hop(NBK_KIND_HIT, packet, 5'(port)), NBK_KIND_HIT, "forwarded hit");
    end
    packet = make_packet(NBK_KIND_TAG, 5'd2, 7'd30, 44'h12345678901);
    rx_packet(3, packet, NBK_KIND_TAG);
    expect_tx(0, with_hop(NBK_KIND_TAG, packet, 5'd3), NBK_KIND_TAG, "forwarded tagged hit");

    rx_packet(2, make_hit(5'd3, 7'd31, 16'h3333), NBK_KIND_HIT);
    cycles(5);
    `NBK_CHECK_EQ(hop_kills[2], 1, "hop limit kill");
    rx_packet(1, make_hit(5'd0, 7'd32, 16'h4444), NBK_KIND_HIT, 0);
    cycles(5);
    `NBK_CHECK_EQ(crc_errors[1], 1, "CRC error counted");
    `NBK_CHECK_EQ(fifo_level[4+:4], 4'd0, "CRC error releases the slot");
    hop_limit = 5'd31;
    expect_quiet("forwarding");
  endtask

  task automatic phase_commands();
    logic [63:0] own = make_command(5'd0, 7'd5, NBK_REG_SCRATCH, 32'hA5A5);
    logic [63:0] other = make_command(5'd1, 7'd9, NBK_REG_SCRATCH, 32'h5A5A);
    logic [63:0] broadcast = make_command(5'd0, NBK_CHIP_ID_BROADCAST, NBK_REG_MODE, 32'd1);
    logic [63:0] old = make_command(5'd3, 7'd9, NBK_REG_SCRATCH, 32'h1);
    logic [63:0] copy;
    command_mask = 4'b1011;
    cmd_enable   = 4'b0001;

    rx_packet(0, own, NBK_KIND_CTRL);
    expect_command(own, 2'd0, "own command");

    // A flooded command stays queued until every transmitter has taken it
    m_tx_ready[3] = 1'b0;
    rx_packet(0, other, NBK_KIND_CTRL);
    copy = with_hop(NBK_KIND_CTRL, other, 5'd2);
    expect_tx(1, copy, NBK_KIND_CTRL, "flooded command");
    cycles(10);
    `NBK_CHECK_EQ(cmdq_level[0+:3], 3'd1, "flooded command queued while a transmitter is busy");
    m_tx_ready[3] = 1'b1;
    expect_tx(3, copy, NBK_KIND_CTRL, "flooded command");
    cycles(3);
    `NBK_CHECK_EQ(cmdq_level[0+:3], 3'd0, "flooded command leaves after the last transmitter");

    rx_packet(0, broadcast, NBK_KIND_CTRL);
    expect_command(broadcast, 2'd0, "broadcast executed");
    copy = with_hop(NBK_KIND_CTRL, broadcast, 5'd1);
    expect_tx(1, copy, NBK_KIND_CTRL, "broadcast flooded");
    expect_tx(3, copy, NBK_KIND_CTRL, "broadcast flooded");

    rx_packet(2, own, NBK_KIND_CTRL);
    cycles(10);
    `NBK_CHECK_EQ(fifo_level[8+:4], 4'd0, "command on a disabled port dropped");

    hop_limit = 5'd3;
    rx_packet(0, old, NBK_KIND_CTRL);
    cycles(10);
    `NBK_CHECK_EQ(hop_kills[0], 1, "command killed by the hop limit");
    hop_limit   = 5'd31;

    // A command stays queued until configuration takes it
    m_cmd_ready = 1'b0;
    rx_packet(0, own, NBK_KIND_CTRL);
    cycles(10);
    `NBK_CHECK_EQ(cmdq_level[0+:3], 3'd1, "command waits in its queue");
    m_cmd_ready = 1'b1;
    expect_command(own, 2'd0, "command after a stall");
    cycles(3);
    `NBK_CHECK_EQ(cmdq_level[0+:3], 3'd0, "command queue empty");
    expect_quiet("commands");
  endtask

  task automatic phase_flow_control();
    int level;
    m_tx_ready[0] = 1'b0;
    // Nothing is offered to a busy transmitter, so every packet stays queued
    for (int index = 0; index < 8; index++) begin
      rx_sop(2);
      cycles(1);
      level = index + 1;
      `NBK_CHECK_EQ(fifo_level[8+:4], 4'(level), $sformatf("level after SOP %0d", index + 1));
      `NBK_CHECK_EQ(fc_xoff[2], (level >= 6), $sformatf("XOFF after SOP %0d", index + 1));
      `NBK_CHECK_EQ(resends[2], (index >= 6) ? index - 5 : 0, "resend per SOP while XOFF");
      `NBK_CHECK_EQ(m_tx_valid[0], 1'b0, "no offer while the transmitter is busy");
      rx_end(2, make_hit(5'd0, 7'd40, 16'(index)), NBK_KIND_HIT, 1'b1);
      cycles(1);
    end
    `NBK_CHECK_EQ(fifo_level[8+:4], 4'd8, "FIFO full");
    `NBK_CHECK_EQ(overflows[2], 0, "no overflow yet");
    rx_packet(2, make_hit(5'd0, 7'd40, 16'd99), NBK_KIND_HIT);
    cycles(2);
    `NBK_CHECK_EQ(overflows[2], 1, "overflow at a full FIFO");
    // Drain one packet at a time, XON again at 4
    for (int index = 0; index < 8; index++) begin
      m_tx_ready[0] = 1'b1;
      cycles(1);
      m_tx_ready[0] = 1'b0;
      cycles(2);
      `NBK_CHECK_EQ(fifo_level[8+:4], 4'(7 - index), "level while draining");
      `NBK_CHECK_EQ(fc_xoff[2], (fifo_level[8+:4] > 4'd4), $sformatf(
                    "receive state at level %0d", fifo_level[8+:4]));
    end
    `NBK_CHECK_EQ(tx_seen[0].size(), 8, "drained packets");
    for (int index = 0; index < 8; index++) begin
      logic [63:0] expected = make_hit(5'd0, 7'd40, 16'(index));
      `NBK_CHECK_EQ(tx_seen[0][index].data, with_hop(NBK_KIND_HIT, expected, 5'd1), "drain order");
    end
    tx_seen[0].delete();
    rx_sop(3);
    cycles(1);
    `NBK_CHECK_EQ(fifo_level[12+:4], 4'd1, "SOP reserves");
    rx_pkt_abort[3] = 1'b1;
    cycles(1);
    rx_pkt_abort[3] = 1'b0;
    cycles(1);
    `NBK_CHECK_EQ(fifo_level[12+:4], 4'd0, "abort releases");
    // Commands on the upstream port go to the command queue
    cmd_enable  = 4'b0001;
    m_cmd_ready = 1'b0;
    for (int index = 0; index < 2; index++) begin
      rx_packet(0, make_command(5'd0, 7'd5, NBK_REG_SCRATCH, 32'(index)), NBK_KIND_CTRL);
    end
    cycles(1);
    `NBK_CHECK_EQ(cmdq_level[0+:3], 3'd2, "two commands queued");
    `NBK_CHECK_EQ(fc_xoff[0], 1'b1, "XOFF at two commands");
    m_cmd_ready = 1'b1;
    cycles(20);
    `NBK_CHECK_EQ(fc_xoff[0], 1'b0, "XON after the commands");
    command_seen.delete();
    m_tx_ready[0] = 1'b1;
    cycles(10);
    tx_seen[0].delete();
    expect_quiet("flow control");
  endtask

  // Weighted round-robin with every input backlogged, against a model
  task automatic phase_wrr();
    int          remaining[5];
    int          current;
    int          credit;
    int          expected;
    int          source;
    int          step;
    logic [63:0] packet;
    weight    = {8'd2, 8'd0, 8'd3, 8'd1};
    remaining = '{4, 0, 5, 6, 6};
    // Port 1 first, taken at once, which starts a turn of port 1
    rx_packet(1, make_hit(5'd0, 7'd1, 16'h0100), NBK_KIND_HIT);
    expect_tx(0, with_hop(NBK_KIND_HIT, make_hit(5'd0, 7'd1, 16'h0100), 5'd1), NBK_KIND_HIT,
              "WRR first pick");
    m_tx_ready[0] = 1'b0;
    for (int index = 1; index < 7; index++) begin
      for (int port = 1; port < 4; port++) begin
        if (port != 1 || index < 6) begin
          rx_packet(port, make_hit(5'd0, 7'(port), 16'(port * 256 + index)), NBK_KIND_HIT);
        end
      end
    end
    for (int index = 0; index < 4; index++) begin
      local_data.push_back(local_packet(make_hit(5'd0, 7'd5, 16'(index)), NBK_KIND_HIT));
    end
    cycles(10);
    // Model state after the first pick of port 1 (weight 3)
    current = 2;
    credit  = 2;
    for (step = 0; step < 21; step++) begin
      m_tx_ready[0] = 1'b1;
      cycles(1);
      m_tx_ready[0] = 1'b0;
      cycles(4);
      if (tx_seen[0].size() != 1) begin
        `NBK_ERROR($sformatf("WRR step %0d: %0d packets", step, tx_seen[0].size()));
        break;
      end
      packet = tx_seen[0].pop_front().data;
      source = (packet[58:52] == 7'd5) ? 0 : int'(packet[58:52]) + 1;
      if (remaining[current] != 0 && credit != 0) begin
        credit--;
      end else begin
        for (int offset = 1; offset <= 5; offset++) begin
          if (remaining[(current+offset)%5] != 0) begin
            current = (current + offset) % 5;
            break;
          end
        end
        credit = (current == 0) ? 0 : int'(weight[(current-1)*8+:8]);
        if (credit != 0) credit--;
      end
      expected = current;
      remaining[current]--;
      `NBK_CHECK_EQ(source, expected, $sformatf("WRR step %0d source", step));
    end
    m_tx_ready[0] = 1'b1;
    cycles(20);
    `NBK_CHECK_EQ(tx_seen[0].size(), 0, "WRR drained");
    weight = NBK_RST_WEIGHT;
    expect_quiet("wrr");
  endtask

  task automatic phase_hold();
    logic [63:0] mark = make_reply(NBK_REG_ROUTE, 32'h101);
    logic [63:0] release_reply = make_reply(NBK_REG_ROUTE, 32'h001);
    logic [63:0] earlier = make_hit(5'd0, 7'd5, 16'hB0);
    logic [63:0] waiting = make_hit(5'd0, 7'd5, 16'hB1);
    logic [63:0] downstream = make_hit(5'd0, 7'd44, 16'hB2);
    cmd_enable = 4'b0001;
    write_route(4'b0001, 1'b1);
    local_data.push_back(local_packet(earlier, NBK_KIND_HIT));
    cycles(2);
    local_replies.push_back(local_packet(mark, NBK_KIND_CTRL, 1'b0, 2'd0, 1'b1));
    expect_tx(0, earlier, NBK_KIND_HIT, "packet before the hold mark");
    expect_tx(0, mark, NBK_KIND_CTRL, "hold mark");
    cycles(2);
    `NBK_CHECK_EQ(hold_active, 1'b1, "hold active after the mark");
    rx_packet(1, downstream, NBK_KIND_HIT);
    local_data.push_back(local_packet(waiting, NBK_KIND_HIT));
    cycles(50);
    `NBK_CHECK_EQ(tx_seen[0].size(), 0, "nothing upstream while held");
    // Release: the reply reaches the local input a few cycles after the
    // write, and data already waiting there must not pass it
    write_route(4'b0001, 1'b0);
    cycles(3);
    local_replies.push_back(local_packet(release_reply, NBK_KIND_CTRL));
    expect_tx(0, release_reply, NBK_KIND_CTRL, "release reply first");
    `NBK_CHECK_EQ(hold_active, 1'b0, "hold released");
    cycles(10);
    `NBK_CHECK_EQ(tx_seen[0].size(), 2, "held packets after the reply");
    if (tx_seen[0].size() == 2) begin
      `NBK_CHECK((tx_seen[0][0].data == waiting && tx_seen[0][1].data == with_hop(
                 NBK_KIND_HIT, downstream, 5'd1
                 )) || (tx_seen[0][1].data == waiting && tx_seen[0][0].data == with_hop(
                 NBK_KIND_HIT, downstream, 5'd1)), "held packets after the reply");
      tx_seen[0].delete();
    end
    expect_quiet("hold");
  endtask

  task automatic phase_route_change();
    logic [63:0] packet = make_hit(5'd0, 7'd50, 16'hC0);
    int          earlier = changes;
    write_route(4'b0100, 1'b0);
    cycles(3);
    `NBK_CHECK_EQ(upstream_port, 2'd2, "route change port");
    `NBK_CHECK_EQ(changes, earlier + 1, "route change pulse");
    `NBK_CHECK_EQ({upstream_old, upstream_new}, {2'd0, 2'd2}, "route change ports");
    rx_packet(1, packet, NBK_KIND_HIT);
    expect_tx(2, with_hop(NBK_KIND_HIT, packet, 5'd1), NBK_KIND_HIT, "data on the new port");
    // Upstream traffic only comes from the upstream port's neighbours
    rx_packet(2, packet, NBK_KIND_HIT);
    cycles(10);
    `NBK_CHECK_EQ(fifo_level[8+:4], 4'd0, "data from the upstream port dropped");
    expect_quiet("route change");
  endtask

  task automatic phase_failover();
    logic [63:0] flush;
    logic [63:0] report;
    logic [63:0] held = make_hit(5'd0, 7'd51, 16'hD0);
    logic [63:0] release_reply = make_reply(NBK_REG_ROUTE, 32'h00C);
    write_route(4'b1100, 1'b0);
    cycles(3);
    `NBK_CHECK_EQ(upstream_port, 2'd2, "failover start port");
    rx_locked[2] = 1'b0;
    cycles(3);
    `NBK_CHECK_EQ(upstream_port, 2'd3, "failover port");
    `NBK_CHECK_EQ(failovers, 1, "failover event");
    `NBK_CHECK_EQ(hold_active, 1'b1, "failover enters hold");
    flush = make_packet(NBK_KIND_CTRL, 5'd0, 7'd5, {NBK_SUB_FLUSH, 2'd2, 2'd3, 37'd0});
    report = make_packet(NBK_KIND_CTRL, 5'd0, 7'd5,
                         {NBK_SUB_ERROR, NBK_ERR_FAILOVER, 6'd3, 16'd1, 15'd0});
    expect_tx(2, flush, NBK_KIND_CTRL, "flush marker on the old port");
    expect_tx(3, report, NBK_KIND_CTRL, "FAILOVER report on the new port");
    rx_packet(1, held, NBK_KIND_HIT);
    cycles(30);
    `NBK_CHECK_EQ(tx_seen[3].size(), 0, "held after failover");
    reply_due = 1;
    write_route(4'b1100, 1'b0);
    cycles(1);
    local_replies.push_back(local_packet(release_reply, NBK_KIND_CTRL));
    reply_due = 0;
    expect_tx(3, release_reply, NBK_KIND_CTRL, "release reply after failover");
    expect_tx(3, with_hop(NBK_KIND_HIT, held, 5'd1), NBK_KIND_HIT, "held data after release");
    rx_locked[2] = 1'b1;
    expect_quiet("failover");
  endtask

  task automatic phase_port_reset();
    m_tx_ready[3] = 1'b0;
    rx_packet(1, make_hit(5'd0, 7'd60, 16'hE0), NBK_KIND_HIT);
    rx_packet(1, make_hit(5'd0, 7'd60, 16'hE1), NBK_KIND_HIT);
    rx_packet(1, make_hit(5'd0, 7'd60, 16'hE2), NBK_KIND_HIT);
    `NBK_CHECK_EQ(fifo_level[4+:4], 4'd3, "three queued behind a busy transmitter");
    port_rst[1] = 1'b1;
    cycles(2);
    `NBK_CHECK_EQ(fifo_level[4+:4], 4'd0, "port reset clears the FIFO");
    port_rst[1]   = 1'b0;
    m_tx_ready[3] = 1'b1;
    cycles(20);
    `NBK_CHECK_EQ(tx_seen[3].size(), 0, "nothing left of the cleared FIFO");
    rx_packet(1, make_hit(5'd0, 7'd60, 16'hE3), NBK_KIND_HIT);
    expect_tx(3, with_hop(NBK_KIND_HIT, make_hit(5'd0, 7'd60, 16'hE3), 5'd1), NBK_KIND_HIT,
              "packet after the reset");
    // A reset of the upstream port moves the route
    port_rst[3] = 1'b1;
    cycles(3);
    `NBK_CHECK_EQ(m_tx_valid[3], 1'b0, "nothing sent to a port in reset");
    `NBK_CHECK_EQ(upstream_port, 2'd2, "reset upstream port counts as unlocked");
    port_rst[3] = 1'b0;
    cycles(40);
    for (int port = 0; port < 4; port++) tx_seen[port].delete();
  endtask

  // A packet that waits for a busy transmitter at failover follows the route.
  // The flush marker that the old transmitter never took is dropped at the
  // release, so nothing at all reaches the old port.
  task automatic phase_waiting_packet();
    logic [63:0] report = make_packet(
        NBK_KIND_CTRL, 5'd0, 7'd5, {NBK_SUB_ERROR, NBK_ERR_FAILOVER, 6'd3, 16'd1, 15'd0}
    );
    logic [63:0] waiting = make_hit(5'd0, 7'd53, 16'hF0);
    logic [63:0] later = make_hit(5'd0, 7'd53, 16'hF1);
    logic [63:0] first_reply = make_reply(NBK_REG_ROUTE, 32'h00C);
    logic [63:0] second_reply = make_reply(NBK_REG_ROUTE, 32'h00C);

    // Leave the hold of the port reset phase, upstream stays on port 2
    reply_due = 1;
    write_route(4'b1100, 1'b0);
    cycles(1);
    local_replies.push_back(local_packet(first_reply, NBK_KIND_CTRL));
    reply_due = 0;
    expect_tx(2, first_reply, NBK_KIND_CTRL, "release reply before the waiting test");
    `NBK_CHECK_EQ(upstream_port, 2'd2, "upstream before the waiting test");

    m_tx_ready[2] = 1'b0;
    rx_packet(1, waiting, NBK_KIND_HIT);
    cycles(5);
    `NBK_CHECK_EQ(m_tx_valid[2], 1'b0, "waiting packet not offered to a busy transmitter");
    `NBK_CHECK_EQ(fifo_level[4+:4], 4'd1, "waiting packet stays in its FIFO");
    rx_locked[2] = 1'b0;
    cycles(3);
    `NBK_CHECK_EQ(upstream_port, 2'd3, "failover to port 3");
    `NBK_CHECK_EQ(hold_active, 1'b1, "failover enters hold");
    expect_tx(3, report, NBK_KIND_CTRL, "FAILOVER report on the new port");
    rx_packet(1, later, NBK_KIND_HIT);
    cycles(30);
    `NBK_CHECK_EQ(tx_seen[3].size(), 0, "held after failover");

    reply_due = 1;
    write_route(4'b1100, 1'b0);
    cycles(1);
    local_replies.push_back(local_packet(second_reply, NBK_KIND_CTRL));
    reply_due = 0;
    expect_tx(3, second_reply, NBK_KIND_CTRL, "release reply on the new port");
    expect_tx(3, with_hop(NBK_KIND_HIT, waiting, 5'd1), NBK_KIND_HIT,
              "waiting packet on the new port");
    expect_tx(3, with_hop(NBK_KIND_HIT, later, 5'd1), NBK_KIND_HIT, "later packet on the new port");
    m_tx_ready[2] = 1'b1;
    cycles(20);
    `NBK_CHECK_EQ(tx_seen[2].size(), 0, "flush marker dropped at the release");
    rx_locked[2] = 1'b1;
    expect_quiet("waiting packet");
  endtask


  // Loss markers. Expected streams are written out from the marker rules:
  // the class of the first loss, the count of every loss it stands for and
  // its place between the packets before and after the losses.
  function automatic logic [63:0] make_marker(input logic [3:0] class_value, input int port,
                                              input int count);
    return make_packet(NBK_KIND_CTRL, 5'd0, chip_id, {
                       NBK_SUB_ERROR, class_value, 6'(port), 16'(count), 1'b1, 14'd0});
  endfunction

  function automatic logic [63:0] hit_of(input int port, input int index);
    return make_hit(5'd0, 7'(40 + port), 16'(index));
  endfunction

  task automatic expect_hit(input int port, input int index, input string what);
    expect_tx(0, with_hop(NBK_KIND_HIT, hit_of(port, index), 5'd1), NBK_KIND_HIT, what);
  endtask

  task automatic expect_marker(input logic [3:0] class_value, input int port, input int count,
                               input string what);
    expect_tx(0, make_marker(class_value, port, count), NBK_KIND_CTRL, what);
  endtask

  task automatic send_hit(input int port, input int index, input bit crc_ok = 1);
    rx_packet(port, hit_of(port, index), NBK_KIND_HIT, crc_ok);
  endtask

  task automatic pulse_abort(input int port);
    rx_pkt_abort[port] = 1'b1;
    cycles(1);
    rx_pkt_abort[port] = 1'b0;
  endtask

  task automatic pulse_sop_lost(input int port);
    rx_sop_lost[port] = 1'b1;
    cycles(1);
    rx_sop_lost[port] = 1'b0;
  endtask

  task automatic release_upstream();
    m_tx_ready[0] = 1'b1;
    cycles(30);
  endtask

  // Chip 9 with port 0 upstream and delta coding on
  task automatic marker_setup();
    chip_id = 7'd9;
    cycles(2);
    write_route(4'b0001, 1'b0);
    cycles(3);
    `NBK_CHECK_EQ(upstream_port, 2'd0, "marker tests: upstream port");
    mode_delta = 1'b1;
    cycles(1);
  endtask

  task automatic test_marker_crc();
    `NBK_CHECK_EQ(make_marker(NBK_ERR_PACKET_CRC, 2, 1), 64'h009A810000C00077,
                  "the worked example of a loss marker");
    send_hit(2, 0);
    send_hit(2, 1, 0);
    send_hit(2, 2);
    expect_hit(2, 0, "packet before a bad CRC");
    expect_tx(0, 64'h009A810000C00077, NBK_KIND_CTRL, "marker of a bad CRC");
    expect_hit(2, 2, "packet after a bad CRC");
    `NBK_CHECK_EQ(crc_errors[2], 1, "CRC_ERR counts the loss");

    // Two losses before the marker is read
    m_tx_ready[0] = 1'b0;
    send_hit(2, 3, 0);
    send_hit(2, 4, 0);
    cycles(2);
    `NBK_CHECK_EQ(fifo_level[8+:4], 4'd1, "one marker for two losses");
    release_upstream();
    expect_marker(NBK_ERR_PACKET_CRC, 2, 2, "marker of two bad CRCs");
    `NBK_CHECK_EQ(crc_errors[2], 3, "CRC_ERR counts every loss");
    expect_quiet("bad CRC");
  endtask

  task automatic test_marker_abort();
    m_tx_ready[0] = 1'b0;
    send_hit(1, 0);
    rx_sop(1);
    cycles(2);
    pulse_abort(1);
    cycles(1);
    `NBK_CHECK_EQ(fifo_level[4+:4], 4'd2, "marker in the cut packet's slot");
    send_hit(1, 1);

    // Cut by the next start-of-packet, whose packet completes
    rx_sop(1);
    cycles(2);
    rx_sop_valid[1] = 1'b1;
    rx_pkt_abort[1] = 1'b1;
    cycles(1);
    rx_sop_valid[1] = 1'b0;
    rx_pkt_abort[1] = 1'b0;
    cycles(2);
    `NBK_CHECK_EQ(fifo_level[4+:4], 4'd5, "marker and a new reservation");
    rx_end(1, hit_of(1, 2), NBK_KIND_HIT, 1'b1);
    cycles(1);
    release_upstream();
    expect_hit(1, 0, "packet before a cut");
    expect_marker(NBK_ERR_PACKET_ABORT, 1, 1, "marker of a cut packet");
    expect_hit(1, 1, "packet before a cut by a start-of-packet");
    expect_marker(NBK_ERR_PACKET_ABORT, 1, 1, "marker of a packet cut by a start-of-packet");
    expect_hit(1, 2, "packet that cut the one before");
    expect_quiet("abort");
  endtask

  task automatic test_marker_hop_kill();
    hop_limit = 5'd2;
    send_hit(3, 0);
    rx_packet(3, make_hit(5'd2, 7'd43, 16'd1), NBK_KIND_HIT);
    send_hit(3, 2);
    expect_hit(3, 0, "packet before a hop kill");
    expect_marker(NBK_ERR_HOP_KILL, 3, 1, "marker of a hop kill");
    expect_hit(3, 2, "packet after a hop kill");
    `NBK_CHECK_EQ(hop_kills[3], 1, "HOP_KILL counted");
    hop_limit = 5'd31;
    expect_quiet("hop kill");
  endtask

  task automatic test_marker_coalesce();
    m_tx_ready[0] = 1'b0;
    send_hit(1, 0);
    send_hit(1, 1, 0);
    rx_sop(1);
    cycles(2);
    pulse_abort(1);
    cycles(2);
    pulse_sop_lost(1);
    pulse_sop_lost(1);
    cycles(2);
    `NBK_CHECK_EQ(fifo_level[4+:4], 4'd2, "one packet and one marker");
    send_hit(1, 2);
    pulse_sop_lost(1);
    cycles(2);
    `NBK_CHECK_EQ(fifo_level[4+:4], 4'd4, "a new marker after a stored packet");
    release_upstream();
    expect_hit(1, 0, "packet before the losses");
    expect_marker(NBK_ERR_PACKET_CRC, 1, 4, "losses in a row, class of the first");
    expect_hit(1, 2, "packet between the markers");
    expect_marker(NBK_ERR_CODE, 1, 1, "loss after a stored packet");

    // A loss in the cycle that reads the marker starts a new one
    m_tx_ready[0] = 1'b0;
    send_hit(1, 3, 0);
    cycles(2);
    `NBK_CHECK_EQ(fifo_level[4+:4], 4'd1, "marker alone in the FIFO");
    m_tx_ready[0]   = 1'b1;
    rx_sop_lost[1] = 1'b1;
    cycles(1);
    m_tx_ready[0]   = 1'b0;
    rx_sop_lost[1] = 1'b0;
    `NBK_CHECK_EQ(tx_seen[0].size(), 1, "marker read in the cycle of the loss");
    cycles(2);
    `NBK_CHECK_EQ(fifo_level[4+:4], 4'd1, "new marker after the read");
    release_upstream();
    expect_marker(NBK_ERR_PACKET_CRC, 1, 1, "marker read in the cycle of a loss");
    expect_marker(NBK_ERR_CODE, 1, 1, "loss in the cycle of the read");

    // The count saturates
    m_tx_ready[0] = 1'b0;
    send_hit(1, 4, 0);
    rx_sop_lost[1] = 1'b1;
    cycles(70000);
    rx_sop_lost[1] = 1'b0;
    cycles(2);
    `NBK_CHECK_EQ(fifo_level[4+:4], 4'd1, "one marker for 70001 losses");
    release_upstream();
    expect_marker(NBK_ERR_PACKET_CRC, 1, 65535, "saturated count");
    expect_quiet("coalescing");
  endtask

  task automatic fill_fifo(input int port, input int first, input int count);
    for (int index = 0; index < count; index++) send_hit(port, first + index);
  endtask

  task automatic test_marker_full();
    m_tx_ready[0] = 1'b0;
    fill_fifo(2, 0, 8);
    `NBK_CHECK_EQ(fifo_level[8+:4], 4'd8, "FIFO full");
    send_hit(2, 100);
    send_hit(2, 101);
    pulse_sop_lost(2);
    cycles(2);
    `NBK_CHECK_EQ(overflows[2], 2, "FIFO_OVERFLOW counts both");
    `NBK_CHECK_EQ(fifo_level[8+:4], 4'd8, "no slot for a pending loss");

    // One packet leaves, and the pending loss takes its slot next cycle
    m_tx_ready[0] = 1'b1;
    cycles(1);
    m_tx_ready[0] = 1'b0;
    `NBK_CHECK_EQ(fifo_level[8+:4], 4'd7, "one slot free");
    cycles(1);
    `NBK_CHECK_EQ(fifo_level[8+:4], 4'd8, "pending marker written");
    send_hit(2, 102);
    `NBK_CHECK_EQ(overflows[2], 3, "full again behind the marker");
    release_upstream();
    for (int index = 0; index < 8; index++) expect_hit(2, index, "packet before the overflow");
    expect_marker(NBK_ERR_FIFO_OVERFLOW, 2, 4, "pending marker, class of its first loss");
    expect_quiet("full FIFO");

    // A packet without reservation that ends as the pending loss is written
    m_tx_ready[0] = 1'b0;
    fill_fifo(2, 10, 8);
    send_hit(2, 103);
    rx_sop(2);
    cycles(1);
    m_tx_ready[0] = 1'b1;
    cycles(1);
    m_tx_ready[0] = 1'b0;
    rx_end(2, hit_of(2, 104), NBK_KIND_HIT, 1'b1);
    cycles(2);
    `NBK_CHECK_EQ(overflows[2], 5, "packet at the marker's slot overflows");
    `NBK_CHECK_EQ(fifo_level[8+:4], 4'd8, "marker took the free slot");
    release_upstream();
    for (int index = 10; index < 18; index++) expect_hit(2, index, "packet before the overflow");
    expect_marker(NBK_ERR_FIFO_OVERFLOW, 2, 2, "marker with the packet that ended beside it");
    expect_quiet("packet beside a pending marker");

    // A loss with its own slot while a loss is pending
    m_tx_ready[0] = 1'b0;
    fill_fifo(2, 20, 7);
    rx_sop(2);
    cycles(1);
    `NBK_CHECK_EQ(fifo_level[8+:4], 4'd8, "last slot reserved");
    pulse_sop_lost(2);
    cycles(2);
    rx_end(2, hit_of(2, 27), NBK_KIND_HIT, 1'b0);
    cycles(2);
    `NBK_CHECK_EQ(fifo_level[8+:4], 4'd8, "marker in the reserved slot");
    release_upstream();
    for (int index = 20; index < 27; index++) expect_hit(2, index, "packet before the losses");
    expect_marker(NBK_ERR_CODE, 2, 2, "own slot with the pending count and class");
    expect_quiet("own slot while pending");
  endtask

  task automatic test_marker_sop_lost();
    send_hit(3, 0);
    pulse_sop_lost(3);
    cycles(3);
    send_hit(3, 1);
    expect_hit(3, 0, "packet before a lost start-of-packet");
    expect_marker(NBK_ERR_CODE, 3, 1, "marker of a lost start-of-packet");
    expect_hit(3, 1, "packet after a lost start-of-packet");
    expect_quiet("lost start-of-packet");
  endtask

  task automatic test_marker_lock();
    m_tx_ready[0] = 1'b0;
    send_hit(1, 0);
    rx_sop(1);
    cycles(2);
    rx_locked[1] = 1'b0;
    cycles(1);
    pulse_abort(1);
    cycles(5);
    rx_locked[1] = 1'b1;
    cycles(5);
    send_hit(1, 1);
    rx_locked[1] = 1'b0;
    cycles(5);
    rx_locked[1] = 1'b1;
    cycles(5);
    send_hit(1, 2);
    release_upstream();
    expect_hit(1, 0, "packet before the loss of lock");
    expect_marker(NBK_ERR_LOCK_LOST, 1, 2, "loss of lock with a packet open");
    expect_hit(1, 1, "packet after the relock");
    expect_marker(NBK_ERR_LOCK_LOST, 1, 1, "loss of lock outside a packet");
    expect_hit(1, 2, "packet after the second relock");
    expect_quiet("loss of lock");
  endtask

  task automatic soft_reset(input int port, input int length);
    port_rst[port] = 1'b1;
    cycles(length);
    `NBK_CHECK_EQ(fifo_level[port*4+:4], 4'd0, "FIFO empty in the reset");
    port_rst[port] = 1'b0;
    `NBK_CHECK_EQ(fifo_level[port*4+:4], 4'd0, "nothing written in the reset");
    cycles(1);
    `NBK_CHECK_EQ(fifo_level[port*4+:4], 4'd1, "marker in the first cycle after the reset");
  endtask

  task automatic test_marker_reset();
    m_tx_ready[0] = 1'b0;
    fill_fifo(2, 0, 3);
    soft_reset(2, 3);
    release_upstream();
    expect_marker(NBK_ERR_LOCK_LOST, 2, 3, "reset with three stored packets");
    expect_quiet("reset with packets");

    soft_reset(2, 1);
    release_upstream();
    expect_marker(NBK_ERR_LOCK_LOST, 2, 0, "reset of an empty FIFO");
    expect_quiet("reset of an empty FIFO");

    // Markers and a pending loss are discarded, a reservation counts, and
    // losses during the reset are not counted
    m_tx_ready[0] = 1'b0;
    send_hit(2, 10, 0);
    fill_fifo(2, 11, 6);
    rx_sop(2);
    cycles(1);
    pulse_sop_lost(2);
    cycles(1);
    `NBK_CHECK_EQ(fifo_level[8+:4], 4'd8, "full with a marker, a reservation and a pending loss");
    port_rst[2] = 1'b1;
    cycles(1);
    rx_sop_lost[2] = 1'b1;
    rx_locked[2]   = 1'b0;
    cycles(1);
    rx_sop_lost[2] = 1'b0;
    cycles(1);
    port_rst[2] = 1'b0;
    cycles(3);
    rx_locked[2] = 1'b1;
    release_upstream();
    expect_marker(NBK_ERR_LOCK_LOST, 2, 8, "reset counts the level before it");
    expect_quiet("reset with markers");
  endtask

  task automatic test_marker_off();
    mode_delta = 1'b0;
    m_tx_ready[0] = 1'b0;
    send_hit(1, 0, 0);
    rx_sop(1);
    cycles(2);
    pulse_abort(1);
    pulse_sop_lost(1);
    hop_limit = 5'd0;
    send_hit(1, 1);
    hop_limit = 5'd31;
    rx_locked[1] = 1'b0;
    cycles(3);
    rx_locked[1] = 1'b1;
    cycles(3);
    `NBK_CHECK_EQ(fifo_level[4+:4], 4'd0, "no marker with delta coding off");
    `NBK_CHECK_EQ(crc_errors[1], 1, "CRC_ERR with delta coding off");
    `NBK_CHECK_EQ(hop_kills[1], 1, "HOP_KILL with delta coding off");
    fill_fifo(1, 2, 8);
    send_hit(1, 10);
    `NBK_CHECK_EQ(overflows[1], 1, "FIFO_OVERFLOW with delta coding off");
    port_rst[1] = 1'b1;
    cycles(2);
    port_rst[1] = 1'b0;
    cycles(3);
    `NBK_CHECK_EQ(fifo_level[4+:4], 4'd0, "no marker after a reset with delta coding off");

    // A pending loss is discarded when delta coding is turned off
    mode_delta = 1'b1;
    fill_fifo(1, 20, 8);
    send_hit(1, 28);
    mode_delta = 1'b0;
    cycles(2);
    release_upstream();
    for (int index = 20; index < 28; index++) expect_hit(1, index, "packets before the overflow");
    expect_quiet("pending discarded");

    // A marker already stored still leaves
    mode_delta = 1'b1;
    m_tx_ready[0] = 1'b0;
    send_hit(1, 30, 0);
    mode_delta = 1'b0;
    send_hit(1, 31, 0);
    release_upstream();
    expect_marker(NBK_ERR_PACKET_CRC, 1, 1, "stored marker after delta coding is off");
    expect_quiet("stored marker");

    // The upstream port records nothing
    mode_delta = 1'b1;
    send_hit(0, 0, 0);
    pulse_sop_lost(0);
    cycles(3);
    `NBK_CHECK_EQ(fifo_level[0+:4], 4'd0, "no marker on the upstream port");
    expect_quiet("upstream port");
  endtask

  // Random losses on three ports with MODE.delta on. Every loss the bench
  // drives, and every packet dropped at a full FIFO, must reach the upstream
  // port inside exactly one marker of its port, and the good packets must
  // leave in order.
  int losses_driven[4];
  int good_driven  [4];
  int bad_driven   [4];

  task automatic random_port(input int port, input int steps);
    int sequence_number = 0;
    bit cut_next = 0;
    for (int step = 0; step < steps; step++) begin
      int choice = $urandom_range(99);
      if (choice < 60) begin
        // Mostly respect XOFF, so that overflows stay occasional
        while (fc_xoff[port] && $urandom_range(9) != 0) cycles(1);
        if (cut_next) begin
          rx_sop_valid[port] = 1'b1;
          rx_pkt_abort[port] = 1'b1;
          cycles(1);
          rx_sop_valid[port] = 1'b0;
          rx_pkt_abort[port] = 1'b0;
          losses_driven[port]++;
          cut_next = 0;
        end else begin
          rx_sop(port);
        end
        cycles($urandom_range(4, 1));
        choice = $urandom_range(99);
        if (choice < 70) begin
          rx_end(port, hit_of(port, sequence_number), NBK_KIND_HIT, 1'b1);
          good_driven[port]++;
          sequence_number++;
        end else if (choice < 80) begin
          rx_end(port, hit_of(port, 65535), NBK_KIND_HIT, 1'b0);
          bad_driven[port]++;
          losses_driven[port]++;
        end else if (choice < 88) begin
          rx_end(port, make_hit(5'd31, 7'(40 + port), 16'hFFFE), NBK_KIND_HIT, 1'b1);
          losses_driven[port]++;
        end else if (choice < 94) begin
          pulse_abort(port);
          losses_driven[port]++;
        end else if (choice < 97) begin
          // Lock lost inside a packet, then the cut
          rx_locked[port] = 1'b0;
          cycles(1);
          pulse_abort(port);
          cycles($urandom_range(6, 1));
          rx_locked[port] = 1'b1;
          cycles(1);
          losses_driven[port] += 2;
        end else begin
          cut_next = 1;
          continue;
        end
        cycles($urandom_range(3));
      end else if (choice < 75) begin
        pulse_sop_lost(port);
        losses_driven[port]++;
        cycles($urandom_range(3));
      end else if (choice < 78) begin
        rx_locked[port] = 1'b0;
        cycles($urandom_range(6, 1));
        rx_locked[port] = 1'b1;
        cycles(1);
        losses_driven[port]++;
      end else begin
        cycles($urandom_range(8));
      end
    end
    if (cut_next) begin
      rx_sop(port);
      cycles(2);
      pulse_abort(port);
      losses_driven[port]++;
    end
  endtask

  task automatic test_marker_random();
    int marker_sum[4];
    int hits_out  [4];
    int next_hit  [4];
    bit running = 1;
    fork
      while (running) begin
        m_tx_ready[0] = ($urandom_range(3) == 0);
        cycles($urandom_range(20, 1));
      end
      begin
        fork
          random_port(1, 3000);
          random_port(2, 3000);
          random_port(3, 3000);
        join
        running = 0;
      end
    join
    m_tx_ready[0] = 1'b1;
    cycles(200);
    `NBK_CHECK_EQ(fifo_level[15:4], 12'd0, "FIFOs drained");

    while (tx_seen[0].size() != 0) begin
      packet_t seen = tx_seen[0].pop_front();
      int port = int'(seen.data[44:39]);
      if (seen.kind == NBK_KIND_CTRL && seen.data[51:49] == NBK_SUB_ERROR && seen.data[22]) begin
        `NBK_CHECK(port >= 1 && port <= 3, $sformatf("marker source %0d", port));
        `NBK_CHECK_EQ(seen.data, make_marker(seen.data[48:45], port, int'(seen.data[38:23])),
                      "marker layout and CRC");
        `NBK_CHECK(seen.data[48:45] inside {NBK_ERR_PACKET_CRC, NBK_ERR_PACKET_ABORT,
                   NBK_ERR_HOP_KILL, NBK_ERR_FIFO_OVERFLOW, NBK_ERR_CODE, NBK_ERR_LOCK_LOST},
                   "marker class");
        if (port >= 1 && port <= 3) marker_sum[port] += int'(seen.data[38:23]);
      end else begin
        int index;
        port  = int'(seen.data[58:52]) - 40;
        index = int'(seen.data[37:22]);
        `NBK_CHECK(port >= 1 && port <= 3, "hit from an unknown port");
        if (port >= 1 && port <= 3) begin
          `NBK_CHECK_EQ(seen.data, with_hop(NBK_KIND_HIT, hit_of(port, index), 5'd1),
                        "forwarded hit");
          `NBK_CHECK(index >= next_hit[port], $sformatf("hit %0d of port %0d out of order",
                                                         index, port));
          next_hit[port] = index + 1;
          hits_out[port]++;
        end
      end
    end

    for (int port = 1; port < 4; port++) begin
      $display("port %0d: %0d good, %0d out, %0d overflows, %0d losses, %0d in markers", port,
               good_driven[port], hits_out[port], overflows[port], losses_driven[port],
               marker_sum[port]);
      `NBK_CHECK_EQ(hits_out[port], good_driven[port] - overflows[port], "hits out");
      `NBK_CHECK_EQ(marker_sum[port], losses_driven[port] + overflows[port], "losses in markers");
      `NBK_CHECK_EQ(crc_errors[port], bad_driven[port], "CRC_ERR");
      `NBK_CHECK(losses_driven[port] > 100, "too few losses");
    end
    expect_quiet("random losses");
  endtask

  task automatic run_marker_test(input string name);
    marker_setup();
    case (name)
      "marker_crc": test_marker_crc();
      "marker_abort": test_marker_abort();
      "marker_hop_kill": test_marker_hop_kill();
      "marker_coalesce": test_marker_coalesce();
      "marker_full": test_marker_full();
      "marker_sop_lost": test_marker_sop_lost();
      "marker_lock": test_marker_lock();
      "marker_reset": test_marker_reset();
      "marker_off": test_marker_off();
      "marker_random": test_marker_random();
      default: `NBK_ERROR($sformatf("unknown test %s", name));
    endcase
  endtask

  initial begin
    string name;
    check_reference_crc();
    cycles(5);
    rst = 1'b0;
    cycles(5);
    if ($value$plusargs("test=%s", name)) begin
      run_marker_test(name);
      `NBK_FINISH;
    end
    phase_bootstrap();
    phase_forwarding();
    phase_commands();
    phase_flow_control();
    phase_wrr();
    phase_hold();
    phase_route_change();
    phase_failover();
    phase_port_reset();
    phase_waiting_packet();
    `NBK_FINISH;
  end

endmodule
