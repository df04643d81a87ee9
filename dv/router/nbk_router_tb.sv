// Router unit testbench
module nbk_router_tb;

  import nbk_router_tb_pkg::*;
  `include "nbk_defs.vh"
  `include "nbk_tb.svh"

  logic clk = 0;
  logic rst = 1;
  always #8 clk = ~clk;

  nbk_tb_watchdog #(.DEFAULT_CYCLES(3000000)) u_watchdog (.clk(clk));

  // Receive side
  logic [  3:0] rx_sop_valid;
  logic [  7:0] rx_sop_kind;
  logic [  3:0] rx_pkt_valid;
  logic [255:0] rx_pkt_data;
  logic [  7:0] rx_pkt_kind;
  logic [  3:0] rx_pkt_crc_ok;
  logic [  3:0] rx_pkt_abort;
  logic [  3:0] rx_locked = 4'hF;
  logic [  3:0] port_rst = 0;
  logic [  3:0] rx_sop_lost;
  logic         mode_delta = 0;

  // Transmit side
  logic [  3:0] m_tx_valid;
  logic [  3:0] m_tx_ready;
  logic [255:0] m_tx_data;
  logic [  7:0] m_tx_kind;
  logic [  3:0] fc_xoff;
  logic [  3:0] fc_resend;

  // Local source and commands
  logic         s_local_valid;
  logic         s_local_ready;
  logic [ 63:0] s_local_data;
  logic [  1:0] s_local_kind;
  logic         s_local_port_valid;
  logic [  1:0] s_local_port;
  logic         s_local_hold_mark;
  logic         m_cmd_valid;
  logic         m_cmd_ready;
  logic [ 63:0] m_cmd_data;
  logic [  1:0] m_cmd_port;

  // Configuration
  logic [  6:0] chip_id;
  logic [  3:0] failover_mask;
  logic         hold;
  logic         route_write;
  logic [  3:0] command_mask;
  logic [  3:0] cmd_enable;
  logic [ 31:0] weight;
  logic [  4:0] hop_limit;
  logic         reply_valid;
  logic [ 63:0] reply_data;
  logic [  1:0] reply_port;
  logic         reply_hold_mark;

  // Status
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

  nbk_router u_dut (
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
      .m_tx_pending       (),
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

  // Port models
  nbk_router_rx_model #(
      .PORT(0)
  ) u_rx0 (
      .clk       (clk),
      .port_rst  (port_rst[0]),
      .locked    (rx_locked[0]),
      .fc_xoff   (fc_xoff[0]),
      .sop_valid (rx_sop_valid[0]),
      .sop_kind  (rx_sop_kind[1:0]),
      .pkt_valid (rx_pkt_valid[0]),
      .pkt_data  (rx_pkt_data[63:0]),
      .pkt_kind  (rx_pkt_kind[1:0]),
      .pkt_crc_ok(rx_pkt_crc_ok[0]),
      .pkt_abort (rx_pkt_abort[0]),
      .sop_lost  (rx_sop_lost[0])
  );
  nbk_router_rx_model #(
      .PORT(1)
  ) u_rx1 (
      .clk       (clk),
      .port_rst  (port_rst[1]),
      .locked    (rx_locked[1]),
      .fc_xoff   (fc_xoff[1]),
      .sop_valid (rx_sop_valid[1]),
      .sop_kind  (rx_sop_kind[3:2]),
      .pkt_valid (rx_pkt_valid[1]),
      .pkt_data  (rx_pkt_data[127:64]),
      .pkt_kind  (rx_pkt_kind[3:2]),
      .pkt_crc_ok(rx_pkt_crc_ok[1]),
      .pkt_abort (rx_pkt_abort[1]),
      .sop_lost  (rx_sop_lost[1])
  );
  nbk_router_rx_model #(
      .PORT(2)
  ) u_rx2 (
      .clk       (clk),
      .port_rst  (port_rst[2]),
      .locked    (rx_locked[2]),
      .fc_xoff   (fc_xoff[2]),
      .sop_valid (rx_sop_valid[2]),
      .sop_kind  (rx_sop_kind[5:4]),
      .pkt_valid (rx_pkt_valid[2]),
      .pkt_data  (rx_pkt_data[191:128]),
      .pkt_kind  (rx_pkt_kind[5:4]),
      .pkt_crc_ok(rx_pkt_crc_ok[2]),
      .pkt_abort (rx_pkt_abort[2]),
      .sop_lost  (rx_sop_lost[2])
  );
  nbk_router_rx_model #(
      .PORT(3)
  ) u_rx3 (
      .clk       (clk),
      .port_rst  (port_rst[3]),
      .locked    (rx_locked[3]),
      .fc_xoff   (fc_xoff[3]),
      .sop_valid (rx_sop_valid[3]),
      .sop_kind  (rx_sop_kind[7:6]),
      .pkt_valid (rx_pkt_valid[3]),
      .pkt_data  (rx_pkt_data[255:192]),
      .pkt_kind  (rx_pkt_kind[7:6]),
      .pkt_crc_ok(rx_pkt_crc_ok[3]),
      .pkt_abort (rx_pkt_abort[3]),
      .sop_lost  (rx_sop_lost[3])
  );

  nbk_router_tx_model u_tx0 (
      .clk     (clk),
      .rst     (rst),
      .port_rst(port_rst[0]),
      .valid   (m_tx_valid[0]),
      .ready   (m_tx_ready[0]),
      .data    (m_tx_data[63:0]),
      .kind    (m_tx_kind[1:0])
  );
  nbk_router_tx_model u_tx1 (
      .clk     (clk),
      .rst     (rst),
      .port_rst(port_rst[1]),
      .valid   (m_tx_valid[1]),
      .ready   (m_tx_ready[1]),
      .data    (m_tx_data[127:64]),
      .kind    (m_tx_kind[3:2])
  );
  nbk_router_tx_model u_tx2 (
      .clk     (clk),
      .rst     (rst),
      .port_rst(port_rst[2]),
      .valid   (m_tx_valid[2]),
      .ready   (m_tx_ready[2]),
      .data    (m_tx_data[191:128]),
      .kind    (m_tx_kind[5:4])
  );
  nbk_router_tx_model u_tx3 (
      .clk     (clk),
      .rst     (rst),
      .port_rst(port_rst[3]),
      .valid   (m_tx_valid[3]),
      .ready   (m_tx_ready[3]),
      .data    (m_tx_data[255:192]),
      .kind    (m_tx_kind[7:6])
  );

  nbk_router_local_model u_local (
      .clk            (clk),
      .rst            (rst),
      .chip_id        (chip_id),
      .reply_valid    (reply_valid),
      .reply_data     (reply_data),
      .reply_port     (reply_port),
      .reply_hold_mark(reply_hold_mark),
      .valid          (s_local_valid),
      .ready          (s_local_ready),
      .data           (s_local_data),
      .kind           (s_local_kind),
      .port_valid     (s_local_port_valid),
      .port           (s_local_port),
      .hold_mark      (s_local_hold_mark)
  );

  nbk_router_config_model u_config (
      .clk            (clk),
      .rst            (rst),
      .cmd_valid      (m_cmd_valid),
      .cmd_ready      (m_cmd_ready),
      .cmd_data       (m_cmd_data),
      .cmd_port       (m_cmd_port),
      .upstream_change(upstream_change),
      .upstream_old   (upstream_old),
      .upstream_new   (upstream_new),
      .chip_id        (chip_id),
      .failover_mask  (failover_mask),
      .hold           (hold),
      .route_write    (route_write),
      .command_mask   (command_mask),
      .cmd_enable     (cmd_enable),
      .weight         (weight),
      .hop_limit      (hop_limit),
      .reply_valid    (reply_valid),
      .reply_data     (reply_data),
      .reply_port     (reply_port),
      .reply_hold_mark(reply_hold_mark)
  );

  nbk_router_scoreboard u_scoreboard (.*);

  // Helpers that reach one port model by number
  `define NBK_RX(p, what) \
    case (p) 0: u_rx0.what; 1: u_rx1.what; 2: u_rx2.what; default: u_rx3.what; endcase
  `define NBK_TX(p, what) \
    case (p) 0: u_tx0.what; 1: u_tx1.what; 2: u_tx2.what; default: u_tx3.what; endcase

  function automatic int rx_pending(int p);
    case (p)
      0:       return u_rx0.queue.size();
      1:       return u_rx1.queue.size();
      2:       return u_rx2.queue.size();
      default: return u_rx3.queue.size();
    endcase
  endfunction

  function automatic int tx_taken(int p);
    case (p)
      0:       return u_tx0.taken;
      1:       return u_tx1.taken;
      2:       return u_tx2.taken;
      default: return u_tx3.taken;
    endcase
  endfunction

  function automatic void rx_push(int p, packet_t packet, bit bad_crc = 0, bit abort = 0);
    `NBK_RX(p, push(packet, bad_crc, abort))
  endfunction

  function automatic void rx_traffic(int p, bit on, int gap_max = 0, int kchar_max = 0,
                                     int bad_crc_percent = 0, int abort_percent = 0,
                                     int command_percent = 0, int high_hop_percent = 0);
    `NBK_RX(p, random_data = on)
    `NBK_RX(p, gap_max = gap_max)
    `NBK_RX(p, kchar_max = kchar_max)
    `NBK_RX(p, bad_crc_percent = bad_crc_percent)
    `NBK_RX(p, abort_percent = abort_percent)
    `NBK_RX(p, command_percent = command_percent)
    `NBK_RX(p, high_hop_percent = high_hop_percent)
    `NBK_RX(p, xoff_delay = $urandom_range(300, 20))
  endfunction

  function automatic void tx_random_xoff(int p, bit on);
    `NBK_TX(p, random_xoff = on)
    if (!on) `NBK_TX(p, far_xoff = 0)
  endfunction

  task automatic cycles(int n);
    repeat (n) @(posedge clk);
    #1;
  endtask

  task automatic reset_dut();
    rst = 1;
    cycles(8);
    rst = 0;
    cycles(4);
  endtask

  function automatic bit all_delivered();
    foreach (u_scoreboard.expected[s, d])
    foreach (u_scoreboard.expected[s][d][i]) if (!u_scoreboard.expected[s][d][i].may_lose) return 0;
    foreach (u_scoreboard.executions[p])
    foreach (u_scoreboard.executions[p][i]) if (!u_scoreboard.executions[p][i].may_lose) return 0;
    foreach (u_scoreboard.router_built[p]) if (u_scoreboard.router_built[p].size() != 0) return 0;
    return u_local.replies.size() == 0 && u_local.items.size() == 0 && !s_local_valid &&
        u_config.pending.size() == 0;
  endfunction

  // Stops every source and lets the router empty itself
  task automatic drain(int limit = 200000);
    int waited;
    for (int p = 0; p < 4; p++) begin
      `NBK_RX(p, random_data = 0)
      tx_random_xoff(p, 0);
      `NBK_TX(p, credits = -1)
    end
    u_local.random_data    = 0;
    u_config.ready_percent = 100;
    waited                 = 0;
    while (waited < limit && !(all_delivered() && rx_pending(
        0
    ) == 0 && rx_pending(
        1
    ) == 0 && rx_pending(
        2
    ) == 0 && rx_pending(
        3
    ) == 0)) begin
      cycles(100);
      waited += 100;
    end
    cycles(2000);
  endtask

  // Command sent by the controller on a port, through that port's receive model
  function automatic void send_command(int p, logic [6:0] chip, bit write, logic [7:0] address,
                                       logic [31:0] value, logic [4:0] hop = 0);
    rx_push(p, make_command(chip, hop, write, address, value));
  endfunction

  task automatic wait_executed(int count, int limit = 20000);
    int waited;
    waited = 0;
    while (u_config.executed < count && waited < limit) begin
      cycles(10);
      waited += 10;
    end
    `NBK_CHECK(u_config.executed >= count, $sformatf(
               "only %0d of %0d commands executed", u_config.executed, count));
  endtask

  //----------------------------------------------------------------------------
  // Controller: packets from the upstream ports arrive after each path's delay.
  // Per-source order is checked on what arrives there.
  int                path_delay             [          4] = '{default: 200};
  bit                controller_on = 0;
  logic        [3:0] controller_ports = 0;
  int                controller_last        [NUM_SOURCES];
  int unsigned       controller_seen = 0;
  int unsigned       controller_replies = 0;
  int unsigned       controller_flushes = 0;
  int unsigned       controller_reports = 0;

  always @(posedge clk) begin
    for (int q = 0; q < 4; q++) begin
      if (controller_on && controller_ports[q] && m_tx_valid[q] && m_tx_ready[q]) begin
        automatic logic [63:0] data = m_tx_data[64*q+:64];
        automatic logic [ 1:0] kind = m_tx_kind[2*q+:2];
        automatic int          delay = path_delay[q];
        fork
          begin
            repeat (delay) @(posedge clk);
            controller_arrival(kind, data);
          end
        join_none
      end
    end
  end

  function automatic void controller_arrival(logic [1:0] kind, logic [63:0] data);
    int source;
    int seq;
    controller_seen++;
    if (is_router_built(kind, data)) begin
      if (data[NBK_PKT_SUB_HI:NBK_PKT_SUB_LO] == NBK_SUB_FLUSH) controller_flushes++;
      else controller_reports++;
      return;
    end
    if (is_marker(kind, data)) return;
    if (kind == NBK_KIND_CTRL && data[NBK_PKT_SUB_HI:NBK_PKT_SUB_LO] == NBK_SUB_REPLY) begin
      controller_replies++;
      return;
    end
    source = int'(data[TAG_SRC_HI:TAG_SRC_LO]);
    seq    = int'(data[TAG_SEQ_HI:TAG_SEQ_LO]);
    if (source >= NUM_SOURCES) return;
    `NBK_CHECK(seq > controller_last[source], $sformatf(
               "controller gets packet %0d of source %0d after packet %0d",
               seq,
               source,
               controller_last[source]
               ));
    controller_last[source] = seq;
  endfunction

  task automatic wait_controller(ref int unsigned counter, input int unsigned target,
                                 input int limit = 60000);
    int waited;
    waited = 0;
    while (counter < target && waited < limit) begin
      cycles(10);
      waited += 10;
    end
    `NBK_CHECK(counter >= target, "controller waited in vain");
  endtask

  //----------------------------------------------------------------------------
  // Common set-up: chip ID, upstream, downstream ports, commands on the upstream only
  task automatic setup_route(logic [6:0] chip, int upstream, logic [3:0] mask,
                             logic [3:0] downstream);
    u_config.write_now(NBK_REG_CHIP_ID, 32'(chip));
    u_config.write_now(NBK_REG_COMMAND_MASK, 32'(downstream));
    u_config.write_now(NBK_REG_CMD_ENABLE, 32'(4'd1 << upstream));
    u_config.write_now(NBK_REG_ROUTE, 32'(mask));
    cycles(20);
  endtask

  //----------------------------------------------------------------------------
  // Weighted round-robin: with every input saturated the upstream sequence is
  // the round repeated: local once, then each downstream port WEIGHT times
  task automatic check_wrr_rounds(int upstream, logic [31:0] weights);
    int pattern      [$];
    int counts       [5];
    int total_weight;
    int offset;
    int n;
    pattern.push_back(SRC_LOCAL);
    total_weight = 1;
    for (int p = 0; p < 4; p++) begin
      int w;
      if (p == upstream) continue;
      w = weights[8*p+:8] == 0 ? 1 : int'(weights[8*p+:8]);
      total_weight += w;
      repeat (w) pattern.push_back(p);
    end
    n = u_scoreboard.wrr_log.size();
    `NBK_CHECK(n >= 10 * pattern.size(), $sformatf(
               "only %0d packets logged for the round check", n));
    offset = -1;
    for (int o = 0; o < pattern.size() && offset < 0; o++) begin
      bit match;
      match = 1;
      for (int i = 0; i < n && match; i++)
      if (u_scoreboard.wrr_log[i] != pattern[(o+i)%pattern.size()]) match = 0;
      if (match) offset = o;
    end
    if (offset < 0) begin
      string seen;
      string want;
      seen = "";
      want = "";
      for (int i = 0; i < n && i < 48; i++)
      seen = {seen, $sformatf("%0d", u_scoreboard.wrr_log[i])};
      foreach (pattern[i]) want = {want, $sformatf("%0d", pattern[i])};
      `NBK_ERROR(
          $sformatf(
          "upstream source sequence %s... is not the round %s repeated (4 = local)", seen, want));
    end else begin
      `NBK_CHECK(1, "round order");
    end
    foreach (counts[s]) counts[s] = 0;
    foreach (u_scoreboard.wrr_log[i]) counts[u_scoreboard.wrr_log[i]]++;
    for (int s = 0; s < 5; s++) begin
      int  w;
      real share;
      if (s == upstream) continue;
      w     = s == SRC_LOCAL ? 1 : weights[8*s+:8] == 0 ? 1 : int'(weights[8*s+:8]);
      share = real'(counts[s]) / real'(n);
      $display("WRR share of %s: %0d of %0d packets, %.4f measured, %.4f by weight",
               s == SRC_LOCAL ? "local" : $sformatf("port %0d", s), counts[s], n, share,
               real'(w) / real'(total_weight));
      `NBK_CHECK(
          counts[s] * total_weight >= (n - total_weight) * w && counts[s] * total_weight <= (n + total_weight) * w,
          $sformatf(
          "WRR share of source %0d is %0d of %0d, weight %0d of %0d",
          s,
          counts[s],
          n,
          w,
          total_weight
          ));
    end
  endtask

  //----------------------------------------------------------------------------
  task automatic test_random();
    int          upstream;
    logic [31:0] weights;
    logic [ 6:0] chip;
    logic [ 3:0] downstream;
    int          logged;

    upstream   = $urandom_range(3, 0);
    chip       = 7'($urandom_range(120, 1));
    downstream = ~(4'd1 << upstream);
    weights    = 0;
    for (int p = 0; p < 4; p++) weights[8*p+:8] = 8'($urandom_range(4, 0));
    u_config.write_now(NBK_REG_WEIGHT, weights);
    u_config.write_now(NBK_REG_HOP_LIMIT, 32'($urandom_range(31, 20)));
    setup_route(chip, upstream, 4'd1 << upstream, downstream);
    $display("random: chip %0d, upstream %0d, weights %08h, hop limit %0d", chip, upstream,
             weights, hop_limit);

    // Saturated inputs: the round order and the shares
    for (int p = 0; p < 4; p++) if (p != upstream) rx_traffic(p, 1);
    u_local.random_data = 1;
    u_local.gap_max     = 0;
    cycles(40000);
    u_scoreboard.log_wrr = 1;
    cycles(180000);
    u_scoreboard.log_wrr = 0;
    check_wrr_rounds(upstream, weights);

    // Everything random
    for (int p = 0; p < 4; p++) begin
      if (p != upstream) rx_traffic(p, 1, 3, 2, 4, 3, 4, 15);
      tx_random_xoff(p, 1);
    end
    u_local.gap_max        = 600;
    u_config.ready_percent = 60;
    for (int i = 0; i < 700; i++) begin
      int         pick;
      logic [4:0] hop;
      cycles($urandom_range(1200, 100));
      pick = $urandom_range(99, 0);
      hop  = $urandom_range(9, 0) == 0 ? 5'($urandom_range(31, 25)) : 5'($urandom_range(5, 0));
      if (pick < 25) rx_push(upstream, make_tagged_command(chip, hop, SRC_CMD + upstream, i));
      else if (pick < 40)
        rx_push(upstream, make_tagged_command(NBK_CHIP_ID_BROADCAST, hop, SRC_CMD + upstream, i));
      else if (pick < 75)
        rx_push(upstream, make_tagged_command(7'($urandom_range(125, 0)), hop, SRC_CMD + upstream, i
                ));
      else if (pick < 80)
        rx_push(upstream, make_tagged_command(chip, hop, SRC_CMD + upstream, i), 1);
      else if (pick < 85)
        rx_push(upstream, make_tagged_command(chip, hop, SRC_CMD + upstream, i), 0, 1);
      else rx_push(upstream, make_data(upstream, i, 7'($urandom_range(125, 0)), hop));
    end
    drain();
    u_scoreboard.final_checks();
    for (int p = 0; p < 4; p++)
      `NBK_CHECK_EQ(u_scoreboard.seen_overflow[p], 0, $sformatf("overflows on port %0d", p));
  endtask

  //----------------------------------------------------------------------------
  task automatic send_direct(int p, packet_t packet);
    `NBK_RX(p, honour_xoff = 0)
    rx_push(p, packet);
    while (rx_pending(p) != 0) cycles(1);
    cycles(8 * NBK_CLOCKS_PER_CHAR + 20);
  endtask

  task automatic test_fifo_threshold();
    logic [6:0] chip;
    int         taken;
    chip = 7'd40;
    u_config.write_now(NBK_REG_CHIP_ID, 32'(chip));
    u_config.write_now(NBK_REG_CMD_ENABLE, 32'h1);
    u_scoreboard.fc_mode = u_scoreboard.FC_STRICT;
    cycles(20);

    // No upstream yet, so nothing leaves the data FIFO of port 1
    for (int i = 0; i < NBK_DATA_FIFO_PACKETS + 1; i++) begin
      send_direct(1, make_data(1, i, 7'd3, 5'd1));
      `NBK_CHECK_EQ(fc_xoff[1], 1'(i + 1 >= NBK_XOFF_LEVEL), $sformatf(
                    "fc_xoff after %0d packets", i + 1));
    end
    `NBK_CHECK_EQ(u_scoreboard.seen_overflow[1], 1, "overflow of the ninth packet");
    $display("fifo_threshold: %0d fc_resend pulses for the start-of-packet that turned XOFF on",
             u_scoreboard.resend_on_change);
    `NBK_CHECK_EQ(int'(fifo_level[7:4]), NBK_DATA_FIFO_PACKETS, "fifo_level of the full FIFO");

    u_scoreboard.fc_mode = u_scoreboard.FC_TOLERANT;
    u_tx0.credits        = 0;
    u_config.write_now(NBK_REG_ROUTE, 32'h1);
    cycles(50);

    // Drain one packet at a time: XOFF down to 5 left, XON from 4
    for (int left = NBK_DATA_FIFO_PACKETS - 1; left >= 0; left--) begin
      u_tx0.credits = 1;
      while (u_tx0.credits != 0) cycles(1);
      cycles(200);
      if (left >= NBK_XON_LEVEL + 2)
        `NBK_CHECK_EQ(fc_xoff[1], 1'b1, $sformatf("fc_xoff with %0d packets left", left));
      else if (left <= NBK_XON_LEVEL)
        `NBK_CHECK_EQ(fc_xoff[1], 1'b0, $sformatf("fc_xoff with %0d packets left", left));
      else $display("fifo_threshold: fc_xoff is %0d with %0d packets left", fc_xoff[1], left);
    end
    u_tx0.credits = -1;
    cycles(1000);

    // Command queue on the upstream port, held by a downstream transmitter that takes nothing
    u_config.write_now(NBK_REG_COMMAND_MASK, 32'h4);
    u_tx2.credits = 0;
    cycles(20);
    u_scoreboard.fc_mode = u_scoreboard.FC_STRICT;
    for (int i = 0; i < NBK_CMD_QUEUE_PACKETS + 1; i++) begin
      send_direct(0, make_tagged_command(7'd77, 5'd0, SRC_CMD, i));
      `NBK_CHECK_EQ(fc_xoff[0], 1'(i + 1 >= NBK_CMD_XOFF_LEVEL), $sformatf(
                    "fc_xoff after %0d commands", i + 1));
    end
    `NBK_CHECK_EQ(u_scoreboard.seen_overflow[0], 1, "overflow of the fifth command");
    `NBK_CHECK_EQ(int'(cmdq_level[2:0]), NBK_CMD_QUEUE_PACKETS, "cmdq_level of the full queue");

    // A data packet on the upstream port is dropped and does not count as overflow
    send_direct(0, make_data(0, 99, 7'd3, 5'd1));

    // The queue leaves when the transmitter takes each command
    for (int left = NBK_CMD_QUEUE_PACKETS - 1; left >= 0; left--) begin
      u_tx2.credits = 1;
      while (u_tx2.credits != 0) cycles(1);
      cycles(50);
      `NBK_CHECK_EQ(fc_xoff[0], 1'(left >= NBK_CMD_XOFF_LEVEL), $sformatf(
                    "fc_xoff with %0d commands left", left));
    end

    // An aborted packet releases its reservation
    for (int i = 0; i < NBK_XOFF_LEVEL + 2; i++) rx_push(2, make_data(2, i, 7'd3, 5'd1), 0, 1);
    u_rx2.honour_xoff = 0;
    while (rx_pending(2) != 0) cycles(1);
    cycles(500);
    `NBK_CHECK_EQ(fc_xoff[2], 1'b0, "fc_xoff after aborted packets");

    drain();
    u_scoreboard.final_checks();
  endtask

  //----------------------------------------------------------------------------
  task automatic test_commands();
    int executed;
    // Before an upstream: default ID, own ID and broadcast, replies on the arrival port
    u_config.reply_delay = 20;
    send_command(2, NBK_CHIP_ID_DEFAULT, 1, NBK_REG_CHIP_ID, 32'd21);
    wait_executed(1);
    cycles(2000);
    `NBK_CHECK_EQ(chip_id, 7'd21, "chip ID written through the default ID");
    send_command(3, NBK_CHIP_ID_DEFAULT, 0, NBK_REG_SCRATCH, 0);
    send_command(1, NBK_CHIP_ID_BROADCAST, 1, NBK_REG_SCRATCH, 32'h1234);
    send_command(0, 7'd21, 0, NBK_REG_SCRATCH, 0);
    send_command(0, 7'd50, 1, NBK_REG_SCRATCH, 32'h5555);
    wait_executed(4);
    cycles(3000);
    `NBK_CHECK_EQ(u_config.executed, 4, "commands executed before an upstream");
    `NBK_CHECK_EQ(tx_taken(0) + tx_taken(1) + tx_taken(2) + tx_taken(3), 4,
                  "replies before an upstream");
    for (int p = 0; p < 4; p++) `NBK_CHECK_EQ(tx_taken(p), 1, $sformatf("replies on port %0d", p));

    // Local packets: with a port they leave there, without one they are dropped
    u_local.push(make_data(SRC_LOCAL, 0, chip_id, 0), 1, 2);
    u_local.push(make_data(SRC_LOCAL, 1, chip_id, 0), 0, 0);
    cycles(2000);
    `NBK_CHECK_EQ(tx_taken(2), 2, "local packet sent on its port");

    // Select upstream 0 by a command, then the controller's set-up
    send_command(0, 7'd21, 1, NBK_REG_ROUTE, 32'h1);
    send_command(0, 7'd21, 1, NBK_REG_CMD_ENABLE, 32'h5);
    send_command(0, 7'd21, 1, NBK_REG_COMMAND_MASK, 32'hE);
    wait_executed(7);
    cycles(3000);
    `NBK_CHECK_EQ(upstream_valid, 1'b1, "upstream selected");
    `NBK_CHECK_EQ(upstream_port, 2'd0, "upstream port");

    // From the controller: own ID, broadcast, another chip, the default ID
    executed = u_config.executed;
    for (int i = 0; i < 12; i++) begin
      case (i % 4)
        0:       rx_push(0, make_tagged_command(7'd21, 5'(i), SRC_CMD, i));
        1:       rx_push(0, make_tagged_command(NBK_CHIP_ID_BROADCAST, 5'(i), SRC_CMD, i));
        2:       rx_push(0, make_tagged_command(7'd90, 5'(i), SRC_CMD, i));
        default: rx_push(0, make_tagged_command(NBK_CHIP_ID_DEFAULT, 5'(i), SRC_CMD, i));
      endcase
    end
    wait_executed(executed + 6);
    cycles(20000);
    `NBK_CHECK_EQ(u_config.executed, executed + 6, "executed of the controller's commands");
    for (int p = 1; p < 4; p++)
      `NBK_CHECK_EQ(tx_taken(p), p == 2 ? 2 + 9 : 1 + 9, $sformatf("copies on port %0d", p));

    // A command from a downstream port is flooded to the others, never back
    executed = u_config.executed;
    rx_push(2, make_tagged_command(7'd90, 5'd3, SRC_CMD + 2, 100));
    rx_push(2, make_tagged_command(NBK_CHIP_ID_BROADCAST, 5'd3, SRC_CMD + 2, 101));
    wait_executed(executed + 1);
    cycles(5000);
    `NBK_CHECK_EQ(tx_taken(2), 2 + 9, "nothing back to the arrival port");

    // A command behind data held by XOFF still executes
    u_tx0.far_xoff = 1;
    for (int i = 0; i < 5; i++) rx_push(2, make_data(2, 200 + i, 7'd5, 5'd2));
    u_rx2.honour_xoff = 1;
    while (rx_pending(2) != 0) cycles(10);
    cycles(2000);
    executed = u_config.executed;
    rx_push(2, make_tagged_command(7'd21, 5'd0, SRC_CMD + 2, 102));
    wait_executed(executed + 1);
    `NBK_CHECK(u_config.executed == executed + 1, "command behind held data executed");
    cycles(2000);
    u_tx0.far_xoff = 0;

    // A broadcast from two parents: only the copy on the port with CMD_ENABLE runs
    executed       = u_config.executed;
    rx_push(1, make_tagged_command(NBK_CHIP_ID_BROADCAST, 5'd0, SRC_CMD + 1, 103));
    rx_push(0, make_tagged_command(NBK_CHIP_ID_BROADCAST, 5'd0, SRC_CMD, 103));
    cycles(3000);
    `NBK_CHECK_EQ(u_config.executed, executed + 1, "broadcast executed once");

    // Ten reads back to back while replies cannot leave and execution stalls:
    // flow control holds the controller back and nothing overflows
    u_tx0.far_xoff         = 1;
    u_config.ready_percent = 0;
    executed               = u_config.executed;
    for (int i = 0; i < 10; i++) send_command(0, 7'd21, 0, NBK_REG_SCRATCH, 0);
    cycles(6000);
    `NBK_CHECK(rx_pending(0) > 0, "controller held back by XOFF");
    u_config.ready_percent = 30;
    wait_executed(executed + 10, 60000);
    u_tx0.far_xoff = 0;
    `NBK_CHECK_EQ(u_scoreboard.seen_overflow[0], 0, "command-queue overflows");

    drain();
    u_scoreboard.final_checks();
  endtask

  //----------------------------------------------------------------------------
  // The upstream transmitter feeds a downstream receiver again, as a routing
  // loop through other chips would
  int          loop_from = -1;
  int          loop_to = -1;
  int          loop_extra_hops = 0;
  int unsigned loop_laps = 0;

  always @(posedge clk) begin
    if (loop_from >= 0 && m_tx_valid[loop_from] && m_tx_ready[loop_from]) begin
      packet_t packet;
      packet.kind = m_tx_kind[2*loop_from+:2];
      packet.data = m_tx_data[64*loop_from+:64];
      if (!is_router_built(packet.kind, packet.data) && hop_of(packet.data) != 0) begin
        packet.data[NBK_PKT_HOP_HI:NBK_PKT_HOP_LO] = hop_of(packet.data) + 5'(loop_extra_hops);
        packet.data                                = seal(packet.kind, packet.data);
        rx_push(loop_to, packet);
        loop_laps++;
      end
    end
  end

  task automatic test_hop_kill();
    int laps_expected;
    int limit;
    limit = 12;
    setup_route(7'd60, 0, 4'h1, 4'hE);
    u_config.write_now(NBK_REG_HOP_LIMIT, 32'(limit));
    loop_from       = 0;
    loop_to         = 3;
    loop_extra_hops = 2;

    // Each packet goes round until its count would pass the limit
    laps_expected   = 0;
    for (int i = 0; i < 6; i++) begin
      int hop;
      hop = i;
      rx_push(3, make_data(3, i, 7'd9, 5'(hop)));
      while (hop + 1 <= limit) begin
        laps_expected++;
        hop = hop + 1 + loop_extra_hops;
      end
    end
    cycles(100000);
    `NBK_CHECK_EQ(int'(loop_laps), laps_expected, "laps round the loop");
    `NBK_CHECK_EQ(u_scoreboard.seen_hop_kill[3], 6, "hop kills counted on the loop's arrival port");
    loop_from = -1;

    // The longest route: count 30 passes with a limit of 31, 31 does not
    u_config.write_now(NBK_REG_HOP_LIMIT, 32'd31);
    rx_push(1, make_data(1, 0, 7'd9, 5'd30));
    rx_push(1, make_data(1, 1, 7'd9, 5'd31));
    cycles(3000);
    `NBK_CHECK_EQ(u_scoreboard.seen_hop_kill[1], 1, "hop kill of count 31");

    // A command past the limit is executed, only its forwarded copies are killed
    u_config.write_now(NBK_REG_HOP_LIMIT, 32'(limit));
    rx_push(0, make_tagged_command(NBK_CHIP_ID_BROADCAST, 5'(limit), SRC_CMD, 1));
    rx_push(0, make_tagged_command(7'd99, 5'(limit), SRC_CMD, 2));
    rx_push(0, make_tagged_command(NBK_CHIP_ID_BROADCAST, 5'(limit - 1), SRC_CMD, 3));
    wait_executed(2);
    cycles(3000);
    `NBK_CHECK_EQ(u_scoreboard.seen_hop_kill[0], 2, "hop kills of commands");
    drain();
    u_scoreboard.final_checks();
  endtask

  //----------------------------------------------------------------------------
  task automatic test_hold_route_change();
    logic        [6:0] chip;
    int unsigned       replies;
    chip = 7'd33;
    setup_route(chip, 0, 4'h1, 4'hE);
    path_delay[0]    = 3000;  // old path long
    path_delay[2]    = 150;  // new path short
    controller_ports = 4'h5;
    controller_on    = 1;
    for (int p = 1; p < 4; p++) rx_traffic(p, 1, 2, 1);
    for (int p = 0; p < 4; p++) tx_random_xoff(p, 1);
    u_local.random_data = 1;
    u_local.gap_max     = 300;
    cycles(30000);

    // The child behind port 2 moves away first and leaves packets queued here
    u_tx0.random_xoff = 0;
    u_tx0.far_xoff    = 1;
    cycles(3000);
    u_rx2.random_data   = 0;
    u_local.random_data = 0;
    while (rx_pending(2) != 0 || u_local.items.size() != 0) cycles(10);
    cycles(500);

    // Hold, and wait for its reply at the controller
    replies = controller_replies;
    send_command(0, chip, 1, NBK_REG_ROUTE, 32'h101);
    cycles(2000);
    u_tx0.far_xoff = 0;
    tx_random_xoff(0, 1);
    wait_controller(controller_replies, replies + 1);
    `NBK_CHECK(u_scoreboard.hold_blocked, "hold reply was the last upstream packet");
    `NBK_CHECK_EQ(hold_active, 1'b1, "hold_active during hold");
    `NBK_CHECK(u_scoreboard.data_stored[2] > 0,
               "packets of port 2 still queued at the route change");
    $display("hold: %0d packets of port 2 queued, fifo levels %04h", u_scoreboard.data_stored[2],
             fifo_level);
    cycles(5000);

    // New upstream port 2 with hold 0 in one write, sent on the old path
    replies = controller_replies;
    send_command(0, chip, 1, NBK_REG_ROUTE, 32'h004);
    wait_controller(controller_replies, replies + 1);
    `NBK_CHECK_EQ(upstream_port, 2'd2, "upstream after the change");
    `NBK_CHECK_EQ(hold_active, 1'b0, "hold_active after the release");
    `NBK_CHECK_EQ(cmd_enable, 4'h4, "CMD_ENABLE moved with the upstream port");

    // The controller now talks through port 2
    send_command(2, chip, 1, NBK_REG_COMMAND_MASK, 32'hA);
    for (int i = 0; i < 4; i++) rx_push(2, make_tagged_command(chip, 0, SRC_CMD + 2, i));
    u_local.random_data = 1;
    cycles(30000);
    drain();
    cycles(4000);
    u_scoreboard.final_checks();
    `NBK_CHECK(controller_seen > 100, "controller saw traffic");
  endtask

  //----------------------------------------------------------------------------
  task automatic test_failover();
    logic        [6:0] chip;
    int unsigned       replies;
    chip = 7'd44;
    setup_route(chip, 0, 4'h3, 4'hC);
    path_delay[0]    = 2500;
    path_delay[1]    = 150;
    controller_ports = 4'h3;
    controller_on    = 1;
    for (int p = 2; p < 4; p++) rx_traffic(p, 1, 1, 1);
    for (int p = 0; p < 4; p++) tx_random_xoff(p, 1);
    u_local.random_data = 1;
    u_local.gap_max     = 300;
    cycles(20000);

    // Packets queue behind a stopped upstream, then its receiver loses lock
    u_tx0.random_xoff   = 0;
    u_tx0.far_xoff      = 1;
    u_local.random_data = 0;
    cycles(8000);
    `NBK_CHECK(u_scoreboard.data_stored[2] + u_scoreboard.data_stored[3] >= 6,
               "packets queued before the failover");
    rx_locked[0] = 0;
    cycles(200);
    `NBK_CHECK_EQ(upstream_port, 2'd1, "upstream after failover");
    `NBK_CHECK_EQ(hold_active, 1'b1, "hold after failover");
    `NBK_CHECK_EQ(cmd_enable, 4'h2, "CMD_ENABLE moved with the upstream port");
    cycles(3000);
    u_tx0.far_xoff = 0;

    // The controller clears hold once the flush marker has come in
    wait_controller(controller_reports, 1);
    wait_controller(controller_flushes, 1);
    cycles(3000);
    `NBK_CHECK_EQ(hold_active, 1'b1, "hold until cleared");
    replies = controller_replies;
    send_command(1, chip, 1, NBK_REG_ROUTE, 32'h003);
    wait_controller(controller_replies, replies + 1);
    `NBK_CHECK_EQ(hold_active, 1'b0, "hold cleared");
    u_local.random_data = 1;
    cycles(20000);

    // The old port locks again: the upstream stays
    rx_locked[0] = 1;
    cycles(10000);
    `NBK_CHECK_EQ(upstream_port, 2'd1, "upstream does not move back");
    drain();
    cycles(4000);
    u_scoreboard.final_checks();
  endtask

  //----------------------------------------------------------------------------
  logic reset_watch = 0;
  logic valid_at_reset = 0;

  always @(posedge clk) begin
    if (reset_watch && port_rst[2]) begin
      if (!m_tx_valid[2]) valid_at_reset <= 0;
      `NBK_CHECK(!m_tx_valid[2] || valid_at_reset,
                 "router offers a new packet to a port in soft link reset");
    end
  end

  task automatic test_link_reset();
    packet_t first;
    setup_route(7'd55, 0, 4'h1, 4'hE);
    for (int p = 1; p < 4; p++) rx_traffic(p, 1, 1, 1);
    for (int p = 0; p < 4; p++) tx_random_xoff(p, 1);
    u_local.random_data = 1;
    u_local.gap_max     = 400;
    fork
      for (int i = 0; i < 150; i++) begin
        cycles($urandom_range(500, 100));
        rx_push(0, make_tagged_command(7'd70, 5'd0, SRC_CMD, i));
      end
    join_none
    cycles(30000);

    // Reset port 2 while it receives a packet
    while (!(rx_sop_valid[2])) cycles(1);
    cycles($urandom_range(300, 10));
    u_rx2.random_data = 0;
    u_rx2.queue.delete();
    valid_at_reset = m_tx_valid[2];
    reset_watch    = 1;
    port_rst[2]    = 1;
    rx_locked[2]   = 0;
    cycles(NBK_LINK_RESET_CYCLES - 4);
    `NBK_CHECK_EQ(fifo_level[11:8], 4'd0, "fifo_level in the soft link reset");
    `NBK_CHECK_EQ(cmdq_level[8:6], 3'd0, "cmdq_level in the soft link reset");
    cycles(4);
    port_rst[2]  = 0;
    rx_locked[2] = 1;
    reset_watch  = 0;
    fork
      begin
        cycles(3);
        `NBK_CHECK(fifo_level[11:8] <= 4'd1,
                   "fifo_level after the soft link reset holds at most the new packet");
        `NBK_CHECK_EQ(cmdq_level[8:6], 3'd0, "cmdq_level after the soft link reset");
        `NBK_CHECK_EQ(fc_xoff[2], 1'b0, "fc_xoff after the soft link reset");
      end
    join_none

    // A start-of-packet in the first cycle after the reset
    first = make_data(2, 5000, 7'd8, 5'd1);
    u_rx2.sop_now(first.kind);
    cycles(8 * NBK_CLOCKS_PER_CHAR - 1);
    u_rx2.end_now(first);
    cycles(10);
    u_rx2.seq = 5001;
    rx_traffic(2, 1, 1, 1);
    cycles(30000);
    drain();
    u_scoreboard.final_checks();
    `NBK_CHECK(u_scoreboard.delivered > 200, "traffic after the reset");
  endtask


  //----------------------------------------------------------------------------
  // Cases found by the route protocol model. Each expects the rule that the
  // model proposes.

  task automatic wait_release_reply();
    for (int i = 0; i < 20000 && !u_scoreboard.release_first; i++) cycles(1);
    for (int i = 0; i < 5000 && u_scoreboard.release_first; i++) cycles(1);
    `NBK_CHECK(!u_scoreboard.release_first, "release reply sent");
  endtask

  // The flush marker leaves on the old port while the report waits for the new one
  task automatic test_cex_flush_first();
    logic        [6:0] chip;
    int unsigned       taken_new;
    chip = 7'd81;
    setup_route(chip, 0, 4'h3, 4'hC);
    for (int p = 2; p < 4; p++) rx_traffic(p, 1, 2, 1);
    u_local.random_data = 1;
    u_local.gap_max     = 300;
    cycles(10000);
    u_local.random_data = 0;
    while (u_local.items.size() != 0 || s_local_valid) cycles(1);
    u_tx1.credits = 0;
    taken_new     = tx_taken(1);
    rx_locked[0]  = 0;
    cycles(2);
    for (int i = 0; i < 2000 && u_scoreboard.router_built[0].size() != 0; i++) cycles(1);
    `NBK_CHECK_EQ(u_scoreboard.router_built[0].size(), 0,
                  "flush marker on the old port while the report waits");
    `NBK_CHECK_EQ(u_scoreboard.router_built[1].size(), 1, "report still waiting for the new port");
    cycles(2000);
    u_tx1.credits = -1;
    cycles(2000);
    `NBK_CHECK_EQ(u_scoreboard.router_built[1].size(), 0, "report on the new port after XON");
    cycles(6000);
    `NBK_CHECK_EQ(tx_taken(1), taken_new + 1, "only the report on the new port during hold");
    send_command(1, chip, 1, NBK_REG_ROUTE, 32'h003);
    wait_release_reply();
    u_local.random_data = 1;
    cycles(20000);
    drain();
    u_scoreboard.final_checks();
  endtask

  // A flush marker that has not started when hold is cleared is dropped
  task automatic test_cex_late_flush();
    logic        [6:0] chip;
    int unsigned       taken_old;
    int                executed;
    chip = 7'd82;
    setup_route(chip, 0, 4'h3, 4'hC);
    for (int p = 2; p < 4; p++) rx_traffic(p, 1, 2, 1);
    u_local.random_data = 1;
    u_local.gap_max     = 300;
    cycles(10000);
    u_local.random_data = 0;
    while (u_local.items.size() != 0 || s_local_valid) cycles(1);
    u_tx0.credits = 0;
    cycles(1500);
    u_scoreboard.old_allow = 0;
    taken_old              = tx_taken(0);
    rx_locked[0]           = 0;
    cycles(2);
    for (int i = 0; i < 5000 && u_scoreboard.router_built[1].size() != 0; i++) cycles(1);
    `NBK_CHECK_EQ(u_scoreboard.router_built[1].size(), 0, "report on the new port");
    executed = u_config.executed;
    send_command(1, chip, 1, NBK_REG_ROUTE, 32'h003);
    wait_executed(executed + 1);
    u_scoreboard.router_built[0].delete();
    wait_release_reply();
    u_tx0.credits       = -1;
    u_local.random_data = 1;
    cycles(20000);
    `NBK_CHECK_EQ(tx_taken(0), taken_old, "packets on the old port after hold was cleared");
    drain();
    u_scoreboard.final_checks();
  endtask

  // Losing lock with no other port in the mask holds the chip on its port.
  // When the port locks again the chip fails over to it, with a report and a
  // flush marker there, and a ROUTE write releases it. A data packet into the
  // upstream port is dropped without a count, because HOP_KILL counts only the
  // hop limit.
  task automatic test_cex_no_backup();
    logic [6:0] chip;
    int         executed;
    chip = 7'd83;
    setup_route(chip, 0, 4'h1, 4'hE);
    rx_traffic(1, 1, 3, 1);
    u_local.random_data = 1;
    u_local.gap_max     = 300;
    cycles(5000);
    rx_locked[0] = 0;
    cycles(3000);
    `NBK_CHECK_EQ(upstream_valid, 1'b1, "upstream valid without a backup port");
    `NBK_CHECK_EQ(upstream_port, 2'd0, "upstream unchanged without a backup port");
    `NBK_CHECK_EQ(hold_active, 1'b1, "hold without a backup port");
    `NBK_CHECK_EQ(u_scoreboard.seen_failovers, 0, "no failover without a backup port");
    executed = u_config.executed;
    rx_push(0, make_hit(0, 1, 7'd5, 5'd1));
    cycles(2000);
    `NBK_CHECK_EQ(u_scoreboard.seen_hop_kill[0], 0, "no hop kill for a hit into the upstream port");
    `NBK_CHECK_EQ(int'(fifo_level[3:0]), 0, "hit into the upstream port not queued");
    `NBK_CHECK_EQ(u_config.executed, executed, "hit into the upstream port not executed");
    rx_locked[0] = 1;
    cycles(3000);
    `NBK_CHECK_EQ(hold_active, 1'b1, "hold kept after the upstream port relocks");
    `NBK_CHECK_EQ(u_scoreboard.seen_failovers, 1, "failover to the relocked upstream port");
    executed = u_config.executed;
    send_command(0, chip, 1, NBK_REG_ROUTE, 32'h001);
    wait_executed(executed + 1);
    cycles(100);
    `NBK_CHECK_EQ(hold_active, 1'b0, "hold cleared by the ROUTE write");
    drain();
    u_scoreboard.final_checks();
  endtask

  // A held router keeps a hit from downstream until the release, then sends the reply first
  task automatic test_cex_held_child();
    logic        [6:0] chip;
    int unsigned       taken;
    packet_t           hit;
    chip = 7'd84;
    setup_route(chip, 0, 4'h1, 4'hE);
    send_command(0, chip, 1, NBK_REG_ROUTE, 32'h101);
    for (int i = 0; i < 5000 && !u_scoreboard.hold_blocked; i++) cycles(1);
    `NBK_CHECK(u_scoreboard.hold_blocked, "hold reply has left");
    taken = tx_taken(0);
    hit   = make_hit(2, 0, 7'd6, 5'd1);
    rx_push(2, hit);
    while (rx_pending(2) != 0) cycles(1);
    cycles(8 * NBK_CLOCKS_PER_CHAR + 10);
    `NBK_CHECK_EQ(int'(fifo_level[11:8]), 1, "FIFO_LEVEL of the held hit");
    cycles(3000);
    `NBK_CHECK_EQ(tx_taken(0), taken, "nothing upstream during hold");
    send_command(0, chip, 1, NBK_REG_ROUTE, 32'h001);
    cycles(3000);
    `NBK_CHECK_EQ(tx_taken(0), taken + 2, "reply and hit after the release");
    if (u_tx0.commit_packet.size() >= 2) begin
      `NBK_CHECK_EQ(u_tx0.commit_packet[$], {hit.kind, forwarded(hit.kind, hit.data)},
                    "hit after the reply");
    end
    drain();
    u_scoreboard.final_checks();
  endtask

  // FIFO_LEVEL counts from the start-of-packet, and the report follows the loss of lock
  task automatic test_cex_level_timing();
    logic        [6:0] chip;
    packet_t           hit;
    int unsigned       hit_commit;
    int unsigned       report_commit;
    int                index;
    chip = 7'd85;
    setup_route(chip, 0, 4'h3, 4'hC);

    // Receiving side: the level in the cycle after the start-of-packet
    hit = make_hit(2, 0, 7'd6, 5'd1);
    u_rx2.sop_now(hit.kind);
    #1;
    `NBK_CHECK_EQ(int'(fifo_level[11:8]), 1, "FIFO_LEVEL in the cycle after the start-of-packet");
    cycles(8 * NBK_CLOCKS_PER_CHAR - 2);
    u_rx2.end_now(hit);
    cycles(2000);

    // Sending side: a local hit is committed on port 0, lock drops one cycle later
    index = u_tx0.commit_cycle.size();
    u_local.push(make_hit(SRC_LOCAL, 0, chip, 0));
    while (u_tx0.commit_cycle.size() == index) cycles(1);
    hit_commit = u_tx0.commit_cycle[index];
    cycles(1);
    rx_locked[0] = 0;
    index        = u_tx1.commit_cycle.size();
    for (int i = 0; i < 3000 && u_tx1.commit_cycle.size() == index; i++) cycles(1);
    `NBK_CHECK(u_tx1.commit_cycle.size() > index, "report committed on the new port");
    if (u_tx1.commit_cycle.size() > index) begin
      report_commit = u_tx1.commit_cycle[index];
      $display("level_timing: report committed %0d cycles after the hit",
               report_commit - hit_commit);
      `NBK_CHECK(int'(report_commit - hit_commit) > 0, "report committed after the loss of lock");
      `NBK_CHECK(
          int'(report_commit + NBK_CLOCKS_PER_PACKET - hit_commit) >= NBK_CLOCKS_PER_PACKET,
          "report complete at the next hop no earlier than one packet time after the hit's commit");
    end
    send_command(1, chip, 1, NBK_REG_ROUTE, 32'h003);
    cycles(3000);
    drain();
    u_scoreboard.final_checks();
  endtask

  // A packet waiting for the old port at failover goes to the new port ahead of
  // every later packet of its source. It was taken from the local source before
  // the release reply, so it also leads that reply.
  task automatic test_cex_waiting_packet();
    logic        [ 6:0] chip;
    logic        [65:0] waiting;
    logic        [65:0] reply;
    packet_t            first;
    packet_t            second;
    packet_t            later     [4];
    logic        [65:0] after     [$];
    int unsigned        taken_old;
    int                 index;
    int                 executed;
    chip = 7'd86;
    setup_route(chip, 0, 4'h3, 4'h0);
    // The transmitter takes one hit and then nothing more, as under XOFF, while
    // the router already holds the next one for it
    u_tx0.credits = 1;
    first         = make_hit(SRC_LOCAL, 0, chip, 0);
    second        = make_hit(SRC_LOCAL, 1, chip, 0);
    u_local.push(first);
    u_local.push(second);
    for (int i = 0; i < 5000 && !(tx_taken(0) == 1 && u_local.sent == 2); i++) cycles(1);
    cycles(100);
    `NBK_CHECK(tx_taken(0) == 1 && u_local.sent == 2,
               "one hit in the transmitter and one in the router");
    waiting                = {second.kind, second.data};
    taken_old              = tx_taken(0);
    u_scoreboard.old_allow = 0;
    rx_locked[0]           = 0;
    cycles(2);
    for (int i = 0; i < 3000 && u_scoreboard.router_built[1].size() != 0; i++) cycles(1);
    `NBK_CHECK_EQ(u_scoreboard.router_built[1].size(), 0, "report on the new port");
    index    = u_tx1.commit_packet.size();
    executed = u_config.executed;
    send_command(1, chip, 1, NBK_REG_ROUTE, 32'h003);
    wait_executed(executed + 1);
    cycles(3000);

    // Later hits, after the release. The old transmitter is ready again, and
    // the flush marker it never took was dropped at the release.
    for (int i = 2; i < 4; i++) begin
      later[i] = make_hit(SRC_LOCAL, i, chip, 0);
      u_local.push(later[i]);
    end
    u_scoreboard.router_built[0].delete();
    u_tx0.credits = -1;
    cycles(3000);
    `NBK_CHECK_EQ(tx_taken(0), taken_old, "nothing more for the old port");
    for (int i = index; i < u_tx1.commit_packet.size(); i++)
      if (!is_router_built(u_tx1.commit_packet[i][65:64], u_tx1.commit_packet[i][63:0]))
        after.push_back(u_tx1.commit_packet[i]);
    `NBK_CHECK_EQ(after.size(), 4, "waiting hit, release reply and two later hits on the new port");
    if (after.size() == 4) begin
      reply = after[1];
      `NBK_CHECK_EQ(after[0], waiting, "the waiting hit first on the new port");
      `NBK_CHECK_EQ(reply[NBK_PKT_SUB_HI:NBK_PKT_SUB_LO], NBK_SUB_REPLY,
                    "release reply after the waiting hit");
      for (int i = 2; i < 4; i++)
        `NBK_CHECK_EQ(after[i], {later[i].kind, later[i].data}, $sformatf(
                      "later hit %0d in order", i));
    end
    u_scoreboard.final_checks();
  endtask

  //----------------------------------------------------------------------------
  // Loss markers. Upstream is port 0 and the losses are made on port 2, whose
  // stream is checked here as it commits on port 0, besides the scoreboard.

  int loss_seq[4];

  // Markers are entries of the data FIFO, so the directed tests check
  // FIFO_LEVEL and the flow-control state exactly
  task automatic loss_setup(logic [6:0] chip, bit strict = 1);
    setup_route(chip, 0, 4'h1, 4'hE);
    for (int p = 1; p < 4; p++) `NBK_RX(p, honour_xoff = 0)
    mode_delta = 1;
    cycles(10);
    if (strict) u_scoreboard.fc_mode = u_scoreboard.FC_STRICT;
  endtask

  // One packet of the port's stream, lost or not
  task automatic send_packet(int p, bit bad_crc = 0, bit abort = 0, logic [4:0] hop = 1,
                             bit lost_sop = 0);
    `NBK_RX(p, push(make_data(p, loss_seq[p], 7'd12, hop), bad_crc, abort, lost_sop))
    loss_seq[p]++;
    while (rx_pending(p) != 0) cycles(1);
    cycles(NBK_CLOCKS_PER_PACKET + 2 * NBK_CLOCKS_PER_CHAR + 20);
  endtask

  task automatic send_packets(int p, int count);
    repeat (count) send_packet(p);
  endtask

  // Losses reported in the middle of the reset are not counted
  task automatic soft_reset(int p, bit noise = 0);
    for (int q = 0; q < 4; q++) `NBK_TX(q, withdraw_ok = 1)
    port_rst[p] = 1;
    cycles(1);
    rx_locked[p] = 0;
    cycles(NBK_LINK_RESET_CYCLES / 2);
    if (noise) begin
      `NBK_RX(p, sop_lost_now())
      cycles(2);
      `NBK_RX(p, abort_now())
    end
    cycles(NBK_LINK_RESET_CYCLES / 2 - 1 - (noise ? 3 : 0));
    port_rst[p] = 0;
    cycles(2);
    for (int q = 0; q < 4; q++) `NBK_TX(q, withdraw_ok = 0)
    cycles(50);
    rx_locked[p] = 1;
    cycles(20);
  endtask

  // Port p's packets and markers as they were committed on port 0, from index
  // from on: D<seq> for a packet, M<class>:<count> for a marker
  function automatic string port_stream(int p, int from);
    string text;
    text = "";
    for (int i = from; i < u_tx0.commit_packet.size(); i++) begin
      logic [65:0] packet;
      packet = u_tx0.commit_packet[i];
      if (is_marker(packet[65:64], packet[63:0])) begin
        if (int'(packet[NBK_ERR_SOURCE_HI:NBK_ERR_SOURCE_LO]) == p)
          text = {
            text,
            $sformatf(" M%0d:%0d", marker_class(packet[63:0]), marker_count(packet[63:0]))
          };
      end else if (!is_router_built(packet[65:64], packet[63:0]) &&
                   !(packet[65:64] == NBK_KIND_CTRL &&
                     packet[NBK_PKT_SUB_HI:NBK_PKT_SUB_LO] == NBK_SUB_REPLY) &&
                   int'(packet[TAG_SRC_HI:TAG_SRC_LO]) == p) begin
        text = {text, $sformatf(" D%0d", packet[TAG_SEQ_HI:TAG_SEQ_LO])};
      end
    end
    return text;
  endfunction

  task automatic wait_sent();
    for (int i = 0; i < 200 && !(all_delivered() && !u_tx0.holding); i++)
      cycles(NBK_CLOCKS_PER_PACKET);
    cycles(NBK_CLOCKS_PER_PACKET);
  endtask

  // Lets the transmitter of port 0 take one packet and returns in the cycle it
  // does, so that a test can place an event in the cycle of the read
  task automatic take_one();
    u_tx0.credits = 1;
    #1;
    for (int i = 0; i < 1000 && !(m_tx_valid[0] && m_tx_ready[0]); i++) cycles(1);
    `NBK_CHECK(m_tx_valid[0] && m_tx_ready[0], "packet taken upstream");
  endtask

  // Lost start-of-packet pulses, one every other cycle
  task automatic sop_lost_pulses(int p, int count);
    repeat (count) begin
      `NBK_RX(p, sop_lost_now())
      cycles(1);
    end
  endtask

  task automatic check_stream(int p, int from, string want, string what);
    string seen;
    wait_sent();
    seen = port_stream(p, from);
    `NBK_CHECK(seen == want, $sformatf("%s: port %0d upstream stream is '%s', expected '%s'", what,
               p, seen, want));
  endtask

  function automatic string data_run(int first, int last);
    string text;
    text = "";
    for (int i = first; i <= last; i++) text = {text, $sformatf(" D%0d", i)};
    return text;
  endfunction

  //----------------------------------------------------------------------------
  // The example of the specification: chip 9, bad CRC on port 2
  task automatic test_loss_example();
    int          from;
    logic [65:0] marker;
    bit          found;
    loss_setup(7'd9);
    `NBK_CHECK_EQ(make_marker(7'd9, NBK_ERR_PACKET_CRC, 2, 1), 64'h009A810000C00077,
                  "testbench marker for the example");
    from = u_tx0.commit_packet.size();
    send_packet(2);
    send_packet(2, 1);
    send_packet(2);
    check_stream(2, from, " D0 M4:1 D2", "one bad CRC");
    found = 0;
    for (int i = from; i < u_tx0.commit_packet.size(); i++)
    if (is_marker(u_tx0.commit_packet[i][65:64], u_tx0.commit_packet[i][63:0])) begin
      marker = u_tx0.commit_packet[i];
      found  = 1;
    end
    `NBK_CHECK(found, "marker of the example sent upstream");
    if (found) `NBK_CHECK_EQ(marker, {NBK_KIND_CTRL, 64'h009A810000C00077}, "marker of the example");

    // The next packet is lost too before the marker is read
    u_tx0.credits = 0;
    send_packet(2, 1);
    send_packet(2, 1);
    u_tx0.credits = -1;
    send_packet(2);
    check_stream(2, from, " D0 M4:1 D2 M4:2 D5", "two bad CRCs before the marker is read");
    drain();
    u_scoreboard.final_checks();
  endtask

  //----------------------------------------------------------------------------
  // One marker for each kind of loss, between the packets around it
  task automatic test_loss_kind(string kind);
    int      from;
    string   want;
    packet_t cut;
    packet_t cutter;
    loss_setup(7'd12);
    from = u_tx0.commit_packet.size();
    send_packet(2);
    case (kind)
      "crc": begin
        send_packet(2, 1);
        send_packet(2);
        // Nothing for losses on the upstream port
        rx_push(0, make_command(7'd12, 5'd0, 1'b0, NBK_REG_SCRATCH, 0), 1);
        rx_push(0, make_data(0, 0, 7'd12, 5'd1), 1);
        rx_push(0, make_data(0, 1, 7'd12, 5'd1));
        while (rx_pending(0) != 0) cycles(1);
        cycles(2 * NBK_CLOCKS_PER_PACKET);
        `NBK_CHECK_EQ(u_scoreboard.seen_crc[0], 2, "bad CRCs on the upstream port");
        want = " D0 M4:1 D2";
      end
      "abort": begin
        // Cut by an idle or a code error, then by the next start-of-packet
        send_packet(2, 0, 1);
        send_packet(2);
        cut    = make_data(2, 3, 7'd12, 5'd1);
        cutter = make_data(2, 4, 7'd12, 5'd1);
        u_rx2.sop_now(cut.kind);
        cycles(5 * NBK_CLOCKS_PER_CHAR);
        u_rx2.abort_now(1, cutter.kind);
        cycles(8 * NBK_CLOCKS_PER_CHAR - 2);
        u_rx2.end_now(cutter);
        cycles(2 * NBK_CLOCKS_PER_CHAR);
        loss_seq[2] = 5;
        send_packet(2);
        want = " D0 M14:1 D2 M14:1 D4 D5";
      end
      "hop_kill": begin
        send_packet(2, 0, 0, 5'd31);
        send_packet(2);
        // Commands are not bound upstream: a killed copy or a command from a
        // port without CMD_ENABLE writes no marker
        rx_push(2, make_tagged_command(7'd1, 5'd31, SRC_CMD + 2, 0));
        while (rx_pending(2) != 0) cycles(1);
        cycles(2 * NBK_CLOCKS_PER_PACKET);
        u_config.write_now(NBK_REG_CMD_ENABLE, 32'h5);
        rx_push(2, make_tagged_command(7'd1, 5'd31, SRC_CMD + 2, 1));
        while (rx_pending(2) != 0) cycles(1);
        cycles(2 * NBK_CLOCKS_PER_PACKET);
        `NBK_CHECK_EQ(u_scoreboard.seen_hop_kill[2], 2, "hop_kill_event pulses of port 2");
        want = " D0 M7:1 D2";
      end
      "route_change": begin
        // A marker left in the FIFO of the new upstream port still leaves,
        // and from then on port 0 writes markers and port 1 none
        u_tx0.credits = 0;
        send_packet(1, 1);
        cycles(100);
        u_config.write_now(NBK_REG_ROUTE, 32'h2);
        u_tx0.credits = -1;
        cycles(2 * NBK_CLOCKS_PER_PACKET);
        `NBK_CHECK_EQ(upstream_port, 2'd1, "upstream after the ROUTE write");
        `NBK_CHECK_EQ(u_scoreboard.markers_out[1], 1, "marker of port 1 sent");
        send_packet(1, 1);
        send_packet(1, 0, 1);
        send_packet(0);
        send_packet(0, 1);
        send_packet(0);
        send_packet(2);
        wait_sent();
        `NBK_CHECK_EQ(u_scoreboard.markers_out[1], 1, "markers of the upstream port");
        `NBK_CHECK_EQ(u_scoreboard.markers_out[0], 1, "markers of the former upstream port");
        want = " D0";
      end
      "overflow": begin
        u_tx0.credits = 0;
        send_packets(2, NBK_DATA_FIFO_PACKETS);
        `NBK_CHECK_EQ(int'(fifo_level[11:8]), NBK_DATA_FIFO_PACKETS, "fifo_level of the full FIFO");
        send_packet(2);
        `NBK_CHECK_EQ(int'(fifo_level[11:8]), NBK_DATA_FIFO_PACKETS,
                      "fifo_level with the loss pending");
        u_tx0.credits = -1;
        cycles(NBK_CLOCKS_PER_PACKET);
        send_packet(2);
        want = {data_run(0, NBK_DATA_FIFO_PACKETS), $sformatf(
                " M10:1 D%0d", NBK_DATA_FIFO_PACKETS + 2)};
      end
      "sop_lost": begin
        send_packet(2, 0, 0, 5'd1, 1);
        send_packet(2);
        want = " D0 M6:1 D2";
      end
      "lock": begin
        // No packet open
        rx_locked[2] = 0;
        cycles(500);
        rx_locked[2] = 1;
        cycles(100);
        send_packet(2);
        // A packet open: the receiver cuts it in the next cycle
        u_rx2.follow_lock = 1;
        rx_push(2, make_data(2, loss_seq[2], 7'd12, 5'd1));
        loss_seq[2]++;
        while (!rx_sop_valid[2]) cycles(1);
        cycles($urandom_range(300, 10));
        rx_locked[2] = 0;
        cycles(500);
        rx_locked[2] = 1;
        cycles(100);
        send_packet(2);
        wait_sent();
        // A loss of lock adds to an unread marker
        u_rx2.follow_lock = 0;
        u_tx0.credits     = 0;
        send_packet(2, 1);
        rx_locked[2] = 0;
        cycles(500);
        rx_locked[2] = 1;
        cycles(100);
        u_tx0.credits = -1;
        send_packet(2);
        want = " D0 M8:1 D1 M8:2 D3 M4:2 D5";
      end
      "link_reset": begin
        // Nothing stored
        soft_reset(2);
        send_packet(2);
        // Two packets and a marker stored, a third packet open
        u_tx0.credits = 0;
        send_packet(2);
        send_packet(2, 1);
        send_packet(2);
        rx_push(2, make_data(2, loss_seq[2], 7'd12, 5'd1));
        loss_seq[2]++;
        while (!rx_sop_valid[2]) cycles(1);
        cycles(100);
        `NBK_CHECK_EQ(int'(fifo_level[11:8]), 4, "fifo_level before the soft link reset");
        soft_reset(2, 1);
        `NBK_CHECK_EQ(int'(fifo_level[11:8]), 1, "fifo_level after the soft link reset");
        u_tx0.credits = -1;
        send_packet(2);
        wait_sent();
        // A full FIFO with a loss pending: the pending loss is discarded
        u_tx0.credits = 0;
        send_packets(2, NBK_DATA_FIFO_PACKETS);
        send_packet(2, 1);
        soft_reset(2);
        u_tx0.credits = -1;
        send_packet(2);
        wait_sent();
        // A start-of-packet in the cycle before the reset is not yet in FIFO_LEVEL
        cut = make_data(2, 99, 7'd12, 5'd1);
        fork
          u_rx2.sop_now(cut.kind);
        join_none
        cycles(1);
        soft_reset(2);
        send_packet(2);
        wait_sent();
        // Nor is a read in that cycle
        u_tx0.credits = 0;
        send_packets(2, 3);
        take_one();
        cycles(1);
        soft_reset(2);
        u_tx0.credits = -1;
        send_packet(2);
        want = {" D0 M8:0 D1 M8:4 D6 M8:8 D16 M8:0 D17 D18 M8:3 D21"};
      end
      default: `NBK_ERROR($sformatf("unknown loss kind %s", kind));
    endcase
    check_stream(2, from, want, kind);
    drain();
    u_scoreboard.final_checks();
  endtask

  //----------------------------------------------------------------------------
  // Losses in a row: one marker while it is unread, a new one once it is read
  task automatic test_loss_burst();
    int from;
    loss_setup(7'd13);
    from          = u_tx0.commit_packet.size();
    u_tx0.credits = 0;
    send_packet(2);
    send_packet(2, 1);
    send_packet(2, 0, 1);
    send_packet(2, 0, 0, 5'd1, 1);
    send_packet(2, 0, 0, 5'd31);
    send_packet(2);
    send_packet(2, 0, 0, 5'd1, 1);
    u_tx0.credits = -1;
    check_stream(2, from, " D0 M4:4 D5 M6:1", "losses in a row");

    // A loss in the cycle the marker is read makes a new marker
    u_tx0.credits = 0;
    send_packet(2, 1);
    cycles(50);
    take_one();
    u_rx2.sop_lost_now();
    cycles(50);
    u_rx2.sop_lost_now();
    cycles(50);
    u_tx0.credits = -1;
    send_packet(2);
    check_stream(2, from, " D0 M4:4 D5 M6:1 M4:1 M6:2 D8", "loss in the cycle of the read");

    // A loss after the read
    u_tx0.credits = 0;
    send_packet(2, 1);
    cycles(50);
    u_tx0.credits = 1;
    cycles(20);
    send_packet(2, 0, 0, 5'd1, 1);
    u_tx0.credits = -1;
    send_packet(2);
    check_stream(2, from, " D0 M4:4 D5 M6:1 M4:1 M6:2 D8 M4:1 M6:1 D11", "loss after the read");
    drain();
    u_scoreboard.final_checks();
  endtask

  //----------------------------------------------------------------------------
  // Losses at a full FIFO are pending until a slot is free
  task automatic test_loss_full_fifo();
    int      from;
    int      first;
    packet_t late;
    string   want;
    loss_setup(7'd14);
    from          = u_tx0.commit_packet.size();

    // A bad CRC, a lost start-of-packet and an overflow at a full FIFO
    u_tx0.credits = 0;
    send_packets(2, NBK_DATA_FIFO_PACKETS);
    send_packet(2, 1);
    send_packet(2, 0, 0, 5'd1, 1);
    send_packet(2);
    send_packet(2, 0, 1);
    send_packet(2, 0, 0, 5'd31);
    `NBK_CHECK_EQ(int'(fifo_level[11:8]), NBK_DATA_FIFO_PACKETS, "fifo_level with losses pending");
    u_tx0.credits = -1;
    cycles(NBK_CLOCKS_PER_PACKET);
    send_packet(2);
    want = {data_run(0, 7), " M4:5 D13"};
    check_stream(2, from, want, "losses at a full FIFO");
    drain(20000);

    // A packet without a reservation ends in the cycle the pending loss is written
    u_tx0.credits = 0;
    first         = loss_seq[2];
    send_packets(2, NBK_DATA_FIFO_PACKETS);
    u_rx2.sop_lost_now();
    cycles(50);
    late = make_data(2, loss_seq[2], 7'd12, 5'd1);
    loss_seq[2]++;
    u_rx2.sop_now(late.kind);
    cycles(8 * NBK_CLOCKS_PER_CHAR - 2);
    take_one();
    cycles(1);
    u_rx2.end_now(late);
    cycles(50);
    u_tx0.credits = -1;
    send_packet(2);
    want = {want, data_run(first, first + 7), $sformatf(" M6:2 D%0d", first + 9)};
    check_stream(2, from, want, "packet ending in the cycle of the pending write");
    drain(20000);

    // A loss of lock with the last slot reserved: one marker in that slot
    u_tx0.credits = 0;
    first         = loss_seq[2];
    send_packets(2, NBK_DATA_FIFO_PACKETS - 1);
    u_rx2.follow_lock = 1;
    rx_push(2, make_data(2, loss_seq[2], 7'd12, 5'd1));
    loss_seq[2]++;
    while (!rx_sop_valid[2]) cycles(1);
    cycles(100);
    rx_locked[2] = 0;
    cycles(500);
    rx_locked[2] = 1;
    cycles(100);
    u_tx0.credits = -1;
    send_packet(2);
    want = {want, data_run(first, first + 6), $sformatf(" M8:2 D%0d", first + 8)};
    check_stream(2, from, want, "loss of lock with the last slot reserved");
    drain(20000);

    // The pending loss goes ahead of a start-of-packet in the cycle it is
    // written, which then finds the FIFO full
    u_rx2.follow_lock = 0;
    u_tx0.credits     = 0;
    first             = loss_seq[2];
    send_packets(2, NBK_DATA_FIFO_PACKETS);
    u_rx2.sop_lost_now();
    cycles(50);
    late = make_data(2, loss_seq[2], 7'd12, 5'd1);
    loss_seq[2]++;
    take_one();
    cycles(1);
    u_rx2.sop_now(late.kind);
    cycles(8 * NBK_CLOCKS_PER_CHAR - 2);
    u_rx2.end_now(late);
    cycles(50);
    u_tx0.credits = -1;
    send_packet(2);
    want = {want, data_run(first, first + 7), $sformatf(" M6:2 D%0d", first + 9)};
    check_stream(2, from, want, "start-of-packet in the cycle of the pending write");
    drain();
    u_scoreboard.final_checks();
  endtask

  //----------------------------------------------------------------------------
  // Markers between the right packets while every port is busy and the
  // upstream port is stopped at random
  task automatic test_loss_order();
    loss_setup(7'd16, 0);
    u_config.write_now(NBK_REG_HOP_LIMIT, 32'd25);
    for (int p = 1; p < 4; p++) begin
      rx_traffic(p, 1, 2, 1, 6, 6, 0, 6);
      `NBK_RX(p, sop_lost_percent = 6)
      `NBK_RX(p, honour_xoff = 1)
    end
    u_tx0.xon_min  = 100;
    u_tx0.xon_max  = 3000;
    u_tx0.xoff_min = 100;
    u_tx0.xoff_max = 4000;
    tx_random_xoff(0, 1);
    cycles(150000);
    drain();
    u_scoreboard.final_checks();
    for (int p = 1; p < 4; p++)
      `NBK_CHECK(u_scoreboard.markers_out[p] >= 5, $sformatf("markers from port %0d", p));
  endtask

  //----------------------------------------------------------------------------
  // Everything at random with delta coding on
  bit lock_noise = 0;

  always begin
    cycles(1);
    if (lock_noise) begin
      int p;
      cycles($urandom_range(20000, 4000));
      p = $urandom_range(2, 1);
      if (lock_noise) begin
        rx_locked[p] = 0;
        cycles($urandom_range(2000, 50));
        rx_locked[p] = 1;
      end
    end
  end

  task automatic test_loss_random();
    int          upstream;
    logic [31:0] weights;
    logic [ 6:0] chip;
    upstream = 0;
    chip     = 7'($urandom_range(120, 1));
    weights  = 0;
    for (int p = 0; p < 4; p++) weights[8*p+:8] = 8'($urandom_range(4, 0));
    u_config.write_now(NBK_REG_WEIGHT, weights);
    u_config.write_now(NBK_REG_HOP_LIMIT, 32'($urandom_range(28, 22)));
    loss_setup(chip, 0);
    for (int p = 1; p < 4; p++) begin
      rx_traffic(p, 1, 3, 2, 4, 4, 3, 10);
      `NBK_RX(p, sop_lost_percent = 4)
      `NBK_RX(p, honour_xoff = p != 3)
      `NBK_RX(p, follow_lock = p != 3)
      tx_random_xoff(p, 1);
    end
    tx_random_xoff(0, 1);
    u_local.random_data    = 1;
    u_local.gap_max        = 800;
    u_config.ready_percent = 60;
    lock_noise             = 1;
    for (int i = 0; i < 300; i++) begin
      int         pick;
      logic [4:0] hop;
      cycles($urandom_range(1200, 100));
      pick = $urandom_range(99, 0);
      hop  = 5'($urandom_range(5, 0));
      if (pick < 40) rx_push(0, make_tagged_command(chip, hop, SRC_CMD, i));
      else if (pick < 60)
        rx_push(0, make_tagged_command(NBK_CHIP_ID_BROADCAST, hop, SRC_CMD, i));
      else rx_push(0, make_tagged_command(7'($urandom_range(125, 0)), hop, SRC_CMD, i));
      if (i == 150) soft_reset(1);
    end
    lock_noise = 0;
    cycles(3000);
    for (int p = 1; p < 4; p++) rx_locked[p] = 1;
    drain();
    u_scoreboard.final_checks();
    for (int p = 1; p < 4; p++)
      `NBK_CHECK(u_scoreboard.markers_out[p] > 0, $sformatf("markers from port %0d", p));
    `NBK_CHECK(u_scoreboard.expect_overflow[3] > 0, "overflows on the port that ignores XOFF");
  endtask

  //----------------------------------------------------------------------------
  // Delta coding off: the same losses write nothing, a pending loss is
  // discarded, and a marker already stored still leaves
  task automatic test_loss_delta_off();
    int from;
    loss_setup(7'd17);
    mode_delta = 0;
    from       = u_tx0.commit_packet.size();
    send_packet(2);
    send_packet(2, 1);
    send_packet(2, 0, 1);
    send_packet(2, 0, 0, 5'd31);
    send_packet(2, 0, 0, 5'd1, 1);
    rx_locked[2] = 0;
    cycles(500);
    rx_locked[2] = 1;
    cycles(100);
    send_packet(2);
    u_tx0.credits = 0;
    send_packets(2, NBK_DATA_FIFO_PACKETS);
    send_packet(2);
    u_tx0.credits = -1;
    cycles(NBK_CLOCKS_PER_PACKET);
    send_packet(2);
    wait_sent();
    soft_reset(2);
    send_packet(2);
    check_stream(2, from, {" D0 D5", data_run(6, 13), " D15 D16"}, "delta coding off");
    `NBK_CHECK_EQ(u_scoreboard.seen_crc[2], 1, "crc_error_event pulses");
    `NBK_CHECK_EQ(u_scoreboard.seen_hop_kill[2], 1, "hop_kill_event pulses");
    `NBK_CHECK_EQ(u_scoreboard.seen_overflow[2], 1, "fifo_overflow_event pulses");
    drain(20000);

    // A pending loss is discarded when delta coding goes off
    from          = u_tx0.commit_packet.size();
    mode_delta    = 1;
    u_tx0.credits = 0;
    send_packets(2, NBK_DATA_FIFO_PACKETS);
    send_packet(2);
    mode_delta = 0;
    cycles(20);
    u_tx0.credits = -1;
    cycles(NBK_CLOCKS_PER_PACKET);
    send_packet(2);
    check_stream(2, from, {data_run(17, 24), " D26"}, "pending loss discarded");
    drain(20000);

    // A stored marker leaves, and a loss with delta coding off does not add to it
    from          = u_tx0.commit_packet.size();
    mode_delta    = 1;
    u_tx0.credits = 0;
    send_packet(2);
    send_packet(2, 1);
    mode_delta = 0;
    send_packet(2, 1);
    u_tx0.credits = -1;
    send_packet(2);
    check_stream(2, from, " D27 M4:1 D30", "stored marker after delta coding went off");
    drain();
    u_scoreboard.final_checks();
  endtask

  //----------------------------------------------------------------------------
  // Counts saturate at FFFF, in a stored marker and in a pending loss
  task automatic test_loss_saturate();
    int from;
    loss_setup(7'd18);
    from          = u_tx0.commit_packet.size();
    u_tx0.credits = 0;
    send_packet(2, 1);
    sop_lost_pulses(2, 65540);
    cycles(10);
    send_packets(2, NBK_DATA_FIFO_PACKETS - 1);
    sop_lost_pulses(2, 65540);
    cycles(10);
    u_tx0.credits = -1;
    cycles(3 * NBK_CLOCKS_PER_PACKET);
    send_packet(2);
    check_stream(2, from, {" M4:65535", data_run(1, 7), " M6:65535 D8"}, "saturated counts");
    drain();
    u_scoreboard.final_checks();
  endtask

  //----------------------------------------------------------------------------
  initial begin
    string       test;
    int unsigned seed;
    seed = nbk_tb_pkg::tb_seed();
    void'($urandom(seed));
    if (!$value$plusargs("test=%s", test)) test = "random";
    foreach (controller_last[s]) controller_last[s] = -1;
    if ($test$plusargs("verbose")) u_scoreboard.verbose = 1;
    reset_dut();
    case (test)
      "random":            test_random();
      "fifo_threshold":    test_fifo_threshold();
      "commands":          test_commands();
      "hop_kill":          test_hop_kill();
      "hold_route_change": test_hold_route_change();
      "failover":          test_failover();
      "link_reset":        test_link_reset();
      "model_cex_1":       test_cex_flush_first();
      "model_cex_2":       test_cex_late_flush();
      "model_cex_3":       test_cex_no_backup();
      "model_cex_4":       test_cex_held_child();
      "model_cex_5":       test_cex_level_timing();
      "model_cex_6":       test_cex_waiting_packet();
      "loss_example":      test_loss_example();
      "loss_kind": begin
        string kind;
        if (!$value$plusargs("kind=%s", kind)) kind = "crc";
        test_loss_kind(kind);
      end
      "loss_burst":        test_loss_burst();
      "loss_full_fifo":    test_loss_full_fifo();
      "loss_order":        test_loss_order();
      "loss_random":       test_loss_random();
      "loss_delta_off":    test_loss_delta_off();
      "loss_saturate":     test_loss_saturate();
      default:             `NBK_ERROR($sformatf("unknown test %s", test));
    endcase
    `NBK_FINISH;
  end

endmodule
