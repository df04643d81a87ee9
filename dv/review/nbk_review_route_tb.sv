// Router, packet builder and configuration joined as in the chip, with
// port models that speak the router's receiver and transmitter interfaces
`include "nbk_tb.svh"

module nbk_review_route_tb;

  `include "nbk_defs.vh"

  localparam int PORTS = NBK_NUM_PORTS;
  localparam logic [6:0] CHIP = 7'd9;

  // Cycles from the start-of-packet decode to the packet's end at our receiver
  localparam int SOP_TO_END = 8 * NBK_CLOCKS_PER_CHAR;

  // Cycles until the far end acts on our flow-control state. The worst case
  // of the round-trip budget, less the start-of-packet decode.
  localparam int FLOW_DELAY = 500;

  // Flow-control comparison: the state must follow the model within this
  // many cycles
  localparam int FLOW_SLACK = 4;

  // Source chip IDs of data packets injected on port p
  localparam int DATA_SOURCE = 20;

  logic clk = 1'b0;
  logic rst = 1'b1;

  always #5 clk = ~clk;

  nbk_tb_watchdog #(.DEFAULT_CYCLES(400000)) u_watchdog (.clk(clk));

  longint unsigned cycle_count = 0;
  logic [31:0] now = '0;

  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    now <= rst ? 32'd0 : now + 32'd1;
  end

  // Router
  logic [  PORTS-1:0] rx_sop_valid = '0;
  logic [2*PORTS-1:0] rx_sop_kind = '0;
  logic [  PORTS-1:0] rx_pkt_valid = '0;
  logic [     255:0] rx_pkt_data = '0;
  logic [2*PORTS-1:0] rx_pkt_kind = '0;
  logic [  PORTS-1:0] rx_pkt_crc_ok = '0;
  logic [  PORTS-1:0] rx_pkt_abort = '0;
  logic [  PORTS-1:0] locked = '0;
  logic [  PORTS-1:0] m_tx_valid;
  logic [  PORTS-1:0] m_tx_ready;
  logic [     255:0] m_tx_data;
  logic [2*PORTS-1:0] m_tx_kind;
  logic [  PORTS-1:0] fc_xoff;
  logic [  PORTS-1:0] fc_resend;

  logic        local_valid;
  logic        local_ready;
  logic [63:0] local_data;
  logic [ 1:0] local_kind;
  logic        local_port_valid;
  logic [ 1:0] local_port;
  logic        local_hold_mark;

  logic        router_cmd_valid;
  logic        router_cmd_ready;
  logic [63:0] cmd_data;
  logic [ 1:0] cmd_port;
  logic        config_cmd_ready;
  logic        cmd_gate = 1'b1;

  logic [ 1:0] upstream_port;
  logic        upstream_valid;
  logic        hold_active;
  logic        upstream_change;
  logic [ 1:0] upstream_old;
  logic [ 1:0] upstream_new;
  logic        failover_event;
  logic [ 3:0] crc_error_event;
  logic [ 3:0] fifo_overflow_event;
  logic [ 3:0] hop_kill_event;
  logic [ 3:0] pkt_in_event;
  logic [15:0] fifo_level;
  logic [11:0] cmdq_level;

  // Configuration outputs
  logic [  6:0] cfg_chip_id;
  logic [  1:0] cfg_readout;
  logic         cfg_src_self;
  logic         cfg_src_cross;
  logic         cfg_src_periodic;
  logic         cfg_src_inject;
  logic [  3:0] cfg_failover_mask;
  logic         cfg_hold;
  logic         route_write;
  logic [  3:0] cfg_command_mask;
  logic [  3:0] cfg_cmd_enable;
  logic [  7:0] cfg_port_mode;
  logic [  3:0] port_soft_reset;
  logic [ 31:0] cfg_weight;
  logic [  4:0] cfg_hop_limit;
  logic [  7:0] cfg_lock_errors;
  logic [ 15:0] cfg_lock_window;
  logic [  7:0] cfg_lock_commas;
  logic [ 15:0] cfg_horizon;
  logic [ 13:0] cfg_latency;
  logic [ 12:0] cfg_pre;
  logic [ 15:0] cfg_post;
  logic [  7:0] cfg_holdoff;
  logic [  1:0] cfg_samples;
  logic [  7:0] cfg_conv_timeout;
  logic [ 31:0] cfg_period;
  logic [ 31:0] cfg_inj_time;
  logic [ 31:0] cfg_sync_base;
  logic [  7:0] cfg_inj_code;
  logic [ 63:0] cfg_inj_mask;
  logic [ 63:0] cfg_ch_enable;
  logic [ 10:0] cfg_run_room;
  logic [  3:0] probe_request;
  logic         probe_all_request;
  logic         clear_counters;
  logic [ 63:0] fe_channel_enable;
  logic [255:0] fe_threshold_trim;
  logic [  7:0] fe_test_pulse_level;

  logic        reply_valid;
  logic        reply_ready;
  logic [40:0] reply_payload;
  logic        reply_port_valid;
  logic [ 1:0] reply_port;
  logic        reply_hold_mark;

  // The gate stands in for a configuration unit that is not taking commands
  assign router_cmd_ready = config_cmd_ready && cmd_gate;

  nbk_router u_router (
      .clk(clk),
      .rst(rst),
      .rx_sop_valid(rx_sop_valid),
      .rx_sop_kind(rx_sop_kind),
      .rx_pkt_valid(rx_pkt_valid),
      .rx_pkt_data(rx_pkt_data),
      .rx_pkt_kind(rx_pkt_kind),
      .rx_pkt_crc_ok(rx_pkt_crc_ok),
      .rx_pkt_abort(rx_pkt_abort),
      .rx_locked(locked),
      .port_rst(port_soft_reset),
      .rx_sop_lost(4'b0000),
      .mode_delta(1'b0),
      .m_tx_valid(m_tx_valid),
      .m_tx_ready(m_tx_ready),
      .m_tx_pending(),
      .m_tx_data(m_tx_data),
      .m_tx_kind(m_tx_kind),
      .fc_xoff(fc_xoff),
      .fc_resend(fc_resend),
      .s_local_valid(local_valid),
      .s_local_ready(local_ready),
      .s_local_data(local_data),
      .s_local_kind(local_kind),
      .s_local_port_valid(local_port_valid),
      .s_local_port(local_port),
      .s_local_hold_mark(local_hold_mark),
      .m_cmd_valid(router_cmd_valid),
      .m_cmd_ready(router_cmd_ready),
      .m_cmd_data(cmd_data),
      .m_cmd_port(cmd_port),
      .chip_id(cfg_chip_id),
      .failover_mask(cfg_failover_mask),
      .hold(cfg_hold),
      .route_write(route_write),
      .command_mask(cfg_command_mask),
      .cmd_enable(cfg_cmd_enable),
      .weight(cfg_weight),
      .hop_limit(cfg_hop_limit),
      .upstream_port(upstream_port),
      .upstream_valid(upstream_valid),
      .hold_active(hold_active),
      .upstream_change(upstream_change),
      .upstream_old(upstream_old),
      .upstream_new(upstream_new),
      .failover_event(failover_event),
      .crc_error_event(crc_error_event),
      .fifo_overflow_event(fifo_overflow_event),
      .hop_kill_event(hop_kill_event),
      .pkt_in_event(pkt_in_event),
      .fifo_level(fifo_level),
      .cmdq_level(cmdq_level)
  );

  nbk_packet_builder u_builder (
      .clk(clk),
      .rst(rst),
      .chip_id(cfg_chip_id),
      .mode_delta(1'b0),
      .reference_cut(1'b0),
      .s_evt_valid(1'b0),
      .s_evt_ready(),
      .s_evt_kind(2'd0),
      .s_evt_body(44'd0),
      .s_evt_fine(1'b0),
      .s_evt_q(2'd0),
      .s_reply_valid(reply_valid),
      .s_reply_ready(reply_ready),
      .s_reply_payload(reply_payload),
      .s_reply_port_valid(reply_port_valid),
      .s_reply_port(reply_port),
      .s_reply_hold_mark(reply_hold_mark),
      .err_valid(16'd0),
      .err_source(96'd0),
      .err_count(48'd0),
      .m_pkt_valid(local_valid),
      .m_pkt_ready(local_ready),
      .m_pkt_data(local_data),
      .m_pkt_kind(local_kind),
      .m_pkt_port_valid(local_port_valid),
      .m_pkt_port(local_port),
      .m_pkt_hold_mark(local_hold_mark)
  );

  nbk_config u_config (
      .clk(clk),
      .rst(rst),
      .s_cmd_valid(router_cmd_valid && cmd_gate),
      .s_cmd_ready(config_cmd_ready),
      .s_cmd_data(cmd_data),
      .s_cmd_port(cmd_port),
      .m_reply_valid(reply_valid),
      .m_reply_ready(reply_ready),
      .m_reply_payload(reply_payload),
      .m_reply_port_valid(reply_port_valid),
      .m_reply_port(reply_port),
      .m_reply_hold_mark(reply_hold_mark),
      .upstream_valid(upstream_valid),
      .upstream_port(upstream_port),
      .upstream_change(upstream_change),
      .upstream_old(upstream_old),
      .upstream_new(upstream_new),
      .hold_active(hold_active),
      .port_locked(locked),
      .epoch(2'd0),
      .now(now),
      .failover_event(failover_event),
      .fine_active(1'b0),
      .cfg_chip_id(cfg_chip_id),
      .cfg_readout(cfg_readout),
      .cfg_src_self(cfg_src_self),
      .cfg_src_cross(cfg_src_cross),
      .cfg_src_periodic(cfg_src_periodic),
      .cfg_src_inject(cfg_src_inject),
      .cfg_failover_mask(cfg_failover_mask),
      .cfg_hold(cfg_hold),
      .route_write(route_write),
      .cfg_command_mask(cfg_command_mask),
      .cfg_cmd_enable(cfg_cmd_enable),
      .cfg_port_mode(cfg_port_mode),
      .port_soft_reset(port_soft_reset),
      .cfg_weight(cfg_weight),
      .cfg_hop_limit(cfg_hop_limit),
      .cfg_lock_errors(cfg_lock_errors),
      .cfg_lock_window(cfg_lock_window),
      .cfg_lock_commas(cfg_lock_commas),
      .cfg_horizon(cfg_horizon),
      .cfg_latency(cfg_latency),
      .cfg_pre(cfg_pre),
      .cfg_post(cfg_post),
      .cfg_holdoff(cfg_holdoff),
      .cfg_samples(cfg_samples),
      .cfg_conv_timeout(cfg_conv_timeout),
      .cfg_period(cfg_period),
      .cfg_inj_time(cfg_inj_time),
      .cfg_sync_base(cfg_sync_base),
      .cfg_inj_code(cfg_inj_code),
      .cfg_inj_fine(),
      .cfg_fine(),
      .cfg_delta(),
      .cfg_inj_mask(cfg_inj_mask),
      .cfg_ch_enable(cfg_ch_enable),
      .cfg_run_room(cfg_run_room),
      .probe_request(probe_request),
      .probe_all_request(probe_all_request),
      .clear_counters(clear_counters),
      .fe_channel_enable(fe_channel_enable),
      .fe_threshold_trim(fe_threshold_trim),
      .fe_test_pulse_level(fe_test_pulse_level),
      .ch_hit_event(64'd0),
      .ch_drop_event(64'd0),
      .ch_timeout_event(64'd0),
      .ch_late_done_event(64'd0),
      .fine_event(64'd0),
      .fine_event_q(128'd0),
      .buf_drop_event(1'b0),
      .trig_accepted_event(1'b0),
      .trig_late_event(1'b0),
      .trig_busy_event(1'b0),
      .trig_missed_event(1'b0),
      .sync_count_event(1'b0),
      .stale_event(1'b0),
      .last_delta(32'd0),
      .code_error_event(4'd0),
      .disp_error_event(4'd0),
      .crc_error_event(crc_error_event),
      .field_error_event(4'd0),
      .prbs_error_event(4'd0),
      .pkt_in_event(pkt_in_event),
      .pkt_sent_event(pkt_sent),
      .xoff_wait(4'd0),
      .port_delay(72'd0),
      .port_stale(4'd0),
      .port_drift(32'd0),
      .fifo_overflow_event(fifo_overflow_event),
      .hop_kill_event(hop_kill_event),
      .lock_lost_event(4'd0),
      .abort_event(4'd0),
      .fifo_level(fifo_level),
      .cmdq_level(cmdq_level),
      .kchar_sent_event(4'd0)
  );

  // Packet helpers

  function automatic logic [7:0] packet_crc(logic [1:0] kind, logic [63:0] packet);
    logic [57:0] bits = {kind, packet[63:8]};
    logic [7:0] crc = NBK_CRC_INIT;
    for (int index = 57; index >= 0; index--) begin
      logic feedback = crc[7] ^ bits[index];
      crc = {crc[6:0], 1'b0} ^ (feedback ? NBK_CRC_POLY : 8'h00);
    end
    return crc;
  endfunction

  function automatic logic [63:0] command_packet(logic [6:0] chip, bit write, logic [7:0] address,
                                                 logic [31:0] value);
    logic [63:0] packet = '0;
    packet[NBK_PKT_CHIP_HI:NBK_PKT_CHIP_LO] = chip;
    packet[NBK_PKT_SUB_HI:NBK_PKT_SUB_LO] = NBK_SUB_COMMAND;
    packet[NBK_CMD_WRITE] = write;
    packet[NBK_CMD_ADDR_HI:NBK_CMD_ADDR_LO] = address;
    packet[NBK_CMD_DATA_HI:NBK_CMD_DATA_LO] = value;
    packet[NBK_PKT_CRC_HI:NBK_PKT_CRC_LO] = packet_crc(NBK_KIND_CTRL, packet);
    return packet;
  endfunction

  function automatic logic [63:0] data_packet(int port, int serial);
    logic [63:0] packet = '0;
    packet[NBK_PKT_CHIP_HI:NBK_PKT_CHIP_LO] = 7'(DATA_SOURCE + port);
    packet[NBK_HIT_CHANNEL_HI:NBK_HIT_CHANNEL_LO] = 6'(serial);
    packet[NBK_HIT_STAMP_HI:NBK_HIT_STAMP_LO] = 24'(serial);
    packet[NBK_PKT_CRC_HI:NBK_PKT_CRC_LO] = packet_crc(NBK_KIND_HIT, packet);
    return packet;
  endfunction

  function automatic bit is_command(logic [1:0] kind, logic [63:0] packet);
    return kind == NBK_KIND_CTRL && packet[NBK_PKT_SUB_HI:NBK_PKT_SUB_LO] == NBK_SUB_COMMAND;
  endfunction

  function automatic bit is_reply(logic [1:0] kind, logic [63:0] packet);
    return kind == NBK_KIND_CTRL && packet[NBK_PKT_SUB_HI:NBK_PKT_SUB_LO] == NBK_SUB_REPLY;
  endfunction

  task automatic cycle(int count = 1);
    repeat (count) @(negedge clk);
  endtask

  // Flow-control state as the far end sees it, FLOW_DELAY cycles late
  logic [PORTS-1:0] flow_history[1024];

  always @(posedge clk) flow_history[cycle_count%1024] <= fc_xoff;

  function automatic bit far_sees_xoff(int port);
    if (cycle_count < FLOW_DELAY) return 1'b0;
    return flow_history[(cycle_count-FLOW_DELAY)%1024][port];
  endfunction

  // Receive side: one packet each 360 cycles per port, starting only on XON
  typedef struct {
    logic [63:0] data;
    logic [1:0]  kind;
  } packet_t;

  packet_t rx_queue[PORTS][$];
  int rx_started[PORTS];

  function automatic bit port_in_test(int port);
    return cfg_port_mode[2*port+:2] != NBK_PORT_MODE_NORMAL || port_soft_reset[port];
  endfunction

  task automatic receiver(int port);
    packet_t packet;
    forever begin
      while (rx_queue[port].size() == 0 || far_sees_xoff(port) || port_in_test(port) || !locked[port])
        cycle();
      packet = rx_queue[port].pop_front();
      rx_started[port]++;
      rx_sop_valid[port] = 1'b1;
      rx_sop_kind[2*port+:2] = packet.kind;
      cycle();
      rx_sop_valid[port] = 1'b0;
      cycle(SOP_TO_END - 1);
      rx_pkt_valid[port] = 1'b1;
      rx_pkt_data[64*port+:64] = packet.data;
      rx_pkt_kind[2*port+:2] = packet.kind;
      rx_pkt_crc_ok[port] = 1'b1;
      cycle();
      rx_pkt_valid[port] = 1'b0;
      rx_pkt_crc_ok[port] = 1'b0;
      cycle(NBK_CLOCKS_PER_PACKET - SOP_TO_END - 1);
    end
  endtask

  task automatic send_command(int port, logic [6:0] chip, bit write, logic [7:0] address,
                              logic [31:0] value);
    packet_t packet;
    packet.data = command_packet(chip, write, address, value);
    packet.kind = NBK_KIND_CTRL;
    rx_queue[port].push_back(packet);
  endtask

  // Transmit side: takes one packet, then is busy for a packet time
  typedef struct {
    logic [63:0] data;
    logic [1:0]  kind;
    longint unsigned accepted;
  } sent_t;

  sent_t tx_log[PORTS][$];
  int tx_busy[PORTS];
  logic [PORTS-1:0] tx_pause = '0;
  logic [PORTS-1:0] tx_stop_after_data = '0;
  logic [PORTS-1:0] pkt_sent = '0;

  always_comb begin
    for (int port = 0; port < PORTS; port++)
      m_tx_ready[port] = tx_busy[port] == 0 && !tx_pause[port] &&
          cfg_port_mode[2*port+:2] == NBK_PORT_MODE_NORMAL;
  end

  always @(posedge clk) begin
    sent_t sent;
    for (int port = 0; port < PORTS; port++) begin
      pkt_sent[port] <= !rst && tx_busy[port] == 1;
      if (rst) begin
        tx_busy[port] = 0;
      end else if (m_tx_valid[port] && m_tx_ready[port]) begin
        sent.data = m_tx_data[64*port+:64];
        sent.kind = m_tx_kind[2*port+:2];
        sent.accepted = cycle_count;
        tx_log[port].push_back(sent);
        tx_busy[port] = NBK_CLOCKS_PER_PACKET - 1;
        if (tx_stop_after_data[port] &&
            sent.data[NBK_PKT_CHIP_HI:NBK_PKT_CHIP_LO] >= 7'(DATA_SOURCE))
          tx_pause[port] = 1'b1;
      end else if (tx_busy[port] > 0) begin
        tx_busy[port]--;
      end
    end
  end

  // Commands handed to the configuration unit
  typedef struct {
    logic [63:0] data;
    logic [1:0]  port;
    longint unsigned executed;
  } executed_t;

  executed_t executed_log[$];

  always @(posedge clk) begin
    executed_t executed;
    if (!rst && router_cmd_valid && router_cmd_ready) begin
      executed.data = cmd_data;
      executed.port = cmd_port;
      executed.executed = cycle_count;
      executed_log.push_back(executed);
    end
    if (!rst && fifo_overflow_event != 0)
      `NBK_ERROR($sformatf("FIFO_OVERFLOW event on ports %b", fifo_overflow_event));
  end

  // Replies seen on a port since the index given; returns the index of the
  // first reply for the address, or -1
  function automatic int find_reply(int port, int from, logic [7:0] address);
    for (int index = from; index < tx_log[port].size(); index++) begin
      if (is_reply(tx_log[port][index].kind, tx_log[port][index].data) &&
          tx_log[port][index].data[NBK_REPLY_ADDR_HI:NBK_REPLY_ADDR_LO] == address)
        return index;
    end
    return -1;
  endfunction

  task automatic expect_reply(int port, logic [7:0] address, logic [31:0] value, string label,
                              int limit = 20000);
    int index = -1;
    int start = tx_log[port].size();
    for (int waited = 0; waited < limit && index < 0; waited++) begin
      cycle();
      index = find_reply(port, start, address);
    end
    `NBK_CHECK(index >= 0, $sformatf("%s: reply for address %02h on port %0d", label, address, port));
    if (index >= 0) begin
      `NBK_CHECK_EQ(tx_log[port][index].data[NBK_REPLY_DATA_HI:NBK_REPLY_DATA_LO], value,
                    $sformatf("%s: reply data", label));
      `NBK_CHECK_EQ(tx_log[port][index].data[NBK_PKT_CHIP_HI:NBK_PKT_CHIP_LO], cfg_chip_id,
                    $sformatf("%s: reply source chip", label));
    end
  endtask

  task automatic count_executions(int from, logic [7:0] address, logic [31:0] value, int port,
                                  string label);
    int count = 0;
    int last_port = -1;
    for (int index = from; index < executed_log.size(); index++) begin
      if (executed_log[index].data[NBK_CMD_ADDR_HI:NBK_CMD_ADDR_LO] == address &&
          executed_log[index].data[NBK_CMD_DATA_HI:NBK_CMD_DATA_LO] == value) begin
        count++;
        last_port = executed_log[index].port;
      end
    end
    `NBK_CHECK_EQ(count, 1, $sformatf("%s: executions", label));
    `NBK_CHECK_EQ(last_port, port, $sformatf("%s: port of the executed copy", label));
  endtask

  `include "nbk_review_route_tests.svh"

  initial begin
    string test_name;
    void'($urandom(nbk_tb_pkg::tb_seed()));
    for (int port = 0; port < PORTS; port++) begin
      rx_started[port] = 0;
      tx_busy[port] = 0;
    end
    for (int index = 0; index < 1024; index++) flow_history[index] = '0;
    cycle(8);
    rst = 1'b0;
    cycle(4);
    for (int port = 0; port < PORTS; port++) begin
      fork
        automatic int receiver_port = port;
        receiver(receiver_port);
      join_none
    end
    if (!$value$plusargs("test=%s", test_name)) test_name = "";
    case (test_name)
      "cmd_flow": test_cmd_flow();
      "test_mode": test_test_mode();
      "cmd_enable": test_cmd_enable();
      "rename": test_rename();
      default: `NBK_ERROR($sformatf("unknown test '%s'", test_name));
    endcase
    `NBK_FINISH;
  end

endmodule
