// Nobeoka-ROC digital top level. The hit path runs from the channel array
// through the merge, hit buffer, matcher and packet builder to the router and
// the link transmitters, and commands come back from the link receivers
// through the router to configuration. Each port's link units are held in
// reset by the chip reset or by that port's soft link reset.
module nbk_chip #(
    parameter integer NUM_CHANNELS = 64
) (
    input  wire                      clk,
    input  wire [               2:0] clk_phase,
    input  wire                      rst_n,
    input  wire [  NUM_CHANNELS-1:0] disc,
    output wire [  NUM_CHANNELS-1:0] adc_start,
    input  wire [  NUM_CHANNELS-1:0] adc_done,
    input  wire [NUM_CHANNELS*8-1:0] adc_code,
    input  wire [               3:0] link_rx,
    output wire [               3:0] link_tx,
    output wire [  NUM_CHANNELS-1:0] fe_channel_enable,
    output wire [NUM_CHANNELS*4-1:0] fe_threshold_trim,
    output wire [               7:0] fe_test_pulse_level
);

  `include "nbk_defs.vh"

  localparam integer PORTS = NBK_NUM_PORTS;
  localparam integer DELAY_STATUS_W = NBK_RES_W + 2;
  localparam integer FIFO_LEVEL_W = 4;
  localparam integer CMDQ_LEVEL_W = 3;
  localparam integer BUFFER_LEVEL_W = NBK_BUFFER_ADDR_W + 1;
  localparam integer LOOP_CHAR_W = 9;
  localparam integer REPLY_PAYLOAD_W = NBK_PKT_SUB_LO - NBK_PKT_CRC_HI - 1;

  genvar port;

  // Reset
  wire                                            rst;
  wire [                               PORTS-1:0] port_rst;

  // Time
  wire [                          NBK_TIME_W-1:0] now;
  wire [                         NBK_EPOCH_W-1:0] epoch;
  wire [                           NBK_RES_W-1:0] res_time;
  wire [                          NBK_TIME_W-1:0] edge_time;
  wire [                         NBK_EPOCH_W-1:0] edge_epoch;
  wire                                            edge_fine;
  wire                                            force_fire;
  wire [                          NBK_TIME_W-1:0] force_time;
  wire [                         NBK_EPOCH_W-1:0] force_epoch;
  wire                                            force_fine;
  wire                                            inject_fire;
  wire [                          NBK_TIME_W-1:0] inject_time;
  wire [                         NBK_EPOCH_W-1:0] inject_epoch;
  wire                                            inject_fine;
  wire                                            fine_active;
  wire                                            tmark_valid;
  wire [                          NBK_TIME_W-1:0] tmark_stamp;
  wire [                         NBK_EPOCH_W-1:0] tmark_epoch;
  wire                                            smark_valid;
  wire [                          NBK_TIME_W-1:0] smark_delta;
  wire [                      NBK_FIELD_ID_W-1:0] smark_seq;
  wire [                         NBK_EPOCH_W-1:0] smark_epoch;
  wire                                            sync_load;
  wire [                          NBK_TIME_W-1:0] sync_delta;
  wire                                            trig_valid;
  wire [                       NBK_TRIG_ID_W-1:0] trig_id;
  wire [                          NBK_TIME_W-1:0] trig_time;
  wire [                   NBK_FIELD_VALUE_W-1:0] trig_age;
  wire [                PORTS*DELAY_STATUS_W-1:0] port_delay;
  wire [                               PORTS-1:0] port_stale;
  wire [                   PORTS*NBK_DRIFT_W-1:0] drift_status;
  wire [                          NBK_TIME_W-1:0] last_delta;
  wire                                            sync_count_event;

  // K-group requests from the timing unit to the transmitters
  wire [                               PORTS-1:0] kg_sync_valid;
  wire [                               PORTS-1:0] kg_sync_ready;
  wire [             PORTS*NBK_FIELD_VALUE_W-1:0] kg_sync_age;
  wire [                     PORTS*NBK_RES_W-1:0] kg_sync_arrival;
  wire [                PORTS*NBK_FIELD_ID_W-1:0] kg_sync_id;
  wire [                               PORTS-1:0] kg_trig_valid;
  wire [                               PORTS-1:0] kg_trig_ready;
  wire [             PORTS*NBK_FIELD_VALUE_W-1:0] kg_trig_age;
  wire [                     PORTS*NBK_RES_W-1:0] kg_trig_arrival;
  wire [                PORTS*NBK_FIELD_ID_W-1:0] kg_trig_id;
  wire [                               PORTS-1:0] kg_reply_valid;
  wire [                               PORTS-1:0] kg_reply_ready;
  wire [                     PORTS*NBK_RES_W-1:0] kg_reply_arrival;
  wire [                PORTS*NBK_FIELD_ID_W-1:0] kg_reply_drift;
  wire [                               PORTS-1:0] kg_probe_valid;
  wire [                               PORTS-1:0] kg_probe_ready;
  wire [                               PORTS-1:0] kg_probe_all_valid;
  wire [                               PORTS-1:0] kg_probe_all_ready;

  // Receivers
  wire [                               PORTS-1:0] rx_sop_valid;
  wire [                    PORTS*NBK_KIND_W-1:0] rx_sop_kind;
  wire [                               PORTS-1:0] rx_pkt_valid;
  wire [                  PORTS*NBK_PACKET_W-1:0] rx_pkt_data;
  wire [                    PORTS*NBK_KIND_W-1:0] rx_pkt_kind;
  wire [                               PORTS-1:0] rx_pkt_crc_ok;
  wire [                               PORTS-1:0] rx_pkt_abort;
  wire [                               PORTS-1:0] rx_sop_lost;
  wire [                               PORTS-1:0] rx_kg_valid;
  wire [                  PORTS*NBK_KGROUP_W-1:0] rx_kg_type;
  wire [             PORTS*NBK_FIELD_VALUE_W-1:0] rx_kg_value;
  wire [                PORTS*NBK_FIELD_ID_W-1:0] rx_kg_id;
  wire [                     PORTS*NBK_RES_W-1:0] rx_kg_arrival;
  wire [                   PORTS*NBK_DRIFT_W-1:0] rx_kg_drift;
  wire [                               PORTS-1:0] rx_far_xoff;
  wire [                               PORTS-1:0] rx_loop_valid;
  wire [                   PORTS*LOOP_CHAR_W-1:0] rx_loop_char;
  wire [                               PORTS-1:0] rx_locked;
  wire [                   PORTS*NBK_DRIFT_W-1:0] rx_drift;
  wire [                               PORTS-1:0] code_error_event;
  wire [                               PORTS-1:0] disp_error_event;
  wire [                               PORTS-1:0] field_error_event;
  wire [                               PORTS-1:0] prbs_error_event;
  wire [                               PORTS-1:0] lock_lost_event;
  wire [                               PORTS-1:0] abort_event;
  wire [                               PORTS-1:0] port_up;

  // Transmitters
  wire [                               PORTS-1:0] tx_pkt_ready;
  wire [                               PORTS-1:0] tx_pkt_pending;
  wire [                               PORTS-1:0] probe_commit_valid;
  wire [                     PORTS*NBK_RES_W-1:0] probe_commit_time;
  wire [                               PORTS-1:0] pkt_sent_event;
  wire [                               PORTS-1:0] kchar_sent_event;
  wire [                               PORTS-1:0] xoff_wait;

  // Router
  wire [                               PORTS-1:0] tx_pkt_valid;
  wire [                  PORTS*NBK_PACKET_W-1:0] tx_pkt_data;
  wire [                    PORTS*NBK_KIND_W-1:0] tx_pkt_kind;
  wire [                               PORTS-1:0] fc_xoff;
  wire [                               PORTS-1:0] fc_resend;
  wire                                            cmd_valid;
  wire                                            cmd_ready;
  wire [                        NBK_PACKET_W-1:0] cmd_data;
  wire [                          NBK_PORT_W-1:0] cmd_port;
  wire [                          NBK_PORT_W-1:0] upstream_port;
  wire                                            upstream_valid;
  wire                                            hold_active;
  wire                                            upstream_change;
  wire [                          NBK_PORT_W-1:0] upstream_old;
  wire [                          NBK_PORT_W-1:0] upstream_new;
  wire                                            failover_event;
  wire [                               PORTS-1:0] crc_error_event;
  wire [                               PORTS-1:0] fifo_overflow_event;
  wire [                               PORTS-1:0] hop_kill_event;
  wire [                               PORTS-1:0] pkt_in_event;
  wire [                  PORTS*FIFO_LEVEL_W-1:0] fifo_level;
  wire [                  PORTS*CMDQ_LEVEL_W-1:0] cmdq_level;

  // Packet builder
  wire                                            local_valid;
  wire                                            local_ready;
  wire [                        NBK_PACKET_W-1:0] local_data;
  wire [                          NBK_KIND_W-1:0] local_kind;
  wire                                            local_port_valid;
  wire [                          NBK_PORT_W-1:0] local_port;
  wire                                            local_hold_mark;
  wire                                            reference_cut;
  wire [                 NBK_NUM_ERR_CLASSES-1:0] err_valid;
  wire [NBK_NUM_ERR_CLASSES*NBK_ERR_SOURCE_W-1:0] err_source;
  wire [ NBK_NUM_ERR_CLASSES*NBK_ERR_EVENT_W-1:0] err_count;

  // Configuration
  wire                                            reply_valid;
  wire                                            reply_ready;
  wire [                     REPLY_PAYLOAD_W-1:0] reply_payload;
  wire                                            reply_port_valid;
  wire [                          NBK_PORT_W-1:0] reply_port;
  wire                                            reply_hold_mark;
  wire [                       NBK_CHIP_ID_W-1:0] cfg_chip_id;
  wire [                                     1:0] cfg_readout;
  wire                                            cfg_src_self;
  wire                                            cfg_src_cross;
  wire                                            cfg_src_periodic;
  wire                                            cfg_src_inject;
  wire [                               PORTS-1:0] cfg_failover_mask;
  wire                                            cfg_hold;
  wire                                            route_write;
  wire [                               PORTS-1:0] cfg_command_mask;
  wire [                               PORTS-1:0] cfg_cmd_enable;
  wire [               PORTS*NBK_PORT_MODE_W-1:0] cfg_port_mode;
  wire [                               PORTS-1:0] port_soft_reset;
  wire [                           NBK_REG_W-1:0] cfg_weight;
  wire [                           NBK_HOP_W-1:0] cfg_hop_limit;
  wire [                                     7:0] cfg_lock_errors;
  wire [                                    15:0] cfg_lock_window;
  wire [                                     7:0] cfg_lock_commas;
  wire [                             NBK_H_W-1:0] cfg_horizon;
  wire [                             NBK_L_W-1:0] cfg_latency;
  wire [                           NBK_PRE_W-1:0] cfg_pre;
  wire [                          NBK_POST_W-1:0] cfg_post;
  wire [                                     7:0] cfg_holdoff;
  wire [                        NBK_SAMPLE_W-1:0] cfg_samples;
  wire [                                     7:0] cfg_conv_timeout;
  wire [                          NBK_TIME_W-1:0] cfg_period;
  wire [                          NBK_TIME_W-1:0] cfg_inj_time;
  wire [                          NBK_TIME_W-1:0] cfg_sync_base;
  wire [                          NBK_CODE_W-1:0] cfg_inj_code;
  wire [                          NBK_FINE_W-1:0] cfg_inj_fine;
  wire                                            cfg_fine;
  wire                                            cfg_delta;
  wire [                   NBK_BUFFER_ADDR_W-1:0] cfg_run_room;
  wire [                               PORTS-1:0] probe_request;
  wire                                            probe_all_request;

  // Channels above NUM_CHANNELS exist only in configuration
  // verilator lint_off UNUSEDSIGNAL
  wire [                    NBK_NUM_CHANNELS-1:0] cfg_inj_mask;
  wire [                    NBK_NUM_CHANNELS-1:0] cfg_ch_enable;
  wire [                    NBK_NUM_CHANNELS-1:0] fe_enable_all;
  wire [         NBK_NUM_CHANNELS*NBK_TRIM_W-1:0] fe_trim_all;
  // verilator lint_on UNUSEDSIGNAL

  // Channels and hit path
  wire [                        NUM_CHANNELS-1:0] head_valid;
  wire [                        NUM_CHANNELS-1:0] head_ready;
  wire [         NUM_CHANNELS*NBK_ENT_FINE_W-1:0] head_data;
  wire [                        NUM_CHANNELS-1:0] ch_hit_event;
  wire [                        NUM_CHANNELS-1:0] ch_drop_event;
  wire [                        NUM_CHANNELS-1:0] ch_timeout_event;
  wire [                        NUM_CHANNELS-1:0] ch_late_done_event;
  wire [                        NUM_CHANNELS-1:0] ch_run_saturated_event;
  wire [                    NBK_NUM_CHANNELS-1:0] ch_hit_count_event;
  wire [                    NBK_NUM_CHANNELS-1:0] ch_drop_count_event;
  wire [                    NBK_NUM_CHANNELS-1:0] ch_timeout_count_event;
  wire [                    NBK_NUM_CHANNELS-1:0] ch_late_done_count_event;
  wire [                        NUM_CHANNELS-1:0] fine_event;
  wire [             NUM_CHANNELS*NBK_FINE_W-1:0] fine_event_q;
  wire [                    NBK_NUM_CHANNELS-1:0] fine_count_event;
  wire [         NBK_NUM_CHANNELS*NBK_FINE_W-1:0] fine_count_event_q;
  wire                                            merge_valid;
  wire [                           NBK_REC_W-1:0] merge_data;
  wire [                          NBK_TIME_W-1:0] low_water;
  wire [                         NBK_EPOCH_W-1:0] low_water_epoch;
  wire                                            buffer_valid;
  wire                                            buffer_ready;
  wire [                           NBK_REC_W-1:0] buffer_data;
  wire [                          NBK_LOST_W-1:0] buffer_lost;
  wire [                          NBK_TIME_W-1:0] buffer_lost_delta;
  wire                                            oldest_valid;
  wire                                            buf_drop_event;
  wire                                            buf_run_saturated_event;
  // The buffer level and the counter clear pulse have no user at the top
  // verilator lint_off UNUSEDSIGNAL
  wire [                      BUFFER_LEVEL_W-1:0] buffer_level;
  wire                                            clear_counters;
  // verilator lint_on UNUSEDSIGNAL
  wire                                            evt_valid;
  wire                                            evt_ready;
  wire [                          NBK_KIND_W-1:0] evt_kind;
  wire [                          NBK_BODY_W-1:0] evt_body;
  wire                                            evt_fine;
  wire [                          NBK_FINE_W-1:0] evt_q;
  wire                                            trig_accepted_event;
  wire                                            trig_late_event;
  wire                                            trig_busy_event;
  wire                                            trig_missed_event;
  wire                                            stale_event;

  // Reset
  nbk_reset_sync u_reset_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .rst  (rst)
  );

  assign port_rst      = {PORTS{rst}} | port_soft_reset;
  assign port_up       = rx_locked & ~port_soft_reset;

  // Delta-coded hit records lose their reference when the upstream path
  // changes or its port is reset, because packets on the old path can be lost
  assign reference_cut = upstream_change || (upstream_valid && port_soft_reset[upstream_port]);

  // Timing
  nbk_timing u_timing (
      .clk               (clk),
      .rst               (rst),
      .now               (now),
      .epoch             (epoch),
      .res_time          (res_time),
      .edge_time         (edge_time),
      .edge_epoch        (edge_epoch),
      .edge_fine         (edge_fine),
      .force_fire        (force_fire),
      .force_time        (force_time),
      .force_epoch       (force_epoch),
      .force_fine        (force_fine),
      .inject_fire       (inject_fire),
      .inject_time       (inject_time),
      .inject_epoch      (inject_epoch),
      .inject_fine       (inject_fine),
      .fine_active       (fine_active),
      .m_tmark_valid     (tmark_valid),
      .m_tmark_stamp     (tmark_stamp),
      .m_tmark_epoch     (tmark_epoch),
      .m_smark_valid     (smark_valid),
      .m_smark_delta     (smark_delta),
      .m_smark_seq       (smark_seq),
      .m_smark_epoch     (smark_epoch),
      .sync_load         (sync_load),
      .sync_delta        (sync_delta),
      .m_trig_valid      (trig_valid),
      .m_trig_id         (trig_id),
      .m_trig_time       (trig_time),
      .m_trig_age        (trig_age),
      .port_delay        (port_delay),
      .port_stale        (port_stale),
      .drift_status      (drift_status),
      .last_delta        (last_delta),
      .sync_count_event  (sync_count_event),
      .kg_valid          (rx_kg_valid),
      .kg_type           (rx_kg_type),
      .kg_value          (rx_kg_value),
      .kg_id             (rx_kg_id),
      .kg_arrival        (rx_kg_arrival),
      .kg_drift          (rx_kg_drift),
      .port_drift        (rx_drift),
      .port_up           (port_up),
      .port_reset        (port_soft_reset),
      .probe_commit_valid(probe_commit_valid),
      .probe_commit_time (probe_commit_time),
      .failover_mask     (cfg_failover_mask),
      .command_mask      (cfg_command_mask),
      .probe_request     (probe_request),
      .probe_all_request (probe_all_request),
      .period            (cfg_period),
      .src_periodic      (cfg_src_periodic),
      .inj_time          (cfg_inj_time),
      .src_inject        (cfg_src_inject),
      .sync_base         (cfg_sync_base),
      .mode_fine         (cfg_fine),
      .m_sync_valid      (kg_sync_valid),
      .m_sync_ready      (kg_sync_ready),
      .m_sync_age        (kg_sync_age),
      .m_sync_arrival    (kg_sync_arrival),
      .m_sync_id         (kg_sync_id),
      .m_trig_req_valid  (kg_trig_valid),
      .m_trig_req_ready  (kg_trig_ready),
      .m_trig_req_age    (kg_trig_age),
      .m_trig_req_arrival(kg_trig_arrival),
      .m_trig_req_id     (kg_trig_id),
      .m_reply_valid     (kg_reply_valid),
      .m_reply_ready     (kg_reply_ready),
      .m_reply_arrival   (kg_reply_arrival),
      .m_reply_drift     (kg_reply_drift),
      .m_probe_valid     (kg_probe_valid),
      .m_probe_ready     (kg_probe_ready),
      .m_probe_all_valid (kg_probe_all_valid),
      .m_probe_all_ready (kg_probe_all_ready)
  );

  // Links
  generate
    for (port = 0; port < PORTS; port = port + 1) begin : g_port
      nbk_link_rx u_link_rx (
          .clk              (clk),
          .rst              (port_rst[port]),
          .link_rx          (link_rx[port]),
          .res_time         (res_time),
          .port_mode        (cfg_port_mode[NBK_PORT_MODE_W*port+:NBK_PORT_MODE_W]),
          .lock_errors      (cfg_lock_errors),
          .lock_window      (cfg_lock_window),
          .lock_commas      (cfg_lock_commas),
          .m_sop_valid      (rx_sop_valid[port]),
          .m_sop_kind       (rx_sop_kind[NBK_KIND_W*port+:NBK_KIND_W]),
          .m_pkt_valid      (rx_pkt_valid[port]),
          .m_pkt_data       (rx_pkt_data[NBK_PACKET_W*port+:NBK_PACKET_W]),
          .m_pkt_kind       (rx_pkt_kind[NBK_KIND_W*port+:NBK_KIND_W]),
          .m_pkt_crc_ok     (rx_pkt_crc_ok[port]),
          .m_pkt_abort      (rx_pkt_abort[port]),
          .m_sop_lost       (rx_sop_lost[port]),
          .m_kg_valid       (rx_kg_valid[port]),
          .m_kg_type        (rx_kg_type[NBK_KGROUP_W*port+:NBK_KGROUP_W]),
          .m_kg_value       (rx_kg_value[NBK_FIELD_VALUE_W*port+:NBK_FIELD_VALUE_W]),
          .m_kg_id          (rx_kg_id[NBK_FIELD_ID_W*port+:NBK_FIELD_ID_W]),
          .m_kg_arrival     (rx_kg_arrival[NBK_RES_W*port+:NBK_RES_W]),
          .m_kg_drift       (rx_kg_drift[NBK_DRIFT_W*port+:NBK_DRIFT_W]),
          .far_xoff         (rx_far_xoff[port]),
          .m_loop_valid     (rx_loop_valid[port]),
          .m_loop_char      (rx_loop_char[LOOP_CHAR_W*port+:LOOP_CHAR_W]),
          .locked           (rx_locked[port]),
          .drift            (rx_drift[NBK_DRIFT_W*port+:NBK_DRIFT_W]),
          .code_error_event (code_error_event[port]),
          .disp_error_event (disp_error_event[port]),
          .field_error_event(field_error_event[port]),
          .prbs_error_event (prbs_error_event[port]),
          .lock_lost_event  (lock_lost_event[port]),
          .abort_event      (abort_event[port])
      );

      nbk_link_tx u_link_tx (
          .clk               (clk),
          .rst               (port_rst[port]),
          .link_tx           (link_tx[port]),
          .res_time          (res_time),
          .port_mode         (cfg_port_mode[NBK_PORT_MODE_W*port+:NBK_PORT_MODE_W]),
          .s_pkt_valid       (tx_pkt_valid[port]),
          .s_pkt_ready       (tx_pkt_ready[port]),
          .s_pkt_data        (tx_pkt_data[NBK_PACKET_W*port+:NBK_PACKET_W]),
          .s_pkt_kind        (tx_pkt_kind[NBK_KIND_W*port+:NBK_KIND_W]),
          .s_pkt_pending     (tx_pkt_pending[port]),
          .far_xoff          (rx_far_xoff[port]),
          .local_xoff        (fc_xoff[port]),
          .local_resend      (fc_resend[port]),
          .s_sync_valid      (kg_sync_valid[port]),
          .s_sync_ready      (kg_sync_ready[port]),
          .s_sync_age        (kg_sync_age[NBK_FIELD_VALUE_W*port+:NBK_FIELD_VALUE_W]),
          .s_sync_arrival    (kg_sync_arrival[NBK_RES_W*port+:NBK_RES_W]),
          .s_sync_id         (kg_sync_id[NBK_FIELD_ID_W*port+:NBK_FIELD_ID_W]),
          .s_trig_valid      (kg_trig_valid[port]),
          .s_trig_ready      (kg_trig_ready[port]),
          .s_trig_age        (kg_trig_age[NBK_FIELD_VALUE_W*port+:NBK_FIELD_VALUE_W]),
          .s_trig_arrival    (kg_trig_arrival[NBK_RES_W*port+:NBK_RES_W]),
          .s_trig_id         (kg_trig_id[NBK_FIELD_ID_W*port+:NBK_FIELD_ID_W]),
          .s_reply_valid     (kg_reply_valid[port]),
          .s_reply_ready     (kg_reply_ready[port]),
          .s_reply_arrival   (kg_reply_arrival[NBK_RES_W*port+:NBK_RES_W]),
          .s_reply_drift     (kg_reply_drift[NBK_FIELD_ID_W*port+:NBK_FIELD_ID_W]),
          .s_probe_valid     (kg_probe_valid[port]),
          .s_probe_ready     (kg_probe_ready[port]),
          .s_probe_all_valid (kg_probe_all_valid[port]),
          .s_probe_all_ready (kg_probe_all_ready[port]),
          .probe_commit_valid(probe_commit_valid[port]),
          .probe_commit_time (probe_commit_time[NBK_RES_W*port+:NBK_RES_W]),
          .s_loop_valid      (rx_loop_valid[port]),
          .s_loop_char       (rx_loop_char[LOOP_CHAR_W*port+:LOOP_CHAR_W]),
          .pkt_sent_event    (pkt_sent_event[port]),
          .kchar_sent_event  (kchar_sent_event[port]),
          .xoff_wait         (xoff_wait[port])
      );
    end
  endgenerate

  // Router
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
      .rx_sop_lost        (rx_sop_lost),
      .rx_locked          (rx_locked),
      .port_rst           (port_soft_reset),
      .mode_delta         (cfg_delta),
      .m_tx_valid         (tx_pkt_valid),
      .m_tx_ready         (tx_pkt_ready),
      .m_tx_pending       (tx_pkt_pending),
      .m_tx_data          (tx_pkt_data),
      .m_tx_kind          (tx_pkt_kind),
      .fc_xoff            (fc_xoff),
      .fc_resend          (fc_resend),
      .s_local_valid      (local_valid),
      .s_local_ready      (local_ready),
      .s_local_data       (local_data),
      .s_local_kind       (local_kind),
      .s_local_port_valid (local_port_valid),
      .s_local_port       (local_port),
      .s_local_hold_mark  (local_hold_mark),
      .m_cmd_valid        (cmd_valid),
      .m_cmd_ready        (cmd_ready),
      .m_cmd_data         (cmd_data),
      .m_cmd_port         (cmd_port),
      .chip_id            (cfg_chip_id),
      .failover_mask      (cfg_failover_mask),
      .hold               (cfg_hold),
      .route_write        (route_write),
      .command_mask       (cfg_command_mask),
      .cmd_enable         (cfg_cmd_enable),
      .weight             (cfg_weight),
      .hop_limit          (cfg_hop_limit),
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

  // Packet builder
  nbk_packet_builder u_packet_builder (
      .clk               (clk),
      .rst               (rst),
      .chip_id           (cfg_chip_id),
      .mode_delta        (cfg_delta),
      .reference_cut     (reference_cut),
      .s_evt_valid       (evt_valid),
      .s_evt_ready       (evt_ready),
      .s_evt_kind        (evt_kind),
      .s_evt_body        (evt_body),
      .s_evt_fine        (evt_fine),
      .s_evt_q           (evt_q),
      .s_reply_valid     (reply_valid),
      .s_reply_ready     (reply_ready),
      .s_reply_payload   (reply_payload),
      .s_reply_port_valid(reply_port_valid),
      .s_reply_port      (reply_port),
      .s_reply_hold_mark (reply_hold_mark),
      .err_valid         (err_valid),
      .err_source        (err_source),
      .err_count         (err_count),
      .m_pkt_valid       (local_valid),
      .m_pkt_ready       (local_ready),
      .m_pkt_data        (local_data),
      .m_pkt_kind        (local_kind),
      .m_pkt_port_valid  (local_port_valid),
      .m_pkt_port        (local_port),
      .m_pkt_hold_mark   (local_hold_mark)
  );

  // Error events
  nbk_error_collect #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_error_collect (
      .clk                    (clk),
      .rst                    (rst),
      .ch_timeout_event       (ch_timeout_event),
      .ch_late_done_event     (ch_late_done_event),
      .ch_drop_event          (ch_drop_event),
      .ch_run_saturated_event (ch_run_saturated_event),
      .buf_drop_event         (buf_drop_event),
      .buf_run_saturated_event(buf_run_saturated_event),
      .stale_event            (stale_event),
      .trig_late_event        (trig_late_event),
      .trig_busy_event        (trig_busy_event),
      .trig_missed_event      (trig_missed_event),
      .crc_error_event        (crc_error_event),
      .field_error_event      (field_error_event),
      .code_error_event       (code_error_event),
      .disp_error_event       (disp_error_event),
      .hop_kill_event         (hop_kill_event),
      .lock_lost_event        (lock_lost_event),
      .fifo_overflow_event    (fifo_overflow_event),
      .prbs_error_event       (prbs_error_event),
      .abort_event            (abort_event),
      .err_valid              (err_valid),
      .err_source             (err_source),
      .err_count              (err_count)
  );

  // Unbuilt channels of a reduced build, on ports that stay 64 wide
  generate
    if (NUM_CHANNELS < NBK_NUM_CHANNELS) begin : g_unused_channels
      assign ch_hit_count_event[NBK_NUM_CHANNELS-1:NUM_CHANNELS]       = {(NBK_NUM_CHANNELS - NUM_CHANNELS) {1'b0}};
      assign ch_drop_count_event[NBK_NUM_CHANNELS-1:NUM_CHANNELS]      = {(NBK_NUM_CHANNELS - NUM_CHANNELS) {1'b0}};
      assign ch_timeout_count_event[NBK_NUM_CHANNELS-1:NUM_CHANNELS]   = {(NBK_NUM_CHANNELS - NUM_CHANNELS) {1'b0}};
      assign ch_late_done_count_event[NBK_NUM_CHANNELS-1:NUM_CHANNELS] = {(NBK_NUM_CHANNELS - NUM_CHANNELS) {1'b0}};
      assign fine_count_event[NBK_NUM_CHANNELS-1:NUM_CHANNELS]         = {(NBK_NUM_CHANNELS - NUM_CHANNELS) {1'b0}};
      assign fine_count_event_q[NBK_NUM_CHANNELS*NBK_FINE_W-1:NUM_CHANNELS*NBK_FINE_W] =
          {((NBK_NUM_CHANNELS - NUM_CHANNELS) * NBK_FINE_W) {1'b0}};
    end
  endgenerate

  assign ch_hit_count_event[NUM_CHANNELS-1:0]            = ch_hit_event;
  assign ch_drop_count_event[NUM_CHANNELS-1:0]           = ch_drop_event;
  assign ch_timeout_count_event[NUM_CHANNELS-1:0]        = ch_timeout_event;
  assign ch_late_done_count_event[NUM_CHANNELS-1:0]      = ch_late_done_event;
  assign fine_count_event[NUM_CHANNELS-1:0]              = fine_event;
  assign fine_count_event_q[NUM_CHANNELS*NBK_FINE_W-1:0] = fine_event_q;

  // Configuration and status
  nbk_config #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_config (
      .clk                (clk),
      .rst                (rst),
      .s_cmd_valid        (cmd_valid),
      .s_cmd_ready        (cmd_ready),
      .s_cmd_data         (cmd_data),
      .s_cmd_port         (cmd_port),
      .m_reply_valid      (reply_valid),
      .m_reply_ready      (reply_ready),
      .m_reply_payload    (reply_payload),
      .m_reply_port_valid (reply_port_valid),
      .m_reply_port       (reply_port),
      .m_reply_hold_mark  (reply_hold_mark),
      .upstream_valid     (upstream_valid),
      .upstream_port      (upstream_port),
      .upstream_change    (upstream_change),
      .upstream_old       (upstream_old),
      .upstream_new       (upstream_new),
      .hold_active        (hold_active),
      .port_locked        (rx_locked),
      .epoch              (epoch),
      .now                (now),
      .failover_event     (failover_event),
      .fine_active        (fine_active),
      .cfg_chip_id        (cfg_chip_id),
      .cfg_readout        (cfg_readout),
      .cfg_src_self       (cfg_src_self),
      .cfg_src_cross      (cfg_src_cross),
      .cfg_src_periodic   (cfg_src_periodic),
      .cfg_src_inject     (cfg_src_inject),
      .cfg_failover_mask  (cfg_failover_mask),
      .cfg_hold           (cfg_hold),
      .route_write        (route_write),
      .cfg_command_mask   (cfg_command_mask),
      .cfg_cmd_enable     (cfg_cmd_enable),
      .cfg_port_mode      (cfg_port_mode),
      .port_soft_reset    (port_soft_reset),
      .cfg_weight         (cfg_weight),
      .cfg_hop_limit      (cfg_hop_limit),
      .cfg_lock_errors    (cfg_lock_errors),
      .cfg_lock_window    (cfg_lock_window),
      .cfg_lock_commas    (cfg_lock_commas),
      .cfg_horizon        (cfg_horizon),
      .cfg_latency        (cfg_latency),
      .cfg_pre            (cfg_pre),
      .cfg_post           (cfg_post),
      .cfg_holdoff        (cfg_holdoff),
      .cfg_samples        (cfg_samples),
      .cfg_conv_timeout   (cfg_conv_timeout),
      .cfg_period         (cfg_period),
      .cfg_inj_time       (cfg_inj_time),
      .cfg_sync_base      (cfg_sync_base),
      .cfg_inj_code       (cfg_inj_code),
      .cfg_inj_fine       (cfg_inj_fine),
      .cfg_fine           (cfg_fine),
      .cfg_delta          (cfg_delta),
      .cfg_inj_mask       (cfg_inj_mask),
      .cfg_ch_enable      (cfg_ch_enable),
      .cfg_run_room       (cfg_run_room),
      .probe_request      (probe_request),
      .probe_all_request  (probe_all_request),
      .clear_counters     (clear_counters),
      .fe_channel_enable  (fe_enable_all),
      .fe_threshold_trim  (fe_trim_all),
      .fe_test_pulse_level(fe_test_pulse_level),
      .ch_hit_event       (ch_hit_count_event),
      .ch_drop_event      (ch_drop_count_event),
      .ch_timeout_event   (ch_timeout_count_event),
      .ch_late_done_event (ch_late_done_count_event),
      .fine_event         (fine_count_event),
      .fine_event_q       (fine_count_event_q),
      .buf_drop_event     (buf_drop_event),
      .trig_accepted_event(trig_accepted_event),
      .trig_late_event    (trig_late_event),
      .trig_busy_event    (trig_busy_event),
      .trig_missed_event  (trig_missed_event),
      .sync_count_event   (sync_count_event),
      .stale_event        (stale_event),
      .last_delta         (last_delta),
      .code_error_event   (code_error_event),
      .disp_error_event   (disp_error_event),
      .crc_error_event    (crc_error_event),
      .field_error_event  (field_error_event),
      .prbs_error_event   (prbs_error_event),
      .pkt_in_event       (pkt_in_event),
      .pkt_sent_event     (pkt_sent_event),
      .xoff_wait          (xoff_wait),
      .port_delay         (port_delay),
      .port_stale         (port_stale),
      .port_drift         (drift_status),
      .fifo_overflow_event(fifo_overflow_event),
      .hop_kill_event     (hop_kill_event),
      .lock_lost_event    (lock_lost_event),
      .abort_event        (abort_event),
      .fifo_level         (fifo_level),
      .cmdq_level         (cmdq_level),
      .kchar_sent_event   (kchar_sent_event)
  );

  assign fe_channel_enable = fe_enable_all[NUM_CHANNELS-1:0];
  assign fe_threshold_trim = fe_trim_all[NUM_CHANNELS*NBK_TRIM_W-1:0];

  // Channels
  nbk_channel_array #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_channel_array (
      .clk                (clk),
      .clk_phase          (clk_phase),
      .rst                (rst),
      .disc               (disc),
      .adc_start          (adc_start),
      .adc_done           (adc_done),
      .adc_code           (adc_code),
      .ch_enable          (cfg_ch_enable[NUM_CHANNELS-1:0]),
      .src_self           (cfg_src_self),
      .src_cross          (cfg_src_cross),
      .src_periodic       (cfg_src_periodic),
      .src_inject         (cfg_src_inject),
      .inj_mask           (cfg_inj_mask[NUM_CHANNELS-1:0]),
      .inj_code           (cfg_inj_code),
      .inj_fine           (cfg_inj_fine),
      .samples            (cfg_samples),
      .holdoff            (cfg_holdoff),
      .conv_timeout       (cfg_conv_timeout),
      .horizon            (cfg_horizon),
      .edge_time          (edge_time),
      .edge_epoch         (edge_epoch),
      .edge_fine          (edge_fine),
      .force_fire         (force_fire),
      .force_time         (force_time),
      .force_epoch        (force_epoch),
      .force_fine         (force_fine),
      .inject_fire        (inject_fire),
      .inject_time        (inject_time),
      .inject_epoch       (inject_epoch),
      .inject_fine        (inject_fine),
      .m_head_valid       (head_valid),
      .m_head_ready       (head_ready),
      .m_head_data        (head_data),
      .hit_event          (ch_hit_event),
      .drop_event         (ch_drop_event),
      .timeout_event      (ch_timeout_event),
      .late_done_event    (ch_late_done_event),
      .run_saturated_event(ch_run_saturated_event),
      .fine_event         (fine_event),
      .fine_event_q       (fine_event_q)
  );

  // Merge
  nbk_merge #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_merge (
      .clk            (clk),
      .rst            (rst),
      .s_head_valid   (head_valid),
      .s_head_ready   (head_ready),
      .s_head_data    (head_data),
      .now            (now),
      .epoch          (epoch),
      .horizon        (cfg_horizon),
      .sync_load      (sync_load),
      .s_tmark_valid  (tmark_valid),
      .s_tmark_stamp  (tmark_stamp),
      .s_tmark_epoch  (tmark_epoch),
      .s_smark_valid  (smark_valid),
      .s_smark_delta  (smark_delta),
      .s_smark_seq    (smark_seq),
      .s_smark_epoch  (smark_epoch),
      .m_rec_valid    (merge_valid),
      .m_rec_data     (merge_data),
      .low_water      (low_water),
      .low_water_epoch(low_water_epoch)
  );

  // Hit buffer
  nbk_hit_buffer u_hit_buffer (
      .clk                (clk),
      .rst                (rst),
      .s_rec_valid        (merge_valid),
      .s_rec_data         (merge_data),
      .run_room           (cfg_run_room),
      .m_rec_valid        (buffer_valid),
      .m_rec_ready        (buffer_ready),
      .m_rec_data         (buffer_data),
      .m_rec_lost         (buffer_lost),
      .m_rec_lost_delta   (buffer_lost_delta),
      .oldest_valid       (oldest_valid),
      .buf_drop_event     (buf_drop_event),
      .run_saturated_event(buf_run_saturated_event),
      .level              (buffer_level)
  );

  // Matcher
  nbk_matcher u_matcher (
      .clk                (clk),
      .rst                (rst),
      .readout            (cfg_readout),
      .latency            (cfg_latency),
      .pre                (cfg_pre),
      .post               (cfg_post),
      .now                (now),
      .epoch              (epoch),
      .s_trig_valid       (trig_valid),
      .s_trig_id          (trig_id),
      .s_trig_time        (trig_time),
      .s_trig_age         (trig_age),
      .sync_load          (sync_load),
      .sync_delta         (sync_delta),
      .s_rec_valid        (buffer_valid),
      .s_rec_ready        (buffer_ready),
      .s_rec_data         (buffer_data),
      .s_rec_lost         (buffer_lost),
      .s_rec_lost_delta   (buffer_lost_delta),
      .oldest_valid       (oldest_valid),
      .low_water          (low_water),
      .low_water_epoch    (low_water_epoch),
      .m_evt_valid        (evt_valid),
      .m_evt_ready        (evt_ready),
      .m_evt_kind         (evt_kind),
      .m_evt_body         (evt_body),
      .m_evt_fine         (evt_fine),
      .m_evt_q            (evt_q),
      .trig_accepted_event(trig_accepted_event),
      .trig_late_event    (trig_late_event),
      .trig_busy_event    (trig_busy_event),
      .trig_missed_event  (trig_missed_event),
      .stale_event        (stale_event)
  );

endmodule
