// Formal harness of the router at soft link resets
module router_reset_formal (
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
    input logic [  3:0] port_rst,
    input logic [  3:0] tx_ready,
    input logic         local_valid,
    input logic [ 63:0] local_data,
    input logic [  1:0] local_kind,
    input logic         local_port_valid,
    input logic [  1:0] local_port,
    input logic         local_hold_mark,
    input logic         cmd_ready,
    input logic [  6:0] chip_id,
    input logic [  3:0] failover_mask,
    input logic         hold,
    input logic         route_write,
    input logic [  3:0] command_mask,
    input logic [  3:0] cmd_enable,
    input logic [ 31:0] weight,
    input logic [  4:0] hop_limit
);

  `include "nbk_defs.vh"

  localparam int PORTS = NBK_NUM_PORTS;

  // Reset in the first cycle only
  logic initialized = 1'b0;
  always_ff @(posedge clk) initialized <= 1'b1;
  always_comb if (!initialized) assume (rst);
  always_comb if (initialized) assume (!rst);

  logic [3:0] tx_valid;
  logic       local_ready;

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
      .port_rst           (port_rst),
      .rx_sop_lost        (rx_sop_lost),
      .mode_delta         (mode_delta),
      .m_tx_valid         (tx_valid),
      .m_tx_ready         (tx_ready),
      .m_tx_pending       (),
      .m_tx_data          (),
      .m_tx_kind          (),
      .fc_xoff            (),
      .fc_resend          (),
      .s_local_valid      (local_valid),
      .s_local_ready      (local_ready),
      .s_local_data       (local_data),
      .s_local_kind       (local_kind),
      .s_local_port_valid (local_port_valid),
      .s_local_port       (local_port),
      .s_local_hold_mark  (local_hold_mark),
      .m_cmd_valid        (),
      .m_cmd_ready        (cmd_ready),
      .m_cmd_data         (),
      .m_cmd_port         (),
      .chip_id            (chip_id),
      .failover_mask      (failover_mask),
      .hold               (hold),
      .route_write        (route_write),
      .command_mask       (command_mask),
      .cmd_enable         (cmd_enable),
      .weight             (weight),
      .hop_limit          (hop_limit),
      .upstream_port      (),
      .upstream_valid     (),
      .hold_active        (),
      .upstream_change    (),
      .upstream_old       (),
      .upstream_new       (),
      .failover_event     (),
      .crc_error_event    (),
      .fifo_overflow_event(),
      .hop_kill_event     (),
      .pkt_in_event       (),
      .fifo_level         (),
      .cmdq_level         ()
  );

  // Nothing goes upstream from a port's data FIFO or out on the port while
  // the port is in reset
  always_comb begin
    if (!rst) begin
      for (int p = 0; p < PORTS; p++) begin
        if (port_rst[p]) begin
          assert (!tx_valid[p]);
          assert (!dut.data_ready[p]);
        end
      end
    end
  end

`ifdef COVER
  // The arbiter still names a FIFO in the first cycle of its port's reset
  // while the upstream transmitter is ready
  logic [PORTS-1:0] reset_start;
  logic [PORTS-1:0] port_rst_last;
  always_ff @(posedge clk) port_rst_last <= rst ? '0 : port_rst;
  assign reset_start = port_rst & ~port_rst_last;

  always_comb begin
    if (!rst) begin
      cover (reset_start[1] && dut.grant[2] && dut.up_valid && tx_ready[dut.up_port]);
      cover (reset_start[1] && dut.data_valid[1] && tx_valid != 4'b0000);
    end
  end
`endif

endmodule
