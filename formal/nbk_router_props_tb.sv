// Random tagged traffic through the router for the delivery assertions
`timescale 1ns / 1ps
`include "nbk_tb.svh"

module nbk_router_props_tb;
  `include "nbk_defs.vh"

  localparam int PORTS = NBK_NUM_PORTS;
  localparam int SOURCES = PORTS + 1;
  localparam logic [6:0] TAG_BASE = 7'd100;
  localparam int SEQ_W = 6;
  localparam int SEQ_LO = 8;
  localparam int SLACK = 2;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #5 clk = ~clk;

  logic [  3:0] rx_sop_valid = '0;
  logic [  3:0] rx_pkt_valid = '0;
  logic [255:0] rx_pkt_data = '0;
  logic [  7:0] rx_pkt_kind = '0;
  logic [  3:0] rx_pkt_crc_ok = '0;
  logic [  3:0] rx_pkt_abort = '0;
  logic [  3:0] rx_locked = '1;
  logic [  3:0] tx_ready = '0;
  logic         local_valid = 1'b0;
  logic [ 63:0] local_data = '0;
  logic [  1:0] local_kind = '0;
  logic [  1:0] local_port = '0;
  logic [  3:0] failover_mask = 4'b0001;
  logic         hold = 1'b0;
  logic         route_write = 1'b0;
  logic [  3:0] command_mask = 4'b1110;
  logic [ 31:0] weight = 32'h0302_0101;

  logic [  3:0] tx_valid;
  logic [255:0] tx_data;
  logic [  7:0] tx_kind;
  logic [  3:0] fc_xoff;
  logic [  3:0] fc_resend;
  logic         local_ready;
  logic         cmd_valid;
  logic [ 63:0] cmd_data;
  logic [  1:0] cmd_port;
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
      .rx_sop_kind        (rx_pkt_kind),
      .rx_pkt_valid       (rx_pkt_valid),
      .rx_pkt_data        (rx_pkt_data),
      .rx_pkt_kind        (rx_pkt_kind),
      .rx_pkt_crc_ok      (rx_pkt_crc_ok),
      .rx_pkt_abort       (rx_pkt_abort),
      .rx_locked          (rx_locked),
      .port_rst           (4'b0000),
      .rx_sop_lost        (4'b0000),
      .mode_delta         (1'b0),
      .m_tx_valid         (tx_valid),
      .m_tx_ready         (tx_ready),
      .m_tx_pending       (),
      .m_tx_data          (tx_data),
      .m_tx_kind          (tx_kind),
      .fc_xoff            (fc_xoff),
      .fc_resend          (fc_resend),
      .s_local_valid      (local_valid),
      .s_local_ready      (local_ready),
      .s_local_data       (local_data),
      .s_local_kind       (local_kind),
      .s_local_port_valid (1'b1),
      .s_local_port       (local_port),
      .s_local_hold_mark  (1'b0),
      .m_cmd_valid        (cmd_valid),
      .m_cmd_ready        (1'b1),
      .m_cmd_data         (cmd_data),
      .m_cmd_port         (cmd_port),
      .chip_id            (7'd5),
      .failover_mask      (failover_mask),
      .hold               (hold),
      .route_write        (route_write),
      .command_mask       (command_mask),
      .cmd_enable         (4'b0000),
      .weight             (weight),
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

  nbk_tb_watchdog watchdog (.clk(clk));

  // Sequence numbers of the packets the router must forward, per source
  int unsigned sent[SOURCES];
  int unsigned landed[SOURCES];
  int unsigned overflows = 0;
  bit          traffic_on = 1'b1;

  // Receivers: start, a few cycles, then end, abort or bad CRC. At most SLACK
  // packets start after XOFF is raised.
  int          wait_left[PORTS];
  bit          in_packet[PORTS];
  int          late_starts[PORTS];

  task automatic drive_port(int p);
    rx_sop_valid[p] <= 1'b0;
    rx_pkt_valid[p] <= 1'b0;
    rx_pkt_abort[p] <= 1'b0;
    if (in_packet[p]) begin
      if (wait_left[p] > 0) begin
        wait_left[p]--;
      end else begin
        int draw = $urandom_range(99);
        logic [63:0] packet = {$urandom, $urandom};
        bit upstream_now = upstream_valid && upstream_port == 2'(p);
        in_packet[p] = 1'b0;
        if (draw < 4) begin
          rx_pkt_abort[p] <= 1'b1;
        end else begin
          packet[NBK_PKT_HOP_HI:NBK_PKT_HOP_LO] = 5'($urandom_range(20));
          packet[NBK_PKT_CHIP_HI:NBK_PKT_CHIP_LO] = TAG_BASE + 7'(p);
          packet[SEQ_LO+:SEQ_W] = SEQ_W'(sent[p]);
          rx_pkt_valid[p] <= 1'b1;
          rx_pkt_data[p*64+:64] <= packet;
          rx_pkt_kind[p*2+:2] <= NBK_KIND_HIT;
          rx_pkt_crc_ok[p] <= (draw >= 8);
          if (draw >= 8 && !upstream_now) sent[p]++;
        end
      end
    end else if (traffic_on && $urandom_range(3) == 0 &&
                 (!fc_xoff[p] || late_starts[p] < SLACK)) begin
      rx_sop_valid[p] <= 1'b1;
      in_packet[p] = 1'b1;
      wait_left[p] = $urandom_range(6);
      if (fc_xoff[p]) late_starts[p]++;
    end
    if (!fc_xoff[p]) late_starts[p] = 0;
  endtask

  // Local packets. The handshake is sampled at the edge.
  bit local_taken = 1'b0;
  always @(posedge clk) local_taken <= !rst && local_valid && local_ready;

  task automatic drive_local();
    if (local_taken) sent[PORTS]++;
    if (!local_valid || local_taken) begin
      logic [63:0] packet = {$urandom, $urandom};
      local_valid <= (traffic_on || hold_active) && $urandom_range(2) == 0;
      packet[NBK_PKT_CHIP_HI:NBK_PKT_CHIP_LO] = TAG_BASE + 7'(PORTS);
      packet[SEQ_LO+:SEQ_W] = SEQ_W'(sent[PORTS]);
      // Replies too, because a route write that releases hold waits for one
      if ($urandom_range(2) == 0) begin
        packet[NBK_PKT_SUB_HI:NBK_PKT_SUB_LO] = NBK_SUB_REPLY;
        local_kind <= NBK_KIND_CTRL;
      end else begin
        local_kind <= NBK_KIND_HIT;
      end
      local_data <= packet;
      local_port <= 2'($urandom_range(3));
    end
  endtask

  // Transmitters, lock and route writes
  task automatic drive_config(bit settle);
    tx_ready    <= settle ? 4'b1111 : 4'($urandom);
    route_write <= 1'b0;
    if (settle) begin
      rx_locked <= 4'b1111;
      if (hold_active && !route_write) begin
        route_write   <= 1'b1;
        hold          <= 1'b0;
        failover_mask <= 4'b0001 << $urandom_range(3);
      end
    end else begin
      if ($urandom_range(199) == 0) rx_locked[$urandom_range(3)] <= ~rx_locked[$urandom_range(3)];
      if ($urandom_range(149) == 0) begin
        route_write   <= 1'b1;
        hold          <= $urandom_range(3) == 0;
        failover_mask <= 4'($urandom_range(1, 15));
      end
    end
  endtask

  // Tracked packets leaving
  always @(posedge clk) begin
    if (!rst) begin
      for (int q = 0; q < PORTS; q++) begin
        automatic int source = int'(tx_data[q*64+NBK_PKT_CHIP_LO+:7]) - int'(TAG_BASE);
        if (tx_valid[q] && source >= 0 && source < SOURCES) landed[source]++;
      end
      overflows += $countones(fifo_overflow_event);
    end
  end

  initial begin
    int unsigned cycles;
    int unsigned seed;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    seed = nbk_tb_pkg::tb_seed();
    void'($urandom(seed));
    foreach (sent[s]) begin
      sent[s]   = 0;
      landed[s] = 0;
    end
    foreach (in_packet[p]) begin
      in_packet[p]   = 1'b0;
      late_starts[p] = 0;
    end

    repeat (3) @(posedge clk);
    rst <= 1'b0;
    @(posedge clk);
    #1;
    route_write   <= 1'b1;
    failover_mask <= 4'b0001;
    @(posedge clk);
    #1;

    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      for (int p = 0; p < PORTS; p++) drive_port(p);
      drive_local();
      drive_config(1'b0);
      @(posedge clk);
      #1;
    end

    // Drain with every line up and ready, and hold released
    traffic_on = 1'b0;
    for (int cycle = 0; cycle < 400; cycle++) begin
      for (int p = 0; p < PORTS; p++) drive_port(p);
      drive_local();
      drive_config(1'b1);
      @(posedge clk);
      #1;
    end

    `NBK_CHECK_EQ(overflows, 0, "FIFO overflows");
    for (int s = 0; s < SOURCES; s++) begin
      `NBK_CHECK_EQ(landed[s], sent[s], $sformatf("packets delivered from source %0d", s));
      $display("source %0d: %0d packets delivered", s, landed[s]);
    end
    `NBK_FINISH;
  end

endmodule
