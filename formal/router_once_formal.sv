// Formal harness of the router: exactly-once, in-order delivery per source
// under XOFF/XON, route changes and failovers, and progress of FIFO heads
module router_once_formal (
    input logic         clk,
    input logic         rst,
    input logic [  3:0] rx_sop_valid,
    input logic [  3:0] rx_pkt_valid,
    input logic [255:0] rx_pkt_data,
    input logic [  7:0] rx_pkt_kind,
    input logic [  3:0] rx_pkt_crc_ok,
    input logic [  3:0] rx_pkt_abort,
    input logic [  3:0] rx_locked,
    input logic [  3:0] rx_sop_lost,
    input logic         mode_delta,
    input logic [  3:0] tx_ready,
    input logic         local_valid,
    input logic [ 63:0] local_data,
    input logic [  1:0] local_kind,
    input logic [  1:0] local_port,
    input logic         local_hold_mark,
    input logic         cmd_ready,
    input logic [  3:0] failover_mask,
    input logic         hold,
    input logic         route_write,
    input logic [  3:0] command_mask,
    input logic [  3:0] cmd_enable
);

  `include "nbk_defs.vh"

  localparam int PORTS = NBK_NUM_PORTS;
  localparam int SOURCES = PORTS + 1;
  localparam int LOCAL = PORTS;
  localparam int DEPTH = NBK_DATA_FIFO_PACKETS;
  localparam int SEQ_W = 3;
  localparam int SEQ_LO = 8;
  localparam int WEIGHT_MAX = 2;

  // The far end may start SLACK packets after it sees XOFF, the slots the
  // FIFO keeps above the XOFF level. With loss markers (DELTA) it starts one
  // fewer, the round trip the FIFO is sized for, and the last slot is kept
  // for a marker.
`ifdef DELTA
  localparam int SLACK = NBK_DATA_FIFO_PACKETS - NBK_XOFF_LEVEL - 1;
`else
  localparam int SLACK = NBK_DATA_FIFO_PACKETS - NBK_XOFF_LEVEL;
`endif

  // Tracked packets carry chip ID TAG_BASE + source in the chip field and a
  // sequence number per source in the low body bits. The chip's own ID is
  // below TAG_BASE, so the flush markers and reports it builds are not tracked.
  localparam logic [6:0] TAG_BASE = 7'd100;

  // Configuration held at its first value
  logic [ 6:0] chip_id;
  logic [ 4:0] hop_limit;
  logic [31:0] weight;

  always_ff @(posedge clk) begin
    chip_id   <= chip_id;
    hop_limit <= hop_limit;
    weight    <= weight;
  end

  always_comb begin
    assume (chip_id < TAG_BASE);
    assume (hop_limit != 5'd0);
    for (int q = 0; q < PORTS; q++) assume (weight[q*8+:8] <= 8'(WEIGHT_MAX));
  end

`ifndef DELTA
  always_comb assume (!mode_delta);
`endif

  // Reset in the first cycle only
  logic initialized = 1'b0;
  always_ff @(posedge clk) initialized <= 1'b1;
  always_comb if (!initialized) assume (rst);
  always_comb if (initialized) assume (!rst);

  // Router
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
      .rx_sop_lost        (rx_sop_lost),
      .mode_delta         (mode_delta),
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
      .s_local_hold_mark  (local_hold_mark),
      .m_cmd_valid        (cmd_valid),
      .m_cmd_ready        (cmd_ready),
      .m_cmd_data         (cmd_data),
      .m_cmd_port         (cmd_port),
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

  // Sequence numbers given and taken, per source
  logic [SEQ_W-1:0] sent_reg  [SOURCES];
  logic [SEQ_W-1:0] landed_reg[SOURCES];
  logic [SEQ_W-1:0] waiting   [SOURCES];

  always_comb for (int s = 0; s < SOURCES; s++) waiting[s] = sent_reg[s] - landed_reg[s];

  // Receivers
  logic [PORTS-1:0] in_packet;
  logic [PORTS-1:0] marker_drop_reg;
  logic [      2:0] late_starts[PORTS];

  genvar p;
  generate
    for (p = 0; p < PORTS; p++) begin : g_rx
      wire [63:0] packet = rx_pkt_data[p*64+:64];
      wire [1:0] kind = rx_pkt_kind[p*2+:2];
      wire        is_command = (kind == NBK_KIND_CTRL) &&
          (packet[NBK_PKT_SUB_HI:NBK_PKT_SUB_LO] == NBK_SUB_COMMAND);
      wire is_upstream = upstream_valid && (upstream_port == p);
`ifdef DELTA
      // A packet without a data FIFO reservation that ends as a pending loss
      // is written is dropped, and its loss goes into that marker
      wire reserved = dut.g_port[p].u_port.reserve_reg == 2'd1;
      wire marker_drop = rx_pkt_valid[p] && rx_pkt_crc_ok[p] && !is_upstream && !reserved &&
          dut.g_port[p].u_port.marker_write;
`else
      wire marker_drop = 1'b0;
`endif
      wire counted = rx_pkt_valid[p] && rx_pkt_crc_ok[p] && !is_upstream && !marker_drop;

      logic in_packet_reg;
      logic lock_lost_reg;
      logic locked_seen_reg;
      logic [2:0] late_starts_reg;

      always_ff @(posedge clk) begin
        if (rst) begin
          in_packet_reg   <= 1'b0;
          late_starts_reg <= 3'd0;
          sent_reg[p]     <= '0;
          marker_drop_reg[p] <= 1'b0;
          lock_lost_reg      <= 1'b0;
          locked_seen_reg    <= 1'b0;
        end else begin
          in_packet_reg   <= rx_sop_valid[p] || (in_packet_reg && !rx_pkt_valid[p] && !rx_pkt_abort[p]);
          late_starts_reg <= !fc_xoff[p] ? 3'd0 : late_starts_reg + {2'b0, rx_sop_valid[p] || rx_sop_lost[p]};
          if (counted) sent_reg[p] <= sent_reg[p] + 1'b1;
          marker_drop_reg[p] <= marker_drop;
          lock_lost_reg      <= lock_lost_reg || (locked_seen_reg && !rx_locked[p]);
          locked_seen_reg    <= locked_seen_reg || rx_locked[p];
        end
      end

      assign in_packet[p]   = in_packet_reg;
      assign late_starts[p] = late_starts_reg;

      // A packet ends only after its start-of-packet, and the next one starts
      // no earlier than the cycle after, because its start-of-packet character
      // follows the last character on the line. A start-of-packet inside a
      // packet cuts it. The far end may start SLACK packets after XOFF is
      // raised, the round trip the FIFO is sized for.
      always_comb begin
        if (rst) begin
          assume (rx_sop_valid[p] == 1'b0);
          assume (rx_pkt_valid[p] == 1'b0);
          assume (rx_pkt_abort[p] == 1'b0);
        end
        assume (!(rx_pkt_abort[p] && (rx_sop_valid[p] || rx_pkt_valid[p])));
        assume (!(rx_sop_valid[p] && rx_pkt_valid[p]));
        if (!in_packet_reg) begin
          assume (!rx_pkt_valid[p] && !rx_pkt_abort[p]);
        end
        if (fc_xoff[p] && (rx_sop_valid[p] || rx_sop_lost[p])) begin
          assume (late_starts_reg < SLACK);
        end

        // A lost start-of-packet is a packet start seen as a data character
        // outside a packet
        if (rx_sop_lost[p]) assume (!in_packet_reg && !rx_sop_valid[p]);

`ifdef DELTA
        // Locking again takes far longer than the bounded run, so a receiver
        // that has lost lock stays unlocked
        if (lock_lost_reg) assume (!rx_locked[p]);

        // An unlocked receiver decodes nothing, and its open packet is cut
        if (locked_seen_reg && !rx_locked[p]) begin
          assume (!rx_sop_valid[p] && !rx_pkt_valid[p] && !rx_sop_lost[p]);
        end
`endif
        if (rx_pkt_valid[p]) begin
          assume (!is_command);
          assume (packet[NBK_PKT_HOP_HI:NBK_PKT_HOP_LO] < hop_limit);
          assume (packet[NBK_PKT_CHIP_HI:NBK_PKT_CHIP_LO] == TAG_BASE + p);
          assume (packet[SEQ_LO+:SEQ_W] == sent_reg[p]);
        end
      end
    end
  endgenerate

  // Local source
  always_ff @(posedge clk) begin
    if (rst) begin
      sent_reg[LOCAL] <= '0;
    end else if (local_valid && local_ready) begin
      sent_reg[LOCAL] <= sent_reg[LOCAL] + 1'b1;
    end
  end

  always_comb begin
    if (local_valid) begin
      assume (local_data[NBK_PKT_CHIP_HI:NBK_PKT_CHIP_LO] == TAG_BASE + LOCAL);
      assume (local_data[SEQ_LO+:SEQ_W] == sent_reg[LOCAL]);
    end
  end

  // Transmitters
  logic [PORTS-1:0] tracked;
  logic [      2:0] source  [PORTS];
  logic [SEQ_W-1:0] number  [PORTS];

  always_comb begin
    for (int q = 0; q < PORTS; q++) begin
      source[q] = 3'(tx_data[q*64+NBK_PKT_CHIP_LO+:7] - TAG_BASE);
      number[q] = tx_data[q*64+SEQ_LO+:SEQ_W];
      tracked[q] = tx_valid[q] && (tx_data[q*64+NBK_PKT_CHIP_LO+:7] >= TAG_BASE) &&
          (tx_data[q*64+NBK_PKT_CHIP_LO+:7] < TAG_BASE + 7'(SOURCES));
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int s = 0; s < SOURCES; s++) landed_reg[s] <= '0;
    end else begin
      for (int q = 0; q < PORTS; q++) begin
        if (tracked[q]) landed_reg[source[q]] <= landed_reg[source[q]] + 1'b1;
      end
    end
  end

  // Delivery: no packet meets a full queue, at most one tracked packet leaves
  // a cycle, and a tracked packet is the next one of its source and was sent
  always_comb begin
    if (!rst) begin
      assert ((fifo_overflow_event & ~marker_drop_reg) == 4'b0000);
      assert ((tracked & (tracked - 4'd1)) == 4'b0000);
      for (int q = 0; q < PORTS; q++) begin
        if (tracked[q]) begin
          assert (number[q] == landed_reg[source[q]]);
          assert (waiting[source[q]] != '0);
        end
      end
    end
  end

  // Progress. An open cycle is one where the upstream port is set, not on
  // hold, not deciding a failover, and its transmitter is ready (the far end
  // at XON and the line idle). A data FIFO head waits at most bound open
  // cycles, the weights of the other ports plus one for the local slot and
  // one for a pending FAILOVER report, and leaves in the open cycle after.
  // The count starts again after a release of hold, because the local reply
  // that leads then restarts the round-robin at the local input.
  wire [3:0] data_valid = dut.data_valid;
  wire [3:0] data_pop = dut.data_ready & dut.data_valid;
  wire release_wait = dut.release_wait;
  wire open_cycle = upstream_valid && !hold_active && !dut.upstream_stop && tx_ready[upstream_port];

  logic [7:0] share[PORTS];
  always_comb begin
    for (int q = 0; q < PORTS; q++) share[q] = (weight[q*8+:8] == 8'd0) ? 8'd1 : weight[q*8+:8];
  end

  wire [2:0] current = dut.u_wrr.current_reg;
  wire [7:0] credit = dut.u_wrr.credit_reg;
  logic [7:0] input_share[SOURCES];
  logic [7:0] total_share;

  always_comb begin
    input_share[0] = 8'd1;
    total_share    = 8'd1;
    for (int q = 0; q < PORTS; q++) begin
      input_share[q+1] = share[q];
      total_share      = total_share + share[q];
    end
  end

  generate
    for (p = 0; p < PORTS; p++) begin : g_progress
      logic [4:0] stalled_reg;
      logic [7:0] bound;

      always_comb begin
        bound = 8'd2;
        for (int q = 0; q < PORTS; q++) if (q != p) bound = bound + share[q];
      end

      always_ff @(posedge clk) begin
        if (rst || !data_valid[p] || data_pop[p] || release_wait) stalled_reg <= '0;
        else if (open_cycle) stalled_reg <= stalled_reg + 1'b1;
      end

      always_comb if (!rst) assert (8'(stalled_reg) <= bound);

`ifndef NO_INVARIANTS
      // Open cycles in which the head can still be passed over: the rest of
      // the current input's turn, the turns of the inputs before it in
      // round-robin order, and a pending FAILOVER report
      localparam int HEAD_INPUT = p + 1;
      logic [7:0] passes;
      logic       reached;

      always_comb begin
        passes  = '0;
        reached = 1'b0;
        if (current == 3'(HEAD_INPUT)) begin
          if (credit == '0) passes = total_share - input_share[HEAD_INPUT];
        end else begin
          passes = credit;
          for (int step = 1; step < SOURCES; step++) begin
            if ((32'(current) + step) % SOURCES == HEAD_INPUT) reached = 1'b1;
            if (!reached) passes = passes + input_share[(32'(current)+step)%SOURCES];
          end
        end
      end

      always_comb begin
        if (!rst && !hold_active && !release_wait) begin
          assert (8'(stalled_reg) + passes + 8'(dut.u_route_ctrl.report_reg) <= bound);
        end
      end
`endif
    end
  endgenerate

`ifndef NO_INVARIANTS
  // Invariants for induction
  generate
    for (p = 0; p < PORTS; p++) begin : g_invariant
      localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
      wire [PTR_W-1:0] head = dut.g_port[p].u_port.u_data_fifo.head_reg;
      wire [PTR_W-1:0] tail = dut.g_port[p].u_port.u_data_fifo.tail_reg;
      wire [3:0] count = 4'(dut.g_port[p].u_port.u_data_fifo.count_reg);
      wire fifo_valid = dut.g_port[p].u_port.u_data_fifo.valid_reg;
      wire fifo_ready = dut.g_port[p].u_port.u_data_fifo.ready_reg;
      wire [2:0] command_count = 3'(dut.g_port[p].u_port.u_command_fifo.count_reg);
      wire [1:0] reserve = dut.g_port[p].u_port.reserve_reg;
      wire [3:0] occupancy = dut.g_port[p].u_port.data_occupancy_reg;
      wire [2:0] command_occupancy = dut.g_port[p].u_port.command_occupancy_reg;
      wire xoff = dut.g_port[p].u_port.xoff_reg;
      wire [3:0] load = occupancy + 4'(reserve == 2'd2);

      always_comb begin
        if (!rst) begin
          assert (count <= 4'(DEPTH));
          assert (32'(tail) == (32'(head) + 32'(count)) % DEPTH);
          assert (fifo_valid == (count != 4'd0));
          assert (fifo_ready == (count != 4'(DEPTH)));
          assert (command_count == 3'd0);
          assert (reserve != 2'd3);
          assert ((reserve != 2'd0) == in_packet[p]);
          assert (occupancy == count + 4'(reserve == 2'd1));
          assert (command_occupancy == 3'(reserve == 2'd2));
          assert (4'(waiting[p]) == count);
          if (!xoff) assert (occupancy < 4'(NBK_XOFF_LEVEL) && load <= 4'(NBK_XOFF_LEVEL));
          assert (late_starts[p] <= 3'(SLACK));
          if (xoff) assert (32'(load) + SLACK <= DEPTH + 32'(late_starts[p]));
          for (int i = 0; i < DEPTH; i++) begin
            if (i < count) begin
              assert (dut.g_port[p].u_port.u_data_fifo.slot_reg[(32'(head) + i) % DEPTH][NBK_PKT_CHIP_HI:NBK_PKT_CHIP_LO] == TAG_BASE + p);
              assert (dut.g_port[p].u_port.u_data_fifo.slot_reg[(32'(head) + i) % DEPTH][SEQ_LO+:SEQ_W] == landed_reg[p] + SEQ_W'(i));
            end
          end
        end
      end
    end
  endgenerate

  always_comb begin
    if (!rst) begin
      assert (waiting[LOCAL] == SEQ_W'(dut.local_valid_reg));
      if (dut.local_valid_reg) begin
        assert (dut.local_data_reg[NBK_PKT_CHIP_HI:NBK_PKT_CHIP_LO] == TAG_BASE + LOCAL);
        assert (dut.local_data_reg[SEQ_LO+:SEQ_W] == landed_reg[LOCAL]);
        assert (dut.local_port_valid_reg);
      end
      assert (!dut.u_command.active_reg && !dut.u_command.execute_reg);
      assert (dut.u_command.forward_reg == 4'b0000);
      assert (dut.flush_valid == 4'b0000 || hold_active);
      assert (current <= 3'(PORTS));
      assert (credit < input_share[current]);
    end
  end
`endif

`ifdef COVER
  // Reachability: a full FIFO, the XOFF level and back to XON, a route change
  // and a failover
  logic [PORTS-1:0] xon_again;
  generate
    for (p = 0; p < PORTS; p++) begin : g_xon
      logic xoff_seen_reg;
      always_ff @(posedge clk) begin
        if (rst) xoff_seen_reg <= 1'b0;
        else if (fc_xoff[p]) xoff_seen_reg <= 1'b1;
      end
      assign xon_again[p] = xoff_seen_reg && !fc_xoff[p];
    end
  endgenerate

  always_comb begin
    if (!rst) begin
`ifdef DELTA
      cover (tx_valid[upstream_port] && tx_data[upstream_port*64+NBK_ERR_IN_STREAM] && mode_delta);
`else
      cover (waiting[1] == SEQ_W'(DEPTH));
`endif
      cover (fc_xoff[1]);
      cover (xon_again[1]);
      cover (upstream_change && !failover_event);
      cover (failover_event);
      cover (tracked != 4'b0000 && upstream_change);
    end
  end
`endif

endmodule
