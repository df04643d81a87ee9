// Link unit testbench: two ports, A and B, each a transmitter and a
// receiver, joined by two line models (A to B and B to A). Each port's
// receiver feeds its own transmitter's loopback input.
`timescale 1ns / 1ps

module nbk_link_tb;

  import nbk_link_codec_pkg::*;
  `include "nbk_defs.vh"
  `include "nbk_tb.svh"

  // Clock, cycle count and residence counter

  logic clk = 0;
  longint cycle = 0;
  logic [15:0] res_offset = 16'hF000;
  logic [15:0] res_time;

  always begin
    #7.812ns clk = 1;
    #7.813ns clk = 0;
  end

  always @(posedge clk) cycle <= cycle + 1;
  assign res_time = 16'(res_offset + 16'(cycle));

  nbk_tb_watchdog #(.DEFAULT_CYCLES(400000)) u_watchdog (.clk(clk));

  // Per-port controls

  logic tx_rst_a = 1, rx_rst_a = 1, tx_rst_b = 1, rx_rst_b = 1;
  logic local_xoff_a = 0, local_xoff_b = 0;
  logic local_resend_a = 0, local_resend_b = 0;
  logic [7:0] lock_errors_a = 8'd8, lock_errors_b = 8'd8;
  logic [15:0] lock_window_a = 16'd256, lock_window_b = 16'd256;
  logic [7:0] lock_commas_a = 8'd4, lock_commas_b = 8'd4;
  logic [1:0] port_mode_a = NBK_PORT_MODE_NORMAL, port_mode_b = NBK_PORT_MODE_NORMAL;
  logic gen_select_ab = 0;

  // Port A and port B

  `define NBK_LINK_PORT(side) \
  logic link_tx_``side, link_rx_``side; \
  logic s_pkt_valid_``side, s_pkt_ready_``side; \
  logic [63:0] s_pkt_data_``side; \
  logic [1:0] s_pkt_kind_``side; \
  logic s_sync_valid_``side, s_sync_ready_``side; \
  logic [15:0] s_sync_age_``side, s_sync_arrival_``side; \
  logic [6:0] s_sync_id_``side; \
  logic s_trig_valid_``side, s_trig_ready_``side; \
  logic [15:0] s_trig_age_``side, s_trig_arrival_``side; \
  logic [6:0] s_trig_id_``side; \
  logic s_reply_valid_``side, s_reply_ready_``side; \
  logic [15:0] s_reply_arrival_``side; \
  logic [6:0] s_reply_drift_``side; \
  logic s_probe_valid_``side, s_probe_ready_``side; \
  logic s_probe_all_valid_``side, s_probe_all_ready_``side; \
  logic probe_commit_valid_``side; \
  logic [15:0] probe_commit_time_``side; \
  logic pkt_sent_event_``side, kchar_sent_event_``side, xoff_wait_``side; \
  logic m_sop_valid_``side; \
  logic [1:0] m_sop_kind_``side; \
  logic m_pkt_valid_``side; \
  logic [63:0] m_pkt_data_``side; \
  logic [1:0] m_pkt_kind_``side; \
  logic m_pkt_crc_ok_``side, m_pkt_abort_``side; \
  logic m_kg_valid_``side; \
  logic [2:0] m_kg_type_``side; \
  logic [15:0] m_kg_value_``side; \
  logic [6:0] m_kg_id_``side; \
  logic [15:0] m_kg_arrival_``side; \
  logic [7:0] m_kg_drift_``side; \
  logic far_xoff_``side, m_loop_valid_``side, locked_``side; \
  logic [8:0] m_loop_char_``side; \
  logic [7:0] drift_``side; \
  logic code_error_event_``side, disp_error_event_``side, field_error_event_``side; \
  logic prbs_error_event_``side, lock_lost_event_``side, abort_event_``side; \
  logic [1:0] grid_phase_``side; \
  logic grid_valid_``side; \
  nbk_link_tx u_tx_``side ( \
      .clk(clk), .rst(tx_rst_``side), .link_tx(link_tx_``side), .res_time(res_time), \
      .port_mode(port_mode_``side), .s_pkt_valid(s_pkt_valid_``side), .s_pkt_ready(s_pkt_ready_``side), \
      .s_pkt_data(s_pkt_data_``side), .s_pkt_kind(s_pkt_kind_``side), \
      .s_pkt_pending(s_pkt_valid_``side), .far_xoff(far_xoff_``side), \
      .local_xoff(local_xoff_``side), .local_resend(local_resend_``side), \
      .s_sync_valid(s_sync_valid_``side), .s_sync_ready(s_sync_ready_``side), \
      .s_sync_age(s_sync_age_``side), .s_sync_arrival(s_sync_arrival_``side), \
      .s_sync_id(s_sync_id_``side), .s_trig_valid(s_trig_valid_``side), \
      .s_trig_ready(s_trig_ready_``side), .s_trig_age(s_trig_age_``side), \
      .s_trig_arrival(s_trig_arrival_``side), .s_trig_id(s_trig_id_``side), \
      .s_reply_valid(s_reply_valid_``side), .s_reply_ready(s_reply_ready_``side), \
      .s_reply_arrival(s_reply_arrival_``side), .s_reply_drift(s_reply_drift_``side), \
      .s_probe_valid(s_probe_valid_``side), .s_probe_ready(s_probe_ready_``side), \
      .s_probe_all_valid(s_probe_all_valid_``side), .s_probe_all_ready(s_probe_all_ready_``side), \
      .probe_commit_valid(probe_commit_valid_``side), .probe_commit_time(probe_commit_time_``side), \
      .s_loop_valid(m_loop_valid_``side), .s_loop_char(m_loop_char_``side), .pkt_sent_event(pkt_sent_event_``side), \
      .kchar_sent_event(kchar_sent_event_``side), .xoff_wait(xoff_wait_``side)); \
  nbk_link_rx u_rx_``side ( \
      .clk(clk), .rst(rx_rst_``side), .link_rx(link_rx_``side), .res_time(res_time), \
      .port_mode(port_mode_``side), .lock_errors(lock_errors_``side), .lock_window(lock_window_``side), \
      .lock_commas(lock_commas_``side), .m_sop_valid(m_sop_valid_``side), \
      .m_sop_kind(m_sop_kind_``side), .m_pkt_valid(m_pkt_valid_``side), \
      .m_pkt_data(m_pkt_data_``side), .m_pkt_kind(m_pkt_kind_``side), \
      .m_pkt_crc_ok(m_pkt_crc_ok_``side), .m_pkt_abort(m_pkt_abort_``side), .m_sop_lost(), \
      .m_kg_valid(m_kg_valid_``side), .m_kg_type(m_kg_type_``side), .m_kg_value(m_kg_value_``side), \
      .m_kg_id(m_kg_id_``side), .m_kg_arrival(m_kg_arrival_``side), .m_kg_drift(m_kg_drift_``side), \
      .far_xoff(far_xoff_``side), .m_loop_valid(m_loop_valid_``side), \
      .m_loop_char(m_loop_char_``side), .locked(locked_``side), .drift(drift_``side), \
      .code_error_event(code_error_event_``side), .disp_error_event(disp_error_event_``side), \
      .field_error_event(field_error_event_``side), .prbs_error_event(prbs_error_event_``side), \
      .lock_lost_event(lock_lost_event_``side), .abort_event(abort_event_``side)); \
  nbk_link_txdrv u_drv_``side ( \
      .clk(clk), .res_time(res_time), .s_pkt_valid(s_pkt_valid_``side), \
      .s_pkt_ready(s_pkt_ready_``side), .s_pkt_data(s_pkt_data_``side), \
      .s_pkt_kind(s_pkt_kind_``side), .s_sync_valid(s_sync_valid_``side), \
      .s_sync_ready(s_sync_ready_``side), .s_sync_age(s_sync_age_``side), \
      .s_sync_arrival(s_sync_arrival_``side), .s_sync_id(s_sync_id_``side), \
      .s_trig_valid(s_trig_valid_``side), .s_trig_ready(s_trig_ready_``side), \
      .s_trig_age(s_trig_age_``side), .s_trig_arrival(s_trig_arrival_``side), \
      .s_trig_id(s_trig_id_``side), .s_reply_valid(s_reply_valid_``side), \
      .s_reply_ready(s_reply_ready_``side), .s_reply_arrival(s_reply_arrival_``side), \
      .s_reply_drift(s_reply_drift_``side), .s_probe_valid(s_probe_valid_``side), \
      .s_probe_ready(s_probe_ready_``side), .s_probe_all_valid(s_probe_all_valid_``side), \
      .s_probe_all_ready(s_probe_all_ready_``side)); \
  nbk_link_txmon #(.NAME(`"tx_``side`")) u_txmon_``side ( \
      .clk(clk), .cycle(cycle), .res_time(res_time), .rst(tx_rst_``side), .link_tx(link_tx_``side), \
      .port_mode(port_mode_``side), .s_pkt_valid(s_pkt_valid_``side), .s_pkt_ready(s_pkt_ready_``side), \
      .s_pkt_data(s_pkt_data_``side), .s_pkt_kind(s_pkt_kind_``side), .far_xoff(far_xoff_``side), \
      .local_xoff(local_xoff_``side), .local_resend(local_resend_``side), \
      .s_sync_valid(s_sync_valid_``side), .s_sync_ready(s_sync_ready_``side), \
      .s_sync_age(s_sync_age_``side), .s_sync_arrival(s_sync_arrival_``side), \
      .s_sync_id(s_sync_id_``side), .s_trig_valid(s_trig_valid_``side), \
      .s_trig_ready(s_trig_ready_``side), .s_trig_age(s_trig_age_``side), \
      .s_trig_arrival(s_trig_arrival_``side), .s_trig_id(s_trig_id_``side), \
      .s_reply_valid(s_reply_valid_``side), .s_reply_ready(s_reply_ready_``side), \
      .s_reply_arrival(s_reply_arrival_``side), .s_reply_drift(s_reply_drift_``side), \
      .s_probe_valid(s_probe_valid_``side), .s_probe_ready(s_probe_ready_``side), \
      .s_probe_all_valid(s_probe_all_valid_``side), .s_probe_all_ready(s_probe_all_ready_``side), \
      .probe_commit_valid(probe_commit_valid_``side), .probe_commit_time(probe_commit_time_``side), \
      .pkt_sent_event(pkt_sent_event_``side), .kchar_sent_event(kchar_sent_event_``side), \
      .xoff_wait(xoff_wait_``side), .grid_phase(grid_phase_``side), .grid_valid(grid_valid_``side));

  `NBK_LINK_PORT(a)
  `NBK_LINK_PORT(b)

  // Lines: A to B (or the generator in its place) and B to A

  logic gen_bit_ab;
  logic line_in_ab;
  assign line_in_ab = gen_select_ab ? gen_bit_ab : link_tx_a;

  nbk_link_gen #(.NAME("gen_ab")) u_gen_ab (
      .clk(clk),
      .cycle(cycle),
      .line_bit(gen_bit_ab)
  );

  `define NBK_LINK_PATH(name, source, grid, rx) \
  nbk_link_line #(.NAME(`"name`")) u_path_``name ( \
      .clk(clk), .cycle(cycle), .res_offset(res_offset), .line_in(source), \
      .line_out(link_rx_``rx), .grid_phase(grid_phase_``grid), .grid_valid(grid_valid_``grid), \
      .rx_mode(port_mode_``rx), .rx_rst(rx_rst_``rx), .lock_errors(lock_errors_``rx), .lock_window(lock_window_``rx), \
      .lock_commas(lock_commas_``rx), .m_sop_valid(m_sop_valid_``rx), .m_sop_kind(m_sop_kind_``rx), \
      .m_pkt_valid(m_pkt_valid_``rx), .m_pkt_data(m_pkt_data_``rx), .m_pkt_kind(m_pkt_kind_``rx), \
      .m_pkt_crc_ok(m_pkt_crc_ok_``rx), .m_pkt_abort(m_pkt_abort_``rx), \
      .m_kg_valid(m_kg_valid_``rx), .m_kg_type(m_kg_type_``rx), .m_kg_value(m_kg_value_``rx), \
      .m_kg_id(m_kg_id_``rx), .m_kg_arrival(m_kg_arrival_``rx), .m_kg_drift(m_kg_drift_``rx), \
      .far_xoff(far_xoff_``rx), .m_loop_valid(m_loop_valid_``rx), .locked(locked_``rx), \
      .drift(drift_``rx), .code_error_event(code_error_event_``rx), \
      .disp_error_event(disp_error_event_``rx), .field_error_event(field_error_event_``rx), \
      .prbs_error_event(prbs_error_event_``rx), .lock_lost_event(lock_lost_event_``rx), \
      .abort_event(abort_event_``rx));

  `NBK_LINK_PATH(ab, line_in_ab, a, b)
  `NBK_LINK_PATH(ba, link_tx_b, b, a)

  `include "nbk_link_tests.svh"

endmodule
