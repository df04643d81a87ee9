// Formal harness of the router: every upstream-bound packet of each source
// leaves exactly once and in order, under XOFF, lock loss and route writes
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
    input logic [  3:0] cmd_enable,
    input logic [ 31:0] weight
);

  `include "nbk_defs.vh"

  localparam int PORTS = NBK_NUM_PORTS;
  localparam int SOURCES = PORTS + 1;
  localparam int LOCAL = PORTS;
  localparam int SEQ_W = 6;
  localparam int SEQ_LO = 8;
  localparam int SLACK = 2;

  // Tracked packets carry chip ID TAG_BASE + source in the chip field and a
  // number number per source in the low body bits. The chip's own ID is
  // below TAG_BASE, so the flush markers and reports it builds are not tracked.
  localparam logic [6:0] TAG_BASE = 7'd100;

  // Configuration held at its first value
  logic [6:0] chip_id;
  logic [4:0] hop_limit;

  always_ff @(posedge clk) begin
    chip_id   <= chip_id;
    hop_limit <= hop_limit;
  end

  always_comb begin
    assume (chip_id < TAG_BASE);
    assume (hop_limit != 5'd0);
  end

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
  logic [SEQ_W-1:0] sent_reg   [SOURCES];
  logic [SEQ_W-1:0] landed_reg [SOURCES];

  // Receivers
  genvar p;
  generate
    for (p = 0; p < PORTS; p++) begin : g_rx
      wire [63:0] packet = rx_pkt_data[p*64+:64];
      wire [ 1:0] kind = rx_pkt_kind[p*2+:2];
      wire        is_command = (kind == NBK_KIND_CTRL) &&
          (packet[NBK_PKT_SUB_HI:NBK_PKT_SUB_LO] == NBK_SUB_COMMAND);
      wire        is_upstream = upstream_valid && (upstream_port == p);
      wire        counted = rx_pkt_valid[p] && rx_pkt_crc_ok[p] && !is_upstream;

      logic       in_packet_reg;
      logic       xoff_seen_reg;
      logic [1:0] late_starts_reg;

      always_ff @(posedge clk) begin
        if (rst) begin
          in_packet_reg   <= 1'b0;
          xoff_seen_reg   <= 1'b0;
          late_starts_reg <= 2'd0;
          sent_reg[p]     <= '0;
        end else begin
          in_packet_reg   <= rx_sop_valid[p] || (in_packet_reg && !rx_pkt_valid[p] && !rx_pkt_abort[p]);
          xoff_seen_reg   <= fc_xoff[p];
          late_starts_reg <= !fc_xoff[p] ? 2'd0 : late_starts_reg + {1'b0, rx_sop_valid[p]};
          if (counted) sent_reg[p] <= sent_reg[p] + 1'b1;
        end
      end

      // A packet ends only after its start-of-packet. The next one may start
      // in the cycle it ends, which packs packets tighter than the line can,
      // so the FIFOs fill within the proof depth. The far transmitter may still start SLACK packets
      // after XOFF is raised, the round trip the FIFO is sized for.
      always_comb begin
        if (rst) begin
          assume (rx_sop_valid[p] == 1'b0);
          assume (rx_pkt_valid[p] == 1'b0);
          assume (rx_pkt_abort[p] == 1'b0);
        end
        assume (!(rx_pkt_abort[p] && (rx_sop_valid[p] || rx_pkt_valid[p])));
        if (!in_packet_reg) begin
          assume (!rx_pkt_valid[p] && !rx_pkt_abort[p]);
        end
        if (fc_xoff[p] && rx_sop_valid[p]) begin
          assume (late_starts_reg < SLACK);
        end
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
  logic [      2:0] source      [PORTS];
  logic [SEQ_W-1:0] number      [PORTS];

  always_comb begin
    for (int q = 0; q < PORTS; q++) begin
      source[q]   = 3'(tx_data[q*64+NBK_PKT_CHIP_LO+:7] - TAG_BASE);
      number[q] = tx_data[q*64+SEQ_LO+:SEQ_W];
      tracked[q]  = tx_valid[q] && (tx_data[q*64+NBK_PKT_CHIP_LO+:7] >= TAG_BASE) &&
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

  // Properties: no packet meets a full queue, a tracked packet is the next
  // one of its source, and it was sent. At most one tracked packet leaves a
  // cycle (only the upstream port
  // or, before a route exists, the local packet's own port carries them).
  always_comb begin
    if (!rst) begin
      assert (fifo_overflow_event == 4'b0000);
      assert ((tracked & (tracked - 4'd1)) == 4'b0000);
      for (int q = 0; q < PORTS; q++) begin
        if (tracked[q]) begin
          assert (number[q] == landed_reg[source[q]]);
          assert (sent_reg[source[q]] != landed_reg[source[q]]);
        end
      end
    end
  end

endmodule
